// Walk scheduler in its walk environment

module kac_walk_sched_env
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

  logic [NumCtx-1:0] allocated_q;

  // Mark each context allocated since reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allocated_q <= '0;
    end else if (alloc_valid_i) begin
      allocated_q[alloc_ctx_i] <= 1'b1;
    end
  end

  // The walk raises ready and load requests only in the cycles after a context's allocation
  kac_walk_sched u_sched (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(alloc_valid_i),
      .alloc_ctx_i  (alloc_ctx_i),
      .ready_i      (ready_i & allocated_q),
      .ipv6_i       (ipv6_i),
      .bank_i       (bank_i),
      .bank_busy_i  (bank_busy_i),
      .finish_req_i (finish_req_i),
      .load_req_i   (load_req_i & allocated_q),
      .grant_o      (grant_o),
      .grant_ipv6_o (grant_ipv6_o),
      .finish_sel_o (finish_sel_o),
      .load_sel_o   (load_sel_o)
  );

endmodule
