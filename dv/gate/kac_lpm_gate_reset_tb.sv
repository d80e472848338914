// LPM engine gate-level reset check

`timescale 1ns / 1ps

module kac_lpm_gate_reset_tb;

  import kac_lpm_pkg::*;

  localparam int ResetCycles = 16;
  localparam int IdleCycles = 64;
  localparam int Timeout = 200;
  localparam int NumControl = 7;
  localparam logic [LpmTableW-1:0] TestTable = 3'd5;
  localparam logic [HopW-1:0] TestHop = 16'h1234;
  localparam logic [LpmAxiAddrW-1:0] TestRootReg = LpmRegRoot0 + 4 * TestTable;

  logic clk = 1'b0;
  logic rst_n;
  int   errors = 0;
  int   cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Inputs, idle unless a step drives them
  logic key_valid = 1'b0;
  logic [LpmTableW-1:0] key_table = '0;
  logic [LpmTagW-1:0] key_tag = '0;
  logic [LpmAddrW-1:0] key_addr = '0;
  logic res_ready = 1'b1;
  logic awvalid = 1'b0;
  logic [LpmAxiAddrW-1:0] awaddr = '0;
  logic wvalid = 1'b0;
  logic [LpmAxiDataW-1:0] wdata = '0;
  logic bready = 1'b1;
  logic arvalid = 1'b0;
  logic [LpmAxiAddrW-1:0] araddr = '0;
  logic rready = 1'b1;

  // Outputs
  wire key_ready, res_valid, res_hit;
  wire [LpmTagW-1:0] res_tag;
  wire [HopW-1:0] res_hop;
  wire [LpmErrW-1:0] res_error;
  wire awready, wready, bvalid, arready, rvalid;
  wire [1:0] bresp, rresp;
  wire [LpmAxiDataW-1:0] rdata;

  kac_lpm_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .key_valid_i    (key_valid),
      .key_ready_o    (key_ready),
      .key_table_i    (key_table),
      .key_tag_i      (key_tag),
      .key_addr_i     (key_addr),
      .res_valid_o    (res_valid),
      .res_ready_i    (res_ready),
      .res_tag_o      (res_tag),
      .res_hit_o      (res_hit),
      .res_next_hop_o (res_hop),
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

  task automatic check_control(string phase, bit must_be_low);
    for (int index = 0; index < NumControl; index++) begin
      if (control[index] !== 1'b0 && control[index] !== 1'b1)
        error($sformatf("%s: %s is %b", phase, control_names[index], control[index]));
      else if (must_be_low && control[index] !== 1'b0)
        error($sformatf("%s: %s is high", phase, control_names[index]));
    end
  endtask

  // Transfers seen at the ports and transfers the steps asked for
  string phase = "power-up";
  bit monitor_on = 1'b0;
  int seen_key = 0, seen_res = 0, seen_aw = 0, seen_w = 0, seen_b = 0, seen_ar = 0, seen_r = 0;
  int want_key = 0, want_res = 0, want_aw = 0, want_w = 0, want_b = 0, want_ar = 0, want_r = 0;

  // Check and count 2 ns ahead of the rising edge. Inputs change only at the falling edge and
  // reset is asserted 3 ns after a rising edge, so the values seen here are the ones the edge takes.
  always @(negedge clk) begin
    #3;
    if (monitor_on) begin
      if (rst_n === 1'b1) check_control(phase, 1'b0);
      else check_control("in reset", 1'b1);
      if (key_valid && key_ready) seen_key++;
      if (res_valid && res_ready) seen_res++;
      if (awvalid && awready) seen_aw++;
      if (wvalid && wready) seen_w++;
      if (bvalid && bready) seen_b++;
      if (arvalid && arready) seen_ar++;
      if (rvalid && rready) seen_r++;
    end
  end

  task automatic check_count(string name, int seen, int want);
    if (seen != want) error($sformatf("%0d %s seen at the ports, expected %0d", seen, name, want));
  endtask

  // Offer a key until it is accepted, and return the cycles it took
  task automatic send_key(input logic [LpmTagW-1:0] tag, input logic [LpmAddrW-1:0] addr,
                          output int waited);
    logic accepted;
    key_valid = 1'b1;
    key_table = TestTable;
    key_tag   = tag;
    key_addr  = addr;
    waited    = 0;
    do begin
      #1 accepted = key_ready;
      @(negedge clk);
      waited++;
    end while (accepted !== 1'b1 && waited < Timeout);
    key_valid = 1'b0;
    if (accepted !== 1'b1) error($sformatf("key %h never accepted", tag));
    else want_key++;
  endtask

  // Take the next result and compare it
  task automatic expect_result(input logic [LpmTagW-1:0] tag, input logic [HopW-1:0] hop);
    logic valid;
    int   waited;
    waited = 0;
    res_ready = 1'b1;
    forever begin
      #1 valid = res_valid;
      if (valid === 1'b1 || waited >= Timeout) break;
      @(negedge clk);
      waited++;
    end
    if (valid !== 1'b1) begin
      error($sformatf("no result for key %h", tag));
      return;
    end
    want_res++;
    if (res_tag !== tag || res_hit !== 1'b0 || res_hop !== hop || res_error !== '0)
      error($sformatf(
            "key %h returned tag %h hit %b hop %h error %b, expected a miss with hop %h",
            tag,
            res_tag,
            res_hit,
            res_hop,
            res_error,
            hop
            ));
    else $display("[%0d] lpm gate reset: key %h returned a miss with hop %h", cycle, tag, res_hop);
    @(negedge clk);
  endtask

  // Offer a write until both channels take it
  task automatic open_write(input logic [LpmAxiAddrW-1:0] addr, input logic [31:0] data);
    logic addr_taken, data_taken;
    int waited;
    awvalid = 1'b1;
    awaddr  = addr;
    wvalid  = 1'b1;
    wdata   = data;
    waited  = 0;
    while ((awvalid || wvalid) && waited < Timeout) begin
      #1 addr_taken = awvalid && awready;
      data_taken = wvalid && wready;
      @(negedge clk);
      waited++;
      if (addr_taken) awvalid = 1'b0;
      if (data_taken) wvalid = 1'b0;
    end
    if (awvalid || wvalid) error($sformatf("write to %h never accepted", addr));
    else begin
      want_aw++;
      want_w++;
    end
    awvalid = 1'b0;
    wvalid  = 1'b0;
  endtask

  // Offer a read until it is accepted
  task automatic open_read(input logic [LpmAxiAddrW-1:0] addr);
    logic accepted;
    int   waited;
    arvalid = 1'b1;
    araddr  = addr;
    waited  = 0;
    do begin
      #1 accepted = arready;
      @(negedge clk);
      waited++;
    end while (accepted !== 1'b1 && waited < Timeout);
    arvalid = 1'b0;
    if (accepted !== 1'b1) error($sformatf("read of %h never accepted", addr));
    else want_ar++;
  endtask

  task automatic host_write(input logic [LpmAxiAddrW-1:0] addr, input logic [31:0] data);
    logic valid;
    logic [1:0] resp;
    int waited;
    open_write(addr, data);
    waited = 0;
    forever begin
      #1 valid = bvalid;
      resp = bresp;
      if (valid === 1'b1 || waited >= Timeout) break;
      @(negedge clk);
      waited++;
    end
    if (valid !== 1'b1) error($sformatf("no response to the write of %h", addr));
    else begin
      want_b++;
      if (resp !== LpmRespOkay) error($sformatf("write of %h answered %b", addr, resp));
    end
    @(negedge clk);
  endtask

  task automatic expect_read(input logic [LpmAxiAddrW-1:0] addr, input logic [31:0] value);
    logic valid;
    logic [1:0] resp;
    logic [31:0] data;
    int waited;
    open_read(addr);
    waited = 0;
    forever begin
      #1 valid = rvalid;
      resp = rresp;
      data = rdata;
      if (valid === 1'b1 || waited >= Timeout) break;
      @(negedge clk);
      waited++;
    end
    if (valid !== 1'b1) error($sformatf("no response to the read of %h", addr));
    else begin
      want_r++;
      if (data !== value || resp !== LpmRespOkay)
        error($sformatf(
              "read of %h returned %h response %b, expected %h OKAY", addr, data, resp, value));
      else $display("[%0d] lpm gate reset: read of %h returned %h", cycle, addr, data);
    end
    @(negedge clk);
  endtask

  task automatic idle(int cycles);
    phase = "idle";
    repeat (cycles) @(negedge clk);
  endtask

  initial begin
    int waited;
    logic [31:0] stage_data;
    $display("lpm gate reset: power up with every flop and macro output unknown");
    rst_n = 1'bx;
    #2 rst_n = 1'b0;
    monitor_on = 1'b1;

    // Hold reset with the clock running
    repeat (ResetCycles) @(negedge clk);

    // Release with a key, a root write and a read in the first cycle
    rst_n = 1'b1;
    phase = "first cycle after reset";
    $display("[%0d] lpm gate reset: %0d cycles in reset checked, reset released", cycle,
             ResetCycles);
    fork
      begin
        send_key(8'ha1, {4{32'h2001_0db8}}, waited);
        if (waited != 1)
          error($sformatf("first key accepted after %0d cycles, expected 1", waited));
        expect_result(8'ha1, '0);
      end
      host_write(TestRootReg, 32'(TestHop));
      expect_read(LpmRegId, LpmIdValue);
    join

    // Check the root write and the counters
    phase = "after the first cycle";
    expect_read(TestRootReg, 32'(TestHop));
    send_key(8'ha2, {4{32'hfe80_0001}}, waited);
    expect_result(8'ha2, TestHop);
    expect_read(LpmRegLookups, 32'd2);
    expect_read(LpmRegHits, 32'd0);
    expect_read(LpmRegCommitEpoch, 32'd1);
    expect_read(LpmRegDrainEpoch, 32'd1);
    idle(IdleCycles);
    $display("[%0d] lpm gate reset: %0d idle cycles checked, control outputs %b", cycle,
             IdleCycles, control);

    // Hold a result, a write response and a read response
    phase = "before the second reset";
    res_ready = 1'b0;
    bready = 1'b0;
    rready = 1'b0;
    fork
      send_key(8'ha3, '1, waited);
      open_write(TestRootReg, 32'h0000_9999);
      open_read(LpmRegVersion);
    join
    waited = 0;
    while (!(res_valid === 1'b1 && bvalid === 1'b1 && rvalid === 1'b1) && waited < Timeout) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= Timeout)
      error("result and host responses not all offered before the second reset");
    else $display("[%0d] lpm gate reset: result, write response and read response held", cycle);

    // Assert reset between clock edges, which must drop all three
    @(posedge clk);
    #3 rst_n = 1'b0;
    #1 check_control("reset asserted", 1'b1);
    repeat (ResetCycles) @(negedge clk);
    res_ready = 1'b1;
    bready = 1'b1;
    rready = 1'b1;

    // Release with a key, a staging write and a root read in the first cycle
    rst_n = 1'b1;
    phase = "first cycle after the second reset";
    stage_data = 32'h5a5a_0f0f;
    $display("[%0d] lpm gate reset: second reset released", cycle);
    fork
      begin
        send_key(8'ha4, '0, waited);
        if (waited != 1) error($sformatf("key accepted after %0d cycles, expected 1", waited));
        expect_result(8'ha4, '0);
      end
      host_write(LpmRegStage0, stage_data);
      expect_read(TestRootReg, '0);
    join

    // Check what the second reset cleared and kept
    phase = "after the second reset";
    expect_read(LpmRegStage0, stage_data);
    expect_read(LpmRegCommitEpoch, 32'd0);
    expect_read(LpmRegLookups, 32'd1);
    idle(8);

    // Compare the transfers seen with those asked for
    monitor_on = 1'b0;
    check_count("keys", seen_key, want_key);
    check_count("results", seen_res, want_res);
    check_count("write addresses", seen_aw, want_aw);
    check_count("write data", seen_w, want_w);
    check_count("write responses", seen_b, want_b);
    check_count("read addresses", seen_ar, want_ar);
    check_count("read responses", seen_r, want_r);
    $display("[%0d] lpm gate reset: %0d keys, %0d results, %0d writes, %0d reads seen", cycle,
             seen_key, seen_res, seen_b, seen_r);

    if (errors == 0) $display("PASS lpm_gate_reset");
    else $display("FAIL lpm_gate_reset: %0d errors", errors);
    $finish;
  end

endmodule
