// ============================================================================
// mdc_timing_slot.v : slot classes of the timing engine
// ============================================================================

module mdc_timing_slot (
    slot_cmd,
    tm_refpb_faw_q,
    slot_class
);

  `include "mdc_timing.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire [SC_SLOT_NUM-1:0] slot_cmd;

  input wire tm_refpb_faw_q;
  output wire [SC_NUM-1:0] slot_class;

  // ==========================================================================
  // Classes
  // ==========================================================================

  // The scheduler registers every class in one-hot form with the slot, so
  // only the four-activate push is formed here
  assign slot_class[SC_SLOT_NUM-1:0] = slot_cmd;
  assign slot_class[SC_PUSH] = slot_cmd[SC_ACT] || (slot_cmd[SC_REFPB] && tm_refpb_faw_q);

endmodule
