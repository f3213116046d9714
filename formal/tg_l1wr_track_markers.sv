// Release markers of tg_l1wr_track from placement to lines done, the lines each
// waits for, and the cycles a releasing context waits for its next pop
module tg_l1wr_track_markers
  import tg_pkg::*;
#(
    parameter  int unsigned WalkBound = NumCtx,
    localparam int unsigned WalkWaitW = $clog2(WalkBound + 2)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  ctx_mask_t                            marker_placed_i,
    input  ctx_mask_t                            lines_done_i,
    input  ctx_mask_t                            pop_i,
    input  ctx_mask_t                            marker_pop_i,
    input  ctx_mask_t                            empty_i,
    input  logic      [   WcLines-1:0]           pending_i,
    input  ctx_t      [   WcLines-1:0]           entry_ctx_i,
    output ctx_mask_t                            marker_busy_o,
    output ctx_mask_t                            flushing_o,
    output ctx_mask_t                            flush_started_o,
    output logic      [    NumCtx-1:0][WcLines-1:0] waiting_o,
    output logic      [    NumCtx-1:0][WalkWaitW-1:0] walk_wait_o
);
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_busy_o <= '0;
      flushing_o <= '0;
      flush_started_o <= '0;
      waiting_o <= '0;
      walk_wait_o <= '0;
    end else begin
      for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
        if (marker_placed_i[ctx]) begin
          marker_busy_o[ctx] <= 1'b1;
        end else if (lines_done_i[ctx]) begin
          marker_busy_o[ctx] <= 1'b0;
        end
        if (lines_done_i[ctx]) begin
          flushing_o[ctx] <= 1'b0;
          flush_started_o[ctx] <= 1'b0;
        end else if (marker_pop_i[ctx]) begin
          flushing_o[ctx] <= 1'b1;
          flush_started_o[ctx] <= 1'b0;
          for (int unsigned entry = 0; entry < WcLines; entry++) begin
            waiting_o[ctx][entry] <= pending_i[entry] && entry_ctx_i[entry] == ctx_t'(ctx);
          end
        end else begin
          flush_started_o[ctx] <= flushing_o[ctx];
          waiting_o[ctx] <= waiting_o[ctx] & pending_i;
        end

        // A releasing context waits while its marker is placed and not yet read out
        if (pop_i[ctx] || !marker_busy_o[ctx] || flushing_o[ctx] || lines_done_i[ctx] ||
            empty_i[ctx]) begin
          walk_wait_o[ctx] <= '0;
        end else if (walk_wait_o[ctx] <= WalkWaitW'(WalkBound)) begin
          walk_wait_o[ctx] <= walk_wait_o[ctx] + 1'b1;
        end
      end
    end
  end

endmodule
