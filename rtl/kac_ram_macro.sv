// ASAP7 fakeram tiling

`include "kac_assert.svh"

module kac_ram_macro #(
    parameter  int unsigned Depth  = 32,
    parameter  int unsigned Width  = 32,
    localparam int unsigned IndexW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic              clk_i,
    input  logic              ce_i,
    input  logic              we_i,
    input  logic [IndexW-1:0] addr_i,
    input  logic [ Width-1:0] wdata_i,
    output logic [ Width-1:0] rdata_o
);

  // Deep rows of 2048 x 39 macros
  localparam int unsigned DeepDepth = 2048;
  localparam int unsigned DeepAddrW = 11;
  localparam int unsigned DeepWidth = 39;
  localparam int unsigned DeepRows = Depth / DeepDepth;
  localparam int unsigned DeepCols = (Width + DeepWidth - 1) / DeepWidth;

  // Tail rows for the words past the last deep row
  localparam int unsigned TailWords = Depth % DeepDepth;
  localparam bit TailSmall = (TailWords <= 32) && (Width <= 46);
  localparam bit TailShort = !TailSmall && (TailWords <= 64);
  localparam bit TailNarrow = !TailSmall && !TailShort && (Width <= 32);
  localparam int unsigned TailDepth = TailSmall ? 32 : TailShort ? 64 : 256;
  localparam int unsigned TailAddrW = $clog2(TailDepth);
  localparam int unsigned TailWidth = TailSmall ? 46 : TailNarrow ? 32 : 256;
  localparam int unsigned TailRows = (TailWords + TailDepth - 1) / TailDepth;
  localparam int unsigned TailCols = (Width + TailWidth - 1) / TailWidth;
  localparam int unsigned TailFirst = DeepRows * DeepDepth / TailDepth;

  // Row selection
  localparam int unsigned NumRows = DeepRows + TailRows;
  localparam int unsigned RowW = (NumRows > 1) ? $clog2(NumRows) : 1;
  localparam int unsigned AddrPadW = 16;

  logic [AddrPadW-1:0] addr_pad;
  logic [Width-1:0] row_rdata[NumRows];
  logic [RowW-1:0] row_d;
  logic [RowW-1:0] row_q;

  assign addr_pad = AddrPadW'(addr_i);

  if (Depth > (1 << AddrPadW)) begin : gen_depth_check
    $error("kac_ram_macro: Depth %0d is above the supported range", Depth);
  end

  // Deep rows
  for (genvar row = 0; row < DeepRows; row++) begin : gen_deep
    logic                          row_ce;
    logic [DeepCols*DeepWidth-1:0] row_wdata;
    logic [DeepCols*DeepWidth-1:0] row_rdata_pad;

    assign row_ce = ce_i && (addr_pad[AddrPadW-1:DeepAddrW] == (AddrPadW - DeepAddrW)'(row));
    assign row_wdata = (DeepCols * DeepWidth)'(wdata_i);
    assign row_rdata[row] = row_rdata_pad[Width-1:0];

    for (genvar col = 0; col < DeepCols; col++) begin : gen_col
      fakeram7_2048x39 u_macro (
          .clk    (clk_i),
          .ce_in  (row_ce),
          .we_in  (we_i),
          .addr_in(addr_pad[DeepAddrW-1:0]),
          .wd_in  (row_wdata[col*DeepWidth+:DeepWidth]),
          .rd_out (row_rdata_pad[col*DeepWidth+:DeepWidth])
      );
    end

    if (DeepCols * DeepWidth > Width) begin : gen_unused
      logic unused_pad;
      assign unused_pad = ^row_rdata_pad[DeepCols*DeepWidth-1:Width];
    end
  end

  // Tail rows, each macro type in its own generate branch
  for (genvar row = 0; row < TailRows; row++) begin : gen_tail
    logic                          row_ce;
    logic [TailCols*TailWidth-1:0] row_wdata;
    logic [TailCols*TailWidth-1:0] row_rdata_pad;

    assign row_ce = ce_i && (addr_pad[AddrPadW-1:TailAddrW] ==
                             (AddrPadW - TailAddrW)'(TailFirst + row));
    assign row_wdata = (TailCols * TailWidth)'(wdata_i);
    assign row_rdata[DeepRows+row] = row_rdata_pad[Width-1:0];

    for (genvar col = 0; col < TailCols; col++) begin : gen_col
      if (TailSmall) begin : gen_32x46
        fakeram_32x46 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce),
            .we_in  (we_i),
            .addr_in(addr_pad[TailAddrW-1:0]),
            .wd_in  (row_wdata[col*TailWidth+:TailWidth]),
            .rd_out (row_rdata_pad[col*TailWidth+:TailWidth])
        );
      end else if (TailShort) begin : gen_64x256
        fakeram7_64x256 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce),
            .we_in  (we_i),
            .addr_in(addr_pad[TailAddrW-1:0]),
            .wd_in  (row_wdata[col*TailWidth+:TailWidth]),
            .rd_out (row_rdata_pad[col*TailWidth+:TailWidth])
        );
      end else if (TailNarrow) begin : gen_256x32
        fakeram7_256x32 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce),
            .we_in  (we_i),
            .addr_in(addr_pad[TailAddrW-1:0]),
            .wd_in  (row_wdata[col*TailWidth+:TailWidth]),
            .rd_out (row_rdata_pad[col*TailWidth+:TailWidth])
        );
      end else begin : gen_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce),
            .we_in  (we_i),
            .addr_in(addr_pad[TailAddrW-1:0]),
            .wd_in  (row_wdata[col*TailWidth+:TailWidth]),
            .rd_out (row_rdata_pad[col*TailWidth+:TailWidth])
        );
      end
    end

    if (TailCols * TailWidth > Width) begin : gen_unused
      logic unused_pad;
      assign unused_pad = ^row_rdata_pad[TailCols*TailWidth-1:Width];
    end
  end

  // Find the row of this access
  if (TailRows == 0) begin : gen_row_deep
    assign row_d = RowW'(addr_pad[AddrPadW-1:DeepAddrW]);
  end else if (DeepRows == 0) begin : gen_row_tail
    assign row_d = RowW'(addr_pad[AddrPadW-1:TailAddrW]);
  end else begin : gen_row_both
    logic in_deep;
    assign in_deep = addr_pad[AddrPadW-1:DeepAddrW] < (AddrPadW - DeepAddrW)'(DeepRows);
    assign row_d = in_deep ? RowW'(addr_pad[AddrPadW-1:DeepAddrW]) :
        RowW'(DeepRows + 32'(addr_pad[AddrPadW-1:TailAddrW]) - TailFirst);
  end

  // Remember the row of the last read, which travels with the read data and
  // is no more reset than the data are. The macros hold their output between
  // reads, as the behavioural RAM does.
  always_ff @(posedge clk_i) begin
    if (ce_i && !we_i) begin
      row_q <= row_d;
    end
  end

  // Select the read row
  always_comb begin
    rdata_o = row_rdata[0];
    for (int unsigned row = 1; row < NumRows; row++) begin
      if (row_q == RowW'(row)) begin
        rdata_o = row_rdata[row];
      end
    end
  end

  if (NumRows == 1) begin : gen_unused_row
    logic unused_row;
    assign unused_row = ^row_q;
  end

  // Keep the tail smaller than one more deep row, which would otherwise be the better tiling
  `KAC_STATIC_ASSERT(ram_tail_fits,
                     TailRows * TailCols * TailDepth * TailWidth < DeepCols * DeepDepth * DeepWidth)

endmodule
