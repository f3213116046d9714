// Testbench-side views of the tg_top ports

interface tb_cu_if
  import tg_pkg::*;
(
    input logic clk
);
  logic                 req_valid;
  logic    [NumCtx-1:0] req_ready;
  cu_req_t              req;
  logic                 rsp_valid;
  logic                 rsp_ready;
  cu_rsp_t              rsp;
endinterface

interface tb_axi_if
  import tg_pkg::*;
(
    input logic clk
);
  logic    aw_valid;
  logic    aw_ready;
  axi_ax_t aw;
  logic    w_valid;
  logic    w_ready;
  axi_w_t  w;
  logic    b_valid;
  logic    b_ready;
  axi_b_t  b;
  logic    ar_valid;
  logic    ar_ready;
  axi_ax_t ar;
  logic    r_valid;
  logic    r_ready;
  axi_r_t  r;
endinterface

interface tb_host_if
  import tg_pkg::*;
(
    input logic clk
);
  logic      req_valid;
  logic      req_ready;
  hinv_req_t req;
  logic      ack_valid;
  logic      ack_ready;
  hinv_id_t  ack_id;
endinterface

interface tb_apb_if
  import tg_pkg::*;
(
    input logic clk
);
  logic                psel;
  logic                penable;
  logic                pwrite;
  logic [ApbAddrW-1:0] paddr;
  logic [ApbDataW-1:0] pwdata;
  logic [         3:0] pstrb;
  logic [         2:0] pprot;
  logic [ApbDataW-1:0] prdata;
  logic                pready;
  logic                pslverr;
  logic                irq;
endinterface
