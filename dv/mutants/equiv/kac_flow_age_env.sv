// Aging unit in its update engine environment

module kac_flow_age_env
  import kac_pkg::*;
  import kac_flow_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  kac_flow_age_cfg_t                     age_cfg_i,
    input  logic                                  init_done_d_i,
    input  logic                                  refresh_post_valid_i,
    input  kac_flow_pos_t                         refresh_post_i,
    output kac_flow_qcount_t                      refresh_count_o,
    output logic                                  refresh_valid_o,
    output kac_flow_pos_t                         refresh_o,
    input  logic                                  refresh_pop_i,
    output logic                                  step_req_o,
    output kac_flow_bucket_t                      step_index_o,
    input  logic                                  step_take_i,
    input  logic                                  step_eval_i,
    input  kac_flow_age_pair_t                    step_slots_i,
    output kac_flow_age_ops_t                     step_ops_o,
    output logic                                  evict_valid_o,
    output kac_flow_evict_t                       evict_o,
    output logic              [FlowEvictCountW-1:0] evict_level_o,
    input  logic                                  evict_pop_i,
    output logic              [                3:0] evict_pushes_o
);

  logic init_done_q;

  // The update engine drives init_done from a register that resets to zero
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done_d_i;
    end
  end

  kac_flow_age #(
      .Buckets(16)
  ) u_age (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .age_cfg_i           (age_cfg_i),
      .init_done_i         (init_done_q),
      .refresh_post_valid_i(refresh_post_valid_i),
      .refresh_post_i      (refresh_post_i),
      .refresh_count_o     (refresh_count_o),
      .refresh_valid_o     (refresh_valid_o),
      .refresh_o           (refresh_o),
      .refresh_pop_i       (refresh_pop_i),
      .step_req_o          (step_req_o),
      .step_index_o        (step_index_o),
      .step_take_i         (step_take_i),
      .step_eval_i         (step_eval_i),
      .step_slots_i        (step_slots_i),
      .step_ops_o          (step_ops_o),
      .evict_valid_o       (evict_valid_o),
      .evict_o             (evict_o),
      .evict_level_o       (evict_level_o),
      .evict_pop_i         (evict_pop_i),
      .evict_pushes_o      (evict_pushes_o)
  );

endmodule
