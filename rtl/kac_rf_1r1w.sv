// One-read one-write register file wrapper

`include "kac_assert.svh"

module kac_rf_1r1w #(
    parameter  int unsigned Depth  = 16,
    parameter  int unsigned Width  = 32,
    localparam int unsigned IndexW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,

    // Write port
    input logic              we_i,
    input logic [IndexW-1:0] waddr_i,
    input logic [ Width-1:0] wdata_i,

    // Read port, data in the next cycle and held until the next read. A read
    // of the address written in the same cycle returns the old word, as the
    // fakeregfile macro does when both ports share one clock.
    input  logic              re_i,
    input  logic [IndexW-1:0] raddr_i,
    output logic [ Width-1:0] rdata_o
);

`ifdef KAC_MACROS
  // Tiles of 32 x 46 register files
  localparam int unsigned TileDepth = 32;
  localparam int unsigned TileAddrW = 5;
  localparam int unsigned TileWidth = 46;
  localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned Cols = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned AddrPadW = TileAddrW + RowW;

  logic [AddrPadW-1:0] waddr_pad;
  logic [AddrPadW-1:0] raddr_pad;
  logic [Cols*TileWidth-1:0] wdata_pad;
  logic [Cols*TileWidth-1:0] row_rdata[Rows];
  logic [RowW-1:0] row_q;

  assign waddr_pad = AddrPadW'(waddr_i);
  assign raddr_pad = AddrPadW'(raddr_i);
  assign wdata_pad = (Cols * TileWidth)'(wdata_i);

  for (genvar row = 0; row < Rows; row++) begin : gen_row
    logic row_we;
    logic row_re;

    assign row_we = we_i && (waddr_pad[AddrPadW-1-:RowW] == RowW'(row));
    assign row_re = re_i && (raddr_pad[AddrPadW-1-:RowW] == RowW'(row));

    for (genvar col = 0; col < Cols; col++) begin : gen_col
      fakeregfile_32x46 u_macro (
          .rclk     (clk_i),
          .ren_in   (row_re),
          .raddr_in (raddr_pad[TileAddrW-1:0]),
          .rdata_out(row_rdata[row][col*TileWidth+:TileWidth]),
          .wclk     (clk_i),
          .wen_in   (row_we),
          .waddr_in (waddr_pad[TileAddrW-1:0]),
          .wdata_in (wdata_pad[col*TileWidth+:TileWidth]),
          .wmask_in ('1)
      );
    end
  end

  // Track the row of the last read, which the macros hold until the next
  always_ff @(posedge clk_i) begin
    if (re_i) begin
      row_q <= raddr_pad[AddrPadW-1-:RowW];
    end
  end

  always_comb begin
    rdata_o = row_rdata[0][Width-1:0];
    for (int unsigned row = 1; row < Rows; row++) begin
      if (row_q == RowW'(row)) begin
        rdata_o = row_rdata[row][Width-1:0];
      end
    end
  end

  if (Rows == 1) begin : gen_unused_row
    logic unused_row;
    assign unused_row = ^row_q;
  end

  if (Cols * TileWidth > Width) begin : gen_unused_pad
    logic [Rows-1:0] unused_pad;
    for (genvar row = 0; row < Rows; row++) begin : gen_pad_row
      assign unused_pad[row] = ^row_rdata[row][Cols*TileWidth-1:Width];
    end
  end
`else
  logic [Width-1:0] mem[Depth];
  logic [Width-1:0] rdata_q;

  // Write and read, where a read of the word being written returns the old word
  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem[waddr_i] <= wdata_i;
    end
    if (re_i) begin
      rdata_q <= mem[raddr_i];
    end
  end

  assign rdata_o = rdata_q;
`endif

  `KAC_STATIC_ASSERT(rf_depth_valid, Depth >= 2)
  `KAC_ASSERT(rf_waddr_range, we_i |-> (32'(waddr_i) < Depth), clk_i, 1'b1)
  `KAC_ASSERT(rf_raddr_range, re_i |-> (32'(raddr_i) < Depth), clk_i, 1'b1)

endmodule
