// L2 slice request input: flit queue, message assembly and replayable message queue
//
// Flits from the crossbar are assembled into whole messages: a read is one
// flit, a write's two beats fill one 128-byte entry, and an atomic's beats go
// to an atomic staging buffer while its message carries the buffer index. The
// pipeline issues messages in order from an issue pointer but frees them only
// when they commit in S2, so a message that cannot finish there is replayed by
// moving the issue pointer back. A message whose context waits for an entry
// (parked, or with older messages already set aside) moves from the head to a
// side queue, so the contexts behind it keep flowing; side messages issue in
// order per context once their context is no longer parked. A system release
// of a context whose walk is still running waits there the same way.
module tg_l2_in
  import tg_pkg::*;
  import tg_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Crossbar request
    input  logic      req_valid_i,
    input  req_flit_t req_flit_i,
    output logic      req_ready_o,

    // Atomic staging
    input  logic                     atom_free_i,
    input  logic      [AtomIdxW-1:0] atom_free_idx_i,
    output logic                     atom_beat_valid_o,
    output logic      [AtomIdxW-1:0] atom_beat_idx_o,
    output req_flit_t                atom_beat_o,

    // Issue side
    output logic                   msg_valid_o,
    output txn_req_t               msg_o,
    output logic     [MsgIdxW-1:0] msg_idx_o,
    input  logic                   msg_issue_i,
    input  logic                   msg_rewind_i,
    input  logic                   msg_commit_i,

    // Side queue
    input  logic     [  NumCtx-1:0] park_busy_i,
    input  logic     [  NumCtx-1:0] walk_busy_i,
    output logic                    side_valid_o,
    output txn_req_t                side_msg_o,
    output logic     [SideIdxW-1:0] side_idx_o,
    input  logic                    side_issue_i,
    input  logic                    side_done_i,
    input  logic                    side_commit_i,
    input  logic     [SideIdxW-1:0] side_done_idx_i,
    output logic     [  NumCtx-1:0] side_ctx_o,
    output logic                    side_low_o,
    output logic                    side_reg_full_o,
    input  logic     [  NumCtx-1:0] side_exempt_i,

    // Side data is read in S1 for the message in S2
    input logic                side_read_i,
    input logic [SideIdxW-1:0] side_read_idx_i,

    // Write data of a message, read in S2
    input  logic                     data_side_i,
    input  logic       [MsgIdxW-1:0] data_idx_i,
    output line_data_t               data_o,
    output line_mask_t               mask_o
);
  `include "tg_assert.svh"

  localparam int unsigned FlitDepth = 4;
  localparam int unsigned PtrW = MsgIdxW + 1;

  logic flit_valid;
  logic flit_ready;
  req_flit_t flit;
  logic [$clog2(FlitDepth+1)-1:0] flit_count;

  txn_req_t [MsgDepth-1:0] msg_q;
  line_data_t [MsgDepth-1:0] data_q;
  line_mask_t [MsgDepth-1:0] mask_q;
  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] issue_ptr_q;
  logic [PtrW-1:0] commit_ptr_q;
  logic [MsgIdxW-1:0] write_slot;
  logic msg_full;
  logic push;

  logic in_message_q;
  logic divert;
  logic [AtomIdxW-1:0] atom_idx_q;
  logic start_ok;
  logic [AtomIdxW-1:0] beat_atom_idx;

  // No flit is taken before the first cycle out of reset
  logic active_q;
  logic fifo_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign req_ready_o = active_q && fifo_ready;

  tg_fifo #(
      .Depth(FlitDepth),
      .T    (req_flit_t)
  ) u_flit_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (req_valid_i && active_q),
      .in_ready_o (fifo_ready),
      .in_data_i  (req_flit_i),
      .out_valid_o(flit_valid),
      .out_ready_i(flit_ready),
      .out_data_o (flit),
      .count_o    (flit_count)
  );

  function automatic logic whole_words(beat_mask_t mask);
    logic result;
    result = 1'b1;
    for (int unsigned word = 0; word < BeatBytes / WordBytes; word++) begin
      if (mask[word*WordBytes+:WordBytes] != '0 && mask[word*WordBytes+:WordBytes] != '1) begin
        result = 1'b0;
      end
    end
    return result;
  endfunction

  assign write_slot = write_ptr_q[MsgIdxW-1:0];
  assign msg_full   = (write_ptr_q - commit_ptr_q) == PtrW'(MsgDepth);

  // A message starts only with room in the queue (and a staging buffer for an atomic)
  always_comb begin
    start_ok = !msg_full;
    if (flit.hdr.kind == REQ_ATOMIC) begin
      start_ok = !msg_full && atom_free_i;
    end
  end

  assign flit_ready = flit_valid && (in_message_q || start_ok);
  assign push = flit_ready && flit.hdr.last;
  assign beat_atom_idx = in_message_q ? atom_idx_q : atom_free_idx_i;

  assign atom_beat_valid_o = flit_ready && flit.hdr.kind == REQ_ATOMIC;
  assign atom_beat_idx_o = beat_atom_idx;
  assign atom_beat_o = flit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q  <= '0;
      issue_ptr_q  <= '0;
      commit_ptr_q <= '0;
      in_message_q <= 1'b0;
      atom_idx_q   <= '0;
    end else begin
      if (flit_ready) begin
        in_message_q <= !flit.hdr.last;
        if (!in_message_q) begin
          atom_idx_q <= atom_free_idx_i;
        end
      end
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (msg_rewind_i) begin
        // The replayed message is the oldest one not yet committed
        issue_ptr_q <= commit_ptr_q + PtrW'(msg_commit_i);
      end else if (msg_issue_i || divert) begin
        issue_ptr_q <= issue_ptr_q + 1'b1;
      end
      if (msg_commit_i || divert) begin
        commit_ptr_q <= commit_ptr_q + 1'b1;
      end
    end
  end

  // Message payload
  always_ff @(posedge clk_i) begin
    if (flit_ready) begin
      msg_q[write_slot].src <= flit.hdr.src;
      msg_q[write_slot].ctx <= flit.hdr.ctx;
      msg_q[write_slot].line <= flit.hdr.line;
      msg_q[write_slot].rel <= flit.hdr.rel;
      msg_q[write_slot].sys <= (flit.hdr.kind == REQ_WRITE || flit.hdr.kind == REQ_ATOMIC)
          && flit.hdr.scope == SCOPE_SYSTEM;
      msg_q[write_slot].epoch <= flit.hdr.epoch;
      msg_q[write_slot].id <= flit.hdr.id;
      msg_q[write_slot].atom <= beat_atom_idx;
      unique case (flit.hdr.kind)
        REQ_WRITE:  msg_q[write_slot].kind <= OPK_WRITE;
        REQ_ATOMIC: msg_q[write_slot].kind <= OPK_ATOMIC;
        REQ_SYS_RELEASE: msg_q[write_slot].kind <= OPK_SYSREL;
        default:    msg_q[write_slot].kind <= OPK_READ;
      endcase
      if (flit.hdr.kind == REQ_WRITE) begin
        if (flit.hdr.beat[0]) begin
          data_q[write_slot][BeatBits+:BeatBits]   <= flit.data;
          mask_q[write_slot][BeatBytes+:BeatBytes] <= flit.mask;
        end else begin
          data_q[write_slot][0+:BeatBits]  <= flit.data;
          mask_q[write_slot][0+:BeatBytes] <= flit.mask;
        end
      end
    end
  end

  assign msg_valid_o = issue_ptr_q != write_ptr_q && !divert;
  assign msg_idx_o = issue_ptr_q[MsgIdxW-1:0];
  assign msg_o = msg_q[msg_idx_o];

  // ---------------------------------------------------------------------------
  // Side queue

  logic [SideDepth-1:0] side_used_q;
  logic [SideDepth-1:0] side_busy_q;
  txn_req_t [SideDepth-1:0] side_req_q;
  // older_q[i][j]: place i was filled before place j
  logic [SideDepth-1:0][SideDepth-1:0] older_q;
  logic [SideDepth-1:0] side_eligible;
  logic [SideIdxW-1:0] side_free_idx;
  logic side_free_any;
  logic [$clog2(SideDepth+1)-1:0] side_count;
  logic [$clog2(SideDepth+1)-1:0] side_reg_count;
  logic side_in_flight_q;
  logic [MsgIdxW-1:0] head_slot;
  line_data_t side_rdata;
  line_mask_t side_rmask;

  assign head_slot = commit_ptr_q[MsgIdxW-1:0];

  // Only the oldest uncommitted message moves, and only while none is in the pipeline
  assign divert = issue_ptr_q == commit_ptr_q && issue_ptr_q != write_ptr_q && side_free_any
      && (park_busy_i[msg_q[head_slot].ctx] || side_ctx_o[msg_q[head_slot].ctx]
          || (msg_q[head_slot].kind == OPK_SYSREL && walk_busy_i[msg_q[head_slot].ctx]));

  always_comb begin
    side_free_any = 1'b0;
    side_free_idx = '0;
    for (int i = SideDepth - 1; i >= 0; i--) begin
      if (!side_used_q[i]) begin
        side_free_any = 1'b1;
        side_free_idx = SideIdxW'(i);
      end
    end
  end

  always_comb begin
    side_ctx_o = '0;
    side_count = '0;
    side_reg_count = '0;
    for (int unsigned i = 0; i < SideDepth; i++) begin
      if (side_used_q[i]) begin
        side_ctx_o[side_req_q[i].ctx] = 1'b1;
      end
      side_count = side_count
          + $bits(side_count)'(side_used_q[i] && !side_exempt_i[side_req_q[i].ctx]);
      side_reg_count = side_reg_count
          + $bits(side_reg_count)'(side_used_q[i] && side_exempt_i[side_req_q[i].ctx]);
    end
  end

  // Places of exempt contexts do not count towards the low mark. Such a
  // context is stalled while it has places here, so it can only add what the
  // crossbar had already sent.
  assign side_low_o = side_count > $bits(side_count)'(SideDepth - SideMargin);

  // Regulated contexts together stop at the mark, so at least one place
  // always belongs to a context that gets its entry without tokens
  assign side_reg_full_o = side_reg_count >= $bits(side_reg_count)'(SideRegMark);

  // A place issues when it is the oldest of its context and the context is not parked
  always_comb begin
    for (int unsigned i = 0; i < SideDepth; i++) begin
      side_eligible[i] = side_used_q[i] && !side_busy_q[i] && !park_busy_i[side_req_q[i].ctx]
          && !(side_req_q[i].kind == OPK_SYSREL && walk_busy_i[side_req_q[i].ctx]);
      for (int unsigned j = 0; j < SideDepth; j++) begin
        if (side_used_q[j] && older_q[j][i] && side_req_q[j].ctx == side_req_q[i].ctx) begin
          side_eligible[i] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    side_valid_o = 1'b0;
    side_idx_o   = '0;
    for (int i = SideDepth - 1; i >= 0; i--) begin
      if (side_eligible[i]) begin
        side_valid_o = 1'b1;
        side_idx_o   = SideIdxW'(i);
      end
    end
    if (side_in_flight_q) begin
      side_valid_o = 1'b0;
    end
  end

  assign side_msg_o = side_req_q[side_idx_o];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_used_q <= '0;
      side_busy_q <= '0;
      side_in_flight_q <= 1'b0;
      older_q <= '0;
    end else begin
      if (side_issue_i) begin
        side_busy_q[side_idx_o] <= 1'b1;
        side_in_flight_q <= 1'b1;
      end
      if (side_done_i) begin
        side_busy_q[side_done_idx_i] <= 1'b0;
        side_in_flight_q <= 1'b0;
        if (side_commit_i) begin
          side_used_q[side_done_idx_i] <= 1'b0;
        end
      end
      if (divert) begin
        side_used_q[side_free_idx] <= 1'b1;
        for (int unsigned j = 0; j < SideDepth; j++) begin
          older_q[j][side_free_idx] <= side_used_q[j];
          older_q[side_free_idx][j] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (divert) begin
      side_req_q[side_free_idx] <= msg_q[head_slot];
    end
  end

  tg_ram_1r1w #(
      .Depth(SideDepth),
      .Width(LineBits + LineBytes)
  ) u_side_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (side_read_i),
      .raddr_i(side_read_idx_i),
      .rdata_o({side_rmask, side_rdata}),
      .we_i   (divert),
      .waddr_i(side_free_idx),
      .wdata_i({mask_q[head_slot], data_q[head_slot]}),
      .wmask_i('1)
  );

  assign data_o = data_side_i ? side_rdata : data_q[data_idx_i];
  assign mask_o = data_side_i ? side_rmask : mask_q[data_idx_i];

  `TG_ASSERT(L2InFlitCount, int'(flit_count) <= FlitDepth)
  `TG_ASSERT(L2InWriteTwoBeats,
             flit_ready && flit.hdr.kind == REQ_WRITE |-> flit.hdr.last == flit.hdr.beat[0])
  `TG_ASSERT(L2InWriteWholeWords, flit_ready && flit.hdr.kind == REQ_WRITE |-> whole_words(
                                  flit.mask))
  `TG_ASSERT(L2InCommitBehindIssue, msg_commit_i |-> commit_ptr_q != issue_ptr_q)
  `TG_ASSERT(L2InIssueValid, msg_issue_i |-> msg_valid_o)
  `TG_ASSERT(L2InDivertAlone, divert |-> !msg_issue_i && !msg_commit_i && !msg_rewind_i)
  `TG_ASSERT(L2InSideIssueValid, side_issue_i |-> side_valid_o)
  `TG_ASSERT(L2InSideDoneBusy, side_done_i |-> side_busy_q[side_done_idx_i] && side_in_flight_q)
  `TG_ASSERT(L2InSideReadUsed, side_read_i |-> side_used_q[side_read_idx_i])
  `TG_ASSERT(L2InRegPlacesBelowDepth, int'(side_reg_count) < SideDepth)
  `TG_ASSERT(L2InPointerOrder, (issue_ptr_q - commit_ptr_q) <= (write_ptr_q - commit_ptr_q))

endmodule
