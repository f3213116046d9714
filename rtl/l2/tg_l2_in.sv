// L2 slice request input: flit queue, message assembly and replayable message queue
//
// Flits from the crossbar are assembled into whole messages: a read is one
// flit, a write's two beats fill one 128-byte entry, and an atomic's beats go
// to an atomic staging buffer while its message carries the buffer index. The
// pipeline issues messages in order from an issue pointer but frees them only
// when they commit in S2, so a message that cannot finish there is replayed by
// moving the issue pointer back.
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

    // Write data of a message, read in S2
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

  assign flit_ready = flit_valid && (in_message_q || start_ok || flit.hdr.kind == REQ_SYS_RELEASE);
  assign push = flit_ready && flit.hdr.last && flit.hdr.kind != REQ_SYS_RELEASE;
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
      end else if (msg_issue_i) begin
        issue_ptr_q <= issue_ptr_q + 1'b1;
      end
      if (msg_commit_i) begin
        commit_ptr_q <= commit_ptr_q + 1'b1;
      end
    end
  end

  // Message payload
  always_ff @(posedge clk_i) begin
    if (flit_ready && flit.hdr.kind != REQ_SYS_RELEASE) begin
      msg_q[write_slot].src <= flit.hdr.src;
      msg_q[write_slot].ctx <= flit.hdr.ctx;
      msg_q[write_slot].line <= flit.hdr.line;
      msg_q[write_slot].rel <= flit.hdr.rel;
      msg_q[write_slot].epoch <= flit.hdr.epoch;
      msg_q[write_slot].id <= flit.hdr.id;
      msg_q[write_slot].atom <= beat_atom_idx;
      unique case (flit.hdr.kind)
        REQ_WRITE:  msg_q[write_slot].kind <= OPK_WRITE;
        REQ_ATOMIC: msg_q[write_slot].kind <= OPK_ATOMIC;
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

  assign msg_valid_o = issue_ptr_q != write_ptr_q;
  assign msg_idx_o = issue_ptr_q[MsgIdxW-1:0];
  assign msg_o = msg_q[msg_idx_o];
  assign data_o = data_q[data_idx_i];
  assign mask_o = mask_q[data_idx_i];

  `TG_ASSERT(L2InFlitCount, int'(flit_count) <= FlitDepth)
  `TG_ASSERT(L2InNoSysRelease, flit_valid |-> flit.hdr.kind != REQ_SYS_RELEASE)
  `TG_ASSERT(L2InWriteTwoBeats,
             flit_ready && flit.hdr.kind == REQ_WRITE |-> flit.hdr.last == flit.hdr.beat[0])
  `TG_ASSERT(L2InWriteWholeWords, flit_ready && flit.hdr.kind == REQ_WRITE |-> whole_words(
                                  flit.mask))
  `TG_ASSERT(L2InCommitBehindIssue, msg_commit_i |-> commit_ptr_q != issue_ptr_q)
  `TG_ASSERT(L2InIssueValid, msg_issue_i |-> msg_valid_o)
  `TG_ASSERT(L2InPointerOrder, (issue_ptr_q - commit_ptr_q) <= (write_ptr_q - commit_ptr_q))

endmodule
