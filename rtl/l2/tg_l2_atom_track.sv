// L2 slice atomic-buffer bookkeeping
//
// We keep, for each atomic staging buffer, whether it holds a line, whether a
// write reached that line while the operation ran and whether a system-scope
// atomic holds the line exclusively. After AtomRerunLimit runs spoiled by
// writes, writes to the line are replayed until the atomic has merged, so a
// write stream cannot starve it.
module tg_l2_atom_track
  import tg_pkg::*;
  import tg_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Lines held by the buffers
    input line_addr_t [NumAtomBuf-1:0] buf_line_i,

    // Same-line check in S1
    input logic       s1_valid_i,
    input line_addr_t s1_line_i,

    // Decision in S2
    input  logic                s2_valid_i,
    input  logic [AtomIdxW-1:0] s2_atom_i,
    input  logic                s2_order_hit_i,
    input  logic                clear_i,
    input  logic                rerun_i,
    input  logic                mark_i,
    input  logic                merged_i,
    input  logic                excl_arm_i,
    input  logic                excl_release_i,
    output logic                excl_hit_o,
    output logic                write_held_o,
    output logic                stale_o,

    // Buffer freed with its result
    input logic                free_valid_i,
    input logic [AtomIdxW-1:0] free_idx_i,

    output logic [NumAtomBuf-1:0] excl_o
);
  `include "tg_assert.svh"

  logic [NumAtomBuf-1:0] line_match;
  logic [NumAtomBuf-1:0] s2_match_q;
  logic [NumAtomBuf-1:0] stale_q;
  logic [NumAtomBuf-1:0] hold_q;
  logic [NumAtomBuf-1:0][AtomRerunW-1:0] reruns_q;
  logic [NumAtomBuf-1:0] active_q;
  logic [NumAtomBuf-1:0] excl_q;

  // Same-line match
  for (genvar b = 0; b < NumAtomBuf; b++) begin : g_match
    assign line_match[b] = active_q[b] && buf_line_i[b] == s1_line_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_match_q <= '0;
    end else if (s1_valid_i) begin
      s2_match_q <= line_match;
    end
  end

  // A system-scope atomic holds its line from its write-back to its answer
  assign excl_hit_o = |(s2_match_q & excl_q);
  assign write_held_o = |(s2_match_q & hold_q) || s2_order_hit_i;
  assign stale_o = stale_q[s2_atom_i];
  assign excl_o = excl_q;

  // Buffer state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q  <= '0;
      active_q <= '0;
      excl_q   <= '0;
      hold_q   <= '0;
      reruns_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NumAtomBuf; b++) begin
        if (clear_i && s2_atom_i == AtomIdxW'(b)) begin
          stale_q[b]  <= 1'b0;
          active_q[b] <= 1'b1;
          if (!rerun_i) begin
            reruns_q[b] <= '0;
            hold_q[b]   <= 1'b0;
          end else begin
            reruns_q[b] <= reruns_q[b] + 1'b1;
            hold_q[b]   <= reruns_q[b] + 1'b1 == AtomRerunW'(AtomRerunLimit);
          end
        end else if (mark_i && s2_match_q[b]) begin
          stale_q[b] <= 1'b1;
        end
        if (s2_valid_i && merged_i && s2_atom_i == AtomIdxW'(b)) begin
          hold_q[b] <= 1'b0;
        end
        if (s2_valid_i && excl_arm_i && s2_atom_i == AtomIdxW'(b)) begin
          active_q[b] <= 1'b1;
          excl_q[b]   <= 1'b1;
        end
        if (s2_valid_i && excl_release_i && s2_atom_i == AtomIdxW'(b)) begin
          excl_q[b] <= 1'b0;
        end
        if (free_valid_i && free_idx_i == AtomIdxW'(b)) begin
          active_q[b] <= 1'b0;
        end
      end
    end
  end

  `TG_ASSERT(L2ExclArmOnce, s2_valid_i && excl_arm_i |-> !excl_q[s2_atom_i])
  `TG_ASSERT(L2AtomReruns,
             s2_valid_i && rerun_i |-> reruns_q[s2_atom_i] < AtomRerunW'(AtomRerunLimit))
  `TG_ASSERT(L2NoWriteIntoHeldLine, s2_valid_i && mark_i |-> !write_held_o)
  `TG_ASSERT(L2ExclBufferActive, excl_q[s2_atom_i] |-> active_q[s2_atom_i])

endmodule
