// Kerry-ACL top-level testbench

module kac_tb;

  import kac_pkg::*;
  import kac_ref_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned NodeWords = NodeWordsFull;
  localparam int unsigned ParamsValue = (NumSlots << 24) | (NumCtx << 16) | NodeWords;

  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Key bus
  logic key_valid, key_ready;
  logic [TableW-1:0] key_table;
  logic [TagW-1:0] key_tag;
  logic [KeyW-1:0] key;
  int key_index;

  // Result bus
  logic res_valid, res_ready, res_hit;
  logic [TagW-1:0] res_tag;
  logic [RuleW-1:0] res_rule;
  logic [ActionW-1:0] res_action;
  logic [1:0] res_error;

  // Host port
  logic awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid, rready;
  logic [AxiAddrW-1:0] awaddr, araddr;
  logic [AxiDataW-1:0] wdata, rdata;
  logic [2:0] awprot, arprot;
  logic [3:0] wstrb;
  logic [1:0] bresp, rresp;

  // Run the synthesized netlist, which has no parameters, when KAC_GATE is defined
`ifdef KAC_GATE
  kac_top u_dut (
`else
  kac_top #(
      .NodeWords(NodeWords)
  ) u_dut (
`endif
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .key_valid_i    (key_valid),
      .key_ready_o    (key_ready),
      .key_table_i    (key_table),
      .key_tag_i      (key_tag),
      .key_i          (key),
      .res_valid_o    (res_valid),
      .res_ready_i    (res_ready),
      .res_tag_o      (res_tag),
      .res_hit_o      (res_hit),
      .res_rule_o     (res_rule),
      .res_action_o   (res_action),
      .res_error_o    (res_error),
      .s_axi_awvalid_i(awvalid),
      .s_axi_awready_o(awready),
      .s_axi_awaddr_i (awaddr),
      .s_axi_awprot_i (awprot),
      .s_axi_wvalid_i (wvalid),
      .s_axi_wready_o (wready),
      .s_axi_wdata_i  (wdata),
      .s_axi_wstrb_i  (wstrb),
      .s_axi_bvalid_o (bvalid),
      .s_axi_bready_i (bready),
      .s_axi_bresp_o  (bresp),
      .s_axi_arvalid_i(arvalid),
      .s_axi_arready_o(arready),
      .s_axi_araddr_i (araddr),
      .s_axi_arprot_i (arprot),
      .s_axi_rvalid_o (rvalid),
      .s_axi_rready_i (rready),
      .s_axi_rdata_o  (rdata),
      .s_axi_rresp_o  (rresp)
  );

  kac_axi_bfm u_axi (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awvalid_o(awvalid),
      .awready_i(awready),
      .awaddr_o (awaddr),
      .awprot_o (awprot),
      .wvalid_o (wvalid),
      .wready_i (wready),
      .wdata_o  (wdata),
      .wstrb_o  (wstrb),
      .bvalid_i (bvalid),
      .bready_o (bready),
      .bresp_i  (bresp),
      .arvalid_o(arvalid),
      .arready_i(arready),
      .araddr_o (araddr),
      .arprot_o (arprot),
      .rvalid_i (rvalid),
      .rready_o (rready),
      .rdata_i  (rdata),
      .rresp_i  (rresp)
  );

  kac_key_src u_keys (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_o(key_valid),
      .ready_i(key_ready),
      .table_o(key_table),
      .tag_o  (key_tag),
      .key_o  (key),
      .index_o(key_index)
  );

  kac_res_sink u_sink (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(res_valid),
      .ready_o(res_ready)
  );

  // Internal nets of the top level, probed for the filter checks
`ifdef KAC_GATE
  // Hold the filter monitor in reset in a gate-level run, because the netlist
  // does not keep the internal nets it probes. Only the filter checks are lost.
  kac_filter_mon u_fmon (
      .clk_i        (clk),
      .rst_ni       (1'b0),
      .key_fire_i   (1'b0),
      .key_table_i  ('0),
      .key_i        ('0),
      .alloc_i      ('0),
      .grp_valid_i  (1'b0),
      .grp_ready_i  (1'b0),
      .grp_i        ('0),
      .token_i      ('0),
      .token_ready_i(1'b0)
  );
`else
  kac_filter_mon u_fmon (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .key_fire_i   (key_valid && key_ready),
      .key_table_i  (key_table),
      .key_i        (key),
      .alloc_i      (u_dut.alloc),
      .grp_valid_i  (u_dut.grp_valid),
      .grp_ready_i  (u_dut.grp_ready),
      .grp_i        (u_dut.grp),
      .token_i      (u_dut.token),
      .token_ready_i(u_dut.token_ready)
  );
`endif

  // Cover points seen at the ports
`ifndef KAC_GATE
  kac_tb_cover u_cover (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .key_valid_i   (key_valid),
      .key_ready_i   (key_ready),
      .key_table_i   (key_table),
      .key_i         (key),
      .res_valid_i   (res_valid),
      .res_ready_i   (res_ready),
      .awvalid_i     (awvalid),
      .awready_i     (awready),
      .bvalid_i      (bvalid),
      .bready_i      (bready),
      .arvalid_i     (arvalid),
      .arready_i     (arready),
      .araddr_i      (araddr),
      .rvalid_i      (rvalid),
      .rready_i      (rready),
      .alloc_i       (u_dut.alloc),
      .token_i       (u_dut.token),
      .commit_i      (u_dut.commit),
      .commit_epoch_i(u_dut.commit_epoch)
  );
`endif

  //--------------------------------------------------------------------------
  // Test settings

  string test_name = "unnamed";
  string case_dir = "";
  longint max_cycles = 3_000_000;
  string perf_mode = "";
  string figure_name = "";
  real figure_target = 0.0;
  string figure_miss = "";
  bit example_case = 1'b0;
  int key_stall_pct = 10;
  int sink_ready_pct = 60;
  bit finished = 1'b0;

  task automatic fail(string reason);
    $display("FAIL %s: %s", test_name, reason);
    $fatal(1, "FAIL %s: %s", test_name, reason);
  endtask

  // Cycle watchdog
  always @(posedge clk) begin
    if (!finished && cycle > max_cycles)
      fail($sformatf("watchdog, test not finished within %0d cycles", max_cycles));
  end

  //--------------------------------------------------------------------------
  // Scoreboard

  typedef struct {
    int          index;
    logic [7:0]  tag;
    logic [2:0]  table_id;
    longint      cycle;
    int          version_lo;
    logic [12:0] bound_a;
    logic [12:0] bound_b;
    logic [15:0] action_a;
    logic [15:0] action_b;
    bit          loaded;
  } pending_t;

  pending_t pending_q[$];
  bit tables_loaded = 1'b0;
  int sb_errors = 0;
  string sb_first_error = "";
  int accepted = 0;
  int results = 0;
  int hits = 0;
  int overruns = 0;
  int parity_results = 0;
  int max_outstanding = 0;
  int full_cycles = 0;
  int bound_overrun_seen = 0;
  int bound_clean_seen = 0;
  int bound_mixed_seen = 0;
  int publish_spans = 0;
  longint first_accept = -1;
  longint last_result = -1;
  int latency[];
  logic [31:0] observed[];
  logic res_hold_q = 1'b0;
  logic [TagW+RuleW+ActionW+2:0] res_seen_q;

  function automatic void sb_error(string text);
    sb_errors++;
    if (sb_first_error == "") sb_first_error = text;
    $display("[%0d] ERROR scoreboard: %s", cycle, text);
  endfunction

  function automatic string key_text(int index);
    if (index < 0) return "raw key";
    return $sformatf("key %0d (table %0d, %074h)", index, keys[index].table_id, keys[index].key);
  endfunction

  function automatic bit action_ok(pending_t entry, logic [15:0] action);
    return action == entry.action_a || action == entry.action_b;
  endfunction

  // Every outcome allowed for a pending key, checked against the result seen
  function automatic bit result_ok(pending_t entry, logic hit, logic [11:0] rule,
                                   logic [15:0] action, logic [1:0] error, output string want);
    ref_result_t ref_result;
    int version_hi;
    logic [12:0] bounds[2];
    bit ok;
    bit reads_known;
    int reads;
    ok   = 1'b0;
    want = "";
    if (!entry.loaded || entry.index < 0) begin
      want = $sformatf("miss, default action %04h", entry.action_a);
      return !hit && rule == 0 && error == 0 && action_ok(entry, action);
    end
    version_hi = u_axi.version_issued;
    if (version_hi < entry.version_lo) version_hi = entry.version_lo;
    bounds[0] = entry.bound_a;
    bounds[1] = entry.bound_b;
    reads = int'(keys[entry.index].reads);

    // Keys that reach a faulty word have one outcome
    if (fault_result.exists(entry.index) && entry.version_lo == 0) begin
      ref_result = fault_result[entry.index];
      want = $sformatf(
          "hit %0d rule %0d action %04h error %0d from the fault list",
          ref_result.hit,
          ref_result.rule,
          ref_result.action,
          fault_error[entry.index]
      );
      return hit == ref_result.hit && rule == ref_result.rule && action == ref_result.action
          && error == fault_error[entry.index];
    end

    for (int version = entry.version_lo; version <= version_hi; version++) begin
      ref_result  = expected_result(entry.index, version);
      reads_known = version == 0 && reads != ReadsUnknown;
      for (int b = 0; b < 2; b++) begin
        if (reads_known && reads > int'(bounds[b])) begin
          if (want == "") want = $sformatf("overrun (reads %0d, bound %0d)", reads, bounds[b]);
          if (!hit && rule == 0 && error == 2'b01 && action_ok(entry, action)) ok = 1'b1;
        end else if (ref_result.hit) begin
          if (want == "")
            want = $sformatf(
                "hit rule %0d action %04h (version %0d)",
                ref_result.rule,
                ref_result.action,
                version
            );
          if (hit && rule == ref_result.rule && action == ref_result.action && error == 0)
            ok = 1'b1;
        end else begin
          if (want == "") want = $sformatf("miss (version %0d)", version);
          if (!hit && rule == 0 && error == 0 && action_ok(entry, action)) ok = 1'b1;
        end
      end
    end
    return ok;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    pending_t entry;
    string want;
    int t;
    if (!rst_n) begin
      pending_q.delete();
      res_hold_q <= 1'b0;
    end else begin

      // Slot limit and result bus stability
      if (pending_q.size() > max_outstanding) max_outstanding = pending_q.size();
      if (pending_q.size() >= NumSlots) full_cycles++;
      if (pending_q.size() >= NumSlots && key_ready && !(res_valid && res_ready))
        sb_error($sformatf("key_ready high with %0d results outstanding", pending_q.size()));
      if (res_hold_q && (!res_valid || res_seen_q != {
            res_tag, res_hit, res_rule, res_action, res_error
          }))
        sb_error("result dropped or changed abort_mark res_ready");
      res_hold_q <= res_valid && !res_ready;
      res_seen_q <= {res_tag, res_hit, res_rule, res_action, res_error};

      // Result against the oldest accepted key
      if (res_valid && res_ready) begin
        if (pending_q.size() == 0) begin
          sb_error($sformatf("result tag %02h without an accepted key", res_tag));
        end else begin
          entry = pending_q.pop_front();
          results++;
          if (res_hit) hits++;
          if (res_error[ErrOverrunBit]) overruns++;
          if (res_error[ErrParityBit]) parity_results++;
          last_result = cycle;
          if (entry.index >= 0 && entry.index < latency.size()) begin
            latency[entry.index]  = int'(cycle - entry.cycle);
            observed[entry.index] = {1'b0, res_error, res_hit, res_rule, res_action};
          end
          if (res_tag != entry.tag)
            sb_error(
                $sformatf(
                "result tag %02h, expected %02h for %s", res_tag, entry.tag, key_text(entry.index)
                ));
          if (!result_ok(entry, res_hit, res_rule, res_action, res_error, want))
            sb_error($sformatf(
                     "%s accepted at cycle %0d: got hit %0d rule %0d action %04h error %0d, expected %s",
                     key_text(
                         entry.index
                     ),
                     entry.cycle,
                     res_hit,
                     res_rule,
                     res_action,
                     res_error,
                     want
                     ));
          if (u_axi.version_issued > entry.version_lo) publish_spans++;
          if (entry.bound_a != entry.bound_b) bound_mixed_seen++;
          else if (res_error[ErrOverrunBit]) bound_overrun_seen++;
          else bound_clean_seen++;
        end
      end

      // Accepted key with the settings that may apply to it
      if (key_valid && key_ready) begin
        t = int'(key_table);
        entry.index = key_index;
        entry.tag = key_tag;
        entry.table_id = key_table;
        entry.cycle = cycle;
        entry.version_lo = u_axi.version_done;
        entry.bound_a = u_axi.bound_cur[t];
        entry.bound_b = cycle <= u_axi.bound_until[t] ? u_axi.bound_alt[t] : u_axi.bound_cur[t];
        entry.action_a = u_axi.action_cur[t];
        entry.action_b = cycle <= u_axi.action_until[t] ? u_axi.action_alt[t] : u_axi.action_cur[t];
        entry.loaded = tables_loaded;
        pending_q.push_back(entry);
        accepted++;
        if (first_accept < 0) first_accept = cycle;
      end
    end
  end

  // Lookups outstanding while each publishing write is open
  int publish_in_flight_min = -1;
  int publish_in_flight_now = 0;
  bit publish_open = 1'b0;

  always @(posedge clk) begin
    if (rst_n && u_axi.version_issued != u_axi.version_done) begin
      publish_open = 1'b1;
      if (pending_q.size() > publish_in_flight_now) publish_in_flight_now = pending_q.size();
    end else if (publish_open) begin
      if (publish_in_flight_min < 0 || publish_in_flight_now < publish_in_flight_min)
        publish_in_flight_min = publish_in_flight_now;
      publish_open = 1'b0;
      publish_in_flight_now = 0;
    end
  end

  // Every port idle while reset is asserted
  always @(posedge clk or negedge clk) begin
    if (!rst_n) begin
      if (key_ready || awready || wready || arready || res_valid || bvalid || rvalid)
        sb_error($sformatf(
                 "port active in reset: key_ready %0d awready %0d wready %0d arready %0d res_valid %0d bvalid %0d rvalid %0d",
                 key_ready,
                 awready,
                 wready,
                 arready,
                 res_valid,
                 bvalid,
                 rvalid
                 ));
    end
  end

  // Stop at the first error of any checker
  always @(posedge clk) begin
    if (sb_errors > 0) fail(sb_first_error);
    if (u_axi.errors > 0) fail(u_axi.first_error);
    if (u_fmon.errors > 0) fail(u_fmon.first_error);
  end

  //--------------------------------------------------------------------------
  // Common steps

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    clear_model();
    rst_n = 1'b1;
  endtask

  // Model state that a reset returns to its initial values
  function automatic void clear_model();
    u_axi.reset_shadow();
    tables_loaded = 1'b0;
    results = 0;
    hits = 0;
    overruns = 0;
    parity_results = 0;
  endfunction

  function automatic int first_publish();
    foreach (steps[idx]) if (steps[idx].kind == StepPublish) return idx;
    return -1;
  endfunction

  // Program steps that load version 0: up to the drain ahead of the first update, or else up
  // to the last settings write ahead of it
  function automatic int load_end();
    int publish;
    int last;
    publish = first_publish();
    if (publish < 0) return steps.size();
    for (int idx = 0; idx < publish; idx++) begin
      if (steps[idx].kind == StepDrain) return idx;
    end
    last = 0;
    for (int idx = 0; idx < publish; idx++) begin
      if (steps[idx].kind == StepWrite && steps[idx].addr >= RegTableBase
          && steps[idx].addr < RegTableBase + NumTables * TableStride)
        last = idx + 1;
    end
    return last;
  endfunction

  task automatic load_tables();
    int last;
    last = load_end();
    $display("[%0d] loading %0d of %0d program steps", cycle, last, steps.size());
    u_axi.play(0, last);
    tables_loaded = 1'b1;
    $display("[%0d] tables loaded", cycle);
  endtask

  task automatic wait_results();
    while (pending_q.size() > 0) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic read_value(input logic [AxiAddrW-1:0] addr, output logic [AxiDataW-1:0] data);
    logic [1:0] resp;
    u_axi.read(addr, data, resp);
    if (resp != AxiRespOkay) fail($sformatf("read 0x%03h answered %0d", addr, resp));
  endtask

  // Counters and epochs once every result has left
  task automatic check_counters();
    logic [AxiDataW-1:0] value, commit_epoch;
    read_value(RegLookups, value);
    if (value != results) fail($sformatf("LOOKUPS %0d, results seen %0d", value, results));
    read_value(RegHits, value);
    if (value != hits) fail($sformatf("HITS %0d, hits seen %0d", value, hits));
    read_value(RegOverruns, value);
    if (value != overruns) fail($sformatf("OVERRUNS %0d, overruns seen %0d", value, overruns));
    read_value(RegParityErrors, value);
    if (value != parity_results)
      fail($sformatf("PARITY_ERRORS %0d, parity results seen %0d", value, parity_results));
    read_value(RegCommitEpoch, commit_epoch);
    read_value(RegDrainEpoch, value);
    if (value != commit_epoch)
      fail($sformatf(
           "DRAIN_EPOCH %04h with nothing outstanding, COMMIT_EPOCH %04h", value, commit_epoch));
    $display("[%0d] counters agree: %0d lookups, %0d hits, %0d overruns, %0d parity errors", cycle,
             results, hits, overruns, parity_results);
  endtask

  task automatic finish_checks();
    wait_results();
    if (accepted == 0) fail("no key was accepted");
    check_counters();
    if (u_fmon.issued.size() != 0)
      fail($sformatf("%0d probes never retired", u_fmon.issued.size()));
    $display("[%0d] filter monitor: %0d probes, %0d of entered prefixes, %0d tokens, %0d positive",
             cycle, u_fmon.probes, u_fmon.entered_probes, u_fmon.tokens, u_fmon.positives);
    $display("[%0d] scoreboard: %0d keys accepted, %0d results, most outstanding %0d", cycle,
             accepted, results, max_outstanding);
  endtask

  task automatic send_case_key(input int index);
    u_keys.send_raw(keys[index].table_id, keys[index].key, index);
  endtask

  // Send every key of the case once, unless reset cuts the pass off
  task automatic send_case_keys();
    int abort_mark;
    abort_mark = u_keys.aborted;
    foreach (keys[index]) begin
      send_case_key(index);
      if (u_keys.aborted != abort_mark) return;
    end
  endtask

  // Send every key, repeating the set while the rest of the program runs
  task automatic run_traffic(bit with_program);
    bit program_done;
    int passes;
    program_done = !with_program;
    passes = 0;
    fork
      begin
        if (with_program) begin
          u_axi.play(load_end(), steps.size());
          $display("[%0d] update program done", cycle);
          program_done = 1'b1;
        end
      end
      begin
        do begin
          send_case_keys();
          passes++;
          $display("[%0d] key pass %0d sent", cycle, passes);
        end while (!program_done);
      end
    join
  endtask

  //--------------------------------------------------------------------------
  // Tests

  task automatic test_case();
    bit updates;
    updates = first_publish() >= 0;
    load_tables();
    if (updates) u_fmon.check_positive = 1'b0;
    if (perf_mode == "throughput") begin
      u_keys.stall_pct = 0;
      u_sink.mode = u_sink.SinkAlways;
    end
    if (perf_mode == "latency") begin
      test_latency();
      return;
    end
    run_traffic(updates);
    wait_results();
    if (updates) begin
      int in_flight_wanted;
      $display("[%0d] %0d lookups in flight across a publish", cycle, publish_spans);
      if (publish_spans == 0) fail("no lookup was in flight across a publish");
      $display("[%0d] every publish had at least %0d lookups outstanding during its write", cycle,
               publish_in_flight_min);
      if ($value$plusargs("publish_in_flight=%d", in_flight_wanted)
          && publish_in_flight_min < in_flight_wanted)
        fail($sformatf(
             "a publish had only %0d lookups outstanding, %0d required", publish_in_flight_min,
             in_flight_wanted));
    end
    if (perf_mode == "throughput") begin
      real per_lookup;
      string verdict;
      per_lookup = real'(last_result - first_accept) / real'(results);
      verdict = "";
      if (per_lookup > figure_target) verdict = " MISSED";
      $display("FIGURE %s cycles_per_lookup=%0.2f target<=%0.1f%s", figure_name, per_lookup,
               figure_target, verdict);
      if (verdict != "")
        figure_miss = $sformatf(
            "%s %0.2f cycles per lookup, target %0.1f", figure_name, per_lookup, figure_target
        );
    end
    if (example_case) check_example();
  endtask

  // Idle-engine latency, one key at a time
  task automatic test_latency();
    int worst, worst_key, qualifying, sent, positives, ctx;
    int too_many_positives, too_many_reads;
    bit counted;
    longint total;
    real mean;
    string verdict;
    worst = -1;
    worst_key = -1;
    qualifying = 0;
    sent = 0;
    total = 0;
    too_many_positives = 0;
    too_many_reads = 0;
    u_keys.stall_pct = 0;
    u_sink.mode = u_sink.SinkAlways;
    repeat (4) @(posedge clk);
    foreach (keys[idx]) begin

      // Send one key and let the engine drain
      send_case_key(idx);
      wait_results();
      sent++;
      ctx = u_fmon.last_ctx;
      positives = u_fmon.ctx_positives[ctx];

      // Count only the keys that the target covers
      counted = 1'b0;
      if (positives > 4) begin
        too_many_positives++;
      end else if (keys[idx].reads > 8) begin
        too_many_reads++;
      end else begin
        counted = 1'b1;
        qualifying++;
        total += longint'(latency[idx]);
        if (latency[idx] > worst) begin
          worst = latency[idx];
          worst_key = idx;
        end
      end
      if (keys.size() <= 100 || (counted && real'(latency[idx]) > figure_target))
        $display("[%0d] key %0d: latency %0d cycles, %0d positive probes, %0d node reads",
                 cycle, idx, latency[idx], positives, keys[idx].reads);
      if (sent % 1000 == 0)
        $display("[%0d] latency: %0d keys sent, %0d qualify, worst so far %0d cycles", cycle,
                 sent, qualifying, worst);
    end
    if (qualifying == 0) fail("no key with at most four positives and eight node reads");

    // Report the worst and the mean over the qualifying keys
    mean = real'(total) / real'(qualifying);
    verdict = "";
    if (real'(worst) > figure_target) verdict = " MISSED";
    $display("[%0d] latency: %0d keys sent, %0d over four positives, %0d over eight reads",
             cycle, sent, too_many_positives, too_many_reads);
    $display("[%0d] latency: worst %0d cycles on key %0d (%074h)", cycle, worst, worst_key,
             keys[worst_key].key);
    $display("FIGURE %s latency_cycles=%0d mean=%0.2f target<=%0d keys=%0d%s", figure_name, worst,
             mean, int'(figure_target), qualifying, verdict);
    if (verdict != "")
      figure_miss = $sformatf(
          "%s worst latency %0d cycles on key %0d, target %0d",
          figure_name,
          worst,
          worst_key,
          int'(figure_target)
      );
  endtask

  // The reference document's example key must give R4
  task automatic check_example();
    kac_key_t fields;
    bit found;
    found = 1'b0;
    foreach (keys[idx]) begin
      fields = kac_key_t'(keys[idx].key);
      $display("example key %0d: hit %0d R%0d", idx, observed[idx][28], observed[idx][27:16]);
      if (fields.src[31:26] == 6'b110101 && fields.dst[31:26] == 6'b101000
          && fields.sport == 53 && fields.dport == 25 && fields.proto == 4) begin
        found = 1'b1;
        if (observed[idx][28] !== 1'b1 || observed[idx][27:16] !== 12'd4)
          fail($sformatf(
               "example key (110101, 101000, 53, 25, 4) gave hit %0d R%0d, not R4",
               observed[idx][28],
               observed[idx][27:16]
               ));
      end
    end
    if (!found) fail("example key (110101, 101000, 53, 25, 4) is not in the key list");
  endtask

  `include "kac_tb_tests.svh"
  `include "kac_tb_epoch.svh"
  `include "kac_tb_rewrite.svh"

  //--------------------------------------------------------------------------
  // Test selection

  initial begin
    // Assert reset with an edge, since the design resets asynchronously
    #1 rst_n = 1'b0;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("case=%s", case_dir));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("perf=%s", perf_mode));
    void'($value$plusargs("figure=%s", figure_name));
    void'($value$plusargs("target=%f", figure_target));
    void'($value$plusargs("key_stall=%d", key_stall_pct));
    void'($value$plusargs("sink_ready=%d", sink_ready_pct));
    if ($test$plusargs("axi_fast")) begin
      u_axi.max_delay = 0;
      u_axi.ready_pct = 100;
    end
    example_case = $test$plusargs("example");
    $display("test %s, case %s", test_name, case_dir == "" ? "none" : case_dir);

    // Check the hash model against the standard CRC-32 check value
    if (kac_crc_pkg::crc_string("123456789") != 32'hCBF4_3926) fail("CRC-32 model is wrong");

    // Check that a performance test has a target to meet
    if (perf_mode != "" && (figure_name == "" || figure_target <= 0.0))
      fail("performance test without +figure or +target");

    if (case_dir != "") begin
      load_case(case_dir);
      $display("case: %0d rules in %0d versions, %0d keys, %0d program steps, %0d filter prefixes",
               rules.size(), num_versions, keys.size(), steps.size(), filter_set.num());
    end
    latency = new[keys.size()];
    observed = new[keys.size()];
    u_keys.stall_pct = key_stall_pct;
    u_sink.ready_pct = sink_ready_pct;
    apply_reset(8);
    @(posedge clk);

    case (test_name)
      "regs": test_regs();
      "reset_mid_traffic": test_reset_mid_traffic();
      "backpressure_full": test_backpressure_full();
      "bound_change": test_bound_change();
      "axi_split_write": test_axi_split_write();
      "epoch_wrap": test_epoch_wrap();
      "commit_rewrite": test_commit_rewrite();
      default: begin
        if (case_dir == "") fail("no +case given");
        test_case();
      end
    endcase
    finish_checks();

    // Fail on a missed target once every other check has passed
    if (figure_miss != "") fail({"missed target: ", figure_miss});
    finished = 1'b1;
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
