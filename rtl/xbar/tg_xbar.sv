// Crossbar between the L1s and the L2 slices
//
// Requests, responses and probes travel on three separate networks that share nothing, so
// probes never wait behind request or response traffic.
module tg_xbar
  import tg_pkg::*;
#(
    parameter int unsigned NumCu = 16,
    parameter int unsigned NumSlice = 8
) (
    input logic clk_i,
    input logic rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // Only the context weights matter to the crossbar.
    input cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    // L1 side
    input  logic      [NumCu-1:0]               l1_req_valid_i,
    input  req_flit_t [NumCu-1:0]               l1_req_flit_i,
    output logic      [NumCu-1:0][  NumCtx-1:0] l1_req_ctx_ready_o,
    output logic      [NumCu-1:0]               l1_rsp_valid_o,
    output rsp_flit_t [NumCu-1:0]               l1_rsp_flit_o,
    output logic      [NumCu-1:0]               l1_probe_valid_o,
    output probe_t    [NumCu-1:0]               l1_probe_o,
    input  logic      [NumCu-1:0][NumSlice-1:0] l1_probe_credit_i,

    // Slice side
    output logic       [NumSlice-1:0]             sl_req_valid_o,
    output req_flit_t  [NumSlice-1:0]             sl_req_flit_o,
    input  logic       [NumSlice-1:0]             sl_req_ready_i,
    output logic       [NumSlice-1:0]             sl_claim_o,
    output ctx_t       [NumSlice-1:0]             sl_claim_ctx_o,
    input  logic       [NumSlice-1:0][NumCtx-1:0] sl_ctx_stall_i,
    input  logic       [NumSlice-1:0]             sl_rsp_valid_i,
    input  rsp_flit_t  [NumSlice-1:0]             sl_rsp_flit_i,
    output logic       [NumSlice-1:0]             sl_rsp_ready_o,
    input  logic       [NumSlice-1:0]             sl_probe_valid_i,
    input  probe_req_t [NumSlice-1:0]             sl_probe_i,
    output logic       [NumSlice-1:0]             sl_probe_ready_o,
    output logic       [NumSlice-1:0]             sl_probe_done_o,
    output probe_id_t  [NumSlice-1:0]             sl_probe_done_id_o
);
  `include "tg_assert.svh"

  `TG_ASSERT_INIT(XbarCuRange, NumCu >= 1 && NumCu <= NumCuMax)
  `TG_ASSERT_INIT(XbarSliceRange, NumSlice >= 2 && NumSlice <= NumSliceMax)

  logic [NumCtx-1:0][WeightW-1:0] weights;

  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_weight
    assign weights[ctx] = cfg_i.ctx[ctx].weight;
  end

  tg_xbar_req #(
      .NumCu   (NumCu),
      .NumSlice(NumSlice)
  ) u_req (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .weight_i      (weights),
      .l1_valid_i    (l1_req_valid_i),
      .l1_flit_i     (l1_req_flit_i),
      .l1_ctx_ready_o(l1_req_ctx_ready_o),
      .sl_valid_o    (sl_req_valid_o),
      .sl_flit_o     (sl_req_flit_o),
      .sl_ready_i    (sl_req_ready_i),
      .sl_claim_o    (sl_claim_o),
      .sl_claim_ctx_o(sl_claim_ctx_o),
      .sl_ctx_stall_i(sl_ctx_stall_i)
  );

  tg_xbar_rsp #(
      .NumCu   (NumCu),
      .NumSlice(NumSlice)
  ) u_rsp (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .sl_valid_i(sl_rsp_valid_i),
      .sl_flit_i (sl_rsp_flit_i),
      .sl_ready_o(sl_rsp_ready_o),
      .l1_valid_o(l1_rsp_valid_o),
      .l1_flit_o (l1_rsp_flit_o)
  );

  tg_xbar_probe #(
      .NumCu   (NumCu),
      .NumSlice(NumSlice)
  ) u_probe (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .sl_valid_i  (sl_probe_valid_i),
      .sl_probe_i  (sl_probe_i),
      .sl_ready_o  (sl_probe_ready_o),
      .sl_done_o   (sl_probe_done_o),
      .sl_done_id_o(sl_probe_done_id_o),
      .l1_valid_o  (l1_probe_valid_o),
      .l1_probe_o  (l1_probe_o),
      .l1_credit_i (l1_probe_credit_i)
  );

endmodule
