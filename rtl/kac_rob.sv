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

  typedef logic [IdxW-1:0] kac_rob_idx_t;
  typedef logic [IdxW:0] kac_rob_ptr_t;

  kac_rob_ptr_t             head_q;
  kac_rob_ptr_t             tail_q;
  kac_rob_ptr_t             count;
  kac_rob_idx_t             head_idx;
  kac_rob_idx_t             tail_idx;
  logic                     empty;
  logic                     full;
  logic                     push;
  logic                     pop;
  logic         [Depth-1:0] complete_q;
  logic         [Depth-1:0] complete_d;

  // Slot payloads, not reset
  kac_tag_t     [Depth-1:0] slot_tag;
  kac_epoch_t   [Depth-1:0] slot_epoch;
  kac_result_t  [Depth-1:0] slot_result;

  // Occupancy
  assign head_idx = head_q[IdxW-1:0];
  assign tail_idx = tail_q[IdxW-1:0];
  assign count = tail_q - head_q;
  assign empty = head_q == tail_q;
  assign full = count == kac_rob_ptr_t'(Depth);

  assign slot_avail_o = !full;
  assign slot_tail_o = kac_slot_t'(tail_idx);

  // Head slot offer
  assign res_valid_o = !empty && complete_q[head_idx];
  assign res_tag_o = slot_tag[head_idx];
  assign res_o = slot_result[head_idx];
  assign drain_epoch_o = empty ? commit_epoch_i : slot_epoch[head_idx];

  assign push = alloc_i.valid;
  assign pop = res_valid_o && res_ready_i;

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
      head_q     <= '0;
      tail_q     <= '0;
      complete_q <= '0;
    end else begin
      head_q     <= head_q + kac_rob_ptr_t'(pop);
      tail_q     <= tail_q + kac_rob_ptr_t'(push);
      complete_q <= complete_d;
    end
  end

  // Per-slot storage behind clock gates
  for (genvar slot = 0; slot < Depth; slot++) begin : g_slot
    logic        alloc_en;
    logic        alloc_clk;
    logic        wr_en;
    logic        wr_clk;
    kac_tag_t    tag_q;
    kac_epoch_t  epoch_q;
    kac_result_t result_q;

    assign alloc_en = push && (tail_idx == kac_rob_idx_t'(slot));
    assign wr_en = wr_i.valid && (wr_i.slot[IdxW-1:0] == kac_rob_idx_t'(slot));

    kac_clkgate u_alloc_gate (
        .clk_i(clk_i),
        .en_i (alloc_en),
        .clk_o(alloc_clk)
    );

    kac_clkgate u_wr_gate (
        .clk_i(clk_i),
        .en_i (wr_en),
        .clk_o(wr_clk)
    );

    always_ff @(posedge alloc_clk) begin
      tag_q   <= alloc_i.tag;
      epoch_q <= commit_epoch_i;
    end

    always_ff @(posedge wr_clk) begin
      result_q <= wr_i.result;
    end

    assign slot_tag[slot]    = tag_q;
    assign slot_epoch[slot]  = epoch_q;
    assign slot_result[slot] = result_q;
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

  kac_rob_seq_t             alloc_seq_q;
  kac_rob_seq_t             pop_seq_q;
  kac_rob_seq_t [Depth-1:0] slot_seq_q;
  logic         [Depth-1:0] taken;
  logic                     wr_taken;
  logic                     wr_complete;
  logic                     wr_in_range;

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

`ifdef FORMAL
  (* anyseq *) logic watch_choice;
  assign watch_pick = watch_choice;
`else
  assign watch_pick = 1'b1;
`endif

  assign watch_start  = push && !watch_q && watch_pick;
  assign watch_leaves = pop && watch_q && (watch_ahead_q == '0);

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
  `KAC_ASSERT(rob_drain_head, !empty |-> drain_epoch_o == slot_epoch[head_idx])
  `KAC_ASSERT(rob_drain_idle, empty |-> drain_epoch_o == commit_epoch_i)
  `KAC_ASSERT_HANDSHAKE(rob_res, res_valid_o, res_ready_i, {res_tag_o, res_o})

  // Nothing lost or duplicated
  `KAC_ASSERT(rob_seq_count, alloc_seq_q - pop_seq_q == kac_rob_seq_t'(count))
  `KAC_ASSERT(rob_pop_in_order, pop |-> slot_seq_q[head_idx] == pop_seq_q)
  `KAC_ASSERT(rob_watch_kept, watch_q |-> watch_ahead_q < count)
  `KAC_ASSERT(
      rob_watch_result,
      watch_leaves |-> watch_written_q && res_tag_o == watch_tag_q && res_o == watch_result_q)
  `KAC_ASSERT(rob_watch_drain, watch_q && watch_ahead_q == '0 |-> drain_epoch_o == watch_epoch_q)

  `KAC_ASSERT_KNOWN(rob_res_valid_known, res_valid_o)
  `KAC_ASSERT_KNOWN(rob_slot_avail_known, slot_avail_o)
  `KAC_COVER(rob_full_cover, full && pop)
  `KAC_COVER(rob_out_of_order_cover, wr_i.valid && wr_i.slot[IdxW-1:0] != head_idx)
`endif

`ifdef FORMAL
  logic        res_prev_stall_q;
  kac_tag_t    res_prev_tag_q;
  kac_result_t res_prev_q;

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
      assert (empty || drain_epoch_o == slot_epoch[head_idx]);
      assert (!empty || drain_epoch_o == commit_epoch_i);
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
      if (watch_q) begin
        assert (watch_slot_q == head_idx + watch_ahead_q[IdxW-1:0]);
        assert (slot_tag[watch_slot_q] == watch_tag_q);
        assert (slot_epoch[watch_slot_q] == watch_epoch_q);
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
