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
  localparam int unsigned Lanes = NumProbes;
  localparam int unsigned Rows = WindowDepth / NumProbes;
  localparam int unsigned RowIdxW = $clog2(Rows);
  localparam int unsigned RowCountW = $clog2(Rows + 1);
  localparam int unsigned BankLsb = FilterRowW + FilterBitW;
  localparam int unsigned HalfBit = FilterBankIdxW + FilterRowW;

  typedef logic [RowIdxW-1:0] row_idx_t;
  typedef logic [Rows-1:0] row_vec_t;
  typedef logic [Lanes-1:0] lane_vec_t;
  typedef logic [FilterBankIdxW-1:0] bank_t;
  typedef logic [FilterRowW-1:0] word_t;
  typedef logic [FilterBitW-1:0] bit_t;

  // Probe fields kept for the token
  typedef struct packed {
    kac_len_t  len;
    kac_hash_t k1;
    kac_hash_t k2;
  } probe_t;

  // One window row holds one group, lane for lane
  typedef struct packed {
    kac_ctx_t           ctx;
    kac_key_type_e      key_type;
    logic               last;
    lane_vec_t          present;
    probe_t [Lanes-1:0] probe;
  } row_t;

  // Row pointers and occupancy
  row_idx_t head_q, head_d;
  row_idx_t tail_q, tail_d;
  logic [RowCountW-1:0] count_q, count_d;
  lane_vec_t gone_q, gone_d;

  // Probe state per row and lane
  lane_vec_t [Rows-1:0] pos_q, pos_d;
  lane_vec_t [Halves-1:0][Rows-1:0] need_q, need_d;
  lane_vec_t [Halves-1:0][Rows-1:0] flight_q;
  lane_vec_t [Halves-1:0][Rows-1:0] granted;
  lane_vec_t [Halves-1:0][Rows-1:0] missed;

  // Row storage
  row_t [Rows-1:0] row_q;
  row_t row_in;
  row_vec_t row_we;
  kac_hash_t [Halves-1:0][Rows-1:0][Lanes-1:0] index;

  // Arbitration
  row_vec_t from_head;
  lane_vec_t [Halves-1:0][FilterBanksPerHalf-1:0][Rows-1:0] request;
  row_vec_t [Halves-1:0][FilterBanksPerHalf-1:0] row_request;
  row_vec_t [Halves-1:0][FilterBanksPerHalf-1:0] row_grant;
  lane_vec_t [Halves-1:0][FilterBanksPerHalf-1:0] lane_grant;
  logic [Halves-1:0][FilterBanksPerHalf-1:0] window_any;
  word_t [Halves-1:0][FilterBanksPerHalf-1:0] window_word;
  bit_t [Halves-1:0][FilterBanksPerHalf-1:0] window_bit;
  logic [Halves-1:0][FilterBanksPerHalf-1:0] entry_any;
  word_t [Halves-1:0][FilterBanksPerHalf-1:0] entry_word;
  bit_t [Halves-1:0][FilterBanksPerHalf-1:0] entry_bit;
  lane_vec_t [Halves-1:0] entry_granted;
  logic [Halves-1:0][FilterBanksPerHalf-1:0] grant_any;
  word_t [Halves-1:0][FilterBanksPerHalf-1:0] grant_word;
  bit_t [Halves-1:0][FilterBanksPerHalf-1:0] grant_bit;
  logic [Halves-1:0][FilterBanksPerHalf-1:0] commit_hit;

  // Filter banks and read return
  logic [Halves-1:0][FilterBanksPerHalf-1:0] ram_ce;
  word_t [Halves-1:0][FilterBanksPerHalf-1:0] ram_addr;
  logic [Halves-1:0][FilterBanksPerHalf-1:0][FilterWordW-1:0] ram_rdata;
  bit_t [Halves-1:0][FilterBanksPerHalf-1:0] read_bit_q;
  logic [Halves-1:0][FilterBanksPerHalf-1:0] read_hit;

  // Group intake and retirement
  logic grp_fire;
  row_t head_row;
  lane_vec_t head_resolved;
  lane_vec_t head_pos;
  lane_vec_t head_last;
  lane_vec_t retire_ok;
  lane_vec_t retire_lane;
  logic row_retire;

  // Build the incoming row, an empty last group keeps lane 0 for its mark
  always_comb begin
    row_in.ctx = grp_i.ctx;
    row_in.key_type = grp_i.key_type;
    row_in.last = grp_i.last;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      row_in.present[lane]   = grp_i.probe[lane].valid;
      row_in.probe[lane].len = grp_i.probe[lane].len;
      row_in.probe[lane].k1  = grp_i.probe[lane].k1;
      row_in.probe[lane].k2  = grp_i.probe[lane].k2;
    end
    row_in.present[0] = grp_i.probe[0].valid || grp_i.last;
  end

  // A retiring head row makes room in the same cycle
  assign grp_ready_o = (count_q != RowCountW'(Rows)) || row_retire;
  assign grp_fire = grp_valid_i && grp_ready_o;

  // Store rows through per-row clock gates
  for (genvar row = 0; row < Rows; row++) begin : g_row
    logic row_clk;
    row_t store_q;

    assign row_we[row] = grp_fire && (tail_q == row_idx_t'(row));

    kac_clkgate u_row_gate (
        .clk_i(clk_i),
        .en_i (row_we[row]),
        .clk_o(row_clk)
    );

    always_ff @(posedge row_clk) begin
      store_q <= row_in;
    end

    assign row_q[row] = store_q;
  end

  // Split each stored probe into its two indices
  always_comb begin
    for (int unsigned row = 0; row < Rows; row++) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        index[0][row][lane] = row_q[row].probe[lane].k1;
        index[1][row][lane] = row_q[row].probe[lane].k2;
      end
    end
  end

  // Grant each bank to its oldest requester, rows by age and lanes in order
  always_comb begin
    for (int unsigned row = 0; row < Rows; row++) begin
      from_head[row] = row_idx_t'(row) >= head_q;
    end
    for (int unsigned half = 0; half < Halves; half++) begin
      for (int unsigned bank = 0; bank < FilterBanksPerHalf; bank++) begin
        row_vec_t older_rows;
        row_vec_t pick_rows;
        lane_vec_t lane_request;
        logic seen;

        commit_hit[half][bank] = commit_i.valid && (commit_i.target == CommitFilter) &&
            (commit_i.index[HalfBit] == half[0]) &&
            (commit_i.index[FilterRowW+:FilterBankIdxW] == bank_t'(bank));

        for (int unsigned row = 0; row < Rows; row++) begin
          for (int unsigned lane = 0; lane < Lanes; lane++) begin
            request[half][bank][row][lane] = need_q[half][row][lane] &&
                (index[half][row][lane][BankLsb+:FilterBankIdxW] == bank_t'(bank));
          end
          row_request[half][bank][row] = |request[half][bank][row];
        end

        // Rows at or after the head are older than the wrapped ones
        older_rows = row_request[half][bank] & from_head;
        pick_rows = (|older_rows) ? older_rows : row_request[half][bank];
        seen = commit_hit[half][bank];
        for (int unsigned row = 0; row < Rows; row++) begin
          row_grant[half][bank][row] = pick_rows[row] && !seen;
          seen = seen || pick_rows[row];
        end

        lane_request = '0;
        for (int unsigned row = 0; row < Rows; row++) begin
          lane_request |= row_grant[half][bank][row] ? request[half][bank][row] : '0;
        end
        seen = 1'b0;
        for (int unsigned lane = 0; lane < Lanes; lane++) begin
          lane_grant[half][bank][lane] = lane_request[lane] && !seen;
          seen = seen || lane_request[lane];
        end
        window_any[half][bank]  = |lane_request;

        window_word[half][bank] = '0;
        window_bit[half][bank]  = '0;
        for (int unsigned row = 0; row < Rows; row++) begin
          for (int unsigned lane = 0; lane < Lanes; lane++) begin
            if (row_grant[half][bank][row] && lane_grant[half][bank][lane]) begin
              window_word[half][bank] |= index[half][row][lane][FilterBitW+:FilterRowW];
              window_bit[half][bank] |= index[half][row][lane][FilterBitW-1:0];
            end
          end
        end
      end
    end
  end

  // Let an entering group read the banks that the window leaves idle
  always_comb begin
    entry_granted = '0;
    for (int unsigned half = 0; half < Halves; half++) begin
      for (int unsigned bank = 0; bank < FilterBanksPerHalf; bank++) begin
        logic seen;
        entry_any[half][bank] = 1'b0;
        entry_word[half][bank] = '0;
        entry_bit[half][bank] = '0;
        seen = window_any[half][bank] || commit_hit[half][bank] || !grp_fire;
        for (int unsigned lane = 0; lane < Lanes; lane++) begin
          kac_hash_t probe_index;
          logic entry_request;
          probe_index = (half == 1) ? grp_i.probe[lane].k2 : grp_i.probe[lane].k1;
          entry_request = grp_i.probe[lane].valid &&
              (probe_index[BankLsb+:FilterBankIdxW] == bank_t'(bank));
          if (entry_request && !seen) begin
            entry_granted[half][lane] = 1'b1;
            entry_any[half][bank] = 1'b1;
            entry_word[half][bank] = probe_index[FilterBitW+:FilterRowW];
            entry_bit[half][bank] = probe_index[FilterBitW-1:0];
          end
          seen = seen || entry_request;
        end
      end
    end
    grant_any  = window_any | entry_any;
    grant_word = window_word | entry_word;
    grant_bit  = window_bit | entry_bit;
  end

  // Clear the need of every granted probe
  always_comb begin
    for (int unsigned half = 0; half < Halves; half++) begin
      for (int unsigned row = 0; row < Rows; row++) begin
        granted[half][row] = row_we[row] ? entry_granted[half] : '0;
        for (int unsigned bank = 0; bank < FilterBanksPerHalf; bank++) begin
          granted[half][row] |= row_grant[half][bank][row] ? lane_grant[half][bank] : '0;
        end
      end
    end
  end

  // Drive the filter banks, a commit takes its bank ahead of any read
  for (genvar half = 0; half < Halves; half++) begin : g_half
    for (genvar bank = 0; bank < FilterBanksPerHalf; bank++) begin : g_bank
      assign ram_ce[half][bank] = grant_any[half][bank] || commit_hit[half][bank];
      assign ram_addr[half][bank] = commit_hit[half][bank] ?
          commit_i.index[FilterRowW-1:0] : grant_word[half][bank];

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

      always_ff @(posedge clk_i) begin
        read_bit_q[half][bank] <= grant_bit[half][bank];
      end

      assign read_hit[half][bank] = ram_rdata[half][bank][read_bit_q[half][bank]];
    end
  end

  // Return each read to the probe granted in the previous cycle
  always_comb begin
    for (int unsigned half = 0; half < Halves; half++) begin
      for (int unsigned row = 0; row < Rows; row++) begin
        for (int unsigned lane = 0; lane < Lanes; lane++) begin
          bank_t bank;
          bank = index[half][row][lane][BankLsb+:FilterBankIdxW];
          missed[half][row][lane] = flight_q[half][row][lane] && !read_hit[half][bank];
        end
      end
    end
  end

  // Retire the head row lane by lane in the cycle its last read returns
  always_comb begin
    logic run;
    head_row = row_q[head_q];
    run = token_ready_i && (count_q != '0);
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      head_resolved[lane] = !need_q[0][head_q][lane] && !need_q[1][head_q][lane];
      head_pos[lane] = pos_q[head_q][lane] && !missed[0][head_q][lane] && !missed[1][head_q][lane];
      head_last[lane] = head_row.last && head_row.present[lane] &&
          ((lane == Lanes - 1) || !head_row.present[(lane+1)%Lanes]);
      run = run && (head_resolved[lane] || !head_row.present[lane] || gone_q[lane]);
      retire_ok[lane] = run;
      retire_lane[lane] = run && head_row.present[lane] && !gone_q[lane];
    end
    row_retire = retire_ok[Lanes-1];
  end

  // Pass positive and last probes, drop the rest
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      token_o[lane].valid = retire_lane[lane] && (head_pos[lane] || head_last[lane]);
      token_o[lane].ctx = head_row.ctx;
      token_o[lane].key_type = head_row.key_type;
      token_o[lane].len = head_row.probe[lane].len;
      token_o[lane].k1 = head_row.probe[lane].k1;
      token_o[lane].k2 = head_row.probe[lane].k2;
      token_o[lane].positive = head_pos[lane];
      token_o[lane].last = head_last[lane];
    end
  end

  // Update probe state
  always_comb begin
    for (int unsigned row = 0; row < Rows; row++) begin
      if (row_we[row]) begin
        for (int unsigned lane = 0; lane < Lanes; lane++) begin
          pos_d[row][lane] = grp_i.probe[lane].valid;
          for (int unsigned half = 0; half < Halves; half++) begin
            need_d[half][row][lane] = grp_i.probe[lane].valid && !entry_granted[half][lane];
          end
        end
      end else begin
        pos_d[row] = pos_q[row] & ~missed[0][row] & ~missed[1][row];
        for (int unsigned half = 0; half < Halves; half++) begin
          need_d[half][row] = need_q[half][row] & ~granted[half][row];
        end
      end
    end
  end

  // Advance the row pointers
  always_comb begin
    head_d  = head_q;
    tail_d  = tail_q;
    count_d = count_q;
    gone_d  = gone_q | retire_lane;
    if (row_retire) begin
      head_d  = (head_q == row_idx_t'(Rows - 1)) ? '0 : head_q + 1'b1;
      count_d = count_d - 1'b1;
      gone_d  = '0;
    end
    if (grp_fire) begin
      tail_d  = (tail_q == row_idx_t'(Rows - 1)) ? '0 : tail_q + 1'b1;
      count_d = count_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q   <= '0;
      tail_q   <= '0;
      count_q  <= '0;
      gone_q   <= '0;
      pos_q    <= '0;
      need_q   <= '0;
      flight_q <= '0;
    end else begin
      head_q   <= head_d;
      tail_q   <= tail_d;
      count_q  <= count_d;
      gone_q   <= gone_d;
      pos_q    <= pos_d;
      need_q   <= need_d;
      flight_q <= granted;
    end
  end

  // Assertions
  `include "kac_assert.svh"

`ifndef SYNTHESIS
  row_vec_t occupied;
  logic [NumProbes-1:0] probe_valid;
  logic [31:0] seq_in_q;
  logic [31:0] seq_out_q;
  logic [31:0] row_seq_q[Rows];
  logic [31:0] retire_seq[Lanes];
  logic [2:0] retire_count;
  logic [2:0] grp_count;

  // Expected occupied rows from head and count
  always_comb begin
    for (int unsigned row = 0; row < Rows; row++) begin
      int unsigned age;
      age = (row + Rows - int'(head_q)) % Rows;
      occupied[row] = age < int'(count_q);
    end
    retire_count = '0;
    grp_count = '0;
    for (int unsigned lane = 0; lane < NumProbes; lane++) begin
      probe_valid[lane] = grp_i.probe[lane].valid;
      retire_seq[lane]  = row_seq_q[head_q] + lane;
      retire_count += 3'(retire_lane[lane]);
      grp_count += 3'(row_in.present[lane]);
    end
  end

  // Number probes as they enter and leave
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
    for (int unsigned row = 0; row < Rows; row++) begin
      if (row_we[row]) begin
        row_seq_q[row] <= seq_in_q;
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

  // Occupancy
  `KAC_ASSERT(window_rows, Rows * NumProbes == WindowDepth)
  `KAC_ASSERT(window_count_bound, count_q <= RowCountW'(Rows))
  `KAC_ASSERT(window_count_pointers,
              ((count_q == RowCountW'(Rows)) || (count_q == '0)) == (head_q == tail_q))
  for (genvar row = 0; row < Rows; row++) begin : g_row_check
    `KAC_ASSERT(free_row_clear,
                !occupied[row] |->
                need_q[0][row] == '0 && need_q[1][row] == '0 && flight_q[0][row] == '0 &&
                flight_q[1][row] == '0)
    `KAC_ASSERT(grant_needed,
                !row_we[row] |->
                (granted[0][row] & ~need_q[0][row]) == '0 && (granted[1][row] & ~need_q[1][row]) == '0)
    `KAC_ASSERT(write_to_free_row,
                row_we[row] |-> !occupied[row] || (row_retire && row_idx_t'(row) == head_q))
  end
  `KAC_ASSERT(
      seq_balance,
      seq_in_q - seq_out_q >= 32'(count_q) && seq_in_q - seq_out_q <= 32'(count_q) * NumProbes)

  // Retirement exactly once and in issue order
  for (genvar lane = 0; lane < NumProbes; lane++) begin : g_lane_check
    `KAC_ASSERT(retire_in_order,
                retire_lane[lane] |-> retire_seq[lane] == seq_out_q + 32'($countones(
                    retire_lane & lane_vec_t'((1 << lane) - 1)
                )))
    `KAC_ASSERT(token_needs_ready, token_o[lane].valid |-> token_ready_i)
    `KAC_ASSERT(token_known, token_o[lane].valid |-> !$isunknown(token_o[lane]))
  end

  // Bank reads
  for (genvar half = 0; half < Halves; half++) begin : g_half_check
    for (genvar bank = 0; bank < FilterBanksPerHalf; bank++) begin : g_bank_check
      `KAC_ASSERT(one_row_per_bank, $onehot0(row_grant[half][bank]))
      `KAC_ASSERT(one_lane_per_bank, $onehot0(lane_grant[half][bank]))
      `KAC_ASSERT(no_read_in_commit_cycle, commit_hit[half][bank] |-> !grant_any[half][bank])

      // Oldest row always wins the bank it needs
      `KAC_ASSERT(oldest_wins,
                  row_request[half][bank][head_q] && !commit_hit[half][bank] |->
                  row_grant[half][bank][head_q])
    end
    `KAC_ASSERT(flight_not_needed, (flight_q[half] & need_q[half]) == '0)
  end

  // Find a filter commit that meets a read of the same word
  logic commit_meets_read;

  always_comb begin
    commit_meets_read = 1'b0;
    for (int unsigned half = 0; half < Halves; half++) begin
      for (int unsigned bank = 0; bank < FilterBanksPerHalf; bank++) begin
        for (int unsigned row = 0; row < Rows; row++) begin
          for (int unsigned lane = 0; lane < Lanes; lane++) begin
            commit_meets_read |= commit_hit[half][bank] && request[half][bank][row][lane] &&
                (index[half][row][lane][FilterBitW+:FilterRowW] == commit_i.index[FilterRowW-1:0]);
          end
        end
        for (int unsigned lane = 0; lane < Lanes; lane++) begin
          logic [HashW-1:FilterBitW] probe_word;
          probe_word = (half == 1) ? grp_i.probe[lane].k2[HashW-1:FilterBitW] :
              grp_i.probe[lane].k1[HashW-1:FilterBitW];
          commit_meets_read |= commit_hit[half][bank] && grp_fire && grp_i.probe[lane].valid &&
              (probe_word == {bank_t'(bank), commit_i.index[FilterRowW-1:0]});
        end
      end
    end
  end

  // Bank conflict replays, one per half
  `KAC_COVER(fe_filter_replay_k1, |window_any[0])
  `KAC_COVER(fe_filter_replay_k2, |window_any[1])

  `KAC_COVER(host_commit_read_filter, commit_meets_read)
`endif

endmodule
