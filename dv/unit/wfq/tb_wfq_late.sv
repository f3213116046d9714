// tb_wfq with both charge ports registered, as the slices use it
module tb_wfq_late;
  tb_wfq #(
      .LateAccept(1'b1),
      .LateCharge(1'b1)
  ) bench ();
endmodule
