// Hash unit testbench

module tb_kac_hash;
  import kac_pkg::*;

  localparam string VectorFile = "dv/tests/cases/crc_vectors.txt";
  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned Timeout = 2000;
  localparam int unsigned IdleLatency = 2;
  localparam logic [31:0] ZlibPoly = 32'hEDB8_8320;
  localparam logic [31:0] ExampleCrc = 32'hCDBF_68F6;
  localparam int unsigned KeysPerLength = 8;

  typedef struct {
    kac_table_t      table_id;
    kac_key_type_e   key_type;
    kac_addr_t       src;
    logic [MaxLen:1] len_vec;
    int unsigned     first;
    int unsigned     count;
  } vector_t;

  typedef struct {
    int unsigned vec;
    kac_ctx_t    ctx;
    int unsigned groups;
    longint      adm_cycle;
    bit          seen;
  } pending_t;

  // Design under test
  logic                           clk;
  logic                           rst_n;
  kac_table_cfg_t [NumTables-1:0] cfg;
  kac_table_cfg_t [NumTables-1:0] cfg_noise;
  logic                           adm_valid;
  logic                           adm_ready;
  kac_adm_t                       adm;
  kac_ctx_t                       key_ctx;
  kac_addr_t                      key_src;
  logic                           grp_valid;
  logic                           grp_ready;
  kac_probe_grp_t                 grp;

  kac_hash u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cfg_i      (cfg),
      .adm_valid_i(adm_valid),
      .adm_ready_o(adm_ready),
      .adm_i      (adm),
      .key_ctx_o  (key_ctx),
      .key_src_i  (key_src),
      .grp_valid_o(grp_valid),
      .grp_ready_i(grp_ready),
      .grp_o      (grp)
  );

  // Vectors from the zlib script
  vector_t                   vectors          [     $];
  kac_len_t                  vector_len       [     $];
  logic           [    31:0] vector_crc       [     $];

  // Context model
  kac_addr_t                 key_mem          [NumCtx];
  bit                        ctx_busy         [NumCtx];
  pending_t                  pending_q        [     $];
  int unsigned               present_vec;
  logic           [MaxLen:1] present_len_vec;
  bit                        adm_taken;

  // IPv4 vectors with upper address bits set, hashed by the testbench model
  int unsigned               upper_first;
  int unsigned               upper_count;

  // Statistics and phase controls
  longint                    cycle;
  longint                    last_progress;
  string                     phase;
  int unsigned               ready_percent;
  int unsigned               stall_left;
  bit                        streaming;
  bit                        stream_started;
  int unsigned               bubbles;
  int unsigned               groups_checked;
  int unsigned               probes_checked;
  int unsigned               contexts_checked;
  int                        latency;
  int                        latency_min;
  int                        latency_max;
  bit                        prev_valid;
  bit                        prev_ready;
  kac_probe_grp_t            prev_grp;

  task automatic fail(string reason);
    $display("FAIL tb_kac_hash: %s (phase %s, cycle %0d)", reason, phase, cycle);
    $fatal(1);
  endtask

  // Enabled lengths of a vector, longest first, as the specification orders them
  function automatic void model_lengths(vector_t vec, ref int unsigned lengths[$]);
    int unsigned width;
    width = (vec.key_type == KeyIpv6) ? MaxLen : Ip4MaxLen;
    lengths.delete();
    for (int unsigned len = width; len >= 1; len--) begin
      if (vec.len_vec[len]) begin
        lengths.push_back(len);
      end
    end
  endfunction

  // Read the vector file and cross-check its lengths with the model
  task automatic load_vectors();
    int                  fd;
    int                  code;
    string               line;
    int unsigned         table_id;
    int unsigned         key_type;
    int unsigned         count;
    int unsigned         len;
    logic        [ 31:0] crc;
    logic        [127:0] src;
    logic        [131:0] len_vec;
    vector_t             vec;
    int unsigned         lengths  [$];

    fd = $fopen(VectorFile, "r");
    if (fd == 0) begin
      fail({"cannot open ", VectorFile});
    end
    while (!$feof(
        fd
    )) begin
      line = "";
      code = $fgets(line, fd);
      if (code == 0) begin
        break;
      end
      if (line.len() == 0 || line[0] == "#") begin
        continue;
      end
      if (line[0] == "V") begin
        code = $sscanf(line, "V %h %h %h %h %h", table_id, key_type, src, len_vec, count);
        if (code != 5) begin
          fail({"bad vector line: ", line});
        end
        vec.table_id = kac_table_t'(table_id);
        vec.key_type = kac_key_type_e'(key_type[0]);
        vec.src = src;
        vec.len_vec = len_vec[MaxLen:1];
        vec.first = vector_len.size();
        vec.count = count;
        vectors.push_back(vec);
      end else if (line[0] == "P") begin
        code = $sscanf(line, "P %h %h", len, crc);
        if (code != 2 || vectors.size() == 0) begin
          fail({"bad probe line: ", line});
        end
        vector_len.push_back(kac_len_t'(len));
        vector_crc.push_back(crc);
      end
    end
    $fclose(fd);

    foreach (vectors[idx]) begin
      model_lengths(vectors[idx], lengths);
      if (lengths.size() != vectors[idx].count) begin
        fail($sformatf(
             "vector %0d lists %0d lengths, model has %0d", idx, vectors[idx].count, lengths.size()
             ));
      end
      foreach (lengths[pos]) begin
        if (vector_len[vectors[idx].first+pos] != kac_len_t'(lengths[pos])) begin
          fail($sformatf("vector %0d length %0d differs from the model", idx, pos));
        end
      end
    end
    if (vectors.size() == 0 || vector_len.size() == 0) begin
      fail("vector file is empty");
    end
    $display("tb_kac_hash: loaded %0d vectors with %0d probes", vectors.size(), vector_len.size());
  endtask

  // CRC-32 of the hash message, byte by byte as zlib computes it
  function automatic logic [31:0] spec_hash(kac_table_t table_id, kac_key_type_e key_type,
                                            kac_addr_t src, int unsigned len);
    logic        [  7:0] message[$];
    logic        [127:0] addr;
    logic        [ 31:0] state;
    int unsigned         width;

    // Build the message: table byte, masked address, length byte
    width = (key_type == KeyIpv6) ? MaxLen : Ip4MaxLen;
    addr  = (key_type == KeyIpv6) ? src : {96'b0, src[31:0]};
    for (int unsigned pos = 0; pos + len < width; pos++) begin
      addr[pos] = 1'b0;
    end
    message.push_back(8'(table_id));
    for (int idx = int'(width / 8) - 1; idx >= 0; idx--) begin
      message.push_back(addr[8*idx+:8]);
    end
    message.push_back(8'(len));

    // Shift each byte in, least significant bit first
    state = '1;
    foreach (message[idx]) begin
      state = state ^ {24'b0, message[idx]};
      repeat (8) state = state[0] ? ((state >> 1) ^ ZlibPoly) : (state >> 1);
    end
    return ~state;
  endfunction

  // Check the model on the example message and on every zlib probe of the file
  task automatic check_model();
    logic [31:0] crc;
    int unsigned lengths[$];

    // Hash the example message 00 C0 A8 00 00 10, whose zlib CRC is CDBF68F6
    crc = spec_hash(3'd0, KeyIpv4, {96'hFFFF_0000_1234_5678_9ABC_DEF0, 32'hC0A8_1234}, 16);
    if (crc != ExampleCrc) begin
      fail($sformatf("model CRC of the example message %08h, zlib gives %08h", crc, ExampleCrc));
    end

    foreach (vectors[idx]) begin
      model_lengths(vectors[idx], lengths);
      foreach (lengths[pos]) begin
        crc =
            spec_hash(vectors[idx].table_id, vectors[idx].key_type, vectors[idx].src, lengths[pos]);
        if (crc != vector_crc[vectors[idx].first+pos]) begin
          fail($sformatf(
               "model CRC %08h differs from zlib %08h, vector %0d length %0d",
               crc,
               vector_crc[vectors[idx].first+pos],
               idx,
               lengths[pos]
               ));
        end
      end
    end
    $display("tb_kac_hash: CRC model agrees with all %0d zlib probes", vector_crc.size());
  endtask

  // Append one vector whose CRCs come from the model
  task automatic add_model_vector(kac_table_t table_id, kac_key_type_e key_type, kac_addr_t src,
                                  logic [MaxLen:1] len_vec);
    vector_t     vec;
    int unsigned lengths[$];

    vec.table_id = table_id;
    vec.key_type = key_type;
    vec.src      = src;
    vec.len_vec  = len_vec;
    vec.first    = vector_len.size();
    model_lengths(vec, lengths);
    vec.count = lengths.size();
    foreach (lengths[pos]) begin
      vector_len.push_back(kac_len_t'(lengths[pos]));
      vector_crc.push_back(spec_hash(table_id, key_type, src, lengths[pos]));
    end
    vectors.push_back(vec);
  endtask

  // IPv4 keys whose upper 96 source bits are set, at every length
  task automatic add_upper_vectors();
    logic      [    95:0] upper;
    logic      [    31:0] low;
    logic      [MaxLen:1] len_vec;
    kac_addr_t            src;

    upper_first = vectors.size();
    for (int unsigned len = 1; len <= Ip4MaxLen; len++) begin
      for (int unsigned key = 0; key < KeysPerLength; key++) begin
        // Pair a random low word with mapped, all-ones and random upper bits
        low = $urandom();
        case (key % 4)
          0: upper = 96'h0000_0000_0000_FFFF;
          1: upper = '1;
          default: upper = {$urandom(), $urandom(), $urandom()};
        endcase
        len_vec = '0;
        len_vec[len] = 1'b1;

        // Enable noise above length 32 on odd keys, which an IPv4 table ignores
        if (key % 2 == 1) begin
          len_vec[MaxLen:Ip4MaxLen+1] = {$urandom(), $urandom(), $urandom()};
        end
        add_model_vector(kac_table_t'(key), KeyIpv4, {upper, low}, len_vec);

        // Repeat the low word with the upper bits cleared
        add_model_vector(kac_table_t'(key), KeyIpv4, {96'b0, low}, len_vec);
      end
    end

    // Every length in one context
    for (int unsigned table_id = 0; table_id < NumTables; table_id++) begin
      len_vec = '0;
      len_vec[Ip4MaxLen:1] = '1;
      src = {$urandom(), $urandom(), $urandom(), $urandom()};
      add_model_vector(kac_table_t'(table_id), KeyIpv4, src, len_vec);
      len_vec[1] = 1'b0;
      len_vec[Ip4MaxLen-1] = 1'b0;
      add_model_vector(kac_table_t'(table_id), KeyIpv4, {96'h1 << table_id, 32'hFFFF_FFFF},
                       len_vec);
    end
    upper_count = vectors.size() - upper_first;
    $display("tb_kac_hash: added %0d IPv4 vectors with upper address bits", upper_count);
  endtask

  // Check one accepted group against the front context
  task automatic check_group(kac_probe_grp_t group);
    pending_t           front;
    vector_t            vec;
    int unsigned        base;
    int unsigned        idx;
    bit                 last;
    logic        [31:0] crc;

    if (pending_q.size() == 0) begin
      fail("group with no admitted context");
    end
    front = pending_q[0];
    vec   = vectors[front.vec];
    base  = NumProbes * front.groups;
    last  = base + NumProbes >= vec.count;

    if (group.ctx != front.ctx) begin
      fail($sformatf("group for context %0d, expected %0d", group.ctx, front.ctx));
    end
    if (group.key_type != vec.key_type) begin
      fail($sformatf("context %0d group has the wrong key type", group.ctx));
    end
    if (group.last != last) begin
      fail($sformatf(
           "context %0d group %0d last %0b, expected %0b", group.ctx, front.groups, group.last, last
           ));
    end

    for (int unsigned probe = 0; probe < NumProbes; probe++) begin
      idx = base + probe;
      if (idx < vec.count) begin
        crc = vector_crc[vec.first+idx];
        if (!group.probe[probe].valid) begin
          fail($sformatf("vector %0d probe %0d missing", front.vec, idx));
        end
        if (group.probe[probe].len != vector_len[vec.first+idx]) begin
          fail($sformatf(
               "vector %0d probe %0d length %0d, expected %0d",
               front.vec,
               idx,
               group.probe[probe].len,
               vector_len[vec.first+idx]
               ));
        end
        if (group.probe[probe].k1 != crc[HashW-1:0] || group.probe[probe].k2 != crc[CrcW-1-:HashW])
        begin
          fail($sformatf(
               "vector %0d length %0d k1 %03h k2 %03h, expected %03h %03h",
               front.vec,
               group.probe[probe].len,
               group.probe[probe].k1,
               group.probe[probe].k2,
               crc[HashW-1:0],
               crc[CrcW-1-:HashW]
               ));
        end
        probes_checked++;
      end else if (group.probe[probe].valid) begin
        fail($sformatf("vector %0d has an extra probe in slot %0d", front.vec, probe));
      end
    end

    groups_checked++;
    if (last) begin
      ctx_busy[front.ctx] = 1'b0;
      contexts_checked++;
      void'(pending_q.pop_front());
    end else begin
      pending_q[0].groups++;
    end
  endtask

  // Clock
  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  // Serve source reads from the context keys, one cycle after the address
  // as the key store's register file does
  always @(posedge clk) begin
    key_src <= key_mem[key_ctx];
  end

  // Hold the presented table's length vector, the rest is noise
  always_comb begin
    cfg = cfg_noise;
    if (adm_valid) begin
      cfg[adm.table_id].len_vec = present_len_vec;
    end
  end

  // Randomize settings, free keys and back-pressure between edges
  localparam int unsigned NoiseWords = ($bits(kac_table_cfg_t) + 31) / 32;
  logic [32*NoiseWords-1:0] noise;

  always @(negedge clk) begin
    for (int unsigned table_id = 0; table_id < NumTables; table_id++) begin
      for (int unsigned word = 0; word < NoiseWords; word++) begin
        noise[32*word+:32] = $urandom();
      end
      cfg_noise[table_id] = noise[$bits(kac_table_cfg_t)-1:0];
    end
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      if (!ctx_busy[ctx]) begin
        key_mem[ctx] = {$urandom(), $urandom(), $urandom(), $urandom()};
      end
    end
    if (stall_left != 0) begin
      stall_left--;
      grp_ready = 1'b0;
    end else if (ready_percent < 100 && $urandom_range(99) < 2) begin
      stall_left = $urandom_range(20, 4);
      grp_ready  = 1'b0;
    end else begin
      grp_ready = $urandom_range(99) < ready_percent;
    end
  end

  // Monitor and scoreboard
  always @(posedge clk) begin
    if (!rst_n) begin
      if (grp_valid) begin
        fail("group valid during reset");
      end
      prev_valid = 1'b0;
    end else begin
      // Hold rules of the group bus
      if (prev_valid && !prev_ready) begin
        if (!grp_valid) begin
          fail("group valid dropped before ready");
        end
        if (grp != prev_grp) begin
          fail("group changed before ready");
        end
      end

      // Record admissions
      if (adm_valid && adm_ready) begin
        pending_q.push_back('{present_vec, adm.ctx, 0, cycle, 1'b0});
        adm_taken = 1'b1;
      end

      // Latency from admission to the first group
      if (grp_valid && pending_q.size() != 0 && !pending_q[0].seen) begin
        pending_q[0].seen = 1'b1;
        latency = int'(cycle - pending_q[0].adm_cycle);
        if (phase == "idle") begin
          latency_min = (latency < latency_min) ? latency : latency_min;
          latency_max = (latency > latency_max) ? latency : latency_max;
        end
      end

      // Bubbles while admitted contexts wait and the sink is ready
      if (streaming && grp_valid) begin
        stream_started = 1'b1;
      end
      if (streaming && stream_started && !grp_valid && pending_q.size() != 0) begin
        bubbles++;
      end

      if (grp_valid && grp_ready) begin
        check_group(grp);
        last_progress = cycle;
      end
      if (pending_q.size() == 0) begin
        last_progress = cycle;
      end
      if (cycle - last_progress > longint'(Timeout)) begin
        fail("no group progress");
      end

      prev_valid = grp_valid;
      prev_ready = grp_ready;
      prev_grp   = grp;
    end
    cycle++;
  end

  // Present one vector on a free context
  task automatic present(int unsigned vec_idx, int unsigned gap_percent);
    int unsigned ctx;
    int unsigned free_ctx[$];

    while (gap_percent != 0 && $urandom_range(
        99
    ) < gap_percent) begin
      adm_valid = 1'b0;
      @(negedge clk);
    end
    forever begin
      free_ctx.delete();
      for (int unsigned idx = 0; idx < NumCtx; idx++) begin
        if (!ctx_busy[idx]) begin
          free_ctx.push_back(idx);
        end
      end
      if (free_ctx.size() != 0) begin
        break;
      end
      adm_valid = 1'b0;
      @(negedge clk);
    end

    ctx = free_ctx[$urandom_range(free_ctx.size()-1)];
    ctx_busy[ctx] = 1'b1;
    key_mem[ctx] = vectors[vec_idx].src;
    present_vec = vec_idx;
    present_len_vec = vectors[vec_idx].len_vec;
    adm.ctx = kac_ctx_t'(ctx);
    adm.table_id = vectors[vec_idx].table_id;
    adm.key_type = vectors[vec_idx].key_type;
    adm_taken = 1'b0;
    adm_valid = 1'b1;
    do begin
      @(negedge clk);
    end while (!adm_taken);
    adm_valid = 1'b0;
  endtask

  task automatic drain();
    adm_valid = 1'b0;
    while (pending_q.size() != 0) begin
      @(negedge clk);
    end
  endtask

  task automatic apply_reset(int unsigned cycles);
    rst_n = 1'b0;
    adm_valid = 1'b0;
    pending_q.delete();
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      ctx_busy[ctx] = 1'b0;
    end
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Shuffle the vector indices with the simulator's fixed seed
  function automatic void shuffled(ref int unsigned order[$]);
    int unsigned pick;
    int unsigned held;
    order.delete();
    foreach (vectors[idx]) begin
      order.push_back(idx);
    end
    for (int unsigned idx = order.size() - 1; idx > 0; idx--) begin
      pick = $urandom_range(idx);
      held = order[idx];
      order[idx] = order[pick];
      order[pick] = held;
    end
  endfunction

  initial begin
    int unsigned order  [$];
    int unsigned resets;

    // Give the asynchronous reset an edge even from a random initial state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    adm_valid = 1'b0;
    adm = '0;
    grp_ready = 1'b0;
    ready_percent = 100;
    stall_left = 0;
    streaming = 1'b0;
    phase = "load";
    latency_min = int'(Timeout);
    latency_max = 0;
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      ctx_busy[ctx] = 1'b0;
    end
    load_vectors();
    check_model();
    add_upper_vectors();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // One context at a time on an idle unit
    phase = "idle";
    $display("tb_kac_hash: idle contexts");
    for (int unsigned idx = 0; idx < 40; idx++) begin
      present(idx, 0);
      drain();
      repeat (2) @(negedge clk);
    end
    $display("tb_kac_hash: idle latency from admission to first group %0d to %0d cycles",
             latency_min, latency_max);
    if (latency_max > int'(IdleLatency)) begin
      fail($sformatf("idle latency %0d cycles, budget %0d", latency_max, IdleLatency));
    end

    // IPv4 upper address bits, each length alone and all together
    phase = "ipv4_upper";
    $display("tb_kac_hash: IPv4 keys with upper address bits, lengths 1 to %0d", Ip4MaxLen);
    for (int unsigned idx = upper_first; idx < upper_first + upper_count; idx++) begin
      present(idx, 0);
      drain();
    end
    ready_percent = 60;
    for (int unsigned idx = upper_first; idx < upper_first + upper_count; idx++) begin
      present(idx, 20);
    end
    drain();
    ready_percent = 100;
    $display("tb_kac_hash: %0d IPv4 contexts with upper address bits checked", upper_count);

    // Back-to-back contexts with no back-pressure
    phase = "stream";
    $display("tb_kac_hash: streaming %0d contexts", vectors.size());
    streaming = 1'b1;
    stream_started = 1'b0;
    bubbles = 0;
    foreach (vectors[idx]) begin
      present(idx, 0);
    end
    drain();
    streaming = 1'b0;
    $display("tb_kac_hash: streaming done, %0d groups, %0d bubbles", groups_checked, bubbles);
    if (bubbles != 0) begin
      fail($sformatf("%0d bubbles between contexts", bubbles));
    end

    // Random order, gaps and back-pressure
    phase = "random";
    ready_percent = 60;
    shuffled(order);
    $display("tb_kac_hash: random back-pressure over %0d contexts", order.size());
    foreach (order[idx]) begin
      present(order[idx], 30);
      if (idx % 200 == 199) begin
        $display("tb_kac_hash: %0d contexts, %0d groups checked", contexts_checked, groups_checked);
      end
    end
    drain();

    // Resets in mid-traffic, then a key in the first cycle after reset
    phase = "reset";
    ready_percent = 75;
    resets = 0;
    shuffled(order);
    foreach (order[idx]) begin
      present(order[idx], 10);
      if (idx % 97 == 96) begin
        repeat ($urandom_range(3)) @(negedge clk);
        apply_reset($urandom_range(3, 1));
        resets++;
      end
    end
    drain();
    $display("tb_kac_hash: %0d resets in mid-traffic", resets);

    repeat (5) @(negedge clk);
    $display("tb_kac_hash: %0d contexts, %0d groups, %0d probes checked", contexts_checked,
             groups_checked, probes_checked);
    $display("PASS tb_kac_hash");
    $finish;
  end

endmodule
