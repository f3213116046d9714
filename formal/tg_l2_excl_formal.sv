// Formal harness of tg_l2_excl: one pair per exclusive ID, and a write only after an EXOKAY read
module tg_l2_excl_formal
  import tg_pkg::*;
  import tg_l2_pkg::*;
  import tg_mem_pkg::excl_hash;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic          [RetryW-1:0]   retry_limit_i,
    input logic                         arm_valid_i,
    input logic          [AtomIdxW-1:0] arm_idx_i,
    input txn_id_t                      arm_txn_i,
    input line_addr_t                   arm_line_i,
    input ctx_t                         arm_ctx_i,
    input op_e                          arm_op_i,
    input logic          [TxnGeneral-1:0] go_i,
    input logic          [TxnGeneral-1:0] go_err_i,
    input logic                         run_ready_i,
    input logic                         atom_done_i,
    input logic          [AtomIdxW-1:0] atom_done_idx_i,
    input line_data_t                   buf_line_i,
    input sector_mask_t                 buf_words_i,
    input logic                         buf_sc_fail_i,
    input logic                         err_ready_i,
    input logic                         tbl_rd_valid_i,
    input mem_rd_req_t                  tbl_rd_i,
    input logic                         tbl_wr_valid_i,
    input mem_wr_req_t                  tbl_wr_i,
    input logic                         mem_rd_ready_i,
    input logic                         mem_wr_ready_i,
    input logic                         mem_rd_rsp_valid_i,
    input mem_rd_rsp_t                  mem_rd_rsp_i,
    input logic                         mem_wr_rsp_valid_i,
    input mem_wr_rsp_t                  mem_wr_rsp_i
);
  logic run_valid;
  logic [AtomIdxW-1:0] run_idx;
  txn_id_t run_txn;
  line_data_t run_line;
  logic [AtomIdxW-1:0] buf_idx;
  logic done_valid;
  txn_id_t done_txn;
  logic done_err;
  logic [AtomIdxW-1:0] done_idx;
  logic done_sc_fail;
  logic snoop_valid;
  line_addr_t snoop_line;
  err_evt_t err_evt;
  logic tbl_rd_ready;
  logic tbl_wr_ready;
  logic tbl_rd_rsp_valid;
  logic tbl_wr_rsp_valid;
  logic mem_rd_valid;
  mem_rd_req_t mem_rd;
  logic mem_wr_valid;
  mem_wr_req_t mem_wr;

  tg_l2_excl dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .retry_limit_i     (retry_limit_i),
      .arm_valid_i       (arm_valid_i),
      .arm_idx_i         (arm_idx_i),
      .arm_txn_i         (arm_txn_i),
      .arm_line_i        (arm_line_i),
      .arm_ctx_i         (arm_ctx_i),
      .arm_op_i          (arm_op_i),
      .go_i              (go_i),
      .go_err_i          (go_err_i),
      .run_valid_o       (run_valid),
      .run_ready_i       (run_ready_i),
      .run_idx_o         (run_idx),
      .run_txn_o         (run_txn),
      .run_line_o        (run_line),
      .atom_done_i       (atom_done_i),
      .atom_done_idx_i   (atom_done_idx_i),
      .buf_idx_o         (buf_idx),
      .buf_line_i        (buf_line_i),
      .buf_words_i       (buf_words_i),
      .buf_sc_fail_i     (buf_sc_fail_i),
      .done_valid_o      (done_valid),
      .done_txn_o        (done_txn),
      .done_err_o        (done_err),
      .done_idx_o        (done_idx),
      .done_sc_fail_o    (done_sc_fail),
      .snoop_valid_o     (snoop_valid),
      .snoop_line_o      (snoop_line),
      .err_evt_o         (err_evt),
      .err_ready_i       (err_ready_i),
      .tbl_rd_valid_i    (tbl_rd_valid_i),
      .tbl_rd_i          (tbl_rd_i),
      .tbl_rd_ready_o    (tbl_rd_ready),
      .tbl_wr_valid_i    (tbl_wr_valid_i),
      .tbl_wr_i          (tbl_wr_i),
      .tbl_wr_ready_o    (tbl_wr_ready),
      .tbl_rd_rsp_valid_o(tbl_rd_rsp_valid),
      .tbl_wr_rsp_valid_o(tbl_wr_rsp_valid),
      .mem_rd_valid_o    (mem_rd_valid),
      .mem_rd_o          (mem_rd),
      .mem_rd_ready_i    (mem_rd_ready_i),
      .mem_wr_valid_o    (mem_wr_valid),
      .mem_wr_o          (mem_wr),
      .mem_wr_ready_i    (mem_wr_ready_i),
      .mem_rd_rsp_valid_i(mem_rd_rsp_valid_i),
      .mem_rd_rsp_i      (mem_rd_rsp_i),
      .mem_wr_rsp_valid_i(mem_wr_rsp_valid_i),
      .mem_wr_rsp_i      (mem_wr_rsp_i)
  );

  // Reset in the first cycle only
  tg_formal_reset u_reset (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .started_o()
  );

  // The slice arms only an idle buffer
  logic [NumAtomBuf-1:0] busy;

  for (genvar b = 0; b < NumAtomBuf; b++) begin : g_busy
    assign busy[b] = dut.id_busy[b];
  end

  // Reads and writes taken by the port and not yet answered
  logic [NumAtomBuf-1:0] rd_sent_q;
  logic [NumAtomBuf-1:0] wr_sent_q;
  logic rd_rsp_ours;
  logic wr_rsp_ours;

  assign rd_rsp_ours = mem_rd_rsp_valid_i && mem_rd_rsp_i.txn >= txn_id_t'(ExclTxnBase);
  assign wr_rsp_ours = mem_wr_rsp_valid_i && mem_wr_rsp_i.tag >= mem_tag_t'(ExclTagBase);

  for (genvar b = 0; b < NumAtomBuf; b++) begin : g_sent
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_sent_q[b] <= 1'b0;
        wr_sent_q[b] <= 1'b0;
      end else begin
        if (dut.ex_rd_take && dut.rd_pend_idx_q == AtomIdxW'(b)) begin
          rd_sent_q[b] <= 1'b1;
        end else if (rd_rsp_ours && mem_rd_rsp_i.txn[AtomIdxW-1:0] == AtomIdxW'(b) &&
                     mem_rd_rsp_i.last) begin
          rd_sent_q[b] <= 1'b0;
        end
        if (dut.ex_wr_take && dut.wr_idx_q == AtomIdxW'(b) && mem_wr.last) begin
          wr_sent_q[b] <= 1'b1;
        end else if (wr_rsp_ours && mem_wr_rsp_i.tag[AtomIdxW-1:0] == AtomIdxW'(b)) begin
          wr_sent_q[b] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rd_rsp_ours) begin
      assume (rd_sent_q[mem_rd_rsp_i.txn[AtomIdxW-1:0]]);
      assume (mem_rd_rsp_i.txn < txn_id_t'(ExclTxnBase + NumAtomBuf));
    end
    if (wr_rsp_ours) begin
      assume (wr_sent_q[mem_wr_rsp_i.tag[AtomIdxW-1:0]]);
      assume (mem_wr_rsp_i.tag < mem_tag_t'(ExclTagBase + NumAtomBuf));
    end
    if (arm_valid_i) begin
      assume (dut.state_q[arm_idx_i] == 4'd0);
      assume (arm_txn_i < txn_id_t'(TxnGeneral));
    end
  end

  // Attempts whose exclusive read has come back EXOKAY in every beat
  logic [NumAtomBuf-1:0] read_ok_q;
  logic [NumAtomBuf-1:0] read_clean_q;

  tg_l2_excl_reads u_reads (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .arm_valid_i       (arm_valid_i),
      .arm_idx_i         (arm_idx_i),
      .rd_start_i        (dut.rd_start),
      .rd_pick_idx_i     (dut.rd_pick_idx),
      .mem_rd_rsp_valid_i(mem_rd_rsp_valid_i),
      .mem_rd_rsp_i      (mem_rd_rsp_i),
      .read_ok_o         (read_ok_q),
      .read_clean_o      (read_clean_q)
  );

  // Invariants for induction
  //
  // A buffer in its read has the read waiting for the port, taken and not yet
  // answered, or its last beat in the response register. A buffer in its
  // write has the burst at the port or sent and not yet answered.
  for (genvar b = 0; b < NumAtomBuf; b++) begin : g_state
    logic pending;
    logic closing;

    assign pending = dut.rd_pend_q && dut.rd_pend_idx_q == AtomIdxW'(b);
    assign closing = dut.rsp_valid_q && dut.rsp_idx_q == AtomIdxW'(b) && dut.rsp_last_q;

    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        inv_read_place :
        assert ((dut.state_q[b] == 4'd3) == (32'(pending) + 32'(rd_sent_q[b]) + 32'(closing) == 1));
        inv_read_stage :
        assert (!(dut.rsp_valid_q && dut.rsp_idx_q == AtomIdxW'(b)) || dut.state_q[b] == 4'd3);
        inv_write_place :
        assert ((dut.state_q[b] == 4'd7) ==
                ((dut.wr_active_q && dut.wr_idx_q == AtomIdxW'(b)) != wr_sent_q[b]));
        inv_write_not_lr :
        assert (!(dut.state_q[b] inside {4'd6, 4'd7}) || dut.op_q[b] != OP_LR);
        inv_state_range : assert (dut.state_q[b] <= 4'd9);
        inv_read_clean :
        assert (dut.state_q[b] != 4'd3 || read_clean_q[b] == (!dut.rd_bad_q[b] &&
                !dut.rd_plain_q[b] && !(dut.rsp_valid_q && dut.rsp_idx_q == AtomIdxW'(b) &&
                (dut.rsp_bad_q || dut.rsp_plain_q))));
        inv_read_done :
        assert (!closing || read_ok_q[b] == (read_clean_q[b] && !dut.rsp_bad_q &&
                !dut.rsp_plain_q));
        inv_run_after_read :
        assert (!(dut.state_q[b] inside {4'd4, 4'd5, 4'd6, 4'd7}) || dut.op_q[b] == OP_SC ||
                read_ok_q[b]);
        inv_write_sent : assert (!wr_sent_q[b] || !(dut.wr_active_q && dut.wr_idx_q == AtomIdxW'(b)));
      end
    end
  end

  // Cases the proof must reach
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover_same_id_waits :
      cover (busy[0] && dut.state_q[1] == 4'd2 &&
             excl_hash(dut.line_q[0]) == excl_hash(dut.line_q[1]));
      cover_other_id_overlaps :
      cover (busy[0] && busy[1] && excl_hash(dut.line_q[0]) != excl_hash(dut.line_q[1]));
      cover_write_after_read : cover (dut.wr_active_q && read_ok_q[dut.wr_idx_q]);
    end
  end

  // Properties
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      excl_one_pair_per_id :
      assert (!(busy[0] && busy[1] && excl_hash(dut.line_q[0]) == excl_hash(dut.line_q[1])));
      excl_write_of_busy :
      assert (!dut.wr_active_q || dut.state_q[dut.wr_idx_q] == 4'd7);
      excl_read_of_busy :
      assert (!dut.rd_pend_q || dut.state_q[dut.rd_pend_idx_q] == 4'd3);
      excl_write_after_exokay :
      assert (!dut.wr_active_q || dut.op_q[dut.wr_idx_q] == OP_SC || read_ok_q[dut.wr_idx_q]);
      excl_lr_never_writes :
      assert (!dut.wr_active_q || dut.op_q[dut.wr_idx_q] != OP_LR);
      excl_burst_owner : assert (!dut.wr_burst_q || dut.wr_ours == dut.wr_burst_ours_q);
    end
  end

endmodule
