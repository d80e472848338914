// Walk and match unit testbench

module tb_kac_walk;
  import kac_pkg::*;

  localparam int unsigned NodeWords = NodeWordsFull;
  localparam int unsigned MaxLookups = 32768;
  localparam int unsigned Timeout = 20000;
  localparam int unsigned MaxErrors = 20;
  localparam logic [PtrW-1:0] Null = 13'h1FFF;

  // Node regions: IPv4 words per bank, IPv6 pairs, scratch for background commits
  localparam int unsigned Ip4Base = 0;
  localparam int unsigned Ip4Limit = 1200;
  localparam int unsigned Ip6Base = 1200;
  localparam int unsigned Ip6Limit = 2000;
  localparam int unsigned ScratchBase = 2000;

  // Model error codes
  localparam int unsigned ErrNone = 0;
  localparam int unsigned ErrOverrun = 1;
  localparam int unsigned ErrParity = 2;

  typedef struct packed {
    logic [TableW-1:0] table_id;
    logic [127:0]      src;
    logic [7:0]        src_len;
    logic [127:0]      dst;
    logic [7:0]        dst_len;
    logic [15:0]       sport_lo;
    logic [15:0]       sport_hi;
    logic [15:0]       dport_lo;
    logic [15:0]       dport_hi;
    logic [7:0]        proto;
    logic              proto_any;
    logic [11:0]       id;
    logic [15:0]       action;
  } tb_rule_t;

  // One transfer of the root unit
  typedef struct packed {
    logic            has_trie;
    logic [PtrW-1:0] ptr;
    logic [11:0]     threshold;
    logic            parity_error;
    logic            last;
  } tb_item_t;

  // One node read, as the walk must issue it
  typedef struct packed {
    logic         pair;
    logic         bank;
    logic [7:0]   depth;
    logic [223:0] w0;
    logic [223:0] w1;
  } tb_read_t;

  // Trie as placed in the node banks
  typedef struct packed {
    logic            v6;
    logic [PtrW-1:0] root;
    logic [11:0]     threshold;
  } tb_trie_t;

  logic clk_i;
  logic rst_ni;

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  // Units under test and their links
  kac_table_cfg_t [NumTables-1:0] cfg;
  kac_commit_t                    commit;
  kac_alloc_t                     alloc;
  logic                           trie_valid;
  logic                           trie_ready;
  kac_trie_t                      trie;
  kac_best_t      [   NumCtx-1:0] best;
  kac_lane_req_t  [          1:0] lane_req;
  kac_word_t      [          1:0] lane_word;
  kac_lane_resp_t [          1:0] lane_resp;
  kac_done_t                      done;
  kac_rob_wr_t                    rob_wr;
  kac_ctx_t       [          1:0] key_ctx;
  kac_key_t       [          1:0] key;
  kac_table_t     [          1:0] key_table;

  kac_walk #(
      .NodeWords(NodeWords)
  ) u_walk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg),
      .commit_i    (commit),
      .alloc_i     (alloc),
      .trie_valid_i(trie_valid),
      .trie_ready_o(trie_ready),
      .trie_i      (trie),
      .best_i      (best),
      .lane_req_o  (lane_req),
      .lane_word_o (lane_word),
      .lane_resp_i (lane_resp),
      .key_ctx_o   (key_ctx),
      .done_o      (done)
  );

  kac_match u_match (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .alloc_i    (alloc),
      .lane_req_i (lane_req),
      .lane_word_i(lane_word),
      .key_i      (key),
      .key_table_i(key_table),
      .lane_resp_o(lane_resp),
      .best_o     (best),
      .done_i     (done),
      .rob_wr_o   (rob_wr)
  );

  // Key store of the testbench
  kac_key_t   key_store  [NumCtx];
  kac_table_t table_store[NumCtx];

  // Key reads are addressed in the issue cycle and answered in the next
  kac_ctx_t [1:0] key_ctx_q;

  always_ff @(posedge clk_i) key_ctx_q <= key_ctx;

  for (genvar lane = 0; lane < 2; lane++) begin : gen_key_read
    assign key[lane] = key_store[key_ctx_q[lane]];
    assign key_table[lane] = table_store[key_ctx_q[lane]];
  end

  // Shadow of the node banks
  kac_word_t shadow[2][NodeWords];
  logic [12:0] used_words[$];

  // Lookups
  int unsigned lk_count;
  int unsigned lk_ctx[MaxLookups];
  int unsigned lk_slot[MaxLookups];
  int unsigned lk_table[MaxLookups];
  logic lk_v6[MaxLookups];
  kac_key_t lk_key[MaxLookups];
  int unsigned lk_bound[MaxLookups];
  int unsigned lk_bound_mode[MaxLookups];
  logic [15:0] lk_default[MaxLookups];
  tb_item_t lk_items[MaxLookups][$];
  tb_read_t lk_reads[MaxLookups][$];
  int unsigned lk_error[MaxLookups];
  logic lk_abort[MaxLookups];
  logic lk_hit[MaxLookups];
  logic [11:0] lk_rule[MaxLookups];
  logic [15:0] lk_action[MaxLookups];
  int unsigned lk_alloc_cycle[MaxLookups];
  logic lk_fe_done[MaxLookups];
  int unsigned lk_done_count[MaxLookups];
  int unsigned lk_hold_pos[MaxLookups];
  int unsigned lk_hold_cycles[MaxLookups];

  // Work queues shared by the stimulus and the cycle process
  int unsigned pending[$];
  int unsigned root_order[$];
  logic [12+1+224-1:0] commit_queue[$];
  int unsigned outstanding;

  // Knobs of the current phase
  int unsigned p_alloc;
  int unsigned p_trie;
  int unsigned p_root_drop;
  int unsigned p_commit;
  int unsigned p_background;

  // Cycle state
  int unsigned cycle;
  int unsigned errors;
  logic [NumCtx-1:0] ctx_free;
  logic [NumCtx-1:0] ctx_active;
  int unsigned ctx_lk[NumCtx];
  int unsigned ctx_reads[NumCtx];
  int unsigned ctx_last_read[NumCtx];
  tb_read_t ctx_seen[NumCtx][$];
  logic [NumCtx-1:0] ctx_error_seen;
  logic [NumCtx-1:0] ctx_fresh;
  logic [NumCtx-1:0] tb_best_valid;
  logic [11:0] tb_best_rule[NumCtx];
  int unsigned slot_next;
  int unsigned root_pos;
  logic commit_prev_valid;
  logic commit_prev_bank;
  kac_lane_resp_t [1:0] exp_resp;
  logic [1:0] exp_improve;
  logic [1:0] exp_resp_parity;
  logic rob_expected;
  kac_rob_wr_t rob_exp;
  int cover_count[string];

  function automatic void cover_hit(string name);
    if (cover_count.exists(name)) cover_count[name]++;
    else cover_count[name] = 1;
  endfunction

  function automatic void error(string msg);
    errors++;
    if (errors <= MaxErrors) $display("[%0d] ERROR %s", cycle, msg);
    if (errors >= 4 * MaxErrors) begin
      $display("FAIL tb_kac_walk: too many errors");
      $fatal(1);
    end
  endfunction

  function automatic logic chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic logic is_null(logic [PtrW-1:0] ptr);
    return ptr[11:0] == 12'hFFF;
  endfunction

  // Encode words by the node layout of the interface specification
  function automatic logic [223:0] encode_common(tb_rule_t r, logic prio, logic [12:0] left,
                                                 logic [12:0] right, logic [12:0] next);
    logic [223:0] w;
    w = '0;
    w[222:210] = next;
    w[209:197] = right;
    w[196:184] = left;
    w[183] = prio;
    w[182:171] = r.id;
    w[170:155] = r.action;
    w[154:152] = r.table_id;
    w[151] = r.proto_any;
    w[150:143] = r.proto;
    w[142:127] = r.dport_hi;
    w[126:111] = r.dport_lo;
    w[110:95] = r.sport_hi;
    w[94:79] = r.sport_lo;
    return w;
  endfunction

  function automatic logic [223:0] encode4(tb_rule_t r, logic prio, logic [12:0] left,
                                           logic [12:0] right, logic [12:0] next);
    /* verilator no_inline_task */
    logic [223:0] w;
    w = encode_common(r, prio, left, right, next);
    w[75:44] = r.src[31:0];
    w[43:38] = r.src_len[5:0];
    w[37:6] = r.dst[31:0];
    w[5:0] = r.dst_len[5:0];
    w[223] = ^w[222:0];
    return w;
  endfunction

  function automatic logic [447:0] encode6(tb_rule_t r, logic prio, logic [12:0] left,
                                           logic [12:0] right, logic [12:0] next);
    /* verilator no_inline_task */
    logic [223:0] w0;
    logic [223:0] w1;
    w0 = encode_common(r, prio, left, right, next);
    w0[48:0] = r.dst[48:0];
    w0[223] = ^w0[222:0];
    w1 = '0;
    w1[222:215] = r.src_len;
    w1[214:207] = r.dst_len;
    w1[206:79] = r.src;
    w1[78:0] = r.dst[127:49];
    w1[223] = ^w1[222:0];
    return {w1, w0};
  endfunction

  function automatic tb_rule_t decode(logic v6, logic [223:0] w0, logic [223:0] w1);
    /* verilator no_inline_task */
    tb_rule_t r;
    r = '0;
    r.id = w0[182:171];
    r.action = w0[170:155];
    r.table_id = w0[154:152];
    r.proto_any = w0[151];
    r.proto = w0[150:143];
    r.dport_hi = w0[142:127];
    r.dport_lo = w0[126:111];
    r.sport_hi = w0[110:95];
    r.sport_lo = w0[94:79];
    if (v6) begin
      r.src_len = w1[222:215];
      r.dst_len = w1[214:207];
      r.src = w1[206:79];
      r.dst = {w1[78:0], w0[48:0]};
    end else begin
      r.src = {96'b0, w0[75:44]};
      r.src_len = {2'b0, w0[43:38]};
      r.dst = {96'b0, w0[37:6]};
      r.dst_len = {2'b0, w0[5:0]};
    end
    return r;
  endfunction

  // Compare the top len bits, bit width-1 first
  function automatic logic prefix_equal(logic [127:0] a, logic [127:0] b, int unsigned len,
                                        int unsigned width);
    /* verilator no_inline_task */
    for (int unsigned i = 0; i < len && i < width; i++) begin
      if (a[width-1-i] != b[width-1-i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic rule_matches(tb_rule_t r, logic v6, int unsigned table_id, kac_key_t k);
    /* verilator no_inline_task */
    int unsigned width;
    width = v6 ? 128 : 32;
    if (int'(r.table_id) != table_id) return 1'b0;
    if (!prefix_equal(k.src, r.src, r.src_len, width)) return 1'b0;
    if (!prefix_equal(k.dst, r.dst, r.dst_len, width)) return 1'b0;
    if (k.sport < r.sport_lo || k.sport > r.sport_hi) return 1'b0;
    if (k.dport < r.dport_lo || k.dport > r.dport_hi) return 1'b0;
    if (!r.proto_any && r.proto != k.proto) return 1'b0;
    return 1'b1;
  endfunction

  // Search procedure of the specification, one lookup at a time
  logic m_v6;
  kac_key_t m_key;
  int unsigned m_table;
  int unsigned m_bound;
  int unsigned m_reads;
  int unsigned m_error;
  logic m_best_valid;
  logic [11:0] m_best_rule;
  logic [15:0] m_best_action;
  logic m_count;
  tb_read_t m_trace[$];

  function automatic void m_cover(string name);
    if (m_count) cover_hit(name);
  endfunction

  function automatic logic m_read(logic [12:0] ptr, int unsigned depth, output logic [223:0] w0,
                                  output logic [223:0] w1);
    tb_read_t rd;
    w0 = '0;
    w1 = '0;
    if (m_reads >= m_bound) begin
      m_error = ErrOverrun;
      m_cover("bound_overrun");
      return 1'b0;
    end
    m_reads++;
    if (m_v6) begin
      w0 = shadow[0][ptr[11:0]];
      w1 = shadow[1][ptr[11:0]];
      m_cover("read_pair");
    end else begin
      w0 = shadow[ptr[12]][ptr[11:0]];
      m_cover(ptr[12] ? "read_bank1" : "read_bank0");
    end
    rd.pair = m_v6;
    rd.bank = m_v6 ? 1'b0 : ptr[12];
    rd.depth = 8'(depth);
    rd.w0 = w0;
    rd.w1 = w1;
    m_trace.push_back(rd);
    if (^w0 || (m_v6 && ^w1)) begin
      m_error = ErrParity;
      if (!m_v6) m_cover("parity_word4");
      else if (^w0) m_cover("parity_pair_word0");
      else m_cover("parity_pair_word1");
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void m_update(tb_rule_t r);
    if (rule_matches(r, m_v6, m_table, m_key) && (!m_best_valid || r.id < m_best_rule)) begin
      m_best_valid  = 1'b1;
      m_best_rule   = r.id;
      m_best_action = r.action;
    end
  endfunction

  function automatic void m_search(logic [12:0] root);
    logic [12:0] ptr;
    int unsigned depth;
    int unsigned width;
    logic [223:0] h0;
    logic [223:0] h1;
    logic [223:0] w0;
    logic [223:0] w1;
    tb_rule_t r;
    logic matched;
    logic stop;
    logic [12:0] next;
    width = m_v6 ? 128 : 32;
    ptr   = root;
    depth = 0;
    while (!is_null(
        ptr
    )) begin
      if (!m_read(ptr, depth, h0, h1)) return;
      if (h0[183]) begin
        r = decode(m_v6, h0, h1);
        matched = rule_matches(r, m_v6, m_table, m_key);
        stop = matched || (m_best_valid && r.id >= m_best_rule);
        if (matched) m_cover("prio_stop_matched");
        else if (stop) m_cover("prio_stop_rule");
        else m_cover("prio_pass");
        m_update(r);
        if (stop) return;
      end else begin
        w0 = h0;
        w1 = h1;
        forever begin
          r = decode(m_v6, w0, w1);
          next = w0[222:210];
          matched = rule_matches(r, m_v6, m_table, m_key);
          stop = matched || (m_best_valid && r.id >= m_best_rule) || is_null(next);
          if (matched) m_cover("list_stop_matched");
          else if (m_best_valid && r.id >= m_best_rule) m_cover("list_stop_rule");
          else if (stop) m_cover("list_end");
          else m_cover("list_follow");
          m_update(r);
          if (stop) break;
          if (!m_read(next, depth, w0, w1)) return;
        end
      end
      if (depth == width) begin
        m_cover(m_v6 ? "leaf_depth128" : "leaf_depth32");
        return;
      end
      ptr = m_key.dst[width-1-depth] ? h0[209:197] : h0[196:184];
      if (is_null(ptr)) m_cover("missing_child");
      depth++;
    end
  endfunction

  // Run the model on lookup id, filling its expected result and reads
  function automatic void m_lookup(int unsigned id, logic count);
    kac_wild_t wild;
    m_v6 = lk_v6[id];
    m_key = lk_key[id];
    m_table = lk_table[id];
    m_bound = lk_bound[id];
    m_reads = 0;
    m_error = ErrNone;
    m_best_valid = 1'b0;
    m_best_rule = '0;
    m_best_action = '0;
    m_count = count;
    m_trace.delete();
    lk_abort[id] = 1'b0;
    foreach (lk_items[id][i]) begin
      if (lk_items[id][i].parity_error) lk_abort[id] = 1'b1;
    end

    // Tries in transfer order, then the wildcard trie
    for (int i = 0; i <= lk_items[id].size(); i++) begin
      logic [12:0] root;
      logic search;
      search = 1'b0;
      root   = Null;
      if (i < lk_items[id].size()) begin
        if (lk_items[id][i].parity_error) begin
          m_error = ErrParity;
          m_cover("root_abort");
          break;
        end
        if (lk_items[id][i].has_trie) begin
          if (m_best_valid && lk_items[id][i].threshold >= m_best_rule) begin
            m_cover("threshold_skip");
          end else begin
            search = 1'b1;
            root   = lk_items[id][i].ptr;
          end
        end
      end else begin
        wild = cfg[m_table].wild;
        if (!wild.valid) begin
          m_cover("wild_invalid");
        end else if (wild.key_type != kac_key_type_e'(m_v6)) begin
          m_cover("wild_skip_type");
        end else if (m_best_valid && wild.threshold >= m_best_rule) begin
          m_cover("wild_skip_threshold");
        end else begin
          m_cover("wild_search");
          search = 1'b1;
          root   = wild.ptr;
        end
      end
      if (search) begin
        m_search(root);
        if (m_error != ErrNone) break;
      end
    end
    lk_error[id] = m_error;
    lk_hit[id] = m_best_valid && (m_error == ErrNone);
    lk_rule[id] = lk_hit[id] ? m_best_rule : '0;
    lk_action[id] = lk_hit[id] ? m_best_action : lk_default[id];
    lk_reads[id] = m_trace;
    if (count) begin
      m_cover(lk_hit[id] ? "result_hit" : "result_miss");
      if (m_error == ErrNone && m_reads == m_bound && m_reads > 0) m_cover("bound_met");
    end
  endfunction

  // Expected verdict of one compare lane
  function automatic kac_lane_resp_t lane_verdict(logic v6, logic [7:0] depth, kac_ctx_t ctx,
                                                  logic [223:0] w0, logic [223:0] w1,
                                                  output logic improve);
    kac_lane_resp_t resp;
    tb_rule_t r;
    int unsigned width;
    int unsigned lk;
    logic matched;
    logic beaten;
    lk = ctx_lk[ctx];
    width = v6 ? 128 : 32;
    r = decode(v6, w0, w1);
    matched = rule_matches(r, v6, lk_table[lk], lk_key[lk]);
    beaten = tb_best_valid[ctx] && r.id >= tb_best_rule[ctx];
    resp = '0;
    resp.valid = 1'b1;
    resp.ctx = ctx;
    resp.parity_error = ^w0 || (v6 && ^w1);
    resp.matched = matched;
    resp.prio = w0[183];
    resp.next = w0[222:210];
    resp.stop = matched || beaten || (!w0[183] && is_null(w0[222:210]));
    if (int'(depth) >= width) resp.child = Null;
    else resp.child = lk_key[lk].dst[width-1-depth] ? w0[209:197] : w0[196:184];
    improve = matched && !beaten && !resp.parity_error;
    resp.best.valid = tb_best_valid[ctx] || improve;
    resp.best.rule = improve ? r.id : tb_best_valid[ctx] ? tb_best_rule[ctx] : '0;
    return resp;
  endfunction

  // Cycle process: checks, then the keyq, root and commit roles
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle <= 0;
      alloc <= '0;
      trie_valid <= 1'b0;
      trie <= '0;
      commit <= '0;
      ctx_free = '1;
      ctx_active = '0;
      ctx_error_seen = '0;
      ctx_fresh = '0;
      tb_best_valid = '0;
      exp_resp = '0;
      exp_improve = '0;
      rob_expected = 1'b0;
      commit_prev_valid = 1'b0;
      root_pos = 0;
    end else begin
      cycle <= cycle + 1;
      check_cycle();
      drive_cycle();
    end
  end

  task automatic check_cycle();
    kac_lane_resp_t got;
    logic [1:0] resp_hit_ctx_valid;
    int unsigned lk;
    int unsigned c;
    tb_read_t rd;
    logic improve;
    logic ok;

    // Root transfer taken in this cycle
    if (trie_valid && trie_ready) begin
      lk = root_order[0];
      root_pos++;
      if (root_pos == lk_items[lk].size()) begin
        lk_fe_done[lk] = 1'b1;
        void'(root_order.pop_front());
        root_pos = 0;
      end
    end

    // Compare lane verdicts with the expected ones
    for (int lane = 0; lane < 2; lane++) begin
      got = lane_resp[lane];
      if (got.valid != exp_resp[lane].valid) begin
        error($sformatf(
              "lane %0d response valid %0b, expected %0b", lane, got.valid, exp_resp[lane].valid));
      end else if (got.valid) begin
        // The rule of an invalid best is not defined
        if (!got.best.valid) got.best.rule = '0;
        if (got.ctx != exp_resp[lane].ctx || got.parity_error != exp_resp[lane].parity_error ||
            (!exp_resp_parity[lane] && got != exp_resp[lane])) begin
          error($sformatf("lane %0d response %h, expected %h", lane, got, exp_resp[lane]));
        end
        c = got.ctx;
        if (exp_improve[lane]) begin
          tb_best_valid[c] = 1'b1;
          tb_best_rule[c]  = exp_resp[lane].best.rule;
        end
        if (exp_resp_parity[lane]) ctx_error_seen[c] = 1'b1;
      end
    end

    // Check the registered best of every context in flight
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      if (ctx_active[ctx] && !ctx_error_seen[ctx] && !ctx_fresh[ctx] &&
          !(lane_resp[0].valid && lane_resp[0].ctx == kac_ctx_t'(ctx)) &&
          !(lane_resp[1].valid && lane_resp[1].ctx == kac_ctx_t'(ctx))) begin
        if (best[ctx].valid != tb_best_valid[ctx] ||
            (tb_best_valid[ctx] && best[ctx].rule != tb_best_rule[ctx])) begin
          error($sformatf(
                "ctx %0d best %0b/%0d, expected %0b/%0d",
                ctx,
                best[ctx].valid,
                best[ctx].rule,
                tb_best_valid[ctx],
                tb_best_rule[ctx]
                ));
        end
      end
    end

    ctx_fresh = '0;

    // Result write one cycle after done
    if (rob_wr.valid != rob_expected) begin
      error($sformatf("rob write valid %0b, expected %0b", rob_wr.valid, rob_expected));
    end else if (rob_wr.valid && rob_wr != rob_exp) begin
      error($sformatf(
            "rob write slot %0d hit %0b rule %0d action %h flags %0b%0b, expected slot %0d hit %0b rule %0d action %h flags %0b%0b",
            rob_wr.slot,
            rob_wr.result.hit,
            rob_wr.result.rule,
            rob_wr.result.action,
            rob_wr.result.parity_error,
            rob_wr.result.overrun,
            rob_exp.slot,
            rob_exp.result.hit,
            rob_exp.result.rule,
            rob_exp.result.action,
            rob_exp.result.parity_error,
            rob_exp.result.overrun
            ));
    end
    rob_expected = 1'b0;

    // No read on a bank in the cycle a commit takes it
    if (commit_prev_valid) begin
      if (!commit_prev_bank && lane_req[0].valid) error("bank 0 read issued with a commit");
      if (commit_prev_bank && (lane_req[1].valid ||
                               (lane_req[0].valid && lane_req[0].key_type == KeyIpv6))) begin
        error("bank 1 read issued with a commit");
      end
    end
    commit_prev_valid = commit.valid && (commit.target == CommitNode0 ||
                                         commit.target == CommitNode1);
    commit_prev_bank = commit.target == CommitNode1;
    if (commit_prev_valid && ctx_active != '0) cover_hit("commit_under_walk");

    // Capture node reads and form the expected verdicts
    exp_resp = '0;
    exp_improve = '0;
    exp_resp_parity = '0;
    if (lane_req[0].valid && lane_req[1].valid && lane_req[0].ctx == lane_req[1].ctx) begin
      error("both lanes carry one context");
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (lane_req[lane].valid) begin
        c  = lane_req[lane].ctx;
        lk = ctx_lk[c];
        if (!ctx_active[c]) begin
          error($sformatf("lane %0d read for idle ctx %0d", lane, c));
          continue;
        end
        if (lane_req[lane].key_type != kac_key_type_e'(lk_v6[lk])) begin
          error($sformatf("lane %0d ctx %0d wrong key type", lane, c));
        end
        if (lane == 1 && lk_v6[lk]) error("IPv6 pair on lane 1");
        rd.pair = lk_v6[lk];
        rd.bank = (lane == 1);
        rd.depth = lane_req[lane].depth;
        rd.w0 = lane_word[lane];
        rd.w1 = lk_v6[lk] ? lane_word[1] : '0;
        ctx_seen[c].push_back(rd);

        // Dependent reads of one context are at least two cycles apart
        if (ctx_reads[c] > 0) begin
          if (cycle - ctx_last_read[c] < 2) begin
            error($sformatf("ctx %0d reads %0d cycles apart", c, cycle - ctx_last_read[c]));
          end
          if (cycle - ctx_last_read[c] == 2) cover_hit("read_gap2");
          else cover_hit("read_gap_longer");
        end
        ctx_last_read[c] = cycle;
        ctx_reads[c]++;
        if (ctx_reads[c] > lk_bound[lk]) begin
          error($sformatf(
                "lookup %0d ctx %0d read %0d over bound %0d", lk, c, ctx_reads[c], lk_bound[lk]));
        end
        exp_resp[lane] =
            lane_verdict(lk_v6[lk], lane_req[lane].depth, kac_ctx_t'(c), rd.w0, rd.w1, improve);
        exp_improve[lane] = improve;
        exp_resp_parity[lane] = exp_resp[lane].parity_error;
      end
    end
    if (lane_req[0].valid && lane_req[1].valid) cover_hit("two_lanes");

    // Completion
    if (done.valid) begin
      c  = done.ctx;
      lk = ctx_lk[c];
      if (!ctx_active[c]) begin
        error($sformatf("done for idle ctx %0d", c));
      end else begin
        lk_done_count[lk]++;
        if (lane_resp[0].valid && lane_resp[0].ctx == done.ctx ||
            lane_resp[1].valid && lane_resp[1].ctx == done.ctx) begin
          error($sformatf("done for ctx %0d with its response", c));
        end
        if (!lk_fe_done[lk]) error($sformatf("lookup %0d done before its front end", lk));
        if (int'(done.slot) != lk_slot[lk]) begin
          error($sformatf("lookup %0d done slot %0d, expected %0d", lk, done.slot, lk_slot[lk]));
        end
        check_flags(lk);
        check_reads(lk, c);
        rob_expected = 1'b1;
        rob_exp = '0;
        rob_exp.valid = 1'b1;
        rob_exp.slot = kac_slot_t'(lk_slot[lk]);
        rob_exp.result.overrun = done.overrun;
        rob_exp.result.parity_error = done.parity_error;
        rob_exp.result.hit = lk_hit[lk];
        rob_exp.result.rule = lk_rule[lk];
        rob_exp.result.action = lk_action[lk];
        ctx_active[c] = 1'b0;
        ctx_free[c] = 1'b1;
        outstanding--;
      end
    end

    // Watchdog
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      if (ctx_active[ctx] && cycle - lk_alloc_cycle[ctx_lk[ctx]] > Timeout) begin
        $display("FAIL tb_kac_walk: lookup %0d on ctx %0d not done after %0d cycles", ctx_lk[ctx],
                 ctx, Timeout);
        $fatal(1);
      end
    end
  endtask

  // Error flags, where a root abort may overtake an earlier node error
  function automatic void check_flags(int unsigned lk);
    logic exp_overrun;
    logic exp_parity;
    exp_overrun = lk_error[lk] == ErrOverrun;
    exp_parity  = lk_error[lk] == ErrParity;
    if (done.overrun == exp_overrun && done.parity_error == exp_parity) return;
    if (lk_abort[lk] && done.parity_error && !done.overrun) return;
    error($sformatf(
          "lookup %0d flags overrun %0b parity %0b, expected %0b %0b",
          lk,
          done.overrun,
          done.parity_error,
          exp_overrun,
          exp_parity
          ));
  endfunction

  // Reads must follow the search order, cut short only by a root abort
  function automatic void check_reads(int unsigned lk, int unsigned c);
    int unsigned n;
    n = ctx_seen[c].size();
    if (!lk_abort[lk] && n != lk_reads[lk].size()) begin
      error($sformatf("lookup %0d made %0d reads, expected %0d", lk, n, lk_reads[lk].size()));
    end
    if (n > lk_reads[lk].size()) begin
      error($sformatf("lookup %0d made %0d reads, at most %0d expected", lk, n, lk_reads[lk].size()
            ));
      n = lk_reads[lk].size();
    end
    for (int unsigned i = 0; i < n; i++) begin
      if (ctx_seen[c][i] != lk_reads[lk][i]) begin
        error($sformatf(
              "lookup %0d read %0d: pair %0b bank %0b depth %0d word %h, expected pair %0b bank %0b depth %0d word %h",
              lk,
              i,
              ctx_seen[c][i].pair,
              ctx_seen[c][i].bank,
              ctx_seen[c][i].depth,
              ctx_seen[c][i].w0[222:171],
              lk_reads[lk][i].pair,
              lk_reads[lk][i].bank,
              lk_reads[lk][i].depth,
              lk_reads[lk][i].w0[222:171]
              ));
        break;
      end
    end
    lk_reads[lk].delete();
  endfunction

  task automatic drive_cycle();
    int unsigned lk;
    int unsigned c;
    int unsigned pick;
    int unsigned free_count;
    tb_item_t item;
    logic held;
    logic [12+1+224-1:0] entry;
    logic [12:0] used;

    // Allocate a context for the next lookup
    alloc <= '0;
    free_count = $countones(ctx_free);
    if (pending.size() > 0 && free_count > 0 && chance(p_alloc)) begin
      pick = $urandom % free_count;
      c = 0;
      for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
        if (ctx_free[ctx]) begin
          if (pick == 0) begin
            c = ctx;
            break;
          end
          pick--;
        end
      end
      lk = pending.pop_front();
      prepare_lookup(lk);
      lk_ctx[lk] = c;
      lk_slot[lk] = slot_next;
      lk_alloc_cycle[lk] = cycle;
      slot_next = (slot_next + 1) % NumSlots;
      alloc <= '{
          valid: 1'b1,
          ctx: kac_ctx_t'(c),
          slot: kac_slot_t'(lk_slot[lk]),
          table_id: kac_table_t'(lk_table[lk]),
          key_type: kac_key_type_e'(lk_v6[lk]),
          bound: kac_bound_t'(lk_bound[lk]),
          default_action: lk_default[lk]
      };
      key_store[c] <= lk_key[lk];
      table_store[c] <= kac_table_t'(lk_table[lk]);
      ctx_free[c] = 1'b0;
      ctx_active[c] = 1'b1;
      ctx_lk[c] = lk;
      ctx_reads[c] = 0;
      ctx_seen[c].delete();
      ctx_error_seen[c] = 1'b0;
      ctx_fresh[c] = 1'b1;
      tb_best_valid[c] = 1'b0;
      root_order.push_back(lk);
    end

    // Root transfers in admission order
    if (!(trie_valid && !trie_ready)) begin
      trie_valid <= 1'b0;
      if (root_order.size() > 0) begin
        lk = root_order[0];
        c  = lk_ctx[lk];
        held = root_pos == lk_hold_pos[lk] && cycle < lk_alloc_cycle[lk] + lk_hold_cycles[lk];
        if (cycle >= lk_alloc_cycle[lk] + 2 && !held && chance(p_trie)) begin
          item = lk_items[lk][root_pos];

          // Drop a beaten trie as the root unit may
          if (item.has_trie && !item.parity_error && best[c].valid &&
              item.threshold >= best[c].rule && chance(
                  p_root_drop
              )) begin
            item.has_trie = 1'b0;
            cover_hit("root_drop");
          end
          if (!item.has_trie && !item.parity_error && !item.last) begin
            root_pos++;
          end else begin
            trie_valid <= 1'b1;
            trie <= '{
                ctx: kac_ctx_t'(c),
                has_trie: item.has_trie,
                ptr: item.ptr,
                threshold: item.threshold,
                parity_error: item.parity_error,
                last: item.last
            };
          end
        end
      end
    end
    if (trie_valid && !trie_ready) cover_hit("trie_backpressure");

    // Commits, queued first, then background rewrites that change no result
    commit <= '0;
    if (commit_queue.size() > 0) begin
      if (chance(p_commit)) begin
        entry = commit_queue.pop_front();
        commit <= '{
            valid: 1'b1,
            target: entry[224] ? CommitNode1 : CommitNode0,
            index: entry[236:225],
            data: entry[223:0]
        };
      end
    end else if (chance(p_background)) begin
      if (chance(50) && used_words.size() > 0) begin
        used = used_words[$urandom%used_words.size()];
        commit <= '{
            valid: 1'b1,
            target: used[12] ? CommitNode1 : CommitNode0,
            index: used[11:0],
            data: shadow[used[12]][used[11:0]]
        };
      end else if (chance(80) || used_words.size() == 0) begin
        commit <= '{
            valid: 1'b1,
            target: chance(50) ? CommitNode1 : CommitNode0,
            index: 12'(ScratchBase + $urandom % (NodeWords - ScratchBase)),
            data: {7{$urandom}}
        };
      end else begin
        // Aim root and filter commits at live node indices, which the walk must leave alone
        used = used_words[$urandom%used_words.size()];
        commit <= '{
            valid: 1'b1,
            target: chance(50) ? CommitRoot : CommitFilter,
            index: used[11:0],
            data: {7{$urandom}}
        };
        cover_hit("commit_other_target");
      end
    end
  endtask

  // Node placement
  int unsigned next4 [2];
  int unsigned next6;

  function automatic void put_word(logic bank, int unsigned addr, logic [223:0] word);
    shadow[bank][addr] = word;
    used_words.push_back({bank, 12'(addr)});
    commit_queue.push_back({12'(addr), bank, word});
  endfunction

  function automatic logic [12:0] take4();
    logic bank;
    bank = $urandom % 2;
    if (next4[bank] >= Ip4Limit) begin
      bank = !bank;
      if (next4[bank] >= Ip4Limit) begin
        $display("FAIL tb_kac_walk: IPv4 node region full");
        $fatal(1);
      end
    end
    next4[bank]++;
    return {bank, 12'(next4[bank] - 1)};
  endfunction

  function automatic logic [12:0] take6();
    if (next6 >= Ip6Limit) begin
      $display("FAIL tb_kac_walk: IPv6 node region full");
      $fatal(1);
    end
    next6++;
    return {1'b0, 12'(next6 - 1)};
  endfunction

  // Flip one bit of a placed word to break its parity
  function automatic void corrupt(logic bank, int unsigned addr);
    int unsigned position;
    position = $urandom % 223;
    shadow[bank][addr][position] = !shadow[bank][addr][position];
    commit_queue.push_back({12'(addr), bank, shadow[bank][addr]});
  endfunction

  // Place a node: one priority rule, or a list whose head carries the children
  function automatic logic [12:0] put_node(logic v6, tb_rule_t rules[$], logic prio,
                                           logic [12:0] left, logic [12:0] right,
                                           logic [12:0] stray, int unsigned corrupt_percent);
    logic [ 12:0] ptr  [$];
    logic [ 12:0] next;
    logic [ 12:0] l;
    logic [ 12:0] r;
    logic [447:0] pair;
    for (int i = 0; i < rules.size(); i++) ptr.push_back(v6 ? take6() : take4());
    for (int i = rules.size() - 1; i >= 0; i--) begin
      next = (i == rules.size() - 1) ? Null : ptr[i+1];
      l = (i == 0) ? left : stray;
      r = (i == 0) ? right : stray;
      if (v6) begin
        pair = encode6(rules[i], prio, l, r, next);
        put_word(1'b0, ptr[i][11:0], pair[223:0]);
        put_word(1'b1, ptr[i][11:0], pair[447:224]);
        if (chance(corrupt_percent)) corrupt(chance(50), ptr[i][11:0]);
      end else begin
        put_word(ptr[i][12], ptr[i][11:0], encode4(rules[i], prio, l, r, next));
        if (chance(corrupt_percent)) corrupt(ptr[i][12], ptr[i][11:0]);
      end
    end
    return ptr[0];
  endfunction

  // Rule generation around a key
  logic [11:0] rule_ids[$];

  function automatic void reset_rule_ids();
    rule_ids.delete();
    for (int unsigned i = 1; i < 4096; i++) rule_ids.push_back(12'(i));
    rule_ids.shuffle();
  endfunction

  function automatic logic [127:0] near_prefix(logic [127:0] addr, int unsigned len,
                                               int unsigned width, logic flip);
    logic [127:0] a;
    a = (width == 32) ? {96'b0, addr[31:0]} : addr;
    if (flip && len > 0) a[width-1-($urandom%len)] ^= 1'b1;
    for (int unsigned i = 0; i + len < width; i++) a[i] = chance(30) ? 1'($urandom) : 1'b0;
    return a;
  endfunction

  function automatic void near_range(logic [15:0] value, output logic [15:0] lo,
                                     output logic [15:0] hi);
    int lo_i;
    int hi_i;
    if (chance(85) || value == 0 || value == 16'hFFFF) begin
      lo_i = int'(value) - int'($urandom % 3);
      hi_i = int'(value) + int'($urandom % 3);
    end else if (chance(50)) begin
      hi_i = int'(value) - 1;
      lo_i = hi_i - int'($urandom % 100);
    end else begin
      lo_i = int'(value) + 1;
      hi_i = lo_i + int'($urandom % 100);
    end
    lo = (lo_i < 0) ? 16'h0 : (lo_i > 65535) ? 16'hFFFF : 16'(lo_i);
    hi = (hi_i < 0) ? 16'h0 : (hi_i > 65535) ? 16'hFFFF : 16'(hi_i);
  endfunction

  function automatic tb_rule_t near_rule(logic v6, int unsigned table_id, kac_key_t k);
    tb_rule_t r;
    int unsigned width;
    width = v6 ? 128 : 32;
    r = '0;
    r.id = rule_ids.pop_front();
    r.action = 16'($urandom);
    r.table_id = chance(90) ? TableW'(table_id) : TableW'(table_id + 1 + $urandom % 7);
    r.src_len = chance(15) ? 8'd0 : 8'($urandom_range(width, 1));
    r.dst_len = chance(15) ? 8'd0 : 8'($urandom_range(width, 1));
    r.src = near_prefix(k.src, r.src_len, width, chance(12));
    r.dst = near_prefix(k.dst, r.dst_len, width, chance(12));
    near_range(k.sport, r.sport_lo, r.sport_hi);
    near_range(k.dport, r.dport_lo, r.dport_hi);
    r.proto_any = chance(30);
    r.proto = chance(80) ? k.proto : k.proto + 8'd1;
    return r;
  endfunction

  function automatic kac_key_t random_key();
    kac_key_t k;
    k.src   = {$urandom, $urandom, $urandom, $urandom};
    k.dst   = {$urandom, $urandom, $urandom, $urandom};
    k.sport = 16'($urandom);
    k.dport = 16'($urandom);
    k.proto = 8'($urandom);
    return k;
  endfunction

  // Random trie: nodes created breadth first, placed children first
  kac_key_t key_pool[$];

  function automatic tb_trie_t random_trie(logic v6, int unsigned table_id, int unsigned max_depth,
                                           int unsigned max_nodes, int unsigned corrupt_percent);
    int unsigned depth_of[$];
    int left_of[$];
    int right_of[$];
    logic [12:0] ptr_of[$];
    tb_rule_t rules[$];
    tb_trie_t trie_out;
    logic [11:0] lowest;
    logic [12:0] l;
    logic [12:0] r;
    logic [12:0] stray;
    int child;
    depth_of.push_back(0);
    left_of.push_back(-1);
    right_of.push_back(-1);
    for (int i = 0; i < depth_of.size(); i++) begin
      for (int side = 0; side < 2; side++) begin
        child = -1;
        if (depth_of[i] < max_depth && depth_of.size() < max_nodes && chance(65)) begin
          child = depth_of.size();
          depth_of.push_back(depth_of[i] + 1);
          left_of.push_back(-1);
          right_of.push_back(-1);
        end
        if (side == 0) left_of[i] = child;
        else right_of[i] = child;
      end
    end
    ptr_of = {};
    for (int i = 0; i < depth_of.size(); i++) ptr_of.push_back(Null);
    lowest = '1;
    for (int i = depth_of.size() - 1; i >= 0; i--) begin
      logic prio;
      int unsigned count;
      rules.delete();
      prio  = chance(25);
      count = prio ? 1 : $urandom_range(4, 1);
      for (int unsigned n = 0; n < count; n++) begin
        rules.push_back(near_rule(v6, table_id, key_pool[$urandom%key_pool.size()]));
        if (rules[n].id < lowest) lowest = rules[n].id;
      end
      if (!prio) rules.sort() with (item.id);
      l = (left_of[i] >= 0) ? ptr_of[left_of[i]] : Null;
      r = (right_of[i] >= 0) ? ptr_of[right_of[i]] : Null;
      stray = (chance(30) && i + 1 < depth_of.size()) ? ptr_of[i+1] : Null;
      ptr_of[i] = put_node(v6, rules, prio, l, r, stray, corrupt_percent);
    end
    trie_out.v6 = v6;
    trie_out.root = ptr_of[0];
    trie_out.threshold = lowest;
    return trie_out;
  endfunction

  // Chain of single-word nodes down the destination path of a key
  function automatic tb_trie_t chain_trie(logic v6, int unsigned table_id, kac_key_t k);
    int unsigned width;
    logic [12:0] below;
    logic [12:0] l;
    logic [12:0] r;
    tb_rule_t rule;
    tb_rule_t rules[$];
    tb_trie_t trie_out;
    width = v6 ? 128 : 32;
    below = Null;
    trie_out.threshold = '1;
    for (int d = width; d >= 0; d--) begin
      rule = near_rule(v6, table_id, k);
      rule.proto_any = 1'b0;
      rule.proto = k.proto + 8'd1;
      if (rule.id < trie_out.threshold) trie_out.threshold = rule.id;
      l = below;
      r = below;
      if (d < width) begin
        if (k.dst[width-1-d]) l = Null;
        else r = Null;
      end else begin
        l = 13'h0001;
        r = 13'h1001;
      end
      rules = {rule};
      below = put_node(v6, rules, 1'b0, l, r, Null, 0);
    end
    trie_out.v6   = v6;
    trie_out.root = below;
    return trie_out;
  endfunction

  // Phase control
  task automatic wait_commits();
    while (commit_queue.size() > 0) @(posedge clk_i);
    repeat (2) @(posedge clk_i);
  endtask

  task automatic wait_idle(string name);
    int unsigned start;
    start = cycle;
    while (pending.size() > 0 || outstanding > 0) begin
      @(posedge clk_i);
      if (cycle - start > 50 * Timeout) begin
        $display("FAIL tb_kac_walk: %s did not drain", name);
        $fatal(1);
      end
    end
    repeat (3) @(posedge clk_i);
    $display("[%0d] %s: %0d lookups so far, %0d errors", cycle, name, lk_count, errors);
  endtask

  task automatic set_wild(int unsigned table_id, logic valid, logic v6, logic [12:0] ptr,
                          logic [11:0] threshold);
    cfg[table_id].wild <= '{
        valid: valid,
        key_type: kac_key_type_e'(v6),
        ptr: ptr,
        threshold: threshold
    };
  endtask

  task automatic begin_phase(string name);
    $display("[%0d] %s", cycle, name);
    next4[0] = Ip4Base;
    next4[1] = Ip4Base;
    next6 = Ip6Base;
    used_words.delete();
    reset_rule_ids();
  endtask

  // Queue one lookup; bound_mode 0 keeps bound, 1 exact reads, 2 one below, 3 small
  function automatic void add_lookup(int unsigned table_id, kac_key_t k, tb_item_t items[$],
                                     int unsigned bound, int unsigned bound_mode);
    int unsigned id;
    id = lk_count;
    if (id >= MaxLookups) begin
      $display("FAIL tb_kac_walk: too many lookups");
      $fatal(1);
    end
    lk_count++;
    lk_table[id] = table_id;
    lk_v6[id] = cfg[table_id].key_type == KeyIpv6;
    lk_key[id] = k;
    lk_items[id] = items;
    lk_default[id] = 16'($urandom);
    lk_fe_done[id] = 1'b0;
    lk_done_count[id] = 0;
    lk_hold_pos[id] = '1;
    lk_hold_cycles[id] = 0;
    lk_bound[id] = bound;
    lk_bound_mode[id] = bound_mode;
    pending.push_back(id);
    outstanding++;
  endfunction

  // Run the model before allocation, first unbounded to place the bound edges
  function automatic void prepare_lookup(int unsigned id);
    int unsigned bound;
    bound = lk_bound[id];
    for (int pass = 0; pass < 2; pass++) begin
      if (pass == 1) begin
        case (lk_bound_mode[id])
          1: lk_bound[id] = m_reads;
          2: lk_bound[id] = (m_reads > 0) ? m_reads - 1 : 0;
          3: lk_bound[id] = $urandom % 6;
          default: lk_bound[id] = bound;
        endcase
      end else begin
        lk_bound[id] = 8191;
      end
      m_lookup(id, pass == 1);
    end
  endfunction

  // Build root transfers from a list of tries
  function automatic void make_items(tb_trie_t tries[$], int unsigned count, logic v6,
                                     int unsigned abort_percent, int unsigned threshold_noise,
                                     output tb_item_t items[$]);
    tb_item_t item;
    tb_trie_t t;
    int unsigned abort_at;
    items.delete();
    abort_at = chance(abort_percent) ? $urandom % (count + 1) : count + 1;
    for (int unsigned i = 0; i <= count; i++) begin
      if (i == abort_at) begin
        item = '0;
        item.parity_error = 1'b1;
        items.push_back(item);
      end
      if (i == count) break;
      do t = tries[$urandom%tries.size()]; while (t.v6 != v6);
      item = '0;
      item.has_trie = 1'b1;
      item.ptr = t.root;
      item.threshold = chance(threshold_noise) ? 12'($urandom) : t.threshold;
      items.push_back(item);
    end
    if (items.size() > 0 && chance(50) && !items[items.size()-1].last) begin
      items[items.size()-1].last = 1'b1;
    end else begin
      item = '0;
      item.last = 1'b1;
      items.push_back(item);
    end
  endfunction

  function automatic tb_item_t item(logic has_trie, logic [12:0] ptr, logic [11:0] threshold,
                                    logic parity_error, logic last);
    tb_item_t result;
    result.has_trie = has_trie;
    result.ptr = ptr;
    result.threshold = threshold;
    result.parity_error = parity_error;
    result.last = last;
    return result;
  endfunction

  function automatic tb_rule_t plain_rule(int unsigned id, int unsigned table_id, kac_key_t k,
                                          logic v6);
    tb_rule_t r;
    r = '0;
    r.id = 12'(id);
    r.action = 16'(16'hA000 + id);
    r.table_id = TableW'(table_id);
    r.src = v6 ? k.src : {96'b0, k.src[31:0]};
    r.dst = v6 ? k.dst : {96'b0, k.dst[31:0]};
    r.sport_lo = 0;
    r.sport_hi = 16'hFFFF;
    r.dport_lo = 0;
    r.dport_hi = 16'hFFFF;
    r.proto_any = 1'b1;
    return r;
  endfunction

  // Hand-built IPv4 tries around one key
  task automatic phase_directed();
    kac_key_t k;
    kac_key_t k_prio;
    kac_key_t k_first;
    tb_rule_t rules[$];
    tb_rule_t r;
    logic [12:0] node_c;
    logic [12:0] node_b;
    logic [12:0] root1;
    logic [12:0] root2;
    logic [12:0] root3;
    logic [12:0] wild;
    tb_trie_t t1;
    tb_trie_t t2;
    tb_trie_t t3;
    tb_trie_t tw;
    tb_item_t items[$];
    kac_key_t keys[$];
    begin_phase("directed IPv4 tries");
    k = random_key();
    k.dst[31:29] = 3'b110;
    k.sport = 16'd1000;
    k.proto = 8'd6;
    k_prio = k;
    k_prio.sport = 16'd2500;
    k_first = k;
    k_first.proto = 8'd17;

    // Depth 2: ID 70 not below the best ends the list, its left child is missing
    rules.delete();
    r = plain_rule(70, 1, k, 0);
    r.proto_any = 1'b0;
    r.proto = 8'd99;
    rules.push_back(r);
    rules.push_back(plain_rule(30, 1, k, 0));
    node_c = put_node(1'b0, rules, 1'b0, Null, Null, Null, 0);

    // Depth 1: priority rule 45 for source ports 2000 to 3000
    rules.delete();
    r = plain_rule(45, 1, k, 0);
    r.sport_lo = 16'd2000;
    r.sport_hi = 16'd3000;
    rules.push_back(r);
    node_b = put_node(1'b0, rules, 1'b1, Null, node_c, Null, 0);

    // Root list 40, 50, 60 with a stray child pointer in the later words
    rules.delete();
    r = plain_rule(40, 1, k, 0);
    r.proto_any = 1'b0;
    r.proto = 8'd17;
    rules.push_back(r);
    r = plain_rule(50, 1, k, 0);
    r.src_len = 8;
    r.src[23:0] = 24'h5A5A5A;
    rules.push_back(r);
    rules.push_back(plain_rule(60, 1, k, 0));
    root1 = put_node(1'b0, rules, 1'b0, Null, node_b, node_c, 0);
    t1 = '{v6: 1'b0, root: root1, threshold: 12'd30};

    // Trie with threshold 55, and one whose priority rule 20 matches
    rules = {plain_rule(55, 1, k, 0)};
    root2 = put_node(1'b0, rules, 1'b1, Null, Null, Null, 0);
    t2 = '{v6: 1'b0, root: root2, threshold: 12'd55};
    rules = {plain_rule(20, 1, k, 0)};
    root3 = put_node(1'b0, rules, 1'b1, root1, root1, Null, 0);
    t3 = '{v6: 1'b0, root: root3, threshold: 12'd20};

    // Wildcard trie: rule 10 for another table, rule 12 matching
    rules = {plain_rule(10, 2, k, 0), plain_rule(12, 1, k, 0)};
    wild = put_node(1'b0, rules, 1'b0, Null, Null, Null, 0);
    tw = '{v6: 1'b0, root: wild, threshold: 12'd10};
    wait_commits();

    keys = {k, k_prio, k_first};
    cfg[1].key_type <= KeyIpv4;
    for (int pass = 0; pass < 4; pass++) begin
      case (pass)
        0: set_wild(1, 1'b0, 1'b0, wild, 12'd10);
        1: set_wild(1, 1'b1, 1'b0, wild, 12'd10);
        2: set_wild(1, 1'b1, 1'b0, wild, 12'd25);
        default: set_wild(1, 1'b1, 1'b1, wild, 12'd10);
      endcase
      @(posedge clk_i);
      @(posedge clk_i);
      foreach (keys[i]) begin
        for (int unsigned mode = 0; mode < 3; mode++) begin
          items.delete();
          items.push_back(item(1'b1, t1.root, t1.threshold, 1'b0, 1'b1));
          add_lookup(1, keys[i], items, 8191, mode);
          items.delete();
          items.push_back(item(1'b1, t1.root, t1.threshold, 1'b0, 1'b0));
          items.push_back(item(1'b1, t2.root, t2.threshold, 1'b0, 1'b0));
          items.push_back(item(1'b1, t3.root, t3.threshold, 1'b0, 1'b0));
          items.push_back(item(1'b0, Null, 12'd0, 1'b0, 1'b1));
          add_lookup(1, keys[i], items, 8191, mode);
          items.delete();
          items.push_back(item(1'b1, t3.root, t3.threshold, 1'b0, 1'b0));
          items.push_back(item(1'b1, t1.root, t1.threshold, 1'b0, 1'b1));
          add_lookup(1, keys[i], items, 8191, mode);
          items.delete();
          items.push_back(item(1'b1, t1.root, t1.threshold, 1'b0, 1'b0));
          items.push_back(item(1'b0, Null, 12'd0, 1'b1, 1'b0));
          items.push_back(item(1'b1, t3.root, t3.threshold, 1'b0, 1'b1));
          add_lookup(1, keys[i], items, 8191, mode);
          items.delete();
          items.push_back(item(1'b0, Null, 12'd0, 1'b1, 1'b1));
          add_lookup(1, keys[i], items, 8191, mode);
          items.delete();
          items.push_back(item(1'b0, Null, 12'd0, 1'b0, 1'b1));
          add_lookup(1, keys[i], items, 8191, mode);
        end
      end
      wait_idle($sformatf("directed IPv4 pass %0d", pass));
    end
  endtask

  // Chains to the full depth, and IPv6 pairs with a bad word on either side
  task automatic phase_chains();
    kac_key_t k;
    tb_trie_t t4;
    tb_trie_t t6;
    tb_trie_t bad[$];
    tb_rule_t rules[$];
    tb_item_t items[$];
    logic [447:0] pair;
    logic [12:0] ptr;
    begin_phase("full-depth chains and IPv6 parity");
    k = random_key();
    key_pool = {k};
    cfg[2].key_type <= KeyIpv4;
    cfg[3].key_type <= KeyIpv6;
    set_wild(2, 1'b0, 1'b0, Null, 12'd0);
    set_wild(3, 1'b0, 1'b1, Null, 12'd0);
    t4 = chain_trie(1'b0, 2, k);
    t6 = chain_trie(1'b1, 3, k);
    for (int side = 0; side < 2; side++) begin
      rules = {plain_rule(100 + side, 3, k, 1)};
      ptr   = put_node(1'b1, rules, 1'b0, Null, Null, Null, 0);
      corrupt(side[0], ptr[11:0]);
      bad.push_back('{v6: 1'b1, root: ptr, threshold: 12'(100 + side)});
    end
    wait_commits();
    @(posedge clk_i);
    for (int unsigned mode = 0; mode < 3; mode++) begin
      items.delete();
      items.push_back(item(1'b1, t4.root, t4.threshold, 1'b0, 1'b1));
      add_lookup(2, k, items, 8191, mode);
      items.delete();
      items.push_back(item(1'b1, t6.root, t6.threshold, 1'b0, 1'b1));
      add_lookup(3, k, items, 8191, mode);
      foreach (bad[i]) begin
        items.delete();
        items.push_back(item(1'b1, bad[i].root, bad[i].threshold, 1'b0, 1'b1));
        add_lookup(3, k, items, 8191, mode);
      end
    end
    wait_idle("full-depth chains and IPv6 parity");
  endtask

  function automatic int unsigned main_table(logic [NumTables-1:0] v6_tables, logic v6);
    for (int unsigned tbl = 0; tbl < NumTables; tbl++) begin
      if (v6_tables[tbl] == v6) return tbl;
    end
    return 0;
  endfunction

  // Random tries, all contexts, back-pressure, aborts and bound edges
  task automatic phase_random(string name, int unsigned lookups, logic [NumTables-1:0] v6_tables,
                              int unsigned corrupt_percent, int unsigned abort_percent,
                              int unsigned background, int unsigned max_tries);
    tb_trie_t tries[$];
    tb_trie_t t;
    tb_item_t items[$];
    kac_key_t k;
    int unsigned table_id;
    int unsigned mode;
    logic v6;
    begin_phase(name);
    key_pool.delete();
    for (int i = 0; i < 8; i++) key_pool.push_back(random_key());
    for (int unsigned tbl = 0; tbl < NumTables; tbl++) begin
      cfg[tbl].key_type <= kac_key_type_e'(v6_tables[tbl]);
    end
    for (int i = 0; i < 10; i++) begin
      v6 = (v6_tables == '0) ? 1'b0 : (v6_tables == '1) ? 1'b1 : 1'(i % 2);
      tries.push_back(random_trie(v6, main_table(v6_tables, v6), 6, 24, corrupt_percent));
    end
    for (int unsigned tbl = 0; tbl < NumTables; tbl++) begin
      do t = tries[$urandom%tries.size()]; while (chance(70) && t.v6 != v6_tables[tbl]);
      set_wild(tbl, chance(80), t.v6, t.root, chance(70) ? t.threshold : 12'($urandom));
    end
    wait_commits();
    @(posedge clk_i);
    p_background = background;
    for (int unsigned n = 0; n < lookups; n++) begin
      if (chance(85)) begin
        v6 = (v6_tables == '0) ? 1'b0 : (v6_tables == '1) ? 1'b1 : 1'($urandom);
        table_id = main_table(v6_tables, v6);
      end else begin
        table_id = $urandom % NumTables;
      end
      k = key_pool[$urandom%key_pool.size()];
      if (chance(20)) k.sport = k.sport + 16'($urandom_range(2, 0)) - 16'd1;
      if (chance(10)) k = random_key();
      make_items(tries, $urandom % (max_tries + 1), v6_tables[table_id], abort_percent, 15, items);
      mode = chance(70) ? 0 : $urandom_range(3, 1);
      add_lookup(table_id, k, items, $urandom_range(8191, 20), mode);

      // Keep the stimulus a little ahead of the walk
      while (pending.size() > 32) @(posedge clk_i);
    end
    wait_idle(name);
    p_background = 0;
  endtask

  // Count stopping starts that meet a root transfer, read from the walk itself because the
  // ports show neither. The outcome codes follow the encoding inside the walk.
  localparam logic [2:0] WalkStartOverrun = 3'd2;
  localparam logic [2:0] WalkStartAbort = 3'd3;
  int unsigned overrun_push_count = 0;
  int unsigned overrun_wild_count = 0;
  int unsigned abort_trie_count = 0;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (u_walk.start_on[c] && u_walk.start_result[c] == WalkStartOverrun) begin
          if (u_walk.take[c] && u_walk.bypass == '0) overrun_push_count++;
          if (u_walk.fe_done_d[c] && !u_walk.wild_done_q[c] && !u_walk.abort_d[c] &&
              !u_walk.stopped[c] && !u_walk.take[c]) begin
            overrun_wild_count++;
          end
        end
        if (u_walk.start_on[c] && u_walk.start_result[c] == WalkStartAbort && trie_valid &&
            trie_ready && trie.ctx == kac_ctx_t'(c)) begin
          abort_trie_count++;
        end
      end
    end
  end

  // Hold one root transfer of a lookup until some cycles after its allocation
  function automatic void hold_item(int unsigned id, int unsigned pos, int unsigned cycles);
    lk_hold_pos[id] = pos;
    lk_hold_cycles[id] = cycles;
  endfunction

  // A first trie that uses up the bound, with the next transfer swept across its last read
  task automatic phase_overrun_meet();
    kac_key_t k;
    tb_rule_t r;
    tb_rule_t rules[$];
    tb_trie_t firsts[$];
    tb_trie_t second;
    tb_trie_t third;
    tb_trie_t wild;
    tb_item_t items[$];
    int unsigned bounds[$];
    int unsigned push_before;
    int unsigned wild_before;
    int unsigned abort_before;
    begin_phase("overrun starts meeting root transfers");
    push_before = overrun_push_count;
    wild_before = overrun_wild_count;
    abort_before = abort_trie_count;
    k = random_key();
    cfg[4].key_type <= KeyIpv4;

    // Build first tries of one read without a match, two reads, and one read with a match
    r = plain_rule(300, 4, k, 0);
    r.proto_any = 1'b0;
    r.proto = k.proto + 8'd1;
    rules = {r};
    firsts.push_back('{v6: 1'b0, root: put_node(1'b0, rules, 1'b1, Null, Null, Null, 0),
                     threshold: 12'd300});
    bounds.push_back(1);
    r = plain_rule(310, 4, k, 0);
    r.sport_lo = k.sport + 16'd1;
    r.sport_hi = k.sport + 16'd1;
    rules = {r, plain_rule(320, 3, k, 0)};
    firsts.push_back('{v6: 1'b0, root: put_node(1'b0, rules, 1'b0, Null, Null, Null, 0),
                     threshold: 12'd310});
    bounds.push_back(2);
    rules = {plain_rule(200, 4, k, 0)};
    firsts.push_back('{v6: 1'b0, root: put_node(1'b0, rules, 1'b1, Null, Null, Null, 0),
                     threshold: 12'd200});
    bounds.push_back(1);

    // Build later tries and a wildcard trie that would each improve the result
    rules = {plain_rule(100, 4, k, 0)};
    second = '{
        v6: 1'b0,
        root: put_node(1'b0, rules, 1'b1, Null, Null, Null, 0),
        threshold: 12'd100
    };
    rules = {plain_rule(50, 4, k, 0)};
    third = '{
        v6: 1'b0,
        root: put_node(1'b0, rules, 1'b1, Null, Null, Null, 0),
        threshold: 12'd50
    };
    rules = {plain_rule(20, 4, k, 0)};
    wild = '{
        v6: 1'b0,
        root: put_node(1'b0, rules, 1'b1, Null, Null, Null, 0),
        threshold: 12'd20
    };
    wait_commits();
    set_wild(4, 1'b1, 1'b0, wild.root, wild.threshold);
    repeat (2) @(posedge clk_i);

    // Run one lookup at a time so that the sweep sets the arrival cycle
    foreach (firsts[i]) begin
      for (int unsigned delay = 3; delay < 20; delay++) begin
        for (int unsigned variant = 0; variant < 3; variant++) begin
          items.delete();
          items.push_back(item(1'b1, firsts[i].root, firsts[i].threshold, 1'b0, 1'b0));
          if (variant == 2) items.push_back(item(1'b0, Null, 12'd0, 1'b1, 1'b0));
          else items.push_back(item(1'b1, second.root, second.threshold, 1'b0, 1'b0));
          if (variant != 1) items.push_back(item(1'b1, third.root, third.threshold, 1'b0, 1'b0));
          items.push_back(item(1'b0, Null, 12'd0, 1'b0, 1'b1));
          add_lookup(4, k, items, bounds[i], 0);
          hold_item(lk_count - 1, 2, delay);
          while (pending.size() > 0 || outstanding > 0) @(posedge clk_i);
          repeat (2) @(posedge clk_i);
        end
      end
      $display(
          "[%0d] first trie %0d: %0d overruns with a trie, %0d with the last transfer, %0d aborts with a trie",
          cycle, i, overrun_push_count - push_before, overrun_wild_count - wild_before,
          abort_trie_count - abort_before);
    end

    if (overrun_push_count == push_before) error("no overrun start met an arriving trie");
    if (overrun_wild_count == wild_before) error("no overrun start met a wildcard request");
    wait_idle("overrun starts meeting root transfers");
  endtask

  // Register file wrapper and macro model driven alike, both checked against the old-word rule
  logic        rf_we;
  logic [ 4:0] rf_waddr;
  logic [45:0] rf_wdata;
  logic        rf_re;
  logic [ 4:0] rf_raddr;
  logic [45:0] rf_wrapper_rdata;
  logic [45:0] rf_macro_rdata;
  logic [45:0] rf_shadow        [32];
  logic [31:0] rf_written;
  logic        rf_check;
  logic [45:0] rf_expected;

  kac_rf_1r1w #(
      .Depth(32),
      .Width(46)
  ) u_rf (
      .clk_i  (clk_i),
      .we_i   (rf_we),
      .waddr_i(rf_waddr),
      .wdata_i(rf_wdata),
      .re_i   (rf_re),
      .raddr_i(rf_raddr),
      .rdata_o(rf_wrapper_rdata)
  );

  fakeregfile_32x46 u_rf_macro (
      .rclk     (clk_i),
      .ren_in   (rf_re),
      .raddr_in (rf_raddr),
      .rdata_out(rf_macro_rdata),
      .wclk     (clk_i),
      .wen_in   (rf_we),
      .waddr_in (rf_waddr),
      .wdata_in (rf_wdata),
      .wmask_in ('1)
  );

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rf_we <= 1'b0;
      rf_re <= 1'b0;
      rf_waddr <= '0;
      rf_raddr <= '0;
      rf_wdata <= '0;
      rf_written = '0;
      rf_check   = 1'b0;
    end else begin
      // Check the data of the last read, which both must hold until the next
      if (rf_check) begin
        if (rf_wrapper_rdata !== rf_expected) begin
          error($sformatf(
                "register file wrapper read %h, expected %h", rf_wrapper_rdata, rf_expected));
        end
        if (rf_macro_rdata !== rf_expected) begin
          error($sformatf(
                "register file macro model read %h, expected %h", rf_macro_rdata, rf_expected));
        end
      end

      // Expect the old word from a read that meets a write of its address
      if (rf_re) begin
        rf_expected = rf_shadow[rf_raddr];
        rf_check = rf_written[rf_raddr];
        if (rf_we && rf_waddr == rf_raddr && rf_check) cover_hit("rf_read_during_write");
      end
      if (rf_we) begin
        rf_shadow[rf_waddr]  = rf_wdata;
        rf_written[rf_waddr] = 1'b1;
      end

      // Draw the next accesses, with one address shared a third of the time
      rf_we <= chance(60);
      rf_re <= chance(60);
      rf_waddr <= 5'($urandom);
      rf_raddr <= 5'($urandom);
      rf_wdata <= {14'($urandom), $urandom};
      if (chance(33)) begin
        logic [4:0] shared;
        shared = 5'($urandom);
        rf_waddr <= shared;
        rf_raddr <= shared;
      end
    end
  end

  // Root transfers that meet a refill of their context's queue, read from the pool because
  // the ports show no refill. Phases are the read cycle, the data return and the cycle after.
  localparam int unsigned MeetPhases = 3;
  localparam int unsigned MeetLists = 4;
  int unsigned meet_count[MeetPhases][MeetLists];
  int unsigned meet_wait_count = 0;
  int unsigned refill_list[NumCtx];
  logic [NumCtx-1:0] refill_return;
  logic [NumCtx-1:0] refill_after;

  function automatic int unsigned list_bin(int unsigned entries);
    return (entries >= MeetLists) ? MeetLists - 1 : (entries == 0) ? 0 : entries - 1;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_return = '0;
      refill_after  = '0;
    end else begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        logic arrive;
        logic refill;
        int unsigned listed;
        arrive = trie_valid && trie_ready && trie.has_trie && (trie.ctx == kac_ctx_t'(c));
        refill = u_walk.u_pool.fill_d[c];
        listed = int'(u_walk.u_pool.length_q[c]) - int'(u_walk.u_pool.head_valid_q[c]) -
            int'(u_walk.u_pool.fill_q[c]);

        // Count the arrivals by refill phase and by list length at the refill
        if (arrive) begin
          if (refill) meet_count[0][list_bin(listed)]++;
          if (refill_return[c]) meet_count[1][refill_list[c]]++;
          if (refill_after[c]) meet_count[2][refill_list[c]]++;
          if (u_walk.start_on[c] && !u_walk.head_valid[c] && u_walk.queued[c]) meet_wait_count++;
        end

        refill_after[c]  = refill_return[c];
        refill_return[c] = refill;
        if (refill) refill_list[c] = list_bin(listed);
      end
    end
  end

  // Tries sent back to back for one context, swept across the refills of its queue
  task automatic phase_refill_meet();
    kac_key_t k;
    tb_rule_t r;
    tb_rule_t rules[$];
    tb_trie_t firsts[$];
    tb_trie_t shorts[$];
    tb_trie_t wild;
    tb_item_t items[$];
    int unsigned order[$];
    int unsigned first;
    int unsigned lookups;
    begin_phase("root transfers meeting queue refills");
    k = random_key();
    cfg[5].key_type <= KeyIpv4;

    // Build a first trie of three reads without a match, and one of one read with a match
    rules.delete();
    for (int unsigned i = 0; i < 3; i++) begin
      r = plain_rule(900 + i, 5, k, 0);
      r.proto_any = 1'b0;
      r.proto = k.proto + 8'd1;
      rules.push_back(r);
    end
    firsts.push_back('{v6: 1'b0, root: put_node(1'b0, rules, 1'b0, Null, Null, Null, 0),
                     threshold: 12'd900});
    rules = {plain_rule(400, 5, k, 0)};
    firsts.push_back('{v6: 1'b0, root: put_node(1'b0, rules, 1'b1, Null, Null, Null, 0),
                     threshold: 12'd400});

    // Build one-read tries without a match, half of them beaten by rule 400
    for (int unsigned i = 0; i < 12; i++) begin
      r = plain_rule((i % 2 == 0) ? 500 + i : 300 + i, 5, k, 0);
      r.proto_any = 1'b0;
      r.proto = k.proto + 8'd1;
      rules = {r};
      shorts.push_back('{v6: 1'b0, root: put_node(1'b0, rules, 1'b1, Null, Null, Null, 0),
                       threshold: r.id});
    end

    // Build one matching short trie and the wildcard trie
    rules = {plain_rule(250, 5, k, 0)};
    shorts.push_back('{v6: 1'b0, root: put_node(1'b0, rules, 1'b1, Null, Null, Null, 0),
                     threshold: 12'd250});
    rules = {plain_rule(100, 5, k, 0)};
    wild  = '{v6: 1'b0, root: put_node(1'b0, rules, 1'b1, Null, Null, Null, 0), threshold: 12'd100};
    wait_commits();
    set_wild(5, 1'b1, 1'b0, wild.root, wild.threshold);
    repeat (2) @(posedge clk_i);

    // Run the sweep one lookup at a time, then with lookups overlapping
    for (int pass = 0; pass < 2; pass++) begin
      lookups = 0;
      for (first = 0; first < firsts.size(); first++) begin
        for (int unsigned ahead = 0; ahead < 6; ahead++) begin
          for (int unsigned delay = 3; delay < 27; delay++) begin
            order.delete();
            foreach (shorts[i]) order.push_back(i);
            order.shuffle();
            items.delete();
            items.push_back(item(1'b1, firsts[first].root, firsts[first].threshold, 1'b0, 1'b0));
            for (int unsigned i = 0; i < ahead + 3 + delay % 2; i++) begin
              items.push_back(item(
                              1'b1, shorts[order[i]].root, shorts[order[i]].threshold, 1'b0, 1'b0));
            end
            if (delay % 4 == 0) items[items.size()-1].last = 1'b1;
            else items.push_back(item(1'b0, Null, 12'd0, 1'b0, 1'b1));
            add_lookup(5, k, items, 8191, delay % 3);
            hold_item(lk_count - 1, 1 + ahead, delay);
            lookups++;
            if (pass == 0) begin
              while (pending.size() > 0 || outstanding > 0) @(posedge clk_i);
              repeat (2) @(posedge clk_i);
            end
          end
        end
      end
      wait_idle($sformatf("queue refill pass %0d, %0d lookups", pass, lookups));
    end

    // Every refill phase must have met an arriving trie at every list length
    for (int unsigned phase = 0; phase < MeetPhases; phase++) begin
      for (int unsigned list = 0; list < MeetLists; list++) begin
        $display("  refill phase %0d, %0d%s listed: %0d arrivals", phase, list + 1,
                 (list == MeetLists - 1) ? " or more" : "", meet_count[phase][list]);
        if (meet_count[phase][list] == 0) begin
          error($sformatf("no trie arrived in refill phase %0d with %0d listed", phase, list + 1));
        end
      end
    end
    $display("  arrivals while a start waits on a refill: %0d", meet_wait_count);
    if (meet_wait_count == 0) error("no trie arrived while a start waited on a refill");
  endtask

  string required[$];

  initial begin
    void'($urandom(32'd20240611));

    // Assert reset with an edge so that every driver clears before the first clock
    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
    lk_count = 0;
    outstanding = 0;
    errors = 0;
    slot_next = 0;
    p_alloc = 100;
    p_trie = 100;
    p_root_drop = 0;
    p_commit = 100;
    p_background = 0;
    for (int unsigned tbl = 0; tbl < NumTables; tbl++) begin
      cfg[tbl] = '0;
      cfg[tbl].bound = '1;
    end
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      key_store[ctx]   = '0;
      table_store[ctx] = '0;
    end
    repeat (4) @(posedge clk_i);
    rst_ni = 1'b1;
    repeat (2) @(posedge clk_i);

    // Hand-built tries first
    p_alloc = 100;
    phase_directed();
    phase_chains();

    // Many lookups, contexts reused at once, stalls on every stream
    p_alloc = 60;
    p_trie = 25;
    p_root_drop = 50;
    p_commit = 70;
    phase_random("random IPv4", 4000, 8'h00, 2, 3, 0, 4);
    p_trie = 60;
    phase_random("random IPv6", 2000, 8'hFF, 2, 3, 0, 4);
    phase_random("random mixed with commits", 4000, 8'hA5, 1, 2, 40, 4);

    // Enough queued tries to fill the pool
    p_alloc = 100;
    p_trie = 100;
    p_root_drop = 0;
    phase_random("random mixed at full rate", 4000, 8'h3C, 1, 2, 20, 16);

    // Overrun starts that meet an arriving trie or the last transfer
    phase_overrun_meet();

    // Back-to-back tries for one context across every refill phase
    phase_refill_meet();

    // Every lookup completed exactly once
    for (int unsigned id = 0; id < lk_count; id++) begin
      if (lk_done_count[id] != 1) begin
        error($sformatf("lookup %0d completed %0d times", id, lk_done_count[id]));
      end
    end

    // Coverage of the cases the walk must handle
    required = {
      "prio_stop_matched",
      "prio_stop_rule",
      "prio_pass",
      "list_stop_matched",
      "list_stop_rule",
      "list_end",
      "list_follow",
      "missing_child",
      "leaf_depth32",
      "leaf_depth128",
      "read_pair",
      "read_bank0",
      "read_bank1",
      "bound_overrun",
      "bound_met",
      "parity_word4",
      "parity_pair_word0",
      "parity_pair_word1",
      "root_abort",
      "threshold_skip",
      "wild_search",
      "wild_skip_threshold",
      "wild_skip_type",
      "wild_invalid",
      "result_hit",
      "result_miss",
      "commit_under_walk",
      "commit_other_target",
      "read_gap2",
      "trie_backpressure",
      "two_lanes",
      "root_drop",
      "rf_read_during_write"
    };
    foreach (cover_count[name]) $display("  cover %-22s %0d", name, cover_count[name]);
    foreach (required[i]) begin
      if (!cover_count.exists(required[i])) error($sformatf("case %s never seen", required[i]));
    end

    if (errors > 0) begin
      $display("FAIL tb_kac_walk: %0d errors in %0d lookups", errors, lk_count);
      $fatal(1);
    end
    $display("PASS tb_kac_walk");
    $finish;
  end

endmodule
