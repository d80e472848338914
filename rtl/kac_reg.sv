// Host registers and table commits

`include "kac_assert.svh"

module kac_reg
  import kac_pkg::*;
#(
    parameter int unsigned NodeWords = NodeWordsFull
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite slave
    input  logic                s_axi_awvalid_i,
    output logic                s_axi_awready_o,
    input  logic [AxiAddrW-1:0] s_axi_awaddr_i,
    input  logic [         2:0] s_axi_awprot_i,
    input  logic                s_axi_wvalid_i,
    output logic                s_axi_wready_o,
    input  logic [AxiDataW-1:0] s_axi_wdata_i,
    input  logic [         3:0] s_axi_wstrb_i,
    output logic                s_axi_bvalid_o,
    input  logic                s_axi_bready_i,
    output logic [         1:0] s_axi_bresp_o,
    input  logic                s_axi_arvalid_i,
    output logic                s_axi_arready_o,
    input  logic [AxiAddrW-1:0] s_axi_araddr_i,
    input  logic [         2:0] s_axi_arprot_i,
    output logic                s_axi_rvalid_o,
    input  logic                s_axi_rready_i,
    output logic [AxiDataW-1:0] s_axi_rdata_o,
    output logic [         1:0] s_axi_rresp_o,

    // Settings and commits
    output kac_table_cfg_t [NumTables-1:0] cfg_o,
    output kac_commit_t                    commit_o,
    output kac_epoch_t                     commit_epoch_o,
    input  kac_epoch_t                     drain_epoch_i,

    // Returned results
    input logic        res_fire_i,
    input kac_result_t res_i
);

  localparam int unsigned LengthGroups = LengthRegs - 1;
  localparam int unsigned TableRegion = NumTables * TableStride;
  localparam int unsigned StageRegion = StageWords * 4;
  localparam int unsigned LengthRegion = LengthRegs * 4;
  localparam logic [AxiDataW-1:0] ParamsValue = {8'(NumSlots), 8'(NumCtx), 16'(NodeWords)};

  typedef enum logic [4:0] {
    SelNone,
    SelId,
    SelVersion,
    SelParams,
    SelCommitEpoch,
    SelDrainEpoch,
    SelLookups,
    SelHits,
    SelOverruns,
    SelParityErrors,
    SelStage,
    SelCommit,
    SelKeyType,
    SelBound,
    SelDefaultAction,
    SelWildcard,
    SelLength
  } kac_reg_sel_e;

  // Decoded address: index is the staging word or the table
  typedef struct packed {
    kac_reg_sel_e sel;
    logic [2:0]   index;
    logic [2:0]   length;
  } kac_reg_addr_t;

  // Map a byte address onto a register
  function automatic kac_reg_addr_t decode(logic [AxiAddrW-1:0] addr);
    kac_reg_addr_t                dec;
    logic          [AxiAddrW-1:0] table_offset;
    logic          [         5:0] reg_offset;

    dec = '{sel: SelNone, index: '0, length: '0};
    table_offset = addr - RegTableBase;
    reg_offset = table_offset[5:0];

    if (addr[1:0] != 2'b00) begin
      dec.sel = SelNone;
    end else if (addr < RegTableBase) begin
      case (addr)
        RegId:           dec.sel = SelId;
        RegVersion:      dec.sel = SelVersion;
        RegParams:       dec.sel = SelParams;
        RegCommitEpoch:  dec.sel = SelCommitEpoch;
        RegDrainEpoch:   dec.sel = SelDrainEpoch;
        RegLookups:      dec.sel = SelLookups;
        RegHits:         dec.sel = SelHits;
        RegOverruns:     dec.sel = SelOverruns;
        RegParityErrors: dec.sel = SelParityErrors;
        RegCommit:       dec.sel = SelCommit;
        default: begin
          if (addr >= RegStage0 && 32'(addr) < 32'(RegStage0) + StageRegion) begin
            dec.sel   = SelStage;
            dec.index = 3'(addr[AxiAddrW-1:2] - RegStage0[AxiAddrW-1:2]);
          end
        end
      endcase
    end else if (32'(table_offset) < TableRegion) begin
      dec.index = table_offset[8:6];
      case (reg_offset)
        TblKeyType:       dec.sel = SelKeyType;
        TblBound:         dec.sel = SelBound;
        TblDefaultAction: dec.sel = SelDefaultAction;
        TblWildcard:      dec.sel = SelWildcard;
        default: begin
          if (reg_offset >= TblLength0 && 32'(reg_offset) < 32'(TblLength0) + LengthRegion) begin
            dec.sel    = SelLength;
            dec.length = 3'(reg_offset[5:2] - TblLength0[5:2]);
          end
        end
      endcase
    end
    return dec;
  endfunction

  // Wildcard register layout
  function automatic logic [AxiDataW-1:0] wild_to_word(kac_wild_t wild);
    logic [AxiDataW-1:0] word;
    word = '0;
    word[WildValidBit] = wild.valid;
    word[WildTypeBit] = wild.key_type;
    word[WildPtrLsb+:PtrW] = wild.ptr;
    word[WildThresholdLsb+:RuleW] = wild.threshold;
    return word;
  endfunction

  function automatic kac_wild_t word_to_wild(logic [AxiDataW-1:0] word);
    kac_wild_t wild;
    wild.valid = word[WildValidBit];
    wild.key_type = kac_key_type_e'(word[WildTypeBit]);
    wild.ptr = word[WildPtrLsb+:PtrW];
    wild.threshold = word[WildThresholdLsb+:RuleW];
    return wild;
  endfunction

  // Write channel
  logic                                              wr_fire;
  logic               [  AxiAddrW-1:0]               wr_byte_addr;
  logic               [  AxiDataW-1:0]               wr_data;
  kac_reg_addr_t                                     wr_addr;
  logic                                              wr_table;
  logic                                              wr_commit;
  logic                                              wr_done;
  logic                                              wr_error;

  // Commit
  kac_commit_target_e                                commit_target;
  logic               [ NodeAddrW-1:0]               commit_index;
  logic                                              commit_in_range;
  logic                                              commit_valid_q;
  kac_commit_target_e                                commit_target_q;
  logic               [ NodeAddrW-1:0]               commit_index_q;

  // Read channel
  logic                                              rd_fire;
  logic               [  AxiAddrW-1:0]               rd_byte_addr;
  kac_reg_addr_t                                     rd_addr;
  logic               [  AxiDataW-1:0]               rd_data;
  logic                                              rd_error;

  // State
  logic                                              gate_reset;
  logic               [StageWords-1:0][AxiDataW-1:0] stage;
  kac_epoch_t                                        epoch_q;
  logic                                              epoch_step;
  logic               [    CountW-1:0]               lookups_q;
  logic               [    CountW-1:0]               hits_q;
  logic               [    CountW-1:0]               overruns_q;
  logic               [    CountW-1:0]               parity_errors_q;

  // Host port handshakes
  kac_axil_slave #(
      .AddrW(AxiAddrW),
      .DataW(AxiDataW)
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
  assign wr_table = wr_addr.sel inside {SelKeyType, SelBound, SelDefaultAction, SelWildcard,
                                        SelLength};

  // Check the commit index against its RAM
  assign commit_target = kac_commit_target_e'(wr_data[CommitTargetLsb+:2]);
  assign commit_index = wr_data[CommitIndexLsb+:NodeAddrW];

  always_comb begin
    case (commit_target)
      CommitNode0, CommitNode1: commit_in_range = 32'(commit_index) < NodeWords;
      CommitRoot:               commit_in_range = 32'(commit_index) < RootDepth;
      CommitFilter:             commit_in_range = 32'(commit_index) < FilterWords;
      default:                  commit_in_range = 1'b0;
    endcase
  end

  // Respond after the register write, or in the cycle after the commit strobe
  assign wr_commit = wr_fire && wr_addr.sel == SelCommit && commit_in_range;
  assign wr_done   = (wr_fire && !wr_commit) || commit_valid_q;
  assign wr_error  = wr_fire && !wr_commit && (wr_addr.sel == SelNone || wr_addr.sel == SelCommit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_q  <= 1'b0;
      commit_target_q <= CommitNode0;
      commit_index_q  <= '0;
    end else begin
      if (commit_valid_q) begin
        commit_valid_q <= 1'b0;
      end

      if (wr_commit) begin
        commit_valid_q  <= 1'b1;
        commit_target_q <= commit_target;
        commit_index_q  <= commit_index;
      end
    end
  end

  assign commit_o = '{
          valid: commit_valid_q,
          target: commit_target_q,
          index: commit_index_q,
          data: kac_word_t'(stage)
      };

  // Advance the epoch on a table write and at the end of a commit strobe
  assign epoch_step = (wr_fire && wr_table) || commit_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
    end else begin
      epoch_q <= epoch_q + EpochW'(epoch_step);
    end
  end

  assign commit_epoch_o = epoch_q;

  // Keep the gated clocks running in reset, so that gated registers also reset on a clock edge
  // when the reset was already low at power-up and never had a falling edge
  assign gate_reset = !rst_ni;

  // Hold reset registers inverted, because the resettable ASAP7 flop only has an inverted
  // output, which then drives the settings and staging outputs without an inverter per bit

  // Staging words
  for (genvar word = 0; word < StageWords; word++) begin : g_stage
    logic                stage_en;
    logic                stage_clk;
    logic [AxiDataW-1:0] stage_inverted_q;

    assign stage_en = (wr_fire && wr_addr.sel == SelStage && wr_addr.index == 3'(unsigned'(word)))
                      || gate_reset;

    kac_clkgate u_stage_gate (
        .clk_i(clk_i),
        .en_i (stage_en),
        .clk_o(stage_clk)
    );

    always_ff @(posedge stage_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_inverted_q <= '1;
      end else begin
        stage_inverted_q <= ~wr_data;
      end
    end

    assign stage[word] = ~stage_inverted_q;
  end

  // Table settings, one clock gate per register
  for (genvar tbl = 0; tbl < NumTables; tbl++) begin : g_table
    logic                            table_en;
    logic                            bound_clk;
    logic                            action_clk;
    logic                            wild_clk;
    logic                            key_type_inverted_q;
    kac_bound_t                      bound_inverted_q;
    kac_action_t                     action_inverted_q;
    kac_wild_t                       wild_inverted_q;
    logic        [     AxiDataW-1:1] len_low;
    logic        [MaxLen-1:AxiDataW] len_mid;
    logic                            len_top_inverted_q;

    assign table_en = wr_fire && wr_addr.index == 3'(unsigned'(tbl));

    kac_clkgate u_bound_gate (
        .clk_i(clk_i),
        .en_i ((table_en && wr_addr.sel == SelBound) || gate_reset),
        .clk_o(bound_clk)
    );

    kac_clkgate u_action_gate (
        .clk_i(clk_i),
        .en_i ((table_en && wr_addr.sel == SelDefaultAction) || gate_reset),
        .clk_o(action_clk)
    );

    kac_clkgate u_wild_gate (
        .clk_i(clk_i),
        .en_i ((table_en && wr_addr.sel == SelWildcard) || gate_reset),
        .clk_o(wild_clk)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        key_type_inverted_q <= ~KeyIpv4;
      end else if (table_en && wr_addr.sel == SelKeyType) begin
        key_type_inverted_q <= ~wr_data[0];
      end
    end

    always_ff @(posedge bound_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        bound_inverted_q <= '1;
      end else begin
        bound_inverted_q <= ~wr_data[BoundW-1:0];
      end
    end

    always_ff @(posedge action_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        action_inverted_q <= '1;
      end else begin
        action_inverted_q <= ~wr_data[ActionW-1:0];
      end
    end

    always_ff @(posedge wild_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        wild_inverted_q <= '1;
      end else begin
        wild_inverted_q <= kac_wild_t'(~word_to_wild(wr_data));
      end
    end

    // Length bit 0 lives in the wildcard register, so LENGTH0 stores bits 31:1 only
    for (genvar group = 0; group < LengthGroups; group++) begin : g_length
      localparam int unsigned Low = (group == 0) ? 1 : group * AxiDataW;
      localparam int unsigned High = group * AxiDataW + AxiDataW - 1;

      logic            len_clk;
      logic [High:Low] len_inverted_q;

      kac_clkgate u_len_gate (
          .clk_i(clk_i),
          .en_i ((table_en && wr_addr.sel == SelLength && wr_addr.length == 3'(unsigned'(group)))
                 || gate_reset),
          .clk_o(len_clk)
      );

      always_ff @(posedge len_clk or negedge rst_ni) begin
        if (!rst_ni) begin
          len_inverted_q <= '1;
        end else begin
          len_inverted_q <= ~wr_data[AxiDataW-1:Low-group*AxiDataW];
        end
      end

      if (group == 0) begin : g_low
        assign len_low = ~len_inverted_q;
      end else begin : g_mid
        assign len_mid[High:Low] = ~len_inverted_q;
      end
    end

    // Length 128 is the only bit of LENGTH4
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        len_top_inverted_q <= 1'b1;
      end else if (table_en && wr_addr.sel == SelLength && wr_addr.length == 3'(LengthGroups)) begin
        len_top_inverted_q <= ~wr_data[0];
      end
    end

    assign cfg_o[tbl] = '{
            key_type: kac_key_type_e'(~key_type_inverted_q),
            len_vec: {~len_top_inverted_q, len_mid, len_low},
            wild: kac_wild_t'(~wild_inverted_q),
            default_action: ~action_inverted_q,
            bound: ~bound_inverted_q
        };
  end

  // Result counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookups_q       <= '0;
      hits_q          <= '0;
      overruns_q      <= '0;
      parity_errors_q <= '0;
    end else begin
      lookups_q       <= lookups_q + CountW'(res_fire_i);
      hits_q          <= hits_q + CountW'(res_fire_i && res_i.hit);
      overruns_q      <= overruns_q + CountW'(res_fire_i && res_i.overrun);
      parity_errors_q <= parity_errors_q + CountW'(res_fire_i && res_i.parity_error);
    end
  end

  // Decode the read in its acceptance cycle
  assign rd_addr  = decode(rd_byte_addr);
  assign rd_error = rd_addr.sel == SelNone;

  // Select the table with a one-hot AND-OR, which maps to fewer cells than an indexed mux
  always_comb begin
    kac_table_cfg_t cfg;
    cfg = '0;
    for (int unsigned tbl = 0; tbl < NumTables; tbl++) begin
      cfg = cfg | (cfg_o[tbl] & {$bits(kac_table_cfg_t) {rd_addr.index == 3'(tbl)}});
    end
    rd_data = '0;
    case (rd_addr.sel)
      SelId:            rd_data = IdValue;
      SelVersion:       rd_data = VersionValue;
      SelParams:        rd_data = ParamsValue;
      SelCommitEpoch:   rd_data = AxiDataW'(epoch_q);
      SelDrainEpoch:    rd_data = AxiDataW'(drain_epoch_i);
      SelLookups:       rd_data = lookups_q;
      SelHits:          rd_data = hits_q;
      SelOverruns:      rd_data = overruns_q;
      SelParityErrors:  rd_data = parity_errors_q;
      SelStage:         rd_data = stage[rd_addr.index];
      SelKeyType:       rd_data = AxiDataW'(cfg.key_type);
      SelBound:         rd_data = AxiDataW'(cfg.bound);
      SelDefaultAction: rd_data = AxiDataW'(cfg.default_action);
      SelWildcard:      rd_data = wild_to_word(cfg.wild);
      SelLength: begin
        case (rd_addr.length)
          3'd0:    rd_data = {cfg.len_vec[AxiDataW-1:1], cfg.wild.valid};
          3'd1:    rd_data = cfg.len_vec[2*AxiDataW-1:AxiDataW];
          3'd2:    rd_data = cfg.len_vec[3*AxiDataW-1:2*AxiDataW];
          3'd3:    rd_data = cfg.len_vec[4*AxiDataW-1:3*AxiDataW];
          default: rd_data = AxiDataW'(cfg.len_vec[MaxLen]);
        endcase
      end
      default:          rd_data = '0;
    endcase
  end

  // Result payload is not used
  logic unused_inputs;
  assign unused_inputs = ^{res_i.rule, res_i.action};

`ifndef SYNTHESIS
  logic [EpochW-1:0] epoch_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_prev_q <= '0;
    end else begin
      epoch_prev_q <= epoch_q;
    end
  end

  // Commits and epochs
  `KAC_ASSERT(commit_one_cycle, commit_o.valid |=> !commit_o.valid)
  `KAC_ASSERT(commit_then_response,
              commit_o.valid |=> s_axi_bvalid_o && s_axi_bresp_o == AxiRespOkay)
  `KAC_ASSERT(commit_no_response_yet, commit_o.valid |-> !s_axi_bvalid_o)
  `KAC_ASSERT(
      commit_index_range,
      commit_o.valid |-> (commit_o.target == CommitRoot) || (commit_o.target == CommitFilter ? 32'(commit_o.index) < FilterWords : 32'(commit_o.index) < NodeWords))
  `KAC_ASSERT(epoch_single_step, EpochW'(epoch_q - epoch_prev_q) <= kac_epoch_t'(1'b1))
  `KAC_ASSERT(epoch_commit_step, commit_o.valid |=> epoch_q == epoch_prev_q + 1'b1)

  `KAC_ASSERT(commit_holds_writes, commit_o.valid |-> !s_axi_awready_o)

  // Error responses
  `KAC_ASSERT(write_error_response, wr_error |=> s_axi_bvalid_o && s_axi_bresp_o == AxiRespSlverr)
  `KAC_ASSERT(read_error_response,
              rd_fire && rd_error |=> s_axi_rvalid_o && s_axi_rresp_o == AxiRespSlverr)

  `KAC_ASSERT_KNOWN(commit_valid_known, commit_o.valid)
  `KAC_COVER(commit_out_of_range, wr_fire && wr_addr.sel == SelCommit && !commit_in_range)
  `KAC_COVER(read_during_commit, rd_fire && commit_o.valid)

  // Commit targets
  `KAC_COVER(host_commit_node0, commit_o.valid && commit_o.target == CommitNode0)
  `KAC_COVER(host_commit_node1, commit_o.valid && commit_o.target == CommitNode1)
  `KAC_COVER(host_commit_root, commit_o.valid && commit_o.target == CommitRoot)
  `KAC_COVER(host_commit_filter, commit_o.valid && commit_o.target == CommitFilter)
`endif

endmodule
