# LPM context ring proof at full size, eight contexts, by k-induction

# The key store and the result store sit behind clock gates, so the proof runs in
# multiclock mode from a global clock. Its depths count global clock steps, two
# per clock cycle. A small Verilog wrapper owns the global clock, because
# read_slang has none, and drives the harness, which is read with the design.

# The walk, the host registers and both buses are free inputs. A done names only
# a context whose walk has started and not ended, carries one error flag at most,
# and comes within 106 cycles of the start (WalkBound of kac_lpm_walk, which the
# walk proof shows with one cycle to spare). The commit epoch advances by at most
# one a cycle. Reset can be asserted in any cycle.

# The harness counts the keys in flight and follows one key of the solver's
# choice from admission to its result, so every key leaves exactly once, in
# admission order, with its own tag and result. It also records the admission
# epoch and start order of every walk, and checks that the drain epoch is that of
# the oldest walk that has not ended, or the commit epoch when none is running.

# The prove task closes by k-induction at 4 steps (2 cycles). Bitwuzla closes it
# in about two minutes where yices does not finish. The cover task reaches a full
# ring, the ninth admission after a wrap, all eight contexts done with the result
# bus stalled and the drain epoch moved on, and a watched hit leaving the ring.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40
multiclock on

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define --single-unit -DFORMAL kac_assert_formal.svh kac_lpm_pkg.sv kac_clkgate.sv kac_lpm_ctx.sv kac_lpm_ctx_check.sv --top kac_lpm_ctx_check
read_verilog -formal kac_lpm_ctx_formal.v
prep -top kac_lpm_ctx_formal

[files]
rtl/kac_lpm_pkg.sv
rtl/kac_assert.svh
rtl/kac_clkgate.sv
rtl/kac_lpm_ctx.sv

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

[file kac_lpm_ctx_formal.v]
// LPM context ring proof clock

module kac_lpm_ctx_formal (
    input         clk_i,
    input         rst_ni,
    input         key_valid_i,
    input [  2:0] key_table_i,
    input [  7:0] key_tag_i,
    input [127:0] key_addr_i,
    input         res_ready_i,
    input [239:0] root_i,
    input         epoch_step_i,
    input [  2:0] key_ctx_i,
    input [ 22:0] done_i,
    input         watch_i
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

  kac_lpm_ctx_check u_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .key_valid_i (key_valid_i),
      .key_table_i (key_table_i),
      .key_tag_i   (key_tag_i),
      .key_addr_i  (key_addr_i),
      .res_ready_i (res_ready_i),
      .root_i      (root_i),
      .epoch_step_i(epoch_step_i),
      .key_ctx_i   (key_ctx_i),
      .done_i      (done_i),
      .watch_i     (watch_i)
  );

endmodule

[file kac_lpm_ctx_check.sv]
// LPM context ring harness

module kac_lpm_ctx_check
  import kac_lpm_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           key_valid_i,
    input kac_lpm_table_t                 key_table_i,
    input kac_lpm_tag_t                   key_tag_i,
    input kac_lpm_addr_t                  key_addr_i,
    input logic                           res_ready_i,
    input kac_lpm_root_t  [LpmTables-1:0] root_i,
    input logic                           epoch_step_i,
    input kac_lpm_ctx_t                   key_ctx_i,
    input kac_lpm_done_t                  done_i,
    input logic                           watch_i
);

  localparam int unsigned WalkBound = 106;
  localparam int unsigned AgeW = 7;

  typedef logic [LpmCtxW:0] ring_count_t;
  typedef logic [AgeW-1:0] age_t;

  logic                         key_ready;
  logic                         res_valid;
  kac_lpm_tag_t                 res_tag;
  logic                         res_hit;
  kac_lpm_hop_t                 res_next_hop;
  logic           [LpmErrW-1:0] res_error;
  kac_lpm_epoch_t               epoch_q;
  kac_lpm_epoch_t               drain_epoch;
  kac_lpm_start_t               start;
  kac_lpm_ctx_t                 head;
  kac_lpm_addr_t                key_addr;
  logic                         res_fire;
  kac_lpm_count_t               res_count;

  kac_lpm_ctx dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .key_valid_i   (key_valid_i),
      .key_ready_o   (key_ready),
      .key_table_i   (key_table_i),
      .key_tag_i     (key_tag_i),
      .key_addr_i    (key_addr_i),
      .res_valid_o   (res_valid),
      .res_ready_i   (res_ready_i),
      .res_tag_o     (res_tag),
      .res_hit_o     (res_hit),
      .res_next_hop_o(res_next_hop),
      .res_error_o   (res_error),
      .root_i        (root_i),
      .commit_epoch_i(epoch_q),
      .drain_epoch_o (drain_epoch),
      .start_o       (start),
      .head_o        (head),
      .key_ctx_i     (key_ctx_i),
      .key_addr_o    (key_addr),
      .done_i        (done_i),
      .res_fire_o    (res_fire),
      .res_count_o   (res_count)
  );

  logic                                    key_fire;
  kac_lpm_root_t                           key_root;
  ring_count_t                             flight_q;
  logic           [LpmCtx-1:0]             walk_q;
  kac_lpm_epoch_t [LpmCtx-1:0]             walk_epoch_q;
  age_t           [LpmCtx-1:0]             walk_age_q;
  age_t           [LpmCtx-1:0]             walk_lag_q;
  logic           [LpmCtx-1:0][LpmCtx-1:0] older_q;

  assign key_fire = key_valid_i && key_ready;
  assign key_root = root_i[key_table_i];

  // Walks end once started, within the walk bound, with one error at most
  always @* begin
    if (rst_ni) begin
      if (done_i.valid) begin
        assume (walk_q[done_i.ctx]);
        assume (!(done_i.parity_error && done_i.format_error));
      end
      for (int unsigned c = 0; c < LpmCtx; c++) begin
        assume (!walk_q[c] || (32'(walk_age_q[c]) <= WalkBound));
      end
    end
  end

  // Count keys in flight, advance the commit epoch and record every walk
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
      epoch_q  <= '0;
      walk_q   <= '0;
      older_q  <= '0;
    end else begin
      flight_q <= flight_q + ring_count_t'(key_fire) - ring_count_t'(res_fire);
      epoch_q  <= epoch_q + kac_lpm_epoch_t'(epoch_step_i);
      if (done_i.valid) begin
        walk_q[done_i.ctx] <= 1'b0;
      end
      if (start.valid) begin
        walk_q[start.ctx] <= 1'b1;
        for (int unsigned c = 0; c < LpmCtx; c++) begin
          older_q[c][start.ctx] <= walk_q[c] && !(done_i.valid && done_i.ctx == kac_lpm_ctx_t'(c));
          older_q[start.ctx][c] <= 1'b0;
        end
      end
    end
  end

  for (genvar c = 0; c < LpmCtx; c++) begin : g_walk
    always_ff @(posedge clk_i) begin
      if (start.valid && start.ctx == kac_lpm_ctx_t'(c)) begin
        walk_epoch_q[c] <= epoch_q;
        walk_age_q[c]   <= age_t'(1);
        walk_lag_q[c]   <= age_t'(epoch_step_i);
      end else if (walk_q[c] && walk_age_q[c] != '1) begin
        walk_age_q[c] <= walk_age_q[c] + age_t'(1);
        walk_lag_q[c] <= walk_lag_q[c] + age_t'(epoch_step_i);
      end
    end
  end

  // Follow one key of the solver's choice from admission to result
  logic          watch_q;
  kac_lpm_ctx_t  watch_ahead_q;
  kac_lpm_ctx_t  watch_ctx_q;
  kac_lpm_tag_t  watch_tag_q;
  kac_lpm_addr_t watch_addr_q;
  kac_lpm_hop_t  watch_hop_q;
  logic          watch_done_q;
  kac_lpm_done_t watch_result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q        <= 1'b0;
      watch_ahead_q  <= '0;
      watch_ctx_q    <= '0;
      watch_tag_q    <= '0;
      watch_addr_q   <= '0;
      watch_hop_q    <= '0;
      watch_done_q   <= 1'b0;
      watch_result_q <= '0;
    end else if (watch_q) begin
      if (done_i.valid && done_i.ctx == watch_ctx_q && !watch_done_q) begin
        watch_done_q   <= 1'b1;
        watch_result_q <= done_i;
      end
      if (res_fire) begin
        if (watch_ahead_q == '0) begin
          watch_q <= 1'b0;
        end else begin
          watch_ahead_q <= watch_ahead_q - kac_lpm_ctx_t'(1);
        end
      end
    end else if (key_fire && watch_i) begin
      watch_q        <= 1'b1;
      watch_ahead_q  <= kac_lpm_ctx_t'(flight_q - ring_count_t'(res_fire));
      watch_ctx_q    <= start.valid ? start.ctx : dut.tail;
      watch_tag_q    <= key_tag_i;
      watch_addr_q   <= key_addr_i;
      watch_hop_q    <= key_root.default_hop;
      watch_done_q   <= key_root.depth == '0;
      watch_result_q <= '0;
    end
  end

  // Hold the result bus until it is taken
  logic                          res_wait_q;
  logic [LpmTagW+HopW+LpmErrW:0] res_payload_q;
  logic [LpmTagW+HopW+LpmErrW:0] res_payload;

  assign res_payload = {res_tag, res_hit, res_next_hop, res_error};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_wait_q    <= 1'b0;
      res_payload_q <= '0;
    end else begin
      res_wait_q    <= res_valid && !res_ready_i;
      res_payload_q <= res_payload;
    end
  end

  // Every key leaves exactly once, in order, with its own result
  always_comb begin
    if (rst_ni) begin
      assert (32'(flight_q) <= LpmCtx);
      assert (key_ready == (32'(flight_q) != LpmCtx));
      assert (!res_valid || (flight_q != '0));
      assert (!res_wait_q || (res_valid && res_payload == res_payload_q));
      assert (res_fire == (res_valid && res_ready_i));

      // A key of depth 0 reads no node, any other starts its walk at once
      assert (start.valid == (key_fire && key_root.depth != '0));
      if (start.valid) begin
        assert (start.ptr == key_root.ptr);
        assert (start.depth == key_root.depth);
      end

      if (watch_q) begin
        assert (32'(watch_ahead_q) < 32'(flight_q));
        if (watch_ahead_q == '0 && watch_done_q) begin
          assert (res_valid);
        end
        if (watch_ahead_q == '0 && res_valid) begin
          assert (watch_done_q);
          assert (res_tag == watch_tag_q);
          assert (res_hit == (watch_result_q.result.hit && !watch_result_q.parity_error
                              && !watch_result_q.format_error));
          assert (res_next_hop == (res_hit ? watch_result_q.result.hop : watch_hop_q));
          assert (res_error[LpmErrParityBit] == watch_result_q.parity_error);
          assert (res_error[LpmErrFormatBit] == watch_result_q.format_error);
        end
        if (!watch_done_q && key_ctx_i == watch_ctx_q) begin
          assert (key_addr == watch_addr_q);
        end
      end
    end
  end

  // The drain epoch is that of the oldest walk, or the commit epoch when none is running
  always_comb begin
    if (rst_ni) begin
      if (walk_q == '0) begin
        assert (drain_epoch == epoch_q);
      end
      assert (kac_lpm_epoch_t'(epoch_q - drain_epoch) < 16'h8000);
      for (int unsigned c = 0; c < LpmCtx; c++) begin
        logic oldest;
        oldest = walk_q[c];
        for (int unsigned o = 0; o < LpmCtx; o++) begin
          if (walk_q[o] && older_q[o][c]) begin
            oldest = 1'b0;
          end
        end
        if (oldest) begin
          assert (drain_epoch == walk_epoch_q[c]);
        end
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni) begin
      cover (32'(flight_q) == LpmCtx);
      cover (key_fire && dut.tail_q == ring_count_t'(LpmCtx));
      cover (dut.done_q == '1 && walk_q == '0 && res_valid && !res_ready_i &&
             dut.key_q[LpmCtx-1].epoch != epoch_q);
      cover (watch_q && watch_ahead_q == '0 && res_fire && watch_result_q.valid &&
             watch_result_q.result.hit);
    end
  end

  // Induction invariants, all of them true from reset
  always_comb begin
    if (rst_ni) begin
      assert (flight_q == dut.count);
      assert (walk_q == dut.walking);
      assert (dut.admit_seq_q - dut.retire_seq_q == 32'(dut.count));

      for (int unsigned c = 0; c < LpmCtx; c++) begin
        int unsigned offset;
        offset = 32'(kac_lpm_ctx_t'(kac_lpm_ctx_t'(c) - head));
        if (dut.busy_q[c]) begin
          assert (dut.seq_q[c] == dut.retire_seq_q + offset);
        end
        assert (!older_q[c][c]);
        if (dut.done_q[c]) begin
          assert (!(dut.result_q[c].parity_error && dut.result_q[c].format_error));
        end
        if (walk_q[c]) begin
          assert (walk_epoch_q[c] == dut.key_q[c].epoch);
          assert (walk_age_q[c] != '0);
          assert (32'(walk_age_q[c]) <= WalkBound);
          assert (walk_lag_q[c] <= walk_age_q[c]);
          assert (epoch_q - walk_epoch_q[c] == kac_lpm_epoch_t'(walk_lag_q[c]));
          for (int unsigned o = 0; o < LpmCtx; o++) begin
            if (walk_q[o] && o != c) begin
              assert (older_q[o][c] == (32'(kac_lpm_ctx_t'(kac_lpm_ctx_t'(o) - head)) < offset));
              if (older_q[o][c]) begin
                assert (walk_age_q[o] > walk_age_q[c]);
                assert (walk_lag_q[o] >= walk_lag_q[c]);
              end
            end
          end
        end
      end

      if (watch_q) begin
        assert (watch_ctx_q == head + watch_ahead_q);
        assert (dut.busy_q[watch_ctx_q]);
        assert (dut.key_q[watch_ctx_q].tag == watch_tag_q);
        assert (dut.key_q[watch_ctx_q].addr == watch_addr_q);
        assert (dut.key_q[watch_ctx_q].default_hop == watch_hop_q);
        assert (dut.done_q[watch_ctx_q] == watch_done_q);
        assert (walk_q[watch_ctx_q] == !watch_done_q);
        if (watch_done_q) begin
          assert (dut.result_q[watch_ctx_q].leaf == watch_result_q.result);
          assert (dut.result_q[watch_ctx_q].parity_error == watch_result_q.parity_error);
          assert (dut.result_q[watch_ctx_q].format_error == watch_result_q.format_error);
          assert (!(watch_result_q.parity_error && watch_result_q.format_error));
        end
      end
    end
  end

endmodule
