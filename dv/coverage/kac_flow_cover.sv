// Flow table cover points

`include "kac_assert.svh"

module kac_flow_cover
  import kac_pkg::*;
  import kac_flow_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Ports
    input logic key_valid_i,
    input logic res_valid_o,

    // Settings and commands
    input kac_flow_age_cfg_t age_cfg,
    input logic              init_done,
    input logic              cmd_valid,
    input logic              cmd_ready,
    input kac_flow_cmd_t     cmd,
    input logic              cmd_done,
    input kac_flow_status_t  cmd_status,

    // Memory accesses
    input logic                                lookup_req_valid,
    input logic                                lookup_req_ready,
    input kac_flow_lookup_req_t                lookup_req,
    input kac_flow_upd_req_t                   upd_req,
    input logic                                upd_gnt,
    input kac_flow_data_t                      data,
    input kac_flow_word_t       [FlowWays-1:0] rdata,

    // Aging
    input logic                                    step_take,
    input logic                                    step_eval,
    input kac_flow_age_ops_t                       step_ops,
    input logic              [FlowEvictCountW-1:0] evict_level
);

  localparam int unsigned RmwCycles = 5;
  localparam int unsigned ParitySlices = FlowSlices + 1;

  typedef logic [ParitySlices-1:0] slice_mask_t;

  kac_flow_cmd_e                  code_q;
  logic           [         31:0] since_take_q;
  logic                           step_waiting;
  logic                           step_evicts;
  logic                           step_scrubs;
  logic           [RmwCycles-2:0] rmw_q;
  logic           [ FlowWays-1:0] rmw_ways_q;
  kac_flow_pair_t                 rmw_bucket_q;
  logic                           rmw_start;
  logic           [RmwCycles-1:0] rmw_lookup;
  logic                           lookup_granted_q;
  kac_flow_pair_t                 lookup_bucket_q;
  logic                           lookup_before;
  logic                           in_flight;
  slice_mask_t                    slice_error;
  logic                           valid_corrected_set;
  logic                           valid_corrected_clear;
  logic                           insert_done;

  // Keep the code of the command in progress
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_q <= CmdNone;
    end else if (cmd_valid && cmd_ready) begin
      code_q <= cmd.code;
    end
  end

  assign insert_done = cmd_done && code_q == CmdInsert;

  // Count the cycles since the last step, so that a due step is seen from outside the age unit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_take_q <= '0;
    end else if (!age_cfg.enable || !init_done || step_take) begin
      since_take_q <= '0;
    end else if (since_take_q != '1) begin
      since_take_q <= since_take_q + 32'd1;
    end
  end

  assign step_waiting = age_cfg.enable && since_take_q >= age_cfg.period;

  // Decisions of an aging step
  always_comb begin
    step_evicts = 1'b0;
    step_scrubs = 1'b0;
    for (int unsigned way = 0; way < FlowWays; way++) begin
      for (int unsigned slot = 0; slot < FlowSlots; slot++) begin
        step_evicts |= step_ops[way][slot].evict;
        step_scrubs |= step_ops[way][slot].scrub;
      end
    end
  end

  // Follow each read-modify-write from its locking read to its write
  assign rmw_start = upd_gnt && upd_req.valid && !upd_req.write && upd_req.lock;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rmw_q            <= '0;
      rmw_ways_q       <= '0;
      rmw_bucket_q     <= '0;
      lookup_granted_q <= 1'b0;
      lookup_bucket_q  <= '0;
    end else begin
      rmw_q            <= {rmw_q[RmwCycles-3:0], rmw_start};
      lookup_granted_q <= lookup_req_valid && lookup_req_ready;
      lookup_bucket_q  <= lookup_req.bucket;
      if (rmw_start) begin
        rmw_ways_q   <= upd_req.way_en;
        rmw_bucket_q <= upd_req.bucket;
      end
    end
  end

  // Match a lookup to the buckets of the read-modify-write in either way
  function automatic logic same_pair(kac_flow_pair_t lookup_pair, logic [FlowWays-1:0] ways,
                                     kac_flow_pair_t rmw_pair);
    logic same;
    same = 1'b0;
    for (int unsigned way = 0; way < FlowWays; way++) begin
      same |= ways[way] && lookup_pair[way] == rmw_pair[way];
    end
    return same;
  endfunction

  // Offered in the read cycle and under the lock, granted in the cycle after the write
  always_comb begin
    rmw_lookup[0] = rmw_start && lookup_req_valid &&
        same_pair(lookup_req.bucket, upd_req.way_en, upd_req.bucket);
    for (int unsigned cycle = 1; cycle < RmwCycles; cycle++) begin
      rmw_lookup[cycle] = rmw_q[cycle-1] && lookup_req_valid &&
          same_pair(lookup_req.bucket, rmw_ways_q, rmw_bucket_q);
    end
    rmw_lookup[RmwCycles-1] &= lookup_req_ready;
  end
  assign lookup_before = rmw_start && lookup_granted_q && same_pair(
      lookup_bucket_q, upd_req.way_en, upd_req.bucket
  );

  // Check every slot on the RAM outputs
  always_comb begin
    slice_error = '0;
    valid_corrected_set = 1'b0;
    valid_corrected_clear = 1'b0;
    if (data.lookup || data.update) begin
      for (int unsigned way = 0; way < FlowWays; way++) begin
        for (int unsigned slot = 0; slot < FlowSlots; slot++) begin
          if (flow_valid(rdata[way][slot])) begin
            slice_error[FlowSlices-1:0] |= flow_body_parity(
                rdata[way][slot].body
            ) ^ rdata[way][slot].parity;
            slice_error[FlowSlices] |= (^rdata[way][slot].age) ^ rdata[way][slot].age_parity;
            valid_corrected_set |= rdata[way][slot].valid != '1;
          end else begin
            valid_corrected_clear |= rdata[way][slot].valid != '0;
          end
        end
      end
    end
  end

  assign in_flight = lookup_req_valid || data.lookup || res_valid_o;

  // Command outcomes
  `KAC_COVER(cover_insert_inserted, insert_done && cmd_status.outcome == OutInserted)
  `KAC_COVER(cover_insert_updated, insert_done && cmd_status.outcome == OutUpdated)
  `KAC_COVER(cover_insert_full, insert_done && cmd_status.outcome == OutFull)
  `KAC_COVER(cover_delete_deleted,
             cmd_done && code_q == CmdDelete && cmd_status.outcome == OutDeleted)
  `KAC_COVER(cover_delete_not_found,
             cmd_done && code_q == CmdDelete && cmd_status.outcome == OutNotFound)
  `KAC_COVER(cover_search_found, cmd_done && code_q == CmdSearch && cmd_status.outcome == OutFound)
  `KAC_COVER(cover_search_not_found,
             cmd_done && code_q == CmdSearch && cmd_status.outcome == OutNotFound)
  `KAC_COVER(cover_read_done, cmd_done && code_q == CmdRead && cmd_status.outcome == OutDone)
  `KAC_COVER(cover_invalidate_done,
             cmd_done && code_q == CmdInvalidate && cmd_status.outcome == OutDone)
  `KAC_COVER(cover_flush_table_done,
             cmd_done && code_q == CmdFlushTable && cmd_status.outcome == OutDone)
  `KAC_COVER(cover_flush_all_done,
             cmd_done && code_q == CmdFlushAll && cmd_status.outcome == OutDone)

  // Move chains from none to the default kick bound, and the longest
  for (genvar moves = 0; moves <= FlowKickDefault; moves++) begin : g_moves
    `KAC_COVER(cover_chain,
               insert_done && cmd_status.outcome == OutInserted && 32'(cmd_status.moves) == moves)
  end

  `KAC_COVER(
      cover_chain_max,
      insert_done && cmd_status.outcome == OutInserted && 32'(cmd_status.moves) == FlowKickMax)

  // Aging and the eviction queue
  `KAC_COVER(cover_evict_full_step_waits, 32'(evict_level) == FlowEvictDepth && step_waiting)
  `KAC_COVER(cover_step_evicts_scrubs, step_eval && step_evicts && step_scrubs)

  // Lookups of the pair around a read-modify-write
  `KAC_COVER(cover_rmw_lookup_before, lookup_before)
  for (genvar cycle = 0; cycle < RmwCycles; cycle++) begin : g_rmw
    `KAC_COVER(cover_rmw_lookup, rmw_lookup[cycle])
  end

  // Parity and valid copies
  for (genvar slice = 0; slice < ParitySlices; slice++) begin : g_slice
    `KAC_COVER(cover_parity, slice_error[slice])
  end

  `KAC_COVER(cover_valid_corrected_set, valid_corrected_set)
  `KAC_COVER(cover_valid_corrected_clear, valid_corrected_clear)

  // Init sweep and reset
  `KAC_COVER(cover_init_key_and_command, !init_done && key_valid_i && cmd_valid)
  `KAC_COVER(cover_reset_in_flight, !rst_ni && $past(rst_ni) && $past(in_flight), clk_i, 1'b1)

endmodule

bind kac_flow_top kac_flow_cover u_cover (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .key_valid_i     (key_valid_i),
    .res_valid_o     (res_valid_o),
    .age_cfg         (age_cfg),
    .init_done       (init_done),
    .cmd_valid       (cmd_valid),
    .cmd_ready       (cmd_ready),
    .cmd             (cmd),
    .cmd_done        (cmd_done),
    .cmd_status      (cmd_status),
    .lookup_req_valid(lookup_req_valid),
    .lookup_req_ready(lookup_req_ready),
    .lookup_req      (lookup_req),
    .upd_req         (upd_req),
    .upd_gnt         (upd_gnt),
    .data            (data),
    .rdata           (rdata),
    .step_take       (step_take),
    .step_eval       (step_eval),
    .step_ops        (step_ops),
    .evict_level     (evict_level)
);
