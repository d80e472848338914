// Kerry-ACL flow table

`include "kac_assert.svh"

module kac_flow_top
  import kac_pkg::*;
  import kac_flow_pkg::*;
#(
    parameter int unsigned Buckets = FlowBucketsFull
) (
    input logic clk_i,
    input logic rst_ni,

    // Key bus
    input  logic              key_valid_i,
    output logic              key_ready_o,
    input  logic [TableW-1:0] key_table_i,
    input  logic [  TagW-1:0] key_tag_i,
    input  logic [  KeyW-1:0] key_i,

    // Result bus
    output logic               res_valid_o,
    input  logic               res_ready_i,
    output logic [   TagW-1:0] res_tag_o,
    output logic               res_hit_o,
    output logic [ActionW-1:0] res_action_o,
    output logic [FlowIdW-1:0] res_flow_id_o,
    output logic               res_parity_error_o,

    // AXI4-Lite host port
    input  logic                    s_axi_awvalid_i,
    output logic                    s_axi_awready_o,
    input  logic [FlowAxiAddrW-1:0] s_axi_awaddr_i,
    input  logic [             2:0] s_axi_awprot_i,
    input  logic                    s_axi_wvalid_i,
    output logic                    s_axi_wready_o,
    input  logic [FlowAxiDataW-1:0] s_axi_wdata_i,
    input  logic [             3:0] s_axi_wstrb_i,
    output logic                    s_axi_bvalid_o,
    input  logic                    s_axi_bready_i,
    output logic [             1:0] s_axi_bresp_o,
    input  logic                    s_axi_arvalid_i,
    output logic                    s_axi_arready_o,
    input  logic [FlowAxiAddrW-1:0] s_axi_araddr_i,
    input  logic [             2:0] s_axi_arprot_i,
    output logic                    s_axi_rvalid_o,
    input  logic                    s_axi_rready_i,
    output logic [FlowAxiDataW-1:0] s_axi_rdata_o,
    output logic [             1:0] s_axi_rresp_o
);

  // Settings
  kac_flow_cfg_t         cfg;
  kac_flow_age_cfg_t     age_cfg;
  kac_flow_kick_t        kick_bound;

  // Commands
  logic                  cmd_valid;
  logic                  cmd_ready;
  kac_flow_cmd_t         cmd;
  logic                  cmd_done;
  kac_flow_status_t      cmd_status;
  logic                  init_done;
  kac_flow_occ_t         occupancy;
  kac_flow_upd_count_t   upd_count;
  logic                  scrub_valid;
  kac_flow_pos_t         scrub_pos;

  // Lookup reads
  logic                  lookup_room;
  logic                  lookup_req_valid;
  logic                  lookup_req_ready;
  kac_flow_lookup_req_t  lookup_req;

  // Update engine accesses
  kac_flow_upd_req_t     upd_req;
  logic                  upd_gnt;
  kac_flow_lookup_t      upd_key;

  // Data cycle
  kac_flow_data_t        data;
  kac_flow_word_t [FlowWays-1:0] rdata;
  kac_flow_pair_status_t data_status;

  // Refreshes
  logic                  refresh_post_valid;
  kac_flow_pos_t         refresh_post;
  kac_flow_qcount_t      refresh_count;
  logic                  refresh_head_valid;
  kac_flow_pos_t         refresh_head;
  logic                  refresh_pop;

  // Aging steps
  logic                  step_req;
  kac_flow_bucket_t      step_index;
  logic                  step_take;
  logic                  step_eval;
  kac_flow_age_pair_t    step_slots;
  kac_flow_age_ops_t     step_ops;

  // Evictions
  logic                  evict_head_valid;
  kac_flow_evict_t       evict_head;
  logic [FlowEvictCountW-1:0] evict_level;
  logic                  evict_pop;
  logic [3:0]            evict_pushes;

  // Results
  kac_flow_result_t      res;
  logic                  res_valid;

  kac_flow_reg #(
      .Buckets(Buckets)
  ) u_reg (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .s_axi_awvalid_i   (s_axi_awvalid_i),
      .s_axi_awready_o   (s_axi_awready_o),
      .s_axi_awaddr_i    (s_axi_awaddr_i),
      .s_axi_awprot_i    (s_axi_awprot_i),
      .s_axi_wvalid_i    (s_axi_wvalid_i),
      .s_axi_wready_o    (s_axi_wready_o),
      .s_axi_wdata_i     (s_axi_wdata_i),
      .s_axi_wstrb_i     (s_axi_wstrb_i),
      .s_axi_bvalid_o    (s_axi_bvalid_o),
      .s_axi_bready_i    (s_axi_bready_i),
      .s_axi_bresp_o     (s_axi_bresp_o),
      .s_axi_arvalid_i   (s_axi_arvalid_i),
      .s_axi_arready_o   (s_axi_arready_o),
      .s_axi_araddr_i    (s_axi_araddr_i),
      .s_axi_arprot_i    (s_axi_arprot_i),
      .s_axi_rvalid_o    (s_axi_rvalid_o),
      .s_axi_rready_i    (s_axi_rready_i),
      .s_axi_rdata_o     (s_axi_rdata_o),
      .s_axi_rresp_o     (s_axi_rresp_o),
      .cfg_o             (cfg),
      .age_cfg_o         (age_cfg),
      .kick_bound_o      (kick_bound),
      .cmd_valid_o       (cmd_valid),
      .cmd_ready_i       (cmd_ready),
      .cmd_o             (cmd),
      .cmd_done_i        (cmd_done),
      .cmd_status_i      (cmd_status),
      .init_done_i       (init_done),
      .occupancy_i       (occupancy),
      .upd_count_i       (upd_count),
      .scrub_valid_i     (scrub_valid),
      .scrub_pos_i       (scrub_pos),
      .evict_head_valid_i(evict_head_valid),
      .evict_head_i      (evict_head),
      .evict_level_i     (evict_level),
      .evict_pop_o       (evict_pop),
      .evict_pushes_i    (evict_pushes),
      .res_fire_i        (res_valid && res_ready_i),
      .res_i             (res)
  );

  kac_flow_front #(
      .Buckets(Buckets)
  ) u_front (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .key_valid_i(key_valid_i),
      .key_ready_o(key_ready_o),
      .key_table_i(key_table_i),
      .key_tag_i  (key_tag_i),
      .key_i      (key_i),
      .cfg_i      (cfg),
      .init_done_i(init_done),
      .room_i     (lookup_room),
      .req_valid_o(lookup_req_valid),
      .req_ready_i(lookup_req_ready),
      .req_o      (lookup_req)
  );

  kac_flow_mem #(
      .Buckets(Buckets)
  ) u_mem (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .lookup_valid_i    (lookup_req_valid),
      .lookup_ready_o    (lookup_req_ready),
      .lookup_i          (lookup_req),
      .upd_req_i         (upd_req),
      .upd_gnt_o         (upd_gnt),
      .data_o            (data),
      .rdata_o           (rdata)
  );

  kac_flow_match u_match (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg),
      .lookup_fire_i     (lookup_req_valid && lookup_req_ready),
      .room_o            (lookup_room),
      .data_i            (data),
      .rdata_i           (rdata),
      .upd_key_i         (upd_key),
      .status_o          (data_status),
      .refresh_count_i   (refresh_count),
      .refresh_valid_o   (refresh_post_valid),
      .refresh_o         (refresh_post),
      .res_valid_o       (res_valid),
      .res_ready_i       (res_ready_i),
      .res_o             (res)
  );

  kac_flow_upd #(
      .Buckets(Buckets)
  ) u_upd (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg),
      .kick_bound_i        (kick_bound),
      .cmd_valid_i         (cmd_valid),
      .cmd_ready_o         (cmd_ready),
      .cmd_i               (cmd),
      .cmd_done_o          (cmd_done),
      .cmd_status_o        (cmd_status),
      .init_done_o         (init_done),
      .occupancy_o         (occupancy),
      .count_o             (upd_count),
      .scrub_valid_o       (scrub_valid),
      .scrub_pos_o         (scrub_pos),
      .req_o               (upd_req),
      .gnt_i               (upd_gnt),
      .key_o               (upd_key),
      .data_i              (data),
      .rdata_i             (rdata),
      .status_i            (data_status),
      .refresh_valid_i     (refresh_head_valid),
      .refresh_i           (refresh_head),
      .refresh_pop_o       (refresh_pop),
      .step_req_i          (step_req),
      .step_index_i        (step_index),
      .step_take_o         (step_take),
      .step_eval_o         (step_eval),
      .step_slots_o        (step_slots),
      .step_ops_i          (step_ops)
  );

  kac_flow_age #(
      .Buckets(Buckets)
  ) u_age (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .age_cfg_i           (age_cfg),
      .init_done_i         (init_done),
      .refresh_post_valid_i(refresh_post_valid),
      .refresh_post_i      (refresh_post),
      .refresh_count_o     (refresh_count),
      .refresh_valid_o     (refresh_head_valid),
      .refresh_o           (refresh_head),
      .refresh_pop_i       (refresh_pop),
      .step_req_o          (step_req),
      .step_index_o        (step_index),
      .step_take_i         (step_take),
      .step_eval_i         (step_eval),
      .step_slots_i        (step_slots),
      .step_ops_o          (step_ops),
      .evict_valid_o       (evict_head_valid),
      .evict_o             (evict_head),
      .evict_level_o       (evict_level),
      .evict_pop_i         (evict_pop),
      .evict_pushes_o      (evict_pushes)
  );

  // Result bus
  assign res_valid_o        = res_valid;
  assign res_tag_o          = res.tag;
  assign res_hit_o          = res.hit;
  assign res_action_o       = res.action;
  assign res_flow_id_o      = res.flow_id;
  assign res_parity_error_o = res.parity_error;

  `KAC_STATIC_ASSERT(flow_word_width, $bits(kac_flow_word_t) == FlowWordW)
  `KAC_STATIC_ASSERT(flow_buckets_power_of_two, (Buckets & (Buckets - 1)) == 0)
  `KAC_STATIC_ASSERT(flow_buckets_range, Buckets >= 4 && Buckets <= FlowBucketsFull)
  `KAC_ASSERT_HANDSHAKE(key_bus, key_valid_i, key_ready_o, {key_table_i, key_tag_i, key_i})
  `KAC_ASSERT_HANDSHAKE(result_bus, res_valid_o, res_ready_i, res)
  `KAC_ASSERT_KNOWN(key_ready_known, key_ready_o)
  `KAC_ASSERT_KNOWN(res_valid_known, res_valid_o)
  `KAC_ASSERT(no_key_before_init, key_ready_o |-> init_done)

endmodule
