# ============================================================================
# reset_timing.tcl : port delays on the built clock tree, rst_n timed
# ============================================================================
# Run by the flow after clock-tree synthesis, with the clock propagated from
# here to the end. Every input of a unit is driven by a flop on the same clock
# tree, and every output captured by one, and rst_n comes from the reset
# synchronizer, so the port delays of constraints.sdc are moved onto that
# tree here. Placement has buffered rst_n by now, so its false path is
# removed and recovery and removal at every reset pin are timed, and
# repaired, from here on.

# ----------------------------------------------------------------------------
# Port delay figures of constraints.sdc
# ----------------------------------------------------------------------------
set sdc [open [file join [file dirname [info script]] constraints.sdc] r]
foreach line [split [read $sdc] "\n"] {
  if {[regexp {^set\s+(clk_period|in_max|in_min|out_max|out_min|rst_\w+)\s} $line]} {
    eval $line
  }
}
close $sdc
foreach name {in_max in_min out_max out_min rst_cq_max rst_wire_max rst_cq_min} {
  if {![info exists $name]} {
    error "constraints.sdc does not set $name"
  }
}

# ----------------------------------------------------------------------------
# Clock insertion delay at each corner
# ----------------------------------------------------------------------------
# The flops outside hang on the same tree, so they are taken to be clocked
# anywhere between the block's own earliest and latest register clocks at the
# corner being timed. The range is read per corner, because the corners'
# trees differ by far more than the skew inside either, and a range taken
# over both corners made every input path too slow by that difference.
proc clock_insertion {corner} {
  sta::redirect_string_begin
  report_clock_latency -clocks [get_clocks clk] -scenes $corner -include_internal_latency -digits 3
  set text [sta::redirect_string_end]
  set cut  [string first "fall -> fall" $text]
  set pins {}
  foreach line [split [string range $text 0 [expr {$cut - 1}]] "\n"] {
    if {[regexp {network latency (\S+)$} $line -> pin]} {
      lappend pins $pin
    }
    if {[regexp {^\s*(-?[\d.]+)\s+(-?[\d.]+) latency$} $line -> early late]} {
      set range [list $early $late]
    }
  }
  if {[llength $pins] != 2 || ![info exists range]} {
    error "clock latency report of corner $corner not understood:\n$text"
  }
  return [concat $range $pins]
}

set corners     $::env(CORNERS)
set spread      0.0
set early_pins  {}
foreach corner $corners {
  lassign [clock_insertion $corner] early late early_pin late_pin
  set spread [expr {max($spread, $late - $early)}]
  lappend early_pins $early_pin
  puts [format "clock insertion at %s: %.1f to %.1f ps (%s to %s)" \
      $corner $early $late $early_pin $late_pin]
}

# Every port delay refers to the clock pin of the register clocked first,
# whose own insertion delay at each corner then stands for the outside clock.
# Should another register be clocked first at some corner, the reference is
# up to that corner's spread late there, and the delays below allow for it.
set reference  [get_pins [lindex $early_pins 0]]
set lag        0.0
if {[llength [lsort -unique $early_pins]] > 1} {
  set lag $spread
}

# ----------------------------------------------------------------------------
# Data inputs
# ----------------------------------------------------------------------------
# Setup is timed as if the outside flop were clocked last, and hold as if it
# were clocked first.
set reset_port  [get_ports rst_n]
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst_n"} {
    lappend data_inputs $port
  }
}
if {[llength $data_inputs] > 0} {
  set_input_delay -max [expr {$in_max + $spread}] -clock clk \
      -reference_pin $reference $data_inputs
  set_input_delay -min [expr {$in_min - $lag}] -clock clk \
      -reference_pin $reference $data_inputs
}

# ----------------------------------------------------------------------------
# Outputs
# ----------------------------------------------------------------------------
# Setup is timed as if the outside flop were clocked first, and hold as if it
# were clocked last.
set outputs [all_outputs]
if {[llength $outputs] > 0} {
  set_output_delay -max [expr {$out_max + $lag}] -clock clk \
      -reference_pin $reference $outputs
  set_output_delay -min [expr {$out_min - $spread}] -clock clk \
      -reference_pin $reference $outputs
}

# ----------------------------------------------------------------------------
# rst_n release timed from here on
# ----------------------------------------------------------------------------
unset_path_exceptions -from $reset_port
set_input_delay -max [expr {$rst_cq_max + $rst_wire_max + $spread}] -clock clk \
    -reference_pin $reference $reset_port
set_input_delay -min [expr {$rst_cq_min - $lag}] -clock clk \
    -reference_pin $reference $reset_port
puts [format "port delays after %s, spread %.1f ps, lag %.1f ps, rst_n timed from here on" \
    [get_full_name $reference] $spread $lag]
