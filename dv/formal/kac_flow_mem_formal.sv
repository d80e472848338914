// Flow memory proof harness

module kac_flow_mem_formal
  import kac_pkg::*;
  import kac_flow_pkg::*;
#(
    parameter int unsigned Buckets = 2
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 lookup_valid_i,
    input kac_flow_lookup_req_t lookup_i,
    input kac_flow_upd_req_t    upd_req_i
);

  localparam int unsigned IndexW = $clog2(Buckets);
  localparam int unsigned WordW = $bits(kac_flow_word_t);
  localparam int unsigned LockWriteCycle = 3;
  localparam int unsigned LookupWaitMax = 4;

  // Two bits of every word stand for the whole word, because a wrong address or a lost write
  // moves whole words and the other bits only slow the proof down.
  localparam int unsigned ProbeLow = 0;
  localparam int unsigned ProbeHigh = WordW - 1;

  typedef logic [1:0] probe_t;
  typedef logic [2:0] wait_t;
  typedef logic [1:0] lock_cycle_t;

  logic                          lookup_ready;
  logic                          upd_gnt;
  kac_flow_data_t                data;
  kac_flow_word_t [FlowWays-1:0] rdata;

  kac_flow_mem #(
      .Buckets(Buckets)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lookup_valid_i(lookup_valid_i),
      .lookup_ready_o(lookup_ready),
      .lookup_i      (lookup_i),
      .upd_req_i     (upd_req_i),
      .upd_gnt_o     (upd_gnt),
      .data_o        (data),
      .rdata_o       (rdata)
  );

  function automatic probe_t probe(kac_flow_word_t word);
    logic [WordW-1:0] bits;
    bits = word;
    return {bits[ProbeHigh], bits[ProbeLow]};
  endfunction

  // Start in reset
  logic init_q = 1'b1;
  always @(posedge clk_i) init_q <= 1'b0;

  logic lookup_fire;
  logic upd_fire;
  logic upd_read;
  logic lock_read;
  logic upd_write;

  assign lookup_fire = lookup_valid_i && lookup_ready;
  assign upd_fire    = upd_req_i.valid && upd_gnt;
  assign upd_read    = upd_fire && !upd_req_i.write;
  assign lock_read   = upd_read && upd_req_i.lock;
  assign upd_write  = upd_fire && upd_req_i.write;

  // Track the lock from the engine's side
  logic                          lock_open_q;
  lock_cycle_t                   lock_cycle_q;
  logic           [FlowWays-1:0] lock_ways_q;
  kac_flow_pair_t                lock_bucket_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lock_open_q  <= 1'b0;
      lock_cycle_q <= '0;
    end else if (lock_read) begin
      lock_open_q   <= 1'b1;
      lock_cycle_q  <= lock_cycle_t'(1);
      lock_ways_q   <= upd_req_i.way_en;
      lock_bucket_q <= upd_req_i.bucket;
    end else if (lock_open_q && upd_write) begin
      lock_open_q  <= 1'b0;
      lock_cycle_q <= '0;
    end else if (lock_open_q) begin
      lock_cycle_q <= lock_cycle_q + lock_cycle_t'(1);
    end
  end

  // Count the cycles a lookup and the engine have waited
  wait_t lookup_wait_q;
  wait_t upd_wait_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lookup_wait_q <= '0;
      upd_wait_q    <= '0;
    end else begin
      lookup_wait_q <= (lookup_valid_i && !lookup_ready && lookup_wait_q != '1) ?
          lookup_wait_q + wait_t'(1) : lookup_valid_i && !lookup_ready ? lookup_wait_q : '0;
      upd_wait_q <= (upd_req_i.valid && !upd_gnt && upd_wait_q != '1) ?
          upd_wait_q + wait_t'(1) : upd_req_i.valid && !upd_gnt ? upd_wait_q : '0;
    end
  end

  // Keep the last request for the hold rule of the front end
  logic                 lookup_held_q;
  kac_flow_lookup_req_t lookup_prev_q;

  always_ff @(posedge clk_i) begin
    lookup_held_q <= rst_ni && lookup_valid_i && !lookup_ready;
    lookup_prev_q <= lookup_i;
  end

  // Environment
  logic write_in_lock;

  always_comb begin
    write_in_lock = ((upd_req_i.way_en & ~lock_ways_q) == '0);
    for (int unsigned way = 0; way < FlowWays; way++) begin
      if (upd_req_i.way_en[way] && upd_req_i.bucket[way] != lock_bucket_q[way]) begin
        write_in_lock = 1'b0;
      end
    end
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  always_comb begin
    if (!rst_ni) begin
      // Requesters are held in reset too
      assume (!lookup_valid_i);
      assume (!upd_req_i.valid);
    end else begin
      // Buckets lie in the memory, and the engine names at least one way
      assume (32'(lookup_i.bucket[0]) < Buckets && 32'(lookup_i.bucket[1]) < Buckets);
      if (upd_req_i.valid) begin
        assume (upd_req_i.way_en != '0);
        for (int unsigned way = 0; way < FlowWays; way++) begin
          if (upd_req_i.way_en[way]) begin
            assume (32'(upd_req_i.bucket[way]) < Buckets);
          end
        end
      end

      // A lookup request is held until granted
      if (lookup_held_q) begin
        assume (lookup_valid_i && lookup_i == lookup_prev_q);
      end

      // A locking read is followed by nothing but its write, three cycles later
      if (lock_open_q && lock_cycle_q != lock_cycle_t'(LockWriteCycle)) begin
        assume (!upd_req_i.valid);
      end
      if (lock_open_q && lock_cycle_q == lock_cycle_t'(LockWriteCycle)) begin
        assume (upd_req_i.valid && upd_req_i.write && write_in_lock);
      end
    end
  end

  // Shadow the probe bits of every word once written. Reset leaves the RAM contents alone.
  probe_t [FlowWays-1:0][Buckets-1:0] shadow_q;
  logic   [FlowWays-1:0][Buckets-1:0] known_q;

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      known_q <= '0;
    end else if (upd_write) begin
      for (int unsigned way = 0; way < FlowWays; way++) begin
        if (upd_req_i.way_en[way]) begin
          shadow_q[way][upd_req_i.bucket[way][IndexW-1:0]] <= probe(upd_req_i.wdata[way]);
          known_q[way][upd_req_i.bucket[way][IndexW-1:0]]  <= 1'b1;
        end
      end
    end
  end

  // Record each granted read for its data cycle
  logic                                        read_lookup_q;
  logic                                        read_upd_q;
  logic             [FlowWays-1:0]             read_ways_q;
  kac_flow_pair_t                              read_bucket_q;
  kac_flow_lookup_t                            read_meta_q;
  probe_t           [FlowWays-1:0]             read_expect_q;
  logic             [FlowWays-1:0]             read_known_q;
  logic             [FlowWays-1:0][IndexW-1:0] read_index;
  probe_t           [FlowWays-1:0]             read_expect;
  logic             [FlowWays-1:0]             read_known;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_lookup_q <= 1'b0;
      read_upd_q    <= 1'b0;
    end else begin
      read_lookup_q <= lookup_fire;
      read_upd_q    <= upd_read;
    end
    if (lookup_fire || upd_read) begin
      read_ways_q   <= lookup_fire ? '1 : upd_req_i.way_en;
      read_bucket_q <= lookup_fire ? lookup_i.bucket : upd_req_i.bucket;
      read_meta_q   <= lookup_i.lookup;
      read_expect_q <= read_expect;
      read_known_q  <= read_known;
    end
  end

  always_comb begin
    for (int unsigned way = 0; way < FlowWays; way++) begin
      read_index[way]  = lookup_fire ? lookup_i.bucket[way][IndexW-1:0] :
          upd_req_i.bucket[way][IndexW-1:0];
      read_expect[way] = shadow_q[way][read_index[way]];
      read_known[way] = known_q[way][read_index[way]];
    end
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      // No lookup between a locking read and its write
      assert (!(lock_open_q && lookup_fire));
      assert (!(lock_read && lookup_fire));

      // A waiting lookup is granted within four cycles, the engine within one
      assert (!(lookup_valid_i && lookup_wait_q >= wait_t'(LookupWaitMax) && !lookup_ready));
      assert (!(upd_req_i.valid && upd_wait_q >= wait_t'(1) && !upd_gnt));

      // One access a cycle on each way, and grants only for requests
      assert (!(lookup_ready && upd_gnt));
      assert (!lookup_ready || lookup_valid_i);
      assert (!upd_gnt || upd_req_i.valid);
      assert (lookup_ready || upd_gnt || !(lookup_valid_i || upd_req_i.valid) || lock_open_q);

      // The data cycle names the read's owner, lookup and buckets
      assert (data.lookup == read_lookup_q);
      assert (data.update == read_upd_q);
      if (read_lookup_q) begin
        assert (data.meta == read_meta_q);
      end
      if (read_lookup_q || read_upd_q) begin
        assert (data.bucket == read_bucket_q);
      end

      // Each way returns the word last written at the read's bucket
      for (int unsigned way = 0; way < FlowWays; way++) begin
        if ((read_lookup_q || read_upd_q) && read_ways_q[way] && read_known_q[way]) begin
          assert (probe(rdata[way]) == read_expect_q[way]);
        end
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni) begin
      cover (lookup_fire && lookup_wait_q == wait_t'(LookupWaitMax));
      cover (upd_write && lookup_valid_i);
      cover (lookup_fire && upd_req_i.valid);
      cover (upd_fire && lookup_valid_i && !lock_open_q);
      cover (read_lookup_q && read_known_q == '1);
      cover (read_upd_q && read_ways_q == 2'b10 && read_known_q[1]);
    end
  end

endmodule
