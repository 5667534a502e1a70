// ============================================================================
// mdc_refresh.v : channel refresh engine and MR4 polling
// ============================================================================

module mdc_refresh (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Configuration
    // ------------------------------------------------------------------------
    input wire [31:0] cfg_ctrl,
    input wire [31:0] cfg_ref0,
    input wire [31:0] cfg_ref1,
    input wire [31:0] cfg_ref_rate,
    input wire [31:0] cfg_maint_win,
    input wire        ref_tick,
    input wire [11:0] tset_refiab,
    input wire [11:0] tset_refipb,
    input wire [11:0] tset_tick,
    input wire [11:0] tset_trfcab,
    input wire [11:0] tset_trfcpb,
    input wire [ 7:0] tset_trpab,
    input wire [ 7:0] tset_trppb,
    input wire [ 7:0] tset_tpbr2pbr,
    input wire        init_done,

    // ------------------------------------------------------------------------
    // Waits of a refresh at its deadline
    // ------------------------------------------------------------------------
    input wire [ 7:0] tset_tppd,
    input wire [ 7:0] tset_tmrd,
    input wire [ 7:0] tset_tzqlat,
    input wire [ 7:0] tset_tcke,
    input wire [ 7:0] tset_txp,
    input wire [11:0] tset_txsr,

    // ------------------------------------------------------------------------
    // Progress condition
    // ------------------------------------------------------------------------
    input wire [31:0] cfg_txq,
    input wire [31:0] cfg_sched0,
    input wire [ 7:0] tset_trcd,
    input wire [ 7:0] tset_tras,
    input wire [ 7:0] tset_trc,
    input wire [ 7:0] tset_trrd,
    input wire [ 7:0] tset_tfaw,
    input wire [ 7:0] tset_tccdl,
    input wire [ 7:0] tset_trtw,
    input wire [ 7:0] tset_twtrl,
    input wire [ 7:0] tset_trtp,
    input wire [ 7:0] tset_twtp,
    input wire [ 7:0] tset_trdaact,
    input wire [ 7:0] tset_twraact,
    input wire [ 7:0] tset_tpbr2act,
    input wire [ 3:0] tset_rwin,
    input wire [ 1:0] tset_caact,
    input wire [ 1:0] tset_cacol,
    input wire [ 1:0] tset_capre,
    input wire [ 1:0] tset_caref,

    // ------------------------------------------------------------------------
    // Channel state
    // ------------------------------------------------------------------------
    input wire        chan_idle,
    input wire        port_chunk_pend,
    input wire [15:0] txq_bank_work,
    input wire [15:0] sched_bank_open,
    input wire        slot_valid,
    input wire [ 4:0] slot_op,
    input wire [ 3:0] slot_bank,
    input wire        slot_ap,
    input wire        slot_maint,
    input wire [ 1:0] slot_mreq,
    input wire        ab_ready_q,
    input wire        pwr_awake,
    input wire        tm_refab_ok,

    // ------------------------------------------------------------------------
    // Maintenance request
    // ------------------------------------------------------------------------
    output wire        mreq_valid,
    output wire [ 4:0] mreq_op,
    output wire [ 3:0] mreq_bank,
    output wire [ 7:0] mreq_mra,
    output wire [ 7:0] mreq_mrop,
    output wire        mreq_force,
    output wire [15:0] mreq_banks,
    output wire        mreq_want,

    // ------------------------------------------------------------------------
    // All-bank refresh together with the other channels
    // ------------------------------------------------------------------------
    output wire ab_want,
    output wire ab_force,
    output wire ab_ready,
    output wire ab_join_ok,
    input  wire pair_on,
    input  wire pair_want,
    input  wire pair_force,
    input  wire pair_ready,

    // ------------------------------------------------------------------------
    // MR4 results
    // ------------------------------------------------------------------------
    input wire       mrr_valid,
    input wire [1:0] mrr_mreq,
    input wire [7:0] mrr_data,
    input wire       mrr_err,

    // ------------------------------------------------------------------------
    // Headroom before a maintenance window
    // ------------------------------------------------------------------------
    input  wire       ref_prep_req,
    input  wire [7:0] ref_prep_win,
    input  wire       ref_prep_open,
    output wire       ref_prep_done,

    // ------------------------------------------------------------------------
    // Status
    // ------------------------------------------------------------------------
    output wire [2:0] st_temp_code,
    output reg        ev_temp_high,
    output reg        st_ref_unmet,
    output reg        ev_ref_unmet,
    output reg        st_prog_unmet,
    output reg        ev_prog_unmet
);

  `include "mdc_defs.vh"
  `include "mdc_regmap.vh"

  localparam DEBT_W = 8;
  localparam IVAL_W = 14;
  localparam MR4_W = 16;
  localparam IDLE_W = 8;
  localparam SUM_W = 10;
  localparam NUM_PAIRS = 8;
  localparam PAIR_W = 3;
  localparam SETTLE_W = 3;
  localparam PREP_W = 3;
  localparam SPARE_W = 4;
  localparam LEN_W = 26;
  localparam STEP_W = 4;
  localparam CAP_W = 5;
  localparam NEED_W = 13;

  localparam [SETTLE_W-1:0] SETTLE_CYCLES = 3'd3;
  localparam [PREP_W-1:0] PREP_SETTLED = 3'd4;
  localparam [MDC_MRA_W-1:0] MR4_ADDR = 8'd4;
  localparam [3:0] RATE_NOMINAL = 4'd4;
  localparam signed [DEBT_W-1:0] DEBT_MAX = 8'sd127;
  localparam signed [DEBT_W-1:0] DEBT_MIN = -8'sd128;
  localparam [SPARE_W-1:0] SPARE_MAX = 4'hF;
  localparam [STEP_W-1:0] STEP_FIRST = 4'd1;
  localparam [STEP_W-1:0] STEP_LAST = 4'd12;
  localparam [CAP_W-1:0] PREP_CAP = 5'd16;
  localparam [NEED_W-1:0] AB_SLACK = 13'd32;
  localparam [NEED_W-1:0] PB_SLACK = 13'd24;

  // ==========================================================================
  // Configuration fields
  // ==========================================================================

  wire cfg_ref_en = cfg_ctrl[CTRL_REF_EN];
  wire cfg_ref_pb = cfg_ctrl[CTRL_REF_PB];
  wire [3:0] cfg_postpone = cfg_ref0[REF_POSTPONE_LSB+:4];
  wire [3:0] cfg_pullin = cfg_ref0[REF_PULLIN_LSB+:4];
  wire [IDLE_W-1:0] cfg_idle = cfg_ref0[REF_IDLE_LSB+:IDLE_W];
  wire [MR4_W-1:0] cfg_mr4_period = cfg_ref1[REF_MR4_PERIOD_LSB+:MR4_W];
  wire [TEMP_CODE_W-1:0] cfg_temp_code = cfg_ref1[REF_TEMP_CODE_LSB+:TEMP_CODE_W];
  wire cfg_mr4_en = cfg_ref1[REF_MR4_EN];

  // A new pull-in limit is taken only between refreshes, so a refresh that
  // is already requested keeps the limit it was requested under. The load
  // does not wait for the request built in its cycle, which would put the
  // whole step decision in front of the limit flops. No request is built in
  // a cycle that changes the limit instead, except one at its deadline,
  // which does not depend on the limit.
  reg [3:0] ref_pullin_q;
  wire pullin_load;
  wire pullin_change;
  wire [3:0] pullin_next = pullin_load ? cfg_pullin : ref_pullin_q;

  wire signed [DEBT_W-1:0] postpone_s = {4'd0, cfg_postpone};
  wire signed [DEBT_W-1:0] pullin_neg_s = -$signed({4'd0, ref_pullin_q});
  wire signed [DEBT_W-1:0] pullin_cfg_neg_s = -$signed({4'd0, cfg_pullin});
  wire signed [DEBT_W-1:0] force_level_s = (cfg_postpone == 4'd0) ? 8'sd1 : postpone_s;

  // ==========================================================================
  // Enable, self-refresh and restart
  // ==========================================================================

  reg ref_sr_q;
  wire slot_sre = slot_valid && (slot_op == MDC_OP_SRE);
  wire slot_srx = slot_valid && (slot_op == MDC_OP_SRX);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_sr_q <= 1'b0;
    else if (slot_sre) ref_sr_q <= 1'b1;
    else if (slot_srx) ref_sr_q <= 1'b0;
  end

  // Every deadline restarts while the engine is stopped, so enable and SRX
  // both count every bank as refreshed.
  wire ref_run = cfg_ref_en && init_done && !ref_sr_q;

  // ==========================================================================
  // Refresh-rate code and interval length
  // ==========================================================================

  reg [TEMP_CODE_W-1:0] ref_code_q;
  reg ref_code_valid_q;
  wire mrr_mine = mrr_valid && (mrr_mreq == MDC_MREQ_REFRESH[1:0]);
  wire mrr_good = mrr_mine && !mrr_err;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_code_q <= {TEMP_CODE_W{1'b0}};
      ref_code_valid_q <= 1'b0;
      ev_temp_high <= 1'b0;
    end else begin
      ev_temp_high <= mrr_good && (mrr_data[TEMP_CODE_W-1:0] >= cfg_temp_code);
      if (mrr_good) begin
        ref_code_q <= mrr_data[TEMP_CODE_W-1:0];
        ref_code_valid_q <= 1'b1;
      end
    end
  end

  assign st_temp_code = ref_code_q;

  reg [3:0] rate_entry;
  always @(*) begin
    case (ref_code_q)
      3'd0: rate_entry = cfg_ref_rate[3:0];
      3'd1: rate_entry = cfg_ref_rate[7:4];
      3'd2: rate_entry = cfg_ref_rate[11:8];
      3'd3: rate_entry = cfg_ref_rate[15:12];
      3'd4: rate_entry = cfg_ref_rate[19:16];
      3'd5: rate_entry = cfg_ref_rate[23:20];
      3'd6: rate_entry = cfg_ref_rate[27:24];
      default: rate_entry = cfg_ref_rate[31:28];
    endcase
  end

  wire [3:0] rate_mult = (!cfg_mr4_en || !ref_code_valid_q) ? RATE_NOMINAL :
      ((rate_entry == 4'd0) ? 4'd1 : rate_entry);
  wire [11:0] refi = cfg_ref_pb ? tset_refipb : tset_refiab;
  wire [15:0] refi_scaled = refi * rate_mult;

  wire [IVAL_W-1:0] ival_next = (refi_scaled[15:2] == {IVAL_W{1'b0}}) ?
      {{(IVAL_W - 1) {1'b0}}, 1'b1} : refi_scaled[15:2];

  reg [IVAL_W-1:0] ref_ival_next_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_ival_next_q <= {{(IVAL_W - 1) {1'b0}}, 1'b1};
    else ref_ival_next_q <= ival_next;
  end

  // ==========================================================================
  // Interval counter
  // ==========================================================================

  reg [IVAL_W-1:0] ref_ival_cnt_q;
  reg [IVAL_W-1:0] ref_ival_len_q;
  reg ref_due_q;
  reg ref_run_q;
  wire [IVAL_W-1:0] ival_cnt_inc = ref_ival_cnt_q + 1'b1;
  wire ival_end = ival_cnt_inc >= ref_ival_len_q;
  wire ival_first_end = ~|ival_next[IVAL_W-1:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_run_q <= 1'b0;
    else ref_run_q <= ref_run;
  end

  // A new multiplier takes effect when the running interval ends. The
  // first running cycle takes its length from the mode and code of that
  // cycle, because the write that sets REF_EN can change REF_PB as well and
  // the length loaded while stopped is then the one of the other mode.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_ival_cnt_q <= {IVAL_W{1'b0}};
      ref_ival_len_q <= {{(IVAL_W - 1) {1'b0}}, 1'b1};
      ref_due_q <= 1'b0;
    end else if (!ref_run) begin
      ref_ival_cnt_q <= {IVAL_W{1'b0}};
      ref_ival_len_q <= ival_next;
      ref_due_q <= 1'b0;
    end else if (!ref_run_q) begin
      ref_ival_cnt_q <= {{(IVAL_W - 1) {1'b0}}, ref_tick && !ival_first_end};
      ref_ival_len_q <= ival_next;
      ref_due_q <= ref_tick && ival_first_end;
    end else if (ref_tick) begin
      ref_due_q <= ival_end;
      if (ival_end) begin
        ref_ival_cnt_q <= {IVAL_W{1'b0}};
        ref_ival_len_q <= ref_ival_next_q;
      end else begin
        ref_ival_cnt_q <= ival_cnt_inc;
      end
    end else begin
      ref_due_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Request registers and grant decode
  // ==========================================================================
  // A grant is seen as the engine's own command in the slot register, one
  // cycle after the pick.

  reg ref_req_valid_q;
  reg ref_req_own_q;
  reg ref_prep_done_q;
  reg [4:0] ref_req_op_q;
  reg [3:0] ref_req_bank_q;
  reg ref_req_force_q;
  reg [15:0] ref_req_banks_q;
  reg ref_sent_force_q;

  wire slot_own = slot_valid && slot_maint && (slot_mreq == MDC_MREQ_REFRESH[1:0]);
  wire grant_refpb = slot_own && (slot_op == MDC_OP_REFPB);
  wire grant_refab = slot_own && (slot_op == MDC_OP_REFAB);
  wire grant_ref = grant_refab || grant_refpb;
  wire grant_close = slot_own && ((slot_op == MDC_OP_PRE) || (slot_op == MDC_OP_PREA));
  wire grant_mrr = slot_own && (slot_op == MDC_OP_MRR);

  // ==========================================================================
  // Debt
  // ==========================================================================

  reg signed [DEBT_W-1:0] ref_debt_q;

  wire debt_up = ref_due_q && !grant_ref && (ref_debt_q != DEBT_MAX);
  wire debt_down = !ref_due_q && grant_ref && (ref_debt_q != DEBT_MIN);
  wire signed [DEBT_W-1:0] debt_inc = ref_debt_q + 8'sd1;
  wire signed [DEBT_W-1:0] debt_dec = ref_debt_q - 8'sd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_debt_q <= {DEBT_W{1'b0}};
    else if (!ref_run) ref_debt_q <= {DEBT_W{1'b0}};
    else if (debt_up) ref_debt_q <= debt_inc;
    else if (debt_down) ref_debt_q <= debt_dec;
  end

  // Debt thresholds
  // Each threshold is registered from the value the debt takes at the same
  // edge, so that it never trails a due or a grant. The due and the grant
  // only select among compares of the three candidates.
  reg ref_debt_force_q;
  reg ref_debt_pos_q;
  reg ref_above_pullin_q;
  reg ref_prep_debt_q;
  reg ref_prep_debt_grant_q;
  reg ref_room_lost_q;
  reg ref_room_edge_q;
  reg [SPARE_W-1:0] ref_prep_spare_q;
  wire signed [SUM_W-1:0] win_wide = {2'b00, ref_prep_win};
  wire signed [SUM_W-1:0] target_wide = win_wide + {{(SUM_W - SPARE_W) {1'b0}}, ref_prep_spare_q};
  wire signed [SUM_W-1:0] postpone_wide = {6'd0, cfg_postpone};
  wire signed [SUM_W-1:0] debt_wide = {{(SUM_W - DEBT_W) {ref_debt_q[DEBT_W-1]}}, ref_debt_q};
  wire signed [SUM_W-1:0] inc_wide = {{(SUM_W - DEBT_W) {debt_inc[DEBT_W-1]}}, debt_inc};
  wire signed [SUM_W-1:0] dec_wide = {{(SUM_W - DEBT_W) {debt_dec[DEBT_W-1]}}, debt_dec};

  wire [2:0] force_cand = {
    debt_dec >= force_level_s, debt_inc >= force_level_s, ref_debt_q >= force_level_s
  };
  wire [2:0] pos_cand = {debt_dec > 8'sd0, debt_inc > 8'sd0, ref_debt_q > 8'sd0};
  wire [2:0] pullin_cand = {
    debt_dec > pullin_neg_s, debt_inc > pullin_neg_s, ref_debt_q > pullin_neg_s
  };
  wire [2:0] pullin_cfg_cand = {
    debt_dec > pullin_cfg_neg_s, debt_inc > pullin_cfg_neg_s, ref_debt_q > pullin_cfg_neg_s
  };
  wire [2:0] prep_cand = {
    dec_wide + target_wide > postpone_wide,
    inc_wide + target_wide > postpone_wide,
    debt_wide + target_wide > postpone_wide
  };

  // The headroom threshold is also kept for one debt less, which is the debt
  // that a REFPB granted in the next cycle leaves. The step built in that
  // grant cycle then reads a flop instead of adding the window input.
  wire signed [SUM_W-1:0] dec_two_wide = debt_wide - 10'sd2;
  wire [3:0] prep_grant_cand = {
    target_wide > postpone_wide + 10'sd1,
    dec_two_wide + target_wide > postpone_wide,
    prep_cand[0],
    prep_cand[2]
  };
  wire [2:0] lost_cand = {
    dec_wide + win_wide > postpone_wide,
    inc_wide + win_wide > postpone_wide,
    debt_wide + win_wide > postpone_wide
  };
  wire [2:0] edge_cand = {
    dec_wide + win_wide >= postpone_wide,
    inc_wide + win_wide >= postpone_wide,
    debt_wide + win_wide >= postpone_wide
  };

  // Candidate 0 is the debt kept, 1 the debt raised and 2 the debt lowered
  wire [1:0] debt_sel = !ref_run ? 2'd3 : (debt_up ? 2'd1 : (debt_down ? 2'd2 : 2'd0));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_debt_force_q <= 1'b0;
      ref_debt_pos_q <= 1'b0;
      ref_above_pullin_q <= 1'b0;
      ref_prep_debt_q <= 1'b0;
      ref_prep_debt_grant_q <= 1'b0;
      ref_room_lost_q <= 1'b0;
      ref_room_edge_q <= 1'b0;
    end else if (debt_sel == 2'd3) begin
      ref_debt_force_q <= 1'b0;
      ref_debt_pos_q <= 1'b0;
      ref_above_pullin_q <= cfg_pullin != 4'd0;
      ref_prep_debt_q <= target_wide > postpone_wide;
      ref_prep_debt_grant_q <= prep_grant_cand[3];
      ref_room_lost_q <= win_wide > postpone_wide;
      ref_room_edge_q <= win_wide >= postpone_wide;
    end else begin
      ref_debt_force_q <= force_cand[debt_sel];
      ref_debt_pos_q <= pos_cand[debt_sel];
      ref_above_pullin_q <= pullin_load ? pullin_cfg_cand[debt_sel] : pullin_cand[debt_sel];
      ref_prep_debt_q <= prep_cand[debt_sel];
      ref_prep_debt_grant_q <= prep_grant_cand[debt_sel];
      ref_room_lost_q <= lost_cand[debt_sel];
      ref_room_edge_q <= edge_cand[debt_sel];
    end
  end

  // ==========================================================================
  // Pair ages, deadlines and pair choice
  // ==========================================================================

  wire [NUM_PAIRS-1:0] ref_round_q;
  wire ref_age_force_q;
  wire ref_age_pay_q;
  wire [PAIR_W-1:0] ref_oldest_q;
  wire [PAIR_W-1:0] ref_pref_q;
  wire [PAIR_W-1:0] ref_pref_skip_q;
  wire [NUM_PAIRS-1:0] ref_pair_work_q;
  wire ref_any_work_q;

  mdc_refresh_deadline u_deadline (
      .clk            (clk),
      .rst_n          (rst_n),
      .ref_run        (ref_run),
      .cfg_ref_pb     (cfg_ref_pb),
      .cfg_postpone   (cfg_postpone),
      .ref_due        (ref_due_q),
      .ref_force_next (force_cand[1]),
      .grant_refab    (grant_refab),
      .grant_refpb    (grant_refpb),
      .grant_pair     (slot_bank[PAIR_W-1:0]),
      .offer_pair     (ref_req_bank_q[PAIR_W-1:0]),
      .ref_prep_req   (ref_prep_req),
      .ref_prep_win   (ref_prep_win),
      .txq_bank_work  (txq_bank_work),
      .ref_round_q    (ref_round_q),
      .ref_age_force_q(ref_age_force_q),
      .ref_age_pay_q  (ref_age_pay_q),
      .ref_oldest_q   (ref_oldest_q),
      .ref_pref_q     (ref_pref_q),
      .ref_pref_skip_q(ref_pref_skip_q),
      .ref_pair_work_q(ref_pair_work_q),
      .ref_any_work_q (ref_any_work_q)
  );

  // ==========================================================================
  // Idle time and MR4 period
  // ==========================================================================

  // The idle terms arrive late from the queue and the ports, so they are
  // registered here before any policy uses them.
  reg ref_quiet_q;

  // A command of the power-state manager in the slot keeps the idle state of
  // the cycle before. Otherwise the PDX that a pull-in causes restarts the
  // idle count and withdraws the pull-in that it was issued for.
  wire power_slot = slot_valid && slot_maint && (slot_mreq == MDC_MREQ_POWER[1:0]);
  wire idle_now = chan_idle || (power_slot && ref_quiet_q);
  reg [IDLE_W-1:0] ref_idle_cnt_q;
  reg ref_idle_ok_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_quiet_q <= 1'b0;
      ref_idle_cnt_q <= {IDLE_W{1'b0}};
      ref_idle_ok_q <= 1'b0;
    end else begin
      ref_quiet_q   <= idle_now && !port_chunk_pend;
      ref_idle_ok_q <= ref_quiet_q && (ref_idle_cnt_q >= cfg_idle);
      if (!ref_quiet_q) ref_idle_cnt_q <= {IDLE_W{1'b0}};
      else if (ref_idle_cnt_q != {IDLE_W{1'b1}}) ref_idle_cnt_q <= ref_idle_cnt_q + 1'b1;
    end
  end

  wire chan_rest = ref_idle_ok_q && ref_quiet_q;

  reg [MR4_W-1:0] ref_mr4_cnt_q;
  reg ref_mr4_pend_q;
  wire [MR4_W-1:0] mr4_cnt_inc = ref_mr4_cnt_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_mr4_cnt_q  <= {MR4_W{1'b0}};
      ref_mr4_pend_q <= 1'b0;
    end else if (!ref_run || !cfg_mr4_en) begin
      ref_mr4_cnt_q  <= {MR4_W{1'b0}};
      ref_mr4_pend_q <= 1'b0;
    end else begin
      if (ref_tick) begin
        if (mr4_cnt_inc >= cfg_mr4_period) ref_mr4_cnt_q <= {MR4_W{1'b0}};
        else ref_mr4_cnt_q <= mr4_cnt_inc;
      end
      if (ref_tick && (mr4_cnt_inc >= cfg_mr4_period)) ref_mr4_pend_q <= 1'b1;
      else if (grant_mrr) ref_mr4_pend_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Settle time, target lock and prep state
  // ==========================================================================
  // After a refresh or MRR reaches the slot no request is made until the
  // deadline pipeline has seen the command. After a REFPB the engine goes on
  // at once, but ignores the pair ages until they include that REFPB.

  reg [SETTLE_W-1:0] ref_settle_q;
  reg ref_settle_pb_q;
  reg ref_lock_q;
  reg [PAIR_W-1:0] ref_lock_pair_q;
  reg [PREP_W-1:0] ref_prep_age_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_settle_q <= {SETTLE_W{1'b0}};
      ref_settle_pb_q <= 1'b0;
      ref_lock_q <= 1'b0;
      ref_lock_pair_q <= {PAIR_W{1'b0}};
      ref_prep_age_q <= {PREP_W{1'b0}};
    end else begin
      if (slot_own && !grant_close) ref_settle_q <= SETTLE_CYCLES;
      else if (ref_settle_q != {SETTLE_W{1'b0}}) ref_settle_q <= ref_settle_q - 1'b1;
      if (slot_own && !grant_close) ref_settle_pb_q <= cfg_ref_pb && grant_refpb;

      if (!ref_run || grant_ref) ref_lock_q <= 1'b0;
      else if (grant_close) ref_lock_q <= 1'b1;
      else if (!ref_req_valid_q) ref_lock_q <= 1'b0;
      if (grant_close) ref_lock_pair_q <= slot_bank[PAIR_W-1:0];

      if (!ref_prep_req) ref_prep_age_q <= {PREP_W{1'b0}};
      else if (ref_prep_age_q != PREP_SETTLED) ref_prep_age_q <= ref_prep_age_q + 1'b1;
    end
  end

  // ==========================================================================
  // Bank state after the slot command
  // ==========================================================================

  reg [15:0] slot_close;
  reg [15:0] slot_open;
  integer b;
  always @(*) begin
    for (b = 0; b < MDC_NUM_BANKS; b = b + 1) begin
      slot_open[b] = slot_valid && (slot_op == MDC_OP_ACT) && (slot_bank == b[3:0]);
      slot_close[b] = slot_valid && (
          (slot_op == MDC_OP_PREA) || (slot_op == MDC_OP_REFAB) || (slot_op == MDC_OP_SRE) ||
          ((slot_op == MDC_OP_PRE) && (slot_bank == b[3:0])) ||
          ((slot_op == MDC_OP_REFPB) && (slot_bank[2:0] == b[2:0])) ||
          (!slot_maint && slot_ap && (slot_bank == b[3:0]) &&
           ((slot_op == MDC_OP_RD) || (slot_op == MDC_OP_WR) || (slot_op == MDC_OP_MWR))));
    end
  end

  // The command picked in this cycle is not seen. A request built here can
  // therefore find its bank closed or opened by that command one cycle later,
  // and the scheduler does not grant it then.
  wire [15:0] bank_open_view = (sched_bank_open & ~slot_close) | slot_open;

  // ==========================================================================
  // Next request
  // ==========================================================================

  // Step after a REFPB
  // In the grant cycle of a REFPB the next step is built from the debt that
  // the grant leaves and from the pair choice that counts the granted pair as
  // refreshed, so that a PRE of the next pair can follow two cycles after the
  // REFPB. The pair ages trail the grant by four cycles, so age terms are
  // ignored until they have seen it.
  wire own_other = slot_own && !grant_close && !grant_refpb;
  wire pb_fast = cfg_ref_pb && !own_other &&
      (grant_refpb || (ref_settle_pb_q && (ref_settle_q != {SETTLE_W{1'b0}})));
  wire pb_view = cfg_ref_pb && grant_refpb && !ref_due_q;
  wire debt_force_view = pb_view ? force_cand[2] : ref_debt_force_q;
  wire debt_pos_view = pb_view ? pos_cand[2] : ref_debt_pos_q;
  wire above_pullin_view = pb_view ? pullin_cand[2] : ref_above_pullin_q;
  wire prep_debt_view = pb_view ? ref_prep_debt_grant_q : ref_prep_debt_q;
  wire age_force_view = ref_age_force_q && !pb_fast;
  wire age_pay_view = ref_age_pay_q && !pb_fast;
  wire lock_view = ref_lock_q && !grant_ref;
  wire [PAIR_W-1:0] pref_view = grant_refpb ? ref_pref_skip_q : ref_pref_q;

  // A forced step keeps the pair of the step offered now, because that step
  // may be in the slot already and the force mask must not move off its pair.
  wire step_force;
  wire step_kept = cfg_ref_pb && ref_req_valid_q && (ref_req_op_q != MDC_OP_MRR) && step_force &&
      !grant_refpb;

  // Headroom below -PULLIN is paid only for the pair nearest its deadline
  wire age_pick = age_force_view ||
      (ref_prep_req && age_pay_view && !(above_pullin_view && prep_debt_view));
  wire [PAIR_W-1:0] free_pair = age_pick ? ref_oldest_q : pref_view;

  wire [PAIR_W-1:0] tgt_pair = lock_view ? ref_lock_pair_q :
      (grant_close ? slot_bank[PAIR_W-1:0] : (step_kept ? ref_req_bank_q[PAIR_W-1:0] : free_pair));
  wire [15:0] tgt_banks = cfg_ref_pb ? ((16'h0101) << tgt_pair) : 16'hFFFF;
  wire [15:0] tgt_open = bank_open_view & tgt_banks;
  // An owed REFAB also waits for chunks at the ports and data in flight,
  // because a channel between two queue entries is still under traffic.
  wire tgt_quiet = cfg_ref_pb ? !ref_pair_work_q[tgt_pair] : (!ref_any_work_q && ref_quiet_q);
  wire [3:0] pre_bank = tgt_open[{1'b0, tgt_pair}] ? {1'b0, tgt_pair} : {1'b1, tgt_pair};

  reg [4:0] step_op;
  reg [3:0] step_bank;
  always @(*) begin
    if (tgt_open == 16'd0) begin
      step_op   = cfg_ref_pb ? MDC_OP_REFPB : MDC_OP_REFAB;
      step_bank = cfg_ref_pb ? {1'b0, tgt_pair} : 4'd0;
    end else if (cfg_ref_pb) begin
      step_op   = MDC_OP_PRE;
      step_bank = pre_bank;
    end else begin
      step_op   = MDC_OP_PREA;
      step_bank = 4'd0;
    end
  end

  wire step_is_ref = (tgt_open == 16'd0);
  wire prep_settled = (ref_prep_age_q == PREP_SETTLED);
  // Headroom is paid down to -PULLIN for the debt. A pair that would pass its
  // deadline inside the window is refreshed even below -PULLIN, because in
  // per-bank mode the debt alone does not bound the age of a pair. Outside
  // the programming condition neither target may ever be reached, so a
  // request then pays at most PREP_CAP refreshes.
  wire prep_capped;
  wire prep_pay = !prep_capped && ((above_pullin_view && prep_debt_view) || age_pay_view);
  wire want_force = ref_prep_req ? prep_pay : (debt_force_view || age_force_view);
  wire want_mrr = ref_mr4_pend_q && !ref_prep_req;
  wire want_pull = chan_rest && above_pullin_view;
  wire want_due = debt_pos_view && (step_is_ref || tgt_quiet);
  wire settling = (ref_settle_q != {SETTLE_W{1'b0}}) || (slot_own && !grant_close);
  wire quiet = !ref_run || ref_prep_done_q || (settling && !pb_fast) ||
      (pullin_change && !ref_debt_force_q && !age_force_view);

  // In all-bank mode the engine joins a refresh of another channel as long as
  // it can still take a pull-in, and then takes over its deadline. Under
  // traffic it joins only a refresh that it owes or that is at its deadline.
  // After a REFAB of its own alone or an SRX it does not join a refresh at
  // its deadline until a REFAB is legal again, so that no refresh at its
  // deadline waits out tRFCab or tXSR here. It still joins one that is not,
  // which waits, because two idle channels would otherwise take turns at
  // their pull-ins and never pair again.
  reg ref_ab_alone_q;
  wire join_ok = ref_run && !cfg_ref_pb && !ref_prep_done_q && ref_above_pullin_q &&
      !(ref_ab_alone_q && pair_force) && (ref_debt_pos_q || chan_rest || pair_force);
  wire join_now = join_ok && pair_want;
  wire step_refab = ref_req_valid_q && (ref_req_op_q == MDC_OP_REFAB);
  wire paired = !cfg_ref_pb && pair_on && step_refab;

  // A forced precharge step is followed by its refresh, forced too, even
  // when the force has since dropped: the deadline came from another channel
  // whose request has changed, or the window request that paid for headroom
  // has ended.
  reg ref_force_lock_q;

  // The lock also holds in the cycle in which the precharge is in the slot,
  // because the force that closed the banks may have dropped meanwhile and
  // the next step is registered from it. The force of the granted request is
  // the one sent a cycle earlier. In per-bank mode the step after a REFPB is
  // built in its grant cycle, where the lock no longer applies.
  wire force_close = grant_close && ref_sent_force_q;
  wire force_hold = (ref_force_lock_q && !grant_ref) || force_close;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_force_lock_q <= 1'b0;
    else if (!ref_run || grant_ref) ref_force_lock_q <= 1'b0;
    else if (force_close) ref_force_lock_q <= 1'b1;
  end

  // A paired REFAB that is or was ready keeps its request, forced, while
  // both channels can join. The other channel decides from this channel's
  // ready term of the last cycle, so a join that lapsed for one cycle (the
  // other channel's want seen one cycle late, an MR4 read or a window
  // request) would let that channel's REFAB go out alone.
  reg ref_join_lock_q;
  wire join_keep = join_ok && step_is_ref && (ref_join_lock_q || (paired && ab_ready));

  // A forced PREA stays forced until the banks are closed. A join can lapse
  // in the cycle of its pick, and the slot cycle must still see the hold.
  wire close_keep = ref_req_valid_q && ref_req_force_q && !cfg_ref_pb && !step_is_ref &&
      (ref_req_op_q == MDC_OP_PREA);

  reg req_valid_d;
  reg req_own_d;
  reg [4:0] req_op_d;
  reg [3:0] req_bank_d;
  reg req_force_d;
  reg [15:0] req_banks_d;

  always @(*) begin
    req_valid_d = 1'b0;
    req_own_d   = 1'b0;
    req_op_d    = step_op;
    req_bank_d  = step_bank;
    req_force_d = 1'b0;
    req_banks_d = tgt_banks;
    if (quiet) begin
      req_valid_d = 1'b0;
    end else if (want_force || (join_now && pair_force) || force_hold || join_keep || close_keep) begin
      req_valid_d = 1'b1;
      req_own_d   = want_force || want_pull || want_due;
      req_force_d = 1'b1;
    end else if (ref_prep_req) begin
      req_valid_d = 1'b0;
    end else if (want_mrr) begin
      req_valid_d = 1'b1;
      req_op_d    = MDC_OP_MRR;
      req_bank_d  = 4'd0;
      req_banks_d = 16'd0;
    end else if (want_pull || want_due || join_now) begin
      req_valid_d = 1'b1;
      req_own_d   = want_pull || want_due;
      // Joined refresh that is ready on the other channel: close against the
      // row-hit rule, so that an idle channel is not kept awake. A refresh
      // that the other channel only wants is joined without force, so that
      // both channels can still postpone under traffic.
      req_force_d = join_now && pair_ready;
    end
  end

  // Deadline of the request, shown to the other channels
  reg ref_req_dead_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_req_dead_q <= 1'b0;
    else ref_req_dead_q <= want_force && !quiet;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_req_valid_q <= 1'b0;
      ref_req_own_q   <= 1'b0;
      ref_req_op_q    <= MDC_OP_NOP;
      ref_req_bank_q  <= 4'd0;
      ref_req_force_q <= 1'b0;
      ref_req_banks_q <= 16'd0;
    end else begin
      ref_req_valid_q <= req_valid_d;
      ref_req_own_q   <= req_own_d;
      ref_req_op_q    <= req_op_d;
      ref_req_bank_q  <= req_bank_d;
      ref_req_force_q <= req_force_d;
      ref_req_banks_q <= req_banks_d;
    end
  end

  assign step_force = want_force;

  // Pull-in limit load
  assign pullin_load = !ref_run || (!ref_req_valid_q && !slot_own && !ref_force_lock_q);
  assign pullin_change = pullin_load && (cfg_pullin != ref_pullin_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_pullin_q <= 4'd0;
    else ref_pullin_q <= pullin_next;
  end

  // ==========================================================================
  // All-bank refresh together with the other channels
  // ==========================================================================
  // The terms of the other channels arrive through the pair registers of the
  // top level, one cycle late. The channel adds REFAB legality to the ready
  // term and registers it for the engine as well, so every channel takes the
  // same decision in the same cycle. A REFAB that is legal in one cycle is
  // legal in the next unless a command goes out meanwhile, so a paired REFAB
  // that waits with its banks closed, or forced, is offered as a hold (NOP,
  // never granted) whose force mask keeps traffic off every bank. The paired
  // REFAB is forced, so that each scheduler takes it at once. Ready is shown
  // only while paired, because an unpaired REFAB can go out in the same
  // cycle and the other channel would then pair with a refresh already gone.
  wire pair_go = ab_ready_q && pair_ready;
  wire pair_hold = paired && !pair_go && (ref_req_force_q || ab_ready);

  assign ab_want    = ref_req_valid_q && ref_req_own_q && (ref_req_op_q != MDC_OP_MRR) && ref_run &&
      !cfg_ref_pb;
  assign ab_force = ab_want && ref_req_dead_q;
  assign ab_ready   = paired && ref_run && pwr_awake && ~|sched_bank_open &&
      !(slot_valid && (slot_op == MDC_OP_ACT));
  assign ab_join_ok = join_ok;

  reg ref_sent_paired_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_sent_force_q  <= 1'b0;
      ref_sent_paired_q <= 1'b0;
    end else begin
      ref_sent_force_q  <= ref_req_force_q;
      ref_sent_paired_q <= paired;
    end
  end

  // REFAB alone or SRX until a REFAB is legal again
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_ab_alone_q <= 1'b0;
    else if ((grant_refab && !ref_sent_paired_q) || slot_srx) ref_ab_alone_q <= 1'b1;
    else if (tm_refab_ok) ref_ab_alone_q <= 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_join_lock_q <= 1'b0;
    else if (!join_ok || !pair_on || grant_ref) ref_join_lock_q <= 1'b0;
    else if (paired && ab_ready) ref_join_lock_q <= 1'b1;
  end

  // Own command in the slot: the request was built before the grant was
  // seen, so it is withdrawn for this cycle, and a forced one is kept as a
  // hold to leave its mask in place.
  wire self_hold = slot_own && ref_req_force_q;
  wire hold = pair_hold || self_hold;

  assign mreq_want  = ref_req_valid_q && ref_run;
  assign mreq_valid = mreq_want && (slot_own ? self_hold : (!paired || pair_go || pair_hold));
  assign mreq_op    = hold ? MDC_OP_NOP : ref_req_op_q;
  assign mreq_bank  = ref_req_bank_q;
  assign mreq_mra   = (ref_req_op_q == MDC_OP_MRR) ? MR4_ADDR : 8'd0;
  assign mreq_mrop  = 8'd0;
  assign mreq_force = ref_req_force_q || paired;
  assign mreq_banks = ref_req_banks_q;

  // ==========================================================================
  // Window handshake
  // ==========================================================================

  // The requester opens its window in a cycle with the done flag high and
  // shows ref_prep_open from the next cycle on. Until then a due can still
  // take away the room for the window (a retraining waits out tRFC of the
  // last refresh first), or bring a refresh to its deadline, so the flag is
  // withdrawn, the debt is paid once more and one refresh more is kept in
  // hand for the rest of the request.
  reg ref_prep_open_q;
  reg [CAP_W-1:0] ref_prep_paid_q;
  assign prep_capped = st_ref_unmet && (ref_prep_paid_q == PREP_CAP);
  wire prep_held = ref_prep_open || ref_prep_open_q;
  wire room_lost = ref_room_lost_q || (ref_room_edge_q && ref_due_q);
  wire prep_revoke = ref_prep_done_q && ref_prep_req && ref_run && !prep_held && !prep_capped &&
      ((ref_above_pullin_q && room_lost) || ref_debt_force_q || ref_age_pay_q);

  // Refreshes paid for the request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_prep_paid_q <= {CAP_W{1'b0}};
    else if (!ref_prep_req) ref_prep_paid_q <= {CAP_W{1'b0}};
    else if (grant_ref && (ref_prep_paid_q != PREP_CAP)) ref_prep_paid_q <= ref_prep_paid_q + 1'b1;
  end

  // The done flag is shown only while the request is still high, because a
  // requester can drop its request in the cycle the flag rises. It is set
  // only when no request is made in the next cycle, and the engine makes none
  // while it is set, so no refresh issues once it is shown.
  assign ref_prep_done = ref_prep_done_q && ref_prep_req && !prep_revoke;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_prep_done_q <= 1'b0;
    else if (!ref_prep_req) ref_prep_done_q <= 1'b0;
    else if (!ref_run) ref_prep_done_q <= 1'b1;
    else if (prep_revoke) ref_prep_done_q <= 1'b0;
    else if (prep_settled && !prep_pay && !ref_req_valid_q && !req_valid_d && !slot_own &&
             (ref_settle_q == {SETTLE_W{1'b0}}))
      ref_prep_done_q <= 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_prep_open_q  <= 1'b0;
      ref_prep_spare_q <= {SPARE_W{1'b0}};
    end else if (!ref_prep_req) begin
      ref_prep_open_q  <= 1'b0;
      ref_prep_spare_q <= {SPARE_W{1'b0}};
    end else begin
      if (ref_prep_open) ref_prep_open_q <= 1'b1;
      if (prep_revoke && (ref_prep_spare_q != SPARE_MAX))
        ref_prep_spare_q <= ref_prep_spare_q + 1'b1;
    end
  end

  // ==========================================================================
  // Programming check
  // ==========================================================================
  // The shortest interval in cycles is a 14 by 12 bit product of programmed
  // values, so it is built by shift and add over twelve cycles and the status
  // trails a change of programming by up to about thirty cycles. REFI and the
  // smallest multiplier are taken at the load, and their product enters the
  // sum in the cycle after it, so that the rate compares and the multiply do
  // not follow each other in one cycle.

  // Smallest multiplier, reduced as a tree of pairs
  function [3:0] rate_less;
    input [3:0] first;
    input [3:0] second;
    begin
      rate_less = (first < second) ? first : second;
    end
  endfunction

  reg [3:0] rate_floor[0:7];
  integer c;
  always @(*) begin
    for (c = 0; c < 8; c = c + 1) begin
      rate_floor[c] = (cfg_ref_rate[4*c+:4] == 4'd0) ? 4'd1 : cfg_ref_rate[4*c+:4];
    end
  end

  wire [3:0] rate_pair0 = rate_less(rate_floor[0], rate_floor[1]);
  wire [3:0] rate_pair1 = rate_less(rate_floor[2], rate_floor[3]);
  wire [3:0] rate_pair2 = rate_less(rate_floor[4], rate_floor[5]);
  wire [3:0] rate_pair3 = rate_less(rate_floor[6], rate_floor[7]);
  wire [3:0] rate_low = rate_less(
      rate_less(rate_pair0, rate_pair1), rate_less(rate_pair2, rate_pair3)
  );
  wire [3:0] rate_min = (cfg_mr4_en && (rate_low < RATE_NOMINAL)) ? rate_low : RATE_NOMINAL;

  reg [11:0] ref_chk_refi_q;
  reg [3:0] ref_chk_rate_q;
  wire [15:0] short_scaled = ref_chk_refi_q * ref_chk_rate_q;
  wire [IVAL_W-1:0] short_ticks = (short_scaled[15:2] == {IVAL_W{1'b0}}) ?
      {{(IVAL_W - 1) {1'b0}}, 1'b1} : short_scaled[15:2];
  wire [11:0] tick_len = (tset_tick == 12'd0) ? 12'd1 : tset_tick;

  // Window rows
  // Every requested window length must fit between the two limits of the
  // debt, and within the age deadline of the banks. In per-bank mode the
  // deadline must also leave one interval for each of the eight pairs and
  // one for the due at which the window opens.
  wire [4:0] debt_span = {1'b0, cfg_postpone} + {1'b0, cfg_pullin};
  wire [8:0] win_switch = {1'b0, cfg_maint_win[WIN_SWITCH_LSB+:8]} + 9'd1;
  wire [8:0] win_train = {1'b0, cfg_maint_win[WIN_TRAIN_LSB+:8]} + 9'd1;
  wire [8:0] win_upd = {1'b0, cfg_maint_win[WIN_UPD_LSB+:8]} + 9'd1;
  wire [8:0] win_longest = (win_switch > win_train) ?
      ((win_switch > win_upd) ? win_switch : win_upd) :
      ((win_train > win_upd) ? win_train : win_upd);
  wire [8:0] age_room = cfg_ref_pb ? {2'b00, cfg_postpone, 3'b000} - 9'd1 : {5'd0, cfg_postpone};
  wire age_none = cfg_ref_pb && (cfg_postpone == 4'd0);
  wire win_over = (win_longest > {4'd0, debt_span}) || age_none || (win_longest > age_room);

  reg [STEP_W-1:0] ref_chk_step_q;
  reg [LEN_W-1:0] ref_chk_len_q;
  reg [LEN_W-1:0] ref_chk_cand_q;
  reg [11:0] ref_chk_mult_q;
  reg ref_chk_win_q;
  reg ref_chk_pb_q;
  wire chk_load = (ref_chk_step_q == {STEP_W{1'b0}});

  // Deadline rows
  // The waits of a refresh at its deadline are taken at the load, with the
  // first level of their maxima, and reduced by one compare or one add per
  // cycle. The need settles nine cycles after the load, well before the
  // shift and add ends.
  wire [9:0] ppd_three = {1'b0, tset_tppd, 1'b0} + {2'd0, tset_tppd};
  wire [7:0] faw_gap = (tset_tfaw > tset_trrd) ? tset_tfaw : tset_trrd;
  wire faw_on = cfg_ref_pb && cfg_ctrl[CTRL_REFPB_FAW];
  wire [9:0] pb_rfc = {1'b0, tset_trfcpb[11:3]} + {9'd0, |tset_trfcpb[2:0]};

  // Snapshot
  reg [7:0] ref_chk_ras_rtp_q;
  reg [7:0] ref_chk_wtp_rda_q;
  reg [7:0] ref_chk_wra_zq_q;
  reg [7:0] ref_chk_mrd_q;
  reg [7:0] ref_chk_rp_q;
  reg [9:0] ref_chk_ppd_q;
  reg [7:0] ref_chk_faw_q;
  reg [8:0] ref_chk_pd_q;
  reg [11:0] ref_chk_hold_q;
  reg [NEED_W-1:0] ref_chk_exit_q;
  reg [9:0] ref_chk_rfc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_chk_ras_rtp_q  <= 8'd0;
      ref_chk_wtp_rda_q <= 8'd0;
      ref_chk_wra_zq_q  <= 8'd0;
      ref_chk_mrd_q   <= 8'd0;
      ref_chk_rp_q    <= 8'd0;
      ref_chk_ppd_q   <= 10'd0;
      ref_chk_faw_q   <= 8'd0;
      ref_chk_pd_q    <= 9'd0;
      ref_chk_hold_q  <= 12'd0;
      ref_chk_exit_q  <= {NEED_W{1'b0}};
      ref_chk_rfc_q   <= 10'd0;
    end else if (chk_load) begin
      ref_chk_ras_rtp_q  <= (tset_tras > tset_trtp) ? tset_tras : tset_trtp;
      ref_chk_wtp_rda_q <= (tset_twtp > tset_trdaact) ? tset_twtp : tset_trdaact;
      ref_chk_wra_zq_q  <= (tset_twraact > tset_tzqlat) ? tset_twraact : tset_tzqlat;
      ref_chk_mrd_q   <= tset_tmrd;
      ref_chk_rp_q    <= (tset_trpab > tset_trppb) ? tset_trpab : tset_trppb;
      ref_chk_ppd_q   <= cfg_ref_pb ? ppd_three : {2'd0, tset_tppd};
      ref_chk_faw_q   <= faw_on ? faw_gap : 8'd0;
      ref_chk_pd_q    <= {1'b0, tset_tcke} + {1'b0, tset_txp};
      ref_chk_hold_q  <= cfg_ref_pb ? {4'd0, tset_tpbr2pbr} : tset_trfcab;
      ref_chk_exit_q  <= {1'b0, tset_txsr} + {1'b0, tick_len};
      ref_chk_rfc_q   <= cfg_ref_pb ? pb_rfc : 10'd0;
    end
  end

  // Close-out, wait and need
  // The half row of the exit term is rounded up through a second copy of
  // the slack that is one larger.
  reg [7:0] ref_chk_col_q;
  reg [7:0] ref_chk_cmd_q;
  reg [10:0] ref_chk_pre_q;
  reg [7:0] ref_chk_last_q;
  reg [10:0] ref_chk_tail_q;
  reg [10:0] ref_chk_close_q;
  reg [10:0] ref_chk_wait_q;
  reg [11:0] ref_chk_held_q;
  reg [NEED_W-1:0] ref_chk_slack_q;
  reg [NEED_W-1:0] ref_chk_slack_up_q;
  reg [NEED_W-1:0] ref_chk_row_q;
  reg [NEED_W-1:0] ref_chk_half_q;
  reg [NEED_W-1:0] ref_chk_both_q;
  reg [NEED_W-1:0] ref_chk_need_q;

  wire [NEED_W-1:0] wait_wide = {{(NEED_W - 11) {1'b0}}, ref_chk_wait_q};
  wire [NEED_W:0] exit_sum = {1'b0, ref_chk_exit_q} + {1'b0, ref_chk_slack_up_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_chk_col_q      <= 8'd0;
      ref_chk_cmd_q      <= 8'd0;
      ref_chk_pre_q      <= 11'd0;
      ref_chk_last_q     <= 8'd0;
      ref_chk_tail_q     <= 11'd0;
      ref_chk_close_q    <= 11'd0;
      ref_chk_wait_q     <= 11'd0;
      ref_chk_held_q     <= 12'd0;
      ref_chk_slack_q    <= {NEED_W{1'b0}};
      ref_chk_slack_up_q <= {NEED_W{1'b0}};
      ref_chk_row_q      <= {NEED_W{1'b0}};
      ref_chk_half_q     <= {NEED_W{1'b0}};
      ref_chk_both_q     <= {NEED_W{1'b0}};
      ref_chk_need_q     <= {NEED_W{1'b0}};
    end else begin
      ref_chk_col_q <= (ref_chk_ras_rtp_q > ref_chk_wtp_rda_q) ? ref_chk_ras_rtp_q : ref_chk_wtp_rda_q;
      ref_chk_cmd_q <= (ref_chk_wra_zq_q > ref_chk_mrd_q) ? ref_chk_wra_zq_q : ref_chk_mrd_q;
      ref_chk_pre_q <= {1'b0, ref_chk_ppd_q} + {3'd0, ref_chk_rp_q};

      ref_chk_last_q <= (ref_chk_col_q > ref_chk_cmd_q) ? ref_chk_col_q : ref_chk_cmd_q;
      ref_chk_tail_q <= ref_chk_pre_q + {3'd0, ref_chk_faw_q};

      ref_chk_close_q <= ref_chk_tail_q + {3'd0, ref_chk_last_q};

      ref_chk_wait_q <= (ref_chk_close_q > {2'd0, ref_chk_pd_q}) ? ref_chk_close_q :
          {2'd0, ref_chk_pd_q};

      ref_chk_held_q <= (ref_chk_hold_q > {1'b0, ref_chk_wait_q}) ? ref_chk_hold_q :
          {1'b0, ref_chk_wait_q};
      ref_chk_slack_q <= ref_chk_pb_q ? PB_SLACK : wait_wide + AB_SLACK;
      ref_chk_slack_up_q <= ref_chk_pb_q ? PB_SLACK + 1'b1 : wait_wide + AB_SLACK + 1'b1;

      ref_chk_row_q <= {1'b0, ref_chk_held_q} + ref_chk_slack_q;
      ref_chk_half_q <= exit_sum[NEED_W:1];

      ref_chk_both_q <= (ref_chk_row_q > ref_chk_half_q) ? ref_chk_row_q : ref_chk_half_q;

      ref_chk_need_q <= (ref_chk_both_q > {3'd0, ref_chk_rfc_q}) ? ref_chk_both_q :
          {3'd0, ref_chk_rfc_q};
    end
  end

  wire unmet_now = cfg_ref_en &&
      (ref_chk_win_q || (ref_chk_len_q < {{(LEN_W - NEED_W) {1'b0}}, ref_chk_need_q}));

  // Progress rows, from the snapshot taken with the deadline terms and, in
  // all-bank mode, from their close-out Cab
  wire [13:0] prog_ab_need;
  wire prog_pb_ok;
  wire prog_sched_ok;

  mdc_refresh_progress u_progress (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (chk_load),
      .cfg_txq      (cfg_txq),
      .cfg_sched0   (cfg_sched0),
      .tset_trfcab  (tset_trfcab),
      .tset_trfcpb  (tset_trfcpb),
      .tset_trcd    (tset_trcd),
      .tset_tras    (tset_tras),
      .tset_trc     (tset_trc),
      .tset_trppb   (tset_trppb),
      .tset_trrd    (tset_trrd),
      .tset_tfaw    (tset_tfaw),
      .tset_tccdl   (tset_tccdl),
      .tset_trtw    (tset_trtw),
      .tset_twtrl   (tset_twtrl),
      .tset_tpbr2pbr(tset_tpbr2pbr),
      .tset_tpbr2act(tset_tpbr2act),
      .tset_rwin    (tset_rwin),
      .tset_caact   (tset_caact),
      .tset_cacol   (tset_cacol),
      .tset_capre   (tset_capre),
      .tset_caref   (tset_caref),
      .close_ab     (ref_chk_close_q),
      .prog_ab_need (prog_ab_need),
      .prog_pb_ok   (prog_pb_ok),
      .prog_sched_ok(prog_sched_ok)
  );

  wire prog_now = cfg_ref_en && (!prog_sched_ok || (ref_chk_pb_q ? !prog_pb_ok :
      (ref_chk_len_q < {{(LEN_W - 14) {1'b0}}, prog_ab_need})));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_chk_step_q <= {STEP_W{1'b0}};
      ref_chk_len_q  <= {LEN_W{1'b0}};
      ref_chk_cand_q <= {LEN_W{1'b0}};
      ref_chk_mult_q <= 12'd0;
      ref_chk_refi_q <= 12'd0;
      ref_chk_rate_q <= 4'd0;
      ref_chk_win_q  <= 1'b0;
      ref_chk_pb_q   <= 1'b0;
      st_ref_unmet   <= 1'b0;
      ev_ref_unmet   <= 1'b0;
      st_prog_unmet  <= 1'b0;
      ev_prog_unmet  <= 1'b0;
    end else begin
      ev_ref_unmet  <= 1'b0;
      ev_prog_unmet <= 1'b0;
      if (chk_load) begin
        ref_chk_step_q <= ref_chk_step_q + 1'b1;
        ref_chk_len_q  <= {LEN_W{1'b0}};
        ref_chk_mult_q <= tick_len;
        ref_chk_refi_q <= refi;
        ref_chk_rate_q <= rate_min;
        ref_chk_win_q  <= win_over;
        ref_chk_pb_q   <= cfg_ref_pb;
      end else if (ref_chk_step_q == STEP_FIRST) begin
        ref_chk_step_q <= ref_chk_step_q + 1'b1;
        if (ref_chk_mult_q[0]) ref_chk_len_q <= {{(LEN_W - IVAL_W) {1'b0}}, short_ticks};
        ref_chk_cand_q <= {{(LEN_W - IVAL_W - 1) {1'b0}}, short_ticks, 1'b0};
        ref_chk_mult_q <= {1'b0, ref_chk_mult_q[11:1]};
      end else if (ref_chk_step_q != STEP_LAST + 1'b1) begin
        ref_chk_step_q <= ref_chk_step_q + 1'b1;
        if (ref_chk_mult_q[0]) ref_chk_len_q <= ref_chk_len_q + ref_chk_cand_q;
        ref_chk_cand_q <= {ref_chk_cand_q[LEN_W-2:0], 1'b0};
        ref_chk_mult_q <= {1'b0, ref_chk_mult_q[11:1]};
      end else begin
        ref_chk_step_q <= {STEP_W{1'b0}};
        st_ref_unmet   <= unmet_now;
        ev_ref_unmet   <= unmet_now && !st_ref_unmet;
        st_prog_unmet  <= prog_now;
        ev_prog_unmet  <= prog_now && !st_prog_unmet;
      end
    end
  end

  wire unused_bits = &{1'b0, cfg_ref0[31:16], mrr_data[7:TEMP_CODE_W], refi_scaled[1:0],
                       short_scaled[1:0], cfg_maint_win[31:24], ref_round_q, exit_sum[0]};

endmodule
