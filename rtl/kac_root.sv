// Root table lookup

module kac_root
  import kac_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Host commits
    input kac_commit_t commit_i,

    // Retired probes from the filter
    input  kac_token_t [NumProbes-1:0] token_i,
    output logic                       token_ready_o,

    // Best match of each context
    input kac_best_t [NumCtx-1:0] best_i,

    // Tries to the walk
    output logic      trie_valid_o,
    input  logic      trie_ready_i,
    output kac_trie_t trie_o
);

  localparam int unsigned FifoDepth = 8;
  localparam int unsigned FifoIdxW = $clog2(FifoDepth);
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam int unsigned LaneCountW = $clog2(NumProbes + 1);
  localparam int unsigned VisitedDepth = 16;
  localparam int unsigned VisitedCountW = $clog2(VisitedDepth + 1);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutIdxW = $clog2(OutDepth);
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned RootIdxW = $clog2(RootDepth);

  typedef logic [FifoIdxW-1:0] fifo_idx_t;
  typedef logic [OutIdxW-1:0] out_idx_t;

  // Positive FIFO entry
  typedef struct packed {
    kac_ctx_t      ctx;
    kac_key_type_e key_type;
    kac_hash_t     k1;
    logic          positive;
    logic          last;
  } pos_entry_t;

  // Positive FIFO
  pos_entry_t [FifoDepth-1:0] fifo_q;
  pos_entry_t [FifoDepth-1:0] fifo_d;
  logic [FifoDepth-1:0] fifo_we;
  fifo_idx_t fifo_wr_q, fifo_wr_d;
  fifo_idx_t fifo_rd_q, fifo_rd_d;
  logic [FifoCountW-1:0] fifo_count_q, fifo_count_d;
  logic [NumProbes-1:0][FifoIdxW-1:0] lane_offset;
  logic [LaneCountW-1:0] push_count;

  // Visited set
  kac_hash_t [VisitedDepth-1:0] visited_q;
  logic [VisitedCountW-1:0] visited_count_q, visited_count_d;
  logic [VisitedDepth-1:0] visited_hit;
  logic [VisitedDepth-1:0] visited_we;
  logic visited_full;
  logic repeated;

  // Token at the FIFO head
  pos_entry_t head;
  logic fifo_empty;
  logic needs_read;
  logic drop_only;
  logic check_room;
  logic root_commit;
  logic pop;
  logic record;

  // Root table
  logic ram_ce;
  logic [RootIdxW-1:0] ram_addr;
  logic [RootW-1:0] ram_rdata;

  // Entry check stage
  logic check_valid_q;
  logic check_read_q;
  logic check_last_q;
  kac_ctx_t check_ctx_q;
  kac_key_type_e check_key_type_q;
  kac_root_entry_t entry;
  logic parity_error;
  logic trie_taken;
  kac_trie_t check_trie;
  logic out_push;

  // Output buffer
  kac_trie_t [OutDepth-1:0] out_q;
  logic [OutDepth-1:0] out_we;
  out_idx_t out_wr_q, out_rd_q;
  logic [OutCountW-1:0] out_count_q, out_count_d;
  logic trie_fire;

  // Pack valid lanes at the FIFO tail
  always_comb begin
    push_count = '0;
    for (int unsigned lane = 0; lane < NumProbes; lane++) begin
      lane_offset[lane] = FifoIdxW'(push_count);
      push_count = push_count + LaneCountW'(token_i[lane].valid);
    end
    for (int unsigned slot = 0; slot < FifoDepth; slot++) begin
      fifo_idx_t offset;
      offset = fifo_idx_t'(slot) - fifo_wr_q;
      fifo_we[slot] = 1'b0;
      fifo_d[slot] = '0;
      for (int unsigned lane = 0; lane < NumProbes; lane++) begin
        if (token_i[lane].valid && (lane_offset[lane] == offset)) begin
          fifo_we[slot] = 1'b1;
          fifo_d[slot].ctx = token_i[lane].ctx;
          fifo_d[slot].key_type = token_i[lane].key_type;
          fifo_d[slot].k1 = token_i[lane].k1;
          fifo_d[slot].positive = token_i[lane].positive;
          fifo_d[slot].last = token_i[lane].last;
        end
      end
    end
  end

  for (genvar slot = 0; slot < FifoDepth; slot++) begin : g_fifo
    logic fifo_clk;
    pos_entry_t store_q;

    kac_clkgate u_fifo_gate (
        .clk_i(clk_i),
        .en_i (fifo_we[slot]),
        .clk_o(fifo_clk)
    );

    always_ff @(posedge fifo_clk) begin
      store_q <= fifo_d[slot];
    end

    assign fifo_q[slot] = store_q;
  end

  // Accept four tokens only while four entries are free
  assign token_ready_o = fifo_count_q <= FifoCountW'(FifoDepth - NumProbes);

  // Look up the head token in the visited set
  assign head = fifo_q[fifo_rd_q];
  assign fifo_empty = fifo_count_q == '0;

  always_comb begin
    for (int unsigned slot = 0; slot < VisitedDepth; slot++) begin
      visited_hit[slot] = (VisitedCountW'(slot) < visited_count_q) && (visited_q[slot] == head.k1);
    end
  end

  assign repeated = |visited_hit;
  assign visited_full = visited_count_q == VisitedCountW'(VisitedDepth);
  assign needs_read = head.positive && !repeated;
  assign drop_only = !needs_read && !head.last;

  // Pop when the check stage has somewhere to put its result
  assign root_commit = commit_i.valid && (commit_i.target == CommitRoot);
  assign check_room = (OutCountW'(out_count_q) + OutCountW'(check_valid_q)) < OutCountW'(OutDepth);
  assign pop = !fifo_empty && (drop_only || (check_room && !(needs_read && root_commit)));
  assign record = pop && needs_read && !visited_full;

  // Record a new k1, forget the set after the context's last token
  always_comb begin
    visited_we = '0;
    visited_count_d = visited_count_q;
    if (record) begin
      visited_we[visited_count_q[VisitedCountW-2:0]] = 1'b1;
      visited_count_d = visited_count_q + 1'b1;
    end
    if (pop && head.last) begin
      visited_count_d = '0;
    end
  end

  for (genvar slot = 0; slot < VisitedDepth; slot++) begin : g_visited
    logic visited_clk;
    kac_hash_t store_q;

    kac_clkgate u_visited_gate (
        .clk_i(clk_i),
        .en_i (visited_we[slot]),
        .clk_o(visited_clk)
    );

    always_ff @(posedge visited_clk) begin
      store_q <= head.k1;
    end

    assign visited_q[slot] = store_q;
  end

  // Root table, a commit writes ahead of the read
  assign ram_ce   = root_commit || (pop && needs_read);
  assign ram_addr = root_commit ? commit_i.index[RootIdxW-1:0] : head.k1;

  kac_ram_sp #(
      .Depth(RootDepth),
      .Width(RootW)
  ) u_table (
      .clk_i  (clk_i),
      .ce_i   (ram_ce),
      .we_i   (root_commit),
      .addr_i (ram_addr),
      .wdata_i(commit_i.data[RootW-1:0]),
      .rdata_o(ram_rdata)
  );

  // Carry the token to the check stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= pop && !drop_only;
    end
  end

  always_ff @(posedge clk_i) begin
    check_read_q     <= needs_read;
    check_last_q     <= head.last;
    check_ctx_q      <= head.ctx;
    check_key_type_q <= head.key_type;
  end

  // Check the entry read for the token
  assign entry = kac_root_entry_t'(ram_rdata);
  assign parity_error = check_read_q && (^entry);
  assign trie_taken = check_read_q && !parity_error && entry.valid &&
      (entry.key_type == check_key_type_q) && kac_beats(
      entry.threshold, best_i[check_ctx_q]
  );

  always_comb begin
    check_trie.ctx = check_ctx_q;
    check_trie.has_trie = trie_taken;
    check_trie.ptr = entry.ptr;
    check_trie.threshold = entry.threshold;
    check_trie.parity_error = parity_error;
    check_trie.last = check_last_q;
  end

  assign out_push = check_valid_q && (check_last_q || trie_taken || parity_error);

  // Output buffer
  assign trie_valid_o = out_count_q != '0;
  assign trie_fire = trie_valid_o && trie_ready_i;
  assign trie_o = out_q[out_rd_q];

  always_comb begin
    for (int unsigned slot = 0; slot < OutDepth; slot++) begin
      out_we[slot] = out_push && (out_wr_q == out_idx_t'(slot));
    end
  end

  for (genvar slot = 0; slot < OutDepth; slot++) begin : g_out
    logic out_clk;
    kac_trie_t store_q;

    kac_clkgate u_out_gate (
        .clk_i(clk_i),
        .en_i (out_we[slot]),
        .clk_o(out_clk)
    );

    always_ff @(posedge out_clk) begin
      store_q <= check_trie;
    end

    assign out_q[slot] = store_q;
  end

  // Advance the FIFO and buffer pointers
  assign fifo_wr_d = fifo_wr_q + FifoIdxW'(push_count);
  assign fifo_rd_d = fifo_rd_q + FifoIdxW'(pop);
  assign fifo_count_d = fifo_count_q + FifoCountW'(push_count) - FifoCountW'(pop);
  assign out_count_d = out_count_q + OutCountW'(out_push) - OutCountW'(trie_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_wr_q       <= '0;
      fifo_rd_q       <= '0;
      fifo_count_q    <= '0;
      visited_count_q <= '0;
      out_wr_q        <= '0;
      out_rd_q        <= '0;
      out_count_q     <= '0;
    end else begin
      fifo_wr_q       <= fifo_wr_d;
      fifo_rd_q       <= fifo_rd_d;
      fifo_count_q    <= fifo_count_d;
      visited_count_q <= visited_count_d;
      out_wr_q        <= out_wr_q + out_idx_t'(out_push);
      out_rd_q        <= out_rd_q + out_idx_t'(trie_fire);
      out_count_q     <= out_count_d;
    end
  end

  // Assertions
  `include "kac_assert.svh"

`ifndef SYNTHESIS
  logic [NumCtx-1:0] last_pending_q;
  logic [NumCtx-1:0] last_in;
  logic [NumCtx-1:0] last_out;
  logic ctx_open_q;
  kac_ctx_t ctx_open_id_q;

  always_comb begin
    last_in  = '0;
    last_out = '0;
    for (int unsigned lane = 0; lane < NumProbes; lane++) begin
      if (token_i[lane].valid && token_i[lane].last) begin
        last_in[token_i[lane].ctx] = 1'b1;
      end
    end
    if (trie_fire && trie_o.last) begin
      last_out[trie_o.ctx] = 1'b1;
    end
  end

  // Track lasts in flight and the context being sent
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_pending_q <= '0;
      ctx_open_q     <= 1'b0;
      ctx_open_id_q  <= '0;
    end else begin
      last_pending_q <= (last_pending_q | last_in) & ~last_out;
      if (trie_fire) begin
        ctx_open_q    <= !trie_o.last;
        ctx_open_id_q <= trie_o.ctx;
      end
    end
  end

  for (genvar lane = 0; lane < NumProbes; lane++) begin : g_lane_check
    `KAC_ASSERT(token_positive_or_last,
                token_i[lane].valid |-> token_i[lane].positive || token_i[lane].last)
  end

  // FIFO bounds
  `KAC_ASSERT(fifo_count_bound, fifo_count_q <= FifoCountW'(FifoDepth))
  `KAC_ASSERT(fifo_push_needs_ready, !token_ready_o |-> push_count == '0)
  `KAC_ASSERT(fifo_no_overflow, 32'(fifo_count_q) + 32'(push_count) <= FifoDepth)
  `KAC_ASSERT(
      fifo_count_pointers,
      (fifo_count_q == FifoCountW'(FifoDepth)) || (fifo_idx_t'(fifo_wr_q - fifo_rd_q) == fifo_idx_t'(fifo_count_q)))
  `KAC_ASSERT(out_count_bound, out_count_q <= OutCountW'(OutDepth))
  `KAC_ASSERT(out_no_overflow, out_push |-> (out_count_q < OutCountW'(OutDepth)) || trie_fire)
  `KAC_ASSERT(visited_count_bound, visited_count_q <= VisitedCountW'(VisitedDepth))

  // Root reads
  `KAC_ASSERT(no_read_in_commit_cycle, root_commit |-> !(pop && needs_read))
  `KAC_ASSERT(commit_index_range, root_commit |-> 32'(commit_i.index) < RootDepth)

  // Tries
  `KAC_ASSERT_HANDSHAKE(trie_stable, trie_valid_o, trie_ready_i, trie_o)
  `KAC_ASSERT(trie_carries_news,
              trie_valid_o |-> trie_o.has_trie || trie_o.parity_error || trie_o.last)
  `KAC_ASSERT(trie_single_error, trie_valid_o |-> !(trie_o.has_trie && trie_o.parity_error))
  `KAC_ASSERT(last_once_in, (last_in & last_pending_q & ~last_out) == '0)
  `KAC_ASSERT(last_once_out, (last_out & ~last_pending_q) == '0)
  `KAC_ASSERT(ctx_in_order, trie_fire && ctx_open_q |-> trie_o.ctx == ctx_open_id_q)

  // Count positive lengths per key
  logic [LenW:0] positives_q;
  logic [LenW:0] positives_now;
  logic          key_closed;

  // Tokens of one cycle come from one window row, so they belong to one context
  always_comb begin
    positives_now = positives_q;
    key_closed = 1'b0;
    for (int unsigned lane = 0; lane < NumProbes; lane++) begin
      positives_now += (LenW + 1)'(token_i[lane].valid && token_i[lane].positive);
      key_closed |= token_i[lane].valid && token_i[lane].last;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      positives_q <= '0;
    end else begin
      positives_q <= key_closed ? '0 : positives_now;
    end
  end

  // Positive lengths per key
  `KAC_COVER(fe_positive_lengths_0, key_closed && positives_now == 0)
  `KAC_COVER(fe_positive_lengths_1, key_closed && positives_now == 1)
  `KAC_COVER(fe_positive_lengths_2_to_4, key_closed && positives_now inside {[2 : 4]})
  `KAC_COVER(fe_positive_lengths_5_to_16, key_closed && positives_now inside {[5 : 16]})
  `KAC_COVER(fe_positive_lengths_over_16, key_closed && positives_now > 16)

  // Visited set
  `KAC_COVER(fe_repeated_k1_dropped, pop && head.positive && repeated)
  `KAC_COVER(fe_visited_full, pop && needs_read && visited_full)

  // Root entry checks
  `KAC_COVER(fe_root_invalid, check_valid_q && check_read_q && !parity_error && !entry.valid)
  `KAC_COVER(
      fe_root_other_type,
      check_valid_q && check_read_q && !parity_error && entry.valid && entry.key_type != check_key_type_q)
  `KAC_COVER(
      fe_root_beaten,
      check_valid_q && check_read_q && !parity_error && entry.valid && entry.key_type == check_key_type_q && !kac_beats(
      entry.threshold, best_i[check_ctx_q]))
  `KAC_COVER(err_root_parity_valid,
             check_valid_q && parity_error && entry.valid && entry.key_type == check_key_type_q)
  `KAC_COVER(err_root_parity_other_type,
             check_valid_q && parity_error && entry.valid && entry.key_type != check_key_type_q)

  // A commit holds back a read of the same entry
  `KAC_COVER(
      host_commit_read_root,
      root_commit && !fifo_empty && needs_read && check_room && head.k1 == commit_i.index[RootIdxW-1:0])
`endif

endmodule
