// LPM engine host registers

`include "kac_assert.svh"

module kac_lpm_reg
  import kac_lpm_pkg::*;
#(
    parameter int unsigned NodeWords = LpmNodeWordsFull
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite slave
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
    output logic [            1:0] s_axi_rresp_o,

    // Roots, commits and epochs
    output kac_lpm_root_t   [LpmTables-1:0] root_o,
    output kac_lpm_commit_t                 commit_o,
    output kac_lpm_epoch_t                  commit_epoch_o,
    input  kac_lpm_epoch_t                  drain_epoch_i,

    // Returned results
    input logic           res_fire_i,
    input kac_lpm_count_t res_count_i
);

  localparam int unsigned StageIndexW = $clog2(LpmStageWords);
  localparam int unsigned StageRegion = LpmStageWords * 4;
  localparam int unsigned RootRegion = LpmTables * 4;
  localparam int unsigned LastStageW = LpmNodeW - (LpmStageWords - 1) * LpmAxiDataW;
  localparam logic [LpmAxiDataW-1:0] ParamsValue = {8'(LpmTables), 8'(LpmCtx), 16'(NodeWords)};

  typedef enum logic [3:0] {
    SelNone,
    SelId,
    SelVersion,
    SelParams,
    SelCommitEpoch,
    SelDrainEpoch,
    SelLookups,
    SelHits,
    SelParityErrors,
    SelFormatErrors,
    SelRoot,
    SelCommit,
    SelStage
  } kac_lpm_reg_sel_e;

  // Decoded address: index is the staging word or the table
  typedef struct packed {
    kac_lpm_reg_sel_e       sel;
    logic [StageIndexW-1:0] index;
  } kac_lpm_reg_addr_t;

  // Map a byte address onto a register
  function automatic kac_lpm_reg_addr_t decode(logic [LpmAxiAddrW-1:0] addr);
    kac_lpm_reg_addr_t                   dec;
    logic              [LpmAxiAddrW-1:0] root_offset;
    logic              [LpmAxiAddrW-1:0] stage_offset;

    dec = '{sel: SelNone, index: '0};
    root_offset = addr - LpmRegRoot0;
    stage_offset = addr - LpmRegStage0;

    if (addr[1:0] != 2'b00) begin
      dec.sel = SelNone;
    end else if (addr >= LpmRegStage0 && 32'(stage_offset) < StageRegion) begin
      dec.sel   = SelStage;
      dec.index = StageIndexW'(stage_offset[LpmAxiAddrW-1:2]);
    end else if (addr >= LpmRegRoot0 && 32'(root_offset) < RootRegion) begin
      dec.sel   = SelRoot;
      dec.index = StageIndexW'(root_offset[LpmAxiAddrW-1:2]);
    end else begin
      case (addr)
        LpmRegId:           dec.sel = SelId;
        LpmRegVersion:      dec.sel = SelVersion;
        LpmRegParams:       dec.sel = SelParams;
        LpmRegCommitEpoch:  dec.sel = SelCommitEpoch;
        LpmRegDrainEpoch:   dec.sel = SelDrainEpoch;
        LpmRegLookups:      dec.sel = SelLookups;
        LpmRegHits:         dec.sel = SelHits;
        LpmRegParityErrors: dec.sel = SelParityErrors;
        LpmRegFormatErrors: dec.sel = SelFormatErrors;
        LpmRegCommit:       dec.sel = SelCommit;
        default:            dec.sel = SelNone;
      endcase
    end
    return dec;
  endfunction

  // Root register layout
  function automatic logic [LpmAxiDataW-1:0] root_to_word(kac_lpm_root_t root);
    logic [LpmAxiDataW-1:0] word;
    word = '0;
    word[RootHopLsb+:HopW] = root.default_hop;
    word[RootPtrLsb+:LpmPtrW] = root.ptr;
    word[RootDepthLsb+:DepthW] = root.depth;
    return word;
  endfunction

  // Write channel
  logic                                                   wr_fire;
  logic              [  LpmAxiAddrW-1:0]                  wr_byte_addr;
  logic              [  LpmAxiDataW-1:0]                  wr_data;
  kac_lpm_reg_addr_t                                      wr_addr;
  logic                                                   wr_done;
  logic                                                   wr_error;

  // Commits and root writes
  logic                                                   commit_in_range;
  logic                                                   root_in_range;
  logic                                                   wr_commit;
  logic                                                   wr_root;
  logic                                                   commit_valid_q;
  logic                                                   commit_select_q;
  kac_lpm_ptr_t                                           commit_addr_q;

  // Read channel
  logic                                                   rd_fire;
  logic              [  LpmAxiAddrW-1:0]                  rd_byte_addr;
  kac_lpm_reg_addr_t                                      rd_addr;
  logic              [  LpmAxiDataW-1:0]                  rd_data;
  logic                                                   rd_error;

  // State
  logic                                                   gate_reset;
  logic              [LpmStageWords-1:0][LpmAxiDataW-1:0] stage;
  logic              [     LpmNodeW-1:0]                  staged_node;
  kac_lpm_epoch_t                                         epoch_q;
  logic                                                   epoch_step;
  logic              [    LpmCountW-1:0]                  lookups_q;
  logic              [    LpmCountW-1:0]                  hits_q;
  logic              [    LpmCountW-1:0]                  parity_errors_q;
  logic              [    LpmCountW-1:0]                  format_errors_q;

  // Host port handshakes
  kac_axil_slave #(
      .AddrW(LpmAxiAddrW),
      .DataW(LpmAxiDataW)
  ) u_axil (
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
      .wr_valid_o     (wr_fire),
      .wr_addr_o      (wr_byte_addr),
      .wr_data_o      (wr_data),
      .wr_done_i      (wr_done),
      .wr_error_i     (wr_error),
      .rd_valid_o     (rd_fire),
      .rd_addr_o      (rd_byte_addr),
      .rd_data_i      (rd_data),
      .rd_error_i     (rd_error)
  );

  assign wr_addr = decode(wr_byte_addr);

  // Check node addresses against the node memory
  assign commit_in_range = 32'(wr_data[LpmPtrW-1:0]) < NodeWords;
  assign root_in_range = 32'(wr_data[RootPtrLsb+:LpmPtrW]) < NodeWords;

  assign wr_commit = wr_fire && wr_addr.sel == SelCommit && commit_in_range;
  assign wr_root = wr_fire && wr_addr.sel == SelRoot && root_in_range;

  // Respond at once, or after the commit strobe for a commit
  assign wr_done = (wr_fire && !wr_commit) || commit_valid_q;
  assign wr_error = wr_fire && (wr_addr.sel == SelNone
                                || (wr_addr.sel == SelCommit && !commit_in_range)
                                || (wr_addr.sel == SelRoot && !root_in_range));

  // Raise the commit strobe in the cycle after acceptance
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_q <= 1'b0;
    end else begin
      commit_valid_q <= wr_commit;
    end
  end

  // Copy the strobe into a flop without reset for the node memory's address select. A reset in
  // the write cycle then drops only the enables and never moves the address. The copy is zero
  // from the first clock edge in reset, because no write is accepted while reset is low.
  always_ff @(posedge clk_i) begin
    commit_select_q <= wr_commit;
  end

  // Leave the commit address without reset, so that a reset in the commit cycle can only cut
  // the RAM write and never moves it to another word
  always_ff @(posedge clk_i) begin
    if (wr_commit) begin
      commit_addr_q <= wr_data[LpmPtrW-1:0];
    end
  end

  assign commit_o = '{
          valid: commit_valid_q,
          addr_select: commit_select_q,
          addr: commit_addr_q,
          data: kac_lpm_node_t'(staged_node)
      };

  // Advance the epoch on a root write and at the end of a commit strobe
  assign epoch_step = wr_root || commit_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
    end else begin
      epoch_q <= epoch_q + LpmEpochW'(epoch_step);
    end
  end

  assign commit_epoch_o = epoch_q;

  // Staging words are the RAM write data and have no reset, for the same reason as the commit
  // address. The last word holds only the top bits of the node word.
  for (genvar word = 0; word < LpmStageWords; word++) begin : g_stage
    localparam int unsigned Width = (word == LpmStageWords - 1) ? LastStageW : LpmAxiDataW;

    logic             stage_en;
    logic             stage_clk;
    logic [Width-1:0] stage_q;

    assign stage_en = wr_fire && wr_addr.sel == SelStage
                      && wr_addr.index == StageIndexW'(unsigned'(word));

    kac_clkgate u_stage_gate (
        .clk_i(clk_i),
        .en_i (stage_en),
        .clk_o(stage_clk)
    );

    always_ff @(posedge stage_clk) begin
      stage_q <= wr_data[Width-1:0];
    end

    assign staged_node[word*LpmAxiDataW+:Width] = stage_q;
    assign stage[word] = LpmAxiDataW'(stage_q);
  end

  // Keep the gated clocks running in reset, so that the root registers also reset on a clock
  // edge when the reset was already low at power-up and never had a falling edge
  assign gate_reset = !rst_ni;

  // Root registers
  for (genvar tbl = 0; tbl < LpmTables; tbl++) begin : g_root
    logic          root_clk;
    kac_lpm_root_t root_q;

    kac_clkgate u_root_gate (
        .clk_i(clk_i),
        .en_i ((wr_root && wr_addr.index == StageIndexW'(unsigned'(tbl))) || gate_reset),
        .clk_o(root_clk)
    );

    always_ff @(posedge root_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        root_q <= '0;
      end else begin
        root_q <= '{
            depth: wr_data[RootDepthLsb+:DepthW],
            ptr: wr_data[RootPtrLsb+:LpmPtrW],
            default_hop: wr_data[RootHopLsb+:HopW]
        };
      end
    end

    assign root_o[tbl] = root_q;
  end

  // Result counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookups_q       <= '0;
      hits_q          <= '0;
      parity_errors_q <= '0;
      format_errors_q <= '0;
    end else begin
      lookups_q       <= lookups_q + LpmCountW'(res_fire_i);
      hits_q          <= hits_q + LpmCountW'(res_fire_i && res_count_i.hit);
      parity_errors_q <= parity_errors_q + LpmCountW'(res_fire_i && res_count_i.parity_error);
      format_errors_q <= format_errors_q + LpmCountW'(res_fire_i && res_count_i.format_error);
    end
  end

  // Decode the read in its acceptance cycle
  assign rd_addr  = decode(rd_byte_addr);
  assign rd_error = rd_addr.sel == SelNone;

  always_comb begin
    rd_data = '0;
    case (rd_addr.sel)
      SelId:           rd_data = LpmIdValue;
      SelVersion:      rd_data = LpmVersionValue;
      SelParams:       rd_data = ParamsValue;
      SelCommitEpoch:  rd_data = LpmAxiDataW'(epoch_q);
      SelDrainEpoch:   rd_data = LpmAxiDataW'(drain_epoch_i);
      SelLookups:      rd_data = lookups_q;
      SelHits:         rd_data = hits_q;
      SelParityErrors: rd_data = parity_errors_q;
      SelFormatErrors: rd_data = format_errors_q;
      SelRoot:         rd_data = root_to_word(root_o[rd_addr.index[LpmTableW-1:0]]);
      SelStage:        rd_data = stage[rd_addr.index];
      default:         rd_data = '0;
    endcase
  end

  `KAC_STATIC_ASSERT(node_words_fit_pointer, NodeWords > 0 && NodeWords <= 2 ** LpmPtrW)
  `KAC_STATIC_ASSERT(stage_fits_node, LpmStageBits - LpmNodeW < LpmAxiDataW)

`ifndef SYNTHESIS
  kac_lpm_epoch_t epoch_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_prev_q <= '0;
    end else begin
      epoch_prev_q <= epoch_q;
    end
  end

  // Commits
  `KAC_ASSERT(commit_after_accept, wr_commit |=> commit_o.valid)
  `KAC_ASSERT(commit_one_cycle, commit_o.valid |=> !commit_o.valid)
  `KAC_ASSERT(commit_then_response,
              commit_o.valid |=> s_axi_bvalid_o && s_axi_bresp_o == LpmRespOkay)
  `KAC_ASSERT(commit_no_response_yet, commit_o.valid |-> !s_axi_bvalid_o)
  `KAC_ASSERT(commit_holds_writes, commit_o.valid |-> !s_axi_awready_o)
  `KAC_ASSERT(commit_addr_range, commit_o.valid |-> 32'(commit_o.addr) < NodeWords)
  `KAC_ASSERT_KNOWN(commit_valid_known, commit_o.valid)
  `KAC_ASSERT_KNOWN(commit_select_known, commit_o.addr_select)
  `KAC_ASSERT(commit_select_follows_valid, commit_o.addr_select == commit_o.valid)
  `KAC_ASSERT(commit_select_clear_in_reset, !rst_ni |=> !commit_o.addr_select, clk_i, 1'b1)
  `KAC_ASSERT_KNOWN(commit_addr_known, commit_o.valid ? commit_o.addr : '0)

  // Roots
  `KAC_ASSERT(root_write_response, wr_root |=> s_axi_bvalid_o && s_axi_bresp_o == LpmRespOkay)
  for (genvar tbl = 0; tbl < LpmTables; tbl++) begin : g_root_check
    `KAC_ASSERT(root_ptr_range, 32'(root_o[tbl].ptr) < NodeWords)
  end

  // Epochs
  `KAC_ASSERT(epoch_single_step, LpmEpochW'(epoch_q - epoch_prev_q) <= kac_lpm_epoch_t'(1'b1))
  `KAC_ASSERT(epoch_commit_step, commit_o.valid |=> epoch_q == epoch_prev_q + 1'b1)
  `KAC_ASSERT(epoch_root_step, wr_root |=> epoch_q == epoch_prev_q + 1'b1)
  `KAC_ASSERT(epoch_only_on_update, !wr_root && !commit_o.valid |=> epoch_q == epoch_prev_q)

  // Error responses
  `KAC_ASSERT(error_writes_nothing, wr_error |=> !commit_o.valid && $stable(root_o)
                                    && epoch_q == epoch_prev_q)
  `KAC_ASSERT(write_error_response, wr_error |=> s_axi_bvalid_o && s_axi_bresp_o == LpmRespSlverr)
  `KAC_ASSERT(
      read_error_response,
      rd_fire && rd_error |=> s_axi_rvalid_o && s_axi_rresp_o == LpmRespSlverr && s_axi_rdata_o == '0)

  `KAC_COVER(error_unaligned_write, wr_fire && wr_byte_addr[1:0] != 2'b00)
  `KAC_COVER(error_unmapped_write, wr_error && wr_byte_addr[1:0] == 2'b00 && wr_addr.sel == SelNone)
  `KAC_COVER(error_unaligned_read, rd_fire && rd_byte_addr[1:0] != 2'b00)
  `KAC_COVER(error_unmapped_read, rd_fire && rd_error && rd_byte_addr[1:0] == 2'b00)
  `KAC_COVER(error_commit_range, wr_fire && wr_addr.sel == SelCommit && !commit_in_range)
  `KAC_COVER(error_root_range, wr_fire && wr_addr.sel == SelRoot && !root_in_range)
  `KAC_COVER(host_commit, commit_o.valid)
  `KAC_COVER(host_root_write, wr_root)
  `KAC_COVER(host_last_stage_write,
             wr_fire && wr_addr.sel == SelStage && wr_addr.index == StageIndexW'(LpmStageWords - 1))
  `KAC_COVER(host_read_write_together, wr_fire && rd_fire)
  `KAC_COVER(host_read_during_commit, rd_fire && commit_o.valid)
  `KAC_COVER(epoch_wrap, epoch_step && epoch_q == '1)
`endif

endmodule
