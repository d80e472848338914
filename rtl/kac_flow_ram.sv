// Flow way RAM

`include "kac_assert.svh"

module kac_flow_ram #(
    parameter  int unsigned Depth    = 1024,
    parameter  int unsigned Width    = 32,
    parameter  int unsigned RowWords = 256,
    localparam int unsigned IndexW   = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              ce_i,
    input  logic              we_i,
    input  logic [IndexW-1:0] addr_i,
    input  logic [ Width-1:0] wdata_i,
    output logic [ Width-1:0] rdata_o
);

  localparam int unsigned RowDepth = (Depth < RowWords) ? Depth : RowWords;
  localparam int unsigned Rows = Depth / RowDepth;
  localparam int unsigned RowIndexW = (RowDepth > 1) ? $clog2(RowDepth) : 1;
  localparam int unsigned RowSelW = (IndexW > RowIndexW) ? IndexW - RowIndexW : 1;

  typedef logic [Width-1:0] word_t;

  logic  [Rows-1:0] row_hit;
  word_t [Rows-1:0] row_rdata;

  // Decode the row of the access
  if (Rows == 1) begin : g_row_one
    assign row_hit = 1'b1;
  end else begin : g_row_decode
    for (genvar row = 0; row < Rows; row++) begin : g_row
      assign row_hit[row] = addr_i[IndexW-1:RowIndexW] == RowSelW'(row);
    end
  end

`ifdef KAC_MACROS
  // One single-port RAM per row, each holding its own last read
  for (genvar row = 0; row < Rows; row++) begin : g_row_ram
    kac_ram_sp #(
        .Depth(RowDepth),
        .Width(Width)
    ) u_row (
        .clk_i  (clk_i),
        .ce_i   (ce_i && row_hit[row]),
        .we_i   (we_i),
        .addr_i (addr_i[RowIndexW-1:0]),
        .wdata_i(wdata_i),
        .rdata_o(row_rdata[row])
    );
  end
`else
  word_t mem        [Depth];
  word_t row_rdata_q[ Rows];

  // Model one read or one write per cycle. Each row output holds its last read, as a macro does.
  always_ff @(posedge clk_i) begin
    if (ce_i) begin
      if (we_i) begin
        mem[addr_i] <= wdata_i;
      end else begin
        for (int unsigned row = 0; row < Rows; row++) begin
          if (row_hit[row]) begin
            row_rdata_q[row] <= mem[addr_i];
          end
        end
      end
    end
  end

  for (genvar row = 0; row < Rows; row++) begin : g_row_model
    assign row_rdata[row] = row_rdata_q[row];
  end
`endif

  // Pass the row read last. Its select is kept one-hot, so that the choice is an AND-OR of the
  // row outputs rather than a multiplexer on an encoded row.
  if (Rows == 1) begin : g_out_one
    assign rdata_o = row_rdata[0];
  end else begin : g_out_rows
    logic [Rows-1:0] row_sel_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        row_sel_q <= '0;
      end else if (ce_i && !we_i) begin
        row_sel_q <= row_hit;
      end
    end

    always_comb begin
      rdata_o = '0;
      for (int unsigned row = 0; row < Rows; row++) begin
        rdata_o = rdata_o | (row_rdata[row] & {Width{row_sel_q[row]}});
      end
    end

    `KAC_ASSERT(ram_row_one_hot, $onehot0(row_sel_q))
    `KAC_ASSERT(ram_row_read, ce_i && !we_i |=> $onehot(row_sel_q))
  end

  `KAC_STATIC_ASSERT(ram_depth_valid, Depth >= 2 && (Depth & (Depth - 1)) == 0)
  `KAC_STATIC_ASSERT(ram_row_split, Rows * RowDepth == Depth)
  `KAC_ASSERT(ram_addr_range, ce_i |-> (32'(addr_i) < Depth))
  `KAC_ASSERT(ram_rdata_held, !(ce_i && !we_i) |=> $stable(rdata_o))

endmodule
