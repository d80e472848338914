# Flow table tests on generated sets, and the target tests

FLOW_GEN_TESTS := flow_hash flow_hash_16 flow_placement flow_chains flow_kick_bound flow_lookahead \
  flow_refresh_path flow_nine_keys flow_nine_keys_1024 flow_chain_lookups flow_realistic
FLOW_TARGET_TESTS := flow_throughput flow_throughput_updates flow_latency flow_insert_time \
  flow_capacity_0 flow_capacity_1 flow_capacity_2 flow_capacity_3

FLOW_TESTS += $(FLOW_GEN_TESTS) $(FLOW_TARGET_TESTS)

# Tests on the build with 16 buckets per way
FLOW_TESTS_SMALL += flow_hash_16 flow_placement flow_chains flow_kick_bound flow_lookahead \
  flow_refresh_path flow_nine_keys

# Cases
FLOW_CASE_flow_hash := hash_1024
FLOW_CASE_flow_hash_16 := hash_16
FLOW_CASE_flow_nine_keys := nine_keys_16
FLOW_CASE_flow_nine_keys_1024 := nine_keys_1024
FLOW_CASE_flow_latency := realistic
FLOW_CASE_flow_throughput := load90
FLOW_CASE_flow_throughput_updates := load90
FLOW_CASE_flow_insert_time := load90

# Stalls, back-pressure and watchdogs. The loads of 7,373 flows and more take about a million
# cycles, so the target tests get a watchdog of a few times that.
FLOW_ARGS_flow_hash := +axi_fast +key_stall=0 +max_cycles=200000
FLOW_ARGS_flow_hash_16 := +axi_fast +key_stall=0 +max_cycles=200000
FLOW_ARGS_flow_placement := +key_stall=20 +sink_ready=50 +max_cycles=2000000
FLOW_ARGS_flow_chains := +axi_fast +max_cycles=3000000
FLOW_ARGS_flow_kick_bound := +axi_fast +max_cycles=1000000
FLOW_ARGS_flow_lookahead := +axi_fast +max_cycles=1000000
FLOW_ARGS_flow_refresh_path := +axi_fast +max_cycles=1000000
FLOW_ARGS_flow_nine_keys := +max_cycles=500000
FLOW_ARGS_flow_nine_keys_1024 := +max_cycles=500000
FLOW_ARGS_flow_chain_lookups := +axi_fast +sink_always +max_cycles=2000000
FLOW_ARGS_flow_realistic := +axi_fast +key_stall=20 +sink_ready=50 +max_cycles=3000000
FLOW_ARGS_flow_latency := +axi_fast +max_cycles=2000000
FLOW_ARGS_flow_throughput := +axi_fast +sink_always +max_cycles=5000000
FLOW_ARGS_flow_throughput_updates := +axi_fast +sink_always +max_cycles=5000000
FLOW_ARGS_flow_insert_time := +axi_fast +max_cycles=5000000
$(foreach index,0 1 2 3,$(eval FLOW_ARGS_flow_capacity_$(index) := +axi_fast +max_cycles=5000000))
