// AXI4-Lite host model

module kac_axi_bfm
  import kac_pkg::*;
  import kac_ref_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    output logic                awvalid_o,
    input  logic                awready_i,
    output logic [AxiAddrW-1:0] awaddr_o,
    output logic [         2:0] awprot_o,
    output logic                wvalid_o,
    input  logic                wready_i,
    output logic [AxiDataW-1:0] wdata_o,
    output logic [         3:0] wstrb_o,
    input  logic                bvalid_i,
    output logic                bready_o,
    input  logic [         1:0] bresp_i,
    output logic                arvalid_o,
    input  logic                arready_i,
    output logic [AxiAddrW-1:0] araddr_o,
    output logic [         2:0] arprot_o,
    input  logic                rvalid_i,
    output logic                rready_o,
    input  logic [AxiDataW-1:0] rdata_i,
    input  logic [         1:0] rresp_i
);

  // Stall settings. Address and data share one delay unless split_writes is set.
  int max_delay = 3;
  bit split_writes = 1'b0;
  int ready_pct = 70;

  // Error record
  int errors = 0;
  string first_error = "";

  // Accesses cut off by reset
  int aborted = 0;

  // Table versions: published and in progress
  int version_done = 0;
  int version_issued = 0;
  int publish_next = -1;

  // Bound and default-action shadow: the value written last, and the value it replaced, which
  // may still apply to keys accepted up to the cycle after the write response
  logic [BoundW-1:0] bound_cur[NumTables];
  logic [BoundW-1:0] bound_alt[NumTables];
  longint bound_until[NumTables];
  logic [ActionW-1:0] action_cur[NumTables];
  logic [ActionW-1:0] action_alt[NumTables];
  longint action_until[NumTables];
  longint cycle = 0;
  localparam longint Forever = 64'h7FFF_FFFF_FFFF_FFFF;

  logic awvalid_q, wvalid_q, bready_q, arvalid_q, rready_q;
  logic [AxiAddrW-1:0] awaddr_q, araddr_q;
  logic [AxiDataW-1:0] wdata_q;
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
    reset_shadow();
  end

  always @(posedge clk_i) cycle <= cycle + 1;

  function automatic void error(string text);
    errors++;
    if (first_error == "") first_error = text;
    $display("[%0d] ERROR axi: %s", cycle, text);
  endfunction

  // Register state after reset
  function automatic void reset_shadow();
    for (int t = 0; t < NumTables; t++) begin
      bound_cur[t] = '0;
      bound_alt[t] = '0;
      bound_until[t] = 0;
      action_cur[t] = '0;
      action_alt[t] = '0;
      action_until[t] = 0;
    end
    version_done   = 0;
    version_issued = 0;
    publish_next   = -1;
  endfunction

  function automatic int table_of(logic [AxiAddrW-1:0] addr);
    if (addr < RegTableBase || addr >= RegTableBase + NumTables * TableStride) return -1;
    return int'(addr - RegTableBase) / TableStride;
  endfunction

  function automatic void note_write_start(logic [AxiAddrW-1:0] addr, logic [AxiDataW-1:0] data);
    int t;
    t = table_of(addr);
    if (t < 0) return;
    if (addr[5:0] == TblBound) begin
      bound_alt[t]   = bound_cur[t];
      bound_cur[t]   = data[BoundW-1:0];
      bound_until[t] = Forever;
    end
    if (addr[5:0] == TblDefaultAction) begin
      action_alt[t]   = action_cur[t];
      action_cur[t]   = data[ActionW-1:0];
      action_until[t] = Forever;
    end
  endfunction

  function automatic void note_write_end(logic [AxiAddrW-1:0] addr, logic [1:0] resp);
    int t;
    t = table_of(addr);
    if (t < 0) return;
    if (resp != AxiRespOkay) return;
    if (addr[5:0] == TblBound) bound_until[t] = cycle + 1;
    if (addr[5:0] == TblDefaultAction) action_until[t] = cycle + 1;
  endfunction

  function automatic void drop_outputs();
    awvalid_q <= 1'b0;
    wvalid_q  <= 1'b0;
    bready_q  <= 1'b0;
    arvalid_q <= 1'b0;
    rready_q  <= 1'b0;
    aborted++;
  endfunction

  // Write with random valid delays and response stalls
  task automatic write(input logic [AxiAddrW-1:0] addr, input logic [AxiDataW-1:0] data,
                       input logic [1:0] exp_resp);
    int aw_wait, w_wait, cycles;
    bit aw_done, w_done;
    logic [1:0] resp;
    note_write_start(addr, data);
    aw_wait = $urandom_range(max_delay, 0);
    w_wait  = split_writes ? $urandom_range(max_delay, 0) : aw_wait;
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
    note_write_end(addr, resp);
    if (resp !== exp_resp)
      error($sformatf(
            "write 0x%03h <- 0x%08h: response %0d, expected %0d", addr, data, resp, exp_resp));
  endtask

  // Read with random valid delay and data stalls
  task automatic read(input logic [AxiAddrW-1:0] addr, output logic [AxiDataW-1:0] data,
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
  endtask

  task automatic read_check(input logic [AxiAddrW-1:0] addr, input logic [AxiDataW-1:0] exp_data,
                            input logic [1:0] exp_resp);
    logic [AxiDataW-1:0] data;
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

  // Epoch a has reached epoch b
  function automatic bit epoch_reached(logic [EpochW-1:0] a, logic [EpochW-1:0] b);
    logic [EpochW-1:0] diff;
    diff = a - b;
    return diff < 16'h8000;
  endfunction

  // Wait until every lookup accepted abort_mark now has returned
  task automatic drain();
    logic [AxiDataW-1:0] commit_epoch, drain_epoch;
    logic [1:0] resp;
    int abort_mark;
    abort_mark = aborted;
    read(RegCommitEpoch, commit_epoch, resp);
    if (aborted != abort_mark) return;
    forever begin
      read(RegDrainEpoch, drain_epoch, resp);
      if (aborted != abort_mark) return;
      if (epoch_reached(drain_epoch[EpochW-1:0], commit_epoch[EpochW-1:0])) break;
    end
  endtask

  // Run one steps step
  task automatic run_step(ref_step_t step);
    logic [AxiDataW-1:0] data;
    logic [1:0] resp;
    int abort_mark;
    abort_mark = aborted;
    case (step.kind)
      StepWrite: begin
        if (publish_next >= 0) version_issued = publish_next;
        write(step.addr, step.data, AxiRespOkay);
        if (publish_next >= 0 && aborted == abort_mark) version_done = publish_next;
        publish_next = -1;
      end
      StepWriteErr: write(step.addr, step.data, AxiRespSlverr);
      StepRead: read_check(step.addr, step.data, AxiRespOkay);
      StepReadErr: read_check(step.addr, '0, AxiRespSlverr);
      StepDrain: drain();
      StepPublish: publish_next = step.version;
      default: error("unknown steps step");
    endcase
  endtask

  // Play steps steps first to last - 1
  task automatic play(int first, int last);
    int abort_mark;
    abort_mark = aborted;
    for (int idx = first; idx < last; idx++) begin
      run_step(steps[idx]);
      if (aborted != abort_mark) return;
    end
  endtask

  // Protocol checks at the host port
  int writes_open = 0;
  int reads_open = 0;
  logic bhold_q, rhold_q;
  logic [1:0] bresp_seen, rresp_seen;
  logic [AxiDataW-1:0] rdata_seen;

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
        error("write response dropped or changed abort_mark bready");
      if (rhold_q && (!rvalid_i || rresp_i != rresp_seen || rdata_i != rdata_seen))
        error("read data dropped or changed abort_mark rready");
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
