// Flow match pipeline checks

`include "kac_assert.svh"

module kac_flow_match_check
  import kac_pkg::*;
  import kac_flow_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             lookup_fire_i,
    input logic             room_o,
    input kac_flow_data_t   data_i,
    input kac_flow_qcount_t refresh_count_i,
    input logic             refresh_valid_o,
    input kac_flow_pos_t    refresh_o,
    input logic             res_valid_o,
    input logic             res_ready_i,
    input kac_flow_result_t res_o
);

  typedef logic [FlowQueueCountW-1:0] count_t;
  typedef logic [FlowQueueCountW:0] need_t;

  logic res_fire;

  assign res_fire = res_valid_o && res_ready_i;

  // Count the results owed and the grants of the last two cycles
  count_t                 owed_q;
  logic             [1:0] grant_hist_q;
  kac_flow_pair_t         data_bucket_q;
  kac_flow_qcount_t       refresh_count_q;
  logic                   refresh_post_q;
  count_t                 due;
  need_t                  flight;
  logic                   room_due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q          <= '0;
      grant_hist_q    <= '0;
      data_bucket_q   <= '0;
      refresh_count_q <= '0;
      refresh_post_q  <= 1'b0;
    end else begin
      owed_q          <= owed_q + count_t'(lookup_fire_i) - count_t'(res_fire);
      grant_hist_q    <= {grant_hist_q[0], lookup_fire_i};
      data_bucket_q   <= data_i.bucket;
      refresh_count_q <= refresh_count_i;
      refresh_post_q  <= refresh_valid_o;
    end
  end

  assign due = owed_q - count_t'(grant_hist_q[0]) - count_t'(grant_hist_q[1]);
  assign room_due = (owed_q < count_t'(FlowResultDepth))
      && (need_t'(refresh_count_i) + flight < need_t'(FlowRefreshDepth));
  assign flight = need_t'(grant_hist_q[0]) + need_t'(grant_hist_q[1]);

  // Keep the tag of every lookup read, in grant order
  kac_tag_t tags_q    [$];
  logic     tag_known;
  kac_tag_t tag_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tags_q.delete();
    end else begin
      if (res_fire && tags_q.size() != 0) begin
        void'(tags_q.pop_front());
      end
      if (data_i.lookup) begin
        tags_q.push_back(data_i.meta.tag);
      end
    end
  end

  always_comb begin
    tag_known = tags_q.size() != 0;
    tag_head  = tag_known ? tags_q[0] : '0;
  end

  // Neighbours' contracts
  `KAC_ASSERT(flow_match_env_grant_room, lookup_fire_i |-> room_o)
  `KAC_ASSERT(flow_match_env_data_cycle, data_i.lookup == grant_hist_q[0])
  `KAC_ASSERT(flow_match_env_one_owner, !(data_i.lookup && data_i.update))
  `KAC_ASSERT(flow_match_env_refresh_count,
              refresh_count_i <= refresh_count_q + kac_flow_qcount_t'(refresh_post_q))

  // Each grant gives one result, in grant order
  `KAC_ASSERT(flow_match_result_owed, res_valid_o |-> owed_q != '0)
  `KAC_ASSERT(flow_match_result_order, res_valid_o |-> tag_known && res_o.tag == tag_head)
  `KAC_ASSERT_HANDSHAKE(flow_match_result_hold, res_valid_o, res_ready_i, res_o)

  // Nothing after the read waits
  `KAC_ASSERT(flow_match_result_due, due != '0 |-> res_valid_o)
  `KAC_ASSERT(flow_match_owed_bound, owed_q <= count_t'(FlowResultDepth))
  `KAC_ASSERT(flow_match_room, room_o == room_due)

  // Refreshes go into a free entry, from the select stage of a lookup
  `KAC_ASSERT(flow_match_refresh_free,
              refresh_valid_o |-> refresh_count_i < kac_flow_qcount_t'(FlowRefreshDepth))
  `KAC_ASSERT(flow_match_refresh_select, refresh_valid_o |-> grant_hist_q[1])
  `KAC_ASSERT(flow_match_refresh_bucket,
              refresh_valid_o |-> refresh_o.bucket == data_bucket_q[refresh_o.way])

  `KAC_COVER(flow_match_cover_full, owed_q == count_t'(FlowResultDepth) && !room_o)
  `KAC_COVER(flow_match_cover_refresh_last,
             refresh_valid_o && refresh_count_i == kac_flow_qcount_t'(FlowRefreshDepth - 1))

endmodule

`ifndef KAC_GATE
bind kac_flow_match kac_flow_match_check u_flow_match_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .lookup_fire_i  (lookup_fire_i),
    .room_o         (room_o),
    .data_i         (data_i),
    .refresh_count_i(refresh_count_i),
    .refresh_valid_o(refresh_valid_o),
    .refresh_o      (refresh_o),
    .res_valid_o    (res_valid_o),
    .res_ready_i    (res_ready_i),
    .res_o          (res_o)
);
`endif
