// Trie queue pool

module kac_walk_pool
  import kac_pkg::*;
#(
    parameter  int unsigned Entries = QueueEntries,
    localparam int unsigned IdxW    = $clog2(Entries),
    localparam int unsigned UsedW  = $clog2(Entries + NumCtx + 1)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   push_i,
    input  kac_ctx_t               push_ctx_i,
    input  kac_ptr_t               push_ptr_i,
    input  kac_rule_t              push_threshold_i,
    output logic                   room_o,
    input  logic      [NumCtx-1:0] pop_i,
    input  logic      [NumCtx-1:0] stop_i,
    input  logic      [NumCtx-1:0] wild_req_i,
    output logic      [NumCtx-1:0] wild_sel_o,
    input  logic                   wild_ok_i,
    input  kac_ptr_t               wild_ptr_i,
    input  kac_rule_t              wild_threshold_i,
    output logic      [NumCtx-1:0] load_req_o,
    input  logic      [NumCtx-1:0] load_sel_i,
    output logic      [NumCtx-1:0] head_valid_o,
    output kac_ptr_t  [NumCtx-1:0] head_ptr_o,
    output kac_rule_t [NumCtx-1:0] head_threshold_o,
    output logic      [NumCtx-1:0] queued_o
);

  `include "kac_assert.svh"

  // Reference state for the checks exists in simulation and in formal runs
`ifndef SYNTHESIS
  `define KAC_WALK_CHECKS
`elsif FORMAL
  `define KAC_WALK_CHECKS
`endif

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [UsedW-1:0] used_t;

  typedef struct packed {
    kac_ptr_t  ptr;
    kac_rule_t threshold;
  } entry_t;

  // Each context keeps its queue head in a register of its own and the rest
  // of its queue as a linked list in the shared body, whose entries and links
  // sit in two register files. Both count against the
  // pool size, so the front end stalls exactly when all entries are used. A
  // loaded wildcard trie counts as well, which can take the count past the
  // pool size, but the body itself never overflows.

  // Body
  logic   [Entries-1:0] free_q;
  logic   [Entries-1:0] free_d;
  logic                 link_we;
  idx_t                 link_waddr;
  idx_t                 link_data;

  // Lists
  idx_t   [ NumCtx-1:0] first_q;
  idx_t   [ NumCtx-1:0] first_d;
  idx_t   [ NumCtx-1:0] last_q;
  idx_t   [ NumCtx-1:0] last_d;
  logic   [ NumCtx-1:0] listed_q;
  logic   [ NumCtx-1:0] listed_d;
  logic   [ NumCtx-1:0] step_q;
  logic   [ NumCtx-1:0] step_d;
  logic   [ NumCtx-1:0] take;

  // Heads
  logic   [ NumCtx-1:0] head_valid_q;
  logic   [ NumCtx-1:0] head_valid_d;
  logic   [ NumCtx-1:0] head_we;
  entry_t               head_wdata;
  logic   [ NumCtx-1:0] fill_q;
  logic   [ NumCtx-1:0] fill_d;
  entry_t               fill_data;

  used_t                used_q;
  used_t                used_d;
  idx_t                 alloc_idx;
  entry_t               push_entry;
  logic   [ NumCtx-1:0] push_ctx;
  logic                 push_direct;
  logic   [ NumCtx-1:0] refill_req;
  logic   [ NumCtx-1:0] drain_req;
  logic   [ NumCtx-1:0] load;
  logic                 load_drop;
  logic                 body_push;
  idx_t                 load_idx;
  logic   [ NumCtx-1:0] wild_cand;
  logic   [ NumCtx-1:0] wild_sel;

  assign push_entry = '{ptr: push_ptr_i, threshold: push_threshold_i};
  assign push_ctx   = push_i ? (NumCtx'(1) << push_ctx_i) : '0;

  // Find the lowest free body entry
  always_comb begin
    alloc_idx = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (free_q[e]) begin
        alloc_idx = idx_t'(e);
      end
    end
  end

  // The head registers take one write per cycle, and a fill from the body goes first. A
  // push to an empty queue goes straight to its head register when the write is free.
  assign push_direct = push_i && !(|fill_q) && !head_valid_q[push_ctx_i] && !listed_q[push_ctx_i];
  assign body_push   = push_i && !push_direct;

  // Refill heads that are empty or taken in this cycle, and drain the queues of stopped contexts
  assign refill_req  = (~head_valid_q | pop_i) & listed_q & ~fill_q & ~step_q & ~stop_i;
  assign drain_req   = stop_i & (head_valid_q | listed_q) & ~step_q;
  assign load_req_o  = refill_req | drain_req;
  assign load        = load_sel_i;
  assign load_drop   = |(load & stop_i);
  assign fill_d      = load & ~stop_i;

  // Load a wildcard trie when nothing else writes a head
  assign wild_cand   = wild_req_i & ~head_valid_q & ~listed_q & ~fill_q & ~stop_i;
  always_comb begin
    wild_sel = '0;
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (wild_cand[c]) begin
        wild_sel = NumCtx'(1) << c;
      end
    end
    if (push_direct || |fill_q) begin
      wild_sel = '0;
    end
  end

  assign wild_sel_o = wild_sel;

  // Read the body at the first entry of the loaded list
  always_comb begin
    load_idx = '0;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      load_idx |= load[c] ? first_q[c] : '0;
    end
  end

  // Body entries, read in the cycle of the load and written to the head in the next
  kac_rf_1r1w #(
      .Depth(Entries),
      .Width($bits(entry_t))
  ) u_body (
      .clk_i  (clk_i),
      .we_i   (body_push),
      .waddr_i(alloc_idx),
      .wdata_i(push_entry),
      .re_i   (|fill_d),
      .raddr_i(load_idx),
      .rdata_o(fill_data)
  );

  // A list steps to its next entry in the cycle after the load, when the link is read
  assign take = load & listed_q & ~(stop_i & head_valid_q);
  assign link_we = body_push && listed_q[push_ctx_i];
  assign link_waddr = last_q[push_ctx_i];

  kac_rf_1r1w #(
      .Depth(Entries),
      .Width(IdxW)
  ) u_link (
      .clk_i  (clk_i),
      .we_i   (link_we),
      .waddr_i(link_waddr),
      .wdata_i(alloc_idx),
      .re_i   (|take),
      .raddr_i(load_idx),
      .rdata_o(link_data)
  );

  // Pick the data of the one head write of this cycle
  always_comb begin
    if (|fill_q) begin
      head_wdata = fill_data;
    end else if (push_direct) begin
      head_wdata = push_entry;
    end else begin
      head_wdata = '{ptr: wild_ptr_i, threshold: wild_threshold_i};
    end
  end

  // Update the heads
  always_comb begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      head_we[c] = fill_q[c] || (push_ctx[c] && push_direct) || (wild_sel[c] && wild_ok_i);
      head_valid_d[c] = head_we[c] || (head_valid_q[c] && !pop_i[c] && !(load[c] && stop_i[c]));
    end
  end

  // Update the lists, where a load takes the list's head entry unless a stopped context drops
  // its head register first
  always_comb begin
    first_d  = first_q;
    last_d   = last_q;
    listed_d = listed_q;
    step_d   = '0;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      logic push;
      logic single;
      push   = push_ctx[c] && !push_direct;
      single = first_q[c] == last_q[c];
      if (step_q[c]) begin
        first_d[c] = link_data;
      end
      if (take[c]) begin
        if (single) begin
          listed_d[c] = 1'b0;
        end else begin
          step_d[c] = 1'b1;
        end
      end
      if (push) begin
        if (!listed_q[c] || (take[c] && single)) begin
          first_d[c] = alloc_idx;
        end
        last_d[c]   = alloc_idx;
        listed_d[c] = 1'b1;
      end
    end
  end

  // Update the free list
  always_comb begin
    logic body_take;
    body_take = |take;
    for (int unsigned e = 0; e < Entries; e++) begin
      free_d[e] = (free_q[e] || (body_take && (load_idx == idx_t'(e)))) &&
          !(body_push && (alloc_idx == idx_t'(e)));
    end
  end

  // Count used entries, heads included
  always_comb begin
    used_t pops;
    pops = '0;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      pops += used_t'(pop_i[c]);
    end
    used_d = used_q + used_t'(push_i) + used_t'(|(wild_sel & {NumCtx{wild_ok_i}})) - pops -
        used_t'(load_drop);
  end

  assign room_o = used_q < used_t'(Entries);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q       <= '1;
      first_q      <= '0;
      last_q       <= '0;
      listed_q     <= '0;
      head_valid_q <= '0;
      fill_q       <= '0;
      step_q       <= '0;
      used_q       <= '0;
    end else begin
      free_q       <= free_d;
      first_q      <= first_d;
      last_q       <= last_d;
      listed_q     <= listed_d;
      head_valid_q <= head_valid_d;
      fill_q       <= fill_d;
      step_q       <= step_d;
      used_q       <= used_d;
    end
  end

  // Head storage, clock-gated per context
  for (genvar c = 0; c < NumCtx; c++) begin : g_head
    entry_t head_q;

`ifdef FORMAL
    always_ff @(posedge clk_i) begin
      if (head_we[c]) begin
        head_q <= head_wdata;
      end
    end
`else
    logic head_clk;

    kac_clkgate u_head_gate (
        .clk_i(clk_i),
        .en_i (head_we[c]),
        .clk_o(head_clk)
    );

    always_ff @(posedge head_clk) begin
      head_q <= head_wdata;
    end
`endif

    assign head_ptr_o[c] = head_q.ptr;
    assign head_threshold_o[c] = head_q.threshold;
  end

  assign head_valid_o = head_valid_q;
  assign queued_o = head_valid_q | listed_q | fill_q;

  // True when no more than one bit is set
  function automatic logic at_most_one(logic [NumCtx-1:0] vector);
    return (vector & (vector - NumCtx'(1))) == '0;
  endfunction

  // Requests
  `KAC_ASSERT(push_room_a, push_i |-> room_o)
  `KAC_ASSERT(push_stop_a, push_i |-> !stop_i[push_ctx_i])
  `KAC_ASSERT(pop_head_a, (pop_i & ~head_valid_q) == '0)
  `KAC_ASSERT(pop_stop_a, (pop_i & stop_i) == '0)
  `KAC_ASSERT(load_sel_a, at_most_one(load_sel_i) && ((load_sel_i & ~load_req_o) == '0))
  `KAC_ASSERT(head_write_a, at_most_one(head_we))

`ifdef KAC_WALK_CHECKS
  // Track each queue's length independently of the links
  localparam int unsigned ListLenW = IdxW + 2;

  logic [NumCtx-1:0][ListLenW-1:0] length_q;
  kac_ctx_t [Entries-1:0] owner_q;
  idx_t [Entries-1:0] link_q;
  logic [NumCtx-1:0] owned_ok;
  logic [NumCtx-1:0] ends_ok;
  logic [Entries-1:0] link_ok;
  logic conserved;
  logic requests_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      length_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        length_q[c] <= length_q[c] + ListLenW'(push_ctx[c]) + ListLenW'(wild_sel[c] && wild_ok_i) -
            ListLenW'(pop_i[c]) -
            ListLenW'(load[c] && stop_i[c]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < Entries; e++) begin
      if (body_push && (alloc_idx == idx_t'(e))) begin
        owner_q[e] <= push_ctx_i;
      end
      if (link_we && (link_waddr == idx_t'(e))) begin
        link_q[e] <= alloc_idx;
      end
    end
  end

  // Check that free, listed and head entries add up and each list owns its entries
  always_comb begin
    int unsigned free_total;
    int unsigned queued_total;
    int unsigned head_total;
    free_total   = 0;
    queued_total = 0;
    head_total   = 0;
    for (int unsigned e = 0; e < Entries; e++) begin
      free_total += 32'(free_q[e]);
    end
    for (int unsigned c = 0; c < NumCtx; c++) begin
      int unsigned owned;
      owned = 32'(head_valid_q[c]) + 32'(fill_q[c]);
      queued_total += 32'(length_q[c]);
      head_total += 32'(head_valid_q[c]) + 32'(fill_q[c]);
      for (int unsigned e = 0; e < Entries; e++) begin
        owned += 32'(!free_q[e] && (owner_q[e] == kac_ctx_t'(c)));
      end
      owned_ok[c] = (owned == 32'(length_q[c])) && (queued_o[c] == (length_q[c] != '0));
      ends_ok[c] = !listed_q[c] || step_q[c] ||
          (!free_q[first_q[c]] && (owner_q[first_q[c]] == kac_ctx_t'(c)) &&
           !free_q[last_q[c]] && (owner_q[last_q[c]] == kac_ctx_t'(c)));
    end
    for (int unsigned e = 0; e < Entries; e++) begin
      kac_ctx_t owner;
      owner = owner_q[e];
      link_ok[e] = free_q[e] || (last_q[owner] == idx_t'(e)) ||
          (!free_q[link_q[e]] && (owner_q[link_q[e]] == owner) && (link_q[e] != idx_t'(e)));
    end
    conserved = (free_total + queued_total - head_total == Entries) &&
        (32'(used_q) == queued_total);
    requests_ok = !(push_i && (!room_o || stop_i[push_ctx_i])) &&
        ((pop_i & ~head_valid_q) == '0) && ((pop_i & stop_i) == '0) &&
        at_most_one(load_sel_i) && ((load_sel_i & ~load_req_o) == '0) && at_most_one(head_we);
  end

  `KAC_ASSERT(pool_conserved_a, conserved)
  `KAC_ASSERT(pool_owned_a, &owned_ok)
  `KAC_ASSERT(pool_ends_a, &ends_ok)
  `KAC_ASSERT(pool_links_a, &link_ok)
  `KAC_ASSERT(pool_requests_a, requests_ok)

  // Check that the pool holds nothing once no context has a queue
  logic drained_ok;

  assign drained_ok = (queued_o != '0) || ((used_q == '0) && (&free_q) && (step_q == '0));

  `KAC_ASSERT(pool_drained_a, drained_ok)

`ifndef FORMAL
  // Mirror every queue in push order, apart from the links and the heads
  entry_t expected_q[NumCtx][$];
  logic [NumCtx-1:0] order_ok;
  logic [NumCtx-1:0] mirror_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        expected_q[c].delete();
      end
    end else begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if ((pop_i[c] || (load[c] && stop_i[c])) && (expected_q[c].size() > 0)) begin
          void'(expected_q[c].pop_front());
        end
        if (push_ctx[c]) begin
          expected_q[c].push_back(push_entry);
        end
        if (wild_sel[c] && wild_ok_i) begin
          expected_q[c].push_back('{ptr: wild_ptr_i, threshold: wild_threshold_i});
        end
      end
    end
  end

  // Compare each pop with the oldest entry pushed. An entry that is lost,
  // repeated or overtaken fails here.
  always_comb begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      entry_t head;
      head = '{ptr: head_ptr_o[c], threshold: head_threshold_o[c]};
      order_ok[c] = !pop_i[c] || ((expected_q[c].size() > 0) && (expected_q[c][0] == head));
      mirror_ok[c] = queued_o[c] == (expected_q[c].size() > 0);
    end
  end

  `KAC_ASSERT(pool_order_a, &order_ok)
  `KAC_ASSERT(pool_mirror_a, &mirror_ok)

  // Follow every list and every queue through the body, as the proof does for its watched trie.
  // The macro build has no stored words to look at, so there only the reads are checked.
  logic [ NumCtx-1:0] step_ok;
  logic [ NumCtx-1:0] chain_ok;
  logic [ NumCtx-1:0] content_ok;
  logic [Entries-1:0] stored_ok;

  always_comb begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      idx_t next;
      idx_t entry;
      int unsigned owned;
      int unsigned front;
      int found;

      // Check the link read for a list step
      next = link_q[first_q[c]];
      step_ok[c] = !step_q[c] ||
          ((link_data == next) && !free_q[next] && (owner_q[next] == kac_ctx_t'(c)));

      // Walk from the first entry and meet the last after every owned entry
      owned = 0;
      for (int unsigned e = 0; e < Entries; e++) begin
        owned += 32'(!free_q[e] && (owner_q[e] == kac_ctx_t'(c)));
      end
      entry = step_q[c] ? next : first_q[c];
      found = -1;
      for (int k = 0; k < Entries; k++) begin
        if (found < 0 && entry == last_q[c]) begin
          found = k;
        end
        entry = link_q[entry];
      end
      chain_ok[c] = listed_q[c] ? (found == int'(owned) - 1) : (owned == 0);

      // Find each mirrored entry in the head register, the returning body read or the list
      content_ok[c] = 32'(length_q[c]) == expected_q[c].size();
      front = 32'(head_valid_q[c]) + 32'(fill_q[c]);
      entry = step_q[c] ? next : first_q[c];
      for (int k = 0; k < expected_q[c].size(); k++) begin
        if (32'(k) < front) begin
          if (head_valid_q[c]) begin
            content_ok[c] &= (head_ptr_o[c] == expected_q[c][k].ptr) &&
                (head_threshold_o[c] == expected_q[c][k].threshold);
          end else begin
            content_ok[c] &= fill_data == expected_q[c][k];
          end
        end else begin
          content_ok[c] &= listed_q[c] && !free_q[entry];
`ifndef KAC_MACROS
          content_ok[c] &= entry_t'(u_body.mem[entry]) == expected_q[c][k];
`endif
          entry = link_q[entry];
        end
      end
    end

    // Compare stored links with their reference, except at the end of each list
    for (int unsigned e = 0; e < Entries; e++) begin
`ifdef KAC_MACROS
      stored_ok[e] = 1'b1;
`else
      stored_ok[e] = free_q[e] || (last_q[owner_q[e]] == idx_t'(e)) || (u_link.mem[e] == link_q[e]);
`endif
    end
  end

  // Loads, list steps and the lists
  `KAC_ASSERT(pool_step_listed_a, (step_q & ~listed_q) == '0)
  `KAC_ASSERT(pool_fill_head_a, (fill_q & head_valid_q) == '0)
  `KAC_ASSERT(pool_one_load_a, at_most_one(fill_q) && at_most_one(step_q))
  `KAC_ASSERT(pool_step_link_a, &step_ok)
  `KAC_ASSERT(pool_chain_a, &chain_ok)
  `KAC_ASSERT(pool_content_a, &content_ok)
  `KAC_ASSERT(pool_stored_link_a, &stored_ok)
`endif

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (conserved);
      assert (&owned_ok);
      assert (&ends_ok);
      assert (&link_ok);
      assert (requests_ok);
    end
  end
`endif
`endif

  `undef KAC_WALK_CHECKS

endmodule
