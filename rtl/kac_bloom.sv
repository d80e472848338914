// Bloom filter probe window

module kac_bloom
  import kac_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Host commits
    input kac_commit_t commit_i,

    // Probe groups from the hash unit
    input  logic           grp_valid_i,
    output logic           grp_ready_o,
    input  kac_probe_grp_t grp_i,

    // Retired probes to the root unit
    output kac_token_t [NumProbes-1:0] token_o,
    input  logic                       token_ready_i
);

  localparam int unsigned Halves = 2;
  localparam int unsigned OccW = $clog2(WindowDepth + 1);
  localparam int unsigned GrpCountW = $clog2(NumProbes + 1);
  localparam int unsigned LaneW = $clog2(NumProbes);
  localparam int unsigned BankLsb = FilterRowW + FilterBitW;
  localparam int unsigned HalfBit = FilterBankIdxW + FilterRowW;

  typedef logic [WindowIdxW-1:0] slot_t;
  typedef logic [WindowDepth-1:0] slot_vec_t;
  typedef logic [FilterBankIdxW-1:0] bank_t;
  typedef logic [FilterRowW-1:0] row_t;
  typedef logic [FilterBitW-1:0] bit_t;

  // Stored part of a window entry
  typedef struct packed {
    kac_ctx_t      ctx;
    kac_key_type_e key_type;
    kac_len_t      len;
    kac_hash_t     k1;
    kac_hash_t     k2;
    logic          last;
  } entry_t;

  // Window pointers and occupancy
  slot_t head_q, head_d;
  slot_t tail_q, tail_d;
  logic [OccW-1:0] count_q, count_d;

  // Entry state, one bit per entry
  slot_vec_t valid_q, valid_d;
  slot_vec_t pos_q, pos_d;
  slot_vec_t [Halves-1:0] need_q, need_d;
  slot_vec_t [Halves-1:0] done_q, done_d;

  // Entry storage
  entry_t [WindowDepth-1:0] entry_q;
  entry_t [WindowDepth-1:0] entry_d;
  slot_vec_t write_en;
  slot_vec_t write_valid;
  slot_vec_t [Halves-1:0] granted;
  slot_vec_t [Halves-1:0] returned;
  slot_vec_t [Halves-1:0] cleared;
  kac_hash_t [Halves-1:0][WindowDepth-1:0] index;

  // Arbitration
  slot_vec_t at_or_after_head;
  slot_vec_t [WindowDepth-1:0] older;
  slot_vec_t [Halves-1:0][FilterBanksPerHalf-1:0] request;
  slot_vec_t [Halves-1:0][FilterBanksPerHalf-1:0] grant;
  logic [Halves-1:0][FilterBanksPerHalf-1:0] grant_any;
  slot_t [Halves-1:0][FilterBanksPerHalf-1:0] grant_slot;
  row_t [Halves-1:0][FilterBanksPerHalf-1:0] grant_row;
  bit_t [Halves-1:0][FilterBanksPerHalf-1:0] grant_bit;
  logic [Halves-1:0][FilterBanksPerHalf-1:0] commit_hit;

  // Filter banks and read return
  logic [Halves-1:0][FilterBanksPerHalf-1:0] ram_ce;
  row_t [Halves-1:0][FilterBanksPerHalf-1:0] ram_addr;
  logic [Halves-1:0][FilterBanksPerHalf-1:0][FilterWordW-1:0] ram_rdata;
  logic [Halves-1:0][FilterBanksPerHalf-1:0] read_valid_q;
  slot_t [Halves-1:0][FilterBanksPerHalf-1:0] read_slot_q;
  bit_t [Halves-1:0][FilterBanksPerHalf-1:0] read_bit_q;
  logic [Halves-1:0][FilterBanksPerHalf-1:0] read_hit;

  // Group intake
  logic grp_fire;
  logic [GrpCountW-1:0] grp_count;
  logic [GrpCountW-1:0] grp_probes;
  logic [OccW-1:0] free_slots;

  // Retirement
  slot_t [NumProbes-1:0] retire_slot;
  logic [NumProbes-1:0] retire_lane;
  logic [GrpCountW-1:0] retire_count;
  logic retire_run;
  slot_vec_t retire;
  slot_vec_t resolved;

  // Count probes of the group, an empty last group still takes one entry
  always_comb begin
    grp_probes = '0;
    for (int unsigned lane = 0; lane < NumProbes; lane++) begin
      grp_probes = grp_probes + GrpCountW'(grp_i.probe[lane].valid);
    end
    grp_count = (grp_probes == '0 && grp_i.last) ? GrpCountW'(1) : grp_probes;
  end

  // Slots retiring in this cycle can take the group
  assign free_slots = OccW'(WindowDepth) - count_q + OccW'(retire_count);
  assign grp_ready_o = OccW'(grp_count) <= free_slots;
  assign grp_fire = grp_valid_i && grp_ready_o;

  // Place the group's probes at the tail
  always_comb begin
    for (int unsigned slot = 0; slot < WindowDepth; slot++) begin
      slot_t offset;
      kac_probe_t probe;
      offset = slot_t'(slot) - tail_q;
      probe = grp_i.probe[offset[LaneW-1:0]];
      write_en[slot] = grp_fire && (32'(offset) < 32'(grp_count));
      write_valid[slot] = probe.valid;
      entry_d[slot].ctx = grp_i.ctx;
      entry_d[slot].key_type = grp_i.key_type;
      entry_d[slot].len = probe.valid ? probe.len : '0;
      entry_d[slot].k1 = probe.valid ? probe.k1 : '0;
      entry_d[slot].k2 = probe.valid ? probe.k2 : '0;
      entry_d[slot].last = grp_i.last && (32'(offset) + 1 == 32'(grp_count));
    end
  end

  // Store entries through per-entry clock gates
  for (genvar slot = 0; slot < WindowDepth; slot++) begin : g_entry
    logic entry_clk;

    kac_clkgate u_entry_gate (
        .clk_i(clk_i),
        .en_i (write_en[slot]),
        .clk_o(entry_clk)
    );

    entry_t store_q;

    always_ff @(posedge entry_clk) begin
      store_q <= entry_d[slot];
    end

    assign entry_q[slot] = store_q;
  end

  // Split each stored index into its half
  always_comb begin
    for (int unsigned slot = 0; slot < WindowDepth; slot++) begin
      index[0][slot] = entry_q[slot].k1;
      index[1][slot] = entry_q[slot].k2;
    end
  end

  // Build the age order from the head pointer
  always_comb begin
    for (int unsigned slot = 0; slot < WindowDepth; slot++) begin
      at_or_after_head[slot] = slot_t'(slot) >= head_q;
    end
    for (int unsigned slot = 0; slot < WindowDepth; slot++) begin
      for (int unsigned other = 0; other < WindowDepth; other++) begin
        if (at_or_after_head[slot]) begin
          older[slot][other] = at_or_after_head[other] && (other < slot);
        end else begin
          older[slot][other] = at_or_after_head[other] || (other < slot);
        end
      end
    end
  end

  // Grant each bank to its oldest requester
  always_comb begin
    for (int unsigned half = 0; half < Halves; half++) begin
      for (int unsigned bank = 0; bank < FilterBanksPerHalf; bank++) begin
        commit_hit[half][bank] = commit_i.valid && (commit_i.target == CommitFilter) &&
            (commit_i.index[HalfBit] == half[0]) &&
            (commit_i.index[FilterRowW+:FilterBankIdxW] == bank_t'(bank));
        for (int unsigned slot = 0; slot < WindowDepth; slot++) begin
          request[half][bank][slot] = valid_q[slot] && need_q[half][slot] &&
              (index[half][slot][BankLsb+:FilterBankIdxW] == bank_t'(bank));
        end
        for (int unsigned slot = 0; slot < WindowDepth; slot++) begin
          grant[half][bank][slot] = request[half][bank][slot] &&
              !(|(request[half][bank] & older[slot])) && !commit_hit[half][bank];
        end
        grant_any[half][bank]  = |grant[half][bank];
        grant_slot[half][bank] = '0;
        grant_row[half][bank]  = '0;
        grant_bit[half][bank]  = '0;
        for (int unsigned slot = 0; slot < WindowDepth; slot++) begin
          grant_slot[half][bank] |= grant[half][bank][slot] ? slot_t'(slot) : '0;
          grant_row[half][bank] |= grant[half][bank][slot] ?
              index[half][slot][FilterBitW+:FilterRowW] : '0;
          grant_bit[half][bank] |= grant[half][bank][slot] ? index[half][slot][FilterBitW-1:0] : '0;
        end
      end
    end
  end

  // Drive the filter banks, a commit takes its bank ahead of any read
  for (genvar half = 0; half < Halves; half++) begin : g_half
    for (genvar bank = 0; bank < FilterBanksPerHalf; bank++) begin : g_bank
      assign ram_ce[half][bank] = grant_any[half][bank] || commit_hit[half][bank];
      assign ram_addr[half][bank] = commit_hit[half][bank] ?
          commit_i.index[FilterRowW-1:0] : grant_row[half][bank];

      kac_ram_sp #(
          .Depth(FilterBankWords),
          .Width(FilterWordW)
      ) u_bank (
          .clk_i  (clk_i),
          .ce_i   (ram_ce[half][bank]),
          .we_i   (commit_hit[half][bank]),
          .addr_i (ram_addr[half][bank]),
          .wdata_i(commit_i.data[FilterWordW-1:0]),
          .rdata_o(ram_rdata[half][bank])
      );
    end
  end

  // Remember which entry and bit each bank read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= '0;
    end else begin
      read_valid_q <= grant_any;
    end
  end

  always_ff @(posedge clk_i) begin
    read_slot_q <= grant_slot;
    read_bit_q  <= grant_bit;
  end

  // Select the probed bit and return it to its entry
  always_comb begin
    granted  = '0;
    returned = '0;
    cleared  = '0;
    for (int unsigned half = 0; half < Halves; half++) begin
      for (int unsigned bank = 0; bank < FilterBanksPerHalf; bank++) begin
        read_hit[half][bank] = ram_rdata[half][bank][read_bit_q[half][bank]];
        granted[half] |= grant[half][bank];
        for (int unsigned slot = 0; slot < WindowDepth; slot++) begin
          if (read_valid_q[half][bank] && (read_slot_q[half][bank] == slot_t'(slot))) begin
            returned[half][slot] = 1'b1;
            cleared[half][slot]  = !read_hit[half][bank];
          end
        end
      end
    end
  end

  // Retire resolved entries from the head in order
  always_comb begin
    for (int unsigned slot = 0; slot < WindowDepth; slot++) begin
      resolved[slot] = valid_q[slot] && done_q[0][slot] && done_q[1][slot];
    end
    retire = '0;
    retire_count = '0;
    retire_run = token_ready_i;
    for (int unsigned lane = 0; lane < NumProbes; lane++) begin
      retire_slot[lane] = head_q + slot_t'(lane);
      retire_run = retire_run && resolved[retire_slot[lane]];
      retire_lane[lane] = retire_run;
      retire[retire_slot[lane]] |= retire_run;
      retire_count = retire_count + GrpCountW'(retire_run);
    end
  end

  // Pass positive and last probes, drop the rest
  always_comb begin
    for (int unsigned lane = 0; lane < NumProbes; lane++) begin
      entry_t entry;
      entry = entry_q[retire_slot[lane]];
      token_o[lane].valid = retire_lane[lane] && (pos_q[retire_slot[lane]] || entry.last);
      token_o[lane].ctx = entry.ctx;
      token_o[lane].key_type = entry.key_type;
      token_o[lane].len = entry.len;
      token_o[lane].k1 = entry.k1;
      token_o[lane].k2 = entry.k2;
      token_o[lane].positive = pos_q[retire_slot[lane]];
      token_o[lane].last = entry.last;
    end
  end

  // Update entry state
  always_comb begin
    for (int unsigned slot = 0; slot < WindowDepth; slot++) begin
      valid_d[slot] = (valid_q[slot] && !retire[slot]) || write_en[slot];
      if (write_en[slot]) begin
        pos_d[slot] = write_valid[slot];
        for (int unsigned half = 0; half < Halves; half++) begin
          need_d[half][slot] = write_valid[slot];
          done_d[half][slot] = !write_valid[slot];
        end
      end else begin
        pos_d[slot] = pos_q[slot] && !cleared[0][slot] && !cleared[1][slot];
        for (int unsigned half = 0; half < Halves; half++) begin
          need_d[half][slot] = need_q[half][slot] && !granted[half][slot];
          done_d[half][slot] = done_q[half][slot] || returned[half][slot];
        end
      end
    end
  end

  // Advance the window pointers
  always_comb begin
    head_d  = head_q + slot_t'(retire_count);
    tail_d  = tail_q + (grp_fire ? slot_t'(grp_count) : '0);
    count_d = count_q + (grp_fire ? OccW'(grp_count) : '0) - OccW'(retire_count);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
      valid_q <= '0;
      pos_q   <= '0;
      need_q  <= '0;
      done_q  <= '0;
    end else begin
      head_q  <= head_d;
      tail_q  <= tail_d;
      count_q <= count_d;
      valid_q <= valid_d;
      pos_q   <= pos_d;
      need_q  <= need_d;
      done_q  <= done_d;
    end
  end

  // Assertions
  `include "kac_assert.svh"

`ifndef SYNTHESIS
  slot_vec_t occupied;
  logic [NumProbes-1:0] probe_valid;
  logic [31:0] seq_in_q;
  logic [31:0] seq_out_q;
  logic [31:0] entry_seq_q[WindowDepth];
  logic [31:0] retire_seq[NumProbes];

  // Expected occupied slots from head and count
  always_comb begin
    for (int unsigned slot = 0; slot < WindowDepth; slot++) begin
      slot_t age;
      age = slot_t'(slot) - head_q;
      occupied[slot] = OccW'(age) < count_q;
    end
    for (int unsigned lane = 0; lane < NumProbes; lane++) begin
      probe_valid[lane] = grp_i.probe[lane].valid;
      retire_seq[lane]  = entry_seq_q[retire_slot[lane]];
    end
  end

  // Number entries as they enter and leave
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_in_q  <= '0;
      seq_out_q <= '0;
    end else begin
      seq_in_q  <= seq_in_q + (grp_fire ? 32'(grp_count) : '0);
      seq_out_q <= seq_out_q + 32'(retire_count);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < WindowDepth; slot++) begin
      slot_t offset;
      offset = slot_t'(slot) - tail_q;
      if (write_en[slot]) begin
        entry_seq_q[slot] <= seq_in_q + 32'(offset);
      end
    end
  end

  `KAC_ASSERT_HANDSHAKE(grp_hold, grp_valid_i, grp_ready_o, grp_i)
  `KAC_ASSERT(grp_probes_packed,
              grp_valid_i |-> probe_valid inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111})
  `KAC_ASSERT(grp_not_empty, grp_valid_i |-> (probe_valid != '0) || grp_i.last)
  `KAC_ASSERT(
      commit_index_range,
      commit_i.valid && (commit_i.target == CommitFilter) |-> 32'(commit_i.index) < FilterWords)

  // Occupancy and in-order storage
  `KAC_ASSERT(window_count_bound, count_q <= OccW'(WindowDepth))
  `KAC_ASSERT(window_count_matches, count_q == OccW'($countones(valid_q)))
  `KAC_ASSERT(window_contiguous, valid_q == occupied)
  `KAC_ASSERT(write_to_free_slot, (write_en & valid_q & ~retire) == '0)
  `KAC_ASSERT(seq_balance, seq_in_q - seq_out_q == 32'(count_q))

  // Retirement exactly once and in issue order
  for (genvar lane = 0; lane < NumProbes; lane++) begin : g_lane_check
    `KAC_ASSERT(retire_in_order, retire_lane[lane] |-> retire_seq[lane] == seq_out_q + lane)
    `KAC_ASSERT(token_needs_ready, token_o[lane].valid |-> token_ready_i)
    `KAC_ASSERT(token_known, token_o[lane].valid |-> !$isunknown(token_o[lane]))
  end

  // Bank reads
  for (genvar half = 0; half < Halves; half++) begin : g_half_check
    for (genvar bank = 0; bank < FilterBanksPerHalf; bank++) begin : g_bank_check
      `KAC_ASSERT(one_grant_per_bank, $onehot0(grant[half][bank]))
      `KAC_ASSERT(no_read_in_commit_cycle, commit_hit[half][bank] |-> !grant_any[half][bank])
      `KAC_ASSERT(grant_needed, (grant[half][bank] & ~need_q[half]) == '0)
      `KAC_ASSERT(read_returns_to_valid_entry,
                  read_valid_q[half][bank] |-> valid_q[read_slot_q[half][bank]] &&
                      !done_q[half][read_slot_q[half][bank]])
    end

    // Oldest entry always wins the bank it needs
    `KAC_ASSERT(oldest_wins,
                valid_q[head_q] && need_q[half][head_q] &&
                    !commit_hit[half][index[half][head_q][BankLsb+:FilterBankIdxW]] |->
                    grant[half][index[half][head_q][BankLsb+:FilterBankIdxW]][head_q])
  end
`endif

endmodule
