// Flow table aging and eviction queue

`include "kac_assert.svh"

module kac_flow_age
  import kac_pkg::*;
  import kac_flow_pkg::*;
#(
    parameter int unsigned Buckets = FlowBucketsFull
) (
    input logic clk_i,
    input logic rst_ni,

    // Settings
    input kac_flow_age_cfg_t age_cfg_i,
    input logic              init_done_i,

    // Refresh queue
    input  logic             refresh_post_valid_i,
    input  kac_flow_pos_t    refresh_post_i,
    output kac_flow_qcount_t refresh_count_o,
    output logic             refresh_valid_o,
    output kac_flow_pos_t    refresh_o,
    input  logic             refresh_pop_i,

    // Aging steps
    output logic               step_req_o,
    output kac_flow_bucket_t   step_index_o,
    input  logic               step_take_i,
    input  logic               step_eval_i,
    input  kac_flow_age_pair_t step_slots_i,
    output kac_flow_age_ops_t  step_ops_o,

    // Eviction queue
    output logic                                  evict_valid_o,
    output kac_flow_evict_t                       evict_o,
    output logic            [FlowEvictCountW-1:0] evict_level_o,
    input  logic                                  evict_pop_i,
    output logic            [                3:0] evict_pushes_o
);

  localparam int unsigned RefreshIdxW = $clog2(FlowRefreshDepth);
  localparam int unsigned EvictIdxW = $clog2(FlowEvictDepth);
  localparam int unsigned EvictLanes = FlowEvictRoom;
  localparam int unsigned LaneIdxW = $clog2(EvictLanes);
  localparam int unsigned TimerW = 32;
  localparam int unsigned PushW = 4;
  localparam logic [TimerW-1:0] TimerStart = TimerW'(2);
  localparam kac_flow_bucket_t IndexMask = kac_flow_bucket_t'(Buckets - 1);
  localparam logic [FlowEvictCountW-1:0] StepLevelMax =
      FlowEvictCountW'(FlowEvictDepth - FlowEvictRoom);

  typedef logic [RefreshIdxW-1:0] refresh_idx_t;
  typedef logic [EvictIdxW-1:0] evict_idx_t;
  typedef logic [LaneIdxW-1:0] lane_idx_t;
  typedef logic [FlowEvictCountW-1:0] evict_count_t;
  typedef logic [PushW-1:0] push_count_t;

  // Decision for one slot of a step
  function automatic kac_flow_age_op_t age_op(logic valid, logic clean, logic static_flow,
                                              kac_flow_age_t age, logic hit, kac_flow_age_t limit);
    kac_flow_age_op_t              op;
    logic             [FlowAgeW:0] next_age;

    op = '{clear: 1'b0, evict: 1'b0, scrub: 1'b0, age: age};
    next_age = {1'b0, age} + 1'b1;

    if (valid && !clean) begin
      op = '{clear: 1'b1, evict: 1'b0, scrub: 1'b1, age: '0};
    end else if (valid && !static_flow) begin
      if (hit) begin
        op.age = '0;
      end else if (next_age >= {1'b0, limit}) begin
        op = '{clear: 1'b1, evict: 1'b1, scrub: 1'b0, age: '0};
      end else begin
        op.age = next_age[FlowAgeW-1:0];
      end
    end
    return op;
  endfunction

  // Refresh queue
  kac_flow_pos_t    [FlowRefreshDepth-1:0]                refresh_q;
  logic             [FlowRefreshDepth-1:0]                refresh_held_q;
  logic             [FlowRefreshDepth-1:0]                refresh_held_d;
  refresh_idx_t                                           refresh_head_q;
  refresh_idx_t                                           refresh_tail_q;
  kac_flow_qcount_t                                       refresh_count_q;

  // Step timer and scan index
  logic                                                   enabled;
  logic             [          TimerW-1:0]                timer_q;
  logic                                                   due_q;
  logic             [                 1:0]                take_q;
  kac_flow_bucket_t                                       index_q;
  kac_flow_bucket_t                                       step_bucket_q;
  kac_flow_age_t                                          step_limit_q;
  logic                                                   step_room;

  // Step evaluation
  logic             [        FlowWays-1:0][FlowSlots-1:0] step_hit;
  logic             [ FlowBucketSlots-1:0]                evict_flag;
  kac_flow_evict_t  [ FlowBucketSlots-1:0]                evict_report;
  lane_idx_t        [ FlowBucketSlots-1:0]                evict_lane;
  push_count_t                                            pushes;

  // Eviction queue
  kac_flow_evict_t  [  FlowEvictDepth-1:0]                evict_q;
  kac_flow_evict_t  [      EvictLanes-1:0]                evict_lane_data;
  evict_idx_t                                             evict_head_q;
  evict_idx_t                                             evict_tail_q;
  evict_count_t                                           evict_level_q;

  // Store posted refreshes
  for (genvar entry = 0; entry < FlowRefreshDepth; entry++) begin : g_refresh
    logic          refresh_clk;
    kac_flow_pos_t refresh_entry_q;

    kac_clkgate u_refresh_gate (
        .clk_i(clk_i),
        .en_i (refresh_post_valid_i && refresh_tail_q == refresh_idx_t'(entry)),
        .clk_o(refresh_clk)
    );

    always_ff @(posedge refresh_clk) begin
      refresh_entry_q <= refresh_post_i;
    end

    assign refresh_q[entry] = refresh_entry_q;
  end

  // Track which entries are held
  always_comb begin
    refresh_held_d = refresh_held_q;
    if (refresh_pop_i) begin
      refresh_held_d[refresh_head_q] = 1'b0;
    end
    if (refresh_post_valid_i) begin
      refresh_held_d[refresh_tail_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refresh_held_q  <= '0;
      refresh_head_q  <= '0;
      refresh_tail_q  <= '0;
      refresh_count_q <= '0;
    end else begin
      refresh_held_q <= refresh_held_d;
      refresh_head_q <= refresh_head_q + refresh_idx_t'(refresh_pop_i);
      refresh_tail_q <= refresh_tail_q + refresh_idx_t'(refresh_post_valid_i);
      refresh_count_q <= refresh_count_q + kac_flow_qcount_t'(refresh_post_valid_i)
          - kac_flow_qcount_t'(refresh_pop_i);
    end
  end

  assign refresh_count_o = refresh_count_q;
  assign refresh_valid_o = refresh_count_q != '0;
  assign refresh_o = refresh_q[refresh_head_q];

  // Time the steps while aging is on and the init sweep is over
  assign enabled = age_cfg_i.enable && init_done_i;

  // Count from 2 at the take, so that the registered compare raises the request a cycle before
  // the period ends and the engine's take lands exactly on it. Keep counting while a step waits,
  // so that a period written meanwhile applies to the whole wait.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= TimerStart;
      due_q   <= 1'b0;
    end else if (!enabled) begin
      timer_q <= TimerStart;
      due_q   <= 1'b0;
    end else if (step_take_i) begin
      timer_q <= TimerStart + TimerW'(1);
      due_q   <= 1'b0;
    end else begin
      timer_q <= timer_q + TimerW'(timer_q != '1);
      due_q   <= timer_q >= age_cfg_i.period;
    end
  end

  // Take a step: remember its bucket and limit, and move the scan on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q        <= '0;
      index_q       <= '0;
      step_bucket_q <= '0;
      step_limit_q  <= FlowAgeW'(FlowAgeLimitDefault);
    end else begin
      take_q <= {take_q[0], step_take_i};
      if (step_take_i) begin
        index_q       <= (index_q + kac_flow_bucket_t'(1)) & IndexMask;
        step_bucket_q <= index_q;
        step_limit_q  <= age_cfg_i.limit;
      end
    end
  end

  // Hold the next step until the last one has pushed its evictions and eight entries are free
  assign step_room = evict_level_q <= StepLevelMax;
  assign step_req_o = enabled && due_q && step_room && take_q == '0;
  assign step_index_o = index_q;

  // Mark the slots of the step's buckets that a queued or posted refresh names
  always_comb begin
    step_hit = '0;
    for (int unsigned entry = 0; entry < FlowRefreshDepth; entry++) begin
      if (refresh_held_q[entry] && refresh_q[entry].bucket == step_bucket_q) begin
        step_hit[refresh_q[entry].way][refresh_q[entry].slot] = 1'b1;
      end
    end
    if (refresh_post_valid_i && refresh_post_i.bucket == step_bucket_q) begin
      step_hit[refresh_post_i.way][refresh_post_i.slot] = 1'b1;
    end
  end

  // Decide each slot and rank the evictions, way 0 slot 0 first
  always_comb begin
    pushes = '0;
    for (int unsigned way = 0; way < FlowWays; way++) begin
      for (int unsigned slot = 0; slot < FlowSlots; slot++) begin
        step_ops_o[way][slot] = age_op(
          step_slots_i[way][slot].valid,
          step_slots_i[way][slot].clean,
          step_slots_i[way][slot].static_flow,
          step_slots_i[way][slot].age,
          step_hit[way][slot],
          step_limit_q
        );
        evict_flag[way*FlowSlots+slot] = step_eval_i && step_ops_o[way][slot].evict;
        evict_report[way*FlowSlots+slot] = '{
            table_id: step_slots_i[way][slot].table_id,
            flow_id: step_slots_i[way][slot].flow_id
        };
        evict_lane[way*FlowSlots+slot] = lane_idx_t'(evict_tail_q) + lane_idx_t'(pushes);
        pushes = pushes + push_count_t'(evict_flag[way*FlowSlots+slot]);
      end
    end
  end

  assign evict_pushes_o = pushes;

  // Route each eviction to its lane. The pushes of one step land on consecutive entries, at
  // most one per lane, so an entry only has to choose between nothing and its lane.
  always_comb begin
    evict_lane_data = '0;
    for (int unsigned lane = 0; lane < EvictLanes; lane++) begin
      for (int unsigned report = 0; report < FlowBucketSlots; report++) begin
        if (evict_flag[report] && evict_lane[report] == lane_idx_t'(lane)) begin
          evict_lane_data[lane] = evict_lane_data[lane] | evict_report[report];
        end
      end
    end
  end

  // Write the entries from the tail on, one per push
  for (genvar entry = 0; entry < FlowEvictDepth; entry++) begin : g_evict
    evict_idx_t      offset;
    logic            evict_clk;
    kac_flow_evict_t evict_entry_q;

    assign offset = evict_idx_t'(entry) - evict_tail_q;

    kac_clkgate u_evict_gate (
        .clk_i(clk_i),
        .en_i (offset < pushes),
        .clk_o(evict_clk)
    );

    always_ff @(posedge evict_clk) begin
      evict_entry_q <= evict_lane_data[entry%EvictLanes];
    end

    assign evict_q[entry] = evict_entry_q;
  end

  // Move the eviction pointers and level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_head_q  <= '0;
      evict_tail_q  <= '0;
      evict_level_q <= '0;
    end else begin
      evict_head_q  <= evict_head_q + evict_idx_t'(evict_pop_i);
      evict_tail_q  <= evict_tail_q + evict_idx_t'(pushes);
      evict_level_q <= evict_level_q + evict_count_t'(pushes) - evict_count_t'(evict_pop_i);
    end
  end

  assign evict_valid_o = evict_level_q != '0;
  assign evict_o = evict_q[evict_head_q];
  assign evict_level_o = evict_level_q;

  `KAC_STATIC_ASSERT(buckets_power_of_two, (Buckets & (Buckets - 1)) == 0)
  `KAC_STATIC_ASSERT(buckets_range, Buckets >= 4 && Buckets <= FlowBucketsFull)
  `KAC_STATIC_ASSERT(refresh_depth_power_of_two, FlowRefreshDepth == 2 ** RefreshIdxW)
  `KAC_STATIC_ASSERT(evict_depth_power_of_two, FlowEvictDepth == 2 ** EvictIdxW)
  `KAC_STATIC_ASSERT(step_fits_queue, FlowEvictRoom <= FlowEvictDepth && FlowEvictRoom < 2 ** PushW)
  `KAC_STATIC_ASSERT(evict_lanes_fit,
                     EvictLanes == 2 ** LaneIdxW && FlowEvictDepth % EvictLanes == 0)

`ifndef SYNTHESIS
  // Held entries run from the head for the count, and the pointers agree with the counts
  logic         refresh_shape_ok;
  refresh_idx_t refresh_offset;
  refresh_idx_t refresh_span;
  evict_idx_t   evict_span;

  always_comb begin
    refresh_shape_ok = 1'b1;
    refresh_offset   = '0;
    for (int unsigned entry = 0; entry < FlowRefreshDepth; entry++) begin
      refresh_offset = refresh_idx_t'(entry) - refresh_head_q;
      if (refresh_held_q[entry] != (kac_flow_qcount_t'(refresh_offset) < refresh_count_q)) begin
        refresh_shape_ok = 1'b0;
      end
    end
  end

  assign refresh_span = refresh_tail_q - refresh_head_q;
  assign evict_span   = evict_tail_q - evict_head_q;

  // Count the cycles since the last take, while aging stays on with one period
  logic [TimerW-1:0] since_take_q;
  logic [TimerW-1:0] period_q;
  logic              period_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_take_q  <= '0;
      period_q      <= '0;
      period_held_q <= 1'b0;
    end else begin
      period_q <= age_cfg_i.period;
      if (step_take_i) begin
        since_take_q  <= TimerW'(1);
        period_held_q <= enabled;
      end else begin
        since_take_q  <= since_take_q + TimerW'(since_take_q != '1);
        period_held_q <= period_held_q && enabled && age_cfg_i.period == period_q;
      end
    end
  end

  // Remember the entry that each eviction of a step must reach
  logic            [FlowBucketSlots-1:0] landed_flag_q;
  evict_idx_t      [FlowBucketSlots-1:0] landed_entry_q;
  kac_flow_evict_t [FlowBucketSlots-1:0] landed_report_q;
  logic                                  evict_landed_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_flag_q <= '0;
    end else begin
      landed_flag_q <= evict_flag;
    end
  end

  always_ff @(posedge clk_i) begin
    evict_idx_t entry;
    entry = evict_tail_q;
    for (int unsigned report = 0; report < FlowBucketSlots; report++) begin
      landed_entry_q[report]  <= entry;
      landed_report_q[report] <= evict_report[report];
      entry = entry + evict_idx_t'(evict_flag[report]);
    end
  end

  always_comb begin
    evict_landed_ok = 1'b1;
    for (int unsigned report = 0; report < FlowBucketSlots; report++) begin
      if (landed_flag_q[report] && evict_q[landed_entry_q[report]] != landed_report_q[report]) begin
        evict_landed_ok = 1'b0;
      end
    end
  end

  // Count the reports routed to each lane
  logic evict_lanes_ok;

  always_comb begin
    int unsigned lane_reports;
    evict_lanes_ok = 1'b1;
    for (int unsigned lane = 0; lane < EvictLanes; lane++) begin
      lane_reports = 0;
      for (int unsigned report = 0; report < FlowBucketSlots; report++) begin
        if (evict_flag[report] && evict_lane[report] == lane_idx_t'(lane)) begin
          lane_reports++;
        end
      end
      if (lane_reports > 1) begin
        evict_lanes_ok = 1'b0;
      end
    end
  end
`endif

  // Refresh queue
  `KAC_ASSERT(refresh_no_overflow, refresh_post_valid_i |-> 32'(refresh_count_q) < FlowRefreshDepth)
  `KAC_ASSERT(refresh_no_underflow, refresh_pop_i |-> refresh_valid_o)
  `KAC_ASSERT(refresh_count_range, 32'(refresh_count_q) <= FlowRefreshDepth)
  `KAC_ASSERT(refresh_shape, refresh_shape_ok)
  `KAC_ASSERT(refresh_pointers, refresh_idx_t'(refresh_count_q) == refresh_span)
  `KAC_ASSERT_KNOWN(refresh_valid_known, refresh_valid_o)

  // Eviction queue
  `KAC_ASSERT(evict_no_overflow,
              32'(evict_level_q) + 32'(pushes) <= FlowEvictDepth + 32'(evict_pop_i))
  `KAC_ASSERT(evict_no_underflow, evict_pop_i |-> evict_valid_o)
  `KAC_ASSERT(evict_level_range, 32'(evict_level_q) <= FlowEvictDepth)
  `KAC_ASSERT(evict_pointers, evict_idx_t'(evict_level_q) == evict_span)
  `KAC_ASSERT(evict_lane_alone, evict_lanes_ok)
  `KAC_ASSERT(evict_landed, evict_landed_ok)
  `KAC_ASSERT_KNOWN(evict_valid_known, evict_valid_o)

  // Steps
  `KAC_ASSERT(step_req_room, step_req_o |-> 32'(evict_level_q) <= FlowEvictDepth - FlowEvictRoom)
  `KAC_ASSERT(step_take_room, step_take_i |-> 32'(evict_level_q) <= FlowEvictDepth - FlowEvictRoom)
  `KAC_ASSERT(step_take_alone, step_take_i |-> take_q == '0)
  `KAC_ASSERT(step_eval_after_take, step_eval_i |-> take_q[1])
  `KAC_ASSERT(step_take_then_eval, take_q[1] |-> step_eval_i)
  `KAC_ASSERT(step_pushes_bound, 32'(pushes) <= FlowEvictRoom)
  `KAC_ASSERT(step_index_range, 32'(index_q) < Buckets)
  `KAC_ASSERT(step_req_enabled, step_req_o |-> enabled)
  `KAC_ASSERT(step_req_period, step_req_o && $stable(age_cfg_i.period)
                               |-> timer_q > age_cfg_i.period || timer_q == '1)
  `KAC_ASSERT(
      step_take_spacing,
      step_take_i && period_held_q && age_cfg_i.period == period_q |-> since_take_q >= period_q)
  `KAC_ASSERT_KNOWN(step_req_known, step_req_o)

  `KAC_COVER(refresh_full, 32'(refresh_count_q) == FlowRefreshDepth)
  `KAC_COVER(refresh_push_pop, refresh_post_valid_i && refresh_pop_i)
  `KAC_COVER(step_hit_posted,
             step_eval_i && refresh_post_valid_i && refresh_post_i.bucket == step_bucket_q)
  `KAC_COVER(step_hit_queued, step_eval_i && step_hit != '0 && !refresh_post_valid_i)
  `KAC_COVER(step_evicts_eight, step_eval_i && 32'(pushes) == FlowBucketSlots)
  `KAC_COVER(step_waits_for_room, due_q && !step_room)
  `KAC_COVER(step_index_wrap, step_take_i && index_q == IndexMask)
  `KAC_COVER(step_on_time, step_take_i && period_held_q && since_take_q == period_q)
  `KAC_COVER(evict_full, 32'(evict_level_q) == FlowEvictDepth)
  `KAC_COVER(evict_push_pop, pushes != '0 && evict_pop_i)

`ifdef FORMAL
  // These use the checking logic above, so the prover reads the file without SYNTHESIS
  always_comb begin
    if (rst_ni) begin
      assert (!refresh_post_valid_i || (32'(refresh_count_q) < FlowRefreshDepth));
      assert (!refresh_pop_i || refresh_valid_o);
      assert (32'(refresh_count_q) <= FlowRefreshDepth);
      assert (refresh_shape_ok);
      assert (refresh_idx_t'(refresh_count_q) == refresh_span);

      // Eviction queue
      assert (32'(evict_level_q) + 32'(pushes) <= FlowEvictDepth + 32'(evict_pop_i));
      assert (!evict_pop_i || evict_valid_o);
      assert (32'(evict_level_q) <= FlowEvictDepth);
      assert (evict_idx_t'(evict_level_q) == evict_span);

      // Steps
      assert (!step_req_o || (32'(evict_level_q) <= FlowEvictDepth - FlowEvictRoom));
      assert (!step_eval_i || take_q[1]);
      assert (!step_take_i || take_q == '0);
      assert (32'(index_q) < Buckets);
    end
  end
`endif

endmodule
