// Unit testbench for tg_fifo in its register and RAM builds
module tb_fifo_ram;

  localparam int unsigned RamDepth = 32;
  localparam int unsigned RamWidth = 200;
  localparam int unsigned FlopDepth = 4;
  localparam int unsigned FlopWidth = 1200;
  localparam int unsigned RamCountW = $clog2(RamDepth + 1);
  localparam int unsigned FlopCountW = $clog2(FlopDepth + 1);

  typedef logic [RamWidth-1:0] ram_item_t;
  typedef logic [FlopWidth-1:0] flop_item_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  `include "tb_checks.svh"

  // Stimulus, shared by both FIFOs
  logic flush;
  logic in_valid;
  logic out_ready;
  localparam int unsigned StimWords = (RamWidth + 31) / 32;
  logic [32*StimWords-1:0] in_word;
  int unsigned push_pct = 50;
  int unsigned pop_pct = 50;
  int unsigned flush_pct = 0;

  // RAM build
  logic ram_in_ready;
  logic ram_out_valid;
  ram_item_t ram_out_data;
  logic [RamCountW-1:0] ram_count;

  tg_fifo #(
      .Depth(RamDepth),
      .T    (ram_item_t)
  ) u_ram_fifo (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .in_valid_i (in_valid),
      .in_ready_o (ram_in_ready),
      .in_data_i  (ram_item_t'(in_word)),
      .out_valid_o(ram_out_valid),
      .out_ready_i(out_ready),
      .out_data_o (ram_out_data),
      .count_o    (ram_count)
  );

  // Register build
  logic flop_in_ready;
  logic flop_out_valid;
  flop_item_t flop_out_data;
  logic [FlopCountW-1:0] flop_count;

  tg_fifo #(
      .Depth(FlopDepth),
      .T    (flop_item_t)
  ) u_flop_fifo (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .in_valid_i (in_valid),
      .in_ready_o (flop_in_ready),
      .in_data_i  (flop_item_t'({6{ram_item_t'(in_word)}})),
      .out_valid_o(flop_out_valid),
      .out_ready_i(out_ready),
      .out_data_o (flop_out_data),
      .count_o    (flop_count)
  );

  // Reference queues
  ram_item_t ram_model[$];
  int unsigned ram_size = 0;
  ram_item_t ram_head = '0;
  flop_item_t flop_model[$];
  int unsigned ram_from_memory = 0;
  int unsigned ram_bubbles = 0;
  int unsigned ram_full_seen = 0;
  int unsigned ram_pops = 0;
  int unsigned flop_pops = 0;
  bit watch_bubbles = 1'b0;

  // Checks on the sampled values of each cycle, then the model update
  always @(posedge clk) begin
    if (rst_n) begin
      check(ram_count == RamCountW'(ram_model.size()), "RAM FIFO count differs from the model");
      check(ram_in_ready == (ram_model.size() < RamDepth), "RAM FIFO ready differs");
      check(flop_count == FlopCountW'(flop_model.size()), "flop FIFO count differs");
      check(flop_in_ready == (flop_model.size() < FlopDepth), "flop FIFO ready differs");
      check(flop_out_valid == (flop_model.size() != 0), "flop FIFO valid differs");
      if (ram_model.size() == RamDepth) ram_full_seen++;
      if (u_ram_fifo.g_ram.fetch_q) ram_from_memory++;

      // The RAM build may show its head later than the count says, never an empty head
      if (ram_out_valid) begin
        check(ram_model.size() != 0, "RAM FIFO shows a head while empty");
        if (ram_model.size() != 0) begin
          check(ram_out_data == ram_model[0], "RAM FIFO head differs from the model");
        end
      end else if (watch_bubbles && ram_model.size() != 0) begin
        ram_bubbles++;
      end
      if (flop_out_valid && flop_model.size() != 0) begin
        check(flop_out_data == flop_model[0], "flop FIFO head differs from the model");
      end

      if (flush) begin
        ram_model.delete();
        flop_model.delete();
      end else begin
        if (ram_out_valid && out_ready) begin
          void'(ram_model.pop_front());
          ram_pops++;
        end
        if (flop_out_valid && out_ready) begin
          void'(flop_model.pop_front());
          flop_pops++;
        end
        if (in_valid && ram_in_ready) ram_model.push_back(ram_item_t'(in_word));
        if (in_valid && flop_in_ready) begin
          flop_model.push_back(flop_item_t'({6{ram_item_t'(in_word)}}));
        end
      end
      ram_size = ram_model.size();
      ram_head = (ram_model.size() != 0) ? ram_model[0] : '0;
    end
  end

  // New stimulus after each edge
  always @(negedge clk) begin
    for (int word = 0; word < StimWords; word++) begin
      in_word[32*word+:32] = $urandom();
    end
    in_valid  = ($urandom_range(99) < push_pct);
    out_ready = ($urandom_range(99) < pop_pct);
    flush     = ($urandom_range(999) < flush_pct);
  end

  task automatic phase(int unsigned push, int unsigned pop, int unsigned flush_rate,
                       int unsigned cycles);
    push_pct  = push;
    pop_pct   = pop;
    flush_pct = flush_rate;
    repeat (cycles) @(posedge clk);
  endtask

  initial begin
    int unsigned pops_before;
    void'($urandom(32'd20261220));
    flush = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    in_word = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Random mixes, then fill and drain, then flushes
    phase(50, 50, 0, 5000);
    phase(90, 30, 0, 3000);
    phase(30, 90, 0, 3000);
    phase(70, 70, 20, 5000);

    // A push into an empty FIFO is at the head in the next cycle
    phase(0, 100, 0, 50);
    push_pct = 100;
    @(negedge clk);
    #0.5;
    push_pct = 0;
    @(posedge clk);
    @(negedge clk);
    check(ram_out_valid && flop_out_valid, "a push into an empty FIFO is not at the head next cycle");

    // Full rate from a RAM that holds entries: no bubble while the model is not empty
    phase(100, 0, 0, 20);
    watch_bubbles = 1'b1;
    pops_before = ram_pops;
    phase(100, 100, 0, 2000);
    watch_bubbles = 1'b0;
    $display("RAM FIFO pops in 2000 cycles at full rate: %0d, bubbles %0d",
             ram_pops - pops_before, ram_bubbles);
    check(ram_bubbles == 0, "RAM FIFO leaves a cycle without a head at full rate");
    check(ram_pops - pops_before >= 1999, "RAM FIFO does not pop every cycle at full rate");
    phase(0, 100, 0, 200);

    $display("RAM reads %0d, cycles full %0d, pops %0d and %0d", ram_from_memory, ram_full_seen,
             ram_pops, flop_pops);
    check(ram_from_memory > 1000, "the RAM read path was hardly used");
    check(ram_full_seen > 100, "the RAM FIFO was hardly full");
    check(ram_model.size() == 0 && !ram_out_valid, "RAM FIFO not empty at the end");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_fifo_ram failed");
    $finish;
  end

  // Concurrent forms of the formal properties of the RAM build
  RamFifoHeadInOrder :
  assert property (@(posedge clk) disable iff (!rst_n) ram_out_valid |->
      ram_size != 0 && ram_out_data == ram_head);
  RamFifoFullExact :
  assert property (@(posedge clk) disable iff (!rst_n) ram_in_ready == (ram_size != RamDepth));
  RamFifoCountExact :
  assert property (@(posedge clk) disable iff (!rst_n) ram_count == RamCountW'(ram_size));
  RamFifoEmptyLag :
  assert property (@(posedge clk) disable iff (!rst_n) ram_size != 0 && !ram_out_valid && !flush
      |=> !(ram_size != 0 && !ram_out_valid));

endmodule
