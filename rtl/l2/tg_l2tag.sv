// L2 slice tag array, tag compare and victim choice
//
// The per-way state (tag, sector masks, dirty owner, sharers) of all 16 ways
// of a set is read from a register file in one cycle; valid and lock bits and
// the tree pseudo-LRU bits live in flops. A lookup presented in S0 is
// compared in S1, where the victim is also chosen among the unlocked ways of
// the context's way mask, and both results come out of registers in S2. The
// update port writes one way in S2; a read of the same set in that cycle is
// served by a bypass because the register file returns the old contents.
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

  // Write seen by a read in the same cycle
  logic bypass_valid_q;
  logic [L2SetW-1:0] bypass_set_q;
  logic [L2WayW-1:0] bypass_way_q;
  way_state_t bypass_state_q;

  logic [RowW-1:0] ram_rdata;
  logic [RowW-1:0] ram_wdata;
  logic [RowW-1:0] ram_wmask;
  way_state_t [L2Ways-1:0] s1_state;
  logic [L2Ways-1:0] s1_hit;
  logic [L2Ways-1:0] s1_eligible;
  logic [L2Ways-1:0] s1_free;
  logic s1_victim_found;
  logic [L2WayW-1:0] s1_victim_way;
  logic ram_write;

  assign ram_write = upd_valid_i && upd_write_state_i;

  always_comb begin
    ram_wdata = '0;
    ram_wmask = '0;
    for (int unsigned way = 0; way < L2Ways; way++) begin
      ram_wdata[way*WayStateW+:WayStateW] = upd_state_i;
      if (upd_way_i == L2WayW'(way)) begin
        ram_wmask[way*WayStateW+:WayStateW] = '1;
      end
    end
  end

  tg_ram_1r1w #(
      .Depth(L2Sets),
      .Width(RowW)
  ) u_state_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (lookup_valid_i),
      .raddr_i(lookup_set_i),
      .rdata_o(ram_rdata),
      .we_i   (ram_write),
      .waddr_i(upd_set_i),
      .wdata_i(ram_wdata),
      .wmask_i(ram_wmask)
  );

  // S1 compare with bypass
  always_comb begin
    for (int unsigned way = 0; way < L2Ways; way++) begin
      s1_state[way] = ram_rdata[way*WayStateW+:WayStateW];
      if (bypass_valid_q && bypass_set_q == s1_set_q && bypass_way_q == L2WayW'(way)) begin
        s1_state[way] = bypass_state_q;
      end
      s1_hit[way] = valid_q[s1_set_q][way] && (s1_state[way].tag == s1_tag_q);
      // Dirty for the context: its own data, or data of several contexts
      s1_mine[way] = valid_q[s1_set_q][way] && s1_state[way].sector_dirty != '0
          && (s1_state[way].owner == s1_ctx_q || s1_state[way].multi);

      // In the range, and dirty for a flush or clean or shared for an invalidation
      s1_line[way] = l2_line_of(s1_state[way].tag, s1_set_q);
      s1_in_range[way] = valid_q[s1_set_q][way] && s1_line[way] >= range_base_i
          && s1_line[way] <= range_limit_i;
      s1_range_need[way] = (range_flush_i && s1_mine[way]) || (range_invalidate_i
          && ((s1_state[way].sector_valid & ~s1_state[way].sector_dirty) != '0
          || s1_state[way].sharers != '0));
      s1_walk[way] = s1_range_q ? s1_in_range[way] && s1_range_need[way] : s1_mine[way];
    end
  end

  // S1 victim: a free way first, then the pseudo-LRU way among unlocked ways
  assign s1_eligible = s1_way_mask_q & ~lock_q[s1_set_q];
  assign s1_free = s1_eligible & ~valid_q[s1_set_q];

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
    plru = plru_q[s1_set_q];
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
        s2_lock_q <= lock_q[s1_set_q];
        s2_victim_found_q <= s1_victim_found;
        s2_victim_way_q <= s1_victim_way;
        s2_victim_valid_q <= valid_q[s1_set_q][s1_victim_way];
      end
      bypass_valid_q <= ram_write;
      if (ram_write) begin
        bypass_set_q <= upd_set_i;
        bypass_way_q <= upd_way_i;
      end
    end
  end

  // Datapath registers need no reset
  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_state_q <= s1_state;
    end
    if (ram_write) begin
      bypass_state_q <= upd_state_i;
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

  // Valid, lock and pseudo-LRU updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      lock_q  <= '0;
      plru_q  <= '0;
    end else if (upd_valid_i) begin
      if (upd_write_valid_i) begin
        valid_q[upd_set_i][upd_way_i] <= upd_line_valid_i;
      end
      if (upd_lock_set_i) begin
        lock_q[upd_set_i][upd_way_i] <= 1'b1;
      end else if (upd_lock_clear_i) begin
        lock_q[upd_set_i][upd_way_i] <= 1'b0;
      end
      if (upd_touch_i) begin
        plru_q[upd_set_i] <= plru_touched(plru_q[upd_set_i], upd_way_i);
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

endmodule
