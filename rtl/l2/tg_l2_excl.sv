// Exclusive pairs of system-scope atomics, LR and SC
//
// Each atomic staging buffer has a small sequencer here. Once the slice has
// written the line back and removed it, the sequencer sends the exclusive
// read, has the buffer apply the lanes to the returned line, and sends the
// exclusive write, going back to the read after an OKAY write while retries
// are left. Pairs whose lines share an exclusive AXI ID run one after the
// other. The sequencers share the slice's memory port with the transaction
// table, and each burst keeps the port until its last beat.
module tg_l2_excl
  import tg_pkg::*;
  import tg_l2_pkg::*;
  import tg_mem_pkg::excl_hash;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic [RetryW-1:0] retry_limit_i,

    // A system-scope request took its entry for the write-back
    input logic                      arm_valid_i,
    input logic       [AtomIdxW-1:0] arm_idx_i,
    input txn_id_t                   arm_txn_i,
    input line_addr_t                arm_line_i,
    input ctx_t                      arm_ctx_i,
    input op_e                       arm_op_i,

    // Entries past their write-back and probes, and failed write-backs
    input logic [TxnGeneral-1:0] go_i,
    input logic [TxnGeneral-1:0] go_err_i,

    // Lanes applied in the staging buffer
    output logic                      run_valid_o,
    input  logic                      run_ready_i,
    output logic       [AtomIdxW-1:0] run_idx_o,
    output txn_id_t                   run_txn_o,
    output line_data_t                run_line_o,
    input  logic                      atom_done_i,
    input  logic       [AtomIdxW-1:0] atom_done_idx_i,

    // Buffer result
    output logic         [AtomIdxW-1:0] buf_idx_o,
    input  line_data_t                  buf_line_i,
    input  sector_mask_t                buf_words_i,
    input  logic                        buf_sc_fail_i,

    // Outcome to the entry and the buffer
    output logic                   done_valid_o,
    output txn_id_t                done_txn_o,
    output logic                   done_err_o,
    output logic    [AtomIdxW-1:0] done_idx_o,
    output logic                   done_sc_fail_o,

    // Exclusive access sent, for the reservations that share its ID
    output logic       snoop_valid_o,
    output line_addr_t snoop_line_o,

    // Error log
    output err_evt_t err_evt_o,
    input  logic     err_ready_i,

    // Transaction table side of the memory port
    input  logic        tbl_rd_valid_i,
    input  mem_rd_req_t tbl_rd_i,
    output logic        tbl_rd_ready_o,
    input  logic        tbl_wr_valid_i,
    input  mem_wr_req_t tbl_wr_i,
    output logic        tbl_wr_ready_o,
    output logic        tbl_rd_rsp_valid_o,
    output logic        tbl_wr_rsp_valid_o,

    // Memory port
    output logic        mem_rd_valid_o,
    output mem_rd_req_t mem_rd_o,
    input  logic        mem_rd_ready_i,
    output logic        mem_wr_valid_o,
    output mem_wr_req_t mem_wr_o,
    input  logic        mem_wr_ready_i,
    input  logic        mem_rd_rsp_valid_i,
    input  mem_rd_rsp_t mem_rd_rsp_i,
    input  logic        mem_wr_rsp_valid_i,
    input  mem_wr_rsp_t mem_wr_rsp_i
);
  `include "tg_assert.svh"

  typedef enum logic [3:0] {
    EX_IDLE    = 4'd0,
    EX_ARMED   = 4'd1,
    EX_READY   = 4'd2,
    EX_READ    = 4'd3,
    EX_RUN     = 4'd4,
    EX_RUNNING = 4'd5,
    EX_WRITE   = 4'd6,
    EX_WRITING = 4'd7,
    EX_LOG     = 4'd8,
    EX_DONE    = 4'd9
  } ex_state_e;

  ex_state_e [NumAtomBuf-1:0] state_q;
  txn_id_t [NumAtomBuf-1:0] txn_q;
  line_addr_t [NumAtomBuf-1:0] line_q;
  ctx_t [NumAtomBuf-1:0] ctx_q;
  op_e [NumAtomBuf-1:0] op_q;
  logic [NumAtomBuf-1:0][RetryW-1:0] retries_q;
  logic [NumAtomBuf-1:0] err_q;
  logic [NumAtomBuf-1:0] sc_fail_q;
  err_kind_e [NumAtomBuf-1:0] kind_q;
  logic [NumAtomBuf-1:0] rd_bad_q;
  logic [NumAtomBuf-1:0] rd_plain_q;
  line_data_t [NumAtomBuf-1:0] data_q;

  // ---------------------------------------------------------------------------
  // Exclusive ID in use: from the read to the write response, or to the end
  // of an LR

  logic [NumAtomBuf-1:0] id_busy;
  logic [NumAtomBuf-1:0] may_start;

  for (genvar b = 0; b < NumAtomBuf; b++) begin : g_id_busy
    assign id_busy[b] = state_q[b] inside {EX_READ, EX_RUN, EX_RUNNING, EX_WRITE, EX_WRITING};
  end

  always_comb begin
    for (int unsigned b = 0; b < NumAtomBuf; b++) begin
      may_start[b] = state_q[b] == EX_READY;
      for (int unsigned other = 0; other < NumAtomBuf; other++) begin
        if (other != b && id_busy[other] && excl_hash(line_q[other]) == excl_hash(line_q[b])) begin
          may_start[b] = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write start: an SC whose reservation failed ends here without traffic

  logic wr_active_q;
  logic [AtomIdxW-1:0] wr_idx_q;
  logic [1:0] wr_beat_q;
  logic [NumAtomBuf-1:0] wr_want;
  logic wr_pick_valid;
  logic [AtomIdxW-1:0] wr_pick_idx;
  logic wr_start;
  logic wr_sc_drop;
  logic ex_wr_take;

  for (genvar b = 0; b < NumAtomBuf; b++) begin : g_wr_want
    assign wr_want[b] = state_q[b] == EX_WRITE;
  end
  assign wr_pick_valid = |wr_want;
  assign wr_pick_idx   = AtomIdxW'(lowest_set_index(PickMax'(wr_want)));

  assign buf_idx_o  = wr_active_q ? wr_idx_q : wr_pick_idx;
  assign wr_sc_drop = !wr_active_q && wr_pick_valid && op_q[wr_pick_idx] == OP_SC && buf_sc_fail_i;
  assign wr_start   = !wr_active_q && wr_pick_valid && !wr_sc_drop;

  // ---------------------------------------------------------------------------
  // Read start, one a cycle and never in a cycle that starts a write

  logic rd_pend_q;
  logic [AtomIdxW-1:0] rd_pend_idx_q;
  logic rd_pick_valid;
  logic [AtomIdxW-1:0] rd_pick_idx;
  logic rd_start;
  logic sc_start;
  logic ex_rd_take;

  assign rd_pick_valid = |may_start;
  assign rd_pick_idx   = AtomIdxW'(lowest_set_index(PickMax'(may_start)));

  // An SC has no read and goes straight to its run
  assign sc_start = rd_pick_valid && op_q[rd_pick_idx] == OP_SC;
  assign rd_start = rd_pick_valid && !sc_start && !rd_pend_q && !wr_start;

  assign snoop_valid_o = wr_start || rd_start;
  assign snoop_line_o = wr_start ? line_q[wr_pick_idx] : line_q[rd_pick_idx];

  // ---------------------------------------------------------------------------
  // Run requests

  logic [NumAtomBuf-1:0] run_want;

  for (genvar b = 0; b < NumAtomBuf; b++) begin : g_run_want
    assign run_want[b] = state_q[b] == EX_RUN;
  end
  assign run_idx_o = AtomIdxW'(lowest_set_index(PickMax'(run_want)));

  assign run_valid_o = |run_want;
  assign run_txn_o   = txn_q[run_idx_o];
  assign run_line_o  = data_q[run_idx_o];

  // ---------------------------------------------------------------------------
  // Error log and outcome, lowest buffer first

  logic [NumAtomBuf-1:0] log_want, done_want;
  logic log_valid;
  logic [AtomIdxW-1:0] log_idx;
  logic done_pick;

  for (genvar b = 0; b < NumAtomBuf; b++) begin : g_log_want
    assign log_want[b]  = state_q[b] == EX_LOG;
    assign done_want[b] = state_q[b] == EX_DONE;
  end
  assign log_valid  = |log_want;
  assign log_idx    = AtomIdxW'(lowest_set_index(PickMax'(log_want)));
  assign done_pick  = |done_want;
  assign done_idx_o = AtomIdxW'(lowest_set_index(PickMax'(done_want)));

  assign err_evt_o = '{
          valid: log_valid,
          kind: kind_q[log_idx],
          ctx: ctx_q[log_idx],
          addr: {line_q[log_idx], LineOffW'(0)}
      };

  assign done_valid_o = done_pick;
  assign done_txn_o = txn_q[done_idx_o];
  assign done_err_o = err_q[done_idx_o];
  assign done_sc_fail_o = sc_fail_q[done_idx_o];

  // ---------------------------------------------------------------------------
  // Responses

  logic rd_rsp_ours, wr_rsp_ours;
  logic [AtomIdxW-1:0] rd_rsp_idx, wr_rsp_idx;
  logic rd_rsp_bad, rd_rsp_plain;

  assign rd_rsp_ours = mem_rd_rsp_valid_i && mem_rd_rsp_i.txn >= txn_id_t'(ExclTxnBase);
  assign wr_rsp_ours = mem_wr_rsp_valid_i && mem_wr_rsp_i.tag >= mem_tag_t'(ExclTagBase);
  assign rd_rsp_idx = mem_rd_rsp_i.txn[AtomIdxW-1:0];
  assign wr_rsp_idx = mem_wr_rsp_i.tag[AtomIdxW-1:0];
  assign rd_rsp_bad = mem_rd_rsp_i.resp inside {AXI_SLVERR, AXI_DECERR};
  assign rd_rsp_plain = mem_rd_rsp_i.resp == AXI_OKAY;
  assign tbl_rd_rsp_valid_o = mem_rd_rsp_valid_i && !rd_rsp_ours;
  assign tbl_wr_rsp_valid_o = mem_wr_rsp_valid_i && !wr_rsp_ours;

  // Our read beats are registered before they reach the sequencers and the
  // line registers, because a beat enable decoded at the port would steer
  // every line bit of the buffers. The sequencers act on the registered beat.
  logic rsp_valid_q;
  logic [AtomIdxW-1:0] rsp_idx_q;
  logic rsp_last_q;
  logic rsp_bad_q;
  logic rsp_plain_q;
  logic [NumAtomBuf-1:0][AxiBeatsPerLine-1:0] rsp_load_q;
  logic [AxiDataW-1:0] rsp_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_idx_q   <= '0;
      rsp_last_q  <= 1'b0;
      rsp_bad_q   <= 1'b0;
      rsp_plain_q <= 1'b0;
      rsp_load_q  <= '0;
    end else begin
      rsp_valid_q <= rd_rsp_ours;
      if (rd_rsp_ours) begin
        rsp_idx_q   <= rd_rsp_idx;
        rsp_last_q  <= mem_rd_rsp_i.last;
        rsp_bad_q   <= rd_rsp_bad;
        rsp_plain_q <= rd_rsp_plain;
      end
      for (int unsigned b = 0; b < NumAtomBuf; b++) begin
        for (int unsigned beat = 0; beat < AxiBeatsPerLine; beat++) begin
          rsp_load_q[b][beat] <= rd_rsp_ours && rd_rsp_idx == AtomIdxW'(b)
              && mem_rd_rsp_i.beat == 2'(beat);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_rsp_ours) begin
      rsp_data_q <= mem_rd_rsp_i.data;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencers

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: EX_IDLE};
      retries_q <= '0;
      err_q <= '0;
      sc_fail_q <= '0;
      rd_bad_q <= '0;
      rd_plain_q <= '0;
      kind_q <= '{default: ERR_AXI_READ};
    end else begin
      for (int unsigned b = 0; b < NumAtomBuf; b++) begin
        unique case (state_q[b])
          EX_ARMED: begin
            if (go_i[txn_q[b][GenIdxW-1:0]]) begin
              // A failed write-back was logged by the write-back buffer
              state_q[b] <= go_err_i[txn_q[b][GenIdxW-1:0]] ? EX_DONE : EX_READY;
              err_q[b]   <= go_err_i[txn_q[b][GenIdxW-1:0]];
            end
          end

          EX_READY: begin
            if (sc_start && rd_pick_idx == AtomIdxW'(b)) begin
              state_q[b] <= EX_RUN;
            end else if (rd_start && rd_pick_idx == AtomIdxW'(b)) begin
              state_q[b] <= EX_READ;
              rd_bad_q[b] <= 1'b0;
              rd_plain_q[b] <= 1'b0;
            end
          end

          EX_READ: begin
            if (rsp_valid_q && rsp_idx_q == AtomIdxW'(b)) begin
              rd_bad_q[b]   <= rd_bad_q[b] || rsp_bad_q;
              rd_plain_q[b] <= rd_plain_q[b] || rsp_plain_q;
              if (rsp_last_q) begin
                if (rd_bad_q[b] || rsp_bad_q) begin
                  state_q[b] <= EX_LOG;
                  kind_q[b]  <= ERR_AXI_READ;
                end else if (rd_plain_q[b] || rsp_plain_q) begin
                  state_q[b] <= EX_LOG;
                  kind_q[b]  <= ERR_EXCL_NOMON;
                end else begin
                  state_q[b] <= EX_RUN;
                end
              end
            end
          end

          EX_RUN: begin
            if (run_ready_i && run_idx_o == AtomIdxW'(b)) begin
              state_q[b] <= EX_RUNNING;
            end
          end

          EX_RUNNING: begin
            if (atom_done_i && atom_done_idx_i == AtomIdxW'(b)) begin
              state_q[b] <= (op_q[b] == OP_LR) ? EX_DONE : EX_WRITE;
            end
          end

          EX_WRITE: begin
            if (wr_pick_idx == AtomIdxW'(b) && wr_sc_drop) begin
              state_q[b]   <= EX_DONE;
              sc_fail_q[b] <= 1'b1;
            end else if (wr_pick_idx == AtomIdxW'(b) && wr_start) begin
              state_q[b] <= EX_WRITING;
            end
          end

          EX_WRITING: begin
            if (wr_rsp_ours && wr_rsp_idx == AtomIdxW'(b)) begin
              unique case (mem_wr_rsp_i.resp)
                AXI_EXOKAY: state_q[b] <= EX_DONE;
                AXI_OKAY: begin
                  if (op_q[b] == OP_SC) begin
                    state_q[b]   <= EX_DONE;
                    sc_fail_q[b] <= 1'b1;
                  end else if (retries_q[b] < retry_limit_i) begin
                    state_q[b]   <= EX_READY;
                    retries_q[b] <= retries_q[b] + 1'b1;
                  end else begin
                    state_q[b] <= EX_LOG;
                    kind_q[b]  <= ERR_EXCL_FAIL;
                  end
                end
                default: begin
                  state_q[b] <= EX_LOG;
                  kind_q[b]  <= ERR_AXI_WRITE;
                end
              endcase
            end
          end

          EX_LOG: begin
            if (err_ready_i && log_idx == AtomIdxW'(b)) begin
              state_q[b] <= EX_DONE;
              err_q[b]   <= 1'b1;
            end
          end

          EX_DONE: begin
            if (done_idx_o == AtomIdxW'(b)) begin
              state_q[b] <= EX_IDLE;
            end
          end

          default: begin
          end
        endcase

        if (arm_valid_i && arm_idx_i == AtomIdxW'(b)) begin
          state_q[b] <= EX_ARMED;
          retries_q[b] <= '0;
          err_q[b] <= 1'b0;
          sc_fail_q[b] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < NumAtomBuf; b++) begin
      if (arm_valid_i && arm_idx_i == AtomIdxW'(b)) begin
        txn_q[b]  <= arm_txn_i;
        line_q[b] <= arm_line_i;
        ctx_q[b]  <= arm_ctx_i;
        op_q[b]   <= arm_op_i;
      end
      for (int unsigned beat = 0; beat < AxiBeatsPerLine; beat++) begin
        if (rsp_load_q[b][beat]) begin
          data_q[b][beat*AxiDataW+:AxiDataW] <= rsp_data_q;
        end
      end
      if (sc_start && rd_pick_idx == AtomIdxW'(b)) begin
        data_q[b] <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Exclusive read in flight to the port, held so its payload stays put

  mem_rd_req_t ex_rd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pend_q <= 1'b0;
      rd_pend_idx_q <= '0;
    end else begin
      if (rd_start) begin
        rd_pend_q <= 1'b1;
        rd_pend_idx_q <= rd_pick_idx;
      end else if (ex_rd_take) begin
        rd_pend_q <= 1'b0;
      end
    end
  end

  assign ex_rd = '{
          line: line_q[rd_pend_idx_q],
          ctx: ctx_q[rd_pend_idx_q],
          txn: txn_id_t'(ExclTxnBase + int'(rd_pend_idx_q)),
          excl: 1'b1
      };

  // Exclusive write beats, read from the staging buffer
  mem_wr_req_t ex_wr;
  logic [AxiStrbW-1:0] ex_strb;

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < AxiStrbW; byte_index++) begin
      ex_strb[byte_index] = buf_words_i[wr_beat_q*(AxiStrbW/WordBytes)+byte_index/WordBytes];
    end
  end

  assign ex_wr = '{
          line: line_q[wr_idx_q],
          ctx: ctx_q[wr_idx_q],
          tag: mem_tag_t'(ExclTagBase + int'(wr_idx_q)),
          excl: 1'b1,
          charged: 1'b0,
          beat: wr_beat_q,
          last: wr_beat_q == 2'(AxiBeatsPerLine - 1),
          data: buf_line_i[AxiDataW*wr_beat_q+:AxiDataW],
          strb: ex_strb
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_active_q <= 1'b0;
      wr_idx_q <= '0;
      wr_beat_q <= '0;
    end else begin
      if (wr_start) begin
        wr_active_q <= 1'b1;
        wr_idx_q <= wr_pick_idx;
        wr_beat_q <= '0;
      end else if (ex_wr_take) begin
        wr_beat_q <= wr_beat_q + 1'b1;
        if (ex_wr.last) begin
          wr_active_q <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Port sharing: a request offered and not taken keeps the port, a write
  // burst keeps it to its last beat, and otherwise the two sides alternate

  logic rd_hold_q, rd_hold_ours_q, rd_turn_ours_q, rd_ours;
  logic wr_hold_q, wr_hold_ours_q, wr_turn_ours_q, wr_ours;
  logic wr_burst_q, wr_burst_ours_q;

  assign rd_ours = rd_hold_q ? rd_hold_ours_q : (rd_pend_q && (!tbl_rd_valid_i || rd_turn_ours_q));
  assign mem_rd_valid_o = rd_ours ? rd_pend_q : tbl_rd_valid_i;
  assign mem_rd_o = rd_ours ? ex_rd : tbl_rd_i;
  assign tbl_rd_ready_o = !rd_ours && mem_rd_ready_i;
  assign ex_rd_take = rd_ours && rd_pend_q && mem_rd_ready_i;

  always_comb begin
    if (wr_burst_q) begin
      wr_ours = wr_burst_ours_q;
    end else if (wr_hold_q) begin
      wr_ours = wr_hold_ours_q;
    end else begin
      wr_ours = wr_active_q && (!tbl_wr_valid_i || wr_turn_ours_q);
    end
  end

  assign mem_wr_valid_o = wr_ours ? wr_active_q : tbl_wr_valid_i;
  assign mem_wr_o = wr_ours ? ex_wr : tbl_wr_i;
  assign tbl_wr_ready_o = !wr_ours && mem_wr_ready_i;
  assign ex_wr_take = wr_ours && wr_active_q && mem_wr_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_hold_q <= 1'b0;
      rd_hold_ours_q <= 1'b0;
      rd_turn_ours_q <= 1'b0;
      wr_hold_q <= 1'b0;
      wr_hold_ours_q <= 1'b0;
      wr_turn_ours_q <= 1'b0;
      wr_burst_q <= 1'b0;
      wr_burst_ours_q <= 1'b0;
    end else begin
      rd_hold_q <= mem_rd_valid_o && !mem_rd_ready_i;
      rd_hold_ours_q <= rd_ours;
      if (mem_rd_valid_o && mem_rd_ready_i) begin
        rd_turn_ours_q <= !rd_ours;
      end
      wr_hold_q <= mem_wr_valid_o && !mem_wr_ready_i;
      wr_hold_ours_q <= wr_ours;
      if (mem_wr_valid_o && mem_wr_ready_i) begin
        wr_burst_q <= !mem_wr_o.last;
        wr_burst_ours_q <= wr_ours;
        if (mem_wr_o.last) begin
          wr_turn_ours_q <= !wr_ours;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks

  logic [NumAtomBuf-1:0] same_id_busy;

  always_comb begin
    same_id_busy = '0;
    for (int unsigned b = 0; b < NumAtomBuf; b++) begin
      for (int unsigned other = 0; other < NumAtomBuf; other++) begin
        if (other != b && id_busy[b] && id_busy[other] && excl_hash(
                line_q[other]
            ) == excl_hash(
                line_q[b]
            )) begin
          same_id_busy[b] = 1'b1;
        end
      end
    end
  end

  `TG_ASSERT(L2ExclOneIdAtATime, same_id_busy == '0)
  `TG_ASSERT(L2ExclArmIdle, arm_valid_i |-> state_q[arm_idx_i] == EX_IDLE)
  `TG_ASSERT(L2ExclArmGeneral, arm_valid_i |-> arm_txn_i < txn_id_t'(TxnGeneral))
  `TG_ASSERT(L2ExclReadExpected, rd_rsp_ours |-> state_q[rd_rsp_idx] == EX_READ)
  `TG_ASSERT(L2ExclReadStageExpected, rsp_valid_q |-> state_q[rsp_idx_q] == EX_READ)
  `TG_ASSERT(L2ExclReadStageLoad, rsp_valid_q == (rsp_load_q != '0))
  `TG_ASSERT(
      L2ExclWriteExpected,
      wr_rsp_ours |-> state_q[wr_rsp_idx] == EX_WRITING && !(wr_active_q && wr_idx_q == wr_rsp_idx))
  `TG_ASSERT(L2ExclWriteAfterExokay, wr_start |-> op_q[wr_pick_idx] != OP_LR)
  `TG_ASSERT(
      L2ExclRunAfterRead,
      run_valid_o && op_q[run_idx_o] != OP_SC |-> !rd_plain_q[run_idx_o] && !rd_bad_q[run_idx_o])
  `TG_ASSERT(L2ExclWriteBurstOwner, wr_burst_q |-> wr_ours == wr_burst_ours_q)
  `TG_ASSERT_STABLE(L2ExclRdStable, mem_rd_valid_o, mem_rd_ready_i, mem_rd_o)
  `TG_ASSERT_STABLE(L2ExclWrStable, mem_wr_valid_o, mem_wr_ready_i, mem_wr_o)
  `TG_ASSERT_KNOWN(L2ExclRdValidKnown, mem_rd_valid_o)
  `TG_ASSERT_KNOWN(L2ExclWrValidKnown, mem_wr_valid_o)

endmodule
