// Gate-level reset check

`timescale 1ns / 1ps

module kac_gate_reset_tb;

  import kac_pkg::*;

  localparam int ResetCycles = 16;
  localparam int IdleCycles = 64;
  localparam int Timeout = 200;
  localparam int NumControl = 7;

  logic clk = 1'b0;
  logic rst_n;
  int   errors = 0;
  int   cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Inputs, idle unless a step drives them
  logic key_valid = 1'b0;
  logic [TableW-1:0] key_table = '0;
  logic [TagW-1:0] key_tag = '0;
  logic [KeyW-1:0] key = '0;
  logic res_ready = 1'b1;
  logic awvalid = 1'b0;
  logic [AxiAddrW-1:0] awaddr = '0;
  logic wvalid = 1'b0;
  logic [AxiDataW-1:0] wdata = '0;
  logic bready = 1'b1;
  logic arvalid = 1'b0;
  logic [AxiAddrW-1:0] araddr = '0;
  logic rready = 1'b1;

  // Outputs
  wire key_ready, res_valid, res_hit;
  wire [TagW-1:0] res_tag;
  wire [RuleW-1:0] res_rule;
  wire [ActionW-1:0] res_action;
  wire [1:0] res_error;
  wire awready, wready, bvalid, arready, rvalid;
  wire [1:0] bresp, rresp;
  wire [AxiDataW-1:0] rdata;

  kac_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .key_valid_i    (key_valid),
      .key_ready_o    (key_ready),
      .key_table_i    (key_table),
      .key_tag_i      (key_tag),
      .key_i          (key),
      .res_valid_o    (res_valid),
      .res_ready_i    (res_ready),
      .res_tag_o      (res_tag),
      .res_hit_o      (res_hit),
      .res_rule_o     (res_rule),
      .res_action_o   (res_action),
      .res_error_o    (res_error),
      .s_axi_awvalid_i(awvalid),
      .s_axi_awready_o(awready),
      .s_axi_awaddr_i (awaddr),
      .s_axi_awprot_i (3'b000),
      .s_axi_wvalid_i (wvalid),
      .s_axi_wready_o (wready),
      .s_axi_wdata_i  (wdata),
      .s_axi_wstrb_i  (4'hf),
      .s_axi_bvalid_o (bvalid),
      .s_axi_bready_i (bready),
      .s_axi_bresp_o  (bresp),
      .s_axi_arvalid_i(arvalid),
      .s_axi_arready_o(arready),
      .s_axi_araddr_i (araddr),
      .s_axi_arprot_i (3'b000),
      .s_axi_rvalid_o (rvalid),
      .s_axi_rready_i (rready),
      .s_axi_rdata_o  (rdata),
      .s_axi_rresp_o  (rresp)
  );

  // Control outputs, with the name of each bit
  wire [NumControl-1:0] control = {key_ready, res_valid, awready, wready, bvalid, arready, rvalid};
  string control_names[NumControl] = '{
      "s_axi_rvalid_o",
      "s_axi_arready_o",
      "s_axi_bvalid_o",
      "s_axi_wready_o",
      "s_axi_awready_o",
      "res_valid_o",
      "key_ready_o"
  };

  task automatic error(string text);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR %s", cycle, text);
  endtask

  // Check each control output, sampled at the falling edge
  task automatic check_control(string phase, bit must_be_low);
    for (int index = 0; index < NumControl; index++) begin
      if (control[index] !== 1'b0 && control[index] !== 1'b1)
        error($sformatf("%s: %s is %b", phase, control_names[index], control[index]));
      else if (must_be_low && control[index] !== 1'b0)
        error($sformatf("%s: %s is high", phase, control_names[index]));
    end
  endtask

  // Advance one cycle and check that every control output is known
  task automatic step(string phase);
    @(negedge clk);
    check_control(phase, 1'b0);
  endtask

  initial begin
    int   waited;
    logic accepted;
    $display("gate reset: power up with every flop and macro output unknown");
    rst_n = 1'bx;
    #2 rst_n = 1'b0;

    // Hold reset with the clock running
    repeat (ResetCycles) begin
      @(negedge clk);
      check_control("in reset", 1'b1);
    end
    rst_n = 1'b1;
    $display("[%0d] gate reset: %0d cycles in reset checked, reset released", cycle, ResetCycles);

    // Stay idle
    repeat (IdleCycles) step("idle after reset");
    $display("[%0d] gate reset: %0d idle cycles checked, control outputs %b", cycle, IdleCycles,
             control);

    // Read the ID register
    arvalid = 1'b1;
    araddr  = RegId;
    waited  = 0;
    do begin
      #1 accepted = arready;
      step("ID read");
      waited++;
    end while (!accepted && waited < Timeout);
    arvalid = 1'b0;
    while (!rvalid && waited < Timeout) begin
      step("ID read");
      waited++;
    end
    if (!rvalid) error("no read response to the ID register");
    else if (rdata !== IdValue || rresp !== 2'b00)
      error($sformatf("ID register read %h response %b, expected %h OKAY", rdata, rresp, IdValue));
    else $display("[%0d] gate reset: ID register read %h", cycle, rdata);
    step("ID read");

    // Send one key to the unconfigured table 0
    key_valid = 1'b1;
    key_tag = 8'h5a;
    waited = 0;
    do begin
      #1 accepted = key_ready;
      step("first key");
      waited++;
    end while (!accepted && waited < Timeout);
    key_valid = 1'b0;
    while (!res_valid && waited < Timeout) begin
      step("first key");
      waited++;
    end
    if (!res_valid) error("no result for the first key");
    else if (res_tag !== 8'h5a || res_hit !== 1'b0 || res_action !== '0 || res_error !== 2'b00)
      error($sformatf(
            "first key result tag %h hit %b action %h error %b, expected 5a 0 0000 00",
            res_tag,
            res_hit,
            res_action,
            res_error
            ));
    else
      $display("[%0d] gate reset: first key returned tag %h, miss, default action", cycle, res_tag);
    repeat (8) step("after the first key");

    if (errors == 0) $display("PASS gate_reset");
    else $display("FAIL gate_reset: %0d errors", errors);
    $finish;
  end

endmodule
