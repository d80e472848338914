# Flow table directed tests

FLOW_TESTS += flow_regs flow_regs16 flow_empty flow_basic flow_random flow_random16 flow_aging \
  flow_evict_full flow_hit_before_step flow_f1 flow_f3_slices flow_f3_chain flow_f5 flow_init \
  flow_reset_traffic flow_reset_command flow_key_type flow_counters flow_age_cadence flow_axi_split \
  flow_refresh_search flow_refresh_moves flow_refresh_hole

# Tests that fill buckets, force collisions or need short aging sweeps run at 16 buckets per way
FLOW_TESTS_SMALL += flow_regs16 flow_random16 flow_aging flow_evict_full flow_hit_before_step \
  flow_f1 flow_f3_slices flow_f3_chain flow_f5 flow_counters flow_axi_split flow_refresh_search \
  flow_refresh_moves flow_refresh_hole

# Watchdogs well above the usual runs, so that a hung mutant ends within seconds
FLOW_ARGS_flow_regs := +max_cycles=400000
FLOW_ARGS_flow_regs16 := +max_cycles=400000 +axi_fast
FLOW_ARGS_flow_empty := +max_cycles=400000
FLOW_ARGS_flow_basic := +max_cycles=1000000
FLOW_ARGS_flow_random := +key_stall=20 +sink_ready=60 +max_cycles=3000000
FLOW_ARGS_flow_random16 := +key_stall=20 +sink_ready=60 +axi_fast +max_cycles=3000000
FLOW_ARGS_flow_aging := +axi_fast +max_cycles=2000000
FLOW_ARGS_flow_evict_full := +axi_fast +max_cycles=1000000
FLOW_ARGS_flow_hit_before_step := +axi_fast +max_cycles=1000000
FLOW_ARGS_flow_f1 := +axi_fast +max_cycles=1000000
FLOW_ARGS_flow_f3_slices := +axi_fast +max_cycles=1000000
FLOW_ARGS_flow_f3_chain := +axi_fast +max_cycles=400000
FLOW_ARGS_flow_f5 := +axi_fast +max_cycles=1000000
FLOW_ARGS_flow_init := +max_cycles=200000
FLOW_ARGS_flow_reset_traffic := +key_stall=10 +max_cycles=400000
FLOW_ARGS_flow_reset_command := +max_cycles=400000
FLOW_ARGS_flow_key_type := +max_cycles=400000
FLOW_ARGS_flow_counters := +axi_fast +max_cycles=1000000
FLOW_ARGS_flow_age_cadence := +max_cycles=400000
FLOW_ARGS_flow_axi_split := +max_cycles=400000
FLOW_ARGS_flow_refresh_search := +axi_fast +max_cycles=1000000
FLOW_ARGS_flow_refresh_moves := +axi_fast +max_cycles=1000000
FLOW_ARGS_flow_refresh_hole := +axi_fast +max_cycles=1500000
