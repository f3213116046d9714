// Reads and atomics held at a slice behind earlier ones of their L1 and context

for (genvar index = 0; index < NumSlice; index++) begin : g_order_cover
  always @(posedge clk) begin
    if (rst_n && dut.g_l2[index].u_l2.u_decide.alloc_valid_o && dut.g_l2[index].u_l2.u_decide.order_wait)
      slice_order_waits++;
  end
end
