// Flow update engine checks

`include "kac_assert.svh"

module kac_flow_upd_check
  import kac_pkg::*;
  import kac_flow_pkg::*;
#(
    parameter int unsigned Buckets = FlowBucketsFull
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input kac_flow_kick_t                   kick_bound_i,
    input logic                             cmd_valid_i,
    input logic                             cmd_ready_o,
    input kac_flow_cmd_t                    cmd_i,
    input logic                             cmd_done_o,
    input kac_flow_upd_req_t                req_o,
    input logic                             gnt_i,
    input kac_flow_lookup_t                 key_o,
    input kac_flow_data_t                   data_i,
    input kac_flow_word_t    [FlowWays-1:0] rdata_i
);

  localparam int unsigned IndexW = $clog2(Buckets);
  localparam int unsigned RmwCycles = 5;

  typedef logic [31:0] cycle_t;

  // Longest command at the kick bound taken with it. Each access can follow one refresh and
  // wait one cycle for a lookup, ten cycles in all, so a flush takes 10 B + 1 cycles and an
  // INSERT 60 K + 12, six accesses for each victim after its first read-modify-write.
  function automatic cycle_t command_bound(kac_flow_kick_t kicks);
    cycle_t flush_bound;
    cycle_t insert_bound;
    flush_bound  = 10 * Buckets + 1;
    insert_bound = 60 * cycle_t'(kicks) + 12;
    return (flush_bound > insert_bound) ? flush_bound : insert_bound;
  endfunction

  // Other bucket of a stored flow
  function automatic kac_flow_bucket_t other_bucket(kac_flow_slot_t slot, logic way);
    logic [CrcW-1:0] crc;
    kac_flow_pair_t pair;
    crc = '1;
    crc = kac_crc_pkg::crc_byte(crc, 8'(slot.body.table_id));
    for (int byte_index = FlowKeyBytes - 1; byte_index >= 0; byte_index--) begin
      crc = kac_crc_pkg::crc_byte(crc, slot.body.key[8*byte_index+:8]);
    end
    pair = flow_buckets(~crc, IndexW);
    return pair[!way];
  endfunction

  function automatic logic same_flow(kac_flow_slot_t a, kac_flow_slot_t b);
    return flow_valid(b) && flow_clean(b) && a.body.table_id == b.body.table_id &&
        a.body.key == b.body.key;
  endfunction

  logic cmd_fire;
  logic read_fire;
  logic write_fire;
  logic lock_fire;

  assign cmd_fire   = cmd_valid_i && cmd_ready_o;
  assign read_fire  = req_o.valid && gnt_i && !req_o.write;
  assign write_fire = req_o.valid && gnt_i && req_o.write;
  assign lock_fire  = read_fire && req_o.lock;

  // Follow each command from its take to its done pulse
  logic          busy_q;
  cycle_t        cycles_q;
  cycle_t        bound_q;
  kac_flow_cmd_t cmd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      cycles_q <= '0;
      bound_q  <= '0;
      cmd_q    <= '0;
    end else if (cmd_fire) begin
      busy_q   <= 1'b1;
      cycles_q <= cycle_t'(1);
      bound_q  <= command_bound(kick_bound_i);
      cmd_q    <= cmd_i;
    end else if (cmd_done_o) begin
      busy_q <= 1'b0;
    end else if (busy_q) begin
      cycles_q <= cycles_q + cycle_t'(1);
    end
  end

  // Follow the lock from the memory's side
  logic                          lock_open_q;
  logic           [         1:0] lock_cycle_q;
  logic           [FlowWays-1:0] lock_ways_q;
  kac_flow_pair_t                lock_bucket_q;
  logic                          write_in_lock;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_open_q   <= 1'b0;
      lock_cycle_q  <= '0;
      lock_ways_q   <= '0;
      lock_bucket_q <= '0;
    end else if (lock_fire) begin
      lock_open_q   <= 1'b1;
      lock_cycle_q  <= 2'd1;
      lock_ways_q   <= req_o.way_en;
      lock_bucket_q <= req_o.bucket;
    end else if (write_fire) begin
      lock_open_q  <= 1'b0;
      lock_cycle_q <= '0;
    end else if (lock_open_q && lock_cycle_q != 2'd3) begin
      lock_cycle_q <= lock_cycle_q + 2'd1;
    end
  end

  always_comb begin
    write_in_lock = (req_o.way_en & ~lock_ways_q) == '0;
    for (int unsigned way = 0; way < FlowWays; way++) begin
      if (req_o.way_en[way] && req_o.bucket[way] != lock_bucket_q[way]) begin
        write_in_lock = 1'b0;
      end
    end
  end

  // Keep the words that each locking read returned, for the write that ends its lock
  logic                          data_lock_q;
  logic           [FlowWays-1:0] data_ways_q;
  kac_flow_word_t [FlowWays-1:0] lock_words_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_lock_q <= 1'b0;
      data_ways_q <= '0;
    end else begin
      data_lock_q <= lock_fire;
      if (read_fire) begin
        data_ways_q <= req_o.way_en;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_lock_q) begin
      lock_words_q <= rdata_i;
    end
  end

  // Shadow the flow memory from the engine's writes and from every read seen in a data cycle.
  // Reads refresh the shadow because the testbench flips stored bits behind the ports.
  kac_flow_word_t shadow_q    [FlowWays][Buckets];
  logic           known_q     [FlowWays][Buckets];
  logic           keeps_flows;
  logic           flow_lost_q;

  // Flows stay in place during INSERT, SEARCH and READ, and during DELETE for any other key
  assign keeps_flows = busy_q && (cmd_q.code inside {CmdInsert, CmdSearch, CmdRead, CmdDelete});

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flow_lost_q <= 1'b0;
      for (int unsigned way = 0; way < FlowWays; way++) begin
        for (int unsigned bucket = 0; bucket < Buckets; bucket++) begin
          known_q[way][bucket] <= 1'b0;
        end
      end
    end else begin
      flow_lost_q <= 1'b0;
      for (int unsigned way = 0; way < FlowWays; way++) begin
        if (data_i.lookup || (data_i.update && data_ways_q[way])) begin
          shadow_q[way][data_i.bucket[way][IndexW-1:0]] <= rdata_i[way];
          known_q[way][data_i.bucket[way][IndexW-1:0]]  <= 1'b1;
        end
      end
      if (write_fire) begin
        for (int unsigned way = 0; way < FlowWays; way++) begin
          if (req_o.way_en[way]) begin
            shadow_q[way][req_o.bucket[way][IndexW-1:0]] <= req_o.wdata[way];
            known_q[way][req_o.bucket[way][IndexW-1:0]]  <= 1'b1;
            if (keeps_flows && lock_open_q) begin
              flow_lost_q <= flow_lost_q || lost(way);
            end
          end
        end
      end
    end
  end

  // Find a clean flow that a write removes from its bucket and that is not in its other bucket
  function automatic logic lost(int unsigned way);
    kac_flow_word_t   old_word;
    kac_flow_word_t   new_word;
    kac_flow_word_t   other_word;
    kac_flow_bucket_t other;
    logic             found;
    logic             missing;
    missing  = 1'b0;
    old_word = lock_words_q[way];
    new_word = req_o.wdata[way];
    for (int unsigned slot = 0; slot < FlowSlots; slot++) begin
      if (flow_valid(
              old_word[slot]
          ) && flow_clean(
              old_word[slot]
          ) && !(cmd_q.code == CmdDelete && old_word[slot].body.table_id == key_o.table_id &&
                 old_word[slot].body.key == key_o.key)) begin
        found = 1'b0;
        for (int unsigned other_slot = 0; other_slot < FlowSlots; other_slot++) begin
          found = found || same_flow(old_word[slot], new_word[other_slot]);
        end
        other = other_bucket(old_word[slot], 1'(way));
        other_word = (req_o.way_en[!way] && req_o.bucket[!way] == other) ? req_o.wdata[!way]
            : shadow_q[!way][other[IndexW-1:0]];
        if (known_q[!way][other[IndexW-1:0]]
            || (req_o.way_en[!way] && req_o.bucket[!way] == other)) begin
          for (int unsigned other_slot = 0; other_slot < FlowSlots; other_slot++) begin
            found = found || same_flow(old_word[slot], other_word[other_slot]);
          end
        end
        missing = missing || !found;
      end
    end
    return missing;
  endfunction

  // Every command ends within its bound, with one done pulse
  `KAC_ASSERT(flow_upd_command_time, busy_q |-> cycles_q <= bound_q)
  `KAC_ASSERT(flow_upd_done_taken, cmd_done_o |-> busy_q)

  // An installed flow never leaves both of its buckets during a command that keeps it
  `KAC_ASSERT(flow_upd_flow_kept, !flow_lost_q)

  // A locking read is followed by its write three cycles later, within its ways and buckets
  `KAC_ASSERT(flow_upd_lock_quiet, lock_open_q && lock_cycle_q != 2'd3 |-> !req_o.valid)
  `KAC_ASSERT(flow_upd_lock_write,
              lock_open_q && lock_cycle_q == 2'd3 |-> req_o.valid && req_o.write && write_in_lock)

  `KAC_COVER(flow_upd_cover_long_insert,
             cmd_done_o && cmd_q.code == CmdInsert && cycles_q > cycle_t'(4 * RmwCycles))

endmodule

`ifndef KAC_GATE
bind kac_flow_upd kac_flow_upd_check #(
    .Buckets(Buckets)
) u_flow_upd_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .kick_bound_i(kick_bound_i),
    .cmd_valid_i (cmd_valid_i),
    .cmd_ready_o (cmd_ready_o),
    .cmd_i       (cmd_i),
    .cmd_done_o  (cmd_done_o),
    .req_o       (req_o),
    .gnt_i       (gnt_i),
    .key_o       (key_o),
    .data_i      (data_i),
    .rdata_i     (rdata_i)
);
`endif
