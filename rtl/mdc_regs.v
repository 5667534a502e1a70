// ============================================================================
// mdc_regs.v : APB4 register block, timing sets and counters
// ============================================================================

// The port list is declared in the body so that the widths can use the
// localparams of the include files.
module mdc_regs #(
    parameter NUM_CH = 2
) (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    cfg_ctrl,
    cfg_amap0,
    cfg_amap1,
    cfg_amap_xor01,
    cfg_amap_xor23,
    cfg_txq,
    cfg_sched0,
    cfg_sched1,
    cfg_phy,
    cfg_ref0,
    cfg_ref1,
    cfg_ref_rate,
    cfg_pwr0,
    cfg_pwr1,
    cfg_cal0,
    cfg_cal1,
    cfg_maint_win,
    cfg_qos,
    tset_active,
    tset_swap,
    active_fsp,
    init_done,
    init_req,
    switch_req,
    switch_target,
    seq_ready,
    seq_busy,
    seq_swap,
    seq_swap_fsp,
    seq_init_done,
    seq_switch_done,
    tset_target,
    seq_mr_idx,
    seq_mr_entry,
    seq_mr_count,
    st_pstate,
    st_oos,
    st_train_busy,
    st_ref_unmet,
    st_prog_unmet,
    st_temp_code,
    ev_oos,
    ev_temp_high,
    ev_ref_unmet,
    ev_prog_unmet,
    ev_train_done,
    ev_decerr,
    ev_slverr,
    phy_cmd_valid,
    phy_cmd_op,
    irq
);

  `include "mdc_defs.vh"
  `include "mdc_tset.vh"
  `include "mdc_regmap.vh"

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam WORD_W = 32;
  localparam NUM_SETS = MDC_NUM_FSP;
  localparam MR_ENTRY_W = TS_MR_ADDR_LSB + TS_MR_ADDR_W;
  localparam CFG_WORDS = 16;
  localparam QOS_WORDS = MDC_NUM_PORTS;
  localparam QOS_W = QOS_WORDS * WORD_W;
  localparam CNT_W = 32;
  localparam TEMP_W = 3;
  localparam PSTATE_W = 2;
  localparam WORD_IDX_W = $clog2(TSET_WORDS);
  localparam CNT_STRIDE_SHIFT = $clog2(REG_CNT_STRIDE);
  localparam CNT_CH_W = MDC_APB_ADDR_W - 2 - CNT_STRIDE_SHIFT;
  localparam CNT_SEL_W = $clog2(CNT_NUM);

  // Writable bits and reset values of the global registers
  localparam [WORD_W-1:0] CTRL_MASK = 32'h0000_0FFE;
  localparam [WORD_W-1:0] CTRL_RESET = 32'h0000_0000;
  localparam [IRQ_W-1:0] IRQ_MASK = {IRQ_W{1'b1}};

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [MDC_APB_ADDR_W-1:0] apb_paddr;
  input wire [WORD_W-1:0] apb_pwdata;
  input wire [WORD_W/8-1:0] apb_pstrb;
  input wire [2:0] apb_pprot;
  output wire [WORD_W-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;

  output wire [WORD_W-1:0] cfg_ctrl;
  output wire [WORD_W-1:0] cfg_amap0;
  output wire [WORD_W-1:0] cfg_amap1;
  output wire [WORD_W-1:0] cfg_amap_xor01;
  output wire [WORD_W-1:0] cfg_amap_xor23;
  output wire [WORD_W-1:0] cfg_txq;
  output wire [WORD_W-1:0] cfg_sched0;
  output wire [WORD_W-1:0] cfg_sched1;
  output wire [WORD_W-1:0] cfg_phy;
  output wire [WORD_W-1:0] cfg_ref0;
  output wire [WORD_W-1:0] cfg_ref1;
  output wire [WORD_W-1:0] cfg_ref_rate;
  output wire [WORD_W-1:0] cfg_pwr0;
  output wire [WORD_W-1:0] cfg_pwr1;
  output wire [WORD_W-1:0] cfg_cal0;
  output wire [WORD_W-1:0] cfg_cal1;
  output wire [WORD_W-1:0] cfg_maint_win;
  output wire [QOS_W-1:0] cfg_qos;

  output wire [TSET_W-1:0] tset_active;
  output wire tset_swap;
  output wire [MDC_FSP_W-1:0] active_fsp;
  output reg init_done;

  output reg init_req;
  output reg switch_req;
  output reg [MDC_FSP_W-1:0] switch_target;
  input wire seq_ready;
  input wire seq_busy;
  input wire seq_swap;
  input wire [MDC_FSP_W-1:0] seq_swap_fsp;
  input wire seq_init_done;
  input wire seq_switch_done;
  output wire [TSET_W-1:0] tset_target;
  input wire [NUM_CH*TSET_MR_IDX_W-1:0] seq_mr_idx;
  output wire [NUM_CH*MR_ENTRY_W-1:0] seq_mr_entry;
  output wire [TS_MRCNT_W-1:0] seq_mr_count;

  input wire [NUM_CH*PSTATE_W-1:0] st_pstate;
  input wire [NUM_CH-1:0] st_oos;
  input wire [NUM_CH-1:0] st_train_busy;
  input wire [NUM_CH-1:0] st_ref_unmet;
  input wire [NUM_CH-1:0] st_prog_unmet;
  input wire [NUM_CH*TEMP_W-1:0] st_temp_code;
  input wire [NUM_CH-1:0] ev_oos;
  input wire [NUM_CH-1:0] ev_temp_high;
  input wire [NUM_CH-1:0] ev_ref_unmet;
  input wire [NUM_CH-1:0] ev_prog_unmet;
  input wire [NUM_CH-1:0] ev_train_done;
  input wire ev_decerr;
  input wire ev_slverr;

  input wire [NUM_CH-1:0] phy_cmd_valid;
  input wire [NUM_CH*MDC_OP_W-1:0] phy_cmd_op;

  output wire irq;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  reg regs_live_q;
  reg [MDC_APB_ADDR_W-1:0] regs_addr_q;
  reg regs_err_q;
  reg [WORD_W-1:0] regs_rdata_q;

  reg [WORD_W-1:0] regs_ctrl_q;
  reg [IRQ_W-1:0] regs_irq_status_q;
  reg [IRQ_W-1:0] regs_irq_enable_q;

  reg regs_init_busy_q;
  reg [MDC_FSP_W-1:0] regs_init_fsp_q;
  reg regs_switch_run_q;
  reg [NUM_SETS-1:0] regs_held_q;
  reg regs_sw_count_on_q;
  reg regs_sw_swapped_q;
  reg [SWITCH_CYC_W-1:0] regs_sw_count_q;
  reg [SWITCH_CYC_W-1:0] regs_switch_cyc_q;

  // --------------------------------------------------------------------------
  // Address decode
  // --------------------------------------------------------------------------
  // Classes returned by regs_decode
  localparam [1:0] ACC_NONE = 2'd0;
  localparam [1:0] ACC_RO = 2'd1;
  localparam [1:0] ACC_RW = 2'd2;

  function [1:0] regs_decode;
    input [MDC_APB_ADDR_W-1:2] word;
    reg [MDC_APB_ADDR_W-1:0] word_addr;
    begin
      word_addr   = {word, 2'b00};
      regs_decode = ACC_NONE;
      case (word_addr)
        REG_ID, REG_STATUS, REG_TEMP_STATUS, REG_SWITCH_CYC: regs_decode = ACC_RO;
        REG_CTRL, REG_FSP_SWITCH, REG_COMMIT, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_CNT_CTRL:
        regs_decode = ACC_RW;
        default: regs_decode = ACC_NONE;
      endcase
      if (word_addr >= REG_AMAP0 && word_addr <= REG_MAINT_WIN) begin
        regs_decode = ACC_RW;
      end
      if (word_addr >= REG_QOS_P0 && word_addr <= REG_QOS_P3) begin
        regs_decode = ACC_RW;
      end
      if (word_addr >= REG_CNT_BASE && word_addr < REG_CNT_BASE + NUM_CH * REG_CNT_STRIDE &&
          word_addr[CNT_STRIDE_SHIFT-1:0] < CNT_NUM * 4) begin
        regs_decode = ACC_RO;
      end
      if (word_addr >= REG_TSET_SHADOW && word_addr < REG_TSET_COMMIT) begin
        regs_decode = ACC_RW;
      end
      if (word_addr >= REG_TSET_COMMIT && word_addr < REG_TSET_COMMIT + NUM_SETS * REG_TSET_STRIDE) begin
        regs_decode = ACC_RO;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // APB4 handshake
  // --------------------------------------------------------------------------
  wire regs_setup = apb_psel & ~apb_penable;
  wire regs_access = apb_psel & apb_penable;
  wire [1:0] regs_setup_class = regs_decode(apb_paddr[MDC_APB_ADDR_W-1:2]);
  wire regs_setup_err = (regs_setup_class == ACC_NONE) |
                        (apb_pwrite & (regs_setup_class == ACC_RO)) |
                        (apb_pwrite & ~apb_pprot[0]);

  // Write targets, decoded from the address held since the setup phase
  wire [WORD_IDX_W-1:0] regs_wr_word = regs_addr_q[WORD_IDX_W+1:2];
  wire [MDC_FSP_W-1:0] regs_wr_set = regs_addr_q[WORD_IDX_W+2+:MDC_FSP_W];
  wire regs_wr_shadow = (regs_addr_q & ~(REG_TSET_COMMIT - REG_TSET_SHADOW - 1)) == REG_TSET_SHADOW;

  // Read targets, decoded in the setup phase
  wire [MDC_APB_ADDR_W-1:0] regs_rd_addr = {apb_paddr[MDC_APB_ADDR_W-1:2], 2'b00};
  wire [WORD_IDX_W-1:0] regs_rd_word = regs_rd_addr[WORD_IDX_W+1:2];
  wire [MDC_FSP_W-1:0] regs_rd_set = regs_rd_addr[WORD_IDX_W+2+:MDC_FSP_W];
  wire [CNT_CH_W-1:0] regs_cnt_rd_ch = regs_rd_addr[CNT_STRIDE_SHIFT+:CNT_CH_W] -
                                       REG_CNT_BASE[CNT_STRIDE_SHIFT+:CNT_CH_W];
  wire [CNT_SEL_W-1:0] regs_cnt_rd_sel = regs_rd_addr[CNT_SEL_W+1:2];

  wire regs_stall = apb_pwrite & ~regs_err_q & regs_wr_shadow & regs_held_q[regs_wr_set];
  assign apb_pready  = regs_live_q & regs_access & ~regs_stall;
  assign apb_pslverr = apb_pready & regs_err_q;
  assign apb_prdata  = regs_rdata_q;

  wire regs_wr_fire = apb_pready & apb_pwrite & ~regs_err_q;

  wire [WORD_W-1:0] regs_strb_mask = {
    {8{apb_pstrb[3]}}, {8{apb_pstrb[2]}}, {8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}
  };

  wire regs_wr_ctrl = regs_wr_fire & (regs_addr_q == REG_CTRL);
  wire regs_wr_fsw = regs_wr_fire & (regs_addr_q == REG_FSP_SWITCH) & apb_pstrb[0];
  wire regs_wr_commit = regs_wr_fire & (regs_addr_q == REG_COMMIT) & apb_pstrb[0];
  wire regs_wr_irq_status = regs_wr_fire & (regs_addr_q == REG_IRQ_STATUS);
  wire regs_wr_irq_enable = regs_wr_fire & (regs_addr_q == REG_IRQ_ENABLE);
  wire regs_wr_cnt_ctrl = regs_wr_fire & (regs_addr_q == REG_CNT_CTRL) & apb_pstrb[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_live_q <= 1'b0;
      regs_addr_q <= {MDC_APB_ADDR_W{1'b0}};
      regs_err_q  <= 1'b0;
    end else begin
      regs_live_q <= 1'b1;
      if (regs_setup) begin
        regs_addr_q <= {apb_paddr[MDC_APB_ADDR_W-1:2], 2'b00};
        regs_err_q  <= regs_setup_err;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Control and initialization
  // --------------------------------------------------------------------------
  wire [WORD_W-1:0] regs_ctrl_new = ((regs_ctrl_q & ~regs_strb_mask) |
                                     (apb_pwdata & regs_strb_mask)) & CTRL_MASK;
  wire regs_init_start = regs_wr_ctrl & apb_pstrb[0] & apb_pwdata[CTRL_INIT_START] &
                         ~regs_init_busy_q & ~init_done;
  wire regs_skip_load = regs_init_start & regs_ctrl_new[CTRL_SKIP_INIT];
  wire [MDC_FSP_W-1:0] regs_boot_fsp = regs_ctrl_new[CTRL_BOOT_FSP_LSB+:MDC_FSP_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_ctrl_q      <= CTRL_RESET;
      regs_init_busy_q <= 1'b0;
      regs_init_fsp_q  <= {MDC_FSP_W{1'b0}};
      init_req         <= 1'b0;
      init_done        <= 1'b0;
    end else begin
      init_req <= regs_init_start & ~regs_ctrl_new[CTRL_SKIP_INIT];

      if (regs_wr_ctrl) begin
        regs_ctrl_q <= regs_ctrl_new;
      end

      if (regs_init_start) begin
        regs_init_fsp_q <= regs_boot_fsp;
      end

      if (regs_init_start & ~regs_ctrl_new[CTRL_SKIP_INIT]) begin
        regs_init_busy_q <= 1'b1;
      end else if (seq_init_done) begin
        regs_init_busy_q <= 1'b0;
      end

      if (regs_skip_load | seq_init_done) begin
        init_done <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Set-point switch request
  // --------------------------------------------------------------------------
  wire regs_switch_ok = seq_ready & init_done & ~seq_busy & ~regs_switch_run_q;
  wire regs_switch_accept = regs_wr_fsw & regs_switch_ok;
  wire regs_switch_refuse = regs_wr_fsw & ~regs_switch_ok;
  wire regs_switch_busy = regs_switch_run_q | seq_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      switch_req        <= 1'b0;
      switch_target     <= {MDC_FSP_W{1'b0}};
      regs_switch_run_q <= 1'b0;
    end else begin
      switch_req <= regs_switch_accept;

      if (regs_switch_accept) begin
        switch_target <= apb_pwdata[FSW_TARGET_LSB+:MDC_FSP_W];
      end

      if (regs_switch_accept) begin
        regs_switch_run_q <= 1'b1;
      end else if (seq_switch_done) begin
        regs_switch_run_q <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Switch cycle count
  // --------------------------------------------------------------------------
  // The count reads 0 in the accepting access phase and ends at the first
  // command on either slot after the swap, which can come after the switch
  // has finished.
  wire regs_sw_first_cmd = regs_sw_count_on_q & regs_sw_swapped_q & (|phy_cmd_valid);
  wire regs_sw_count_max = &regs_sw_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_sw_count_on_q <= 1'b0;
      regs_sw_swapped_q  <= 1'b0;
      regs_sw_count_q    <= {SWITCH_CYC_W{1'b0}};
      regs_switch_cyc_q  <= {SWITCH_CYC_W{1'b0}};
    end else begin
      if (regs_switch_accept) begin
        regs_sw_count_on_q <= 1'b1;
        regs_sw_swapped_q  <= 1'b0;
        regs_sw_count_q    <= {{(SWITCH_CYC_W - 1) {1'b0}}, 1'b1};
      end else if (regs_sw_first_cmd) begin
        regs_sw_count_on_q <= 1'b0;
        regs_switch_cyc_q  <= regs_sw_count_q;
      end else if (regs_sw_count_on_q) begin
        if (seq_swap) regs_sw_swapped_q <= 1'b1;
        if (!regs_sw_count_max) regs_sw_count_q <= regs_sw_count_q + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Commit and hold
  // --------------------------------------------------------------------------
  // A commit to the switch target, or to the boot set during initialization,
  // is held and applied in the first cycle the sequence no longer runs. The
  // cycle of the done pulse already counts as finished, so a commit written
  // in that cycle is not held.
  wire regs_switch_live = regs_switch_busy & ~seq_switch_done;
  wire regs_init_live = regs_init_busy_q & ~seq_init_done;
  wire [NUM_SETS-1:0] regs_commit_mask = {NUM_SETS{regs_wr_commit}} &
                                         apb_pwdata[COMMIT_SET_LSB+:NUM_SETS];
  reg [NUM_SETS-1:0] regs_hold_now;
  reg [NUM_SETS-1:0] regs_commit_now;
  integer set_idx;

  always @(*) begin
    for (set_idx = 0; set_idx < NUM_SETS; set_idx = set_idx + 1) begin
      regs_hold_now[set_idx] = (regs_switch_live & (switch_target == set_idx[MDC_FSP_W-1:0])) |
                               (regs_init_live & (regs_init_fsp_q == set_idx[MDC_FSP_W-1:0]));
      regs_commit_now[set_idx] = (regs_commit_mask[set_idx] | regs_held_q[set_idx]) &
                                 ~regs_hold_now[set_idx];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_held_q <= {NUM_SETS{1'b0}};
    end else begin
      regs_held_q <= (regs_held_q | regs_commit_mask) & regs_hold_now;
    end
  end

  // --------------------------------------------------------------------------
  // Timing-set storage
  // --------------------------------------------------------------------------
  wire regs_wr_tset = regs_wr_fire & regs_wr_shadow;
  wire regs_wr_timing = regs_wr_tset & (regs_wr_word < TSET_TIMING_WORDS);
  wire regs_wr_mr = regs_wr_tset & (regs_wr_word >= TSET_TIMING_WORDS);
  wire [TSET_MR_IDX_W-1:0] regs_wr_entry = regs_wr_word[TSET_MR_IDX_W-1:0];
  // --------------------------------------------------------------------------
  // Active and target copies
  // --------------------------------------------------------------------------
  wire regs_load_active = seq_swap | regs_skip_load;
  wire [MDC_FSP_W-1:0] regs_load_fsp = seq_swap ? seq_swap_fsp : regs_boot_fsp;
  wire [MDC_FSP_W-1:0] regs_target_next = regs_switch_accept ?
                                          apb_pwdata[FSW_TARGET_LSB+:MDC_FSP_W] : switch_target;

  // Mode-register table of the switch target, or of the boot set during init
  wire [MDC_FSP_W-1:0] regs_mr_set = regs_init_busy_q ? regs_init_fsp_q : switch_target;
  wire [WORD_W-1:0] regs_tset_rdata;

  mdc_regs_tset #(
      .NUM_CH(NUM_CH)
  ) u_tset (
      .clk             (clk),
      .rst_n           (rst_n),
      .apb_pwdata      (apb_pwdata),
      .regs_strb_mask  (regs_strb_mask),
      .regs_wr_timing  (regs_wr_timing),
      .regs_wr_mr      (regs_wr_mr),
      .regs_wr_set     (regs_wr_set),
      .regs_wr_entry   (regs_wr_entry),
      .regs_commit_now (regs_commit_now),
      .regs_load_active(regs_load_active),
      .regs_load_fsp   (regs_load_fsp),
      .regs_target_next(regs_target_next),
      .regs_mr_set     (regs_mr_set),
      .regs_rd_commit  (regs_rd_addr[9]),
      .regs_rd_set     (regs_rd_set),
      .regs_rd_word    (regs_rd_word),
      .regs_tset_rdata (regs_tset_rdata),
      .tset_active     (tset_active),
      .tset_swap       (tset_swap),
      .active_fsp      (active_fsp),
      .tset_target     (tset_target),
      .seq_mr_idx      (seq_mr_idx),
      .seq_mr_entry    (seq_mr_entry),
      .seq_mr_count    (seq_mr_count)
  );

  // --------------------------------------------------------------------------
  // Configuration words
  // --------------------------------------------------------------------------
  wire [WORD_W-1:0] regs_cfg_rdata;
  wire [WORD_W-1:0] regs_qos_rdata;
  wire [CFG_WORDS*WORD_W-1:0] regs_cfg_words;

  mdc_regs_cfg u_cfg (
      .clk           (clk),
      .rst_n         (rst_n),
      .regs_wr_fire  (regs_wr_fire),
      .regs_addr_q   (regs_addr_q),
      .apb_pwdata    (apb_pwdata),
      .regs_strb_mask(regs_strb_mask),
      .regs_rd_addr  (regs_rd_addr),
      .regs_cfg_rdata(regs_cfg_rdata),
      .regs_qos_rdata(regs_qos_rdata),
      .regs_cfg_words(regs_cfg_words),
      .cfg_qos       (cfg_qos)
  );

  assign cfg_ctrl       = regs_ctrl_q;
  assign cfg_amap0      = regs_cfg_words[0*WORD_W+:WORD_W];
  assign cfg_amap1      = regs_cfg_words[1*WORD_W+:WORD_W];
  assign cfg_amap_xor01 = regs_cfg_words[2*WORD_W+:WORD_W];
  assign cfg_amap_xor23 = regs_cfg_words[3*WORD_W+:WORD_W];
  assign cfg_txq        = regs_cfg_words[4*WORD_W+:WORD_W];
  assign cfg_sched0     = regs_cfg_words[5*WORD_W+:WORD_W];
  assign cfg_sched1     = regs_cfg_words[6*WORD_W+:WORD_W];
  assign cfg_phy        = regs_cfg_words[7*WORD_W+:WORD_W];
  assign cfg_ref0       = regs_cfg_words[8*WORD_W+:WORD_W];
  assign cfg_ref1       = regs_cfg_words[9*WORD_W+:WORD_W];
  assign cfg_ref_rate   = regs_cfg_words[10*WORD_W+:WORD_W];
  assign cfg_pwr0       = regs_cfg_words[11*WORD_W+:WORD_W];
  assign cfg_pwr1       = regs_cfg_words[12*WORD_W+:WORD_W];
  assign cfg_cal0       = regs_cfg_words[13*WORD_W+:WORD_W];
  assign cfg_cal1       = regs_cfg_words[14*WORD_W+:WORD_W];
  assign cfg_maint_win  = regs_cfg_words[15*WORD_W+:WORD_W];

  // --------------------------------------------------------------------------
  // Interrupts
  // --------------------------------------------------------------------------
  reg [IRQ_W-1:0] regs_irq_event;
  integer irq_ch;

  always @(*) begin
    regs_irq_event = {IRQ_W{1'b0}};
    regs_irq_event[IRQ_SWITCH_DONE] = seq_switch_done;
    regs_irq_event[IRQ_SWITCH_REFUSED] = regs_switch_refuse;
    regs_irq_event[IRQ_INIT_DONE] = seq_init_done | regs_skip_load;
    regs_irq_event[IRQ_DECERR] = ev_decerr;
    regs_irq_event[IRQ_SLVERR] = ev_slverr;
    regs_irq_event[IRQ_TRAIN_DONE] = |ev_train_done;
    for (irq_ch = 0; irq_ch < NUM_CH; irq_ch = irq_ch + 1) begin
      regs_irq_event[IRQ_OOS_CH0+irq_ch]  = ev_oos[irq_ch];
      regs_irq_event[IRQ_TEMP_CH0+irq_ch] = ev_temp_high[irq_ch];
      regs_irq_event[IRQ_REF_UNMET_CH0+irq_ch] = ev_ref_unmet[irq_ch];
      regs_irq_event[IRQ_PROG_UNMET_CH0+irq_ch] = ev_prog_unmet[irq_ch];
    end
  end

  wire [IRQ_W-1:0] regs_irq_clear = regs_wr_irq_status ? apb_pwdata[IRQ_W-1:0] &
                                    regs_strb_mask[IRQ_W-1:0] : {IRQ_W{1'b0}};
  wire [IRQ_W-1:0] regs_irq_en_mask = IRQ_MASK & regs_strb_mask[IRQ_W-1:0];

  // An event in the cycle of its W1C write wins, so no event is lost
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_irq_status_q <= {IRQ_W{1'b0}};
      regs_irq_enable_q <= {IRQ_W{1'b0}};
    end else begin
      regs_irq_status_q <= (regs_irq_status_q & ~regs_irq_clear) | regs_irq_event;

      if (regs_wr_irq_enable) begin
        regs_irq_enable_q <= (regs_irq_enable_q & ~regs_irq_en_mask) |
                             (apb_pwdata[IRQ_W-1:0] & regs_irq_en_mask);
      end
    end
  end

  assign irq = |(regs_irq_status_q & regs_irq_enable_q);

  // --------------------------------------------------------------------------
  // Event counters
  // --------------------------------------------------------------------------
  wire regs_cnt_clear = regs_wr_cnt_ctrl & apb_pwdata[0];
  wire [CNT_W-1:0] regs_cnt_rdata;

  mdc_regs_cnt #(
      .NUM_CH(NUM_CH)
  ) u_cnt (
      .clk            (clk),
      .rst_n          (rst_n),
      .regs_cnt_clear (regs_cnt_clear),
      .phy_cmd_valid  (phy_cmd_valid),
      .phy_cmd_op     (phy_cmd_op),
      .ev_oos         (ev_oos),
      .regs_cnt_rd_ch (regs_cnt_rd_ch),
      .regs_cnt_rd_sel(regs_cnt_rd_sel),
      .regs_cnt_rdata (regs_cnt_rdata)
  );

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  // Read data is taken in the setup phase and held through the access phase.
  wire [WORD_W-1:0] regs_status = {
    {(WORD_W - STATUS_PROG_UNMET_LSB - NUM_CH) {1'b0}},
    st_prog_unmet,
    {(STATUS_PROG_UNMET_LSB - STATUS_REF_UNMET_LSB - NUM_CH) {1'b0}},
    st_ref_unmet,
    {(STATUS_REF_UNMET_LSB - STATUS_TRAIN_BUSY_LSB - NUM_CH) {1'b0}},
    st_train_busy,
    {(STATUS_TRAIN_BUSY_LSB - STATUS_OOS_LSB - NUM_CH) {1'b0}},
    st_oos,
    {(STATUS_OOS_LSB - STATUS_PSTATE_LSB - NUM_CH * PSTATE_W) {1'b0}},
    st_pstate,
    {(STATUS_PSTATE_LSB - STATUS_INIT_BUSY - 1) {1'b0}},
    regs_init_busy_q,
    |regs_held_q,
    regs_switch_busy,
    active_fsp,
    init_done
  };

  reg [WORD_W-1:0] regs_rd_value;

  always @(*) begin
    regs_rd_value = {WORD_W{1'b0}};

    case (regs_rd_addr)
      REG_ID:          regs_rd_value = MDC_ID_VALUE;
      REG_CTRL:        regs_rd_value = regs_ctrl_q;
      REG_STATUS:      regs_rd_value = regs_status;
      REG_FSP_SWITCH: begin
        regs_rd_value[FSW_TARGET_LSB+:MDC_FSP_W] = switch_target;
        regs_rd_value[FSW_BUSY] = regs_switch_busy;
      end
      REG_COMMIT:      regs_rd_value[COMMIT_SET_LSB+:NUM_SETS] = regs_held_q;
      REG_IRQ_STATUS:  regs_rd_value[IRQ_W-1:0] = regs_irq_status_q;
      REG_IRQ_ENABLE:  regs_rd_value[IRQ_W-1:0] = regs_irq_enable_q;
      REG_TEMP_STATUS: regs_rd_value[NUM_CH*TEMP_W-1:0] = st_temp_code;
      REG_SWITCH_CYC:  regs_rd_value[SWITCH_CYC_W-1:0] = regs_switch_cyc_q;
      default:         regs_rd_value = {WORD_W{1'b0}};
    endcase

    if (regs_rd_addr >= REG_AMAP0 && regs_rd_addr <= REG_MAINT_WIN) begin
      regs_rd_value = regs_cfg_rdata;
    end

    if (regs_rd_addr >= REG_QOS_P0 && regs_rd_addr <= REG_QOS_P3) begin
      regs_rd_value = regs_qos_rdata;
    end

    if (regs_setup_class == ACC_RO && regs_rd_addr >= REG_CNT_BASE &&
        regs_rd_addr < REG_TSET_SHADOW) begin
      regs_rd_value = regs_cnt_rdata;
    end

    if (regs_rd_addr >= REG_TSET_SHADOW && regs_rd_addr < REG_TSET_COMMIT + NUM_SETS * REG_TSET_STRIDE) begin
      regs_rd_value = regs_tset_rdata;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_rdata_q <= {WORD_W{1'b0}};
    end else if (regs_setup) begin
      regs_rdata_q <= (apb_pwrite | (regs_setup_class == ACC_NONE)) ? {WORD_W{1'b0}} :
                      regs_rd_value;
    end
  end

endmodule
