// AXI4-Lite slave handshakes

`include "kac_assert.svh"

module kac_axil_slave #(
    parameter int unsigned AddrW = 12,
    parameter int unsigned DataW = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite slave
    input  logic               s_axi_awvalid_i,
    output logic               s_axi_awready_o,
    input  logic [  AddrW-1:0] s_axi_awaddr_i,
    input  logic [        2:0] s_axi_awprot_i,
    input  logic               s_axi_wvalid_i,
    output logic               s_axi_wready_o,
    input  logic [  DataW-1:0] s_axi_wdata_i,
    input  logic [DataW/8-1:0] s_axi_wstrb_i,
    output logic               s_axi_bvalid_o,
    input  logic               s_axi_bready_i,
    output logic [        1:0] s_axi_bresp_o,
    input  logic               s_axi_arvalid_i,
    output logic               s_axi_arready_o,
    input  logic [  AddrW-1:0] s_axi_araddr_i,
    input  logic [        2:0] s_axi_arprot_i,
    output logic               s_axi_rvalid_o,
    input  logic               s_axi_rready_i,
    output logic [  DataW-1:0] s_axi_rdata_o,
    output logic [        1:0] s_axi_rresp_o,

    // Accepted write and its response
    output logic             wr_valid_o,
    output logic [AddrW-1:0] wr_addr_o,
    output logic [DataW-1:0] wr_data_o,
    input  logic             wr_done_i,
    input  logic             wr_error_i,

    // Accepted read and its data
    output logic             rd_valid_o,
    output logic [AddrW-1:0] rd_addr_o,
    input  logic [DataW-1:0] rd_data_i,
    input  logic             rd_error_i
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  // Write channel
  logic             wr_ready;
  logic             wr_fire;
  logic             wr_pending_q;
  logic             bvalid_q;
  logic [      1:0] bresp_q;

  // Read channel
  logic             rd_ready;
  logic             rd_fire;
  logic             rvalid_q;
  logic [      1:0] rresp_q;
  logic [DataW-1:0] rdata_q;
  logic             rdata_clk;
  logic             gate_reset;

  // Accept a write with address and data together, one at a time
  assign wr_ready = rst_ni && !bvalid_q && !wr_pending_q;
  assign wr_fire = s_axi_awvalid_i && s_axi_wvalid_i && wr_ready;

  // Neither channel is taken alone, so address and data always pair up
  assign s_axi_awready_o = wr_fire;
  assign s_axi_wready_o = wr_fire;
  assign s_axi_bvalid_o = bvalid_q;
  assign s_axi_bresp_o = bresp_q;

  assign wr_valid_o = wr_fire;
  assign wr_addr_o = s_axi_awaddr_i;
  assign wr_data_o = s_axi_wdata_i;

  // Respond in the cycle after the register block reports the write done
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_pending_q <= 1'b0;
      bvalid_q     <= 1'b0;
      bresp_q      <= RespOkay;
    end else begin
      if (s_axi_bvalid_o && s_axi_bready_i) begin
        bvalid_q <= 1'b0;
      end

      if (wr_done_i) begin
        wr_pending_q <= 1'b0;
        bvalid_q     <= 1'b1;
        bresp_q      <= wr_error_i ? RespSlverr : RespOkay;
      end else if (wr_fire) begin
        wr_pending_q <= 1'b1;
      end
    end
  end

  // Read one register at a time
  assign rd_ready = rst_ni && !rvalid_q;
  assign rd_fire = s_axi_arvalid_i && rd_ready;
  assign rd_valid_o = rd_fire;
  assign rd_addr_o = s_axi_araddr_i;

  // Keep the gated clock running in reset, so that the read data also resets on a clock edge
  // when the reset was already low at power-up and never had a falling edge
  assign gate_reset = !rst_ni;

  kac_clkgate u_rdata_gate (
      .clk_i(clk_i),
      .en_i (rd_fire || gate_reset),
      .clk_o(rdata_clk)
  );

  always_ff @(posedge rdata_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
      rresp_q <= RespOkay;
    end else begin
      rdata_q <= rd_data_i;
      rresp_q <= rd_error_i ? RespSlverr : RespOkay;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rvalid_q <= 1'b0;
    end else if (rd_fire) begin
      rvalid_q <= 1'b1;
    end else if (s_axi_rready_i) begin
      rvalid_q <= 1'b0;
    end
  end

  assign s_axi_arready_o = rd_ready;
  assign s_axi_rvalid_o  = rvalid_q;
  assign s_axi_rdata_o   = rdata_q;
  assign s_axi_rresp_o   = rresp_q;

  // Protection and byte strobes are not used
  logic unused_inputs;
  assign unused_inputs = ^{s_axi_awprot_i, s_axi_arprot_i, s_axi_wstrb_i};

`ifndef SYNTHESIS
  logic reset_seen;

  // Skip the first edge of a reset that starts at time zero, where no flop has seen it yet
  initial reset_seen = 1'b0;

  always @(posedge clk_i) begin
    reset_seen <= !rst_ni;
  end

  // Host handshakes
  `KAC_ASSERT_HANDSHAKE(axi_aw, s_axi_awvalid_i, s_axi_awready_o, s_axi_awaddr_i)
  `KAC_ASSERT_HANDSHAKE(axi_w, s_axi_wvalid_i, s_axi_wready_o, s_axi_wdata_i)
  `KAC_ASSERT_HANDSHAKE(axi_ar, s_axi_arvalid_i, s_axi_arready_o, s_axi_araddr_i)
  `KAC_ASSERT_HANDSHAKE(axi_b, s_axi_bvalid_o, s_axi_bready_i, s_axi_bresp_o)
  `KAC_ASSERT_HANDSHAKE(axi_r, s_axi_rvalid_o, s_axi_rready_i, {s_axi_rdata_o, s_axi_rresp_o})
  `KAC_ASSERT(axi_ready_pair, s_axi_awready_o == s_axi_wready_o)
  `KAC_ASSERT(axi_one_write, (s_axi_bvalid_o || wr_pending_q) |-> !s_axi_awready_o)
  `KAC_ASSERT(axi_one_read, s_axi_rvalid_o |-> !s_axi_arready_o)
  `KAC_ASSERT(
      axi_idle_in_reset,
      !rst_ni && reset_seen |-> !s_axi_awready_o && !s_axi_wready_o && !s_axi_arready_o && !s_axi_bvalid_o && !s_axi_rvalid_o,
      clk_i, 1'b1)

  // Register block
  `KAC_ASSERT(wr_done_owned, wr_done_i |-> wr_fire || wr_pending_q)
  `KAC_ASSERT(wr_error_with_done, wr_error_i |-> wr_done_i)

  `KAC_ASSERT_KNOWN(axi_bvalid_known, s_axi_bvalid_o)
  `KAC_ASSERT_KNOWN(axi_rvalid_known, s_axi_rvalid_o)
  `KAC_ASSERT_KNOWN(wr_done_known, wr_done_i)
  `KAC_COVER(axi_read_write_together, wr_fire && rd_fire)
  `KAC_COVER(axi_write_held, wr_pending_q && s_axi_awvalid_i && s_axi_wvalid_i)
`endif

endmodule
