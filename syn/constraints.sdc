# ============================================================================
# constraints.sdc : 600 MHz controller clock and port delays
# ============================================================================
set clk_period    [expr {1.0e6 / 600.0}]
set in_max        [expr {$clk_period * 0.30}]
set in_min        [expr {$clk_period * 0.05}]
set out_max       [expr {$clk_period * 0.30}]
set out_min       [expr {$clk_period * 0.05}]

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# ----------------------------------------------------------------------------
# Port delays, maximum and minimum on every port but the clock
# ----------------------------------------------------------------------------
set data_inputs [all_inputs -no_clocks]
set_input_delay  -max $in_max  -clock clk $data_inputs
set_input_delay  -min $in_min  -clock clk $data_inputs
set_output_delay -max $out_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
# rst_n reaches every flop unbuffered until placement builds its tree, so it
# is cut here and timed from clock-tree synthesis on (reset_timing.tcl). The
# synthesis timing report therefore covers data pins only.
set_false_path -from [get_ports rst_n]
