// Key intake and lookup contexts

`include "kac_assert.svh"

module kac_keyq
  import kac_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Key bus
    input  logic                  key_valid_i,
    output logic                  key_ready_o,
    input  kac_table_t            key_table_i,
    input  kac_tag_t              key_tag_i,
    input  logic       [KeyW-1:0] key_i,

    // Table settings
    input kac_table_cfg_t [NumTables-1:0] cfg_i,

    // Result slots
    input  logic           slot_avail_i,
    input  kac_slot_t      slot_tail_i,
    output kac_rob_alloc_t rob_alloc_o,

    // Context allocation, release needs only the context
    output kac_alloc_t alloc_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  kac_done_t  ctx_free_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Admission order
    output logic     adm_valid_o,
    input  logic     adm_ready_i,
    output kac_adm_t adm_o,

    // Key store reads
    input  kac_ctx_t         hash_ctx_i,
    output kac_addr_t        hash_src_o,
    input  kac_ctx_t   [1:0] lane_ctx_i,
    output kac_key_t   [1:0] lane_key_o,
    output kac_table_t [1:0] lane_table_o
);

  localparam int unsigned AdmCountW = CtxW + 1;
  localparam int unsigned PairLane = 0;
  localparam int unsigned Ip4Lane = 1;

  // Fields of the IPv4-only lane
  typedef struct packed {
    kac_table_t          table_id;
    logic [Ip4AddrW-1:0] src;
    logic [Ip4AddrW-1:0] dst;
    kac_port_t           sport;
    kac_port_t           dport;
    kac_proto_t          proto;
  } kac_lane4_key_t;

  // Free list
  logic     [   NumCtx-1:0] free_q;
  logic     [   NumCtx-1:0] free_d;
  logic     [   NumCtx-1:0] alloc_onehot;
  logic     [   NumCtx-1:0] release_onehot;
  kac_ctx_t                 alloc_ctx;
  logic                     accept;

  // Admission FIFO
  logic     [   NumCtx-1:0] adm_clk;
  kac_adm_t                 adm_entry      [NumCtx];
  kac_adm_t                 adm_push;
  kac_ctx_t                 adm_wr_q;
  kac_ctx_t                 adm_rd_q;
  logic     [AdmCountW-1:0] adm_count_q;
  logic                     adm_pop;

  // Accept while a context and a result slot are free
  assign key_ready_o = rst_ni && (|free_q) && slot_avail_i;
  assign accept = key_valid_i && key_ready_o;

  // Pick the lowest free context
  assign alloc_onehot = free_q & (~free_q + NumCtx'(1));

  always_comb begin
    alloc_ctx = '0;
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      if (alloc_onehot[ctx]) begin
        alloc_ctx = alloc_ctx | kac_ctx_t'(ctx);
      end
    end
  end

  assign release_onehot = ctx_free_i.valid ? (NumCtx'(1) << ctx_free_i.ctx) : '0;
  assign free_d = (free_q & ~(accept ? alloc_onehot : '0)) | release_onehot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
    end else begin
      free_q <= free_d;
    end
  end

  // Latch the table settings with the allocation
  assign alloc_o.valid          = accept;
  assign alloc_o.ctx            = alloc_ctx;
  assign alloc_o.slot           = slot_tail_i;
  assign alloc_o.table_id       = key_table_i;
  assign alloc_o.key_type       = cfg_i[key_table_i].key_type;
  assign alloc_o.bound          = cfg_i[key_table_i].bound;
  assign alloc_o.default_action = cfg_i[key_table_i].default_action;

  assign rob_alloc_o.valid      = accept;
  assign rob_alloc_o.tag        = key_tag_i;

  // Key store, one register-file copy per reader holding only what it uses
  kac_key_t key;
  kac_lane4_key_t key4;
  kac_lane4_key_t lane4_key;
  logic [TableW+KeyW-1:0] pair_word;

  assign key = kac_key_t'(key_i);
  assign key4.table_id = key_table_i;
  assign key4.src = key.src[Ip4AddrW-1:0];
  assign key4.dst = key.dst[Ip4AddrW-1:0];
  assign key4.sport = key.sport;
  assign key4.dport = key.dport;
  assign key4.proto = key.proto;

  // Read the hash copy for the context hashed in the next cycle
  kac_rf_1r1w #(
      .Depth(NumCtx),
      .Width(AddrW)
  ) u_hash_rf (
      .clk_i  (clk_i),
      .we_i   (accept),
      .waddr_i(alloc_ctx),
      .wdata_i(key.src),
      .re_i   (1'b1),
      .raddr_i(hash_ctx_i),
      .rdata_o(hash_src_o)
  );

  // Lane reads are addressed in the walk's issue cycle, one cycle ahead of the word
  kac_rf_1r1w #(
      .Depth(NumCtx),
      .Width(TableW + KeyW)
  ) u_pair_rf (
      .clk_i  (clk_i),
      .we_i   (accept),
      .waddr_i(alloc_ctx),
      .wdata_i({key_table_i, key}),
      .re_i   (1'b1),
      .raddr_i(lane_ctx_i[PairLane]),
      .rdata_o(pair_word)
  );

  assign {lane_table_o[PairLane], lane_key_o[PairLane]} = pair_word;

  kac_rf_1r1w #(
      .Depth(NumCtx),
      .Width($bits(kac_lane4_key_t))
  ) u_ip4_rf (
      .clk_i  (clk_i),
      .we_i   (accept),
      .waddr_i(alloc_ctx),
      .wdata_i(key4),
      .re_i   (1'b1),
      .raddr_i(lane_ctx_i[Ip4Lane]),
      .rdata_o(lane4_key)
  );

  assign lane_table_o[Ip4Lane]     = lane4_key.table_id;
  assign lane_key_o[Ip4Lane].src   = AddrW'(lane4_key.src);
  assign lane_key_o[Ip4Lane].dst   = AddrW'(lane4_key.dst);
  assign lane_key_o[Ip4Lane].sport = lane4_key.sport;
  assign lane_key_o[Ip4Lane].dport = lane4_key.dport;
  assign lane_key_o[Ip4Lane].proto = lane4_key.proto;

  // Queue contexts for hashing in admission order
  assign adm_push.ctx              = alloc_ctx;
  assign adm_push.table_id         = key_table_i;
  assign adm_push.key_type         = cfg_i[key_table_i].key_type;

  for (genvar row = 0; row < NumCtx; row++) begin : g_adm
    kac_adm_t entry_q;

    kac_clkgate u_gate (
        .clk_i(clk_i),
        .en_i (accept && (adm_wr_q == kac_ctx_t'(row))),
        .clk_o(adm_clk[row])
    );

    always_ff @(posedge adm_clk[row]) begin
      entry_q <= adm_push;
    end

    assign adm_entry[row] = entry_q;
  end

  assign adm_valid_o = adm_count_q != '0;
  assign adm_o = adm_entry[adm_rd_q];
  assign adm_pop = adm_valid_o && adm_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adm_wr_q    <= '0;
      adm_rd_q    <= '0;
      adm_count_q <= '0;
    end else begin
      if (accept) begin
        adm_wr_q <= adm_wr_q + kac_ctx_t'(1);
      end
      if (adm_pop) begin
        adm_rd_q <= adm_rd_q + kac_ctx_t'(1);
      end
      if (accept && !adm_pop) begin
        adm_count_q <= adm_count_q + AdmCountW'(1);
      end else if (adm_pop && !accept) begin
        adm_count_q <= adm_count_q - AdmCountW'(1);
      end
    end
  end

  // Assertions
  `KAC_ASSERT_HANDSHAKE(KeyBus, key_valid_i, key_ready_o, {key_table_i, key_tag_i, key_i})
  `KAC_ASSERT_HANDSHAKE(AdmBus, adm_valid_o, adm_ready_i, adm_o)
  `KAC_ASSERT(KeyReadyInReset, !rst_ni |-> !key_ready_o, clk_i, 1'b1)
  `KAC_ASSERT_KNOWN(KeyReadyKnown, key_ready_o)
  `KAC_ASSERT_KNOWN(AdmValidKnown, adm_valid_o)
  `KAC_ASSERT(AllocOnlyFree, accept |-> free_q[alloc_ctx] && $onehot(alloc_onehot))
  `KAC_ASSERT(ReleaseOnlyBusy, ctx_free_i.valid |-> !free_q[ctx_free_i.ctx])
  `KAC_ASSERT(AdmNoOverflow, accept |-> adm_count_q < AdmCountW'(NumCtx) || adm_pop)
  `KAC_ASSERT(AdmPerContext, 32'(adm_count_q) + $countones(free_q) <= NumCtx)

  `KAC_COVER(flow_contexts_all_busy, free_q == '0)

endmodule
