// LPM engine tests

  // First script line of a kind at or after from, or -1
  function automatic int find_op(lpm_op_e kind, int from);
    for (int idx = from; idx < ops.size(); idx++) begin
      if (ops[idx].kind == kind) return idx;
    end
    return -1;
  endfunction

  // First node or root line at or after from, or -1
  function automatic int find_write(int from);
    for (int idx = from; idx < ops.size(); idx++) begin
      if (ops[idx].kind == OpNode || ops[idx].kind == OpRoot) return idx;
    end
    return -1;
  endfunction

  function automatic int traffic_mark();
    int mark;
    mark = find_mark("traffic");
    return mark < 0 ? ops.size() : mark;
  endfunction

  task automatic load_tables(int last);
    $display("[%0d] loading %0d of %0d script lines", cycle, last, ops.size());
    run_ops(0, last);
    $display("[%0d] tables loaded, %0d prefixes in the model, epoch %04h", cycle, routes_in(newest
             ), epoch_model);
  endtask

  // Load, then send the keys while the rest of the script runs
  task automatic test_case();
    int mark;
    mark = traffic_mark();
    load_tables(mark);
    wait_full_at_publish = full_ring_publish;
    host_done = mark >= ops.size();
    fork
      traffic();
      begin
        if (!host_done) begin
          run_ops(mark, ops.size());
          $display("[%0d] script done", cycle);
          host_done = 1'b1;
        end
      end
    join
    if (publishes > 0)
      $display("[%0d] %0d results spanned a publish, %0d a root publish of another table", cycle,
               publish_spans, other_root_spans);
  endtask

  //--------------------------------------------------------------------------
  // Registers

  task automatic test_regs();
    logic [31:0] stage[LpmStageWords];
    logic [31:0] value;
    logic [31:0] roots[LpmTables];
    logic [LpmAxiAddrW-1:0] read_only[9];
    logic [LpmAxiAddrW-1:0] unmapped[$];
    int epoch;
    int saved_delay;
    logic [1:0] resp_first, resp_second;
    bit cut;

    // Reset values
    $display("[%0d] registers after reset", cycle);
    read_expect(LpmRegCommitEpoch, '0);
    read_expect(LpmRegDrainEpoch, '0);
    read_expect(LpmRegLookups, '0);
    read_expect(LpmRegHits, '0);
    read_expect(LpmRegParityErrors, '0);
    read_expect(LpmRegFormatErrors, '0);
    read_expect(LpmRegCommit, '0);
    for (int t = 0; t < LpmTables; t++) read_expect(root_reg(t), '0);

    // Staging read-back, which leaves the epoch alone
    $display("[%0d] staging registers", cycle);
    for (int idx = 0; idx < LpmStageWords; idx++) begin
      stage[idx] = $urandom;
      stage_known[idx] = 1'b0;
      write_ok(stage_reg(idx), stage[idx]);
    end
    for (int idx = 0; idx < LpmStageWords; idx++) begin
      value = stage[idx];
      if (idx == LpmStageWords - 1) value &= 32'h000F_FFFF;
      read_expect(stage_reg(idx), value);
    end
    check_epoch();

    // Writes to read-only registers are answered OKAY and change nothing
    $display("[%0d] read-only registers", cycle);
    read_only = '{
        LpmRegId,
        LpmRegVersion,
        LpmRegParams,
        LpmRegCommitEpoch,
        LpmRegDrainEpoch,
        LpmRegLookups,
        LpmRegHits,
        LpmRegParityErrors,
        LpmRegFormatErrors
    };
    foreach (read_only[idx]) write_ok(read_only[idx], 32'hFFFF_FFFF);
    check_identity();
    read_expect(LpmRegLookups, '0);
    read_expect(LpmRegFormatErrors, '0);
    read_expect(LpmRegDrainEpoch, '0);
    check_epoch();

    // Unmapped and unaligned addresses
    $display("[%0d] unmapped and unaligned addresses", cycle);
    unmapped = '{
        12'h00C,
        12'h018,
        12'h01C,
        12'h030,
        12'h03C,
        12'h064,
        12'h080,
        12'h0FC,
        12'h184,
        12'h200,
        12'hFFC,
        12'h001,
        12'h002,
        12'h003,
        12'h041,
        12'h043,
        12'h061,
        12'h101,
        12'h183
    };
    foreach (unmapped[idx]) begin
      logic [31:0] data;
      logic [ 1:0] resp;
      u_axi.read(unmapped[idx], data, resp);
      if (resp !== LpmRespSlverr || data !== '0)
        fail($sformatf("read of unmapped 0x%03h: data %08h response %0d", unmapped[idx], data, resp
             ));
      host_write(unmapped[idx], 32'h3FFF_FFFF, LpmRespSlverr, cut);
    end
    for (int t = 0; t < LpmTables; t++) read_expect(root_reg(t), '0);
    read_expect(stage_reg(0), stage[0]);
    check_epoch();

    // Root registers: reserved bits read zero, every accepted write steps the epoch
    $display("[%0d] root registers and epoch", cycle);
    for (int t = 0; t < LpmTables; t++) begin
      roots[t] = $urandom;
      roots[t][RootPtrLsb+:LpmPtrW] = LpmPtrW'($urandom_range(NodeWords - 1, 0));
      write_ok(root_reg(t), roots[t]);
      read_expect(root_reg(t), roots[t] & RootMask);
      check_epoch();
      write_ok(root_reg(t), roots[t]);
      check_epoch();
    end
    if (NodeWords < (1 << LpmPtrW)) begin
      $display("[%0d] root writes with pointers beyond %0d words", cycle, NodeWords);
      host_write(root_reg(3), 32'h1000_0000 | (32'(NodeWords) << RootPtrLsb), LpmRespSlverr, cut);
      host_write(root_reg(4), 32'h7FFF_0000, LpmRespSlverr, cut);
      check_epoch();
      read_expect(root_reg(3), roots[3] & RootMask);
      read_expect(root_reg(4), roots[4] & RootMask);
    end

    // Commits step the epoch, and COMMIT reads zero
    $display("[%0d] commits", cycle);
    stage_word('1);
    write_ok(LpmRegCommit, 32'(NodeWords - 1));
    check_epoch();
    write_ok(LpmRegCommit, 32'hFFFF_F800 | 32'(NodeWords - 2));
    check_epoch();
    read_expect(LpmRegCommit, '0);
    if (NodeWords < (1 << LpmPtrW)) begin
      $display("[%0d] commits beyond %0d words", cycle, NodeWords);
      host_write(LpmRegCommit, 32'(NodeWords), LpmRespSlverr, cut);
      host_write(LpmRegCommit, 32'h7FF, LpmRespSlverr, cut);
      check_epoch();
    end

    // A read accepted in each cycle around a commit's memory write
    $display("[%0d] reads meeting commits", cycle);
    saved_delay = u_axi.max_delay;
    u_axi.max_delay = 0;
    for (int offset = 0; offset < 4; offset++) begin
      fork
        write_ok(LpmRegCommit, 32'(NodeWords - 1));
        begin
          repeat (offset) @(posedge clk);
          read_expect(LpmRegId, LpmIdValue);
        end
      join
      check_epoch();
    end

    // A staging write offered before the commit's response, which waits for it
    $display("[%0d] write offered during a commit", cycle);
    u_axi.write_pair(LpmRegCommit, 32'(NodeWords - 2), stage_reg(0), 32'h5A5A_0F0F, resp_first,
                     resp_second);
    if (resp_first !== LpmRespOkay || resp_second !== LpmRespOkay)
      fail($sformatf("write pair: responses %0d and %0d", resp_first, resp_second));
    epoch_model = (epoch_model + 1) % 65536;
    stage_known[0] = 1'b0;
    check_epoch();
    read_expect(stage_reg(0), 32'h5A5A_0F0F);
    u_axi.max_delay = saved_delay;

    epoch = epoch_model;
    $display("[%0d] commit epoch %04h after %0d accepted writes", cycle, epoch, epoch);

    // Empty tables again, then depth-0 lookups
    for (int t = 0; t < LpmTables; t++) write_ok(root_reg(t), '0);
    check_epoch();
    read_expect(LpmRegDrainEpoch, 32'(epoch_model));
    for (int t = 0; t < LpmTables; t++) u_keys.send_raw(LpmTableW'(t), {4{$urandom}}, -1);
    wait_results();
    read_expect(LpmRegLookups, 32'(LpmTables));
    read_expect(LpmRegHits, '0);

    // A small table and its keys
    test_case();
  endtask

  //--------------------------------------------------------------------------
  // Flow control

  task automatic test_backpressure();
    u_keys.stall_pct = 0;
    u_sink.mode = u_sink.SinkLongStalls;
    u_sink.stall_min = 200;
    u_sink.stall_max = 600;
    u_sink.burst_max = 40;
    test_case();
    if (u_cover.stalled_all_complete == 0)
      fail("the result bus was never stalled with all eight lookups complete");
  endtask

  // Result bus stalled with the ring full while an update publishes, drains and reclaims. The
  // case marks where the stall starts and ends, or else it ends after the first reclaim.
  task automatic test_drain_stalled();
    int mark, stall, resume, held;
    mark  = traffic_mark();
    stall = find_mark("stall", mark);
    if (stall < 0) stall = mark;
    resume = find_mark("release", stall);
    if (resume < 0) resume = find_op(OpFree, stall) + 1;
    if (resume <= 0 || find_op(OpDrain, stall) < 0 || find_op(OpDrain, stall) > resume)
      fail("the case has no drain while the bus is stalled");
    load_tables(mark);
    u_keys.stall_pct = 0;
    fork
      traffic();
      begin
        run_ops(mark, stall);
        u_sink.mode = u_sink.SinkRandom;
        u_sink.ready_pct = 0;
        wait_ring_full();
        publish_open = 1'b0;
        repeat (40) @(posedge clk);
        if (u_cover.stalled_all_complete == 0) fail("the ring never held eight complete lookups");
        held = results;
        $display("[%0d] result bus stalled with %0d lookups complete", cycle, pending_q.size());
        check_result_counters("with the result bus stalled");
        run_ops(stall, resume);
        if (results != held) fail("results left while the bus was stalled");
        check_result_counters("after the stalled update");
        $display("[%0d] publish, drain and reclaim done with the bus stalled", cycle);
        u_sink.ready_pct = sink_ready_pct;
        run_ops(resume, ops.size());
        host_done = 1'b1;
      end
    join
  endtask

  // Counters against the results that have left, while others wait on the bus
  task automatic check_result_counters(string where);
    read_expect(LpmRegLookups, 32'(results));
    read_expect(LpmRegHits, 32'(hits));
    read_expect(LpmRegParityErrors, 32'(parity_results));
    read_expect(LpmRegFormatErrors, 32'(format_results));
    $display("[%0d] counters %s: %0d lookups, %0d hits, %0d outstanding not counted", cycle,
             where, results, hits, pending_q.size());
  endtask

  //--------------------------------------------------------------------------
  // Publishes under traffic

  task automatic check_publish_load();
    if (publishes == 0) fail("the case has no publish");
    if (publish_spans == 0) fail("no lookup was in flight across a publish");
    $display("[%0d] every publish had at least %0d lookups outstanding during its write", cycle,
             publish_in_flight_min);
    if (publish_in_flight_min < int'(LpmCtx))
      fail($sformatf("a publish had only %0d lookups outstanding", publish_in_flight_min));
  endtask

  // Flip a table between two root values, each flip a publish, until root writes have met key
  // acceptances. The old tree is still intact because nothing has been reclaimed yet.
  task automatic flip_roots(int table_id, logic [31:0] old_root, logic [31:0] new_root);
    int flips, version;
    bit cut;
    flips = 0;
    while ((u_cover.root_write_at_key < 3 || flips % 2 != 0) && flips < 400) begin
      wait_ring_full();
      version = issue_publish(flips % 2 == 0 ? SavedSlot : WorkSlot, LpmTables'(1) << table_id,
                              1'b1, table_id);
      host_write(root_reg(table_id), flips % 2 == 0 ? old_root : new_root, LpmRespOkay, cut);
      finish_publish(version, cut);
      flips++;
    end
    root_shadow[table_id] = new_root & RootMask;
    $display("[%0d] %0d root flips, %0d root writes met a key acceptance", cycle, flips,
             u_cover.root_write_at_key);
    if (u_cover.root_write_at_key == 0) fail("no root write met a key acceptance");
  endtask

  task automatic test_publish_root();
    int mark, publish, write;
    logic [31:0] old_root;
    mark = traffic_mark();
    publish = find_op(OpPublish, mark);
    write = publish < 0 ? -1 : find_write(publish);
    if (write < 0 || ops[write].kind != OpRoot) fail("the case has no root publish");
    load_tables(mark);
    u_keys.stall_pct = 0;
    u_sink.ready_pct = 30;
    wait_full_at_publish = 1'b1;
    fork
      traffic();
      begin
        run_ops(mark, publish);
        save_version(newest);
        old_root = root_shadow[ops[write].table_id];
        run_ops(publish, write + 1);
        flip_roots(ops[write].table_id, old_root, ops[write].value);
        run_ops(write + 1, ops.size());
        host_done = 1'b1;
      end
    join
    check_publish_load();
  endtask

  task automatic test_publish_subtree();
    int mark, publish, write;
    mark = traffic_mark();
    publish = find_op(OpPublish, mark);
    write = publish < 0 ? -1 : find_write(publish);
    if (write < 0 || ops[write].kind != OpNode) fail("the case has no subtree publish");
    if (!node_written_before(write)) fail("the publishing commit does not rewrite a live word");
    u_keys.stall_pct  = 0;
    u_sink.ready_pct  = 30;
    full_ring_publish = 1'b1;
    test_case();
    check_publish_load();
  endtask

  function automatic bit node_written_before(int write);
    for (int idx = 0; idx < write; idx++) begin
      if (ops[idx].kind == OpNode && ops[idx].addr == ops[write].addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic test_epoch_wrap();
    int mark, publish;
    if (find_mark("wrap") >= 0) begin
      test_case();
    end else begin
      mark = traffic_mark();
      publish = find_op(OpPublish, mark);
      if (publish < 0) fail("the case has no publish after the traffic mark");
      load_tables(mark);
      fork
        traffic();
        begin
          run_ops(mark, publish);
          epoch_wrap_steps(publish - 1);
          run_ops(publish, ops.size());
          host_done = 1'b1;
        end
      join
    end
    if (u_cover.epoch_wraps == 0) fail("no COMMIT_EPOCH read showed the wrap");
  endtask

  //--------------------------------------------------------------------------
  // Admission epochs

  // Epoch that a key records when a root write or commit meets it. A root write steps the
  // epoch at the end of its acceptance cycle. A commit steps it at the end of its memory
  // write, one cycle after acceptance, and the write response comes later.
  function automatic int admission_epoch(bit commit, int epoch_old, longint key_cycle,
                                         longint write_cycle, longint response_cycle);
    longint last_old;
    last_old = commit ? write_cycle + 1 : write_cycle;
    if (commit && last_old >= response_cycle) last_old = response_cycle - 1;
    return key_cycle <= last_old ? epoch_old : (epoch_old + 1) % 65536;
  endfunction

  // One key against a root rewrite or the publishing commit at script line write, offered
  // offset cycles apart, then DRAIN_EPOCH read while the key still walks. A key accepted from
  // the commit's memory write on must see the new table.
  task automatic admission_trial(bit commit, int table_id, int write, int key_index, int offset,
                                 output longint key_cycle, output longint write_cycle);
    int epoch_old, mark, wanted, version;
    longint read_cycle, response_cycle;
    logic [31:0] drain_epoch;
    logic [LpmAddrW-1:0] addr;
    logic old_hit, new_hit;
    kac_lpm_hop_t old_hop, new_hop;
    string kind;
    bit cut;
    kind = commit ? "COMMIT" : "root write";
    addr = commit ? keys[key_index].addr : {$urandom, $urandom, $urandom, $urandom};
    if (commit) stage_word(ops[write].word);
    wait_results();
    epoch_old = epoch_model;
    mark = accepted;
    res_first_cycle = -1;
    @(negedge clk);
    fork
      begin
        if (offset > 0) repeat (offset) @(negedge clk);
        u_keys.drive_time = $realtime;
        u_keys.send_raw(LpmTableW'(table_id), addr, commit ? key_index : -1);
      end
      begin
        if (offset < 0) repeat (-offset) @(negedge clk);
        if (commit) run_op(write);
        else host_write(root_reg(table_id), root_shadow[table_id], LpmRespOkay, cut);
        #1;
        write_cycle = aw_accept_cycle;
        response_cycle = b_first_cycle;
      end
      begin
        wait (accepted != mark);
        #1;
        key_cycle = key_accept_cycle;
        @(negedge clk);
        read_ok(LpmRegDrainEpoch, drain_epoch);
        #1;
        read_cycle = ar_accept_cycle;
      end
    join
    wait_results();
    if (response_cycle <= write_cycle || read_cycle <= key_cycle)
      fail($sformatf("%s at cycle %0d with its response at %0d, key at %0d and read at %0d", kind,
                     write_cycle, response_cycle, key_cycle, read_cycle));
    if (res_first_cycle <= read_cycle + 1)
      fail($sformatf(
           "the DRAIN_EPOCH read at cycle %0d did not land inside the walk of the key accepted at cycle %0d",
           read_cycle,
           key_cycle
           ));

    // Admission epoch, seen through the drain epoch
    wanted = admission_epoch(commit, epoch_old, key_cycle, write_cycle, response_cycle);
    $display(
        "[%0d] %s accepted at cycle %0d, response at %0d, key at %0d, drain read at %0d: %04h, expected %04h",
        cycle, kind, write_cycle, response_cycle, key_cycle, read_cycle, drain_epoch, wanted);
    if (drain_epoch !== 32'(wanted))
      fail($sformatf(
           "DRAIN_EPOCH %04h while the key accepted at cycle %0d walks, expected its admission epoch %04h (%s accepted at cycle %0d)",
           drain_epoch,
           key_cycle,
           wanted,
           kind,
           write_cycle
           ));

    // New table for a key accepted in or after the memory write cycle
    if (!commit) return;
    version = version_issued;
    lookup(version - 1, table_id, addr, old_hit, old_hop);
    lookup(version, table_id, addr, new_hit, new_hop);
    if (old_hit === new_hit && old_hop === new_hop)
      fail($sformatf("key %0d gets the same result from the old and the new table", key_index));
    if (key_cycle > write_cycle &&
        (last_res_hit !== new_hit || last_res_hop !== new_hop || last_res_error !== '0))
      fail($sformatf(
           "key %0d accepted at cycle %0d, after the COMMIT accepted at cycle %0d: got hit %0d hop %04h error %0d, expected the new table's hit %0d hop %04h",
           key_index,
           key_cycle,
           write_cycle,
           last_res_hit,
           last_res_hop,
           last_res_error,
           new_hit,
           new_hop
           ));
    $display("[%0d] key %0d returned hop %04h, old table %04h, new table %04h", cycle, key_index,
             last_res_hop, old_hop, new_hop);
  endtask

  task automatic test_epoch_admission();
    int table_id, spare, from, publish, write, meetings[2], later[2];
    longint key_cycle, write_cycle;
    from = traffic_mark();
    load_tables(from);
    u_axi.max_delay = 0;
    u_axi.ready_pct = 100;
    u_keys.stall_pct = 0;
    u_sink.mode = u_sink.SinkAlways;

    // Pick the deepest table
    table_id = 0;
    for (int t = 1; t < LpmTables; t++) begin
      if (root_shadow[t][RootDepthLsb+:DepthW] > root_shadow[table_id][RootDepthLsb+:DepthW])
        table_id = t;
    end
    if (root_shadow[table_id][RootDepthLsb+:DepthW] != DepthW'(MaxDepth))
      fail("the case has no table at depth 7");
    $display("[%0d] keys of table %0d against root rewrites and the case's root commits", cycle,
             table_id);

    // Key from two cycles before the write to two cycles after it. Commits alternate with root
    // rewrites, and each commit takes the next update of the script and its own key.
    meetings = '{0, 0};
    later = '{0, 0};
    for (int trial = 0; trial < 2 * keys.size(); trial++) begin
      bit commit;
      commit = trial % 2;
      write = -1;
      if (commit) begin
        publish = find_op(OpPublish, from);
        write = publish < 0 ? -1 : find_write(publish);
        if (write < 0 || ops[write].kind != OpNode || keys[trial/2].table_id != table_id)
          fail($sformatf("update %0d of the case is not a commit with a key of table %0d",
                         trial / 2, table_id));
        run_ops(from, write);
      end
      admission_trial(commit, table_id, write, trial / 2, (trial / 2) % 5 - 2, key_cycle,
                      write_cycle);
      if (commit) begin
        from = find_op(OpPublish, write);
        if (from < 0) from = ops.size();
        run_ops(write + 1, from);
      end
      if (key_cycle == write_cycle + longint'(commit)) meetings[commit]++;
      if (key_cycle > write_cycle + longint'(commit)) later[commit]++;
    end
    run_ops(from, ops.size());
    $display("[%0d] keys met in the stepping cycle: %0d root writes, %0d commits", cycle,
             meetings[0], meetings[1]);
    if (meetings[0] == 0) fail("no key was accepted in the cycle of a root write");
    if (meetings[1] == 0) fail("no key was accepted in the memory write cycle of a commit");
    if (later[0] == 0 || later[1] == 0) fail("no key was accepted after the epoch stepped");
  endtask

  //--------------------------------------------------------------------------
  // Resets

  // Deassert reset at a falling edge, with a key and host accesses in the first cycle after it
  task automatic release_reset();
    logic [LpmAddrW-1:0] addr;
    logic [31:0] data;
    int saved_delay, saved_stall;
    reset_model();
    foreach (stage_known[idx]) stage_known[idx] = 1'b0;
    saved_delay = u_axi.max_delay;
    saved_stall = u_keys.stall_pct;
    u_axi.max_delay = 0;
    u_keys.stall_pct = 0;
    addr = {$urandom, $urandom, $urandom, $urandom};
    data = $urandom;
    rst_n = 1'b1;
    u_keys.drive_time = $realtime;
    fork
      u_keys.send_raw(LpmTableW'($urandom), addr, -1);
      write_ok(stage_reg(1), data);
      read_expect(LpmRegCommitEpoch, '0);
      begin
        @(posedge clk);
        $display("[%0d] first cycle after reset: key_ready %0d awready %0d wready %0d arready %0d",
                 cycle, key_ready, awready, wready, arready);
        if (!key_ready) fail("key_ready low in the first cycle after reset");
      end
    join
    u_axi.max_delay  = saved_delay;
    u_keys.stall_pct = saved_stall;
    wait_results();
    if (results != 1) fail($sformatf("%0d results after reset, expected 1", results));
    read_expect(LpmRegLookups, 32'd1);
    read_expect(LpmRegHits, '0);
    read_expect(stage_reg(1), data);
  endtask

  task automatic test_reset_traffic();
    int mark, abort_mark;
    mark = traffic_mark();
    load_tables(mark);
    abort_mark = u_axi.aborted;
    fork
      traffic();

      // Host accesses until reset cuts one off
      begin
        while (u_axi.aborted == abort_mark) begin
          logic [31:0] data;
          logic [1:0] resp;
          int part;
          bit cut;
          part = $urandom_range(LpmStageWords - 1, 0);
          stage_known[part] = 1'b0;
          host_write(stage_reg(part), $urandom, LpmRespOkay, cut);
          if (cut) break;
          u_axi.read(LpmRegId, data, resp);
          if (u_axi.aborted == abort_mark && (data !== LpmIdValue || resp !== LpmRespOkay))
            fail($sformatf("ID read %08h response %0d under traffic", data, resp));
        end
      end

      begin
        wait (results >= 200 || results >= keys.size() / 4);
        // Look after the falling edge, where the key source has set up the next key
        forever begin
          @(negedge clk);
          #1;
          if (pending_q.size() >= 4 && res_valid && key_valid
              && (awvalid || arvalid || u_axi.writes_open > 0 || u_axi.reads_open > 0))
            break;
        end
        $display("[%0d] reset asserted with %0d keys outstanding, %0d results checked", cycle,
                 pending_q.size(), results);
        traffic_hold = 1'b1;
        rst_n = 1'b0;
        repeat (6) @(negedge clk);
        release_reset();
        traffic_hold = 1'b0;
        restore_roots(WorkSlot);
        run_ops(mark, ops.size());
        host_done = 1'b1;
      end
    join
    if (u_keys.aborted == 0) fail("reset did not cut off the key source");
    if (u_cover.resets_in_flight == 0) fail("no reset met lookups in flight");
  endtask

  // Resets that met a node write, and those of them after which the waiting read's address
  // differed from the commit's
  int write_cuts = 0;
  int write_cuts_other_word = 0;

  // Assert reset and check that the node memory's address holds while its write enable is high.
  // Only a cut whose waiting read, seen after the first clock edge in reset, presents another
  // word could show a moved address, so those are counted apart.
  task automatic reset_checking_write(int addr);
`ifdef KAC_GATE
    rst_n = 1'b0;
    fail("the node memory port check needs the RTL hierarchy");
`else
    logic write_before;
    logic [LpmPtrW-1:0] addr_before, addr_after, addr_read;

    // Sample the port, drop reset, and sample again once it has spread
    write_before = u_dut.u_walk.u_node_ram.ce_i && u_dut.u_walk.u_node_ram.we_i;
    addr_before = LpmPtrW'(u_dut.u_walk.u_node_ram.addr_i);
    rst_n = 1'b0;
    #0.1;
    addr_after = LpmPtrW'(u_dut.u_walk.u_node_ram.addr_i);
    if (write_before !== 1'b1) return;
    if (addr_before !== LpmPtrW'(addr))
      fail($sformatf("node memory writes word %03h during the commit of word %03h", addr_before,
                     addr));
    if (addr_after !== addr_before)
      fail($sformatf(
           "node memory address moved from %03h to %03h when reset fell in its write cycle",
           addr_before,
           addr_after
           ));

    // Find the word that the waiting read presents
    @(posedge clk);
    #0.1;
    addr_read = LpmPtrW'(u_dut.u_walk.u_node_ram.addr_i);
    write_cuts++;
    if (addr_read !== addr_before) write_cuts_other_word++;
    $display("[%0d] reset fell in the write of word %03h, address held, waiting read at %03h",
             cycle, addr_before, addr_read);
`endif
  endtask

  // Reset at one of several points around a commit that rewrites a live word, then the commit
  // is repeated and the roots rewritten
  task automatic reset_during_commit(int addr, int trial);
    int delay_ns;
    bit cut;
    bit known[LpmStageWords];
    delay_ns = 9 + 5 * trial;
    fork
      host_write(LpmRegCommit, 32'(addr), LpmRespOkay, cut);
      begin
        wait (awvalid);
        #9;
        repeat (trial) #5;
        $display("[%0d] reset %0d ns after the COMMIT write was offered, bvalid %0d", cycle,
                 delay_ns - 9, bvalid);
        traffic_hold = 1'b1;
        reset_checking_write(addr);
      end
    join
    repeat (3) @(negedge clk);
    reset_model();
    known = stage_known;
    foreach (stage_known[idx]) stage_known[idx] = 1'b0;
    rst_n = 1'b1;
    traffic_hold = 1'b0;

    // Read back the staged word, which the reset must have kept
    for (int idx = 0; idx < LpmStageWords; idx++) begin
      if (!known[idx]) fail($sformatf("staging part %0d unknown before the reset", idx));
      read_expect(stage_reg(idx), stage_shadow[idx]);
      stage_known[idx] = 1'b1;
    end
    write_ok(LpmRegCommit, 32'(addr));
  endtask

  // Live-word commit after a reset_commit mark, or the first one after the traffic mark
  function automatic void find_commit_targets(output int targets[$]);
    int mark, target;
    targets.delete();
    mark = find_mark("reset_commit");
    while (mark >= 0) begin
      for (target = mark + 1; target < ops.size(); target++) begin
        if (ops[target].kind == OpNode && node_written_before(target)) break;
      end
      if (target < ops.size()) targets.push_back(target);
      mark = find_mark("reset_commit", mark + 1);
    end
    if (targets.size() > 0) return;
    for (target = traffic_mark() + 1; target < ops.size(); target++) begin
      if (ops[target].kind == OpNode && node_written_before(target)) begin
        targets.push_back(target);
        return;
      end
    end
  endfunction

  task automatic test_reset_commit();
    int mark;
    int targets[$];
    mark = traffic_mark();
    find_commit_targets(targets);
    if (targets.size() == 0) fail("the case rewrites no live word after the traffic mark");
    load_tables(mark);
    fork
      traffic();
      begin
        int from, from_slot, seen, addr;
        bit publishing;
        logic [LpmNodeW-1:0] old_word, new_word;
        from = mark;
        foreach (targets[idx]) begin
          run_ops(from, targets[idx]);
          addr = ops[targets[idx]].addr;
          publishing = publish_pending;
          publish_pending = 1'b0;
          old_word = node_image[addr];
          new_word = ops[targets[idx]].word;
          save_version(newest);
          $display("[%0d] resets around the commit of word %03h", cycle, addr);

          // Odd trials put the old word back, so every trial changes the word
          for (int trial = 0; trial < 7; trial++) begin
            from_slot = trial % 2 == 0 ? WorkSlot : SavedSlot;
            stage_word(trial % 2 == 0 ? new_word : old_word);
            if (publishing) void'(issue_publish(from_slot, '1, 1'b0, 0));
            reset_during_commit(addr, trial);
            restore_roots(from_slot);
            seen = results;
            wait (results >= seen + 100);
            $display("[%0d] trial %0d: %0d results checked after the reset", cycle, trial, results);
          end
          node_image[addr] = new_word;
          from = targets[idx] + 1;
        end
        run_ops(from, ops.size());
        host_done = 1'b1;
      end
    join
    $display("[%0d] %0d resets fell in a node write, %0d with the waiting read at another word",
             cycle, write_cuts, write_cuts_other_word);
    if (write_cuts_other_word == 0)
      fail("no reset fell in a node write while the waiting read presented another word");
  endtask

  //--------------------------------------------------------------------------
  // Performance

  task automatic test_throughput();
    real   per_lookup;
    string verdict;
    load_tables(ops.size());
    u_keys.stall_pct = 0;
    u_sink.mode = u_sink.SinkAlways;
    repeat (4) @(posedge clk);
    for (int count = 0; count < lookups_wanted; count++) begin
      u_keys.send(count % keys.size());
      if (count % 5000 == 4999) $display("[%0d] %0d keys sent", cycle, count + 1);
    end
    wait_results();
    if (results != lookups_wanted)
      fail($sformatf("%0d results for %0d lookups", results, lookups_wanted));
    per_lookup = real'(last_result - first_accept) / real'(results);
    verdict = per_lookup > figure_target ? " MISSED" : "";
    $display("FIGURE %s cycles_per_lookup=%0.2f target<=%0.1f%s", figure_name, per_lookup,
             figure_target, verdict);
    if (verdict != "")
      figure_miss = $sformatf(
          "%s %0.2f cycles per lookup, target %0.1f", figure_name, per_lookup, figure_target
      );
  endtask

  task automatic test_latency();
    int worst, worst_key;
    longint total;
    real mean;
    string verdict;
    load_tables(ops.size());
    u_keys.stall_pct = 0;
    u_sink.mode = u_sink.SinkAlways;
    worst = -1;
    worst_key = -1;
    total = 0;
    repeat (4) @(posedge clk);
    foreach (keys[idx]) begin
      u_keys.send(idx);
      wait_results();
      total += longint'(last_latency);
      if (last_latency > worst) begin
        worst = last_latency;
        worst_key = idx;
      end
      if ((idx + 1) % 500 == 0)
        $display("[%0d] latency: %0d keys, worst so far %0d cycles", cycle, idx + 1, worst);
    end
    mean = real'(total) / real'(keys.size());
    verdict = real'(worst) > figure_target ? " MISSED" : "";
    $display("[%0d] latency: worst %0d cycles on key %0d (table %0d, %032h)", cycle, worst,
             worst_key, keys[worst_key].table_id, keys[worst_key].addr);
    $display("FIGURE %s latency_cycles=%0d mean=%0.2f target<=%0d keys=%0d%s", figure_name, worst,
             mean, int'(figure_target), keys.size(), verdict);
    if (verdict != "")
      figure_miss = $sformatf(
          "%s worst latency %0d cycles on key %0d, target %0d",
          figure_name,
          worst,
          worst_key,
          int'(figure_target)
      );
  endtask

  // Cover points that a test exists to reach
  function automatic void check_covers();
    case (test_name)
      "lpm_depths": begin
        foreach (u_cover.depth_hits[depth]) begin
          if (u_cover.depth_hits[depth] == 0) fail($sformatf("no result at depth %0d", depth));
        end
      end
      "lpm_parity", "lpm_key_order", "lpm_parity_bits": begin
        if (u_cover.parity_results == 0) fail("no result with a parity error");
      end
      "lpm_format_kind", "lpm_format_ptr": begin
        if (u_cover.format_results == 0) fail("no result with a format error");
      end
      "lpm_drain_stalled": if (u_cover.ring_full == 0) fail("the ring was never full");
      "lpm_regs_512": begin
        if (split_offers == 0) fail("write address and data were never offered apart");
      end
      "lpm_root_then_commit", "lpm_root_volley": begin
        if (other_root_spans == 0)
          fail("no result could see a publish that followed a root write of another table");
      end
      default: ;
    endcase
  endfunction
