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
    input wire        ref_tick,
    input wire [11:0] tset_refiab,
    input wire [11:0] tset_refipb,
    input wire        init_done,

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
    input wire        pick_valid,
    input wire [ 4:0] pick_op,
    input wire [ 3:0] pick_bank,
    input wire        pick_ap,
    input wire        tm_refab_ok,
    input wire        pwr_active,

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
    input  wire        mreq_grant,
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
    output wire       st_ref_unmet,
    output wire       ev_ref_unmet
);

  `include "mdc_defs.vh"
  `include "mdc_regmap.vh"

  localparam DEBT_W = 8;
  localparam AGE_W = 8;
  localparam IVAL_W = 14;
  localparam MR4_W = 16;
  localparam IDLE_W = 8;
  localparam RANK_W = 4;
  localparam SUM_W = 10;
  localparam NUM_PAIRS = 8;
  localparam PAIR_W = 3;
  localparam SETTLE_W = 3;
  localparam PREP_W = 3;
  localparam SPARE_W = 4;

  localparam [SETTLE_W-1:0] SETTLE_CYCLES = 3'd4;
  localparam [PREP_W-1:0] PREP_SETTLED = 3'd4;
  localparam [MDC_MRA_W-1:0] MR4_ADDR = 8'd4;
  localparam [3:0] RATE_NOMINAL = 4'd4;
  localparam signed [DEBT_W-1:0] DEBT_MAX = 8'sd127;
  localparam signed [DEBT_W-1:0] DEBT_MIN = -8'sd128;
  localparam [AGE_W-1:0] AGE_MAX = 8'hFF;
  localparam [SPARE_W-1:0] SPARE_MAX = 4'hF;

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

  wire signed [DEBT_W-1:0] postpone_s = {4'd0, cfg_postpone};
  wire signed [DEBT_W-1:0] pullin_neg_s = -$signed({4'd0, cfg_pullin});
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
  wire [IVAL_W-1:0] ival_cnt_inc = ref_ival_cnt_q + 1'b1;
  wire ival_end = ival_cnt_inc >= ref_ival_len_q;

  // A new multiplier takes effect when the running interval ends.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_ival_cnt_q <= {IVAL_W{1'b0}};
      ref_ival_len_q <= {{(IVAL_W - 1) {1'b0}}, 1'b1};
      ref_due_q <= 1'b0;
    end else if (!ref_run) begin
      ref_ival_cnt_q <= {IVAL_W{1'b0}};
      ref_ival_len_q <= ival_next;
      ref_due_q <= 1'b0;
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

  reg ref_req_valid_q;
  reg ref_req_own_q;
  reg ref_prep_done_q;
  reg [4:0] ref_req_op_q;
  reg [3:0] ref_req_bank_q;
  reg [PAIR_W-1:0] ref_req_pair_q;
  reg ref_req_force_q;
  reg [15:0] ref_req_banks_q;

  wire grant_ref = mreq_grant && ((ref_req_op_q == MDC_OP_REFAB) || (ref_req_op_q == MDC_OP_REFPB));
  wire grant_refpb = mreq_grant && (ref_req_op_q == MDC_OP_REFPB);
  wire grant_refab = mreq_grant && (ref_req_op_q == MDC_OP_REFAB);
  wire grant_close = mreq_grant && ((ref_req_op_q == MDC_OP_PRE) || (ref_req_op_q == MDC_OP_PREA));
  wire grant_mrr = mreq_grant && (ref_req_op_q == MDC_OP_MRR);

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
  // edge, so that it never trails a due or a grant. The grant is a late
  // input, so it only selects among compares of the three candidates.
  reg ref_debt_force_q;
  reg ref_debt_pos_q;
  reg ref_above_pullin_q;
  reg ref_prep_debt_q;
  reg ref_room_lost_q;
  reg ref_room_edge_q;
  reg [SPARE_W-1:0] ref_prep_spare_q;
  wire signed [SUM_W-1:0] win_wide = {2'b00, ref_prep_win};
  wire signed [SUM_W-1:0] target_wide = win_wide + {{(SUM_W - SPARE_W) {1'b0}}, ref_prep_spare_q};
  wire signed [SUM_W-1:0] postpone_wide = {6'd0, cfg_postpone};
  wire signed [SUM_W-1:0] debt_wide = {{(SUM_W - DEBT_W) {ref_debt_q[DEBT_W-1]}}, ref_debt_q};
  wire signed [SUM_W-1:0] inc_wide = {{(SUM_W - DEBT_W) {debt_inc[DEBT_W-1]}}, debt_inc};
  wire signed [SUM_W-1:0] dec_wide = {{(SUM_W - DEBT_W) {debt_dec[DEBT_W-1]}}, debt_dec};

  wire [2:0] force_cand = {debt_dec >= force_level_s, debt_inc >= force_level_s,
                           ref_debt_q >= force_level_s};
  wire [2:0] pos_cand = {debt_dec > 8'sd0, debt_inc > 8'sd0, ref_debt_q > 8'sd0};
  wire [2:0] pullin_cand = {debt_dec > pullin_neg_s, debt_inc > pullin_neg_s,
                            ref_debt_q > pullin_neg_s};
  wire [2:0] prep_cand = {dec_wide + target_wide > postpone_wide,
                          inc_wide + target_wide > postpone_wide,
                          debt_wide + target_wide > postpone_wide};
  wire [2:0] lost_cand = {dec_wide + win_wide > postpone_wide, inc_wide + win_wide > postpone_wide,
                          debt_wide + win_wide > postpone_wide};
  wire [2:0] edge_cand = {dec_wide + win_wide >= postpone_wide,
                          inc_wide + win_wide >= postpone_wide,
                          debt_wide + win_wide >= postpone_wide};

  // Candidate 0 is the debt kept, 1 the debt raised and 2 the debt lowered
  wire [1:0] debt_sel = !ref_run ? 2'd3 : (debt_up ? 2'd1 : (debt_down ? 2'd2 : 2'd0));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_debt_force_q <= 1'b0;
      ref_debt_pos_q <= 1'b0;
      ref_above_pullin_q <= 1'b0;
      ref_prep_debt_q <= 1'b0;
      ref_room_lost_q <= 1'b0;
      ref_room_edge_q <= 1'b0;
    end else if (debt_sel == 2'd3) begin
      ref_debt_force_q <= 1'b0;
      ref_debt_pos_q <= 1'b0;
      ref_above_pullin_q <= cfg_pullin != 4'd0;
      ref_prep_debt_q <= target_wide > postpone_wide;
      ref_room_lost_q <= win_wide > postpone_wide;
      ref_room_edge_q <= win_wide >= postpone_wide;
    end else begin
      ref_debt_force_q <= force_cand[debt_sel];
      ref_debt_pos_q <= pos_cand[debt_sel];
      ref_above_pullin_q <= pullin_cand[debt_sel];
      ref_prep_debt_q <= prep_cand[debt_sel];
      ref_room_lost_q <= lost_cand[debt_sel];
      ref_room_edge_q <= edge_cand[debt_sel];
    end
  end

  // ==========================================================================
  // Pair ages and the per-bank round
  // ==========================================================================
  // In all-bank mode only pair 0 is live, so its age is the age of every bank.

  reg [AGE_W-1:0] ref_age_q[0:NUM_PAIRS-1];
  reg [NUM_PAIRS-1:0] ref_round_q;

  genvar p;
  generate
    for (p = 0; p < NUM_PAIRS; p = p + 1) begin : g_age
      wire hit = grant_refab || (grant_refpb && (ref_req_pair_q == p));
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) ref_age_q[p] <= {AGE_W{1'b0}};
        else if (!ref_run || hit) ref_age_q[p] <= {AGE_W{1'b0}};
        else if (ref_due_q && (ref_age_q[p] != AGE_MAX)) ref_age_q[p] <= ref_age_q[p] + 1'b1;
      end
    end
  endgenerate

  wire [NUM_PAIRS-1:0] round_next = ref_round_q | (8'd1 << ref_req_pair_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_round_q <= {NUM_PAIRS{1'b0}};
    else if (!ref_run) ref_round_q <= {NUM_PAIRS{1'b0}};
    else if (grant_refpb) ref_round_q <= (&round_next) ? {NUM_PAIRS{1'b0}} : round_next;
  end

  wire [NUM_PAIRS-1:0] pair_live = cfg_ref_pb ? ~ref_round_q : 8'h01;

  // ==========================================================================
  // Deadline pipeline
  // ==========================================================================
  // A pair is forced once its age plus the number of live pairs at least as
  // old reaches the deadline in intervals. Forcing the oldest first then
  // leaves one interval for each refresh still owed ahead of a deadline. A
  // pair of age 0 is given one interval more, because it was refreshed after
  // the last due refresh.

  // Stage 1: age compares
  reg [NUM_PAIRS*NUM_PAIRS-1:0] age_ge_s1;
  reg [AGE_W-1:0] age_s1[0:NUM_PAIRS-1];
  reg [NUM_PAIRS-1:0] live_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_s1 <= {NUM_PAIRS{1'b0}};
    else live_s1 <= pair_live;
  end

  genvar q;
  generate
    for (p = 0; p < NUM_PAIRS; p = p + 1) begin : g_s1
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) age_s1[p] <= {AGE_W{1'b0}};
        else age_s1[p] <= ref_age_q[p];
      end
      for (q = 0; q < NUM_PAIRS; q = q + 1) begin : g_cmp
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) age_ge_s1[p*NUM_PAIRS+q] <= 1'b0;
          else age_ge_s1[p*NUM_PAIRS+q] <= ref_age_q[p] >= ref_age_q[q];
        end
      end
    end
  endgenerate

  // Stage 2: rank and oldest
  integer i;
  integer j;
  reg [RANK_W-1:0] rank_comb[0:NUM_PAIRS-1];
  reg [NUM_PAIRS-1:0] oldest_comb;
  always @(*) begin
    for (i = 0; i < NUM_PAIRS; i = i + 1) begin
      rank_comb[i]   = {RANK_W{1'b0}};
      oldest_comb[i] = live_s1[i];
      for (j = 0; j < NUM_PAIRS; j = j + 1) begin
        if (live_s1[j] && age_ge_s1[j*NUM_PAIRS+i]) rank_comb[i] = rank_comb[i] + 1'b1;
        if (live_s1[j] && (j < i) && age_ge_s1[j*NUM_PAIRS+i]) oldest_comb[i] = 1'b0;
        if (live_s1[j] && (j > i) && !age_ge_s1[i*NUM_PAIRS+j]) oldest_comb[i] = 1'b0;
      end
    end
  end

  reg [SUM_W-1:0] age_rank_s2[0:NUM_PAIRS-1];
  reg [NUM_PAIRS-1:0] zero_s2;
  reg [NUM_PAIRS-1:0] live_s2;
  reg [NUM_PAIRS-1:0] oldest_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_s2   <= {NUM_PAIRS{1'b0}};
      oldest_s2 <= {NUM_PAIRS{1'b0}};
    end else begin
      live_s2   <= live_s1;
      oldest_s2 <= oldest_comb;
    end
  end

  generate
    for (p = 0; p < NUM_PAIRS; p = p + 1) begin : g_s2
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          age_rank_s2[p] <= {SUM_W{1'b0}};
          zero_s2[p] <= 1'b0;
        end else begin
          age_rank_s2[p] <= {{(SUM_W - AGE_W) {1'b0}}, age_s1[p]} +
              {{(SUM_W - RANK_W) {1'b0}}, rank_comb[p]};
          zero_s2[p] <= (age_s1[p] == {AGE_W{1'b0}});
        end
      end
    end
  endgenerate

  // Stage 3: deadline compare, with the window length added during a prep
  wire [4:0] postpone_inc = {1'b0, cfg_postpone} + 5'd1;
  wire [SUM_W-1:0] deadline = cfg_ref_pb ? {2'b00, postpone_inc, 3'b000} : {5'd0, postpone_inc};
  wire [SUM_W-1:0] win_add = ref_prep_req ? {2'b00, ref_prep_win} : {SUM_W{1'b0}};

  reg ref_age_force_q;
  reg ref_age_pay_q;
  reg [PAIR_W-1:0] ref_oldest_q;
  reg [NUM_PAIRS-1:0] age_due;
  reg [PAIR_W-1:0] oldest_idx;

  always @(*) begin
    oldest_idx = {PAIR_W{1'b0}};
    for (i = 0; i < NUM_PAIRS; i = i + 1) begin
      age_due[i] = live_s2[i] &&
          ({1'b0, age_rank_s2[i]} + {1'b0, win_add} >= {1'b0, deadline} + {{SUM_W{1'b0}}, zero_s2[i]});
      if (oldest_s2[i]) oldest_idx = oldest_idx | i[PAIR_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_age_force_q <= 1'b0;
      ref_age_pay_q <= 1'b0;
      ref_oldest_q <= {PAIR_W{1'b0}};
    end else begin
      ref_age_force_q <= |age_due;
      ref_age_pay_q <= |(age_due & ~zero_s2);
      ref_oldest_q <= oldest_idx;
    end
  end

  // ==========================================================================
  // Preferred pair
  // ==========================================================================
  // Among the pairs still owed in this round, the lowest one without queued
  // work is taken, and otherwise the lowest one.

  reg [NUM_PAIRS-1:0] ref_pair_work_q;
  reg ref_any_work_q;
  reg [PAIR_W-1:0] ref_pref_q;

  wire [NUM_PAIRS-1:0] pair_work = txq_bank_work[7:0] | txq_bank_work[15:8];
  wire [NUM_PAIRS-1:0] pair_quiet = ~ref_round_q & ~pair_work;

  reg [PAIR_W-1:0] pref_idx;
  always @(*) begin
    pref_idx = {PAIR_W{1'b0}};
    for (i = NUM_PAIRS - 1; i >= 0; i = i - 1) begin
      if (|pair_quiet) begin
        if (pair_quiet[i]) pref_idx = i[PAIR_W-1:0];
      end else if (!ref_round_q[i]) begin
        pref_idx = i[PAIR_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_pair_work_q <= {NUM_PAIRS{1'b0}};
      ref_any_work_q <= 1'b0;
      ref_pref_q <= {PAIR_W{1'b0}};
    end else begin
      ref_pair_work_q <= pair_work;
      ref_any_work_q <= |txq_bank_work;
      ref_pref_q <= pref_idx;
    end
  end

  // ==========================================================================
  // Idle time and MR4 period
  // ==========================================================================

  // The idle terms arrive late from the queue and the ports, so they are
  // registered here before any policy uses them.
  reg ref_quiet_q;
  reg [IDLE_W-1:0] ref_idle_cnt_q;
  reg ref_idle_ok_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_quiet_q <= 1'b0;
      ref_idle_cnt_q <= {IDLE_W{1'b0}};
      ref_idle_ok_q <= 1'b0;
    end else begin
      ref_quiet_q <= chan_idle && !port_chunk_pend;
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
  // After a refresh or MRR grant no request is made until the deadline
  // pipeline has seen the command.

  reg [SETTLE_W-1:0] ref_settle_q;
  reg ref_lock_q;
  reg [PAIR_W-1:0] ref_lock_pair_q;
  reg [PREP_W-1:0] ref_prep_age_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_settle_q <= {SETTLE_W{1'b0}};
      ref_lock_q <= 1'b0;
      ref_lock_pair_q <= {PAIR_W{1'b0}};
      ref_prep_age_q <= {PREP_W{1'b0}};
    end else begin
      if (mreq_grant && !grant_close) ref_settle_q <= SETTLE_CYCLES;
      else if (ref_settle_q != {SETTLE_W{1'b0}}) ref_settle_q <= ref_settle_q - 1'b1;

      if (!ref_run || grant_ref) ref_lock_q <= 1'b0;
      else if (grant_close) ref_lock_q <= 1'b1;
      if (grant_close) ref_lock_pair_q <= ref_req_pair_q;

      if (!ref_prep_req) ref_prep_age_q <= {PREP_W{1'b0}};
      else if (ref_prep_age_q != PREP_SETTLED) ref_prep_age_q <= ref_prep_age_q + 1'b1;
    end
  end

  // ==========================================================================
  // Bank state as the next command will find it
  // ==========================================================================

  reg [15:0] slot_close;
  reg [15:0] slot_open;
  reg [15:0] pick_close;
  reg [15:0] pick_open;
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
      pick_open[b] = pick_valid && (pick_op == MDC_OP_ACT) && (pick_bank == b[3:0]);
      pick_close[b] = pick_valid && (
          (pick_op == MDC_OP_PREA) ||
          ((pick_op == MDC_OP_PRE) && (pick_bank == b[3:0])) ||
          (pick_ap && (pick_bank == b[3:0]) &&
           ((pick_op == MDC_OP_RD) || (pick_op == MDC_OP_WR) || (pick_op == MDC_OP_MWR))));
    end
  end

  wire [15:0] bank_open_view = (sched_bank_open & ~slot_close) | slot_open;

  // The command picked this cycle is applied as well, which is the one late
  // input of the request logic. It lets a refresh go on from its own PRE
  // without a gap in the force mask, and keeps a PRE away from a bank that
  // traffic has just closed.
  wire [15:0] bank_open_next = (bank_open_view & ~pick_close) | pick_open;

  // ==========================================================================
  // Next request
  // ==========================================================================

  wire [PAIR_W-1:0] tgt_pair = ref_lock_q ? ref_lock_pair_q :
      (grant_close ? ref_req_pair_q : (ref_age_force_q ? ref_oldest_q : ref_pref_q));
  wire [15:0] tgt_banks = cfg_ref_pb ? ((16'h0101) << tgt_pair) : 16'hFFFF;
  wire [15:0] tgt_open = bank_open_next & tgt_banks;
  wire tgt_quiet = cfg_ref_pb ? !ref_pair_work_q[tgt_pair] : !ref_any_work_q;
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
  // deadline inside the window is refreshed even below -PULLIN, because the
  // debt alone does not bound the age of a bank after pull-in.
  wire prep_pay = (ref_above_pullin_q && ref_prep_debt_q) || ref_age_pay_q;
  wire want_force = ref_prep_req ? prep_pay : (ref_debt_force_q || ref_age_force_q);
  wire want_mrr = ref_mr4_pend_q && !ref_prep_req;
  wire want_pull = chan_rest && ref_above_pullin_q;
  wire want_due = ref_debt_pos_q && (step_is_ref || tgt_quiet);
  wire quiet = !ref_run || ref_prep_done_q || (ref_settle_q != {SETTLE_W{1'b0}}) ||
      (mreq_grant && !grant_close);

  // In all-bank mode the engine joins a refresh of another channel as long as
  // it can still take a pull-in, and then takes over its deadline. Under
  // traffic it joins only a refresh that it owes or that is at its deadline.
  wire join_ok = ref_run && !cfg_ref_pb && !ref_prep_done_q && ref_above_pullin_q &&
      (ref_debt_pos_q || chan_rest || pair_force);
  wire join_now = join_ok && pair_want;

  // A forced precharge step is followed by its REFAB, forced too, even when
  // the deadline came from another channel whose request has since changed.
  reg ref_force_lock_q;

  // The lock also holds in the cycle of the precharge grant itself, because
  // the force that closed the banks may drop in that cycle (the other
  // channel's request moves on) and the next step is registered from it.
  wire force_close = grant_close && ref_req_force_q && !cfg_ref_pb;
  wire force_hold = ref_force_lock_q || force_close;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_force_lock_q <= 1'b0;
    else if (!ref_run || grant_ref || cfg_ref_pb) ref_force_lock_q <= 1'b0;
    else if (force_close) ref_force_lock_q <= 1'b1;
  end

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
    end else if (want_force || (join_now && pair_force) || force_hold) begin
      req_valid_d = 1'b1;
      req_own_d   = want_force;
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
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_req_valid_q <= 1'b0;
      ref_req_own_q   <= 1'b0;
      ref_req_op_q    <= MDC_OP_NOP;
      ref_req_bank_q  <= 4'd0;
      ref_req_pair_q  <= {PAIR_W{1'b0}};
      ref_req_force_q <= 1'b0;
      ref_req_banks_q <= 16'd0;
    end else begin
      ref_req_valid_q <= req_valid_d;
      ref_req_own_q   <= req_own_d;
      ref_req_op_q    <= req_op_d;
      ref_req_bank_q  <= req_bank_d;
      ref_req_pair_q  <= tgt_pair;
      ref_req_force_q <= req_force_d;
      ref_req_banks_q <= req_banks_d;
    end
  end

  // ==========================================================================
  // All-bank refresh together with the other channels
  // ==========================================================================
  // A REFAB that waits for another channel is offered only in the cycle in
  // which every channel that can join is ready, forced so that the scheduler
  // of each channel takes it at once. A forced REFAB that still waits is
  // offered as a hold (NOP), which the scheduler never grants, so that its
  // force mask keeps traffic out of the closed banks meanwhile.
  wire step_refab = ref_req_valid_q && (ref_req_op_q == MDC_OP_REFAB);
  wire all_closed = ~|sched_bank_open && !(slot_valid && (slot_op == MDC_OP_ACT));
  wire paired = !cfg_ref_pb && pair_on && step_refab;
  wire pair_go = ab_ready && pair_ready;
  wire pair_hold = paired && !pair_go && ref_req_force_q;

  assign ab_want    = ref_req_valid_q && ref_req_own_q && (ref_req_op_q != MDC_OP_MRR) && ref_run &&
      !cfg_ref_pb;
  assign ab_force   = ab_want && ref_req_force_q;
  assign ab_ready   = step_refab && ref_run && pwr_active && tm_refab_ok && all_closed;
  assign ab_join_ok = join_ok;

  assign mreq_want  = ref_req_valid_q && ref_run;
  assign mreq_valid = mreq_want && (!paired || pair_go || pair_hold);
  assign mreq_op    = pair_hold ? MDC_OP_NOP : ref_req_op_q;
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
  wire prep_held = ref_prep_open || ref_prep_open_q;
  wire room_lost = ref_room_lost_q || (ref_room_edge_q && ref_due_q);
  wire prep_revoke = ref_prep_done_q && ref_prep_req && ref_run && !prep_held &&
      ((ref_above_pullin_q && room_lost) || ref_debt_force_q || ref_age_pay_q);

  // The done flag is shown only while the request is still high, because a
  // requester can drop its request in the cycle the flag rises.
  assign ref_prep_done = ref_prep_done_q && ref_prep_req && !prep_revoke;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_prep_done_q <= 1'b0;
    else if (!ref_prep_req) ref_prep_done_q <= 1'b0;
    else if (!ref_run) ref_prep_done_q <= 1'b1;
    else if (prep_revoke) ref_prep_done_q <= 1'b0;
    else if (prep_settled && !prep_pay && !ref_req_valid_q && !mreq_grant &&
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

  wire unused_bits = &{1'b0, cfg_ref0[31:16], mrr_data[7:TEMP_CODE_W], refi_scaled[1:0]};

  // Programming check, driven once the condition of the refresh section is built
  assign st_ref_unmet = 1'b0;
  assign ev_ref_unmet = 1'b0;

endmodule
