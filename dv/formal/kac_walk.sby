# Walk engine proofs at a reduced size: four pool entries, four node words per
# bank and three active contexts. The compare unit, the root unit, the host and
# the RAM contents are free inputs held to the unit contracts by assumptions.
# The bmc task is bounded at 13 cycles. An unbounded PDR run did not converge within
# 25 minutes, so no unbounded result is claimed.

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 13
cover: mode cover
cover: depth 24

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DFORMAL -I . kac_pkg.sv kac_rf_1r1w.sv kac_walk_sched.sv kac_walk_pool.sv kac_walk.sv kac_ram_formal.sv kac_walk_formal.sv --top kac_walk_formal
prep -top kac_walk_formal

[files]
../../rtl/kac_pkg.sv
../../rtl/kac_assert.svh
../../rtl/kac_rf_1r1w.sv
../../rtl/kac_walk_sched.sv
../../rtl/kac_walk_pool.sv
../../rtl/kac_walk.sv

[file kac_ram_formal.sv]
// Node bank with free read data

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

  (* anyseq *) logic [Width-1:0] rdata;

  assign rdata_o = rdata;

endmodule

[file kac_walk_formal.sv]
// Walk engine in a constrained environment

module kac_walk_formal
  import kac_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input kac_table_cfg_t [NumTables-1:0] cfg_i,
    input kac_commit_t                    commit_i,
    input kac_alloc_t                     alloc_i,
    input logic                           trie_valid_i,
    input kac_trie_t                      trie_i,
    input kac_best_t      [   NumCtx-1:0] best_i,
    input kac_lane_resp_t [          1:0] lane_resp_i
);

  localparam int unsigned ActiveCtx = 3;
  localparam int unsigned MaxBound = 3;

  logic                          trie_ready;
  kac_lane_req_t [1:0]           lane_req;
  kac_word_t     [1:0]           lane_word;
  kac_done_t                     done;

  kac_walk #(
      .NodeWords  (4),
      .PoolEntries(4)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg_i),
      .commit_i    (commit_i),
      .alloc_i     (alloc_i),
      .trie_valid_i(trie_valid_i),
      .trie_ready_o(trie_ready),
      .trie_i      (trie_i),
      .best_i      (best_i),
      .lane_req_o  (lane_req),
      .lane_word_o (lane_word),
      .lane_resp_i (lane_resp_i),
      .done_o      (done)
  );

  // Reset in the first cycle only
  logic init_q = 1'b1;
  always @(posedge clk_i) init_q <= 1'b0;
  always @* assume (rst_ni == !init_q);

  // Lookups in flight and their front ends, as the key queue and root unit see them
  logic [NumCtx-1:0] busy_q;
  logic [NumCtx-1:0] front_q;
  logic              trie_wait_q;
  kac_trie_t         trie_held_q;
  kac_lane_req_t [1:0] req_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q <= '0;
      front_q <= '0;
      trie_wait_q <= 1'b0;
      req_q <= '0;
    end else begin
      if (done.valid) busy_q[done.ctx] <= 1'b0;
      if (alloc_i.valid) begin
        busy_q[alloc_i.ctx] <= 1'b1;
        front_q[alloc_i.ctx] <= 1'b0;
      end
      if (trie_valid_i && trie_ready && trie_i.last) front_q[trie_i.ctx] <= 1'b1;
      trie_wait_q <= trie_valid_i && !trie_ready;
      trie_held_q <= trie_i;
      req_q <= lane_req;
    end
  end

  always @* begin
    if (rst_ni) begin
      // Allocate free contexts only, with small bounds
      if (alloc_i.valid) begin
        assume (32'(alloc_i.ctx) < ActiveCtx);
        assume (!busy_q[alloc_i.ctx]);
        assume (32'(alloc_i.bound) <= MaxBound);
      end

      // Tries only for live lookups whose front end is still running
      if (trie_valid_i) begin
        assume (busy_q[trie_i.ctx] && !front_q[trie_i.ctx]);
        assume (!(alloc_i.valid && (alloc_i.ctx == trie_i.ctx)));
      end
      if (trie_wait_q) begin
        assume (trie_valid_i && (trie_i == trie_held_q));
      end

      // Each lane answers the read it was given two cycles after issue
      for (int l = 0; l < 2; l++) begin
        assume (lane_resp_i[l].valid == req_q[l].valid);
        assume (lane_resp_i[l].ctx == req_q[l].ctx);
      end
    end
  end

  // Reachability
  always @* begin
    if (rst_ni) begin
      cover (done.valid && done.overrun);
      cover (done.valid && done.parity_error);
      cover (done.valid && !done.overrun && !done.parity_error && dut.wild_done_q[done.ctx]);
      cover (!trie_ready);
      cover (lane_req[0].valid && lane_req[1].valid);
    end
  end

endmodule
