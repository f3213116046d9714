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

endmodule
