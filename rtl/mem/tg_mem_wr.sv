// Write side of a memory port. The four beats of a line are stored in the
// slice's data buffer and the line then waits in a per-context queue. An issued
// line takes a free AXI ID and leaves on AW, and its beats follow on W in AW
// order once AW has been accepted. B responses go back by ID to the slice and
// tag that own them, through the ID table (tg_mem_ids).
module tg_mem_wr
  import tg_pkg::*;
  import tg_mem_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,
    input logic [NumCtx-1:0][WeightW-1:0] weight_i,

    // Slices
    input  logic        [MemSlices-1:0] wr_req_valid_i,
    input  mem_wr_req_t [MemSlices-1:0] wr_req_i,
    output logic        [MemSlices-1:0] wr_req_ready_o,
    output logic        [MemSlices-1:0] wr_rsp_valid_o,
    output mem_wr_rsp_t [MemSlices-1:0] wr_rsp_o,

    // AXI
    output logic    m_axi_aw_valid_o,
    input  logic    m_axi_aw_ready_i,
    output axi_ax_t m_axi_aw_o,
    output logic    m_axi_w_valid_o,
    input  logic    m_axi_w_ready_i,
    output axi_w_t  m_axi_w_o,
    input  logic    m_axi_b_valid_i,
    output logic    m_axi_b_ready_o,
    input  axi_b_t  m_axi_b_i,

    // Finished bursts
    output logic  done_valid_o,
    input  logic  done_ready_i,
    output done_t done_o
);
  `include "tg_assert.svh"

  localparam int unsigned BufW = AxiDataW + AxiStrbW;
  localparam int unsigned WOutDepth = 4;
  localparam int unsigned WOutCountW = $clog2(WOutDepth + 1);
  localparam int unsigned BeatW = $clog2(AxiBeatsPerLine);

  typedef struct packed {
    axi_ax_t ax;
    logic slice;
    wr_slot_t slot;
  } aw_item_t;

  typedef struct packed {
    logic slice;
    wr_slot_t slot;
  } w_job_t;

  // Line assembly
  logic        [     MemSlices-1:0][  BeatW-1:0] in_beat_q;
  wr_slot_t    [     MemSlices-1:0]              in_slot_q;
  logic        [     MemSlices-1:0][WrSlots-1:0] slot_free_q;
  logic        [     MemSlices-1:0]              slot_avail;
  wr_slot_t    [     MemSlices-1:0]              slot_pick;
  wr_slot_t    [     MemSlices-1:0]              in_slot;
  logic        [     MemSlices-1:0]              in_accept;
  logic        [     MemSlices-1:0]              in_first;
  logic        [     MemSlices-1:0]              in_last;

  // Queues and context arbitration
  logic        [     MemSlices-1:0][ NumCtx-1:0] room;
  logic        [     MemSlices-1:0]              push_valid;
  ctx_t        [     MemSlices-1:0]              push_ctx;
  wr_desc_t    [     MemSlices-1:0]              push_desc;
  wr_desc_t    [     MemSlices-1:0][ NumCtx-1:0] head;
  logic        [     MemSlices-1:0][ NumCtx-1:0] block;
  logic                                          issue_ready;
  logic                                          issue_valid;
  logic                                          issue_slice;
  ctx_t                                          issue_ctx;
  wr_desc_t                                      issue_desc;
  logic                                          pick_valid;
  logic                                          pick_slice;
  // verilator lint_off UNUSEDSIGNAL
  // a pick claims only the exclusive ID of its line
  wr_desc_t                                      pick_desc;
  // verilator lint_on UNUSEDSIGNAL
  logic                                          issue;

  // IDs
  logic        [        AxiIdW-1:0]              issue_axi_id;
  logic        [       ExclIds-1:0]              excl_busy;

  // AW and W
  aw_item_t                                      aw_next;
  aw_item_t                                      aw_head;
  logic                                          aw_fifo_ready;
  logic                                          aw_head_valid;
  logic                                          aw_take;
  logic                                          job_ready;
  logic                                          job_valid;
  w_job_t                                        job;
  logic        [         BeatW-1:0]              w_beat_q;
  logic                                          buf_read;
  logic                                          buf_read_last;
  logic                                          read_pending_q;
  logic                                          read_last_q;
  logic                                          read_slice_q;
  logic        [    WOutCountW-1:0]              w_count;
  logic        [     MemSlices-1:0][   BufW-1:0] buf_rdata;
  axi_w_t                                        w_next;

  // B input and routing
  logic                                          b_valid_q;
  axi_b_t                                        b_q;
  mem_tag_t                                      b_tag;
  logic        [     MemSlices-1:0]              rsp_route;
  mem_wr_rsp_t                                   rsp_q;

  // Each slice sends a line as four beats in a row; the first beat claims a
  // buffer slot and checks the context queue, which only this slice can fill.
  for (genvar slice = 0; slice < MemSlices; slice++) begin : g_in
    always_comb begin
      slot_avail[slice] = 1'b0;
      slot_pick[slice]  = '0;
      for (int slot = WrSlots - 1; slot >= 0; slot--) begin
        if (slot_free_q[slice][slot]) begin
          slot_avail[slice] = 1'b1;
          slot_pick[slice]  = wr_slot_t'(slot);
        end
      end
    end

    assign in_first[slice] = (in_beat_q[slice] == '0);
    assign in_last[slice] = (in_beat_q[slice] == BeatW'(AxiBeatsPerLine - 1));
    assign in_slot[slice] = in_first[slice] ? slot_pick[slice] : in_slot_q[slice];
    assign wr_req_ready_o[slice] = active_i &&
        (!in_first[slice] || (slot_avail[slice] && room[slice][wr_req_i[slice].ctx]));
    assign in_accept[slice] = wr_req_valid_i[slice] && wr_req_ready_o[slice];

    assign push_valid[slice] = in_accept[slice] && in_last[slice];
    assign push_ctx[slice] = wr_req_i[slice].ctx;
    assign push_desc[slice] = '{
            line: wr_req_i[slice].line,
            tag: wr_req_i[slice].tag,
            excl: wr_req_i[slice].excl,
            hash: excl_hash(wr_req_i[slice].line),
            slot: in_slot[slice]
        };

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_beat_q[slice] <= '0;
        in_slot_q[slice] <= '0;
      end else if (in_accept[slice]) begin
        in_beat_q[slice] <= in_beat_q[slice] + 1'b1;
        in_slot_q[slice] <= in_slot[slice];
      end
    end

    tg_ram_1r1w #(
        .Depth(WrBufDepth),
        .Width(BufW)
    ) u_buf (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (buf_read && (job.slice == 1'(slice))),
        .raddr_i({job.slot, w_beat_q}),
        .rdata_o(buf_rdata[slice]),
        .we_i   (in_accept[slice]),
        .waddr_i({in_slot[slice], in_beat_q[slice]}),
        .wdata_i({wr_req_i[slice].strb, wr_req_i[slice].data}),
        .wmask_i('1)
    );

    for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_block
      assign block[slice][ctx] = head[slice][ctx].excl && excl_busy[{1'(slice), head[slice][ctx].hash}];
    end

    `TG_ASSERT_STABLE(WrReqStable, wr_req_valid_i[slice], wr_req_ready_o[slice], wr_req_i[slice])
    `TG_ASSERT(WrReqBeatOrder, wr_req_valid_i[slice] |-> wr_req_i[slice].beat == in_beat_q[slice])
    `TG_ASSERT(WrReqLastFlag, wr_req_valid_i[slice] |-> wr_req_i[slice].last == in_last[slice])
    `TG_ASSERT(WrReqNotInReset, !active_i |-> !wr_req_ready_o[slice])
  end

  // Buffer slots: claimed by a first beat, returned once the last beat is read for W
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_free_q <= '1;
    end else begin
      for (int slice = 0; slice < MemSlices; slice++) begin
        if (in_accept[slice] && in_first[slice]) begin
          slot_free_q[slice][slot_pick[slice]] <= 1'b0;
        end
      end
      if (buf_read && buf_read_last) begin
        slot_free_q[job.slice][job.slot] <= 1'b1;
      end
    end
  end

  tg_mem_sched #(
      .T(wr_desc_t)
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
      .OwnerT(mem_tag_t)
  ) u_ids (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .issue_valid_i (issue_valid),
      .out_ready_i   (aw_fifo_ready),
      .issue_ready_o (issue_ready),
      .issue_o       (issue),
      .issue_slice_i (issue_slice),
      .issue_ctx_i   (issue_ctx),
      .issue_line_i  (issue_desc.line),
      .issue_owner_i (issue_desc.tag),
      .issue_excl_i  (issue_desc.excl),
      .issue_hash_i  (issue_desc.hash),
      .issue_axi_id_o(issue_axi_id),
      .pick_excl_i   (pick_valid && pick_desc.excl),
      .pick_slice_i  (pick_slice),
      .pick_hash_i   (pick_desc.hash),
      .excl_busy_o   (excl_busy),
      .rsp_valid_i   (b_valid_q),
      .rsp_id_i      (b_q.id),
      .rsp_last_i    (1'b1),
      .rsp_err_i     (b_q.resp inside {AXI_SLVERR, AXI_DECERR}),
      // verilator lint_off PINCONNECTEMPTY
      // B has no beats to count
      .rsp_pool_o    (),
      // verilator lint_on PINCONNECTEMPTY
      .rsp_owner_o   (b_tag),
      .route_valid_o (rsp_route),
      .done_valid_o  (done_valid_o),
      .done_ready_i  (done_ready_i),
      .done_o        (done_o)
  );

  // AW burst
  always_comb begin
    aw_next = '0;
    aw_next.ax.id = issue_axi_id;
    aw_next.ax.addr = {issue_desc.line, {LineOffW{1'b0}}};
    aw_next.ax.len = 8'(AxiBeatsPerLine - 1);
    aw_next.ax.size = AxiSize32B;
    aw_next.ax.burst = AxiBurstIncr;
    aw_next.ax.lock = issue_desc.excl;
    aw_next.ax.cache = 4'b0011;
    aw_next.slice = issue_slice;
    aw_next.slot = issue_desc.slot;
  end

  tg_fifo #(
      .Depth(2),
      .T    (aw_item_t)
  ) u_aw_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (issue),
      .in_ready_o (aw_fifo_ready),
      .in_data_i  (aw_next),
      .out_valid_o(aw_head_valid),
      .out_ready_i(aw_take),
      .out_data_o (aw_head),
      // verilator lint_off PINCONNECTEMPTY
      // occupancy is not needed
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // AW is offered only with room for its W job, so W never runs ahead of AW
  assign m_axi_aw_valid_o = aw_head_valid && job_ready;
  assign m_axi_aw_o = aw_head.ax;
  assign aw_take = m_axi_aw_valid_o && m_axi_aw_ready_i;

  tg_fifo #(
      .Depth(4),
      .T    (w_job_t)
  ) u_job_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (aw_take),
      .in_ready_o (job_ready),
      .in_data_i  ('{slice: aw_head.slice, slot: aw_head.slot}),
      .out_valid_o(job_valid),
      .out_ready_i(buf_read && buf_read_last),
      .out_data_o (job),
      // verilator lint_off PINCONNECTEMPTY
      // occupancy is not needed
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // W beats: a buffer read is started only with room for its beat in the W queue
  assign buf_read = job_valid && ((w_count + WOutCountW'(read_pending_q)) < WOutCountW'(WOutDepth));
  assign buf_read_last = (w_beat_q == BeatW'(AxiBeatsPerLine - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q       <= '0;
      read_pending_q <= 1'b0;
      read_last_q    <= 1'b0;
      read_slice_q   <= 1'b0;
    end else begin
      read_pending_q <= buf_read;
      if (buf_read) begin
        w_beat_q     <= w_beat_q + 1'b1;
        read_last_q  <= buf_read_last;
        read_slice_q <= job.slice;
      end
    end
  end

  assign w_next = '{
          data: buf_rdata[read_slice_q][AxiDataW-1:0],
          strb: buf_rdata[read_slice_q][BufW-1:AxiDataW],
          last: read_last_q
      };

  tg_fifo #(
      .Depth(WOutDepth),
      .T    (axi_w_t)
  ) u_w_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (read_pending_q),
      // verilator lint_off PINCONNECTEMPTY
      // room is reserved before each buffer read
      .in_ready_o (),
      // verilator lint_on PINCONNECTEMPTY
      .in_data_i  (w_next),
      .out_valid_o(m_axi_w_valid_o),
      .out_ready_i(m_axi_w_ready_i),
      .out_data_o (m_axi_w_o),
      .count_o    (w_count)
  );

  // B responses are registered, then routed by ID
  assign m_axi_b_ready_o = active_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= m_axi_b_valid_i && m_axi_b_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_b_valid_i && m_axi_b_ready_o) begin
      b_q <= m_axi_b_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_valid_q) begin
      rsp_q <= '{tag: b_tag, resp: b_q.resp};
    end
  end

  for (genvar slice = 0; slice < MemSlices; slice++) begin : g_rsp
    assign wr_rsp_valid_o[slice] = rsp_route[slice];
    assign wr_rsp_o[slice] = rsp_q;
  end

  `TG_ASSERT_STABLE(AwStable, m_axi_aw_valid_o, m_axi_aw_ready_i, m_axi_aw_o)
  `TG_ASSERT_STABLE(WStable, m_axi_w_valid_o, m_axi_w_ready_i, m_axi_w_o)
  `TG_ASSERT(WQueueNeverOverflows, read_pending_q |-> w_count < WOutCountW'(WOutDepth))
  `TG_ASSERT(BOnlyOutsideReset, !active_i |-> !m_axi_b_ready_o)
  `TG_ASSERT(SlotClaimFree, in_accept[0] && in_first[0] |-> slot_free_q[0][slot_pick[0]])
  `TG_ASSERT_KNOWN(AwValidKnown, m_axi_aw_valid_o)
  `TG_ASSERT_KNOWN(WValidKnown, m_axi_w_valid_o)
  `TG_ASSERT_KNOWN(RspValidKnown, wr_rsp_valid_o)

endmodule
