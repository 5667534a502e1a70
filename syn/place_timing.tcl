# ============================================================================
# place_timing.tcl : setup timing around the post-placement repair
# ============================================================================
# Sourced twice by the flow, before and after repair_timing, with the placed
# design loaded. The port delays still refer to the ideal clock here.
if {![info exists ::mdc_place_stage]} {
  set ::mdc_place_stage "before repair"
} else {
  set ::mdc_place_stage "after repair"
}

estimate_parasitics -placement

set report [file join $::env(REPORTS_DIR) place_timing.rpt]
set mode   [expr {$::mdc_place_stage == "before repair" ? "w" : "a"}]
set fh     [open $report $mode]
puts $fh "STAGE $::mdc_place_stage"
puts $fh "wns [sta::worst_slack -max]"
puts $fh "tns [sta::total_negative_slack -max]"
close $fh

report_checks -path_delay max -group_path_count 5 -format full \
    -fields {fanout cap slew} >> $report
