# LPM walk proof with all eight contexts in the ring and four node words

# The ring, the compare stage and the host are modelled in the harness. Keys are
# admitted at the ring tail and freed from the head once their walk is done, as
# kac_lpm_ctx does, and the compare stage answers every read two cycles after its
# grant, ending the walk at the last level or earlier with an error. Commits come
# at most once in three cycles, as kac_lpm_reg guarantees. The node memory returns
# free data, because the compare stage is free as well.

# A walk of depth D that starts while older walks still owe G reads ends within
# (9 D + 3 G + 1) / 2 cycles: 3 D cycles of its own read loop, at most G cycles
# lost to older grants, and a commit in at most every third cycle. With eight
# contexts G is at most 49, so every walk ends within 105 cycles, inside the
# WalkBound of 106 that simulation checks. The harness follows one walk of the
# solver's choice for this bound, which keeps the arithmetic to one copy.

# The prove task closes by k-induction at depth 4, so every property holds in
# every cycle, not only up to a bound. Bitwuzla closes it in about a minute where
# yices does not finish. The cover task reaches a commit in the cycle where a
# read of the same word would be granted, a depth-7 walk, a depth-7 walk that
# waited on both a commit and an older walk (25 cycles), and both error ends.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 30

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define --single-unit -DFORMAL kac_assert_formal.svh kac_lpm_pkg.sv kac_lpm_walk.sv kac_lpm_ram_formal.sv kac_lpm_walk_formal.sv --top kac_lpm_walk_formal
prep -top kac_lpm_walk_formal

[files]
rtl/kac_lpm_pkg.sv
rtl/kac_assert.svh
rtl/kac_lpm_walk.sv

[file kac_assert_formal.svh]
// Assertion macros for the prover

// The prover reads the immediate assertions under FORMAL and the logic that
// simulation keeps for its checks, but not concurrent properties, so these
// empty macros are read first and take the place of kac_assert.svh.
`define KAC_ASSERT_SVH
`define KAC_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define KAC_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define KAC_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define KAC_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define KAC_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define KAC_STATIC_ASSERT(name, cond)

[file kac_lpm_ram_formal.sv]
// Node memory with free read data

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

[file kac_lpm_walk_formal.sv]
// LPM walk in its ring and compare stage

module kac_lpm_walk_formal
  import kac_lpm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Free choices of the ring, the host and the compare stage
    input logic               admit_i,
    input kac_lpm_depth_t     admit_depth_i,
    input kac_lpm_ptr_t       admit_ptr_i,
    input logic               retire_i,
    input kac_lpm_commit_t    commit_i,
    input logic               step_error_i,
    input logic               step_parity_i,
    input kac_lpm_ptr_t       step_next_i,
    input kac_lpm_leaf_slot_t step_result_i,
    input logic               watch_i
);

  localparam int unsigned NodeWords = 4;
  localparam int unsigned ActiveCtx = LpmCtx;
  localparam int unsigned MaxOwed = MaxDepth * (ActiveCtx - 1);
  localparam int unsigned CountW = 8;
  localparam logic [1:0] CommitGap = 2'd3;

  typedef logic [LpmCtxW:0] ring_ptr_t;
  typedef logic [CountW-1:0] count_t;

  kac_lpm_start_t              start;
  kac_lpm_read_t               read;
  kac_lpm_node_t               node;
  kac_lpm_step_t               step;
  kac_lpm_done_t               done;

  // Ring of contexts, admitted at the tail and freed at the head once the walk is done
  ring_ptr_t                   head_q;
  ring_ptr_t                   tail_q;
  ring_ptr_t                   count;
  kac_lpm_ctx_t                head;
  kac_lpm_ctx_t                tail;
  logic           [LpmCtx-1:0] busy_q;
  logic           [LpmCtx-1:0] live_q;
  logic                        admit_fire;
  logic                        retire_fire;

  assign head = head_q[LpmCtxW-1:0];
  assign tail = tail_q[LpmCtxW-1:0];
  assign count = tail_q - head_q;
  assign admit_fire = admit_i && (32'(count) < ActiveCtx);
  assign retire_fire = retire_i && busy_q[head] && !live_q[head];

  assign start.valid = admit_fire && (admit_depth_i != '0);
  assign start.ctx = tail;
  assign start.ptr = admit_ptr_i;
  assign start.depth = admit_depth_i;

  kac_lpm_walk #(
      .NodeWords(NodeWords)
  ) dut (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .commit_i(commit_i),
      .start_i (start),
      .head_i  (head),
      .done_o  (done),
      .read_o  (read),
      .node_o  (node),
      .step_i  (step)
  );

  // Reset in the first cycle only
  logic init_q = 1'b1;
  always @(posedge clk_i) init_q <= 1'b0;
  always @* assume (rst_ni == !init_q);

  // Pointers in range, commits at most once in three cycles, and the address select equal to
  // the commit strobe, as kac_lpm_reg drives them
  logic [1:0] gap_q;
  logic       commit_q;

  always @* begin
    if (rst_ni) begin
      assume (32'(admit_ptr_i) < NodeWords);
      assume (32'(commit_i.addr) < NodeWords);
      assume (!commit_i.valid || (gap_q == CommitGap));
      assume (commit_i.addr_select == commit_i.valid);
      assume (32'(step_next_i) < NodeWords);
    end
  end

  // Answer each read two cycles after its grant
  kac_lpm_read_t data_q;

  always_comb begin
    step.valid = data_q.valid;
    step.ctx = data_q.ctx;
    step.done = data_q.valid && (data_q.last || step_error_i);
    step.next = step_next_i;
    step.result = step_result_i;
    step.parity_error = data_q.valid && step_error_i && step_parity_i;
    step.format_error = data_q.valid && step_error_i && !step_parity_i;
    if (step_error_i) begin
      step.result.hit = 1'b0;
    end
  end

  // Depth and reads of every walk
  kac_lpm_depth_t [LpmCtx-1:0]      depth_q;
  logic           [LpmCtx-1:0][3:0] reads_q;
  count_t                           owed_now;

  always_comb begin
    owed_now = '0;
    for (int unsigned c = 0; c < LpmCtx; c++) begin
      if (live_q[c]) begin
        owed_now += count_t'(depth_q[c]) - count_t'(reads_q[c]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q   <= '0;
      tail_q   <= '0;
      busy_q   <= '0;
      live_q   <= '0;
      data_q   <= '0;
      gap_q    <= CommitGap;
      commit_q <= 1'b0;
    end else begin
      head_q   <= head_q + ring_ptr_t'(retire_fire);
      tail_q   <= tail_q + ring_ptr_t'(admit_fire);
      data_q   <= read;
      commit_q <= commit_i.valid;
      if (commit_i.valid) begin
        gap_q <= 2'd1;
      end else if (gap_q != CommitGap) begin
        gap_q <= gap_q + 2'd1;
      end
      if (retire_fire) begin
        busy_q[head] <= 1'b0;
      end
      if (admit_fire) begin
        busy_q[tail] <= 1'b1;
      end
      if (done.valid) begin
        live_q[done.ctx] <= 1'b0;
      end
      if (start.valid) begin
        live_q[start.ctx] <= 1'b1;
      end
    end
  end

  for (genvar c = 0; c < LpmCtx; c++) begin : g_ctx
    always_ff @(posedge clk_i) begin
      if (start.valid && (start.ctx == kac_lpm_ctx_t'(c))) begin
        depth_q[c] <= start.depth;
        reads_q[c] <= '0;
      end else if (read.valid && (read.ctx == kac_lpm_ctx_t'(c))) begin
        reads_q[c] <= reads_q[c] + 4'd1;
      end
    end
  end

  // Follow one walk of the solver's choice and count its cycles, commits and waits
  logic         watch_q;
  kac_lpm_ctx_t watch_ctx_q;
  count_t       watch_age_q;
  count_t       watch_owed_q;
  count_t       watch_commits_q;
  count_t       watch_commit_waits_q;
  count_t       watch_older_waits_q;
  logic         watch_ready;
  logic         watch_ends;

  assign watch_ready = dut.ready_q[watch_ctx_q];
  assign watch_ends  = done.valid && (done.ctx == watch_ctx_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q              <= 1'b0;
      watch_ctx_q          <= '0;
      watch_age_q          <= '0;
      watch_owed_q         <= '0;
      watch_commits_q      <= '0;
      watch_commit_waits_q <= '0;
      watch_older_waits_q  <= '0;
    end else if (!watch_q) begin
      if (start.valid && watch_i) begin
        watch_q              <= 1'b1;
        watch_ctx_q          <= start.ctx;
        watch_age_q          <= count_t'(1);
        watch_owed_q         <= owed_now;
        watch_commits_q      <= '0;
        watch_commit_waits_q <= '0;
        watch_older_waits_q  <= '0;
      end
    end else begin
      watch_q <= !watch_ends;
      watch_age_q <= watch_age_q + count_t'(1);
      watch_commits_q <= watch_commits_q + count_t'(commit_i.valid);
      watch_commit_waits_q <= watch_commit_waits_q + count_t'(watch_ready && commit_i.valid);
      watch_older_waits_q  <= watch_older_waits_q +
          count_t'(watch_ready && dut.grant && (dut.pick_ctx != watch_ctx_q));
    end
  end

  // Every walk ends once, after exactly its depth in reads
  always_comb begin
    if (rst_ni) begin
      if (done.valid) begin
        assert (live_q[done.ctx]);
        assert (done.parity_error || done.format_error ||
                (reads_q[done.ctx] == 4'(depth_q[done.ctx])));
      end

      // Reads only for live walks, the last one flagged
      if (read.valid) begin
        assert (live_q[read.ctx]);
        assert (reads_q[read.ctx] < 4'(depth_q[read.ctx]));
        assert (read.last == (reads_q[read.ctx] == 4'(depth_q[read.ctx]) - 4'd1));
      end

      // No read in the cycle of a commit
      assert (!(commit_q && read.valid));

      // The watched walk ends within its bound
      if (watch_q) begin
        assert (watch_age_q <= (count_t'(9) * count_t'(depth_q[watch_ctx_q]) +
                                count_t'(3) * watch_owed_q + count_t'(1)) >> 1);
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni) begin
      cover (commit_i.valid && dut.pick_valid && 2'(dut.ptr_q[dut.pick_ctx]) == 2'(commit_i.addr));
      cover (done.valid && !done.parity_error && !done.format_error &&
             depth_q[done.ctx] == kac_lpm_depth_t'(MaxDepth));
      cover (watch_q && watch_ends && !done.parity_error && !done.format_error &&
             depth_q[watch_ctx_q] == kac_lpm_depth_t'(MaxDepth) &&
             watch_commit_waits_q != '0 && watch_older_waits_q != '0);
      cover (done.valid && done.parity_error);
      cover (done.valid && done.format_error);
    end
  end

  // Reads that older walks still owe the watched one
  count_t owed_older;

  always_comb begin
    owed_older = '0;
    for (int unsigned o = 0; o < LpmCtx; o++) begin
      if (live_q[o] && (kac_lpm_ctx_t'(kac_lpm_ctx_t'(o) - head) <
                        kac_lpm_ctx_t'(watch_ctx_q - head))) begin
        owed_older += count_t'(dut.depth_q[o]) - count_t'(dut.level_q[o]) -
            count_t'(dut.flight_q[o]);
      end
    end
  end

  // Induction invariants, all of them true from reset
  always_comb begin
    if (rst_ni) begin
      assert (32'(count) <= ActiveCtx);
      assert (gap_q != 2'd0);
      assert (dut.walking_q == live_q);
      assert ((live_q & ~busy_q) == '0);
      assert (dut.step_expect_q == data_q);
      assert (dut.read_q == read);
      if (read.valid && data_q.valid) begin
        assert (read.ctx != data_q.ctx);
      end

      for (int unsigned c = 0; c < LpmCtx; c++) begin
        logic first;
        logic second;

        // Busy contexts run from the head to the tail
        assert (busy_q[c] == (ring_ptr_t'(kac_lpm_ctx_t'(kac_lpm_ctx_t'(c) - head)) < count));

        // One read in flight, in its data or its step cycle
        first  = read.valid && (read.ctx == kac_lpm_ctx_t'(c));
        second = data_q.valid && (data_q.ctx == kac_lpm_ctx_t'(c));
        assert ((first || second) == dut.flight_q[c]);
        if (first) begin
          assert (read.last == (dut.level_q[c] == dut.depth_q[c] - kac_lpm_depth_t'(1)));
        end
        if (second) begin
          assert (data_q.last == (dut.level_q[c] == dut.depth_q[c] - kac_lpm_depth_t'(1)));
        end

        if (live_q[c]) begin
          assert (depth_q[c] != '0);
          assert (dut.depth_q[c] == depth_q[c]);
          assert (dut.level_q[c] < dut.depth_q[c]);
          assert (32'(dut.ptr_q[c]) < NodeWords);
          assert (reads_q[c] + 4'(first) == 4'(dut.level_q[c]) + 4'(dut.flight_q[c]));
        end
      end

      if (watch_q) begin
        logic   first;
        logic   second;
        count_t grants;

        first  = read.valid && (read.ctx == watch_ctx_q);
        second = data_q.valid && (data_q.ctx == watch_ctx_q);
        grants = count_t'(dut.level_q[watch_ctx_q]) + count_t'(dut.flight_q[watch_ctx_q]);
        assert (live_q[watch_ctx_q]);
        assert (watch_age_q != '0);

        // Every cycle of the walk is a grant, a read in flight or a wait
        assert (watch_age_q - count_t'(1) == count_t'(3) * grants - count_t'(2) * count_t'(first) -
                count_t'(second) + watch_commit_waits_q + watch_older_waits_q);

        // Commits are three cycles apart
        assert (watch_commit_waits_q <= watch_commits_q);
        assert (watch_commits_q <= watch_age_q);
        if (watch_commits_q != '0) begin
          assert (16'(3) * (16'(watch_commits_q) - 16'd1) + 16'(gap_q) < 16'(watch_age_q));
        end

        // Older walks owe no more reads than at the start, less those that held this one up
        assert (32'(watch_owed_q) <= MaxOwed);
        assert (watch_older_waits_q <= watch_owed_q);
        assert (watch_older_waits_q + owed_older <= watch_owed_q);
      end
    end
  end

endmodule
