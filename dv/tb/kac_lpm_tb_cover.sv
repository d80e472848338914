// LPM port-level cover points

`include "kac_assert.svh"

module kac_lpm_tb_cover
  import kac_lpm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Key and result buses
    input logic                 key_valid_i,
    input logic                 key_ready_i,
    input logic [LpmTableW-1:0] key_table_i,
    input logic                 res_valid_i,
    input logic                 res_ready_i,
    input logic [  LpmErrW-1:0] res_error_i,

    // Host port
    input logic                   awvalid_i,
    input logic                   awready_i,
    input logic [LpmAxiAddrW-1:0] awaddr_i,
    input logic [LpmAxiDataW-1:0] wdata_i,
    input logic                   bvalid_i,
    input logic                   bready_i,
    input logic [            1:0] bresp_i,
    input logic                   arvalid_i,
    input logic                   arready_i,
    input logic [LpmAxiAddrW-1:0] araddr_i,
    input logic                   rvalid_i,
    input logic                   rready_i,
    input logic [LpmAxiDataW-1:0] rdata_i
);

  // A key accepted this long ago has finished its walk at any depth
  localparam int unsigned WalkDoneCycles = 32;
  localparam int unsigned RingSize = 2 * LpmCtx;
  localparam logic [LpmAxiAddrW-1:0] RootLast = LpmRegRoot0 + LpmAxiAddrW'(4 * (LpmTables - 1));

  logic key_fire;
  logic res_fire;
  logic root_write;
  int unsigned outstanding_q;
  int unsigned since_key_q;
  logic [LpmAxiAddrW-1:0] write_addr_q;
  logic [DepthW-1:0] write_depth_q;
  logic [LpmAxiAddrW-1:0] read_addr_q;
  logic [LpmEpochW-1:0] epoch_seen_q;
  logic epoch_seen_valid_q;
  logic epoch_wrap;
  logic after_reset_q;
  bit running = 1'b0;
  bit in_flight_at_reset = 1'b0;
  logic [DepthW-1:0] depth_q[LpmTables];
  logic [DepthW-1:0] depth_ring_q[RingSize];
  int unsigned ring_head_q;
  int unsigned ring_tail_q;
  logic [DepthW-1:0] head_depth;
  logic depth_known;

  // Hits of each cover point, for the tests that need one
  int ring_full = 0;
  int stalled_all_complete = 0;
  int root_write_at_key = 0;
  int depth_hits[MaxDepth+1];
  int parity_results = 0;
  int format_results = 0;
  int epoch_wraps = 0;
  int resets_in_flight = 0;

  assign key_fire = key_valid_i && key_ready_i;
  assign res_fire = res_valid_i && res_ready_i;
  assign root_write = awvalid_i && awready_i && awaddr_i >= LpmRegRoot0 && awaddr_i <= RootLast
      && awaddr_i[1:0] == 2'b00;

  initial foreach (depth_hits[d]) depth_hits[d] = 0;

  // Track outstanding keys, root depths and epoch reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_reset_q <= 1'b1;
      outstanding_q <= 0;
      since_key_q <= 0;
      write_addr_q <= '0;
      write_depth_q <= '0;
      read_addr_q <= '0;
      epoch_seen_q <= '0;
      epoch_seen_valid_q <= 1'b0;
      foreach (depth_q[t]) depth_q[t] <= '0;
    end else begin
      after_reset_q <= 1'b0;
      outstanding_q <= outstanding_q + 32'(key_fire) - 32'(res_fire);
      since_key_q   <= key_fire ? 0 : since_key_q + 1;
      if (awvalid_i && awready_i) begin
        write_addr_q  <= awaddr_i;
        write_depth_q <= wdata_i[RootDepthLsb+:DepthW];
      end
      if (bvalid_i && bready_i && bresp_i == LpmRespOkay && write_addr_q >= LpmRegRoot0
          && write_addr_q <= RootLast)
        depth_q[(write_addr_q-LpmRegRoot0)>>2] <= write_depth_q;
      if (arvalid_i && arready_i) read_addr_q <= araddr_i;
      if (rvalid_i && rready_i && read_addr_q == LpmRegCommitEpoch) begin
        epoch_seen_q <= rdata_i[LpmEpochW-1:0];
        epoch_seen_valid_q <= 1'b1;
      end
    end
  end

  assign epoch_wrap = rvalid_i && rready_i && read_addr_q == LpmRegCommitEpoch
      && epoch_seen_valid_q && rdata_i[LpmEpochW-1:0] < epoch_seen_q;

  // Depth of each key in flight, from the root writes seen
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_head_q <= 0;
      ring_tail_q <= 0;
    end else begin
      if (res_fire && depth_known) ring_head_q <= (ring_head_q + 1) % RingSize;
      if (key_fire) begin
        depth_ring_q[ring_tail_q] <= depth_q[key_table_i];
        ring_tail_q <= (ring_tail_q + 1) % RingSize;
      end
    end
  end

  assign depth_known = ring_head_q != ring_tail_q;
  assign head_depth  = depth_ring_q[ring_head_q];

  // Keys outstanding when reset comes, once the ports have run
  always @(negedge rst_ni) begin
    in_flight_at_reset = running && outstanding_q != 0;
    if (in_flight_at_reset) resets_in_flight++;
    running = 1'b0;
  end

  always @(posedge clk_i) if (rst_ni) running = 1'b1;

  // Count the hits
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (outstanding_q == LpmCtx) ring_full++;
      if (outstanding_q == LpmCtx && res_valid_i && !res_ready_i && since_key_q >= WalkDoneCycles)
        stalled_all_complete++;
      if (root_write && key_fire) root_write_at_key++;
      if (res_fire && res_error_i[LpmErrParityBit]) parity_results++;
      if (res_fire && res_error_i[LpmErrFormatBit]) format_results++;
      if (epoch_wrap) epoch_wraps++;
      if (res_fire && depth_known) depth_hits[head_depth]++;
    end
  end

  // Flow control
  `KAC_COVER(lpm_flow_ring_full, outstanding_q == LpmCtx)
  `KAC_COVER(
      lpm_flow_stalled_all_complete,
      outstanding_q == LpmCtx && res_valid_i && !res_ready_i && since_key_q >= WalkDoneCycles)

  // Host meetings
  `KAC_COVER(lpm_update_root_write_at_key, root_write && key_fire)
  `KAC_COVER(lpm_update_epoch_read_wrap, epoch_wrap)
  `KAC_COVER(lpm_flow_reset_in_flight, after_reset_q && in_flight_at_reset)

  // Results
  `KAC_COVER(lpm_err_parity_result, res_fire && res_error_i[LpmErrParityBit])
  `KAC_COVER(lpm_err_format_result, res_fire && res_error_i[LpmErrFormatBit])
  for (genvar d = 0; d <= MaxDepth; d++) begin : g_depth
    `KAC_COVER(lpm_walk_depth_returned, res_fire && depth_known && head_depth == DepthW'(d))
  end

endmodule
