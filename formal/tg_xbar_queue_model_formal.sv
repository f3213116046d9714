// Stand-in for tg_xbar_queue in the request crossbar proof, a few flits per list
//
// It keeps each list as a shift register and gives the outputs that the tg_xbar_queue proof
// shows for the real queue. Pushes beyond Places flits of a list are assumed away, which is
// the cut the crossbar proof states.
module tg_xbar_queue #(
    parameter int unsigned NumList = 16,
    parameter int unsigned Depth = 32,
    parameter int unsigned RouteW = 1,
    parameter type T = logic,
    parameter int unsigned Places = 4,
    localparam int unsigned ListW = (NumList > 1) ? $clog2(NumList) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic              push_valid_i,
    input logic [ ListW-1:0] push_list_i,
    input logic [RouteW-1:0] push_route_i,
    input logic              push_last_i,
    input T                  push_data_i,

    input  logic             pop_valid_i,
    input  logic [ListW-1:0] pop_list_i,
    output T                 pop_data_o,

    output logic [NumList-1:0][CountW-1:0] list_count_o,
    output logic [ CountW-1:0]             total_count_o,
    output logic [NumList-1:0]             msg_ready_o,
    output logic [NumList-1:0][RouteW-1:0] head_route_o,
    output logic [NumList-1:0]             head_last_o,
    output logic [NumList-1:0]             next_ready_o,
    output logic [NumList-1:0][RouteW-1:0] next_route_o
);
  typedef struct packed {
    logic [RouteW-1:0] route;
    logic last;
    T data;
  } entry_t;

  entry_t [NumList-1:0][Places-1:0] entry_q;
  logic [NumList-1:0][CountW-1:0] count_q;
  logic [NumList-1:0][CountW-1:0] msgs_q;
  T read_q;

  // The caller must pop only a whole message, and it pushes only where a place is left
  always_comb begin
    if (rst_ni && pop_valid_i) begin
      queue_pop_whole_message : assert (msgs_q[pop_list_i] != '0);
    end
    if (push_valid_i) begin
      assume (count_q[push_list_i] < CountW'(Places) ||
              (pop_valid_i && pop_list_i == push_list_i));
    end
  end

  for (genvar list = 0; list < NumList; list++) begin : g_list
    logic push_here;
    logic pop_here;

    assign push_here = push_valid_i && push_list_i == ListW'(list);
    assign pop_here = pop_valid_i && pop_list_i == ListW'(list);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_q[list] <= '0;
        count_q[list] <= '0;
        msgs_q[list] <= '0;
      end else begin
        entry_t [Places-1:0] shifted;
        logic [CountW-1:0] kept;

        shifted = entry_q[list];
        kept = count_q[list];
        if (pop_here) begin
          for (int place = 0; place < Places - 1; place++) begin
            shifted[place] = entry_q[list][place+1];
          end
          kept = kept - 1'b1;
        end
        if (push_here) begin
          for (int place = 0; place < Places; place++) begin
            if (CountW'(place) == kept) begin
              shifted[place] = '{route: push_route_i, last: push_last_i, data: push_data_i};
            end
          end
        end
        entry_q[list] <= shifted;
        count_q[list] <= kept + CountW'(push_here);
        msgs_q[list] <= msgs_q[list] + CountW'(push_here && push_last_i) -
            CountW'(pop_here && entry_q[list][0].last);
      end
    end

    assign list_count_o[list] = count_q[list];
    assign msg_ready_o[list] = msgs_q[list] != '0;
    assign head_route_o[list] = entry_q[list][0].route;
    assign head_last_o[list] = entry_q[list][0].last;
    assign next_ready_o[list] = entry_q[list][0].last && msgs_q[list] >= CountW'(2);
    assign next_route_o[list] = entry_q[list][1].route;
  end

  always_comb begin
    total_count_o = '0;
    for (int list = 0; list < NumList; list++) begin
      total_count_o = total_count_o + count_q[list];
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop_valid_i) begin
      read_q <= entry_q[pop_list_i][0].data;
    end
  end

  assign pop_data_o = read_q;

endmodule
