# Appleby-LLC timing constraints

# ASAP7 libraries count time in picoseconds
set clk_period 2083
set io_max_share 0.30
set io_min_share 0.05

# Clock at 480 MHz
create_clock -name clk -period $clk_period [get_ports clk]

# Time the ports against a virtual copy of clk
# The registers across each port sit behind a clock tree like this block's
# own, so port budgets count from the clock at the registers. Layout aligns
# clk_io with the tree; timed from the clk port instead, every input would
# need hold buffers as long as the tree.
create_clock -name clk_io -period $clk_period

# Setup uncertainty is 5% of the period. It covers clock jitter and the skew
# and wire that clock tree synthesis and routing add over the estimates used
# before layout.
set_clock_uncertainty -setup [expr {0.05 * $clk_period}] [all_clocks]

# Hold uncertainty covers skew between neighbouring registers
set_clock_uncertainty -hold 20 [all_clocks]

# Budget the ports
# Every port meets a register of the mesh, the memory controller or the APB
# bridge. That side takes up to 30% of the period for its clock-to-output,
# wire and buffers (maximum), and never less than 5% of it (minimum), which
# sets the hold check at the fast corner.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$io_max_share * $clk_period}] -clock clk_io $data_inputs
set_input_delay -min [expr {$io_min_share * $clk_period}] -clock clk_io $data_inputs
set_output_delay -max [expr {$io_max_share * $clk_period}] -clock clk_io [all_outputs]
set_output_delay -min [expr {$io_min_share * $clk_period}] -clock clk_io [all_outputs]

# Cut the asynchronous reset into its synchronizer
# At the top level rst_n is asserted at any time and released through
# u_rst_sync, whose first stage may go metastable by design, so its paths from
# the port are not timed. Below the top, rst_n comes from that synchronizer and
# keeps the port budget above.
set reset_sync_cells [get_cells -quiet -hierarchical *u_rst_sync*]
if {[llength $reset_sync_cells] > 0} {
  set_false_path -from [get_ports rst_n] -to $reset_sync_cells
}
