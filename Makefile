# Kerry-ACL build, test and sign-off

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := ci
.PHONY: ci lint test test-flow elab synth synth-flow pnr gate gate-test gate-reset gate-lpm-test gate-lpm-reset formal coverage mutants cases lpm-cases flow-cases flow-small-list clean FORCE

BUILD := build
SEED ?= 1
TEST_TIMEOUT ?= 1800
VL_BUILD_JOBS ?= 4
FLOW_HOME ?= /opt/orfs/flow

# Design sources of the classifier, the LPM engine and the flow table
RTL_F := rtl/kac.f
LPM_F := rtl/kac_lpm.f
FLOW_F := rtl/kac_flow.f
MACRO_SV := rtl/kac_ram_macro.sv
MODELS := $(sort $(wildcard syn/models/*.v))
WAIVERS := syn/lint_waivers.vlt
FLOW_WAIVERS := $(WAIVERS) syn/lint_flow_waivers.vlt
SLANG_WAIVERS := $(shell sed -n 's|^// slang \(-Wno-[a-z0-9-]*\).*|\1|p' $(WAIVERS))
COV_EXCLUDE := dv/coverage/exclusions.vlt
KNOWN_ISSUES := dv/known_issues.txt

# Simulation builds and runs, with a compiler cache when one is installed
export OBJCACHE ?= $(shell command -v ccache 2>/dev/null)
export CCACHE_DIR ?= $(CURDIR)/$(BUILD)/ccache
VL_SIM := --binary --timing --timescale 1ns/1ps --assert --x-initial unique --x-assign unique \
  -Wno-fatal --build-jobs $(VL_BUILD_JOBS) --output-groups 0

# Verilator groups its output files by default with few build jobs, so a one-line change
# recompiles most of a model. Ungrouped, the cache keeps every file the change leaves alone.
# Compile without optimization where the runs are short: the unit testbenches, and the
# top-level testbenches of a mutant run (TB_FAST=1), which build four times faster.
VL_O0 := -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0
TB_FAST ?= 0
VL_TOP_OPT = $(if $(filter 1,$(TB_FAST)),$(VL_O0))

# Keep each function or task that needs no inlining as one C++ function. By default Verilator
# copies every one into each caller, which made the flow table testbench 63 MB of C++ and the
# LPM node testbench 15 MB. The flow table testbench and the units in LEAN_UNITS compile this
# way. tb_kac_walk is left out because the change reorders its $urandom calls and so its
# stimulus.
VL_LEAN := -fno-inline-funcs-eager
LEAN_UNITS := kac_bloom kac_flow_upd kac_hash kac_lpm_node kac_rob
unit_lean = $(if $(filter $(1),$(LEAN_UNITS)),$(VL_LEAN))

VL_COV := --coverage-line --coverage-user $(COV_EXCLUDE)
RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# Unit testbenches, one per dv/unit/<unit>/tb.f with top module tb_<unit>
UNITS := $(patsubst dv/unit/%/tb.f,%,$(wildcard dv/unit/*/tb.f))

# Top-level tests. dv/tb/tests.mk sets TOP_TESTS and, for a test T,
# CASE_T (a directory under build/cases) and ARGS_T (extra plusargs).
TOP_TESTS :=
-include dv/tb/tests.mk
TOP_BIN := $(BUILD)/top/obj/Vkac_tb
TOP_MACRO_BIN := $(BUILD)/top_macro/obj/Vkac_tb

# LPM engine tests. dv/tb/lpm_tests.mk sets LPM_TESTS and, for a test T,
# LPM_CASE_T (a directory under build/lpm_cases) and LPM_ARGS_T.
LPM_TESTS :=
-include dv/tb/lpm_tests.mk
LPM_BIN := $(BUILD)/lpm/obj/Vkac_lpm_tb

# Flow table tests. dv/tb/flow_tests.mk, flow_gen_tests.mk and flow_cover_tests.mk set FLOW_TESTS,
# FLOW_TESTS_SMALL (run at 16 buckets per way) and, for a test T, FLOW_CASE_T (a
# directory under build/flow_cases) and FLOW_ARGS_T.
FLOW_TESTS :=
FLOW_TESTS_SMALL :=
-include dv/tb/flow_tests.mk
-include dv/tb/flow_gen_tests.mk
-include dv/tb/flow_cover_tests.mk
FLOW_BIN := $(BUILD)/flow/obj/Vkac_flow_tb
FLOW_SMALL_BUCKETS := 16

UNIT_RESULTS := $(UNITS:%=$(BUILD)/unit/%/result)
TOP_RESULTS := $(TOP_TESTS:%=$(BUILD)/top/%/result)
LPM_RESULTS := $(LPM_TESTS:%=$(BUILD)/lpm/%/result)
FLOW_RESULTS := $(FLOW_TESTS:%=$(BUILD)/flow/%/result)

# Build a testbench into $(1), top module $(2), file list $(3), extra options $(4)
define vl_build
	@mkdir -p $(1)
	@echo "build $(2)"
	@rm -f $(1)/build.ok
	@if verilator $(VL_SIM) $(4) -f $(3) --top-module $(2) -Mdir $(1) -o $(notdir $@) \
	    > $(1)/build.log 2>&1; then touch $(1)/build.ok; \
	  else echo "build of $(2) failed, see $(1)/build.log"; fi
endef

# Run test $(1) in directory $(2) with binary $(3) and arguments $(4), and
# write one PASS or FAIL line to $(2)/result
define vl_run
	@mkdir -p $(2)
	@rm -f $(2)/result
	@echo "run $(1)"
	@if [ ! -f $(dir $(3))build.ok ]; then \
	  echo "FAIL $(1): testbench did not build" > $(2)/result; \
	else \
	  rc=0; timeout $(TEST_TIMEOUT) stdbuf -oL $(3) $(RUN_ARGS) $(4) > $(2)/run.log 2>&1 || rc=$$?; \
	  last=$$(grep -v -e '^- ' -e '^\s*$$' $(2)/run.log | tail -n 1); \
	  if [ $$rc -eq 0 ] && [ "$$last" = "PASS $(1)" ]; then echo "PASS $(1)"; \
	  elif [ $$rc -eq 124 ]; then echo "FAIL $(1): wall-clock time-out after $(TEST_TIMEOUT) s"; \
	  elif grep -q "^FAIL $(1)" $(2)/run.log; then grep -m 1 "^FAIL $(1)" $(2)/run.log; \
	  else error=$$(grep -m 1 -e '%Error' -e '%Fatal' $(2)/run.log || echo "$$last"); \
	    echo "FAIL $(1): exit code $$rc, $${error:0:200}"; fi > $(2)/result; \
	fi
	@cat $(2)/result
endef

# Print the closing count of result files $(1). Fail on a failure that the known issues do not
# excuse, and on a listed test that passes. A listed test is excused only when its result is its
# own missed target for the listed figure, its FIGURE line is no worse than the listed value, and
# it misses no other figure.
define summarize
	@pass=0; fail=0; known=""; unknown=""; stale=""; \
	for r in $(1); do \
	  dir=$$(dirname $$r); name=$$(basename $$dir); \
	  case $$r in */unit/*) name=tb_$$name;; esac; \
	  line=$$(head -n 1 $$r 2>/dev/null || true); \
	  listed=$$(awk -v name=$$name '$$1 == name { print $$2, $$3; exit }' $(KNOWN_ISSUES)); \
	  if [ "$$line" = "PASS $$name" ]; then \
	    pass=$$((pass + 1)); \
	    if [ -n "$$listed" ]; then \
	      echo "Stale known issue: $$name passes, remove its line from $(KNOWN_ISSUES)"; \
	      stale="$$stale $$name"; \
	    fi; \
	    continue; \
	  fi; \
	  fail=$$((fail + 1)); \
	  [ -n "$$line" ] || line="FAIL $$name: no result"; \
	  set -- $$listed; \
	  if [ -z "$$listed" ]; then why="not listed, failed on: $$line"; \
	  elif [ "$${line#"FAIL $$name: missed target: $$1 "}" = "$$line" ]; then \
	    why="listed for $$1, failed on: $$line"; \
	  else \
	    why=$$(awk -v figure=$$1 -v listed=$$2 ' \
	      BEGIN { if (listed !~ /^-?[0-9]+(\.[0-9]+)?$$/) { \
	        print "which is not a number"; bad = 1; exit } } \
	      $$1 == "FIGURE" && $$2 != figure && $$NF == "MISSED" { \
	        print "also missed " $$2; bad = 1; exit } \
	      $$1 == "FIGURE" && $$2 == figure { \
	        found = 1; value = $$3; sub(/^[a-z_]+=/, "", value); bound = ""; \
	        for (i = 4; i < NF; i++) if ($$i == "(target") bound = $$(i + 1); \
	        for (i = 4; i <= NF; i++) if ($$i ~ /^target[<>]=/) bound = substr($$i, 7, 2); \
	        if (value !~ /^-?[0-9]+(\.[0-9]+)?$$/ || (bound != "<=" && bound != ">=")) { \
	          print "cannot read " $$0; bad = 1; exit } \
	        if (bound == "<=" ? (value + 0 > listed + 0) : (value + 0 < listed + 0)) { \
	          print "measured " value; bad = 1; exit } } \
	      END { if (!bad && !found) print "no FIGURE line for it" }' $$dir/run.log 2>&1) \
	      || why="$${why:-cannot read $$dir/run.log}"; \
	    [ -z "$$why" ] || why="listed for $$1 at $$2, $$why"; \
	  fi; \
	  if [ -z "$$why" ]; then known="$$known $$name"; \
	  else echo "Not excused $$name: $$why"; unknown="$$unknown $$name"; fi; \
	done; \
	for r in $(1); do grep -h "^FIGURE" $$(dirname $$r)/run.log 2>/dev/null || true; done; \
	echo "$$pass passed, $$fail failed"; \
	echo "Known failures:$${known:- none}"; \
	[ -z "$$unknown" ] || echo "Unexpected failures:$$unknown"; \
	[ -z "$$stale" ] || echo "Stale known issues:$$stale"; \
	[ -z "$$unknown$$stale" ]
endef

ci:
	@status=0; for target in lint test elab coverage formal mutants; do \
	  echo "=== make $$target"; start=$$(date +%s); \
	  if $(MAKE) --no-print-directory $$target; then result=passed; else result=FAILED; status=1; fi; \
	  echo "=== make $$target $$result in $$(( $$(date +%s) - start )) s"; \
	  summary="$$summary $$target:$$result"; \
	done; echo "ci:$$summary"; exit $$status

# Lint --------------------------------------------------------------------

LINT_RUNS := sim macro lpm_sim lpm_macro flow_sim flow_macro $(UNITS:%=tb_%) \
  $(if $(wildcard dv/tb/kac_tb.f),kac_tb) $(if $(wildcard dv/tb/kac_lpm_tb.f),kac_lpm_tb) \
  $(if $(wildcard dv/tb/kac_flow_tb.f),kac_flow_tb)

lint: $(LINT_RUNS:%=$(BUILD)/lint/%.status)
	@awk -F: '/\/\/ slang -Wno-/ { next } \
	  !/^[[:space:]]*(\/\/|`verilator_config|$$)/ && !/\/\/ *[A-Za-z]/ \
	  { print FILENAME ":" FNR ": waiver without a reason"; bad = 1 } \
	  END { exit bad }' $(FLOW_WAIVERS)
	@cat $^
	@! grep -qv "^ok" $^

$(BUILD)/lint/sim.status: FORCE
	@mkdir -p $(@D)
	@echo "lint simulation build"
	@( verilator -Wall --lint-only --top-module kac_top -f $(RTL_F) $(WAIVERS); v=$$?; \
	  slang -q -Wextra -Werror $(SLANG_WAIVERS) --top kac_top -f $(RTL_F); exit $$((v | $$?)) ) \
	  > $(@D)/sim.log 2>&1 && echo "ok sim" > $@ || echo "FAIL sim, see $(@D)/sim.log" > $@

$(BUILD)/lint/macro.status: FORCE
	@mkdir -p $(@D)
	@echo "lint macro build"
	@( verilator -Wall --lint-only -DKAC_MACROS --top-module kac_top -f $(RTL_F) $(MACRO_SV) \
	    $(MODELS) $(WAIVERS); v=$$?; \
	  slang -q -Wextra -Werror $(SLANG_WAIVERS) -DKAC_MACROS --top kac_top -f $(RTL_F) \
	    $(MACRO_SV) $(MODELS); exit $$((v | $$?)) ) \
	  > $(@D)/macro.log 2>&1 && echo "ok macro" > $@ || echo "FAIL macro, see $(@D)/macro.log" > $@

$(BUILD)/lint/lpm_sim.status: FORCE
	@mkdir -p $(@D)
	@echo "lint LPM simulation build"
	@( verilator -Wall --lint-only --top-module kac_lpm_top -f $(LPM_F) $(WAIVERS); v=$$?; \
	  slang -q -Wextra -Werror $(SLANG_WAIVERS) --top kac_lpm_top -f $(LPM_F); exit $$((v | $$?)) ) \
	  > $(@D)/lpm_sim.log 2>&1 && echo "ok lpm_sim" > $@ || echo "FAIL lpm_sim, see $(@D)/lpm_sim.log" > $@

$(BUILD)/lint/lpm_macro.status: FORCE
	@mkdir -p $(@D)
	@echo "lint LPM macro build"
	@( verilator -Wall --lint-only -DKAC_MACROS --top-module kac_lpm_top -f $(LPM_F) $(MACRO_SV) \
	    $(MODELS) $(WAIVERS); v=$$?; \
	  slang -q -Wextra -Werror $(SLANG_WAIVERS) -DKAC_MACROS --top kac_lpm_top -f $(LPM_F) \
	    $(MACRO_SV) $(MODELS); exit $$((v | $$?)) ) \
	  > $(@D)/lpm_macro.log 2>&1 && echo "ok lpm_macro" > $@ || echo "FAIL lpm_macro, see $(@D)/lpm_macro.log" > $@

$(BUILD)/lint/flow_sim.status: FORCE
	@mkdir -p $(@D)
	@echo "lint flow table simulation build"
	@( verilator -Wall --lint-only --top-module kac_flow_top -f $(FLOW_F) $(FLOW_WAIVERS); v=$$?; \
	  slang -q -Wextra -Werror $(SLANG_WAIVERS) --top kac_flow_top -f $(FLOW_F); exit $$((v | $$?)) ) \
	  > $(@D)/flow_sim.log 2>&1 && echo "ok flow_sim" > $@ || echo "FAIL flow_sim, see $(@D)/flow_sim.log" > $@

$(BUILD)/lint/flow_macro.status: FORCE
	@mkdir -p $(@D)
	@echo "lint flow table macro build"
	@( verilator -Wall --lint-only -DKAC_MACROS --top-module kac_flow_top -f $(FLOW_F) $(MACRO_SV) \
	    $(MODELS) $(FLOW_WAIVERS); v=$$?; \
	  slang -q -Wextra -Werror $(SLANG_WAIVERS) -DKAC_MACROS --top kac_flow_top -f $(FLOW_F) \
	    $(MACRO_SV) $(MODELS); exit $$((v | $$?)) ) \
	  > $(@D)/flow_macro.log 2>&1 && echo "ok flow_macro" > $@ || echo "FAIL flow_macro, see $(@D)/flow_macro.log" > $@

# Testbenches are linted without the style warnings of -Wall
$(BUILD)/lint/tb_%.status: FORCE
	@mkdir -p $(@D)
	@echo "lint tb_$*"
	@verilator --lint-only --timing --timescale 1ns/1ps --top-module tb_$* -f dv/unit/$*/tb.f $(WAIVERS) \
	  > $(@D)/tb_$*.log 2>&1 && echo "ok tb_$*" > $@ || echo "FAIL tb_$*, see $(@D)/tb_$*.log" > $@

$(BUILD)/lint/kac_tb.status: FORCE
	@mkdir -p $(@D)
	@echo "lint kac_tb"
	@verilator --lint-only --timing --timescale 1ns/1ps --top-module kac_tb -f dv/tb/kac_tb.f $(WAIVERS) \
	  > $(@D)/kac_tb.log 2>&1 && echo "ok kac_tb" > $@ || echo "FAIL kac_tb, see $(@D)/kac_tb.log" > $@

$(BUILD)/lint/kac_flow_tb.status: FORCE
	@mkdir -p $(@D)
	@echo "lint kac_flow_tb"
	@verilator --lint-only --timing --timescale 1ns/1ps --top-module kac_flow_tb -f dv/tb/kac_flow_tb.f \
	  $(WAIVERS) > $(@D)/kac_flow_tb.log 2>&1 && echo "ok kac_flow_tb" > $@ \
	  || echo "FAIL kac_flow_tb, see $(@D)/kac_flow_tb.log" > $@

$(BUILD)/lint/kac_lpm_tb.status: FORCE
	@mkdir -p $(@D)
	@echo "lint kac_lpm_tb"
	@verilator --lint-only --timing --timescale 1ns/1ps --top-module kac_lpm_tb -f dv/tb/kac_lpm_tb.f \
	  $(WAIVERS) > $(@D)/kac_lpm_tb.log 2>&1 && echo "ok kac_lpm_tb" > $@ \
	  || echo "FAIL kac_lpm_tb, see $(@D)/kac_lpm_tb.log" > $@

# Tests -------------------------------------------------------------------

test: $(UNIT_RESULTS) $(TOP_RESULTS) $(LPM_RESULTS) $(FLOW_RESULTS)
	$(call summarize,$^)

# The flow table's tests alone
test-flow: $(BUILD)/unit/kac_flow_upd/result $(FLOW_RESULTS)
	$(call summarize,$^)

$(BUILD)/unit/%/obj/Vtb: FORCE
	$(call vl_build,$(BUILD)/unit/$*/obj,tb_$*,dv/unit/$*/tb.f,$(VL_O0) $(call unit_lean,$*))

$(BUILD)/unit/%/result: $(BUILD)/unit/%/obj/Vtb FORCE
	$(call vl_run,tb_$*,$(BUILD)/unit/$*,$<)

$(TOP_BIN): FORCE
	$(call vl_build,$(@D),kac_tb,dv/tb/kac_tb.f,$(VL_TOP_OPT))

# The macro build of the testbench, for the tests in TOP_TESTS_MACRO. Its runs are short, so it
# builds without optimization.
$(TOP_MACRO_BIN): FORCE
	$(call vl_build,$(@D),kac_tb,dv/tb/kac_tb.f,$(VL_O0) -DKAC_MACROS $(MACRO_SV) $(MODELS))

top_bin = $(if $(filter $(1),$(TOP_TESTS_MACRO)),$(TOP_MACRO_BIN),$(TOP_BIN))

cases: $(BUILD)/cases/.done

$(BUILD)/cases/.done: $(wildcard dv/scripts/*.py) $(wildcard dv/tests/cases/*/*)
	@echo "generate cases"
	@mkdir -p $(@D)
	@rm -f $@
	@python3 dv/scripts/kac_cases.py --out $(BUILD)/cases > $(BUILD)/cases.log 2>&1 \
	  && touch $@ || echo "case generation failed, see $(BUILD)/cases.log"

.SECONDEXPANSION:
$(BUILD)/top/%/result: $$(call top_bin,$$*) $(BUILD)/cases/.done FORCE
	$(call vl_run,$*,$(BUILD)/top/$*,$(call top_bin,$*),+test=$* \
	  $(if $(CASE_$*),+case=$(BUILD)/cases/$(CASE_$*)) $(ARGS_$*))

$(LPM_BIN): FORCE
	$(call vl_build,$(@D),kac_lpm_tb,dv/tb/kac_lpm_tb.f,$(VL_TOP_OPT))

lpm-cases: $(BUILD)/lpm_cases/.done

$(BUILD)/lpm_cases/.done: $(wildcard dv/scripts/kac_lpm_*.py)
	@echo "generate LPM cases"
	@mkdir -p $(@D)
	@rm -f $@
	@python3 dv/scripts/kac_lpm_cases.py --out $(BUILD)/lpm_cases > $(BUILD)/lpm_cases.log 2>&1 \
	  && touch $@ || { echo "FAIL LPM case generation, see $(BUILD)/lpm_cases.log"; exit 1; }

# Tests listed in LPM_TESTS_512 run on a testbench whose node memory has 512 words. It runs
# two short tests, so it builds without optimization.
$(BUILD)/lpm512/obj/Vkac_lpm_tb: FORCE
	$(call vl_build,$(@D),kac_lpm_tb,dv/tb/kac_lpm_tb.f,$(VL_O0) -GNodeWords=512)

lpm_bin = $(if $(filter $(1),$(LPM_TESTS_512)),$(BUILD)/lpm512/obj/Vkac_lpm_tb,$(LPM_BIN))

$(BUILD)/lpm/%/result: $$(call lpm_bin,$$*) $(BUILD)/lpm_cases/.done FORCE
	$(call vl_run,$*,$(BUILD)/lpm/$*,$(call lpm_bin,$*),+test=$* \
	  $(if $(LPM_CASE_$*),+case=$(BUILD)/lpm_cases/$(LPM_CASE_$*)) $(LPM_ARGS_$*))

# Flow table testbench at full size, and at 16 buckets per way for the tests
# that fill buckets or force collisions. Both build without optimization: the
# optimized build takes over 20 minutes for one large generated file, and every
# flow test then runs in about two minutes less than it saves.
$(FLOW_BIN): FORCE
	$(call vl_build,$(@D),kac_flow_tb,dv/tb/kac_flow_tb.f,$(VL_O0) $(VL_LEAN))

$(BUILD)/flow16/obj/Vkac_flow_tb: FORCE
	$(call vl_build,$(@D),kac_flow_tb,dv/tb/kac_flow_tb.f,$(VL_O0) $(VL_LEAN) -GBuckets=$(FLOW_SMALL_BUCKETS))

flow-cases: $(BUILD)/flow_cases/.done

$(BUILD)/flow_cases/.done: $(wildcard dv/scripts/kac_flow_*.py)
	@echo "generate flow table cases"
	@mkdir -p $(@D)
	@rm -f $@
	@python3 dv/scripts/kac_flow_cases.py --out $(BUILD)/flow_cases > $(BUILD)/flow_cases.log 2>&1 \
	  && touch $@ || { echo "FAIL flow table case generation, see $(BUILD)/flow_cases.log"; exit 1; }

flow_bin = $(if $(filter $(1),$(FLOW_TESTS_SMALL)),$(BUILD)/flow16/obj/Vkac_flow_tb,$(FLOW_BIN))
flow_case = $(or $(FLOW_CASE_$(1)),$(patsubst flow_%,%,$(1)))

$(BUILD)/flow/%/result: $$(call flow_bin,$$*) $(BUILD)/flow_cases/.done FORCE
	$(call vl_run,$*,$(BUILD)/flow/$*,$(call flow_bin,$*),+test=$* \
	  +case=$(BUILD)/flow_cases/$(call flow_case,$*) $(FLOW_ARGS_$*))

# Elaboration check ---------------------------------------------------------

ELAB_RUNS := sim macro lpm_sim lpm_macro flow_sim flow_macro

elab: $(ELAB_RUNS:%=$(BUILD)/elab/%.status)
	@cat $^
	@! grep -qv "^ok" $^

# Top module and file list of an elaboration or synthesis run
elab_top = $(if $(filter lpm_%,$(1)),kac_lpm_top,$(if $(filter flow_%,$(1)),kac_flow_top,kac_top))
elab_f = $(if $(filter lpm_%,$(1)),$(LPM_F),$(if $(filter flow_%,$(1)),$(FLOW_F),$(RTL_F)))

$(BUILD)/elab/%.status: FORCE
	@mkdir -p $(@D)
	@echo "elaborate $* build"
	@rm -f $(@D)/$*.latches $(@D)/$*.check $(@D)/$*.il
	@yosys -q -l $(@D)/$*.log -p " \
	  $(if $(filter %macro,$*),read_verilog -lib $(MODELS);) \
	  read_slang -D SYNTHESIS $(if $(filter %macro,$*),-D KAC_MACROS) --keep-hierarchy \
	    --top $(call elab_top,$*) -f $(call elab_f,$*) $(if $(filter %macro,$*),$(MACRO_SV)); \
	  hierarchy -check -top $(call elab_top,$*); proc; \
	  tee -q -o $(@D)/$*.latches select -list t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  flatten; opt_clean; tee -q -o $(@D)/$*.check check; write_rtlil $(@D)/$*.il" \
	  > /dev/null 2>&1 || true
	@grep -E "^  connect .*[0-9]+'[01z]*x" $(@D)/$*.il > $(@D)/$*.undriven 2>/dev/null || true
	@if [ ! -f $(@D)/$*.check ]; then echo "FAIL $* build did not elaborate, see $(@D)/$*.log"; \
	elif [ -n "$$(grep -v '^kac_clkgate[$$/]' $(@D)/$*.latches)" ]; then \
	  echo "FAIL $* build has unintended latches, see $(@D)/$*.latches"; \
	elif grep -q -i 'warning' $(@D)/$*.check; then \
	  echo "FAIL $* build has loops or undriven or multiply driven nets, see $(@D)/$*.check"; \
	elif [ -s $(@D)/$*.undriven ]; then \
	  echo "FAIL $* build has undriven nets, tied to x by the front end, see $(@D)/$*.undriven"; \
	else echo "ok $* build: $$(grep -c . $(@D)/$*.latches) clock-gate latches, check clean"; fi > $@

# Synthesis -----------------------------------------------------------------

# Synthesize top $(1) into $(2) with the OpenROAD flow, time the netlist at
# the slow corner and write the summary
define synth_top
	@mkdir -p $(2)
	@echo "synthesize $(1) with the OpenROAD flow"
	TMPDIR=/tmp KAC_ROOT=$(CURDIR) KAC_UNIT=$(1) $(MAKE) --no-print-directory -C $(FLOW_HOME) \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(2) synth \
	  > $(2)/flow.log 2>&1 || { tail -n 30 $(2)/flow.log; exit 1; }
	@echo "time $(1) at the slow corner"
	@KAC_ROOT=$(CURDIR) KAC_TOP=$(1) WORK_HOME=$(CURDIR)/$(2) FLOW_HOME=$(FLOW_HOME) \
	  KAC_MACROS="$$(sed -n 's/^KAC_MACROS = //p' syn/config.mk)" \
	  sta -no_init -exit syn/sta.tcl > $(2)/sta.log 2>&1 || { tail -n 30 $(2)/sta.log; exit 1; }
	@syn/summary.sh $(2) $(1) | tee $(2)/summary.txt
endef

# The gate-level targets take the classifier's netlist from $(BUILD)/synth
synth:
	$(call synth_top,kac_top,$(BUILD)/synth)
	$(call synth_top,kac_lpm_top,$(BUILD)/synth_lpm)
	$(call synth_top,kac_flow_top,$(BUILD)/synth_flow)

# The flow table alone, for its gate-level targets
synth-flow:
	$(call synth_top,kac_flow_top,$(BUILD)/synth_flow)

# Layout --------------------------------------------------------------------

# Largest first, so that the two longest layouts do not start last
PNR_UNITS := kac_walk kac_lpm_top kac_flow_top kac_hash kac_match kac_reg kac_bloom kac_keyq kac_root kac_rob
PNR_NODE_WORDS := 256
PNR_LPM_NODE_WORDS := 2048
PNR_FLOW_BUCKETS ?= 64
PNR_JOBS ?= 2
NUM_CORES ?= $(shell nproc)
PNR_CORES = $(shell echo $$(( $(NUM_CORES) / $(PNR_JOBS) > 0 ? $(NUM_CORES) / $(PNR_JOBS) : 1 )))

# Run the flow on unit $(1) with MAKEFLAGS cleared, so that the options of
# this make, -j among them, do not reach the flow
pnr_flow = MAKEFLAGS= TMPDIR=/tmp KAC_ROOT=$(CURDIR) KAC_UNIT=$(1) KAC_NODE_WORDS=$(PNR_NODE_WORDS) \
  KAC_LPM_NODE_WORDS=$(PNR_LPM_NODE_WORDS) KAC_FLOW_BUCKETS=$(PNR_FLOW_BUCKETS) \
  NUM_CORES=$(PNR_CORES) $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(BUILD)/pnr/$(1)

pnr:
	@echo "lay out $(words $(PNR_UNITS)) units, $(PNR_JOBS) at a time with $(PNR_CORES) cores each"
	@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(PNR_UNITS:%=$(BUILD)/pnr/%/layout.status) || true
	@syn/pnr_report.py $(PNR_UNITS:%=$(BUILD)/pnr/%) | tee $(BUILD)/pnr/report.txt

# The corner log is removed first, so that a unit whose flow fails this time
# shows up in the report as missing rather than with the figures of an old run
$(BUILD)/pnr/%/layout.status: FORCE
	@mkdir -p $(@D)
	@rm -f $(@D)/logs/asap7/$*/base/6_corners.log
	@echo "lay out $*, log in $(@D)/flow.log"
	@start=$$(date +%s); \
	if $(call pnr_flow,$*) > $(@D)/flow.log 2>&1 && \
	  $(call pnr_flow,$*) RUN_SCRIPT=$(CURDIR)/syn/pnr_corners.tcl RUN_LOG_NAME_STEM=6_corners run \
	    >> $(@D)/flow.log 2>&1; then result=done; else result=FAILED; fi; \
	echo "layout of $* $$result in $$(( $$(date +%s) - start )) s" | tee $@

# Gate-level checks ---------------------------------------------------------

GATE_NETLIST := $(BUILD)/synth/results/asap7/kac_top/base/1_2_yosys.v
GATE_TEST := example13
ASAP7_VERILOG := $(FLOW_HOME)/platforms/asap7/verilog/stdcell

# Icarus runs the platform's cell models as they are, its clock gate included
GATE_MODELS := $(sort $(wildcard $(ASAP7_VERILOG)/*RVT*.v)) $(ASAP7_VERILOG)/empty.v \
  $(filter-out syn/models/ICG%,$(MODELS))

# Verilator updates the platform's sequential primitives at once, which lets a
# flop capture a value launched at the same edge. Its build keeps the
# platform's combinational cells and replaces the sequential ones with the
# flow's dff.v, the flop models of dv/gate and the project's clock gate.
GATE_MODELS_VL := $(foreach file,$(GATE_MODELS),$(if $(findstring _SEQ_,$(file)),,$(file))) \
  $(ASAP7_VERILOG)/dff.v \
  dv/gate/kac_gate_cells.v syn/models/ICGx1_ASAP7_75t_R.v

# LPM engine netlist and the test run on it
GATE_LPM_NETLIST := $(BUILD)/synth_lpm/results/asap7/kac_lpm_top/base/1_2_yosys.v
GATE_LPM_TEST := lpm_depths

# Flow table netlist and the test run on it. The netlist keeps no RAM arrays, so
# the testbench reads the table back with READ commands, about 320,000 cycles for
# each read-back at full size, and flow_basic takes about 1,000,000 cycles.
GATE_FLOW_NETLIST := $(BUILD)/synth_flow/results/asap7/kac_flow_top/base/1_2_yosys.v
GATE_FLOW_TEST := flow_basic
GATE_FLOW_ARGS := +axi_fast +max_cycles=2000000

.PHONY: gate-flow-test gate-flow-reset

gate: gate-test gate-reset gate-lpm-test gate-lpm-reset gate-flow-test gate-flow-reset

gate-test: $(BUILD)/gate/$(GATE_TEST)/result
	@grep -q "^PASS $(GATE_TEST)$$" $<

gate-reset: $(BUILD)/gate/reset/result
	@grep -q "^PASS gate_reset$$" $<

gate-lpm-test: $(BUILD)/gate_lpm/$(GATE_LPM_TEST)/result
	@grep -q "^PASS $(GATE_LPM_TEST)$$" $<

gate-lpm-reset: $(BUILD)/gate_lpm/reset/result
	@grep -q "^PASS lpm_gate_reset$$" $<

gate-flow-test: $(BUILD)/gate_flow/$(GATE_FLOW_TEST)/result
	@grep -q "^PASS $(GATE_FLOW_TEST)$$" $<

gate-flow-reset: $(BUILD)/gate_flow/reset/result
	@grep -q "^PASS flow_gate_reset$$" $<

$(GATE_NETLIST) $(GATE_LPM_NETLIST) $(GATE_FLOW_NETLIST):
	@echo "FAIL no netlist at $@, run make BUILD=$(BUILD) synth first"
	@exit 1

# Build the testbench on the netlist, with kac_pkg in place of the RTL
$(BUILD)/gate/kac_tb.f: FORCE
	@mkdir -p $(@D)
	@{ echo "+incdir+rtl"; echo "rtl/kac_pkg.sv"; grep -v "^-f $(RTL_F)$$" dv/tb/kac_tb.f; } > $@

$(BUILD)/gate/obj/Vkac_tb: $(GATE_NETLIST) $(BUILD)/gate/kac_tb.f FORCE
	$(call vl_build,$(@D),kac_tb,$(BUILD)/gate/kac_tb.f,-DKAC_GATE -Wno-SPECIFYIGN $(GATE_NETLIST) $(GATE_MODELS_VL))

$(BUILD)/gate/$(GATE_TEST)/result: $(BUILD)/gate/obj/Vkac_tb $(BUILD)/cases/.done FORCE
	$(call vl_run,$(GATE_TEST),$(@D),$<,+test=$(GATE_TEST) \
	  +case=$(BUILD)/cases/$(CASE_$(GATE_TEST)) $(ARGS_$(GATE_TEST)))

# Start from unknown state in Icarus, where flops and macro outputs begin at X
$(BUILD)/gate/reset/result: $(GATE_NETLIST) FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@echo "build gate_reset"
	@if ! iverilog -g2012 -gno-specify -I rtl -s kac_gate_reset_tb -o $(@D)/reset.vvp rtl/kac_pkg.sv \
	    dv/gate/kac_gate_reset_tb.sv $(GATE_NETLIST) $(GATE_MODELS) > $(@D)/build.log 2>&1; then \
	  echo "FAIL gate_reset: build failed, see $(@D)/build.log" > $@; \
	else \
	  echo "run gate_reset"; \
	  rc=0; timeout $(TEST_TIMEOUT) vvp -n $(@D)/reset.vvp > $(@D)/run.log 2>&1 || rc=$$?; \
	  last=$$(grep -v '^\S*: \$$finish' $(@D)/run.log | tail -n 1); \
	  if [ $$rc -eq 0 ] && [ "$$last" = "PASS gate_reset" ]; then echo "PASS gate_reset"; \
	  elif grep -q "^FAIL gate_reset" $(@D)/run.log; then grep -m 1 "^FAIL gate_reset" $(@D)/run.log; \
	  else echo "FAIL gate_reset: exit code $$rc, $${last:0:200}"; fi > $@; \
	fi
	@cat $@

# Build the LPM testbench on the netlist, with kac_lpm_pkg in place of the RTL.
# The netlist is synthesized with the 2048 words that the testbench assumes.
$(BUILD)/gate_lpm/kac_lpm_tb.f: FORCE
	@mkdir -p $(@D)
	@{ echo "+incdir+rtl"; echo "rtl/kac_lpm_pkg.sv"; grep -v "^-f $(LPM_F)$$" dv/tb/kac_lpm_tb.f; } > $@

$(BUILD)/gate_lpm/obj/Vkac_lpm_tb: $(GATE_LPM_NETLIST) $(BUILD)/gate_lpm/kac_lpm_tb.f FORCE
	$(call vl_build,$(@D),kac_lpm_tb,$(BUILD)/gate_lpm/kac_lpm_tb.f,-DKAC_GATE -Wno-SPECIFYIGN \
	  $(GATE_LPM_NETLIST) $(GATE_MODELS_VL))

$(BUILD)/gate_lpm/$(GATE_LPM_TEST)/result: $(BUILD)/gate_lpm/obj/Vkac_lpm_tb $(BUILD)/lpm_cases/.done FORCE
	$(call vl_run,$(GATE_LPM_TEST),$(@D),$<,+test=$(GATE_LPM_TEST) \
	  +case=$(BUILD)/lpm_cases/$(LPM_CASE_$(GATE_LPM_TEST)) $(LPM_ARGS_$(GATE_LPM_TEST)))

# Start the LPM engine from unknown state in Icarus
$(BUILD)/gate_lpm/reset/result: $(GATE_LPM_NETLIST) FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@echo "build lpm_gate_reset"
	@if ! iverilog -g2012 -gno-specify -I rtl -s kac_lpm_gate_reset_tb -o $(@D)/reset.vvp rtl/kac_lpm_pkg.sv \
	    dv/gate/kac_lpm_gate_reset_tb.sv $(GATE_LPM_NETLIST) $(GATE_MODELS) > $(@D)/build.log 2>&1; then \
	  echo "FAIL lpm_gate_reset: build failed, see $(@D)/build.log" > $@; \
	else \
	  echo "run lpm_gate_reset"; \
	  rc=0; timeout $(TEST_TIMEOUT) vvp -n $(@D)/reset.vvp > $(@D)/run.log 2>&1 || rc=$$?; \
	  last=$$(grep -v '^\S*: \$$finish' $(@D)/run.log | tail -n 1); \
	  if [ $$rc -eq 0 ] && [ "$$last" = "PASS lpm_gate_reset" ]; then echo "PASS lpm_gate_reset"; \
	  elif grep -q "^FAIL lpm_gate_reset" $(@D)/run.log; then grep -m 1 "^FAIL lpm_gate_reset" $(@D)/run.log; \
	  else echo "FAIL lpm_gate_reset: exit code $$rc, $${last:0:200}"; fi > $@; \
	fi
	@cat $@

# Build the flow testbench on the netlist, with the packages in place of the RTL and
# the wrapper that keeps the names the testbench probes. The checkers that the
# testbench binds into the RTL units are left out, because the netlist has no such
# units. The netlist is synthesized with the 1,024 buckets per way that the
# testbench assumes.
$(BUILD)/gate_flow/kac_flow_tb.f: FORCE
	@mkdir -p $(@D)
	@{ echo "+incdir+rtl"; echo "rtl/kac_pkg.sv"; echo "rtl/kac_flow_pkg.sv"; \
	  echo "dv/gate/kac_flow_gate_top.sv"; \
	  grep -v -e "^-f $(FLOW_F)$$" -e "^dv/formal/" dv/tb/kac_flow_tb.f; } > $@

# Compile without optimization, as the RTL build does, because the test code alone takes
# over 20 minutes to compile optimized
$(BUILD)/gate_flow/obj/Vkac_flow_tb: $(GATE_FLOW_NETLIST) $(BUILD)/gate_flow/kac_flow_tb.f FORCE
	$(call vl_build,$(@D),kac_flow_tb,$(BUILD)/gate_flow/kac_flow_tb.f,$(VL_O0) -DKAC_GATE \
	  -Wno-SPECIFYIGN $(GATE_FLOW_NETLIST) $(GATE_MODELS_VL))

$(BUILD)/gate_flow/$(GATE_FLOW_TEST)/result: $(BUILD)/gate_flow/obj/Vkac_flow_tb $(BUILD)/flow_cases/.done FORCE
	$(call vl_run,$(GATE_FLOW_TEST),$(@D),$<,+test=$(GATE_FLOW_TEST) \
	  +case=$(BUILD)/flow_cases/$(call flow_case,$(GATE_FLOW_TEST)) $(GATE_FLOW_ARGS))

# Start the flow table from unknown state in Icarus
$(BUILD)/gate_flow/reset/result: $(GATE_FLOW_NETLIST) FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@echo "build flow_gate_reset"
	@if ! iverilog -g2012 -gno-specify -I rtl -s kac_flow_gate_reset_tb -o $(@D)/reset.vvp rtl/kac_pkg.sv \
	    rtl/kac_flow_pkg.sv dv/gate/kac_flow_gate_reset_tb.sv $(GATE_FLOW_NETLIST) $(GATE_MODELS) \
	    > $(@D)/build.log 2>&1; then \
	  echo "FAIL flow_gate_reset: build failed, see $(@D)/build.log" > $@; \
	else \
	  echo "run flow_gate_reset"; \
	  rc=0; timeout $(TEST_TIMEOUT) vvp -n $(@D)/reset.vvp > $(@D)/run.log 2>&1 || rc=$$?; \
	  last=$$(grep -v '^\S*: \$$finish' $(@D)/run.log | tail -n 1); \
	  if [ $$rc -eq 0 ] && [ "$$last" = "PASS flow_gate_reset" ]; then echo "PASS flow_gate_reset"; \
	  elif grep -q "^FAIL flow_gate_reset" $(@D)/run.log; then grep -m 1 "^FAIL flow_gate_reset" $(@D)/run.log; \
	  else echo "FAIL flow_gate_reset: exit code $$rc, $${last:0:200}"; fi > $@; \
	fi
	@cat $@

# Formal --------------------------------------------------------------------

FORMAL := $(patsubst dv/formal/%.sby,%,$(wildcard dv/formal/*.sby))

formal: $(FORMAL:%=$(BUILD)/formal/%.result)
	@[ -n "$(FORMAL)" ] || { echo "FAIL formal: no dv/formal/*.sby found"; exit 1; }
	@cat $^
	@! grep -qv "^PASS" $^

# A proof runs where the paths of its [files] section resolve, in dv/formal or
# at the repository root
$(BUILD)/formal/%.result: FORCE
	@mkdir -p $(@D)
	@echo "prove $*"
	@first=$$(awk '/^\[files\]/ { on = 1; next } /^\[/ { on = 0 } on && NF { print $$1; exit }' dv/formal/$*.sby); \
	if [ -e "dv/formal/$$first" ]; then dir=dv/formal; else dir=.; fi; \
	( cd $$dir && sby -f --prefix $(CURDIR)/$(BUILD)/formal/$* $(CURDIR)/dv/formal/$*.sby ) \
	  > $(@D)/$*.log 2>&1 || true
	@awk -v name=$* 'FNR == NR { \
	    if ($$0 ~ /^\[/) section = $$0; \
	    if (section != "[options]") next; \
	    task = ""; if ($$1 ~ /:$$/) { task = substr($$1, 1, length($$1) - 1); $$1 = ""; $$0 = substr($$0, 2) } \
	    if ($$1 == "mode" || $$1 == "depth") option[task, $$1] = $$2; next } \
	  /\] DONE \(/ { \
	    task = $$0; sub(/^[^[]*\[/, "", task); sub(/\].*/, "", task); sub(/.*\//, "", task); \
	    if (task == name) task = ""; else sub("^" name "_", "", task); \
	    verdict = ($$0 ~ /DONE \(PASS/) ? "PASS" : "FAIL"; \
	    mode = ((task, "mode") in option) ? option[task, "mode"] : option["", "mode"]; \
	    depth = ((task, "depth") in option) ? option[task, "depth"] : option["", "depth"]; \
	    status = $$0; sub(/.*DONE /, "", status); \
	    print verdict " " name (task == "" ? "" : "/" task) ": mode " mode ", depth " (depth == "" ? "default" : depth) ", " status; \
	    done = 1 } \
	  END { if (!done) print "FAIL " name ": no task finished, see build/formal/" name ".log" }' \
	  dv/formal/$*.sby $(@D)/$*.log > $@
	@cat $@

# Coverage ------------------------------------------------------------------

COV_UNIT := $(UNITS:%=$(BUILD)/cov/unit/%/result)
# The macro build's tests are left out, because they rerun cases of other tests
COV_TOP := $(filter-out $(TOP_TESTS_MACRO:%=$(BUILD)/cov/top/%/result),$(TOP_TESTS:%=$(BUILD)/cov/top/%/result))
COV_LPM := $(LPM_TESTS:%=$(BUILD)/cov/lpm/%/result)
# Flow runs are the tests in FLOW_COV_TESTS, set in dv/tb/flow_cover_tests.mk
COV_FLOW := $(FLOW_COV_TESTS:%=$(BUILD)/cov/flow/%/result)
COV_FLOW_F := dv/coverage/kac_flow_cover.f

# LPM and flow table builds count each instance apart, so that every depth, branch
# and parity slice of a generate loop is a cover point of its own
VL_COV_LPM := $(VL_COV) --coverage-per-instance
VL_COV_FLOW := $(VL_COV_LPM)

coverage: $(COV_UNIT) $(COV_TOP) $(COV_LPM) $(COV_FLOW)
	@cat $^ | sed 's/^/coverage run: /'
	@rm -f $(BUILD)/cov/merged.dat
	@verilator_coverage --write $(BUILD)/cov/merged.dat $(wildcard $(patsubst %/result,%/coverage.dat,$^))
	@verilator_coverage --annotate $(BUILD)/cov/annotated $(BUILD)/cov/merged.dat > /dev/null
	@python3 dv/coverage/report.py $(BUILD)/cov/merged.dat
	@echo "coverage runs:"
	$(call summarize,$^)

$(BUILD)/cov/unit/%/obj/Vtb: FORCE
	$(call vl_build,$(BUILD)/cov/unit/$*/obj,tb_$*,dv/unit/$*/tb.f, \
	  $(VL_O0) $(call unit_lean,$*) $(if $(filter kac_lpm_%,$*),$(VL_COV_LPM),$(VL_COV)))

# A failing test writes no coverage, so the file of an earlier run is removed first
$(BUILD)/cov/unit/%/result: $(BUILD)/cov/unit/%/obj/Vtb FORCE
	@rm -f $(BUILD)/cov/unit/$*/coverage.dat
	$(call vl_run,tb_$*,$(BUILD)/cov/unit/$*,$<,+verilator+coverage+file+$(BUILD)/cov/unit/$*/coverage.dat)

$(BUILD)/cov/top/obj/Vkac_tb: FORCE
	$(call vl_build,$(@D),kac_tb,dv/tb/kac_tb.f,$(VL_COV))

$(BUILD)/cov/top/%/result: $(BUILD)/cov/top/obj/Vkac_tb $(BUILD)/cases/.done FORCE
	@rm -f $(BUILD)/cov/top/$*/coverage.dat
	$(call vl_run,$*,$(BUILD)/cov/top/$*,$(BUILD)/cov/top/obj/Vkac_tb,+test=$* \
	  $(if $(CASE_$*),+case=$(BUILD)/cases/$(CASE_$*)) $(ARGS_$*) \
	  +verilator+coverage+file+$(BUILD)/cov/top/$*/coverage.dat)

$(BUILD)/cov/lpm/obj/Vkac_lpm_tb: FORCE
	$(call vl_build,$(@D),kac_lpm_tb,dv/tb/kac_lpm_tb.f,$(VL_COV_LPM))

$(BUILD)/cov/lpm512/obj/Vkac_lpm_tb: FORCE
	$(call vl_build,$(@D),kac_lpm_tb,dv/tb/kac_lpm_tb.f,$(VL_O0) $(VL_COV_LPM) -GNodeWords=512)

cov_lpm_bin = $(BUILD)/cov/$(if $(filter $(1),$(LPM_TESTS_512)),lpm512,lpm)/obj/Vkac_lpm_tb

$(BUILD)/cov/lpm/%/result: $$(call cov_lpm_bin,$$*) $(BUILD)/lpm_cases/.done FORCE
	@rm -f $(BUILD)/cov/lpm/$*/coverage.dat
	$(call vl_run,$*,$(BUILD)/cov/lpm/$*,$(call cov_lpm_bin,$*),+test=$* \
	  $(if $(LPM_CASE_$*),+case=$(BUILD)/lpm_cases/$(LPM_CASE_$*)) $(LPM_ARGS_$*) \
	  +verilator+coverage+file+$(BUILD)/cov/lpm/$*/coverage.dat)

# Flow table builds add the bound cover module and compile without optimization
$(BUILD)/cov/flow/obj/Vkac_flow_tb: FORCE
	$(call vl_build,$(@D),kac_flow_tb,$(COV_FLOW_F),$(VL_O0) $(VL_LEAN) $(VL_COV_FLOW))

$(BUILD)/cov/flow16/obj/Vkac_flow_tb: FORCE
	$(call vl_build,$(@D),kac_flow_tb,$(COV_FLOW_F),$(VL_O0) $(VL_LEAN) $(VL_COV_FLOW) \
	  -GBuckets=$(FLOW_SMALL_BUCKETS))

cov_flow_bin = $(BUILD)/cov/$(if $(filter $(1),$(FLOW_TESTS_SMALL)),flow16,flow)/obj/Vkac_flow_tb

$(BUILD)/cov/flow/%/result: $$(call cov_flow_bin,$$*) $(BUILD)/flow_cases/.done FORCE
	@rm -f $(BUILD)/cov/flow/$*/coverage.dat
	$(call vl_run,$*,$(BUILD)/cov/flow/$*,$(call cov_flow_bin,$*),+test=$* \
	  +case=$(BUILD)/flow_cases/$(call flow_case,$*) $(FLOW_ARGS_$*) \
	  +verilator+coverage+file+$(BUILD)/cov/flow/$*/coverage.dat)

# Mutants -------------------------------------------------------------------

mutants: $(BUILD)/cases/.done $(BUILD)/lpm_cases/.done $(BUILD)/flow_cases/.done
	@MUTANT_BUILD=$(BUILD) dv/mutants/run.sh

# The flow table tests that run at 16 buckets per way, for the mutant script
flow-small-list:
	@echo $(FLOW_TESTS_SMALL)

# One test by name, for example make run-tb_kac_walk, make run-example13 or make run-lpm_empty
run-tb_%: $(BUILD)/unit/%/result
	@grep -q "^PASS tb_$*$$" $<

run-lpm_%: $(BUILD)/lpm/lpm_%/result
	@grep -q "^PASS lpm_$*$$" $<

run-flow_%: $(BUILD)/flow/flow_%/result
	@grep -q "^PASS flow_$*$$" $<

run-%: $(BUILD)/top/%/result
	@grep -q "^PASS $*$$" $<

clean:
	rm -rf $(BUILD)

# Keep the testbench binaries between runs
.SECONDARY:

FORCE:
