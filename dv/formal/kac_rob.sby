# Reorder buffer proof at eight slots, by k-induction

# The head cache sits behind clock gates, so the proof runs in multiclock mode from a global
# clock. The harness is read by the Verilog front end because read_slang has no global clock.
# Under FORMAL the reorder buffer replaces its two register files with an array model of the same
# read timing, so the proof can name the stored slots.

# The cover task runs every cover statement, among them the three ways a result or an
# allocation meets the refill of its cache entry. Its depth counts global clock steps, two per
# clock cycle.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 40
multiclock on

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -G Depth=8 --top kac_rob kac_pkg.sv kac_clkgate.sv kac_rob.sv
read_verilog -formal kac_rob_formal.v
prep -top kac_rob_formal

[files]
rtl/kac_pkg.sv
rtl/kac_clkgate.sv
rtl/kac_rob.sv
rtl/kac_assert.svh

[file kac_rob_formal.v]
// Reorder buffer proof harness

module kac_rob_formal (
    input        clk_i,
    input        rst_ni,
    input [ 8:0] alloc_i,
    input [15:0] commit_epoch_i,
    input [36:0] wr_i,
    input        res_ready_i
);

  (* gclk *) reg formal_clk;
  reg started_q = 1'b0;
  reg clk_prev_q = 1'b0;

  wire        slot_avail;
  wire [ 4:0] slot_tail;
  wire        res_valid;
  wire [ 7:0] res_tag;
  wire [30:0] res;
  wire [15:0] drain_epoch;

  // Start in reset and toggle the clock every step
  always @(posedge formal_clk) begin
    started_q  <= 1'b1;
    clk_prev_q <= clk_i;
  end

  always @* begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (clk_i != clk_prev_q);
    end
  end

  kac_rob u_rob (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_i       (alloc_i),
      .commit_epoch_i(commit_epoch_i),
      .slot_avail_o  (slot_avail),
      .slot_tail_o   (slot_tail),
      .wr_i          (wr_i),
      .res_valid_o   (res_valid),
      .res_ready_i   (res_ready_i),
      .res_tag_o     (res_tag),
      .res_o         (res),
      .drain_epoch_o (drain_epoch)
  );

endmodule
