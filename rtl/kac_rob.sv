// Result reorder buffer

`include "kac_assert.svh"

module kac_rob
  import kac_pkg::*;
#(
    parameter int unsigned Depth = NumSlots
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation at the tail
    input  kac_rob_alloc_t alloc_i,
    input  kac_epoch_t     commit_epoch_i,
    output logic           slot_avail_o,
    output kac_slot_t      slot_tail_o,

    // Result write
    input kac_rob_wr_t wr_i,

    // Result bus
    output logic        res_valid_o,
    input  logic        res_ready_i,
    output kac_tag_t    res_tag_o,
    output kac_result_t res_o,

    // Oldest outstanding epoch
    output kac_epoch_t drain_epoch_o
);

  localparam int unsigned IdxW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CacheDepth = 2;
  localparam int unsigned TagEpochW = TagW + EpochW;
  localparam int unsigned ResultW = $bits(kac_result_t);

  typedef logic [IdxW-1:0] kac_rob_idx_t;
  typedef logic [IdxW:0] kac_rob_ptr_t;

  typedef struct packed {
    kac_tag_t   tag;
    kac_epoch_t epoch;
  } kac_rob_info_t;

  kac_rob_ptr_t                   head_q;
  kac_rob_ptr_t                   tail_q;
  kac_rob_ptr_t                   count;
  kac_rob_idx_t                   head_idx;
  kac_rob_idx_t                   tail_idx;
  kac_rob_idx_t                   fetch_idx;
  kac_rob_idx_t                   wr_offset;
  logic                           empty;
  logic                           full;
  logic                           push;
  logic                           pop;
  logic                           fetch;
  logic                           bypass;
  logic                           wr_direct;
  logic          [     Depth-1:0] complete_q;
  logic          [     Depth-1:0] complete_d;
  logic                           arrive_q;
  logic                           arrive_complete_q;

  // Register file ports
  kac_rob_info_t                  alloc_info;
  kac_rob_info_t                  fetch_info;
  kac_result_t                    fetch_result;

  // Copies of the two oldest slots, indexed by the low slot bit
  kac_rob_info_t [CacheDepth-1:0] cache_info;
  kac_result_t   [CacheDepth-1:0] cache_result;

  // Occupancy
  assign head_idx = head_q[IdxW-1:0];
  assign tail_idx = tail_q[IdxW-1:0];
  assign count = tail_q - head_q;
  assign empty = head_q == tail_q;
  assign full = count == kac_rob_ptr_t'(Depth);

  assign slot_avail_o = !full;
  assign slot_tail_o = kac_slot_t'(tail_idx);

  assign push = alloc_i.valid;
  assign pop = res_valid_o && res_ready_i;

  // Head slot offer
  assign res_valid_o = !empty && complete_q[head_idx];
  assign res_tag_o = cache_info[head_idx[0]].tag;
  assign res_o = cache_result[head_idx[0]];
  assign drain_epoch_o = empty ? commit_epoch_i : cache_info[head_idx[0]].epoch;

  // Slots after the second wait in the register files. A pop reads slot head + 2, which reaches
  // the cache in the next cycle as the second slot, so the head is always cached.
  assign bypass = push && (count - kac_rob_ptr_t'(pop) < kac_rob_ptr_t'(CacheDepth));
  assign fetch = pop && (count > kac_rob_ptr_t'(CacheDepth));
  assign fetch_idx = head_idx + kac_rob_idx_t'(CacheDepth);

  // A result for a cached slot, or for the slot being fetched, goes straight to the cache
  assign wr_offset = wr_i.slot[IdxW-1:0] - head_idx;
  assign wr_direct = wr_i.valid && (wr_offset < kac_rob_idx_t'(CacheDepth)
                                    || (wr_offset == kac_rob_idx_t'(CacheDepth) && pop));

  // Complete flags
  always_comb begin
    complete_d = complete_q;
    if (pop) begin
      complete_d[head_idx] = 1'b0;
    end
    if (wr_i.valid) begin
      complete_d[wr_i.slot[IdxW-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q            <= '0;
      tail_q            <= '0;
      complete_q        <= '0;
      arrive_q          <= 1'b0;
      arrive_complete_q <= 1'b0;
    end else begin
      head_q            <= head_q + kac_rob_ptr_t'(pop);
      tail_q            <= tail_q + kac_rob_ptr_t'(push);
      complete_q        <= complete_d;
      arrive_q          <= fetch;
      arrive_complete_q <= fetch && complete_q[fetch_idx];
    end
  end

  // Tag and epoch at allocation, result at completion
  assign alloc_info = '{tag: alloc_i.tag, epoch: commit_epoch_i};

`ifdef FORMAL
  // Same timing as the register file wrapper, with a read of the word being written left open
  kac_rob_info_t info_mem[Depth];
  kac_result_t result_mem[Depth];
  (* anyseq *) kac_rob_info_t info_collide;
  (* anyseq *) kac_result_t result_collide;

  always_ff @(posedge clk_i) begin
    if (push) begin
      info_mem[tail_idx] <= alloc_info;
    end
    if (wr_i.valid) begin
      result_mem[wr_i.slot[IdxW-1:0]] <= wr_i.result;
    end
    if (fetch) begin
      fetch_info <= (push && tail_idx == fetch_idx) ? info_collide : info_mem[fetch_idx];
      fetch_result <= (wr_i.valid && wr_i.slot[IdxW-1:0] == fetch_idx) ? result_collide
                      : result_mem[fetch_idx];
    end
  end
`else
  kac_rf_1r1w #(
      .Depth(Depth),
      .Width(TagEpochW)
  ) u_info_rf (
      .clk_i  (clk_i),
      .we_i   (push),
      .waddr_i(tail_idx),
      .wdata_i(alloc_info),
      .re_i   (fetch),
      .raddr_i(fetch_idx),
      .rdata_o(fetch_info)
  );

  kac_rf_1r1w #(
      .Depth(Depth),
      .Width(ResultW)
  ) u_result_rf (
      .clk_i  (clk_i),
      .we_i   (wr_i.valid),
      .waddr_i(wr_i.slot[IdxW-1:0]),
      .wdata_i(wr_i.result),
      .re_i   (fetch),
      .raddr_i(fetch_idx),
      .rdata_o(fetch_result)
  );
`endif

  // Head cache, two entries behind clock gates
  for (genvar entry = 0; entry < CacheDepth; entry++) begin : g_cache
    logic          alloc_sel;
    logic          arrive_sel;
    logic          wr_sel;
    logic          info_clk;
    logic          result_clk;
    kac_rob_info_t info_q;
    kac_result_t   result_q;

    assign alloc_sel = bypass && (tail_idx[0] == 1'(entry));
    assign arrive_sel = arrive_q && (head_idx[0] != 1'(entry));
    assign wr_sel = wr_direct && (wr_i.slot[0] == 1'(entry));

    kac_clkgate u_info_gate (
        .clk_i(clk_i),
        .en_i (alloc_sel || arrive_sel),
        .clk_o(info_clk)
    );

    kac_clkgate u_result_gate (
        .clk_i(clk_i),
        .en_i (wr_sel || (arrive_sel && arrive_complete_q)),
        .clk_o(result_clk)
    );

    always_ff @(posedge info_clk) begin
      info_q <= alloc_sel ? alloc_info : fetch_info;
    end

    always_ff @(posedge result_clk) begin
      result_q <= wr_sel ? wr_i.result : fetch_result;
    end

    assign cache_info[entry]   = info_q;
    assign cache_result[entry] = result_q;
  end

  // Checks shared by simulation and the formal proof
`ifndef SYNTHESIS
  `define KAC_ROB_CHECKS
`elsif FORMAL
  `define KAC_ROB_CHECKS
`endif

`ifdef KAC_ROB_CHECKS
  localparam int unsigned SeqW = IdxW + 2;

  typedef logic [SeqW-1:0] kac_rob_seq_t;

  kac_rob_seq_t              alloc_seq_q;
  kac_rob_seq_t              pop_seq_q;
  kac_rob_seq_t  [Depth-1:0] slot_seq_q;
  logic          [Depth-1:0] taken;
  logic                      wr_taken;
  logic                      wr_complete;
  logic                      wr_in_range;
  kac_rob_info_t [Depth-1:0] slot_info;
  kac_result_t   [Depth-1:0] slot_result;

  // Slots between head and tail
  always_comb begin
    kac_rob_idx_t offset;
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      offset      = kac_rob_idx_t'(slot) - head_idx;
      taken[slot] = {1'b0, offset} < count;
    end
  end

  assign wr_in_range = 32'(wr_i.slot) < Depth;
  assign wr_taken = taken[wr_i.slot[IdxW-1:0]];
  assign wr_complete = complete_q[wr_i.slot[IdxW-1:0]];

`ifdef FORMAL
  // The proof reads the register file model itself
  for (genvar slot = 0; slot < Depth; slot++) begin : g_slot_view
    assign slot_info[slot]   = info_mem[slot];
    assign slot_result[slot] = result_mem[slot];
  end
`else
  kac_rob_info_t [Depth-1:0] shadow_info_q;
  kac_result_t   [Depth-1:0] shadow_result_q;

  // Record every slot write beside the register files
  always_ff @(posedge clk_i) begin
    if (push) begin
      shadow_info_q[tail_idx] <= alloc_info;
    end
    if (wr_i.valid) begin
      shadow_result_q[wr_i.slot[IdxW-1:0]] <= wr_i.result;
    end
  end

  assign slot_info   = shadow_info_q;
  assign slot_result = shadow_result_q;
`endif

  // Number every allocation and every return
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_seq_q <= '0;
      pop_seq_q   <= '0;
      slot_seq_q  <= '0;
    end else begin
      if (push) begin
        alloc_seq_q          <= alloc_seq_q + 1'b1;
        slot_seq_q[tail_idx] <= alloc_seq_q;
      end
      if (pop) begin
        pop_seq_q <= pop_seq_q + 1'b1;
      end
    end
  end

  // Follow one allocation from tail to result bus. Simulation watches the next key as soon as the
  // last watched one has left, and the proof lets the solver choose.
  logic         watch_pick;
  logic         watch_q;
  kac_rob_idx_t watch_slot_q;
  kac_rob_ptr_t watch_ahead_q;
  kac_tag_t     watch_tag_q;
  kac_epoch_t   watch_epoch_q;
  logic         watch_written_q;
  kac_result_t  watch_result_q;
  logic         watch_start;
  logic         watch_leaves;
  logic         fetch_wr;
  logic         arrive_wr;
  logic         refill_alloc;

`ifdef FORMAL
  (* anyseq *) logic watch_choice;
  assign watch_pick = watch_choice;
`else
  assign watch_pick = 1'b1;
`endif

  assign watch_start  = push && !watch_q && watch_pick;
  assign watch_leaves = pop && watch_q && (watch_ahead_q == '0);

  // Cache refill collisions: a write to the slot being fetched, a write in the cycle its read
  // data return, and an allocation into the cache while the head leaves
  assign fetch_wr     = fetch && wr_i.valid && (wr_i.slot[IdxW-1:0] == fetch_idx);
  assign arrive_wr    = arrive_q && wr_i.valid && (wr_i.slot[IdxW-1:0] == head_idx + 1'b1);
  assign refill_alloc = push && pop && (count == kac_rob_ptr_t'(CacheDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q         <= 1'b0;
      watch_slot_q    <= '0;
      watch_ahead_q   <= '0;
      watch_tag_q     <= '0;
      watch_epoch_q   <= '0;
      watch_written_q <= 1'b0;
      watch_result_q  <= '0;
    end else if (watch_start) begin
      watch_q         <= 1'b1;
      watch_slot_q    <= tail_idx;
      watch_ahead_q   <= count - kac_rob_ptr_t'(pop);
      watch_tag_q     <= alloc_i.tag;
      watch_epoch_q   <= commit_epoch_i;
      watch_written_q <= 1'b0;
    end else if (watch_q) begin
      if (watch_leaves) begin
        watch_q <= 1'b0;
      end else if (pop) begin
        watch_ahead_q <= watch_ahead_q - 1'b1;
      end
      if (wr_i.valid && (wr_i.slot[IdxW-1:0] == watch_slot_q)) begin
        watch_written_q <= 1'b1;
        watch_result_q  <= wr_i.result;
      end
    end
  end
`endif

`ifndef SYNTHESIS
  // Input contracts
  `KAC_ASSERT(rob_alloc_when_avail, alloc_i.valid |-> slot_avail_o)
  `KAC_ASSERT(rob_wr_in_range, wr_i.valid |-> wr_in_range)
  `KAC_ASSERT(rob_wr_taken_slot, wr_i.valid |-> wr_taken)
  `KAC_ASSERT(rob_wr_once, wr_i.valid |-> !wr_complete)

  // Occupancy and head
  `KAC_ASSERT(rob_count_max, count <= kac_rob_ptr_t'(Depth))
  `KAC_ASSERT(rob_valid_head_complete, res_valid_o |-> !empty && complete_q[head_idx])
  `KAC_ASSERT(rob_complete_taken, (complete_q & ~taken) == '0)
  `KAC_ASSERT(rob_drain_head, !empty |-> drain_epoch_o == slot_info[head_idx].epoch)
  `KAC_ASSERT(rob_drain_idle, empty |-> drain_epoch_o == commit_epoch_i)
  `KAC_ASSERT(
      rob_head_payload,
      res_valid_o |-> res_tag_o == slot_info[head_idx].tag && res_o == slot_result[head_idx])
  `KAC_ASSERT(rob_fetch_behind_cache, arrive_q |-> count >= kac_rob_ptr_t'(CacheDepth))
  `KAC_ASSERT_HANDSHAKE(rob_res, res_valid_o, res_ready_i, {res_tag_o, res_o})

  // Nothing lost or duplicated
  `KAC_ASSERT(rob_seq_count, alloc_seq_q - pop_seq_q == kac_rob_seq_t'(count))
  `KAC_ASSERT(rob_pop_in_order, pop |-> slot_seq_q[head_idx] == pop_seq_q)
  `KAC_ASSERT(rob_watch_kept, watch_q |-> watch_ahead_q < count)
  `KAC_ASSERT(
      rob_watch_result,
      watch_leaves |-> watch_written_q && res_tag_o == watch_tag_q && res_o == watch_result_q)
  `KAC_ASSERT(rob_watch_drain, watch_q && watch_ahead_q == '0 |-> drain_epoch_o == watch_epoch_q)

  // The proof states the induction invariants below on its own, so they stay out of formal runs
  kac_rob_idx_t              second_idx;
  logic                      second_taken;
  logic                      second_done;
  kac_result_t               second_result;
  kac_result_t               second_cached;
  kac_rob_info_t             watch_info;
  logic          [Depth-1:0] written_q;
  logic          [Depth-1:0] seq_ok;

  assign second_idx = head_idx + 1'b1;
  assign second_taken = count >= kac_rob_ptr_t'(CacheDepth);
  assign second_done = second_taken && complete_q[second_idx];
  assign second_result = slot_result[second_idx];
  assign second_cached = cache_result[second_idx[0]];
  assign watch_info = '{tag: watch_tag_q, epoch: watch_epoch_q};

  // Mark each slot written since its allocation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else begin
      if (push) begin
        written_q[tail_idx] <= 1'b0;
      end
      if (wr_i.valid) begin
        written_q[wr_i.slot[IdxW-1:0]] <= 1'b1;
      end
    end
  end

  // Count each taken slot from the head
  always_comb begin
    kac_rob_idx_t offset;
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      offset       = kac_rob_idx_t'(slot) - head_idx;
      seq_ok[slot] = !taken[slot] || (slot_seq_q[slot] == pop_seq_q + kac_rob_seq_t'(offset));
    end
  end

  // Sequence numbers and complete flags of every taken slot
  `KAC_ASSERT(rob_slot_seq, &seq_ok)
  `KAC_ASSERT(rob_slot_complete, ((complete_q ^ written_q) & taken) == '0)

  // Head cache against the slot store
  `KAC_ASSERT(rob_head_cache_info, !empty |-> cache_info[head_idx[0]] == slot_info[head_idx])
  `KAC_ASSERT(rob_head_cache_result,
              !empty && complete_q[head_idx] |-> cache_result[head_idx[0]] == slot_result[head_idx])

  // Second slot, held in the cache or arriving from the register files
  `KAC_ASSERT(rob_second_cache_info,
              second_taken && !arrive_q |-> cache_info[second_idx[0]] == slot_info[second_idx])
  `KAC_ASSERT(rob_second_cache_result, second_done && !arrive_q |-> second_cached == second_result)
  `KAC_ASSERT(rob_arrive_info, second_taken && arrive_q |-> fetch_info == slot_info[second_idx])
  `KAC_ASSERT(rob_arrive_complete,
              second_taken && arrive_q && arrive_complete_q |-> complete_q[second_idx])
  `KAC_ASSERT(rob_arrive_result,
              second_taken && arrive_q && arrive_complete_q |-> fetch_result == second_result)
  `KAC_ASSERT(rob_arrive_direct_result,
              second_done && arrive_q && !arrive_complete_q |-> second_cached == second_result)

  // Watched slot against the slot store
  `KAC_ASSERT(rob_watch_slot, watch_q |-> watch_slot_q == head_idx + watch_ahead_q[IdxW-1:0])
  `KAC_ASSERT(rob_watch_info, watch_q |-> slot_info[watch_slot_q] == watch_info)
  `KAC_ASSERT(rob_watch_complete, watch_q |-> complete_q[watch_slot_q] == watch_written_q)
  `KAC_ASSERT(rob_watch_written,
              watch_q && watch_written_q |-> slot_result[watch_slot_q] == watch_result_q)

  // Known outputs and cover points
  `KAC_ASSERT_KNOWN(rob_res_valid_known, res_valid_o)
  `KAC_ASSERT_KNOWN(rob_slot_avail_known, slot_avail_o)
  `KAC_ASSERT_KNOWN(rob_res_payload_known, res_valid_o ? {res_tag_o, res_o} : '0)
  `KAC_COVER(rob_full_cover, full && pop)
  `KAC_COVER(rob_out_of_order_cover, wr_i.valid && wr_i.slot[IdxW-1:0] != head_idx)
  `KAC_COVER(rob_fetch_write_cover, fetch_wr)
  `KAC_COVER(rob_arrive_write_cover, arrive_wr)
  `KAC_COVER(rob_refill_alloc_cover, refill_alloc)
`endif

`ifdef FORMAL
  kac_rob_idx_t next_idx;
  logic         res_prev_stall_q;
  kac_tag_t     res_prev_tag_q;
  kac_result_t  res_prev_q;

  assign next_idx = head_idx + 1'b1;

  // Previous cycle of the result bus
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_prev_stall_q <= 1'b0;
      res_prev_tag_q   <= '0;
      res_prev_q       <= '0;
    end else begin
      res_prev_stall_q <= res_valid_o && !res_ready_i;
      res_prev_tag_q   <= res_tag_o;
      res_prev_q       <= res_o;
    end
  end

  // Input contracts
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (alloc_i.valid) begin
        assume (slot_avail_o);
      end
      if (wr_i.valid) begin
        assume (wr_in_range);
        assume (wr_taken);
        assume (!wr_complete);
      end
    end
  end

  // Properties
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (count <= kac_rob_ptr_t'(Depth));
      assert (!res_valid_o || (!empty && complete_q[head_idx]));
      assert ((complete_q & ~taken) == '0);
      assert (empty || drain_epoch_o == slot_info[head_idx].epoch);
      assert (!empty || drain_epoch_o == commit_epoch_i);
      assert (!res_valid_o || (res_tag_o == slot_info[head_idx].tag
                               && res_o == slot_result[head_idx]));
      assert (!arrive_q || count >= kac_rob_ptr_t'(CacheDepth));
      assert (!res_prev_stall_q || (res_valid_o && res_tag_o == res_prev_tag_q
                                    && res_o == res_prev_q));
      assert (alloc_seq_q - pop_seq_q == kac_rob_seq_t'(count));
      assert (!pop || slot_seq_q[head_idx] == pop_seq_q);
      assert (!watch_q || watch_ahead_q < count);
      assert (!watch_leaves || (watch_written_q && res_tag_o == watch_tag_q
                                && res_o == watch_result_q));
      assert (!(watch_q && watch_ahead_q == '0) || drain_epoch_o == watch_epoch_q);
    end
  end

  // Reach a full buffer, an out-of-order write and a watched return
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover (full && pop);
      cover (wr_i.valid && wr_i.slot[IdxW-1:0] != head_idx && !complete_q[head_idx]);
      cover (watch_leaves && watch_slot_q == kac_rob_idx_t'(Depth - 1));
    end
  end

  // Record the refill collisions that the watched lookup meets
  logic watch_fetch_wr_q;
  logic watch_arrive_wr_q;
  logic watch_refill_alloc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_fetch_wr_q     <= 1'b0;
      watch_arrive_wr_q    <= 1'b0;
      watch_refill_alloc_q <= 1'b0;
    end else if (watch_start) begin
      watch_fetch_wr_q     <= 1'b0;
      watch_arrive_wr_q    <= 1'b0;
      watch_refill_alloc_q <= refill_alloc;
    end else if (watch_q && wr_i.valid && (wr_i.slot[IdxW-1:0] == watch_slot_q)) begin
      watch_fetch_wr_q  <= fetch_wr;
      watch_arrive_wr_q <= arrive_wr;
    end
  end

  // Reach each refill collision, and a watched lookup that leaves after meeting it
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover (fetch_wr);
      cover (arrive_wr);
      cover (refill_alloc);
      cover (watch_leaves && watch_fetch_wr_q);
      cover (watch_leaves && watch_arrive_wr_q);
      cover (watch_leaves && watch_refill_alloc_q);
    end
  end

  // Induction strengthening, checked in every step
  always_comb begin
    kac_rob_idx_t offset;
    offset = '0;
    if (rst_ni) begin
      for (int unsigned slot = 0; slot < Depth; slot++) begin
        offset = kac_rob_idx_t'(slot) - head_idx;
        if (taken[slot]) begin
          assert (slot_seq_q[slot] == pop_seq_q + kac_rob_seq_t'(offset));
        end
      end

      // Cached slots match the register files, and an arriving read carries its slot
      if (!empty) begin
        assert (cache_info[head_idx[0]] == slot_info[head_idx]);
        assert (!complete_q[head_idx] || cache_result[head_idx[0]] == slot_result[head_idx]);
      end
      if (count >= kac_rob_ptr_t'(CacheDepth)) begin
        if (arrive_q) begin
          assert (fetch_info == slot_info[next_idx]);
          assert (!arrive_complete_q || complete_q[next_idx]);
          assert (!arrive_complete_q || fetch_result == slot_result[next_idx]);
          assert (arrive_complete_q || !complete_q[next_idx]
                  || cache_result[next_idx[0]] == slot_result[next_idx]);
        end else begin
          assert (cache_info[next_idx[0]] == slot_info[next_idx]);
          assert (!complete_q[next_idx] || cache_result[next_idx[0]] == slot_result[next_idx]);
        end
      end

      if (watch_q) begin
        assert (watch_slot_q == head_idx + watch_ahead_q[IdxW-1:0]);
        assert (slot_info[watch_slot_q] == kac_rob_info_t
'{tag: watch_tag_q, epoch: watch_epoch_q}
        );
        assert (complete_q[watch_slot_q] == watch_written_q);
        assert (!watch_written_q || slot_result[watch_slot_q] == watch_result_q);
      end
    end
  end
`endif

`ifdef KAC_ROB_CHECKS
  `undef KAC_ROB_CHECKS
`endif

endmodule
