# Top-level tests

TOP_TESTS := example13 ipv4_random_1k ipv6_random tables8_mix k1_collision false_positive \
  visited_full commit_in_flight back_to_back_publish wildcard_key_type type_mismatch_k1 \
  moved_to_wildcard long_list bound_cases node_parity root_parity full_update many_tries \
  acl4k acl4k_len16 acl4k_len24 acl4k_len32 ipv6_2k latency_ipv4_32 latency_ipv6_128 \
  regs axi_split_write reset_mid_traffic backpressure_full bound_change

# Cases named after their test
$(foreach test,$(filter-out regs axi_split_write reset_mid_traffic backpressure_full bound_change,$(TOP_TESTS)), \
  $(eval CASE_$(test) := $(test)))

# Tests on another test's case
CASE_regs := example13
CASE_reset_mid_traffic := ipv4_random_1k
CASE_backpressure_full := ipv4_random_1k
CASE_bound_change := bound_cases

ARGS_example13 := +example
ARGS_long_list := +axi_fast

# Performance figures with their targets
ARGS_acl4k := +axi_fast +perf=throughput +figure=ipv4_throughput +target=8.6
ARGS_acl4k_len16 := +axi_fast +perf=throughput +figure=ipv4_throughput_len16 +target=8.6
ARGS_acl4k_len24 := +axi_fast +perf=throughput +figure=ipv4_throughput_len24 +target=8.6
ARGS_acl4k_len32 := +axi_fast +perf=throughput +figure=ipv4_throughput_len32 +target=8.6
ARGS_ipv6_2k := +axi_fast +perf=throughput +figure=ipv6_throughput +target=17.2
ARGS_latency_ipv4_32 := +axi_fast +perf=latency +figure=latency_ipv4_32 +target=48
ARGS_latency_ipv6_128 := +axi_fast +perf=latency +figure=latency_ipv6_128 +target=48
ARGS_full_update := +axi_fast
