// ============================================================================
// mdc_timing_slot.v : slot command decode of the timing engine
// ============================================================================

module mdc_timing_slot (
    slot_valid,
    slot_op,
    slot_ap,
    tm_refpb_faw_q,
    slot_class
);

  `include "mdc_defs.vh"
  `include "mdc_timing.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire slot_valid;
  input wire [MDC_OP_W-1:0] slot_op;
  input wire slot_ap;

  input wire tm_refpb_faw_q;
  output wire [SC_NUM-1:0] slot_class;

  // ==========================================================================
  // Decode
  // ==========================================================================

  wire slot_rd = slot_valid && (slot_op == MDC_OP_RD);
  wire slot_wr = slot_valid && ((slot_op == MDC_OP_WR) || (slot_op == MDC_OP_MWR));
  wire slot_refpb = slot_valid && (slot_op == MDC_OP_REFPB);

  assign slot_class[SC_ACT]   = slot_valid && (slot_op == MDC_OP_ACT);
  assign slot_class[SC_RD]    = slot_rd;
  assign slot_class[SC_WR]    = slot_wr;
  assign slot_class[SC_PRE]   = slot_valid && (slot_op == MDC_OP_PRE);
  assign slot_class[SC_PREA]  = slot_valid && (slot_op == MDC_OP_PREA);
  assign slot_class[SC_REFAB] = slot_valid && (slot_op == MDC_OP_REFAB);
  assign slot_class[SC_REFPB] = slot_refpb;
  assign slot_class[SC_MR]    = slot_valid && ((slot_op == MDC_OP_MRW) || (slot_op == MDC_OP_MRR));
  assign slot_class[SC_PDE]   = slot_valid && (slot_op == MDC_OP_PDE);
  assign slot_class[SC_PDX]   = slot_valid && (slot_op == MDC_OP_PDX);
  assign slot_class[SC_SRE]   = slot_valid && (slot_op == MDC_OP_SRE);
  assign slot_class[SC_SRX]   = slot_valid && (slot_op == MDC_OP_SRX);
  assign slot_class[SC_ZQS]   = slot_valid && (slot_op == MDC_OP_ZQS);
  assign slot_class[SC_ZQL]   = slot_valid && (slot_op == MDC_OP_ZQL);
  assign slot_class[SC_RDA]   = slot_rd && slot_ap;
  assign slot_class[SC_WRA]   = slot_wr && slot_ap;
  assign slot_class[SC_PUSH]  = slot_class[SC_ACT] || (slot_refpb && tm_refpb_faw_q);

endmodule
