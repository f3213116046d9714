// FIFO with valid/ready on both sides and the head shown ahead
//
// A FIFO of more than 4,096 bits and at least RamDepthMin entries keeps its entries in a
// 1R1W RAM wrapper and prefetches into a three-entry output queue, which hides the read
// latency and still lets one entry leave every cycle. A push into an empty RAM with nothing
// in flight goes straight to the output queue, so a lightly used FIFO answers as fast as the
// flop one. Shallower FIFOs keep their entries in registers.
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

  localparam int unsigned Width = $bits(T);
  localparam int unsigned FlopBitsMax = 4096;
  // A shallower RAM would fill a small part of the shallowest macro (32 rows) and need more
  // flops in its output queue than it saves, so a wide and shallow FIFO stays in registers.
  // They are a packed array, which synthesis keeps as registers and not as a memory.
  localparam int unsigned RamDepthMin = 16;
  localparam bit UseRam = (Depth * Width > FlopBitsMax) && (Depth >= RamDepthMin);
  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;

  logic [CountW-1:0] count_q, count_d;
  logic push, pop;

  assign in_ready_o = (count_q != CountW'(Depth));
  assign count_o = count_q;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_comb begin
    count_d = count_q + CountW'(push) - CountW'(pop);
    if (flush_i) begin
      count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  if (!UseRam) begin : g_flop
    T [Depth-1:0] entry_q;
    logic [PtrW-1:0] read_ptr_q, read_ptr_d;
    logic [PtrW-1:0] write_ptr_q, write_ptr_d;

    assign out_valid_o = (count_q != '0);
    assign out_data_o = entry_q[read_ptr_q];

    always_comb begin
      read_ptr_d = pop ? next_ptr(read_ptr_q) : read_ptr_q;
      write_ptr_d = push ? next_ptr(write_ptr_q) : write_ptr_q;
      if (flush_i) begin
        read_ptr_d = '0;
        write_ptr_d = '0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_ptr_q <= '0;
        write_ptr_q <= '0;
      end else begin
        read_ptr_q <= read_ptr_d;
        write_ptr_q <= write_ptr_d;
      end
    end

    // Payload storage needs no reset
    always_ff @(posedge clk_i) begin
      for (int unsigned index = 0; index < Depth; index++) begin
        if (push && (write_ptr_q == PtrW'(index))) begin
          entry_q[index] <= in_data_i;
        end
      end
    end

    // Pointers and count agree
    logic [CountW:0] read_plus_count;
    assign read_plus_count = (CountW + 1)'(read_ptr_q) + (CountW + 1)'(count_q);

    `TG_ASSERT(FifoPointersMatchCount,
               PtrW'((read_plus_count >= (CountW + 1)'(Depth)) ?
                     read_plus_count - (CountW + 1)'(Depth) : read_plus_count) == write_ptr_q)
  end else begin : g_ram
    localparam int unsigned OutDepth = 3;
    localparam int unsigned OutPtrW = 2;
    localparam int unsigned OutCountW = 2;

    // RAM part
    logic [PtrW-1:0] ram_read_ptr_q, ram_read_ptr_d;
    logic [PtrW-1:0] ram_write_ptr_q, ram_write_ptr_d;
    logic [CountW-1:0] ram_count_q, ram_count_d;
    logic ram_write, ram_read;
    logic [Width-1:0] ram_rdata;
    logic fetch_q;

    // Output queue
    T [OutDepth-1:0] out_entry_q;
    logic [OutPtrW-1:0] out_read_ptr_q, out_read_ptr_d;
    logic [OutPtrW-1:0] out_write_ptr_q, out_write_ptr_d;
    logic [OutCountW-1:0] out_count_q, out_count_d;
    logic bypass;
    logic out_write;
    T out_write_data;

    function automatic logic [OutPtrW-1:0] next_out_ptr(logic [OutPtrW-1:0] ptr);
      return (ptr == OutPtrW'(OutDepth - 1)) ? '0 : ptr + 1'b1;
    endfunction

    assign out_valid_o = (out_count_q != '0);
    assign out_data_o = out_entry_q[out_read_ptr_q];

    // Route of a push and the prefetch
    //
    // The prefetch looks only at entries already in the output queue or in flight, not at
    // out_ready_i, to keep the consumer's ready off the RAM address. Three places then cover
    // one entry in flight with one leaving every cycle.
    assign bypass = push && (ram_count_q == '0) && !fetch_q &&
        (out_count_q < OutCountW'(OutDepth));
    assign ram_write = push && !bypass;
    assign ram_read = (ram_count_q != '0) &&
        ((OutCountW + 1)'(out_count_q) + (OutCountW + 1)'(fetch_q) < (OutCountW + 1)'(OutDepth))
        && !flush_i;
    assign out_write = bypass || fetch_q;
    assign out_write_data = fetch_q ? T'(ram_rdata) : in_data_i;

    always_comb begin
      ram_read_ptr_d = ram_read ? next_ptr(ram_read_ptr_q) : ram_read_ptr_q;
      ram_write_ptr_d = ram_write ? next_ptr(ram_write_ptr_q) : ram_write_ptr_q;
      ram_count_d = ram_count_q + CountW'(ram_write) - CountW'(ram_read);
      out_read_ptr_d = pop ? next_out_ptr(out_read_ptr_q) : out_read_ptr_q;
      out_write_ptr_d = out_write ? next_out_ptr(out_write_ptr_q) : out_write_ptr_q;
      out_count_d = out_count_q + OutCountW'(out_write) - OutCountW'(pop);
      if (flush_i) begin
        ram_read_ptr_d = '0;
        ram_write_ptr_d = '0;
        ram_count_d = '0;
        out_read_ptr_d = '0;
        out_write_ptr_d = '0;
        out_count_d = '0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ram_read_ptr_q <= '0;
        ram_write_ptr_q <= '0;
        ram_count_q <= '0;
        fetch_q <= 1'b0;
        out_read_ptr_q <= '0;
        out_write_ptr_q <= '0;
        out_count_q <= '0;
      end else begin
        ram_read_ptr_q <= ram_read_ptr_d;
        ram_write_ptr_q <= ram_write_ptr_d;
        ram_count_q <= ram_count_d;
        fetch_q <= ram_read;
        out_read_ptr_q <= out_read_ptr_d;
        out_write_ptr_q <= out_write_ptr_d;
        out_count_q <= out_count_d;
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned index = 0; index < OutDepth; index++) begin
        if (out_write && (out_write_ptr_q == OutPtrW'(index))) begin
          out_entry_q[index] <= out_write_data;
        end
      end
    end

    tg_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (ram_read),
        .raddr_i(ram_read_ptr_q),
        .rdata_o(ram_rdata),
        .we_i   (ram_write),
        .waddr_i(ram_write_ptr_q),
        .wdata_i(Width'(in_data_i)),
        .wmask_i('1)
    );

    // Every entry sits in exactly one part
    `TG_ASSERT(FifoPartsMatchCount,
               count_q == ram_count_q + CountW'(fetch_q) + CountW'(out_count_q))
    `TG_ASSERT(FifoOutQueueBound, out_count_q <= OutCountW'(OutDepth))
    `TG_ASSERT(FifoOutQueueRoom, out_write |-> out_count_q < OutCountW'(OutDepth))
    `TG_ASSERT(FifoBypassOnlyWhenEmpty, bypass |-> ram_count_q == '0 && !fetch_q)
    `TG_ASSERT(FifoReadHasEntry, ram_read |-> ram_count_q != '0)
    `TG_ASSERT(FifoRamWriteHasRoom, ram_write |-> ram_count_q < CountW'(Depth))
    `TG_ASSERT(FifoRamReadNotWritten, ram_read && ram_write |-> ram_read_ptr_q != ram_write_ptr_q)
    `TG_ASSERT(FifoOutQueueFedInTime, ram_count_q != '0 |-> out_count_q != '0 || fetch_q)
  end

  // verilator lint_off CMPCONST
  // The bound is constant true when Depth + 1 is a power of two.
  `TG_ASSERT(FifoCountInRange, count_q <= CountW'(Depth))
  // verilator lint_on CMPCONST
  `TG_ASSERT(FifoOutputHeldUntilPop,
             out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable(out_data_o))
  `TG_ASSERT_KNOWN(FifoOutValidKnown, out_valid_o)
  `TG_ASSERT_INIT(FifoDepthNonZero, Depth > 0)

endmodule
