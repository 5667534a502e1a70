// ============================================================================
// tb_fsp_seq.sv : frequency-change sequencer unit testbench
// ============================================================================

module tb_fsp_seq;

  `include "mdc_defs.vh"
  `include "mdc_tset.vh"
  `include "mdc_regmap.vh"

  parameter int NUM_CH = 2;
  localparam int NUM_SETS = 4;
  localparam int CLK_HALF = 5;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int SEQ_TIMEOUT = 20_000;
  localparam int NUM_SWITCHES = 24;
  localparam int BUDGET = 64;
  localparam int MR16 = 16;
  localparam int SWAP_GAP = 6;

  // ==========================================================================
  // Timing-set model
  // ==========================================================================
  typedef struct {
    int          trpab;
    int          tmrw;
    int          tmrd;
    int          trfcab;
    int          tzqlat;
    int          tzqcal;
    int          tfc;
    int          wdly;
    int          rdly;
    int          rwin;
    int          mrcnt;
    logic [15:0] mr[16];
  } tset_t;

  typedef struct {
    logic [4:0] op;
    logic [7:0] mra;
    logic [7:0] mrop;
  } cmd_t;

  tset_t shadow[NUM_SETS];
  tset_t commit[NUM_SETS];
  bit    dirty[NUM_SETS];

  function automatic int at_least1(int value);
    return (value < 1) ? 1 : value;
  endfunction

  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // ==========================================================================
  // Signals
  // ==========================================================================
  logic                 clk;
  logic                 rst_n;
  logic                 apb_psel;
  logic                 apb_penable;
  logic                 apb_pwrite;
  logic [         11:0] apb_paddr;
  logic [         31:0] apb_pwdata;
  logic [          3:0] apb_pstrb;
  logic [          2:0] apb_pprot;
  logic [         31:0] apb_prdata;
  logic                 apb_pready;
  logic                 apb_pslverr;

  logic [         31:0] cfg_ctrl;
  logic [         31:0] cfg_word          [16];
  logic [        127:0] cfg_qos;
  logic [   TSET_W-1:0] tset_active;
  logic                 tset_swap;
  logic [          1:0] active_fsp;
  logic                 init_done;
  logic                 init_req;
  logic                 switch_req;
  logic [          1:0] switch_target;
  logic                 seq_ready;
  logic                 seq_busy;
  logic                 seq_swap;
  logic [          1:0] seq_swap_fsp;
  logic                 seq_init_done;
  logic                 seq_switch_done;
  logic [   TSET_W-1:0] tset_target;
  logic [ NUM_CH*4-1:0] seq_mr_idx;
  logic [NUM_CH*16-1:0] seq_mr_entry;
  logic [          4:0] seq_mr_count;
  logic                 irq;

  logic [   NUM_CH-1:0] seq_hold;
  logic [   NUM_CH-1:0] seq_mreq_valid;
  logic [ NUM_CH*5-1:0] seq_mreq_op;
  logic [ NUM_CH*4-1:0] seq_mreq_bank;
  logic [ NUM_CH*8-1:0] seq_mreq_mra;
  logic [ NUM_CH*8-1:0] seq_mreq_mrop;
  logic [   NUM_CH-1:0] seq_mreq_force;
  logic [NUM_CH*16-1:0] seq_mreq_banks;
  logic [   NUM_CH-1:0] seq_pick;
  logic [   NUM_CH-1:0] chan_slot_valid;
  logic [   NUM_CH-1:0] chan_slot_maint;
  logic [ NUM_CH*2-1:0] chan_slot_mreq;
  logic [ NUM_CH*8-1:0] phy_cmd_mra;
  logic [ NUM_CH*8-1:0] phy_cmd_mrop;
  logic [   NUM_CH-1:0] chan_idle;
  logic [   NUM_CH-1:0] chan_tm_idle;
  logic [   NUM_CH-1:0] seq_ref_prep;
  logic [   NUM_CH-1:0] ref_prep_done;
  logic [   NUM_CH-1:0] seq_train_req;
  logic [   NUM_CH-1:0] seq_train_done;
  logic [   NUM_CH-1:0] phy_freq_req;
  logic [ NUM_CH*2-1:0] phy_freq_fsp;
  logic [   NUM_CH-1:0] phy_freq_ack;
  logic                 clkm_req;
  logic [          1:0] clkm_fsp;
  logic                 clkm_ack;
  logic [   NUM_CH-1:0] phy_cmd_valid;
  logic [ NUM_CH*5-1:0] phy_cmd_op;
  logic [   NUM_CH-1:0] phy_cmd_ap;
  logic [   NUM_CH-1:0] phy_init_req;
  logic [   NUM_CH-1:0] phy_init_ack;
  logic [   NUM_CH-1:0] phy_train_start;
  logic [   NUM_CH-1:0] phy_train_done;

  // ==========================================================================
  // Clock, cycle count and watchdog
  // ==========================================================================
  int                   cyc;

  initial begin
    clk = 1'b0;
    forever #CLK_HALF clk = ~clk;
  end

  initial cyc = 0;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG_CYCLES) $fatal(1, "watchdog: test did not finish");
  end

  // ==========================================================================
  // Register block and sequencer
  // ==========================================================================
  mdc_regs #(
      .NUM_CH(NUM_CH)
  ) u_regs (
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
      .st_pstate        ('0),
      .st_oos           ('0),
      .st_train_busy    ('0),
      .st_temp_code     ('0),
      .ev_oos           ('0),
      .ev_temp_high     ('0),
      .ev_train_done    ('0),
      .ev_decerr        (1'b0),
      .ev_slverr        (1'b0),
      .phy_cmd_valid    (phy_cmd_valid),
      .phy_cmd_op       (phy_cmd_op),
      .irq              (irq)
  );

  mdc_fsp_seq #(
      .NUM_CH(NUM_CH)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_ctrl         (cfg_ctrl),
      .tset_active      (tset_active),
      .tset_target      (tset_target),
      .init_req         (init_req),
      .switch_req       (switch_req),
      .switch_target    (switch_target),
      .seq_ready        (seq_ready),
      .seq_busy         (seq_busy),
      .seq_swap         (seq_swap),
      .seq_swap_fsp     (seq_swap_fsp),
      .seq_init_done    (seq_init_done),
      .seq_switch_done  (seq_switch_done),
      .seq_mr_idx       (seq_mr_idx),
      .seq_mr_entry     (seq_mr_entry),
      .seq_mr_count     (seq_mr_count),
      .seq_hold         (seq_hold),
      .seq_mreq_valid   (seq_mreq_valid),
      .seq_mreq_op      (seq_mreq_op),
      .seq_mreq_bank    (seq_mreq_bank),
      .seq_mreq_mra     (seq_mreq_mra),
      .seq_mreq_mrop    (seq_mreq_mrop),
      .seq_mreq_force   (seq_mreq_force),
      .seq_mreq_banks   (seq_mreq_banks),
      .chan_slot_valid  (chan_slot_valid),
      .chan_slot_maint  (chan_slot_maint),
      .chan_slot_mreq   (chan_slot_mreq),
      .chan_idle        (chan_idle),
      .chan_tm_idle     (chan_tm_idle),
      .seq_ref_prep     (seq_ref_prep),
      .ref_prep_done    (ref_prep_done),
      .seq_train_req    (seq_train_req),
      .seq_train_done   (seq_train_done),
      .phy_init_req     (phy_init_req),
      .phy_init_ack     (phy_init_ack),
      .phy_freq_req     (phy_freq_req),
      .phy_freq_fsp     (phy_freq_fsp),
      .phy_freq_ack     (phy_freq_ack),
      .clkm_req         (clkm_req),
      .clkm_fsp         (clkm_fsp),
      .clkm_ack         (clkm_ack)
  );

  mdc_fsp_seq_chk #(
      .NUM_CH(NUM_CH)
  ) u_chk (
      .clk           (clk),
      .rst_n         (rst_n),
      .phy_cmd_valid (phy_cmd_valid),
      .phy_init_req  (phy_init_req),
      .phy_init_ack  (phy_init_ack),
      .phy_freq_req  (phy_freq_req),
      .phy_freq_fsp  (phy_freq_fsp),
      .phy_freq_ack  (phy_freq_ack),
      .clkm_req      (clkm_req),
      .clkm_fsp      (clkm_fsp),
      .clkm_ack      (clkm_ack),
      .seq_swap      (seq_swap),
      .seq_hold      (seq_hold),
      .seq_mreq_valid(seq_mreq_valid),
      .seq_mreq_op   (seq_mreq_op),
      .seq_mreq_mra  (seq_mreq_mra),
      .seq_mreq_mrop (seq_mreq_mrop),
      .seq_ref_prep  (seq_ref_prep),
      .ref_prep_done (ref_prep_done),
      .chan_slot_valid(chan_slot_valid),
      .chan_slot_maint(chan_slot_maint),
      .chan_slot_mreq(chan_slot_mreq),
      .phy_cmd_op    (phy_cmd_op),
      .phy_cmd_mra   (phy_cmd_mra),
      .phy_cmd_mrop  (phy_cmd_mrop),
      .cfg_ref_pb    (1'b1),
      .ref_join_ok   ('0)
  );

  // ==========================================================================
  // Behavioral channels
  // ==========================================================================
  // Each channel has one command slot, a traffic source that obeys seq_hold,
  // in-flight data, a refresh engine that pays a chosen number of refreshes
  // on seq_ref_prep, a retraining responder, and its own timing model. The
  // model holds the earliest slot for each class of next command, with tRPab
  // after the PREA for REFAB and MRW as the timing engine gives it.
  tset_t              act;
  logic               slot_v          [NUM_CH];
  logic  [       4:0] slot_op         [NUM_CH];
  logic  [       7:0] slot_mra        [NUM_CH];
  logic  [       7:0] slot_mrop       [NUM_CH];
  logic               slot_seq        [NUM_CH];
  int                 last_slot       [NUM_CH];
  int                 rdy_any         [NUM_CH];
  int                 rdy_oth         [NUM_CH];
  int                 rdy_mr          [NUM_CH];
  int                 rdy_prea        [NUM_CH];
  int                 rdy_zql         [NUM_CH];
  int                 flight_end      [NUM_CH];
  int                 traf_pend       [NUM_CH];
  logic               traf_go         [NUM_CH];
  int                 ref_plan        [NUM_CH];
  int                 ref_left        [NUM_CH];
  int                 ref_wait        [NUM_CH];
  logic               ref_armed       [NUM_CH];
  logic               ref_done        [NUM_CH];
  int                 train_wait      [NUM_CH];
  int                 phy_wait        [NUM_CH];
  int                 init_wait       [NUM_CH];
  int                 hold_end        [NUM_CH];
  int                 clkm_wait;
  int                 phy_delay_max;
  int                 clkm_delay_max;
  int                 train_delay_max;
  int                 ref_delay_max;
  logic  [NUM_CH-1:0] ref_pick;
  logic  [NUM_CH-1:0] traf_pick;
  logic               model_clear;
  logic               phy_clear;
  logic               traf_kick;

  function automatic int earliest(int c, logic [4:0] op);
    int e;
    e = max2(last_slot[c] + 1, rdy_any[c]);
    case (op)
      MDC_OP_MRW: e = max2(max2(e, rdy_mr[c]), rdy_prea[c]);
      MDC_OP_MRR: e = max2(e, rdy_mr[c]);
      MDC_OP_ZQL: e = max2(max2(e, rdy_oth[c]), rdy_zql[c]);
      MDC_OP_REFAB: e = max2(max2(e, rdy_oth[c]), rdy_prea[c]);
      default: e = max2(e, rdy_oth[c]);
    endcase
    return e;
  endfunction

  // Hold of a command (Interface Specification, section 13.3), for sets in
  // which only the fields of tset_t are programmed and every other one is 0
  function automatic int hold_of(logic [4:0] op, tset_t set);
    case (op)
      MDC_OP_RD, MDC_OP_MRR: return at_least1(max2(set.tmrw * int'(op == MDC_OP_MRR),
                                                   max2(set.tmrd * int'(op == MDC_OP_MRR),
                                                        set.rdly + set.rwin + 2)));
      MDC_OP_WR, MDC_OP_MWR: return set.wdly + 2;
      MDC_OP_PREA: return at_least1(set.trpab);
      MDC_OP_REFAB: return at_least1(set.trfcab);
      MDC_OP_MRW: return at_least1(max2(set.tmrw, set.tmrd));
      MDC_OP_ZQS: return at_least1(set.tzqcal);
      MDC_OP_ZQL: return at_least1(set.tzqlat);
      default: return 1;
    endcase
  endfunction

  function automatic logic model_tm_idle(int c);
    int e;
    e = max2(max2(rdy_any[c], rdy_oth[c]), max2(rdy_mr[c], max2(rdy_prea[c], rdy_zql[c])));
    return (!slot_v[c]) && (cyc + 1 >= e);
  endfunction

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      ref_pick[c] = seq_ref_prep[c] && ref_armed[c] && !ref_done[c] && (ref_left[c] > 0) &&
          (ref_wait[c] == 0) && (cyc + 1 >= earliest(c, MDC_OP_REFAB));
      seq_pick[c] = seq_mreq_valid[c] && !ref_pick[c] &&
          (cyc + 1 >= earliest(c, seq_mreq_op[c*5+:5]));
      traf_pick[c] = !seq_hold[c] && init_done && (traf_pend[c] > 0) && traf_go[c] &&
          !ref_pick[c] && !seq_pick[c] && (cyc + 1 >= earliest(c, MDC_OP_ACT));
      chan_idle[c] = (!slot_v[c]) && (cyc >= flight_end[c]);
      chan_tm_idle[c] = model_tm_idle(c);
      ref_prep_done[c] = ref_done[c];
      phy_cmd_valid[c] = (slot_v[c]);
      phy_cmd_op[c*5+:5] = slot_op[c];
      phy_cmd_mra[c*8+:8] = slot_mra[c];
      phy_cmd_mrop[c*8+:8] = slot_mrop[c];
      chan_slot_valid[c] = slot_v[c];
      chan_slot_maint[c] = slot_seq[c] || (slot_v[c] && slot_op[c] == MDC_OP_REFAB);
      chan_slot_mreq[c*2+:2] = slot_seq[c] ? 2'(MDC_MREQ_SEQ) : 2'(MDC_MREQ_REFRESH);
      phy_cmd_ap[c] = 1'b0;
      phy_train_start[c] = seq_train_req[c] && !seq_train_done[c];
      phy_train_done[c] = seq_train_done[c];
    end
  end

  always @(posedge clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      int t;
      t = cyc + 1;
      if (model_clear) begin
        slot_v[c]         <= 1'b0;
        slot_seq[c]       <= 1'b0;
        slot_op[c]        <= MDC_OP_NOP;
        last_slot[c]      <= 0;
        rdy_any[c]        <= 0;
        rdy_oth[c]        <= 0;
        rdy_mr[c]         <= 0;
        rdy_prea[c]       <= 0;
        rdy_zql[c]        <= 0;
        flight_end[c]     <= 0;
        traf_pend[c]      <= 0;
        traf_go[c]        <= 1'b0;
        ref_left[c]       <= 0;
        ref_wait[c]       <= 0;
        ref_armed[c]      <= 1'b0;
        ref_done[c]       <= 1'b0;
        train_wait[c]     <= 0;
        seq_train_done[c] <= 1'b0;
        continue;
      end
      slot_v[c] <= ref_pick[c] || seq_pick[c] || traf_pick[c];
      slot_seq[c] <= seq_pick[c];
      slot_mra[c] <= seq_mreq_mra[c*8+:8];
      slot_mrop[c] <= seq_mreq_mrop[c*8+:8];
      if (ref_pick[c]) begin
        slot_op[c]   <= MDC_OP_REFAB;
        last_slot[c] <= t;
        rdy_any[c]   <= max2(rdy_any[c], t + at_least1(act.trfcab));
        ref_left[c]  <= ref_left[c] - 1;
        ref_wait[c]  <= $urandom_range(0, 2);
      end else if (seq_pick[c]) begin
        slot_op[c]   <= seq_mreq_op[c*5+:5];
        last_slot[c] <= t;
        case (seq_mreq_op[c*5+:5])
          MDC_OP_MRW: begin
            rdy_mr[c]  <= max2(rdy_mr[c], t + at_least1(act.tmrw));
            rdy_oth[c] <= max2(rdy_oth[c], t + at_least1(act.tmrd));
          end
          MDC_OP_PREA: rdy_prea[c] <= max2(rdy_prea[c], t + at_least1(act.trpab));
          MDC_OP_ZQS: rdy_zql[c] <= max2(rdy_zql[c], t + at_least1(act.tzqcal));
          MDC_OP_ZQL: rdy_any[c] <= max2(rdy_any[c], t + at_least1(act.tzqlat));
          default: ;
        endcase
      end else if (traf_pick[c]) begin
        // Spacing and data of a traffic command end within its hold
        logic [4:0] top;
        top = ($urandom_range(0, 1) != 0) ? MDC_OP_RD : MDC_OP_WR;
        slot_op[c]    <= top;
        last_slot[c]  <= t;
        rdy_any[c]    <= max2(rdy_any[c], t + $urandom_range(1, hold_of(top, act)));
        flight_end[c] <= max2(flight_end[c], t + $urandom_range(1, hold_of(top, act)));
        traf_pend[c]  <= traf_pend[c] - 1;
      end else begin
        slot_op[c] <= MDC_OP_NOP;
      end

      if (traf_kick && traf_pend[c] == 0) begin
        traf_pend[c] <= 1;
      end else if (!traf_pick[c] && (traf_pend[c] < 6) && ($urandom_range(0, 3) == 0)) begin
        traf_pend[c] <= traf_pend[c] + 1;
      end
      traf_go[c] <= (seq_hold[c] || ($urandom_range(0, 1) != 0));

      // Refresh engine: pays its planned refreshes, then reports done
      if (!seq_ref_prep[c]) begin
        ref_armed[c] <= 1'b0;
        ref_done[c]  <= 1'b0;
      end else if (!ref_armed[c]) begin
        ref_armed[c] <= 1'b1;
        ref_left[c]  <= ref_plan[c];
        ref_wait[c]  <= $urandom_range(0, ref_delay_max);
      end else if (!ref_done[c] && !ref_pick[c]) begin
        if (ref_wait[c] > 0) ref_wait[c] <= ref_wait[c] - 1;
        else if (ref_left[c] == 0) ref_done[c] <= 1'b1;
      end

      // Retraining responder
      if (seq_train_req[c] && !seq_train_done[c]) begin
        if (train_wait[c] > 0) train_wait[c] <= train_wait[c] - 1;
        else seq_train_done[c] <= 1'b1;
      end else begin
        seq_train_done[c] <= 1'b0;
        train_wait[c] <= $urandom_range(0, train_delay_max);
      end

      // PHY recovery responder
      if (phy_clear) begin
        phy_init_ack[c] <= 1'b0;
        init_wait[c] <= 0;
      end else if (phy_init_req[c] != phy_init_ack[c]) begin
        if (init_wait[c] > 0) init_wait[c] <= init_wait[c] - 1;
        else phy_init_ack[c] <= phy_init_req[c];
      end else begin
        init_wait[c] <= $urandom_range(0, phy_delay_max);
      end

      // PHY: four-phase responder with random delays, not reset with the block
      if (phy_clear) begin
        phy_freq_ack[c] <= 1'b0;
        phy_wait[c] <= 0;
      end else if (phy_freq_req[c] != phy_freq_ack[c]) begin
        if (phy_wait[c] > 0) phy_wait[c] <= phy_wait[c] - 1;
        else phy_freq_ack[c] <= phy_freq_req[c];
      end else begin
        phy_wait[c] <= $urandom_range(0, phy_delay_max);
      end
    end

    // Clock manager
    if (phy_clear) begin
      clkm_ack  <= 1'b0;
      clkm_wait <= 0;
    end else if (clkm_req != clkm_ack) begin
      if (clkm_wait > 0) clkm_wait <= clkm_wait - 1;
      else clkm_ack <= clkm_req;
    end else begin
      clkm_wait <= $urandom_range(0, clkm_delay_max);
    end
  end

  // ==========================================================================
  // Expected sequence and scoreboard
  // ==========================================================================
  localparam int KIND_NONE = 0;
  localparam int KIND_INIT = 1;
  localparam int KIND_SWITCH = 2;

  int    run_kind;
  int    run_target;
  tset_t run_set;
  tset_t run_old;
  int    run_train;
  int    dev_fsp;
  cmd_t  exp_q         [NUM_CH] [$];
  int    exp_total;
  int    seq_seen      [NUM_CH];
  int    prea_slot     [NUM_CH];
  int    prev_seq_slot [NUM_CH];
  int    zql_slot      [NUM_CH];
  int    accept_cycle;
  int    hold_rise;
  int    prep_rise;
  int    cmd_first;
  int    settle_start;
  int    req_rise;
  int    clkm_rise;
  int    swap_cycle;
  int    swap_count;
  int    clkm_ack_seen;
  int    train_clear;
  int    hold_fall;
  int    first_new;
  int    done_cycle;
  int    rec_rise;
  int    rec_end;
  int    phy_done_count[NUM_CH];
  int    ov_total;
  int    ov_wait;
  int    ov_result;
  int    ov_max;
  int    switches_done;
  int    refused_seen;
  int    first_legal_checks;
  int    switch_cyc_last;
  logic  monitor_on;

  // Expected commands of one sequence on every channel
  task automatic expect_sequence(input int kind, input tset_t set);
    cmd_t cmd;
    int   count;
    int   inactive;
    count = (set.mrcnt > 16) ? 16 : set.mrcnt;
    inactive = 1 - dev_fsp;
    for (int c = 0; c < NUM_CH; c++) begin
      exp_q[c].delete();
      exp_q[c].push_back('{MDC_OP_PREA, 8'd0, 8'd0});
      cmd = '{MDC_OP_MRW, 8'(MR16), (kind == KIND_INIT) ? 8'd0 : 8'((dev_fsp << 2) | inactive)};
      exp_q[c].push_back(cmd);
      for (int i = 0; i < count; i++) begin
        exp_q[c].push_back('{MDC_OP_MRW, set.mr[i][15:8], set.mr[i][7:0]});
      end
      cmd = '{MDC_OP_MRW, 8'(MR16), (kind == KIND_INIT) ? 8'd0 : 8'((inactive << 2) | inactive)};
      exp_q[c].push_back(cmd);
      if (kind == KIND_INIT) begin
        exp_q[c].push_back('{MDC_OP_ZQS, 8'd0, 8'd0});
        exp_q[c].push_back('{MDC_OP_ZQL, 8'd0, 8'd0});
      end
      seq_seen[c] = 0;
      prea_slot[c] = -1;
      prev_seq_slot[c] = -1;
      zql_slot[c] = -1;
      phy_done_count[c] = 0;
    end
    exp_total = exp_q[0].size();
    accept_cycle = -1;
    hold_rise = -1;
    prep_rise = -1;
    cmd_first = -1;
    settle_start = -1;
    req_rise = -1;
    clkm_rise = -1;
    swap_cycle = -1;
    swap_count = 0;
    clkm_ack_seen = 0;
    train_clear = -1;
    hold_fall = -1;
    first_new = -1;
    done_cycle = -1;
    rec_rise = -1;
    rec_end = -1;
    ov_total = 0;
    ov_wait = 0;
    ov_result = -1;
  endtask

  function automatic logic all_seq_issued();
    for (int c = 0; c < NUM_CH; c++) if (seq_seen[c] != exp_total) return 1'b0;
    return 1'b1;
  endfunction

  // Earliest legal slot of the next sequencer command of a channel, from the
  // channel model and the PREA to MRW spacing of the old set. The sequencer
  // sees its command in the slot one cycle after the pick, so its commands
  // are at least two cycles apart.
  function automatic int next_earliest(int c);
    int   e;
    cmd_t cmd;
    cmd = exp_q[c][0];
    e   = earliest(c, cmd.op);
    if (seq_seen[c] == 1) e = max2(e, prea_slot[c] + at_least1(run_old.trpab));
    if (prev_seq_slot[c] >= 0) e = max2(e, prev_seq_slot[c] + 2);
    return e;
  endfunction

  // One cycle of the switch: is it a wait cycle of the overhead definition
  // (Interface Specification, section 13.3)?
  function automatic logic cycle_is_wait(int n);
    logic w;
    w = ((phy_freq_req ^ phy_freq_ack) != '0) || (clkm_req != clkm_ack) ||
        ((phy_train_start | phy_train_done) != '0);
    for (int c = 0; c < NUM_CH; c++) if (n < hold_end[c]) w = 1'b1;
    if (swap_cycle >= 0 && n >= swap_cycle && n < swap_cycle + at_least1(run_set.tfc)) w = 1'b1;
    return w;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !monitor_on) begin
      // nothing
    end else begin
      // Holds of the commands in the slots, from the set active at each one
      for (int c = 0; c < NUM_CH; c++) begin
        if (model_clear) hold_end[c] = 0;
        else if (slot_v[c]) hold_end[c] = max2(hold_end[c], cyc + hold_of(slot_op[c], act));
      end

      // Recovery handshake of initialization
      if (run_kind == KIND_INIT) begin
        if (phy_init_req != '0 && rec_rise < 0) begin
          rec_rise = cyc;
          if (phy_init_req != '1) $fatal(1, "cycle %0d: phy_init_req not raised together", cyc);
          if (phy_freq_ack != '0 || clkm_ack)
            $fatal(1, "cycle %0d: recovery requested with an acknowledge high", cyc);
        end
        if (rec_rise >= 0 && rec_end < 0 && phy_init_req == '0 && phy_init_ack == '0) rec_end = cyc;
        for (int c = 0; c < NUM_CH; c++)
        if (slot_v[c] && (phy_init_req[c] || phy_init_ack[c]))
          $fatal(1, "cycle %0d ch%0d: command during the recovery handshake", cyc, c);
      end

      // Acceptance is the access phase of the request write
      if (run_kind != KIND_NONE && accept_cycle < 0 && apb_psel && apb_penable && apb_pready &&
          apb_pwrite && apb_pstrb[0] &&
          (((run_kind == KIND_SWITCH) && (apb_paddr == REG_FSP_SWITCH)) ||
           ((run_kind == KIND_INIT) && (apb_paddr == REG_CTRL) && apb_pwdata[CTRL_INIT_START])))
        accept_cycle = cyc;

      // No command during the handshakes, and none before tFC of the new set
      for (int c = 0; c < NUM_CH; c++) begin
        if (slot_v[c]) begin
          if (phy_freq_req[c] || phy_freq_ack[c])
            $fatal(1, "cycle %0d ch%0d: command during the frequency handshake", cyc, c);
          if (clkm_req || clkm_ack)
            $fatal(1, "cycle %0d ch%0d: command during the clock-manager handshake", cyc, c);
          if (swap_cycle >= 0 && cyc < swap_cycle + max2(run_set.tfc, SWAP_GAP))
            $fatal(
                1,
                "cycle %0d ch%0d: command %0d before tFC %0d after the swap at %0d",
                cyc,
                c,
                slot_op[c],
                run_set.tfc,
                swap_cycle
            );
          if (run_kind == KIND_INIT && swap_cycle < 0)
            $fatal(1, "cycle %0d ch%0d: command before the boot handshakes", cyc, c);
        end
      end

      // Sequencer commands against the expected list
      for (int c = 0; c < NUM_CH; c++) begin
        if (slot_v[c] && slot_seq[c]) begin
          cmd_t exp_cmd;
          if (run_kind == KIND_NONE || exp_q[c].size() == 0)
            $fatal(1, "cycle %0d ch%0d: unexpected sequencer command %0d", cyc, c, slot_op[c]);
          exp_cmd = exp_q[c].pop_front();
          if (slot_op[c] != exp_cmd.op ||
              (exp_cmd.op == MDC_OP_MRW && (slot_mra[c] != exp_cmd.mra || slot_mrop[c] != exp_cmd.mrop)))
            $fatal(
                1,
                "cycle %0d ch%0d: command %0d op %0d mra %0d mrop %h, expected op %0d mra %0d mrop %h",
                cyc,
                c,
                seq_seen[c],
                slot_op[c],
                slot_mra[c],
                slot_mrop[c],
                exp_cmd.op,
                exp_cmd.mra,
                exp_cmd.mrop
            );
          if (exp_cmd.op == MDC_OP_PREA) begin
            prea_slot[c] = cyc;
            for (int o = 0; o < NUM_CH; o++)
            if (run_kind == KIND_SWITCH && !ref_done[o])
              $fatal(1, "cycle %0d ch%0d: PREA before the refresh engine of ch%0d was done", cyc, c, o);
          end
          if (seq_seen[c] == 1 && cyc < prea_slot[c] + at_least1(run_old.trpab))
            $fatal(
                1,
                "cycle %0d ch%0d: first MRW %0d cycles after PREA, tRPab %0d",
                cyc,
                c,
                cyc - prea_slot[c],
                run_old.trpab
            );
          if (exp_cmd.op == MDC_OP_ZQL) zql_slot[c] = cyc;
          prev_seq_slot[c] = cyc;
          seq_seen[c]++;
        end
      end

      // Every sequencer command after the PREA is presented on the first
      // cycle that its channel's timing allows, whatever the other channel does
      for (int c = 0; c < NUM_CH; c++) begin
        if (run_kind != KIND_NONE && seq_seen[c] >= 1 && exp_q[c].size() > 0 &&
            (cyc + 1 >= next_earliest(c))) begin
          cmd_t exp_cmd;
          exp_cmd = exp_q[c][0];
          first_legal_checks++;
          if (!seq_mreq_valid[c] || seq_mreq_op[c*5+:5] != exp_cmd.op)
            $fatal(
                1,
                "cycle %0d ch%0d: command %0d (op %0d) legal but not presented (valid %0b op %0d)",
                cyc,
                c,
                seq_seen[c],
                exp_cmd.op,
                seq_mreq_valid[c],
                seq_mreq_op[c*5+:5]
            );
        end
      end

      // Step order of a switch
      if (run_kind == KIND_SWITCH) begin
        if (hold_rise < 0 && seq_hold != '0) begin
          hold_rise = cyc;
          if (seq_hold != '1) $fatal(1, "cycle %0d: seq_hold not raised on every channel", cyc);
          if (cyc != accept_cycle + 2)
            $fatal(
                1, "cycle %0d: hold raised %0d cycles after acceptance", cyc, cyc - accept_cycle
            );
        end
        if (prep_rise < 0 && seq_ref_prep != '0) begin
          prep_rise = cyc;
          if (hold_rise < 0) $fatal(1, "cycle %0d: refresh preparation before the hold", cyc);
          for (int c = 0; c < NUM_CH; c++)
          if (cyc < flight_end[c])
            $fatal(1, "cycle %0d ch%0d: preparation with data in flight", cyc, c);
        end
      end
      if (cmd_first < 0 && seq_mreq_valid != '0) begin
        cmd_first = cyc;
        if (run_kind == KIND_SWITCH && prep_rise < 0)
          $fatal(1, "cycle %0d: PREA requested before the refresh preparation", cyc);
        if (run_kind == KIND_INIT && swap_cycle < 0)
          $fatal(1, "cycle %0d: initialization command before the boot handshakes", cyc);
      end
      if (settle_start < 0 && cmd_first >= 0 && all_seq_issued()) settle_start = cyc;

      if (req_rise < 0 && phy_freq_req != '0) begin
        req_rise = cyc;
        if (phy_freq_req != '1) $fatal(1, "cycle %0d: phy_freq_req not raised together", cyc);
        if (run_kind == KIND_SWITCH) begin
          if (!all_seq_issued()) $fatal(1, "cycle %0d: PHY handshake before every MRW", cyc);
          for (int c = 0; c < NUM_CH; c++)
          if (cyc < max2(max2(rdy_any[c], rdy_oth[c]), max2(rdy_mr[c], rdy_zql[c])))
            $fatal(1, "cycle %0d ch%0d: PHY handshake with timing still running", cyc, c);
        end
        if (run_kind == KIND_INIT && (seq_seen[0] != 0 || seq_seen[NUM_CH-1] != 0))
          $fatal(1, "cycle %0d: boot handshake after device commands", cyc);
        if (run_kind == KIND_INIT && rec_end < 0)
          $fatal(1, "cycle %0d: boot handshake before the recovery handshake finished", cyc);
      end
      for (int c = 0; c < NUM_CH; c++) begin
        if (phy_freq_req[c] && phy_freq_fsp[c*2+:2] != 2'(run_target))
          $fatal(
              1,
              "cycle %0d ch%0d: phy_freq_fsp %0d, expected %0d",
              cyc,
              c,
              phy_freq_fsp[c*2+:2],
              run_target
          );
        if (phy_freq_ack[c] && !phy_freq_req[c] && req_rise >= 0) phy_done_count[c] = 1;
      end
      if (clkm_rise < 0 && clkm_req) begin
        clkm_rise = cyc;
        if (clkm_fsp != 2'(run_target))
          $fatal(1, "cycle %0d: clkm_fsp %0d, expected %0d", cyc, clkm_fsp, run_target);
        for (int c = 0; c < NUM_CH; c++)
        if (phy_done_count[c] == 0 || phy_freq_ack[c] || phy_freq_req[c])
          $fatal(1, "cycle %0d: clkm_req before the PHY handshake of ch%0d finished", cyc, c);
        if (run_kind == KIND_INIT && req_rise < 0) $fatal(1, "clock manager before the PHYs");
      end
      // The swap comes in the first cycle in which the sequencer sees both
      // clock-manager signals low after the acknowledge
      if (clkm_rise >= 0 && clkm_ack) clkm_ack_seen = 1;
      if (clkm_ack_seen != 0 && swap_cycle < 0 && !clkm_req && !clkm_ack && !seq_swap)
        $fatal(1, "cycle %0d: clock-manager handshake over and no swap", cyc);
      if (seq_swap) begin
        swap_count++;
        swap_cycle = cyc;
        act = run_set;
        if (run_kind == KIND_NONE) $fatal(1, "cycle %0d: swap outside a sequence", cyc);
        if (seq_swap_fsp != 2'(run_target))
          $fatal(1, "cycle %0d: swap to set %0d, expected %0d", cyc, seq_swap_fsp, run_target);
        if (clkm_rise < 0 || clkm_req || clkm_ack)
          $fatal(1, "cycle %0d: swap before the clock-manager handshake finished", cyc);
        if (swap_count > 1) $fatal(1, "cycle %0d: second swap in one sequence", cyc);
      end
      if (swap_cycle >= 0 && cyc == swap_cycle + 1) begin
        if (tset_active[TS_TFC_LSB+:TS_TFC_W] != 12'(run_set.tfc) ||
            tset_active[TS_TRPAB_LSB+:TS_TRPAB_W] != 8'(run_set.trpab) ||
            tset_active[TS_MRCNT_LSB+:TS_MRCNT_W] != 5'(run_set.mrcnt) ||
            tset_active[TS_WDLY_LSB+:TS_WDLY_W] != 6'(run_set.wdly) ||
            tset_active[TS_RDLY_LSB+:TS_RDLY_W] != 6'(run_set.rdly) ||
            tset_active[TS_RWIN_LSB+:TS_RWIN_W] != 4'(run_set.rwin))
          $fatal(1, "cycle %0d: active copy after the swap differs from the committed target", cyc);
      end
      if (run_kind == KIND_SWITCH && first_new < 0 && swap_cycle >= 0 && phy_cmd_valid != '0)
        first_new = cyc;

      // Traffic is released so that a pick in the first free cycle lands on
      // the first slot after tFC (Interface Specification, section 13.1), or
      // in the cycle after retraining has finished
      if (run_kind == KIND_SWITCH && swap_cycle >= 0 && cyc > swap_cycle) begin
        if (train_clear < 0 && (seq_train_req & ~seq_train_done) == '0) train_clear = cyc;
        if (hold_fall < 0 && seq_hold == '0) begin
          int release_at;
          hold_fall  = cyc;
          release_at = max2(swap_cycle + max2(run_set.tfc, SWAP_GAP) - 1, train_clear + 1);
          if (train_clear < 0 || cyc != release_at)
            $fatal(
                1,
                "cycle %0d: hold released, expected cycle %0d (swap %0d, tFC %0d, retraining over at %0d)",
                cyc,
                release_at,
                swap_cycle,
                run_set.tfc,
                train_clear
            );
        end
      end

      // Overhead: cycles from acceptance to the first command under the new set
      if (run_kind == KIND_SWITCH && first_new < 0 && accept_cycle >= 0 && cyc >= accept_cycle) begin
        ov_total++;
        if (cycle_is_wait(cyc)) ov_wait++;
      end
      if (run_kind == KIND_SWITCH && first_new == cyc) begin
        ov_result = ov_total - ov_wait;
        if (ov_result > ov_max) ov_max = ov_result;
      end

      if (seq_switch_done) begin
        if (run_kind != KIND_SWITCH) $fatal(1, "cycle %0d: switch done outside a switch", cyc);
        done_cycle = cyc;
        if (swap_count != 1) $fatal(1, "cycle %0d: switch done after %0d swaps", cyc, swap_count);
        if ((seq_train_req & ~seq_train_done) != '0)
          $fatal(1, "cycle %0d: switch done with retraining outstanding", cyc);
      end
      if (seq_init_done) begin
        if (run_kind != KIND_INIT) $fatal(1, "cycle %0d: init done outside initialization", cyc);
        done_cycle = cyc;
        if (!all_seq_issued()) $fatal(1, "cycle %0d: init done before every command", cyc);
        for (int c = 0; c < NUM_CH; c++)
        if (cyc + 1 < zql_slot[c] + at_least1(run_set.tzqlat))
          $fatal(1, "cycle %0d ch%0d: init done before tZQLAT", cyc, c);
      end
      if (run_kind != KIND_NONE && accept_cycle >= 0 && cyc > accept_cycle + 2 && seq_ready &&
          done_cycle < 0)
        $fatal(1, "cycle %0d: seq_ready high during a sequence", cyc);
      if (switch_req && run_kind == KIND_SWITCH && cyc != accept_cycle + 1)
        $fatal(1, "cycle %0d: second switch request accepted", cyc);
      if (seq_train_req != '0 && run_kind != KIND_SWITCH)
        $fatal(1, "cycle %0d: retraining requested outside a switch", cyc);
    end
  end

  // ==========================================================================
  // APB access
  // ==========================================================================
  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           output int access_cycle);
    @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = 1'b1;
    apb_paddr = addr;
    apb_pwdata = data;
    apb_pstrb = 4'hF;
    apb_pprot = 3'b001;
    @(negedge clk);
    apb_penable = 1'b1;
    #1;
    while (!apb_pready) begin
      @(negedge clk);
      #1;
    end
    access_cycle = cyc;
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data);
    int unused_cycle;
    apb_write(addr, data, unused_cycle);
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = addr;
    apb_pstrb = 4'h0;
    @(negedge clk);
    apb_penable = 1'b1;
    #1;
    while (!apb_pready) begin
      @(negedge clk);
      #1;
    end
    data = apb_prdata;
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  // ==========================================================================
  // Timing sets
  // ==========================================================================
  function automatic tset_t random_set();
    tset_t set;
    set.trpab  = $urandom_range(0, 24);
    set.tmrw   = $urandom_range(0, 12);
    set.tmrd   = $urandom_range(0, 14);
    set.trfcab = $urandom_range(20, 140);
    set.tzqlat = $urandom_range(1, 30);
    set.tzqcal = $urandom_range(1, 60);
    set.wdly   = $urandom_range(4, 20);
    set.rdly   = $urandom_range(2, 30);
    set.rwin   = $urandom_range(0, 3);
    case ($urandom_range(
        0, 3
    ))
      0: set.tfc = $urandom_range(0, 2);
      default: set.tfc = $urandom_range(3, 200);
    endcase
    case ($urandom_range(
        0, 5
    ))
      0: set.mrcnt = 0;
      1: set.mrcnt = 16;
      2: set.mrcnt = $urandom_range(17, 31);
      default: set.mrcnt = $urandom_range(1, 15);
    endcase
    for (int i = 0; i < 16; i++) set.mr[i] = 16'($urandom);
    return set;
  endfunction

  task automatic write_shadow(input int s, input tset_t set);
    logic [11:0] base;
    base = REG_TSET_SHADOW + 12'(s) * REG_TSET_STRIDE;
    wr(base + 12'd4 * 1, 32'(set.trpab));
    wr(base + 12'd4 * 4, (32'(set.tmrd) << 24) | (32'(set.tmrw) << 16));
    wr(base + 12'd4 * 5, 32'(set.trfcab));
    wr(base + 12'd4 * 8, 32'(set.tzqlat) << 16);
    wr(base + 12'd4 * 9, (32'(set.tfc) << 16) | 32'(set.tzqcal));
    wr(base + 12'd4 * 10, (32'(set.rwin) << 16) | (32'(set.rdly) << 8) | 32'(set.wdly));
    wr(base + 12'd4 * 15, 32'(set.mrcnt));
    for (int i = 0; i < 16; i++) wr(base + 12'(4 * (16 + i)), 32'(set.mr[i]));
    shadow[s] = set;
    dirty[s]  = 1'b1;
  endtask

  // ==========================================================================
  // Sequences
  // ==========================================================================
  logic [31:0] ctrl_value;

  task automatic wait_done(input string what);
    int start;
    start = cyc;
    while (done_cycle < 0) begin
      @(posedge clk);
      if (cyc - start > SEQ_TIMEOUT) $fatal(1, "%s did not finish", what);
    end
    repeat (3) @(posedge clk);
  endtask

  task automatic randomize_delays(input int long_ref);
    phy_delay_max   = $urandom_range(0, 20);
    clkm_delay_max  = $urandom_range(0, 40);
    train_delay_max = $urandom_range(0, 30);
    ref_delay_max   = $urandom_range(0, 4);
    for (int c = 0; c < NUM_CH; c++) begin
      ref_plan[c] = (long_ref != 0) ? $urandom_range(1, 4) : (($urandom_range(0, 3) == 0) ? 1 : 0);
    end
  endtask

  task automatic run_init(input int boot, input int train_en);
    run_kind = KIND_INIT;
    run_target = boot;
    run_set = commit[boot];
    run_old = commit[boot];
    run_train = 0;
    dev_fsp = 0;
    expect_sequence(KIND_INIT, run_set);
    ctrl_value = (32'(train_en) << CTRL_TRAIN_EN) | (32'(boot) << CTRL_BOOT_FSP_LSB);
    act = run_set;
    wr(REG_CTRL, ctrl_value | 32'h1);
    wait_done("initialization");
    if (!init_done) $fatal(1, "INIT_DONE not set after initialization");
    if (active_fsp != 2'(boot))
      $fatal(1, "ACTIVE_FSP %0d after init, expected %0d", active_fsp, boot);
    run_kind = KIND_NONE;
    $display("INFO init to set %0d done at cycle %0d", boot, done_cycle);
  endtask

  // Switch with an optional event in the middle: 1 second request, 2 commit
  // of the target, 3 reset during the PHY handshake
  task automatic run_switch(input int target, input int mid_event);
    logic [31:0] value;
    int          unused_cycle;
    run_kind = KIND_SWITCH;
    run_target = target;
    run_set = commit[target];
    run_old = act;
    run_train = int'(ctrl_value[CTRL_TRAIN_EN]);
    expect_sequence(KIND_SWITCH, run_set);
    traf_kick = 1'b1;
    apb_write(REG_FSP_SWITCH, 32'(target), unused_cycle);
    traf_kick = 1'b0;

    if (mid_event == 1) begin
      wr(REG_IRQ_STATUS, 32'hFFFF_FFFF);
      repeat ($urandom_range(0, 30)) @(negedge clk);
      if (done_cycle < 0) begin
        if (seq_ready) $fatal(1, "seq_ready high during a switch");
        wr(REG_FSP_SWITCH, 32'((target + 1) % NUM_SETS));
        rd(REG_IRQ_STATUS, value);
        if (!value[IRQ_SWITCH_REFUSED]) $fatal(1, "second switch request not refused");
        rd(REG_SWITCH_CYC, value);
        if (first_new < 0 && value[15:0] != 16'(switch_cyc_last))
          $fatal(1, "SWITCH_CYC %0d during a switch, expected the last value %0d", value[15:0],
                 switch_cyc_last);
        refused_seen++;
      end
    end
    if (mid_event == 2) begin
      repeat ($urandom_range(0, 20)) @(negedge clk);
      if (done_cycle < 0) begin
        wr(REG_COMMIT, 32'(1) << target);
        rd(REG_STATUS, value);
        if (done_cycle < 0 && !value[4]) $fatal(1, "commit to the switch target not held");
      end else begin
        wr(REG_COMMIT, 32'(1) << target);
      end
    end
    if (mid_event == 3) begin
      while (phy_freq_ack == '0) @(negedge clk);
      rst_n = 1'b0;
      repeat ($urandom_range(1, 4)) @(negedge clk);
      rst_n = 1'b1;
      run_kind = KIND_NONE;
      $display("INFO reset during the PHY handshake of a switch at cycle %0d", cyc);
      return;
    end

    wait_done("switch");
    if (first_new < 0) $fatal(1, "no command after the switch");
    rd(REG_SWITCH_CYC, value);
    if (value[15:0] != 16'(first_new - accept_cycle))
      $fatal(
          1,
          "switch to %0d: SWITCH_CYC %0d, expected %0d from acceptance at %0d to the first command at %0d",
          target,
          value[15:0],
          first_new - accept_cycle,
          accept_cycle,
          first_new
      );
    switch_cyc_last = first_new - accept_cycle;
    if (ov_result > BUDGET)
      $fatal(1, "switch overhead %0d cycles over the budget of %0d", ov_result, BUDGET);
    if (active_fsp != 2'(target)) $fatal(1, "ACTIVE_FSP %0d, expected %0d", active_fsp, target);
    $display(
        "MEASURE switch %0d to set %0d: overhead %0d cycles, total %0d, SWITCH_CYC %0d, mrcnt %0d, refreshes %0d/%0d",
        switches_done, target, ov_result, ov_total, switch_cyc_last, run_set.mrcnt, ref_plan[0],
        ref_plan[NUM_CH-1]);
    dev_fsp = 1 - dev_fsp;
    act = run_set;
    run_kind = KIND_NONE;
    switches_done++;
    if (mid_event == 2) begin
      commit[target] = shadow[target];
      dirty[target]  = 1'b0;
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  int seed;

  task automatic reset_models();
    model_clear = 1'b1;
    @(negedge clk);
    @(negedge clk);
    model_clear = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = 3'b001;
    monitor_on = 1'b0;
    run_kind = KIND_NONE;
    accept_cycle = 0;
    done_cycle = -1;
    ov_max = 0;
    switches_done = 0;
    refused_seen = 0;
    first_legal_checks = 0;
    switch_cyc_last = 0;
    traf_kick = 1'b0;
    phy_clear = 1'b1;
    model_clear = 1'b1;
    randomize_delays(0);
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    phy_clear = 1'b0;
    model_clear = 1'b0;
    rst_n = 1'b1;
    monitor_on = 1'b1;

    // Sets: written, committed, then initialization from a random boot set
    for (int s = 0; s < NUM_SETS; s++) write_shadow(s, random_set());
    wr(REG_COMMIT, 32'hF);
    for (int s = 0; s < NUM_SETS; s++) begin
      commit[s] = shadow[s];
      dirty[s]  = 1'b0;
    end
    run_init($urandom_range(0, NUM_SETS - 1), $urandom_range(0, 1));

    for (int i = 0; i < NUM_SWITCHES; i++) begin
      int target;
      int mid_event;
      target = $urandom_range(0, NUM_SETS - 1);
      mid_event = 0;
      randomize_delays(int'((i % 4) == 1));

      // Switch to a set rewritten but not committed, then commit it later
      if (i % 6 == 3) write_shadow(target, random_set());
      if (i % 6 == 5) begin
        for (int s = 0; s < NUM_SETS; s++) begin
          if (dirty[s]) begin
            wr(REG_COMMIT, 32'(1) << s);
            commit[s] = shadow[s];
            dirty[s]  = 1'b0;
          end
        end
      end
      if (i % 8 == 2) mid_event = 1;
      if (i % 8 == 6) begin
        mid_event = 2;
        write_shadow(target, random_set());
      end
      if (i == NUM_SWITCHES / 2) mid_event = 3;

      // Retraining on or off, the boot set kept
      ctrl_value[CTRL_TRAIN_EN] = 1'($urandom_range(0, 1));
      wr(REG_CTRL, ctrl_value);

      run_switch(target, mid_event);

      if (mid_event == 3) begin
        reset_models();
        dev_fsp = 0;
        for (int s = 0; s < NUM_SETS; s++) write_shadow(s, random_set());
        wr(REG_COMMIT, 32'hF);
        for (int s = 0; s < NUM_SETS; s++) begin
          commit[s] = shadow[s];
          dirty[s]  = 1'b0;
        end
        run_init($urandom_range(0, NUM_SETS - 1), $urandom_range(0, 1));
      end
    end

    if (refused_seen == 0) $fatal(1, "no second request was tried during a switch");
    if (first_legal_checks == 0) $fatal(1, "no sequencer command was checked for its first legal cycle");
    $display("RESULT switches %0d, worst overhead %0d cycles, budget %0d, %0d first-legal-cycle checks",
             switches_done, ov_max, BUDGET, first_legal_checks);
    $display("PASS tb_fsp_seq seed %0d", seed);
    $finish;
  end

endmodule
