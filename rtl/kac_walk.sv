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
  logic [NumCtx-1:0] child_we;
  logic [NumCtx-1:0] lane_step;
  kac_bound_t [NumCtx-1:0] budget;
  kac_bound_t [NumCtx-1:0] budget_d;
  logic [NumCtx-1:0] budget_we;
  logic [NumCtx-1:0] budget_empty;

  // Scheduling
  logic [NumCtx-1:0] ready;
  logic [NumCtx-1:0] step_bid;
  logic [NumCtx-1:0] sched_ready;
  logic [NumCtx-1:0] ipv6;
  logic [NumCtx-1:0] bank;
  logic [NumCtx-1:0] sched_bank;
  logic [1:0] bank_busy;
  logic [1:0][NumCtx-1:0] grant;
  logic grant_ipv6;
  logic [NumCtx-1:0] issued;
  logic [NumCtx-1:0] finish_req;
  logic [NumCtx-1:0] finish_sel;

  // Lane decisions
  kac_lane_req_t [NumLanes-1:0] lane_req_d;
  kac_lane_req_t [NumLanes-1:0] lane_req_q;
  ctx_walk_t [NumLanes-1:0] issue_walk;
  ctx_walk_t [NumLanes-1:0] read_walk_q;
  ctx_walk_t [NumLanes-1:0] resp_walk_q;
  logic [NumLanes-1:0] trie_end;
  logic [NumLanes-1:0] lane_go;
  ctx_walk_t [NumLanes-1:0] lane_next;
  logic [NumLanes-1:0][NumCtx-1:0] lane_hit;
  logic [NumLanes-1:0][NumCtx-1:0] lane_bid;

  // Trie starts
  logic [NumCtx-1:0] start_on;
  logic [NumCtx-1:0] bypass;
  start_e [NumCtx-1:0] start_result;

  // Root unit transfers
  logic trie_fire;
  logic trie_take;
  logic [NumCtx-1:0] take;
  logic push;

  // Trie queues
  logic [NumCtx-1:0] pop;
  logic [NumCtx-1:0] head_valid;
  kac_ptr_t [NumCtx-1:0] head_ptr;
  kac_rule_t [NumCtx-1:0] head_threshold;
  logic [NumCtx-1:0] queued;
  logic [NumCtx-1:0] load_req;
  logic [NumCtx-1:0] load_sel;
  logic [NumCtx-1:0] wild_req;
  logic [NumCtx-1:0] wild_sel;
  kac_ctx_t wild_ctx;
  kac_wild_t wild;
  logic wild_ok;

  assign stopped = overrun_q | parity_q;

  // Scheduler inputs. A context whose verdict goes on within its trie bids in the verdict cycle
  // with the bank of its next pointer, which saves a cycle on every dependent read.
  for (genvar c = 0; c < NumCtx; c++) begin : g_sched_in
    assign ready[c] = state_q[c] == CtxReady;
    assign ipv6[c] = info[c].key_type == KeyIpv6;
    assign bank[c] = walk[c].ptr.bank;
    assign finish_req[c] = state_q[c] == CtxFinish;
    assign budget_empty[c] = budget[c] == '0;

    assign step_bid[c] = ((lane_hit[0][c] && lane_go[0]) || (lane_hit[1][c] && lane_go[1])) &&
        !budget_empty[c];
    assign lane_bid[0][c] = lane_hit[0][c] && step_bid[c];
    assign lane_bid[1][c] = lane_hit[1][c] && step_bid[c];
    assign sched_ready[c] = ready[c] || step_bid[c];
    assign sched_bank[c] = lane_hit[0][c] ? lane_next[0].ptr.bank :
        lane_hit[1][c] ? lane_next[1].ptr.bank : bank[c];
  end

  assign bank_busy[0] = commit_i.valid && (commit_i.target == CommitNode0);
  assign bank_busy[1] = commit_i.valid && (commit_i.target == CommitNode1);

  kac_walk_sched u_sched (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(alloc_i.valid),
      .alloc_ctx_i  (alloc_i.ctx),
      .ready_i      (sched_ready),
      .ipv6_i       (ipv6),
      .bank_i       (sched_bank),
      .bank_busy_i  (bank_busy),
      .finish_req_i (finish_req),
      .load_req_i   (load_req),
      .grant_o      (grant),
      .grant_ipv6_o (grant_ipv6),
      .finish_sel_o (finish_sel),
      .load_sel_o   (load_sel)
  );

  assign issued = grant[0] | grant[1];

  // Node banks, where a commit takes its bank ahead of any read
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic                 ce;
    logic [NodeAddrW-1:0] read_addr;
    logic [ BankIdxW-1:0] addr;

    // Select the granted context's walk state, or the next step of a lane's verdict
    always_comb begin
      issue_walk[b] = '0;
      for (int unsigned c = 0; c < NumCtx; c++) begin
        issue_walk[b] |= (grant[b][c] && !step_bid[c]) ? walk[c] : '0;
      end
      for (int unsigned l = 0; l < NumLanes; l++) begin
        issue_walk[b] |= |(grant[b] & lane_bid[l]) ? lane_next[l] : '0;
      end
    end

    assign read_addr = issue_walk[b].ptr.addr;

    assign ce = bank_busy[b] || |grant[b];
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
          depth: issue_walk[b].depth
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

  // Carry the walk state along with each read
  always_ff @(posedge clk_i) begin
    read_walk_q <= issue_walk;
    resp_walk_q <= read_walk_q;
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
    assign cur_child = resp_walk_q[l].child;
    assign cur_depth = resp_walk_q[l].depth;
    assign cur_head = resp_walk_q[l].head;
    assign list_end = resp.stop || kac_ptr_null(resp.next);
    assign step = resp.prio || list_end;
    assign child = (resp.prio || cur_head) ? resp.child : cur_child;
    assign trie_end[l] = (resp.prio && resp.stop) || (step && kac_ptr_null(child));
    assign lane_go[l] = !resp.parity_error && !trie_end[l];

    // Save the head's child, then go down or along the list
    assign lane_next[l] = '{
            ptr: step ? child : resp.next,
            child: cur_head ? resp.child : cur_child,
            depth: step ? cur_depth + kac_len_t'(1) : cur_depth,
            head: step
        };

    for (genvar c = 0; c < NumCtx; c++) begin : g_hit
      assign lane_hit[l][c] = resp.valid && (resp.ctx == kac_ctx_t'(c));
    end
  end

  // Root unit transfers
  assign trie_fire = trie_valid_i && trie_ready_o;
  assign trie_take = trie_fire && trie_i.has_trie && !stopped[trie_i.ctx] && !abort_q[trie_i.ctx];
  assign take = trie_take ? (NumCtx'(1) << trie_i.ctx) : '0;

  // Start the next trie where a lane ends one or where the context waits for one
  for (genvar c = 0; c < NumCtx; c++) begin : g_start
    logic      lane_end;
    logic      has_head;
    logic      incoming;
    logic      cand;
    kac_ptr_t  cand_ptr;
    kac_rule_t cand_threshold;
    kac_best_t cand_best;

    assign lane_end = (lane_hit[0][c] && !lane_resp_i[0].parity_error && trie_end[0]) ||
        (lane_hit[1][c] && !lane_resp_i[1].parity_error && trie_end[1]);
    assign start_on[c] = lane_end || ((state_q[c] == CtxStart) && !stopped[c]);

    // Take the queue head, or else an arriving trie when the queue is empty
    assign has_head = head_valid[c];
    assign incoming = take[c] && !queued[c];
    assign cand = has_head || incoming;
    assign cand_ptr = has_head ? head_ptr[c] : trie_i.ptr;
    assign cand_threshold = has_head ? head_threshold[c] : trie_i.threshold;
    assign cand_best = lane_hit[0][c] ? lane_resp_i[0].best :
        lane_hit[1][c] ? lane_resp_i[1].best : best_i[c];

    assign pop[c] = start_on[c] && has_head;
    assign bypass[c] = start_on[c] && incoming;

    // A null root or a beaten threshold skips the trie without a read. Only the
    // wildcard trie is queued once the wildcard is done, so its skip finishes.
    always_comb begin
      if (cand) begin
        if (kac_ptr_null(cand_ptr) || !kac_beats(cand_threshold, cand_best)) begin
          start_result[c] = wild_done_q[c] ? StartFinish : StartWait;
        end else if (budget_empty[c]) begin
          start_result[c] = StartOverrun;
        end else begin
          start_result[c] = StartLoad;
        end
      end else if (queued[c]) begin
        start_result[c] = StartWait;
      end else if (abort_q[c]) begin
        start_result[c] = StartAbort;
      end else if (fe_done_q[c] && wild_done_q[c]) begin
        start_result[c] = StartFinish;
      end else begin
        start_result[c] = StartWait;
      end
    end

    // Write the next step from a lane, or else the root of the next trie. Only lanes
    // write the saved child, because a head word never reads it.
    assign lane_step[c] = (lane_hit[0][c] && !trie_end[0]) || (lane_hit[1][c] && !trie_end[1]);
    assign child_we[c]  = walk_we[c] && lane_step[c];

    always_comb begin
      walk_d[c] = lane_hit[0][c] ? lane_next[0] : lane_next[1];
      if (!lane_step[c]) begin
        walk_d[c].ptr   = cand_ptr;
        walk_d[c].depth = '0;
        walk_d[c].head  = 1'b1;
      end
    end
  end

  // Context transitions
  always_comb begin
    state_d = state_q;
    fe_done_d = fe_done_q;
    wild_done_d = wild_done_q | wild_sel;
    abort_d = abort_q;
    overrun_d = overrun_q;
    parity_d = parity_q;
    flush = '0;
    walk_we = '0;

    for (int unsigned c = 0; c < NumCtx; c++) begin
      logic resp_hit;
      logic resp_parity;
      logic resp_step;

      // Find this context's lane verdict
      resp_hit = 1'b0;
      resp_parity = 1'b0;
      resp_step = 1'b0;
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (lane_hit[l][c]) begin
          resp_hit = 1'b1;
          resp_parity = lane_resp_i[l].parity_error;
          resp_step = !trie_end[l];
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
          if (resp_hit) begin
            state_d[c] = CtxStart;
            if (resp_parity) begin
              parity_d[c] = 1'b1;
              flush[c] = 1'b1;
            end else if (resp_step) begin
              if (budget_empty[c]) begin
                overrun_d[c] = 1'b1;
                flush[c] = 1'b1;
              end else begin
                state_d[c] = issued[c] ? CtxRead : CtxReady;
                walk_we[c] = 1'b1;
              end
            end
          end
        end
        CtxStart: begin
          if (stopped[c] && fe_done_q[c] && !queued[c]) begin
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

      // Start the next trie
      if (start_on[c]) begin
        unique case (start_result[c])
          StartLoad: begin
            state_d[c] = CtxReady;
            walk_we[c] = 1'b1;
          end
          StartOverrun: begin
            state_d[c] = CtxStart;
            overrun_d[c] = 1'b1;
            flush[c] = 1'b1;
          end
          // An aborted context already refuses tries and its wildcard, so no flush is needed
          StartAbort: begin
            state_d[c]  = CtxStart;
            parity_d[c] = 1'b1;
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

  // Ask for the wildcard trie once the front end is done and the queue is empty
  for (genvar c = 0; c < NumCtx; c++) begin : g_wild_req
    assign wild_req[c] = (state_q[c] != CtxIdle) && (state_q[c] != CtxFinish) && fe_done_d[c] &&
        !wild_done_q[c] && !abort_d[c] && !stopped[c] && !flush[c] && !take[c];
  end

  // Read the wildcard register of the context the pool serves
  assign wild_ctx = encode(wild_sel);
  assign wild = cfg_i[info[wild_ctx].table_id].wild;
  assign wild_ok = wild.valid && (wild.key_type == info[wild_ctx].key_type) && !kac_ptr_null(
      wild.ptr
  );

  // Trie queue pool
  assign push = trie_take && !(|bypass) && !flush[trie_i.ctx];

  kac_walk_pool #(
      .Entries(PoolEntries)
  ) u_pool (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .push_i          (push),
      .push_ctx_i      (trie_i.ctx),
      .push_ptr_i      (trie_i.ptr),
      .push_threshold_i(trie_i.threshold),
      .room_o          (trie_ready_o),
      .pop_i           (pop),
      .stop_i          (stopped),
      .wild_req_i      (wild_req),
      .wild_sel_o      (wild_sel),
      .wild_ok_i       (wild_ok),
      .wild_ptr_i      (wild.ptr),
      .wild_threshold_i(wild.threshold),
      .load_req_o      (load_req),
      .load_sel_i      (load_sel),
      .head_valid_o    (head_valid),
      .head_ptr_o      (head_ptr),
      .head_threshold_o(head_threshold),
      .queued_o        (queued)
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
    kac_ptr_t   ptr_q;
    kac_len_t   depth_q;
    logic       head_q;
    kac_ptr_t   child_q;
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
        ptr_q   <= walk_d[c].ptr;
        depth_q <= walk_d[c].depth;
        head_q  <= walk_d[c].head;
      end
      if (child_we[c]) begin
        child_q <= walk_d[c].child;
      end
      if (budget_we[c]) begin
        budget_q <= budget_d[c];
      end
    end
`else
    logic info_clk;
    logic walk_clk;
    logic child_clk;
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

    kac_clkgate u_child_gate (
        .clk_i(clk_i),
        .en_i (child_we[c]),
        .clk_o(child_clk)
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
      ptr_q   <= walk_d[c].ptr;
      depth_q <= walk_d[c].depth;
      head_q  <= walk_d[c].head;
    end

    always_ff @(posedge child_clk) begin
      child_q <= walk_d[c].child;
    end

    always_ff @(posedge budget_clk) begin
      budget_q <= budget_d[c];
    end
`endif

    assign info[c]   = info_q;
    assign walk[c]   = '{ptr: ptr_q, child: child_q, depth: depth_q, head: head_q};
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

  // A context that stops in this cycle takes neither a pushed trie nor its wildcard trie
  `KAC_ASSERT(stop_no_push_a,
              push |-> !(overrun_d[trie_i.ctx] || parity_d[trie_i.ctx]) || stopped[trie_i.ctx])
  `KAC_ASSERT(stop_no_wild_a, ((overrun_d | parity_d) & ~stopped & wild_sel) == '0)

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
      (front_q[done_o.ctx] && !queued[done_o.ctx] && !flight_q[done_o.ctx] &&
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
  `KAC_ASSERT(one_flight_a, (issued & flight_q & ~lane_ctx_hit) == '0)
  `KAC_ASSERT(resp_flight_a, (lane_ctx_hit & ~flight_q) == '0)
  `KAC_ASSERT(read_bound_a, &bound_ok)
  `KAC_ASSERT(read_banks_a, banks_ok)
  `KAC_ASSERT(live_state_a, live_q == busy)

  // An idle context holds no trie, so the pool is empty once every context is idle
  `KAC_ASSERT(idle_queue_a, (queued & ~busy) == '0)

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (alloc_ok);
      assert (done_ok);
      assert (done_clean);
      assert ((issued & flight_q & ~lane_ctx_hit) == '0);
      assert ((lane_ctx_hit & ~flight_q) == '0);
      assert (&bound_ok);
      assert (banks_ok);
    end
  end
`endif

  // The proof harness states the same invariants on its own, so these stay out of formal runs
`ifndef FORMAL
  kac_lane_req_t [NumLanes-1:0] resp_req_q;
  logic stall_q;
  kac_ctx_t stall_ctx_q;
  logic [NumCtx-1:0] idle;
  logic [NumCtx-1:0] starting;
  logic [NumCtx-1:0] reading;
  logic [NumCtx-1:0] finishing;
  logic [NumCtx-1:0] state_legal;
  logic [NumCtx-1:0] pending_ok;
  logic [NumCtx-1:0] count_ok;
  logic [NumLanes-1:0] resp_due_ok;
  logic lanes_ok;

  // Name the reads whose verdicts are due in this cycle, and the context of a stalled trie
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_req_q  <= '0;
      stall_q     <= 1'b0;
      stall_ctx_q <= '0;
    end else begin
      resp_req_q  <= lane_req_q;
      stall_q     <= trie_valid_i && !trie_ready_o;
      stall_ctx_q <= trie_i.ctx;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      int unsigned pending;

      // Decode the state
      idle[c] = state_q[c] == CtxIdle;
      starting[c] = state_q[c] == CtxStart;
      reading[c] = state_q[c] == CtxRead;
      finishing[c] = state_q[c] == CtxFinish;
      state_legal[c] = state_q[c] <= CtxFinish;

      // Count the lanes that name this context, one stage after issue and at the verdict
      pending = 0;
      for (int unsigned l = 0; l < NumLanes; l++) begin
        pending += 32'(lane_req_q[l].valid && (lane_req_q[l].ctx == kac_ctx_t'(c)));
        pending += 32'(resp_req_q[l].valid && (resp_req_q[l].ctx == kac_ctx_t'(c)));
      end
      pending_ok[c] = pending == 32'(reading[c]);

      // Check the reads taken against the bound and the remaining budget
      count_ok[c] = !live_q[c] ||
          ((reads_q[c] + (BoundW + 1)'(budget[c]) == (BoundW + 1)'(bound_q[c])) &&
           (reads_q[c] <= (BoundW + 1)'(bound_q[c])));
    end

    for (int unsigned l = 0; l < NumLanes; l++) begin
      resp_due_ok[l] = (lane_resp_i[l].valid == resp_req_q[l].valid) &&
          (!lane_resp_i[l].valid || (lane_resp_i[l].ctx == resp_req_q[l].ctx));
    end

    lanes_ok = (!lane_req_q[0].valid || live_q[lane_req_q[0].ctx]) &&
        (!lane_req_q[1].valid || live_q[lane_req_q[1].ctx]) &&
        !(lane_req_q[0].valid && lane_req_q[1].valid && (lane_req_q[0].ctx == lane_req_q[1].ctx));
  end

  // Context state against the reference state
  `KAC_ASSERT(state_legal_a, &state_legal)
  `KAC_ASSERT(front_done_a, fe_done_q == front_q)
  `KAC_ASSERT(flight_state_a, flight_q == reading)
  `KAC_ASSERT(stop_cause_a, (overrun_q & parity_q) == '0)
  `KAC_ASSERT(stop_state_a, (live_q & stopped & ~(starting | finishing)) == '0)
  `KAC_ASSERT(wild_front_a, (wild_done_q & ~fe_done_q) == '0)
  `KAC_ASSERT(finish_front_a, (finishing & ~fe_done_q) == '0)

  // A stalled trie still belongs to a live lookup whose front end is running
  `KAC_ASSERT(trie_held_a, !stall_q || (live_q[stall_ctx_q] && !front_q[stall_ctx_q]))

  // Reads in flight, their lanes and the read count
  `KAC_ASSERT(lane_resp_due_a, &resp_due_ok)
  `KAC_ASSERT(pending_read_a, &pending_ok)
  `KAC_ASSERT(lane_req_live_a, lanes_ok)
  `KAC_ASSERT(read_count_a, &count_ok)
  `KAC_ASSERT(ready_budget_a, (ready & budget_empty) == '0)

  // Queues of idle and finishing contexts, and of contexts past their wildcard trie
  `KAC_ASSERT(rest_queue_a, ((idle | finishing) & (queued | u_pool.step_q)) == '0)
  `KAC_ASSERT(wild_queue_a, (live_q & wild_done_q & (u_pool.listed_q | u_pool.fill_q)) == '0)
`endif

  // Keep the cover points out of the formal runs, whose cover task would have to reach them all
  // at the reduced sizes of the proof
`ifndef FORMAL
  logic [NumCtx-1:0] trie_skipped;
  logic [NumCtx-1:0] wild_searched;
  logic [NumCtx-1:0] wild_skipped;
  logic [NumCtx-1:0] overrun_at_bound;
  logic              trie_discarded;

  // Classify each trie start
  for (genvar c = 0; c < NumCtx; c++) begin : g_cover
    logic live_start;
    logic beaten;

    assign live_start = start_on[c] && g_start[c].cand && !kac_ptr_null(g_start[c].cand_ptr);
    assign beaten = !kac_beats(g_start[c].cand_threshold, g_start[c].cand_best);
    assign trie_skipped[c] = live_start && !wild_done_q[c] && beaten;
    assign wild_searched[c] = live_start && wild_done_q[c] && (start_result[c] == StartLoad);
    assign wild_skipped[c] = live_start && wild_done_q[c] && beaten;
    assign overrun_at_bound[c] = overrun_d[c] && !overrun_q[c] && (bound_q[c] != '0) &&
        (reads_q[c] == (BoundW + 1)'(bound_q[c]));
  end

  // A stopped context drops an arriving trie or one from its queue
  assign trie_discarded = (trie_fire && trie_i.has_trie &&
                           (stopped[trie_i.ctx] || abort_q[trie_i.ctx] || flush[trie_i.ctx])) ||
      |(load_sel & stopped);

  // Tries and the wildcard trie
  `KAC_COVER(walk_trie_skipped_by_best, |trie_skipped)
  `KAC_COVER(walk_wild_searched, |wild_searched)
  `KAC_COVER(walk_wild_skipped, |wild_skipped)
  `KAC_COVER(walk_wild_invalid, |wild_sel && !wild.valid)
  `KAC_COVER(walk_wild_other_type,
             |wild_sel && wild.valid && (wild.key_type != info[wild_ctx].key_type))

  // Pool and banks
  `KAC_COVER(walk_pool_full, trie_valid_i && !trie_ready_o)
  `KAC_COVER(walk_both_banks, |grant[0] && |grant[1] && !grant_ipv6)
  `KAC_COVER(walk_pair_ipv4_contend, |(ready & ipv6) && |(ready & ~ipv6) && (bank_busy == 2'b00))

  // A verdict that steps down the trie issues the next read at once, or loses its bank and waits
  `KAC_COVER(walk_step_issue, |(step_bid & issued))
  `KAC_COVER(walk_step_waits, |(step_bid & ~issued))

  // Errors
  `KAC_COVER(err_overrun_at_bound, |overrun_at_bound)
  `KAC_COVER(err_stopped_discards_trie, trie_discarded)

  // A commit holds back a read of the same word
  logic commit_meets_read;

  always_comb begin
    commit_meets_read = 1'b0;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      for (int unsigned b = 0; b < 2; b++) begin
        commit_meets_read |= bank_busy[b] && ready[c] && (ipv6[c] || (bank[c] == 1'(b))) &&
            (walk[c].ptr.addr == commit_i.index);
      end
    end
  end

  `KAC_COVER(host_commit_read_node, commit_meets_read)
`endif
`endif

  `undef KAC_WALK_CHECKS

endmodule
