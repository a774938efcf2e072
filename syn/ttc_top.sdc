# ============================================================================
# ttc_top.sdc
# Clock and port constraints, times in picoseconds
# ============================================================================

set clock_period   2500
set input_max      500
set input_min      50
set output_max     500
set output_min     -30

create_clock -name clk -period $clock_period [get_ports clk_i]

# The port budgets count from the clock at the registers of the neighbours,
# which share this clock tree. The virtual clock stands for that clock, and
# the layout gives it the tree's arrival as source latency.
create_clock -name clk_ports -period $clock_period

# Setup keeps 100 ps for jitter and skew. A hold check launches and captures on
# the same edge, where jitter cancels, so hold keeps only a skew margin.
set_clock_uncertainty -setup 100 [get_clocks {clk clk_ports}]
set_clock_uncertainty -hold  20  [get_clocks {clk clk_ports}]

# Port budgets. Every input assumes that its driver holds the data until
# input_min after the edge, so every output is held to that: with the hold
# uncertainty, an output minimum of -30 ps asks for 50 ps after the edge.
set clock_index [lsearch [all_inputs] [get_ports clk_i]]
set data_inputs [lreplace [all_inputs] $clock_index $clock_index]
set_input_delay  -max $input_max  -clock clk_ports $data_inputs
set_input_delay  -min $input_min  -clock clk_ports $data_inputs
set_output_delay -max $output_max -clock clk_ports [all_outputs]
set_output_delay -min $output_min -clock clk_ports [all_outputs]

# Only the reset synchronizer takes the raw reset, whose release is
# asynchronous. Everywhere else the reset input of a run is the synchronized
# reset and is timed like any other input, with recovery and removal checks.
set reset_sync_flops [get_cells -quiet -hierarchical {*u_rst_sync*sync_q* sync_q*}]
if {[llength $reset_sync_flops] > 0} {
  set_false_path -from [get_ports rst_ni] -to $reset_sync_flops
}
