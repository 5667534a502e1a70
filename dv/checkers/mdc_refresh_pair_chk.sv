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
    input logic [        4:0] mreq_op,
    input logic [        3:0] mreq_bank,
    input logic               ref_req_force_q,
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
  // Pair choice (Interface Specification, section 12.3)
  // --------------------------------------------------------------------------
  // The first step of an unforced per-bank refresh is checked against the
  // queue three cycles before its grant and the round two cycles before.
  logic       first_step;
  logic [7:0] quiet_owed;
  logic [2:0] pair;
  logic       prev_close;

  assign pair = mreq_bank[2:0];
  assign first_step = mreq_grant && (mreq_op inside {MDC_OP_PRE, MDC_OP_REFPB}) && cfg_ref_pb &&
      ref_run && !ref_req_force_q;
  assign quiet_owed = ~$past(ref_round_q, 2) & ~$past(pair_work, 3);
  assign prev_close = $past(mreq_grant && (mreq_op == MDC_OP_PRE));

  a_pair_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_step && !$past(ref_lock_q) && !prev_close && (quiet_owed != 8'd0) |-> quiet_owed[pair])
  else $error("per-bank refresh of pair %0d with queued work while pairs %b were quiet", pair, quiet_owed);

  c_pair_quiet :
  cover property (@(posedge clk) disable iff (!rst_n)
      first_step && !$past(ref_lock_q) && !prev_close && (quiet_owed != 8'd0) &&
      ($past(pair_work, 3) != 8'd0));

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
    .mreq_grant     (u_refresh.mreq_grant),
    .mreq_op        (u_refresh.mreq_op),
    .mreq_bank      (u_refresh.mreq_bank),
    .ref_req_force_q(u_refresh.ref_req_force_q),
    .ref_lock_q     (u_refresh.ref_lock_q),
    .ref_round_q    (u_refresh.ref_round_q)
);
