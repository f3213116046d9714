// Write-status table of the miss entries: lines with a write of this CU not
// yet acknowledged. Writes that find no place are only counted, and while any
// is counted every lookup hits, so every new entry starts with install clear.
// Acknowledgments are registered before they update the table, so a line stays
// listed for one cycle after its last one.
module tg_l1mshr_wst
  import tg_pkg::*;
  import tg_l1_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Write-through starts and atomics
    input logic       insert_i,
    input line_addr_t insert_line_i,
    input logic       atomic_i,
    input line_addr_t atomic_line_i,

    // Write acknowledgments
    input logic       ack_i,
    input line_addr_t ack_line_i,

    input  line_addr_t lookup_line_i,
    output logic       hit_o
);
  `include "tg_assert.svh"

  logic [WstEntries-1:0] wst_valid_q;
  line_addr_t [WstEntries-1:0] wst_line_q;
  logic [WstEntries-1:0][WstCountW-1:0] wst_count_q;
  logic [WstCountW+1:0] wst_overflow_q;
  logic [WstEntries-1:0] wst_ins_match, wst_ack_match, wst_look_match;
  logic ins_valid, ins_extra;
  line_addr_t ins_line;

  // Acknowledgment register
  logic ack_q;
  line_addr_t ack_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q <= 1'b0;
      ack_line_q <= '0;
    end else begin
      ack_q <= ack_i;
      ack_line_q <= ack_line_i;
    end
  end

  assign ins_valid = insert_i || atomic_i;
  assign ins_line  = insert_i ? insert_line_i : atomic_line_i;
  assign ins_extra = insert_i && atomic_i;

  always_comb begin
    for (int unsigned index = 0; index < WstEntries; index++) begin
      wst_ins_match[index]  = wst_valid_q[index] && wst_line_q[index] == ins_line;
      wst_ack_match[index]  = wst_valid_q[index] && wst_line_q[index] == ack_line_q;
      wst_look_match[index] = wst_valid_q[index] && wst_line_q[index] == lookup_line_i;
    end
  end

  assign hit_o = (wst_look_match != '0) || (wst_overflow_q != '0) ||
                     (insert_i && insert_line_i == lookup_line_i) ||
                     (atomic_i && atomic_line_i == lookup_line_i);

  logic [WstEntries-1:0] wst_valid_d;
  line_addr_t [WstEntries-1:0] wst_line_d;
  logic [WstEntries-1:0][WstCountW-1:0] wst_count_d;
  logic [WstCountW+1:0] wst_overflow_d;

  always_comb begin
    logic [$clog2(WstEntries)-1:0] slot;
    wst_valid_d = wst_valid_q;
    wst_line_d = wst_line_q;
    wst_count_d = wst_count_q;
    wst_overflow_d = wst_overflow_q;
    slot = '0;
    for (int index = WstEntries - 1; index >= 0; index--) begin
      if (!wst_valid_q[index]) slot = ($clog2(WstEntries))'(index);
    end
    if (ack_q) begin
      if (wst_ack_match != '0) begin
        for (int unsigned index = 0; index < WstEntries; index++) begin
          if (wst_ack_match[index]) wst_count_d[index] -= 1'b1;
        end
      end else begin
        wst_overflow_d -= 1'b1;
      end
    end
    if (ins_valid) begin
      if (wst_ins_match != '0) begin
        for (int unsigned index = 0; index < WstEntries; index++) begin
          if (wst_ins_match[index] && wst_count_q[index] != '1) wst_count_d[index] += 1'b1;
          else if (wst_ins_match[index]) wst_overflow_d += 1'b1;
        end
      end else if (!wst_valid_q[slot]) begin
        wst_valid_d[slot] = 1'b1;
        wst_count_d[slot] = WstCountW'(1);
        wst_line_d[slot]  = ins_line;
      end else begin
        wst_overflow_d += 1'b1;
      end
    end
    if (ins_extra) wst_overflow_d += 1'b1;
    for (int unsigned index = 0; index < WstEntries; index++) begin
      if (wst_count_d[index] == '0) wst_valid_d[index] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wst_valid_q <= '0;
      wst_line_q <= '0;
      wst_count_q <= '0;
      wst_overflow_q <= '0;
    end else begin
      wst_valid_q <= wst_valid_d;
      wst_line_q <= wst_line_d;
      wst_count_q <= wst_count_d;
      wst_overflow_q <= wst_overflow_d;
    end
  end

  `TG_ASSERT(MshrAckHasWrite, ack_q |-> wst_ack_match != '0 || wst_overflow_q != '0)

endmodule
