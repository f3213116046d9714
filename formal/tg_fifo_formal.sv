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
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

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
