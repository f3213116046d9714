// L2 slice S3 merge and S4 second response beat
//
// The line read in S2 is merged in S3 with the message's write data, a fill,
// an atomic result or a write-back entry, and the merged line is written
// back to the data array in the same cycle. A read sends its first beat from
// S3 and its second from S4.
module tg_l2_merge
  import tg_pkg::*;
  import tg_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Decision in S2
    input logic                     s2_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // The kind and scope bits are decided on in S2
    input txn_req_t                 req_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic       [TxnIdxW-1:0] txn_i,
    input logic                     alloc_valid_i,
    input logic       [TxnIdxW-1:0] alloc_idx_i,
    input logic                     data_read_i,
    input logic                     data_write_i,
    input logic                     respond_i,
    input logic                     run_atom_i,
    input logic                     wb_alloc_i,
    input logic       [ WbIdxW-1:0] wb_alloc_idx_i,
    input logic                     merge_from_fill_i,
    input logic                     merge_from_atom_i,
    input logic                     merge_from_wb_i,
    input line_mask_t               merge_mask_i,
    input logic       [ L2WayW-1:0] way_i,
    input logic                     ack_later_i,
    input ack_req_t                 ack_later_req_i,
    input logic                     sysw_reserve_i,
    input logic                     rsp_err_i,
    input logic                     rsp_sc_fail_i,

    // Merge sources
    input line_data_t msg_data_i,
    input line_data_t fill_data_i,
    input line_data_t merge_line_i,
    input line_data_t wb_read_data_i,

    // S3
    output logic                      s3_run_o,
    output logic       [AtomIdxW-1:0] s3_atom_o,
    output txn_id_t                   s3_txn_o,
    output logic                      s3_from_atom_o,
    output logic                      s3_wb_o,
    output logic       [  WbIdxW-1:0] s3_wb_idx_o,
    output logic                      s3_ack_o,
    output logic                      s3_sys_o,
    output ack_req_t                  s3_ack_req_o,
    output line_data_t                ram_rdata_o,
    output line_data_t                merged_o,

    // Read data beats
    output logic      rsp_data_valid_o,
    output rsp_flit_t rsp_data_o
);
  `include "tg_assert.svh"

  logic s3_write_q;
  logic s3_respond_q;
  logic s3_run_q;
  logic s3_wb_q;
  logic s3_from_fill_q;
  logic s3_from_atom_q;
  logic s3_from_wb_q;
  logic s3_ack_q;
  logic s3_sys_q;
  ack_req_t s3_ack_req_q;
  logic [L2SetW-1:0] s3_set_q;
  logic [L2WayW-1:0] s3_way_q;
  line_mask_t s3_mask_q;
  line_data_t s3_wdata_q;
  logic [WbIdxW-1:0] s3_wb_idx_q;
  logic [AtomIdxW-1:0] s3_atom_q;
  txn_id_t s3_txn_q;
  rsp_hdr_t s3_rsp_q;
  logic s4_respond_q;
  rsp_hdr_t s4_rsp_q;
  logic [BeatBits-1:0] s4_data_q;
  line_data_t ram_rdata;
  line_data_t merge_source;
  line_data_t merged;
  rsp_hdr_t read_rsp;

  always_comb begin
    read_rsp = '0;
    read_rsp.kind = RSP_READ_DATA;
    read_rsp.dst = req_i.src;
    read_rsp.ctx = req_i.ctx;
    read_rsp.line = req_i.line;
    read_rsp.epoch = req_i.epoch;
    read_rsp.id = req_i.id;
    read_rsp.err = rsp_err_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_write_q <= 1'b0;
      s3_respond_q <= 1'b0;
      s3_run_q <= 1'b0;
      s3_wb_q <= 1'b0;
      s3_from_fill_q <= 1'b0;
      s3_from_atom_q <= 1'b0;
      s3_from_wb_q <= 1'b0;
      s3_ack_q <= 1'b0;
      s3_sys_q <= 1'b0;
      s4_respond_q <= 1'b0;
    end else begin
      s3_write_q <= s2_valid_i && data_write_i;
      s3_respond_q <= s2_valid_i && respond_i;
      s3_run_q <= s2_valid_i && run_atom_i;
      s3_wb_q <= s2_valid_i && wb_alloc_i;
      s3_from_fill_q <= merge_from_fill_i;
      s3_from_atom_q <= merge_from_atom_i;
      s3_from_wb_q <= merge_from_wb_i;
      s3_ack_q <= s2_valid_i && ack_later_i;
      s3_sys_q <= s2_valid_i && sysw_reserve_i;
      s4_respond_q <= s3_respond_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_i) begin
      s3_ack_req_q <= ack_later_req_i;
      s3_ack_req_q.rsp.err <= rsp_err_i;
      s3_ack_req_q.rsp.sc_fail <= rsp_sc_fail_i;
      s3_set_q <= l2_set_of(req_i.line);
      s3_way_q <= way_i;
      s3_mask_q <= merge_mask_i;
      s3_wdata_q <= msg_data_i;
      s3_wb_idx_q <= wb_alloc_idx_i;
      s3_atom_q <= req_i.atom;
      s3_txn_q <= alloc_valid_i ? txn_id_t'(alloc_idx_i) : txn_id_t'(txn_i);
      s3_rsp_q <= read_rsp;
    end
    if (s3_respond_q) begin
      s4_rsp_q  <= s3_rsp_q;
      s4_data_q <= merged[BeatBits+:BeatBits];
    end
  end

  tg_l2_data u_data (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (s2_valid_i && data_read_i),
      .write_i(s3_write_q),
      .set_i  (s3_write_q ? s3_set_q : l2_set_of(req_i.line)),
      .way_i  (s3_write_q ? s3_way_q : way_i),
      .wdata_i(merged),
      .rdata_o(ram_rdata)
  );

  always_comb begin
    merge_source = s3_wdata_q;
    if (s3_from_fill_q) begin
      merge_source = fill_data_i;
    end else if (s3_from_atom_q) begin
      merge_source = merge_line_i;
    end else if (s3_from_wb_q) begin
      merge_source = wb_read_data_i;
    end
  end

  assign merged = (ram_rdata & ~bits_of(s3_mask_q)) | (merge_source & bits_of(s3_mask_q));

  // Read data beats
  always_comb begin
    rsp_data_valid_o = 1'b0;
    rsp_data_o = '0;
    if (s3_respond_q) begin
      rsp_data_valid_o = 1'b1;
      rsp_data_o.hdr = s3_rsp_q;
      rsp_data_o.hdr.beat = 2'd0;
      rsp_data_o.data = merged[0+:BeatBits];
    end else if (s4_respond_q) begin
      rsp_data_valid_o = 1'b1;
      rsp_data_o.hdr = s4_rsp_q;
      rsp_data_o.hdr.beat = 2'd1;
      rsp_data_o.hdr.last = 1'b1;
      rsp_data_o.data = s4_data_q;
    end
  end

  assign s3_run_o = s3_run_q;
  assign s3_atom_o = s3_atom_q;
  assign s3_txn_o = s3_txn_q;
  assign s3_from_atom_o = s3_from_atom_q;
  assign s3_wb_o = s3_wb_q;
  assign s3_wb_idx_o = s3_wb_idx_q;
  assign s3_ack_o = s3_ack_q;
  assign s3_sys_o = s3_sys_q;
  assign s3_ack_req_o = s3_ack_req_q;
  assign ram_rdata_o = ram_rdata;
  assign merged_o = merged;

  `TG_ASSERT(L2ResponseHasRequest, rsp_data_valid_o && !s4_respond_q |-> s3_respond_q)
  `TG_ASSERT(L2MergeWritesRead, s3_write_q && s3_mask_q != '1 |-> $past(s2_valid_i && data_read_i))
  `TG_ASSERT(L2NoBeatOverlap, !(s3_respond_q && s4_respond_q))

endmodule
