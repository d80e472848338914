// LPM tree walk and node memory

`include "kac_assert.svh"

module kac_lpm_walk
  import kac_lpm_pkg::*;
#(
    parameter int unsigned NodeWords = LpmNodeWordsFull
) (
    input logic clk_i,
    input logic rst_ni,

    // Node commit from the host registers
    input kac_lpm_commit_t commit_i,

    // Contexts
    input  kac_lpm_start_t start_i,
    input  kac_lpm_ctx_t   head_i,
    output kac_lpm_done_t  done_o,

    // Compare stage
    output kac_lpm_read_t read_o,
    output kac_lpm_node_t node_o,
    input  kac_lpm_step_t step_i
);

  localparam int unsigned NodeIndexW = (NodeWords > 1) ? $clog2(NodeWords) : 1;

  typedef logic [NodeIndexW-1:0] node_index_t;

  // Per-context walk state. The pointers are RAM address data and are not reset.
  kac_lpm_ptr_t   [LpmCtx-1:0] ptr_q;
  kac_lpm_level_t [LpmCtx-1:0] level_q;
  kac_lpm_depth_t [LpmCtx-1:0] depth_q;
  logic           [LpmCtx-1:0] walking_q;
  logic           [LpmCtx-1:0] ready_q;
  logic           [LpmCtx-1:0] flight_q;

  logic                        pick_valid;
  kac_lpm_ctx_t                pick_ctx;
  logic                        grant;
  logic           [LpmCtx-1:0] grant_vec;
  logic                        step_done;
  kac_lpm_read_t               read_q;
  kac_lpm_read_t               read_d;

  // Node memory
  logic                        ram_ce;
  logic                        ram_we;
  node_index_t                 ram_addr;
  kac_lpm_node_t               ram_rdata;

  // Pick the ready context nearest the head
  always_comb begin
    pick_valid = 1'b0;
    pick_ctx   = head_i;
    for (int unsigned offset = 0; offset < LpmCtx; offset++) begin
      if (!pick_valid && ready_q[head_i+kac_lpm_ctx_t'(offset)]) begin
        pick_valid = 1'b1;
        pick_ctx   = head_i + kac_lpm_ctx_t'(offset);
      end
    end
  end

  // A commit takes the memory ahead of any read
  assign grant = pick_valid && !commit_i.valid;
  assign grant_vec = grant ? (LpmCtx'(1) << pick_ctx) : '0;

  // Drive the memory. In a commit the address select, the address and the write data come
  // from flops without reset, so a reset in the write cycle drops only the enables and never
  // moves the write to another word. A read's address can move at reset, with the write enable
  // already low.
  assign ram_ce = commit_i.valid || grant;
  assign ram_we = commit_i.valid;
  assign ram_addr = commit_i.addr_select ? node_index_t'(commit_i.addr)
                                         : node_index_t'(ptr_q[pick_ctx]);

  kac_ram_sp #(
      .Depth(NodeWords),
      .Width(LpmNodeW)
  ) u_node_ram (
      .clk_i  (clk_i),
      .ce_i   (ram_ce),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(commit_i.data),
      .rdata_o(ram_rdata)
  );

  assign node_o = ram_rdata;

  // Register the read for its data cycle
  assign read_d.valid = grant;
  assign read_d.ctx = pick_ctx;
  assign read_d.last = level_q[pick_ctx] == depth_q[pick_ctx] - kac_lpm_depth_t'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
    end else begin
      read_q <= read_d;
    end
  end

  assign read_o = read_q;

  // Apply the step
  assign step_done = step_i.valid && step_i.done;

  assign done_o.valid = step_done;
  assign done_o.ctx = step_i.ctx;
  assign done_o.result = step_i.result;
  assign done_o.parity_error = step_i.parity_error;
  assign done_o.format_error = step_i.format_error;

  for (genvar c = 0; c < LpmCtx; c++) begin : g_ctx
    logic start_hit;
    logic step_hit;

    assign start_hit = start_i.valid && (start_i.ctx == kac_lpm_ctx_t'(c));
    assign step_hit  = step_i.valid && (step_i.ctx == kac_lpm_ctx_t'(c));

    // Load the root pointer, then each next pointer
    always_ff @(posedge clk_i) begin
      if (start_hit) begin
        ptr_q[c] <= start_i.ptr;
      end else if (step_hit && !step_i.done) begin
        ptr_q[c] <= step_i.next;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        level_q[c]   <= '0;
        depth_q[c]   <= '0;
        walking_q[c] <= 1'b0;
        ready_q[c]   <= 1'b0;
        flight_q[c]  <= 1'b0;
      end else begin
        if (start_hit) begin
          level_q[c]   <= '0;
          depth_q[c]   <= start_i.depth;
          walking_q[c] <= 1'b1;
          ready_q[c]   <= 1'b1;
        end else if (step_hit) begin
          flight_q[c] <= 1'b0;
          if (step_i.done) begin
            walking_q[c] <= 1'b0;
          end else begin
            level_q[c] <= level_q[c] + kac_lpm_level_t'(1);
            ready_q[c] <= 1'b1;
          end
        end else if (grant_vec[c]) begin
          ready_q[c]  <= 1'b0;
          flight_q[c] <= 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Cycles one walk may take: the reads of up to seven older contexts, its own three-cycle
  // loop, and a commit in at most every third cycle
  localparam int unsigned WalkBound = 3 * (LpmCtx * MaxDepth + 2 * MaxDepth) / 2 + 1;

  kac_lpm_read_t                    step_expect_q;
  node_index_t                      data_addr_q;
  node_index_t                      step_addr_q;
  logic          [LpmCtx-1:0][31:0] age_q;
  logic                             level_ok;
  logic                             age_ok;
  logic                             nearest_ok;

  // Follow each read to its step cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_expect_q <= '0;
    end else begin
      step_expect_q <= read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    data_addr_q <= ram_addr;
    step_addr_q <= data_addr_q;
  end

  // Count the cycles of every walk
  for (genvar c = 0; c < LpmCtx; c++) begin : g_age
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        age_q[c] <= '0;
      end else if (start_i.valid && start_i.ctx == kac_lpm_ctx_t'(c)) begin
        age_q[c] <= 32'd1;
      end else if (walking_q[c]) begin
        age_q[c] <= age_q[c] + 32'd1;
      end
    end
  end

  // Check that no ready context lies between the head and the grant
  always_comb begin
    nearest_ok = 1'b1;
    for (int unsigned offset = 0; offset < LpmCtx; offset++) begin
      if (grant && (kac_lpm_ctx_t'(offset) < kac_lpm_ctx_t'(pick_ctx - head_i))
          && ready_q[head_i+kac_lpm_ctx_t'(offset)]) begin
        nearest_ok = 1'b0;
      end
    end
  end

  always_comb begin
    level_ok = 1'b1;
    age_ok   = 1'b1;
    for (int unsigned c = 0; c < LpmCtx; c++) begin
      if (walking_q[c] && (level_q[c] >= depth_q[c])) begin
        level_ok = 1'b0;
      end
      if (walking_q[c] && (age_q[c] > WalkBound)) begin
        age_ok = 1'b0;
      end
    end
  end

  // Grants
  `KAC_ASSERT(walk_grant_onehot, $onehot0(grant_vec))
  `KAC_ASSERT(walk_grant_no_commit, !(grant && commit_i.valid))
  `KAC_ASSERT(walk_grant_ready, grant |-> ready_q[pick_ctx] && walking_q[pick_ctx])
  `KAC_ASSERT(walk_grant_busy, commit_i.valid || ((ready_q != '0) == grant))
  `KAC_ASSERT(walk_grant_nearest, nearest_ok)
  `KAC_ASSERT(walk_grant_range, grant |-> 32'(ptr_q[pick_ctx]) < NodeWords)
  `KAC_ASSERT(walk_commit_range, commit_i.valid |-> 32'(commit_i.addr) < NodeWords)

  // Starts and steps
  `KAC_ASSERT(walk_start_idle, start_i.valid |-> !walking_q[start_i.ctx] && !flight_q[start_i.ctx])
  `KAC_ASSERT(walk_start_depth, start_i.valid |-> start_i.depth != '0)
  `KAC_ASSERT(walk_step_in_flight, step_i.valid |-> flight_q[step_i.ctx] && walking_q[step_i.ctx])
  `KAC_ASSERT(walk_step_timing, step_i.valid == step_expect_q.valid)
  `KAC_ASSERT(walk_step_ctx, step_i.valid |-> step_i.ctx == step_expect_q.ctx)
  `KAC_ASSERT(walk_step_last, step_i.valid && step_expect_q.last |-> step_i.done)
  `KAC_ASSERT(walk_ready_flight, (ready_q & flight_q) == '0)
  `KAC_ASSERT(walk_state_walking, ((ready_q | flight_q) & ~walking_q) == '0)
  `KAC_ASSERT(walk_level_depth, level_ok)
  `KAC_ASSERT(walk_finish_bound, age_ok)

  `KAC_COVER(
      walk_commit_on_grant,
      commit_i.valid && pick_valid && node_index_t'(ptr_q[pick_ctx]) == node_index_t'(commit_i.addr))
  `KAC_COVER(walk_commit_on_data,
             commit_i.valid && read_q.valid && data_addr_q == node_index_t'(commit_i.addr))
  `KAC_COVER(walk_commit_on_step,
             commit_i.valid && step_expect_q.valid && step_addr_q == node_index_t'(commit_i.addr))
  `KAC_COVER(walk_all_walking, walking_q == '1)
  `KAC_COVER(walk_ram_busy, ram_ce ##1 ram_ce ##1 ram_ce)

  for (genvar d = 1; d <= MaxDepth; d++) begin : g_depth_cover
    `KAC_COVER(walk_depth_done, done_o.valid && depth_q[done_o.ctx] == kac_lpm_depth_t'(d))
  end
`endif

`ifdef FORMAL
  // These use the checking logic above, so the prover reads the file without SYNTHESIS
  always_comb begin
    if (rst_ni) begin
      assert ((grant_vec & (grant_vec - 1'b1)) == '0);
      assert (!(grant && commit_i.valid));
      assert (!grant || (ready_q[pick_ctx] && walking_q[pick_ctx]));
      assert ((ready_q & flight_q) == '0);
      assert (((ready_q | flight_q) & ~walking_q) == '0);
      assert (commit_i.valid || ((ready_q != '0) == grant));
      assert (nearest_ok);
      assert (!grant || (32'(ptr_q[pick_ctx]) < NodeWords));
      assert (!commit_i.valid || (32'(commit_i.addr) < NodeWords));

      // Starts and steps
      assert (!start_i.valid || (!walking_q[start_i.ctx] && !flight_q[start_i.ctx]));
      assert (!start_i.valid || (start_i.depth != '0));
      assert (!step_i.valid || (flight_q[step_i.ctx] && walking_q[step_i.ctx]));
      assert (step_i.valid == step_expect_q.valid);
      assert (!step_i.valid || (step_i.ctx == step_expect_q.ctx));
      assert (!(step_i.valid && step_expect_q.last) || step_i.done);
      assert (level_ok);
    end
  end
`endif

endmodule
