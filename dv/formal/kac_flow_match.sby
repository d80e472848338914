# Flow match proof, by k-induction

# The result queue sits behind clock gates, so the proof runs in multiclock
# mode from a global clock. A small Verilog wrapper owns the global clock,
# because read_slang has none, and drives the harness. Depths count global
# clock steps, two per clock cycle.

# The harness drives kac_flow_match at its ports. The memory grants a lookup
# only while room is given and marks its data cycle in the next cycle, never
# together with an engine read. The refresh queue is a counter that grows by
# the posts and is popped at will. Slot words, settings, the engine key and the
# result bus ready are free. Reset can be asserted in any cycle. The harness
# follows one grant of the solver's choice, whose lookup carries tag 1 while
# every other lookup carries tag 0, so a lost, repeated or reordered result
# shows as a wrong tag on the result bus. The unit's own formal block is read
# too, so its assertions are proved under the same contracts.

# The unit has no bucket parameter, and its queues keep their shipped depth of
# eight results and eight refreshes. The prove task closes at 8 steps (4
# cycles). Its induction helpers at the end of the harness name the queue
# pointers, the select stage and the stored tags of the unit.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 48
multiclock on

[engines]
smtbmc yices

[script]
read_slang -I . -D FORMAL kac_pkg.sv kac_flow_pkg.sv kac_clkgate.sv kac_flow_match.sv kac_flow_match_formal.sv --top kac_flow_match_formal
read_verilog -formal kac_flow_match_clock.v
prep -top kac_flow_match_clock

[files]
kac_flow_match_formal.sv
../../rtl/kac_pkg.sv
../../rtl/kac_flow_pkg.sv
../../rtl/kac_assert.svh
../../rtl/kac_clkgate.sv
../../rtl/kac_flow_match.sv

[file kac_flow_match_clock.v]
// Flow match proof clock

module kac_flow_match_clock (
    input          clk_i,
    input          rst_ni,
    input  [135:0] cfg_i,
    input          lookup_fire_i,
    input  [328:0] data_i,
    input  [2799:0] rdata_i,
    input  [306:0] upd_key_i,
    input          refresh_pop_i,
    input          res_ready_i,
    input          watch_i
);

  (* gclk *) reg formal_clk;
  reg started_q = 1'b0;
  reg clk_prev_q = 1'b0;
  reg rst_prev_q = 1'b0;

  // Start in reset, toggle the clock every step, and move reset only while the clock is low
  always @(posedge formal_clk) begin
    started_q  <= 1'b1;
    clk_prev_q <= clk_i;
    rst_prev_q <= rst_ni;
  end

  always @* begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (clk_i != clk_prev_q);
      if (clk_i) begin
        assume (rst_ni == rst_prev_q);
      end
    end
  end

  kac_flow_match_formal u_harness (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .lookup_fire_i(lookup_fire_i),
      .data_i       (data_i),
      .rdata_i      (rdata_i),
      .upd_key_i    (upd_key_i),
      .refresh_pop_i(refresh_pop_i),
      .res_ready_i  (res_ready_i),
      .watch_i      (watch_i)
  );

endmodule
