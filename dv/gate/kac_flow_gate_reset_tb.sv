// Flow table gate-level reset check

`timescale 1ns / 1ps

module kac_flow_gate_reset_tb;

  import kac_pkg::*;
  import kac_flow_pkg::*;

  localparam int Buckets = FlowBucketsFull;
  localparam int SweepCycles = Buckets + 1;
  localparam int ResetCycles = 16;
  localparam int IdleCycles = 64;
  localparam int Timeout = 4 * Buckets;
  localparam int NumControl = 7;
  localparam logic [31:0] ParamsValue = (32'(FlowWays) << 24) | (32'(FlowSlots) << 16) |
      32'(Buckets);
  localparam logic [1:0] RespOkay = 2'd0;
  localparam logic [TableW-1:0] TestTable = 3'd5;
  localparam logic [FlowAxiAddrW-1:0] TestTableReg = FlowRegTable0 + 4 * TestTable;
  localparam logic [ActionW-1:0] DefaultAction = 16'h5a0f;
  localparam logic [ActionW-1:0] FlowAction = 16'hc3a5;
  localparam logic [FlowIdW-1:0] FlowId = 16'h0716;
  localparam logic [KeyW-1:0] FlowKey = {
    128'h2001_0db8_0000_0042_0000_0000_0a00_0001,
    128'h2001_0db8_0000_0077_0000_0000_c0a8_0101,
    16'd49152,
    16'd443,
    8'd6
  };
  localparam logic [KeyW-1:0] OtherKey = FlowKey ^ {KeyW{1'b1}};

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
  logic [KeyW-1:0] key_data = '0;
  logic res_ready = 1'b1;
  logic awvalid = 1'b0;
  logic [FlowAxiAddrW-1:0] awaddr = '0;
  logic wvalid = 1'b0;
  logic [FlowAxiDataW-1:0] wdata = '0;
  logic bready = 1'b1;
  logic arvalid = 1'b0;
  logic [FlowAxiAddrW-1:0] araddr = '0;
  logic rready = 1'b1;

  // Outputs
  wire key_ready, res_valid, res_hit, res_parity;
  wire [TagW-1:0] res_tag;
  wire [ActionW-1:0] res_action;
  wire [FlowIdW-1:0] res_flow_id;
  wire awready, wready, bvalid, arready, rvalid;
  wire [1:0] bresp, rresp;
  wire [FlowAxiDataW-1:0] rdata;

  kac_flow_top u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .key_valid_i       (key_valid),
      .key_ready_o       (key_ready),
      .key_table_i       (key_table),
      .key_tag_i         (key_tag),
      .key_i             (key_data),
      .res_valid_o       (res_valid),
      .res_ready_i       (res_ready),
      .res_tag_o         (res_tag),
      .res_hit_o         (res_hit),
      .res_action_o      (res_action),
      .res_flow_id_o     (res_flow_id),
      .res_parity_error_o(res_parity),
      .s_axi_awvalid_i   (awvalid),
      .s_axi_awready_o   (awready),
      .s_axi_awaddr_i    (awaddr),
      .s_axi_awprot_i    (3'b000),
      .s_axi_wvalid_i    (wvalid),
      .s_axi_wready_o    (wready),
      .s_axi_wdata_i     (wdata),
      .s_axi_wstrb_i     (4'hf),
      .s_axi_bvalid_o    (bvalid),
      .s_axi_bready_i    (bready),
      .s_axi_bresp_o     (bresp),
      .s_axi_arvalid_i   (arvalid),
      .s_axi_arready_o   (arready),
      .s_axi_araddr_i    (araddr),
      .s_axi_arprot_i    (3'b000),
      .s_axi_rvalid_o    (rvalid),
      .s_axi_rready_i    (rready),
      .s_axi_rdata_o     (rdata),
      .s_axi_rresp_o     (rresp)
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

  // Check the flags and responses that a valid qualifies. Use reduction XOR, which is x when any
  // bit is, because Icarus returns true for $isunknown of a concatenation of known bits.
  task automatic check_qualified(string phase);
    if (res_valid === 1'b1 && ^{res_tag, res_hit, res_parity} === 1'bx)
      error($sformatf(
            "%s: result tag %b hit %b parity error %b", phase, res_tag, res_hit, res_parity));
    if (bvalid === 1'b1 && ^bresp === 1'bx) error($sformatf("%s: bresp is %b", phase, bresp));
    if (rvalid === 1'b1 && ^rresp === 1'bx) error($sformatf("%s: rresp is %b", phase, rresp));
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
      check_qualified(phase);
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
  task automatic send_key(input logic [TagW-1:0] tag, input logic [KeyW-1:0] key,
                          output int waited);
    logic accepted;
    key_valid = 1'b1;
    key_table = TestTable;
    key_tag   = tag;
    key_data  = key;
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
  task automatic expect_result(input logic [TagW-1:0] tag, input logic hit,
                               input logic [ActionW-1:0] action, input logic [FlowIdW-1:0] flow_id);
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
    if (res_tag !== tag || res_hit !== hit || res_action !== action || res_flow_id !== flow_id ||
        res_parity !== 1'b0)
      error({
            $sformatf(
                "key %h returned tag %h hit %b action %h flow %h parity error %b",
                tag,
                res_tag,
                res_hit,
                res_action,
                res_flow_id,
                res_parity
            ),
            $sformatf(", expected hit %b action %h flow %h", hit, action, flow_id)
            });
    else
      $display(
          "[%0d] flow gate reset: key %h returned hit %b action %h flow %h",
          cycle,
          tag,
          res_hit,
          res_action,
          res_flow_id
      );
    @(negedge clk);
  endtask

  // Offer a write until both channels take it, and return the cycles it took
  task automatic open_write(input logic [FlowAxiAddrW-1:0] addr, input logic [31:0] data,
                            output int waited);
    logic addr_taken, data_taken;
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

  // Offer a read until it is accepted, and return the cycles it took
  task automatic open_read(input logic [FlowAxiAddrW-1:0] addr, output int waited);
    logic accepted;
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

  // Wait for the OKAY response of a write
  task automatic wait_write_response(input logic [FlowAxiAddrW-1:0] addr);
    logic valid;
    logic [1:0] resp;
    int response_wait;
    response_wait = 0;
    forever begin
      #1 valid = bvalid;
      resp = bresp;
      if (valid === 1'b1 || response_wait >= Timeout) break;
      @(negedge clk);
      response_wait++;
    end
    if (valid !== 1'b1) error($sformatf("no response to the write of %h", addr));
    else begin
      want_b++;
      if (resp !== RespOkay) error($sformatf("write of %h answered %b", addr, resp));
    end
    @(negedge clk);
  endtask

  task automatic host_write(input logic [FlowAxiAddrW-1:0] addr, input logic [31:0] data,
                            output int waited);
    open_write(addr, data, waited);
    wait_write_response(addr);
  endtask

  // Read a register and compare it
  task automatic expect_read(input logic [FlowAxiAddrW-1:0] addr, input logic [31:0] value,
                             output int waited);
    logic valid;
    logic [1:0] resp;
    logic [31:0] data;
    int response_wait;
    open_read(addr, waited);
    response_wait = 0;
    forever begin
      #1 valid = rvalid;
      resp = rresp;
      data = rdata;
      if (valid === 1'b1 || response_wait >= Timeout) break;
      @(negedge clk);
      response_wait++;
    end
    if (valid !== 1'b1) error($sformatf("no response to the read of %h", addr));
    else begin
      want_r++;
      if (data !== value || resp !== RespOkay)
        error($sformatf(
              "read of %h returned %h response %b, expected %h OKAY", addr, data, resp, value));
      else $display("[%0d] flow gate reset: read of %h returned %h", cycle, addr, data);
    end
    @(negedge clk);
  endtask

  task automatic check_read(input logic [FlowAxiAddrW-1:0] addr, input logic [31:0] value);
    int waited;
    expect_read(addr, value, waited);
  endtask

  task automatic check_first_cycle(string what, int waited);
    if (waited != 1) error($sformatf("%s accepted after %0d cycles, expected 1", what, waited));
  endtask

  // Stage the test flow and insert it, and return the cycles of the command and its response
  task automatic insert_flow(output int accept_cycle, output int response_cycle);
    int waited;
    for (int word = 0; word < FlowKeyWords; word++)
      host_write(FlowRegStageKey0 + 4 * word, 32'(FlowKey >> (32 * word)), waited);
    host_write(FlowRegStageTable, 32'(TestTable), waited);
    host_write(FlowRegStageFlow, {FlowAction, FlowId}, waited);
    open_write(FlowRegCommand, 32'(CmdInsert), waited);
    accept_cycle = cycle;
    wait_write_response(FlowRegCommand);
    response_cycle = cycle;
  endtask

  task automatic idle(int cycles);
    phase = "idle";
    repeat (cycles) @(negedge clk);
  endtask

  initial begin
    int waited, release_cycle, accept_cycle, response_cycle;
    logic [31:0] stage_data;
    $display("flow gate reset: power up with every flop and macro output unknown");
    rst_n = 1'bx;
    #2 rst_n = 1'b0;
    #1 check_control("reset asserted before the first clock edge", 1'b1);
    monitor_on = 1'b1;

    // Hold reset with the clock running
    repeat (ResetCycles) @(negedge clk);

    // Release with a key, a table write and a read in the first cycle, then insert a flow
    // with a command that must wait for the init sweep
    rst_n = 1'b1;
    release_cycle = cycle;
    phase = "init sweep";
    $display("[%0d] flow gate reset: %0d cycles in reset checked, reset released", cycle,
             ResetCycles);
    fork
      begin
        send_key(8'hb1, OtherKey, waited);
        if (waited <= SweepCycles)
          error($sformatf(
                "first key accepted after %0d cycles, inside the init sweep of %0d",
                waited,
                SweepCycles
                ));
        else $display("[%0d] flow gate reset: first key accepted after %0d cycles", cycle, waited);
        expect_result(8'hb1, 1'b0, DefaultAction, '0);
      end
      begin
        host_write(TestTableReg, {DefaultAction, 16'h0001}, waited);
        check_first_cycle("table write", waited);
        insert_flow(accept_cycle, response_cycle);
        if (accept_cycle - release_cycle >= Buckets)
          error($sformatf(
                "INSERT accepted %0d cycles after reset, after the init sweep",
                accept_cycle - release_cycle
                ));
        if (response_cycle - release_cycle < SweepCycles)
          error($sformatf(
                "INSERT answered %0d cycles after reset, inside the init sweep of %0d",
                response_cycle - release_cycle,
                SweepCycles
                ));
        else
          $display(
              "[%0d] flow gate reset: INSERT accepted %0d and answered %0d cycles after reset",
              cycle,
              accept_cycle - release_cycle,
              response_cycle - release_cycle
          );
      end
      begin
        expect_read(FlowRegId, FlowIdValue, waited);
        check_first_cycle("ID read", waited);
      end
    join

    // Look up the flow and check the registers
    phase = "after the init sweep";
    send_key(8'hb2, FlowKey, waited);
    expect_result(8'hb2, 1'b1, FlowAction, FlowId);
    check_read(FlowRegParams, ParamsValue);
    check_read(FlowRegStatus, (32'(CmdInsert) << StatusCodeLsb) | 32'(OutInserted));
    check_read(FlowRegOccupancy, 32'd1);
    check_read(FlowRegInsertions, 32'd1);
    check_read(FlowRegLookups, 32'd2);
    check_read(FlowRegHits, 32'd1);
    check_read(FlowRegParityErrors, 32'd0);
    idle(IdleCycles);
    $display("[%0d] flow gate reset: %0d idle cycles checked, control outputs %b", cycle,
             IdleCycles, control);

    // Hold a result, a write response and a read response
    phase = "before the second reset";
    res_ready = 1'b0;
    bready = 1'b0;
    rready = 1'b0;
    fork
      send_key(8'hb3, FlowKey, waited);
      open_write(TestTableReg, 32'h0000_0001, waited);
      open_read(FlowRegVersion, waited);
    join
    waited = 0;
    while (!(res_valid === 1'b1 && bvalid === 1'b1 && rvalid === 1'b1) && waited < Timeout) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= Timeout)
      error("result and host responses not all offered before the second reset");
    else $display("[%0d] flow gate reset: result, write response and read response held", cycle);

    // Assert reset between clock edges, which must drop all three
    @(posedge clk);
    #3 rst_n = 1'b0;
    #1 check_control("reset asserted", 1'b1);
    repeat (ResetCycles) @(negedge clk);
    res_ready = 1'b1;
    bready = 1'b1;
    rready = 1'b1;

    // Release with a key, a staging write and a table read in the first cycle
    rst_n = 1'b1;
    phase = "init sweep after the second reset";
    stage_data = 32'h1234_abcd;
    $display("[%0d] flow gate reset: second reset released", cycle);
    fork
      begin
        send_key(8'hb4, FlowKey, waited);
        if (waited <= SweepCycles)
          error($sformatf(
                "key accepted after %0d cycles, inside the init sweep of %0d", waited, SweepCycles
                ));
        expect_result(8'hb4, 1'b0, '0, '0);
      end
      begin
        host_write(FlowRegStageFlow, stage_data, waited);
        check_first_cycle("staging write", waited);
      end
      begin
        expect_read(TestTableReg, '0, waited);
        check_first_cycle("table read", waited);
      end
    join

    // Check what the second reset cleared and kept
    phase = "after the second reset";
    check_read(FlowRegStageFlow, stage_data);
    check_read(FlowRegStageKey0, '0);
    check_read(FlowRegStatus, '0);
    check_read(FlowRegOccupancy, '0);
    check_read(FlowRegInsertions, '0);
    check_read(FlowRegLookups, 32'd1);
    check_read(FlowRegHits, '0);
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
    $display("[%0d] flow gate reset: %0d keys, %0d results, %0d writes, %0d reads seen", cycle,
             seen_key, seen_res, seen_b, seen_r);

    if (errors == 0) $display("PASS flow_gate_reset");
    else $display("FAIL flow_gate_reset: %0d errors", errors);
    $finish;
  end

endmodule
