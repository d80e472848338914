// Single-port RAM wrapper

`include "kac_assert.svh"

module kac_ram_sp #(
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

`ifdef KAC_MACROS
  kac_ram_macro #(
      .Depth(Depth),
      .Width(Width)
  ) u_macro (
      .clk_i  (clk_i),
      .ce_i   (ce_i),
      .we_i   (we_i),
      .addr_i (addr_i),
      .wdata_i(wdata_i),
      .rdata_o(rdata_o)
  );
`else
  logic [Width-1:0] mem[Depth];
  logic [Width-1:0] rdata_q;

  // Model one read or one write per cycle, contents never reset
  always_ff @(posedge clk_i) begin
    if (ce_i) begin
      if (we_i) begin
        mem[addr_i] <= wdata_i;
      end else begin
        rdata_q <= mem[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;
`endif

  `KAC_STATIC_ASSERT(ram_depth_valid, Depth >= 2)
  `KAC_ASSERT(ram_addr_range, ce_i |-> (32'(addr_i) < Depth), clk_i, 1'b1)

endmodule
