// Weighted round-robin arbiter: a winner keeps the grant for up to its weight in takes
module tg_wrr_arb #(
    parameter int unsigned N = 16,
    parameter int unsigned WeightW = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic [N-1:0]                  req_i,
    input  logic [N-1:0][WeightW-1:0]     weight_i,
    input  logic                          take_i,
    output logic [N-1:0]                  grant_o,
    output logic [IdxW-1:0]               grant_idx_o,
    output logic                          valid_o
);
  `include "tg_assert.svh"

  logic hold_valid_q;
  logic [IdxW-1:0] hold_idx_q;
  logic [WeightW-1:0] used_q;
  logic holding;
  logic [N-1:0] rr_grant;
  logic [IdxW-1:0] rr_idx;
  logic rr_valid, rr_take;
  logic [WeightW-1:0] used_next;
  logic release_now;

  tg_rr_arb #(
      .N(N)
  ) u_rr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .take_i     (rr_take),
      .grant_o    (rr_grant),
      .grant_idx_o(rr_idx),
      .valid_o    (rr_valid)
  );

  assign holding = hold_valid_q && req_i[hold_idx_q];
  assign valid_o = rr_valid;
  assign grant_idx_o = holding ? hold_idx_q : rr_idx;
  assign grant_o = holding ? (N'(1) << hold_idx_q) : rr_grant;

  // A weight of zero is treated as one
  assign used_next = holding ? used_q + 1'b1 : WeightW'(1);
  assign release_now = (used_next >= weight_i[grant_idx_o]);

  // The round-robin pointer moves past a winner at the first take of its
  // turn. Moving it only when the turn ends would let a winner that drops its
  // request early keep the pointer, and low-index requesters that come and go
  // could then pass over a steady one without bound.
  assign rr_take = take_i && valid_o && !holding;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_idx_q <= '0;
      used_q <= '0;
    end else if (take_i && valid_o) begin
      hold_valid_q <= !release_now;
      hold_idx_q <= grant_idx_o;
      used_q <= used_next;
    end else if (hold_valid_q && !req_i[hold_idx_q]) begin
      hold_valid_q <= 1'b0;
    end
  end

  `TG_ASSERT_ONEHOT0(WrrGrantOneHot, grant_o)
  `TG_ASSERT(WrrGrantSubsetOfReq, (grant_o & ~req_i) == '0)
  `TG_ASSERT(WrrValidExact, valid_o == (req_i != '0) && valid_o == (grant_o != '0))
  `TG_ASSERT(WrrIndexMatches, valid_o |-> grant_o[grant_idx_o])

`ifndef SYNTHESIS
  // A steady requester waits for at most (N - 1) * (2^WeightW - 1) takes by others
  localparam int unsigned WaitMax = (N - 1) * ((1 << WeightW) - 1);
  localparam int unsigned WaitW = $clog2(WaitMax + 2);
  logic [N-1:0][WaitW-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned index = 0; index < N; index++) begin
        if (!req_i[index] || (take_i && grant_o[index])) begin
          wait_q[index] <= '0;
        end else if (take_i && valid_o && wait_q[index] <= WaitW'(WaitMax)) begin
          wait_q[index] <= wait_q[index] + 1'b1;
        end
      end
    end
  end

  for (genvar index = 0; index < N; index++) begin : g_wait
    `TG_ASSERT(WrrWaitBound,
               req_i[index] && take_i && !grant_o[index] |-> wait_q[index] < WaitW'(WaitMax))
  end
`endif

endmodule
