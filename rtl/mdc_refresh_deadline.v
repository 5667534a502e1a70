// ============================================================================
// mdc_refresh_deadline.v : refresh pair ages, deadlines and pair choice
// ============================================================================

module mdc_refresh_deadline (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Engine state
    // ------------------------------------------------------------------------
    input wire        ref_run,
    input wire        cfg_ref_pb,
    input wire [ 3:0] cfg_postpone,
    input wire        ref_due,
    input wire        ref_force_next,
    input wire        grant_refab,
    input wire        grant_refpb,
    input wire [ 2:0] grant_pair,
    input wire [ 2:0] offer_pair,
    input wire        ref_prep_req,
    input wire [ 7:0] ref_prep_win,
    input wire [15:0] txq_bank_work,

    // ------------------------------------------------------------------------
    // Deadlines and pair choice
    // ------------------------------------------------------------------------
    output reg [7:0] ref_round_q,
    output reg       ref_age_force_q,
    output reg       ref_age_pay_q,
    output reg [2:0] ref_oldest_q,
    output reg [2:0] ref_pref_q,
    output reg [2:0] ref_pref_skip_q,
    output reg [7:0] ref_pair_work_q,
    output reg       ref_any_work_q
);

  localparam AGE_W = 8;
  localparam RANK_W = 4;
  localparam SUM_W = 10;
  localparam NUM_PAIRS = 8;
  localparam PAIR_W = 3;
  localparam [AGE_W-1:0] AGE_MAX = 8'hFF;

  // ==========================================================================
  // Pair ages and the per-bank round
  // ==========================================================================
  // In all-bank mode only pair 0 is live, so its age is the age of every bank.

  reg [AGE_W-1:0] ref_age_q[0:NUM_PAIRS-1];

  genvar p;
  generate
    for (p = 0; p < NUM_PAIRS; p = p + 1) begin : g_age
      wire hit = grant_refab || (grant_refpb && (grant_pair == p));
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) ref_age_q[p] <= {AGE_W{1'b0}};
        else if (!ref_run || hit) ref_age_q[p] <= {AGE_W{1'b0}};
        else if (ref_due && (ref_age_q[p] != AGE_MAX)) ref_age_q[p] <= ref_age_q[p] + 1'b1;
      end
    end
  endgenerate

  wire [NUM_PAIRS-1:0] round_next = ref_round_q | (8'd1 << grant_pair);
  wire [NUM_PAIRS-1:0] round_upd = !grant_refpb ? ref_round_q :
      ((&round_next) ? {NUM_PAIRS{1'b0}} : round_next);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_round_q <= {NUM_PAIRS{1'b0}};
    else if (!ref_run) ref_round_q <= {NUM_PAIRS{1'b0}};
    else ref_round_q <= round_upd;
  end

  wire [NUM_PAIRS-1:0] pair_live = cfg_ref_pb ? ~ref_round_q : 8'h01;

  // ==========================================================================
  // Deadline pipeline
  // ==========================================================================
  // A pair is forced once its age plus the number of live pairs at least as
  // old reaches the deadline in dues. Forcing the oldest first then leaves
  // one due for each refresh still owed ahead of a deadline. A pair of age 0
  // is given one due more, because it was refreshed after the last due.

  // Stage 1: age compares
  reg [NUM_PAIRS*NUM_PAIRS-1:0] age_ge_s1;
  reg [AGE_W-1:0] age_s1[0:NUM_PAIRS-1];
  reg [NUM_PAIRS-1:0] live_s1;

  // Every stage is emptied while the engine is stopped, so an engine
  // restarted a cycle later is not forced by the ages it had before.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_s1 <= {NUM_PAIRS{1'b0}};
    else live_s1 <= ref_run ? pair_live : {NUM_PAIRS{1'b0}};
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
      live_s2   <= ref_run ? live_s1 : {NUM_PAIRS{1'b0}};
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

  // Stage 3: deadline compares, alone for the force and with the window
  // length added for the headroom paid before a window. The two are kept
  // apart so that a force never carries the window of a request that has
  // just ended, which would refresh a pair of age 0 past the pull-in limit.
  wire [4:0] postpone_inc = {1'b0, cfg_postpone} + 5'd1;
  wire [SUM_W-1:0] deadline = cfg_ref_pb ? {2'b00, postpone_inc, 3'b000} : {5'd0, postpone_inc};
  wire [SUM_W-1:0] win_add = ref_prep_req ? {2'b00, ref_prep_win} : {SUM_W{1'b0}};

  // In per-bank mode a refresh at its deadline keeps its pair until its
  // REFPB, so while the next due forces one through the debt, the force by
  // age counts that refresh as owed ahead of the others.
  wire [SUM_W-1:0] held_add = {{(SUM_W - 1) {1'b0}}, cfg_ref_pb && ref_force_next};

  reg [NUM_PAIRS-1:0] age_due;
  reg [NUM_PAIRS-1:0] age_due_win;
  reg [PAIR_W-1:0] oldest_idx;

  always @(*) begin
    oldest_idx = {PAIR_W{1'b0}};
    for (i = 0; i < NUM_PAIRS; i = i + 1) begin
      age_due[i] = live_s2[i] &&
          ({1'b0, age_rank_s2[i]} + {1'b0, held_add} >= {1'b0, deadline} + {{SUM_W{1'b0}}, zero_s2[i]});
      age_due_win[i] = live_s2[i] &&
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
      ref_age_force_q <= ref_run && (|age_due);
      ref_age_pay_q <= ref_run && (|(age_due_win & ~zero_s2));
      ref_oldest_q <= oldest_idx;
    end
  end

  // ==========================================================================
  // Preferred pair
  // ==========================================================================
  // Among the pairs still owed in this round, the lowest one without queued
  // work is taken, and otherwise the lowest one. The skip choice also counts
  // the pair of the REFPB offered now as refreshed, so that the engine can
  // build its next step in the cycle in which it sees that REFPB granted.

  function [PAIR_W-1:0] pref_pick;
    input [NUM_PAIRS-1:0] round;
    input [NUM_PAIRS-1:0] work;
    integer k;
    begin
      pref_pick = {PAIR_W{1'b0}};
      for (k = NUM_PAIRS - 1; k >= 0; k = k - 1) begin
        if (|(~round & ~work)) begin
          if (!round[k] && !work[k]) pref_pick = k[PAIR_W-1:0];
        end else if (!round[k]) begin
          pref_pick = k[PAIR_W-1:0];
        end
      end
    end
  endfunction

  wire [NUM_PAIRS-1:0] pair_work = txq_bank_work[7:0] | txq_bank_work[15:8];
  wire [NUM_PAIRS-1:0] offer_next = round_upd | (8'd1 << offer_pair);
  wire [NUM_PAIRS-1:0] round_skip = (&offer_next) ? {NUM_PAIRS{1'b0}} : offer_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_pair_work_q <= {NUM_PAIRS{1'b0}};
      ref_any_work_q <= 1'b0;
      ref_pref_q <= {PAIR_W{1'b0}};
      ref_pref_skip_q <= {PAIR_W{1'b0}};
    end else begin
      ref_pair_work_q <= pair_work;
      ref_any_work_q <= |txq_bank_work;
      ref_pref_q <= pref_pick(round_upd, pair_work);
      ref_pref_skip_q <= pref_pick(round_skip, pair_work);
    end
  end

endmodule
