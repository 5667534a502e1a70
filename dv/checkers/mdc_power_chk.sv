// ============================================================================
// mdc_power_chk.sv : power-state manager request and state assertions
// ============================================================================

module mdc_power_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] pwr_state_q,
    input logic        mreq_valid,
    input logic [ 4:0] mreq_op,
    input logic        entry_drop,
    input logic [15:0] sched_bank_open,
    input logic        txq_empty,
    input logic        ins_valid,
    input logic        port_chunk_pend,
    input logic        urgent_active,
    input logic        disp_rd_pend,
    input logic        ref_mreq_valid,
    input logic        ref_prep_req,
    input logic        ref_prep_done,
    input logic        pwr_hold,
    input logic        slot_valid,
    input logic [ 4:0] slot_op,
    input logic        slot_maint,
    input logic [ 1:0] slot_mreq,
    input logic [ 1:0] st_pstate
);

  `include "mdc_defs.vh"

  wire entry_op = (mreq_op == MDC_OP_PREA) || (mreq_op == MDC_OP_PDE) || (mreq_op == MDC_OP_SRE);

  // --------------------------------------------------------------------------
  // Request handshake
  // --------------------------------------------------------------------------
  // The manager's command in the slot register stands for its grant
  wire own_slot = slot_valid && slot_maint && (slot_mreq == 2'(MDC_MREQ_POWER));

  assert property (@(posedge clk) disable iff (!rst_n)
      own_slot |-> $past(mreq_valid) && (slot_op == $past(mreq_op)))
  else $error("power command %0d in the slot without a request", slot_op);

  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_valid |-> (mreq_op inside {MDC_OP_PREA, MDC_OP_PDE, MDC_OP_PDX, MDC_OP_SRE,
                                       MDC_OP_SRX}))
  else $error("power manager requested opcode %0d", mreq_op);

  assert property (@(posedge clk) disable iff (!rst_n) own_slot |-> !mreq_valid)
  else $error("power request held while its command was in the slot");

  assert property (@(posedge clk) disable iff (!rst_n)
      own_slot |=> !mreq_valid || (mreq_op != $past(
      slot_op
  )))
  else $error("power request repeated after its command");

  // Exit requests stay up until issued
  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_valid && (mreq_op inside {MDC_OP_PDX, MDC_OP_SRX}) |=> own_slot ||
      (mreq_valid && (mreq_op == $past(
      mreq_op
  ))))
  else $error("power-state exit request dropped before it was issued");

  // A dropped entry command is not requested again in its slot cycle
  assert property (@(posedge clk) disable iff (!rst_n) entry_drop |-> !mreq_valid)
  else $error("power-state entry requested while its command was dropped");

  assert property (@(posedge clk) disable iff (!rst_n)
      entry_drop |-> (pwr_state_q inside {4'd1, 4'd2, 4'd6, 4'd7}))
  else $error("entry drop raised in power state %0d", pwr_state_q);

  assert property (@(posedge clk) disable iff (!rst_n) entry_drop |=> (pwr_state_q == 4'd0))
  else $error("power manager stayed in its entry after a drop");

  // --------------------------------------------------------------------------
  // Entry conditions
  // --------------------------------------------------------------------------
  // The port-side terms and the insert strobe are seen one cycle late, and
  // the queue count covers an inserted chunk from then on.
  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_valid && entry_op |-> txq_empty && !$past(
      ins_valid || port_chunk_pend || (urgent_active && disp_rd_pend)
  ))
  else $error("power-state entry requested with work or an urgent read pending");

  a_entry_refresh :
  assert property (@(posedge clk) disable iff (!rst_n) mreq_valid && entry_op |-> !ref_mreq_valid)
  else $error("power-state entry requested while a refresh request was pending");

  c_entry_refresh :
  cover property (@(posedge clk) disable iff (!rst_n)
      (pwr_state_q == 4'd6) && ref_mreq_valid && !port_chunk_pend);

  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_valid && (mreq_op == MDC_OP_SRE) |-> ref_prep_req && ref_prep_done)
  else $error("SRE requested before the refresh debt was paid");

  assert property (@(posedge clk) disable iff (!rst_n)
      own_slot && (slot_op inside {MDC_OP_PDE, MDC_OP_SRE}) |-> $past(sched_bank_open) == 16'd0)
  else $error("power-state entry granted with a bank open");

  // --------------------------------------------------------------------------
  // State invariants
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) pwr_state_q <= 4'd9)
  else $error("power state %0d out of range", pwr_state_q);

  assert property (@(posedge clk) disable iff (!rst_n) st_pstate != 2'd3)
  else $error("PSTATE holds the reserved value");

  assert property (@(posedge clk) disable iff (!rst_n)
      (st_pstate != 2'd0) && !(slot_valid && (slot_op inside {MDC_OP_PDX, MDC_OP_SRX})) |->
      pwr_hold)
  else $error("traffic released inside a power state");

  assert property (@(posedge clk) disable iff (!rst_n)
      (st_pstate == 2'd2) && !(slot_valid && (slot_op == MDC_OP_SRX)) |-> ref_prep_req)
  else $error("refresh headroom request dropped in self-refresh");

  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid && (slot_op inside {MDC_OP_PDE, MDC_OP_SRE}) |-> (st_pstate != 2'd0))
  else $error("PSTATE not set in the entry cycle");

endmodule

bind mdc_power mdc_power_chk u_power_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .pwr_state_q    (pwr_state_q),
    .mreq_valid     (mreq_valid),
    .mreq_op        (mreq_op),
    .entry_drop     (entry_drop),
    .sched_bank_open(sched_bank_open),
    .txq_empty      (txq_empty),
    .ins_valid      (ins_valid),
    .port_chunk_pend(port_chunk_pend),
    .urgent_active  (urgent_active),
    .disp_rd_pend   (disp_rd_pend),
    .ref_mreq_valid (ref_mreq_valid),
    .ref_prep_req   (ref_prep_req),
    .ref_prep_done  (ref_prep_done),
    .pwr_hold       (pwr_hold),
    .slot_valid     (slot_valid),
    .slot_op        (slot_op),
    .slot_maint     (slot_maint),
    .slot_mreq      (slot_mreq),
    .st_pstate      (st_pstate)
);
