# Walk engine proofs at a reduced size: four pool entries, four node words per
# bank and three active contexts. The compare unit, the root unit, the host and
# the RAM contents are free inputs held to the unit contracts by assumptions.

# The prove task closes by k-induction at depth 4, so the walk's assertions hold
# in every cycle at this size, not only up to a bound. The induction needs the
# invariants at the end of the harness, which tie the walk's context states, read
# counts and pool lists to each other and to the harness state. The harness also
# follows one trie, chosen by the solver, through the pool and checks that it
# leaves its context's queue unchanged and in push order.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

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
  localparam int unsigned NodeWords = 4;
  localparam int unsigned PoolEntries = 4;
  localparam int unsigned PoolIdxW = $clog2(PoolEntries);

  // Context states of the walk
  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateStart = 3'd1;
  localparam logic [2:0] StateReady = 3'd2;
  localparam logic [2:0] StateRead = 3'd3;
  localparam logic [2:0] StateFinish = 3'd4;

  logic                          trie_ready;
  kac_lane_req_t [1:0]           lane_req;
  kac_word_t     [1:0]           lane_word;
  kac_done_t                     done;

  kac_walk #(
      .NodeWords  (NodeWords),
      .PoolEntries(PoolEntries)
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

  // Induction invariants, all of them true from reset
  always_comb begin
    if (rst_ni) begin
      // Environment state against the walk's own reference state
      assert (busy_q == dut.live_q);
      assert (front_q == dut.front_q);
      assert (dut.fe_done_q == dut.front_q);
      if (trie_wait_q) begin
        assert (busy_q[trie_held_q.ctx] && !front_q[trie_held_q.ctx]);
      end

      for (int unsigned c = 0; c < NumCtx; c++) begin
        int unsigned pending;

        // Contexts past the active ones are never allocated
        if (c >= ActiveCtx) begin
          assert (!busy_q[c]);
        end

        assert (dut.state_q[c] <= StateFinish);
        assert (dut.live_q[c] == (dut.state_q[c] != StateIdle));
        assert (dut.flight_q[c] == (dut.state_q[c] == StateRead));
        assert (!(dut.overrun_q[c] && dut.parity_q[c]));
        if (dut.live_q[c] && dut.stopped[c]) begin
          assert (dut.state_q[c] == StateStart || dut.state_q[c] == StateFinish);
        end
        assert (!dut.wild_done_q[c] || dut.fe_done_q[c]);
        if (dut.live_q[c] && dut.wild_done_q[c]) begin
          assert (!dut.u_pool.listed_q[c] && !dut.u_pool.fill_q[c]);
        end

        // One read in flight, named once on the lanes
        pending = 0;
        for (int unsigned l = 0; l < 2; l++) begin
          pending += 32'(dut.lane_req_q[l].valid && (dut.lane_req_q[l].ctx == kac_ctx_t'(c)));
          pending += 32'(req_q[l].valid && (req_q[l].ctx == kac_ctx_t'(c)));
        end
        assert (pending == 32'(dut.state_q[c] == StateRead));

        // Read count and budget
        if (dut.live_q[c]) begin
          assert (dut.reads_q[c] + (BoundW + 1)'(dut.budget[c]) == (BoundW + 1)'(dut.bound_q[c]));
          assert (32'(dut.bound_q[c]) <= MaxBound);
          assert (dut.reads_q[c] <= (BoundW + 1)'(dut.bound_q[c]));
        end
        if (dut.state_q[c] == StateReady) begin
          assert (dut.budget[c] != '0);
        end

        // Queues of idle and finishing contexts are empty
        if (dut.state_q[c] == StateIdle || dut.state_q[c] == StateFinish) begin
          assert (!dut.queued[c]);
          assert (!dut.u_pool.step_q[c]);
        end
        if (dut.state_q[c] == StateFinish) begin
          assert (dut.fe_done_q[c]);
        end

        // Pool list bookkeeping
        assert (!dut.u_pool.step_q[c] || dut.u_pool.listed_q[c]);
        assert (!dut.u_pool.fill_q[c] || !dut.u_pool.head_valid_q[c]);
        if (!dut.queued[c]) begin
          assert (!dut.u_pool.step_q[c]);
        end
      end

      // Lane requests name distinct live contexts
      for (int unsigned l = 0; l < 2; l++) begin
        if (dut.lane_req_q[l].valid) begin
          assert (32'(dut.lane_req_q[l].ctx) < ActiveCtx);
        end
        if (req_q[l].valid) begin
          assert (32'(req_q[l].ctx) < ActiveCtx);
        end
      end

      // Admission ages form an order
      for (int unsigned i = 0; i < ActiveCtx; i++) begin
        for (int unsigned j = 0; j < ActiveCtx; j++) begin
          for (int unsigned k = 0; k < ActiveCtx; k++) begin
            if (dut.u_sched.older[i][j] && dut.u_sched.older[j][k]) begin
              assert (dut.u_sched.older[i][k]);
            end
          end
        end
      end

      // At most one load and one list step at a time
      assert ($countones(dut.u_pool.fill_q) <= 1);
      assert ($countones(dut.u_pool.step_q) <= 1);

      // A list step reads the link of the entry just taken
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (dut.u_pool.step_q[c]) begin
          assert (dut.u_pool.link_data == dut.u_pool.link_q[dut.u_pool.first_q[c]]);
          assert (!dut.u_pool.free_q[dut.u_pool.link_q[dut.u_pool.first_q[c]]]);
          assert (dut.u_pool.owner_q[dut.u_pool.link_q[dut.u_pool.first_q[c]]] == kac_ctx_t'(c));
        end
      end

      // Each list runs from its first entry to its last through every entry it owns
      for (int unsigned c = 0; c < NumCtx; c++) begin
        int unsigned owned;
        int found;
        logic [PoolIdxW-1:0] entry;
        owned = 0;
        for (int unsigned e = 0; e < PoolEntries; e++) begin
          owned += 32'(!dut.u_pool.free_q[e] && (dut.u_pool.owner_q[e] == kac_ctx_t'(c)));
        end
        if (!dut.u_pool.listed_q[c]) begin
          assert (owned == 0);
        end else begin
          entry = dut.u_pool.step_q[c] ? dut.u_pool.link_q[dut.u_pool.first_q[c]]
                                       : dut.u_pool.first_q[c];
          found = -1;
          for (int k = 0; k < PoolEntries; k++) begin
            if (found < 0 && entry == dut.u_pool.last_q[c]) begin
              found = k;
            end
            entry = dut.u_pool.link_q[entry];
          end
          assert (found == int'(owned) - 1);
        end
      end

      // Stored links match their reference copy
      for (int unsigned e = 0; e < PoolEntries; e++) begin
        if (!dut.u_pool.free_q[e] &&
            dut.u_pool.last_q[dut.u_pool.owner_q[e]] != PoolIdxW'(e)) begin
          assert (dut.u_pool.u_link.mem[e] == dut.u_pool.link_q[e]);
        end
      end
    end
  end

  // Follow one trie through the pool, picked by the solver when it is pushed
  localparam int unsigned QueueLenW = PoolIdxW + 2;

  (* anyseq *) logic queue_pick;
  logic                 queue_watch_q;
  kac_ctx_t             queue_ctx_q;
  kac_ptr_t             queue_ptr_q;
  kac_rule_t            queue_threshold_q;
  logic [QueueLenW-1:0] queue_ahead_q;
  logic                 queue_waited_q;
  logic                 queue_front_moves;

  assign queue_front_moves = dut.u_pool.pop_i[queue_ctx_q] ||
      (dut.u_pool.load[queue_ctx_q] && dut.u_pool.stop_i[queue_ctx_q]);

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      queue_watch_q <= 1'b0;
    end else if (queue_watch_q) begin
      if (queue_front_moves) begin
        if (queue_ahead_q == '0) begin
          queue_watch_q <= 1'b0;
        end else begin
          queue_ahead_q  <= queue_ahead_q - 1'b1;
          queue_waited_q <= 1'b1;
        end
      end
    end else if (dut.u_pool.push_i && queue_pick) begin
      queue_watch_q     <= 1'b1;
      queue_ctx_q       <= dut.u_pool.push_ctx_i;
      queue_ptr_q       <= dut.u_pool.push_ptr_i;
      queue_threshold_q <= dut.u_pool.push_threshold_i;
      queue_waited_q    <= 1'b0;
      queue_ahead_q     <= dut.u_pool.length_q[dut.u_pool.push_ctx_i] -
          QueueLenW'(dut.u_pool.pop_i[dut.u_pool.push_ctx_i]) -
          QueueLenW'(dut.u_pool.load[dut.u_pool.push_ctx_i] &&
                     dut.u_pool.stop_i[dut.u_pool.push_ctx_i]);
    end
  end

  // The watched trie leaves its queue unchanged and in push order
  always_comb begin
    if (rst_ni && queue_watch_q) begin
      if (queue_ahead_q == '0 && dut.u_pool.pop_i[queue_ctx_q]) begin
        assert (dut.u_pool.head_ptr_o[queue_ctx_q] == queue_ptr_q);
        assert (dut.u_pool.head_threshold_o[queue_ctx_q] == queue_threshold_q);
      end
      cover (queue_ahead_q == '0 && dut.u_pool.pop_i[queue_ctx_q] && queue_waited_q);
    end
  end

  // Find the watched trie in the head register, the returning body read or the body list

  always_comb begin
    int unsigned front;
    int unsigned hops;
    logic [PoolIdxW-1:0] entry;
    if (rst_ni && queue_watch_q) begin
      assert (32'(queue_ctx_q) < ActiveCtx);
      assert (queue_ahead_q < dut.u_pool.length_q[queue_ctx_q]);
      front = 32'(dut.u_pool.head_valid_q[queue_ctx_q]) + 32'(dut.u_pool.fill_q[queue_ctx_q]);
      if (32'(queue_ahead_q) < front) begin
        if (dut.u_pool.head_valid_q[queue_ctx_q]) begin
          assert (dut.u_pool.head_ptr_o[queue_ctx_q] == queue_ptr_q);
          assert (dut.u_pool.head_threshold_o[queue_ctx_q] == queue_threshold_q);
        end else begin
          assert (dut.u_pool.fill_data == {queue_ptr_q, queue_threshold_q});
        end
      end else begin
        hops = 32'(queue_ahead_q) - front;
        entry = dut.u_pool.step_q[queue_ctx_q] ?
            dut.u_pool.link_q[dut.u_pool.first_q[queue_ctx_q]] : dut.u_pool.first_q[queue_ctx_q];
        for (int unsigned k = 0; k < PoolEntries; k++) begin
          if (k < hops) begin
            entry = dut.u_pool.link_q[entry];
          end
        end
        assert (dut.u_pool.listed_q[queue_ctx_q]);
        assert (!dut.u_pool.free_q[entry]);
        assert (dut.u_pool.u_body.mem[entry] == {queue_ptr_q, queue_threshold_q});
      end
    end
  end

endmodule
