# Timing constraints of tg_top and its units at 384 MHz

set clk_period 2604
create_clock -name clk -period $clk_period [get_ports clk_i]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]

# The ports of a unit face flops of the same clock tree in the block around
# it, so its inputs and outputs are timed against a virtual clock whose edge
# comes one tree insertion delay after the source edge. That delay is a source
# latency, because the layout propagates every clock and a propagated virtual
# clock has no network. Before the clock tree is built, clk carries the same
# delay as an ideal latency, so both stay in step; afterwards the unit's own
# sinks are timed at their built latency. The estimate is the latency that
# clock tree synthesis gave the sinks of tg_mem (552 to 557 ps).
set tree_insertion 550
create_clock -name clk_io -period $clk_period
set_clock_latency $tree_insertion [get_clocks clk]
set_clock_latency -source $tree_insertion [get_clocks clk_io]

# Inputs max 30%: the sending unit or pad may spend up to 781 ps after its flop
set_input_delay -max [expr {0.3 * $clk_period}] -clock clk_io $data_inputs
# Inputs min 20 ps: the fastest sender is a flop with its clock-to-output at the fast corner
set_input_delay -min 20 -clock clk_io $data_inputs
# Outputs max 30%: the receiving unit or pad may spend up to 781 ps before its flop
set_output_delay -max [expr {0.3 * $clk_period}] -clock clk_io [all_outputs]
# Outputs min -30 ps: the receiving flop may need up to 30 ps of hold at the fast corner
set_output_delay -min -30 -clock clk_io [all_outputs]

# The block's rst_ni is asynchronous by specification and reaches only the
# reset synchronizer, whose flops release it in step with clk_i, so the port
# itself has no timing. A unit's rst_ni comes from that synchronizer's flop and
# is timed like any other input.
if {[llength [get_cells -quiet u_rst_sync*]] > 0} {
  set_false_path -from [get_ports rst_ni]
} else {
  set_input_delay -max [expr {0.3 * $clk_period}] -clock clk_io [get_ports rst_ni]
  set_input_delay -min 20 -clock clk_io [get_ports rst_ni]
}
