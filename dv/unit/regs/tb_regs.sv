// ============================================================================
// tb_regs.sv : register block unit testbench
// ============================================================================

module tb_regs;

  `include "mdc_defs.vh"
  `include "mdc_tset.vh"
  `include "mdc_regmap.vh"

  localparam int NUM_CH = 2;
  localparam int NUM_SETS = 4;
  localparam int CLK_HALF = 5;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int STALL_LIMIT = 1000;
  localparam int RANDOM_OPS = 4000;

  // ==========================================================================
  // Signals
  // ==========================================================================
  logic                clk;
  logic                rst_n;

  logic                apb_psel;
  logic                apb_penable;
  logic                apb_pwrite;
  logic [        11:0] apb_paddr;
  logic [        31:0] apb_pwdata;
  logic [         3:0] apb_pstrb;
  logic [         2:0] apb_pprot;
  logic [        31:0] apb_prdata;
  logic                apb_pready;
  logic                apb_pslverr;

  logic [        31:0] cfg_ctrl;
  logic [        31:0] cfg_word          [16];
  logic [       127:0] cfg_qos;

  logic [  TSET_W-1:0] tset_active;
  logic                tset_swap;
  logic [         1:0] active_fsp;
  logic                init_done;
  logic                init_req;
  logic                switch_req;
  logic [         1:0] switch_target;
  logic                seq_ready;
  logic                seq_busy;
  logic                seq_swap;
  logic [         1:0] seq_swap_fsp;
  logic                seq_init_done;
  logic                seq_switch_done;
  logic [  TSET_W-1:0] tset_target;
  logic [NUM_CH*4-1:0] seq_mr_idx;
  logic [NUM_CH*16-1:0] seq_mr_entry;
  logic [         4:0] seq_mr_count;

  logic [NUM_CH*2-1:0] st_pstate;
  logic [  NUM_CH-1:0] st_oos;
  logic [  NUM_CH-1:0] st_train_busy;
  logic [NUM_CH*3-1:0] st_temp_code;
  logic [  NUM_CH-1:0] ev_oos;
  logic [  NUM_CH-1:0] ev_temp_high;
  logic [  NUM_CH-1:0] st_ref_unmet;
  logic [  NUM_CH-1:0] ev_ref_unmet;
  logic [  NUM_CH-1:0] st_prog_unmet;
  logic [  NUM_CH-1:0] ev_prog_unmet;
  logic [  NUM_CH-1:0] ev_train_done;
  logic                ev_decerr;
  logic                ev_slverr;

  logic [  NUM_CH-1:0] phy_cmd_valid;
  logic [NUM_CH*5-1:0] phy_cmd_op;
  logic                irq;

  // ==========================================================================
  // Clock, watchdog and device under test
  // ==========================================================================
  initial begin
    clk = 1'b0;
    forever #CLK_HALF clk = ~clk;
  end

  longint unsigned cycle;

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test did not finish");
    end
  end

  mdc_regs #(
      .NUM_CH(NUM_CH)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .apb_psel         (apb_psel),
      .apb_penable      (apb_penable),
      .apb_pwrite       (apb_pwrite),
      .apb_paddr        (apb_paddr),
      .apb_pwdata       (apb_pwdata),
      .apb_pstrb        (apb_pstrb),
      .apb_pprot        (apb_pprot),
      .apb_prdata       (apb_prdata),
      .apb_pready       (apb_pready),
      .apb_pslverr      (apb_pslverr),
      .cfg_ctrl         (cfg_ctrl),
      .cfg_amap0        (cfg_word[0]),
      .cfg_amap1        (cfg_word[1]),
      .cfg_amap_xor01   (cfg_word[2]),
      .cfg_amap_xor23   (cfg_word[3]),
      .cfg_txq          (cfg_word[4]),
      .cfg_sched0       (cfg_word[5]),
      .cfg_sched1       (cfg_word[6]),
      .cfg_phy          (cfg_word[7]),
      .cfg_ref0         (cfg_word[8]),
      .cfg_ref1         (cfg_word[9]),
      .cfg_ref_rate     (cfg_word[10]),
      .cfg_pwr0         (cfg_word[11]),
      .cfg_pwr1         (cfg_word[12]),
      .cfg_cal0         (cfg_word[13]),
      .cfg_cal1         (cfg_word[14]),
      .cfg_maint_win    (cfg_word[15]),
      .cfg_qos          (cfg_qos),
      .tset_active      (tset_active),
      .tset_swap        (tset_swap),
      .active_fsp       (active_fsp),
      .init_done        (init_done),
      .init_req         (init_req),
      .switch_req       (switch_req),
      .switch_target    (switch_target),
      .seq_ready        (seq_ready),
      .seq_busy         (seq_busy),
      .seq_swap         (seq_swap),
      .seq_swap_fsp     (seq_swap_fsp),
      .seq_init_done    (seq_init_done),
      .seq_switch_done  (seq_switch_done),
      .tset_target      (tset_target),
      .seq_mr_idx       (seq_mr_idx),
      .seq_mr_entry     (seq_mr_entry),
      .seq_mr_count     (seq_mr_count),
      .st_pstate        (st_pstate),
      .st_oos           (st_oos),
      .st_train_busy    (st_train_busy),
      .st_temp_code     (st_temp_code),
      .ev_oos           (ev_oos),
      .ev_temp_high     (ev_temp_high),
      .st_ref_unmet     (st_ref_unmet),
      .ev_ref_unmet     (ev_ref_unmet),
      .st_prog_unmet    (st_prog_unmet),
      .ev_prog_unmet    (ev_prog_unmet),
      .ev_train_done    (ev_train_done),
      .ev_decerr        (ev_decerr),
      .ev_slverr        (ev_slverr),
      .phy_cmd_valid    (phy_cmd_valid),
      .phy_cmd_op       (phy_cmd_op),
      .irq              (irq)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // Writable bits of each timing-set word, from the field table of the
  // timing-set layout. Words 16 to 31 are mode-register entries.
  localparam logic [31:0] TSET_WORD_MASK[32] = '{
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0FFF_0FFF,
      32'h0000_FFFF,
      32'h00FF_FFFF,
      32'h00FF_0FFF,
      32'h0FFF_0FFF,
      32'h000F_3F3F,
      32'h0000_0FFF,
      32'h0FFF_0FFF,
      32'h0000_0FFF,
      32'h0000_0000,
      32'h0000_001F,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF
  };
  localparam logic [31:0] CTRL_RW_MASK = 32'h0000_0FFE;

  // Fields and reset values of AMAP0 to MAINT_WIN, in address order
  localparam logic [31:0] CFG_FIELD_MASK[16] = '{
      32'h001F_1F1F,
      32'h1F1F_1F1F,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_3F3F,
      32'h3F3F_3F3F,
      32'h0000_0303,
      32'h0000_01FF,
      32'h0000_FFFF,
      32'h000F_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h00FF_FFFF
  };
  localparam logic [31:0] CFG_RESET_VALUE[16] = '{
      32'h0010_0A02,
      32'h0908_0706,
      32'h0000_0000,
      32'h0000_0000,
      32'h0800_2004,
      32'h200C_1020,
      32'h0000_0202,
      32'h0000_0140,
      32'h0000_2088,
      32'h0006_0010,
      32'h1112_4888,
      32'h1000_0040,
      32'hFFFF_FFFF,
      32'h0100_0400,
      32'h0100_0400,
      32'h0001_0101
  };
  localparam logic [31:0] QOS_RESET_VALUE = 32'h0200_1040;
  localparam logic [31:0] IRQ_BITS = 32'h0000_3FFF;

  typedef enum int {
    K_NONE,
    K_ID,
    K_CTRL,
    K_STATUS,
    K_FSW,
    K_COMMIT,
    K_IRQ_STATUS,
    K_IRQ_ENABLE,
    K_CNT_CTRL,
    K_CFG,
    K_TEMP,
    K_SWCYC,
    K_QOS,
    K_CNT,
    K_SHADOW,
    K_COMMITTED
  } kind_t;

  // Model state
  logic [31:0] m_ctrl;
  logic [31:0] m_cfg         [      16];
  logic [31:0] m_qos         [       4];
  logic [31:0] m_irq_status;
  logic [31:0] m_irq_enable;
  logic [31:0] m_shadow      [NUM_SETS] [32];
  logic [31:0] m_commit      [NUM_SETS] [32];
  logic [31:0] m_active      [      16];
  logic [ 3:0] m_held;
  logic [ 1:0] m_target;
  logic        m_switch_run;
  logic        m_init_done;
  logic        m_init_busy;
  logic [ 1:0] m_init_fsp;
  logic [ 1:0] m_active_fsp;
  logic [31:0] m_cnt         [  NUM_CH] [ 8];
  logic        m_dir_valid   [  NUM_CH];
  logic        m_dir_write   [  NUM_CH];
  int          m_switch_reqs;
  int          m_init_reqs;

  function automatic kind_t addr_kind(input logic [11:0] addr, output int idx);
    logic [11:0] a;
    a   = {addr[11:2], 2'b00};
    idx = 0;
    if (a >= 12'h400 && a < 12'h600) begin
      idx = (a - 12'h400) >> 2;
      return K_SHADOW;
    end
    if (a >= 12'h600 && a < 12'h800) begin
      idx = (a - 12'h600) >> 2;
      return K_COMMITTED;
    end
    if (a >= 12'h100 && a < 12'h100 + 12'h40 * NUM_CH && (a & 12'h03F) < 12'h020) begin
      idx = ((a - 12'h100) >> 6) * 8 + ((a & 12'h01F) >> 2);
      return K_CNT;
    end
    if (a >= 12'h020 && a <= 12'h05C) begin
      idx = (a - 12'h020) >> 2;
      return K_CFG;
    end
    if (a >= 12'h080 && a <= 12'h08C) begin
      idx = (a - 12'h080) >> 2;
      return K_QOS;
    end
    case (a)
      12'h000: return K_ID;
      12'h004: return K_CTRL;
      12'h008: return K_STATUS;
      12'h00C: return K_FSW;
      12'h010: return K_COMMIT;
      12'h014: return K_IRQ_STATUS;
      12'h018: return K_IRQ_ENABLE;
      12'h01C: return K_CNT_CTRL;
      12'h060: return K_TEMP;
      12'h064: return K_SWCYC;
      default: return K_NONE;
    endcase
  endfunction

  function automatic bit kind_ro(input kind_t k);
    return k inside {K_ID, K_STATUS, K_TEMP, K_SWCYC, K_CNT, K_COMMITTED};
  endfunction

  function automatic logic [31:0] strb_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [31:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  function automatic bit m_switch_busy();
    return m_switch_run || seq_busy;
  endfunction

  function automatic logic [31:0] m_status();
    logic [31:0] v;
    v = '0;
    v[0] = m_init_done;
    v[2:1] = m_active_fsp;
    v[3] = m_switch_busy();
    v[4] = |m_held;
    v[5] = m_init_busy;
    v[8+:NUM_CH*2] = st_pstate;
    v[12+:NUM_CH] = st_oos;
    v[14+:NUM_CH] = st_train_busy;
    v[16+:NUM_CH] = st_ref_unmet;
    v[18+:NUM_CH] = st_prog_unmet;
    return v;
  endfunction

  function automatic void m_read(input logic [11:0] addr, output logic [31:0] data, output bit err);
    int idx;
    kind_t k;
    k = addr_kind(addr, idx);
    data = '0;
    err = (k == K_NONE);
    case (k)
      K_ID:         data = 32'h4D44_4301;
      K_CTRL:       data = m_ctrl;
      K_STATUS:     data = m_status();
      K_FSW:        data = {23'd0, m_switch_busy(), 6'd0, m_target};
      K_COMMIT:     data = {28'd0, m_held};
      K_IRQ_STATUS: data = m_irq_status;
      K_IRQ_ENABLE: data = m_irq_enable;
      K_CFG:        data = m_cfg[idx];
      K_QOS:        data = m_qos[idx];
      K_TEMP:       data = {26'd0, st_temp_code};
      K_SWCYC:      data = {16'd0, m_switch_cyc_now};
      K_CNT:        data = m_cnt[idx/8][idx%8];
      K_SHADOW:     data = m_shadow[idx/32][idx%32];
      K_COMMITTED:  data = m_commit[idx/32][idx%32];
      default:      data = '0;
    endcase
  endfunction

  function automatic void m_commit_set(input int s);
    for (int w = 0; w < 32; w++) m_commit[s][w] = m_shadow[s][w];
  endfunction

  function automatic void m_load_active(input logic [1:0] s);
    for (int w = 0; w < 16; w++) m_active[w] = m_commit[s][w];
    m_active_fsp = s;
  endfunction

  // A write as seen when its access phase completes. Returns PSLVERR.
  function automatic bit m_write(input logic [11:0] addr, input logic [31:0] data,
                                 input logic [3:0] strb, input logic [2:0] prot);
    int idx;
    kind_t k;
    logic [31:0] bm;
    logic [31:0] ctrl_new;
    k  = addr_kind(addr, idx);
    bm = strb_mask(strb);
    if (k == K_NONE || kind_ro(k) || !prot[0]) return 1'b1;
    case (k)
      K_CTRL: begin
        ctrl_new = merge(m_ctrl, data, bm) & CTRL_RW_MASK;
        m_ctrl   = ctrl_new;
        if (strb[0] && data[0] && !m_init_busy && !m_init_done) begin
          m_init_fsp = ctrl_new[3:2];
          if (ctrl_new[1]) begin
            m_load_active(ctrl_new[3:2]);
            m_init_done = 1'b1;
            m_irq_status[IRQ_INIT_DONE] = 1'b1;
          end else begin
            m_init_busy = 1'b1;
            m_init_reqs++;
          end
        end
      end
      K_FSW: begin
        if (strb[0]) begin
          if (seq_ready && m_init_done && !m_switch_busy()) begin
            m_target = data[1:0];
            m_switch_run = 1'b1;
            m_switch_reqs++;
          end else begin
            m_irq_status[IRQ_SWITCH_REFUSED] = 1'b1;
          end
        end
      end
      K_COMMIT: begin
        if (strb[0]) begin
          for (int s = 0; s < NUM_SETS; s++) begin
            if (data[s]) begin
              if ((m_switch_busy() && m_target == s) || (m_init_busy && m_init_fsp == s))
                m_held[s] = 1'b1;
              else m_commit_set(s);
            end
          end
        end
      end
      K_IRQ_STATUS: m_irq_status &= ~(data & bm & IRQ_BITS);
      K_IRQ_ENABLE: m_irq_enable = merge(m_irq_enable, data, bm & IRQ_BITS);
      K_CNT_CTRL: begin
        if (strb[0] && data[0]) begin
          for (int c = 0; c < NUM_CH; c++) for (int i = 0; i < 8; i++) m_cnt[c][i] = '0;
        end
      end
      K_CFG: m_cfg[idx] = merge(m_cfg[idx], data, bm & CFG_FIELD_MASK[idx]);
      K_QOS: m_qos[idx] = merge(m_qos[idx], data, bm);
      K_SHADOW:
      m_shadow[idx/32][idx%32] = merge(m_shadow[idx/32][idx%32], data, bm & TSET_WORD_MASK[idx%32]);
      default: ;
    endcase
    return 1'b0;
  endfunction

  function automatic void m_reset();
    m_ctrl = '0;
    foreach (m_cfg[i]) m_cfg[i] = CFG_RESET_VALUE[i];
    foreach (m_qos[i]) m_qos[i] = QOS_RESET_VALUE;
    m_irq_status = '0;
    m_irq_enable = '0;
    for (int s = 0; s < NUM_SETS; s++) begin
      for (int w = 0; w < 32; w++) begin
        m_shadow[s][w] = '0;
        m_commit[s][w] = '0;
      end
    end
    foreach (m_active[i]) m_active[i] = '0;
    m_held = '0;
    m_target = '0;
    m_switch_run = 1'b0;
    m_init_done = 1'b0;
    m_init_busy = 1'b0;
    m_init_fsp = '0;
    m_active_fsp = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int i = 0; i < 8; i++) m_cnt[c][i] = '0;
      m_dir_valid[c] = 1'b0;
      m_dir_write[c] = 1'b0;
    end
  endfunction

  // Sequencer events as the model sees them
  function automatic void m_switch_done();
    m_switch_run = 1'b0;
    m_irq_status[IRQ_SWITCH_DONE] = 1'b1;
    for (int s = 0; s < NUM_SETS; s++) if (m_held[s]) m_commit_set(s);
    m_held = '0;
  endfunction

  function automatic void m_init_finish();
    m_init_busy = 1'b0;
    m_init_done = 1'b1;
    m_irq_status[IRQ_INIT_DONE] = 1'b1;
    for (int s = 0; s < NUM_SETS; s++) if (m_held[s]) m_commit_set(s);
    m_held = '0;
  endfunction

  // One cycle of the command bus
  function automatic void m_command(input int c, input logic valid, input logic [4:0] op);
    bit col;
    bit wr;
    if (!valid) return;
    col = op inside {MDC_OP_RD, MDC_OP_WR, MDC_OP_MWR};
    wr  = (op != MDC_OP_RD);
    if (op == MDC_OP_RD) m_cnt[c][0]++;
    if (op inside {MDC_OP_WR, MDC_OP_MWR}) m_cnt[c][1]++;
    if (op == MDC_OP_ACT) m_cnt[c][2]++;
    if (op inside {MDC_OP_PRE, MDC_OP_PREA}) m_cnt[c][3]++;
    if (op inside {MDC_OP_REFAB, MDC_OP_REFPB}) m_cnt[c][4]++;
    if (col && m_dir_valid[c] && (wr != m_dir_write[c])) m_cnt[c][5]++;
    if (op == MDC_OP_MWR) m_cnt[c][7]++;
    if (col) begin
      m_dir_valid[c] = 1'b1;
      m_dir_write[c] = wr;
    end
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================
  int checks;
  initial m_sw_loads = 0;

  task automatic check32(input string what, input logic [31:0] got, input logic [31:0] exp);
    checks++;
    if (got !== exp) $fatal(1, "%s: got %h, expected %h (cycle %0d)", what, got, exp, cycle);
  endtask

  task automatic check1(input string what, input logic got, input logic exp);
    checks++;
    if (got !== exp) $fatal(1, "%s: got %b, expected %b (cycle %0d)", what, got, exp, cycle);
  endtask

  // ==========================================================================
  // SWITCH_CYC model
  // ==========================================================================
  // Cycle by cycle, as the Interface Specification, section 13.3 counts: 0 in
  // the accepting access phase (the cycle before switch_req), loaded at the
  // edge that ends the first cycle with a command after the swap. Register
  // outputs are sampled at the falling edge and inputs at the rising edge.
  logic        m_sw_req_n;
  bit          m_sw_on;
  bit          m_sw_swapped;
  int          m_sw_count;
  logic [15:0] m_switch_cyc;
  logic [15:0] m_switch_cyc_now;
  int          m_sw_loads;

  always @(negedge clk) begin
    m_sw_req_n = rst_n && switch_req;
    m_switch_cyc_now = m_switch_cyc;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_sw_on = 1'b0;
      m_sw_swapped = 1'b0;
      m_sw_count = 0;
      m_switch_cyc = '0;
    end else begin
      if (m_sw_req_n) begin
        m_sw_on = 1'b1;
        m_sw_swapped = 1'b0;
        m_sw_count = 1;
      end
      if (m_sw_on && m_sw_swapped && (phy_cmd_valid != '0)) begin
        m_switch_cyc = 16'(m_sw_count);
        m_sw_on = 1'b0;
        m_sw_loads++;
      end else if (m_sw_on && seq_swap) begin
        m_sw_swapped = 1'b1;
      end
      if (m_sw_on && m_sw_count < 16'hFFFF) m_sw_count++;
    end
  end

  // Pulse monitors
  int switch_req_seen;
  int init_req_seen;
  logic [1:0] switch_req_target;

  // Outputs are sampled on the falling edge, so each pulse is seen once
  initial begin
    switch_req_seen = 0;
    init_req_seen = 0;
    switch_req_target = '0;
    forever begin
      @(negedge clk);
      if (rst_n && switch_req) begin
        switch_req_seen++;
        switch_req_target = switch_target;
      end
      if (rst_n && init_req) init_req_seen++;
    end
  end

  // ==========================================================================
  // APB master
  // ==========================================================================
  // Signals are driven on the falling edge. PREADY is sampled one time unit
  // later, after the combinational path from PENABLE has settled.
  bit back_to_back;
  int last_waits;
  bit xfer_aborted;

  task automatic apb_idle();
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_pstrb = '0;
  endtask

  task automatic apb_xfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, input logic [2:0] prot, output logic [31:0] rdata,
                          output bit err, input bit now = 1'b0);
    int waits;
    if (!now) @(negedge clk);
    xfer_aborted = 1'b0;
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = write ? wdata : $urandom;
    apb_pstrb = write ? strb : 4'b0000;
    apb_pprot = prot;
    @(negedge clk);
    apb_penable = 1'b1;
    waits = 0;
    #1;
    while (!apb_pready) begin
      if (!rst_n) begin
        xfer_aborted = 1'b1;
        apb_psel = 1'b0;
        apb_penable = 1'b0;
        return;
      end
      @(negedge clk);
      #1;
      waits++;
      if (waits > STALL_LIMIT) $fatal(1, "APB transfer to %h never completed", addr);
    end
    last_waits = waits;
    rdata = apb_prdata;
    err = apb_pslverr;
    @(posedge clk);
    if (!back_to_back) apb_idle();
  endtask

  // Write and read with model comparison
  task automatic wr(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb = 4'hF,
                    input logic [2:0] prot = 3'b001);
    logic [31:0] rdata;
    bit err;
    bit exp_err;
    apb_xfer(1'b1, addr, data, strb, prot, rdata, err);
    if (xfer_aborted) return;
    exp_err = m_write(addr, data, strb, prot);
    check1($sformatf("PSLVERR of write %h", addr), err, exp_err);
  endtask

  task automatic rd(input logic [11:0] addr, input logic [2:0] prot = 3'b001);
    logic [31:0] rdata;
    logic [31:0] exp;
    bit err;
    bit exp_err;
    apb_xfer(1'b0, addr, '0, 4'h0, prot, rdata, err);
    if (xfer_aborted) return;
    m_read(addr, exp, exp_err);
    check1($sformatf("PSLVERR of read %h", addr), err, exp_err);
    check32($sformatf("read %h", addr), rdata, exp);
  endtask

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  task automatic clear_inputs();
    seq_ready = 1'b1;
    seq_busy = 1'b0;
    seq_swap = 1'b0;
    seq_swap_fsp = '0;
    seq_init_done = 1'b0;
    seq_switch_done = 1'b0;
    seq_mr_idx = '0;
    st_pstate = '0;
    st_oos = '0;
    st_train_busy = '0;
    st_temp_code = '0;
    ev_oos = '0;
    ev_temp_high = '0;
    st_ref_unmet = '0;
    ev_ref_unmet = '0;
    st_prog_unmet = '0;
    ev_prog_unmet = '0;
    ev_train_done = '0;
    ev_decerr = 1'b0;
    ev_slverr = 1'b0;
    phy_cmd_valid = '0;
    phy_cmd_op = '0;
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    m_reset();
    repeat (cycles) @(negedge clk);
  endtask

  task automatic release_reset();
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // Compare every config output with the model
  task automatic check_cfg_outputs();
    check32("cfg_ctrl", cfg_ctrl, m_ctrl);
    for (int i = 0; i < 16; i++) check32($sformatf("cfg word %0d", i), cfg_word[i], m_cfg[i]);
    for (int p = 0; p < 4; p++) check32($sformatf("cfg_qos %0d", p), cfg_qos[32*p+:32], m_qos[p]);
  endtask

  task automatic check_active();
    for (int w = 0; w < 16; w++)
      check32($sformatf("tset_active word %0d", w), tset_active[32*w+:32], m_active[w]);
    check32("active_fsp", {30'd0, active_fsp}, {30'd0, m_active_fsp});
    check1("init_done", init_done, m_init_done);
  endtask

  task automatic check_target();
    for (int w = 0; w < 16; w++)
      check32($sformatf("tset_target word %0d", w), tset_target[32*w+:32], m_commit[m_target][w]);
    check32("switch_target", {30'd0, switch_target}, {30'd0, m_target});
  endtask

  // Each channel reads its own entry
  task automatic check_mr_table(input int s);
    for (int e = 0; e < 16; e++) begin
      for (int c = 0; c < NUM_CH; c++) seq_mr_idx[4*c+:4] = 4'((e + 5 * c) % 16);
      #1;
      for (int c = 0; c < NUM_CH; c++)
        check32($sformatf("seq_mr_entry %0d of set %0d, ch%0d", (e + 5 * c) % 16, s, c),
                {16'd0, seq_mr_entry[16*c+:16]}, m_commit[s][16+(e+5*c)%16]);
    end
    check32("seq_mr_count", {27'd0, seq_mr_count}, m_commit[s][15] & 32'h1F);
  endtask

  task automatic check_irq();
    check1("irq", irq, |(m_irq_status & m_irq_enable));
  endtask

  task automatic check_pulses();
    check32("switch_req pulses", switch_req_seen, m_switch_reqs);
    check32("init_req pulses", init_req_seen, m_init_reqs);
  endtask

  // Random contents for one shadow set
  task automatic fill_shadow(input int s);
    for (int w = 0; w < 32; w++) wr(12'h400 + 12'h80 * s + 4 * w, $urandom);
  endtask

  task automatic read_set(input int s);
    for (int w = 0; w < 32; w++) begin
      rd(12'h400 + 12'h80 * s + 4 * w);
      rd(12'h600 + 12'h80 * s + 4 * w);
    end
  endtask

  // Skip-init load of a boot set, with tset_swap timing
  task automatic skip_init(input logic [1:0] fsp);
    // wr returns on the falling edge after the access completes
    wr(REG_CTRL, 32'h3 | (32'(fsp) << 2), 4'h1);
    check1("tset_swap after skip-init", tset_swap, 1'b1);
    check_active();
    @(negedge clk);
    check1("tset_swap one cycle", tset_swap, 1'b0);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic test_reset_values();
    logic [31:0] rdata;
    bit err;
    for (int a = 0; a < 4096; a += 4) rd(a[11:0]);
    check_cfg_outputs();
    check_active();
    for (int w = 0; w < 16; w++) check32("tset_target at reset", tset_target[32*w+:32], '0);
    check1("irq at reset", irq, 1'b0);
    check1("tset_swap at reset", tset_swap, 1'b0);
    // Unaligned addresses select the word they fall in
    apb_xfer(1'b0, 12'h002, '0, 4'h0, 3'b001, rdata, err);
    check32("unaligned ID read", rdata, 32'h4D44_4301);
    check1("unaligned ID error", err, 1'b0);
  endtask

  task automatic test_rw_fields();
    logic [11:0] rw_addrs[$];
    rw_addrs.push_back(REG_CTRL);
    rw_addrs.push_back(REG_IRQ_ENABLE);
    for (int i = 0; i < 16; i++) rw_addrs.push_back(REG_AMAP0 + 4 * i);
    for (int i = 0; i < 4; i++) rw_addrs.push_back(REG_QOS_P0 + 4 * i);
    for (int i = 0; i < 128; i++) rw_addrs.push_back(REG_TSET_SHADOW + 4 * i);
    foreach (rw_addrs[i]) begin
      // INIT_START stays clear here, the initialization tests use it
      logic [31:0] ones;
      ones = (rw_addrs[i] == REG_CTRL) ? 32'hFFFF_FFFE : 32'hFFFF_FFFF;
      wr(rw_addrs[i], ones);
      rd(rw_addrs[i]);
      for (int b = 0; b < 4; b++) begin
        wr(rw_addrs[i], 32'h0, 4'(1 << b));
        rd(rw_addrs[i]);
      end
      wr(rw_addrs[i], $urandom & ones, 4'($urandom));
      rd(rw_addrs[i]);
    end
    check_cfg_outputs();
  endtask

  task automatic test_slverr();
    logic [11:0] bad[$];
    logic [11:0] ro [$];
    bad = '{
        12'h068,
        12'h07C,
        12'h090,
        12'h0FC,
        12'h120,
        12'h13C,
        12'h160,
        12'h180,
        12'h3FC,
        12'h800,
        12'hABC,
        12'hFFC
    };
    ro = '{
        REG_ID,
        REG_STATUS,
        REG_TEMP_STATUS,
        REG_SWITCH_CYC,
        12'h100,
        12'h11C,
        12'h140,
        12'h15C,
        12'h600,
        12'h67C,
        12'h700,
        12'h7FC
    };
    foreach (bad[i]) begin
      wr(bad[i], $urandom);
      rd(bad[i]);
    end
    foreach (ro[i]) begin
      wr(ro[i], 32'hFFFF_FFFF);
      rd(ro[i]);
    end
    // Unprivileged writes are refused, unprivileged reads are served
    wr(REG_AMAP0, 32'h1234_5678, 4'hF, 3'b000);
    wr(REG_IRQ_ENABLE, 32'h3FF, 4'hF, 3'b010);
    wr(REG_TSET_SHADOW + 12'h84, 32'hFFFF_FFFF, 4'hF, 3'b110);
    wr(REG_COMMIT, 32'hF, 4'hF, 3'b000);
    wr(REG_CTRL, 32'h3, 4'hF, 3'b000);
    rd(REG_AMAP0, 3'b000);
    rd(REG_IRQ_ENABLE, 3'b000);
    rd(REG_TSET_SHADOW + 12'h84, 3'b010);
    rd(REG_TSET_COMMIT + 12'h84, 3'b000);
    check_active();
    check_cfg_outputs();
  endtask

  task automatic test_commit();
    for (int s = 0; s < NUM_SETS; s++) fill_shadow(s);
    for (int s = 0; s < NUM_SETS; s++) read_set(s);
    wr(REG_COMMIT, 32'h5);
    for (int s = 0; s < NUM_SETS; s++) read_set(s);
    wr(REG_COMMIT, 32'hA, 4'h2);
    read_set(1);
    wr(REG_COMMIT, 32'hA);
    for (int s = 0; s < NUM_SETS; s++) read_set(s);
    fill_shadow(2);
    read_set(2);
  endtask

  task automatic test_init_skip();
    // Before initialization every switch request is refused
    wr(REG_FSP_SWITCH, 32'h1);
    rd(REG_IRQ_STATUS);
    skip_init(2'd2);
    rd(REG_STATUS);
    rd(REG_CTRL);
    rd(REG_IRQ_STATUS);
    check_pulses();
    // A second start after initialization has no effect
    wr(REG_CTRL, 32'h1 | (32'd1 << 2), 4'h1);
    check1("no swap on a second start", tset_swap, 1'b0);
    check_active();
    check_pulses();
    // A commit of the active set leaves the active copy alone
    fill_shadow(2);
    wr(REG_COMMIT, 32'h4);
    read_set(2);
    check_active();
  endtask

  task automatic test_init_sequencer();
    logic [11:0] stall_addr;
    logic [31:0] stall_data;
    int hold_cycles;
    fill_shadow(3);
    wr(REG_COMMIT, 32'h8);
    wr(REG_CTRL, 32'h1 | (32'd3 << 2), 4'h1);
    check_pulses();
    rd(REG_STATUS);
    check_mr_table(3);
    // Switch requests are refused while initialization runs
    wr(REG_FSP_SWITCH, 32'h2);
    rd(REG_IRQ_STATUS);
    // A commit of another set is applied at once, one of the boot set is held
    fill_shadow(1);
    fill_shadow(3);
    wr(REG_COMMIT, 32'hA);
    read_set(1);
    read_set(3);
    rd(REG_COMMIT);
    rd(REG_STATUS);
    check_mr_table(3);
    @(negedge clk);
    seq_swap = 1'b1;
    seq_swap_fsp = 2'd3;
    @(negedge clk);
    seq_swap = 1'b0;
    m_load_active(2'd3);
    check1("tset_swap after seq_swap", tset_swap, 1'b1);
    check_active();
    // A shadow write to the boot set waits for the end of initialization
    stall_addr  = 12'h400 + 12'h80 * 3 + 4 * ($urandom % 32);
    stall_data  = $urandom;
    hold_cycles = 3 + $urandom % 10;
    fork
      begin
        logic [31:0] rdata;
        bit err;
        apb_xfer(1'b1, stall_addr, stall_data, 4'hF, 3'b001, rdata, err);
        check1("stalled write error", err, 1'b0);
      end
      begin
        wait_cycles(hold_cycles);
        check1("pready held low in initialization", apb_pready, 1'b0);
        seq_init_done = 1'b1;
        @(negedge clk);
        seq_init_done = 1'b0;
      end
    join
    check32("wait states of the stalled write", last_waits, hold_cycles - 1);
    m_init_finish();
    void'(m_write(stall_addr, stall_data, 4'hF, 3'b001));
    rd(REG_STATUS);
    rd(REG_COMMIT);
    rd(REG_IRQ_STATUS);
    read_set(3);
    check_active();
  endtask

  task automatic test_switch_refused();
    int requests_before;
    requests_before = m_switch_reqs;
    seq_ready = 1'b0;
    wr(REG_FSP_SWITCH, 32'h1);
    rd(REG_IRQ_STATUS);
    wr(REG_IRQ_STATUS, 32'h2);
    rd(REG_IRQ_STATUS);
    seq_ready = 1'b1;
    seq_busy  = 1'b1;
    wr(REG_FSP_SWITCH, 32'h2);
    rd(REG_FSP_SWITCH);
    rd(REG_STATUS);
    rd(REG_IRQ_STATUS);
    seq_busy = 1'b0;
    wr(REG_IRQ_STATUS, 32'h2);
    // A write without the target byte is no request
    wr(REG_FSP_SWITCH, 32'h3, 4'hE);
    rd(REG_IRQ_STATUS);
    rd(REG_FSP_SWITCH);
    wait_cycles(2);
    check_pulses();
    check32("no accepted request", m_switch_reqs, requests_before);
  endtask

  // Commit held across a switch, with the stalled shadow write
  task automatic test_commit_held(input logic [1:0] target);
    logic [1:0] other;
    logic [11:0] stall_addr;
    logic [31:0] stall_data;
    int hold_cycles;
    other = target + 2'd1;
    fill_shadow(target);
    wr(REG_COMMIT, 32'(1 << target));
    wr(REG_FSP_SWITCH, 32'(target));
    wait_cycles(2);
    check_pulses();
    check32("switch_req target", {30'd0, switch_req_target}, {30'd0, target});
    check_target();
    check_mr_table(target);
    rd(REG_FSP_SWITCH);
    rd(REG_STATUS);
    seq_busy = 1'b1;
    // A second request during the switch is refused
    wr(REG_FSP_SWITCH, 32'(other));
    rd(REG_IRQ_STATUS);
    rd(REG_FSP_SWITCH);
    check_pulses();
    // New shadow values, then a commit of the target and one other set
    fill_shadow(target);
    fill_shadow(other);
    wr(REG_COMMIT, 32'(1 << target) | 32'(1 << other));
    rd(REG_COMMIT);
    rd(REG_STATUS);
    read_set(target);
    read_set(other);
    check_target();
    // A write to another set's shadow is not stalled
    wr(12'h400 + 12'h80 * other, $urandom);
    check32("wait states outside the held set", last_waits, 0);
    // The stalled write completes only after the switch has finished
    stall_addr  = 12'h400 + 12'h80 * target + 4 * ($urandom % 32);
    stall_data  = $urandom;
    hold_cycles = 5 + $urandom % 20;
    fork
      begin
        logic [31:0] rdata;
        bit err;
        apb_xfer(1'b1, stall_addr, stall_data, 4'hF, 3'b001, rdata, err);
        check1("stalled write error", err, 1'b0);
      end
      begin
        wait_cycles(hold_cycles);
        check1("pready held low", apb_pready, 1'b0);
        check1("stall in access phase", apb_psel & apb_penable, 1'b1);
        seq_switch_done = 1'b1;
        seq_busy = 1'b0;
        @(negedge clk);
        seq_switch_done = 1'b0;
      end
    join
    // The write completes in the cycle after seq_switch_done
    check32("wait states of the stalled write", last_waits, hold_cycles - 1);
    m_switch_done();
    void'(m_write(stall_addr, stall_data, 4'hF, 3'b001));
    rd(REG_COMMIT);
    rd(REG_STATUS);
    rd(REG_IRQ_STATUS);
    read_set(target);
    read_set(other);
    check_target();
    // The sequencer loads the new set
    pulse_swap(target);
    check1("tset_swap after seq_swap", tset_swap, 1'b1);
    check_active();
    @(negedge clk);
    check1("tset_swap one cycle", tset_swap, 1'b0);
    wr(REG_IRQ_STATUS, IRQ_BITS);
  endtask

  // One cycle with a command on a random channel
  task automatic pulse_command();
    int c;
    c = $urandom % NUM_CH;
    @(negedge clk);
    phy_cmd_valid[c] = 1'b1;
    phy_cmd_op[5*c+:5] = MDC_OP_ACT;
    m_command(c, 1'b1, MDC_OP_ACT);
    @(negedge clk);
    phy_cmd_valid = '0;
  endtask

  task automatic pulse_swap(input logic [1:0] target);
    @(negedge clk);
    seq_swap = 1'b1;
    seq_swap_fsp = target;
    @(negedge clk);
    seq_swap = 1'b0;
    m_load_active(target);
  endtask

  task automatic finish_switch();
    @(negedge clk);
    seq_switch_done = 1'b1;
    seq_busy = 1'b0;
    @(negedge clk);
    seq_switch_done = 1'b0;
    m_switch_done();
  endtask

  // SWITCH_CYC: a command before the swap does not end the count, the count
  // can end after the switch has finished, a switch accepted before the
  // first command restarts it, and it saturates.
  task automatic test_switch_cycles();
    int loads_before;
    int long_wait;
    loads_before = m_sw_loads;
    for (int k = 0; k < 8; k++) begin
      logic [1:0] target;
      target = 2'($urandom);
      long_wait = (k == 6) ? 66_000 : $urandom_range(0, 40);
      wr(REG_FSP_SWITCH, 32'(target));
      seq_busy = 1'b1;
      rd(REG_SWITCH_CYC);
      wait_cycles(long_wait);
      if (k % 2 == 0) pulse_command();
      rd(REG_SWITCH_CYC);
      pulse_swap(target);
      wait_cycles($urandom_range(0, 20));
      if (k % 3 == 0) begin
        pulse_command();
        rd(REG_SWITCH_CYC);
        if (k == 6) check1("SWITCH_CYC saturated", m_switch_cyc_now == 16'hFFFF, 1'b1);
        finish_switch();
      end else begin
        finish_switch();
        rd(REG_SWITCH_CYC);
        // Restart: the next switch is accepted before any command
        if (k % 3 == 1) continue;
        wait_cycles($urandom_range(0, 10));
        pulse_command();
      end
      rd(REG_SWITCH_CYC);
      wait_cycles(2);
      rd(REG_SWITCH_CYC);
    end
    check1("SWITCH_CYC loaded by the directed switches", m_sw_loads > loads_before + 3, 1'b1);
  endtask

  task automatic test_swap_all();
    for (int s = 0; s < NUM_SETS; s++) begin
      @(negedge clk);
      seq_swap = 1'b1;
      seq_swap_fsp = s[1:0];
      @(negedge clk);
      seq_swap = 1'b0;
      m_load_active(s[1:0]);
      check1("tset_swap", tset_swap, 1'b1);
      check_active();
    end
    // Back-to-back swaps
    @(negedge clk);
    seq_swap = 1'b1;
    seq_swap_fsp = 2'd1;
    @(negedge clk);
    seq_swap_fsp = 2'd2;
    m_load_active(2'd1);
    check_active();
    @(negedge clk);
    seq_swap = 1'b0;
    m_load_active(2'd2);
    check_active();
    check1("tset_swap second", tset_swap, 1'b1);
    rd(REG_STATUS);
  endtask

  task automatic pulse_events(input logic [NUM_CH-1:0] oos, input logic [NUM_CH-1:0] temp,
                              input logic [NUM_CH-1:0] train, input logic decerr,
                              input logic slverr);
    @(negedge clk);
    ev_oos = oos;
    ev_temp_high = temp;
    ev_train_done = train;
    ev_decerr = decerr;
    ev_slverr = slverr;
    @(negedge clk);
    ev_oos = '0;
    ev_temp_high = '0;
    ev_train_done = '0;
    ev_decerr = 1'b0;
    ev_slverr = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (oos[c]) begin
        m_irq_status[IRQ_OOS_CH0+c] = 1'b1;
        m_cnt[c][6]++;
      end
      if (temp[c]) m_irq_status[IRQ_TEMP_CH0+c] = 1'b1;
    end
    if (|train) m_irq_status[IRQ_TRAIN_DONE] = 1'b1;
    if (decerr) m_irq_status[IRQ_DECERR] = 1'b1;
    if (slverr) m_irq_status[IRQ_SLVERR] = 1'b1;
  endtask

  task automatic pulse_ref_unmet(input logic [NUM_CH-1:0] unmet);
    @(negedge clk);
    ev_ref_unmet = unmet;
    @(negedge clk);
    ev_ref_unmet = '0;
    for (int c = 0; c < NUM_CH; c++) if (unmet[c]) m_irq_status[IRQ_REF_UNMET_CH0+c] = 1'b1;
  endtask

  task automatic pulse_prog_unmet(input logic [NUM_CH-1:0] unmet);
    @(negedge clk);
    ev_prog_unmet = unmet;
    @(negedge clk);
    ev_prog_unmet = '0;
    for (int c = 0; c < NUM_CH; c++) if (unmet[c]) m_irq_status[IRQ_PROG_UNMET_CH0+c] = 1'b1;
  endtask

  task automatic test_interrupts();
    wr(REG_IRQ_STATUS, IRQ_BITS);
    wr(REG_IRQ_ENABLE, 32'h0);
    rd(REG_IRQ_STATUS);
    check_irq();
    pulse_events(2'b01, 2'b00, 2'b00, 1'b0, 1'b0);
    rd(REG_IRQ_STATUS);
    check_irq();
    wr(REG_IRQ_ENABLE, 32'(1 << IRQ_OOS_CH1));
    check_irq();
    wr(REG_IRQ_ENABLE, 32'(1 << IRQ_OOS_CH0));
    @(negedge clk);
    check_irq();
    check1("irq raised", irq, 1'b1);
    wr(REG_IRQ_STATUS, 32'(1 << IRQ_OOS_CH0), 4'h2);
    rd(REG_IRQ_STATUS);
    check_irq();
    wr(REG_IRQ_STATUS, 32'(1 << IRQ_OOS_CH0));
    rd(REG_IRQ_STATUS);
    check_irq();
    check1("irq cleared", irq, 1'b0);
    pulse_events(2'b10, 2'b11, 2'b10, 1'b1, 1'b1);
    pulse_ref_unmet(2'b01);
    rd(REG_IRQ_STATUS);
    check_irq();
    pulse_ref_unmet(2'b10);
    rd(REG_IRQ_STATUS);
    check_irq();
    wr(REG_IRQ_STATUS, 32'h0FFF);
    rd(REG_IRQ_STATUS);
    pulse_prog_unmet(2'b10);
    rd(REG_IRQ_STATUS);
    wr(REG_IRQ_ENABLE, 32'(1 << IRQ_PROG_UNMET_CH0));
    check_irq();
    check1("irq off for the other channel's bit", irq, 1'b0);
    pulse_prog_unmet(2'b01);
    rd(REG_IRQ_STATUS);
    check_irq();
    check1("irq raised by PROG_UNMET_CH0", irq, 1'b1);
    wr(REG_IRQ_STATUS, 32'(1 << IRQ_PROG_UNMET_CH0), 4'h1);
    rd(REG_IRQ_STATUS);
    check_irq();
    wr(REG_IRQ_STATUS, 32'(1 << IRQ_PROG_UNMET_CH1), 4'h2);
    rd(REG_IRQ_STATUS);
    check_irq();
    pulse_ref_unmet(2'b11);
    pulse_prog_unmet(2'b11);
    wr(REG_IRQ_ENABLE, IRQ_BITS);
    check_irq();
    wr(REG_IRQ_STATUS, 32'(1 << IRQ_TRAIN_DONE), 4'h2);
    rd(REG_IRQ_STATUS);
    wr(REG_IRQ_STATUS, 32'h0FF, 4'h1);
    rd(REG_IRQ_STATUS);
    check_irq();
    wr(REG_IRQ_STATUS, IRQ_BITS);
    rd(REG_IRQ_STATUS);
    check_irq();
    for (int c = 0; c < NUM_CH; c++) rd(12'h100 + 12'h40 * c + CNT_OOS);
    // An event in the cycle of its W1C write stays set
    pulse_events(2'b00, 2'b00, 2'b00, 1'b1, 1'b0);
    fork
      wr(REG_IRQ_STATUS, 32'(1 << IRQ_DECERR));
      begin
        @(negedge clk);
        @(negedge clk);
        ev_decerr = 1'b1;
        @(negedge clk);
        ev_decerr = 1'b0;
      end
    join
    m_irq_status[IRQ_DECERR] = 1'b1;
    rd(REG_IRQ_STATUS);
    check_irq();
    wr(REG_IRQ_STATUS, IRQ_BITS);
    wr(REG_IRQ_ENABLE, 32'h0);
  endtask

  task automatic test_counters(input int cycles);
    logic [4:0] ops[$];
    ops = '{
        MDC_OP_NOP,
        MDC_OP_ACT,
        MDC_OP_RD,
        MDC_OP_WR,
        MDC_OP_MWR,
        MDC_OP_PRE,
        MDC_OP_PREA,
        MDC_OP_REFAB,
        MDC_OP_REFPB,
        MDC_OP_MRW,
        MDC_OP_MRR,
        MDC_OP_PDE,
        MDC_OP_ZQS
    };
    wr(REG_CNT_CTRL, 32'h1);
    for (int c = 0; c < NUM_CH; c++) for (int i = 0; i < 8; i++) rd(12'h100 + 12'h40 * c + 4 * i);
    @(negedge clk);
    for (int n = 0; n < cycles; n++) begin
      for (int c = 0; c < NUM_CH; c++) begin
        phy_cmd_valid[c] = ($urandom % 4) != 0;
        phy_cmd_op[5*c+:5] = ops[$urandom%ops.size()];
        ev_oos[c] = ($urandom % 16) == 0;
        m_command(c, phy_cmd_valid[c], phy_cmd_op[5*c+:5]);
        if (ev_oos[c]) begin
          m_cnt[c][6]++;
          m_irq_status[IRQ_OOS_CH0+c] = 1'b1;
        end
      end
      @(negedge clk);
    end
    phy_cmd_valid = '0;
    ev_oos = '0;
    wait_cycles(3);
    for (int c = 0; c < NUM_CH; c++) for (int i = 0; i < 8; i++) rd(12'h100 + 12'h40 * c + 4 * i);
    rd(REG_IRQ_STATUS);
    wr(REG_CNT_CTRL, 32'h0);
    rd(12'h100);
    wr(REG_CNT_CTRL, 32'h1, 4'h2);
    rd(12'h104);
    rd(REG_CNT_CTRL);
    wr(REG_CNT_CTRL, 32'h1);
    for (int c = 0; c < NUM_CH; c++) for (int i = 0; i < 8; i++) rd(12'h100 + 12'h40 * c + 4 * i);
    // Commands up to the cycle of a clearing write are dropped, later ones count
    fork
      wr(REG_CNT_CTRL, 32'h1);
      begin
        @(negedge clk);
        phy_cmd_valid = '1;
        phy_cmd_op = {NUM_CH{MDC_OP_ACT}};
        @(negedge clk);
        phy_cmd_op = {NUM_CH{MDC_OP_RD}};
        @(negedge clk);
        phy_cmd_op = {NUM_CH{MDC_OP_PRE}};
        @(negedge clk);
        phy_cmd_valid = '0;
      end
    join
    for (int c = 0; c < NUM_CH; c++) begin
      m_command(c, 1'b1, MDC_OP_ACT);
      m_command(c, 1'b1, MDC_OP_RD);
      for (int i = 0; i < 8; i++) m_cnt[c][i] = '0;
      m_command(c, 1'b1, MDC_OP_PRE);
    end
    wait_cycles(3);
    for (int c = 0; c < NUM_CH; c++) for (int i = 0; i < 8; i++) rd(12'h100 + 12'h40 * c + 4 * i);
    wr(REG_IRQ_STATUS, IRQ_BITS);
  endtask

  // Random traffic on the seed, with switches and stalled writes
  task automatic test_random(input int ops);
    logic [11:0] addr;
    int op;
    for (int n = 0; n < ops; n++) begin
      back_to_back = ($urandom % 3) == 0;
      op = $urandom % 100;
      addr = 12'($urandom);
      if (op < 20) begin
        // The held set is the only stalled one, so step to the next set
        addr = REG_TSET_SHADOW + 4 * ($urandom % 128);
        if (m_held[addr[8:7]]) addr[8:7] = addr[8:7] + 2'd1;
        wr(addr, $urandom, 4'($urandom), {2'($urandom), ($urandom % 8) != 0});
      end else if (op < 32) begin
        addr = REG_AMAP0 + 4 * ($urandom % 16);
        wr(addr, $urandom, 4'($urandom), {2'($urandom), ($urandom % 8) != 0});
      end else if (op < 36) begin
        wr(REG_QOS_P0 + 4 * ($urandom % 4), $urandom, 4'($urandom));
      end else if (op < 40) begin
        wr(REG_IRQ_ENABLE, $urandom, 4'($urandom));
      end else if (op < 45) begin
        wr(REG_COMMIT, $urandom, 4'($urandom));
      end else if (op < 70) begin
        rd(addr, 3'($urandom));
      end else if (op < 78) begin
        rd(REG_TSET_COMMIT + 4 * ($urandom % 128));
      end else if (op < 82) begin
        if (addr >= REG_TSET_SHADOW && addr < REG_TSET_COMMIT && m_held[addr[8:7]]) continue;
        wr(addr, $urandom, 4'($urandom), 3'($urandom));
      end else if (op < 85) begin
        if (!m_switch_busy()) begin
          wr(REG_FSP_SWITCH, $urandom % 4);
          if (m_switch_run) begin
            apb_idle();
            seq_busy = 1'b1;
          end
        end
      end else if (op < 88) begin
        if (m_switch_run && m_held == 0) begin
          apb_idle();
          seq_switch_done = 1'b1;
          seq_busy = 1'b0;
          @(negedge clk);
          seq_switch_done = 1'b0;
          m_switch_done();
        end
      end else if (op < 90) begin
        if (m_switch_run && m_held != 0) begin
          logic [31:0] data;
          int hold_cycles;
          addr = REG_TSET_SHADOW + 12'h80 * m_target + 4 * ($urandom % 32);
          data = $urandom;
          hold_cycles = 1 + $urandom % 6;
          apb_idle();
          fork
            begin
              logic [31:0] rdata;
              bit err;
              apb_xfer(1'b1, addr, data, 4'hF, 3'b001, rdata, err);
              check1("stalled write error", err, 1'b0);
            end
            begin
              wait_cycles(hold_cycles);
              seq_switch_done = 1'b1;
              seq_busy = 1'b0;
              @(negedge clk);
              seq_switch_done = 1'b0;
            end
          join
          m_switch_done();
          void'(m_write(addr, data, 4'hF, 3'b001));
        end
      end else if (op < 92) begin
        wr(REG_IRQ_STATUS, $urandom, 4'($urandom));
      end else if (op < 95) begin
        rd(REG_STATUS);
        rd(REG_FSP_SWITCH);
        rd(REG_COMMIT);
      end else begin
        apb_idle();
        seq_swap = 1'b1;
        seq_swap_fsp = 2'($urandom);
        @(negedge clk);
        seq_swap = 1'b0;
        m_load_active(seq_swap_fsp);
        check_active();
      end
      if (n % 64 == 0) begin
        apb_idle();
        check_cfg_outputs();
        check_irq();
        check_pulses();
        if (m_switch_run) check_target();
      end
    end
    back_to_back = 1'b0;
    apb_idle();
    if (m_switch_run) begin
      seq_switch_done = 1'b1;
      seq_busy = 1'b0;
      @(negedge clk);
      seq_switch_done = 1'b0;
      m_switch_done();
    end
    for (int s = 0; s < NUM_SETS; s++) read_set(s);
    for (int a = 0; a < 12'h100; a += 4) rd(a[11:0]);
    check_cfg_outputs();
  endtask

  // Reset with a transfer in flight, then an access in the first cycle after
  task automatic test_reset_mid_traffic();
    logic [31:0] rdata;
    bit err;
    fork
      begin
        for (int n = 0; n < 40; n++) begin
          wr(REG_AMAP0 + 4 * ($urandom % 16), $urandom);
          if (xfer_aborted) break;
          wr(REG_TSET_SHADOW + 4 * ($urandom % 128), $urandom);
          if (xfer_aborted) break;
        end
      end
      begin
        #(CLK_HALF * 2 * (20 + $urandom % 40) + 3);
        rst_n = 1'b0;
      end
    join_any
    wait (!rst_n);
    #1;
    check1("pready low in reset", apb_pready, 1'b0);
    disable fork;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    clear_inputs();
    m_reset();
    apb_psel = 1'b1;
    apb_penable = 1'b1;
    wait_cycles(3);
    check1("pready low in reset with a transfer driven", apb_pready, 1'b0);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    // Setup phase in the first cycle after reset
    apb_xfer(1'b1, REG_AMAP1, 32'hCAFE_F00D, 4'hF, 3'b001, rdata, err, 1'b1);
    check1("first write after reset", err, 1'b0);
    void'(m_write(REG_AMAP1, 32'hCAFE_F00D, 4'hF, 3'b001));
    rd(REG_AMAP1);
    for (int a = 0; a < 12'h100; a += 4) rd(a[11:0]);
    read_set(0);
    read_set(3);
    check_cfg_outputs();
    check_active();
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks = 0;
    m_switch_reqs = 0;
    m_init_reqs = 0;
    back_to_back = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    clear_inputs();
    do_reset(5);

    // Access in the first cycle after the power-on reset
    begin
      logic [31:0] rdata;
      bit err;
      @(negedge clk);
      rst_n = 1'b1;
      apb_xfer(1'b0, REG_ID, '0, 4'h0, 3'b001, rdata, err, 1'b1);
      check32("ID in the first cycle after reset", rdata, 32'h4D44_4301);
      check1("ID error", err, 1'b0);
    end

    st_pstate = 4'($urandom);
    st_oos = 2'($urandom);
    st_train_busy = 2'($urandom);
    st_ref_unmet = 2'($urandom);
    st_prog_unmet = 2'($urandom);
    st_temp_code = 6'($urandom);

    test_reset_values();
    $display("reset values done, %0d checks", checks);
    test_rw_fields();
    test_slverr();
    $display("field and error tests done, %0d checks", checks);
    test_commit();
    test_init_skip();
    $display("commit and skip-init tests done, %0d checks", checks);
    test_switch_refused();
    test_commit_held(2'($urandom));
    test_commit_held(2'($urandom));
    test_swap_all();
    test_switch_cycles();
    $display("switch and hold tests done, %0d checks", checks);
    test_interrupts();
    test_counters(2000);
    $display("interrupt and counter tests done, %0d checks", checks);
    test_random(RANDOM_OPS);
    $display("random traffic done, %0d checks", checks);
    test_reset_mid_traffic();
    test_init_sequencer();
    test_switch_refused();
    test_commit_held(2'($urandom));
    test_random(RANDOM_OPS / 4);
    check_pulses();
    $display("PASS tb_regs seed %0d, %0d checks, %0d cycles", seed, checks, cycle);
    $finish;
  end

endmodule
