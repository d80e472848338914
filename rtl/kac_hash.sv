// Length walker and probe hashing

`include "kac_assert.svh"

module kac_hash
  import kac_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Table settings
    input kac_table_cfg_t [NumTables-1:0] cfg_i,

    // Admitted contexts
    input  logic     adm_valid_i,
    output logic     adm_ready_o,
    input  kac_adm_t adm_i,

    // Source address read
    output kac_ctx_t  key_ctx_o,
    input  kac_addr_t key_src_i,

    // Probe groups
    output logic           grp_valid_o,
    input  logic           grp_ready_i,
    output kac_probe_grp_t grp_o
);

  // Bit v of a walker vector stands for length v + 1
  localparam int unsigned LevelsW = $clog2(MaxLen);
  localparam int unsigned ByteW = 8;
  localparam int unsigned MsgBytes4 = 2 + Ip4AddrW / ByteW;
  localparam int unsigned MsgBytes6 = 2 + AddrW / ByteW;
  localparam int unsigned NetBytes = MsgBytes6 - 1;
  localparam int unsigned MaskBitW = 3;
  localparam int unsigned MaskBlocks = AddrW >> MaskBitW;
  localparam int unsigned MaskBlockW = $clog2(MaskBlocks);
  localparam int unsigned Ip4LenW = $clog2(Ip4MaxLen);
  localparam int unsigned Ip6OnlyBlocks = (AddrW - Ip4AddrW) >> MaskBitW;
  localparam logic [CrcW-1:0] HashBits = {
    {HashW{1'b1}}, {(CrcW - 2 * HashW) {1'b0}}, {HashW{1'b1}}
  };

  typedef logic [MaxLen-1:0] kac_walk_vec_t;

  // OR of every bit at or above each position, as a Sklansky prefix network
  function automatic kac_walk_vec_t or_from_top(kac_walk_vec_t vec);
    kac_walk_vec_t span;
    int unsigned   top;
    int unsigned   half;
    span = vec;
    for (int unsigned level = 0; level < LevelsW; level++) begin
      half = 1 << level;
      for (int unsigned pos = 0; pos < MaxLen; pos++) begin
        top = MaxLen - 1 - pos;
        if ((top & half) != 0) begin
          span[pos] = span[pos] | span[MaxLen-1-((top&~(2*half-1))+half-1)];
        end
      end
    end
    return span;
  endfunction

  // Positions whose length has a given bit set
  function automatic kac_walk_vec_t len_bit_taps(int unsigned len_bit);
    kac_walk_vec_t taps;
    for (int unsigned pos = 0; pos < MaxLen; pos++) begin
      taps[pos] = (((pos + 1) >> len_bit) & 1) != 0;
    end
    return taps;
  endfunction

  // Encode a one-hot walker vector as its length
  function automatic kac_len_t len_encode(kac_walk_vec_t onehot);
    kac_len_t len;
    for (int unsigned len_bit = 0; len_bit < LenW; len_bit++) begin
      len[len_bit] = |(onehot & len_bit_taps(len_bit));
    end
    return len;
  endfunction

  // Keep the top len bits of an address, decoded in blocks of eight bits.
  // An IPv4 length is taken as 96 more, with the blocks above the IPv4
  // address cleared, so both key types share one hash network.
  function automatic kac_addr_t len_mask(kac_len_t len, kac_key_type_e key_type);
    kac_len_t                          span;
    logic        [     MaskBlocks-1:0] block_full;
    logic        [     MaskBlocks-1:0] block_part;
    logic        [(1 << MaskBitW)-1:0] bit_below;
    logic        [     MaskBlockW-1:0] span_block;
    logic        [       MaskBitW-1:0] span_bit;
    logic                              ip6;
    kac_addr_t                         mask;
    int unsigned                       depth;
    ip6 = key_type == KeyIpv6;
    span = ip6 ? len : {len[Ip4LenW], ~len[Ip4LenW], ~len[Ip4LenW], len[Ip4LenW-1:0]};
    span_block = span[MaskBitW+:MaskBlockW];
    span_bit = span[MaskBitW-1:0];
    for (int unsigned block = 0; block < MaskBlocks; block++) begin
      block_full[block] = span[LenW-1] | (MaskBlockW'(block) < span_block);
      block_part[block] = MaskBlockW'(block) == span_block;
      if (block < Ip6OnlyBlocks) begin
        block_full[block] = block_full[block] & ip6;
        block_part[block] = block_part[block] & ip6;
      end
    end
    for (int unsigned pos = 0; pos < (1 << MaskBitW); pos++) begin
      bit_below[pos] = MaskBitW'(pos) < span_bit;
    end
    for (int unsigned pos = 0; pos < AddrW; pos++) begin
      depth = AddrW - 1 - pos;
      mask[pos] = block_full[depth>>MaskBitW]
          | (block_part[depth>>MaskBitW] & bit_below[depth&((1<<MaskBitW)-1)]);
    end
    return mask;
  endfunction

  // zlib CRC-32 of the low bytes of a message, first byte most significant
  function automatic logic [CrcW-1:0] crc_bytes(logic [8*MsgBytes6-1:0] msg, int unsigned bytes);
    logic [CrcW-1:0] state;
    state = '1;
    for (int unsigned idx = 0; idx < bytes; idx++) begin
      state[ByteW-1:0] = state[ByteW-1:0] ^ msg[ByteW*(bytes-1-idx)+:ByteW];
      for (int unsigned step = 0; step < ByteW; step++) begin
        state = (state >> 1) ^ (state[0] ? CrcPoly : '0);
      end
    end
    return ~state;
  endfunction

  // Term that turns the network's CRC of the masked address and length into
  // the CRC of the whole message. The CRC is affine, so the table byte and
  // the preset of each message length add a constant per key type and table.
  function automatic logic [2*NumTables-1:0][CrcW-1:0] crc_fix_table();
    logic [2*NumTables-1:0][CrcW-1:0] fix;
    logic [8*MsgBytes6-1:0]           msg;
    for (int unsigned table_id = 0; table_id < NumTables; table_id++) begin
      msg = '0;
      msg[ByteW*(MsgBytes4-1)+:ByteW] = ByteW'(table_id);
      fix[table_id] = crc_bytes(msg, MsgBytes4) ^ crc_bytes('0, NetBytes);
      msg = '0;
      msg[ByteW*(MsgBytes6-1)+:ByteW] = ByteW'(table_id);
      fix[NumTables+table_id] = crc_bytes(msg, MsgBytes6) ^ crc_bytes('0, NetBytes);
    end
    return fix;
  endfunction

  localparam logic [2*NumTables-1:0][CrcW-1:0] CrcFix = crc_fix_table();

  // Pipeline control
  logic active_q;
  logic sel_valid_q;
  logic grp_valid_q;
  logic out_ready;
  logic sel_ready;
  logic sel_fire;
  logic grp_load;
  logic start;

  // Walker state, kept with the group being hashed
  kac_ctx_t ctx_q;
  kac_key_type_e key_type_q;
  kac_table_t table_q;
  kac_walk_vec_t rest_q;
  logic last_q;
  logic [NumProbes-1:0] probe_valid_q;
  kac_len_t [NumProbes-1:0] probe_len_q;

  // Selection
  kac_walk_vec_t start_vec;
  kac_walk_vec_t sel_vec;
  kac_walk_vec_t pending[NumProbes+1]  /* verilator split_var */;
  logic [NumProbes-1:0] sel_probe_valid;
  kac_len_t [NumProbes-1:0] sel_probe_len;
  logic sel_last;
  kac_ctx_t sel_ctx;
  kac_key_type_e sel_key_type;
  kac_table_t sel_table;

  // Hashing
  logic [CrcW-1:0] crc_fix;
  kac_addr_t [NumProbes-1:0] probe_mask;
  logic [NumProbes-1:0][8*NetBytes-1:0] net_msg;
  logic [NumProbes-1:0][CrcW-1:0] net_crc;
  logic [NumProbes-1:0][CrcW-1:0] crc;
  kac_probe_grp_t grp_d;
  kac_probe_grp_t grp_q;
  logic walk_clk;
  logic grp_clk;

  // Handshakes
  assign out_ready = !grp_valid_q || grp_ready_i;
  assign sel_ready = !sel_valid_q || out_ready;
  assign adm_ready_o = sel_ready && !active_q;
  assign start = adm_valid_i && adm_ready_o;
  assign sel_fire = sel_ready && (active_q || adm_valid_i);
  assign grp_load = sel_valid_q && out_ready;

  // Sample the length vector once, at context start
  always_comb begin
    start_vec = cfg_i[adm_i.table_id].len_vec;
    if (adm_i.key_type == KeyIpv4) begin
      start_vec[MaxLen-1:Ip4MaxLen] = '0;
    end
  end

  assign sel_vec = active_q ? rest_q : start_vec;
  assign sel_ctx = active_q ? ctx_q : adm_i.ctx;
  assign sel_key_type = active_q ? key_type_q : adm_i.key_type;
  assign sel_table = active_q ? table_q : adm_i.table_id;

  // Peel off the four highest lengths
  assign pending[0] = sel_vec;

  for (genvar probe = 0; probe < NumProbes; probe++) begin : g_select
    kac_walk_vec_t above;

    assign above = or_from_top(pending[probe]) >> 1;
    assign sel_probe_valid[probe] = |pending[probe];
    assign sel_probe_len[probe] = len_encode(pending[probe] & ~above);
    assign pending[probe+1] = pending[probe] & above;
  end

  assign sel_last = ~|pending[NumProbes];

  // Walker control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      sel_valid_q <= 1'b0;
      grp_valid_q <= 1'b0;
    end else begin
      if (sel_fire) begin
        active_q <= !sel_last;
      end

      if (sel_fire) begin
        sel_valid_q <= 1'b1;
      end else if (grp_load) begin
        sel_valid_q <= 1'b0;
      end

      if (grp_load) begin
        grp_valid_q <= 1'b1;
      end else if (grp_ready_i) begin
        grp_valid_q <= 1'b0;
      end
    end
  end

  // Walker and selected group
  kac_clkgate u_walk_gate (
      .clk_i(clk_i),
      .en_i (sel_fire),
      .clk_o(walk_clk)
  );

  always_ff @(posedge walk_clk) begin
    ctx_q         <= sel_ctx;
    key_type_q    <= sel_key_type;
    table_q       <= sel_table;
    rest_q        <= pending[NumProbes];
    last_q        <= sel_last;
    probe_valid_q <= sel_probe_valid;
    probe_len_q   <= sel_probe_len;
  end

  // Address the source read a cycle ahead, so the key store can be a register file
  assign key_ctx_o = sel_fire ? sel_ctx : ctx_q;

  // Hash four probes in parallel through one network each
  assign crc_fix   = CrcFix[{key_type_q==KeyIpv6, table_q}];

  for (genvar probe = 0; probe < NumProbes; probe++) begin : g_probe
    assign probe_mask[probe] = len_mask(probe_len_q[probe], key_type_q);
    assign net_msg[probe] = {key_src_i & probe_mask[probe], probe_len_q[probe]};

    kac_crc32 #(
        .MsgBytes(NetBytes),
        .OutMask (HashBits)
    ) u_crc (
        .msg_i(net_msg[probe]),
        .crc_o(net_crc[probe])
    );

    assign crc[probe] = net_crc[probe] ^ crc_fix;
    assign grp_d.probe[probe].valid = probe_valid_q[probe];
    assign grp_d.probe[probe].len = probe_len_q[probe];
    assign grp_d.probe[probe].k1 = crc[probe][HashW-1:0];
    assign grp_d.probe[probe].k2 = crc[probe][CrcW-1-:HashW];
  end

  assign grp_d.ctx = ctx_q;
  assign grp_d.key_type = key_type_q;
  assign grp_d.last = last_q;

  // Output register
  kac_clkgate u_grp_gate (
      .clk_i(clk_i),
      .en_i (grp_load),
      .clk_o(grp_clk)
  );

  always_ff @(posedge grp_clk) begin
    grp_q <= grp_d;
  end

  assign grp_valid_o = grp_valid_q;
  assign grp_o = grp_q;

  // Assertions
  `KAC_ASSERT_HANDSHAKE(AdmBus, adm_valid_i, adm_ready_o, adm_i)
  `KAC_ASSERT_HANDSHAKE(GrpBus, grp_valid_o, grp_ready_i, grp_o)
  `KAC_ASSERT_KNOWN(GrpValidKnown, grp_valid_o)
  `KAC_ASSERT_KNOWN(AdmReadyKnown, adm_ready_o)
  `KAC_ASSERT(GrpKnown, grp_valid_o |-> !$isunknown(grp_o))

  for (genvar probe = 0; probe + 1 < NumProbes; probe++) begin : g_order
    `KAC_ASSERT(ProbesPacked,
                grp_valid_o && grp_o.probe[probe+1].valid |-> grp_o.probe[probe].valid)
    `KAC_ASSERT(ProbesDescend,
                grp_valid_o && grp_o.probe[probe+1].valid
                |-> grp_o.probe[probe].len > grp_o.probe[probe+1].len)
  end

  for (genvar probe = 0; probe < NumProbes; probe++) begin : g_range
    `KAC_ASSERT(ProbeLenRange,
                grp_valid_o && grp_o.probe[probe].valid
                |-> grp_o.probe[probe].len != 0
                && 32'(grp_o.probe[probe].len) <= ((grp_o.key_type == KeyIpv6) ? MaxLen : Ip4MaxLen))
  end

  // Only the final group of a context may be short
  `KAC_ASSERT(FullUnlessLast, grp_valid_o && !grp_o.last |-> grp_o.probe[NumProbes-1].valid)

`ifndef SYNTHESIS
  // Track contexts admitted and not yet closed by their last group
  logic [NumCtx-1:0] open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      if (grp_valid_o && grp_ready_i && grp_o.last) begin
        open_q[grp_o.ctx] <= 1'b0;
      end
      if (start) begin
        open_q[adm_i.ctx] <= 1'b1;
      end
    end
  end

  `KAC_ASSERT(AdmNotOpen, start |-> !open_q[adm_i.ctx])
  `KAC_ASSERT(GrpOpen, grp_valid_o |-> open_q[grp_o.ctx])

  `KAC_COVER(fe_ipv6_all_lengths, start && adm_i.key_type == KeyIpv6 && &start_vec)
`endif

endmodule
