// ============================================================================
// mdc_refresh_pair_chk.sv : per-bank refresh pair choice against the queue
// ============================================================================

module mdc_refresh_pair_chk #(
    parameter int DEPTH = 48
) (
    input logic               clk,
    input logic               rst_n,
    input logic [  DEPTH-1:0] txq_ready,
    input logic [DEPTH*4-1:0] txq_bank,
    input logic               ref_run,
    input logic               cfg_ref_pb,
    input logic               mreq_grant,
    input logic               mreq_valid,
    input logic [        4:0] mreq_op,
    input logic [        3:0] mreq_bank,
    input logic               slot_own,
    input logic [        4:0] slot_op,
    input logic [        3:0] slot_bank,
    input logic               ref_sent_force_q,
    input logic               ref_lock_q,
    input logic [        7:0] ref_round_q
);

  `include "mdc_defs.vh"

  default clocking pair_cb @(posedge clk);
  endclocking

  // --------------------------------------------------------------------------
  // Queued work per bank pair, from the queue entries themselves
  // --------------------------------------------------------------------------
  logic [7:0] pair_work;
  always_comb begin
    pair_work = '0;
    for (int e = 0; e < DEPTH; e++) if (txq_ready[e]) pair_work[txq_bank[e*4+:3]] = 1'b1;
  end

  // --------------------------------------------------------------------------
  // Grant of the scheduler against the slot
  // --------------------------------------------------------------------------
  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_grant |-> mreq_valid && (mreq_op != MDC_OP_NOP))
  else $error("refresh grant without a request, or of a hold");

  a_grant_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_grant |=> slot_own && (slot_op == $past(mreq_op)) && (slot_bank == $past(mreq_bank)))
  else $error("refresh grant not followed by its command in the slot");

  a_slot_grant :
  assert property (@(posedge clk) disable iff (!rst_n) slot_own |-> $past(mreq_grant))
  else $error("refresh command in the slot without a grant");

  // --------------------------------------------------------------------------
  // Pair choice (Interface Specification, section 12.3)
  // --------------------------------------------------------------------------
  // The first step of an unforced per-bank refresh is checked in the cycle
  // in which it is in the slot, against the queue four cycles before and the
  // round after every REFPB that was in the slot three cycles before or
  // earlier. A step two cycles after a REFPB of the engine also counts the
  // pair of that REFPB as refreshed. A later PRE or the REFPB of the same
  // refresh is part of the choice already checked, however far apart its
  // steps go out.
  logic       first_step;
  logic [7:0] quiet_owed;
  logic [7:0] round_seen;
  logic [2:0] pair;
  logic       after_refpb;
  logic       open_valid_q;
  logic [2:0] open_pair_q;
  logic       same_refresh;

  // Pair closed by the engine and not yet refreshed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid_q <= 1'b0;
      open_pair_q  <= 3'd0;
    end else if (!ref_run || !cfg_ref_pb || (slot_own && (slot_op == MDC_OP_REFPB))) begin
      open_valid_q <= 1'b0;
    end else if (slot_own && (slot_op == MDC_OP_PRE)) begin
      open_valid_q <= 1'b1;
      open_pair_q  <= slot_bank[2:0];
    end
  end

  assign pair = slot_bank[2:0];
  assign first_step = slot_own && (slot_op inside {MDC_OP_PRE, MDC_OP_REFPB}) && cfg_ref_pb &&
      ref_run && !ref_sent_force_q;
  assign after_refpb = $past(slot_own && (slot_op == MDC_OP_REFPB), 2);
  assign round_seen = after_refpb ? $past(ref_round_q, 1) : $past(ref_round_q, 2);
  assign quiet_owed = ~round_seen & ~$past(pair_work, 4);
  assign same_refresh = open_valid_q && (open_pair_q == pair);

  a_pair_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_step && !$past(ref_lock_q) && !same_refresh && (quiet_owed != 8'd0) |-> quiet_owed[pair])
  else $error("per-bank refresh of pair %0d with queued work while pairs %b were quiet", pair, quiet_owed);

  c_pair_quiet :
  cover property (@(posedge clk) disable iff (!rst_n)
      first_step && !$past(ref_lock_q) && !same_refresh && (quiet_owed != 8'd0) &&
      ($past(pair_work, 4) != 8'd0));

endmodule

bind mdc_chan mdc_refresh_pair_chk #(
    .DEPTH(DEPTH)
) u_refresh_pair_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .txq_ready      (txq_ready),
    .txq_bank       (txq_bank),
    .ref_run        (u_refresh.ref_run),
    .cfg_ref_pb     (u_refresh.cfg_ref_pb),
    .mreq_grant     (mreq_grant[MDC_MREQ_REFRESH]),
    .mreq_valid     (u_refresh.mreq_valid),
    .mreq_op        (u_refresh.mreq_op),
    .mreq_bank      (u_refresh.mreq_bank),
    .slot_own       (u_refresh.slot_own),
    .slot_op        (slot_op),
    .slot_bank      (slot_bank),
    .ref_sent_force_q(u_refresh.ref_sent_force_q),
    .ref_lock_q     (u_refresh.ref_lock_q),
    .ref_round_q    (u_refresh.ref_round_q)
);
