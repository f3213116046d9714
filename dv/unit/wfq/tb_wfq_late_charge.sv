// tb_wfq with only the charge port registered
module tb_wfq_late_charge;
  tb_wfq #(.LateCharge(1'b1)) bench ();
endmodule
