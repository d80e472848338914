// LPM node compare and branch select

`include "kac_assert.svh"

module kac_lpm_node
  import kac_lpm_pkg::*;
#(
    parameter int unsigned NodeWords = LpmNodeWordsFull
) (
    input logic clk_i,
    input logic rst_ni,

    // Node word in its RAM data cycle, with the key of its context
    input kac_lpm_read_t read_i,
    input kac_lpm_node_t node_i,
    input kac_lpm_addr_t key_addr_i,

    // Outcome to the walk
    output kac_lpm_step_t step_o
);

  localparam int unsigned PtrSpace = 1 << LpmPtrW;

  // Compare stage
  logic               [   NodeDataW-1:0] data;
  logic               [ParitySlices-1:0] slice_error_d;
  logic               [    NodeKeys-1:0] key_below_d;

  // Stage registers
  logic                                  valid_q;
  kac_lpm_ctx_t                          ctx_q;
  logic                                  last_q;
  logic               [ParitySlices-1:0] slice_error_q;
  logic               [    NodeKeys-1:0] key_below_q;
  kac_lpm_kind_e                         kind_q;
  kac_lpm_branch_t                       count_q;
  kac_lpm_slot_t      [      Fanout-1:0] slot_q;

  // Select stage
  kac_lpm_branch_t                       branch;
  kac_lpm_slot_t                         slot;
  kac_lpm_ptr_t                          child;
  logic                                  parity_error;
  logic                                  kind_error;
  logic                                  range_error;
  logic                                  format_error;
  kac_lpm_leaf_slot_t                    result;

  // Drop the parity bits, leaving the sliced data
  assign data = NodeDataW'(node_i);

  // Check parity per key slice
  for (genvar s = 0; s < NodeKeys; s++) begin : gen_key_parity
    assign slice_error_d[s] = ^{data[s*LpmAddrW+:LpmAddrW], node_i.parity[s]};
  end

  // Check parity of kind, count and slots
  assign slice_error_d[ParitySlices-1] = ^{data[TailSliceLsb+:TailSliceW],
                                           node_i.parity[ParitySlices-1]};

  // Compare the address with every key
  for (genvar i = 0; i < NodeKeys; i++) begin : gen_compare
    assign key_below_d[i] = (key_addr_i >= node_i.key[i]);
  end

  // Register the read strobe
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      ctx_q   <= '0;
      last_q  <= 1'b0;
    end else begin
      valid_q <= read_i.valid;
      ctx_q   <= read_i.ctx;
      last_q  <= read_i.last;
    end
  end

  // Register the node fields, qualified by valid_q
  always_ff @(posedge clk_i) begin
    slice_error_q <= slice_error_d;
    key_below_q   <= key_below_d;
    kind_q        <= node_i.kind;
    count_q       <= node_i.count;
    slot_q        <= node_i.slot;
  end

  // Count used keys not above the address
  always_comb begin
    branch = '0;
    for (int unsigned i = 0; i < NodeKeys; i++) begin
      if (key_below_q[i] && (BranchW'(i) < count_q)) begin
        branch = branch + 1'b1;
      end
    end
  end

  // Select the slot of the branch
  assign slot = slot_q[branch];
  assign child = slot[LpmPtrW-1:0];

  // Check the node against its level
  assign parity_error = valid_q && (|slice_error_q);
  assign kind_error = last_q ? (kind_q != KindLeaf) : (kind_q != KindInternal);

  // Check the child pointer only where the memory is smaller than its range
  if (NodeWords < PtrSpace) begin : gen_range_check
    assign range_error = !last_q && (kind_q == KindInternal) && (32'(child) >= NodeWords);
    `KAC_COVER(node_cover_pointer_range, valid_q && !parity_error && range_error)
  end else begin : gen_no_range_check
    assign range_error = 1'b0;
  end

  assign format_error = valid_q && !parity_error && (kind_error || range_error);

  // Drive the step
  always_comb begin
    result = kac_lpm_leaf_slot_t'(slot);
    if (parity_error || format_error) begin
      result.hit = 1'b0;
    end
  end

  assign step_o = '{
          valid: valid_q,
          ctx: ctx_q,
          done: valid_q && (last_q || parity_error || format_error),
          next: child,
          result: result,
          parity_error: parity_error,
          format_error: format_error
      };

  // Parameter range
  `KAC_STATIC_ASSERT(node_words_range, (NodeWords >= 2) && (NodeWords <= PtrSpace))

  // Pipeline checks
  `KAC_ASSERT_KNOWN(node_step_valid_known, step_o.valid)
  `KAC_ASSERT(node_key_known, read_i.valid |-> !$isunknown({read_i.ctx, read_i.last, key_addr_i}))
  `KAC_ASSERT(node_step_follows_read, read_i.valid |=> step_o.valid)
  `KAC_ASSERT(node_step_ctx, read_i.valid |=> (step_o.ctx == $past(read_i.ctx)))
  `KAC_ASSERT(node_no_step_without_read, !read_i.valid |=> !step_o.valid)
  `KAC_ASSERT(node_branch_used, step_o.valid |-> (branch <= count_q))
  `KAC_ASSERT(node_one_error, !(step_o.parity_error && step_o.format_error))
  `KAC_ASSERT(node_error_ends,
              (step_o.parity_error || step_o.format_error) |-> step_o.done && !step_o.result.hit)
  `KAC_ASSERT(node_last_ends, step_o.valid && last_q |-> step_o.done)
  `KAC_ASSERT(node_next_in_range, step_o.valid && !step_o.done |-> (32'(step_o.next) < NodeWords))

  // Branch at internal nodes and leaves
  for (genvar b = 0; b < Fanout; b++) begin : gen_branch_cover
    `KAC_COVER(node_cover_internal,
               valid_q && !parity_error && (kind_q == KindInternal) && (branch == BranchW'(b)))
    `KAC_COVER(node_cover_leaf,
               valid_q && !parity_error && (kind_q == KindLeaf) && (branch == BranchW'(b)))
  end

  // Parity error in each slice
  for (genvar s = 0; s < ParitySlices; s++) begin : gen_parity_cover
    `KAC_COVER(node_cover_slice, valid_q && slice_error_q[s])
  end

  // Format errors, and parity over format
  `KAC_COVER(node_cover_kind_last, format_error && last_q && (kind_q != KindLeaf))
  `KAC_COVER(node_cover_kind_above, format_error && !last_q && (kind_q != KindInternal))
  `KAC_COVER(node_cover_parity_wins, parity_error && (kind_error || range_error))

endmodule
