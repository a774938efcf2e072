# ============================================================================
# ttc_simt_top.sdc
# SIMT unit clock and port constraints, in picoseconds
# ============================================================================

set clock_period   2500
set input_max      500
set input_min      50
set output_max     500
set output_min     50

create_clock -name clk -period $clock_period [get_ports clk_i]

# The fetch side and the APB master share this clock tree, and the virtual
# clock stands for the clock at their registers.
create_clock -name clk_ports -period $clock_period

# Setup keeps 100 ps for jitter and skew. Hold launches and captures on one
# edge, where jitter cancels, so it keeps only a skew margin.
set_clock_uncertainty -setup 100 [get_clocks {clk clk_ports}]
set_clock_uncertainty -hold  20  [get_clocks {clk clk_ports}]

# Port budgets
set clock_index [lsearch [all_inputs] [get_ports clk_i]]
set data_inputs [lreplace [all_inputs] $clock_index $clock_index]
set_input_delay  -max $input_max  -clock clk_ports $data_inputs
set_input_delay  -min $input_min  -clock clk_ports $data_inputs
set_output_delay -max $output_max -clock clk_ports [all_outputs]
set_output_delay -min $output_min -clock clk_ports [all_outputs]

# The reset release is synchronized inside the unit, so its input is not timed
set_false_path -from [get_ports rst_ni]
