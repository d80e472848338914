// LPM node stage at both node memory sizes

module kac_lpm_node_sizes
  import kac_lpm_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  kac_lpm_read_t read_i,
    input  kac_lpm_node_t node_i,
    input  kac_lpm_addr_t key_addr_i,
    output kac_lpm_step_t step_full_o,
    output kac_lpm_step_t step_reduced_o
);

  // Full node memory, where every pointer is in range
  kac_lpm_node #(
      .NodeWords(LpmNodeWordsFull)
  ) u_full (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .read_i    (read_i),
      .node_i    (node_i),
      .key_addr_i(key_addr_i),
      .step_o    (step_full_o)
  );

  // Reduced node memory of the layout and the 512-word tests, with the pointer range check
  kac_lpm_node #(
      .NodeWords(512)
  ) u_reduced (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .read_i    (read_i),
      .node_i    (node_i),
      .key_addr_i(key_addr_i),
      .step_o    (step_reduced_o)
  );

endmodule
