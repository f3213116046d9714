// Next grant proposal of one request-crossbar output
//
// We pick the context by weighted round-robin and, in parallel, the next input of every
// context by one shared round-robin pointer, then select the input of the winning context.
// The result is registered by the caller and offered to the inputs in the following cycle,
// so this choice and the inputs' choice among outputs sit in separate cycles.
module tg_xbar_req_pick
  import tg_pkg::*;
#(
    parameter int unsigned NumCu = 16,
    localparam int unsigned CuW = (NumCu > 1) ? $clog2(NumCu) : 1
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic [ NumCtx-1:0][   NumCu-1:0]   candidate_i,
    input  logic [ NumCtx-1:0][ WeightW-1:0]   weight_i,
    input  logic                               take_i,
    output logic                               valid_o,
    output logic [   CtxW-1:0]                 ctx_o,
    output logic [    CuW-1:0]                 cu_o
);
  `include "tg_assert.svh"

  logic [NumCtx-1:0] ctx_req;
  logic [NumCu-1:0] cu_mask_q;
  logic [NumCtx-1:0][NumCu-1:0] cu_grant;
  logic [NumCtx-1:0][CuW-1:0] cu_idx;

  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_ctx_req
    assign ctx_req[ctx] = |candidate_i[ctx];
  end

  // Context by weight
  tg_wrr_arb #(
      .N      (NumCtx),
      .WeightW(WeightW)
  ) u_ctx_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (ctx_req),
      .weight_i   (weight_i),
      .take_i     (take_i),
      // verilator lint_off PINCONNECTEMPTY
      .grant_o    (),
      // verilator lint_on PINCONNECTEMPTY
      .grant_idx_o(ctx_o),
      .valid_o    (valid_o)
  );

  // Input of every context, first at or above the pointer
  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_cu_pick
    logic [NumCu-1:0] masked;
    logic [NumCu-1:0] masked_grant;
    logic [NumCu-1:0] plain_grant;

    assign masked = candidate_i[ctx] & cu_mask_q;
    assign masked_grant = masked & ~(masked - 1'b1);
    assign plain_grant = candidate_i[ctx] & ~(candidate_i[ctx] - 1'b1);
    assign cu_grant[ctx] = (masked != '0) ? masked_grant : plain_grant;

    always_comb begin
      cu_idx[ctx] = '0;
      for (int unsigned index = 0; index < NumCu; index++) begin
        if (cu_grant[ctx][index]) begin
          cu_idx[ctx] = CuW'(index);
        end
      end
    end
  end

  assign cu_o = cu_idx[ctx_o];

  // Inputs above the taken one go first next time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cu_mask_q <= '1;
    end else if (take_i && valid_o) begin
      for (int unsigned index = 0; index < NumCu; index++) begin
        cu_mask_q[index] <= (index > int'(cu_o));
      end
    end
  end

  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_check
    `TG_ASSERT_ONEHOT0(PickInputOneHot, cu_grant[ctx])
  end
  `TG_ASSERT(PickInputIsCandidate, valid_o |-> candidate_i[ctx_o][cu_o])

endmodule
