// Flow memory and arbiter

`include "kac_assert.svh"

module kac_flow_mem
  import kac_pkg::*;
  import kac_flow_pkg::*;
#(
    parameter int unsigned Buckets = FlowBucketsFull
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup reads
    input  logic                 lookup_valid_i,
    output logic                 lookup_ready_o,
    input  kac_flow_lookup_req_t lookup_i,

    // Update engine accesses
    input  kac_flow_upd_req_t upd_req_i,
    output logic              upd_gnt_o,

    // Data cycle
    output kac_flow_data_t                data_o,
    output kac_flow_word_t [FlowWays-1:0] rdata_o
);

  localparam int unsigned IndexW = $clog2(Buckets);
  localparam int unsigned WordW = $bits(kac_flow_word_t);

  typedef logic [IndexW-1:0] index_t;

  logic                            lock_q;
  logic                            last_upd_q;
  logic                            lookup_gnt;
  logic                            upd_gnt;
  logic                            upd_read;
  logic                            lock_start;
  logic                            lock_end;
  logic             [FlowWays-1:0] ram_ce;
  logic             [FlowWays-1:0] ram_we;
  logic                            read_owner_lookup_q;
  logic                            read_owner_upd_q;
  kac_flow_lookup_t                read_meta_q;
  kac_flow_pair_t                  read_bucket_q;

  // Grant lookups outside a lock, alternating with the engine
  assign lookup_gnt = lookup_valid_i && !lock_q && (!upd_req_i.valid || last_upd_q);
  assign upd_gnt = upd_req_i.valid && (lock_q || !lookup_valid_i || !last_upd_q);
  assign upd_read = upd_gnt && !upd_req_i.write;

  assign lookup_ready_o = lookup_gnt;
  assign upd_gnt_o = upd_gnt;

  // Hold the lock from the locking read to the write
  assign lock_start = upd_read && upd_req_i.lock;
  assign lock_end = upd_gnt && upd_req_i.write && lock_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q     <= 1'b0;
      last_upd_q <= 1'b0;
    end else begin
      if (lock_start) begin
        lock_q <= 1'b1;
      end else if (lock_end) begin
        lock_q <= 1'b0;
      end
      if (upd_gnt) begin
        last_upd_q <= 1'b1;
      end else if (lookup_gnt) begin
        last_upd_q <= 1'b0;
      end
    end
  end

  // Drive each way from the requester granted. Address and write data come from request
  // fields without reset, so that a reset can stop an access but never move a write.
  for (genvar way = 0; way < FlowWays; way++) begin : g_way
    index_t ram_addr;

    assign ram_ce[way] = lookup_gnt || (upd_gnt && upd_req_i.way_en[way]);
    assign ram_we[way] = upd_gnt && upd_req_i.write;
    assign ram_addr = upd_gnt ? index_t'(upd_req_i.bucket[way]) : index_t'(lookup_i.bucket[way]);

    kac_flow_ram #(
        .Depth(Buckets),
        .Width(WordW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .ce_i   (ram_ce[way]),
        .we_i   (ram_we[way]),
        .addr_i (ram_addr),
        .wdata_i(upd_req_i.wdata[way]),
        .rdata_o(rdata_o[way])
    );
  end

  // Record the owner of each read for its data cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_owner_lookup_q <= 1'b0;
      read_owner_upd_q    <= 1'b0;
    end else begin
      read_owner_lookup_q <= lookup_gnt;
      read_owner_upd_q    <= upd_read;
    end
  end

  always_ff @(posedge clk_i) begin
    read_meta_q   <= lookup_i.lookup;
    read_bucket_q <= upd_gnt ? upd_req_i.bucket : lookup_i.bucket;
  end

  assign data_o.lookup = read_owner_lookup_q;
  assign data_o.update = read_owner_upd_q;
  assign data_o.meta   = read_meta_q;
  assign data_o.bucket = read_bucket_q;

`ifndef SYNTHESIS
  `define KAC_FLOW_MEM_CHECKS
`elsif FORMAL
  `define KAC_FLOW_MEM_CHECKS
`endif

`ifdef KAC_FLOW_MEM_CHECKS
  localparam int unsigned LockWriteCycle = 3;
  localparam int unsigned LookupWaitMax = 4;

  typedef logic [1:0] lock_cycle_t;
  typedef logic [2:0] wait_count_t;

  lock_cycle_t                   lock_cycle_q;
  logic           [FlowWays-1:0] lock_ways_q;
  kac_flow_pair_t                lock_bucket_q;
  wait_count_t                   lookup_wait_q;
  logic                          upd_bucket_ok;
  logic                          lock_write_due;
  logic                          lock_write_match;

  // Count the cycles since the locking read and keep its ways and buckets
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_cycle_q  <= '0;
      lock_ways_q   <= '0;
      lock_bucket_q <= '0;
    end else if (lock_start) begin
      lock_cycle_q  <= lock_cycle_t'(1);
      lock_ways_q   <= upd_req_i.way_en;
      lock_bucket_q <= upd_req_i.bucket;
    end else if (lock_q && lock_cycle_q != lock_cycle_t'(LockWriteCycle)) begin
      lock_cycle_q <= lock_cycle_q + lock_cycle_t'(1);
    end
  end

  // Count the cycles a lookup request has waited
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_wait_q <= '0;
    end else if (lookup_valid_i && !lookup_gnt) begin
      lookup_wait_q <= (lookup_wait_q == '1) ? lookup_wait_q : lookup_wait_q + wait_count_t'(1);
    end else begin
      lookup_wait_q <= '0;
    end
  end

  // Check the lock write against the ways and buckets of its read
  assign lock_write_due = lock_q && (lock_cycle_q == lock_cycle_t'(LockWriteCycle));
  always_comb begin
    lock_write_match = (upd_req_i.way_en & ~lock_ways_q) == '0;
    upd_bucket_ok = 1'b1;
    for (int unsigned way = 0; way < FlowWays; way++) begin
      if (upd_req_i.way_en[way] && (upd_req_i.bucket[way] != lock_bucket_q[way])) begin
        lock_write_match = 1'b0;
      end
      if (upd_req_i.way_en[way] && (32'(upd_req_i.bucket[way]) >= Buckets)) begin
        upd_bucket_ok = 1'b0;
      end
    end
  end
`endif

`ifndef SYNTHESIS
  // Grants
  `KAC_ASSERT(mem_grant_one, !(lookup_gnt && upd_gnt))
  `KAC_ASSERT(mem_grant_requested, (!lookup_gnt || lookup_valid_i) && (!upd_gnt || upd_req_i.valid))
  `KAC_ASSERT(mem_grant_busy, lookup_valid_i || upd_req_i.valid |-> lookup_gnt || upd_gnt || lock_q)
  `KAC_ASSERT(mem_upd_way_en, upd_req_i.valid |-> upd_req_i.way_en != '0)
  `KAC_ASSERT(mem_upd_bucket_range, upd_req_i.valid |-> upd_bucket_ok)

  // Way controls, disabled ways idle
  `KAC_ASSERT(mem_way_lookup, lookup_gnt |-> ram_ce == '1 && ram_we == '0)
  `KAC_ASSERT(mem_way_upd,
              upd_gnt |-> ram_ce == upd_req_i.way_en && ram_we == {FlowWays{upd_req_i.write}})
  `KAC_ASSERT(mem_way_idle, !lookup_gnt && !upd_gnt |-> ram_ce == '0)

  // Lock
  `KAC_ASSERT(mem_lock_no_lookup, lock_q |-> !lookup_gnt)
  `KAC_ASSERT(mem_lock_no_relock,
              lock_q |-> !(upd_req_i.valid && upd_req_i.lock && !upd_req_i.write))
  `KAC_ASSERT(
      mem_lock_write_timing,
      lock_start |=> !upd_req_i.valid ##1 !upd_req_i.valid ##1 upd_req_i.valid && upd_req_i.write)
  `KAC_ASSERT(mem_lock_engine_idle, lock_q && !lock_write_due |-> !upd_req_i.valid)
  `KAC_ASSERT(mem_lock_write_due, lock_write_due |-> upd_req_i.valid && upd_req_i.write)
  `KAC_ASSERT(mem_lock_write_words, lock_write_due && upd_req_i.valid |-> lock_write_match)
  `KAC_ASSERT(mem_lock_released, lock_write_due |=> !lock_q)

  // Lookups
  `KAC_ASSERT(mem_lookup_wait, lookup_wait_q <= wait_count_t'(LookupWaitMax))
  `KAC_ASSERT(mem_lookup_wait_lock,
              lock_q |-> lock_cycle_q != '0 && 3'(lookup_wait_q) <= 3'(lock_cycle_q))
  `KAC_ASSERT(mem_lookup_wait_tie, lock_q || lookup_wait_q == '0 || last_upd_q)
  `KAC_ASSERT(mem_lookup_after_write, lock_end && lookup_valid_i |=> lookup_gnt)

  // The read data of a locking read stay on the outputs until the cycle after its write
  `KAC_ASSERT(mem_rdata_held, lock_q |=> $stable(rdata_o))

  // Data cycle
  `KAC_ASSERT(mem_data_one_owner, !(data_o.lookup && data_o.update))
  `KAC_ASSERT(mem_data_lookup, lookup_gnt |=> data_o.lookup && data_o.meta == $past(lookup_i.lookup
                                                                                       ))
  `KAC_ASSERT(mem_data_update, upd_read |=> data_o.update)
  `KAC_ASSERT_KNOWN(mem_lookup_ready_known, lookup_ready_o)
  `KAC_ASSERT_KNOWN(mem_upd_gnt_known, upd_gnt_o)

  `KAC_COVER(mem_lookup_waits_lock, lookup_wait_q == wait_count_t'(LookupWaitMax) && lookup_gnt)
  `KAC_COVER(mem_lookup_wins_tie, lookup_gnt && upd_req_i.valid)
  `KAC_COVER(mem_upd_wins_tie, upd_gnt && lookup_valid_i && !lock_q)
  `KAC_COVER(mem_one_way_write, upd_gnt && upd_req_i.write && upd_req_i.way_en != '1)
`endif

`ifdef FORMAL
  // Input contracts of the update engine and the front end
  logic                 lookup_wait_prev_q;
  kac_flow_lookup_req_t lookup_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_wait_prev_q <= 1'b0;
    end else begin
      lookup_wait_prev_q <= lookup_valid_i && !lookup_gnt;
    end
  end

  always_ff @(posedge clk_i) begin
    lookup_prev_q <= lookup_i;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (lock_q && !lock_write_due) begin
        assume (!upd_req_i.valid);
      end
      if (lock_write_due) begin
        assume (upd_req_i.valid && upd_req_i.write && lock_write_match);
      end
      if (lookup_wait_prev_q) begin
        assume (lookup_valid_i && lookup_i == lookup_prev_q);
      end
    end
  end

  // Properties
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (!(lookup_gnt && upd_gnt));
      assert (!lookup_gnt || lookup_valid_i);
      assert (!upd_gnt || upd_req_i.valid);
      assert (!lookup_gnt || (ram_ce == '1 && ram_we == '0));
      assert (!upd_gnt || (ram_ce == upd_req_i.way_en && ram_we == {FlowWays{upd_req_i.write}}));
      assert (lookup_gnt || upd_gnt || ram_ce == '0);
      assert (!(lock_q && lookup_gnt));
      assert (lookup_wait_q <= wait_count_t'(LookupWaitMax));
      assert (!(data_o.lookup && data_o.update));
    end
  end

  // Strengthen the induction: a lookup waiting through a lock has waited no longer than the
  // lock, and one waiting outside a lock has lost to the engine
  always_comb begin
    if (rst_ni) begin
      assert (!lock_q || (lock_cycle_q != '0 && 3'(lookup_wait_q) <= 3'(lock_cycle_q)));
      assert (lock_q || lookup_wait_q == '0 || last_upd_q);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover (lookup_wait_q == wait_count_t'(LookupWaitMax) && lookup_gnt);
      cover (lock_end && lookup_valid_i);
    end
  end
`endif

  `KAC_STATIC_ASSERT(mem_bucket_width, IndexW >= 1 && IndexW <= FlowBucketW)

endmodule
