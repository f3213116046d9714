// Reset and wait counters shared by the arbiter harnesses
module tg_arb_wait_formal #(
    parameter  int unsigned N        = 4,
    // Takes others may win while a requester keeps its request up
    parameter  int unsigned WaitMax  = N - 1,
    // Hold a counter one past the bound instead of letting it wrap
    parameter  bit          Saturate = 1'b0,
    localparam int unsigned WaitW    = $clog2(WaitMax + 2)
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [N-1:0] req_i,
    input  logic [N-1:0] grant_i,
    input  logic         take_i,
    input  logic         valid_i,
    output logic [N-1:0] over_bound_o
);
  // Reset in the first cycle only
  tg_formal_reset u_reset (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .started_o()
  );

  // Takes won by others while a requester keeps its request up
  logic [N-1:0][WaitW-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned index = 0; index < N; index++) begin
        if (!req_i[index] || (take_i && grant_i[index])) begin
          wait_q[index] <= '0;
        end else if (take_i && valid_i && (!Saturate || wait_q[index] <= WaitW'(WaitMax))) begin
          wait_q[index] <= wait_q[index] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      over_bound_o[index] = wait_q[index] > WaitW'(WaitMax);
    end
  end

endmodule
