// Epoch wrap test

  typedef struct {
    longint serial;
    logic [EpochW-1:0] low;
    logic [EpochW-1:0] high;
  } epoch_key_t;

  // Epoch model
  bit epoch_watch = 1'b0;
  epoch_key_t epoch_keys_q[$];
  longint epoch_key_count = 0;
  logic [EpochW-1:0] epoch_done = '0;
  bit epoch_write_open = 1'b0;
  bit epoch_read_open = 1'b0;
  logic [AxiAddrW-1:0] epoch_read_addr = '0;
  longint epoch_read_keys = 0;
  logic [EpochW-1:0] epoch_read_low = '0;
  int epoch_reads_checked = 0;

  // Spare table whose default action takes the epoch steps
  logic [AxiAddrW-1:0] spare_reg = '0;
  logic [ActionW-1:0] spare_action = '0;

  function automatic bit epoch_step_addr(logic [AxiAddrW-1:0] addr);
    if (addr == RegCommit) return 1'b1;
    if (int'(addr) < int'(RegTableBase)) return 1'b0;
    if (int'(addr) >= int'(RegTableBase) + NumTables * TableStride) return 1'b0;
    return addr[1:0] == 2'b00 && addr[5:0] <= TblLength0 + 6'(4 * (LengthRegs - 1));
  endfunction

  function automatic bit epoch_before(logic [EpochW-1:0] a, logic [EpochW-1:0] b);
    return !u_axi.epoch_reached(a, b);
  endfunction

  // Check an epoch read against the range the model allows
  function automatic void check_epoch_read(string name, logic [EpochW-1:0] value,
                                           logic [EpochW-1:0] low, logic [EpochW-1:0] high);
    logic [EpochW-1:0] span;
    logic [EpochW-1:0] offset;
    span   = high - low;
    offset = value - low;
    if (span >= EpochW'(1 << (EpochW - 1)))
      sb_error($sformatf("%s model range %04h to %04h is 2^15 steps or more", name, low, high));
    else if (offset > span)
      sb_error($sformatf("%s read %04h, expected %04h to %04h", name, value, low, high));
    epoch_reads_checked++;
  endfunction

  // Follow the commit epoch, each key's recorded epoch and every epoch read. A key's epoch may be
  // either value while an epoch-stepping write is open, because the step lands between the
  // address handshake and the response.
  always @(posedge clk or negedge rst_n) begin
    epoch_key_t entry;
    logic [EpochW-1:0] high;
    if (!rst_n) begin
      epoch_keys_q.delete();
      epoch_done = '0;
      epoch_write_open = 1'b0;
      epoch_read_open = 1'b0;
    end else begin

      // Read data against the epochs in force between address and data
      if (rvalid && rready && epoch_read_open) begin
        if (epoch_read_addr == RegDrainEpoch) begin
          if (epoch_keys_q.size() > 0 && epoch_keys_q[0].serial < epoch_read_keys)
            high = epoch_keys_q[0].high;
          else high = epoch_done + EpochW'(epoch_write_open);
          if (epoch_watch) check_epoch_read("DRAIN_EPOCH", rdata[EpochW-1:0], epoch_read_low, high);
        end else begin
          high = epoch_done + EpochW'(epoch_write_open);
          if (epoch_watch)
            check_epoch_read("COMMIT_EPOCH", rdata[EpochW-1:0], epoch_read_low, high);
        end
        epoch_read_open = 1'b0;
      end

      // Record an epoch read
      if (arvalid && arready && (araddr == RegDrainEpoch || araddr == RegCommitEpoch)) begin
        epoch_read_open = 1'b1;
        epoch_read_addr = araddr;
        epoch_read_keys = epoch_key_count;
        if (araddr == RegDrainEpoch && epoch_keys_q.size() > 0)
          epoch_read_low = epoch_keys_q[0].low;
        else epoch_read_low = epoch_done;
      end

      // Track keys and results
      if (key_valid && key_ready) begin
        entry.serial = epoch_key_count;
        entry.low = epoch_done;
        entry.high = epoch_done + EpochW'(epoch_write_open);
        epoch_keys_q.push_back(entry);
        epoch_key_count++;
      end
      if (res_valid && res_ready && epoch_keys_q.size() > 0) void'(epoch_keys_q.pop_front());

      // Count epoch steps
      if (bvalid && bready) begin
        if (epoch_write_open && bresp == AxiRespOkay) epoch_done++;
        epoch_write_open = 1'b0;
      end
      if (awvalid && awready && epoch_step_addr(awaddr)) epoch_write_open = 1'b1;
    end
  end

  // Step the commit epoch with back-to-back default-action writes
  task automatic epoch_advance(int count);
    for (int step = 1; step <= count; step++) begin
      spare_action++;
      u_axi.write(spare_reg, 32'(spare_action), AxiRespOkay);
      if (step % 8192 == 0) $display("[%0d] %0d epoch steps of %0d written", cycle, step, count);
    end
  endtask

  // Wait for the model to settle after the last response, since it updates on the same edge
  task automatic epoch_advance_to(logic [EpochW-1:0] target);
    logic [EpochW-1:0] count;
    @(negedge clk);
    count = target - epoch_done;
    epoch_advance(int'(count));
    @(negedge clk);
    if (epoch_done != target)
      fail($sformatf("epoch model at %04h after stepping to %04h", epoch_done, target));
  endtask

  task automatic read_epoch(input logic [AxiAddrW-1:0] addr, output logic [EpochW-1:0] epoch);
    logic [AxiDataW-1:0] value;
    read_value(addr, value);
    epoch = value[EpochW-1:0];
  endtask

  // A catch-all priority rule with rule ID 0, which is in no table version, so any lookup that
  // still reads the reclaimed word returns a result the scoreboard rejects
  function automatic logic [NodeW-1:0] poison_word(logic [TableW-1:0] table_id);
    logic [NodeW-1:0] word;
    word = '0;
    word[222:210] = '1;
    word[209:197] = '1;
    word[196:184] = '1;
    word[183] = 1'b1;
    word[170:155] = 16'hDEAD;
    word[154:152] = table_id;
    word[151] = 1'b1;
    word[142:127] = 16'hFFFF;
    word[110:95] = 16'hFFFF;
    word[223] = ^word[222:0];
    return word;
  endfunction

  task automatic test_epoch_wrap();
    int publish, spare_table, data_table, passes, polls, held;
    logic [AxiDataW-1:0] stage0, old_entry;
    logic [NodeAddrW-1:0] root_index;
    logic [PtrW-1:0] retired;
    logic [NodeW-1:0] poison;
    logic [EpochW-1:0] publish_epoch, commit_epoch, held_epoch, drain_epoch, final_epoch;
    bit host_done, found;
    longint reclaim_cycle;

    // Find the publishing root-entry commit and the entry it replaces
    publish = first_publish();
    if (publish < 0 || publish + 2 >= steps.size()) fail("the case has no publish");
    if (steps[publish + 1].kind != StepWrite || steps[publish + 1].addr != RegCommit
        || steps[publish + 1].data[17:16] != CommitRoot)
      fail("the first publish is not a root-entry commit");
    if (steps[publish+2].kind != StepDrain) fail("the first publish is not followed by a drain");
    root_index = steps[publish+1].data[NodeAddrW-1:0];
    stage0 = '0;
    found = 1'b0;
    for (int idx = 0; idx < publish; idx++) begin
      if (steps[idx].kind != StepWrite) continue;
      if (steps[idx].addr == RegStage0) stage0 = steps[idx].data;
      if (steps[idx].addr == RegCommit && steps[idx].data[17:16] == CommitRoot
          && steps[idx].data[NodeAddrW-1:0] == root_index) begin
        old_entry = stage0;
        found = 1'b1;
      end
    end
    if (!found || !old_entry[26] || old_entry[25])
      fail($sformatf("root entry %03h held no IPv4 trie before the publish", root_index));
    retired = old_entry[24:12];

    // Pick a table with no keys for the epoch steps
    spare_table = -1;
    data_table = -1;
    for (int t = NumTables - 1; t >= 0; t--) begin
      if (!tables[t].used) spare_table = t;
      else data_table = t;
    end
    if (spare_table < 0 || data_table < 0) fail("the case leaves no spare table");
    spare_reg = table_reg(spare_table, TblDefaultAction);
    poison = poison_word(TableW'(data_table));
    $display("[%0d] epoch_wrap: publish of root entry %03h retires word %04h, steps on table %0d",
             cycle, root_index, retired, spare_table);

    epoch_watch = 1'b1;
    load_tables();
    u_fmon.check_positive = 1'b0;
    host_done = 1'b0;
    passes = 0;
    fork
      begin
        // Prepare the update with traffic running
        u_axi.play(load_end(), publish);
        $display("[%0d] update words written, commit epoch %04h", cycle, epoch_done);

        // Run the commit epoch up to just short of the wrap
        epoch_advance_to(16'hFFF8);

        // Hold every result and fill the result slots
        $display("[%0d] holding results at commit epoch %04h", cycle, epoch_done);
        u_sink.ready_pct = 0;
        epoch_advance_to(16'hFFFD);
        while (pending_q.size() < NumSlots) @(posedge clk);
        held = results;

        // Publish just before the wrap
        u_axi.run_step(steps[publish]);
        u_axi.run_step(steps[publish+1]);
        read_epoch(RegCommitEpoch, publish_epoch);
        read_epoch(RegDrainEpoch, held_epoch);
        $display("[%0d] published at epoch %04h, drain epoch %04h with %0d results held", cycle,
                 publish_epoch, held_epoch, pending_q.size());
        if (publish_epoch != 16'hFFFE)
          fail($sformatf("publish epoch %04h, not FFFE", publish_epoch));
        if (!epoch_before(epoch_keys_q[0].high, publish_epoch))
          fail("no lookup accepted before the publish is held");
        if (!epoch_before(held_epoch, publish_epoch))
          fail($sformatf(
               "DRAIN_EPOCH %04h has reached the publish epoch %04h with results held",
               held_epoch,
               publish_epoch
               ));

        // Step past the wrap with the results still held
        epoch_advance_to(16'h0040);
        read_epoch(RegCommitEpoch, commit_epoch);
        read_epoch(RegDrainEpoch, drain_epoch);
        $display("[%0d] commit epoch %04h, drain epoch %04h, %0d results held", cycle,
                 commit_epoch, drain_epoch, pending_q.size());
        if (results != held) fail("a result left while the sink held every result");
        if (commit_epoch != 16'h0040)
          fail($sformatf("COMMIT_EPOCH %04h, expected 0040", commit_epoch));
        if (drain_epoch != held_epoch)
          fail($sformatf(
               "DRAIN_EPOCH moved from %04h to %04h with every result held", held_epoch, drain_epoch
               ));
        if (!epoch_before(drain_epoch, publish_epoch))
          fail($sformatf(
               "DRAIN_EPOCH %04h has reached the publish epoch %04h after the wrap",
               drain_epoch,
               publish_epoch
               ));

        // Release the results and wait for the drain, stepping the epoch meanwhile
        u_sink.ready_pct = sink_ready_pct;
        polls = 0;
        do begin
          epoch_advance(4);
          read_epoch(RegDrainEpoch, drain_epoch);
          polls++;
        end while (epoch_before(
            drain_epoch, publish_epoch
        ));
        foreach (epoch_keys_q[idx]) begin
          if (epoch_before(epoch_keys_q[idx].high, publish_epoch))
            fail($sformatf(
                 "DRAIN_EPOCH %04h reached %04h with a key of epoch %04h outstanding",
                 drain_epoch,
                 publish_epoch,
                 epoch_keys_q[idx].high
                 ));
        end
        if (drain_epoch >= publish_epoch)
          fail($sformatf(
               "drain epoch %04h reached %04h without wrapping", drain_epoch, publish_epoch));
        $display("[%0d] drain epoch %04h has reached %04h after %0d polls", cycle, drain_epoch,
                 publish_epoch, polls);

        // Reclaim the retired root word with traffic running
        u_axi.play(publish + 3, steps.size());
        for (int word = 0; word < StageWords; word++)
        u_axi.write(RegStage0 + AxiAddrW'(4 * word), poison[32*word+:32], AxiRespOkay);
        u_axi.write(
            RegCommit, {
            14'h0, retired[NodeAddrW] ? CommitNode1 : CommitNode0, 4'h0, retired[NodeAddrW-1:0]},
            AxiRespOkay);
        reclaim_cycle = cycle;
        $display("[%0d] word %04h reclaimed", cycle, retired);

        // Keep stepping with lookups on the new table, then drain again
        epoch_advance(512);
        read_epoch(RegCommitEpoch, final_epoch);
        polls = 0;
        do begin
          read_epoch(RegDrainEpoch, drain_epoch);
          polls++;
        end while (epoch_before(
            drain_epoch, final_epoch
        ));
        u_axi.read_check(spare_reg, 32'(spare_action), AxiRespOkay);
        $display("[%0d] drain epoch %04h has reached %04h after %0d polls", cycle, drain_epoch,
                 final_epoch, polls);
        host_done = 1'b1;
      end
      begin
        do begin
          send_case_keys();
          passes++;
          $display("[%0d] key pass %0d sent", cycle, passes);
        end while (!host_done);
      end
    join
    wait_results();
    $display("[%0d] epoch_wrap: %0d epoch reads checked, %0d lookups across the publish", cycle,
             epoch_reads_checked, publish_spans);
    if (publish_spans == 0) fail("no lookup was in flight across the publish");
    if (last_result <= reclaim_cycle) fail("no result left after the reclaim");
  endtask
