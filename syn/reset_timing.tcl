# ============================================================================
# reset_timing.tcl : port delays on the built clock tree, rst_n timed
# ============================================================================
# Run by the flow after clock-tree synthesis, with the clock propagated from
# here to the end. Every input of a unit is driven by a flop on the same clock
# tree, and every output captured by one, and rst_n comes from the reset
# synchronizer, so the port delays of constraints.sdc are moved onto that
# tree here. Placement has buffered rst_n
# by now, so its false path is removed and recovery and removal at every reset
# pin are timed, and repaired, from here on.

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
# Registers clocked first and last
# ----------------------------------------------------------------------------
# The flops outside hang on the same tree, so every port delay refers to the
# clock pin of a register of the block, and each corner uses its own insertion
# delay. A port keeps one reference pin for both of its delays. Inputs refer
# to the register clocked first, with the spread up to the one clocked last,
# taken over both corners, added to the maximum. Outputs refer to the register
# clocked last, with the spread taken off the maximum. Setup and recovery are
# thus timed as if the flop outside were launched no earlier, or captured no
# later, than any register of the block, and hold and removal the other way.
set latest       0.0
set latest_pin   ""
set earliest_pin ""
foreach pin [all_registers -clock_pins] {
  set late  [get_property $pin arrival_max_rise]
  set early [get_property $pin arrival_min_rise]
  if {$late eq "" || $early eq ""} {
    continue
  }
  if {$latest_pin eq "" || $late > $latest} {
    set latest_pin $pin
    set latest     $late
  }
  if {$earliest_pin eq "" || $early < $earliest} {
    set earliest_pin $pin
    set earliest     $early
  }
}
if {$earliest_pin eq ""} {
  error "no clocked register found for the input delays"
}
set spread [expr {$latest - $earliest}]

# ----------------------------------------------------------------------------
# Data inputs
# ----------------------------------------------------------------------------
set reset_port  [get_ports rst_n]
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst_n"} {
    lappend data_inputs $port
  }
}
if {[llength $data_inputs] > 0} {
  set_input_delay -max [expr {$in_max + $spread}] -clock clk \
      -reference_pin $earliest_pin $data_inputs
  set_input_delay -min $in_min -clock clk -reference_pin $earliest_pin $data_inputs
}

# ----------------------------------------------------------------------------
# Outputs
# ----------------------------------------------------------------------------
set outputs [all_outputs]
if {[llength $outputs] > 0} {
  set_output_delay -max [expr {$out_max - $spread}] -clock clk \
      -reference_pin $latest_pin $outputs
  set_output_delay -min $out_min -clock clk -reference_pin $latest_pin $outputs
}

# ----------------------------------------------------------------------------
# rst_n release timed from here on
# ----------------------------------------------------------------------------
unset_path_exceptions -from $reset_port
set_input_delay -max [expr {$rst_cq_max + $rst_wire_max + $spread}] -clock clk \
    -reference_pin $earliest_pin $reset_port
set_input_delay -min $rst_cq_min -clock clk -reference_pin $earliest_pin $reset_port
puts [format "port delays after %s (%.1f ps) and %s (%.1f ps), rst_n timed from here on" \
    [get_full_name $earliest_pin] $earliest [get_full_name $latest_pin] $latest]
