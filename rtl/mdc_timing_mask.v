// ============================================================================
// mdc_timing_mask.v : slot masks shared by every command
// ============================================================================

module mdc_timing_mask (
    slot_class,
    tm_long,
    tm_pd_q,
    tm_sr_q,
    any_mask,
    mrd_mask,
    pd_mask,
    sr_mask,
    base_mask
);

  `include "mdc_timing.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================

  // Only the command classes and the CA occupancy, exit and tMRD flags are
  // read here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SC_NUM-1:0] slot_class;
  input wire [TM_NUM_LOADS-1:0] tm_long;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire tm_pd_q;
  input wire tm_sr_q;

  output wire any_mask;
  output wire mrd_mask;
  output wire pd_mask;
  output wire sr_mask;
  output wire base_mask;

  // A slot command whose spacing to the next cycle exceeds one cycle masks
  // the commands it constrains. In power-down or self-refresh only the exit
  // is legal, and an entry in the slot closes every other command.
  assign any_mask = (slot_class[SC_ACT] && tm_long[TM_CAACT]) ||
                    ((slot_class[SC_RD] || slot_class[SC_WR]) && tm_long[TM_CACOL]) ||
                    ((slot_class[SC_PRE] || slot_class[SC_PREA]) && tm_long[TM_CAPRE]) ||
                    (slot_class[SC_REFAB] && tm_long[TM_REFAB_ALL]) ||
                    (slot_class[SC_REFPB] && tm_long[TM_CAREF]) ||
                    (slot_class[SC_MR] && tm_long[TM_CAMR]) ||
                    ((slot_class[SC_PDE] || slot_class[SC_SRE] || slot_class[SC_ZQS]) &&
                     tm_long[TM_CAOTH]) ||
                    (slot_class[SC_PDX] && tm_long[TM_PDX_ALL]) ||
                    (slot_class[SC_SRX] && tm_long[TM_SRX_ALL]) ||
                    (slot_class[SC_ZQL] && tm_long[TM_ZQL_ALL]);
  assign mrd_mask = slot_class[SC_MR] && tm_long[TM_TMRD];
  assign pd_mask = slot_class[SC_PDE] || (tm_pd_q && !slot_class[SC_PDX]);
  assign sr_mask = slot_class[SC_SRE] || (tm_sr_q && !slot_class[SC_SRX]);
  assign base_mask = any_mask || mrd_mask || pd_mask || sr_mask;

endmodule
