# ============================================================================
# reset_timing.tcl : time rst_n once its buffer tree exists
# ============================================================================
# Run by the flow after clock-tree synthesis. Placement has buffered rst_n by
# now, so the false path of constraints.sdc is removed and recovery and removal
# at every reset pin are timed, and repaired, from here to the end.
unset_path_exceptions -from [get_ports rst_n]
puts "rst_n timed from clock-tree synthesis on"
