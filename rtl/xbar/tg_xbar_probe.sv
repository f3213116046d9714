// Probe network from the slices to the L1 invalidation queues
//
// Each slice works on one probe at a time, with one more waiting, and keeps a mask of the
// CUs that still have to get it. Every CU takes at most one probe per cycle, chosen by
// round-robin among the slices that hold a credit for it. The slice gets its done pulse in
// the cycle the last copy is presented to its L1, which always takes it.
module tg_xbar_probe
  import tg_pkg::*;
#(
    parameter int unsigned NumCu = 16,
    parameter int unsigned NumSlice = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Slice side
    input  logic       [NumSlice-1:0] sl_valid_i,
    input  probe_req_t [NumSlice-1:0] sl_probe_i,
    output logic       [NumSlice-1:0] sl_ready_o,
    output logic       [NumSlice-1:0] sl_done_o,
    output probe_id_t  [NumSlice-1:0] sl_done_id_o,

    // L1 side
    output logic   [NumCu-1:0]               l1_valid_o,
    output probe_t [NumCu-1:0]               l1_probe_o,
    input  logic   [NumCu-1:0][NumSlice-1:0] l1_credit_i
);
  `include "tg_assert.svh"

  localparam int unsigned SliceW = (NumSlice > 1) ? $clog2(NumSlice) : 1;
  localparam int unsigned InDepth = 2;
  localparam int unsigned CreditW = $clog2(InvPlacesPerSlice + 1);

  logic active_q;

  // Probe in progress per slice
  logic [NumSlice-1:0] busy_q;
  probe_req_t [NumSlice-1:0] probe_q;
  logic [NumSlice-1:0][NumCu-1:0] pending_q;
  logic [NumSlice-1:0][NumCu-1:0] delivered;
  logic [NumSlice-1:0] complete;
  logic [NumSlice-1:0] done_q;
  probe_id_t [NumSlice-1:0] done_id_q;

  // Delivery per CU
  logic [NumCu-1:0][NumSlice-1:0][CreditW-1:0] credit_q;
  logic [NumCu-1:0][NumSlice-1:0] want;
  logic [NumCu-1:0][NumSlice-1:0] grant;
  logic [NumCu-1:0][SliceW-1:0] pick;
  logic [NumCu-1:0] pick_valid;
  logic [NumCu-1:0] out_valid_q;
  probe_t [NumCu-1:0] out_probe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Slice side
  for (genvar slice = 0; slice < NumSlice; slice++) begin : g_slice
    logic in_ready;
    logic head_valid;
    logic load;
    probe_req_t head;
    logic [NumCu-1:0] targets;

    tg_fifo #(
        .Depth(InDepth),
        .T    (probe_req_t)
    ) u_in_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (sl_valid_i[slice] && active_q),
        .in_ready_o (in_ready),
        .in_data_i  (sl_probe_i[slice]),
        .out_valid_o(head_valid),
        .out_ready_i(load),
        .out_data_o (head),
        // verilator lint_off PINCONNECTEMPTY
        .count_o    ()                                // ready comes from the FIFO itself
        // verilator lint_on PINCONNECTEMPTY
    );

    assign sl_ready_o[slice] = active_q && in_ready;

    // Sharer groups minus the writer
    for (genvar cu = 0; cu < NumCu; cu++) begin : g_target
      assign targets[cu] = head.groups[group_of(
          cu_id_t'(cu)
      )] && !(head.skip_valid && (head.skip_cu == cu_id_t'(cu)));
    end

    for (genvar cu = 0; cu < NumCu; cu++) begin : g_delivered
      assign delivered[slice][cu] = grant[cu][slice];
    end

    assign complete[slice] = busy_q[slice] && ((pending_q[slice] & ~delivered[slice]) == '0);
    assign load = head_valid && (!busy_q[slice] || complete[slice]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_q[slice] <= 1'b0;
        pending_q[slice] <= '0;
        done_q[slice] <= 1'b0;
        done_id_q[slice] <= '0;
      end else begin
        done_q[slice] <= complete[slice];
        if (complete[slice]) begin
          done_id_q[slice] <= probe_q[slice].id;
        end
        if (load) begin
          busy_q[slice] <= 1'b1;
          pending_q[slice] <= targets;
        end else begin
          busy_q[slice] <= busy_q[slice] && !complete[slice];
          pending_q[slice] <= pending_q[slice] & ~delivered[slice];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (load) begin
        probe_q[slice] <= head;
      end
    end

    assign sl_done_o[slice] = done_q[slice];
    assign sl_done_id_o[slice] = done_id_q[slice];
  end

  // CU side
  for (genvar cu = 0; cu < NumCu; cu++) begin : g_cu
    for (genvar slice = 0; slice < NumSlice; slice++) begin : g_want
      assign want[cu][slice] = busy_q[slice] && pending_q[slice][cu] && (credit_q[cu][slice] != '0);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          credit_q[cu][slice] <= CreditW'(InvPlacesPerSlice);
        end else begin
          credit_q[cu][slice] <= credit_q[cu][slice] + CreditW'(l1_credit_i[cu][slice]) -
              CreditW'(grant[cu][slice]);
        end
      end
    end

    // Fair among slices
    tg_rr_arb #(
        .N(NumSlice)
    ) u_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (want[cu]),
        .take_i     (pick_valid[cu]),
        .grant_o    (grant[cu]),
        .grant_idx_o(pick[cu]),
        .valid_o    (pick_valid[cu])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_valid_q[cu] <= 1'b0;
      end else begin
        out_valid_q[cu] <= pick_valid[cu];
      end
    end

    always_ff @(posedge clk_i) begin
      if (pick_valid[cu]) begin
        out_probe_q[cu].line  <= probe_q[pick[cu]].line;
        out_probe_q[cu].slice <= slice_id_t'(pick[cu]);
      end
    end

    assign l1_valid_o[cu] = out_valid_q[cu];
    assign l1_probe_o[cu] = out_probe_q[cu];
  end

  // Assertions
  for (genvar slice = 0; slice < NumSlice; slice++) begin : g_slice_check
    `TG_ASSERT_STABLE(ProbeSliceStable, sl_valid_i[slice], sl_ready_o[slice], sl_probe_i[slice])
    `TG_ASSERT(ProbeDoneOnlyWhenDelivered,
               complete[slice] |-> (pending_q[slice] & ~delivered[slice]) == '0)
    `TG_ASSERT(ProbeDeliverOnlyPending, (delivered[slice] & ~pending_q[slice]) == '0)
    `TG_ASSERT(ProbeIdleHasNoTargets, !busy_q[slice] |-> pending_q[slice] == '0)
    `TG_ASSERT_KNOWN(ProbeReadyKnown, sl_ready_o[slice])
    `TG_ASSERT_KNOWN(ProbeDoneKnown, sl_done_o[slice])
  end

  for (genvar cu = 0; cu < NumCu; cu++) begin : g_cu_check
    `TG_ASSERT_ONEHOT0(ProbeOnePerCu, grant[cu])
    `TG_ASSERT_KNOWN(ProbeValidKnown, l1_valid_o[cu])
    for (genvar slice = 0; slice < NumSlice; slice++) begin : g_credit_check
      `TG_ASSERT(ProbeCreditBound, credit_q[cu][slice] <= CreditW'(InvPlacesPerSlice))
      `TG_ASSERT(ProbeCreditNoOverflow,
                 l1_credit_i[cu][slice] |-> credit_q[cu][slice] < CreditW'(InvPlacesPerSlice))
      `TG_ASSERT(ProbeCreditNoUnderflow, grant[cu][slice] |-> credit_q[cu][slice] != '0)
    end
  end

endmodule
