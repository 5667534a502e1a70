# ============================================================================
# constraints.sdc : 600 MHz controller clock and port delays
# ============================================================================
set clk_period    1667
set in_max        [expr {$clk_period * 0.30}]
set in_min        [expr {$clk_period * 0.05}]
set out_max       [expr {$clk_period * 0.30}]
set out_min       [expr {$clk_period * 0.05}]

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]
set_input_delay  -max $in_max  -clock clk $data_inputs
set_input_delay  -min $in_min  -clock clk $data_inputs
set_output_delay -max $out_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

# The reset tree is built after placement, so before placement only data pins
# are timed.
set_false_path -from [get_ports rst_n]
