// Read side of a memory port. Line reads from the two slices wait in
// per-context queues, take a free AXI ID each and leave on AR; the ID table
// sends every R beat back to the slice and transaction that own the ID. A
// finished burst keeps its ID until its completion has been reported.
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

  typedef struct packed {
    logic slice;
    txn_id_t txn;
    ctx_t ctx;
    line_addr_t line;
    logic excl;
    excl_hash_t hash;
  } rd_entry_t;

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
  logic                                         id_avail;
  pool_id_t                                     id_next;
  logic                                         free_valid_q;
  pool_id_t                                     free_id_q;
  logic        [MemOutstanding-1:0]             id_busy;
  rd_entry_t                                    table_q       [MemOutstanding];
  logic        [       ExclIds-1:0]             excl_busy_q;
  pool_id_t                                     excl_pool_q   [       ExclIds];

  // AR output
  axi_ax_t                                      ar_next;
  logic                                         ar_fifo_ready;

  // R input and routing
  logic                                         r_valid_q;
  axi_r_t                                       r_q;
  pool_id_t                                     r_pool;
  // verilator lint_off UNUSEDSIGNAL
  // the R path needs only the slice and transaction of the entry
  rd_entry_t                                    r_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic        [MemOutstanding-1:0][       1:0] beat_q;
  logic        [MemOutstanding-1:0]             err_q;
  logic        [MemOutstanding-1:0]             done_q;
  logic                                         rsp_valid_q;
  logic                                         rsp_slice_q;
  mem_rd_rsp_t                                  rsp_q;

  // Completion report
  logic        [MemOutstanding-1:0]             done_grant;
  pool_id_t                                     done_id;
  logic                                         done_any;
  logic                                         done_take;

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
      assign block[slice][ctx] = head[slice][ctx].excl && excl_busy_q[{1'(slice), head[slice][ctx].hash}];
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

  assign issue_ready = id_avail && ar_fifo_ready;
  assign issue = issue_valid && issue_ready;

  tg_mem_idpool #(
      .NumId(MemOutstanding)
  ) u_ids (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .alloc_i     (issue),
      .avail_o     (id_avail),
      .id_o        (id_next),
      .free_valid_i(free_valid_q),
      .free_id_i   (free_id_q),
      .busy_o      (id_busy)
  );

  // AR burst
  always_comb begin
    ar_next = '0;
    ar_next.id = issue_desc.excl ? excl_axi_id(issue_slice, issue_desc.hash) :
        normal_axi_id(id_next);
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

  // ID table
  always_ff @(posedge clk_i) begin
    if (issue) begin
      table_q[id_next] <= '{
          slice: issue_slice,
          txn: issue_desc.txn,
          ctx: issue_ctx,
          line: issue_desc.line,
          excl: issue_desc.excl,
          hash: issue_desc.hash
      };
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue && issue_desc.excl) begin
      excl_pool_q[{issue_slice, issue_desc.hash}] <= id_next;
    end
  end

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

  assign r_pool  = r_q.id[ExclIdBit] ? excl_pool_q[r_q.id[ExclIdW-1:0]] : r_q.id[PoolIdW-1:0];
  assign r_entry = table_q[r_pool];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_slice_q <= 1'b0;
    end else begin
      rsp_valid_q <= r_valid_q;
      if (r_valid_q) begin
        rsp_slice_q <= r_entry.slice;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_q) begin
      rsp_q.txn  <= r_entry.txn;
      rsp_q.beat <= beat_q[r_pool];
      rsp_q.last <= r_q.last;
      rsp_q.data <= r_q.data;
      rsp_q.resp <= r_q.resp;
    end
  end

  for (genvar slice = 0; slice < MemSlices; slice++) begin : g_rsp
    assign rd_rsp_valid_o[slice] = rsp_valid_q && (rsp_slice_q == 1'(slice));
    assign rd_rsp_o[slice] = rsp_q;
  end

  // Beat count, error and completion per ID
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      err_q  <= '0;
      done_q <= '0;
    end else begin
      if (done_take) begin
        done_q[done_id] <= 1'b0;
        err_q[done_id]  <= 1'b0;
      end
      if (r_valid_q) begin
        beat_q[r_pool] <= r_q.last ? 2'd0 : beat_q[r_pool] + 2'd1;
        if (r_q.resp inside {AXI_SLVERR, AXI_DECERR}) begin
          err_q[r_pool] <= 1'b1;
        end
        if (r_q.last) begin
          done_q[r_pool] <= 1'b1;
        end
      end
    end
  end

  // Completion report, then the ID and its exclusive slot are freed
  always_comb begin
    done_grant = done_q & ~(done_q - 1'b1);
    done_any   = (done_q != '0);
    done_id    = '0;
    for (int index = 0; index < MemOutstanding; index++) begin
      if (done_grant[index]) begin
        done_id = pool_id_t'(index);
      end
    end
  end

  assign done_valid_o = done_any;
  assign done_o = '{ctx: table_q[done_id].ctx, line: table_q[done_id].line, err: err_q[done_id]};
  assign done_take = done_any && done_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= 1'b0;
      free_id_q    <= '0;
      excl_busy_q  <= '0;
    end else begin
      free_valid_q <= done_take;
      if (done_take) begin
        free_id_q <= done_id;
      end
      if (pick_valid && pick_desc.excl) begin
        excl_busy_q[{pick_slice, pick_desc.hash}] <= 1'b1;
      end
      if (free_valid_q && table_q[free_id_q].excl) begin
        excl_busy_q[{table_q[free_id_q].slice, table_q[free_id_q].hash}] <= 1'b0;
      end
    end
  end

  `TG_ASSERT_STABLE(ArStable, m_axi_ar_valid_o, m_axi_ar_ready_i, m_axi_ar_o)
  `TG_ASSERT(RBeatOfBusyId, r_valid_q |-> id_busy[r_pool] && !done_q[r_pool])
  `TG_ASSERT(RExclIdMapped, r_valid_q && r_q.id[ExclIdBit] |-> excl_busy_q[r_q.id[ExclIdW-1:0]])
  `TG_ASSERT(RLastOnFourthBeat,
             r_valid_q |-> r_q.last == (beat_q[r_pool] == 2'(AxiBeatsPerLine - 1)))
  `TG_ASSERT(ROnlyOutsideReset, !active_i |-> !m_axi_r_ready_o)
  `TG_ASSERT(DoneOfBusyId, done_valid_o |-> id_busy[done_id])
  `TG_ASSERT(PickExclFree, pick_valid && pick_desc.excl |-> !excl_busy_q[{
                           pick_slice, pick_desc.hash}])
  `TG_ASSERT(IssueExclHeld, issue && issue_desc.excl |-> excl_busy_q[{issue_slice, issue_desc.hash
                            }])
  `TG_ASSERT_KNOWN(ArValidKnown, m_axi_ar_valid_o)
  `TG_ASSERT_KNOWN(RspValidKnown, rd_rsp_valid_o)

endmodule
