// Concurrent forms of the exclusive pair proof, bound into every tg_l2_excl
module tg_l2_excl_check
  import tg_pkg::*;
  import tg_l2_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                arm_valid_i,
    input logic        [AtomIdxW-1:0]          arm_idx_i,
    input logic                                mem_rd_rsp_valid_i,
    input mem_rd_rsp_t                         mem_rd_rsp_i,
    input logic                                rd_start,
    input logic        [AtomIdxW-1:0]          rd_pick_idx,
    input logic                                rd_pend_q,
    input logic        [AtomIdxW-1:0]          rd_pend_idx_q,
    input logic                                wr_active_q,
    input logic        [AtomIdxW-1:0]          wr_idx_q,
    input logic        [NumAtomBuf-1:0][3:0]   state_q,
    input op_e         [NumAtomBuf-1:0]        op_q
);
  localparam logic [3:0] StateRead = 4'd3;
  localparam logic [3:0] StateWriting = 4'd7;

  // Attempts whose exclusive read has come back EXOKAY in every beat
  logic [NumAtomBuf-1:0] read_ok_q;
  int unsigned writes_checked;

  tg_l2_excl_reads u_reads (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .arm_valid_i       (arm_valid_i),
      .arm_idx_i         (arm_idx_i),
      .rd_start_i        (rd_start),
      .rd_pick_idx_i     (rd_pick_idx),
      .mem_rd_rsp_valid_i(mem_rd_rsp_valid_i),
      .mem_rd_rsp_i      (mem_rd_rsp_i),
      .read_ok_o         (read_ok_q),
      .read_clean_o      ()
  );

  initial writes_checked = 0;

  always_ff @(posedge clk_i) begin
    if (rst_ni && wr_active_q && op_q[wr_idx_q] != OP_SC) begin
      writes_checked <= writes_checked + 1;
    end
  end

  final begin
    if (writes_checked == 0) begin
      $error("%m: no exclusive write was checked against its read");
    end else begin
      $display("%m: %0d write cycles checked against their reads", writes_checked);
    end
  end

  ExclWriteAfterExokay :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_active_q && op_q[wr_idx_q] != OP_SC |-> read_ok_q[wr_idx_q]);
  ExclWriteOfBusy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_active_q |-> state_q[wr_idx_q] == StateWriting);
  ExclReadOfBusy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_pend_q |-> state_q[rd_pend_idx_q] == StateRead);

endmodule

bind tg_l2_excl tg_l2_excl_check u_check (.*);
