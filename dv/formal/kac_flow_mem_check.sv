// Flow memory arbiter checks

`include "kac_assert.svh"

module kac_flow_mem_check
  import kac_pkg::*;
  import kac_flow_pkg::*;
#(
    parameter int unsigned Buckets = FlowBucketsFull
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                lookup_valid_i,
    input logic                                lookup_ready_o,
    input kac_flow_lookup_req_t                lookup_i,
    input kac_flow_upd_req_t                   upd_req_i,
    input logic                                upd_gnt_o,
    input kac_flow_data_t                      data_o,
    input kac_flow_word_t       [FlowWays-1:0] rdata_o,
    input kac_flow_word_t                      ram_way0_i    [Buckets],
    input kac_flow_word_t                      ram_way1_i    [Buckets]
);

  localparam int unsigned IndexW = $clog2(Buckets);
  localparam int unsigned LockWriteCycle = 3;
  localparam int unsigned LookupWaitMax = 4;

  typedef logic [2:0] count_t;

  logic lookup_fire;
  logic upd_fire;
  logic upd_read;
  logic upd_write;
  logic lock_read;

  assign lookup_fire = lookup_valid_i && lookup_ready_o;
  assign upd_fire    = upd_req_i.valid && upd_gnt_o;
  assign upd_read    = upd_fire && !upd_req_i.write;
  assign upd_write   = upd_fire && upd_req_i.write;
  assign lock_read   = upd_read && upd_req_i.lock;

  // Follow the lock from the engine's side
  logic                          lock_open_q;
  count_t                        lock_cycle_q;
  logic           [FlowWays-1:0] lock_ways_q;
  kac_flow_pair_t                lock_bucket_q;
  logic                          write_in_lock;
  logic                          lock_write_due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_open_q   <= 1'b0;
      lock_cycle_q  <= '0;
      lock_ways_q   <= '0;
      lock_bucket_q <= '0;
    end else if (lock_read) begin
      lock_open_q   <= 1'b1;
      lock_cycle_q  <= count_t'(1);
      lock_ways_q   <= upd_req_i.way_en;
      lock_bucket_q <= upd_req_i.bucket;
    end else if (lock_open_q && upd_write) begin
      lock_open_q  <= 1'b0;
      lock_cycle_q <= '0;
    end else if (lock_open_q && lock_cycle_q != '1) begin
      lock_cycle_q <= lock_cycle_q + count_t'(1);
    end
  end

  assign lock_write_due = lock_open_q && lock_cycle_q == count_t'(LockWriteCycle);

  always_comb begin
    write_in_lock = (upd_req_i.way_en & ~lock_ways_q) == '0;
    for (int unsigned way = 0; way < FlowWays; way++) begin
      if (upd_req_i.way_en[way] && upd_req_i.bucket[way] != lock_bucket_q[way]) begin
        write_in_lock = 1'b0;
      end
    end
  end

  // Count the cycles each requester has waited
  count_t lookup_wait_q;
  count_t upd_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_wait_q <= '0;
      upd_wait_q    <= '0;
    end else begin
      if (lookup_valid_i && !lookup_ready_o) begin
        lookup_wait_q <= (lookup_wait_q == '1) ? lookup_wait_q : lookup_wait_q + count_t'(1);
      end else begin
        lookup_wait_q <= '0;
      end
      if (upd_req_i.valid && !upd_gnt_o) begin
        upd_wait_q <= (upd_wait_q == '1) ? upd_wait_q : upd_wait_q + count_t'(1);
      end else begin
        upd_wait_q <= '0;
      end
    end
  end

  // Record each granted read for its data cycle, with the words the way RAMs hold. The words are
  // taken from the RAM arrays rather than from a shadow of the writes, because the testbench
  // flips stored bits behind the ports to inject parity errors.
  logic                            read_lookup_q;
  logic                            read_upd_q;
  logic             [FlowWays-1:0] read_ways_q;
  kac_flow_pair_t                  read_bucket_q;
  kac_flow_lookup_t                read_meta_q;
  kac_flow_word_t   [FlowWays-1:0] read_expect_q;
  logic             [FlowWays-1:0] read_ok;
  logic             [FlowWays-1:0] write_ways_q;
  kac_flow_pair_t                  write_bucket_q;
  kac_flow_word_t   [FlowWays-1:0] write_data_q;
  logic             [FlowWays-1:0] write_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_lookup_q <= 1'b0;
      read_upd_q    <= 1'b0;
      write_ways_q  <= '0;
    end else begin
      read_lookup_q <= lookup_fire;
      read_upd_q    <= upd_read;
      write_ways_q  <= upd_write ? upd_req_i.way_en : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_fire || upd_read) begin
      read_ways_q   <= lookup_fire ? '1 : upd_req_i.way_en;
      read_bucket_q <= lookup_fire ? lookup_i.bucket : upd_req_i.bucket;
      read_meta_q   <= lookup_i.lookup;
      for (int unsigned way = 0; way < FlowWays; way++) begin
        logic [IndexW-1:0] index;
        index = lookup_fire ? lookup_i.bucket[way][IndexW-1:0] : upd_req_i.bucket[way][IndexW-1:0];
        read_expect_q[way] <= (way == 0) ? ram_way0_i[index] : ram_way1_i[index];
      end
    end
    write_bucket_q <= upd_req_i.bucket;
    write_data_q   <= upd_req_i.wdata;
  end

  always_comb begin
    for (int unsigned way = 0; way < FlowWays; way++) begin
      read_ok[way] = !read_ways_q[way] || (rdata_o[way] == read_expect_q[way]);
      write_ok[way] = !write_ways_q[way] || (((way == 0) ?
          ram_way0_i[write_bucket_q[way][IndexW-1:0]] :
          ram_way1_i[write_bucket_q[way][IndexW-1:0]]) == write_data_q[way]);
    end
  end

  // Neighbours' contracts
  `KAC_ASSERT(flow_mem_env_lookup_hold,
              lookup_valid_i && !lookup_ready_o |=> lookup_valid_i && $stable(lookup_i))
  `KAC_ASSERT(flow_mem_env_lock_quiet,
              lock_open_q && lock_cycle_q < count_t'(LockWriteCycle) |-> !upd_req_i.valid)
  `KAC_ASSERT(flow_mem_env_lock_write,
              lock_write_due |-> upd_req_i.valid && upd_req_i.write && write_in_lock)
  `KAC_ASSERT(flow_mem_env_upd_ways, upd_req_i.valid |-> upd_req_i.way_en != '0)

  // No lookup between a locking read and its write
  `KAC_ASSERT(flow_mem_lock_no_lookup, lock_open_q || lock_read |-> !lookup_fire)

  // Waits are bounded
  `KAC_ASSERT(flow_mem_lookup_wait,
              lookup_valid_i && lookup_wait_q >= count_t'(LookupWaitMax) |-> lookup_ready_o)
  `KAC_ASSERT(flow_mem_upd_wait, upd_req_i.valid && upd_wait_q != '0 |-> upd_gnt_o)

  // One access a cycle on each way
  `KAC_ASSERT(flow_mem_one_access, !(lookup_ready_o && upd_gnt_o))
  `KAC_ASSERT(flow_mem_grant_requested,
              (!lookup_ready_o || lookup_valid_i) && (!upd_gnt_o || upd_req_i.valid))
  `KAC_ASSERT(flow_mem_grant_busy,
              lookup_valid_i || upd_req_i.valid |-> lookup_ready_o || upd_gnt_o || lock_open_q)

  // Data cycle
  `KAC_ASSERT(flow_mem_data_owner, data_o.lookup == read_lookup_q && data_o.update == read_upd_q)
  `KAC_ASSERT(flow_mem_data_meta, read_lookup_q |-> data_o.meta == read_meta_q)
  `KAC_ASSERT(flow_mem_data_bucket, read_lookup_q || read_upd_q |-> data_o.bucket == read_bucket_q)
  `KAC_ASSERT(flow_mem_read_word, read_lookup_q || read_upd_q |-> &read_ok)
  `KAC_ASSERT(flow_mem_write_word, &write_ok)

  `KAC_COVER(flow_mem_cover_long_wait, lookup_fire && lookup_wait_q == count_t'(LookupWaitMax))
  `KAC_COVER(flow_mem_cover_write_wait, upd_write && lookup_valid_i)

  // Requesters stay idle in reset
  flow_mem_env_reset_idle :
  assert property (@(posedge clk_i) !rst_ni |-> !lookup_valid_i && !upd_req_i.valid)
  else $error("%m: flow_mem_env_reset_idle failed");

endmodule

// The netlist has no unit boundaries and the macro build no RAM arrays to compare with
`ifndef KAC_GATE
`ifndef KAC_MACROS
bind kac_flow_mem kac_flow_mem_check #(
    .Buckets(Buckets)
) u_flow_mem_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .lookup_valid_i(lookup_valid_i),
    .lookup_ready_o(lookup_ready_o),
    .lookup_i      (lookup_i),
    .upd_req_i     (upd_req_i),
    .upd_gnt_o     (upd_gnt_o),
    .data_o        (data_o),
    .rdata_o       (rdata_o),
    .ram_way0_i    (g_way[0].u_ram.mem),
    .ram_way1_i    (g_way[1].u_ram.mem)
);
`endif
`endif
