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

# Port hold follows the unit's own tree. A sender or receiver in the block
# sits on the same tree as the unit's sinks, so we give the minimum delays
# relative to the clock at one of the unit's flops, which every corner times at
# its own insertion delay. A fixed latency on clk_io cannot do this, because the
# fast corner's tree is faster than the slow corner's 550 ps, and tg_mem's
# outputs failed hold by 103 ps against it. Each bound allows one tree skew
# between that flop and the far end, taken as the 100 ps of hold skew that clock
# tree synthesis gave tg_mem (tg_l1wr_track's tree has 33 ps). The maximum
# delays stay on clk_io, so setup is timed as before.
#
# Before the clock tree OpenSTA leaves the ideal latency out of an input's
# reference, so input hold reads about 550 ps short until the clock is
# propagated. The flow repairs hold only after that.
set tree_skew 100
set hold_reference [get_pins [lindex [lsort [lmap pin [all_registers -edge_triggered -clock_pins] {
  if {![string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    continue
  }
  get_full_name $pin
}]] 0]]

# Inputs max 30%: the sending unit or pad may spend up to 781 ps after its flop
set_input_delay -max [expr {0.3 * $clk_period}] -clock clk_io $data_inputs
# Inputs min: a sender's clock-to-output of 20 ps at the fast corner, one skew early
set_input_delay -min [expr {20 - $tree_skew}] -clock clk -reference_pin $hold_reference \
  -add_delay $data_inputs
# Outputs max 30%: the receiving unit or pad may spend up to 781 ps before its flop
set_output_delay -max [expr {0.3 * $clk_period}] -clock clk_io [all_outputs]
# Outputs min: a receiver's hold of 30 ps, one skew late
set_output_delay -min [expr {-30 - $tree_skew}] -clock clk -reference_pin $hold_reference \
  -add_delay [all_outputs]

# The block's rst_ni is asynchronous by specification and reaches only the
# reset synchronizer, whose flops release it in step with clk_i, so the port
# itself has no timing. A unit's rst_ni comes from that synchronizer's flop and
# is timed like any other input.
if {[llength [get_cells -quiet u_rst_sync*]] > 0} {
  set_false_path -from [get_ports rst_ni]
} else {
  set_input_delay -max [expr {0.3 * $clk_period}] -clock clk_io [get_ports rst_ni]
  set_input_delay -min [expr {20 - $tree_skew}] -clock clk -reference_pin $hold_reference \
    -add_delay [get_ports rst_ni]
}
