// L2 slice atomic staging buffers and the far-atomic unit
//
// An atomic takes a buffer together with its transaction entry, and its slots
// are copied in from its place at the slice input in that cycle. Once the
// pipeline has the complete line it writes the line in and the buffer starts
// tg_atom; the new line, written sectors and old values come back into
// the same buffer, where the pipeline merges them and the response path reads
// the old values. A buffer is freed after its result has been sent. For a
// system-scope request the line comes from the exclusive read instead, and the
// exclusive path reads the result back through its own port.
module tg_l2_atq
  import tg_pkg::*;
  import tg_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Allocation with the transaction entry, from the message's place
    output logic                      free_o,
    output logic       [AtomIdxW-1:0] free_idx_o,
    input  logic                      alloc_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the source, context and line of the request and the header fields
    // of the place are used
    input  txn_req_t                  alloc_req_i,
    input  line_data_t                alloc_data_i,
    input  line_mask_t                alloc_info_i,
    // verilator lint_on UNUSEDSIGNAL
    output op_e                       alloc_op_o,

    // Line captured by the pipeline: run the operation
    input logic                      run_valid_i,
    input logic       [AtomIdxW-1:0] run_idx_i,
    input txn_id_t                   run_txn_i,
    input line_data_t                run_line_i,

    // Operation finished
    output logic                   done_valid_o,
    output txn_id_t                done_txn_o,
    output logic    [AtomIdxW-1:0] done_idx_o,

    // Merge read
    input  logic         [AtomIdxW-1:0] merge_idx_i,
    output line_data_t                  merge_line_o,
    output sector_mask_t                merge_written_o,

    // Result read for the response
    input  logic [AtomIdxW-1:0]                result_idx_i,
    output logic [ NumLane-1:0][LaneDataW-1:0] result_old_o,
    output logic                               result_sc_fail_o,
    output logic [         1:0]                result_last_beat_o,

    // Line and operation of each buffer
    output line_addr_t [NumAtomBuf-1:0] buf_line_o,
    output op_e        [NumAtomBuf-1:0] buf_op_o,

    // Release after the response
    input logic                free_valid_i,
    input logic [AtomIdxW-1:0] free_idx_i,

    // Exclusive path: result read and SC outcome
    input  logic         [AtomIdxW-1:0] excl_idx_i,
    output line_data_t                  excl_line_o,
    output sector_mask_t                excl_words_o,
    output logic                        excl_sc_fail_o,
    input  logic                        excl_sc_set_valid_i,
    input  logic         [AtomIdxW-1:0] excl_sc_set_idx_i,
    input  logic                        excl_sc_set_fail_i,

    // Writes merged into lines, host and range invalidations, and exclusive
    // accesses sent to memory
    input logic       wr_snoop_valid_i,
    input line_addr_t wr_snoop_line_i,
    input logic       range_clear_valid_i,
    input line_addr_t range_base_i,
    input line_addr_t range_limit_i,
    input logic       excl_snoop_valid_i,
    input line_addr_t excl_snoop_line_i
);
  `include "tg_assert.svh"

  typedef enum logic [2:0] {
    AQ_FREE    = 3'd0,
    AQ_HELD    = 3'd2,
    AQ_START   = 3'd3,
    AQ_RUNNING = 3'd4,
    AQ_DONE    = 3'd5
  } aq_state_e;

  aq_state_e [NumAtomBuf-1:0] state_q;
  atom_req_t [NumAtomBuf-1:0] req_q;
  line_data_t [NumAtomBuf-1:0] line_q;
  sector_mask_t [NumAtomBuf-1:0] written_q;
  logic [NumAtomBuf-1:0][NumLane-1:0][LaneDataW-1:0] old_q;
  logic [NumAtomBuf-1:0] sc_fail_q;
  logic [NumAtomBuf-1:0][ReqBeatW-1:0] last_beat_q;

  logic start_valid;
  logic start_ready;
  logic [AtomIdxW-1:0] start_idx;
  logic done_valid;
  atom_rsp_t done;
  logic [NumAtomBuf-1:0] done_match;
  logic [NumAtomBuf-1:0] start_req;
  logic [NumAtomBuf-1:0] start_grant;

  logic [NumAtomBuf-1:0] buf_free;

  // System-scope SC that ended without sc_fail
  logic sc_write_valid;

  assign sc_write_valid = excl_sc_set_valid_i && !excl_sc_set_fail_i
      && req_q[excl_sc_set_idx_i].op == OP_SC;

  // Header fields of the message's beats
  atom_beat_info_t [BeatsPerLine-1:0] alloc_info;
  logic alloc_two;

  for (genvar beat = 0; beat < BeatsPerLine; beat++) begin : g_info
    assign alloc_info[beat] = atom_beat_info_t'(alloc_info_i[beat*BeatBytes+:$bits(
        atom_beat_info_t
    )]);
  end
  assign alloc_two = alloc_info[1].slot_valid != '0;
  assign alloc_op_o = alloc_info[0].op;

  for (genvar b = 0; b < NumAtomBuf; b++) begin : g_match
    assign buf_free[b]   = state_q[b] == AQ_FREE;
    assign start_req[b]  = state_q[b] == AQ_START;
    assign done_match[b] = done_valid && state_q[b] == AQ_RUNNING && req_q[b].txn == done.txn;
  end

  // Lowest free buffer
  assign free_o     = |buf_free;
  assign free_idx_o = AtomIdxW'(lowest_set_index(PickMax'(buf_free)));

  tg_rr_arb #(
      .N(NumAtomBuf)
  ) u_start_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (start_req),
      .take_i     (start_ready),
      .grant_o    (start_grant),
      .grant_idx_o(start_idx),
      .valid_o    (start_valid)
  );

  tg_atom u_atom (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_valid_i      (start_valid),
      .start_ready_o      (start_ready),
      .start_i            (req_q[start_idx]),
      .line_i             (line_q[start_idx]),
      .done_valid_o       (done_valid),
      .done_ready_i       (1'b1),
      .done_o             (done),
      .wr_snoop_valid_i   (wr_snoop_valid_i),
      .wr_snoop_line_i    (wr_snoop_line_i),
      .range_clear_valid_i(range_clear_valid_i),
      .range_base_i       (range_base_i),
      .range_limit_i      (range_limit_i),
      .excl_snoop_valid_i (excl_snoop_valid_i),
      .excl_snoop_line_i  (excl_snoop_line_i),
      .sc_write_valid_i   (sc_write_valid),
      .sc_write_line_i    (req_q[excl_sc_set_idx_i].line)
  );

  assign done_valid_o = done_valid;
  assign done_txn_o   = done.txn;

  assign done_idx_o = AtomIdxW'(lowest_set_index(PickMax'(done_match)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: AQ_FREE};
    end else begin
      for (int unsigned b = 0; b < NumAtomBuf; b++) begin
        if (alloc_valid_i && free_idx_o == AtomIdxW'(b)) begin
          state_q[b] <= AQ_HELD;
        end
        if (run_valid_i && run_idx_i == AtomIdxW'(b)) begin
          state_q[b] <= AQ_START;
        end
        if (start_valid && start_ready && start_grant[b]) begin
          state_q[b] <= AQ_RUNNING;
        end
        if (done_match[b]) begin
          state_q[b] <= AQ_DONE;
        end
        if (free_valid_i && free_idx_i == AtomIdxW'(b)) begin
          state_q[b] <= AQ_FREE;
        end
      end
    end
  end

  // Payload
  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < NumAtomBuf; b++) begin
      if (alloc_valid_i && free_idx_o == AtomIdxW'(b)) begin
        req_q[b].op <= alloc_info[0].op;
        req_q[b].amo <= alloc_info[0].amo;
        req_q[b].size <= alloc_info[0].size;
        req_q[b].scope <= alloc_info[0].scope;
        req_q[b].cu <= alloc_req_i.src;
        req_q[b].wave <= alloc_info[0].wave;
        req_q[b].ctx <= alloc_req_i.ctx;
        req_q[b].line <= alloc_req_i.line;
        last_beat_q[b] <= ReqBeatW'(alloc_two);
        for (int unsigned slot = 0; slot < NumLane; slot++) begin
          req_q[b].slot[slot].valid <= 1'b0;
        end
        for (int unsigned beat = 0; beat < BeatsPerLine; beat++) begin
          for (int unsigned k = 0; k < AmoSlotsPerReqBeat; k++) begin
            req_q[b].slot[AmoSlotsPerReqBeat*beat+k] <= '{
                valid: alloc_info[beat].slot_valid[k],
                word: alloc_info[beat].slot_word[k],
                data: alloc_data_i[beat*BeatBits+2*LaneDataW*k+:LaneDataW],
                cmp: alloc_data_i[beat*BeatBits+2*LaneDataW*k+LaneDataW+:LaneDataW]
            };
          end
        end
      end
      if (run_valid_i && run_idx_i == AtomIdxW'(b)) begin
        req_q[b].txn <= run_txn_i;
        line_q[b] <= run_line_i;
      end
      if (done_match[b]) begin
        line_q[b] <= done.line_data;
        written_q[b] <= done.written;
        old_q[b] <= done.old_value;
        sc_fail_q[b] <= done.sc_fail;
      end
      if (excl_sc_set_valid_i && excl_sc_set_idx_i == AtomIdxW'(b)) begin
        sc_fail_q[b] <= excl_sc_set_fail_i;
      end
    end
  end

  for (genvar b = 0; b < NumAtomBuf; b++) begin : g_buf_out
    assign buf_line_o[b] = req_q[b].line;
    assign buf_op_o[b]   = req_q[b].op;
  end

  // Words the lanes of a buffer operate on, the strobes of its exclusive write
  always_comb begin
    excl_words_o = '0;
    for (int unsigned slot = 0; slot < NumLane; slot++) begin
      if (req_q[excl_idx_i].slot[slot].valid) begin
        excl_words_o[req_q[excl_idx_i].slot[slot].word] = 1'b1;
        if (req_q[excl_idx_i].size == SIZE_8B) begin
          excl_words_o[req_q[excl_idx_i].slot[slot].word|WordIdxW'(1)] = 1'b1;
        end
      end
    end
  end

  assign excl_line_o = line_q[excl_idx_i];
  assign excl_sc_fail_o = sc_fail_q[excl_idx_i];
  assign merge_line_o = line_q[merge_idx_i];
  assign merge_written_o = written_q[merge_idx_i];
  assign result_old_o = old_q[result_idx_i];
  assign result_sc_fail_o = sc_fail_q[result_idx_i];
  // Eight old values per response beat, two request beats' worth
  assign result_last_beat_o = last_beat_q[result_idx_i][ReqBeatW-1:1];

  `TG_ASSERT(L2AtqAllocFree, alloc_valid_i |-> free_o)
  `TG_ASSERT(L2AtqAllocKind, alloc_valid_i |-> alloc_req_i.kind == OPK_ATOMIC)
  `TG_ASSERT(L2AtqAllocSlots, alloc_valid_i |-> alloc_info[0].slot_valid != '0)
  `TG_ASSERT(L2AtqRunHeld,
             run_valid_i |-> state_q[run_idx_i] == AQ_HELD || state_q[run_idx_i] == AQ_DONE)
  `TG_ASSERT(L2AtqDoneMatches, done_valid |-> $onehot(done_match))
  `TG_ASSERT(L2AtqScSetDone,
             excl_sc_set_valid_i |-> state_q[excl_sc_set_idx_i] inside {AQ_DONE, AQ_HELD})
  `TG_ASSERT(L2AtqFreeDone,
             free_valid_i |-> state_q[free_idx_i] == AQ_DONE || state_q[free_idx_i] == AQ_HELD)

`ifndef SYNTHESIS
  // A system-scope atomic drops its line's reservations when it runs, and a
  // system-scope SC when its pair ends. We mark the buffer from its first run
  // to the end of its pair and check that no LR reserves the line meanwhile,
  // because that LR would read the line from memory ahead of the exclusive
  // write.
  logic [NumAtomBuf-1:0] sys_write_q;
  logic lr_start;
  logic [NumAtomBuf-1:0] lr_meets_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sys_write_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NumAtomBuf; b++) begin
        if (start_valid && start_ready && start_grant[b] && req_q[b].scope == SCOPE_SYSTEM
            && req_q[b].op != OP_LR) begin
          sys_write_q[b] <= 1'b1;
        end
        if ((excl_sc_set_valid_i && excl_sc_set_idx_i == AtomIdxW'(b))
            || (free_valid_i && free_idx_i == AtomIdxW'(b))) begin
          sys_write_q[b] <= 1'b0;
        end
      end
    end
  end

  assign lr_start = start_valid && start_ready && req_q[start_idx].op == OP_LR;

  for (genvar b = 0; b < NumAtomBuf; b++) begin : g_lr_meets_write
    assign lr_meets_write[b] = lr_start && sys_write_q[b] && req_q[b].line == req_q[start_idx].line;
  end

  `TG_ASSERT(L2AtqNoReservationUnderSystemWrite, lr_meets_write == '0)
`endif

endmodule
