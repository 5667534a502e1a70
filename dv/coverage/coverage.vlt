// ============================================================================
// coverage.vlt : coverage scope of the RTL coverage builds
// ============================================================================
`verilator_config

// Testbench code
coverage_off -file "*/dv/unit/*"
coverage_off -file "*/dv/tb/*"
coverage_off -file "*/dv/tests/*"
coverage_off -file "*/dv/models/*"
coverage_off -file "dv/unit/*"
coverage_off -file "dv/tb/*"
coverage_off -file "dv/tests/*"
coverage_off -file "dv/models/*"
