// Formal harness of tg_rr_arb: grant shape and the wait of a steady requester
module tg_rr_arb_formal #(
    parameter int unsigned N = 5,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned WaitW = $clog2(N + 1)
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] req_i,
    input logic         take_i
);
  logic [N-1:0] grant;
  logic [IdxW-1:0] grant_idx;
  logic valid;

  tg_rr_arb #(
      .N(N)
  ) dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .take_i     (take_i),
      .grant_o    (grant),
      .grant_idx_o(grant_idx),
      .valid_o    (valid)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // Takes won by others while a requester keeps its request up
  logic [N-1:0][WaitW-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned index = 0; index < N; index++) begin
        if (!req_i[index] || (take_i && grant[index])) begin
          wait_q[index] <= '0;
        end else if (take_i && valid) begin
          wait_q[index] <= wait_q[index] + 1'b1;
        end
      end
    end
  end

  logic [N-1:0] over_bound;

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      over_bound[index] = wait_q[index] > WaitW'(N - 1);
    end
  end

  // Properties
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      rr_grant_onehot : assert ((grant & (grant - 1'b1)) == '0);
      rr_grant_requested : assert ((grant & ~req_i) == '0);
      rr_valid_exact : assert (valid == (req_i != '0) && valid == (grant != '0));
      rr_index_matches : assert (!valid || grant[grant_idx]);
      rr_wait_bound : assert (over_bound == '0);
    end
  end

endmodule
