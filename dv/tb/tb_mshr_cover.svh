// Miss-entry atomics picked in the cycle their context's open epoch closes

for (genvar index = 0; index < NumCu; index++) begin : g_mshr_cover
  always @(posedge clk) begin
    if (rst_n && dut.g_l1[index].u_l1.u_mshr.u_send.a_take && dut.g_l1[index].u_l1.u_mshr.u_send.a_atomic &&
        dut.g_l1[index].u_l1.u_write.u_sync.close[dut.g_l1[index].u_l1.u_mshr.u_send.a_ctx])
      l1_close_picks[index]++;
  end
end
