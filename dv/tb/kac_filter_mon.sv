// Filter probe monitor

module kac_filter_mon
  import kac_pkg::*;
  import kac_ref_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           key_fire_i,
    input logic           [   TableW-1:0] key_table_i,
    input logic           [     KeyW-1:0] key_i,
    input kac_alloc_t                     alloc_i,
    input logic                           grp_valid_i,
    input logic                           grp_ready_i,
    input kac_probe_grp_t                 grp_i,
    input kac_token_t     [NumProbes-1:0] token_i,
    input logic                           token_ready_i
);

  typedef struct {
    int          ctx;
    int          len;
    logic [11:0] k1;
    logic [11:0] k2;
    bit          empty;
    bit          last;
    bit          entered;
  } probe_rec_t;

  // Checks enabled while the filter holds exactly the prefixes of the case
  bit check_positive = 1'b1;

  // Error record and statistics
  int errors = 0;
  string first_error = "";
  int probes = 0;
  int entered_probes = 0;
  int tokens = 0;
  int positives = 0;
  longint cycle = 0;

  logic [TableW-1:0] ctx_table[NumCtx];
  logic ctx_ipv6[NumCtx];
  logic [AddrW-1:0] ctx_src[NumCtx];
  bit ctx_live[NumCtx];
  int ctx_last_len[NumCtx];
  int ctx_positives[NumCtx];
  int last_ctx = 0;
  probe_rec_t issued[$];

  function automatic void error(string text);
    errors++;
    if (first_error == "") first_error = text;
    $display("[%0d] ERROR filter monitor: %s", cycle, text);
  endfunction

  function automatic string describe(probe_rec_t rec);
    return $sformatf(
        "ctx %0d table %0d len %0d k1 %03h k2 %03h",
        rec.ctx,
        ctx_table[rec.ctx],
        rec.len,
        rec.k1,
        rec.k2
    );
  endfunction

  // Retire one token against the issued probes, oldest first
  function automatic void retire(kac_token_t token);
    probe_rec_t rec;
    bit found;
    found = 1'b0;
    tokens++;
    if (token.positive) begin
      positives++;
      ctx_positives[token.ctx]++;
    end
    while (issued.size() > 0 && !found) begin
      rec = issued.pop_front();
      if (rec.ctx == int'(token.ctx) && (rec.empty ? token.last :
          (rec.len == int'(token.len) && rec.k1 == token.k1 && rec.k2 == token.k2))) begin
        found = 1'b1;
      end else begin
        if (rec.last) error({"last probe retired without a token: ", describe(rec)});
        if (rec.entered && check_positive)
          error({"entered prefix retired negative: ", describe(rec)});
      end
    end
    if (!found) begin
      error($sformatf(
            "token ctx %0d len %0d k1 %03h matches no issued probe", token.ctx, token.len, token.k1
            ));
      return;
    end
    if (rec.entered && check_positive && !token.positive)
      error({"entered prefix probed negative: ", describe(rec)});
    if (rec.last != token.last)
      error($sformatf("token last flag %0d, expected %0d: %s", token.last, rec.last, describe(rec)
            ));
    if (rec.empty && token.positive) error({"empty probe passed as positive: ", describe(rec)});
  endfunction

  // Record a probe group and check its hashes
  function automatic void enter_group(kac_probe_grp_t grp);
    int ctx;
    int width;
    bit any;
    probe_rec_t rec;
    logic [31:0] crc;
    ctx = int'(grp.ctx);
    any = 1'b0;
    if (!ctx_live[ctx]) error($sformatf("probe group for unallocated ctx %0d", ctx));
    if (grp.key_type != kac_key_type_e'(ctx_ipv6[ctx]))
      error($sformatf("probe group key type %0d, ctx %0d has %0d", grp.key_type, ctx, ctx_ipv6[ctx]
            ));
    width = ctx_ipv6[ctx] ? int'(MaxLen) : int'(Ip4MaxLen);
    for (int lane = 0; lane < NumProbes; lane++) begin
      if (!grp.probe[lane].valid) continue;
      rec.ctx = ctx;
      rec.len = int'(grp.probe[lane].len);
      rec.k1 = grp.probe[lane].k1;
      rec.k2 = grp.probe[lane].k2;
      rec.empty = 1'b0;
      rec.last = 1'b0;
      rec.entered = 1'b0;
      if (rec.len < 1 || rec.len > width) error({"probe length out of range: ", describe(rec)});
      if (rec.len >= ctx_last_len[ctx])
        error({"probe lengths not strictly falling: ", describe(rec)});
      ctx_last_len[ctx] = rec.len;
      crc = kac_crc_pkg::prefix_hash(ctx_table[ctx], ctx_ipv6[ctx], ctx_src[ctx], rec.len);
      if (rec.k1 != crc[11:0] || rec.k2 != crc[31:20])
        error($sformatf(
              "probe hash wrong, expected k1 %03h k2 %03h: %s", crc[11:0], crc[31:20], describe(rec)
              ));
      rec.entered =
          filter_set.exists(filter_key(ctx_table[ctx], ctx_ipv6[ctx], ctx_src[ctx], rec.len));
      probes++;
      if (rec.entered) entered_probes++;
      issued.push_back(rec);
      any = 1'b1;
    end
    if (grp.last) begin
      if (any) begin
        issued[issued.size()-1].last = 1'b1;
      end else begin
        rec.ctx = ctx;
        rec.len = 0;
        rec.k1 = '0;
        rec.k2 = '0;
        rec.empty = 1'b1;
        rec.last = 1'b1;
        rec.entered = 1'b0;
        issued.push_back(rec);
      end
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued.delete();
      foreach (ctx_live[ctx]) ctx_live[ctx] = 1'b0;
    end else begin
      cycle++;

      // Retire tokens before the groups of this cycle enter
      if (token_ready_i) begin
        for (int lane = 0; lane < NumProbes; lane++) begin
          if (token_i[lane].valid) retire(token_i[lane]);
        end
      end
      if (grp_valid_i && grp_ready_i) enter_group(grp_i);

      // Allocation goes with the key handshake
      if (alloc_i.valid != key_fire_i)
        error($sformatf(
              "alloc strobe %0d in a cycle with key handshake %0d", alloc_i.valid, key_fire_i));
      if (alloc_i.valid) begin
        ctx_table[alloc_i.ctx] = key_table_i;
        ctx_ipv6[alloc_i.ctx] = alloc_i.key_type == KeyIpv6;
        ctx_src[alloc_i.ctx] = key_i[KeyW-1-:AddrW];
        ctx_live[alloc_i.ctx] = 1'b1;
        ctx_last_len[alloc_i.ctx] = MaxLen + 1;
        ctx_positives[alloc_i.ctx] = 0;
        last_ctx = int'(alloc_i.ctx);
        if (alloc_i.table_id != key_table_i)
          error($sformatf("alloc table %0d, key table %0d", alloc_i.table_id, key_table_i));
      end
    end
  end

endmodule
