// Commit rewrite test

  typedef struct {
    logic [1:0]          target;
    logic [11:0]         index;
    logic [AxiDataW-1:0] stage[StageWords];
  } rewrite_t;

  function automatic bit root_valid(logic [AxiDataW-1:0] data);
    kac_root_entry_t entry;
    entry = kac_root_entry_t'(data[RootW-1:0]);
    return entry.valid;
  endfunction

  // Committed words of the load that lookups can reach, the last value of each
  function automatic void loaded_words(ref rewrite_t words[$]);
    logic [AxiDataW-1:0] stage[StageWords];
    int slot[int];
    rewrite_t word;
    foreach (stage[idx]) stage[idx] = '0;
    for (int idx = 0; idx < load_end(); idx++) begin
      if (steps[idx].kind != StepWrite) continue;
      if (steps[idx].addr >= RegStage0 && steps[idx].addr < RegStage0 + AxiAddrW'(4 * StageWords))
      begin
        stage[(steps[idx].addr-RegStage0)/4] = steps[idx].data;
        continue;
      end
      if (steps[idx].addr != RegCommit) continue;
      word.target = steps[idx].data[CommitTargetLsb+:2];
      word.index  = steps[idx].data[CommitIndexLsb+:12];
      word.stage  = stage;

      // Keep valid root entries, filter words with a bit set and every node word
      if (slot.exists({word.target, word.index})) begin
        words[slot[{word.target, word.index}]] = word;
        continue;
      end
      if (word.target == CommitRoot && !root_valid(stage[0])) continue;
      if (word.target == CommitFilter && stage[0] == '0) continue;
      slot[{word.target, word.index}] = words.size();
      words.push_back(word);
    end
  endfunction

  // Set both filter bits of a few key prefixes that have no root entry, which must leave every
  // result unchanged
  function automatic int stray_filter_bits(ref rewrite_t words[$], input int wanted);
    bit rooted[int];
    bit used[int];
    int added;
    foreach (words[idx]) begin
      if (words[idx].target == CommitRoot && root_valid(words[idx].stage[0]))
        rooted[words[idx].index] = 1'b1;
    end
    added = 0;
    foreach (keys[key_idx]) begin
      logic [2:0] table_id;
      logic ipv6;
      logic [AddrW-1:0] src;
      table_id = keys[key_idx].table_id;
      ipv6 = tables[table_id].ipv6;
      src = keys[key_idx].key[KeyW-1-:AddrW];
      foreach (rules[rule_idx]) begin
        int len;
        logic [31:0] crc;
        int bit_index[2];
        len = int'(rules[rule_idx].src_len);
        if (rules[rule_idx].table_id != table_id || len == 0) continue;
        if (filter_set.exists(filter_key(table_id, ipv6, src, 32'(len)))) continue;
        crc = kac_crc_pkg::prefix_hash(table_id, ipv6, src, len);
        if (rooted.exists(int'(crc[11:0])) || used.exists(int'(crc[11:0]))) continue;

        // Bit k1 of the lower half and bit k2 of the upper half
        bit_index[0] = int'(crc[11:0]);
        bit_index[1] = 4096 + int'(crc[31:20]);
        foreach (bit_index[half]) begin
          int found;
          rewrite_t word;
          found = -1;
          foreach (words[idx]) begin
            if (words[idx].target == CommitFilter && int'(words[idx].index) == bit_index[half] / 32)
              found = idx;
          end
          if (found < 0) begin
            word.target = CommitFilter;
            word.index  = 12'(bit_index[half] / 32);
            foreach (word.stage[stage_idx]) word.stage[stage_idx] = '0;
            words.push_back(word);
            found = words.size() - 1;
          end
          words[found].stage[0][bit_index[half]%32] = 1'b1;
        end
        used[int'(crc[11:0])] = 1'b1;
        added++;
        break;
      end
      if (added >= wanted) break;
    end
    return added;
  endfunction

  // Commit the loaded words again under traffic, so that commits meet lookup reads of the same
  // word, and read the counters while results leave
  task automatic test_commit_rewrite();
    rewrite_t words[$];
    bit traffic_done;
    int commits, polls, passes, strays;
    logic [AxiDataW-1:0] value;
    int counted;
    load_tables();
    loaded_words(words);
    if (words.size() == 0) fail("the load commits no reachable word");
    strays = stray_filter_bits(words, 4);
    if (strays == 0) fail("no key prefix without a root entry to enter in the filter");
    $display("[%0d] rewriting %0d words under traffic, %0d prefixes only in the filter",
             cycle, words.size(), strays);
    traffic_done = 1'b0;
    commits = 0;
    polls = 0;
    passes = 6;
    fork
      begin
        for (int pass = 0; pass < passes; pass++) begin
          send_case_keys();
          $display("[%0d] key pass %0d sent, %0d commits so far", cycle, pass + 1, commits);
        end
        traffic_done = 1'b1;
      end

      // Same values again, so every result must still be that of the loaded tables
      begin
        while (!traffic_done) begin
          foreach (words[idx]) begin
            int stage_words;
            stage_words = (words[idx].target inside {CommitNode0, CommitNode1}) ? StageWords : 1;
            for (int word = 0; word < stage_words; word++) begin
              u_axi.write(RegStage0 + AxiAddrW'(4 * word), words[idx].stage[word], AxiRespOkay);
            end
            u_axi.write(RegCommit, {14'h0, words[idx].target, 4'h0, words[idx].index},
                        AxiRespOkay);
            commits++;
            if (traffic_done) break;
          end
        end
      end

      // A counter read may or may not include a result that leaves in its cycle
      begin
        while (!traffic_done) begin
          counted = results;
          read_value(RegLookups, value);
          if (value < counted || value > results)
            fail($sformatf(
                 "LOOKUPS %0d read while %0d to %0d results had left", value, counted, results));
          counted = hits;
          read_value(RegHits, value);
          if (value < counted || value > hits)
            fail($sformatf("HITS %0d read while %0d to %0d hits had left", value, counted, hits));
          polls++;
        end
      end
    join
    wait_results();
    $display("[%0d] %0d commits and %0d counter polls under traffic", cycle, commits, polls);
    if (commits == 0 || polls == 0) fail("no commit or counter read overlapped the traffic");
  endtask
