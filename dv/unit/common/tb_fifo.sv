// Unit testbench for tg_fifo: random push, pop and flush against a queue
module tb_fifo;
  localparam int unsigned Depth = 5;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned NumCycles = 200000;

  typedef logic [15:0] data_t;

  logic clk_i;
  logic rst_ni;

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  logic flush;
  logic in_valid, in_ready, out_valid, out_ready;
  data_t in_data, out_data;
  logic [CountW-1:0] count;

  tg_fifo #(
      .Depth(Depth),
      .T    (data_t)
  ) dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count)
  );

  int passed = 0;
  int failed = 0;

  task automatic check(input bit cond, input string what);
    if (cond) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("ERROR %0t: %s", $time, what);
      if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failed check");
    end
  endtask

  // Reference queue and cover counts
  data_t model[$];
  int unsigned model_size = 0;
  data_t model_head = '0;
  int flushes_nonempty = 0;
  int full_cycles = 0;
  int pops = 0;

  initial begin
    void'($urandom(32'h0f1f0));
    rst_ni = 1'b0;
    flush = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;

    for (int cycle = 0; cycle < NumCycles; cycle++) begin
      @(negedge clk_i);
      check(out_valid == (model.size() != 0), $sformatf("out_valid %0b with %0d entries",
                                                         out_valid, model.size()));
      check(in_ready == (model.size() != Depth), $sformatf("in_ready %0b with %0d entries",
                                                          in_ready, model.size()));
      check(count == CountW'(model.size()), $sformatf("count %0d with %0d entries", count,
                                                      model.size()));
      if (model.size() != 0) begin
        check(out_data == model[0], $sformatf("head %h expected %h", out_data, model[0]));
      end

      // Phases with more pushes, then more pops, so that the FIFO fills and drains
      in_valid = $urandom_range(99) < ((cycle / 500) % 2 == 0 ? 70 : 30);
      in_data = data_t'($urandom);
      out_ready = $urandom_range(99) < ((cycle / 500) % 2 == 0 ? 30 : 70);
      flush = $urandom_range(99) == 0;

      @(posedge clk_i);
      if (model.size() == Depth) full_cycles++;
      if (flush) begin
        if (model.size() != 0) flushes_nonempty++;
        model.delete();
      end else begin
        if (out_valid && out_ready) begin
          void'(model.pop_front());
          pops++;
        end
        if (in_valid && in_ready) model.push_back(in_data);
      end
      model_size = model.size();
      model_head = (model.size() != 0) ? model[0] : '0;
    end

    check(flushes_nonempty > 100, "coverage: flushes of a non-empty FIFO");
    check(full_cycles > 1000, "coverage: cycles with the FIFO full");
    check(pops > 10000, "coverage: pops");
    $display("%0d pops, %0d flushes of a non-empty FIFO, %0d full cycles", pops, flushes_nonempty,
             full_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_fifo failed");
    $finish;
  end
  // Concurrent forms of the formal properties
  FifoHeadInOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid && model_size != 0 |->
      out_data == model_head);
  FifoFullExact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready == (model_size != Depth));
  FifoEmptyExact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid == (model_size != 0));
  FifoCountExact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count == CountW'(model_size));

endmodule
