// Flow table update engine

`include "kac_assert.svh"

module kac_flow_upd
  import kac_pkg::*;
  import kac_flow_pkg::*;
#(
    parameter int unsigned Buckets = FlowBucketsFull
) (
    input logic clk_i,
    input logic rst_ni,

    // Settings
    input kac_flow_cfg_t  cfg_i,
    input kac_flow_kick_t kick_bound_i,

    // Commands
    input  logic             cmd_valid_i,
    output logic             cmd_ready_o,
    input  kac_flow_cmd_t    cmd_i,
    output logic             cmd_done_o,
    output kac_flow_status_t cmd_status_o,
    output logic             init_done_o,

    // Occupancy and counter events
    output kac_flow_occ_t       occupancy_o,
    output kac_flow_upd_count_t count_o,
    output logic                scrub_valid_o,
    output kac_flow_pos_t       scrub_pos_o,

    // Flow memory
    output kac_flow_upd_req_t                    req_o,
    input  logic                                 gnt_i,
    output kac_flow_lookup_t                     key_o,
    input  kac_flow_data_t                       data_i,
    input  kac_flow_word_t        [FlowWays-1:0] rdata_i,
    input  kac_flow_pair_status_t                status_i,

    // Refreshes
    input  logic          refresh_valid_i,
    input  kac_flow_pos_t refresh_i,
    output logic          refresh_pop_o,

    // Aging steps
    input  logic               step_req_i,
    input  kac_flow_bucket_t   step_index_i,
    output logic               step_take_o,
    output logic               step_eval_o,
    output kac_flow_age_pair_t step_slots_o,
    input  kac_flow_age_ops_t  step_ops_i
);

  localparam int unsigned BucketBits = $clog2(Buckets);
  localparam logic [CrcW-1:0] LowMask = ~({CrcW{1'b1}} << BucketBits);
  localparam logic [CrcW-1:0] HighMask = ~({CrcW{1'b1}} >> BucketBits);
  localparam kac_flow_bucket_t LastBucket = kac_flow_bucket_t'(Buckets - 1);
  localparam int unsigned PathDepth = FlowKickMax + 1;
  localparam int unsigned EventW = 4;

  // Galois LFSR, x^16 + x^14 + x^13 + x^11 + 1, never zero
  localparam int unsigned LfsrW = 16;
  localparam logic [LfsrW-1:0] LfsrTaps = 16'hB400;
  localparam logic [LfsrW-1:0] LfsrSeed = 16'h0001;

  typedef enum logic [3:0] {
    StReset,
    StInit,
    StIdle,
    StHash,
    StRead,
    StData,
    StModify,
    StWrite,
    StPick
  } state_e;

  typedef enum logic [1:0] {
    OpRefresh,
    OpStep,
    OpCommand
  } op_e;

  typedef enum logic [1:0] {
    PhaseFirst,
    PhaseSearch,
    PhaseMove
  } phase_e;

  // What the modify cycle writes into a slot
  typedef enum logic [2:0] {
    SlotKeep,
    SlotClear,
    SlotAge,
    SlotNew,
    SlotMove,
    SlotPlace,
    SlotHold
  } slot_plan_e;

  // One access of the engine. The way and slot name the slot that a refresh, READ, INVALIDATE
  // or move targets, and a move copies source_slot of the other way.
  typedef struct packed {
    op_e                 op;
    logic                lock;
    logic [FlowWays-1:0] read_ways;
    logic [FlowWays-1:0] write_ways;
    kac_flow_pair_t      bucket;
    logic                way;
    kac_flow_slot_idx_t  slot;
    kac_flow_slot_idx_t  source_slot;
  } access_t;

  typedef logic [FlowKickW-1:0] path_idx_t;
  typedef kac_flow_pos_t [PathDepth-1:0] path_t;
  typedef logic [EventW-1:0] event_count_t;
  typedef logic [FlowSlotIdxW:0] free_count_t;
  typedef free_count_t [FlowWays-1:0] free_counts_t;
  typedef logic [LfsrW-1:0] lfsr_t;
  typedef logic [CrcW-1:0] crc_t;
  typedef kac_flow_word_t [FlowWays-1:0] pair_words_t;
  typedef logic [FlowSlots-1:0] slot_mask_t;
  typedef logic [FlowMovesW-1:0] moves_t;
  typedef logic [FlowWays-1:0][FlowSlots-1:0] slot_flags_t;
  typedef slot_plan_e [FlowWays-1:0][FlowSlots-1:0] slot_plans_t;
  typedef kac_flow_age_t [FlowWays-1:0][FlowSlots-1:0] slot_ages_t;

  function automatic logic [FlowWays-1:0] way_mask(logic way);
    return FlowWays'(1) << way;
  endfunction

  function automatic slot_plans_t clear_all();
    slot_plans_t plans;
    for (int unsigned way = 0; way < FlowWays; way++) begin
      for (int unsigned slot = 0; slot < FlowSlots; slot++) begin
        plans[way][slot] = SlotClear;
      end
    end
    return plans;
  endfunction

  // Sequencer
  state_e                state_q;
  state_e                state_d;
  access_t               acc_q;
  access_t               next_access;
  access_t               refresh_access;
  access_t               step_access;
  access_t               command_access;
  logic                  decide;
  logic                  other_work;
  logic                  refresh_go;
  logic                  command_go;
  logic                  take_go;
  logic                  step_go;
  logic                  access_go;
  logic                  last_refresh_q;
  lfsr_t                 lfsr_q;

  // Init sweep
  kac_flow_bucket_t      init_q;
  logic                  init_done_q;

  // Command
  logic                  command_active_q;
  phase_e                phase_q;
  kac_flow_cmd_e         code_q;
  logic                  static_q;
  kac_action_t           action_q;
  kac_flow_id_t          flow_id_q;
  kac_flow_pos_t         cmd_pos_q;
  kac_flow_lookup_t      key_q;
  kac_flow_kick_t        kick_q;
  kac_flow_bucket_t      flush_q;
  kac_key_t              take_key;
  kac_flow_body_t        new_body;

  // Hash
  kac_flow_msg_t         msg_q;
  crc_t                  crc;
  kac_flow_pair_t        crc_pair;
  kac_flow_pair_t        hash_q;
  kac_flow_pair_t        command_pair;

  // Cuckoo path, the victims in order and then the free slot at the end
  path_t                 path_q;
  path_idx_t             len_q;
  path_idx_t             move_q;
  kac_flow_pos_t         move_source;
  kac_flow_pos_t         move_dest;
  logic                  chain_held;
  logic                  search_way_q;
  kac_flow_bucket_t      search_bucket;
  logic                  pick_pending_q;

  // Words read, as registered in the data cycle
  pair_words_t           word_q;
  kac_flow_pair_status_t status_q;
  slot_flags_t           slot_valid;
  slot_flags_t           slot_clean;
  slot_flags_t           slot_bad;
  slot_flags_t           slot_free;

  // Slot search of the modify cycle
  logic                  hit_found;
  logic                  hit_way;
  kac_flow_slot_idx_t    hit_slot;
  free_counts_t          free_count;
  logic                  insert_room;
  logic                  insert_way;
  kac_flow_slot_idx_t    insert_slot;

  // New words
  slot_plans_t           plan;
  slot_ages_t            plan_age;
  slot_plans_t           plan_q;
  slot_ages_t            plan_age_q;
  pair_words_t           new_word;
  logic                  select_way;
  kac_flow_slot_idx_t    select_slot;
  kac_flow_slot_t        selected;
  logic                  source_valid;
  logic                  source_clean;
  slot_flags_t           drop;
  slot_flags_t           scrub;
  event_count_t          drop_count;
  event_count_t          scrub_count;
  event_count_t          evict_count;
  logic                  scrub_found;
  kac_flow_pos_t         scrub_pos;

  // Victim pick
  logic                  pick;
  slot_mask_t            on_path;
  logic                  pick_free;
  kac_flow_slot_idx_t    free_slot;
  logic                  victim_found;
  kac_flow_slot_idx_t    victim_slot;
  kac_table_t            victim_table;
  kac_key_t              victim_key;
  kac_flow_pos_t         pick_pos;

  // Command evaluation
  logic                  modify;
  logic                  command_modify;
  logic                  flushing;
  logic                  finish;
  kac_flow_outcome_e     outcome;
  kac_flow_pos_t         result_pos;
  logic                  start_search;
  logic                  path_push;
  logic                  path_complete;
  logic                  inserted;
  logic                  deleted;
  logic                  failed;
  logic                  bad_met;

  // Results
  kac_flow_occ_t         occupancy_q;
  kac_flow_upd_count_t   count_q;
  logic                  scrub_valid_q;
  kac_flow_pos_t         scrub_pos_q;
  logic                  cmd_done_q;
  kac_flow_outcome_e     outcome_q;
  logic                  bad_q;
  moves_t                moves_q;
  kac_flow_pos_t         pos_q;
  logic                  slot_clean_q;

  // Choose the next access where one may start. A refresh goes first, except that after a
  // refresh any waiting command or step goes next.
  assign decide = (state_q == StIdle) || (state_q == StHash)
      || (state_q == StWrite && !pick_pending_q);
  assign other_work = command_active_q || cmd_valid_i || step_req_i;
  assign refresh_go = decide && refresh_valid_i && !(last_refresh_q && other_work);
  assign command_go = decide && !refresh_go && command_active_q;
  assign take_go = decide && !refresh_go && !command_active_q && cmd_valid_i;
  assign step_go = decide && !refresh_go && !command_active_q && !cmd_valid_i && step_req_i;
  assign access_go = refresh_go || command_go || step_go;

  assign cmd_ready_o = decide && !refresh_go && !command_active_q;
  assign refresh_pop_o = refresh_go;

  // Refresh one slot
  always_comb begin
    refresh_access = '0;
    refresh_access.op = OpRefresh;
    refresh_access.lock = 1'b1;
    refresh_access.read_ways = way_mask(refresh_i.way);
    refresh_access.write_ways = way_mask(refresh_i.way);
    refresh_access.bucket = {refresh_i.bucket, refresh_i.bucket};
    refresh_access.way = refresh_i.way;
    refresh_access.slot = refresh_i.slot;
  end

  // Step both ways at the scan index
  always_comb begin
    step_access = '0;
    step_access.op = OpStep;
    step_access.lock = 1'b1;
    step_access.read_ways = '1;
    step_access.write_ways = '1;
    step_access.bucket = {step_index_i, step_index_i};
  end

  // Form the running command's next access. The hash state decides in the cycle that registers
  // the CRC, so it takes the bucket pair straight from the CRC.
  assign command_pair = (state_q == StHash) ? crc_pair : hash_q;
  assign move_source = path_q[move_q-path_idx_t'(1)];
  assign move_dest = path_q[move_q];
  assign chain_held = command_active_q && (phase_q == PhaseMove) && (move_q < len_q);

  always_comb begin
    command_access = '0;
    command_access.op = OpCommand;
    command_access.lock = 1'b1;
    command_access.read_ways = '1;
    command_access.write_ways = '1;
    command_access.bucket = command_pair;
    command_access.way = cmd_pos_q.way;
    command_access.slot = cmd_pos_q.slot;
    unique case (phase_q)
      PhaseFirst: begin
        unique case (code_q)
          CmdInsert, CmdDelete: ;
          CmdSearch: begin
            command_access.lock = 1'b0;
            command_access.write_ways = '0;
          end
          CmdRead: begin
            command_access.lock = 1'b0;
            command_access.read_ways = way_mask(cmd_pos_q.way);
            command_access.write_ways = '0;
            command_access.bucket = {cmd_pos_q.bucket, cmd_pos_q.bucket};
          end
          CmdInvalidate: begin
            command_access.read_ways = way_mask(cmd_pos_q.way);
            command_access.write_ways = way_mask(cmd_pos_q.way);
            command_access.bucket = {cmd_pos_q.bucket, cmd_pos_q.bucket};
          end
          default: begin
            command_access.bucket = {flush_q, flush_q};
          end
        endcase
      end
      PhaseSearch: begin
        command_access.lock = 1'b0;
        command_access.read_ways = way_mask(search_way_q);
        command_access.write_ways = '0;
        command_access.way = search_way_q;
      end
      default: begin
        // Read the destination and the victim's current bucket, write the destination only
        command_access.way = move_dest.way;
        command_access.slot = move_dest.slot;
        command_access.write_ways = way_mask(move_dest.way);
        command_access.bucket[move_dest.way] = move_dest.bucket;
        if (move_q != '0) begin
          command_access.bucket[!move_dest.way] = move_source.bucket;
          command_access.source_slot = move_source.slot;
        end else begin
          command_access.read_ways = way_mask(move_dest.way);
        end
      end
    endcase
  end

  always_comb begin
    if (refresh_go) begin
      next_access = refresh_access;
    end else if (step_go) begin
      next_access = step_access;
    end else begin
      next_access = command_access;
    end
  end

  // Mask the command key with its table's key type
  assign take_key = flow_mask_key(cmd_i.key, cfg_i[cmd_i.table_id].key_type);

  // Hash the command key or the victim
  kac_crc32 #(
      .MsgBytes(FlowMsgBytes),
      .OutMask (LowMask | HighMask)
  ) u_crc (
      .msg_i(msg_q),
      .crc_o(crc)
  );

  assign crc_pair = flow_buckets(crc, BucketBits);

  // Summarize the slots as read. A bad slot counts as free for INSERT, which clears it.
  always_comb begin
    for (int unsigned way = 0; way < FlowWays; way++) begin
      for (int unsigned slot = 0; slot < FlowSlots; slot++) begin
        slot_valid[way][slot] = status_q[way][slot].valid;
        slot_clean[way][slot] = status_q[way][slot].valid && status_q[way][slot].clean;
        slot_bad[way][slot]   = status_q[way][slot].valid && !status_q[way][slot].clean;
        slot_free[way][slot]  = !slot_clean[way][slot];
      end
    end
  end

  // Find the flow, way 0 slot 0 first
  always_comb begin
    hit_found = 1'b0;
    hit_way   = 1'b0;
    hit_slot  = '0;
    for (int unsigned way = 0; way < FlowWays; way++) begin
      for (int unsigned slot = 0; slot < FlowSlots; slot++) begin
        if (!hit_found && status_q[way][slot].match && slot_clean[way][slot]) begin
          hit_found = 1'b1;
          hit_way   = 1'(way);
          hit_slot  = kac_flow_slot_idx_t'(slot);
        end
      end
    end
  end

  // Pick the emptier bucket, way 0 on a tie, and its lowest free slot
  always_comb begin
    for (int unsigned way = 0; way < FlowWays; way++) begin
      free_count[way] = '0;
      for (int unsigned slot = 0; slot < FlowSlots; slot++) begin
        free_count[way] = free_count[way] + free_count_t'(slot_free[way][slot]);
      end
    end
    insert_room = (free_count[0] != '0) || (free_count[1] != '0);
    insert_way  = free_count[1] > free_count[0];
    insert_slot = '0;
    for (int slot = FlowSlots - 1; slot >= 0; slot--) begin
      if (slot_free[insert_way][slot]) begin
        insert_slot = kac_flow_slot_idx_t'(slot);
      end
    end
  end

  assign new_body.static_flow = static_q;
  assign new_body.table_id = key_q.table_id;
  assign new_body.action = action_q;
  assign new_body.flow_id = flow_id_q;
  assign new_body.key = key_q.key;

  // Plan each slot of the access in the modify cycle
  always_comb begin
    for (int unsigned way = 0; way < FlowWays; way++) begin
      for (int unsigned slot = 0; slot < FlowSlots; slot++) begin
        plan[way][slot] = SlotKeep;
      end
    end
    plan_age = '0;
    unique case (acc_q.op)
      OpRefresh: begin
        plan[acc_q.way][acc_q.slot] = SlotAge;

        // Leave the old slot of a victim that has been copied as it is, bad or not, because the
        // next move overwrites it. Scrubbing it here would count its flow out twice, once now
        // and once when its copy is scrubbed.
        if (chain_held && acc_q.way == move_dest.way
            && acc_q.bucket[acc_q.way] == move_dest.bucket) begin
          plan[move_dest.way][move_dest.slot] = SlotHold;
        end
      end
      OpStep: begin
        for (int unsigned way = 0; way < FlowWays; way++) begin
          for (int unsigned slot = 0; slot < FlowSlots; slot++) begin
            plan[way][slot] = step_ops_i[way][slot].clear ? SlotClear : SlotAge;
            plan_age[way][slot] = step_ops_i[way][slot].age;
          end
        end
      end
      default: begin
        if (phase_q == PhaseMove) begin
          plan[acc_q.way][acc_q.slot] = (move_q != '0) ? SlotMove : SlotPlace;
        end else if (phase_q == PhaseFirst) begin
          unique case (code_q)
            CmdInsert: begin
              if (hit_found) begin
                plan[hit_way][hit_slot] = SlotNew;
                plan_age[hit_way][hit_slot] = word_q[hit_way][hit_slot].age;
              end else if (insert_room) begin
                plan[insert_way][insert_slot] = SlotNew;
              end
            end
            CmdDelete: begin
              if (hit_found) begin
                plan[hit_way][hit_slot] = SlotClear;
              end
            end
            CmdInvalidate: begin
              plan[acc_q.way][acc_q.slot] = SlotClear;
            end
            CmdFlushTable: begin
              for (int unsigned way = 0; way < FlowWays; way++) begin
                for (int unsigned slot = 0; slot < FlowSlots; slot++) begin
                  if (word_q[way][slot].body.table_id == key_q.table_id) begin
                    plan[way][slot] = SlotClear;
                  end
                end
              end
            end
            CmdFlushAll: begin
              plan = clear_all();
            end
            default: ;
          endcase
        end
      end
    endcase
  end

  // Select one slot of the words read, a move's victim from the other way in the write cycle and
  // else the slot that SEARCH or READ returns. Both selects are registers, which keeps the
  // victim pick out of the write data path.
  assign select_way = (state_q == StWrite) ? !acc_q.way : pos_q.way;
  assign select_slot = (state_q == StWrite) ? acc_q.source_slot : pos_q.slot;

  assign selected = word_q[select_way][select_slot];
  assign source_valid = slot_valid[!acc_q.way][acc_q.source_slot];
  assign source_clean = slot_clean[!acc_q.way][acc_q.source_slot];

  // Find the slots that the write clears. Bad slots are cleared by every write, except the slot
  // that a move or the new flow of a chain takes over, whose old flow has already been copied.
  always_comb begin
    for (int unsigned way = 0; way < FlowWays; way++) begin
      for (int unsigned slot = 0; slot < FlowSlots; slot++) begin
        logic replaced;
        replaced = (plan[way][slot] == SlotMove) || (plan[way][slot] == SlotPlace)
            || (plan[way][slot] == SlotHold);
        drop[way][slot] = acc_q.write_ways[way] && slot_valid[way][slot] && !replaced
            && (plan[way][slot] == SlotClear || slot_bad[way][slot]);
        scrub[way][slot] = acc_q.write_ways[way] && slot_bad[way][slot] && !replaced;
      end
    end
  end

  // Keep the plan for the write. It resets to clearing every slot, which gives the zero words
  // of the init sweep.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_q     <= clear_all();
      plan_age_q <= '0;
    end else if (modify) begin
      plan_q     <= plan;
      plan_age_q <= plan_age;
    end
  end

  // Form the words in the write cycle from the words as read. A victim that a refresh scrubbed
  // after the search is gone, so its destination is written empty.
  always_comb begin
    for (int unsigned way = 0; way < FlowWays; way++) begin
      for (int unsigned slot = 0; slot < FlowSlots; slot++) begin
        kac_flow_slot_t stored;
        kac_flow_slot_t kept;

        stored = word_q[way][slot];
        kept = stored;
        kept.valid = '1;

        unique case (plan_q[way][slot])
          SlotClear: new_word[way][slot] = '0;
          SlotAge: begin
            new_word[way][slot] = slot_clean[way][slot] ?
                flow_set_age(stored, plan_age_q[way][slot]) : '0;
          end
          SlotNew:   new_word[way][slot] = flow_seal(new_body, plan_age_q[way][slot]);
          SlotMove:  new_word[way][slot] = source_valid ? flow_set_age(selected, '0) : '0;
          SlotPlace: new_word[way][slot] = flow_seal(new_body, '0);
          SlotHold:  new_word[way][slot] = kept;
          default:   new_word[way][slot] = slot_clean[way][slot] ? kept : '0;
        endcase
      end
    end
  end

  // Count the slots cleared and find the first scrub, way 0 before way 1
  always_comb begin
    drop_count  = '0;
    scrub_count = '0;
    evict_count = '0;
    scrub_found = 1'b0;
    scrub_pos   = '0;
    for (int unsigned way = 0; way < FlowWays; way++) begin
      for (int unsigned slot = 0; slot < FlowSlots; slot++) begin
        drop_count = drop_count + event_count_t'(drop[way][slot]);
        scrub_count = scrub_count + event_count_t'(scrub[way][slot]);
        evict_count = evict_count
            + event_count_t'(acc_q.op == OpStep && step_ops_i[way][slot].evict);
        if (!scrub_found && scrub[way][slot]) begin
          scrub_found = 1'b1;
          scrub_pos = '{
              way: 1'(way),
              bucket: acc_q.bucket[way],
              slot: kac_flow_slot_idx_t'(slot)
          };
        end
      end
    end
  end

  // Pick from the way-0 bucket after the first read-modify-write, then from each search read
  assign pick = (state_q == StPick) || (command_modify && phase_q == PhaseSearch);
  assign search_bucket = hash_q[search_way_q];

  // Mark the slots of the current bucket that are already on the path
  always_comb begin
    on_path = '0;
    for (int unsigned entry = 0; entry < FlowKickMax; entry++) begin
      if ((path_idx_t'(entry) < len_q) && (path_q[entry].way == search_way_q)
          && (path_q[entry].bucket == search_bucket)) begin
        on_path[path_q[entry].slot] = 1'b1;
      end
    end
  end

  // Take the lowest empty slot, or else the first clean victim off the path from the LFSR slot.
  // An empty slot on the path is skipped, because it held a victim that went bad and was
  // scrubbed by a refresh, and the chain still has to move through it.
  always_comb begin
    pick_free    = 1'b0;
    free_slot    = '0;
    victim_found = 1'b0;
    victim_slot  = '0;
    for (int slot = FlowSlots - 1; slot >= 0; slot--) begin
      if (!slot_valid[search_way_q][slot] && !on_path[slot]) begin
        pick_free = 1'b1;
        free_slot = kac_flow_slot_idx_t'(slot);
      end
    end
    for (int unsigned offset = 0; offset < FlowSlots; offset++) begin
      kac_flow_slot_idx_t slot;
      slot = lfsr_q[FlowSlotIdxW-1:0] + kac_flow_slot_idx_t'(offset);
      if (!victim_found && slot_clean[search_way_q][slot] && !on_path[slot]) begin
        victim_found = 1'b1;
        victim_slot  = slot;
      end
    end
  end

  assign victim_table = word_q[search_way_q][victim_slot].body.table_id;
  assign victim_key = word_q[search_way_q][victim_slot].body.key;

  assign pick_pos = '{
          way: search_way_q,
          bucket: search_bucket,
          slot: pick_free ? free_slot : victim_slot
      };

  assign modify = state_q == StModify;
  assign command_modify = modify && (acc_q.op == OpCommand);
  assign flushing = (phase_q == PhaseFirst)
      && ((code_q == CmdFlushTable) || (code_q == CmdFlushAll));

  // Decide the command's outcome
  always_comb begin
    finish        = 1'b0;
    outcome       = OutDone;
    result_pos    = '{way: acc_q.way, bucket: acc_q.bucket[acc_q.way], slot: acc_q.slot};
    start_search  = 1'b0;
    path_push     = 1'b0;
    path_complete = 1'b0;
    inserted      = 1'b0;
    deleted       = 1'b0;
    failed        = 1'b0;

    if (command_modify && phase_q == PhaseFirst) begin
      unique case (code_q)
        CmdInsert: begin
          if (hit_found) begin
            finish     = 1'b1;
            outcome    = OutUpdated;
            result_pos = '{way: hit_way, bucket: acc_q.bucket[hit_way], slot: hit_slot};
          end else if (insert_room) begin
            finish     = 1'b1;
            outcome    = OutInserted;
            inserted   = 1'b1;
            result_pos = '{way: insert_way, bucket: acc_q.bucket[insert_way], slot: insert_slot};
          end else begin
            start_search = 1'b1;
          end
        end
        CmdDelete, CmdSearch: begin
          finish     = 1'b1;
          outcome    = OutNotFound;
          result_pos = '{way: hit_way, bucket: acc_q.bucket[hit_way], slot: hit_slot};
          if (hit_found) begin
            outcome = (code_q == CmdDelete) ? OutDeleted : OutFound;
            deleted = code_q == CmdDelete;
          end
        end
        CmdFlushTable, CmdFlushAll: begin
          finish = flush_q == LastBucket;
        end
        default: begin
          finish = 1'b1;
        end
      endcase
    end

    // Place the new flow last, in the first victim's slot
    if (command_modify && phase_q == PhaseMove && move_q == '0) begin
      finish   = 1'b1;
      outcome  = OutInserted;
      inserted = 1'b1;
    end

    // End the search at a free slot, at the kick bound, or where no victim is left
    if (pick) begin
      if (pick_free) begin
        path_complete = 1'b1;
      end else if ((len_q < kick_q) && victim_found) begin
        path_push = 1'b1;
      end else begin
        finish  = 1'b1;
        outcome = OutFull;
        failed  = 1'b1;
      end
    end
  end

  // Report a bad slot in any word the command reads, for READ only the slot read
  always_comb begin
    bad_met = 1'b0;
    for (int unsigned way = 0; way < FlowWays; way++) begin
      for (int unsigned slot = 0; slot < FlowSlots; slot++) begin
        if (acc_q.read_ways[way] && slot_bad[way][slot]) begin
          bad_met = 1'b1;
        end
      end
    end
    if (phase_q == PhaseFirst && code_q == CmdRead) begin
      bad_met = slot_bad[acc_q.way][acc_q.slot];
    end
  end

  // Step the sequencer
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StReset: state_d = StInit;
      StInit: begin
        if (gnt_i && init_q == LastBucket) begin
          state_d = StIdle;
        end
      end
      StRead: begin
        if (gnt_i) begin
          state_d = StData;
        end
      end
      StData:  state_d = StModify;
      StModify: begin
        if (acc_q.lock) begin
          state_d = StWrite;
        end else if (path_push) begin
          state_d = StHash;
        end else begin
          state_d = StIdle;
        end
      end
      StWrite: begin
        if (pick_pending_q) begin
          state_d = StPick;
        end
      end
      StPick:  state_d = path_push ? StHash : StIdle;
      default: ;
    endcase

    if (decide) begin
      if (access_go) begin
        state_d = StRead;
      end else if (take_go) begin
        state_d = StHash;
      end else begin
        state_d = StIdle;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= StReset;
      acc_q            <= '0;
      last_refresh_q   <= 1'b0;
      lfsr_q           <= LfsrSeed;
      init_q           <= '0;
      init_done_q      <= 1'b0;
      command_active_q <= 1'b0;
      phase_q          <= PhaseFirst;
      code_q           <= CmdNone;
      kick_q           <= '0;
      flush_q          <= '0;
      len_q            <= '0;
      move_q           <= '0;
      search_way_q     <= 1'b0;
      pick_pending_q   <= 1'b0;
      occupancy_q      <= '0;
      count_q          <= '0;
      scrub_valid_q    <= 1'b0;
      cmd_done_q       <= 1'b0;
      outcome_q        <= OutNone;
      bad_q            <= 1'b0;
      moves_q          <= '0;
      slot_clean_q     <= 1'b0;
    end else begin
      state_q <= state_d;
      lfsr_q  <= (lfsr_q >> 1) ^ (lfsr_q[0] ? LfsrTaps : '0);

      // Sweep both ways, one index per granted write
      if (state_q == StInit && gnt_i) begin
        init_q <= init_q + kac_flow_bucket_t'(1);
        init_done_q <= init_q == LastBucket;
      end

      // Start an access
      if (access_go) begin
        acc_q <= next_access;
        last_refresh_q <= refresh_go;
      end

      // Take a command
      if (take_go) begin
        command_active_q <= 1'b1;
        phase_q          <= PhaseFirst;
        code_q           <= cmd_i.code;
        kick_q           <= kick_bound_i;
        flush_q          <= '0;
        len_q            <= '0;
        bad_q            <= 1'b0;
      end

      // Advance the command
      if (command_modify) begin
        bad_q <= bad_q || bad_met;
      end
      if (command_modify && flushing) begin
        flush_q <= flush_q + kac_flow_bucket_t'(1);
      end
      if (command_modify && phase_q == PhaseMove) begin
        move_q <= move_q - path_idx_t'(1);
      end
      if (start_search) begin
        pick_pending_q <= 1'b1;
        search_way_q   <= 1'b0;
      end
      if (state_q == StPick) begin
        pick_pending_q <= 1'b0;
      end
      if (path_push) begin
        len_q        <= len_q + path_idx_t'(1);
        search_way_q <= !search_way_q;
        phase_q      <= PhaseSearch;
      end
      if (path_complete) begin
        move_q  <= len_q;
        phase_q <= PhaseMove;
      end

      // Finish the command
      cmd_done_q <= finish;
      if (finish) begin
        command_active_q <= 1'b0;
        outcome_q        <= outcome;
        moves_q          <= (phase_q == PhaseMove) ? len_q : '0;
        slot_clean_q     <= slot_clean[result_pos.way][result_pos.slot];
      end

      // Count the occupancy and events of the write being made
      if (modify) begin
        occupancy_q <= occupancy_q + kac_flow_occ_t'(inserted) - kac_flow_occ_t'(drop_count);
      end
      count_q <= '{
          inserted: inserted,
          failed: failed,
          deleted: deleted,
          scrubs: modify ? scrub_count : '0,
          evictions: modify ? evict_count : '0
      };
      scrub_valid_q <= modify && scrub_found;
    end
  end

  always_ff @(posedge clk_i) begin
    // Keep the operands and the masked key
    if (take_go) begin
      static_q       <= cmd_i.static_flow;
      action_q       <= cmd_i.action;
      flow_id_q      <= cmd_i.flow_id;
      cmd_pos_q      <= cmd_i.pos;
      key_q.tag      <= '0;
      key_q.table_id <= cmd_i.table_id;
      key_q.key      <= take_key;
      msg_q          <= flow_message(cmd_i.table_id, take_key);
    end

    // Hash the victim as stored
    if (path_push) begin
      msg_q <= flow_message(victim_table, victim_key);
    end

    if (state_q == StHash) begin
      hash_q <= crc_pair;
    end

    if (path_push || path_complete) begin
      path_q[len_q] <= pick_pos;
    end

    // Register the data cycle
    if (state_q == StData) begin
      status_q <= status_i;
      for (int unsigned way = 0; way < FlowWays; way++) begin
        if (acc_q.read_ways[way]) begin
          word_q[way] <= rdata_i[way];
        end
      end
    end

    if (finish) begin
      pos_q <= result_pos;
    end
    if (modify && scrub_found) begin
      scrub_pos_q <= scrub_pos;
    end
  end

  // Drive the memory
  always_comb begin
    req_o.valid  = (state_q == StInit) || (state_q == StRead) || (state_q == StWrite);
    req_o.write  = (state_q == StInit) || (state_q == StWrite);
    req_o.lock   = (state_q == StRead) && acc_q.lock;
    req_o.way_en = acc_q.read_ways;
    req_o.bucket = acc_q.bucket;
    req_o.wdata  = new_word;
    if (state_q == StInit) begin
      req_o.way_en = '1;
      req_o.bucket = {init_q, init_q};
    end else if (state_q == StWrite) begin
      req_o.way_en = acc_q.write_ways;
    end
  end

  assign key_o = key_q;
  assign init_done_o = init_done_q;

  assign step_take_o = (state_q == StRead) && gnt_i && (acc_q.op == OpStep);
  assign step_eval_o = modify && (acc_q.op == OpStep);

  // Pass the step's slots as registered in the data cycle
  always_comb begin
    for (int unsigned way = 0; way < FlowWays; way++) begin
      for (int unsigned slot = 0; slot < FlowSlots; slot++) begin
        step_slots_o[way][slot] = '{
            valid: status_q[way][slot].valid,
            clean: status_q[way][slot].clean,
            static_flow: word_q[way][slot].body.static_flow,
            age: word_q[way][slot].age,
            table_id: word_q[way][slot].body.table_id,
            flow_id: word_q[way][slot].body.flow_id
        };
      end
    end
  end

  assign cmd_done_o = cmd_done_q;
  assign cmd_status_o = '{
          outcome: outcome_q,
          bad_slot: bad_q,
          moves: moves_q,
          pos: pos_q,
          slot: selected,
          slot_clean: slot_clean_q
      };

  assign occupancy_o = occupancy_q;
  assign count_o = count_q;
  assign scrub_valid_o = scrub_valid_q;
  assign scrub_pos_o = scrub_pos_q;

  // Lookup fields of the data cycle and default actions are not used
  logic unused_inputs;
  assign unused_inputs = ^{data_i.lookup, data_i.meta, data_i.bucket, cfg_i, step_ops_i};

`ifndef SYNTHESIS
  `define KAC_FLOW_UPD_CHECKS
`elsif FORMAL
  `define KAC_FLOW_UPD_CHECKS
`endif

`ifdef KAC_FLOW_UPD_CHECKS
  typedef logic [31:0] cycle_t;
  typedef logic [PathDepth-1:0] path_flags_t;

  localparam int unsigned RmwCycles = 5;
  localparam int unsigned RefreshCycles = 5;

  logic          command_busy_q;
  cycle_t        command_cycles_q;
  cycle_t        flush_bound;
  cycle_t        insert_bound;
  cycle_t        command_bound;
  logic          chain_move_q;
  logic          chain_place_q;
  path_flags_t   copied_q;
  logic          request_waited_q;
  kac_flow_pos_t write_target;
  kac_flow_pos_t write_source;
  logic          copy_first;
  logic          victims_copied;
  logic          path_unique;
  logic          step_ops_ok;

  // Longest command, from its take to its done pulse. Every access of the command may follow a
  // refresh, and every read request may wait one cycle for a lookup, so each access costs at
  // most RmwCycles plus RefreshCycles. A flush makes Buckets read-modify-writes. An INSERT makes
  // its first read-modify-write (two more cycles for the first pick and hash), up to kick-bound
  // search reads, and as many moves plus the new flow. With B buckets and kick bound K that is
  // at most 10 B + 1 or 20 K + 23 cycles, whichever is larger.
  assign flush_bound = 1 + Buckets * (RefreshCycles + RmwCycles);
  assign insert_bound = 1 + (RefreshCycles + RmwCycles + 2)
      + 32'(kick_q) * 2 * (RefreshCycles + RmwCycles) + (RefreshCycles + RmwCycles);
  assign command_bound = (flush_bound > insert_bound) ? flush_bound : insert_bound;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      command_busy_q   <= 1'b0;
      command_cycles_q <= '0;
      chain_move_q     <= 1'b0;
      chain_place_q    <= 1'b0;
      copied_q         <= '0;
      request_waited_q <= 1'b0;
    end else begin
      if (take_go) begin
        command_busy_q   <= 1'b1;
        command_cycles_q <= 32'd1;
      end else if (cmd_done_o) begin
        command_busy_q <= 1'b0;
      end else if (command_busy_q) begin
        command_cycles_q <= command_cycles_q + 32'd1;
      end

      // Follow the chain's writes and mark each victim once its copy is written
      chain_move_q  <= command_modify && phase_q == PhaseMove && move_q != '0;
      chain_place_q <= command_modify && phase_q == PhaseMove && move_q == '0;
      if (take_go) begin
        copied_q <= '0;
      end else if (state_q == StWrite && chain_move_q) begin
        for (int unsigned entry = 0; entry < PathDepth; entry++) begin
          if (path_q[entry] == write_source) begin
            copied_q[entry] <= 1'b1;
          end
        end
      end

      request_waited_q <= (state_q == StRead) && !gnt_i;
    end
  end

  assign write_target = '{way: acc_q.way, bucket: acc_q.bucket[acc_q.way], slot: acc_q.slot};
  assign write_source = '{
          way: !acc_q.way,
          bucket: acc_q.bucket[!acc_q.way],
          slot: acc_q.source_slot
      };

  // Check that a chain write overwrites a victim's slot only after the victim's copy is written
  always_comb begin
    copy_first     = 1'b1;
    victims_copied = 1'b1;
    path_unique    = 1'b1;
    for (int unsigned entry = 0; entry < FlowKickMax; entry++) begin
      if (path_idx_t'(entry) < len_q) begin
        if (state_q == StWrite && (chain_move_q || chain_place_q)
            && path_q[entry] == write_target && !copied_q[entry]) begin
          copy_first = 1'b0;
        end
        if (!copied_q[entry]) begin
          victims_copied = 1'b0;
        end
        for (int unsigned other = entry + 1; other < PathDepth; other++) begin
          if ((path_idx_t'(other) < len_q || (path_idx_t'(other) == len_q && phase_q == PhaseMove))
              && path_q[entry] == path_q[other]) begin
            path_unique = 1'b0;
          end
        end
      end
    end
  end

  // Check that the age unit evicts only clean slots and scrubs exactly the bad ones
  always_comb begin
    step_ops_ok = 1'b1;
    for (int unsigned way = 0; way < FlowWays; way++) begin
      for (int unsigned slot = 0; slot < FlowSlots; slot++) begin
        if (step_ops_i[way][slot].evict
            && !(step_ops_i[way][slot].clear && slot_clean[way][slot])) begin
          step_ops_ok = 1'b0;
        end
        if (step_ops_i[way][slot].scrub != slot_bad[way][slot]) begin
          step_ops_ok = 1'b0;
        end
      end
    end
  end
`endif

`ifndef SYNTHESIS
  // Memory requests
  `KAC_ASSERT_HANDSHAKE(upd_req, req_o.valid, gnt_i, req_o)
  `KAC_ASSERT(upd_gnt_requested, gnt_i |-> req_o.valid)
  `KAC_ASSERT(upd_way_enabled, req_o.valid |-> req_o.way_en != '0)
  `KAC_ASSERT(upd_write_granted, state_q == StWrite |-> gnt_i)
  `KAC_ASSERT(upd_lock_write,
              req_o.valid && req_o.lock && gnt_i |-> ##3 req_o.valid && req_o.write && gnt_i)
  `KAC_ASSERT(upd_lock_ways, state_q == StWrite |-> (acc_q.write_ways & ~acc_q.read_ways) == '0)
  `KAC_ASSERT(upd_data_cycle, state_q == StData |-> data_i.update)

  // Work order
  `KAC_ASSERT(upd_init_first, cmd_ready_o || refresh_pop_o || step_take_o |-> init_done_o)
  `KAC_ASSERT(upd_refresh_pop, refresh_pop_o |-> refresh_valid_i)
  `KAC_ASSERT(upd_refresh_turn, refresh_pop_o && last_refresh_q |-> !command_active_q)
  `KAC_ASSERT(upd_step_alone, step_take_o |-> !command_active_q)
  `KAC_ASSERT(upd_step_eval, step_take_o |-> ##2 step_eval_o)
  `KAC_ASSERT(upd_step_index,
              state_q == StRead && acc_q.op == OpStep |-> step_index_i == acc_q.bucket[0])
  `KAC_ASSUME(upd_one_command, command_active_q |-> !cmd_valid_i)
  `KAC_ASSUME(upd_lookup_share, request_waited_q && state_q == StRead |-> gnt_i)
  `KAC_ASSUME(upd_step_ops, step_eval_o |-> step_ops_ok)

  // Commands and the cuckoo path
  `KAC_ASSERT(upd_done_pulse, cmd_done_o |=> !cmd_done_o)
  `KAC_ASSERT(upd_done_taken, cmd_done_o |-> command_busy_q)
  `KAC_ASSERT(upd_command_time, command_busy_q |-> command_cycles_q <= command_bound)
  `KAC_ASSERT(upd_path_bound, command_active_q |-> len_q <= kick_q)
  `KAC_ASSERT(upd_path_unique, path_unique)
  `KAC_ASSERT(upd_victim_clean, path_push |-> slot_clean[search_way_q][victim_slot])
  `KAC_ASSERT(
      upd_move_ways,
      command_go && phase_q == PhaseMove && move_q != '0 |-> move_source.way != move_dest.way)
  `KAC_ASSERT(upd_copy_first, copy_first)
  `KAC_ASSERT(upd_chain_copied, cmd_done_o && cmd_status_o.moves != '0 |-> victims_copied)

  // Occupancy
  `KAC_ASSERT(upd_occupancy_floor, modify |-> 32'(occupancy_q) + 32'(inserted) >= 32'(drop_count))
  `KAC_ASSERT(upd_occupancy_ceiling, 32'(occupancy_q) <= FlowBucketSlots * Buckets)
  `KAC_ASSERT(upd_lfsr_live, lfsr_q != '0)

  `KAC_ASSERT_KNOWN(upd_req_valid_known, req_o.valid)
  `KAC_ASSERT_KNOWN(upd_cmd_ready_known, cmd_ready_o)
  `KAC_ASSERT_KNOWN(upd_cmd_done_known, cmd_done_o)
  `KAC_ASSERT_KNOWN(upd_init_done_known, init_done_o)
  `KAC_ASSERT_KNOWN(upd_refresh_pop_known, refresh_pop_o)
  `KAC_ASSERT_KNOWN(upd_step_take_known, step_take_o)

  `KAC_COVER(upd_refresh_in_search, refresh_pop_o && command_active_q && phase_q == PhaseSearch)
  `KAC_COVER(upd_refresh_in_chain, refresh_pop_o && command_active_q && phase_q == PhaseMove)
  `KAC_COVER(upd_full_at_bound, failed && len_q == kick_q)
  `KAC_COVER(upd_full_no_victim, failed && len_q < kick_q)
  `KAC_COVER(upd_chain_at_bound, path_complete && len_q == kick_q)
  `KAC_COVER(upd_insert_over_bad, inserted && scrub_found && phase_q == PhaseFirst)
  `KAC_COVER(upd_move_bad_victim,
             chain_move_q && state_q == StWrite && source_valid && !source_clean)
  `KAC_COVER(upd_step_evicts, step_eval_o && evict_count != '0)
  `KAC_COVER(upd_step_waits, step_req_i && command_active_q)
`endif

`ifdef FORMAL
  // Assume grants as kac_flow_mem gives them, and one command at a time
  always_comb begin
    if (rst_ni) begin
      assume (!gnt_i || req_o.valid);
      assume (state_q != StWrite || gnt_i);
      assume (!request_waited_q || state_q != StRead || gnt_i);
      assume (!command_active_q || !cmd_valid_i);
      assume (!step_eval_o || step_ops_ok);
    end
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      assert (lfsr_q != '0);
      assert (!command_active_q || len_q <= kick_q);
      assert (path_unique);
      assert (copy_first);
      assert (!(cmd_done_o && cmd_status_o.moves != '0) || victims_copied);
      assert (!command_busy_q || command_cycles_q <= command_bound);
      assert (!refresh_pop_o || refresh_valid_i);
      assert (!(refresh_pop_o && last_refresh_q) || !command_active_q);
      assert (!step_take_o || !command_active_q);
    end
  end
`endif

  `KAC_STATIC_ASSERT(upd_buckets_power_of_two, (Buckets & (Buckets - 1)) == 0)
  `KAC_STATIC_ASSERT(upd_buckets_range, Buckets >= 4 && Buckets <= FlowBucketsFull)
  `KAC_STATIC_ASSERT(upd_path_index, PathDepth <= 2 ** FlowKickW)

endmodule
