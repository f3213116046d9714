// L2 slice atomic staging buffers and the far-atomic unit
//
// An atomic's slots are written here beat by beat as the message arrives. Once
// the pipeline has the complete line it writes the line in and the buffer
// starts tg_atom; the new line, written sectors and old values come back into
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

    // Allocation and beats from the input
    output logic                     free_o,
    output logic      [AtomIdxW-1:0] free_idx_o,
    input  logic                     beat_valid_i,
    input  logic      [AtomIdxW-1:0] beat_idx_i,
    // verilator lint_off UNUSEDSIGNAL
    // An atomic beat carries no byte mask
    input  req_flit_t                beat_i,
    // verilator lint_on UNUSEDSIGNAL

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

    // Writes merged into lines, and exclusive accesses sent to memory
    input logic       wr_snoop_valid_i,
    input line_addr_t wr_snoop_line_i,
    input logic       excl_snoop_valid_i,
    input line_addr_t excl_snoop_line_i
);
  `include "tg_assert.svh"

  typedef enum logic [2:0] {
    AQ_FREE    = 3'd0,
    AQ_FILL    = 3'd1,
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
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_valid_i     (start_valid),
      .start_ready_o     (start_ready),
      .start_i           (req_q[start_idx]),
      .line_i            (line_q[start_idx]),
      .done_valid_o      (done_valid),
      .done_ready_i      (1'b1),
      .done_o            (done),
      .wr_snoop_valid_i  (wr_snoop_valid_i),
      .wr_snoop_line_i   (wr_snoop_line_i),
      .excl_snoop_valid_i(excl_snoop_valid_i),
      .excl_snoop_line_i (excl_snoop_line_i)
  );

  assign done_valid_o = done_valid;
  assign done_txn_o   = done.txn;

  assign done_idx_o = AtomIdxW'(lowest_set_index(PickMax'(done_match)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: AQ_FREE};
    end else begin
      for (int unsigned b = 0; b < NumAtomBuf; b++) begin
        if (beat_valid_i && beat_idx_i == AtomIdxW'(b)) begin
          state_q[b] <= beat_i.hdr.last ? AQ_HELD : AQ_FILL;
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
      if (beat_valid_i && beat_idx_i == AtomIdxW'(b)) begin
        if (state_q[b] == AQ_FREE) begin
          for (int unsigned slot = 0; slot < NumLane; slot++) begin
            req_q[b].slot[slot].valid <= 1'b0;
          end
        end
        req_q[b].op <= beat_i.hdr.op;
        req_q[b].amo <= beat_i.hdr.amo;
        req_q[b].size <= beat_i.hdr.size;
        req_q[b].scope <= beat_i.hdr.scope;
        req_q[b].cu <= beat_i.hdr.src;
        req_q[b].wave <= beat_i.hdr.wave;
        req_q[b].ctx <= beat_i.hdr.ctx;
        req_q[b].line <= beat_i.hdr.line;
        last_beat_q[b] <= beat_i.hdr.beat;
        for (int unsigned k = 0; k < AmoSlotsPerReqBeat; k++) begin
          req_q[b].slot[AmoSlotsPerReqBeat*beat_i.hdr.beat+k] <= '{
              valid: beat_i.hdr.slot_valid[k],
              word: beat_i.hdr.slot_word[k],
              data: beat_i.data[2*LaneDataW*k+:LaneDataW],
              cmp: beat_i.data[2*LaneDataW*k+LaneDataW+:LaneDataW]
          };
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

  `TG_ASSERT(L2AtqBeatIntoFreeOrFill,
             beat_valid_i |-> state_q[beat_idx_i] == AQ_FREE || state_q[beat_idx_i] == AQ_FILL)
  `TG_ASSERT(L2AtqRunHeld,
             run_valid_i |-> state_q[run_idx_i] == AQ_HELD || state_q[run_idx_i] == AQ_DONE)
  `TG_ASSERT(L2AtqDoneMatches, done_valid |-> $onehot(done_match))
  `TG_ASSERT(L2AtqScSetDone,
             excl_sc_set_valid_i |-> state_q[excl_sc_set_idx_i] inside {AQ_DONE, AQ_HELD})
  `TG_ASSERT(L2AtqFreeDone,
             free_valid_i |-> state_q[free_idx_i] == AQ_DONE || state_q[free_idx_i] == AQ_HELD)

endmodule
