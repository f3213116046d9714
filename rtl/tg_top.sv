// Tegmine-GCH top level
//
// Sixteen L1s (coalescer, read cache, miss entries, write cache and
// synchronization engine each) reach eight L2 slices through the request,
// response and probe crossbars; slices 2p and 2p+1 share AXI4 port p. The
// register file configures every unit and collects its events.
module tg_top
  import tg_pkg::*;
#(
    parameter int unsigned NumCu = 16,
    parameter int unsigned NumSlice = 8,
    localparam int unsigned NumPort = NumSlice / 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Compute-unit ports
    input  logic    [NumCu-1:0]             cu_req_valid_i,
    output logic    [NumCu-1:0][NumCtx-1:0] cu_req_ready_o,
    input  cu_req_t [NumCu-1:0]             cu_req_i,
    output logic    [NumCu-1:0]             cu_rsp_valid_o,
    input  logic    [NumCu-1:0]             cu_rsp_ready_i,
    output cu_rsp_t [NumCu-1:0]             cu_rsp_o,

    // AXI4 masters
    output logic    [NumPort-1:0] m_axi_aw_valid_o,
    input  logic    [NumPort-1:0] m_axi_aw_ready_i,
    output axi_ax_t [NumPort-1:0] m_axi_aw_o,
    output logic    [NumPort-1:0] m_axi_w_valid_o,
    input  logic    [NumPort-1:0] m_axi_w_ready_i,
    output axi_w_t  [NumPort-1:0] m_axi_w_o,
    input  logic    [NumPort-1:0] m_axi_b_valid_i,
    output logic    [NumPort-1:0] m_axi_b_ready_o,
    input  axi_b_t  [NumPort-1:0] m_axi_b_i,
    output logic    [NumPort-1:0] m_axi_ar_valid_o,
    input  logic    [NumPort-1:0] m_axi_ar_ready_i,
    output axi_ax_t [NumPort-1:0] m_axi_ar_o,
    input  logic    [NumPort-1:0] m_axi_r_valid_i,
    output logic    [NumPort-1:0] m_axi_r_ready_o,
    input  axi_r_t  [NumPort-1:0] m_axi_r_i,

    // Host invalidation
    input  logic      hinv_req_valid_i,
    output logic      hinv_req_ready_o,
    input  hinv_req_t hinv_req_i,
    output logic      hinv_ack_valid_o,
    input  logic      hinv_ack_ready_i,
    output hinv_id_t  hinv_ack_id_o,

    // APB4 configuration
    input  logic                apb_psel_i,
    input  logic                apb_penable_i,
    input  logic                apb_pwrite_i,
    input  logic [ApbAddrW-1:0] apb_paddr_i,
    input  logic [ApbDataW-1:0] apb_pwdata_i,
    input  logic [         3:0] apb_pstrb_i,
    input  logic [         2:0] apb_pprot_i,
    output logic [ApbDataW-1:0] apb_prdata_o,
    output logic                apb_pready_o,
    output logic                apb_pslverr_o,

    output logic irq_o
);
  `include "tg_assert.svh"

  localparam int unsigned SliceBits = $clog2(NumSlice);

  logic                                     rst_sync_n;
  cfg_t                                     cfg;

  // L1 to crossbar
  logic        [   NumCu-1:0]               l1_req_valid;
  req_flit_t   [   NumCu-1:0]               l1_req_flit;
  logic        [   NumCu-1:0][  NumCtx-1:0] l1_req_ctx_ready;
  logic        [   NumCu-1:0]               l1_rsp_valid;
  rsp_flit_t   [   NumCu-1:0]               l1_rsp_flit;
  logic        [   NumCu-1:0]               l1_probe_valid;
  probe_t      [   NumCu-1:0]               l1_probe;
  logic        [   NumCu-1:0][NumSlice-1:0] l1_probe_credit;

  // Crossbar to slices
  logic        [NumSlice-1:0]               sl_req_valid;
  req_flit_t   [NumSlice-1:0]               sl_req_flit;
  logic        [NumSlice-1:0]               sl_req_ready;
  logic        [NumSlice-1:0][  NumCtx-1:0] sl_ctx_stall;
  logic        [NumSlice-1:0][  NumCtx-1:0] sl_ctx_backlog;
  logic        [NumSlice-1:0]               sl_claim;
  ctx_t        [NumSlice-1:0]               sl_claim_ctx;
  logic        [NumSlice-1:0]               sl_rsp_valid;
  rsp_flit_t   [NumSlice-1:0]               sl_rsp_flit;
  logic        [NumSlice-1:0]               sl_rsp_ready;
  logic        [NumSlice-1:0]               sl_probe_valid;
  probe_req_t  [NumSlice-1:0]               sl_probe;
  logic        [NumSlice-1:0]               sl_probe_ready;
  logic        [NumSlice-1:0]               sl_probe_done;
  probe_id_t   [NumSlice-1:0]               sl_probe_done_id;

  // Slices to memory ports
  logic        [NumSlice-1:0]               mem_rd_req_valid;
  mem_rd_req_t [NumSlice-1:0]               mem_rd_req;
  logic        [NumSlice-1:0]               mem_rd_req_ready;
  logic        [NumSlice-1:0]               mem_wr_req_valid;
  mem_wr_req_t [NumSlice-1:0]               mem_wr_req;
  logic        [NumSlice-1:0]               mem_wr_req_ready;
  logic        [NumSlice-1:0]               mem_rd_rsp_valid;
  mem_rd_rsp_t [NumSlice-1:0]               mem_rd_rsp;
  logic        [NumSlice-1:0]               mem_wr_rsp_valid;
  mem_wr_rsp_t [NumSlice-1:0]               mem_wr_rsp;
  logic        [NumSlice-1:0]               reg_req_valid;
  reg_req_t    [NumSlice-1:0]               reg_req;
  logic        [NumSlice-1:0]               reg_grant;
  logic        [ NumPort-1:0][  NumCtx-1:0] reg_open;

  // Host invalidations by slice
  logic        [NumSlice-1:0]               sl_hinv_valid;
  hinv_req_t   [NumSlice-1:0]               sl_hinv;
  logic        [NumSlice-1:0]               sl_hinv_ready;
  logic        [NumSlice-1:0]               sl_hinv_ack_valid;
  hinv_id_t    [NumSlice-1:0]               sl_hinv_ack_id;
  logic        [NumSlice-1:0]               sl_hinv_ack_ready;

  // Events
  ctx_mask_t   [   NumCu-1:0]               l1_ctx_busy;
  ctx_mask_t   [   NumCu-1:0]               l1_ctx_stall;
  ctx_mask_t   [   NumCu-1:0]               l1_ctx_request;
  rel_evt_t    [   NumCu-1:0]               l1_rel_evt;
  err_evt_t    [   NumCu-1:0]               l1_err_evt;
  err_evt_t    [NumSlice-1:0]               sl_err_evt;
  range_cmd_t                               range_cmd;
  logic                                     l1_range_flush_valid;
  ctx_t                                     l1_range_flush_ctx;
  logic        [   NumCu-1:0]               l1_range_flush_done;
  range_done_t [NumSlice-1:0]               sl_range_done;
  bw_evt_t     [ NumPort-1:0]               mem_bw_evt;
  // verilator lint_off UNUSEDSIGNAL
  // A failed burst is logged by the slice that issued it, with the request's
  // context, so the port's own error event is not counted a second time.
  err_evt_t    [ NumPort-1:0]               mem_err_evt;
  // verilator lint_on UNUSEDSIGNAL

  tg_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_sync_n)
  );

  // Compute-unit L1s
  for (genvar cu = 0; cu < NumCu; cu++) begin : g_l1
    tg_l1 #(
        .NumSlice(NumSlice)
    ) u_l1 (
        .clk_i              (clk_i),
        .rst_ni             (rst_sync_n),
        .cu_id_i            (cu_id_t'(cu)),
        .cfg_i              (cfg),
        .ctx_backlog_i      (sl_ctx_backlog),
        .cu_req_valid_i     (cu_req_valid_i[cu]),
        .cu_req_ready_o     (cu_req_ready_o[cu]),
        .cu_req_i           (cu_req_i[cu]),
        .cu_rsp_valid_o     (cu_rsp_valid_o[cu]),
        .cu_rsp_ready_i     (cu_rsp_ready_i[cu]),
        .cu_rsp_o           (cu_rsp_o[cu]),
        .req_valid_o        (l1_req_valid[cu]),
        .req_flit_o         (l1_req_flit[cu]),
        .req_ctx_ready_i    (l1_req_ctx_ready[cu]),
        .rsp_valid_i        (l1_rsp_valid[cu]),
        .rsp_flit_i         (l1_rsp_flit[cu]),
        .probe_valid_i      (l1_probe_valid[cu]),
        .probe_i            (l1_probe[cu]),
        .probe_credit_o     (l1_probe_credit[cu]),
        .ctx_busy_o         (l1_ctx_busy[cu]),
        .ctx_stall_o        (l1_ctx_stall[cu]),
        .ctx_request_o      (l1_ctx_request[cu]),
        .range_flush_valid_i(l1_range_flush_valid),
        .range_flush_ctx_i  (l1_range_flush_ctx),
        .range_flush_done_o (l1_range_flush_done[cu]),
        .rel_evt_o          (l1_rel_evt[cu]),
        .err_evt_o          (l1_err_evt[cu])
    );
  end

  tg_xbar #(
      .NumCu   (NumCu),
      .NumSlice(NumSlice)
  ) u_xbar (
      .clk_i             (clk_i),
      .rst_ni            (rst_sync_n),
      .cfg_i             (cfg),
      .l1_req_valid_i    (l1_req_valid),
      .l1_req_flit_i     (l1_req_flit),
      .l1_req_ctx_ready_o(l1_req_ctx_ready),
      .l1_rsp_valid_o    (l1_rsp_valid),
      .l1_rsp_flit_o     (l1_rsp_flit),
      .l1_probe_valid_o  (l1_probe_valid),
      .l1_probe_o        (l1_probe),
      .l1_probe_credit_i (l1_probe_credit),
      .sl_req_valid_o    (sl_req_valid),
      .sl_req_flit_o     (sl_req_flit),
      .sl_req_ready_i    (sl_req_ready),
      .sl_claim_o        (sl_claim),
      .sl_claim_ctx_o    (sl_claim_ctx),
      .sl_ctx_stall_i    (sl_ctx_stall),
      .sl_rsp_valid_i    (sl_rsp_valid),
      .sl_rsp_flit_i     (sl_rsp_flit),
      .sl_rsp_ready_o    (sl_rsp_ready),
      .sl_probe_valid_i  (sl_probe_valid),
      .sl_probe_i        (sl_probe),
      .sl_probe_ready_o  (sl_probe_ready),
      .sl_probe_done_o   (sl_probe_done),
      .sl_probe_done_id_o(sl_probe_done_id)
  );

  // L2 slices
  for (genvar slice = 0; slice < NumSlice; slice++) begin : g_l2
    tg_l2 #(
        .NumSlice(NumSlice),
        .NumCu   (NumCu)
    ) u_l2 (
        .clk_i             (clk_i),
        .rst_ni            (rst_sync_n),
        .slice_id_i        (slice_id_t'(slice)),
        .cfg_i             (cfg),
        .req_valid_i       (sl_req_valid[slice]),
        .req_flit_i        (sl_req_flit[slice]),
        .req_ready_o       (sl_req_ready[slice]),
        .req_claim_i       (sl_claim[slice]),
        .req_claim_ctx_i   (sl_claim_ctx[slice]),
        .ctx_stall_o       (sl_ctx_stall[slice]),
        .ctx_backlog_o     (sl_ctx_backlog[slice]),
        .rsp_valid_o       (sl_rsp_valid[slice]),
        .rsp_flit_o        (sl_rsp_flit[slice]),
        .rsp_ready_i       (sl_rsp_ready[slice]),
        .probe_valid_o     (sl_probe_valid[slice]),
        .probe_o           (sl_probe[slice]),
        .probe_ready_i     (sl_probe_ready[slice]),
        .probe_done_i      (sl_probe_done[slice]),
        .probe_done_id_i   (sl_probe_done_id[slice]),
        .mem_rd_valid_o    (mem_rd_req_valid[slice]),
        .mem_rd_o          (mem_rd_req[slice]),
        .mem_rd_ready_i    (mem_rd_req_ready[slice]),
        .mem_wr_valid_o    (mem_wr_req_valid[slice]),
        .mem_wr_o          (mem_wr_req[slice]),
        .mem_wr_ready_i    (mem_wr_req_ready[slice]),
        .mem_rd_rsp_valid_i(mem_rd_rsp_valid[slice]),
        .mem_rd_rsp_i      (mem_rd_rsp[slice]),
        .mem_wr_rsp_valid_i(mem_wr_rsp_valid[slice]),
        .mem_wr_rsp_i      (mem_wr_rsp[slice]),
        .reg_req_valid_o   (reg_req_valid[slice]),
        .reg_req_o         (reg_req[slice]),
        .reg_grant_i       (reg_grant[slice]),
        .reg_open_i        (reg_open[slice/2]),
        .hinv_valid_i      (sl_hinv_valid[slice]),
        .hinv_i            (sl_hinv[slice]),
        .hinv_ready_o      (sl_hinv_ready[slice]),
        .hinv_ack_valid_o  (sl_hinv_ack_valid[slice]),
        .hinv_ack_id_o     (sl_hinv_ack_id[slice]),
        .hinv_ack_ready_i  (sl_hinv_ack_ready[slice]),
        .range_cmd_i       (range_cmd),
        .range_done_o      (sl_range_done[slice]),
        .err_evt_o         (sl_err_evt[slice])
    );
  end

  // Memory ports, two slices each
  for (genvar port = 0; port < NumPort; port++) begin : g_mem
    tg_mem u_mem (
        .clk_i           (clk_i),
        .rst_ni          (rst_sync_n),
        .cfg_i           (cfg),
        .rd_req_valid_i  (mem_rd_req_valid[2*port+:2]),
        .rd_req_i        (mem_rd_req[2*port+:2]),
        .rd_req_ready_o  (mem_rd_req_ready[2*port+:2]),
        .wr_req_valid_i  (mem_wr_req_valid[2*port+:2]),
        .wr_req_i        (mem_wr_req[2*port+:2]),
        .wr_req_ready_o  (mem_wr_req_ready[2*port+:2]),
        .rd_rsp_valid_o  (mem_rd_rsp_valid[2*port+:2]),
        .rd_rsp_o        (mem_rd_rsp[2*port+:2]),
        .wr_rsp_valid_o  (mem_wr_rsp_valid[2*port+:2]),
        .wr_rsp_o        (mem_wr_rsp[2*port+:2]),
        .reg_req_valid_i (reg_req_valid[2*port+:2]),
        .reg_req_i       (reg_req[2*port+:2]),
        .reg_grant_o     (reg_grant[2*port+:2]),
        .reg_open_o      (reg_open[port]),
        .m_axi_aw_valid_o(m_axi_aw_valid_o[port]),
        .m_axi_aw_ready_i(m_axi_aw_ready_i[port]),
        .m_axi_aw_o      (m_axi_aw_o[port]),
        .m_axi_w_valid_o (m_axi_w_valid_o[port]),
        .m_axi_w_ready_i (m_axi_w_ready_i[port]),
        .m_axi_w_o       (m_axi_w_o[port]),
        .m_axi_b_valid_i (m_axi_b_valid_i[port]),
        .m_axi_b_ready_o (m_axi_b_ready_o[port]),
        .m_axi_b_i       (m_axi_b_i[port]),
        .m_axi_ar_valid_o(m_axi_ar_valid_o[port]),
        .m_axi_ar_ready_i(m_axi_ar_ready_i[port]),
        .m_axi_ar_o      (m_axi_ar_o[port]),
        .m_axi_r_valid_i (m_axi_r_valid_i[port]),
        .m_axi_r_ready_o (m_axi_r_ready_o[port]),
        .m_axi_r_i       (m_axi_r_i[port]),
        .bw_evt_o        (mem_bw_evt[port]),
        .err_evt_o       (mem_err_evt[port])
    );
  end

  tg_hinv #(
      .NumSlice(NumSlice)
  ) u_hinv (
      .clk_i              (clk_i),
      .rst_ni             (rst_sync_n),
      .hinv_req_valid_i   (hinv_req_valid_i),
      .hinv_req_ready_o   (hinv_req_ready_o),
      .hinv_req_i         (hinv_req_i),
      .hinv_ack_valid_o   (hinv_ack_valid_o),
      .hinv_ack_ready_i   (hinv_ack_ready_i),
      .hinv_ack_id_o      (hinv_ack_id_o),
      .sl_hinv_valid_o    (sl_hinv_valid),
      .sl_hinv_o          (sl_hinv),
      .sl_hinv_ready_i    (sl_hinv_ready),
      .sl_hinv_ack_valid_i(sl_hinv_ack_valid),
      .sl_hinv_ack_id_i   (sl_hinv_ack_id),
      .sl_hinv_ack_ready_o(sl_hinv_ack_ready)
  );

  tg_csr #(
      .NumCu   (NumCu),
      .NumSlice(NumSlice)
  ) u_csr (
      .clk_i                 (clk_i),
      .rst_ni                (rst_sync_n),
      .apb_psel_i            (apb_psel_i),
      .apb_penable_i         (apb_penable_i),
      .apb_pwrite_i          (apb_pwrite_i),
      .apb_paddr_i           (apb_paddr_i),
      .apb_pwdata_i          (apb_pwdata_i),
      .apb_pstrb_i           (apb_pstrb_i),
      .apb_pprot_i           (apb_pprot_i),
      .apb_prdata_o          (apb_prdata_o),
      .apb_pready_o          (apb_pready_o),
      .apb_pslverr_o         (apb_pslverr_o),
      .cfg_o                 (cfg),
      .range_cmd_o           (range_cmd),
      .l1_range_flush_valid_o(l1_range_flush_valid),
      .l1_range_flush_ctx_o  (l1_range_flush_ctx),
      .l1_range_flush_done_i (l1_range_flush_done),
      .sl_range_done_i       (sl_range_done),
      .l1_ctx_busy_i         (l1_ctx_busy),
      .l1_ctx_stall_i        (l1_ctx_stall),
      .l1_ctx_request_i      (l1_ctx_request),
      .l1_rel_evt_i          (l1_rel_evt),
      .l1_err_evt_i          (l1_err_evt),
      .sl_err_evt_i          (sl_err_evt),
      .mem_bw_evt_i          (mem_bw_evt),
      .irq_o                 (irq_o)
  );

  `TG_ASSERT_INIT(TopSlicePowerOfTwo, (NumSlice >= 2) && ((1 << SliceBits) == NumSlice))
  `TG_ASSERT_INIT(TopCuRange, (NumCu >= 1) && (NumCu <= NumCuMax))
  `TG_ASSERT_INIT(TopSliceRange, NumSlice <= NumSliceMax)

endmodule
