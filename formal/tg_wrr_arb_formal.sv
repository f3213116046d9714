// Formal harness of tg_wrr_arb: grant shape and the wait of a steady requester
module tg_wrr_arb_formal #(
    parameter  int unsigned N         = 3,
    parameter  int unsigned WeightW   = 2,
    // Takes others may win while a requester keeps its request up
    parameter  int unsigned WaitMax   = (N - 1) * ((1 << WeightW) - 1),
    parameter  bit          CheckWait = 1'b1,
    localparam int unsigned IdxW      = (N > 1) ? $clog2(N) : 1
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic [N-1:0]              req_i,
    input logic [N-1:0][WeightW-1:0] weight_i,
    input logic                      take_i
);
  logic [N-1:0] grant;
  logic [IdxW-1:0] grant_idx;
  logic valid;

  tg_wrr_arb #(
      .N      (N),
      .WeightW(WeightW)
  ) dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .weight_i   (weight_i),
      .take_i     (take_i),
      .grant_o    (grant),
      .grant_idx_o(grant_idx),
      .valid_o    (valid)
  );

  logic [N-1:0] over_bound;

  tg_arb_wait_formal #(
      .N       (N),
      .WaitMax (WaitMax),
      .Saturate(1'b1)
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
      wrr_grant_onehot : assert ((grant & (grant - 1'b1)) == '0);
      wrr_grant_requested : assert ((grant & ~req_i) == '0);
      wrr_valid_exact : assert (valid == (req_i != '0) && valid == (grant != '0));
      wrr_index_matches : assert (!valid || grant[grant_idx]);
      wrr_wait_bound : assert (!CheckWait || over_bound == '0);
    end
  end

endmodule
