// tb_wfq with the charge port registered, as the read scheduler uses it
module tb_wfq_late_charge;
  tb_wfq #(.LateCharge(1'b1)) bench ();
endmodule
