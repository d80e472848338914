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

  // Stall settings, passed to the master at every access. Address and data share one delay
  // unless split_writes is set.
  int max_delay = 3;
  bit split_writes = 1'b0;
  int ready_pct = 70;

  // Error record of the master and of the checks below
  int errors;
  string first_error;

  // Accesses cut off by reset
  int aborted = 0;

  // Accesses open at the port
  int writes_open;
  int reads_open;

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

  kac_axil_master #(
      .AddrW(AxiAddrW),
      .DataW(AxiDataW)
  ) u_master (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .awvalid_o(awvalid_o),
      .awready_i(awready_i),
      .awaddr_o (awaddr_o),
      .awprot_o (awprot_o),
      .wvalid_o (wvalid_o),
      .wready_i (wready_i),
      .wdata_o  (wdata_o),
      .wstrb_o  (wstrb_o),
      .bvalid_i (bvalid_i),
      .bready_o (bready_o),
      .bresp_i  (bresp_i),
      .arvalid_o(arvalid_o),
      .arready_i(arready_i),
      .araddr_o (araddr_o),
      .arprot_o (arprot_o),
      .rvalid_i (rvalid_i),
      .rready_o (rready_o),
      .rdata_i  (rdata_i),
      .rresp_i  (rresp_i)
  );

  // Mirror the master's record
  always_comb begin
    errors = u_master.errors;
    first_error = u_master.first_error;
    writes_open = u_master.writes_open;
    reads_open = u_master.reads_open;
  end

  initial reset_shadow();

  always @(posedge clk_i) cycle <= cycle + 1;

  function automatic void error(string text);
    u_master.error(text);
  endfunction

  function automatic void apply_settings();
    u_master.max_delay = max_delay;
    u_master.split_writes = split_writes;
    u_master.ready_pct = ready_pct;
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

  // Write and check the response
  task automatic write(input logic [AxiAddrW-1:0] addr, input logic [AxiDataW-1:0] data,
                       input logic [1:0] exp_resp);
    logic [1:0] resp;
    int abort_mark;
    apply_settings();
    note_write_start(addr, data);
    abort_mark = u_master.aborted;
    u_master.write(addr, data, resp);
    if (u_master.aborted != abort_mark) begin
      aborted++;
      return;
    end
    note_write_end(addr, resp);
    if (resp !== exp_resp)
      error($sformatf(
            "write 0x%03h <- 0x%08h: response %0d, expected %0d", addr, data, resp, exp_resp));
  endtask

  task automatic read(input logic [AxiAddrW-1:0] addr, output logic [AxiDataW-1:0] data,
                      output logic [1:0] resp);
    int abort_mark;
    apply_settings();
    abort_mark = u_master.aborted;
    u_master.read(addr, data, resp);
    if (u_master.aborted != abort_mark) aborted++;
  endtask

  task automatic read_check(input logic [AxiAddrW-1:0] addr, input logic [AxiDataW-1:0] exp_data,
                            input logic [1:0] exp_resp);
    int abort_mark;
    apply_settings();
    abort_mark = u_master.aborted;
    u_master.read_check(addr, exp_data, exp_resp);
    if (u_master.aborted != abort_mark) aborted++;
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

endmodule
