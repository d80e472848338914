// Bloom filter unit testbench

module tb_kac_bloom;
  import kac_pkg::*;

  localparam int unsigned ClockHalf = 5;
  localparam int unsigned HalfBits = 1 << HashW;
  localparam int unsigned FilterBits = 2 * HalfBits;
  localparam int unsigned ProgrammedPairs = 900;
  localparam longint HeadService = 3;
  localparam int unsigned DrainCycles = 200;

  // Probe as recorded when its group is accepted
  typedef struct {
    int unsigned ctx;
    bit          key_type;
    int unsigned len;
    int unsigned k1;
    int unsigned k2;
    bit          last;
    bit          empty;
    longint      accept_cycle;
    longint      accept_service;
    bit          low_bit;
    bit          high_bit;
  } probe_rec_t;

  // Ways a probe is drawn
  typedef enum int {
    DrawRandom,
    DrawOneBank,
    DrawTwoBanks
  } draw_e;

  logic clk;
  logic rst_n;
  kac_commit_t commit;
  logic grp_valid;
  logic grp_ready;
  kac_probe_grp_t grp;
  kac_token_t [NumProbes-1:0] token;
  logic token_ready;

  kac_bloom u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .commit_i     (commit),
      .grp_valid_i  (grp_valid),
      .grp_ready_o  (grp_ready),
      .grp_i        (grp),
      .token_o      (token),
      .token_ready_i(token_ready)
  );

  // Filter model
  logic [FilterWordW-1:0] filter_model[FilterWords];
  longint bit_changed[FilterBits];
  int unsigned pair_k1[ProgrammedPairs];
  int unsigned pair_k2[ProgrammedPairs];

  // Expected probes in issue order
  probe_rec_t expected[$];
  kac_probe_grp_t send_queue[$];

  // Cycle and service counters
  longint cycle;
  longint service;
  longint chain;
  bit grp_fire_seen;
  longint last_accept_cycle;
  longint last_token_cycle;

  // Traffic knobs
  int unsigned stall_pct;
  int unsigned ready_pct;
  int unsigned commit_pct;
  int unsigned flip_pct;
  draw_e draw;
  int unsigned low_bank;
  int unsigned high_bank;
  int unsigned lookup_count;
  int unsigned fixed_probes;

  // Statistics
  int unsigned tokens_checked;
  int unsigned positives_seen;
  int unsigned lasts_seen;
  int unsigned vanished;
  int unsigned loose_checks;
  int unsigned commits_applied;
  int unsigned probes_accepted;
  longint max_latency;
  real last_rate;
  longint idle_latency;
  bit passed;
  bit failed;

  // Acceptance and token cycles per context, for the directed timing cases
  longint ctx_accept_cycle[NumCtx];
  longint ctx_token_cycle[NumCtx];

  initial begin
    clk = 1'b0;
    forever #(ClockHalf) clk = !clk;
  end

  task automatic fail(input string reason);
    failed = 1'b1;
    $display("FAIL tb_kac_bloom: %s", reason);
    $fatal(1, reason);
  endtask

  function automatic int unsigned low_index(int unsigned k1);
    return k1;
  endfunction

  function automatic int unsigned high_index(int unsigned k2);
    return HalfBits + k2;
  endfunction

  function automatic bit model_bit(int unsigned index);
    return filter_model[index/FilterWordW][index%FilterWordW];
  endfunction

  // Apply a commit strobe to the model
  task automatic model_commit(input kac_commit_t strobe);
    int unsigned word;
    logic [FilterWordW-1:0] value;
    if (!strobe.valid || strobe.target != CommitFilter) return;
    word  = int'(strobe.index);
    value = strobe.data[FilterWordW-1:0];
    for (int unsigned bit_idx = 0; bit_idx < FilterWordW; bit_idx++) begin
      if (value[bit_idx] != filter_model[word][bit_idx]) begin
        bit_changed[word*FilterWordW+bit_idx] = cycle;
      end
    end
    filter_model[word] = value;
    commits_applied++;
  endtask

  // Record every probe of an accepted group
  task automatic record_group(input kac_probe_grp_t group);
    int unsigned probes;
    ctx_accept_cycle[group.ctx] = cycle;
    probes = 0;
    for (int unsigned lane = 0; lane < NumProbes; lane++) begin
      if (group.probe[lane].valid) probes++;
    end
    if (probes == 0) begin
      probe_rec_t rec;
      rec = '{
          ctx: int'(group.ctx),
          key_type: group.key_type,
          len: 0,
          k1: 0,
          k2: 0,
          last: 1'b1,
          empty: 1'b1,
          accept_cycle: cycle,
          accept_service: service,
          low_bit: 1'b0,
          high_bit: 1'b0
      };
      expected.push_back(rec);
      probes_accepted++;
      return;
    end
    for (int unsigned lane = 0; lane < probes; lane++) begin
      probe_rec_t rec;
      rec = '{
          ctx: int'(group.ctx),
          key_type: group.key_type,
          len: int'(group.probe[lane].len),
          k1: int'(group.probe[lane].k1),
          k2: int'(group.probe[lane].k2),
          last: group.last && (lane == probes - 1),
          empty: 1'b0,
          accept_cycle: cycle,
          accept_service: service,
          low_bit: model_bit(low_index(int'(group.probe[lane].k1))),
          high_bit: model_bit(high_index(int'(group.probe[lane].k2)))
      };
      expected.push_back(rec);
      probes_accepted++;
    end
  endtask

  // A bit is loose when a commit changed it while the probe was in the window
  function automatic bit can_be(probe_rec_t rec, bit value);
    bit low_loose;
    bit high_loose;
    if (rec.empty) return !value;
    low_loose  = bit_changed[low_index(rec.k1)] > rec.accept_cycle;
    high_loose = bit_changed[high_index(rec.k2)] > rec.accept_cycle;
    if (value) return (rec.low_bit || low_loose) && (rec.high_bit || high_loose);
    return !rec.low_bit || low_loose || !rec.high_bit || high_loose;
  endfunction

  function automatic bit same_probe(probe_rec_t rec, kac_token_t tok);
    if (int'(tok.ctx) != rec.ctx || tok.key_type != rec.key_type || tok.last != rec.last) return 0;
    if (rec.empty) return 1;
    return int'(tok.len) == rec.len && int'(tok.k1) == rec.k1 && int'(tok.k2) == rec.k2;
  endfunction

  // Oldest-first progress, counted in cycles with token ready and no commit
  task automatic advance_chain(input probe_rec_t rec);
    chain = ((chain > rec.accept_service) ? chain : rec.accept_service) + HeadService;
  endtask

  // Match one token against the probes expected next
  task automatic check_token(input kac_token_t tok);
    forever begin
      probe_rec_t rec;
      bit may_show;
      bit must_show;
      longint bound;
      if (expected.size() == 0) begin
        fail($sformatf("unexpected token ctx %0d len %0d at cycle %0d", tok.ctx, tok.len, cycle));
      end
      rec = expected[0];
      may_show = rec.last || can_be(rec, 1'b1);
      must_show = rec.last || !can_be(rec, 1'b0);
      if (!may_show || (!must_show && !same_probe(rec, tok))) begin
        advance_chain(rec);
        void'(expected.pop_front());
        vanished++;
        continue;
      end
      if (!same_probe(rec, tok)) begin
        fail($sformatf(
             "token ctx %0d len %0d k1 %03h k2 %03h last %0d, expected ctx %0d len %0d k1 %03h k2 %03h last %0d",
             tok.ctx,
             tok.len,
             tok.k1,
             tok.k2,
             tok.last,
             rec.ctx,
             rec.len,
             rec.k1,
             rec.k2,
             rec.last
             ));
      end
      if (!can_be(rec, tok.positive)) begin
        fail($sformatf(
             "ctx %0d len %0d k1 %03h k2 %03h positive %0d, model says %0d",
             rec.ctx,
             rec.len,
             rec.k1,
             rec.k2,
             tok.positive,
             rec.low_bit && rec.high_bit
             ));
      end
      if (can_be(rec, 1'b0) && can_be(rec, 1'b1)) loose_checks++;
      bound = ((chain > rec.accept_service) ? chain : rec.accept_service) + HeadService;
      if (service > bound) begin
        fail($sformatf(
             "ctx %0d len %0d retired after %0d service cycles, bound %0d",
             rec.ctx,
             rec.len,
             service - rec.accept_service,
             bound - rec.accept_service
             ));
      end
      chain = service;
      ctx_token_cycle[rec.ctx] = cycle;
      if (cycle - rec.accept_cycle > max_latency) max_latency = cycle - rec.accept_cycle;
      void'(expected.pop_front());
      tokens_checked++;
      if (tok.positive) positives_seen++;
      if (tok.last) lasts_seen++;
      last_token_cycle = cycle;
      return;
    end
  endtask

  // Monitor, sampling every rising edge
  always @(posedge clk) begin
    grp_fire_seen = 1'b0;
    if (!rst_n) begin
      expected.delete();
      for (int unsigned lane = 0; lane < NumProbes; lane++) begin
        if (token[lane].valid === 1'b1) fail("token during reset");
      end
    end else begin
      model_commit(commit);
      if (grp_valid && grp_ready) begin
        grp_fire_seen = 1'b1;
        last_accept_cycle = cycle;
        record_group(grp);
      end
      for (int unsigned lane = 0; lane < NumProbes; lane++) begin
        if ($isunknown(token[lane].valid)) fail("token valid unknown");
        if (token[lane].valid && !token_ready) fail("token sent while token ready is low");
        if (token[lane].valid) check_token(token[lane]);
      end
      if (token_ready && !commit.valid) service++;
    end
    cycle++;
  end

  // Draw one hash index for a half
  function automatic int unsigned draw_index(int unsigned fixed_bank);
    int unsigned index;
    index = $urandom_range(HalfBits - 1);
    case (draw)
      DrawOneBank: index = (fixed_bank << 10) | (index & 'h3FF);
      DrawTwoBanks: index = (((fixed_bank + (index >> 11)) % 4) << 10) | (index & 'h3FF);
      default: ;
    endcase
    return index;
  endfunction

  // Queue the groups of one lookup, longest length first
  task automatic make_lookup();
    int unsigned probes;
    int unsigned max_len;
    int unsigned len;
    bit key_type;
    kac_ctx_t ctx;
    kac_probe_grp_t group;
    ctx = kac_ctx_t'(lookup_count % NumCtx);
    lookup_count++;
    key_type = 1'($urandom_range(1));
    max_len  = key_type ? MaxLen : Ip4MaxLen;
    case ($urandom_range(
        9
    ))
      0: probes = 0;
      1, 2: probes = $urandom_range(1, 4);
      default: probes = $urandom_range(1, 14);
    endcase
    if (fixed_probes != 0) probes = fixed_probes;
    len = max_len;
    group = '0;
    group.ctx = ctx;
    group.key_type = kac_key_type_e'(key_type);
    if (probes == 0) begin
      group.last = 1'b1;
      for (int unsigned lane = 0; lane < NumProbes; lane++) begin
        group.probe[lane].len = kac_len_t'($urandom());
        group.probe[lane].k1  = kac_hash_t'($urandom());
        group.probe[lane].k2  = kac_hash_t'($urandom());
      end
      send_queue.push_back(group);
      return;
    end
    for (int unsigned probe = 0; probe < probes; probe++) begin
      int unsigned lane;
      int unsigned pair;

      // Pick the next shorter length so that exactly enough remain
      while ($urandom_range(len - 1) >= probes - probe) len--;
      lane = probe % NumProbes;
      if (lane == 0) group.probe = '0;
      group.probe[lane].valid = 1'b1;
      group.probe[lane].len   = kac_len_t'(len);
      len--;

      pair = $urandom_range(ProgrammedPairs - 1);
      if (draw == DrawRandom && $urandom_range(99) < 45) begin
        group.probe[lane].k1 = kac_hash_t'(pair_k1[pair]);
        group.probe[lane].k2 =
            kac_hash_t'(($urandom_range(3) == 0) ? draw_index(high_bank) : pair_k2[pair]);
      end else begin
        group.probe[lane].k1 = kac_hash_t'(draw_index(low_bank));
        group.probe[lane].k2 = kac_hash_t'(draw_index(high_bank));
      end

      if (lane == NumProbes - 1 || probe == probes - 1) begin
        group.last = (probe == probes - 1);
        send_queue.push_back(group);
      end
    end
  endtask

  // Commit one word chosen to meet probes in flight
  function automatic kac_commit_t make_commit();
    kac_commit_t strobe;
    int unsigned word;
    logic [FilterWordW-1:0] value;
    strobe = '0;
    strobe.valid = 1'b1;
    strobe.target = CommitFilter;
    if (expected.size() != 0 && $urandom_range(99) < 70) begin
      probe_rec_t rec;
      rec  = expected[$urandom_range(expected.size()-1)];
      word = ($urandom_range(1) != 0) ? rec.k1 / FilterWordW : high_index(rec.k2) / FilterWordW;
    end else begin
      word = $urandom_range(FilterWords - 1);
    end
    value = filter_model[word];
    if ($urandom_range(99) < flip_pct) begin
      value = value ^ (FilterWordW'(1) << $urandom_range(FilterWordW - 1));
    end
    strobe.index = NodeAddrW'(word);
    strobe.data  = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), value};
    if ($urandom_range(99) < 10) begin
      strobe.target = kac_commit_target_e'($urandom_range(2));
      strobe.index  = NodeAddrW'($urandom());
    end
    return strobe;
  endfunction

  // Hold reset for a few cycles
  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    grp_valid = 1'b0;
    commit = '0;
    repeat (3) @(negedge clk);
    chain = service;
  endtask

  // Write every filter word from the model, one commit a cycle
  task automatic load_filter();
    for (int unsigned word = 0; word < FilterWords; word++) begin
      commit = '0;
      commit.valid = 1'b1;
      commit.target = CommitFilter;
      commit.index = NodeAddrW'(word);
      commit.data[FilterWordW-1:0] = filter_model[word];
      @(negedge clk);
    end
    commit = '0;
  endtask

  // Drive queued groups, commits and token ready until everything is sent
  task automatic drive(input longint reset_after);
    longint start;
    bit reset_done;
    start = cycle;
    reset_done = 1'b0;
    while (send_queue.size() != 0 || grp_valid) begin
      if (grp_valid && grp_fire_seen) grp_valid = 1'b0;
      if (reset_after >= 0 && cycle - start >= reset_after && !reset_done) begin
        kac_probe_grp_t empty_group;
        reset_done = 1'b1;
        apply_reset();
        empty_group = '0;
        empty_group.ctx = kac_ctx_t'(lookup_count % NumCtx);
        empty_group.last = 1'b1;
        lookup_count++;
        rst_n = 1'b1;
        grp = empty_group;
        grp_valid = 1'b1;
        commit.valid = 1'b1;
        commit.target = CommitFilter;
        commit.index = '0;
        commit.data[FilterWordW-1:0] = filter_model[0];
        token_ready = 1'b1;
        @(negedge clk);
        if (!grp_fire_seen) fail("group refused in the first cycle after reset");
        grp_valid = 1'b0;
        $display("[%0d] reset in mid-traffic, group accepted in the first cycle after it", cycle);
        load_filter();
        continue;
      end
      if (!grp_valid && send_queue.size() != 0 && $urandom_range(99) >= stall_pct) begin
        grp = send_queue.pop_front();
        grp_valid = 1'b1;
      end
      commit = ($urandom_range(99) < commit_pct) ? make_commit() : '0;
      token_ready = $urandom_range(99) < ready_pct;
      @(negedge clk);
    end
    commit = '0;
  endtask

  // Let the window empty and check that nothing is missing
  task automatic drain();
    token_ready = 1'b1;
    commit = '0;
    repeat (DrainCycles) @(negedge clk);
    if (expected.size() != 0) begin
      fail($sformatf(
           "%0d probes never retired, oldest ctx %0d len %0d accepted at cycle %0d",
           expected.size(),
           expected[0].ctx,
           expected[0].len,
           expected[0].accept_cycle
           ));
    end
  endtask

  task automatic run_phase(input string name, input int unsigned lookups,
                           input longint reset_after);
    int unsigned tokens_before;
    longint cycles_before;
    int unsigned probes_before;
    real rate;
    tokens_before = tokens_checked;
    probes_before = probes_accepted;
    for (int unsigned index = 0; index < lookups; index++) make_lookup();
    cycles_before = cycle;
    drive(reset_after);
    rate = real'(probes_accepted - probes_before) / real'(last_accept_cycle - cycles_before + 1);
    last_rate = rate;
    drain();
    $display("[%0d] %s: %0d lookups, %0d tokens, %0.2f probes per cycle accepted", cycle, name,
             lookups, tokens_checked - tokens_before, rate);
  endtask

  // Send one group on an idle window and return its token latency
  task automatic single_probe(input int unsigned k1, input int unsigned k2,
                              input kac_commit_t strobe, output longint latency);
    kac_probe_grp_t group;
    longint accepted;
    group = '0;
    group.ctx = kac_ctx_t'(lookup_count % NumCtx);
    group.last = 1'b1;
    group.probe[0].valid = 1'b1;
    group.probe[0].len = 8'd32;
    group.probe[0].k1 = kac_hash_t'(k1);
    group.probe[0].k2 = kac_hash_t'(k2);
    lookup_count++;
    token_ready = 1'b1;
    grp = group;
    grp_valid = 1'b1;
    commit = strobe;
    @(negedge clk);
    if (!grp_fire_seen) fail("idle window refused a group");
    accepted = cycle - 1;
    grp_valid = 1'b0;
    commit = '0;
    while (expected.size() != 0) begin
      if (cycle - accepted > 20) fail("single probe never retired");
      @(negedge clk);
    end
    latency = last_token_cycle - accepted;
  endtask

  // Directed cases on an idle window
  task automatic directed();
    longint latency;
    kac_commit_t strobe;
    int unsigned k1;
    int unsigned k2;
    k1 = pair_k1[0];
    k2 = pair_k2[0];
    single_probe(k1, k2, '0, latency);
    idle_latency = latency;
    $display("[%0d] group accepted to token: %0d cycles", cycle, latency);
    $display("FIGURE bloom_idle_latency group_to_token_cycles=%0d", latency);
    if (positives_seen == 0) fail("programmed pair probed negative");

    // Flip each probed bit in the cycle the group is accepted
    strobe = '0;
    strobe.valid = 1'b1;
    strobe.target = CommitFilter;
    strobe.index = NodeAddrW'(k1 / FilterWordW);
    strobe.data[FilterWordW-1:0] = filter_model[k1/FilterWordW] & ~(32'd1 << (k1 % FilterWordW));
    single_probe(k1, k2, strobe, latency);
    strobe.data[FilterWordW-1:0] = filter_model[k1/FilterWordW] | (32'd1 << (k1 % FilterWordW));
    single_probe(k1, k2, strobe, latency);
    strobe.index = NodeAddrW'(high_index(k2) / FilterWordW);
    strobe.data[FilterWordW-1:0] =
        filter_model[high_index(k2)/FilterWordW] & ~(32'd1 << (k2 % FilterWordW));
    single_probe(k1, k2, strobe, latency);
    strobe.data[FilterWordW-1:0] = filter_model[high_index(k2)/FilterWordW] |
        (32'd1 << (k2 % FilterWordW));
    single_probe(k1, k2, strobe, latency);
    $display("[%0d] commits in the acceptance cycle seen by the probe", cycle);
  endtask

  // Find a programmed pair whose k1 and k2 fall in the given banks
  function automatic int unsigned find_pair(input int unsigned k1_bank, input int unsigned k2_bank,
                                            input int unsigned skip);
    int unsigned found;
    found = 0;
    for (int unsigned pair = 0; pair < ProgrammedPairs; pair++) begin
      if (pair_k1[pair] >> 10 == k1_bank && pair_k2[pair] >> 10 == k2_bank) begin
        if (found == skip) return pair;
        found++;
      end
    end
    $display("FAIL tb_kac_bloom: no programmed pair %0d in banks %0d and %0d", skip, k1_bank,
             k2_bank);
    $fatal(1, "no programmed pair");
    return 0;
  endfunction

  // Group of positive probes, lane l in low bank k1_banks[l] and high bank k2_banks[l]
  function automatic kac_probe_grp_t positive_group(
      input int unsigned ctx, input int unsigned probes, input int unsigned k1_banks[NumProbes],
      input int unsigned k2_banks[NumProbes]);
    kac_probe_grp_t group;
    int unsigned pair;
    group = '0;
    group.ctx = kac_ctx_t'(ctx);
    group.last = 1'b1;
    for (int unsigned lane = 0; lane < probes; lane++) begin
      pair = find_pair(k1_banks[lane], k2_banks[lane], lane);
      group.probe[lane].valid = 1'b1;
      group.probe[lane].len = kac_len_t'(Ip4MaxLen - lane);
      group.probe[lane].k1 = kac_hash_t'(pair_k1[pair]);
      group.probe[lane].k2 = kac_hash_t'(pair_k2[pair]);
    end
    return group;
  endfunction

  // Last group of a context with no enabled length
  function automatic kac_probe_grp_t empty_group(input int unsigned ctx);
    kac_probe_grp_t group;
    group = '0;
    group.ctx = kac_ctx_t'(ctx);
    group.last = 1'b1;
    for (int unsigned lane = 0; lane < NumProbes; lane++) begin
      group.probe[lane].len = kac_len_t'($urandom());
      group.probe[lane].k1  = kac_hash_t'($urandom());
      group.probe[lane].k2  = kac_hash_t'($urandom());
    end
    return group;
  endfunction

  // Offer groups back to back, one per cycle while the window has room
  task automatic send_groups(input kac_probe_grp_t groups[$]);
    foreach (groups[idx]) begin
      grp = groups[idx];
      grp_valid = 1'b1;
      do @(negedge clk); while (!grp_fire_seen);
    end
    grp_valid = 1'b0;
  endtask

  // Wait for the window to empty
  task automatic wait_retired(input string name);
    longint start;
    start = cycle;
    while (expected.size() != 0) begin
      if (cycle - start > 50)
        fail($sformatf("%s: %0d probes never retired", name, expected.size()));
      @(negedge clk);
    end
  endtask

  // Check that a context retired a given number of cycles after another
  task automatic expect_gap(input string name, input int unsigned ctx, input int unsigned after,
                            input longint gap);
    if (ctx_token_cycle[ctx] - ctx_token_cycle[after] != gap) begin
      fail($sformatf(
           "%s: context %0d retired %0d cycles after context %0d, expected %0d",
           name,
           ctx,
           ctx_token_cycle[ctx] - ctx_token_cycle[after],
           after,
           gap
           ));
    end
  endtask

  // Rows that resolve before they reach the head, and four probes on one bank
  task automatic retirement_cases();
    int unsigned one_bank[NumProbes];
    int unsigned spread[NumProbes];
    int unsigned other[NumProbes];
    kac_probe_grp_t groups[$];
    longint latency;
    longint held;
    longint head_gap;
    longint one_bank_latency;

    for (int unsigned lane = 0; lane < NumProbes; lane++) begin
      one_bank[lane] = 0;
      spread[lane] = lane;
      other[lane] = 1 + lane % (FilterBanksPerHalf - 1);
    end
    token_ready = 1'b1;
    commit = '0;

    // Time four probes whose k1 share a bank on an idle window
    groups = {positive_group(0, NumProbes, one_bank, spread)};
    send_groups(groups);
    wait_retired("four k1 in one bank");
    latency = ctx_token_cycle[0] - ctx_accept_cycle[0];
    $display("[%0d] four probes with k1 in one bank: group accepted to token %0d cycles", cycle,
             latency);
    $display("FIGURE bloom_one_bank_group group_to_token_cycles=%0d", latency);
    one_bank_latency = idle_latency + longint'(NumProbes) - 1;
    if (latency != one_bank_latency) begin
      fail($sformatf(
           "four probes on one bank took %0d cycles, expected %0d", latency, one_bank_latency));
    end

    // Queue a second such row, which reaches the head with one read issued
    groups = {
      positive_group(1, NumProbes, one_bank, spread), positive_group(2, NumProbes, one_bank, spread)
    };
    send_groups(groups);
    wait_retired("two rows with k1 in one bank");
    head_gap = ctx_token_cycle[2] - ctx_token_cycle[1];
    $display("[%0d] second row with k1 in one bank retired %0d cycles after the first", cycle,
             head_gap);
    $display("FIGURE bloom_one_bank_next_row retire_gap_cycles=%0d", head_gap);
    expect_gap("second row on one bank", 2, 1, longint'(NumProbes));

    // Resolve a row and an empty last group behind a slow head
    groups = {
      positive_group(3, NumProbes, one_bank, spread),
      positive_group(4, FilterBanksPerHalf - 1, other, other),
      empty_group(5)
    };
    send_groups(groups);
    wait_retired("resolved rows behind a slow head");
    expect_gap("resolved row", 4, 3, 1);
    expect_gap("empty last group", 5, 4, 1);
    $display("[%0d] resolved row and empty last group retired right after the head", cycle);

    // Hold token ready low until every row has resolved
    token_ready = 1'b0;
    groups = {
      positive_group(6, NumProbes, one_bank, spread),
      positive_group(7, FilterBanksPerHalf - 1, other, other),
      empty_group(8),
      empty_group(9)
    };
    send_groups(groups);
    repeat (2 * NumProbes) @(negedge clk);
    held = cycle;
    token_ready = 1'b1;
    wait_retired("resolved rows under back-pressure");
    if (ctx_token_cycle[6] != held) fail("head row did not retire when token ready returned");
    expect_gap("resolved row after back-pressure", 7, 6, 1);
    expect_gap("empty last group after back-pressure", 8, 7, 1);
    expect_gap("second empty last group after back-pressure", 9, 8, 1);
    $display("[%0d] resolved rows retired one per cycle once token ready returned", cycle);
  endtask

  // After reset no length is enabled, so every context sends only an empty last group
  task automatic empty_after_reset();
    kac_probe_grp_t groups[$];
    apply_reset();
    rst_n = 1'b1;
    token_ready = 1'b1;
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) groups.push_back(empty_group(ctx));
    grp = groups[0];
    grp_valid = 1'b1;
    @(negedge clk);
    if (!grp_fire_seen) fail("empty last group refused in the first cycle after reset");
    groups = groups[1:$];
    send_groups(groups);
    wait_retired("empty last groups after reset");
    for (int unsigned ctx = 1; ctx < NumCtx; ctx++) begin
      expect_gap("empty last group after reset", ctx, ctx - 1, 1);
    end
    $display("[%0d] %0d empty last groups after reset retired one per cycle", cycle, NumCtx);
    load_filter();
  endtask

  // Many probes on one bank of each half, one read per cycle
  task automatic one_bank_burst();
    longint start;
    longint probes;
    draw = DrawOneBank;
    low_bank = 2;
    high_bank = 1;
    stall_pct = 0;
    ready_pct = 100;
    commit_pct = 0;
    probes = longint'(probes_accepted);
    for (int unsigned index = 0; index < 32; index++) make_lookup();
    start = cycle;
    drive(-1);
    probes = longint'(probes_accepted) - probes;
    while (expected.size() != 0 && cycle - start < probes + 100) @(negedge clk);
    $display("[%0d] one-bank burst: %0d probes retired in %0d cycles", cycle, probes,
             last_token_cycle - start);
    if (expected.size() != 0) fail("one-bank burst did not drain");
    if (last_token_cycle - start > probes + longint'(WindowDepth)) begin
      fail($sformatf(
           "one-bank burst took %0d cycles for %0d probes", last_token_cycle - start, probes));
    end
  endtask

  initial begin
    passed = 1'b0;
    failed = 1'b0;
    cycle = 0;
    service = 0;
    chain = 0;
    lookup_count = 0;
    fixed_probes = 0;
    tokens_checked = 0;
    positives_seen = 0;
    lasts_seen = 0;
    vanished = 0;
    loose_checks = 0;
    commits_applied = 0;
    probes_accepted = 0;
    max_latency = 0;
    last_token_cycle = 0;
    last_accept_cycle = 0;
    grp_fire_seen = 1'b0;
    rst_n = 1'b0;
    grp_valid = 1'b0;
    grp = '0;
    commit = '0;
    token_ready = 1'b0;
    draw = DrawRandom;
    low_bank = 0;
    high_bank = 0;
    for (int unsigned index = 0; index < FilterBits; index++) bit_changed[index] = -1;
    for (int unsigned word = 0; word < FilterWords; word++) filter_model[word] = '0;
    void'($urandom(32'h5EED_B100));

    // Program pairs into the model
    for (int unsigned pair = 0; pair < ProgrammedPairs; pair++) begin
      pair_k1[pair] = $urandom_range(HalfBits - 1);
      pair_k2[pair] = $urandom_range(HalfBits - 1);
      filter_model[pair_k1[pair]/FilterWordW][pair_k1[pair]%FilterWordW] = 1'b1;
      filter_model[high_index(pair_k2[pair])/FilterWordW][pair_k2[pair]%FilterWordW] = 1'b1;
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    $display("[%0d] reset released, loading %0d filter words", cycle, FilterWords);
    load_filter();

    directed();
    retirement_cases();
    empty_after_reset();

    draw = DrawRandom;
    stall_pct = 0;
    ready_pct = 100;
    commit_pct = 0;
    flip_pct = 0;
    run_phase("full rate, random banks", 3000, -1);

    fixed_probes = 28;
    run_phase("full rate, 28 lengths per lookup", 300, -1);
    $display("FIGURE bloom_full_groups probes_per_cycle=%0.2f lengths=%0d", last_rate,
             fixed_probes);
    fixed_probes = 0;

    stall_pct = 30;
    ready_pct = 70;
    commit_pct = 8;
    flip_pct = 30;
    run_phase("stalls, back-pressure and commits", 3000, -1);

    draw = DrawTwoBanks;
    low_bank = 1;
    high_bank = 3;
    stall_pct = 10;
    ready_pct = 50;
    commit_pct = 10;
    flip_pct = 0;
    run_phase("two banks per half, conflicting commits", 2000, -1);

    one_bank_burst();

    draw = DrawRandom;
    stall_pct = 20;
    ready_pct = 80;
    commit_pct = 5;
    flip_pct = 30;
    run_phase("reset in mid-traffic", 1500, 700);

    $display("tokens %0d, positives %0d, lasts %0d, vanished %0d, loose %0d, commits %0d",
             tokens_checked, positives_seen, lasts_seen, vanished, loose_checks, commits_applied);
    $display("longest group-to-token latency %0d cycles", max_latency);
    if (positives_seen < 1000 || vanished < 1000) fail("too few positives or negatives");
    if (loose_checks * 20 > tokens_checked) fail("too many tokens with a loose expectation");
    passed = 1'b1;
    $display("PASS tb_kac_bloom");
    $finish;
  end

  final begin
    if (!passed && !failed) $display("FAIL tb_kac_bloom: simulation ended early");
  end

endmodule
