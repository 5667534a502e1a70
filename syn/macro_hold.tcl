# ============================================================================
# macro_hold.tcl : extra hold margin into register-file macros
# ============================================================================
# Sourced before global routing. The wire from the last clock buffer to a
# register-file clock pin comes out later after extraction than in the
# global-route estimate, by up to about 25 ps, so hold into a macro is
# repaired on global-route parasitics against 30 ps more uncertainty than
# the SDC gives. Setup is repaired first, without the extra, because setup
# repair leaves alone any path whose hold it would worsen. The extra is taken
# off again after the hold repair, so the routed design and its sign-off are
# timed with the SDC's own figure.
set macro_hold_extra 30.0

# ----------------------------------------------------------------------------
# Hold uncertainty of constraints.sdc
# ----------------------------------------------------------------------------
set sdc [open [file join [file dirname [info script]] constraints.sdc] r]
foreach line [split [read $sdc] "\n"] {
  regexp {^set\s+hold_margin\s+([\d.]+)} $line -> macro_hold_sdc
}
close $sdc
if {![info exists macro_hold_sdc]} {
  error "constraints.sdc does not set hold_margin"
}

# ----------------------------------------------------------------------------
# Clock pins of every hard macro
# ----------------------------------------------------------------------------
set macro_hold_pins {}
foreach inst [[ord::get_db_block] getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] eq "CLOCK" || \
        [[$iterm getMTerm] getName] in {rclk wclk clk}} {
      lappend macro_hold_pins [get_pins "[$inst getName]/[[$iterm getMTerm] getName]"]
    }
  }
}

# ----------------------------------------------------------------------------
# Setup, then hold with the extra, in the flow's repair step
# ----------------------------------------------------------------------------
if {[llength $macro_hold_pins] > 0} {
  set ::macro_hold_pins   $macro_hold_pins
  set ::macro_hold_figure [expr {$macro_hold_sdc + $macro_hold_extra}]
  rename repair_timing_helper flow_repair_timing_helper
  proc repair_timing_helper {args} {
    flow_repair_timing_helper -setup {*}$args
    set_clock_uncertainty -hold $::macro_hold_figure $::macro_hold_pins
    puts [format "macro hold margin: %d clock pins at %.1f ps" \
        [llength $::macro_hold_pins] $::macro_hold_figure]
    flow_repair_timing_helper -hold {*}$args
    unset_clock_uncertainty -hold $::macro_hold_pins
    puts "macro hold margin: removed"
  }
}
