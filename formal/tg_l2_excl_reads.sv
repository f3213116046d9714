// Exclusive reads of tg_l2_excl that came back EXOKAY in every beat, per atomic buffer
module tg_l2_excl_reads
  import tg_pkg::*;
  import tg_l2_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         arm_valid_i,
    input  logic        [  AtomIdxW-1:0] arm_idx_i,
    input  logic                         rd_start_i,
    input  logic        [  AtomIdxW-1:0] rd_pick_idx_i,
    input  logic                         mem_rd_rsp_valid_i,
    input  mem_rd_rsp_t                  mem_rd_rsp_i,
    output logic        [NumAtomBuf-1:0] read_ok_o,
    output logic        [NumAtomBuf-1:0] read_clean_o
);
  for (genvar b = 0; b < NumAtomBuf; b++) begin : g_buf
    logic beat_here;

    assign beat_here = mem_rd_rsp_valid_i && mem_rd_rsp_i.txn >= txn_id_t'(ExclTxnBase) &&
        mem_rd_rsp_i.txn[AtomIdxW-1:0] == AtomIdxW'(b);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_ok_o[b] <= 1'b0;
        read_clean_o[b] <= 1'b1;
      end else if ((arm_valid_i && arm_idx_i == AtomIdxW'(b)) ||
                   (rd_start_i && rd_pick_idx_i == AtomIdxW'(b))) begin
        read_ok_o[b] <= 1'b0;
        read_clean_o[b] <= 1'b1;
      end else if (beat_here) begin
        read_clean_o[b] <= read_clean_o[b] && mem_rd_rsp_i.resp == AXI_EXOKAY;
        read_ok_o[b] <= mem_rd_rsp_i.last && read_clean_o[b] && mem_rd_rsp_i.resp == AXI_EXOKAY;
      end
    end
  end

endmodule
