# ============================================================================
# timing.tcl : slow-corner timing of the synthesized netlist
# ============================================================================
set results  [file normalize ../build/syn/results/asap7/mdc_top/base]
set objects  [file normalize ../build/syn/objects/asap7/mdc_top/base]

# Slow-corner libraries as the flow prepared them
foreach lib [glob $objects/lib/*.lib] {
    read_liberty $lib
}
read_verilog $results/1_synth.v
link_design mdc_top
read_sdc constraints.sdc

report_checks -path_delay max -group_path_count 400 -endpoint_path_count 1 \
    -fields {startpoint endpoint} -format end
report_checks -path_delay max -group_path_count 5 -format full
report_wns
report_tns
