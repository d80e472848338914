# Flow table tests that close coverage gaps

FLOW_COVER_TESTS := flow_cover_write_held flow_cover_evict_full flow_cover_step_hit

FLOW_TESTS += $(FLOW_COVER_TESTS)

# Aging steps at chosen bucket indexes run at 16 buckets per way
FLOW_TESTS_SMALL += flow_cover_evict_full flow_cover_step_hit

# Watchdogs
FLOW_ARGS_flow_cover_write_held := +max_cycles=400000
FLOW_ARGS_flow_cover_evict_full := +axi_fast +max_cycles=400000
FLOW_ARGS_flow_cover_step_hit := +axi_fast +max_cycles=400000

# Flow tests that make coverage runs: each hits a point or a line that the others miss, apart
# from flow_lookahead, flow_refresh_path and flow_f3_chain, which reach the path rules of the
# update engine at the top level as well as in its own testbench
FLOW_COV_TESTS := flow_regs flow_init flow_key_type flow_basic flow_reset_traffic \
  flow_nine_keys_1024 flow_hash_16 flow_f1 flow_f3_slices flow_f3_chain flow_f5 flow_counters \
  flow_chains flow_lookahead flow_refresh_path flow_chain_lookups flow_throughput_updates \
  $(FLOW_COVER_TESTS)
