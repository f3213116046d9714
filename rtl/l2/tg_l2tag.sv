// L2 slice tag array, tag compare and victim choice
//
// The per-way state (tag, sector masks, dirty owner, sharers) of all 16 ways
// of a set is read from 16 register files in one cycle; valid and lock bits
// and the tree pseudo-LRU bits live in flops. A lookup presented in S0 is
// compared in S1, where the victim is also chosen among the unlocked ways of
// the context's way mask, and both results come out of registers in S2. An
// update from S2 is registered and applied a cycle later, and S1 forwards it
// and the register-file write of the cycle before, so a lookup sees the same
// state as if the update had landed at once.
module tg_l2tag
  import tg_pkg::*;
  import tg_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // S0 lookup
    input logic              lookup_valid_i,
    input logic [L2SetW-1:0] lookup_set_i,
    input logic [L2TagW-1:0] lookup_tag_i,
    input logic [L2Ways-1:0] lookup_way_mask_i,
    input ctx_t              lookup_ctx_i,
    input logic              lookup_range_i,

    // Range operation, held while it runs
    input line_addr_t range_base_i,
    input line_addr_t range_limit_i,
    input logic       range_flush_i,
    input logic       range_invalidate_i,

    // S2 results
    output logic                    hit_o,
    output logic       [L2WayW-1:0] hit_way_o,
    output way_state_t              hit_state_o,
    output logic                    hit_locked_o,
    output logic                    victim_found_o,
    output logic       [L2WayW-1:0] victim_way_o,
    output logic                    victim_valid_o,
    output way_state_t              victim_state_o,
    // First unlocked way dirty for the lookup's context, for release walks,
    // or for a range step the first unlocked way the operation must change
    output logic                    walk_any_o,
    output logic                    walk_found_o,
    output logic                    walk_more_o,
    output logic       [L2WayW-1:0] walk_way_o,
    output way_state_t              walk_state_o,

    // S2 update of one way
    input logic                    upd_valid_i,
    input logic       [L2SetW-1:0] upd_set_i,
    input logic       [L2WayW-1:0] upd_way_i,
    input logic                    upd_write_state_i,
    input way_state_t              upd_state_i,
    input logic                    upd_write_valid_i,
    input logic                    upd_line_valid_i,
    input logic                    upd_lock_set_i,
    input logic                    upd_lock_clear_i,
    input logic                    upd_touch_i
);
  `include "tg_assert.svh"

  localparam int unsigned RowW = L2Ways * WayStateW;

  logic [L2Sets-1:0][L2Ways-1:0] valid_q;
  logic [L2Sets-1:0][L2Ways-1:0] lock_q;
  logic [L2Sets-1:0][PlruBits-1:0] plru_q;

  // S1 and S2 registers
  logic s1_valid_q;
  logic [L2SetW-1:0] s1_set_q;
  logic [L2TagW-1:0] s1_tag_q;
  logic [L2Ways-1:0] s1_way_mask_q;
  ctx_t s1_ctx_q;
  logic s1_range_q;
  logic [L2Ways-1:0] s1_walk;
  logic [L2Ways-1:0] s1_mine;
  logic [L2Ways-1:0] s1_in_range;
  logic [L2Ways-1:0] s1_range_need;
  line_addr_t [L2Ways-1:0] s1_line;
  logic [L2Ways-1:0] s2_walk_q;
  logic [L2Ways-1:0] s2_hit_q;
  way_state_t [L2Ways-1:0] s2_state_q;
  logic [L2Ways-1:0] s2_lock_q;
  logic s2_victim_found_q;
  logic [L2WayW-1:0] s2_victim_way_q;
  logic s2_victim_valid_q;

  // Update taken in S2 and applied a cycle later
  logic pend_valid_q;
  logic [L2SetW-1:0] pend_set_q;
  logic [L2WayW-1:0] pend_way_q;
  logic pend_write_state_q;
  way_state_t pend_state_q;
  logic pend_write_valid_q;
  logic pend_line_valid_q;
  logic pend_lock_set_q;
  logic pend_lock_clear_q;
  logic pend_touch_q;
  logic pend_s1_set;

  // Register-file write seen by a read in the same cycle
  logic bypass_valid_q;
  logic [L2SetW-1:0] bypass_set_q;
  logic [L2WayW-1:0] bypass_way_q;
  way_state_t bypass_state_q;

  logic [RowW-1:0] ram_rdata;
  way_state_t [L2Ways-1:0] s1_state;
  logic [L2Ways-1:0] s1_valid_row;
  logic [L2Ways-1:0] s1_lock_row;
  logic [PlruBits-1:0] s1_plru;
  logic [L2Ways-1:0] s1_hit;
  logic [L2Ways-1:0] s1_eligible;
  logic [L2Ways-1:0] s1_free;
  logic s1_victim_found;
  logic [L2WayW-1:0] s1_victim_way;
  logic ram_write;

  // Pending update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
      pend_set_q <= '0;
      pend_way_q <= '0;
      pend_write_state_q <= 1'b0;
      pend_write_valid_q <= 1'b0;
      pend_line_valid_q <= 1'b0;
      pend_lock_set_q <= 1'b0;
      pend_lock_clear_q <= 1'b0;
      pend_touch_q <= 1'b0;
    end else begin
      pend_valid_q <= upd_valid_i;
      if (upd_valid_i) begin
        pend_set_q <= upd_set_i;
        pend_way_q <= upd_way_i;
        pend_write_state_q <= upd_write_state_i;
        pend_write_valid_q <= upd_write_valid_i;
        pend_line_valid_q <= upd_line_valid_i;
        pend_lock_set_q <= upd_lock_set_i;
        pend_lock_clear_q <= upd_lock_clear_i;
        pend_touch_q <= upd_touch_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (upd_valid_i && upd_write_state_i) begin
      pend_state_q <= upd_state_i;
    end
  end

  assign ram_write = pend_valid_q && pend_write_state_q;

  // Per-way register files
  // Each way has its own register file, write enable and write set, so no
  // write mask is needed. A mask decoded from the pending way would drive the
  // mask pins of a whole way's columns from one gate. The set copies load
  // under different ways, so synthesis cannot merge them.
  logic [L2Ways-1:0] way_write_q;
  logic [L2Ways-1:0][L2SetW-1:0] way_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      way_write_q <= '0;
      way_set_q   <= '0;
    end else begin
      for (int unsigned way = 0; way < L2Ways; way++) begin
        way_write_q[way] <= upd_valid_i && upd_write_state_i && upd_way_i == L2WayW'(way);
        if (upd_valid_i && upd_write_state_i && upd_way_i == L2WayW'(way)) begin
          way_set_q[way] <= upd_set_i;
        end
      end
    end
  end

  for (genvar way = 0; way < L2Ways; way++) begin : g_state_ram
    tg_ram_1r1w #(
        .Depth(L2Sets),
        .Width(WayStateW)
    ) u_state_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (lookup_valid_i),
        .raddr_i(lookup_set_i),
        .rdata_o(ram_rdata[way*WayStateW+:WayStateW]),
        .we_i   (way_write_q[way]),
        .waddr_i(way_set_q[way]),
        .wdata_i(pend_state_q),
        .wmask_i('1)
    );
  end

  // S1 forward of the pending update
  assign pend_s1_set = pend_valid_q && pend_set_q == s1_set_q;

  always_comb begin
    s1_valid_row = valid_q[s1_set_q];
    s1_lock_row = lock_q[s1_set_q];
    s1_plru = plru_q[s1_set_q];
    if (pend_s1_set && pend_write_valid_q) begin
      s1_valid_row[pend_way_q] = pend_line_valid_q;
    end
    if (pend_s1_set && pend_lock_set_q) begin
      s1_lock_row[pend_way_q] = 1'b1;
    end else if (pend_s1_set && pend_lock_clear_q) begin
      s1_lock_row[pend_way_q] = 1'b0;
    end
    if (pend_s1_set && pend_touch_q) begin
      s1_plru = plru_touched(s1_plru, pend_way_q);
    end
  end

  // S1 compare with bypass
  always_comb begin
    for (int unsigned way = 0; way < L2Ways; way++) begin
      s1_state[way] = ram_rdata[way*WayStateW+:WayStateW];
      if (bypass_valid_q && bypass_set_q == s1_set_q && bypass_way_q == L2WayW'(way)) begin
        s1_state[way] = bypass_state_q;
      end
      if (pend_s1_set && pend_write_state_q && pend_way_q == L2WayW'(way)) begin
        s1_state[way] = pend_state_q;
      end
      s1_hit[way] = s1_valid_row[way] && (s1_state[way].tag == s1_tag_q);
      // Dirty for the context: its own data, or data of several contexts
      s1_mine[way] = s1_valid_row[way] && s1_state[way].sector_dirty != '0
          && (s1_state[way].owner == s1_ctx_q || s1_state[way].multi);

      // In the range, and dirty for a flush or clean or shared for an invalidation
      s1_line[way] = l2_line_of(s1_state[way].tag, s1_set_q);
      s1_in_range[way] = s1_valid_row[way] && s1_line[way] >= range_base_i
          && s1_line[way] <= range_limit_i;
      s1_range_need[way] = (range_flush_i && s1_mine[way]) || (range_invalidate_i
          && ((s1_state[way].sector_valid & ~s1_state[way].sector_dirty) != '0
          || s1_state[way].sharers != '0));
      s1_walk[way] = s1_range_q ? s1_in_range[way] && s1_range_need[way] : s1_mine[way];
    end
  end

  // S1 victim: a free way first, then the pseudo-LRU way among unlocked ways
  assign s1_eligible = s1_way_mask_q & ~s1_lock_row;
  assign s1_free = s1_eligible & ~s1_valid_row;

  always_comb begin
    logic [L2Ways-1:0] below;
    logic [PlruBits-1:0] plru;
    int unsigned node;
    int unsigned span;
    int unsigned base;
    logic left_ok;
    logic right_ok;
    left_ok = 1'b0;
    right_ok = 1'b0;
    s1_victim_found = (s1_eligible != '0);
    s1_victim_way = '0;
    plru = s1_plru;
    node = 0;
    base = 0;
    span = L2Ways;
    below = '0;
    if (s1_free != '0) begin
      for (int way = L2Ways - 1; way >= 0; way--) begin
        if (s1_free[way]) begin
          s1_victim_way = L2WayW'(way);
        end
      end
    end else begin
      // Walk the tree; a node bit of 1 points right, and a side with no
      // eligible way is never taken
      for (int unsigned level = 0; level < L2WayW; level++) begin
        span = span >> 1;
        below = s1_eligible >> base;
        left_ok = |(below & ((L2Ways'(1) << span) - 1'b1));
        below = s1_eligible >> (base + span);
        right_ok = |(below & ((L2Ways'(1) << span) - 1'b1));
        if ((plru[node] && right_ok) || !left_ok) begin
          base = base + span;
          node = 2 * node + 2;
        end else begin
          node = 2 * node + 1;
        end
      end
      s1_victim_way = L2WayW'(base);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_set_q <= '0;
      s1_tag_q <= '0;
      s1_way_mask_q <= '0;
      s1_ctx_q <= '0;
      s1_range_q <= 1'b0;
      s2_hit_q <= '0;
      s2_walk_q <= '0;
      s2_lock_q <= '0;
      s2_victim_found_q <= 1'b0;
      s2_victim_way_q <= '0;
      s2_victim_valid_q <= 1'b0;
      bypass_valid_q <= 1'b0;
      bypass_set_q <= '0;
      bypass_way_q <= '0;
    end else begin
      s1_valid_q <= lookup_valid_i;
      if (lookup_valid_i) begin
        s1_set_q <= lookup_set_i;
        s1_tag_q <= lookup_tag_i;
        s1_way_mask_q <= lookup_way_mask_i;
        s1_ctx_q <= lookup_ctx_i;
        s1_range_q <= lookup_range_i;
      end
      if (s1_valid_q) begin
        s2_hit_q <= s1_hit;
        s2_walk_q <= s1_walk;
        s2_lock_q <= s1_lock_row;
        s2_victim_found_q <= s1_victim_found;
        s2_victim_way_q <= s1_victim_way;
        s2_victim_valid_q <= s1_valid_row[s1_victim_way];
      end
      bypass_valid_q <= ram_write;
      if (ram_write) begin
        bypass_set_q <= pend_set_q;
        bypass_way_q <= pend_way_q;
      end
    end
  end

  // Datapath registers need no reset
  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_state_q <= s1_state;
    end
    if (ram_write) begin
      bypass_state_q <= pend_state_q;
    end
  end

  // S2 outputs
  always_comb begin
    hit_way_o = '0;
    for (int unsigned way = 0; way < L2Ways; way++) begin
      if (s2_hit_q[way]) begin
        hit_way_o = L2WayW'(way);
      end
    end
  end

  assign hit_o = |s2_hit_q;
  assign hit_state_o = s2_state_q[hit_way_o];
  assign hit_locked_o = s2_lock_q[hit_way_o];
  assign victim_found_o = s2_victim_found_q;
  assign victim_way_o = s2_victim_way_q;
  assign victim_valid_o = s2_victim_valid_q;
  assign victim_state_o = s2_state_q[s2_victim_way_q];

  always_comb begin
    walk_way_o = '0;
    for (int way = L2Ways - 1; way >= 0; way--) begin
      if (s2_walk_q[way] && !s2_lock_q[way]) begin
        walk_way_o = L2WayW'(way);
      end
    end
  end

  assign walk_any_o   = |s2_walk_q;
  assign walk_found_o = |(s2_walk_q & ~s2_lock_q);
  assign walk_more_o  = (s2_walk_q & (s2_walk_q - 1'b1)) != '0;
  assign walk_state_o = s2_state_q[walk_way_o];

  // Valid, lock and pseudo-LRU updates, a cycle after S2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      lock_q  <= '0;
      plru_q  <= '0;
    end else if (pend_valid_q) begin
      // Per-set enables keep the row read-back off a set mux
      for (int unsigned set = 0; set < L2Sets; set++) begin
        if (pend_set_q == L2SetW'(set)) begin
          if (pend_write_valid_q) begin
            valid_q[set][pend_way_q] <= pend_line_valid_q;
          end
          if (pend_lock_set_q) begin
            lock_q[set][pend_way_q] <= 1'b1;
          end else if (pend_lock_clear_q) begin
            lock_q[set][pend_way_q] <= 1'b0;
          end
          if (pend_touch_q) begin
            plru_q[set] <= plru_touched(plru_q[set], pend_way_q);
          end
        end
      end
    end
  end

  // Point every node on the path away from the accessed way
  function automatic logic [PlruBits-1:0] plru_touched(logic [PlruBits-1:0] plru,
                                                       logic [L2WayW-1:0] way);
    logic [PlruBits-1:0] result;
    int unsigned node;
    result = plru;
    node   = 0;
    for (int unsigned level = 0; level < L2WayW; level++) begin
      logic go_right;
      go_right = way[L2WayW-1-level];
      result[node] = !go_right;
      node = go_right ? 2 * node + 2 : 2 * node + 1;
    end
    return result;
  endfunction

  `TG_ASSERT_ONEHOT0(L2TagHitOneHot, s2_hit_q)
  `TG_ASSERT(L2TagLockOnlyValid, upd_valid_i && upd_lock_set_i |-> !upd_lock_clear_i)
  `TG_ASSERT_KNOWN(L2TagLookupKnown, lookup_valid_i)
  `TG_ASSERT_KNOWN(L2TagUpdateKnown, upd_valid_i)
  `TG_ASSERT_ONEHOT0(L2TagWayWriteOneHot, way_write_q)
  `TG_ASSERT(L2TagWayWriteMatches, (way_write_q != '0) == ram_write)
  `TG_ASSERT(L2TagWaySetMatches, !ram_write || way_set_q[pend_way_q] == pend_set_q)
  `TG_ASSERT(L2TagPendLockOnlyValid, pend_valid_q && pend_lock_set_q |-> !pend_lock_clear_q)

endmodule
