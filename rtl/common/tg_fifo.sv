// Flop-based FIFO with valid/ready on both sides
module tg_fifo #(
    parameter int unsigned Depth = 4,
    parameter type T = logic,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              flush_i,
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  T                  in_data_i,
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output T                  out_data_o,
    output logic [CountW-1:0] count_o
);
  `include "tg_assert.svh"

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;

  T entry_q[Depth];
  logic [PtrW-1:0] read_ptr_q, read_ptr_d;
  logic [PtrW-1:0] write_ptr_q, write_ptr_d;
  logic [CountW-1:0] count_q, count_d;
  logic push, pop;

  assign in_ready_o = (count_q != CountW'(Depth));
  assign out_valid_o = (count_q != '0);
  assign out_data_o = entry_q[read_ptr_q];
  assign count_o = count_q;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_comb begin
    read_ptr_d = pop ? next_ptr(read_ptr_q) : read_ptr_q;
    write_ptr_d = push ? next_ptr(write_ptr_q) : write_ptr_q;
    count_d = count_q + CountW'(push) - CountW'(pop);
    if (flush_i) begin
      read_ptr_d = '0;
      write_ptr_d = '0;
      count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      count_q <= '0;
    end else begin
      read_ptr_q <= read_ptr_d;
      write_ptr_q <= write_ptr_d;
      count_q <= count_d;
    end
  end

  // Payload storage needs no reset
  always_ff @(posedge clk_i) begin
    if (push) begin
      entry_q[write_ptr_q] <= in_data_i;
    end
  end

  // Pointers and count agree
  logic [CountW:0] read_plus_count;
  assign read_plus_count = (CountW + 1)'(read_ptr_q) + (CountW + 1)'(count_q);

  // verilator lint_off CMPCONST
  // The bound is constant true when Depth + 1 is a power of two.
  `TG_ASSERT(FifoCountInRange, count_q <= CountW'(Depth))
  // verilator lint_on CMPCONST
  `TG_ASSERT(FifoPointersMatchCount,
             PtrW'((read_plus_count >= (CountW + 1)'(Depth)) ? read_plus_count - (CountW + 1)'(Depth)
                                                          : read_plus_count) == write_ptr_q)
  `TG_ASSERT(FifoOutputHeldUntilPop, out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable(out_data_o))
  `TG_ASSERT_KNOWN(FifoOutValidKnown, out_valid_o)
  `TG_ASSERT_INIT(FifoDepthNonZero, Depth > 0)

endmodule
