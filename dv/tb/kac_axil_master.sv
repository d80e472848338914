// AXI4-Lite master

module kac_axil_master #(
    parameter int unsigned AddrW = 12,
    parameter int unsigned DataW = 32
) (
    input logic clk_i,
    input logic rst_ni,

    output logic             awvalid_o,
    input  logic             awready_i,
    output logic [AddrW-1:0] awaddr_o,
    output logic [      2:0] awprot_o,
    output logic             wvalid_o,
    input  logic             wready_i,
    output logic [DataW-1:0] wdata_o,
    output logic [      3:0] wstrb_o,
    input  logic             bvalid_i,
    output logic             bready_o,
    input  logic [      1:0] bresp_i,
    output logic             arvalid_o,
    input  logic             arready_i,
    output logic [AddrW-1:0] araddr_o,
    output logic [      2:0] arprot_o,
    input  logic             rvalid_i,
    output logic             rready_o,
    input  logic [DataW-1:0] rdata_i,
    input  logic [      1:0] rresp_i
);

  // Stall settings. Address and data share one delay unless split_writes is set, and a
  // delay set to zero or more replaces the drawn one.
  int max_delay = 3;
  bit split_writes = 1'b0;
  int aw_delay_set = -1;
  int w_delay_set = -1;
  int ready_pct = 70;

  // Error record
  int errors = 0;
  string first_error = "";

  // Accesses cut off by reset
  int aborted = 0;

  // Transfers completed
  int writes_done = 0;
  int reads_done = 0;

  longint cycle = 0;

  logic awvalid_q, wvalid_q, bready_q, arvalid_q, rready_q;
  logic [AddrW-1:0] awaddr_q, araddr_q;
  logic [DataW-1:0] wdata_q;
  logic [2:0] awprot_q, arprot_q;
  logic [3:0] wstrb_q;

  assign awvalid_o = awvalid_q;
  assign awaddr_o  = awaddr_q;
  assign awprot_o  = awprot_q;
  assign wvalid_o  = wvalid_q;
  assign wdata_o   = wdata_q;
  assign wstrb_o   = wstrb_q;
  assign bready_o  = bready_q;
  assign arvalid_o = arvalid_q;
  assign araddr_o  = araddr_q;
  assign arprot_o  = arprot_q;
  assign rready_o  = rready_q;

  initial begin
    awvalid_q = 1'b0;
    wvalid_q  = 1'b0;
    bready_q  = 1'b0;
    arvalid_q = 1'b0;
    rready_q  = 1'b0;
    awaddr_q  = '0;
    araddr_q  = '0;
    wdata_q   = '0;
    awprot_q  = '0;
    arprot_q  = '0;
    wstrb_q   = '0;
  end

  always @(posedge clk_i) cycle <= cycle + 1;

  function automatic void error(string text);
    errors++;
    if (first_error == "") first_error = text;
    $display("[%0d] ERROR axi: %s", cycle, text);
  endfunction

  function automatic void drop_outputs();
    awvalid_q <= 1'b0;
    wvalid_q  <= 1'b0;
    bready_q  <= 1'b0;
    arvalid_q <= 1'b0;
    rready_q  <= 1'b0;
    aborted++;
  endfunction

  // Write with random valid delays and response stalls. The response is X when reset cuts the
  // write off, and aborted then counts it.
  task automatic write(input logic [AddrW-1:0] addr, input logic [DataW-1:0] data,
                       output logic [1:0] resp);
    int aw_wait, w_wait, cycles;
    bit aw_done, w_done;
    resp = 'x;
    aw_wait = $urandom_range(max_delay, 0);
    w_wait = split_writes ? $urandom_range(max_delay, 0) : aw_wait;
    if (aw_delay_set >= 0) aw_wait = aw_delay_set;
    if (w_delay_set >= 0) w_wait = w_delay_set;
    awaddr_q <= addr;
    awprot_q <= 3'($urandom);
    wdata_q  <= data;
    wstrb_q  <= 4'($urandom);
    aw_done = 0;
    w_done  = 0;
    cycles  = 0;

    // Address and data
    while (!(aw_done && w_done)) begin
      awvalid_q <= !aw_done && cycles >= aw_wait;
      wvalid_q  <= !w_done && cycles >= w_wait;
      @(posedge clk_i);
      if (!rst_ni) begin
        drop_outputs();
        return;
      end
      if (awvalid_q && awready_i) aw_done = 1;
      if (wvalid_q && wready_i) w_done = 1;
      cycles++;
    end
    awvalid_q <= 1'b0;
    wvalid_q  <= 1'b0;

    // Response
    forever begin
      bready_q <= $urandom_range(99, 0) < ready_pct;
      @(posedge clk_i);
      if (!rst_ni) begin
        drop_outputs();
        return;
      end
      if (bvalid_i && bready_q) begin
        resp = bresp_i;
        break;
      end
    end
    bready_q <= 1'b0;
    writes_done++;
  endtask

  // Offer a second write in the cycle after the first is accepted, before its response, as
  // AXI allows. Both responses are returned, or X when reset cuts the pair off.
  task automatic write_pair(input logic [AddrW-1:0] addr_first,
                            input logic [DataW-1:0] data_first,
                            input logic [AddrW-1:0] addr_second,
                            input logic [DataW-1:0] data_second, output logic [1:0] resp_first,
                            output logic [1:0] resp_second);
    int accepted, responses;
    resp_first  = 'x;
    resp_second = 'x;
    awaddr_q <= addr_first;
    wdata_q  <= data_first;
    awprot_q <= 3'($urandom);
    wstrb_q  <= 4'($urandom);
    awvalid_q <= 1'b1;
    wvalid_q <= 1'b1;
    bready_q <= 1'b1;
    accepted = 0;
    responses = 0;

    // Keep address and data valid until both writes are taken, and take each response at once
    while (responses < 2) begin
      @(posedge clk_i);
      if (!rst_ni) begin
        drop_outputs();
        return;
      end
      if (bvalid_i && bready_q) begin
        if (responses == 0) resp_first = bresp_i;
        else resp_second = bresp_i;
        responses++;
        writes_done++;
      end
      if (awvalid_q && awready_i) begin
        accepted++;
        if (accepted == 1) begin
          awaddr_q <= addr_second;
          wdata_q  <= data_second;
        end else begin
          awvalid_q <= 1'b0;
          wvalid_q  <= 1'b0;
        end
      end
    end
    awvalid_q <= 1'b0;
    wvalid_q  <= 1'b0;
    bready_q  <= 1'b0;
  endtask

  // Read with random valid delay and data stalls
  task automatic read(input logic [AddrW-1:0] addr, output logic [DataW-1:0] data,
                      output logic [1:0] resp);
    int ar_wait, cycles;
    ar_wait = $urandom_range(max_delay, 0);
    araddr_q <= addr;
    arprot_q <= 3'($urandom);
    cycles = 0;
    data   = 'x;
    resp   = 'x;
    forever begin
      arvalid_q <= cycles >= ar_wait;
      @(posedge clk_i);
      if (!rst_ni) begin
        drop_outputs();
        return;
      end
      if (arvalid_q && arready_i) break;
      cycles++;
    end
    arvalid_q <= 1'b0;
    forever begin
      rready_q <= $urandom_range(99, 0) < ready_pct;
      @(posedge clk_i);
      if (!rst_ni) begin
        drop_outputs();
        return;
      end
      if (rvalid_i && rready_q) begin
        data = rdata_i;
        resp = rresp_i;
        break;
      end
    end
    rready_q <= 1'b0;
    reads_done++;
  endtask

  // Write and check the response, unless reset cuts it off
  task automatic write_check(input logic [AddrW-1:0] addr, input logic [DataW-1:0] data,
                             input logic [1:0] exp_resp);
    logic [1:0] resp;
    int abort_mark;
    abort_mark = aborted;
    write(addr, data, resp);
    if (aborted != abort_mark) return;
    if (resp !== exp_resp)
      error($sformatf(
            "write 0x%03h <- 0x%08h: response %0d, expected %0d", addr, data, resp, exp_resp));
  endtask

  // Read and check the data and response, unless reset cuts it off
  task automatic read_check(input logic [AddrW-1:0] addr, input logic [DataW-1:0] exp_data,
                            input logic [1:0] exp_resp);
    logic [DataW-1:0] data;
    logic [1:0] resp;
    int abort_mark;
    abort_mark = aborted;
    read(addr, data, resp);
    if (aborted != abort_mark) return;
    if (resp !== exp_resp || data !== exp_data)
      error($sformatf(
            "read 0x%03h: data 0x%08h response %0d, expected 0x%08h response %0d",
            addr,
            data,
            resp,
            exp_data,
            exp_resp
            ));
  endtask

  // Protocol checks at the host port
  int writes_open = 0;
  int reads_open = 0;
  logic bhold_q, rhold_q;
  logic [1:0] bresp_seen, rresp_seen;
  logic [DataW-1:0] rdata_seen;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_open <= 0;
      reads_open <= 0;
      bhold_q <= 1'b0;
      rhold_q <= 1'b0;
    end else begin
      if ((awvalid_o && awready_i) != (wvalid_o && wready_i))
        error($sformatf(
              "write address and data accepted in different cycles: awvalid %0d awready %0d wvalid %0d wready %0d",
              awvalid_o,
              awready_i,
              wvalid_o,
              wready_i
              ));
      if (bvalid_i && writes_open + int'(awvalid_o && awready_i) == 0)
        error("write response without a write");
      if (rvalid_i && reads_open == 0) error("read data without a read");
      if (bhold_q && (!bvalid_i || bresp_i != bresp_seen))
        error("write response dropped or changed before bready");
      if (rhold_q && (!rvalid_i || rresp_i != rresp_seen || rdata_i != rdata_seen))
        error("read data dropped or changed before rready");
      if (awvalid_o && awready_i && writes_open > 0 && !(bvalid_i && bready_o))
        error("second write accepted while one is open");
      if (arvalid_o && arready_i && reads_open > 0 && !(rvalid_i && rready_o))
        error("second read accepted while one is open");
      writes_open <= writes_open + int'(awvalid_o && awready_i) - int'(bvalid_i && bready_o);
      reads_open <= reads_open + int'(arvalid_o && arready_i) - int'(rvalid_i && rready_o);
      bhold_q <= bvalid_i && !bready_o;
      rhold_q <= rvalid_i && !rready_o;
      bresp_seen <= bresp_i;
      rresp_seen <= rresp_i;
      rdata_seen <= rdata_i;
    end
  end

endmodule
