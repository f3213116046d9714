// Reset of a proof harness, asserted in the first cycle only
module tg_formal_reset (
    input  logic clk_i,
    input  logic rst_ni,
    output logic started_o
);
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign started_o = started_q;

  always_comb begin
    assume (rst_ni == started_q);
  end

endmodule
