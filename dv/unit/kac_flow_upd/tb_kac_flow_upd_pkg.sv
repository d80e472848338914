// Flow slot and hash model

package tb_kac_flow_upd_pkg;

  // Slot layout of the flow memory
  localparam int unsigned SlotW = 350;
  localparam int unsigned WordSlots = 4;
  localparam int unsigned WordW = WordSlots * SlotW;
  localparam int unsigned BodyW = 332;
  localparam int unsigned KeyBits = 296;
  localparam int unsigned BodySlices = 11;
  localparam int unsigned ValidLsb = 347;
  localparam int unsigned AgeParityBit = 346;
  localparam int unsigned AgeLsb = 343;
  localparam int unsigned ParityLsb = 332;
  localparam int unsigned StaticBit = 331;
  localparam int unsigned TableLsb = 328;
  localparam int unsigned ActionLsb = 312;
  localparam int unsigned FlowIdLsb = 296;

  typedef logic [SlotW-1:0] slot_t;
  typedef logic [WordW-1:0] word_t;
  typedef logic [KeyBits-1:0] key_t;

  // Flow as installed, key masked
  typedef struct packed {
    logic [2:0]  table_id;
    key_t        key;
    logic [15:0] action;
    logic [15:0] flow_id;
    logic        static_flow;
  } flow_t;

  function automatic slot_t get_slot(word_t word, int unsigned slot);
    /* verilator no_inline_task */
    return word[slot*SlotW+:SlotW];
  endfunction

  function automatic word_t put_slot(word_t word, int unsigned slot, slot_t value);
    /* verilator no_inline_task */
    word[slot*SlotW+:SlotW] = value;
    return word;
  endfunction

  // Even parity of each 32-bit body slice, the last one 12 bits wide
  function automatic logic [BodySlices-1:0] body_parity(logic [BodyW-1:0] body);
    /* verilator no_inline_task */
    logic [BodySlices-1:0] parity;
    for (int slice = 0; slice < BodySlices - 1; slice++) begin
      parity[slice] = ^body[32*slice+:32];
    end
    parity[BodySlices-1] = ^body[BodyW-1:32*(BodySlices-1)];
    return parity;
  endfunction

  function automatic logic is_valid(slot_t slot);
    /* verilator no_inline_task */
    return $countones(slot[ValidLsb+:3]) >= 2;
  endfunction

  function automatic logic is_clean(slot_t slot);
    /* verilator no_inline_task */
    return body_parity(
        slot[BodyW-1:0]
    ) == slot[ParityLsb+:BodySlices] && (^slot[AgeLsb+:3]) == slot[AgeParityBit];
  endfunction

  function automatic logic is_bad(slot_t slot);
    /* verilator no_inline_task */
    return is_valid(slot) && !is_clean(slot);
  endfunction

  function automatic logic [2:0] slot_table(slot_t slot);
    /* verilator no_inline_task */
    return slot[TableLsb+:3];
  endfunction

  function automatic key_t slot_key(slot_t slot);
    /* verilator no_inline_task */
    return slot[KeyBits-1:0];
  endfunction

  function automatic logic [2:0] slot_age(slot_t slot);
    /* verilator no_inline_task */
    return slot[AgeLsb+:3];
  endfunction

  function automatic logic slot_static(slot_t slot);
    /* verilator no_inline_task */
    return slot[StaticBit];
  endfunction

  function automatic logic [15:0] slot_action(slot_t slot);
    /* verilator no_inline_task */
    return slot[ActionLsb+:16];
  endfunction

  function automatic logic [15:0] slot_flow_id(slot_t slot);
    /* verilator no_inline_task */
    return slot[FlowIdLsb+:16];
  endfunction

  // New or changed flow, every parity bit computed
  function automatic slot_t seal(flow_t flow, logic [2:0] age);
    /* verilator no_inline_task */
    slot_t slot;
    logic [BodyW-1:0] body;
    body = {flow.static_flow, flow.table_id, flow.action, flow.flow_id, flow.key};
    slot = '0;
    slot[BodyW-1:0] = body;
    slot[ParityLsb+:BodySlices] = body_parity(body);
    slot[AgeLsb+:3] = age;
    slot[AgeParityBit] = ^age;
    slot[ValidLsb+:3] = 3'b111;
    return slot;
  endfunction

  // Age change, body and body parity copied as read
  function automatic slot_t with_age(slot_t slot, logic [2:0] age);
    /* verilator no_inline_task */
    slot[AgeLsb+:3] = age;
    slot[AgeParityBit] = ^age;
    slot[ValidLsb+:3] = 3'b111;
    return slot;
  endfunction

  // Slot that an operation leaves alone: empty and bad slots are written as zeros
  function automatic slot_t keep(slot_t slot);
    /* verilator no_inline_task */
    if (!is_valid(slot) || !is_clean(slot)) return '0;
    slot[ValidLsb+:3] = 3'b111;
    return slot;
  endfunction

  function automatic word_t keep_word(word_t word);
    /* verilator no_inline_task */
    for (int slot = 0; slot < WordSlots; slot++) begin
      word = put_slot(word, slot, keep(get_slot(word, slot)));
    end
    return word;
  endfunction

  function automatic flow_t slot_flow(slot_t slot);
    /* verilator no_inline_task */
    flow_t flow;
    flow.table_id = slot_table(slot);
    flow.key = slot_key(slot);
    flow.action = slot_action(slot);
    flow.flow_id = slot_flow_id(slot);
    flow.static_flow = slot_static(slot);
    return flow;
  endfunction

  // Valid clean slot holding the table ID and key
  function automatic logic holds(slot_t slot, logic [2:0] table_id, key_t key);
    /* verilator no_inline_task */
    return is_valid(
        slot
    ) && is_clean(
        slot
    ) && slot_table(
        slot
    ) == table_id && slot_key(
        slot
    ) == key;
  endfunction

  // Valid slot holding the table ID and key, clean or not
  function automatic logic keyed(slot_t slot, logic [2:0] table_id, key_t key);
    /* verilator no_inline_task */
    return is_valid(slot) && slot_table(slot) == table_id && slot_key(slot) == key;
  endfunction

  function automatic int unsigned count_valid(word_t word);
    /* verilator no_inline_task */
    int unsigned count;
    count = 0;
    for (int slot = 0; slot < WordSlots; slot++) begin
      if (is_valid(get_slot(word, slot))) count++;
    end
    return count;
  endfunction

  function automatic logic [WordSlots-1:0] bad_mask(word_t word);
    /* verilator no_inline_task */
    logic [WordSlots-1:0] mask;
    for (int slot = 0; slot < WordSlots; slot++) mask[slot] = is_bad(get_slot(word, slot));
    return mask;
  endfunction

  // Slot whose majority valid is clear
  function automatic logic has_empty(word_t word);
    /* verilator no_inline_task */
    for (int slot = 0; slot < WordSlots; slot++) begin
      if (!is_valid(get_slot(word, slot))) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Lowest empty slot, or with bad_free the lowest empty or bad slot, or -1
  function automatic int lowest_free(word_t word, logic bad_free);
    /* verilator no_inline_task */
    slot_t slot;
    for (int index = 0; index < WordSlots; index++) begin
      slot = get_slot(word, index);
      if (!is_valid(slot) || (bad_free && !is_clean(slot))) return index;
    end
    return -1;
  endfunction

  // zlib CRC-32 of the table byte and the 37 key bytes, most significant first
  function automatic logic [31:0] flow_hash(logic [2:0] table_id, key_t key);
    /* verilator no_inline_task */
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    crc = kac_crc_pkg::crc_byte(crc, {5'b0, table_id});
    for (int index = KeyBits / 8 - 1; index >= 0; index--) begin
      crc = kac_crc_pkg::crc_byte(crc, key[8*index+:8]);
    end
    return ~crc;
  endfunction

  // Way 0 takes the low bucket_bits of the CRC, way 1 the high ones
  function automatic int unsigned bucket_of(logic [31:0] crc, int unsigned way,
                                            int unsigned bucket_bits);
    /* verilator no_inline_task */
    if (way == 0) return int'(crc & ((32'd1 << bucket_bits) - 1));
    return int'(crc >> (32 - bucket_bits));
  endfunction

  // Clear the upper 96 bits of both addresses of an IPv4 key
  function automatic key_t mask_key(key_t key, logic ipv6);
    /* verilator no_inline_task */
    if (!ipv6) begin
      key[295:200] = '0;
      key[167:72]  = '0;
    end
    return key;
  endfunction

endpackage
