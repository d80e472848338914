// Flow slot compare, hit select and result queue

`include "kac_assert.svh"

module kac_flow_match
  import kac_pkg::*;
  import kac_flow_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Table settings
    input kac_flow_cfg_t cfg_i,

    // Lookup grants and room for them
    input  logic lookup_fire_i,
    output logic room_o,

    // Data cycle
    input  kac_flow_data_t                       data_i,
    input  kac_flow_word_t        [FlowWays-1:0] rdata_i,
    input  kac_flow_lookup_t                     upd_key_i,
    output kac_flow_pair_status_t                status_o,

    // Refresh posts
    input  kac_flow_qcount_t refresh_count_i,
    output logic             refresh_valid_o,
    output kac_flow_pos_t    refresh_o,

    // Result bus
    output logic             res_valid_o,
    input  logic             res_ready_i,
    output kac_flow_result_t res_o
);

  localparam int unsigned ResultIdxW = $clog2(FlowResultDepth);
  localparam int unsigned RoomW = FlowQueueCountW + 1;

  typedef logic [ResultIdxW-1:0] queue_idx_t;
  typedef logic [ResultIdxW:0] queue_ptr_t;
  typedef logic [1:0] flight_t;
  typedef logic [RoomW-1:0] room_count_t;

  // Slot fields offered by the data cycle
  typedef struct packed {
    logic          static_flow;
    kac_flow_age_t age;
    kac_action_t   action;
    kac_flow_id_t  flow_id;
  } slot_data_t;

  typedef struct packed {
    logic       hit;
    logic       bad;
    slot_data_t data;
  } slot_pick_t;

  typedef slot_pick_t [FlowWays-1:0][FlowSlots-1:0] pair_pick_t;

  // Lookup outcome kept for the select stage
  typedef struct packed {
    kac_tag_t      tag;
    kac_table_t    table_id;
    logic          hit;
    logic          parity_error;
    kac_action_t   action;
    kac_flow_id_t  flow_id;
    logic          refresh;
    kac_flow_pos_t refresh_pos;
  } select_t;

  // Data cycle
  kac_table_t                               ref_table;
  kac_key_t                                 ref_key;
  pair_pick_t                               pick_d;
  logic                                     hit;
  logic                                     any_bad;
  slot_data_t                               hit_slot;
  logic                                     hit_way;
  kac_flow_slot_idx_t                       hit_index;
  select_t                                  select_d;

  // Select stage
  logic                                     select_valid_q;
  select_t                                  select_q;
  kac_flow_result_t                         result;

  // Result queue
  queue_ptr_t                               head_q;
  queue_ptr_t                               tail_q;
  queue_ptr_t                               count;
  queue_idx_t                               head_idx;
  queue_idx_t                               tail_idx;
  logic                                     push;
  logic                                     pop;
  kac_flow_result_t   [FlowResultDepth-1:0] entry;

  // Room
  flight_t                                  flight_q;
  room_count_t                              result_need;
  room_count_t                              refresh_need;

  // Compare against the lookup's key, or the engine's key for its reads
  assign ref_table = data_i.lookup ? data_i.meta.table_id : upd_key_i.table_id;
  assign ref_key   = data_i.lookup ? data_i.meta.key : upd_key_i.key;

  for (genvar way = 0; way < FlowWays; way++) begin : g_way
    for (genvar slot = 0; slot < FlowSlots; slot++) begin : g_slot
      kac_flow_slot_t word_slot;
      logic           valid;
      logic           clean;
      logic           same_flow;

      assign word_slot = rdata_i[way][slot];
      assign valid = flow_valid(word_slot);
      assign clean = flow_clean(word_slot);
      assign same_flow = (word_slot.body.table_id == ref_table) && (word_slot.body.key == ref_key);

      assign status_o[way][slot].valid = valid;
      assign status_o[way][slot].clean = clean;
      assign status_o[way][slot].match = valid && clean && same_flow;

      assign pick_d[way][slot].hit = valid && clean && same_flow;
      assign pick_d[way][slot].bad = valid && !clean;
      assign pick_d[way][slot].data.static_flow = word_slot.body.static_flow;
      assign pick_d[way][slot].data.age = word_slot.age;
      assign pick_d[way][slot].data.action = word_slot.body.action;
      assign pick_d[way][slot].data.flow_id = word_slot.body.flow_id;
    end
  end

  // Take the first hit, way 0 slot 0 first
  always_comb begin
    hit       = 1'b0;
    any_bad   = 1'b0;
    hit_slot  = pick_d[0][0].data;
    hit_way   = 1'b0;
    hit_index = '0;
    for (int unsigned way = 0; way < FlowWays; way++) begin
      for (int unsigned slot = 0; slot < FlowSlots; slot++) begin
        any_bad = any_bad || pick_d[way][slot].bad;
        if (!hit && pick_d[way][slot].hit) begin
          hit       = 1'b1;
          hit_slot  = pick_d[way][slot].data;
          hit_way   = 1'(way);
          hit_index = kac_flow_slot_idx_t'(slot);
        end
      end
    end
  end

  // Register the chosen slot rather than all eight, and post a refresh for a hit on an aged,
  // non-static slot
  assign select_d = '{
          tag: data_i.meta.tag,
          table_id: data_i.meta.table_id,
          hit: hit,
          parity_error: any_bad && !hit,
          action: hit_slot.action,
          flow_id: hit ? hit_slot.flow_id : '0,
          refresh: hit && !hit_slot.static_flow && (hit_slot.age != '0),
          refresh_pos: '{way: hit_way, bucket: data_i.bucket[hit_way], slot: hit_index}
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_valid_q <= 1'b0;
    end else begin
      select_valid_q <= data_i.lookup;
    end
  end

  always_ff @(posedge clk_i) begin
    select_q <= select_d;
  end

  // Form the result, a miss taking the table's default action
  assign result.tag = select_q.tag;
  assign result.hit = select_q.hit;
  assign result.action = select_q.hit ? select_q.action : cfg_i[select_q.table_id].default_action;
  assign result.flow_id = select_q.flow_id;
  assign result.parity_error = select_q.parity_error;

  assign refresh_valid_o = select_valid_q && select_q.refresh;
  assign refresh_o = select_q.refresh_pos;

  // Queue the results in grant order
  assign push = select_valid_q;
  assign pop = res_valid_o && res_ready_i;
  assign head_idx = head_q[ResultIdxW-1:0];
  assign tail_idx = tail_q[ResultIdxW-1:0];
  assign count = tail_q - head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
    end else begin
      head_q <= head_q + queue_ptr_t'(pop);
      tail_q <= tail_q + queue_ptr_t'(push);
    end
  end

  for (genvar index = 0; index < FlowResultDepth; index++) begin : g_entry
    logic             entry_clk;
    kac_flow_result_t entry_q;

    kac_clkgate u_entry_gate (
        .clk_i(clk_i),
        .en_i (push && (tail_idx == queue_idx_t'(index))),
        .clk_o(entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      entry_q <= result;
    end

    assign entry[index] = entry_q;
  end

  assign res_valid_o = count != '0;
  assign res_o = entry[head_idx];

  // Count lookups between grant and push, and give room only when both queues have an entry for
  // each of them and for one more
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + flight_t'(lookup_fire_i) - flight_t'(push);
    end
  end

  assign result_need = room_count_t'(count) + room_count_t'(flight_q);
  assign refresh_need = room_count_t'(refresh_count_i) + room_count_t'(flight_q);
  assign room_o = (result_need < room_count_t'(FlowResultDepth))
      && (refresh_need < room_count_t'(FlowRefreshDepth));

  // Tie off the engine's tag, which is not compared
  logic unused_upd_tag;
  assign unused_upd_tag = ^upd_key_i.tag;

`ifndef SYNTHESIS
  `define KAC_FLOW_MATCH_CHECKS
`elsif FORMAL
  `define KAC_FLOW_MATCH_CHECKS
`endif

`ifdef KAC_FLOW_MATCH_CHECKS
  localparam int unsigned SeqW = ResultIdxW + 2;

  typedef logic [SeqW-1:0] seq_t;

  logic                       data_expect_q;
  seq_t                       grant_seq_q;
  seq_t                       data_seq_q;
  seq_t                       select_seq_q;
  seq_t                       pop_seq_q;
  seq_t [FlowResultDepth-1:0] entry_seq_q;
  seq_t                       outstanding;

  // Number every grant and follow it to the result bus
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_expect_q <= 1'b0;
      grant_seq_q   <= '0;
      data_seq_q    <= '0;
      select_seq_q  <= '0;
      pop_seq_q     <= '0;
      entry_seq_q   <= '0;
    end else begin
      data_expect_q <= lookup_fire_i;
      data_seq_q    <= grant_seq_q;
      select_seq_q  <= data_seq_q;
      if (lookup_fire_i) begin
        grant_seq_q <= grant_seq_q + seq_t'(1);
      end
      if (push) begin
        entry_seq_q[tail_idx] <= select_seq_q;
      end
      if (pop) begin
        pop_seq_q <= pop_seq_q + seq_t'(1);
      end
    end
  end

  assign outstanding = seq_t'(count) + seq_t'(flight_q);

  // Check the number of every queued result against its distance from the head
  logic [FlowResultDepth-1:0] entry_seq_ok;

  always_comb begin
    queue_idx_t offset;
    for (int unsigned index = 0; index < FlowResultDepth; index++) begin
      offset = queue_idx_t'(index) - head_idx;
      entry_seq_ok[index] = ({1'b0, offset} >= count)
          || (entry_seq_q[index] == pop_seq_q + seq_t'(offset));
    end
  end
`endif

`ifndef SYNTHESIS
  // Data cycle
  `KAC_ASSERT(match_data_one_owner, !(data_i.lookup && data_i.update))
  `KAC_ASSERT(match_fire_with_room, lookup_fire_i |-> room_o)

  // Nothing after the read waits: each grant reaches the data cycle and the queue on time
  `KAC_ASSERT(match_data_on_time, data_i.lookup == data_expect_q)
  `KAC_ASSERT(match_push_on_time, data_i.lookup |=> push)
  `KAC_ASSERT(match_flight_stages, flight_q == flight_t'(data_i.lookup) + flight_t'(select_valid_q))
  `KAC_ASSERT(match_flight_bound, flight_q <= flight_t'(2))

  // Queues
  `KAC_ASSERT(match_queue_overflow, push |-> count < queue_ptr_t'(FlowResultDepth))
  `KAC_ASSERT(match_queue_underflow, pop |-> count != '0)
  `KAC_ASSERT(match_queue_count, count <= queue_ptr_t'(FlowResultDepth))
  `KAC_ASSERT(match_result_reserved, result_need <= room_count_t'(FlowResultDepth))
  `KAC_ASSERT(match_refresh_reserved, refresh_need <= room_count_t'(FlowRefreshDepth))
  `KAC_ASSERT(match_refresh_room,
              refresh_valid_o |-> refresh_count_i < kac_flow_qcount_t'(FlowRefreshDepth))
  `KAC_ASSERT_HANDSHAKE(match_res, res_valid_o, res_ready_i, res_o)

  // Every grant gives one result, in grant order
  `KAC_ASSERT(match_seq_outstanding, grant_seq_q - pop_seq_q == outstanding)
  `KAC_ASSERT(match_seq_data, data_i.lookup |-> data_seq_q == grant_seq_q - seq_t'(1))
  `KAC_ASSERT(match_seq_select, push |-> select_seq_q == grant_seq_q - seq_t'(flight_q))
  `KAC_ASSERT(match_seq_push, push |-> select_seq_q == pop_seq_q + seq_t'(count))
  `KAC_ASSERT(match_seq_pop, pop |-> entry_seq_q[head_idx] == pop_seq_q)
  `KAC_ASSERT(match_seq_entries, &entry_seq_ok)

  // Results and refreshes
  `KAC_ASSERT(match_refresh_hit, refresh_valid_o |-> push && result.hit)
  `KAC_ASSERT(match_parity_miss, push && result.parity_error |-> !result.hit)
  `KAC_ASSERT_KNOWN(match_res_valid_known, res_valid_o)
  `KAC_ASSERT_KNOWN(match_room_known, room_o)
  `KAC_ASSERT_KNOWN(match_refresh_valid_known, refresh_valid_o)

  `KAC_COVER(match_queue_full, count == queue_ptr_t'(FlowResultDepth))
  `KAC_COVER(match_full_rate, push && pop && lookup_fire_i)
  `KAC_COVER(match_refresh_post, refresh_valid_o)
  `KAC_COVER(match_parity_error, push && result.parity_error)
  `KAC_COVER(match_hit_way1, push && result.hit && refresh_o.way)
  `KAC_COVER(match_update_read, data_i.update)
`endif

`ifdef FORMAL
  // Input contracts: grants only with room and data one cycle after each grant, and the refresh
  // queue grows only by this unit's posts
  kac_flow_qcount_t refresh_count_q;
  logic             refresh_post_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refresh_count_q <= '0;
      refresh_post_q  <= 1'b0;
    end else begin
      refresh_count_q <= refresh_count_i;
      refresh_post_q  <= refresh_valid_o;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assume (!lookup_fire_i || room_o);
      assume (data_i.lookup == data_expect_q);
      assume (!(data_i.lookup && data_i.update));
      assume (refresh_count_i <= refresh_count_q + kac_flow_qcount_t'(refresh_post_q));
      assume (refresh_count_i <= kac_flow_qcount_t'(FlowRefreshDepth));
    end
  end

  // Properties
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (!push || count < queue_ptr_t'(FlowResultDepth));
      assert (!pop || count != '0);
      assert (!refresh_valid_o || refresh_count_i < kac_flow_qcount_t'(FlowRefreshDepth));
      assert (flight_q == flight_t'(data_i.lookup) + flight_t'(select_valid_q));
      assert (flight_q <= flight_t'(2));
      assert (grant_seq_q - pop_seq_q == outstanding);
      assert (!push || select_seq_q == pop_seq_q + seq_t'(count));
      assert (!pop || entry_seq_q[head_idx] == pop_seq_q);
      assert (!refresh_valid_o || (push && result.hit));
      assert (refresh_need <= room_count_t'(FlowRefreshDepth));
    end
  end

  // Strengthen the induction with the reserved entries and the number of each lookup
  always_comb begin
    if (rst_ni) begin
      assert (result_need <= room_count_t'(FlowResultDepth));
      assert (&entry_seq_ok);
      assert (!data_expect_q || data_seq_q == grant_seq_q - seq_t'(1));
      assert (!select_valid_q || select_seq_q == grant_seq_q - seq_t'(flight_q));
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover (count == queue_ptr_t'(FlowResultDepth));
      cover (refresh_valid_o && refresh_count_i == kac_flow_qcount_t'(FlowRefreshDepth - 1));
    end
  end
`endif

endmodule
