// Write-tracking FIFOs of the write cache, one per context, with release markers.
// Records name write-cache entries in the order they became dirty and live in
// one register file, 64 places per context. A walker reads one record per
// cycle, round robin over the contexts that release or evict, and hands live
// lines to the write-through path; records of lines already gone are dropped.
module tg_l1wr_track
  import tg_pkg::*;
#(
    parameter int unsigned GenW = 2,
    localparam int unsigned FifoCountW = $clog2(WtFifoDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Records of newly dirty lines
    input  logic                              push_valid_i,
    input  ctx_t                              push_ctx_i,
    input  logic [WcIdxW-1:0]                 push_idx_i,
    input  logic [  GenW-1:0]                 push_gen_i,
    output logic [NumCtx-1:0][FifoCountW-1:0] count_o,

    // Write-cache entry state
    input logic [WcLines-1:0]           live_i,
    input logic [WcLines-1:0]           pending_i,
    input ctx_t [WcLines-1:0]           entry_ctx_i,
    input logic [WcLines-1:0][GenW-1:0] entry_gen_i,

    // Eviction requests and lines handed to the write-through path
    input  ctx_mask_t              evict_i,
    output logic                   pend_valid_o,
    output logic      [WcIdxW-1:0] pend_idx_o,
    output logic                   pend_rel_o,

    // Release markers
    input  ctx_mask_t marker_req_i,
    output ctx_mask_t marker_placed_o,
    output ctx_mask_t lines_done_o
);
  `include "tg_assert.svh"

  localparam int unsigned SlotW = $clog2(WtFifoDepth);
  localparam int unsigned PtrW = SlotW + 1;

  // Eight records share one register-file word, written with the bit mask,
  // so the FIFOs of all contexts fit one 128 x 64 macro.
  localparam int unsigned LaneW = 3;
  localparam int unsigned Lanes = 1 << LaneW;
  localparam int unsigned RamDepth = NumCtx * WtFifoDepth / Lanes;
  localparam int unsigned RamAddrW = $clog2(RamDepth);

  typedef logic [PtrW-1:0] ptr_t;

  typedef struct packed {
    logic marker;
    logic [GenW-1:0] gen;
    logic [WcIdxW-1:0] idx;
  } record_t;

  typedef enum logic [1:0] {
    MarkerIdle,
    MarkerQueued,
    MarkerFlush
  } marker_state_e;

  ptr_t [NumCtx-1:0] head_q;
  ptr_t [NumCtx-1:0] tail_q;
  ptr_t [NumCtx-1:0] read_ptr_q;
  ctx_mask_t evict_q;
  marker_state_e [NumCtx-1:0] marker_state_q;
  logic [NumCtx-1:0][WcLines-1:0] snapshot_q;
  ctx_mask_t lines_done_q;

  logic [NumCtx-1:0] rel_walk;
  logic [NumCtx-1:0] empty;

  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      count_o[ctx] = FifoCountW'(tail_q[ctx] - head_q[ctx]);
      empty[ctx] = (tail_q[ctx] == head_q[ctx]);
      rel_walk[ctx] = (marker_state_q[ctx] == MarkerQueued);
    end
  end

  // Marker placement
  // Records of stage 1 own the write port, so a marker always lands behind
  // every store accepted up to the cycle before it.
  ctx_mask_t marker_want;
  ctx_mask_t marker_grant;
  logic [CtxW-1:0] marker_ctx;
  logic marker_any;
  logic marker_write;

  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      marker_want[ctx] = marker_req_i[ctx] && (marker_state_q[ctx] == MarkerIdle);
    end
  end

  tg_rr_arb #(
      .N(NumCtx)
  ) u_marker_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (marker_want),
      .take_i     (!push_valid_i),
      .grant_o    (marker_grant),
      .grant_idx_o(marker_ctx),
      .valid_o    (marker_any)
  );

  assign marker_write = marker_any && !push_valid_i;
  assign marker_placed_o = marker_write ? marker_grant : '0;

  // Register file
  localparam int unsigned RecordW = $bits(record_t);
  localparam int unsigned RamW = Lanes * RecordW;

  logic ram_we;
  logic [RamAddrW-1:0] ram_waddr;
  logic [RamW-1:0] ram_wdata;
  logic [RamW-1:0] ram_wmask;
  logic ram_re;
  logic [RamAddrW-1:0] ram_raddr;
  logic [RamW-1:0] ram_rword;
  record_t ram_rdata;
  record_t write_record;
  ctx_t write_ctx;
  logic [LaneW-1:0] write_lane;

  assign write_ctx = push_valid_i ? push_ctx_i : marker_ctx;
  assign ram_we = push_valid_i || marker_write;
  assign ram_waddr = {write_ctx, tail_q[write_ctx][SlotW-1:LaneW]};
  assign write_lane = tail_q[write_ctx][LaneW-1:0];
  always_comb begin
    write_record.marker = !push_valid_i;
    write_record.gen = push_valid_i ? push_gen_i : '0;
    write_record.idx = push_valid_i ? push_idx_i : '0;
  end
  assign ram_wdata = {Lanes{write_record}};
  assign ram_wmask = RamW'({RecordW{1'b1}}) << (RecordW * write_lane);

  // Walker read
  logic rd_valid_q;
  ctx_t rd_ctx_q;
  ptr_t rd_ptr_q;
  ctx_mask_t walk_want;
  // verilator lint_off UNUSEDSIGNAL
  // The index output of the arbiter is used instead.
  ctx_mask_t walk_grant;
  // verilator lint_on UNUSEDSIGNAL
  logic [CtxW-1:0] walk_ctx;
  logic walk_any;

  always_comb begin
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      walk_want[ctx] = (rel_walk[ctx] || evict_q[ctx]) && (read_ptr_q[ctx] != tail_q[ctx]);
    end
  end

  tg_rr_arb #(
      .N(NumCtx)
  ) u_walk_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (walk_want),
      .take_i     (1'b1),
      .grant_o    (walk_grant),
      .grant_idx_o(walk_ctx),
      .valid_o    (walk_any)
  );

  assign ram_re = walk_any;
  assign ram_raddr = {walk_ctx, read_ptr_q[walk_ctx][SlotW-1:LaneW]};

  tg_ram_1r1w #(
      .Depth(RamDepth),
      .Width(RamW)
  ) u_records (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rword),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .wmask_i(ram_wmask)
  );

  assign ram_rdata = ram_rword[RecordW*rd_ptr_q[LaneW-1:0]+:RecordW];

  // Walker decision
  // Reads run ahead of the head by one record. A result whose place is no
  // longer the head was read past a record we kept, so it is dropped.
  logic rd_current;
  logic rd_live;
  logic rd_walking;
  logic pop;
  logic rewind;
  logic marker_pop;

  assign rd_current = rd_valid_q && (rd_ptr_q == head_q[rd_ctx_q]);
  assign rd_live = live_i[ram_rdata.idx] && (entry_ctx_i[ram_rdata.idx] == rd_ctx_q) &&
      (entry_gen_i[ram_rdata.idx] == ram_rdata.gen);
  assign rd_walking = rel_walk[rd_ctx_q] || evict_q[rd_ctx_q];
  assign pop = rd_current && (ram_rdata.marker || !rd_live || rd_walking);
  assign rewind = rd_current && !pop;
  assign marker_pop = rd_current && ram_rdata.marker;
  assign pend_valid_o = rd_current && !ram_rdata.marker && rd_live && rd_walking;
  assign pend_idx_o = ram_rdata.idx;
  assign pend_rel_o = rel_walk[rd_ctx_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_ctx_q   <= '0;
      rd_ptr_q   <= '0;
    end else begin
      rd_valid_q <= walk_any;
      rd_ctx_q   <= walk_ctx;
      rd_ptr_q   <= read_ptr_q[walk_ctx];
    end
  end

  // Pointers and per-context state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      read_ptr_q <= '0;
      evict_q <= '0;
      marker_state_q <= {NumCtx{MarkerIdle}};
      snapshot_q <= '0;
      lines_done_q <= '0;
    end else begin
      lines_done_q <= '0;
      for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
        if (ram_we && (write_ctx == ctx_t'(ctx))) begin
          tail_q[ctx] <= tail_q[ctx] + 1'b1;
        end
        if (pop && (rd_ctx_q == ctx_t'(ctx))) begin
          head_q[ctx] <= head_q[ctx] + 1'b1;
        end
        if (rewind && (rd_ctx_q == ctx_t'(ctx))) begin
          read_ptr_q[ctx] <= head_q[ctx];
        end else if (walk_any && (walk_ctx == ctx_t'(ctx))) begin
          read_ptr_q[ctx] <= read_ptr_q[ctx] + 1'b1;
        end

        // One eviction per request, or none once the FIFO is empty
        if ((pend_valid_o && (rd_ctx_q == ctx_t'(ctx))) || empty[ctx]) begin
          evict_q[ctx] <= 1'b0;
        end else if (evict_i[ctx]) begin
          evict_q[ctx] <= 1'b1;
        end

        unique case (marker_state_q[ctx])
          MarkerIdle: begin
            if (marker_placed_o[ctx]) begin
              marker_state_q[ctx] <= MarkerQueued;
            end
          end
          MarkerQueued: begin
            if (marker_pop && (rd_ctx_q == ctx_t'(ctx))) begin
              marker_state_q[ctx] <= MarkerFlush;
              for (int unsigned entry = 0; entry < WcLines; entry++) begin
                snapshot_q[ctx][entry] <= pending_i[entry] && (entry_ctx_i[entry] == ctx_t'(ctx));
              end
            end
          end
          MarkerFlush: begin
            // Lines ahead of the marker have all been read out
            snapshot_q[ctx] <= snapshot_q[ctx] & pending_i;
            if ((snapshot_q[ctx] & pending_i) == '0) begin
              marker_state_q[ctx] <= MarkerIdle;
              lines_done_q[ctx]   <= 1'b1;
            end
          end
          default: marker_state_q[ctx] <= MarkerIdle;
        endcase
      end
    end
  end

  assign lines_done_o = lines_done_q;

  // Assertions
  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_ctx_assert
    `TG_ASSERT(TrackCountInRange, int'(count_o[ctx]) <= WtFifoDepth)
    `TG_ASSERT(TrackNoPushWhenFull,
               ram_we && (write_ctx == ctx_t'(ctx)) |-> int'(count_o[ctx]) < WtFifoDepth)
    `TG_ASSERT(TrackReadBehindTail, ptr_t'(read_ptr_q[ctx] - head_q[ctx]) <= count_o[ctx])
    `TG_ASSERT(TrackMarkerOnlyWhenIdle, marker_placed_o[ctx] |-> marker_state_q[ctx] == MarkerIdle)
  end
  `TG_ASSERT(TrackPopNotEmpty, pop |-> !empty[rd_ctx_q])
  `TG_ASSERT(TrackMarkerPopOnlyQueued, marker_pop |-> marker_state_q[rd_ctx_q] == MarkerQueued)
  `TG_ASSERT_ONEHOT0(TrackMarkerOneHot, marker_placed_o)
  `TG_ASSERT_KNOWN(TrackPendKnown, pend_valid_o)

endmodule
