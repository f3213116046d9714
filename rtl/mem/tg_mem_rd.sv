// Read side of a memory port. Line reads from the two slices wait in
// per-context queues, take a free AXI ID each and leave on AR; the ID table
// (tg_mem_ids) sends every R beat back to the slice and transaction that own
// the ID. A finished burst keeps its ID until its completion has been reported.
module tg_mem_rd
  import tg_pkg::*;
  import tg_mem_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,
    input logic [NumCtx-1:0][WeightW-1:0] weight_i,

    // Slices
    input  logic        [MemSlices-1:0] rd_req_valid_i,
    input  mem_rd_req_t [MemSlices-1:0] rd_req_i,
    output logic        [MemSlices-1:0] rd_req_ready_o,
    output logic        [MemSlices-1:0] rd_rsp_valid_o,
    output mem_rd_rsp_t [MemSlices-1:0] rd_rsp_o,

    // AXI
    output logic    m_axi_ar_valid_o,
    input  logic    m_axi_ar_ready_i,
    output axi_ax_t m_axi_ar_o,
    input  logic    m_axi_r_valid_i,
    output logic    m_axi_r_ready_o,
    input  axi_r_t  m_axi_r_i,

    // Finished bursts
    output logic  done_valid_o,
    input  logic  done_ready_i,
    output done_t done_o
);
  `include "tg_assert.svh"

  // Queues and context arbitration
  logic        [     MemSlices-1:0][NumCtx-1:0] room;
  logic        [     MemSlices-1:0]             push_valid;
  ctx_t        [     MemSlices-1:0]             push_ctx;
  rd_desc_t    [     MemSlices-1:0]             push_desc;
  rd_desc_t    [     MemSlices-1:0][NumCtx-1:0] head;
  logic        [     MemSlices-1:0][NumCtx-1:0] block;
  logic                                         issue_ready;
  logic                                         issue_valid;
  logic                                         issue_slice;
  ctx_t                                         issue_ctx;
  rd_desc_t                                     issue_desc;
  logic                                         pick_valid;
  logic                                         pick_slice;
  // verilator lint_off UNUSEDSIGNAL
  // a pick claims only the exclusive ID of its line
  rd_desc_t                                     pick_desc;
  // verilator lint_on UNUSEDSIGNAL
  logic                                         issue;

  // IDs
  logic        [        AxiIdW-1:0]             issue_axi_id;
  logic        [       ExclIds-1:0]             excl_busy;

  // AR output
  axi_ax_t                                      ar_next;
  logic                                         ar_fifo_ready;

  // R input and routing
  logic                                         r_valid_q;
  axi_r_t                                       r_q;
  logic                                         r_error;
  pool_id_t                                     r_pool;
  txn_id_t                                      r_txn;
  logic        [MemOutstanding-1:0][       1:0] beat_q;
  logic        [     MemSlices-1:0]             rsp_route;
  mem_rd_rsp_t                                  rsp_q;

  for (genvar slice = 0; slice < MemSlices; slice++) begin : g_in
    assign rd_req_ready_o[slice] = active_i && room[slice][rd_req_i[slice].ctx];
    assign push_valid[slice] = rd_req_valid_i[slice] && rd_req_ready_o[slice];
    assign push_ctx[slice] = rd_req_i[slice].ctx;
    assign push_desc[slice] = '{
            line: rd_req_i[slice].line,
            txn: rd_req_i[slice].txn,
            excl: rd_req_i[slice].excl,
            hash: excl_hash(rd_req_i[slice].line)
        };

    // An exclusive waits while an earlier one holds its AXI ID
    for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_block
      assign block[slice][ctx] = head[slice][ctx].excl && excl_busy[{1'(slice), head[slice][ctx].hash}];
    end

    `TG_ASSERT_STABLE(RdReqStable, rd_req_valid_i[slice], rd_req_ready_o[slice], rd_req_i[slice])
    `TG_ASSERT(RdReqNotInReset, !active_i |-> !rd_req_ready_o[slice])
  end

  tg_mem_sched #(
      .T(rd_desc_t)
  ) u_sched (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .weight_i     (weight_i),
      .room_o       (room),
      .push_valid_i (push_valid),
      .push_ctx_i   (push_ctx),
      .push_data_i  (push_desc),
      .head_o       (head),
      .block_i      (block),
      .pick_valid_o (pick_valid),
      .pick_slice_o (pick_slice),
      .pick_data_o  (pick_desc),
      .issue_ready_i(issue_ready),
      .issue_valid_o(issue_valid),
      .issue_slice_o(issue_slice),
      .issue_ctx_o  (issue_ctx),
      .issue_data_o (issue_desc)
  );

  tg_mem_ids #(
      .OwnerT(txn_id_t)
  ) u_ids (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .issue_valid_i (issue_valid),
      .out_ready_i   (ar_fifo_ready),
      .issue_ready_o (issue_ready),
      .issue_o       (issue),
      .issue_slice_i (issue_slice),
      .issue_ctx_i   (issue_ctx),
      .issue_line_i  (issue_desc.line),
      .issue_owner_i (issue_desc.txn),
      .issue_excl_i  (issue_desc.excl),
      .issue_hash_i  (issue_desc.hash),
      .issue_axi_id_o(issue_axi_id),
      .pick_excl_i   (pick_valid && pick_desc.excl),
      .pick_slice_i  (pick_slice),
      .pick_hash_i   (pick_desc.hash),
      .excl_busy_o   (excl_busy),
      .rsp_valid_i   (r_valid_q),
      .rsp_id_i      (r_q.id),
      .rsp_last_i    (r_q.last),
      .rsp_err_i     (r_error),
      .rsp_pool_o    (r_pool),
      .rsp_owner_o   (r_txn),
      .route_valid_o (rsp_route),
      .done_valid_o  (done_valid_o),
      .done_ready_i  (done_ready_i),
      .done_o        (done_o)
  );

  // AR burst
  always_comb begin
    ar_next = '0;
    ar_next.id = issue_axi_id;
    ar_next.addr = {issue_desc.line, {LineOffW{1'b0}}};
    ar_next.len = 8'(AxiBeatsPerLine - 1);
    ar_next.size = AxiSize32B;
    ar_next.burst = AxiBurstIncr;
    ar_next.lock = issue_desc.excl;
    ar_next.cache = 4'b0011;
  end

  tg_fifo #(
      .Depth(2),
      .T    (axi_ax_t)
  ) u_ar_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (issue),
      .in_ready_o (ar_fifo_ready),
      .in_data_i  (ar_next),
      .out_valid_o(m_axi_ar_valid_o),
      .out_ready_i(m_axi_ar_ready_i),
      .out_data_o (m_axi_ar_o),
      // verilator lint_off PINCONNECTEMPTY
      // occupancy is not needed
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // R beats are registered, then routed by ID
  assign m_axi_r_ready_o = active_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= m_axi_r_valid_i && m_axi_r_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_r_valid_i && m_axi_r_ready_o) begin
      r_q <= m_axi_r_i;
    end
  end

  assign r_error = r_q.resp inside {AXI_SLVERR, AXI_DECERR};

  always_ff @(posedge clk_i) begin
    if (r_valid_q) begin
      rsp_q.txn  <= r_txn;
      rsp_q.beat <= beat_q[r_pool];
      rsp_q.last <= r_q.last;
      rsp_q.data <= r_q.data;
      rsp_q.resp <= r_q.resp;
    end
  end

  for (genvar slice = 0; slice < MemSlices; slice++) begin : g_rsp
    assign rd_rsp_valid_o[slice] = rsp_route[slice];
    assign rd_rsp_o[slice] = rsp_q;
  end

  // Beat count per ID
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else begin
      if (r_valid_q) begin
        beat_q[r_pool] <= r_q.last ? 2'd0 : beat_q[r_pool] + 2'd1;
      end
    end
  end

  `TG_ASSERT_STABLE(ArStable, m_axi_ar_valid_o, m_axi_ar_ready_i, m_axi_ar_o)
  `TG_ASSERT(RLastOnFourthBeat,
             r_valid_q |-> r_q.last == (beat_q[r_pool] == 2'(AxiBeatsPerLine - 1)))
  `TG_ASSERT(ROnlyOutsideReset, !active_i |-> !m_axi_r_ready_o)
  `TG_ASSERT_KNOWN(ArValidKnown, m_axi_ar_valid_o)
  `TG_ASSERT_KNOWN(RspValidKnown, rd_rsp_valid_o)

endmodule
