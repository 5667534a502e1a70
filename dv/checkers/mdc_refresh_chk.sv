// ============================================================================
// mdc_refresh_chk.sv : refresh engine request and handshake assertions
// ============================================================================

module mdc_refresh_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        ref_run,
    input logic        cfg_ref_pb,
    input logic        mreq_valid,
    input logic [ 4:0] mreq_op,
    input logic [ 3:0] mreq_bank,
    input logic [ 7:0] mreq_mra,
    input logic        mreq_force,
    input logic [15:0] mreq_banks,
    input logic        slot_own,
    input logic        slot_valid,
    input logic        slot_maint,
    input logic [ 1:0] slot_mreq,
    input logic [ 4:0] slot_op,
    input logic [ 3:0] slot_bank,
    input logic        grant_close,
    input logic        ref_sent_force_q,
    input logic        ref_lock_q,
    input logic        ref_req_valid_q,
    input logic        ab_ready_q,
    input logic [15:0] bank_open_view,
    input logic        ref_prep_req,
    input logic [ 7:0] ref_prep_win,
    input logic        ref_prep_open,
    input logic        ref_prep_open_q,
    input logic        ref_prep_done,
    input logic [ 3:0] cfg_postpone,
    input logic [ 7:0] ref_round_q,
    input logic [ 2:0] ref_settle_q,
    input logic        pair_on,
    input logic        pair_ready,
    input logic        ab_ready,
    input logic [ 7:0] ref_debt_q,
    input logic [ 7:0] force_level_s,
    input logic [ 7:0] pullin_neg_s,
    input logic [ 3:0] cfg_pullin,
    input logic [ 3:0] ref_pullin_q,
    input logic        mreq_want,
    input logic        ref_force_lock_q,
    input logic        ref_due_q,
    input logic        grant_ref,
    input logic        ref_req_force_q,
    input logic        ref_age_force_q,
    input logic        ref_age_pay_q,
    input logic        chan_idle,
    input logic        port_chunk_pend,
    input logic        st_ref_unmet,
    input logic        ev_ref_unmet,
    input logic        st_prog_unmet,
    input logic        ev_prog_unmet,
    input logic        cfg_ref_en,
    input logic        ref_tick,
    input logic [11:0] tset_refiab,
    input logic [11:0] tset_refipb,
    input logic [31:0] cfg_ref_rate,
    input logic        cfg_mr4_en,
    input logic [ 2:0] ref_code_q,
    input logic        ref_code_valid_q
);

  `include "mdc_defs.vh"

  // --------------------------------------------------------------------------
  // Request handshake
  // --------------------------------------------------------------------------
  // The grant is seen as the engine's own command in the slot register.
  assert property (@(posedge clk) disable iff (!rst_n) mreq_valid |-> ref_run)
  else $error("refresh request while the engine is stopped");

  assert property (@(posedge clk) disable iff (!rst_n)
      slot_own |-> !(mreq_valid && (mreq_op != MDC_OP_NOP)))
  else $error("refresh request offered while its own command is in the slot");

  assert property (@(posedge clk) disable iff (!rst_n)
      slot_own && (slot_op inside {MDC_OP_REFAB, MDC_OP_MRR}) |=> !mreq_valid)
  else $error("refresh request repeated in the cycle after its command");

  // The step after a REFPB is built in its grant cycle, so it never repeats
  // that REFPB unless a new round has begun with its pair.
  a_refpb_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_own && (slot_op == MDC_OP_REFPB) && (slot_bank[3] == 1'b0) |=>
      !mreq_valid || (mreq_banks != (16'h0101 << $past(slot_bank[2:0]))) ||
      (ref_round_q == 8'd0))
  else $error("REFPB request repeated in the cycle after its command");

  // A forced precharge step is followed at once by the next step of the same
  // refresh, so the force mask has no gap.
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_close && ref_sent_force_q && !ref_prep_req |->
      mreq_valid && mreq_force && (mreq_op == MDC_OP_NOP))
  else $error("forced refresh precharge in the slot without a hold");

  assert property (@(posedge clk) disable iff (!rst_n)
      grant_close && ref_sent_force_q && !ref_prep_req ##1 ref_run && !ref_prep_req |->
      mreq_valid && mreq_force && (mreq_banks == $past(
      mreq_banks
  )))
  else $error("refresh step after a precharge missing or retargeted");

  // A per-bank refresh at its deadline keeps its pair from its first forced
  // request until its REFPB is in the slot (Interface Specification, section
  // 12.3).
  a_step_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_valid && mreq_force && cfg_ref_pb && !(slot_own && (slot_op == MDC_OP_REFPB)) ##1
      mreq_valid && mreq_force && cfg_ref_pb |-> mreq_banks == $past(
      mreq_banks
  ))
  else $error("forced per-bank refresh moved from banks %h to %h", $past(mreq_banks), mreq_banks);

  // A refresh whose request was withdrawn chooses its pair again, so the
  // step lock never outlasts a cycle without a request.
  a_lock_release :
  assert property (@(posedge clk) disable iff (!rst_n) ref_lock_q && !$past(
      grant_close
  ) |-> $past(
      ref_req_valid_q
  ))
  else $error("per-bank step lock held after the refresh request was withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_valid |-> (mreq_op inside {MDC_OP_PRE, MDC_OP_PREA, MDC_OP_REFAB, MDC_OP_REFPB,
                                       MDC_OP_MRR, MDC_OP_NOP}))
  else $error("refresh engine requested opcode %0d", mreq_op);

  // A hold keeps the force mask of a refresh that waits, for the other
  // channel or for its own command in the slot, and is never granted.
  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_valid && (mreq_op == MDC_OP_NOP) |-> mreq_force && (mreq_banks != 16'd0) &&
      (slot_own || (!cfg_ref_pb && (mreq_banks == 16'hFFFF))))
  else $error("refresh hold request malformed");

  // A paired REFAB is offered only when this channel and every channel that
  // can join were ready in the last cycle.
  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_valid && (mreq_op == MDC_OP_REFAB) && pair_on && !cfg_ref_pb |->
      pair_ready && ab_ready_q)
  else $error("paired REFAB offered before every channel was ready");

  // --------------------------------------------------------------------------
  // Command fields
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_valid && (mreq_op == MDC_OP_REFPB) |->
      cfg_ref_pb && !mreq_bank[3] && (mreq_banks == (16'h0101 << mreq_bank[2:0])))
  else $error("REFPB request with bank %0d and targets %h", mreq_bank, mreq_banks);

  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_valid && (mreq_op inside {MDC_OP_REFAB, MDC_OP_PREA}) |->
      !cfg_ref_pb && (mreq_banks == 16'hFFFF))
  else $error("all-bank refresh step in per-bank mode");

  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_valid && (mreq_op == MDC_OP_MRR) |-> (mreq_mra == 8'd4) && !mreq_force)
  else $error("MR4 read with address %0d or forced", mreq_mra);

  // A PRE is built only for a bank that is open once the slot command of
  // its cycle is applied.
  logic [15:0] view_prev;
  always_ff @(posedge clk) view_prev <= bank_open_view;

  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_valid && (mreq_op == MDC_OP_PRE) |-> view_prev[mreq_bank])
  else $error("refresh PRE built for closed bank %0d", mreq_bank);

  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_valid && (mreq_op == MDC_OP_PRE) |-> mreq_banks[mreq_bank])
  else $error("refresh PRE outside its target banks");

  // --------------------------------------------------------------------------
  // Window handshake
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) $rose(ref_prep_done) |-> ref_prep_req)
  else $error("ref_prep_done rose without ref_prep_req");

  assert property (@(posedge clk) disable iff (!rst_n) !ref_prep_req |=> !ref_prep_done)
  else $error("ref_prep_done held after ref_prep_req fell");

  // Once the requester has opened its window the flag holds, and before
  // that it is high only while the window fits above the debt.
  wire prep_held = ref_prep_open || ref_prep_open_q;
  int  prep_room;
  assign prep_room = int'(cfg_postpone) - int'($signed(ref_debt_q)) - int'(ref_due_q) - int'(ref_prep_win);

  a_prep_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_prep_done && prep_held |=> ref_prep_done || !ref_prep_req)
  else $error("ref_prep_done fell during the window");

  a_prep_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_prep_done && ref_run && !prep_held |->
      (($signed(ref_debt_q) <= $signed(pullin_neg_s)) || (prep_room >= 0)) &&
      ($signed(ref_debt_q) < $signed(force_level_s)))
  else $error("window offered at debt %0d with %0d due, length %0d, POSTPONE %0d",
              $signed(ref_debt_q), ref_due_q, ref_prep_win, cfg_postpone);

  c_prep_withdrawn :
  cover property (@(posedge clk) disable iff (!rst_n)
      ref_prep_done && ref_prep_req ##1 ref_prep_req && !ref_prep_done);

  assert property (@(posedge clk) disable iff (!rst_n) ref_prep_done |-> !mreq_valid)
  else $error("refresh request inside a maintenance window");

  assert property (@(posedge clk) disable iff (!rst_n) mreq_valid && ref_prep_req && $past(
      ref_prep_req
  ) && $past(
      ref_prep_req, 2
  ) |-> mreq_force)
  else $error("unforced refresh request while headroom is restored");

  // --------------------------------------------------------------------------
  // Debt limits (Interface Specification, sections 12.2 and 12.6)
  // --------------------------------------------------------------------------
  // With POSTPONE at 0 a refresh is owed from the cycle it falls due until it
  // goes out, so the limit is then 1. A refresh is seen in the slot, and its
  // request was built two cycles earlier.
  wire signed [7:0] debt = ref_debt_q;
  wire debt_lowered = grant_ref && !ref_due_q;
  wire pull_grant = debt_lowered && (debt <= 8'sd0) && !ref_sent_force_q;

  // Outside the programming condition deadlines may be missed (Interface
  // Specification, section 12.8). After REF_UNMET falls the limit holds
  // again from the first cycle in which the debt is below POSTPONE (below 1
  // while POSTPONE is 0).
  logic unmet_tail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) unmet_tail_q <= 1'b0;
    else if (st_ref_unmet) unmet_tail_q <= 1'b1;
    else if (debt < $signed(force_level_s)) unmet_tail_q <= 1'b0;
  end

  // A window that lasts longer than its programmed length may cause a
  // deadline to be missed (section 12.4). A window of its programmed length
  // sees at most one due fewer than the refreshes of headroom it asked for,
  // since a due in its opening cycle is owed before it, so a window that has
  // seen as many dues as it asked for has run past its length. The limit is
  // then relaxed until the debt is below POSTPONE again.
  logic [7:0] win_dues_q;
  logic       win_tail_q;
  wire        win_long = prep_held && ref_prep_req && (win_dues_q >= ref_prep_win);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) win_dues_q <= 8'd0;
    else if (!prep_held || !ref_prep_req) win_dues_q <= 8'd0;
    else if (ref_due_q && (win_dues_q != 8'hFF)) win_dues_q <= win_dues_q + 8'd1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) win_tail_q <= 1'b0;
    else if (win_long) win_tail_q <= 1'b1;
    else if (debt < $signed(force_level_s)) win_tail_q <= 1'b0;
  end

  // Programming flags: an event marks each rise, and a flag rises only with
  // the engine enabled
  a_unmet_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_ref_unmet == (st_ref_unmet && !$past(st_ref_unmet)))
  else $error("REF_UNMET event %0d against status %0d", ev_ref_unmet, st_ref_unmet);

  a_prog_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_prog_unmet == (st_prog_unmet && !$past(st_prog_unmet)))
  else $error("PROG_UNMET event %0d against status %0d", ev_prog_unmet, st_prog_unmet);

  a_prog_enable :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(st_prog_unmet) |-> $past(cfg_ref_en))
  else $error("PROG_UNMET rose with the refresh engine disabled");

  a_debt_postpone :
  assert property (@(posedge clk) disable iff (!rst_n || st_ref_unmet || unmet_tail_q || win_long ||
                                                win_tail_q)
      debt <= $signed(force_level_s))
  else $error("refresh debt %0d past the postponement limit %0d", debt, $signed(force_level_s));

  c_window_long :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(win_long));

  // In both modes only banks at their deadline are refreshed beyond the
  // pull-in limit.
  a_debt_pullin :
  assert property (@(posedge clk) disable iff (!rst_n)
      debt_lowered && (debt <= $signed(pullin_neg_s)) |-> $past(
      ref_age_force_q || ref_age_pay_q, 2
  ))
  else $error("refresh debt %0d taken past the pull-in limit %0d", debt, $signed(pullin_neg_s));

  // A new REF0.PULLIN is taken only between refreshes (Interface
  // Specification, section 12.2). The limit above is the one taken.
  a_pullin_between :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(ref_run) && (ref_pullin_q != $past(ref_pullin_q)) |-> $past(!mreq_want && !slot_own))
  else $error("pull-in limit taken while a refresh was requested or in the slot");

  a_pullin_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(ref_run && !mreq_want && !slot_own && !ref_force_lock_q) && ref_run && !mreq_want |->
      ref_pullin_q == $past(cfg_pullin))
  else $error("pull-in limit %0d not taken from REF0.PULLIN %0d between refreshes", ref_pullin_q,
              $past(cfg_pullin));

  c_pullin_below :
  cover property (@(posedge clk) disable iff (!rst_n) ref_run && (debt < $signed(pullin_neg_s)));

  c_debt_postpone :
  cover property (@(posedge clk) disable iff (!rst_n) ref_run && (debt == $signed(force_level_s)));

  c_debt_pullin :
  cover property (@(posedge clk) disable iff (!rst_n)
      ref_run && (pullin_neg_s != 8'd0) && (debt == $signed(pullin_neg_s)));

  // --------------------------------------------------------------------------
  // Pull-in stops under traffic (Interface Specification, section 12.2)
  // --------------------------------------------------------------------------
  // The idle inputs are registered once, so a refresh requested on idle time
  // can still be granted in the cycle after they fall and reach the slot a
  // cycle later, and never later than that. A command of the power-state
  // manager in the slot keeps the idle state of the cycle before.
  logic chk_idle_q;
  wire  power_slot = slot_valid && slot_maint && (slot_mreq == 2'(MDC_MREQ_POWER));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_idle_q <= 1'b0;
    else chk_idle_q <= (chan_idle || (power_slot && chk_idle_q)) && !port_chunk_pend;
  end

  a_pull_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
      pull_grant |-> $past(chk_idle_q, 2))
  else $error("refresh pulled in two cycles after traffic for the channel");

  c_pull_stop :
  cover property (@(posedge clk) disable iff (!rst_n)
      !(chan_idle && !port_chunk_pend) ##2 pull_grant);

  // --------------------------------------------------------------------------
  // Invariants
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) ref_round_q != 8'hFF)
  else $error("per-bank round left complete");

  assert property (@(posedge clk) disable iff (!rst_n) ref_settle_q <= 3'd3)
  else $error("settle counter out of range");

  // --------------------------------------------------------------------------
  // First interval after a start
  // --------------------------------------------------------------------------
  // The first due after the engine starts, at enable or SRX, comes exactly
  // one interval after the start, with the mode and multiplier programmed in
  // the first running cycle (Interface Specification, section 12.1). The
  // write that sets REF_EN may change REF_PB in the same cycle.
  logic        first_run_q;
  logic        first_on_q;
  int unsigned first_len_q;
  int unsigned first_ticks_q;
  int unsigned start_len;
  int unsigned start_mult;
  int unsigned start_refi;

  always_comb begin
    start_refi = cfg_ref_pb ? int'(tset_refipb) : int'(tset_refiab);
    start_mult = 4;
    if (cfg_mr4_en && ref_code_valid_q) start_mult = int'(cfg_ref_rate[4*int'(ref_code_q)+:4]);
    if (start_mult == 0) start_mult = 1;
    start_len = (start_refi * start_mult) / 4;
    if (start_len == 0) start_len = 1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_run_q   <= 1'b0;
      first_on_q    <= 1'b0;
      first_len_q   <= 0;
      first_ticks_q <= 0;
    end else begin
      first_run_q <= ref_run;
      if (!ref_run) begin
        first_on_q <= 1'b0;
      end else if (!first_run_q) begin
        first_on_q    <= 1'b1;
        first_len_q   <= start_len;
        first_ticks_q <= ref_tick ? 1 : 0;
      end else if (first_on_q) begin
        if (ref_tick) first_ticks_q <= first_ticks_q + 1;
        if (ref_due_q) first_on_q <= 1'b0;
      end
    end
  end

  a_first_interval :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_run && first_on_q |-> (ref_due_q ? (first_ticks_q == first_len_q) : (first_ticks_q < first_len_q)))
  else $error("first due after the start %0s after %0d ticks, interval %0d ticks", ref_due_q ? "came" : "missing",
              first_ticks_q, first_len_q);

  c_start_mode_change :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(ref_run) && (cfg_ref_pb != $past(cfg_ref_pb)));

endmodule

bind mdc_refresh mdc_refresh_chk u_refresh_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ref_run       (ref_run),
    .cfg_ref_pb    (cfg_ref_pb),
    .mreq_valid    (mreq_valid),
    .mreq_op       (mreq_op),
    .mreq_bank     (mreq_bank),
    .mreq_mra      (mreq_mra),
    .mreq_force    (mreq_force),
    .mreq_banks    (mreq_banks),
    .slot_own      (slot_own),
    .slot_valid    (slot_valid),
    .slot_maint    (slot_maint),
    .slot_mreq     (slot_mreq),
    .slot_op       (slot_op),
    .slot_bank     (slot_bank),
    .grant_close   (grant_close),
    .ref_sent_force_q(ref_sent_force_q),
    .ref_lock_q    (ref_lock_q),
    .ref_req_valid_q(ref_req_valid_q),
    .ab_ready_q    (ab_ready_q),
    .bank_open_view(bank_open_view),
    .ref_prep_req  (ref_prep_req),
    .ref_prep_win  (ref_prep_win),
    .ref_prep_open (ref_prep_open),
    .ref_prep_open_q(ref_prep_open_q),
    .ref_prep_done (ref_prep_done),
    .cfg_postpone  (cfg_postpone),
    .ref_round_q   (ref_round_q),
    .ref_settle_q  (ref_settle_q),
    .pair_on       (pair_on),
    .pair_ready    (pair_ready),
    .ab_ready      (ab_ready),
    .ref_debt_q    (ref_debt_q),
    .force_level_s (force_level_s),
    .pullin_neg_s  (pullin_neg_s),
    .cfg_pullin    (cfg_pullin),
    .ref_pullin_q  (ref_pullin_q),
    .mreq_want     (mreq_want),
    .ref_force_lock_q(ref_force_lock_q),
    .ref_due_q     (ref_due_q),
    .grant_ref     (grant_ref),
    .ref_req_force_q(ref_req_force_q),
    .ref_age_force_q(ref_age_force_q),
    .ref_age_pay_q (ref_age_pay_q),
    .chan_idle     (chan_idle),
    .port_chunk_pend(port_chunk_pend),
    .st_ref_unmet  (st_ref_unmet),
    .ev_ref_unmet  (ev_ref_unmet),
    .st_prog_unmet (st_prog_unmet),
    .ev_prog_unmet (ev_prog_unmet),
    .cfg_ref_en    (cfg_ref_en),
    .ref_tick      (ref_tick),
    .tset_refiab   (tset_refiab),
    .tset_refipb   (tset_refipb),
    .cfg_ref_rate  (cfg_ref_rate),
    .cfg_mr4_en    (cfg_mr4_en),
    .ref_code_q    (ref_code_q),
    .ref_code_valid_q(ref_code_valid_q)
);
