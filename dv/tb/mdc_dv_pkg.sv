// ============================================================================
// mdc_dv_pkg.sv : testbench constants, timing sets and device model
// ============================================================================

package mdc_dv_pkg;

  `include "mdc_defs.vh"
  `include "mdc_tset.vh"
  `include "mdc_regmap.vh"

  `include "mdc_timing_set.svh"
  `include "mdc_dev_model.svh"

endpackage
