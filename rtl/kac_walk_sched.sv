// Walk scheduler and context age

module kac_walk_sched
  import kac_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              alloc_valid_i,
    input  kac_ctx_t                          alloc_ctx_i,
    input  logic     [NumCtx-1:0]             ready_i,
    input  logic     [NumCtx-1:0]             ipv6_i,
    input  logic     [NumCtx-1:0]             bank_i,
    input  logic     [       1:0]             bank_busy_i,
    input  logic     [NumCtx-1:0]             finish_req_i,
    input  logic     [NumCtx-1:0]             load_req_i,
    output logic     [       1:0][NumCtx-1:0] grant_o,
    output logic                              grant_ipv6_o,
    output logic     [NumCtx-1:0]             finish_sel_o,
    output logic     [NumCtx-1:0]             load_sel_o
);

  `include "kac_assert.svh"

  // older[i][j] is set when context i was admitted before context j
  logic [NumCtx-1:0][NumCtx-1:0] older;

  // Keep one age bit per pair of contexts
  for (genvar i = 0; i < NumCtx; i++) begin : g_row
    for (genvar j = 0; j < NumCtx; j++) begin : g_col
      if (i < j) begin : g_pair
        logic older_q;

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            older_q <= 1'b0;
          end else if (alloc_valid_i && (alloc_ctx_i == kac_ctx_t'(i))) begin
            older_q <= 1'b0;
          end else if (alloc_valid_i && (alloc_ctx_i == kac_ctx_t'(j))) begin
            older_q <= 1'b1;
          end
        end

        assign older[i][j] = older_q;
        assign older[j][i] = !older_q;
      end else if (i == j) begin : g_self
        assign older[i][j] = 1'b0;
      end
    end
  end

  // True when no more than one bit is set
  function automatic logic at_most_one(logic [NumCtx-1:0] vector);
    return (vector & (vector - NumCtx'(1))) == '0;
  endfunction

  // True when the age relation is transitive
  function automatic logic ordered(logic [NumCtx-1:0][NumCtx-1:0] age);
    for (int unsigned i = 0; i < NumCtx; i++) begin
      for (int unsigned j = 0; j < NumCtx; j++) begin
        if (age[i][j] && ((age[j] & ~age[i]) != '0)) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Pick the oldest member of a set
  function automatic logic [NumCtx-1:0] oldest(logic [NumCtx-1:0] set,
                                               logic [NumCtx-1:0][NumCtx-1:0] age);
    logic [NumCtx-1:0] sel;
    for (int unsigned i = 0; i < NumCtx; i++) begin
      logic beaten;
      beaten = 1'b0;
      for (int unsigned j = 0; j < NumCtx; j++) begin
        beaten |= set[j] && age[j][i];
      end
      sel[i] = set[i] && !beaten;
    end
    return sel;
  endfunction

  logic [NumCtx-1:0] oldest_ready;
  logic [NumCtx-1:0] ipv4_ready;
  logic [1:0][NumCtx-1:0] ipv4_pick;

  // Compute the IPv6 and per-bank IPv4 candidates in parallel
  assign oldest_ready = oldest(ready_i, older);
  assign ipv4_ready   = ready_i & ~ipv6_i;
  assign ipv4_pick[0] = oldest(ipv4_ready & ~bank_i, older);
  assign ipv4_pick[1] = oldest(ipv4_ready & bank_i, older);

  // An IPv6 pair needs both banks and goes only to the oldest ready context
  assign grant_ipv6_o = |(oldest_ready & ipv6_i) && !(|bank_busy_i);

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign grant_o[b] = bank_busy_i[b] ? '0 : (grant_ipv6_o ? oldest_ready : ipv4_pick[b]);
  end

  // Serve queue loads oldest first, and completions in context order
  assign load_sel_o = oldest(load_req_i, older);

  always_comb begin
    finish_sel_o = '0;
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (finish_req_i[c]) begin
        finish_sel_o = NumCtx'(1) << c;
      end
    end
  end

  // Grants
  `KAC_ASSERT(grant_onehot0_a, at_most_one(grant_o[0]) && at_most_one(grant_o[1]))
  `KAC_ASSERT(grant_ready_a, ((grant_o[0] | grant_o[1]) & ~ready_i) == '0)
  `KAC_ASSERT(grant_busy_a, !(bank_busy_i[0] && |grant_o[0]) && !(bank_busy_i[1] && |grant_o[1]))
  `KAC_ASSERT(grant_bank_a,
              ((grant_o[0] & bank_i & ~ipv6_i) | (grant_o[1] & ~bank_i & ~ipv6_i)) == '0)
  `KAC_ASSERT(grant_ipv6_a, grant_ipv6_o == |((grant_o[0] | grant_o[1]) & ipv6_i))
  `KAC_ASSERT(grant_ipv6_pair_a, grant_ipv6_o |-> (grant_o[0] == grant_o[1]))
  `KAC_ASSERT(grant_oldest_a,
              (bank_busy_i == 2'b00) |-> ((oldest_ready & ~(grant_o[0] | grant_o[1])) == '0))
  `KAC_ASSERT(select_a, at_most_one(finish_sel_o) && ((finish_sel_o & ~finish_req_i) == '0))
  `KAC_ASSERT(select_progress_a, |finish_req_i == |finish_sel_o)
  `KAC_ASSERT(load_select_a, at_most_one(load_sel_o
              ) && ((load_sel_o & ~load_req_i) == '0) && (|load_req_i == |load_sel_o))

  // Admission ages
  `KAC_ASSERT(age_order_a, ordered(older))

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (at_most_one(grant_o[0]) && at_most_one(grant_o[1]));
      assert (((grant_o[0] | grant_o[1]) & ~ready_i) == '0);
      assert (!(bank_busy_i[0] && |grant_o[0]) && !(bank_busy_i[1] && |grant_o[1]));
      assert (((grant_o[0] & bank_i & ~ipv6_i) | (grant_o[1] & ~bank_i & ~ipv6_i)) == '0);
      assert (!grant_ipv6_o || (grant_o[0] == grant_o[1]));
      assert ((bank_busy_i != 2'b00) || ((oldest_ready & ~(grant_o[0] | grant_o[1])) == '0));
      assert (at_most_one(finish_sel_o) && ((finish_sel_o & ~finish_req_i) == '0));
      assert (|finish_req_i == |finish_sel_o);
      assert (at_most_one(load_sel_o) && ((load_sel_o & ~load_req_i) == '0));
      assert (|load_req_i == |load_sel_o);
    end
  end
`endif

endmodule
