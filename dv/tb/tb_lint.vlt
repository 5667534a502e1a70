// ============================================================================
// tb_lint.vlt : Verilator lint waivers for the testbench models
// ============================================================================
`verilator_config

// The models keep their own state in blocking assignments inside clocked
// processes, which is intended in a testbench and never synthesized.
lint_off -rule BLKSEQ -file "*dv/tb/*"

// The include files define the whole constant set of the block.
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh"

// Class members are set by the tests through hierarchical references,
// which lint does not follow.
lint_off -rule UNDRIVEN -file "*dv/tb/*.svh"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/models/*"

// Helper classes share a file with the class that uses them.
lint_off -rule DECLFILENAME -file "*dv/tb/*.svh"
lint_off -rule DECLFILENAME -file "*dv/unit/models/*"

// Test stimulus passes narrow constants to integer arguments.
lint_off -rule WIDTHEXPAND -file "*dv/unit/models/*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/models/*"
lint_off -rule BLKSEQ -file "*dv/unit/models/*"

// The clock period is a variable so that it can change mid-run.
lint_off -rule ZERODLY -file "*dv/tb/mdc_clkm_model.sv"
