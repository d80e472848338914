// Flow table host registers

`include "kac_assert.svh"

module kac_flow_reg
  import kac_pkg::*;
  import kac_flow_pkg::*;
#(
    parameter int unsigned Buckets = FlowBucketsFull
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite slave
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
    output logic [             1:0] s_axi_rresp_o,

    // Settings
    output kac_flow_cfg_t     cfg_o,
    output kac_flow_age_cfg_t age_cfg_o,
    output kac_flow_kick_t    kick_bound_o,

    // Commands
    output logic             cmd_valid_o,
    input  logic             cmd_ready_i,
    output kac_flow_cmd_t    cmd_o,
    input  logic             cmd_done_i,
    input  kac_flow_status_t cmd_status_i,
    input  logic             init_done_i,

    // Occupancy, counter events and scrubs
    input kac_flow_occ_t       occupancy_i,
    input kac_flow_upd_count_t upd_count_i,
    input logic                scrub_valid_i,
    input kac_flow_pos_t       scrub_pos_i,

    // Eviction queue
    input  logic                                  evict_head_valid_i,
    input  kac_flow_evict_t                       evict_head_i,
    input  logic            [FlowEvictCountW-1:0] evict_level_i,
    output logic                                  evict_pop_o,
    input  logic            [                3:0] evict_pushes_i,

    // Returned results
    input logic             res_fire_i,
    input kac_flow_result_t res_i
);

  localparam int unsigned IndexW = 4;
  localparam logic [FlowAxiDataW-1:0] ParamsValue = {8'(FlowWays), 8'(FlowSlots), 16'(Buckets)};

  // Staging words: the key words, then STAGE_TABLE, STAGE_FLOW and STAGE_POS
  localparam int unsigned StagingWords = FlowKeyWords + 3;
  localparam int unsigned StageTableIdx = FlowKeyWords;
  localparam int unsigned StageFlowIdx = FlowKeyWords + 1;
  localparam int unsigned StagePosIdx = FlowKeyWords + 2;
  localparam int unsigned KeyTopW = KeyW - (FlowKeyWords - 1) * FlowAxiDataW;

  // Read-back words: the key words, then READ_META and READ_FLOW
  localparam int unsigned ReadBackWords = FlowKeyWords + 2;
  localparam int unsigned ReadMetaIdx = FlowKeyWords;
  localparam int unsigned ReadFlowIdx = FlowKeyWords + 1;

  // Counters in address order
  localparam int unsigned Counters = 8;
  localparam int unsigned CountLookups = 0;
  localparam int unsigned CountHits = 1;
  localparam int unsigned CountParityErrors = 2;
  localparam int unsigned CountInsertions = 3;
  localparam int unsigned CountFailedInsertions = 4;
  localparam int unsigned CountDeletions = 5;
  localparam int unsigned CountEvictions = 6;
  localparam int unsigned CountScrubs = 7;

  typedef enum logic [4:0] {
    SelNone,
    SelId,
    SelVersion,
    SelParams,
    SelStatus,
    SelCommand,
    SelKickBound,
    SelAgeCtrl,
    SelAgePeriod,
    SelOccupancy,
    SelEvict,
    SelEvictLevel,
    SelScrubPos,
    SelResultPos,
    SelCounter,
    SelTable,
    SelStage,
    SelReadBack
  } kac_flow_reg_sel_e;

  // Decoded address: index is the word within a block of registers
  typedef struct packed {
    kac_flow_reg_sel_e sel;
    logic [IndexW-1:0] index;
  } kac_flow_reg_addr_t;

  // Last completed command
  typedef struct packed {
    kac_flow_cmd_e         code;
    logic [FlowMovesW-1:0] moves;
    logic                  bad_slot;
    kac_flow_outcome_e     outcome;
  } kac_flow_reg_status_t;

  // Address falls in a block of consecutive words
  function automatic logic in_block(logic [FlowAxiAddrW-1:0] addr, logic [FlowAxiAddrW-1:0] base,
                                    int unsigned words);
    logic [FlowAxiAddrW-1:0] offset;
    offset = addr - base;
    return addr >= base && 32'(offset) < 4 * words;
  endfunction

  function automatic logic [IndexW-1:0] block_index(logic [FlowAxiAddrW-1:0] addr,
                                                    logic [FlowAxiAddrW-1:0] base);
    logic [FlowAxiAddrW-1:0] offset;
    offset = addr - base;
    return IndexW'(offset >> 2);
  endfunction

  // Map a byte address onto a register
  function automatic kac_flow_reg_addr_t decode(logic [FlowAxiAddrW-1:0] addr);
    kac_flow_reg_addr_t dec;
    dec = '{sel: SelNone, index: '0};

    if (addr[1:0] != 2'b00) begin
      dec.sel = SelNone;
    end else if (in_block(addr, FlowRegLookups, Counters)) begin
      dec.sel   = SelCounter;
      dec.index = block_index(addr, FlowRegLookups);
    end else if (in_block(addr, FlowRegTable0, FlowTables)) begin
      dec.sel   = SelTable;
      dec.index = block_index(addr, FlowRegTable0);
    end else if (in_block(addr, FlowRegStageKey0, StagingWords)) begin
      dec.sel   = SelStage;
      dec.index = block_index(addr, FlowRegStageKey0);
    end else if (in_block(addr, FlowRegReadKey0, ReadBackWords)) begin
      dec.sel   = SelReadBack;
      dec.index = block_index(addr, FlowRegReadKey0);
    end else begin
      case (addr)
        FlowRegId:         dec.sel = SelId;
        FlowRegVersion:    dec.sel = SelVersion;
        FlowRegParams:     dec.sel = SelParams;
        FlowRegStatus:     dec.sel = SelStatus;
        FlowRegCommand:    dec.sel = SelCommand;
        FlowRegKickBound:  dec.sel = SelKickBound;
        FlowRegAgeCtrl:    dec.sel = SelAgeCtrl;
        FlowRegAgePeriod:  dec.sel = SelAgePeriod;
        FlowRegOccupancy:  dec.sel = SelOccupancy;
        FlowRegEvict:      dec.sel = SelEvict;
        FlowRegEvictLevel: dec.sel = SelEvictLevel;
        FlowRegScrubPos:   dec.sel = SelScrubPos;
        FlowRegResultPos:  dec.sel = SelResultPos;
        default:           dec.sel = SelNone;
      endcase
    end
    return dec;
  endfunction

  // Bits of a staging word that hold an operand
  function automatic logic [FlowAxiDataW-1:0] stage_mask(int unsigned word);
    logic [FlowAxiDataW-1:0] mask;
    mask = '1;
    if (word == FlowKeyWords - 1) begin
      mask = FlowAxiDataW'({KeyTopW{1'b1}});
    end else if (word == StageTableIdx) begin
      mask = '0;
      mask[TableW-1:0] = '1;
      mask[StageStaticBit] = 1'b1;
    end else if (word == StagePosIdx) begin
      mask = '0;
      mask[PosSlotLsb+:FlowSlotIdxW] = '1;
      mask[PosWayBit] = 1'b1;
      mask[PosBucketLsb+:PosBucketFieldW] = '1;
    end
    return mask;
  endfunction

  function automatic logic [FlowAxiDataW-1:0] pos_to_word(kac_flow_pos_t pos, logic valid);
    logic [FlowAxiDataW-1:0] word;
    word = '0;
    word[PosSlotLsb+:FlowSlotIdxW] = pos.slot;
    word[PosWayBit] = pos.way;
    word[PosBucketLsb+:FlowBucketW] = pos.bucket;
    word[PosValidBit] = valid;
    return word;
  endfunction

  function automatic logic [FlowAxiDataW-1:0] table_to_word(kac_flow_table_cfg_t table_cfg);
    logic [FlowAxiDataW-1:0] word;
    word = '0;
    word[TableTypeBit] = table_cfg.key_type;
    word[TableActionLsb+:ActionW] = table_cfg.default_action;
    return word;
  endfunction

  // Read-back word of a slot
  function automatic logic [FlowAxiDataW-1:0] slot_to_word(kac_flow_slot_t slot, logic clean,
                                                           logic [IndexW-1:0] index);
    logic [FlowKeyWords*FlowAxiDataW-1:0] key;
    logic [FlowAxiDataW-1:0] word;
    key  = (FlowKeyWords * FlowAxiDataW)'(slot.body.key);
    word = '0;
    if (32'(index) == ReadMetaIdx) begin
      word[MetaTableLsb+:TableW] = slot.body.table_id;
      word[MetaStaticBit] = slot.body.static_flow;
      word[MetaAgeLsb+:FlowAgeW] = slot.age;
      word[MetaAgeParityBit] = slot.age_parity;
      word[MetaValidCopiesLsb+:FlowValidCopies] = slot.valid;
      word[MetaValidBit] = flow_valid(slot);
      word[MetaCleanBit] = clean && flow_valid(slot);
      word[MetaParityLsb+:FlowSlices] = slot.parity;
    end else if (32'(index) == ReadFlowIdx) begin
      word[FlowFieldLsb+:FlowIdW]   = slot.body.flow_id;
      word[ActionFieldLsb+:ActionW] = slot.body.action;
    end else if (32'(index) < FlowKeyWords) begin
      word = key[index*FlowAxiDataW+:FlowAxiDataW];
    end
    return word;
  endfunction

  // Write channel
  logic                                                      wr_fire;
  logic                 [FlowAxiAddrW-1:0]                   wr_byte_addr;
  logic                 [FlowAxiDataW-1:0]                   wr_data;
  kac_flow_reg_addr_t                                        wr_addr;
  logic                                                      wr_done;
  logic                                                      wr_error;

  // Read channel
  logic                                                      rd_fire;
  logic                 [FlowAxiAddrW-1:0]                   rd_byte_addr;
  kac_flow_reg_addr_t                                        rd_addr;
  logic                 [FlowAxiDataW-1:0]                   rd_data;
  logic                                                      rd_error;

  // Settings
  logic                                                      gate_reset;
  kac_flow_kick_t                                            kick_bound_q;
  logic                                                      age_enable_q;
  kac_flow_age_t                                             age_limit_q;
  logic                 [            31:0]                   age_period_q;
  kac_flow_kick_t                                            kick_write;
  kac_flow_age_t                                             limit_write;
  logic                 [            31:0]                   period_write;

  // Staging
  logic                 [StagingWords-1:0][FlowAxiDataW-1:0] stage;
  kac_key_t                                                  staged_key;
  logic                 [FlowAxiDataW-1:0]                   staged_pos;

  // Commands
  kac_flow_cmd_e                                             cmd_write_code;
  logic                                                      cmd_known;
  logic                                                      cmd_pos_ok;
  logic                                                      cmd_start;
  logic                                                      cmd_valid_q;
  logic                                                      cmd_busy_q;
  kac_flow_cmd_e                                             cmd_code_q;
  logic                                                      cmd_returns_pos;
  logic                                                      readback_load;
  logic                                                      readback_clk;
  kac_flow_reg_status_t                                      status_q;
  kac_flow_pos_t                                             result_pos_q;
  logic                                                      result_pos_valid_q;
  kac_flow_slot_t                                            readback_slot_q;
  logic                                                      readback_clean_q;

  // Counters and scrubs
  logic                 [    Counters-1:0][  FlowCountW-1:0] counter_q;
  logic                 [    Counters-1:0][  FlowCountW-1:0] counter_step;
  kac_flow_pos_t                                             scrub_pos_q;
  logic                                                      scrub_seen_q;

  // Host port handshakes
  kac_axil_slave #(
      .AddrW(FlowAxiAddrW),
      .DataW(FlowAxiDataW)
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

  // Check a command write against the code list and the memory size
  assign cmd_write_code = kac_flow_cmd_e'(wr_data[3:0]);
  assign cmd_known = wr_data[3:0] >= CmdInsert && wr_data[3:0] <= CmdFlushAll;
  assign cmd_pos_ok = !(cmd_write_code == CmdRead || cmd_write_code == CmdInvalidate)
      || 32'(staged_pos[PosBucketLsb+:PosBucketFieldW]) < Buckets;
  assign cmd_start = wr_fire && wr_addr.sel == SelCommand && cmd_known && cmd_pos_ok;

  // Respond at once, or when the command completes
  assign wr_done = (wr_fire && !cmd_start) || cmd_done_i;
  assign wr_error = wr_fire && (wr_addr.sel == SelNone || (wr_addr.sel == SelCommand && !cmd_start));

  // Clamp the settings as they are written
  assign kick_write = wr_data[FlowKickW-1:0] == '0 ? kac_flow_kick_t'(1) : wr_data[FlowKickW-1:0];
  assign limit_write = wr_data[AgeCtrlLimitLsb+:FlowAgeW] == '0 ? kac_flow_age_t'(1)
      : wr_data[AgeCtrlLimitLsb+:FlowAgeW];
  assign period_write = wr_data < 32'(FlowAgePeriodMin) ? 32'(FlowAgePeriodMin) : wr_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kick_bound_q <= FlowKickW'(FlowKickDefault);
      age_enable_q <= 1'b0;
      age_limit_q  <= FlowAgeW'(FlowAgeLimitDefault);
      age_period_q <= 32'(FlowAgePeriodDefault);
    end else if (wr_fire) begin
      if (wr_addr.sel == SelKickBound) begin
        kick_bound_q <= kick_write;
      end
      if (wr_addr.sel == SelAgeCtrl) begin
        age_enable_q <= wr_data[AgeCtrlEnableBit];
        age_limit_q  <= limit_write;
      end
      if (wr_addr.sel == SelAgePeriod) begin
        age_period_q <= period_write;
      end
    end
  end

  assign kick_bound_o = kick_bound_q;
  assign age_cfg_o = '{enable: age_enable_q, limit: age_limit_q, period: age_period_q};

  // Keep the gated clocks running in reset, so that the gated registers also reset on a clock
  // edge when the reset was already low at power-up and never had a falling edge
  assign gate_reset = !rst_ni;

  // Table settings
  for (genvar tbl = 0; tbl < FlowTables; tbl++) begin : g_table
    logic                table_en;
    logic                table_clk;
    kac_flow_table_cfg_t table_q;

    assign table_en = wr_fire && wr_addr.sel == SelTable
                      && wr_addr.index == IndexW'(unsigned'(tbl));

    kac_clkgate u_table_gate (
        .clk_i(clk_i),
        .en_i (table_en || gate_reset),
        .clk_o(table_clk)
    );

    always_ff @(posedge table_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        table_q <= '0;
      end else begin
        table_q <= '{
            key_type: kac_key_type_e'(wr_data[TableTypeBit]),
            default_action: wr_data[TableActionLsb+:ActionW]
        };
      end
    end

    assign cfg_o[tbl] = table_q;
  end

  // Staging words, reset to zero because software reads them back
  for (genvar word = 0; word < StagingWords; word++) begin : g_stage
    localparam logic [FlowAxiDataW-1:0] Mask = stage_mask(word);

    logic                    stage_en;
    logic                    stage_clk;
    logic [FlowAxiDataW-1:0] stage_q;

    assign stage_en = wr_fire && wr_addr.sel == SelStage
                      && wr_addr.index == IndexW'(unsigned'(word));

    kac_clkgate u_stage_gate (
        .clk_i(clk_i),
        .en_i (stage_en || gate_reset),
        .clk_o(stage_clk)
    );

    always_ff @(posedge stage_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_q <= '0;
      end else begin
        stage_q <= wr_data & Mask;
      end
    end

    assign stage[word] = stage_q;
  end

  assign staged_key = KeyW'(stage[FlowKeyWords-1:0]);
  assign staged_pos = stage[StagePosIdx];

  // Start a command, hand it over and wait for its completion
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      cmd_busy_q  <= 1'b0;
      cmd_code_q  <= CmdNone;
    end else begin
      if (cmd_start) begin
        cmd_valid_q <= 1'b1;
        cmd_busy_q  <= 1'b1;
        cmd_code_q  <= cmd_write_code;
      end else if (cmd_valid_q && cmd_ready_i) begin
        cmd_valid_q <= 1'b0;
      end
      if (cmd_done_i) begin
        cmd_busy_q <= 1'b0;
      end
    end
  end

  // The staging registers take no write until the command completes, so the operands hold
  assign cmd_valid_o = cmd_valid_q;
  assign cmd_o = '{
          code: cmd_code_q,
          table_id: stage[StageTableIdx][TableW-1:0],
          static_flow: stage[StageTableIdx][StageStaticBit],
          action: stage[StageFlowIdx][ActionFieldLsb+:ActionW],
          flow_id: stage[StageFlowIdx][FlowFieldLsb+:FlowIdW],
          key: staged_key,
          pos: '{
              way: staged_pos[PosWayBit],
              bucket: staged_pos[PosBucketLsb+:FlowBucketW],
              slot: staged_pos[PosSlotLsb+:FlowSlotIdxW]
          }
      };

  // Record the outcome of a completed command
  assign cmd_returns_pos = cmd_status_i.outcome inside {OutInserted, OutUpdated, OutDeleted,
                                                        OutFound};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q           <= '{code: CmdNone, moves: '0, bad_slot: 1'b0, outcome: OutNone};
      result_pos_q       <= '0;
      result_pos_valid_q <= 1'b0;
    end else if (cmd_done_i) begin
      status_q <= '{
          code: cmd_code_q,
          moves: cmd_status_i.outcome == OutInserted ? cmd_status_i.moves : '0,
          bad_slot: cmd_status_i.bad_slot,
          outcome: cmd_status_i.outcome
      };
      result_pos_q <= cmd_returns_pos ? cmd_status_i.pos : '0;
      result_pos_valid_q <= cmd_returns_pos;
    end
  end

  // Load the read-back registers after a READ or a SEARCH that found its flow
  assign readback_load = cmd_done_i
      && (cmd_code_q == CmdRead || (cmd_code_q == CmdSearch && cmd_status_i.outcome == OutFound));

  kac_clkgate u_readback_gate (
      .clk_i(clk_i),
      .en_i (readback_load || gate_reset),
      .clk_o(readback_clk)
  );

  always_ff @(posedge readback_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      readback_slot_q  <= '0;
      readback_clean_q <= 1'b0;
    end else begin
      readback_slot_q  <= cmd_status_i.slot;
      readback_clean_q <= cmd_status_i.slot_clean;
    end
  end

  // Count events
  always_comb begin
    counter_step                        = '0;
    counter_step[CountLookups]          = FlowCountW'(res_fire_i);
    counter_step[CountHits]             = FlowCountW'(res_fire_i && res_i.hit);
    counter_step[CountParityErrors]     = FlowCountW'(res_fire_i && res_i.parity_error);
    counter_step[CountInsertions]       = FlowCountW'(upd_count_i.inserted);
    counter_step[CountFailedInsertions] = FlowCountW'(upd_count_i.failed);
    counter_step[CountDeletions]        = FlowCountW'(upd_count_i.deleted);
    counter_step[CountEvictions]        = FlowCountW'(evict_pushes_i);
    counter_step[CountScrubs]           = FlowCountW'(upd_count_i.scrubs);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
    end else begin
      for (int unsigned counter = 0; counter < Counters; counter++) begin
        counter_q[counter] <= counter_q[counter] + counter_step[counter];
      end
    end
  end

  // Keep the first scrub of the last scrubbing read-modify-write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_pos_q  <= '0;
      scrub_seen_q <= 1'b0;
    end else if (scrub_valid_i) begin
      scrub_pos_q  <= scrub_pos_i;
      scrub_seen_q <= 1'b1;
    end
  end

  // Pop the eviction queue when a read of EVICT is accepted
  assign evict_pop_o = rd_fire && rd_addr.sel == SelEvict && evict_head_valid_i;

  // Decode the read in its acceptance cycle
  assign rd_addr = decode(rd_byte_addr);
  assign rd_error = rd_addr.sel == SelNone;

  always_comb begin
    rd_data = '0;
    case (rd_addr.sel)
      SelId:         rd_data = FlowIdValue;
      SelVersion:    rd_data = FlowVersionValue;
      SelParams:     rd_data = ParamsValue;
      SelStatus: begin
        rd_data[StatusOutcomeLsb+:4] = status_q.outcome;
        rd_data[StatusBusyBit] = cmd_busy_q;
        rd_data[StatusBadBit] = status_q.bad_slot;
        rd_data[StatusMovesLsb+:FlowMovesW] = status_q.moves;
        rd_data[StatusCodeLsb+:4] = status_q.code;
      end
      SelKickBound:  rd_data = FlowAxiDataW'(kick_bound_q);
      SelAgeCtrl: begin
        rd_data[AgeCtrlEnableBit] = age_enable_q;
        rd_data[AgeCtrlLimitLsb+:FlowAgeW] = age_limit_q;
      end
      SelAgePeriod:  rd_data = age_period_q;
      SelOccupancy:  rd_data = FlowAxiDataW'(occupancy_i);
      SelEvict: begin
        if (evict_head_valid_i) begin
          rd_data[EvictValidBit] = 1'b1;
          rd_data[EvictTableLsb+:TableW] = evict_head_i.table_id;
          rd_data[FlowFieldLsb+:FlowIdW] = evict_head_i.flow_id;
        end
      end
      SelEvictLevel: rd_data = FlowAxiDataW'(evict_level_i);
      SelScrubPos:   rd_data = pos_to_word(scrub_pos_q, scrub_seen_q);
      SelResultPos:  rd_data = pos_to_word(result_pos_q, result_pos_valid_q);
      SelCounter:    rd_data = counter_q[rd_addr.index[2:0]];
      SelTable:      rd_data = table_to_word(cfg_o[rd_addr.index[TableW-1:0]]);
      SelStage:      rd_data = stage[rd_addr.index];
      SelReadBack:   rd_data = slot_to_word(readback_slot_q, readback_clean_q, rd_addr.index);
      default:       rd_data = '0;
    endcase
  end

  // The update engine reports evictions itself as well, but the counter follows the pushes
  logic unused_inputs;
  assign unused_inputs = ^{upd_count_i.evictions, res_i.tag, res_i.action, res_i.flow_id};

  `KAC_STATIC_ASSERT(buckets_power_of_two, (Buckets & (Buckets - 1)) == 0)
  `KAC_STATIC_ASSERT(buckets_fit_field, Buckets >= 4 && Buckets <= FlowBucketsFull)
  `KAC_STATIC_ASSERT(
      stage_block_order,
      FlowRegStagePos == FlowRegStageKey0 + 12'(4 * StagePosIdx) && FlowRegStageTable == FlowRegStageKey0 + 12'(4 * StageTableIdx))
  `KAC_STATIC_ASSERT(
      read_block_order,
      FlowRegReadFlow == FlowRegReadKey0 + 12'(4 * ReadFlowIdx) && FlowRegReadMeta == FlowRegReadKey0 + 12'(4 * ReadMetaIdx))
  `KAC_STATIC_ASSERT(counter_block_order, FlowRegScrubs == FlowRegLookups + 12'(4 * CountScrubs))

`ifndef SYNTHESIS
  // Command handover
  `KAC_ASSERT_HANDSHAKE(cmd_handshake, cmd_valid_o, cmd_ready_i, cmd_o)
  `KAC_ASSERT(cmd_one_outstanding, cmd_start |-> !cmd_busy_q)
  `KAC_ASSERT(cmd_valid_busy, cmd_valid_o |-> cmd_busy_q)
  `KAC_ASSERT(cmd_done_outstanding, cmd_done_i |-> cmd_busy_q && !cmd_valid_o)
  `KAC_ASSERT(cmd_taken_after_init, cmd_valid_o && cmd_ready_i |-> init_done_i)
  `KAC_ASSERT(cmd_known_code, cmd_valid_o |-> cmd_o.code inside {[CmdInsert : CmdFlushAll]})
  `KAC_ASSERT(cmd_holds_writes, cmd_busy_q |-> !s_axi_awready_o && !s_axi_bvalid_o)
  `KAC_ASSERT(cmd_response_after_done,
              cmd_done_i |=> s_axi_bvalid_o && s_axi_bresp_o == AxiRespOkay)
  `KAC_ASSERT(cmd_status_at_response, cmd_done_i |=> status_q.outcome == $past(cmd_status_i.outcome
                                                                                  ))
  `KAC_ASSERT_KNOWN(cmd_valid_known, cmd_valid_o)

  // Error responses
  `KAC_ASSERT(write_error_response, wr_error |=> s_axi_bvalid_o && s_axi_bresp_o == AxiRespSlverr)
  `KAC_ASSERT(error_starts_nothing, wr_error |=> !cmd_busy_q && $stable(status_q))
  `KAC_ASSERT(
      read_error_response,
      rd_fire && rd_error |=> s_axi_rvalid_o && s_axi_rresp_o == AxiRespSlverr && s_axi_rdata_o == '0)

  // Eviction queue
  `KAC_ASSERT(evict_pop_valid, evict_pop_o |-> evict_head_valid_i)
  `KAC_ASSERT(evict_level_head, evict_head_valid_i == (evict_level_i != '0))
  `KAC_ASSERT(evict_level_range, 32'(evict_level_i) <= FlowEvictDepth)
  `KAC_ASSERT_KNOWN(evict_pop_known, evict_pop_o)

  // Settings stay in range
  `KAC_ASSERT(kick_bound_range, kick_bound_o != '0)
  `KAC_ASSERT(age_limit_range, age_cfg_o.limit != '0)
  `KAC_ASSERT(age_period_range, age_cfg_o.period >= 32'(FlowAgePeriodMin))

  `KAC_COVER(cmd_unknown_code, wr_fire && wr_addr.sel == SelCommand && !cmd_known)
  `KAC_COVER(cmd_position_range, wr_fire && wr_addr.sel == SelCommand && cmd_known && !cmd_pos_ok)
  `KAC_COVER(cmd_held_in_init, cmd_valid_o && !init_done_i)
  `KAC_COVER(cmd_read_while_busy, rd_fire && cmd_busy_q)
  `KAC_COVER(cmd_bad_slot, cmd_done_i && cmd_status_i.bad_slot)
  `KAC_COVER(evict_read_empty, rd_fire && rd_addr.sel == SelEvict && !evict_head_valid_i)
  `KAC_COVER(evict_read_pop, evict_pop_o)
  `KAC_COVER(evict_read_with_push, evict_pop_o && evict_pushes_i != '0)
  `KAC_COVER(counter_wrap, counter_q[CountLookups] == '1 && res_fire_i)
  `KAC_COVER(host_read_write_together, wr_fire && rd_fire)
`endif

endmodule
