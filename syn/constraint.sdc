# Timing constraints of tg_top and its units at 384 MHz

set clk_period 2604
create_clock -name clk -period $clk_period [get_ports clk_i]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]

# Inputs max 30%: the sending unit or pad may spend up to 781 ps after its flop
set_input_delay -max [expr {0.3 * $clk_period}] -clock clk $data_inputs
# Inputs min 20 ps: the fastest sender is a flop with its clock-to-output at the fast corner
set_input_delay -min 20 -clock clk $data_inputs
# Outputs max 30%: the receiving unit or pad may spend up to 781 ps before its flop
set_output_delay -max [expr {0.3 * $clk_period}] -clock clk [all_outputs]
# Outputs min -30 ps: the receiving flop may need up to 30 ps of hold at the fast corner
set_output_delay -min -30 -clock clk [all_outputs]

# The block's rst_ni is asynchronous by specification and reaches only the
# reset synchronizer, whose flops release it in step with clk_i, so the port
# itself has no timing. A unit's rst_ni comes from that synchronizer's flop and
# is timed like any other input.
if {[llength [get_cells -quiet u_rst_sync*]] > 0} {
  set_false_path -from [get_ports rst_ni]
} else {
  set_input_delay -max [expr {0.3 * $clk_period}] -clock clk [get_ports rst_ni]
  set_input_delay -min 20 -clock clk [get_ports rst_ni]
}
