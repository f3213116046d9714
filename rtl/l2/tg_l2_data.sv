// L2 slice data array: four 32-byte chunk columns of eight one-port banks
//
// A line lives in one bank (way bits 2:0), at row {way[3], set} of each of the
// four column macros, so one access moves the whole line. The pipeline never
// reads and writes in the same cycle.
module tg_l2_data
  import tg_pkg::*;
  import tg_l2_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    read_i,
    input  logic                    write_i,
    input  logic       [L2SetW-1:0] set_i,
    input  logic       [L2WayW-1:0] way_i,
    input  line_data_t              wdata_i,
    output line_data_t              rdata_o
);
  `include "tg_assert.svh"

  localparam int unsigned NumBank = 8;
  localparam int unsigned NumColumn = 4;
  localparam int unsigned ChunkBits = LineBits / NumColumn;
  localparam int unsigned BankW = $clog2(NumBank);
  localparam int unsigned RowW = L2SetW + L2WayW - BankW;

  logic [BankW-1:0] bank;
  logic [RowW-1:0] row;
  logic [BankW-1:0] read_bank_q;
  logic [NumBank-1:0][LineBits-1:0] bank_rdata;
  logic [NumBank-1:0] bank_select;
  logic [NumBank-1:0] bank_write;
  logic [NumBank-1:0][RowW-1:0] bank_row;

  assign bank = way_i[BankW-1:0];
  assign row  = {way_i[L2WayW-1:BankW], set_i};

  // Per-bank enables and row
  // The row is held at zero in the banks not accessed, so each bank has its
  // own address gates and the way and set from S2 drive eight gates rather
  // than the address pins of all 32 macros.
  for (genvar b = 0; b < NumBank; b++) begin : g_bank
    assign bank_select[b] = (read_i || write_i) && bank == BankW'(b);
    assign bank_write[b]  = write_i && bank == BankW'(b);
    assign bank_row[b]    = bank_select[b] ? row : '0;

    for (genvar c = 0; c < NumColumn; c++) begin : g_column
      tg_ram_sp #(
          .Depth(1 << RowW),
          .Width(ChunkBits)
      ) u_ram (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .req_i  (bank_select[b]),
          .we_i   (bank_write[b]),
          .addr_i (bank_row[b]),
          .wdata_i(wdata_i[c*ChunkBits+:ChunkBits]),
          .rdata_o(bank_rdata[b][c*ChunkBits+:ChunkBits])
      );
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_bank_q <= '0;
    end else if (read_i) begin
      read_bank_q <= bank;
    end
  end

  assign rdata_o = bank_rdata[read_bank_q];

  `TG_ASSERT(L2DataOneAccess, !(read_i && write_i))

endmodule
