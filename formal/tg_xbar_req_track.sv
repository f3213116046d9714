// Flits of every L1, context and slice stream inside tg_xbar_req, and one marked flit
module tg_xbar_req_track
  import tg_pkg::*;
#(
    parameter  int unsigned NumCu    = 2,
    parameter  int unsigned NumSlice = 2,
    parameter  int unsigned CountW   = 5,
    localparam int unsigned SliceW   = (NumSlice > 1) ? $clog2(NumSlice) : 1
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic      [   NumCu-1:0]                               push_i,
    input  logic      [   NumCu-1:0][SliceW-1:0]                   push_slice_i,
    input  req_flit_t [   NumCu-1:0]                               push_flit_i,
    input  logic      [NumSlice-1:0]                               pop_i,
    input  req_flit_t [NumSlice-1:0]                               pop_flit_i,
    input  logic                                                   mark_i,
    input  cu_id_t                                                 mark_cu_i,
    output logic      [   NumCu-1:0][NumCtx-1:0][NumSlice-1:0][CountW-1:0] count_o,
    output logic                                                   marked_o,
    output logic      [  SliceW-1:0]                               marked_slice_o,
    output req_flit_t                                              marked_flit_o,
    output logic      [  CountW-1:0]                               marked_count_o,
    output logic      [  CountW-1:0]                               ahead_o,
    output logic                                                   marked_pop_o
);
  // Stream counts
  for (genvar cu = 0; cu < NumCu; cu++) begin : g_cu
    for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_ctx
      for (genvar slice = 0; slice < NumSlice; slice++) begin : g_slice
        logic in_now;
        logic out_now;

        assign in_now = push_i[cu] && push_flit_i[cu].hdr.ctx == ctx_t'(ctx) &&
            push_slice_i[cu] == SliceW'(slice);
        assign out_now = pop_i[slice] && pop_flit_i[slice].hdr.src == cu_id_t'(cu) &&
            pop_flit_i[slice].hdr.ctx == ctx_t'(ctx);

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            count_o[cu][ctx][slice] <= '0;
          end else begin
            count_o[cu][ctx][slice] <= count_o[cu][ctx][slice] + CountW'(in_now) -
                CountW'(out_now);
          end
        end
      end
    end
  end

  // Marked flit and the flits of its stream ahead of it
  cu_id_t marked_cu_q;
  ctx_t marked_ctx_q;
  logic mark_now;
  logic marked_out;
  ctx_t mark_ctx;
  logic [SliceW-1:0] mark_slice;
  logic mark_stream_out;

  assign mark_now = !marked_o && mark_i && push_i[mark_cu_i];
  assign mark_ctx = push_flit_i[mark_cu_i].hdr.ctx;
  assign mark_slice = push_slice_i[mark_cu_i];
  assign mark_stream_out = pop_i[mark_slice] && pop_flit_i[mark_slice].hdr.src == mark_cu_i &&
      pop_flit_i[mark_slice].hdr.ctx == mark_ctx;
  assign marked_out = pop_i[marked_slice_o] && pop_flit_i[marked_slice_o].hdr.src == marked_cu_q &&
      pop_flit_i[marked_slice_o].hdr.ctx == marked_ctx_q;
  assign marked_pop_o = marked_o && marked_out && ahead_o == '0;
  assign marked_count_o = count_o[marked_cu_q][marked_ctx_q][marked_slice_o];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marked_o <= 1'b0;
      marked_cu_q <= '0;
      marked_ctx_q <= '0;
      marked_slice_o <= '0;
      marked_flit_o <= '0;
      ahead_o <= '0;
    end else if (mark_now) begin
      marked_o <= 1'b1;
      marked_cu_q <= mark_cu_i;
      marked_ctx_q <= mark_ctx;
      marked_slice_o <= mark_slice;
      marked_flit_o <= push_flit_i[mark_cu_i];
      ahead_o <= count_o[mark_cu_i][mark_ctx][mark_slice] - CountW'(mark_stream_out);
    end else if (marked_o && marked_out) begin
      if (ahead_o == '0) begin
        marked_o <= 1'b0;
      end else begin
        ahead_o <= ahead_o - 1'b1;
      end
    end
  end

endmodule
