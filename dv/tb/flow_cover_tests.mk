# Flow table tests that close coverage gaps

FLOW_COVER_TESTS := flow_cover_write_held flow_cover_evict_full flow_cover_step_hit

FLOW_TESTS += $(FLOW_COVER_TESTS)

# Aging steps at chosen bucket indexes run at 16 buckets per way
FLOW_TESTS_SMALL += flow_cover_evict_full flow_cover_step_hit

# Watchdogs
FLOW_ARGS_flow_cover_write_held := +max_cycles=400000
FLOW_ARGS_flow_cover_evict_full := +axi_fast +max_cycles=400000
FLOW_ARGS_flow_cover_step_hit := +axi_fast +max_cycles=400000

# Flow tests that make coverage runs: those that hit a point or line the others miss, and the
# short tests of the lookahead path rules
FLOW_COV_TESTS := flow_regs flow_init flow_f1 flow_f3_slices flow_f3_chain flow_f5 flow_key_type \
  flow_counters flow_reset_traffic flow_placement flow_chains flow_nine_keys_1024 \
  flow_chain_lookups flow_throughput_updates flow_lookahead flow_refresh_search flow_refresh_moves \
  flow_refresh_path $(FLOW_COVER_TESTS)
