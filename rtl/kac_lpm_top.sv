// Kerry-ACL LPM engine

`include "kac_assert.svh"

module kac_lpm_top
  import kac_lpm_pkg::*;
#(
    parameter int unsigned NodeWords = LpmNodeWordsFull
) (
    input logic clk_i,
    input logic rst_ni,

    // Key bus
    input  logic                 key_valid_i,
    output logic                 key_ready_o,
    input  logic [LpmTableW-1:0] key_table_i,
    input  logic [  LpmTagW-1:0] key_tag_i,
    input  logic [ LpmAddrW-1:0] key_addr_i,

    // Result bus
    output logic               res_valid_o,
    input  logic               res_ready_i,
    output logic [LpmTagW-1:0] res_tag_o,
    output logic               res_hit_o,
    output logic [   HopW-1:0] res_next_hop_o,
    output logic [LpmErrW-1:0] res_error_o,

    // AXI4-Lite host port
    input  logic                   s_axi_awvalid_i,
    output logic                   s_axi_awready_o,
    input  logic [LpmAxiAddrW-1:0] s_axi_awaddr_i,
    input  logic [            2:0] s_axi_awprot_i,
    input  logic                   s_axi_wvalid_i,
    output logic                   s_axi_wready_o,
    input  logic [LpmAxiDataW-1:0] s_axi_wdata_i,
    input  logic [            3:0] s_axi_wstrb_i,
    output logic                   s_axi_bvalid_o,
    input  logic                   s_axi_bready_i,
    output logic [            1:0] s_axi_bresp_o,
    input  logic                   s_axi_arvalid_i,
    output logic                   s_axi_arready_o,
    input  logic [LpmAxiAddrW-1:0] s_axi_araddr_i,
    input  logic [            2:0] s_axi_arprot_i,
    output logic                   s_axi_rvalid_o,
    input  logic                   s_axi_rready_i,
    output logic [LpmAxiDataW-1:0] s_axi_rdata_o,
    output logic [            1:0] s_axi_rresp_o
);

  // Registers to the engine
  kac_lpm_root_t   [LpmTables-1:0] root;
  kac_lpm_commit_t                 commit;
  kac_lpm_epoch_t                  commit_epoch;
  kac_lpm_epoch_t                  drain_epoch;
  logic                            res_fire;
  kac_lpm_count_t                  res_count;

  // Contexts to the walk
  kac_lpm_start_t                  start;
  kac_lpm_ctx_t                    head;
  kac_lpm_done_t                   done;

  // Read pipeline
  kac_lpm_read_t                   read;
  kac_lpm_node_t                   node;
  kac_lpm_addr_t                   key_addr;
  kac_lpm_step_t                   step;

  kac_lpm_reg #(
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
      .root_o         (root),
      .commit_o       (commit),
      .commit_epoch_o (commit_epoch),
      .drain_epoch_i  (drain_epoch),
      .res_fire_i     (res_fire),
      .res_count_i    (res_count)
  );

  kac_lpm_ctx u_ctx (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .key_valid_i   (key_valid_i),
      .key_ready_o   (key_ready_o),
      .key_table_i   (key_table_i),
      .key_tag_i     (key_tag_i),
      .key_addr_i    (key_addr_i),
      .res_valid_o   (res_valid_o),
      .res_ready_i   (res_ready_i),
      .res_tag_o     (res_tag_o),
      .res_hit_o     (res_hit_o),
      .res_next_hop_o(res_next_hop_o),
      .res_error_o   (res_error_o),
      .root_i        (root),
      .commit_epoch_i(commit_epoch),
      .drain_epoch_o (drain_epoch),
      .start_o       (start),
      .head_o        (head),
      .key_ctx_i     (read.ctx),
      .key_addr_o    (key_addr),
      .done_i        (done),
      .res_fire_o    (res_fire),
      .res_count_o   (res_count)
  );

  kac_lpm_walk #(
      .NodeWords(NodeWords)
  ) u_walk (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .commit_i(commit),
      .start_i (start),
      .head_i  (head),
      .read_o  (read),
      .node_o  (node),
      .step_i  (step),
      .done_o  (done)
  );

  kac_lpm_node #(
      .NodeWords(NodeWords)
  ) u_node (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .read_i    (read),
      .node_i    (node),
      .key_addr_i(key_addr),
      .step_o    (step)
  );

  // Port checks
  `KAC_ASSERT_HANDSHAKE(lpm_key_bus, key_valid_i, key_ready_o, {key_table_i, key_tag_i, key_addr_i})
  `KAC_ASSERT_HANDSHAKE(lpm_result_bus, res_valid_o, res_ready_i, {res_tag_o, res_hit_o,
                                                                   res_next_hop_o, res_error_o})
  `KAC_ASSERT_KNOWN(lpm_key_ready_known, key_ready_o)
  `KAC_ASSERT_KNOWN(lpm_res_valid_known, res_valid_o)
  `KAC_ASSERT(lpm_hit_no_error, res_valid_o && res_hit_o |-> res_error_o == '0)
  `KAC_ASSERT(lpm_one_error, res_valid_o |-> !(&res_error_o))

endmodule
