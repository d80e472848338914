// LPM engine package

package kac_lpm_pkg;

  // Ports
  localparam int unsigned LpmTables = 8;
  localparam int unsigned LpmTableW = $clog2(LpmTables);
  localparam int unsigned LpmTagW = 8;
  localparam int unsigned LpmAddrW = 128;
  localparam int unsigned HopW = 16;
  localparam int unsigned LpmEpochW = 16;
  localparam int unsigned LpmCountW = 32;

  // Contexts
  localparam int unsigned LpmCtx = 8;
  localparam int unsigned LpmCtxW = $clog2(LpmCtx);

  // Tree shape
  localparam int unsigned Fanout = 8;
  localparam int unsigned NodeKeys = Fanout - 1;
  localparam int unsigned BranchW = $clog2(Fanout);
  localparam int unsigned MaxDepth = 7;
  localparam int unsigned DepthW = 3;
  localparam int unsigned LevelW = 3;

  // Node memory and node word
  localparam int unsigned LpmPtrW = 11;
  localparam int unsigned LpmNodeWordsFull = 2048;
  localparam int unsigned SlotW = HopW + 1;
  localparam int unsigned SlotsW = Fanout * SlotW;
  localparam int unsigned KeysW = NodeKeys * LpmAddrW;
  localparam int unsigned NodeDataW = 1 + BranchW + SlotsW + KeysW;
  localparam int unsigned ParitySlices = 8;
  localparam int unsigned LpmNodeW = NodeDataW + ParitySlices;

  // Parity slices: one per key, and one over the slots, count and kind
  localparam int unsigned TailSliceLsb = KeysW;
  localparam int unsigned TailSliceW = NodeDataW - KeysW;

  // Host port
  localparam int unsigned LpmAxiAddrW = 12;
  localparam int unsigned LpmAxiDataW = 32;
  localparam int unsigned LpmStageWords = (LpmNodeW + LpmAxiDataW - 1) / LpmAxiDataW;
  localparam int unsigned LpmStageBits = LpmStageWords * LpmAxiDataW;
  localparam logic [1:0] LpmRespOkay = 2'b00;
  localparam logic [1:0] LpmRespSlverr = 2'b10;

  // Result error flags
  localparam int unsigned LpmErrW = 2;
  localparam int unsigned LpmErrParityBit = 0;
  localparam int unsigned LpmErrFormatBit = 1;

  typedef logic [LpmTableW-1:0] kac_lpm_table_t;
  typedef logic [LpmTagW-1:0] kac_lpm_tag_t;
  typedef logic [LpmAddrW-1:0] kac_lpm_addr_t;
  typedef logic [HopW-1:0] kac_lpm_hop_t;
  typedef logic [LpmEpochW-1:0] kac_lpm_epoch_t;
  typedef logic [LpmCtxW-1:0] kac_lpm_ctx_t;
  typedef logic [LpmPtrW-1:0] kac_lpm_ptr_t;
  typedef logic [DepthW-1:0] kac_lpm_depth_t;
  typedef logic [LevelW-1:0] kac_lpm_level_t;
  typedef logic [BranchW-1:0] kac_lpm_branch_t;

  typedef enum logic {
    KindInternal = 1'b0,
    KindLeaf     = 1'b1
  } kac_lpm_kind_e;

  // Leaf result: next hop valid only with hit
  typedef struct packed {
    logic         hit;
    kac_lpm_hop_t hop;
  } kac_lpm_leaf_slot_t;

  // One slot is a leaf result or, in its low bits, a child pointer
  typedef logic [SlotW-1:0] kac_lpm_slot_t;

  // Node word, key 0 in the low bits
  typedef struct packed {
    logic [ParitySlices-1:0]      parity;
    kac_lpm_kind_e                kind;
    kac_lpm_branch_t              count;
    kac_lpm_slot_t [Fanout-1:0]   slot;
    kac_lpm_addr_t [NodeKeys-1:0] key;
  } kac_lpm_node_t;

  // Root register of one table
  typedef struct packed {
    kac_lpm_depth_t depth;
    kac_lpm_ptr_t   ptr;
    kac_lpm_hop_t   default_hop;
  } kac_lpm_root_t;

  localparam int unsigned RootHopLsb = 0;
  localparam int unsigned RootPtrLsb = 16;
  localparam int unsigned RootDepthLsb = 28;

  // Node commit from the host registers to the node memory. The address select is a copy of
  // valid that has no reset.
  typedef struct packed {
    logic          valid;
    logic          addr_select;
    kac_lpm_ptr_t  addr;
    kac_lpm_node_t data;
  } kac_lpm_commit_t;

  // Walk start at admission
  typedef struct packed {
    logic           valid;
    kac_lpm_ctx_t   ctx;
    kac_lpm_ptr_t   ptr;
    kac_lpm_depth_t depth;
  } kac_lpm_start_t;

  // Node read in its data cycle
  typedef struct packed {
    logic         valid;
    kac_lpm_ctx_t ctx;
    logic         last;
  } kac_lpm_read_t;

  // Outcome of one node read
  typedef struct packed {
    logic               valid;
    kac_lpm_ctx_t       ctx;
    logic               done;
    kac_lpm_ptr_t       next;
    kac_lpm_leaf_slot_t result;
    logic               parity_error;
    logic               format_error;
  } kac_lpm_step_t;

  // Finished walk
  typedef struct packed {
    logic               valid;
    kac_lpm_ctx_t       ctx;
    kac_lpm_leaf_slot_t result;
    logic               parity_error;
    logic               format_error;
  } kac_lpm_done_t;

  // Returned result, as the counters see it
  typedef struct packed {
    logic hit;
    logic parity_error;
    logic format_error;
  } kac_lpm_count_t;

  // Register map
  localparam logic [LpmAxiAddrW-1:0] LpmRegId = 12'h000;
  localparam logic [LpmAxiAddrW-1:0] LpmRegVersion = 12'h004;
  localparam logic [LpmAxiAddrW-1:0] LpmRegParams = 12'h008;
  localparam logic [LpmAxiAddrW-1:0] LpmRegCommitEpoch = 12'h010;
  localparam logic [LpmAxiAddrW-1:0] LpmRegDrainEpoch = 12'h014;
  localparam logic [LpmAxiAddrW-1:0] LpmRegLookups = 12'h020;
  localparam logic [LpmAxiAddrW-1:0] LpmRegHits = 12'h024;
  localparam logic [LpmAxiAddrW-1:0] LpmRegParityErrors = 12'h028;
  localparam logic [LpmAxiAddrW-1:0] LpmRegFormatErrors = 12'h02C;
  localparam logic [LpmAxiAddrW-1:0] LpmRegRoot0 = 12'h040;
  localparam logic [LpmAxiAddrW-1:0] LpmRegCommit = 12'h060;
  localparam logic [LpmAxiAddrW-1:0] LpmRegStage0 = 12'h100;
  localparam logic [31:0] LpmIdValue = 32'h4B4C_504D;
  localparam logic [31:0] LpmVersionValue = 32'h0001_0002;

endpackage
