// Package of the tracking FIFO proof, with two contexts, 16 places and 4 lines
package tg_pkg;
  localparam int unsigned NumCtx = 2;
  localparam int unsigned CtxW = 1;
  localparam int unsigned WcLines = 4;
  localparam int unsigned WcIdxW = 2;
  localparam int unsigned WtFifoDepth = 16;

  typedef logic [CtxW-1:0] ctx_t;
  typedef logic [NumCtx-1:0] ctx_mask_t;
endpackage
