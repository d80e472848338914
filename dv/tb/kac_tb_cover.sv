// Port-level cover points

`include "kac_assert.svh"

module kac_tb_cover
  import kac_pkg::*;
  import kac_ref_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Key and result buses
    input logic              key_valid_i,
    input logic              key_ready_i,
    input logic [TableW-1:0] key_table_i,
    input logic [  KeyW-1:0] key_i,
    input logic              res_valid_i,
    input logic              res_ready_i,

    // Host port
    input logic                awvalid_i,
    input logic                awready_i,
    input logic                bvalid_i,
    input logic                bready_i,
    input logic                arvalid_i,
    input logic                arready_i,
    input logic [AxiAddrW-1:0] araddr_i,
    input logic                rvalid_i,
    input logic                rready_i,

    // Nets of the top level
    input kac_alloc_t                  alloc_i,
    input kac_token_t  [NumProbes-1:0] token_i,
    input kac_commit_t                 commit_i,
    input kac_epoch_t                  commit_epoch_i
);

  localparam int unsigned StallCycles = 100;
  localparam int unsigned VisitedDepth = 16;

  logic key_fire;
  logic res_fire;
  int unsigned outstanding_q;
  int unsigned stall_q;
  logic write_open_q;
  logic read_open_q;
  logic counter_read;
  logic key_fire_q;
  kac_epoch_t epoch_q;

  assign key_fire = key_valid_i && key_ready_i;
  assign res_fire = res_valid_i && res_ready_i;

  // Track outstanding keys, result stalls and open host accesses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= 0;
      stall_q <= 0;
      write_open_q <= 1'b0;
      read_open_q <= 1'b0;
      key_fire_q <= 1'b0;
      epoch_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + 32'(key_fire) - 32'(res_fire);
      stall_q <= (res_valid_i && !res_ready_i) ? stall_q + 1 : 0;
      if (awvalid_i && awready_i) write_open_q <= 1'b1;
      else if (bvalid_i && bready_i) write_open_q <= 1'b0;
      if (arvalid_i && arready_i) read_open_q <= 1'b1;
      else if (rvalid_i && rready_i) read_open_q <= 1'b0;
      key_fire_q <= key_fire;
      epoch_q <= commit_epoch_i;
    end
  end

  assign counter_read = arvalid_i && arready_i &&
      (araddr_i inside {RegLookups, RegHits, RegOverruns, RegParityErrors});

  // Flow control
  `KAC_COVER(flow_result_slots_full, outstanding_q == NumSlots)
  `KAC_COVER(flow_key_held_not_ready, key_valid_i && !key_ready_i)
  `KAC_COVER(flow_result_stall_over_100, res_valid_i && !res_ready_i && stall_q >= StallCycles)

  // Host meetings
  `KAC_COVER(host_key_at_epoch_step, key_fire_q && (commit_epoch_i != epoch_q))
  `KAC_COVER(host_counter_read_at_result, counter_read && res_fire)
  `KAC_COVER(host_read_write_together, write_open_q && read_open_q)

  // Root table image as committed, and the key of each context
  logic [RootW-1:0] root_image[int unsigned];
  logic [TableW-1:0] ctx_table[NumCtx];
  logic ctx_ipv6[NumCtx];
  logic [AddrW-1:0] ctx_src[NumCtx];
  logic [HashW-1:0] ctx_visited[NumCtx][$];
  bit filter_exact = 1'b0;
  logic false_positive_root;

  // The filter file describes the final table version, so only a case without publishes can
  // tell a false positive from an entered prefix
  always @(posedge rst_ni) begin
    filter_exact = filter_set.num() > 0;
    foreach (steps[idx]) if (steps[idx].kind == StepPublish) filter_exact = 1'b0;
  end

  // Follow each positive token to the root entry it reads
  always @(posedge clk_i) begin
    false_positive_root <= 1'b0;
    if (rst_ni) begin
      for (int lane = 0; lane < NumProbes; lane++) begin
        kac_token_t token;
        kac_root_entry_t entry;
        bit entered;
        bit repeated;
        int ctx;
        token = token_i[lane];
        ctx   = int'(token.ctx);
        if (!token.valid || !token.positive) continue;

        // Skip a k1 that the visited set drops
        repeated = 1'b0;
        for (int idx = 0; idx < ctx_visited[ctx].size(); idx++) begin
          if (ctx_visited[ctx][idx] == token.k1) repeated = 1'b1;
        end
        if (repeated) continue;
        if (ctx_visited[ctx].size() < VisitedDepth) ctx_visited[ctx].push_back(token.k1);

        // Check the entry that a prefix missing from the filter leads to
        entered = filter_set.exists(
            filter_key(ctx_table[ctx], ctx_ipv6[ctx], ctx_src[ctx], 32'(token.len)));
        if (!filter_exact || entered || !root_image.exists(32'(token.k1))) continue;
        entry = kac_root_entry_t'(root_image[32'(token.k1)]);
        if (!(^entry) && entry.valid && (entry.key_type == token.key_type))
          false_positive_root <= 1'b1;
      end

      // Record root commits and new contexts
      if (commit_i.valid && commit_i.target == CommitRoot)
        root_image[32'(commit_i.index)] = commit_i.data[RootW-1:0];
      if (alloc_i.valid) begin
        ctx_table[alloc_i.ctx] = key_table_i;
        ctx_ipv6[alloc_i.ctx]  = alloc_i.key_type == KeyIpv6;
        ctx_src[alloc_i.ctx]   = key_i[KeyW-1-:AddrW];
        ctx_visited[alloc_i.ctx].delete();
      end
    end
  end

  // Filter
  `KAC_COVER(fe_false_positive_valid_root, false_positive_root)

endmodule
