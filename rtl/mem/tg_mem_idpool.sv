// AXI ID free list: a busy bit per ID, with the next free ID found a cycle ahead
module tg_mem_idpool #(
    parameter  int unsigned NumId = 64,
    localparam int unsigned IdW   = $clog2(NumId)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             alloc_i,
    output logic             avail_o,
    output logic [  IdW-1:0] id_o,
    input  logic             free_valid_i,
    input  logic [  IdW-1:0] free_id_i,
    output logic [NumId-1:0] busy_o
);
  `include "tg_assert.svh"

  logic [NumId-1:0] busy_q, busy_d;
  logic next_valid_q, next_valid_d;
  logic [IdW-1:0] next_id_q, next_id_d;

  assign avail_o = next_valid_q;
  assign id_o    = next_id_q;
  assign busy_o  = busy_q;

  function automatic logic [IdW:0] lowest(logic [NumId-1:0] candidates);
    logic [IdW:0] result;
    result = '0;
    for (int index = NumId - 1; index >= 0; index--) begin
      if (candidates[index]) begin
        result = {1'b1, IdW'(index)};
      end
    end
    return result;
  endfunction

  // Both candidates come from flops, so an allocation only picks between them
  always_comb begin
    logic [NumId-1:0] free_mask, pool, others;
    logic [IdW:0] first_pool, first_other;
    free_mask = free_valid_i ? (NumId'(1) << free_id_i) : '0;
    pool = ~busy_q | free_mask;
    others = pool & ~(next_valid_q ? (NumId'(1) << next_id_q) : '0);
    first_pool = lowest(pool);
    first_other = lowest(others);

    busy_d = (busy_q | (alloc_i ? (NumId'(1) << next_id_q) : '0)) & ~free_mask;
    if (alloc_i) begin
      {next_valid_d, next_id_d} = first_other;
    end else if (next_valid_q) begin
      next_valid_d = 1'b1;
      next_id_d    = next_id_q;
    end else begin
      {next_valid_d, next_id_d} = first_pool;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= '0;
      next_valid_q <= 1'b0;
      next_id_q    <= '0;
    end else begin
      busy_q       <= busy_d;
      next_valid_q <= next_valid_d;
      next_id_q    <= next_id_d;
    end
  end

  `TG_ASSERT(IdPoolAllocWhenAvail, alloc_i |-> avail_o)
  `TG_ASSERT(IdPoolAllocFree, alloc_i |-> !busy_q[next_id_q])
  `TG_ASSERT(IdPoolFreeBusy, free_valid_i |-> busy_q[free_id_i])
  `TG_ASSERT(IdPoolNoFreeOfAlloc, alloc_i && free_valid_i |-> free_id_i != next_id_q)
  `TG_ASSERT_KNOWN(IdPoolAllocKnown, alloc_i)
  `TG_ASSERT(IdPoolOfferFree, avail_o |-> !busy_q[next_id_q])
  `TG_ASSERT(IdPoolAllocMarksBusy, alloc_i |=> busy_q[$past(next_id_q)])
  `TG_ASSERT(IdPoolFreeClearsBusy, free_valid_i |=> !busy_q[$past(free_id_i)])
  `TG_ASSERT(IdPoolBusyOnlyByAlloc, !alloc_i |=> (busy_q & ~$past(busy_q)) == '0)
  `TG_ASSERT(IdPoolAvailExact, $past(rst_ni) |-> avail_o == (busy_q != '1))

endmodule
