// Formal harness of tg_fifo: handshake count, a marked entry and the flags
module tg_fifo_formal #(
    parameter  int unsigned Depth    = 5,
    parameter  int unsigned Width    = 4,
    // Low bits of the payload that the marked entry is compared on
    parameter  int unsigned CheckW   = Width,
    // The RAM build may show an entry a cycle late, after a read in flight
    parameter  bit          EmptyLag = 1'b0,
    localparam int unsigned CountW   = $clog2(Depth + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             flush_i,
    input logic             in_valid_i,
    input logic [Width-1:0] in_data_i,
    input logic             out_ready_i,
    input logic             mark_i
);
  typedef logic [Width-1:0] data_t;

  logic in_ready;
  logic out_valid;
  data_t out_data;
  logic [CountW-1:0] count;

  tg_fifo #(
      .Depth(Depth),
      .T    (data_t)
  ) dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

  // Reset in the first cycle only
  tg_formal_reset u_reset (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .started_o()
  );

  // Entries by handshake
  logic push;
  logic pop;
  logic [CountW-1:0] model_count_q;

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_count_q <= '0;
    end else if (flush_i) begin
      model_count_q <= '0;
    end else begin
      model_count_q <= model_count_q + CountW'(push) - CountW'(pop);
    end
  end

  // Marked entry and the number of entries ahead of it
  logic marked_q;
  logic [CheckW-1:0] marked_data_q;
  logic [CountW-1:0] ahead_q;
  logic marked_pop;

  assign marked_pop = marked_q && pop && ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marked_q <= 1'b0;
      marked_data_q <= '0;
      ahead_q <= '0;
    end else if (flush_i) begin
      marked_q <= 1'b0;
    end else if (!marked_q) begin
      if (push && mark_i) begin
        marked_q <= 1'b1;
        marked_data_q <= in_data_i[CheckW-1:0];
        ahead_q <= model_count_q - CountW'(pop);
      end
    end else if (pop) begin
      if (ahead_q == '0) begin
        marked_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // Cycles with an entry and no valid output
  logic hidden_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hidden_q <= 1'b0;
    end else begin
      hidden_q <= !flush_i && model_count_q != '0 && !out_valid;
    end
  end

  // Invariants of the RAM build
  //
  // They tie the parts of the FIFO to the reference count and place the marked
  // entry in the output queue, the read in flight or the RAM, so induction
  // starts only from states the FIFO can reach.
  if (EmptyLag) begin : g_ram_invariants
    localparam int unsigned OutDepth = 3;
    localparam int unsigned PtrW = $clog2(Depth);

    logic [1:0] out_count;
    logic [1:0] out_read_ptr;
    logic [1:0] out_write_ptr;
    logic [CountW-1:0] ram_count;
    logic [PtrW-1:0] ram_read_ptr;
    logic [PtrW-1:0] ram_write_ptr;
    logic fetch;
    logic [CountW:0] ahead_in_ram;
    logic [PtrW:0] ram_place_sum;
    logic [PtrW-1:0] ram_place;
    logic [2:0] out_place_sum;
    logic [1:0] out_place;
    logic marked_in_out;
    logic marked_in_flight;
    logic [CheckW-1:0] out_word;
    logic [CheckW-1:0] flight_word;
    logic [CheckW-1:0] ram_word;

    assign out_count = dut.g_ram.out_count_q;
    assign out_read_ptr = dut.g_ram.out_read_ptr_q;
    assign out_write_ptr = dut.g_ram.out_write_ptr_q;
    assign ram_count = dut.g_ram.ram_count_q;
    assign ram_read_ptr = dut.g_ram.ram_read_ptr_q;
    assign ram_write_ptr = dut.g_ram.ram_write_ptr_q;
    assign fetch = dut.g_ram.fetch_q;

    assign out_place_sum = 3'(out_read_ptr) + 3'(ahead_q);
    assign out_place = 2'((out_place_sum >= 3'(OutDepth)) ? out_place_sum - 3'(OutDepth) :
                          out_place_sum);
    assign ahead_in_ram = (CountW + 1)'(ahead_q) - (CountW + 1)'(out_count) - (CountW + 1)'(fetch);
    assign ram_place_sum = (PtrW + 1)'(ram_read_ptr) + (PtrW + 1)'(ahead_in_ram);
    assign ram_place = PtrW'((ram_place_sum >= (PtrW + 1)'(Depth)) ?
                             ram_place_sum - (PtrW + 1)'(Depth) : ram_place_sum);
    assign marked_in_out = CountW'(ahead_q) < CountW'(out_count);
    assign marked_in_flight = !marked_in_out && fetch && ahead_q == CountW'(out_count);
    assign out_word = dut.g_ram.out_entry_q[out_place][CheckW-1:0];
    assign flight_word = dut.g_ram.u_ram.g_flop.rdata_q[CheckW-1:0];
    assign ram_word = dut.g_ram.u_ram.g_flop.mem_q[ram_place][CheckW-1:0];

    logic [2:0] out_write_sum;
    logic [PtrW:0] ram_write_sum;

    assign out_write_sum = 3'(out_read_ptr) + 3'(out_count);
    assign ram_write_sum = (PtrW + 1)'(ram_read_ptr) + (PtrW + 1)'(ram_count);

    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        ram_count_range : assert (model_count_q <= CountW'(Depth) && ram_count <= CountW'(Depth));
        ram_parts_match_count :
        assert (model_count_q == ram_count + CountW'(fetch) + CountW'(out_count));
        ram_out_bound : assert (3'(out_count) + 3'(fetch) <= 3'(OutDepth));
        ram_out_read_ptr_range : assert (out_read_ptr < 2'(OutDepth));
        ram_out_write_ptr_match :
        assert (3'(out_write_ptr) == ((out_write_sum >= 3'(OutDepth)) ?
                out_write_sum - 3'(OutDepth) : out_write_sum));
        ram_write_ptr_match :
        assert (ram_write_ptr == PtrW'((ram_write_sum >= (PtrW + 1)'(Depth)) ?
                ram_write_sum - (PtrW + 1)'(Depth) : ram_write_sum));
        ram_fed_in_time : assert (ram_count == '0 || out_count != '0 || fetch);
        ram_marked_in_out : assert (!marked_q || !marked_in_out || out_word == marked_data_q);
        ram_marked_in_flight :
        assert (!marked_q || !marked_in_flight || flight_word == marked_data_q);
        ram_marked_in_ram :
        assert (!marked_q || marked_in_out || marked_in_flight || ram_word == marked_data_q);
        ram_no_hidden_entry : assert (!hidden_q || out_count != '0 || model_count_q == '0);
      end
    end
  end

  // Properties
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      fifo_order : assert (!marked_pop || out_data[CheckW-1:0] == marked_data_q);
      fifo_marked_inside : assert (!marked_q || ahead_q < model_count_q);
      fifo_full_exact : assert (in_ready == (model_count_q != CountW'(Depth)));
      fifo_valid_has_entry : assert (!out_valid || model_count_q != '0);
      fifo_empty_exact : assert (EmptyLag || out_valid == (model_count_q != '0));
      fifo_empty_lag : assert (!(hidden_q && model_count_q != '0 && !out_valid));
      fifo_count_exact : assert (count == model_count_q);
    end
  end

endmodule
