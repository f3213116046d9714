// Formal harness of tg_xbar_queue: a marked flit leaves its list in order, with its route
module tg_xbar_queue_formal #(
    parameter  int unsigned NumList = 2,
    parameter  int unsigned Depth   = 4,
    parameter  int unsigned DataW   = 2,
    localparam int unsigned ListW   = (NumList > 1) ? $clog2(NumList) : 1,
    localparam int unsigned CountW  = $clog2(Depth + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             push_valid_i,
    input logic [ListW-1:0] push_list_i,
    input logic             push_route_i,
    input logic             push_last_i,
    input logic [DataW-1:0] push_data_i,
    input logic             pop_valid_i,
    input logic [ListW-1:0] pop_list_i,
    input logic             mark_i
);
  typedef logic [DataW-1:0] data_t;

  data_t pop_data;
  logic [NumList-1:0][CountW-1:0] list_count;
  logic [CountW-1:0] total_count;
  logic [NumList-1:0] msg_ready;
  logic [NumList-1:0] head_route;
  logic [NumList-1:0] head_last;
  logic [NumList-1:0] next_ready;
  logic [NumList-1:0] next_route;

  tg_xbar_queue #(
      .NumList(NumList),
      .Depth  (Depth),
      .RouteW (1),
      .T      (data_t)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (push_valid_i),
      .push_list_i  (push_list_i),
      .push_route_i (push_route_i),
      .push_last_i  (push_last_i),
      .push_data_i  (push_data_i),
      .pop_valid_i  (pop_valid_i),
      .pop_list_i   (pop_list_i),
      .pop_data_o   (pop_data),
      .list_count_o (list_count),
      .total_count_o(total_count),
      .msg_ready_o  (msg_ready),
      .head_route_o (head_route),
      .head_last_o  (head_last),
      .next_ready_o (next_ready),
      .next_route_o (next_route)
  );

  // Reset in the first cycle only
  tg_formal_reset u_reset (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .started_o()
  );

  // Reference counts of flits and whole messages
  logic [NumList-1:0][CountW-1:0] model_count_q;
  logic [NumList-1:0][CountW-1:0] model_msgs_q;
  logic [CountW-1:0] model_total;

  always_comb begin
    model_total = '0;
    for (int list = 0; list < NumList; list++) begin
      model_total = model_total + model_count_q[list];
    end
  end

  // The crossbar pushes only into a free place and pops only a whole message
  always_comb begin
    if (push_valid_i) begin
      assume (int'(push_list_i) < NumList);
      assume (model_total != CountW'(Depth));
    end
    if (pop_valid_i) begin
      assume (int'(pop_list_i) < NumList);
      assume (model_msgs_q[pop_list_i] != '0);
    end
  end

  for (genvar list = 0; list < NumList; list++) begin : g_model
    logic push_here;
    logic pop_here;

    assign push_here = push_valid_i && push_list_i == ListW'(list);
    assign pop_here = pop_valid_i && pop_list_i == ListW'(list);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        model_count_q[list] <= '0;
        model_msgs_q[list] <= '0;
      end else begin
        model_count_q[list] <= model_count_q[list] + CountW'(push_here) - CountW'(pop_here);
        model_msgs_q[list] <= model_msgs_q[list] + CountW'(push_here && push_last_i) -
            CountW'(pop_here && head_last[list]);
      end
    end
  end

  // Marked flit and the flits of its list ahead of it
  logic marked_q;
  logic [ListW-1:0] marked_list_q;
  data_t marked_data_q;
  logic marked_route_q;
  logic marked_last_q;
  logic [CountW-1:0] ahead_q;
  logic marked_out;
  logic marked_pop;
  logic read_marked_q;

  assign marked_out = marked_q && pop_valid_i && pop_list_i == marked_list_q;
  assign marked_pop = marked_out && ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marked_q <= 1'b0;
      marked_list_q <= '0;
      marked_data_q <= '0;
      marked_route_q <= 1'b0;
      marked_last_q <= 1'b0;
      ahead_q <= '0;
    end else if (!marked_q) begin
      if (push_valid_i && mark_i) begin
        marked_q <= 1'b1;
        marked_list_q <= push_list_i;
        marked_data_q <= push_data_i;
        marked_route_q <= push_route_i;
        marked_last_q <= push_last_i;
        ahead_q <= model_count_q[push_list_i] -
            CountW'(pop_valid_i && pop_list_i == push_list_i);
      end
    end else if (marked_out) begin
      if (ahead_q == '0) begin
        marked_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_marked_q <= 1'b0;
    end else begin
      read_marked_q <= marked_pop;
    end
  end

  // Properties
  for (genvar list = 0; list < NumList; list++) begin : g_check
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        queue_ready_exact : assert (msg_ready[list] == (model_msgs_q[list] != '0));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      queue_order_data : assert (!read_marked_q || pop_data == marked_data_q);
      queue_marked_inside : assert (!marked_q || ahead_q < model_count_q[marked_list_q]);
      queue_head_fields :
      assert (!marked_q || ahead_q != '0 ||
              (head_route[marked_list_q] == marked_route_q &&
               head_last[marked_list_q] == marked_last_q));
      queue_next_route :
      assert (!marked_q || ahead_q != CountW'(1) || next_route[marked_list_q] == marked_route_q);
      queue_count_exact : assert (list_count == model_count_q);
      queue_total_exact : assert (total_count == model_total);
      queue_next_ready :
      assert (!marked_q || ahead_q != '0 || next_ready[marked_list_q] ==
              (marked_last_q && model_msgs_q[marked_list_q] >= CountW'(2)));
    end
  end

endmodule
