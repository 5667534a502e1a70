# ============================================================================
# timing.tcl : slow-corner timing of the synthesized netlist
# ============================================================================
set work    $::env(MDC_SYN_WORK)
set top     $::env(MDC_SYN_TOP)
set results $work/results/asap7/$top/base

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
# Slow-corner (WC) cells and the register-file macros, as the flow lists them
foreach lib $::env(MDC_SYN_LIBS) {
  read_liberty $lib
}
read_verilog $results/1_2_yosys.v
link_design $top
read_sdc [file join [file dirname [info script]] constraints.sdc]

# ----------------------------------------------------------------------------
# Worst setup path into every endpoint
# ----------------------------------------------------------------------------
set path_ends [find_timing_paths -path_delay max -group_path_count 10000000 \
    -endpoint_path_count 1 -sort_by_slack]
foreach path_end $path_ends {
  set start [get_full_name [get_property $path_end startpoint]]
  set end   [get_full_name [get_property $path_end endpoint]]
  puts [format "ENDPOINT %s %s %.1f" $start $end [get_property $path_end slack]]
}

# ----------------------------------------------------------------------------
# Leaf cells per hierarchical instance
# ----------------------------------------------------------------------------
set counts [dict create]
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set name [get_full_name $cell]
  set slash [string last / $name]
  set unit [expr {$slash < 0 ? "." : [string range $name 0 [expr {$slash - 1}]]}]
  dict incr counts $unit
}
dict for {unit count} $counts {
  puts "CELLS $unit $count"
}

# ----------------------------------------------------------------------------
# Summary and the five worst paths in full
# ----------------------------------------------------------------------------
puts "ENDPOINTS [llength $path_ends]"
report_wns
report_tns
report_checks -path_delay max -group_path_count 5 -format full \
    -fields {fanout cap slew}

# ----------------------------------------------------------------------------
# Worst paths from a flop to a flop
# ----------------------------------------------------------------------------
# A unit run times its inputs 500 ps into the cycle, which hides the paths
# that start and end inside the unit behind those of quasi-static inputs.
set reg_ends [find_timing_paths -path_delay max -from [all_registers -clock_pins] \
    -to [all_registers -data_pins] -group_path_count 1]
foreach path_end $reg_ends {
  puts [format "REG2REG %s %s %.1f" [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]] [get_property $path_end slack]]
}
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
    -group_path_count 3 -format full -fields {fanout cap slew}
