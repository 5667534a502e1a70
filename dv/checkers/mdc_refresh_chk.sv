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
    input logic        mreq_grant,
    input logic [15:0] bank_open_view,
    input logic        ref_prep_req,
    input logic        ref_prep_done,
    input logic [ 7:0] ref_round_q,
    input logic [ 2:0] ref_settle_q,
    input logic        pair_on,
    input logic        pair_ready,
    input logic        ab_ready
);

  `include "mdc_defs.vh"

  // --------------------------------------------------------------------------
  // Request handshake
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) mreq_grant |-> mreq_valid)
  else $error("refresh grant without a request");

  assert property (@(posedge clk) disable iff (!rst_n) mreq_valid |-> ref_run)
  else $error("refresh request while the engine is stopped");

  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_grant && (mreq_op inside {MDC_OP_REFAB, MDC_OP_REFPB, MDC_OP_MRR}) |=> !mreq_valid)
  else $error("refresh request repeated in the cycle after its grant");

  // A forced precharge step is followed at once by the next step of the same
  // refresh, so the force mask has no gap.
  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_grant && mreq_force && (mreq_op inside {MDC_OP_PRE, MDC_OP_PREA}) && !ref_prep_req
      ##1 ref_run && !ref_prep_req |->
      mreq_valid && mreq_force && (mreq_banks == $past(
      mreq_banks
  )))
  else $error("refresh step after a precharge missing or retargeted");

  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_valid |-> (mreq_op inside {MDC_OP_PRE, MDC_OP_PREA, MDC_OP_REFAB, MDC_OP_REFPB,
                                       MDC_OP_MRR, MDC_OP_NOP}))
  else $error("refresh engine requested opcode %0d", mreq_op);

  // A hold keeps the force mask of an all-bank refresh that waits for the
  // other channel, and is never granted.
  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_valid && (mreq_op == MDC_OP_NOP) |-> mreq_force && !cfg_ref_pb &&
      (mreq_banks == 16'hFFFF) && !mreq_grant)
  else $error("refresh hold request malformed or granted");

  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_grant && (mreq_op == MDC_OP_REFAB) && pair_on |-> pair_ready && ab_ready)
  else $error("paired REFAB granted before every channel was ready");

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

  // A PRE is only granted to a bank that is open once the slot command is
  // applied.
  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_grant && (mreq_op == MDC_OP_PRE) |-> bank_open_view[mreq_bank])
  else $error("refresh PRE granted to closed bank %0d", mreq_bank);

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

  assert property (@(posedge clk) disable iff (!rst_n)
      ref_prep_done && ref_prep_req |=> ref_prep_done || !ref_prep_req)
  else $error("ref_prep_done fell during the window");

  assert property (@(posedge clk) disable iff (!rst_n) ref_prep_done |-> !mreq_valid)
  else $error("refresh request inside a maintenance window");

  assert property (@(posedge clk) disable iff (!rst_n) mreq_valid && ref_prep_req && $past(
      ref_prep_req
  ) && $past(
      ref_prep_req, 2
  ) |-> mreq_force)
  else $error("unforced refresh request while headroom is restored");

  // --------------------------------------------------------------------------
  // Invariants
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) ref_round_q != 8'hFF)
  else $error("per-bank round left complete");

  assert property (@(posedge clk) disable iff (!rst_n) ref_settle_q <= 3'd4)
  else $error("settle counter out of range");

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
    .mreq_grant    (mreq_grant),
    .bank_open_view(bank_open_view),
    .ref_prep_req  (ref_prep_req),
    .ref_prep_done (ref_prep_done),
    .ref_round_q   (ref_round_q),
    .ref_settle_q  (ref_settle_q),
    .pair_on       (pair_on),
    .pair_ready    (pair_ready),
    .ab_ready      (ab_ready)
);
