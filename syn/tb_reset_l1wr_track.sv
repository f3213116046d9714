// Reset of the tg_l1wr_track netlist from unknown state, in Icarus
`timescale 1ns / 1ps

module tb_reset_l1wr_track;
  import tg_pkg::*;

  localparam int unsigned GenW = 2;
  localparam int unsigned FifoCountW = $clog2(WtFifoDepth + 1);
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned CheckCycles = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic push_valid = 1'b0;
  ctx_t push_ctx = '0;
  logic [WcIdxW-1:0] push_idx = '0;
  logic [GenW-1:0] push_gen = '0;
  logic [WcLines-1:0] live = '0;
  logic [WcLines-1:0] pending = '0;
  ctx_t [WcLines-1:0] entry_ctx = '0;
  logic [WcLines-1:0][GenW-1:0] entry_gen = '0;
  ctx_mask_t evict = '0;
  ctx_mask_t marker_req = '0;

  logic [NumCtx-1:0][FifoCountW-1:0] count;
  logic pend_valid;
  logic [WcIdxW-1:0] pend_idx;
  logic pend_rel;
  ctx_mask_t marker_placed;
  ctx_mask_t lines_done;

  tg_l1wr_track dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .push_valid_i   (push_valid),
      .push_ctx_i     (push_ctx),
      .push_idx_i     (push_idx),
      .push_gen_i     (push_gen),
      .count_o        (count),
      .live_i         (live),
      .pending_i      (pending),
      .entry_ctx_i    (entry_ctx),
      .entry_gen_i    (entry_gen),
      .evict_i        (evict),
      .pend_valid_o   (pend_valid),
      .pend_idx_o     (pend_idx),
      .pend_rel_o     (pend_rel),
      .marker_req_i   (marker_req),
      .marker_placed_o(marker_placed),
      .lines_done_o   (lines_done)
  );

  always #1.302 clk = ~clk;

  // pend_idx_o is data, read from the register file, and only means something with pend_valid_o
  initial begin
    int unsigned failures;
    failures = 0;
    repeat (ResetCycles) @(posedge clk);
    #0.5 rst_n = 1'b1;
    repeat (CheckCycles) begin
      @(negedge clk);
      if ($isunknown({count, pend_valid, pend_rel, marker_placed, lines_done})) begin
        $display("unknown control output at %0t: count %h pend_valid %b pend_rel %b", $time, count,
                 pend_valid, pend_rel);
        $display("  marker_placed %b lines_done %b", marker_placed, lines_done);
        failures++;
      end
    end
    if (failures == 0 && !pend_valid) begin
      $display("TEST PASSED reset_l1wr_track (pend_idx_o %b)", pend_idx);
    end else begin
      $display("TEST FAILED reset_l1wr_track: %0d cycles with unknown outputs, pend_valid %b",
               failures, pend_valid);
    end
    $finish;
  end
endmodule
