// Formal harness of tg_mem_ids: unique AXI IDs, response routing and completions
module tg_mem_ids_formal
  import tg_pkg::*;
  import tg_mem_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    issue_valid_i,
    input logic                    out_ready_i,
    input logic                    issue_slice_i,
    input ctx_t                    issue_ctx_i,
    input line_addr_t              issue_line_i,
    input mem_tag_t                issue_owner_i,
    input logic                    issue_excl_i,
    input excl_hash_t              issue_hash_i,
    input logic                    pick_excl_i,
    input logic                    pick_slice_i,
    input excl_hash_t              pick_hash_i,
    input logic                    rsp_valid_i,
    input logic       [AxiIdW-1:0] rsp_id_i,
    input logic                    rsp_last_i,
    input logic                    rsp_err_i,
    input logic                    done_ready_i
);
  localparam int unsigned ExclSlotW = 1 + ExclHashW;

  typedef logic [ExclSlotW-1:0] excl_slot_t;

  logic issue_ready;
  logic issue;
  logic [AxiIdW-1:0] issue_axi_id;
  logic [ExclIds-1:0] excl_busy;
  pool_id_t rsp_pool;
  mem_tag_t rsp_owner;
  logic [MemSlices-1:0] route_valid;
  logic done_valid;
  done_t done;

  tg_mem_ids #(
      .OwnerT(mem_tag_t)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .issue_valid_i (issue_valid_i),
      .out_ready_i   (out_ready_i),
      .issue_ready_o (issue_ready),
      .issue_o       (issue),
      .issue_slice_i (issue_slice_i),
      .issue_ctx_i   (issue_ctx_i),
      .issue_line_i  (issue_line_i),
      .issue_owner_i (issue_owner_i),
      .issue_excl_i  (issue_excl_i),
      .issue_hash_i  (issue_hash_i),
      .issue_axi_id_o(issue_axi_id),
      .pick_excl_i   (pick_excl_i),
      .pick_slice_i  (pick_slice_i),
      .pick_hash_i   (pick_hash_i),
      .excl_busy_o   (excl_busy),
      .rsp_valid_i   (rsp_valid_i),
      .rsp_id_i      (rsp_id_i),
      .rsp_last_i    (rsp_last_i),
      .rsp_err_i     (rsp_err_i),
      .rsp_pool_o    (rsp_pool),
      .rsp_owner_o   (rsp_owner),
      .route_valid_o (route_valid),
      .done_valid_o  (done_valid),
      .done_ready_i  (done_ready_i),
      .done_o        (done)
  );

  // Reset in the first cycle only
  tg_formal_reset u_reset (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .started_o()
  );

  // Bursts by pool ID, and exclusive slots by slice and line hash
  logic [MemOutstanding-1:0] busy_q;
  logic [MemOutstanding-1:0] finished_q;
  logic [MemOutstanding-1:0] err_q;
  logic [MemOutstanding-1:0] slice_q;
  mem_tag_t [MemOutstanding-1:0] owner_q;
  ctx_t [MemOutstanding-1:0] ctx_q;
  line_addr_t [MemOutstanding-1:0] line_q;
  logic [MemOutstanding-1:0] excl_q;
  excl_slot_t [MemOutstanding-1:0] slot_q;
  logic [ExclIds-1:0] picked_q;
  logic [ExclIds-1:0] held_q;
  logic [ExclIds-1:0] retiring_q;
  pool_id_t [ExclIds-1:0] slot_pool_q;

  // Pool ID the table gives the burst being issued
  pool_id_t issue_pool;
  excl_slot_t issue_slot;
  excl_slot_t pick_slot;

  assign issue_pool = dut.id_next;
  assign issue_slot = {issue_slice_i, issue_hash_i};
  assign pick_slot  = {pick_slice_i, pick_hash_i};

  // Burst an AXI ID names
  logic rsp_excl;
  excl_slot_t rsp_slot;
  pool_id_t rsp_burst;
  logic rsp_known;
  logic issue_id_in_use;
  logic done_take;
  pool_id_t done_burst;

  assign rsp_excl = rsp_id_i[ExclIdBit];
  assign rsp_slot = rsp_id_i[ExclSlotW-1:0];
  assign rsp_burst = rsp_excl ? slot_pool_q[rsp_slot] : rsp_id_i[PoolIdW-1:0];
  assign rsp_known = rsp_excl ? held_q[rsp_slot] : busy_q[rsp_id_i[PoolIdW-1:0]];
  assign issue_id_in_use = issue_excl_i ? held_q[issue_slot] : busy_q[issue_pool];
  assign done_take = done_valid && done_ready_i;
  assign done_burst = dut.done_id;

  // The slices pick an exclusive only on a free slot and issue it once, and
  // memory answers only bursts in flight, with the IDs it was given
  always_comb begin
    assume (!pick_excl_i || !excl_busy[pick_slot]);
    assume (!issue_valid_i || !issue_excl_i || picked_q[issue_slot]);
    assume (!rsp_valid_i || (rsp_id_i & ~AxiIdW'((1 << ExclIdBit) | ((1 << PoolIdW) - 1))) == '0);
    assume (!rsp_valid_i || (rsp_known && !finished_q[rsp_burst]));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      finished_q <= '0;
      err_q <= '0;
      slice_q <= '0;
      owner_q <= '0;
      ctx_q <= '0;
      line_q <= '0;
      excl_q <= '0;
      slot_q <= '0;
      picked_q <= '0;
      held_q <= '0;
      retiring_q <= '0;
      slot_pool_q <= '0;
    end else begin
      retiring_q <= '0;
      if (pick_excl_i) begin
        picked_q[pick_slot] <= 1'b1;
      end
      if (rsp_valid_i) begin
        err_q[rsp_burst] <= err_q[rsp_burst] || rsp_err_i;
        if (rsp_last_i) begin
          finished_q[rsp_burst] <= 1'b1;
        end
      end
      if (done_take) begin
        busy_q[done_burst] <= 1'b0;
        finished_q[done_burst] <= 1'b0;
        if (excl_q[done_burst]) begin
          held_q[slot_q[done_burst]] <= 1'b0;
          retiring_q[slot_q[done_burst]] <= 1'b1;
        end
      end
      if (issue) begin
        busy_q[issue_pool]  <= 1'b1;
        err_q[issue_pool]   <= 1'b0;
        slice_q[issue_pool] <= issue_slice_i;
        owner_q[issue_pool] <= issue_owner_i;
        ctx_q[issue_pool]   <= issue_ctx_i;
        line_q[issue_pool]  <= issue_line_i;
        excl_q[issue_pool]  <= issue_excl_i;
        slot_q[issue_pool]  <= issue_slot;
        if (issue_excl_i) begin
          picked_q[issue_slot] <= 1'b0;
          held_q[issue_slot] <= 1'b1;
          slot_pool_q[issue_slot] <= issue_pool;
        end
      end
    end
  end

  // Route expected a cycle after a beat
  logic route_expected_q;
  logic route_slice_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      route_expected_q <= 1'b0;
      route_slice_q <= 1'b0;
    end else begin
      route_expected_q <= rsp_valid_i;
      route_slice_q <= slice_q[rsp_burst];
    end
  end

  logic [AxiIdW-1:0] expected_axi_id;

  always_comb begin
    if (issue_excl_i) begin
      expected_axi_id = excl_axi_id(issue_slice_i, issue_hash_i);
    end else begin
      expected_axi_id = normal_axi_id(issue_pool);
    end
  end

  // Properties
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      ids_issue_unique : assert (!issue || (!issue_id_in_use && !busy_q[issue_pool]));
      ids_issue_id : assert (!issue || issue_axi_id == expected_axi_id);
      ids_rsp_entry :
      assert (!rsp_valid_i || (rsp_pool == rsp_burst && rsp_owner == owner_q[rsp_burst]));
      ids_route_slice :
      assert (route_valid == (route_expected_q ? MemSlices'(1) << route_slice_q : MemSlices'(0)));
      ids_done_entry :
      assert (!done_valid || (finished_q[done_burst] &&
              done.ctx == ctx_q[done_burst] &&
              done.line == line_q[done_burst] &&
              done.err == err_q[done_burst]));
      ids_done_exact : assert (done_valid == (finished_q != '0));
      ids_excl_busy_exact : assert (excl_busy == (picked_q | held_q | retiring_q));
    end
  end

endmodule
