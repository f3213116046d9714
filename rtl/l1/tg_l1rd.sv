// Read cache of one L1: 4 ways of 64 sets, data in four 32-byte banks.
// Requests read the tag macro, then only the banks they need; a fill install
// takes a request slot to write tags and banks. Probes and write-through starts
// look up their own copies of the tags, so each clears a valid bit without
// touching the request port, and the invalidation queue drains one probe per
// cycle.
module tg_l1rd
  import tg_pkg::*;
  import tg_l1_pkg::*;
#(
    parameter int unsigned NumSlice = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Tag lookup, data in the next cycle
    input  logic                 tag_read_i,
    input  l1_set_t              tag_read_set_i,
    output l1_tag_t [L1Ways-1:0] tag_rdata_o,
    input  l1_set_t              valid_set_i,
    output logic    [L1Ways-1:0] valid_ways_o,

    // Fill install
    input  logic       install_i,
    input  line_addr_t install_line_i,
    output l1_way_t    install_way_o,

    // Bank access, data in the next cycle
    input  logic       [ L1Banks-1:0] bank_read_i,
    input  logic                      bank_write_i,
    input  logic       [BankRowW-1:0] bank_row_i,
    input  line_data_t                bank_wdata_i,
    output line_data_t                bank_rdata_o,

    // Invalidation by an atomic
    input logic    clear_i,
    // Whole-cache invalidation; an install in the same cycle is dropped too
    input logic    clear_all_i,
    input l1_set_t clear_set_i,
    input l1_way_t clear_way_i,

    // Probes
    input  logic                      probe_valid_i,
    input  probe_t                    probe_i,
    output logic       [NumSlice-1:0] probe_credit_o,
    output logic                      probe_cam_valid_o,
    output line_addr_t                probe_cam_line_o,
    output logic                      probe_apply_o,

    output logic [InvCountW-1:0] inv_enq_count_o,
    output logic [InvCountW-1:0] inv_deq_count_o,
    output logic [ AcqWaitW-1:0] inv_pending_o,

    // Write-through starts
    input  logic       wt_start_valid_i,
    input  line_addr_t wt_start_line_i,
    output logic       wt_cam_valid_o,
    output line_addr_t wt_cam_line_o
);
  `include "tg_assert.svh"

  localparam int unsigned InvDepth = NumSlice * InvPlacesPerSlice;
  localparam int unsigned CopyW = L1Ways * L1TagW;

  function automatic l1_tag_t tag_of(line_addr_t line);
    // verilator lint_off UNUSEDSIGNAL
    // The set bits are not part of the tag.
    line_addr_t unused_set;
    // verilator lint_on UNUSEDSIGNAL
    unused_set = line;
    return line[LineAddrW-1:L1SetW];
  endfunction

  logic [L1Sets-1:0][L1Ways-1:0] valid_q, valid_d;
  logic [L1Sets-1:0][L1WayW-1:0] victim_q;

  // Victim: first invalid way, else the set's round-robin pointer
  always_comb begin
    l1_set_t set;
    set = l1_set_of(install_line_i);
    install_way_o = victim_q[set];
    for (int way = L1Ways - 1; way >= 0; way--) begin
      if (!valid_q[set][way]) install_way_o = l1_way_t'(way);
    end
  end

  assign valid_ways_o = valid_q[valid_set_i];

  // Tags for requests and installs, one macro per way
  for (genvar way = 0; way < L1Ways; way++) begin : g_tag
    logic install_here;
    assign install_here = install_i && install_way_o == l1_way_t'(way);
    tg_ram_sp #(
        .Depth(L1Sets),
        .Width(L1TagW)
    ) u_tag (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (tag_read_i || install_here),
        .we_i   (install_here),
        .addr_i (install_i ? l1_set_of(install_line_i) : tag_read_set_i),
        .wdata_i(tag_of(install_line_i)),
        .rdata_o(tag_rdata_o[way])
    );
  end

  // Data banks
  for (genvar bank = 0; bank < L1Banks; bank++) begin : g_bank
    tg_ram_sp #(
        .Depth(BankRows),
        .Width(BankBits)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (bank_read_i[bank] || bank_write_i),
        .we_i   (bank_write_i),
        .addr_i (bank_row_i),
        .wdata_i(bank_wdata_i[bank*BankBits+:BankBits]),
        .rdata_o(bank_rdata_o[bank*BankBits+:BankBits])
    );
  end

  // Tag copies for probes and for write-through starts. An install is written
  // into the copies one cycle late, from registers, because choosing the way
  // and spreading it over the write data did not fit in the install cycle.
  logic last_install_q, prev_install_q;
  line_addr_t last_line_q, prev_line_q;
  l1_way_t last_way_q, prev_way_q;
  logic [CopyW-1:0] copy_wmask_q;
  logic [CopyW-1:0] probe_copy, wt_copy;
  logic q1_valid_q, q2_valid_q;
  probe_t q1_q, q2_q;

  // One mask flop per bit, kept apart in synthesis, because a macro pin loads
  // a net like ten gates and one flop per way would drive seventy of them.
  for (genvar bit_index = 0; bit_index < CopyW; bit_index++) begin : g_copy_mask
    (* keep *)
    always_ff @(posedge clk_i) begin
      copy_wmask_q[bit_index] <= install_way_o == l1_way_t'(bit_index / L1TagW);
    end
  end

  tg_ram_1r1w #(
      .Depth(L1Sets),
      .Width(CopyW)
  ) u_probe_copy (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (q1_valid_q),
      .raddr_i(l1_set_of(q1_q.line)),
      .rdata_o(probe_copy),
      .we_i   (last_install_q),
      .waddr_i(l1_set_of(last_line_q)),
      .wdata_i({L1Ways{tag_of(last_line_q)}}),
      .wmask_i(copy_wmask_q)
  );

  tg_ram_1r1w #(
      .Depth(L1Sets),
      .Width(CopyW)
  ) u_wt_copy (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (wt_start_valid_i),
      .raddr_i(l1_set_of(wt_start_line_i)),
      .rdata_o(wt_copy),
      .we_i   (last_install_q),
      .waddr_i(l1_set_of(last_line_q)),
      .wdata_i({L1Ways{tag_of(last_line_q)}}),
      .wmask_i(copy_wmask_q)
  );

  // Invalidation queue
  logic inv_valid, inv_ready;
  logic [$clog2(InvDepth+1)-1:0] inv_count;
  probe_t inv_head;

  tg_fifo #(
      .Depth(InvDepth),
      .T    (probe_t)
  ) u_inv_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (probe_valid_i),
      .in_ready_o (inv_ready),
      .in_data_i  (probe_i),
      .out_valid_o(inv_valid),
      .out_ready_i(1'b1),
      .out_data_o (inv_head),
      .count_o    (inv_count)
  );

  // Probe and write-through lookups. A copy row read in the cycle of an
  // install or in the cycle after it lacks that install. The row is corrected
  // for the install of the cycle before the lookup's compare (prev), and the
  // install of the compare's own cycle (last) is checked on its own.
  logic w1_valid_q;
  line_addr_t w1_line_q;
  logic [L1Ways-1:0] probe_hit, wt_hit;
  logic probe_last_hit, wt_last_hit;

  function automatic logic [L1Ways-1:0] copy_hits(logic [CopyW-1:0] row, line_addr_t line,
                                                  logic prev_install, line_addr_t prev_line,
                                                  l1_way_t prev_way);
    logic [L1Ways-1:0] hits;
    for (int unsigned way = 0; way < L1Ways; way++) begin
      if (prev_install && l1_set_of(prev_line) == l1_set_of(line) && prev_way == l1_way_t'(way)) begin
        hits[way] = prev_line == line;
      end else begin
        hits[way] = row[way*L1TagW+:L1TagW] == tag_of(line);
      end
    end
    return hits;
  endfunction

  always_comb begin
    probe_hit = copy_hits(probe_copy, q2_q.line, prev_install_q, prev_line_q, prev_way_q);
    wt_hit = copy_hits(wt_copy, w1_line_q, prev_install_q, prev_line_q, prev_way_q);
    probe_last_hit = last_install_q && last_line_q == q2_q.line;
    wt_last_hit = last_install_q && last_line_q == w1_line_q;
  end

  always_comb begin
    valid_d = valid_q;
    if (q2_valid_q) begin
      valid_d[l1_set_of(q2_q.line)] &= ~probe_hit;
      if (probe_last_hit) valid_d[l1_set_of(last_line_q)][last_way_q] = 1'b0;
    end
    if (w1_valid_q) begin
      valid_d[l1_set_of(w1_line_q)] &= ~wt_hit;
      if (wt_last_hit) valid_d[l1_set_of(last_line_q)][last_way_q] = 1'b0;
    end
    if (clear_i) valid_d[clear_set_i][clear_way_i] = 1'b0;
    // An install into a way cleared in the same cycle replaces the old line
    if (install_i) valid_d[l1_set_of(install_line_i)][install_way_o] = 1'b1;
    if (clear_all_i) valid_d = '0;
  end

  logic [InvCountW-1:0] enq_q, deq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      victim_q <= '0;
      q1_valid_q <= 1'b0;
      q2_valid_q <= 1'b0;
      w1_valid_q <= 1'b0;
      last_install_q <= 1'b0;
      prev_install_q <= 1'b0;
      enq_q <= '0;
      deq_q <= '0;
      probe_credit_o <= '0;
    end else begin
      valid_q <= valid_d;
      if (install_i) victim_q[l1_set_of(install_line_i)] <= install_way_o + 1'b1;
      q1_valid_q <= inv_valid;
      q2_valid_q <= q1_valid_q;
      w1_valid_q <= wt_start_valid_i;
      last_install_q <= install_i;
      prev_install_q <= last_install_q;
      enq_q <= enq_q + InvCountW'(probe_valid_i);
      deq_q <= deq_q + InvCountW'(q2_valid_q);
      probe_credit_o <= '0;
      if (q2_valid_q) probe_credit_o[q2_q.slice[$clog2(NumSlice)-1:0]] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (inv_valid) q1_q <= inv_head;
    if (q1_valid_q) q2_q <= q1_q;
    if (wt_start_valid_i) w1_line_q <= wt_start_line_i;
    if (install_i) begin
      last_line_q <= install_line_i;
      last_way_q  <= install_way_o;
    end
    if (last_install_q) begin
      prev_line_q <= last_line_q;
      prev_way_q  <= last_way_q;
    end
  end

  assign probe_cam_valid_o = q1_valid_q;
  assign probe_cam_line_o = q1_q.line;
  assign probe_apply_o = q2_valid_q;
  assign wt_cam_valid_o = wt_start_valid_i;
  assign wt_cam_line_o = wt_start_line_i;
  assign inv_enq_count_o = enq_q;
  assign inv_deq_count_o = deq_q;
  assign inv_pending_o = AcqWaitW'(enq_q - deq_q) + AcqWaitW'(probe_valid_i);

  `TG_ASSERT(RdProbeHasPlace, probe_valid_i |-> inv_ready)
  `TG_ASSERT(RdQueueBounded, inv_count <= ($clog2(InvDepth + 1))'(InvDepth))
  `TG_ASSERT(RdProbeSliceInRange, probe_valid_i |-> int'(probe_i.slice) < NumSlice)
  `TG_ASSERT(RdProbesBounded, AcqWaitW'(enq_q - deq_q) <= AcqWaitW'(InvDepth))
  `TG_ASSERT(RdTagPortOneUser, !(tag_read_i && install_i))
  `TG_ASSERT(RdBankPortOneUser, !(bank_write_i && bank_read_i != '0))
  // A probed line is gone from the read cache once the probe is applied
  `TG_ASSERT(RdProbeCleared, q2_valid_q && !install_i |=> (valid_q[l1_set_of($past(q2_q.line)
                             )] & $past(probe_hit)) == '0)
  `TG_ASSERT(RdWtCleared, w1_valid_q && !install_i |=> (valid_q[l1_set_of($past(w1_line_q)
                          )] & $past(wt_hit)) == '0)
  `TG_ASSERT_KNOWN(RdCreditKnown, probe_credit_o)
  // The copies take the install of the cycle before, in its own way only
  `TG_ASSERT(RdCopyMaskWay, last_install_q |-> copy_wmask_q[last_way_q*L1TagW] &&
                            $countones(copy_wmask_q) == L1TagW)

endmodule
