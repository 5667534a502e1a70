# ============================================================================
# signoff.tcl : per-corner slack, routing and DRC of a finished run
# ============================================================================
# Run by the flow at the end of its final report, with the extracted
# parasitics loaded. Writes mdc_signoff.txt next to the flow's own reports.
set block [ord::get_db_block]
set out   [open $::env(REPORTS_DIR)/mdc_signoff.txt w]

# ----------------------------------------------------------------------------
# Cells and area, fill, taps and other physical-only cells left out
# ----------------------------------------------------------------------------
set cells 0
set area  0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP \
      ENDCAP_PRE ENDCAP_POST ENDCAP_TOPLEFT ENDCAP_TOPRIGHT ENDCAP_BOTTOMLEFT \
      ENDCAP_BOTTOMRIGHT}} {
    continue
  }
  if {[string match TAPCELL* [$master getName]] || [string match DECAP* [$master getName]]} {
    continue
  }
  incr cells
  set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] * \
      [ord::dbu_to_microns [$master getHeight]]}]
}
puts $out [format "CELLS %d" $cells]
puts $out [format "AREA %.1f" $area]

# ----------------------------------------------------------------------------
# Worst and total negative setup and hold slack at each corner
# ----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  puts $out [format "SETUP %s %.1f" $corner [sta::worst_slack -max -corner $corner]]
  puts $out [format "HOLD %s %.1f" $corner [sta::worst_slack -min -corner $corner]]
  puts $out [format "TNS SETUP %s %.1f" $corner [sta::total_negative_slack -max -corner $corner]]
  puts $out [format "TNS HOLD %s %.1f" $corner [sta::total_negative_slack -min -corner $corner]]
}

# ----------------------------------------------------------------------------
# Signal nets with more than one pin and no routed wire
# ----------------------------------------------------------------------------
set unrouted 0
set signal   0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out [format "NETS %d" $signal]
puts $out [format "UNROUTED %d" $unrouted]

# ----------------------------------------------------------------------------
# Violations left by the detailed router
# ----------------------------------------------------------------------------
set drc 0
set report $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $report]} {
  set file [open $report r]
  foreach line [split [read $file] "\n"] {
    if {[string match "violation type*" [string trim $line]]} {
      incr drc
    }
  }
  close $file
}
puts $out [format "DRC %d" $drc]

# ----------------------------------------------------------------------------
# Path exceptions in force at sign-off, and the worst paths
# ----------------------------------------------------------------------------
close $out
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -format full_clock_expanded \
      > $::env(REPORTS_DIR)/mdc_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -format full_clock_expanded \
      > $::env(REPORTS_DIR)/mdc_hold_$corner.rpt
}
write_sdc -no_timestamp $::env(REPORTS_DIR)/mdc_signoff.sdc
