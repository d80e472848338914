// Flow table netlist wrapper

module kac_flow_gate_top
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

  // Refuse a size other than the one synthesized
  initial begin
    if (Buckets != FlowBucketsFull)
      $fatal(
          1,
          "the netlist has %0d buckets per way, the testbench asks for %0d",
          FlowBucketsFull,
          Buckets
      );
  end

  kac_flow_top u_netlist (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .key_valid_i       (key_valid_i),
      .key_ready_o       (key_ready_o),
      .key_table_i       (key_table_i),
      .key_tag_i         (key_tag_i),
      .key_i             (key_i),
      .res_valid_o       (res_valid_o),
      .res_ready_i       (res_ready_i),
      .res_tag_o         (res_tag_o),
      .res_hit_o         (res_hit_o),
      .res_action_o      (res_action_o),
      .res_flow_id_o     (res_flow_id_o),
      .res_parity_error_o(res_parity_error_o),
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
      .s_axi_rresp_o     (s_axi_rresp_o)
  );

  // Internal nets that the RTL tests probe. Synthesis renames, splits or removes them, so they
  // are held idle here for the testbench to compile. Only a test that checks through the ports
  // alone, and reads the table back by READ, gives a valid result on the netlist.
  logic                 lookup_req_valid = 1'b0;
  logic                 lookup_req_ready = 1'b0;
  kac_flow_lookup_req_t lookup_req = '0;
  kac_flow_upd_req_t    upd_req = '0;
  logic                 upd_gnt = 1'b0;
  kac_flow_qcount_t     refresh_count = '0;

  kac_flow_gate_front_probe u_front ();

  kac_flow_gate_mem_probe #(.Buckets(Buckets)) u_mem ();

endmodule

// Idle stand-in for the lookup request of the front end
module kac_flow_gate_front_probe
  import kac_flow_pkg::*;
;
  logic                 req_valid_o = 1'b0;
  logic                 req_ready_i = 1'b0;
  kac_flow_lookup_req_t req_o = '0;
endmodule

// Empty stand-in for the way RAM arrays
module kac_flow_gate_mem_probe
  import kac_flow_pkg::*;
#(
    parameter int unsigned Buckets = FlowBucketsFull
);
  for (genvar way = 0; way < FlowWays; way++) begin : g_way
    kac_flow_gate_ram_probe #(.Buckets(Buckets)) u_ram ();
  end
endmodule

module kac_flow_gate_ram_probe
  import kac_flow_pkg::*;
#(
    parameter int unsigned Buckets = FlowBucketsFull
);
  kac_flow_word_t mem[Buckets];
endmodule
