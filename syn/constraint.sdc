# Timing constraints of tg_top and its units at 384 MHz

set clk_period 2604
create_clock -name clk -period $clk_period [get_ports clk_i]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]

# Clock margins
# Setup allows 50 ps (about 2% of the period) for the cycle-to-cycle jitter of
# the clock source, which no corner of the library contains. Hold allows 10 ps
# for variation between the launch and capture branches of the tree, because
# each corner times both branches at the same process point.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# Port reference
# A unit's ports face flops of the same clock tree in the block around it, so
# every port delay is given relative to the clock at one of the unit's own flops
# (the first by name). STA then times each corner at that flop's insertion
# delay, and the budgets below are what the block leaves between two flops.
# Before the clock tree the clock is ideal with no latency, so the reference
# edge is the source edge.
set tree_skew 100
set hold_reference [get_pins [lindex [lsort [lmap pin [all_registers -edge_triggered -clock_pins] {
  if {![string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    continue
  }
  get_full_name $pin
}]] 0]]

# Inputs max 30%: the sending unit may spend up to 781 ps after its flop
set_input_delay -max [expr {0.3 * $clk_period}] -clock clk -reference_pin $hold_reference \
  $data_inputs
# Inputs min: a sender's clock-to-output of 20 ps at the fast corner, one skew early
set_input_delay -min [expr {20 - $tree_skew}] -clock clk -reference_pin $hold_reference \
  -add_delay $data_inputs
# Outputs max 30%: the receiving unit may spend up to 781 ps before its flop
set_output_delay -max [expr {0.3 * $clk_period}] -clock clk -reference_pin $hold_reference \
  [all_outputs]
# Outputs min: a receiver's hold of 30 ps, one skew late
set_output_delay -min [expr {-30 - $tree_skew}] -clock clk -reference_pin $hold_reference \
  -add_delay [all_outputs]

# Port drive
# An input is driven by the flow's own driver and buffer cell. Outputs carry
# no load, because with any set_load (10 or 26.5 fF, or for setup only) the
# hold repair after the clock tree stalls on the paths into marker_placed_o and
# runs out of buffers.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] [get_ports clk_i]]

# Path groups for the reports of syn/sta.tcl
group_path -name inputs -from [delete_from_list [all_inputs] [get_ports clk_i]]
group_path -name outputs -to [all_outputs]

# The block's rst_ni is asynchronous by specification and reaches only the
# reset synchronizer, whose flops release it in step with clk_i, so the port
# itself has no timing. A unit's rst_ni comes from that synchronizer's flop and
# is timed like any other input.
if {[llength [get_cells -quiet u_rst_sync*]] > 0} {
  set_false_path -from [get_ports rst_ni]
} else {
  set_input_delay -max [expr {0.3 * $clk_period}] -clock clk -reference_pin $hold_reference \
    [get_ports rst_ni]
  set_input_delay -min [expr {20 - $tree_skew}] -clock clk -reference_pin $hold_reference \
    -add_delay [get_ports rst_ni]
}
