// ============================================================================
// tb_lint.vlt : Verilator lint waivers for the testbench models
// ============================================================================
`verilator_config

// The models keep their own state in blocking assignments inside clocked
// processes, which is intended in a testbench and never synthesized.
lint_off -rule BLKSEQ -file "*dv/tb/*"

// The include files define the whole constant set of the block.
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh"
