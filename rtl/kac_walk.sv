// Trie walk engine

module kac_walk
  import kac_pkg::*;
#(
    parameter int unsigned NodeWords   = NodeWordsFull,
    parameter int unsigned PoolEntries = QueueEntries
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  kac_table_cfg_t [NumTables-1:0] cfg_i,
    input  kac_commit_t                    commit_i,
    // The default action is latched by the compare unit, not here
    // verilator lint_off UNUSEDSIGNAL
    input  kac_alloc_t                     alloc_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                           trie_valid_i,
    output logic                           trie_ready_o,
    input  kac_trie_t                      trie_i,
    input  kac_best_t      [   NumCtx-1:0] best_i,
    output kac_lane_req_t  [          1:0] lane_req_o,
    output kac_word_t      [          1:0] lane_word_o,
    input  kac_lane_resp_t [          1:0] lane_resp_i,
    output kac_ctx_t       [          1:0] key_ctx_o,
    output kac_done_t                      done_o
);

  `include "kac_assert.svh"

  // Reference state for the checks exists in simulation and in formal runs
`ifndef SYNTHESIS
  `define KAC_WALK_CHECKS
`elsif FORMAL
  `define KAC_WALK_CHECKS
`endif

  localparam int unsigned NumLanes = 2;
  localparam int unsigned NumPorts = NumLanes + 1;
  localparam int unsigned IdlePort = NumLanes;
  localparam int unsigned BankIdxW = (NodeWords > 1) ? $clog2(NodeWords) : 1;

  typedef enum logic [2:0] {
    CtxIdle   = 3'd0,
    CtxStart  = 3'd1,
    CtxReady  = 3'd2,
    CtxRead   = 3'd3,
    CtxFinish = 3'd4
  } ctx_state_e;

  // Outcome of looking for a context's next trie
  typedef enum logic [2:0] {
    StartWait    = 3'd0,
    StartLoad    = 3'd1,
    StartOverrun = 3'd2,
    StartAbort   = 3'd3,
    StartFinish  = 3'd4
  } start_e;

  typedef struct packed {
    kac_slot_t     slot;
    kac_table_t    table_id;
    kac_key_type_e key_type;
  } ctx_info_t;

  typedef struct packed {
    kac_ptr_t ptr;
    kac_ptr_t child;
    kac_len_t depth;
    logic     head;
  } ctx_walk_t;

  // True when no more than one bit is set
  function automatic logic at_most_one(logic [NumCtx-1:0] vector);
    return (vector & (vector - NumCtx'(1))) == '0;
  endfunction

  // One-hot to context number
  function automatic kac_ctx_t encode(logic [NumCtx-1:0] onehot);
    kac_ctx_t ctx;
    ctx = '0;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      if (onehot[c]) begin
        ctx |= kac_ctx_t'(c);
      end
    end
    return ctx;
  endfunction

  // Context control
  ctx_state_e [NumCtx-1:0] state_q;
  ctx_state_e [NumCtx-1:0] state_d;
  logic [NumCtx-1:0] fe_done_q;
  logic [NumCtx-1:0] fe_done_d;
  logic [NumCtx-1:0] wild_done_q;
  logic [NumCtx-1:0] wild_done_d;
  logic [NumCtx-1:0] abort_q;
  logic [NumCtx-1:0] abort_d;
  logic [NumCtx-1:0] overrun_q;
  logic [NumCtx-1:0] overrun_d;
  logic [NumCtx-1:0] parity_q;
  logic [NumCtx-1:0] parity_d;
  logic [NumCtx-1:0] stopped;
  logic [NumCtx-1:0] flush;

  // Context data
  ctx_info_t [NumCtx-1:0] info;
  ctx_info_t alloc_info;
  logic [NumCtx-1:0] info_we;
  ctx_walk_t [NumCtx-1:0] walk;
  ctx_walk_t [NumCtx-1:0] walk_d;
  logic [NumCtx-1:0] walk_we;
  kac_bound_t [NumCtx-1:0] budget;
  kac_bound_t [NumCtx-1:0] budget_d;
  logic [NumCtx-1:0] budget_we;
  logic [NumCtx-1:0] budget_empty;

  // Scheduling
  logic [NumCtx-1:0] ready;
  logic [NumCtx-1:0] ipv6;
  logic [NumCtx-1:0] bank;
  logic [1:0] bank_busy;
  logic [1:0][NumCtx-1:0] grant;
  logic grant_ipv6;
  logic [NumCtx-1:0] issued;
  logic [NumCtx-1:0] start_req;
  logic [NumCtx-1:0] start_sel;
  logic [NumCtx-1:0] finish_req;
  logic [NumCtx-1:0] finish_sel;

  // Lane decisions
  kac_lane_req_t [NumLanes-1:0] lane_req_d;
  kac_lane_req_t [NumLanes-1:0] lane_req_q;
  logic [NumLanes-1:0] trie_end;
  ctx_walk_t [NumLanes-1:0] lane_next;

  // Trie start ports, one per lane and one for idle contexts
  kac_ctx_t [NumPorts-1:0] port_ctx;
  logic [NumPorts-1:0] port_on;
  kac_best_t [NumPorts-1:0] port_best;
  logic [NumPorts-1:0] port_pop;
  logic [NumPorts-1:0] port_bypass;
  logic [NumPorts-1:0] port_wild;
  kac_ptr_t [NumPorts-1:0] port_ptr;
  start_e [NumPorts-1:0] port_result;
  kac_ptr_t [NumPorts-1:0] queue_ptr;
  kac_rule_t [NumPorts-1:0] queue_threshold;

  // Root unit transfers
  logic trie_fire;
  logic trie_take;
  logic push;
  logic start_any;
  logic [NumCtx-1:0] queue_nonempty;

  assign stopped = overrun_q | parity_q;

  // Scheduler inputs
  for (genvar c = 0; c < NumCtx; c++) begin : g_sched_in
    assign ready[c] = state_q[c] == CtxReady;
    assign ipv6[c] = info[c].key_type == KeyIpv6;
    assign bank[c] = walk[c].ptr.bank;
    assign start_req[c] = (state_q[c] == CtxStart) && !stopped[c] &&
        (queue_nonempty[c] || abort_q[c] || fe_done_q[c]);
    assign finish_req[c] = state_q[c] == CtxFinish;
    assign budget_empty[c] = budget[c] == '0;
  end

  assign bank_busy[0] = commit_i.valid && (commit_i.target == CommitNode0);
  assign bank_busy[1] = commit_i.valid && (commit_i.target == CommitNode1);

  kac_walk_sched u_sched (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(alloc_i.valid),
      .alloc_ctx_i  (alloc_i.ctx),
      .ready_i      (ready),
      .ipv6_i       (ipv6),
      .bank_i       (bank),
      .bank_busy_i  (bank_busy),
      .start_req_i  (start_req),
      .finish_req_i (finish_req),
      .grant_o      (grant),
      .grant_ipv6_o (grant_ipv6),
      .start_sel_o  (start_sel),
      .finish_sel_o (finish_sel)
  );

  assign issued = grant[0] | grant[1];

  // Node banks, where a commit takes its bank ahead of any read
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic                 ce;
    logic [NodeAddrW-1:0] read_addr;
    logic [ BankIdxW-1:0] addr;

    always_comb begin
      read_addr = '0;
      for (int unsigned c = 0; c < NumCtx; c++) begin
        read_addr |= grant[b][c] ? walk[c].ptr.addr : '0;
      end
    end

    assign ce   = bank_busy[b] || |grant[b];
    assign addr = bank_busy[b] ? commit_i.index[BankIdxW-1:0] : read_addr[BankIdxW-1:0];

    kac_ram_sp #(
        .Depth(NodeWords),
        .Width(NodeW)
    ) u_ram (
        .clk_i  (clk_i),
        .ce_i   (ce),
        .we_i   (bank_busy[b]),
        .addr_i (addr),
        .wdata_i(commit_i.data),
        .rdata_o(lane_word_o[b])
    );

    // Name the read for the compare lane; lane 1 idles under an IPv6 pair
    always_comb begin
      kac_ctx_t ctx;
      ctx = encode(grant[b]);
      lane_req_d[b] = '{
          valid: |grant[b] && !((b == 1) && grant_ipv6),
          ctx: ctx,
          key_type: info[ctx].key_type,
          depth: walk[ctx].depth
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_req_q <= '0;
    end else begin
      lane_req_q <= lane_req_d;
    end
  end

  assign lane_req_o = lane_req_q;

  // Key reads are addressed in the issue cycle, so the key and the word meet
  for (genvar l = 0; l < NumLanes; l++) begin : g_key_ctx
    assign key_ctx_o[l] = lane_req_d[l].ctx;
  end

  // Follow the verdict of each lane
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    // The walk needs no match flag, only stop and the pointers
    // verilator lint_off UNUSEDSIGNAL
    kac_lane_resp_t resp;
    // verilator lint_on UNUSEDSIGNAL
    kac_ptr_t       cur_child;
    kac_len_t       cur_depth;
    logic           cur_head;
    logic           list_end;
    logic           step;
    kac_ptr_t       child;

    assign resp = lane_resp_i[l];
    assign cur_child = walk[resp.ctx].child;
    assign cur_depth = walk[resp.ctx].depth;
    assign cur_head = walk[resp.ctx].head;
    assign list_end = resp.stop || kac_ptr_null(resp.next);
    assign step = resp.prio || list_end;
    assign child = (resp.prio || cur_head) ? resp.child : cur_child;
    assign trie_end[l] = (resp.prio && resp.stop) || (step && kac_ptr_null(child));

    // Save the head's child, then go down or along the list
    assign lane_next[l] = '{
            ptr: step ? child : resp.next,
            child: cur_head ? resp.child : cur_child,
            depth: step ? cur_depth + kac_len_t'(1) : cur_depth,
            head: step
        };

    assign port_ctx[l] = resp.ctx;
    assign port_on[l] = resp.valid && !resp.parity_error && trie_end[l];
    assign port_best[l] = resp.best;
  end

  // Root unit transfers
  assign trie_fire = trie_valid_i && trie_ready_o;
  assign trie_take = trie_fire && trie_i.has_trie && !stopped[trie_i.ctx] && !abort_q[trie_i.ctx];

  // Serve a waiting context, or else hand an arriving trie straight to an idle one
  assign start_any = |start_sel;
  assign port_ctx[IdlePort] = start_any ? encode(start_sel) : trie_i.ctx;
  assign port_on[IdlePort] = start_any || (trie_take && (state_q[trie_i.ctx] == CtxStart));
  assign port_best[IdlePort] = best_i[port_ctx[IdlePort]];

  // Pick each port's next trie: queue head, arriving trie, abort, wildcard, or none
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    kac_ctx_t  ctx;
    kac_wild_t wild;
    logic      nonempty;
    logic      incoming;
    logic      wild_turn;
    logic      cand;
    logic      cand_ok;
    kac_rule_t cand_threshold;

    assign ctx = port_ctx[p];
    assign wild = cfg_i[info[ctx].table_id].wild;
    assign nonempty = queue_nonempty[ctx];
    assign incoming = trie_take && (trie_i.ctx == ctx);
    assign wild_turn = !nonempty && !incoming && !abort_q[ctx] && fe_done_q[ctx] && !wild_done_q[ctx];

    assign port_pop[p] = port_on[p] && nonempty;
    assign port_bypass[p] = port_on[p] && !nonempty && incoming;
    assign port_wild[p] = port_on[p] && wild_turn;

    always_comb begin
      cand = 1'b1;
      cand_ok = 1'b1;
      port_ptr[p] = queue_ptr[p];
      cand_threshold = queue_threshold[p];
      if (!nonempty) begin
        if (incoming) begin
          port_ptr[p] = trie_i.ptr;
          cand_threshold = trie_i.threshold;
        end else begin
          cand = wild_turn;
          cand_ok = wild.valid && (wild.key_type == info[ctx].key_type);
          port_ptr[p] = wild.ptr;
          cand_threshold = wild.threshold;
        end
      end
    end

    // A null root or a beaten threshold skips the trie without a read
    always_comb begin
      if (cand) begin
        if (!cand_ok || kac_ptr_null(port_ptr[p]) || !kac_beats(cand_threshold, port_best[p])) begin
          port_result[p] = wild_turn ? StartFinish : StartWait;
        end else if (budget_empty[ctx]) begin
          port_result[p] = StartOverrun;
        end else begin
          port_result[p] = StartLoad;
        end
      end else if (abort_q[ctx]) begin
        port_result[p] = StartAbort;
      end else if (fe_done_q[ctx]) begin
        port_result[p] = StartFinish;
      end else begin
        port_result[p] = StartWait;
      end
    end
  end

  // Context transitions
  always_comb begin
    state_d = state_q;
    fe_done_d = fe_done_q;
    wild_done_d = wild_done_q;
    abort_d = abort_q;
    overrun_d = overrun_q;
    parity_d = parity_q;
    flush = '0;
    walk_we = '0;
    walk_d = walk;

    for (int unsigned c = 0; c < NumCtx; c++) begin
      logic lane_hit;
      logic lane_parity;
      logic lane_step;
      int unsigned lane;
      logic port_hit;
      int unsigned port;

      // Find this context's lane verdict or start port
      lane_hit = 1'b0;
      lane_parity = 1'b0;
      lane_step = 1'b0;
      lane = 0;
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (lane_resp_i[l].valid && (lane_resp_i[l].ctx == kac_ctx_t'(c))) begin
          lane_hit = 1'b1;
          lane_parity = lane_resp_i[l].parity_error;
          lane_step = !trie_end[l];
          lane = l;
        end
      end
      port_hit = 1'b0;
      port = IdlePort;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (port_on[p] && (port_ctx[p] == kac_ctx_t'(c))) begin
          port_hit = 1'b1;
          port = p;
        end
      end

      // Record what the root unit sent
      if (trie_fire && (trie_i.ctx == kac_ctx_t'(c))) begin
        if (trie_i.last) begin
          fe_done_d[c] = 1'b1;
        end
        if (trie_i.parity_error && !stopped[c]) begin
          abort_d[c] = 1'b1;
        end
      end

      unique case (state_q[c])
        CtxReady: begin
          if (issued[c]) begin
            state_d[c] = CtxRead;
          end
        end
        CtxRead: begin
          if (lane_hit) begin
            state_d[c] = CtxStart;
            if (lane_parity) begin
              parity_d[c] = 1'b1;
              flush[c] = 1'b1;
            end else if (lane_step) begin
              if (budget_empty[c]) begin
                overrun_d[c] = 1'b1;
                flush[c] = 1'b1;
              end else begin
                state_d[c] = CtxReady;
                walk_we[c] = 1'b1;
                walk_d[c]  = lane_next[lane];
              end
            end
          end
        end
        CtxStart: begin
          if (stopped[c] && fe_done_q[c]) begin
            state_d[c] = CtxFinish;
          end
        end
        CtxFinish: begin
          if (finish_sel[c]) begin
            state_d[c] = CtxIdle;
          end
        end
        default: ;
      endcase

      // Start the next trie where a port serves this context
      if (port_hit) begin
        wild_done_d[c] = wild_done_q[c] || port_wild[port];
        unique case (port_result[port])
          StartLoad: begin
            state_d[c] = CtxReady;
            walk_we[c] = 1'b1;
            walk_d[c]  = '{ptr: port_ptr[port], child: port_ptr[port], depth: '0, head: 1'b1};
          end
          StartOverrun: begin
            state_d[c] = CtxStart;
            overrun_d[c] = 1'b1;
            flush[c] = 1'b1;
          end
          StartAbort: begin
            state_d[c] = CtxStart;
            parity_d[c] = 1'b1;
            flush[c] = 1'b1;
          end
          StartFinish: state_d[c] = CtxFinish;
          default: state_d[c] = CtxStart;
        endcase
      end

      if (alloc_i.valid && (alloc_i.ctx == kac_ctx_t'(c))) begin
        state_d[c] = CtxStart;
        fe_done_d[c] = 1'b0;
        wild_done_d[c] = 1'b0;
        abort_d[c] = 1'b0;
        overrun_d[c] = 1'b0;
        parity_d[c] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {NumCtx{CtxIdle}};
      fe_done_q <= '0;
      wild_done_q <= '0;
      abort_q <= '0;
      overrun_q <= '0;
      parity_q <= '0;
    end else begin
      state_q <= state_d;
      fe_done_q <= fe_done_d;
      wild_done_q <= wild_done_d;
      abort_q <= abort_d;
      overrun_q <= overrun_d;
      parity_q <= parity_d;
    end
  end

  // Trie queue pool
  assign push = trie_take && !(|port_bypass) && !flush[trie_i.ctx];

  kac_walk_pool #(
      .Entries (PoolEntries),
      .NumPorts(NumPorts)
  ) u_pool (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .push_i          (push),
      .push_ctx_i      (trie_i.ctx),
      .push_ptr_i      (trie_i.ptr),
      .push_threshold_i(trie_i.threshold),
      .room_o          (trie_ready_o),
      .port_ctx_i      (port_ctx),
      .port_pop_i      (port_pop),
      .port_ptr_o      (queue_ptr),
      .port_threshold_o(queue_threshold),
      .flush_i         (flush),
      .nonempty_o      (queue_nonempty)
  );

  // Context data writes
  assign alloc_info = '{
          slot: alloc_i.slot,
          table_id: alloc_i.table_id,
          key_type: alloc_i.key_type
      };

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    logic       alloc_hit;
    ctx_info_t  info_q;
    ctx_walk_t  walk_q;
    kac_bound_t budget_q;

    assign alloc_hit = alloc_i.valid && (alloc_i.ctx == kac_ctx_t'(c));
    assign info_we[c] = alloc_hit;
    assign budget_we[c] = alloc_hit || issued[c];
    assign budget_d[c] = alloc_hit ? alloc_i.bound : budget_q - kac_bound_t'(1);

`ifdef FORMAL
    // Formal runs see a plain enable in place of the gated clock
    always_ff @(posedge clk_i) begin
      if (info_we[c]) begin
        info_q <= alloc_info;
      end
      if (walk_we[c]) begin
        walk_q <= walk_d[c];
      end
      if (budget_we[c]) begin
        budget_q <= budget_d[c];
      end
    end
`else
    logic info_clk;
    logic walk_clk;
    logic budget_clk;

    kac_clkgate u_info_gate (
        .clk_i(clk_i),
        .en_i (info_we[c]),
        .clk_o(info_clk)
    );

    kac_clkgate u_walk_gate (
        .clk_i(clk_i),
        .en_i (walk_we[c]),
        .clk_o(walk_clk)
    );

    kac_clkgate u_budget_gate (
        .clk_i(clk_i),
        .en_i (budget_we[c]),
        .clk_o(budget_clk)
    );

    always_ff @(posedge info_clk) begin
      info_q <= alloc_info;
    end

    always_ff @(posedge walk_clk) begin
      walk_q <= walk_d[c];
    end

    always_ff @(posedge budget_clk) begin
      budget_q <= budget_d[c];
    end
`endif

    assign info[c]   = info_q;
    assign walk[c]   = walk_q;
    assign budget[c] = budget_q;
  end

  // Completion
  always_comb begin
    kac_ctx_t ctx;
    ctx = encode(finish_sel);
    done_o = '{
        valid: |finish_sel,
        ctx: ctx,
        slot: info[ctx].slot,
        overrun: overrun_q[ctx],
        parity_error: parity_q[ctx]
    };
  end

  // Interface rules
  `KAC_ASSERT_KNOWN(lane_req_known_a, {lane_req_o[0].valid, lane_req_o[1].valid})
  `KAC_ASSERT_KNOWN(done_known_a, done_o.valid)
  `KAC_ASSERT_KNOWN(trie_ready_known_a, trie_ready_o)
  `KAC_ASSERT_HANDSHAKE(trie_in_a, trie_valid_i, trie_ready_o, trie_i)
  `KAC_ASSERT(
      lane_resp_state_a,
      (!lane_resp_i[0].valid || (state_q[lane_resp_i[0].ctx] == CtxRead)) && (!lane_resp_i[1].valid || (state_q[lane_resp_i[1].ctx] == CtxRead)))
  `KAC_ASSERT(lane_ipv6_a, lane_req_o[1].valid |-> (lane_req_o[1].key_type == KeyIpv4))
  `KAC_ASSERT(done_stopped_a, done_o.valid |-> !(done_o.overrun && done_o.parity_error))

`ifdef KAC_WALK_CHECKS
  // Reference state kept apart from the walk state
  logic [NumCtx-1:0] live_q;
  logic [NumCtx-1:0] front_q;
  logic [NumCtx-1:0] flight_q;
  logic [NumCtx-1:0] lane_ctx_hit;
  logic [NumCtx-1:0][BoundW:0] reads_q;
  kac_bound_t [NumCtx-1:0] bound_q;
  logic [NumCtx-1:0] bound_ok;
  logic alloc_ok;
  logic done_ok;
  logic done_clean;
  logic trie_ok;
  logic banks_ok;
  logic [NumCtx-1:0] busy;

  always_comb begin
    lane_ctx_hit = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      lane_ctx_hit |= lane_resp_i[l].valid ? (NumCtx'(1) << lane_resp_i[l].ctx) : '0;
    end
    for (int unsigned c = 0; c < NumCtx; c++) begin
      busy[c] = state_q[c] != CtxIdle;
      bound_ok[c] = !issued[c] || (reads_q[c] < (BoundW + 1)'(bound_q[c]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q   <= '0;
      front_q  <= '0;
      flight_q <= '0;
      reads_q  <= '0;
      bound_q  <= '0;
    end else begin
      flight_q <= issued | (flight_q & ~lane_ctx_hit);
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (issued[c]) begin
          reads_q[c] <= reads_q[c] + (BoundW + 1)'(1);
        end
      end
      if (trie_fire && trie_i.last) begin
        front_q[trie_i.ctx] <= 1'b1;
      end
      if (done_o.valid) begin
        live_q[done_o.ctx] <= 1'b0;
      end
      if (alloc_i.valid) begin
        live_q[alloc_i.ctx]  <= 1'b1;
        front_q[alloc_i.ctx] <= 1'b0;
        reads_q[alloc_i.ctx] <= '0;
        bound_q[alloc_i.ctx] <= alloc_i.bound;
      end
    end
  end

  // Lookups start on a free context and end once, with nothing left behind
  assign alloc_ok = !alloc_i.valid || (!live_q[alloc_i.ctx] && (state_q[alloc_i.ctx] == CtxIdle));
  assign done_ok = !done_o.valid || live_q[done_o.ctx];
  assign done_clean = !done_o.valid ||
      (front_q[done_o.ctx] && !queue_nonempty[done_o.ctx] && !flight_q[done_o.ctx] &&
       !lane_ctx_hit[done_o.ctx]);
  assign trie_ok = !trie_valid_i ||
      (live_q[trie_i.ctx] && !front_q[trie_i.ctx] && !(alloc_i.valid && (alloc_i.ctx == trie_i.ctx)));
  assign banks_ok = at_most_one(
      grant[0]
  ) && at_most_one(
      grant[1]
  ) && !(bank_busy[0] && |grant[0]) && !(bank_busy[1] && |grant[1]);

  `KAC_ASSERT(alloc_free_a, alloc_ok)
  `KAC_ASSERT(done_live_a, done_ok)
  `KAC_ASSERT(done_clean_a, done_clean)
  `KAC_ASSERT(trie_live_a, trie_ok)
  `KAC_ASSERT(one_flight_a, (issued & flight_q) == '0)
  `KAC_ASSERT(resp_flight_a, (lane_ctx_hit & ~flight_q) == '0)
  `KAC_ASSERT(read_bound_a, &bound_ok)
  `KAC_ASSERT(read_banks_a, banks_ok)
  `KAC_ASSERT(live_state_a, live_q == busy)

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (alloc_ok);
      assert (done_ok);
      assert (done_clean);
      assert ((issued & flight_q) == '0);
      assert ((lane_ctx_hit & ~flight_q) == '0);
      assert (&bound_ok);
      assert (banks_ok);
    end
  end
`endif
`endif

  `undef KAC_WALK_CHECKS

endmodule
