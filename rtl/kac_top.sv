// Kerry-ACL packet classifier

`include "kac_assert.svh"

module kac_top
  import kac_pkg::*;
#(
    parameter int unsigned NodeWords = NodeWordsFull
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
    output logic [  RuleW-1:0] res_rule_o,
    output logic [ActionW-1:0] res_action_o,
    output logic [        1:0] res_error_o,

    // AXI4-Lite host port
    input  logic                s_axi_awvalid_i,
    output logic                s_axi_awready_o,
    input  logic [AxiAddrW-1:0] s_axi_awaddr_i,
    input  logic [         2:0] s_axi_awprot_i,
    input  logic                s_axi_wvalid_i,
    output logic                s_axi_wready_o,
    input  logic [AxiDataW-1:0] s_axi_wdata_i,
    input  logic [         3:0] s_axi_wstrb_i,
    output logic                s_axi_bvalid_o,
    input  logic                s_axi_bready_i,
    output logic [         1:0] s_axi_bresp_o,
    input  logic                s_axi_arvalid_i,
    output logic                s_axi_arready_o,
    input  logic [AxiAddrW-1:0] s_axi_araddr_i,
    input  logic [         2:0] s_axi_arprot_i,
    output logic                s_axi_rvalid_o,
    input  logic                s_axi_rready_i,
    output logic [AxiDataW-1:0] s_axi_rdata_o,
    output logic [         1:0] s_axi_rresp_o
);

  // Settings, commits and epochs
  kac_table_cfg_t [NumTables-1:0] cfg;
  kac_commit_t                    commit;
  kac_epoch_t                     commit_epoch;
  kac_epoch_t                     drain_epoch;

  // Key intake
  kac_alloc_t                     alloc;
  kac_rob_alloc_t                 rob_alloc;
  logic                           slot_avail;
  kac_slot_t                      slot_tail;
  logic                           adm_valid;
  logic                           adm_ready;
  kac_adm_t                       adm;
  kac_ctx_t                       hash_key_ctx;
  kac_addr_t                      hash_key_src;
  kac_ctx_t       [          1:0] lane_key_ctx;
  kac_key_t       [          1:0] lane_key;
  kac_table_t     [          1:0] lane_key_table;

  // Front end
  logic                           grp_valid;
  logic                           grp_ready;
  kac_probe_grp_t                 grp;
  kac_token_t     [NumProbes-1:0] token;
  logic                           token_ready;
  logic                           trie_valid;
  logic                           trie_ready;
  kac_trie_t                      trie;

  // Walk and match
  kac_best_t      [   NumCtx-1:0] best;
  kac_lane_req_t  [          1:0] lane_req;
  kac_word_t      [          1:0] lane_word;
  kac_lane_resp_t [          1:0] lane_resp;
  kac_done_t                      done;
  kac_rob_wr_t                    rob_wr;

  // Result return
  kac_result_t                    res;
  logic                           res_fire;

  kac_reg #(
      .NodeWords(NodeWords)
  ) u_reg (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axi_awvalid_i(s_axi_awvalid_i),
      .s_axi_awready_o(s_axi_awready_o),
      .s_axi_awaddr_i (s_axi_awaddr_i),
      .s_axi_awprot_i (s_axi_awprot_i),
      .s_axi_wvalid_i (s_axi_wvalid_i),
      .s_axi_wready_o (s_axi_wready_o),
      .s_axi_wdata_i  (s_axi_wdata_i),
      .s_axi_wstrb_i  (s_axi_wstrb_i),
      .s_axi_bvalid_o (s_axi_bvalid_o),
      .s_axi_bready_i (s_axi_bready_i),
      .s_axi_bresp_o  (s_axi_bresp_o),
      .s_axi_arvalid_i(s_axi_arvalid_i),
      .s_axi_arready_o(s_axi_arready_o),
      .s_axi_araddr_i (s_axi_araddr_i),
      .s_axi_arprot_i (s_axi_arprot_i),
      .s_axi_rvalid_o (s_axi_rvalid_o),
      .s_axi_rready_i (s_axi_rready_i),
      .s_axi_rdata_o  (s_axi_rdata_o),
      .s_axi_rresp_o  (s_axi_rresp_o),
      .cfg_o          (cfg),
      .commit_o       (commit),
      .commit_epoch_o (commit_epoch),
      .drain_epoch_i  (drain_epoch),
      .res_fire_i     (res_fire),
      .res_i          (res)
  );

  kac_keyq u_keyq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .key_valid_i (key_valid_i),
      .key_ready_o (key_ready_o),
      .key_table_i (key_table_i),
      .key_tag_i   (key_tag_i),
      .key_i       (key_i),
      .cfg_i       (cfg),
      .slot_avail_i(slot_avail),
      .slot_tail_i (slot_tail),
      .rob_alloc_o (rob_alloc),
      .alloc_o     (alloc),
      .ctx_free_i  (done),
      .adm_valid_o (adm_valid),
      .adm_ready_i (adm_ready),
      .adm_o       (adm),
      .hash_ctx_i  (hash_key_ctx),
      .hash_src_o  (hash_key_src),
      .lane_ctx_i  (lane_key_ctx),
      .lane_key_o  (lane_key),
      .lane_table_o(lane_key_table)
  );

  kac_hash u_hash (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (cfg),
      .adm_valid_i(adm_valid),
      .adm_ready_o(adm_ready),
      .adm_i      (adm),
      .key_ctx_o  (hash_key_ctx),
      .key_src_i  (hash_key_src),
      .grp_valid_o(grp_valid),
      .grp_ready_i(grp_ready),
      .grp_o      (grp)
  );

  kac_bloom u_bloom (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .commit_i     (commit),
      .grp_valid_i  (grp_valid),
      .grp_ready_o  (grp_ready),
      .grp_i        (grp),
      .token_o      (token),
      .token_ready_i(token_ready)
  );

  kac_root u_root (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .commit_i     (commit),
      .token_i      (token),
      .token_ready_o(token_ready),
      .best_i       (best),
      .trie_valid_o (trie_valid),
      .trie_ready_i (trie_ready),
      .trie_o       (trie)
  );

  kac_walk #(
      .NodeWords(NodeWords)
  ) u_walk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg),
      .commit_i    (commit),
      .alloc_i     (alloc),
      .trie_valid_i(trie_valid),
      .trie_ready_o(trie_ready),
      .trie_i      (trie),
      .best_i      (best),
      .lane_req_o  (lane_req),
      .lane_word_o (lane_word),
      .lane_resp_i (lane_resp),
      .key_ctx_o   (lane_key_ctx),
      .done_o      (done)
  );

  kac_match u_match (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .alloc_i    (alloc),
      .lane_req_i (lane_req),
      .lane_word_i(lane_word),
      .key_i      (lane_key),
      .key_table_i(lane_key_table),
      .lane_resp_o(lane_resp),
      .best_o     (best),
      .done_i     (done),
      .rob_wr_o   (rob_wr)
  );

  kac_rob u_rob (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_i       (rob_alloc),
      .commit_epoch_i(commit_epoch),
      .slot_avail_o  (slot_avail),
      .slot_tail_o   (slot_tail),
      .wr_i          (rob_wr),
      .res_valid_o   (res_valid_o),
      .res_ready_i   (res_ready_i),
      .res_tag_o     (res_tag_o),
      .res_o         (res),
      .drain_epoch_o (drain_epoch)
  );

  // Result bus fields
  assign res_fire = res_valid_o && res_ready_i;
  assign res_hit_o = res.hit;
  assign res_rule_o = res.rule;
  assign res_action_o = res.action;
  assign res_error_o[ErrOverrunBit] = res.overrun;
  assign res_error_o[ErrParityBit] = res.parity_error;

  `KAC_ASSERT_HANDSHAKE(result_bus, res_valid_o, res_ready_i, {res_tag_o, res_hit_o, res_rule_o,
                                                               res_action_o, res_error_o})
  `KAC_ASSERT(key_ready_known, !$isunknown(key_ready_o))

endmodule
