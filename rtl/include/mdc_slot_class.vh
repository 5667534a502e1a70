// ============================================================================
// mdc_slot_class.vh : slot classes of an encoded command
// ============================================================================

// Included after mdc_defs.vh and mdc_timing.vh
function automatic [SC_SLOT_NUM-1:0] slot_class_of(input [4:0] op, input ap);
  slot_class_of           = {SC_SLOT_NUM{1'b0}};
  slot_class_of[SC_ACT]   = (op == MDC_OP_ACT);
  slot_class_of[SC_RD]    = (op == MDC_OP_RD);
  slot_class_of[SC_WR]    = (op == MDC_OP_WR) || (op == MDC_OP_MWR);
  slot_class_of[SC_PRE]   = (op == MDC_OP_PRE);
  slot_class_of[SC_PREA]  = (op == MDC_OP_PREA);
  slot_class_of[SC_REFAB] = (op == MDC_OP_REFAB);
  slot_class_of[SC_REFPB] = (op == MDC_OP_REFPB);
  slot_class_of[SC_MR]    = (op == MDC_OP_MRW) || (op == MDC_OP_MRR);
  slot_class_of[SC_PDE]   = (op == MDC_OP_PDE);
  slot_class_of[SC_PDX]   = (op == MDC_OP_PDX);
  slot_class_of[SC_SRE]   = (op == MDC_OP_SRE);
  slot_class_of[SC_SRX]   = (op == MDC_OP_SRX);
  slot_class_of[SC_ZQS]   = (op == MDC_OP_ZQS);
  slot_class_of[SC_ZQL]   = (op == MDC_OP_ZQL);
  slot_class_of[SC_RDA]   = (op == MDC_OP_RD) && ap;
  slot_class_of[SC_WRA]   = ((op == MDC_OP_WR) || (op == MDC_OP_MWR)) && ap;
endfunction
