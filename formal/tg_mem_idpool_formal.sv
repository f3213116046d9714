// Formal harness of tg_mem_idpool: IDs held by the requester against the pool
module tg_mem_idpool_formal #(
    parameter  int unsigned NumId = 4,
    localparam int unsigned IdW   = $clog2(NumId)
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic           alloc_i,
    input logic           free_valid_i,
    input logic [IdW-1:0] free_id_i
);
  logic avail;
  logic [IdW-1:0] id;
  logic [NumId-1:0] busy;

  tg_mem_idpool #(
      .NumId(NumId)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .alloc_i     (alloc_i),
      .avail_o     (avail),
      .id_o        (id),
      .free_valid_i(free_valid_i),
      .free_id_i   (free_id_i),
      .busy_o      (busy)
  );

  // Reset in the first cycle only
  tg_formal_reset u_reset (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .started_o()
  );

  // IDs the requester holds
  logic [NumId-1:0] held_q;
  logic settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
      if (alloc_i) begin
        held_q[id] <= 1'b1;
      end
      if (free_valid_i) begin
        held_q[free_id_i] <= 1'b0;
      end
    end
  end

  // The requester allocates only what is offered and frees only what it holds
  always_comb begin
    assume (!alloc_i || avail);
    assume (!free_valid_i || held_q[free_id_i]);
  end

  // Properties
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      idpool_offer_not_held : assert (!avail || !held_q[id]);
      idpool_busy_exact : assert (busy == held_q);
      idpool_avail_exact : assert (!settled_q || avail == (held_q != '1));
    end
  end

endmodule
