// Flow match proof harness

module kac_flow_match_formal
  import kac_pkg::*;
  import kac_flow_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input kac_flow_cfg_t                   cfg_i,
    input logic                            lookup_fire_i,
    input kac_flow_data_t                  data_i,
    input kac_flow_word_t   [FlowWays-1:0] rdata_i,
    input kac_flow_lookup_t                upd_key_i,
    input logic                            refresh_pop_i,
    input logic                            res_ready_i,
    input logic                            watch_i
);

  localparam int unsigned ResultIdxW = $clog2(FlowResultDepth);

  typedef logic [FlowQueueCountW-1:0] count_t;
  typedef logic [FlowQueueCountW:0] need_t;

  logic                  room;
  kac_flow_pair_status_t status;
  logic                  refresh_valid;
  kac_flow_pos_t         refresh;
  logic                  res_valid;
  kac_flow_result_t      res;
  kac_flow_qcount_t      refresh_count_q;

  kac_flow_match dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .lookup_fire_i  (lookup_fire_i),
      .room_o         (room),
      .data_i         (data_i),
      .rdata_i        (rdata_i),
      .upd_key_i      (upd_key_i),
      .status_o       (status),
      .refresh_count_i(refresh_count_q),
      .refresh_valid_o(refresh_valid),
      .refresh_o      (refresh),
      .res_valid_o    (res_valid),
      .res_ready_i    (res_ready_i),
      .res_o          (res)
  );

  logic res_fire;
  logic refresh_pop;

  assign res_fire    = res_valid && res_ready_i;
  assign refresh_pop = refresh_pop_i && refresh_count_q != '0;

  // Refresh queue of the aging unit, popped at will by the update engine
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refresh_count_q <= '0;
    end else begin
      refresh_count_q <= refresh_count_q + kac_flow_qcount_t'(refresh_valid)
          - kac_flow_qcount_t'(refresh_pop);
    end
  end

  // Count the results owed and the lookups of the last two grant cycles
  count_t               owed_q;
  logic           [1:0] grant_hist_q;
  kac_flow_pair_t       data_bucket_q;
  count_t               due;
  need_t                flight;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q       <= '0;
      grant_hist_q <= '0;
    end else begin
      owed_q       <= owed_q + count_t'(lookup_fire_i) - count_t'(res_fire);
      grant_hist_q <= {grant_hist_q[0], lookup_fire_i};
    end
  end

  always_ff @(posedge clk_i) begin
    data_bucket_q <= data_i.bucket;
  end

  assign due = owed_q - count_t'(grant_hist_q[0]) - count_t'(grant_hist_q[1]);
  assign flight = need_t'(grant_hist_q[0]) + need_t'(grant_hist_q[1]);

  // Follow one grant of the solver's choice, tagged one while every other lookup is tagged zero
  logic         watch_q;
  count_t       ahead_q;
  logic   [1:0] watch_hist_q;
  logic         watch_start;

  assign watch_start = !watch_q && lookup_fire_i && watch_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q      <= 1'b0;
      ahead_q      <= '0;
      watch_hist_q <= '0;
    end else begin
      watch_hist_q <= {watch_hist_q[0], watch_start};
      if (watch_start) begin
        watch_q <= 1'b1;
        ahead_q <= owed_q - count_t'(res_fire);
      end else if (watch_q && res_fire) begin
        if (ahead_q == '0) begin
          watch_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - count_t'(1);
        end
      end
    end
  end

  // Keep the result offered in a cycle where the receiver stalls it
  logic             res_stall_q;
  kac_flow_result_t res_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_stall_q <= 1'b0;
    end else begin
      res_stall_q <= res_valid && !res_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    res_prev_q <= res;
  end

  // Environment
  always_comb begin
    if (!rst_ni) begin
      assume (!lookup_fire_i);
      assume (!data_i.lookup && !data_i.update);
    end else begin
      // The memory grants only with room and returns the lookup's data in the next cycle
      assume (!lookup_fire_i || room);
      assume (data_i.lookup == grant_hist_q[0]);
      assume (!(data_i.lookup && data_i.update));
      if (data_i.lookup) begin
        assume (data_i.meta.tag == kac_tag_t'(watch_hist_q[0]));
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      // Each grant gives one result, in grant order
      assert (!res_valid || owed_q != '0);
      if (res_valid) begin
        assert (res.tag == kac_tag_t'(watch_q && ahead_q == '0));
      end

      // Nothing after the read waits: the result is queued three cycles after the grant
      assert (due == '0 || res_valid);
      assert (owed_q <= count_t'(FlowResultDepth));

      // Room is given exactly while both queues can take every lookup in flight and one more
      assert (room == ((owed_q < count_t'(FlowResultDepth))
          && (need_t'(refresh_count_q) + flight < need_t'(FlowRefreshDepth))));

      // Refreshes are posted only into a free entry, from the select stage of a lookup
      assert (!refresh_valid || refresh_count_q < kac_flow_qcount_t'(FlowRefreshDepth));
      assert (!refresh_valid || grant_hist_q[1]);
      assert (!refresh_valid || refresh.bucket == data_bucket_q[refresh.way]);

      // A stalled result stays on the bus unchanged
      assert (!res_stall_q || (res_valid && res == res_prev_q));
    end
  end

  // Tie the harness counts to the unit's queue pointers, stage valid, stored tags and the
  // refresh position held for the select stage. These name internal signals, because
  // k-induction needs them to rule out unreachable queue states, and are not properties of the
  // unit.
  count_t                  queued;
  logic                    select_valid;
  logic                    data_valid;
  logic   [ResultIdxW-1:0] head_index;

  assign queued       = count_t'(dut.tail_q - dut.head_q);
  assign select_valid = dut.select_valid_q;
  assign data_valid   = grant_hist_q[0];
  assign head_index   = dut.head_q[ResultIdxW-1:0];

  always_comb begin
    if (rst_ni) begin
      assert (queued <= count_t'(FlowResultDepth));
      assert (select_valid == grant_hist_q[1]);
      assert (dut.flight_q == 2'(grant_hist_q[0]) + 2'(grant_hist_q[1]));
      assert (owed_q == queued + count_t'(select_valid) + count_t'(data_valid));
      assert (!watch_hist_q[0] || grant_hist_q[0]);
      assert (!watch_hist_q[1] || grant_hist_q[1]);
      assert (!watch_q || ahead_q < owed_q);
      if (select_valid) begin
        assert (dut.select_q.tag == kac_tag_t'(watch_hist_q[1]));
        assert (dut.select_q.refresh_pos.bucket == data_bucket_q[dut.select_q.refresh_pos.way]);
        assert (watch_hist_q[1] == (watch_q && ahead_q == queued));
      end
      if (data_valid) begin
        assert (watch_hist_q[0] == (watch_q && ahead_q == queued + count_t'(select_valid)));
      end
      for (int unsigned offset = 0; offset < FlowResultDepth; offset++) begin
        if (count_t'(offset) < queued) begin
          assert (dut.entry[ResultIdxW'(head_index + ResultIdxW'(offset))].tag
              == kac_tag_t'(watch_q && ahead_q == count_t'(offset)));
        end
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni) begin
      cover (owed_q == count_t'(FlowResultDepth) && !room);
      cover (res_fire && lookup_fire_i && grant_hist_q == '1);
      cover (refresh_valid && refresh_count_q == kac_flow_qcount_t'(FlowRefreshDepth - 1));
      cover (res_fire && res.hit && res.tag == kac_tag_t'(1) && owed_q == count_t'(4));
      cover (res_fire && res.parity_error);
    end
  end

endmodule
