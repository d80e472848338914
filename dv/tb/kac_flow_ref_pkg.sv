// Flow table reference model

package kac_flow_ref_pkg;

  import kac_pkg::*;
  import kac_flow_pkg::*;

  typedef logic [KeyW-1:0] ref_key_t;
  typedef logic [TableW+KeyW-1:0] ref_index_t;

  // Installed flow. The touch cycles bound the last event that cleared its age.
  typedef struct {
    logic [ActionW-1:0] action;
    logic [FlowIdW-1:0] flow_id;
    bit                 static_flow;
    bit                 bad;
    longint             touch_lo;
    longint             touch_hi;
    longint             busy_mark;
  } ref_flow_t;

  typedef struct {
    bit                 ipv6;
    logic [ActionW-1:0] default_action;
  } ref_table_t;

  // One answer that a lookup may return
  typedef struct packed {
    logic               hit;
    logic [ActionW-1:0] action;
    logic [FlowIdW-1:0] flow_id;
  } ref_answer_t;

  // Slot as returned by READ or SEARCH, or decoded from a RAM word
  typedef struct {
    kac_table_t         table_id;
    logic               static_flow;
    logic [2:0]         age;
    logic               age_parity;
    logic [2:0]         valid_copies;
    logic               valid;
    logic               clean;
    logic [10:0]        body_parity;
    logic [FlowIdW-1:0] flow_id;
    logic [ActionW-1:0] action;
    ref_key_t           key;
  } ref_slot_t;

  typedef struct {
    logic [1:0]        resp;
    kac_flow_outcome_e outcome;
    bit                bad_slot;
    int                moves;
    kac_flow_cmd_e     code;
    bit                pos_valid;
    kac_flow_pos_t     pos;
    longint            cycles;
    ref_slot_t         slot;
  } cmd_result_t;

  // Eviction report that the model expects before it can match the flow
  typedef struct {
    int                 table_id;
    logic [FlowIdW-1:0] flow_id;
  } ref_report_t;

  localparam int unsigned RefSlotW = 350;
  localparam int unsigned RefBodyW = 332;
  localparam int unsigned RefValidLsb = 347;
  localparam int unsigned RefAgeParityBit = 346;
  localparam int unsigned RefAgeLsb = 343;
  localparam int unsigned RefParityLsb = 332;
  localparam int unsigned RefStaticBit = 331;
  localparam int unsigned RefTableLsb = 328;
  localparam int unsigned RefActionLsb = 312;
  localparam int unsigned RefFlowIdLsb = 296;

  //--------------------------------------------------------------------------
  // State

  int unsigned ref_buckets = FlowBucketsFull;
  ref_flow_t ref_flows[ref_index_t];
  ref_table_t ref_tables[FlowTables];
  int ref_kick_bound;
  bit ref_age_enable;
  int ref_age_limit;
  longint ref_age_period;

  // Aging history. The floors are the smallest settings ever in force, the epoch is the last
  // settings change, and the busy total counts the cycles that commands held up steps.
  int ref_limit_floor;
  longint ref_period_floor;
  longint ref_age_epoch;
  longint ref_age_epoch_busy;
  longint ref_age_on_last;
  bit ref_age_ever_on;
  longint ref_move_last;
  longint ref_move_busy;
  longint ref_busy_total;
  longint ref_step_slack;

  ref_report_t ref_unreported[$];

  // Event counts that the counters must show
  longint ref_cnt_lookups;
  longint ref_cnt_hits;
  longint ref_cnt_parity;
  longint ref_cnt_insertions;
  longint ref_cnt_failed;
  longint ref_cnt_deletions;
  longint ref_cnt_evictions;
  longint ref_cnt_scrubs;

  //--------------------------------------------------------------------------
  // Settings and reset

  function automatic void ref_reset(longint now);
    ref_flows.delete();
    foreach (ref_tables[t]) begin
      ref_tables[t].ipv6 = 1'b0;
      ref_tables[t].default_action = '0;
    end
    ref_kick_bound = FlowKickDefault;
    ref_age_enable = 1'b0;
    ref_age_limit = FlowAgeLimitDefault;
    ref_age_period = FlowAgePeriodDefault;
    ref_limit_floor = ref_age_limit;
    ref_period_floor = ref_age_period;
    ref_age_epoch = now;
    ref_age_epoch_busy = 0;
    ref_age_on_last = -1;
    ref_age_ever_on = 1'b0;
    ref_move_last = -1;
    ref_move_busy = 0;
    ref_busy_total = 0;
    ref_unreported.delete();
    ref_cnt_lookups = 0;
    ref_cnt_hits = 0;
    ref_cnt_parity = 0;
    ref_cnt_insertions = 0;
    ref_cnt_failed = 0;
    ref_cnt_deletions = 0;
    ref_cnt_evictions = 0;
    ref_cnt_scrubs = 0;
  endfunction

  // Store aging settings as the block does
  function automatic void ref_set_aging(bit enable, int limit, longint now);
    if (limit == 0) limit = 1;
    ref_age_tick(now);
    ref_age_enable = enable;
    ref_age_limit  = limit;
    if (limit < ref_limit_floor) ref_limit_floor = limit;
    ref_age_epoch = now;
    ref_age_epoch_busy = ref_busy_total;
    ref_age_tick(now);
  endfunction

  function automatic void ref_set_period(longint period, longint now);
    if (period < FlowAgePeriodMin) period = FlowAgePeriodMin;
    ref_age_tick(now);
    ref_age_period = period;
    if (period < ref_period_floor) ref_period_floor = period;
    ref_age_epoch = now;
    ref_age_epoch_busy = ref_busy_total;
  endfunction

  // Note aging on at this cycle
  function automatic void ref_age_tick(longint now);
    if (ref_age_enable) begin
      ref_age_on_last = now;
      ref_age_ever_on = 1'b1;
    end
  endfunction

  //--------------------------------------------------------------------------
  // Keys and hash

  function automatic ref_key_t ref_mask_key(bit ipv6, ref_key_t key);
    ref_key_t masked;
    masked = key;
    if (!ipv6) begin
      masked[295:200] = '0;
      masked[167:72]  = '0;
    end
    return masked;
  endfunction

  function automatic ref_key_t ref_masked(int table_id, ref_key_t key);
    return ref_mask_key(ref_tables[table_id].ipv6, key);
  endfunction

  function automatic ref_index_t ref_index(int table_id, ref_key_t masked);
    return {TableW'(table_id), masked};
  endfunction

  function automatic int ref_index_table(ref_index_t index);
    return int'(index[TableW+KeyW-1:KeyW]);
  endfunction

  function automatic ref_key_t ref_index_key(ref_index_t index);
    return index[KeyW-1:0];
  endfunction

  // Hash the table byte and key bytes, most significant first
  function automatic logic [31:0] ref_crc(int table_id, ref_key_t masked);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    crc = kac_crc_pkg::crc_byte(crc, {5'b0, 3'(table_id)});
    for (int byte_index = KeyW / 8 - 1; byte_index >= 0; byte_index--) begin
      crc = kac_crc_pkg::crc_byte(crc, masked[8*byte_index+:8]);
    end
    return ~crc;
  endfunction

  function automatic void ref_bucket_pair(int table_id, ref_key_t masked, output int bucket0,
                                          output int bucket1);
    logic [31:0] crc;
    int bits;
    crc = ref_crc(table_id, masked);
    bits = $clog2(ref_buckets);
    bucket0 = int'(crc & (ref_buckets - 1));
    bucket1 = int'(crc >> (32 - bits));
  endfunction

  //--------------------------------------------------------------------------
  // Slots

  function automatic logic [10:0] ref_body_parity(logic [RefBodyW-1:0] body);
    logic [10:0] parity;
    for (int slice = 0; slice < 10; slice++) parity[slice] = ^body[32*slice+:32];
    parity[10] = ^body[331:320];
    return parity;
  endfunction

  function automatic ref_slot_t ref_decode(logic [RefSlotW-1:0] bits);
    ref_slot_t slot;
    slot.valid_copies = bits[RefValidLsb+:3];
    slot.valid = (slot.valid_copies[0] & slot.valid_copies[1]) |
        (slot.valid_copies[0] & slot.valid_copies[2]) |
        (slot.valid_copies[1] & slot.valid_copies[2]);
    slot.age_parity = bits[RefAgeParityBit];
    slot.age = bits[RefAgeLsb+:3];
    slot.body_parity = bits[RefParityLsb+:11];
    slot.static_flow = bits[RefStaticBit];
    slot.table_id = bits[RefTableLsb+:3];
    slot.action = bits[RefActionLsb+:16];
    slot.flow_id = bits[RefFlowIdLsb+:16];
    slot.key = bits[KeyW-1:0];
    slot.clean = slot.valid && ref_body_parity(bits[RefBodyW-1:0]) == slot.body_parity &&
        (^slot.age) == slot.age_parity;
    return slot;
  endfunction

  // Check every field zero
  function automatic bit ref_slot_zero(ref_slot_t slot);
    return slot.valid_copies == 0 && slot.age_parity == 0 && slot.age == 0 &&
        slot.body_parity == 0 && slot.static_flow == 0 && slot.table_id == 0 &&
        slot.action == 0 && slot.flow_id == 0 && slot.key == 0;
  endfunction

  //--------------------------------------------------------------------------
  // Flows

  function automatic int ref_count();
    return ref_flows.size();
  endfunction

  function automatic bit ref_has(int table_id, ref_key_t key);
    return ref_flows.exists(ref_index(table_id, ref_masked(table_id, key)));
  endfunction

  function automatic void ref_add(ref_index_t index, logic [ActionW-1:0] action,
                                  logic [FlowIdW-1:0] flow_id, bit static_flow, longint touch_lo,
                                  longint touch_hi);
    ref_flow_t flow;
    flow.action = action;
    flow.flow_id = flow_id;
    flow.static_flow = static_flow;
    flow.bad = 1'b0;
    flow.touch_lo = touch_lo;
    flow.touch_hi = touch_hi;
    flow.busy_mark = ref_busy_total;
    ref_flows[index] = flow;
  endfunction

  function automatic void ref_touch(ref_index_t index, longint touch_lo, longint touch_hi);
    if (!ref_flows.exists(index)) return;
    if (touch_lo > ref_flows[index].touch_lo) ref_flows[index].touch_lo = touch_lo;
    if (touch_hi > ref_flows[index].touch_hi) begin
      ref_flows[index].touch_hi  = touch_hi;
      ref_flows[index].busy_mark = ref_busy_total;
    end
  endfunction

  // Remove the flows of a table or all
  function automatic void ref_flush(int table_id, bit all_tables);
    ref_index_t doomed[$];
    foreach (ref_flows[index]) begin
      if (all_tables || ref_index_table(index) == table_id) doomed.push_back(index);
    end
    foreach (doomed[idx]) ref_flows.delete(doomed[idx]);
  endfunction

  function automatic ref_answer_t ref_miss(int table_id);
    ref_answer_t answer;
    answer.hit = 1'b0;
    answer.action = ref_tables[table_id].default_action;
    answer.flow_id = '0;
    return answer;
  endfunction

  function automatic ref_answer_t ref_hit(ref_flow_t flow);
    ref_answer_t answer;
    answer.hit = 1'b1;
    answer.action = flow.action;
    answer.flow_id = flow.flow_id;
    return answer;
  endfunction

  // Look up an index now
  function automatic ref_answer_t ref_answer(ref_index_t index, int table_id);
    if (ref_flows.exists(index) && !ref_flows[index].bad) return ref_hit(ref_flows[index]);
    return ref_miss(table_id);
  endfunction

  //--------------------------------------------------------------------------
  // Aging windows

  // Bound one sweep's cycles
  function automatic longint ref_sweep_max();
    return longint'(ref_buckets) * (ref_age_period + ref_step_slack);
  endfunction

  // Find the earliest eviction cycle
  function automatic longint ref_earliest_eviction(ref_flow_t flow);
    longint limit, period;
    if (flow.touch_lo >= ref_age_epoch) begin
      limit  = ref_age_limit;
      period = ref_age_period;
    end else begin
      limit  = ref_limit_floor;
      period = ref_period_floor;
    end
    return flow.touch_lo + (limit - 1) * longint'(ref_buckets) * period;
  endfunction

  // Check whether aging may have taken it
  function automatic bit ref_evictable(ref_flow_t flow, longint now);
    ref_age_tick(now);
    if (flow.static_flow || !ref_age_ever_on) return 1'b0;
    if (ref_age_on_last < flow.touch_lo) return 1'b0;
    return now >= ref_earliest_eviction(flow);
  endfunction

  // Find the latest eviction cycle, -1 with aging off
  function automatic longint ref_deadline(ref_flow_t flow);
    longint base, busy_mark;
    if (!ref_age_enable || flow.static_flow) return -1;
    base = flow.touch_hi;
    busy_mark = flow.busy_mark;
    if (ref_move_last > base) begin
      base = ref_move_last;
      busy_mark = ref_move_busy;
    end
    if (ref_age_epoch > base) begin
      base = ref_age_epoch;
      busy_mark = ref_age_epoch_busy;
    end
    return base + longint'(ref_age_limit) * ref_sweep_max() + (ref_busy_total - busy_mark);
  endfunction

  // Match and remove a reported flow
  function automatic bit ref_take_report(int table_id, logic [FlowIdW-1:0] flow_id, longint now,
                                         output string reason);
    ref_index_t best;
    bit found;
    reason = "";
    foreach (ref_unreported[idx]) begin
      if (ref_unreported[idx].table_id == table_id && ref_unreported[idx].flow_id == flow_id) begin
        ref_unreported.delete(idx);
        return 1'b1;
      end
    end
    found = 1'b0;
    foreach (ref_flows[index]) begin
      if (ref_index_table(index) != table_id || ref_flows[index].flow_id != flow_id) continue;
      if (ref_flows[index].bad) continue;
      if (!ref_evictable(ref_flows[index], now)) begin
        if (reason == "")
          reason = $sformatf(
              "flow of the table is static or was hit too recently (static %0d, last hit %0d to %0d, earliest eviction %0d)",
              ref_flows[index].static_flow,
              ref_flows[index].touch_lo,
              ref_flows[index].touch_hi,
              ref_earliest_eviction(
                  ref_flows[index]
              )
          );
        continue;
      end
      if (!found || ref_flows[index].touch_hi < ref_flows[best].touch_hi) best = index;
      found = 1'b1;
    end
    if (!found) begin
      if (reason == "") reason = "no installed flow has this table and flow ID";
      return 1'b0;
    end
    ref_flows.delete(best);
    return 1'b1;
  endfunction

  // Expect the report of a flow a command found gone
  function automatic void ref_lost_to_aging(ref_index_t index);
    ref_report_t report;
    report.table_id = ref_index_table(index);
    report.flow_id  = ref_flows[index].flow_id;
    ref_unreported.push_back(report);
    ref_flows.delete(index);
  endfunction

endpackage
