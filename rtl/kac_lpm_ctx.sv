// LPM lookup context ring

`include "kac_assert.svh"

module kac_lpm_ctx
  import kac_lpm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Key bus
    input  logic           key_valid_i,
    output logic           key_ready_o,
    input  kac_lpm_table_t key_table_i,
    input  kac_lpm_tag_t   key_tag_i,
    input  kac_lpm_addr_t  key_addr_i,

    // Result bus
    output logic                       res_valid_o,
    input  logic                       res_ready_i,
    output kac_lpm_tag_t               res_tag_o,
    output logic                       res_hit_o,
    output kac_lpm_hop_t               res_next_hop_o,
    output logic         [LpmErrW-1:0] res_error_o,

    // Tables and epochs
    input  kac_lpm_root_t  [LpmTables-1:0] root_i,
    input  kac_lpm_epoch_t                 commit_epoch_i,
    output kac_lpm_epoch_t                 drain_epoch_o,

    // Walk
    output kac_lpm_start_t start_o,
    output kac_lpm_ctx_t   head_o,
    input  kac_lpm_ctx_t   key_ctx_i,
    output kac_lpm_addr_t  key_addr_o,
    input  kac_lpm_done_t  done_i,

    // Counters
    output logic           res_fire_o,
    output kac_lpm_count_t res_count_o
);

  // Ring index with a wrap bit
  typedef logic [LpmCtxW:0] ring_ptr_t;

  // Stored at admission
  typedef struct packed {
    kac_lpm_addr_t  addr;
    kac_lpm_tag_t   tag;
    kac_lpm_hop_t   default_hop;
    kac_lpm_epoch_t epoch;
  } ctx_key_t;

  // Stored when the walk ends
  typedef struct packed {
    kac_lpm_leaf_slot_t leaf;
    logic               parity_error;
    logic               format_error;
  } ctx_result_t;

  ring_ptr_t                  head_q;
  ring_ptr_t                  tail_q;
  ring_ptr_t                  count;
  kac_lpm_ctx_t               head;
  kac_lpm_ctx_t               tail;

  // A context is free, walking (busy) or done (busy and done)
  logic          [LpmCtx-1:0] busy_q;
  logic          [LpmCtx-1:0] busy_d;
  logic          [LpmCtx-1:0] done_q;
  logic          [LpmCtx-1:0] done_d;
  logic          [LpmCtx-1:0] walking;

  logic                       key_fire;
  logic                       res_fire;
  kac_lpm_root_t              key_root;
  logic                       key_empty;
  ctx_key_t                   key_in;
  ctx_result_t                done_result;
  ctx_key_t      [LpmCtx-1:0] key_q;
  ctx_result_t   [LpmCtx-1:0] result_q;
  ctx_result_t                head_result;
  logic                       head_error;
  logic                       drain_found;
  kac_lpm_ctx_t               drain_ctx;

  // Ring occupancy
  assign head = head_q[LpmCtxW-1:0];
  assign tail = tail_q[LpmCtxW-1:0];
  assign count = tail_q - head_q;
  assign walking = busy_q & ~done_q;

  // Admit at the tail
  assign key_ready_o = rst_ni && !busy_q[tail];
  assign key_fire = key_valid_i && key_ready_o;
  assign key_root = root_i[key_table_i];
  assign key_empty = key_root.depth == '0;

  assign start_o.valid = key_fire && !key_empty;
  assign start_o.ctx = tail;
  assign start_o.ptr = key_root.ptr;
  assign start_o.depth = key_root.depth;

  assign key_in.addr = key_addr_i;
  assign key_in.tag = key_tag_i;
  assign key_in.default_hop = key_root.default_hop;
  assign key_in.epoch = commit_epoch_i;

  assign done_result.leaf = done_i.result;
  assign done_result.parity_error = done_i.parity_error;
  assign done_result.format_error = done_i.format_error;

  for (genvar c = 0; c < LpmCtx; c++) begin : g_ctx
    logic key_en;
    logic key_clk;
    logic done_hit;
    logic result_en;
    logic result_clk;
    ctx_key_t key_store_q;
    ctx_result_t result_store_q;

    assign key_en = key_fire && (tail == kac_lpm_ctx_t'(c));
    assign done_hit = done_i.valid && (done_i.ctx == kac_lpm_ctx_t'(c));
    assign result_en = done_hit || (key_en && key_empty);

    kac_clkgate u_key_gate (
        .clk_i(clk_i),
        .en_i (key_en),
        .clk_o(key_clk)
    );

    kac_clkgate u_result_gate (
        .clk_i(clk_i),
        .en_i (result_en),
        .clk_o(result_clk)
    );

    always_ff @(posedge key_clk) begin
      key_store_q <= key_in;
    end

    always_ff @(posedge result_clk) begin
      result_store_q <= done_hit ? done_result : '0;
    end

    assign key_q[c] = key_store_q;
    assign result_q[c] = result_store_q;
  end

  // Offer the head result
  assign head_result = result_q[head];
  assign head_error = head_result.parity_error || head_result.format_error;

  assign res_valid_o = rst_ni && busy_q[head] && done_q[head];
  assign res_fire = res_valid_o && res_ready_i;
  assign res_tag_o = key_q[head].tag;
  assign res_hit_o = head_result.leaf.hit && !head_error;
  assign res_next_hop_o = res_hit_o ? head_result.leaf.hop : key_q[head].default_hop;
  assign res_error_o[LpmErrParityBit] = head_result.parity_error;
  assign res_error_o[LpmErrFormatBit] = head_result.format_error;

  assign res_fire_o = res_fire;
  assign res_count_o.hit = res_hit_o;
  assign res_count_o.parity_error = head_result.parity_error;
  assign res_count_o.format_error = head_result.format_error;

  assign head_o = head;
  assign key_addr_o = key_q[key_ctx_i].addr;

  // Update the context states
  always_comb begin
    busy_d = busy_q;
    done_d = done_q;
    if (key_fire) begin
      busy_d[tail] = 1'b1;
      done_d[tail] = key_empty;
    end
    if (done_i.valid) begin
      done_d[done_i.ctx] = 1'b1;
    end
    if (res_fire) begin
      busy_d[head] = 1'b0;
      done_d[head] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      busy_q <= '0;
      done_q <= '0;
    end else begin
      head_q <= head_q + ring_ptr_t'(res_fire);
      tail_q <= tail_q + ring_ptr_t'(key_fire);
      busy_q <= busy_d;
      done_q <= done_d;
    end
  end

  // Find the oldest walking context
  always_comb begin
    drain_found = 1'b0;
    drain_ctx   = head;
    for (int unsigned offset = 0; offset < LpmCtx; offset++) begin
      if (!drain_found && walking[head+kac_lpm_ctx_t'(offset)]) begin
        drain_found = 1'b1;
        drain_ctx   = head + kac_lpm_ctx_t'(offset);
      end
    end
  end

  assign drain_epoch_o = drain_found ? key_q[drain_ctx].epoch : commit_epoch_i;

`ifndef SYNTHESIS
  // Admission sequence numbers, for the order check only
  logic         [LpmCtx-1:0][31:0] seq_q;
  logic         [      31:0]       admit_seq_q;
  logic         [      31:0]       retire_seq_q;
  kac_lpm_ctx_t                    span_low;
  ring_ptr_t                       span;
  logic                            ring_shape_ok;
  logic                            drain_behind_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_seq_q  <= '0;
      retire_seq_q <= '0;
    end else begin
      if (key_fire) begin
        admit_seq_q <= admit_seq_q + 32'd1;
      end
      if (res_fire) begin
        retire_seq_q <= retire_seq_q + 32'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (key_fire) begin
      seq_q[tail] <= admit_seq_q;
    end
  end

  // Check that the busy contexts run from the head to the tail, and that no
  // walking context was admitted before the drain epoch
  always_comb begin
    ring_shape_ok   = 1'b1;
    drain_behind_ok = 1'b1;
    for (int unsigned c = 0; c < LpmCtx; c++) begin
      span_low = kac_lpm_ctx_t'(c) - head;
      span = ring_ptr_t'(span_low);
      if (busy_q[c] != (span < count)) begin
        ring_shape_ok = 1'b0;
      end
      if (walking[c] && (kac_lpm_epoch_t'(key_q[c].epoch - drain_epoch_o) >= 16'h8000)) begin
        drain_behind_ok = 1'b0;
      end
    end
  end
`endif

  // Buses
  `KAC_ASSERT_HANDSHAKE(ctx_key_bus, key_valid_i, key_ready_o, {key_table_i, key_tag_i, key_addr_i})
  `KAC_ASSERT_HANDSHAKE(ctx_result_bus, res_valid_o, res_ready_i, {res_tag_o, res_hit_o,
                                                                   res_next_hop_o, res_error_o})
  `KAC_ASSERT(ctx_key_ready_in_reset, !rst_ni |-> !key_ready_o, clk_i, 1'b1)
  `KAC_ASSERT(ctx_res_valid_in_reset, !rst_ni |-> !res_valid_o, clk_i, 1'b1)
  `KAC_ASSERT_KNOWN(ctx_key_ready_known, key_ready_o)
  `KAC_ASSERT_KNOWN(ctx_res_valid_known, res_valid_o)
  `KAC_ASSERT(ctx_hit_no_error, res_valid_o && res_hit_o |-> res_error_o == '0)
  `KAC_ASSERT(ctx_one_error, res_valid_o |-> !(&res_error_o))

  // Walk interface
  `KAC_ASSERT(ctx_start_free_tail, start_o.valid |-> !busy_q[start_o.ctx] && start_o.ctx == tail)
  `KAC_ASSERT(ctx_start_depth, start_o.valid |-> start_o.depth != '0)
  `KAC_ASSERT(ctx_done_walking, done_i.valid |-> walking[done_i.ctx])

  // Ring
  `KAC_ASSERT(ctx_done_busy, (done_q & ~busy_q) == '0)
  `KAC_ASSERT(ctx_count_range, count <= ring_ptr_t'(LpmCtx))
  `KAC_ASSERT(ctx_ring_shape, ring_shape_ok)
  `KAC_ASSERT(ctx_ready_full, key_ready_o == (count != ring_ptr_t'(LpmCtx)))
  `KAC_ASSERT(ctx_result_order, res_fire |-> seq_q[head] == retire_seq_q)

  // Drain epoch
  `KAC_ASSERT(ctx_drain_idle, walking == '0 |-> drain_epoch_o == commit_epoch_i)
  `KAC_ASSERT(ctx_drain_behind, drain_behind_ok)
  `KAC_ASSERT(ctx_drain_not_ahead, kac_lpm_epoch_t'(commit_epoch_i - drain_epoch_o) < 16'h8000)

  `KAC_COVER(ctx_ring_full, busy_q == '1)
  `KAC_COVER(ctx_ring_wrap, key_fire && tail == kac_lpm_ctx_t'(LpmCtx - 1))
  `KAC_COVER(ctx_all_done_stalled, done_q == '1 && !res_ready_i)
  `KAC_COVER(ctx_depth_zero_key, key_fire && key_empty)
  `KAC_COVER(ctx_drain_moves_stalled,
             res_valid_o && !res_ready_i ##1 res_valid_o && drain_epoch_o != $past(drain_epoch_o))

`ifdef FORMAL
  // These use the checking logic above, so the prover reads the file without SYNTHESIS
  always_comb begin
    if (rst_ni) begin
      assert ((done_q & ~busy_q) == '0);
      assert (count <= ring_ptr_t'(LpmCtx));
      assert (!start_o.valid || (!busy_q[start_o.ctx] && start_o.ctx == tail));
      assert (walking != '0 || drain_epoch_o == commit_epoch_i);
      assert (!start_o.valid || (start_o.depth != '0));
      assert (!done_i.valid || walking[done_i.ctx]);
      assert (ring_shape_ok);
      assert (key_ready_o == (count != ring_ptr_t'(LpmCtx)));
      assert (!res_fire || (seq_q[head] == retire_seq_q));
      assert (!(res_valid_o && res_hit_o) || (res_error_o == '0));
      assert (!res_valid_o || !(&res_error_o));

      // Drain epoch against the admission epochs
      assert (drain_behind_ok);
      assert (kac_lpm_epoch_t'(commit_epoch_i - drain_epoch_o) < 16'h8000);
    end else begin
      assert (!key_ready_o);
      assert (!res_valid_o);
    end
  end
`endif

endmodule
