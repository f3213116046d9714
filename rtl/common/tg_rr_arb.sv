// Round-robin arbiter; the pointer moves past the winner when take_i is high
module tg_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [N-1:0]    req_i,
    input  logic            take_i,
    output logic [N-1:0]    grant_o,
    output logic [IdxW-1:0] grant_idx_o,
    output logic            valid_o
);
  `include "tg_assert.svh"

  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant, plain_grant;

  assign masked_req = req_i & mask_q;

  // Lowest set bit, first among requests above the pointer
  assign masked_grant = masked_req & ~(masked_req - 1'b1);
  assign plain_grant = req_i & ~(req_i - 1'b1);
  assign grant_o = (masked_req != '0) ? masked_grant : plain_grant;
  assign valid_o = (req_i != '0);

  always_comb begin
    grant_idx_o = '0;
    for (int unsigned index = 0; index < N; index++) begin
      if (grant_o[index]) begin
        grant_idx_o = IdxW'(index);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (take_i && valid_o) begin
      // Requests above the winner go first next time; past the top bit the mask is empty
      mask_q <= ~((grant_o << 1) - 1'b1);
    end
  end

  `TG_ASSERT_ONEHOT0(RrGrantOneHot, grant_o)
  `TG_ASSERT(RrGrantSubsetOfReq, (grant_o & ~req_i) == '0)
  `TG_ASSERT(RrValidExact, valid_o == (req_i != '0) && valid_o == (grant_o != '0))
  `TG_ASSERT(RrIndexMatches, valid_o |-> grant_o[grant_idx_o])

`ifndef SYNTHESIS
  // A steady requester waits for at most N - 1 takes by others
  localparam int unsigned WaitW = $clog2(N + 1);
  logic [N-1:0][WaitW-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned index = 0; index < N; index++) begin
        if (!req_i[index] || (take_i && grant_o[index])) begin
          wait_q[index] <= '0;
        end else if (take_i && valid_o && wait_q[index] < WaitW'(N)) begin
          wait_q[index] <= wait_q[index] + 1'b1;
        end
      end
    end
  end

  for (genvar index = 0; index < N; index++) begin : g_wait
    `TG_ASSERT(RrWaitBound,
               req_i[index] && take_i && !grant_o[index] |-> wait_q[index] < WaitW'(N - 1))
  end
`endif

endmodule
