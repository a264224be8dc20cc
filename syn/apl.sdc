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

# Load and drive the ports
# Each group names the cell that drives its inputs on the far side and the
# wire and pin that its outputs drive. Wire counts 0.173 fF/um, the platform's
# estimate for signal routes. A route longer than 150 um is taken to have a
# repeater there, so no port drives more than one such segment.
set wire_cap 0.173
set port_groups {}

# Register block, top-level reset and APB bridge
# Their routes run from the middle of the chip to the slice in repeated
# segments, so a BUFx2 drives in and the first repeater (BUFx2, 0.6 fF) is
# 150 um away.
lappend port_groups {{cfg_* flush_* err_* cnt_evt_o inj_* fence_* poison_* rst_n rst_async_n rst_meta_n s_apb_* irq_o} BUFx2_ASAP7_75t_R 150 0.6}

# Mesh channels
# The mesh stop abuts the slice, and its flops (D, 0.5 fF) are about 100 um
# from the pins. Flits launch from them through a BUFx4.
lappend port_groups {{req_* rspi_* dati_* snp_* rspo_* dato_* link_up_o} BUFx4_ASAP7_75t_R 100 0.5}

# Memory port
# The memory controller is farther away, so its AXI routes are repeated
# with BUFx4 (1.0 fF), the first one 150 um from the slice.
lappend port_groups {{m_axi_*} BUFx4_ASAP7_75t_R 150 1.0}

foreach group $port_groups {
  lassign $group patterns driver wire_length far_pin
  set group_inputs [get_ports -quiet -filter "direction == input" $patterns]
  set group_outputs [get_ports -quiet -filter "direction == output" $patterns]
  if {[llength $group_inputs] > 0} {
    set_driving_cell -lib_cell $driver -pin Y $group_inputs
  }
  if {[llength $group_outputs] > 0} {
    set_load [expr {$wire_length * $wire_cap + $far_pin}] $group_outputs
  }
}

# Leave the raw reset untimed
# rst_n is asserted at any time and reaches only the asynchronous pins of the
# reset stages. Each second stage takes its D from the first stage, which
# rises at least one edge after rst_n, so a second stage that rst_n releases
# stays at 0 until a timed edge. The first stage alone may go metastable.
# A slice and the register block see the raw reset as rst_async_n, and the
# top as rst_n.
set raw_reset [get_ports -quiet rst_async_n]
if {[llength $raw_reset] == 0 && [llength [get_cells -quiet -hierarchical *u_rst_meta*]] > 0} {
  set raw_reset [get_ports rst_n]
}
if {[llength $raw_reset] > 0} {
  set_false_path -from $raw_reset
}
