// Per-context byte, release and stall counters. Events from every CU and port are
// summed per context over two pipeline stages before they reach the 48-bit
// counters, because several CUs can report releases of one context in the
// same cycle.
module tg_csr_stats
  import tg_pkg::*;
#(
    parameter int unsigned NumCu   = 16,
    parameter int unsigned NumPort = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input rel_evt_t  [  NumCu-1:0] rel_evt_i,
    input bw_evt_t   [NumPort-1:0] bw_evt_i,
    input logic      [ NumCtx-1:0] clear_i,
    input ctx_mask_t               stall_i,

    output logic [NumCtx-1:0][CounterW-1:0] rd_bytes_o,
    output logic [NumCtx-1:0][CounterW-1:0] wr_bytes_o,
    output logic [NumCtx-1:0][CounterW-1:0] releases_o,
    output logic [NumCtx-1:0][CounterW-1:0] lat_total_o,
    output logic [NumCtx-1:0][CounterW-1:0] lat_max_o,
    output logic [NumCtx-1:0][CounterW-1:0] stalls_o
);
  `include "tg_assert.svh"

  localparam int unsigned LatW = 24;
  localparam int unsigned GroupSize = 4;
  localparam int unsigned NumGroup = 4;
  localparam int unsigned CountW = $clog2(NumCuMax + 1);
  localparam int unsigned SumW = LatW + $clog2(NumCuMax);
  localparam int unsigned BytesW = 8 + $clog2(NumPort + 1);

  typedef struct packed {
    logic [CountW-1:0] count;
    logic [SumW-1:0]   sum;
    logic [LatW-1:0]   max;
  } part_t;

  function automatic part_t merge(part_t a, part_t b);
    part_t result;
    result.count = a.count + b.count;
    result.sum   = a.sum + b.sum;
    result.max   = (a.max > b.max) ? a.max : b.max;
    return result;
  endfunction

  rel_evt_t [NumCuMax-1:0] rel_q;
  part_t [NumCtx-1:0][NumGroup-1:0] group_d;
  part_t [NumCtx-1:0][NumGroup-1:0] group_q;
  part_t [NumCtx-1:0] total_q;
  logic [NumCtx-1:0] clear_q;
  bw_evt_t [NumPort-1:0] bw_q;
  logic [NumCtx-1:0][BytesW-1:0] rd_add_d, wr_add_d;
  logic [NumCtx-1:0][BytesW-1:0] rd_add_q, wr_add_q;

  logic [NumCtx-1:0][CounterW-1:0] rd_bytes_q, wr_bytes_q, releases_q, lat_total_q;
  logic [NumCtx-1:0][LatW-1:0] lat_max_q;
  ctx_mask_t stall_q;
  logic [NumCtx-1:0][CounterW-1:0] stalls_q;

  // Events are registered on arrival
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_q   <= '0;
      bw_q    <= '0;
      stall_q <= '0;
    end else begin
      stall_q <= stall_i & ~clear_i;
      rel_q   <= '0;
      for (int cu = 0; cu < NumCu; cu++) begin
        rel_q[cu] <= rel_evt_i[cu];
      end
      bw_q <= bw_evt_i;
    end
  end

  // Releases: each group of four CUs, then the four groups, as balanced trees
  part_t [NumCtx-1:0][NumCuMax-1:0] leaf;

  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_leaf
    for (genvar cu = 0; cu < NumCuMax; cu++) begin : g_cu
      assign leaf[ctx][cu] = (rel_q[cu].valid && rel_q[cu].ctx == ctx_t'(ctx))
          ? '{count: CountW'(1), sum: SumW'(rel_q[cu].latency), max: rel_q[cu].latency} : '0;
    end
    for (genvar group = 0; group < NumGroup; group++) begin : g_group
      assign group_d[ctx][group] = merge(
          merge(leaf[ctx][group*GroupSize+0], leaf[ctx][group*GroupSize+1]),
          merge(leaf[ctx][group*GroupSize+2], leaf[ctx][group*GroupSize+3])
      );
    end
  end

  // A clear drops the group sums of the events registered with it one stage
  // later, so the APB decode does not reach the adder trees
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q <= '0;
      clear_q <= '0;
      total_q <= '0;
    end else begin
      group_q <= group_d;
      clear_q <= clear_i;
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        total_q[ctx] <= (clear_i[ctx] || clear_q[ctx]) ? '0 : merge(
            merge(group_q[ctx][0], group_q[ctx][1]), merge(group_q[ctx][2], group_q[ctx][3])
        );
      end
    end
  end

  // Bytes per context over all ports
  always_comb begin
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      logic [BytesW-1:0] rd_acc, wr_acc;
      rd_acc = '0;
      wr_acc = '0;
      for (int port = 0; port < NumPort; port++) begin
        if (bw_q[port].valid && bw_q[port].ctx == ctx_t'(ctx) && !clear_i[ctx]) begin
          if (bw_q[port].write) begin
            wr_acc = wr_acc + BytesW'(bw_q[port].bytes);
          end else begin
            rd_acc = rd_acc + BytesW'(bw_q[port].bytes);
          end
        end
      end
      rd_add_d[ctx] = rd_acc;
      wr_add_d[ctx] = wr_acc;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_add_q <= '0;
      wr_add_q <= '0;
    end else begin
      rd_add_q <= rd_add_d;
      wr_add_q <= wr_add_d;
    end
  end

  // Counters wrap at 2^48; the maximum latency cannot exceed 24 bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bytes_q  <= '0;
      wr_bytes_q  <= '0;
      releases_q  <= '0;
      lat_total_q <= '0;
      lat_max_q   <= '0;
      stalls_q    <= '0;
    end else begin
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        if (clear_i[ctx]) begin
          rd_bytes_q[ctx]  <= '0;
          wr_bytes_q[ctx]  <= '0;
          releases_q[ctx]  <= '0;
          lat_total_q[ctx] <= '0;
          lat_max_q[ctx]   <= '0;
          stalls_q[ctx]    <= '0;
        end else begin
          stalls_q[ctx]    <= stalls_q[ctx] + CounterW'(stall_q[ctx]);
          rd_bytes_q[ctx]  <= rd_bytes_q[ctx] + CounterW'(rd_add_q[ctx]);
          wr_bytes_q[ctx]  <= wr_bytes_q[ctx] + CounterW'(wr_add_q[ctx]);
          releases_q[ctx]  <= releases_q[ctx] + CounterW'(total_q[ctx].count);
          lat_total_q[ctx] <= lat_total_q[ctx] + CounterW'(total_q[ctx].sum);
          if (total_q[ctx].max > lat_max_q[ctx]) begin
            lat_max_q[ctx] <= total_q[ctx].max;
          end
        end
      end
    end
  end

  always_comb begin
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      rd_bytes_o[ctx]  = rd_bytes_q[ctx];
      wr_bytes_o[ctx]  = wr_bytes_q[ctx];
      releases_o[ctx]  = releases_q[ctx];
      lat_total_o[ctx] = lat_total_q[ctx];
      lat_max_o[ctx]   = CounterW'(lat_max_q[ctx]);
      stalls_o[ctx]    = stalls_q[ctx];
    end
  end

`ifndef SYNTHESIS
  // Reference with the clear applied at the leaves
  part_t [NumCtx-1:0][NumGroup-1:0] ref_group_q;
  part_t [NumCtx-1:0] ref_total_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_group_q <= '0;
      ref_total_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        ref_group_q[ctx] <= clear_i[ctx] ? '0 : group_d[ctx];
        ref_total_q[ctx] <= clear_i[ctx] ? '0 : merge(
            merge(ref_group_q[ctx][0], ref_group_q[ctx][1]),
            merge(ref_group_q[ctx][2], ref_group_q[ctx][3])
        );
      end
    end
  end
  `TG_ASSERT(StatsTotalMatchesLeafClear, total_q == ref_total_q)
`endif

  for (genvar cu = 0; cu < NumCu; cu++) begin : g_rel_known
    `TG_ASSERT_KNOWN(RelEvtValidKnown, rel_evt_i[cu].valid)
  end
  for (genvar port = 0; port < NumPort; port++) begin : g_bw_known
    `TG_ASSERT_KNOWN(BwEvtValidKnown, bw_evt_i[port].valid)
  end

endmodule
