// One AXI4 master shared by slices 2p and 2p+1. Reads and writes each keep 64
// AXI IDs, a queue per slice and context with weighted round robin over the
// contexts, and an ID table that routes responses back in any order. A token
// bucket per context grants the slices' asks. Finished bursts are counted in
// bytes per context and AXI errors are reported.
module tg_mem
  import tg_pkg::*;
  import tg_mem_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Slices 2p and 2p+1
    input  logic        [MemSlices-1:0] rd_req_valid_i,
    input  mem_rd_req_t [MemSlices-1:0] rd_req_i,
    output logic        [MemSlices-1:0] rd_req_ready_o,
    input  logic        [MemSlices-1:0] wr_req_valid_i,
    input  mem_wr_req_t [MemSlices-1:0] wr_req_i,
    output logic        [MemSlices-1:0] wr_req_ready_o,
    output logic        [MemSlices-1:0] rd_rsp_valid_o,
    output mem_rd_rsp_t [MemSlices-1:0] rd_rsp_o,
    output logic        [MemSlices-1:0] wr_rsp_valid_o,
    output mem_wr_rsp_t [MemSlices-1:0] wr_rsp_o,
    input  logic        [MemSlices-1:0] reg_req_valid_i,
    input  reg_req_t    [MemSlices-1:0] reg_req_i,
    output logic        [MemSlices-1:0] reg_grant_o,
    output logic        [   NumCtx-1:0] reg_open_o,

    // AXI4 master
    output logic    m_axi_aw_valid_o,
    input  logic    m_axi_aw_ready_i,
    output axi_ax_t m_axi_aw_o,
    output logic    m_axi_w_valid_o,
    input  logic    m_axi_w_ready_i,
    output axi_w_t  m_axi_w_o,
    input  logic    m_axi_b_valid_i,
    output logic    m_axi_b_ready_o,
    input  axi_b_t  m_axi_b_i,
    output logic    m_axi_ar_valid_o,
    input  logic    m_axi_ar_ready_i,
    output axi_ax_t m_axi_ar_o,
    input  logic    m_axi_r_valid_i,
    output logic    m_axi_r_ready_o,
    input  axi_r_t  m_axi_r_i,

    output bw_evt_t  bw_evt_o,
    output err_evt_t err_evt_o
);
  `include "tg_assert.svh"

  logic active_q;
  logic [NumCtx-1:0][WeightW-1:0] weight;
  logic [NumCtx-1:0] reg_enable;
  logic [NumCtx-1:0][RegRateW-1:0] reg_rate;
  logic [NumCtx-1:0][RegDepthW-1:0] reg_depth;
  logic [MemSlices-1:0] wr_first;
  logic [MemSlices-1:0] grant;
  logic [NumCtx-1:0] open;
  ctx_t [MemSlices-1:0] wr_ctx;
  logic rd_done_valid, rd_done_ready;
  logic wr_done_valid, wr_done_ready;
  done_t rd_done, wr_done, pick;
  logic pick_write;
  logic write_turn_q;
  bw_evt_t bw_evt_q;
  err_evt_t err_evt_q;

  // Readies stay low through the first cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  always_comb begin
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      weight[ctx]     = cfg_i.ctx[ctx].weight;
      reg_enable[ctx] = cfg_i.ctx[ctx].reg_enable;
      reg_rate[ctx]   = cfg_i.ctx[ctx].reg_rate;
      reg_depth[ctx]  = cfg_i.ctx[ctx].reg_depth;
    end
  end

  tg_mem_rd u_rd (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .active_i        (active_q),
      .weight_i        (weight),
      .rd_req_valid_i  (rd_req_valid_i),
      .rd_req_i        (rd_req_i),
      .rd_req_ready_o  (rd_req_ready_o),
      .rd_rsp_valid_o  (rd_rsp_valid_o),
      .rd_rsp_o        (rd_rsp_o),
      .m_axi_ar_valid_o(m_axi_ar_valid_o),
      .m_axi_ar_ready_i(m_axi_ar_ready_i),
      .m_axi_ar_o      (m_axi_ar_o),
      .m_axi_r_valid_i (m_axi_r_valid_i),
      .m_axi_r_ready_o (m_axi_r_ready_o),
      .m_axi_r_i       (m_axi_r_i),
      .done_valid_o    (rd_done_valid),
      .done_ready_i    (rd_done_ready),
      .done_o          (rd_done)
  );

  tg_mem_wr u_wr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .active_i        (active_q),
      .weight_i        (weight),
      .wr_req_valid_i  (wr_req_valid_i),
      .wr_req_i        (wr_req_i),
      .wr_req_ready_o  (wr_req_ready_o),
      .wr_rsp_valid_o  (wr_rsp_valid_o),
      .wr_rsp_o        (wr_rsp_o),
      .m_axi_aw_valid_o(m_axi_aw_valid_o),
      .m_axi_aw_ready_i(m_axi_aw_ready_i),
      .m_axi_aw_o      (m_axi_aw_o),
      .m_axi_w_valid_o (m_axi_w_valid_o),
      .m_axi_w_ready_i (m_axi_w_ready_i),
      .m_axi_w_o       (m_axi_w_o),
      .m_axi_b_valid_i (m_axi_b_valid_i),
      .m_axi_b_ready_o (m_axi_b_ready_o),
      .m_axi_b_i       (m_axi_b_i),
      .done_valid_o    (wr_done_valid),
      .done_ready_i    (wr_done_ready),
      .done_o          (wr_done)
  );

  // Regulators. Victim and probe-class write-backs never ask, so the port
  // charges them at their first beat. Walk write-backs and system-scope
  // writes paid when their slice started them and come marked as charged.
  for (genvar slice = 0; slice < MemSlices; slice++) begin : g_charge
    assign wr_first[slice] = wr_req_valid_i[slice] && wr_req_ready_o[slice] &&
        (wr_req_i[slice].beat == '0) && !wr_req_i[slice].charged;
    assign wr_ctx[slice] = wr_req_i[slice].ctx;
  end

  tg_mem_reg u_reg (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (reg_enable),
      .rate_i        (reg_rate),
      .depth_i       (reg_depth),
      .ask_valid_i   (reg_req_valid_i),
      .ask_i         (reg_req_i),
      .grant_o       (grant),
      .charge_valid_i(wr_first),
      .charge_ctx_i  (wr_ctx),
      .open_o        (open)
  );

  assign reg_grant_o = active_q ? grant : '0;
  assign reg_open_o  = active_q ? open : '0;

  // One finished burst per cycle, reads and writes taking turns
  assign pick_write = wr_done_valid && (!rd_done_valid || write_turn_q);
  assign rd_done_ready = rd_done_valid && !pick_write;
  assign wr_done_ready = pick_write;
  assign pick = pick_write ? wr_done : rd_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_turn_q <= 1'b0;
      bw_evt_q     <= '0;
      err_evt_q    <= '0;
    end else begin
      if (rd_done_valid && wr_done_valid) begin
        write_turn_q <= !pick_write;
      end
      bw_evt_q.valid <= rd_done_valid || wr_done_valid;
      bw_evt_q.ctx <= pick.ctx;
      bw_evt_q.write <= pick_write;
      bw_evt_q.bytes <= 8'(BurstBytes);
      err_evt_q.valid <= (rd_done_valid || wr_done_valid) && pick.err;
      err_evt_q.kind <= pick_write ? ERR_AXI_WRITE : ERR_AXI_READ;
      err_evt_q.ctx <= pick.ctx;
      err_evt_q.addr <= {pick.line, {LineOffW{1'b0}}};
    end
  end

  assign bw_evt_o  = bw_evt_q;
  assign err_evt_o = err_evt_q;

  // Only weights and regulator settings concern the port
  // verilator lint_off UNUSEDSIGNAL
  cfg_t unused_cfg;
  assign unused_cfg = cfg_i;
  // verilator lint_on UNUSEDSIGNAL

  `TG_ASSERT(MemNoGrantInReset, !active_q |-> reg_grant_o == '0)
  for (genvar slice = 0; slice < MemSlices; slice++) begin : g_open
    `TG_ASSERT(MemGrantIsOpen, reg_grant_o[slice] |-> reg_open_o[reg_req_i[slice].ctx])
  end
  `TG_ASSERT(MemOneDoneTaken, !(rd_done_ready && wr_done_ready))
  `TG_ASSERT_KNOWN(MemBwEvtKnown, bw_evt_o.valid)
  `TG_ASSERT_KNOWN(MemErrEvtKnown, err_evt_o.valid)

endmodule
