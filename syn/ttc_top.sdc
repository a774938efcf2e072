# ============================================================================
# ttc_top.sdc
# Clock and port constraints, times in picoseconds
# ============================================================================

set clock_period   2500
set input_max      500
set input_min      50
set output_max     500
set output_min     50

create_clock -name clk -period $clock_period [get_ports clk_i]

# The port budgets count from the clock at the registers of the neighbours,
# which share this clock tree. The virtual clock stands for that clock, and
# the layout gives it the tree's arrival as source latency.
create_clock -name clk_ports -period $clock_period

# Setup keeps 100 ps for jitter and skew. A hold check launches and captures on
# the same edge, where jitter cancels, so hold keeps only a skew margin.
set_clock_uncertainty -setup 100 [get_clocks {clk clk_ports}]
set_clock_uncertainty -hold  20  [get_clocks {clk clk_ports}]

# Port budgets
set clock_index [lsearch [all_inputs] [get_ports clk_i]]
set data_inputs [lreplace [all_inputs] $clock_index $clock_index]
set_input_delay  -max $input_max  -clock clk_ports $data_inputs
set_input_delay  -min $input_min  -clock clk_ports $data_inputs
set_output_delay -max $output_max -clock clk_ports [all_outputs]
set_output_delay -min $output_min -clock clk_ports [all_outputs]

# The reset release is synchronized inside the block, so its input is not timed
set_false_path -from [get_ports rst_ni]
