// Formal harness of tg_rr_arb: grant shape and the wait of a steady requester
module tg_rr_arb_formal #(
    parameter  int unsigned N    = 5,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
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

  logic [N-1:0] over_bound;

  tg_arb_wait_formal #(
      .N(N)
  ) u_wait (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (req_i),
      .grant_i     (grant),
      .take_i      (take_i),
      .valid_i     (valid),
      .over_bound_o(over_bound)
  );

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
