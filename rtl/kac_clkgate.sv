// Clock-gate wrapper

`include "kac_assert.svh"

module kac_clkgate (
    input  logic clk_i,
    input  logic en_i,
    output logic clk_o
);

`ifdef KAC_MACROS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (1'b0),
      .GCLK(clk_o)
  );
`else
  logic en_q;

  // Latch the enable while the clock is low to avoid glitches
  always_latch begin
    if (!clk_i) begin
      en_q = en_i;
    end
  end

  assign clk_o = clk_i & en_q;
`endif

  `KAC_ASSERT_KNOWN(clkgate_en_known, en_i, clk_i, 1'b1)

endmodule
