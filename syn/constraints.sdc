# ============================================================================
# constraints.sdc : 600 MHz controller clock and port delays
# ============================================================================
set clk_period    [expr {1.0e6 / 600.0}]
set in_max        [expr {$clk_period * 0.30}]
set in_min        [expr {$clk_period * 0.05}]
set out_max       [expr {$clk_period * 0.30}]
set out_min       [expr {$clk_period * 0.05}]

# Setup keeps 50 ps for period jitter and for skew before the tree is built.
# A hold check compares launch and capture on one clock edge, so period
# jitter cancels there, and once the tree is built the propagated clock gives
# the skew itself. Hold therefore keeps 20 ps, about 15% of the fast-corner
# insertion delay of these units, for variation between clock branches, which
# the flow does not derate. With the setup figure on hold as well, every flop
# that keeps its value through an enable multiplexer failed hold against
# itself, and hold repair ran out of buffers.
set setup_margin  50.0
set hold_margin   20.0

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup $setup_margin [get_clocks clk]
set_clock_uncertainty -hold  $hold_margin  [get_clocks clk]

# ----------------------------------------------------------------------------
# Port delays, maximum and minimum on every port but the clock
# ----------------------------------------------------------------------------
# Every input is driven, and every output captured, by a flop on the same
# clock tree. Up to clock-tree synthesis the delays are taken from the ideal
# clock edge. After it, reset_timing.tcl refers them to the block's own
# register clocks, because the flops outside see the same insertion delay.
set_input_delay  -max $in_max  -clock clk [all_inputs -no_clocks]
set_input_delay  -min $in_min  -clock clk [all_inputs -no_clocks]
set_output_delay -max $out_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

# ----------------------------------------------------------------------------
# Scheduler outputs read by the bound checkers only
# ----------------------------------------------------------------------------
# The pick and grant outputs of mdc_sched have no reader in the channel, where
# they are left open and removed. In a run of the scheduler alone their output
# delay would rank paths that no flop captures, so they are cut there.
if {[current_design] == "mdc_sched"} {
  set_false_path -to [get_ports {mreq_grant* pick_valid pick_op* pick_bank* pick_ap pick_maint}]
}

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
# rst_n is driven by a reset synchronizer flop on clk outside the block. It is
# asserted asynchronously and released on a clock edge, so only its release is
# timed, as recovery and removal at every reset pin. The figures are those of
# that flop (DFFASRHQNx1) read from the ASAP7 tables. The synchronizer hangs on
# the same clock tree as the block, so reset_timing.tcl adds the block's own
# latest and earliest clock insertion delay to them once the tree is built.
# These delays replace the data-input ones given to rst_n above.
set reset_port    [get_ports rst_n]
set rst_cq_max    130.0 ;# clock to QN at the slow corner, 20 ps clock slew, 5.8 fF
set rst_wire_max   50.0 ;# wire from the synchronizer to the block edge
set rst_cq_min     35.0 ;# clock to QN at the fast corner, fastest slew, lightest load, no wire
set_input_delay  -max [expr {$rst_cq_max + $rst_wire_max}] -clock clk $reset_port
set_input_delay  -min $rst_cq_min -clock clk $reset_port

# rst_n reaches every flop unbuffered until placement builds its tree, so it
# is cut here and timed from clock-tree synthesis on (reset_timing.tcl). The
# synthesis timing report therefore covers data pins only.
set_false_path -from $reset_port
