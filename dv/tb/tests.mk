# Top-level tests

TOP_TESTS := example13 ipv4_random_1k ipv6_random tables8_mix k1_collision false_positive \
  visited_full commit_in_flight back_to_back_publish wildcard_key_type type_mismatch_k1 \
  moved_to_wildcard long_list bound_cases node_parity root_parity full_update many_tries \
  ipv4_upper_bits update_node_publish_v4 update_node_publish_v6 \
  acl4k acl4k_len16 acl4k_len24 acl4k_len25 acl4k_len26 acl4k_len27 acl4k_len28 acl4k_len32 ipv6_2k \
  latency_ipv4_32 latency_ipv6_128 latency_acl4k latency_ipv6_2k \
  latency_ipv6_len49 latency_ipv6_len50 latency_ipv6_len128 \
  latency_deep_ipv4_26 latency_deep_ipv4_27 latency_deep_ipv4_32 \
  latency_deep_ipv6_33 latency_deep_ipv6_34 latency_deep_ipv6_128 \
  latency_multi_ipv4_25 latency_multi_ipv4_26 latency_multi_ipv4_32 \
  latency_multi_ipv6_29 latency_multi_ipv6_30 latency_multi_ipv6_128 \
  regs axi_split_write reset_mid_traffic backpressure_full bound_change

# Cases named after their test
$(foreach test,$(filter-out regs axi_split_write reset_mid_traffic backpressure_full bound_change latency_acl4k latency_ipv6_2k,$(TOP_TESTS)), \
  $(eval CASE_$(test) := $(test)))

# Tests on another test's case
CASE_regs := example13
CASE_reset_mid_traffic := ipv4_random_1k
CASE_backpressure_full := ipv4_random_1k
CASE_bound_change := bound_cases
CASE_latency_acl4k := acl4k
CASE_latency_ipv6_2k := ipv6_2k

ARGS_example13 := +example
ARGS_long_list := +axi_fast

# Performance figures with their targets
ARGS_acl4k := +axi_fast +perf=throughput +figure=ipv4_throughput +target=8.6
ARGS_acl4k_len16 := +axi_fast +perf=throughput +figure=ipv4_throughput_len16 +target=8.6
ARGS_acl4k_len24 := +axi_fast +perf=throughput +figure=ipv4_throughput_len24 +target=8.6
ARGS_acl4k_len25 := +axi_fast +perf=throughput +figure=ipv4_throughput_len25 +target=8.6
ARGS_acl4k_len26 := +axi_fast +perf=throughput +figure=ipv4_throughput_len26 +target=8.6
ARGS_acl4k_len27 := +axi_fast +perf=throughput +figure=ipv4_throughput_len27 +target=8.6
ARGS_acl4k_len28 := +axi_fast +perf=throughput +figure=ipv4_throughput_len28 +target=8.6
ARGS_acl4k_len32 := +axi_fast +perf=throughput +figure=ipv4_throughput_len32 +target=8.6
ARGS_ipv6_2k := +axi_fast +perf=throughput +figure=ipv6_throughput +target=17.2
ARGS_latency_ipv4_32 := +axi_fast +perf=latency +figure=latency_ipv4_32 +target=48
ARGS_latency_ipv6_128 := +axi_fast +perf=latency +figure=latency_ipv6_128 +target=48
ARGS_latency_acl4k := +axi_fast +perf=latency +figure=latency_acl4k +target=48
ARGS_latency_ipv6_2k := +axi_fast +perf=latency +figure=latency_ipv6_2k +target=48
ARGS_latency_ipv6_len49 := +axi_fast +perf=latency +figure=latency_ipv6_len49 +target=48
ARGS_latency_ipv6_len50 := +axi_fast +perf=latency +figure=latency_ipv6_len50 +target=48
ARGS_latency_ipv6_len128 := +axi_fast +perf=latency +figure=latency_ipv6_len128 +target=48
ARGS_latency_deep_ipv4_26 := +axi_fast +perf=latency +figure=latency_deep_ipv4_26 +target=48
ARGS_latency_deep_ipv4_27 := +axi_fast +perf=latency +figure=latency_deep_ipv4_27 +target=48
ARGS_latency_deep_ipv4_32 := +axi_fast +perf=latency +figure=latency_deep_ipv4_32 +target=48
ARGS_latency_deep_ipv6_33 := +axi_fast +perf=latency +figure=latency_deep_ipv6_33 +target=48
ARGS_latency_deep_ipv6_34 := +axi_fast +perf=latency +figure=latency_deep_ipv6_34 +target=48
ARGS_latency_deep_ipv6_128 := +axi_fast +perf=latency +figure=latency_deep_ipv6_128 +target=48
ARGS_latency_multi_ipv4_25 := +axi_fast +perf=latency +figure=latency_multi_ipv4_25 +target=48
ARGS_latency_multi_ipv4_26 := +axi_fast +perf=latency +figure=latency_multi_ipv4_26 +target=48
ARGS_latency_multi_ipv4_32 := +axi_fast +perf=latency +figure=latency_multi_ipv4_32 +target=48
ARGS_latency_multi_ipv6_29 := +axi_fast +perf=latency +figure=latency_multi_ipv6_29 +target=48
ARGS_latency_multi_ipv6_30 := +axi_fast +perf=latency +figure=latency_multi_ipv6_30 +target=48
ARGS_latency_multi_ipv6_128 := +axi_fast +perf=latency +figure=latency_multi_ipv6_128 +target=48
ARGS_full_update := +axi_fast
ARGS_update_node_publish_v4 := +key_stall=0 +publish_in_flight=16
ARGS_update_node_publish_v6 := +key_stall=0 +publish_in_flight=16

# Cover points that the tests above miss: same-word commits and counter reads under traffic,
# a parity error in a bank-0 IPv4 word, walks down to depth W, and an IPv6 table with all 128
# lengths under traffic
TOP_TESTS += commit_rewrite node_parity_bank0 deep_trie ipv6_all_lengths
CASE_commit_rewrite := example13
ARGS_commit_rewrite := +axi_fast
CASE_node_parity_bank0 := node_parity_bank0
CASE_deep_trie := deep_trie
CASE_ipv6_all_lengths := latency_ipv6_128

# Epoch wrap on an update case
TOP_TESTS += epoch_wrap
CASE_epoch_wrap := commit_in_flight
ARGS_epoch_wrap := +axi_fast

# Tests on the macro build, where the RAM and register-file wrappers tile the ASAP7 macros and
# run on their models in syn/models. Each runs the case and plusargs of the test after macro_.
# many_tries fills the trie-queue pool past the first of its two register-file rows, and
# full_update reads the 48 spare node words of each bank, which lie in a row of their own.
# example13 checks its one known result, and ipv6_random stores IPv6 keys across several
# register-file columns.
TOP_TESTS_MACRO := macro_example13 macro_many_tries macro_ipv6_random macro_full_update
TOP_TESTS += $(TOP_TESTS_MACRO)
$(foreach test,$(TOP_TESTS_MACRO), \
  $(eval CASE_$(test) := $(CASE_$(test:macro_%=%))) \
  $(eval ARGS_$(test) := $(ARGS_$(test:macro_%=%))))
