# ============================================================================
# reset_timing.tcl : time rst_n once its buffer tree exists
# ============================================================================
# Run by the flow after clock-tree synthesis. Placement has buffered rst_n by
# now, so the false path of constraints.sdc is removed and recovery and removal
# at every reset pin are timed, and repaired, from here to the end.

# ----------------------------------------------------------------------------
# Synchronizer figures of constraints.sdc
# ----------------------------------------------------------------------------
set sdc [open [file join [file dirname [info script]] constraints.sdc] r]
foreach line [split [read $sdc] "\n"] {
  if {[regexp {^set\s+rst_\w+\s+[-0-9.]+} $line]} {
    eval $line
  }
}
close $sdc
foreach name {rst_cq_max rst_wire_max rst_cq_min} {
  if {![info exists $name]} {
    error "constraints.sdc does not set $name"
  }
}

# ----------------------------------------------------------------------------
# Registers clocked first and last
# ----------------------------------------------------------------------------
# The synchronizer hangs on the same tree, so both delays refer to the clock
# pin of the register clocked first, and each corner uses its own insertion
# delay. A port keeps one reference pin for both delays, so the spread up to
# the register clocked last, taken over both corners, is added to the maximum.
# Recovery is thus timed as if the synchronizer were clocked no earlier than
# any register of the block, and removal as if no later than any.
set latest       0.0
set earliest_pin ""
foreach pin [all_registers -clock_pins] {
  set late  [get_property $pin arrival_max_rise]
  set early [get_property $pin arrival_min_rise]
  if {$late eq "" || $early eq ""} {
    continue
  }
  if {$late > $latest} {
    set latest $late
  }
  if {$earliest_pin eq "" || $early < $earliest} {
    set earliest_pin $pin
    set earliest     $early
  }
}
if {$earliest_pin eq ""} {
  error "no clocked register found for the reset input delays"
}
set spread [expr {$latest - $earliest}]

# ----------------------------------------------------------------------------
# rst_n release timed from here on
# ----------------------------------------------------------------------------
set reset_port [get_ports rst_n]
unset_path_exceptions -from $reset_port
set_input_delay -max [expr {$rst_cq_max + $rst_wire_max + $spread}] -clock clk \
    -reference_pin $earliest_pin $reset_port
set_input_delay -min $rst_cq_min -clock clk -reference_pin $earliest_pin $reset_port
puts [format "rst_n timed from clock-tree synthesis on, after %s, insertion %.1f to %.1f ps" \
    [get_full_name $earliest_pin] $earliest $latest]
