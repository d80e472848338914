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
  localparam int unsigned PathDepth = FlowKickMax;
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
    StWrite
  } state_e;

  typedef enum logic [1:0] {
    OpRefresh,
    OpStep,
    OpCommand
  } op_e;

  typedef enum logic [2:0] {
    PhaseFirst,
    PhaseSecond,
    PhaseLook,
    PhaseReread,
    PhaseMove
  } phase_e;

  // What the write makes of a slot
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
  // or move targets, and a move copies source_slot of the other way. A capture loads the word
  // of the way into the bucket buffer in the data cycle.
  typedef struct packed {
    op_e                 op;
    logic                lock;
    logic                capture;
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

  // Sources of one slot of the write data; a slot with no source is written as zeros
  typedef struct packed {
    logic          from_read;
    logic          from_new;
    logic          from_move;
    logic          age_read;
    kac_flow_age_t age;
  } slot_source_t;
  typedef slot_source_t [FlowWays-1:0][FlowSlots-1:0] slot_sources_t;

  function automatic logic [FlowWays-1:0] way_mask(logic way);
    return FlowWays'(1) << way;
  endfunction

  function automatic kac_flow_slot_t slot_fill(logic enable);
    return {$bits(kac_flow_slot_t) {enable}};
  endfunction

  // Select one slot of a word with a one-hot select, as an AND-OR rather than a multiplexer tree
  function automatic kac_flow_slot_t pick_slot(kac_flow_word_t word, logic [FlowSlots-1:0] select);
    kac_flow_slot_t picked;
    picked = '0;
    for (int unsigned slot = 0; slot < FlowSlots; slot++) begin
      picked = picked | (slot_fill(select[slot]) & word[slot]);
    end
    return picked;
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

  // First slot of the mask in the order start, start + 1, ... modulo the slot count
  function automatic kac_flow_slot_idx_t rotated_first(slot_mask_t mask, kac_flow_slot_idx_t start);
    kac_flow_slot_idx_t first;
    logic found;
    first = start;
    found = 1'b0;
    for (int unsigned offset = 0; offset < FlowSlots; offset++) begin
      kac_flow_slot_idx_t slot;
      slot = start + kac_flow_slot_idx_t'(offset);
      if (!found && mask[slot]) begin
        found = 1'b1;
        first = slot;
      end
    end
    return first;
  endfunction

  // Sequencer
  state_e                      state_q;
  state_e                      state_d;
  access_t                     acc_q;
  access_t                     next_access;
  access_t                     refresh_access;
  access_t                     step_access;
  access_t                     command_access;
  logic                        decide;
  logic                        other_work;
  logic                        refresh_go;
  logic                        command_go;
  logic                        take_go;
  logic                        step_go;
  logic                        access_go;
  logic                        last_refresh_q;
  logic                        hash_pending_q;
  lfsr_t                       lfsr_q;

  // Init sweep
  kac_flow_bucket_t            init_q;
  logic                        init_done_q;

  // Command
  logic                        command_active_q;
  phase_e                      phase_q;
  kac_flow_cmd_e               code_q;
  logic                        command_clk;
  logic                        static_q;
  kac_action_t                 action_q;
  kac_flow_id_t                flow_id_q;
  kac_flow_pos_t               cmd_pos_q;
  kac_flow_lookup_t            key_q;
  kac_flow_kick_t              kick_q;
  kac_flow_bucket_t            flush_q;
  logic                        found_q;
  kac_flow_slot_idx_t          found_slot_q;
  kac_key_t                    take_key;
  kac_flow_body_t              new_body;

  // Bucket buffer, the current bucket of the search or the word of SEARCH and READ
  logic                        read_way;
  kac_flow_word_t              read_word;
  logic                        buffer_load;
  logic                        buffer_clk;
  kac_flow_word_t              buffer_q;
  kac_flow_slot_idx_t          buffer_select;
  kac_flow_slot_t              selected;

  // Hash
  logic                        hash_key;
  kac_flow_msg_t               msg;
  crc_t                        crc;
  kac_flow_pair_t              crc_pair;
  kac_flow_pair_t              hash_q;
  kac_flow_pair_t              command_pair;

  // Cuckoo path: the victims in order, the last victim's destination bucket, and the
  // candidates of the current step
  path_t                       path_q;
  path_idx_t                   len_q;
  path_idx_t                   move_q;
  logic                        dest_way_q;
  kac_flow_bucket_t            dest_bucket_q;
  kac_flow_pos_t               move_source;
  kac_flow_pos_t               move_dest;
  logic                        search_way_q;
  kac_flow_bucket_t            search_bucket_q;
  slot_mask_t                  cand_q;
  kac_flow_slot_idx_t          start_q;
  kac_flow_slot_idx_t          cand_slot_q;
  kac_flow_slot_idx_t          look_slot_q;
  logic                        look_issue;
  logic                        look_direct;
  logic                        hash_ahead;
  logic                  [1:0] cand_rank_q;
  logic                        first_hash_q;
  kac_flow_slot_idx_t          first_slot_q;
  kac_flow_bucket_t            first_bucket_q;

  // Slot status as registered in the data cycle, zero for ways not read
  kac_flow_pair_status_t       status_q;
  slot_flags_t                 slot_valid;
  slot_flags_t                 slot_clean;
  slot_flags_t                 slot_bad;
  slot_flags_t                 slot_free;

  // Slot search of the modify cycle
  logic                        hit_found;
  logic                        hit_way;
  kac_flow_slot_idx_t          hit_slot;
  free_counts_t                free_count;
  logic                        insert_room;
  logic                        insert_way;
  kac_flow_slot_idx_t          insert_slot;

  // Slots of the accessed bucket against the path
  slot_mask_t                  on_path;
  slot_mask_t                  open;
  logic                        open_found;
  kac_flow_slot_idx_t          open_slot;
  slot_mask_t                  candidates;
  kac_flow_slot_idx_t          step_start;
  kac_flow_slot_idx_t          dest_slot;
  kac_flow_slot_idx_t          dest_slot_q;

  // New words
  slot_plans_t                 plan;
  slot_ages_t                  plan_age;
  slot_sources_t               source;
  slot_sources_t               source_q;
  pair_words_t                 new_word;
  kac_flow_slot_t              moved;
  kac_flow_slot_t              sealed;
  logic                        source_valid;
  slot_flags_t                 drop;
  slot_flags_t                 scrub;
  event_count_t                drop_count;
  event_count_t                scrub_count;
  event_count_t                evict_count;
  logic                        scrub_found;
  kac_flow_pos_t               scrub_pos;

  // Command evaluation
  logic                        modify;
  logic                        command_modify;
  logic                        flushing;
  logic                        finish;
  kac_flow_outcome_e           outcome;
  kac_flow_pos_t               result_pos;
  logic                        result_clean;
  logic                        step_begin;
  logic                        next_hash;
  logic                        path_push;
  logic                        path_complete;
  logic                        inserted;
  logic                        deleted;
  logic                        failed;
  logic                        bad_met;

  // Results
  kac_flow_occ_t               occupancy_q;
  kac_flow_upd_count_t         count_q;
  logic                        scrub_valid_q;
  kac_flow_pos_t               scrub_pos_q;
  logic                        cmd_done_q;
  kac_flow_outcome_e           outcome_q;
  logic                        bad_q;
  moves_t                      moves_q;
  kac_flow_pos_t               pos_q;
  logic                        slot_clean_q;

  // Choose the next access where one may start. A refresh goes first, except that after a
  // refresh any waiting command or step goes next.
  assign decide = (state_q == StIdle) || (state_q == StHash)
      || (state_q == StWrite && !hash_pending_q);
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
  assign move_source = path_q[(move_q=='0)?'0 : move_q-path_idx_t'(1)];
  assign move_dest = (move_q == len_q) ?
      '{way: dest_way_q, bucket: dest_bucket_q, slot: '0}
      : path_q[move_q];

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
          CmdInsert: begin
            command_access.capture = 1'b1;
            command_access.way = 1'b0;
          end
          CmdDelete: ;
          CmdSearch: begin
            command_access.lock = 1'b0;
            command_access.capture = 1'b1;
            command_access.read_ways = way_mask(1'b0);
            command_access.write_ways = '0;
            command_access.way = 1'b0;
          end
          CmdRead: begin
            command_access.lock = 1'b0;
            command_access.capture = 1'b1;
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
      PhaseSecond: begin
        // Read the way-1 bucket of SEARCH, keeping a way-0 hit in the buffer
        command_access.lock = 1'b0;
        command_access.capture = !found_q;
        command_access.read_ways = way_mask(1'b1);
        command_access.write_ways = '0;
        command_access.way = 1'b1;
      end
      PhaseLook: begin
        command_access.lock = 1'b0;
        command_access.read_ways = way_mask(!search_way_q);
        command_access.write_ways = '0;
        command_access.way = !search_way_q;
      end
      PhaseReread: begin
        command_access.lock = 1'b0;
        command_access.capture = 1'b1;
        command_access.read_ways = way_mask(search_way_q);
        command_access.write_ways = '0;
        command_access.bucket = {search_bucket_q, search_bucket_q};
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

  // Select the way whose word the buffer takes, or whose slot a move copies. Sharing this one
  // way select keeps a second 1,400-bit multiplexer out of the write data.
  assign read_way = (phase_q == PhaseMove && acc_q.op == OpCommand) ? !acc_q.way : acc_q.way;
  assign read_word = ({$bits(
      kac_flow_word_t
  ) {!read_way}} & rdata_i[0]) | ({$bits(
      kac_flow_word_t
  ) {read_way}} & rdata_i[1]);

  // Load the buffer in the data cycle, the only cycle in which an unlocked read's data is sure
  assign buffer_load = (state_q == StData) && acc_q.capture;

  kac_clkgate u_buffer_gate (
      .clk_i(clk_i),
      .en_i (buffer_load),
      .clk_o(buffer_clk)
  );

  always_ff @(posedge buffer_clk) begin
    buffer_q <= read_word;
  end

  // Share one slot select between the candidate hash and the slot that SEARCH or READ returns
  assign buffer_select = command_active_q ? cand_slot_q : pos_q.slot;
  assign selected = pick_slot(buffer_q, FlowSlots'(1) << buffer_select);

  // Hash the command key, or a candidate as stored
  assign hash_key = phase_q == PhaseFirst;
  assign msg = ({FlowMsgW{hash_key}} & flow_message(
      key_q.table_id, key_q.key
  )) | ({FlowMsgW{!hash_key}} & flow_message(
      selected.body.table_id, selected.body.key
  ));

  kac_crc32 #(
      .MsgBytes(FlowMsgBytes),
      .OutMask (LowMask | HighMask)
  ) u_crc (
      .msg_i(msg),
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

  // Mark the slots of the accessed bucket that still hold a victim of the running INSERT. The
  // moves overwrite the path from its end, so during the moves only the entries up to the one
  // that the next move overwrites are still held.
  always_comb begin
    on_path = '0;
    for (int unsigned entry = 0; entry < PathDepth; entry++) begin
      if (command_active_q && (path_idx_t'(entry) < len_q)
          && (phase_q != PhaseMove || path_idx_t'(entry) <= move_q)
          && (path_q[entry].way == acc_q.way)
          && (path_q[entry].bucket == acc_q.bucket[acc_q.way])) begin
        on_path[path_q[entry].slot] = 1'b1;
      end
    end
  end

  // Find the free slots of the accessed bucket and the candidates of a new step
  always_comb begin
    open_found = 1'b0;
    open_slot  = '0;
    for (int unsigned slot = 0; slot < FlowSlots; slot++) begin
      open[slot] = !slot_valid[acc_q.way][slot] && !on_path[slot];
      candidates[slot] = slot_clean[acc_q.way][slot] && !on_path[slot];
    end
    for (int slot = FlowSlots - 1; slot >= 0; slot--) begin
      if (open[slot]) begin
        open_found = 1'b1;
        open_slot  = kac_flow_slot_idx_t'(slot);
      end
    end
  end

  assign step_start = lfsr_q[FlowSlotIdxW-1:0];

  // Issue a lookahead from its hash cycle, or straight from cycle M of the one before when no
  // refresh waits. The candidate of the second case was hashed in the data cycle before.
  assign look_direct = command_modify && phase_q == PhaseLook && next_hash && !refresh_valid_i;
  assign look_issue = (state_q == StHash && command_active_q && phase_q == PhaseLook)
      || look_direct;
  assign hash_ahead = state_q == StData && acc_q.op == OpCommand && phase_q == PhaseLook;

  assign new_body.static_flow = static_q;
  assign new_body.table_id = key_q.table_id;
  assign new_body.action = action_q;
  assign new_body.flow_id = flow_id_q;
  assign new_body.key = key_q.key;

  // Take the lowest open slot for the last victim, as read by its move
  assign dest_slot = (move_q == len_q) ? open_slot : acc_q.slot;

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
        // Leave the victims of a running INSERT as read, bad or not, so that each is moved
        for (int unsigned slot = 0; slot < FlowSlots; slot++) begin
          if (on_path[slot]) begin
            plan[acc_q.way][slot] = SlotHold;
          end
        end
        if (!on_path[acc_q.slot] || slot_clean[acc_q.way][acc_q.slot]) begin
          plan[acc_q.way][acc_q.slot] = SlotAge;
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
          for (int unsigned slot = 0; slot < FlowSlots; slot++) begin
            if (on_path[slot]) begin
              plan[acc_q.way][slot] = SlotHold;
            end
          end
          plan[acc_q.way][dest_slot] = (move_q != '0) ? SlotMove : SlotPlace;
        end else if (phase_q == PhaseFirst) begin
          unique case (code_q)
            CmdInsert: begin
              if (hit_found) begin
                plan[hit_way][hit_slot] = SlotNew;
                plan_age[hit_way][hit_slot] = rdata_i[hit_way][hit_slot].age;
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
                  if (rdata_i[way][slot].body.table_id == key_q.table_id) begin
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

  // Find the slots that the write clears. Bad slots are cleared by every write, except the
  // victims still on the path and the slot that a move or the new flow takes over, whose old
  // flow has already been copied.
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

  // Turn the plan into the sources of each slot. A victim is held from the step that takes it,
  // but a candidate can turn bad and be scrubbed by a refresh before its step ends, and is then
  // taken as an empty slot. Its move writes the receiving slot empty rather than turn the zeros
  // into a valid flow.
  assign source_valid = slot_valid[!acc_q.way][acc_q.source_slot];


  always_comb begin
    for (int unsigned way = 0; way < FlowWays; way++) begin
      for (int unsigned slot = 0; slot < FlowSlots; slot++) begin
        source[way][slot] = '0;
        unique case (plan[way][slot])
          SlotClear: ;
          SlotAge: begin
            source[way][slot].from_read = slot_clean[way][slot];
            source[way][slot].age = slot_clean[way][slot] ? plan_age[way][slot] : '0;
          end
          SlotNew: begin
            source[way][slot].from_new = 1'b1;
            source[way][slot].age = plan_age[way][slot];
          end
          SlotMove:  source[way][slot].from_move = source_valid;
          SlotPlace: source[way][slot].from_new = 1'b1;
          SlotHold: begin
            source[way][slot].from_read = slot_valid[way][slot];
            source[way][slot].age_read  = slot_valid[way][slot];
          end
          default: begin
            source[way][slot].from_read = slot_clean[way][slot];
            source[way][slot].age_read  = slot_clean[way][slot];
          end
        endcase
      end
    end
  end

  // Keep the sources for the write. They reset to no source, which gives the zero words of
  // the init sweep.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_q <= '0;
    end else if (modify) begin
      source_q <= source;
    end
  end

  // Form the words in the write cycle straight from the read data, which the lock holds from
  // the data cycle to the write
  assign moved  = pick_slot(read_word, FlowSlots'(1) << acc_q.source_slot);

  assign sealed = flow_seal(new_body, '0);

  always_comb begin
    for (int unsigned way = 0; way < FlowWays; way++) begin
      for (int unsigned slot = 0; slot < FlowSlots; slot++) begin
        slot_source_t   use_source;
        kac_flow_slot_t stored;
        kac_flow_slot_t word_slot;

        use_source = source_q[way][slot];
        stored = rdata_i[way][slot];
        word_slot = (slot_fill(use_source.from_read) & stored) |
            (slot_fill(use_source.from_new) & sealed) | (slot_fill(use_source.from_move) & moved);
        word_slot.valid = {FlowValidCopies{use_source.from_read || use_source.from_new
            || use_source.from_move}};
        word_slot.age = use_source.age_read ? stored.age : use_source.age;
        word_slot.age_parity = use_source.age_read ? stored.age_parity : ^use_source.age;
        new_word[way][slot] = word_slot;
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

  assign modify = state_q == StModify;
  assign command_modify = modify && (acc_q.op == OpCommand);
  assign flushing = (phase_q == PhaseFirst)
      && ((code_q == CmdFlushTable) || (code_q == CmdFlushAll));

  // Decide the command's outcome and the search's next step
  always_comb begin
    finish        = 1'b0;
    outcome       = OutDone;
    result_pos    = '{way: acc_q.way, bucket: acc_q.bucket[acc_q.way], slot: acc_q.slot};
    result_clean  = slot_clean[acc_q.way][acc_q.slot];
    step_begin    = 1'b0;
    next_hash     = 1'b0;
    path_push     = 1'b0;
    path_complete = 1'b0;
    inserted      = 1'b0;
    deleted       = 1'b0;
    failed        = 1'b0;

    if (command_modify) begin
      unique case (phase_q)
        PhaseFirst: begin
          unique case (code_q)
            CmdInsert: begin
              if (hit_found) begin
                finish     = 1'b1;
                outcome    = OutUpdated;
                result_pos = '{way: hit_way, bucket: acc_q.bucket[hit_way], slot: hit_slot};
              end else if (insert_room) begin
                finish = 1'b1;
                outcome = OutInserted;
                inserted = 1'b1;
                result_pos = '{
                    way: insert_way,
                    bucket: acc_q.bucket[insert_way],
                    slot: insert_slot
                };
              end else begin
                step_begin = 1'b1;
              end
            end
            CmdDelete: begin
              finish     = 1'b1;
              outcome    = OutNotFound;
              result_pos = '{way: hit_way, bucket: acc_q.bucket[hit_way], slot: hit_slot};
              if (hit_found) begin
                outcome = OutDeleted;
                deleted = 1'b1;
              end
            end
            CmdSearch: ;
            CmdFlushTable, CmdFlushAll: begin
              finish = flush_q == LastBucket;
            end
            default: begin
              finish = 1'b1;
            end
          endcase
        end
        PhaseSecond: begin
          finish       = 1'b1;
          outcome      = OutNotFound;
          result_clean = 1'b1;
          if (found_q) begin
            outcome    = OutFound;
            result_pos = '{way: 1'b0, bucket: hash_q[0], slot: found_slot_q};
          end else if (hit_found) begin
            outcome    = OutFound;
            result_pos = '{way: 1'b1, bucket: acc_q.bucket[1], slot: hit_slot};
          end
        end
        PhaseLook: begin
          if (open_found) begin
            path_complete = 1'b1;
          end else if (cand_q != '0) begin
            next_hash = 1'b1;
          end else if (len_q + path_idx_t'(1) < path_idx_t'(kick_q)) begin
            path_push = 1'b1;
          end else begin
            finish  = 1'b1;
            outcome = OutFull;
            failed  = 1'b1;
          end
        end
        PhaseReread: begin
          step_begin = 1'b1;
        end
        default: begin
          // Place the new flow last, in the first victim's slot
          if (move_q == '0) begin
            finish   = 1'b1;
            outcome  = OutInserted;
            inserted = 1'b1;
          end
        end
      endcase

      // Begin a step at its bucket as read, or end the search where no candidate is left
      if (step_begin) begin
        if (candidates != '0) begin
          next_hash = 1'b1;
        end else begin
          finish  = 1'b1;
          outcome = OutFull;
          failed  = 1'b1;
        end
      end
    end
  end

  // Report a bad slot in any word the command reads, for READ only the slot read
  always_comb begin
    bad_met = 1'b0;
    for (int unsigned way = 0; way < FlowWays; way++) begin
      for (int unsigned slot = 0; slot < FlowSlots; slot++) begin
        if (slot_bad[way][slot]) begin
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
        end else if (look_direct) begin
          state_d = StRead;
        end else if (next_hash) begin
          state_d = StHash;
        end else begin
          state_d = StIdle;
        end
      end
      StWrite: begin
        if (hash_pending_q) begin
          state_d = StHash;
        end
      end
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
      hash_pending_q   <= 1'b0;
      lfsr_q           <= LfsrSeed;
      init_q           <= '0;
      init_done_q      <= 1'b0;
      command_active_q <= 1'b0;
      phase_q          <= PhaseFirst;
      code_q           <= CmdNone;
      kick_q           <= '0;
      flush_q          <= '0;
      found_q          <= 1'b0;
      len_q            <= '0;
      move_q           <= '0;
      search_way_q     <= 1'b0;
      search_bucket_q  <= '0;
      dest_way_q       <= 1'b0;
      dest_bucket_q    <= '0;
      cand_q           <= '0;
      start_q          <= '0;
      cand_slot_q      <= '0;
      look_slot_q      <= '0;
      first_slot_q     <= '0;
      first_bucket_q   <= '0;
      cand_rank_q      <= '0;
      first_hash_q     <= 1'b0;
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
      end else if (look_direct) begin
        acc_q <= command_access;
        last_refresh_q <= 1'b0;
      end

      // Take a command
      if (take_go) begin
        command_active_q <= 1'b1;
        phase_q          <= PhaseFirst;
        code_q           <= cmd_i.code;
        kick_q           <= kick_bound_i;
        flush_q          <= '0;
        found_q          <= 1'b0;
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
      if (command_modify && phase_q == PhaseFirst && code_q == CmdSearch) begin
        found_q <= hit_found;
        phase_q <= PhaseSecond;
      end
      if (command_modify && phase_q == PhaseMove) begin
        move_q <= move_q - path_idx_t'(1);
      end
      if (state_q == StWrite) begin
        hash_pending_q <= 1'b0;
      end

      // Draw the candidate order of a new step from the bucket as read
      if (step_begin) begin
        search_way_q <= acc_q.way;
        if (phase_q == PhaseFirst) begin
          search_bucket_q <= acc_q.bucket[0];
        end
        start_q        <= step_start;
        cand_q         <= candidates;
        cand_rank_q    <= '0;
        first_hash_q   <= 1'b1;
        phase_q        <= PhaseLook;
        hash_pending_q <= acc_q.lock && next_hash;
      end

      // Take the first candidate of a step, and move on to the next one as each lookahead is
      // issued, so that the next candidate is hashed while the lookahead reads
      if (step_begin && next_hash) begin
        cand_slot_q <= rotated_first(candidates, step_start);
      end
      if (look_issue) begin
        cand_q[cand_slot_q] <= 1'b0;
        cand_slot_q <= rotated_first(cand_q & ~(FlowSlots'(1) << cand_slot_q), start_q);
        look_slot_q <= cand_slot_q;
        first_hash_q <= 1'b0;
        if (first_hash_q) begin
          first_slot_q   <= cand_slot_q;
          first_bucket_q <= crc_pair[!search_way_q];
        end
      end
      if (command_modify && phase_q == PhaseLook) begin
        cand_rank_q <= cand_rank_q + 2'd1;
      end

      // Make the first candidate the victim and read its other bucket again
      if (path_push) begin
        len_q           <= len_q + path_idx_t'(1);
        search_way_q    <= !search_way_q;
        search_bucket_q <= first_bucket_q;
        phase_q         <= PhaseReread;
      end

      // Complete the path with this candidate as the last victim
      if (path_complete) begin
        len_q         <= len_q + path_idx_t'(1);
        move_q        <= len_q + path_idx_t'(1);
        dest_way_q    <= acc_q.way;
        dest_bucket_q <= acc_q.bucket[acc_q.way];
        phase_q       <= PhaseMove;
      end

      // Finish the command
      cmd_done_q <= finish;
      if (finish) begin
        command_active_q <= 1'b0;
        outcome_q        <= outcome;
        moves_q          <= (phase_q == PhaseMove) ? len_q : '0;
        slot_clean_q     <= result_clean;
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

  // Keep the operands and the masked key
  kac_clkgate u_command_gate (
      .clk_i(clk_i),
      .en_i (take_go),
      .clk_o(command_clk)
  );

  always_ff @(posedge command_clk) begin
    static_q       <= cmd_i.static_flow;
    action_q       <= cmd_i.action;
    flow_id_q      <= cmd_i.flow_id;
    cmd_pos_q      <= cmd_i.pos;
    key_q.tag      <= '0;
    key_q.table_id <= cmd_i.table_id;
    key_q.key      <= take_key;
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StHash || hash_ahead) begin
      hash_q <= crc_pair;
    end

    if (path_push) begin
      path_q[len_q] <= '{way: search_way_q, bucket: search_bucket_q, slot: first_slot_q};
    end
    if (path_complete) begin
      path_q[len_q] <= '{way: search_way_q, bucket: search_bucket_q, slot: look_slot_q};
    end
    if (command_modify && phase_q == PhaseFirst && code_q == CmdSearch) begin
      found_slot_q <= hit_slot;
    end
    if (command_modify && phase_q == PhaseMove) begin
      dest_slot_q <= dest_slot;
    end

    // Register the slot status of the ways read
    if (state_q == StData) begin
      for (int unsigned way = 0; way < FlowWays; way++) begin
        status_q[way] <= acc_q.read_ways[way] ? status_i[way] : '0;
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

  // Pass the step's slots as read, held by the lock
  always_comb begin
    for (int unsigned way = 0; way < FlowWays; way++) begin
      for (int unsigned slot = 0; slot < FlowSlots; slot++) begin
        step_slots_o[way][slot] = '{
            valid: status_q[way][slot].valid,
            clean: status_q[way][slot].clean,
            static_flow: rdata_i[way][slot].body.static_flow,
            age: rdata_i[way][slot].age,
            table_id: rdata_i[way][slot].body.table_id,
            flow_id: rdata_i[way][slot].body.flow_id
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

  logic                command_busy_q;
  cycle_t              command_cycles_q;
  cycle_t              flush_bound;
  cycle_t              insert_bound;
  cycle_t              command_bound;
  logic                chain_move_q;
  logic                chain_place_q;
  path_flags_t         copied_q;
  logic                request_waited_q;
  kac_flow_pos_t       write_target;
  kac_flow_pos_t       write_source;
  logic                copy_first;
  logic                victims_copied;
  logic                path_unique;
  logic                path_scrubbed;
  logic                path_kept;
  logic                source_clean;
  logic                refresh_meets_bad_victim;
  logic          [7:0] search_reads_q;
  logic                step_ops_ok;

  // Longest command, from its take to its done pulse. Every access of the command may follow a
  // refresh, and every read request may wait one cycle for a lookup, so each access costs at
  // most RmwCycles plus RefreshCycles. A flush makes Buckets read-modify-writes. An INSERT makes
  // its first read-modify-write with a hash cycle before and after it, and then at most four
  // lookahead reads and one read again per victim and one move per victim plus the new flow,
  // which is six accesses per victim. With B buckets and kick bound K that is at most
  // 10 B + 1 or 60 K + 12 cycles, whichever is larger.
  assign flush_bound = 1 + Buckets * (RefreshCycles + RmwCycles);
  assign insert_bound = 1 + (RefreshCycles + RmwCycles) + 1
      + 32'(kick_q) * 6 * (RefreshCycles + RmwCycles);
  assign command_bound = (flush_bound > insert_bound) ? flush_bound : insert_bound;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      command_busy_q   <= 1'b0;
      command_cycles_q <= '0;
      chain_move_q     <= 1'b0;
      chain_place_q    <= 1'b0;
      copied_q         <= '0;
      request_waited_q <= 1'b0;
      search_reads_q   <= '0;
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

      // Count the bucket words that the search reads
      if (take_go) begin
        search_reads_q <= '0;
      end else if (state_q == StRead && gnt_i && acc_q.op == OpCommand && !acc_q.lock
                   && (phase_q == PhaseLook || phase_q == PhaseReread)) begin
        search_reads_q <= search_reads_q + 8'd1;
      end
    end
  end

  assign write_target = '{way: acc_q.way, bucket: acc_q.bucket[acc_q.way], slot: dest_slot_q};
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
          if (path_idx_t'(other) < len_q && path_q[entry] == path_q[other]) begin
            path_unique = 1'b0;
          end
        end
      end
    end
  end

  // Check that no write scrubs or changes a victim that is still on the path. In cycle M of a
  // move the entry at move_q is the slot being taken over. By cycle W move_q has counted down,
  // so the entries up to move_q are exactly those still held, for a move and a refresh alike.
  always_comb begin
    path_scrubbed = 1'b0;
    path_kept     = 1'b1;
    for (int unsigned entry = 0; entry < PathDepth; entry++) begin
      kac_flow_pos_t victim;
      logic          held;
      victim = path_q[entry];
      held = command_active_q && path_idx_t'(entry) < len_q
          && (phase_q != PhaseMove || path_idx_t'(entry) <= move_q)
          && acc_q.write_ways[victim.way] && acc_q.bucket[victim.way] == victim.bucket;
      if (modify && held && !(acc_q.op == OpCommand && phase_q == PhaseMove
                              && path_idx_t'(entry) == move_q)) begin
        if (scrub[victim.way][victim.slot] || drop[victim.way][victim.slot]) begin
          path_scrubbed = 1'b1;
        end
      end
      if (state_q == StWrite && held && status_q[victim.way][victim.slot].valid) begin
        if (new_word[victim.way][victim.slot].valid != '1
            || new_word[victim.way][victim.slot].body != rdata_i[victim.way][victim.slot].body
            || new_word[victim.way][victim.slot].parity
            != rdata_i[victim.way][victim.slot].parity) begin
          path_kept = 1'b0;
        end
      end
    end
  end

  assign source_clean = slot_clean[!acc_q.way][acc_q.source_slot];
  assign refresh_meets_bad_victim = modify && acc_q.op == OpRefresh
      && (on_path & slot_bad[acc_q.way]) != '0;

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
  // The write data of a waiting read follows the read data and is not part of the request
  `KAC_ASSERT_HANDSHAKE(upd_req, req_o.valid, gnt_i, {req_o.write, req_o.lock, req_o.way_en,
                                                      req_o.bucket})
  `KAC_ASSERT(upd_gnt_requested, gnt_i |-> req_o.valid)
  `KAC_ASSERT(upd_way_enabled, req_o.valid |-> req_o.way_en != '0)
  `KAC_ASSERT(upd_write_granted, state_q == StWrite |-> gnt_i)
  `KAC_ASSERT(upd_hash_pending_write, hash_pending_q |-> state_q == StWrite)
  `KAC_ASSERT(upd_lock_write,
              req_o.valid && req_o.lock && gnt_i |-> ##3 req_o.valid && req_o.write && gnt_i)
  `KAC_ASSERT(upd_lock_ways, state_q == StWrite |-> (acc_q.write_ways & ~acc_q.read_ways) == '0)
  `KAC_ASSERT(upd_data_cycle, state_q == StData |-> data_i.update)
  `KAC_ASSERT(upd_rmw_data_held,
              (state_q == StModify || state_q == StWrite) && acc_q.lock |-> $stable(rdata_i))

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
  `KAC_ASSERT(upd_candidate_left, look_issue |-> cand_q[cand_slot_q])
  `KAC_ASSERT(upd_step_candidate, step_begin && next_hash |-> candidates != '0)
  `KAC_ASSERT(upd_dest_open,
              command_modify && phase_q == PhaseMove && move_q == len_q |-> open_found)
  `KAC_ASSERT(
      upd_move_ways,
      command_go && phase_q == PhaseMove && move_q != '0 |-> move_source.way != move_dest.way)
  `KAC_ASSERT(upd_copy_first, copy_first)
  `KAC_ASSERT(upd_path_not_scrubbed, !path_scrubbed)
  `KAC_ASSERT(upd_path_kept, path_kept)
  `KAC_ASSERT(upd_search_reads, command_active_q |-> 32'(search_reads_q) + 1 <= 5 * 32'(kick_q))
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

  `KAC_COVER(upd_refresh_in_search,
             refresh_pop_o && command_active_q && (phase_q == PhaseLook || phase_q == PhaseReread))
  `KAC_COVER(upd_refresh_in_chain, refresh_pop_o && command_active_q && phase_q == PhaseMove)
  `KAC_COVER(upd_refresh_holds_bad_victim, refresh_meets_bad_victim)
  `KAC_COVER(upd_full_at_bound, failed && phase_q == PhaseLook)
  `KAC_COVER(upd_full_no_victim, failed && step_begin)
  `KAC_COVER(upd_chain_at_bound, path_complete && len_q + path_idx_t'(1) == path_idx_t'(kick_q))
  `KAC_COVER(upd_lookahead_direct, look_direct)
  `KAC_COVER(upd_path_by_second, path_complete && cand_rank_q == 2'd1)
  `KAC_COVER(upd_path_by_third, path_complete && cand_rank_q == 2'd2)
  `KAC_COVER(upd_path_by_fourth, path_complete && cand_rank_q == 2'd3)
  `KAC_COVER(upd_insert_over_bad, inserted && scrub_found && phase_q == PhaseFirst)
  `KAC_COVER(upd_move_gone_victim, chain_move_q && state_q == StWrite && !source_valid)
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
      assert (!path_scrubbed);
      assert (path_kept);
      assert (!command_active_q || 32'(search_reads_q) + 1 <= 5 * 32'(kick_q));
      assert (!(cmd_done_o && cmd_status_o.moves != '0) || victims_copied);
      assert (!command_busy_q || command_cycles_q <= command_bound);
      assert (!refresh_pop_o || refresh_valid_i);
      assert (!(refresh_pop_o && last_refresh_q) || !command_active_q);
      assert (!step_take_o || !command_active_q);
      assert (!(command_modify && phase_q == PhaseMove && move_q == len_q) || open_found);
    end
  end
`endif

  `KAC_STATIC_ASSERT(upd_buckets_power_of_two, (Buckets & (Buckets - 1)) == 0)
  `KAC_STATIC_ASSERT(upd_buckets_range, Buckets >= 4 && Buckets <= FlowBucketsFull)
  `KAC_STATIC_ASSERT(upd_path_index, PathDepth <= 2 ** FlowKickW)

endmodule
