// Trie queue pool

module kac_walk_pool
  import kac_pkg::*;
#(
    parameter  int unsigned Entries  = QueueEntries,
    parameter  int unsigned NumPorts = 3,
    localparam int unsigned IdxW     = $clog2(Entries)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     push_i,
    input  kac_ctx_t                 push_ctx_i,
    input  kac_ptr_t                 push_ptr_i,
    input  kac_rule_t                push_threshold_i,
    output logic                     room_o,
    input  kac_ctx_t  [NumPorts-1:0] port_ctx_i,
    input  logic      [NumPorts-1:0] port_pop_i,
    output kac_ptr_t  [NumPorts-1:0] port_ptr_o,
    output kac_rule_t [NumPorts-1:0] port_threshold_o,
    input  logic      [  NumCtx-1:0] flush_i,
    output logic      [  NumCtx-1:0] nonempty_o
);

  `include "kac_assert.svh"

  // Reference state for the checks exists in simulation and in formal runs
`ifndef SYNTHESIS
  `define KAC_WALK_CHECKS
`elsif FORMAL
  `define KAC_WALK_CHECKS
`endif

  typedef logic [IdxW-1:0] idx_t;

  typedef struct packed {
    kac_ctx_t  owner;
    kac_ptr_t  ptr;
    kac_rule_t threshold;
  } entry_t;

  entry_t [ Entries-1:0] entry;
  idx_t   [ Entries-1:0] link;
  logic   [ Entries-1:0] free_q;
  logic   [ Entries-1:0] free_d;
  logic   [ Entries-1:0] entry_we;
  logic   [ Entries-1:0] link_we;

  idx_t   [  NumCtx-1:0] head_q;
  idx_t   [  NumCtx-1:0] head_d;
  idx_t   [  NumCtx-1:0] tail_q;
  idx_t   [  NumCtx-1:0] tail_d;
  logic   [  NumCtx-1:0] nonempty_q;
  logic   [  NumCtx-1:0] nonempty_d;

  idx_t                  alloc_idx;
  entry_t                push_entry;
  idx_t   [NumPorts-1:0] port_head;
  idx_t   [NumPorts-1:0] port_link;
  logic                  pops_ok;

  // Find the lowest free entry
  always_comb begin
    alloc_idx = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (free_q[e]) begin
        alloc_idx = idx_t'(e);
      end
    end
  end

  // Pops name distinct, nonempty lists
  always_comb begin
    pops_ok = 1'b1;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      pops_ok &= !port_pop_i[p] || nonempty_q[port_ctx_i[p]];
      for (int unsigned q = p + 1; q < NumPorts; q++) begin
        pops_ok &= !(port_pop_i[p] && port_pop_i[q] && (port_ctx_i[p] == port_ctx_i[q]));
      end
    end
  end

  assign room_o = |free_q;
  assign nonempty_o = nonempty_q;

  // Read each port's head entry
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    assign port_head[p] = head_q[port_ctx_i[p]];
    assign port_ptr_o[p] = entry[port_head[p]].ptr;
    assign port_threshold_o[p] = entry[port_head[p]].threshold;
    assign port_link[p] = link[port_head[p]];
  end

  // Update the free list
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      logic popped;
      logic flushed;
      popped = 1'b0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        popped |= port_pop_i[p] && (port_head[p] == idx_t'(e));
      end
      flushed = !free_q[e] && flush_i[entry[e].owner];
      entry_we[e] = push_i && (alloc_idx == idx_t'(e));
      link_we[e] = push_i && nonempty_q[push_ctx_i] && (tail_q[push_ctx_i] == idx_t'(e));
      free_d[e] = (free_q[e] || popped || flushed) && !entry_we[e];
    end
  end

  // Update each context's list
  always_comb begin
    head_d = head_q;
    tail_d = tail_q;
    nonempty_d = nonempty_q;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      logic pop;
      logic push;
      logic single;
      idx_t pop_link;
      pop = 1'b0;
      pop_link = '0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (port_pop_i[p] && (port_ctx_i[p] == kac_ctx_t'(c))) begin
          pop = 1'b1;
          pop_link = port_link[p];
        end
      end
      push   = push_i && (push_ctx_i == kac_ctx_t'(c));
      single = head_q[c] == tail_q[c];

      if (flush_i[c]) begin
        nonempty_d[c] = 1'b0;
      end else begin
        if (pop && !single) begin
          head_d[c] = pop_link;
        end
        if (push) begin
          if (!nonempty_q[c] || (pop && single)) begin
            head_d[c] = alloc_idx;
          end
          tail_d[c] = alloc_idx;
          nonempty_d[c] = 1'b1;
        end else if (pop && single) begin
          nonempty_d[c] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      head_q <= '0;
      tail_q <= '0;
      nonempty_q <= '0;
    end else begin
      free_q <= free_d;
      head_q <= head_d;
      tail_q <= tail_d;
      nonempty_q <= nonempty_d;
    end
  end

  assign push_entry = '{owner: push_ctx_i, ptr: push_ptr_i, threshold: push_threshold_i};

  // Entry storage, clock-gated per entry
  for (genvar e = 0; e < Entries; e++) begin : g_entry
    entry_t entry_q;
    idx_t   link_q;

`ifdef FORMAL
    // Formal runs see a plain enable in place of the gated clock
    always_ff @(posedge clk_i) begin
      if (entry_we[e]) begin
        entry_q <= push_entry;
      end
      if (link_we[e]) begin
        link_q <= alloc_idx;
      end
    end
`else
    logic entry_clk;
    logic link_clk;

    kac_clkgate u_entry_gate (
        .clk_i(clk_i),
        .en_i (entry_we[e]),
        .clk_o(entry_clk)
    );

    kac_clkgate u_link_gate (
        .clk_i(clk_i),
        .en_i (link_we[e]),
        .clk_o(link_clk)
    );

    always_ff @(posedge entry_clk) begin
      entry_q <= push_entry;
    end

    always_ff @(posedge link_clk) begin
      link_q <= alloc_idx;
    end
`endif

    assign entry[e] = entry_q;
    assign link[e]  = link_q;
  end

  // Requests
  `KAC_ASSERT(push_room_a, push_i |-> room_o)
  `KAC_ASSERT(push_flush_a, push_i |-> !flush_i[push_ctx_i])
  `KAC_ASSERT(pop_ports_a, pops_ok)

`ifdef KAC_WALK_CHECKS
  // Track each list's length independently of the links
  localparam int unsigned ListLenW = IdxW + 1;

  logic [NumCtx-1:0][ListLenW-1:0] length_q;
  logic [NumCtx-1:0] owned_ok;
  logic [NumCtx-1:0] ends_ok;
  logic [Entries-1:0] link_ok;
  logic conserved;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      length_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        logic pop;
        pop = 1'b0;
        for (int unsigned p = 0; p < NumPorts; p++) begin
          pop |= port_pop_i[p] && (port_ctx_i[p] == kac_ctx_t'(c));
        end
        if (flush_i[c]) begin
          length_q[c] <= '0;
        end else begin
          length_q[c] <= length_q[c] + ListLenW'(push_i && (push_ctx_i == kac_ctx_t'(c))) - ListLenW'(pop);
        end
      end
    end
  end

  // Check that free and listed entries add up and each list owns its entries
  always_comb begin
    int unsigned total;
    total = 0;
    for (int unsigned e = 0; e < Entries; e++) begin
      total += 32'(free_q[e]);
    end
    for (int unsigned c = 0; c < NumCtx; c++) begin
      int unsigned owned;
      owned = 0;
      total += 32'(length_q[c]);
      for (int unsigned e = 0; e < Entries; e++) begin
        owned += 32'(!free_q[e] && (entry[e].owner == kac_ctx_t'(c)));
      end
      owned_ok[c] = (owned == 32'(length_q[c])) && (nonempty_q[c] == (length_q[c] != '0));
      ends_ok[c] = !nonempty_q[c] ||
          (!free_q[head_q[c]] && (entry[head_q[c]].owner == kac_ctx_t'(c)) &&
           !free_q[tail_q[c]] && (entry[tail_q[c]].owner == kac_ctx_t'(c)) &&
           ((head_q[c] == tail_q[c]) == (length_q[c] == ListLenW'(1))));
    end
    for (int unsigned e = 0; e < Entries; e++) begin
      kac_ctx_t owner;
      owner = entry[e].owner;
      link_ok[e] = free_q[e] || (tail_q[owner] == idx_t'(e)) ||
          (!free_q[link[e]] && (entry[link[e]].owner == owner) && (link[e] != idx_t'(e)));
    end
    conserved = total == Entries;
  end

  `KAC_ASSERT(pool_conserved_a, conserved)
  `KAC_ASSERT(pool_owned_a, &owned_ok)
  `KAC_ASSERT(pool_ends_a, &ends_ok)
  `KAC_ASSERT(pool_links_a, &link_ok)

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (conserved);
      assert (&owned_ok);
      assert (&ends_ok);
      assert (&link_ok);
      assert (!push_i || (room_o && !flush_i[push_ctx_i]));
      assert (pops_ok);
    end
  end
`endif
`endif

  `undef KAC_WALK_CHECKS

endmodule
