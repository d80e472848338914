// Rule compare lanes and best match

module kac_match
  import kac_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Context allocation, only the default action is kept here
    /* verilator lint_off UNUSEDSIGNAL */
    input kac_alloc_t alloc_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Node words from the walk
    input  kac_lane_req_t  [1:0] lane_req_i,
    input  kac_word_t      [1:0] lane_word_i,
    output kac_lane_resp_t [1:0] lane_resp_o,

    // Key store reads, addressed by the walk in the issue cycle
    input kac_key_t   [1:0] key_i,
    input kac_table_t [1:0] key_table_i,

    // Best match per context
    output kac_best_t [NumCtx-1:0] best_o,

    // Completion and result
    input  kac_done_t   done_i,
    output kac_rob_wr_t rob_wr_o
);

  `include "kac_assert.svh"

  localparam int unsigned NumLanes = 2;
  localparam int unsigned DstIdx6W = $clog2(MaxLen);
  localparam int unsigned DstIdx4W = $clog2(Ip4MaxLen);
  localparam kac_ptr_t NullPtr = '{bank: 1'b1, addr: NullAddr};

  // Per-context best match and default action
  logic           [  NumCtx-1:0] best_valid_q;
  kac_rule_t      [  NumCtx-1:0] best_rule_q;
  kac_action_t    [  NumCtx-1:0] best_action_q;
  kac_action_t    [  NumCtx-1:0] default_action_q;

  // Lane verdicts and pending best updates
  kac_lane_resp_t [NumLanes-1:0] resp_d;
  kac_lane_resp_t [NumLanes-1:0] resp_q;
  logic           [NumLanes-1:0] improve_d;
  logic           [NumLanes-1:0] improve_q;
  kac_action_t    [NumLanes-1:0] action_d;
  kac_action_t    [NumLanes-1:0] lane_action_q;

  // Compare lanes
  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lane
    // Parity and reserved fields are covered by the whole-word parity check
    /* verilator lint_off UNUSEDSIGNAL */
    kac_node_t                        node;
    kac_node4_fields_t                node4;
    kac_node6_fields_t                node6;
    kac_node6_ext_t                   ext;
    /* verilator lint_on UNUSEDSIGNAL */
    kac_key_t                         key;
    logic                             ipv6;
    kac_best_t                        best_before;

    kac_addr_t                        rule_src;
    kac_addr_t                        rule_dst;
    kac_addr_t                        key_src;
    kac_addr_t                        key_dst;
    kac_len_t                         src_len;
    kac_len_t                         dst_len;
    kac_addr_t                        src_mask;
    kac_addr_t                        dst_mask;

    logic                             parity_error;
    logic                             src_ok;
    logic                             dst_ok;
    logic                             sport_ok;
    logic                             dport_ok;
    logic                             proto_ok;
    logic                             table_ok;
    logic                             matched;
    logic                             beats;
    logic                             dst_bit;
    logic              [DstIdx6W-1:0] dst_index;
    logic                             past_leaf;
    kac_ptr_t                         child;

    // Decode the word, or the bank-0 word of a pair
    if (lane == 0) begin : gen_pair
      assign node = kac_node_t'(lane_word_i[0]);
      assign ext  = kac_node6_ext_t'(lane_word_i[1]);
      assign ipv6 = (lane_req_i[lane].key_type == KeyIpv6);
    end else begin : gen_single
      assign node = kac_node_t'(lane_word_i[1]);
      assign ext  = '0;
      assign ipv6 = 1'b0;
    end

    assign node4 = kac_node4_fields_t'(node.fields);
    assign node6 = kac_node6_fields_t'(node.fields);
    assign key = key_i[lane];
    assign best_before = best_o[lane_req_i[lane].ctx];

    // Align both key types to the top of a 128-bit address
    always_comb begin
      if (ipv6) begin
        rule_src = ext.src;
        rule_dst = {ext.dst_high, node6.dst_low};
        key_src  = key.src;
        key_dst  = key.dst;
        src_len  = ext.src_len;
        dst_len  = ext.dst_len;
      end else begin
        rule_src = {node4.src, {(AddrW - Ip4AddrW) {1'b0}}};
        rule_dst = {node4.dst, {(AddrW - Ip4AddrW) {1'b0}}};
        key_src  = {key.src[Ip4AddrW-1:0], {(AddrW - Ip4AddrW) {1'b0}}};
        key_dst  = {key.dst[Ip4AddrW-1:0], {(AddrW - Ip4AddrW) {1'b0}}};
        src_len  = kac_len_t'(node4.src_len);
        dst_len  = kac_len_t'(node4.dst_len);
      end
    end

    // Build the length masks beside the address compare
    assign src_mask = kac_prefix_mask(src_len);
    assign dst_mask = kac_prefix_mask(dst_len);

    // Compare the rule fields
    assign src_ok   = ~|((rule_src ^ key_src) & src_mask);
    assign dst_ok   = ~|((rule_dst ^ key_dst) & dst_mask);
    assign sport_ok = (key.sport >= node.sport_lo) && (key.sport <= node.sport_hi);
    assign dport_ok = (key.dport >= node.dport_lo) && (key.dport <= node.dport_hi);
    assign proto_ok = node.proto_any || (node.proto == key.proto);
    assign table_ok = (node.table_id == key_table_i[lane]);
    assign matched  = src_ok && dst_ok && sport_ok && dport_ok && proto_ok && table_ok;

    // Check parity of every word read
    if (lane == 0) begin : gen_pair_parity
      assign parity_error = (^lane_word_i[0]) || (ipv6 && (^lane_word_i[1]));
    end else begin : gen_single_parity
      assign parity_error = ^lane_word_i[1];
    end

    // Pick the child for the destination bit at this depth
    always_comb begin
      if (ipv6) begin
        past_leaf = lane_req_i[lane].depth >= kac_len_t'(MaxLen);
        dst_index = DstIdx6W'(MaxLen - 1) - lane_req_i[lane].depth[DstIdx6W-1:0];
      end else begin
        past_leaf = lane_req_i[lane].depth >= kac_len_t'(Ip4MaxLen);
        dst_index = DstIdx6W'(DstIdx4W'(Ip4MaxLen - 1) - lane_req_i[lane].depth[DstIdx4W-1:0]);
      end
    end

    assign dst_bit = key.dst[dst_index];
    assign child = past_leaf ? NullPtr : (dst_bit ? node.right : node.left);

    // Form the verdict
    assign beats = kac_beats(node.rule, best_before);
    assign improve_d[lane] = lane_req_i[lane].valid && matched && beats && !parity_error;
    assign action_d[lane] = node.action;

    always_comb begin
      resp_d[lane]              = '0;
      resp_d[lane].valid        = lane_req_i[lane].valid;
      resp_d[lane].ctx          = lane_req_i[lane].ctx;
      resp_d[lane].parity_error = parity_error;
      resp_d[lane].matched      = matched;
      resp_d[lane].prio         = node.prio;
      resp_d[lane].next         = node.next;
      resp_d[lane].child        = child;
      resp_d[lane].best         = best_before;
      if (node.prio) begin
        resp_d[lane].stop = matched || !beats;
      end else begin
        resp_d[lane].stop = matched || !beats || kac_ptr_null(node.next);
      end
      if (matched && beats && !parity_error) begin
        resp_d[lane].best = '{valid: 1'b1, rule: node.rule};
      end
    end
  end

  // Register the verdicts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_q    <= '0;
      improve_q <= '0;
    end else begin
      resp_q    <= resp_d;
      improve_q <= improve_d;
    end
  end

  // Verdict data needs no reset
  always_ff @(posedge clk_i) begin
    lane_action_q <= action_d;
  end

  assign lane_resp_o = resp_q;

  // Best valid bits, cleared at alloc and set by an improving verdict
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_valid_q <= '0;
    end else begin
      for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
        if (alloc_i.valid && (alloc_i.ctx == kac_ctx_t'(ctx))) begin
          best_valid_q[ctx] <= 1'b0;
        end else if ((improve_q[0] && (resp_q[0].ctx == kac_ctx_t'(ctx))) ||
                     (improve_q[1] && (resp_q[1].ctx == kac_ctx_t'(ctx)))) begin
          best_valid_q[ctx] <= 1'b1;
        end
      end
    end
  end

  // Best rule and action, one clock gate per context
  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : gen_best
    logic        best_en;
    logic        best_clk;
    logic        default_en;
    logic        default_clk;
    logic        from_lane1;
    kac_rule_t   rule_q;
    kac_action_t action_q;
    kac_action_t default_q;

    assign from_lane1 = improve_q[1] && (resp_q[1].ctx == kac_ctx_t'(ctx));
    assign best_en = (improve_q[0] && (resp_q[0].ctx == kac_ctx_t'(ctx))) || from_lane1;
    assign default_en = alloc_i.valid && (alloc_i.ctx == kac_ctx_t'(ctx));

    kac_clkgate u_best_gate (
        .clk_i(clk_i),
        .en_i (best_en),
        .clk_o(best_clk)
    );

    kac_clkgate u_default_gate (
        .clk_i(clk_i),
        .en_i (default_en),
        .clk_o(default_clk)
    );

    always_ff @(posedge best_clk) begin
      if (from_lane1) begin
        rule_q   <= resp_q[1].best.rule;
        action_q <= lane_action_q[1];
      end else begin
        rule_q   <= resp_q[0].best.rule;
        action_q <= lane_action_q[0];
      end
    end

    always_ff @(posedge default_clk) begin
      default_q <= alloc_i.default_action;
    end

    assign best_rule_q[ctx] = rule_q;
    assign best_action_q[ctx] = action_q;
    assign default_action_q[ctx] = default_q;
    assign best_o[ctx] = '{valid: best_valid_q[ctx], rule: rule_q};
  end

  // Form the result in the cycle after done
  kac_rob_wr_t rob_wr_d;
  kac_rob_wr_t rob_wr_q;
  logic        hit;

  assign hit = best_valid_q[done_i.ctx] && !done_i.overrun && !done_i.parity_error;

  always_comb begin
    rob_wr_d                     = '0;
    rob_wr_d.valid               = done_i.valid;
    rob_wr_d.slot                = done_i.slot;
    rob_wr_d.result.hit          = hit;
    rob_wr_d.result.rule         = hit ? best_rule_q[done_i.ctx] : '0;
    rob_wr_d.result.action       = hit ? best_action_q[done_i.ctx] : default_action_q[done_i.ctx];
    rob_wr_d.result.overrun      = done_i.overrun;
    rob_wr_d.result.parity_error = done_i.parity_error;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rob_wr_q <= '0;
    end else begin
      rob_wr_q <= rob_wr_d;
    end
  end

  assign rob_wr_o = rob_wr_q;

  // Lane handshakes
  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lane_assert
    `KAC_ASSERT(resp_follows_req, lane_resp_o[lane].valid == $past(lane_req_i[lane].valid))
    `KAC_ASSERT(resp_ctx_follows_req,
                lane_resp_o[lane].valid |-> lane_resp_o[lane].ctx == $past(lane_req_i[lane].ctx))
    `KAC_ASSERT_KNOWN(req_valid_known, lane_req_i[lane].valid)
    `KAC_ASSERT(done_after_resp,
                done_i.valid && lane_resp_o[lane].valid |-> lane_resp_o[lane].ctx != done_i.ctx)
    `KAC_ASSERT(no_req_at_done,
                done_i.valid && lane_req_i[lane].valid |-> lane_req_i[lane].ctx != done_i.ctx)
    `KAC_ASSERT(alloc_idle_ctx,
                alloc_i.valid && improve_q[lane] |-> resp_q[lane].ctx != alloc_i.ctx)
  end

  `KAC_ASSERT(lanes_distinct_ctx,
              lane_req_i[0].valid && lane_req_i[1].valid |-> lane_req_i[0].ctx != lane_req_i[1].ctx)
  `KAC_ASSERT(lane1_ipv4_only, lane_req_i[1].valid |-> lane_req_i[1].key_type == KeyIpv4)
  `KAC_ASSERT(lane0_pair_alone,
              lane_req_i[0].valid && lane_req_i[0].key_type == KeyIpv6 |-> !lane_req_i[1].valid)

  // Best only improves between alloc and done
  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_best_assert
    `KAC_ASSERT(best_improves,
                improve_q[lane] && best_valid_q[resp_q[lane].ctx]
                |-> resp_q[lane].best.rule < best_rule_q[resp_q[lane].ctx])
  end

  // One result per done
  `KAC_ASSERT(rob_wr_once, rob_wr_o.valid == $past(done_i.valid))
  `KAC_ASSERT(rob_wr_slot, rob_wr_o.valid |-> rob_wr_o.slot == $past(done_i.slot))
  `KAC_ASSERT(rob_wr_one_flag,
              rob_wr_o.valid |-> !(rob_wr_o.result.overrun && rob_wr_o.result.parity_error))
  `KAC_ASSERT_KNOWN(done_valid_known, done_i.valid)
  `KAC_ASSERT_KNOWN(alloc_valid_known, alloc_i.valid)

`ifndef SYNTHESIS
  logic [NumLanes-1:0] prio_end_match;
  logic [NumLanes-1:0] prio_end_id;
  logic [NumLanes-1:0] list_end_match;
  logic [NumLanes-1:0] list_end_id;
  logic [NumLanes-1:0] list_end_null;
  logic [NumLanes-1:0] depth_w;

  // Classify how each word read ends its trie or list
  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lane_cover
    logic word_ok;
    logic prio;
    logic matched;
    logic beats;

    assign word_ok = lane_req_i[lane].valid && !gen_lane[lane].parity_error;
    assign prio = gen_lane[lane].node.prio;
    assign matched = gen_lane[lane].matched;
    assign beats = gen_lane[lane].beats;
    assign prio_end_match[lane] = word_ok && prio && matched && beats;
    assign prio_end_id[lane] = word_ok && prio && !matched && !beats;
    assign list_end_match[lane] = word_ok && !prio && matched && beats;
    assign list_end_id[lane] = word_ok && !prio && !matched && !beats;
    assign list_end_null[lane] = word_ok && !prio && !matched && beats && kac_ptr_null(
        gen_lane[lane].node.next
    );
    assign depth_w[lane] = word_ok && (lane_req_i[lane].depth ==
                                       (gen_lane[lane].ipv6 ? kac_len_t'(MaxLen) : kac_len_t'(Ip4MaxLen)));
  end

  // Trie and list ends
  `KAC_COVER(walk_prio_end_match, |prio_end_match)
  `KAC_COVER(walk_prio_end_id, |prio_end_id)
  `KAC_COVER(walk_list_end_match, |list_end_match)
  `KAC_COVER(walk_list_end_id, |list_end_id)
  `KAC_COVER(walk_list_end_null, |list_end_null)
  `KAC_COVER(walk_depth_w, |depth_w)

  // Node parity by bank and pair word
  `KAC_COVER(err_node_parity_bank0, lane_req_i[0].valid && !gen_lane[0].ipv6 && (^lane_word_i[0]))
  `KAC_COVER(err_node_parity_bank1, lane_req_i[1].valid && (^lane_word_i[1]))
  `KAC_COVER(err_node_parity_pair_word0,
             lane_req_i[0].valid && gen_lane[0].ipv6 && (^lane_word_i[0]))
  `KAC_COVER(err_node_parity_pair_word1,
             lane_req_i[0].valid && gen_lane[0].ipv6 && (^lane_word_i[1]))
`endif

endmodule
