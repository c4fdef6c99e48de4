# Coburg-NVMe checks. The tool-specific commands are in tools/tools.mk.

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := help

BUILD ?= build
# Seconds a test may run. ct_isolation, the longest, ran past 900 s in
# Verilator on an eight-core machine loaded four times over.
TEST_TIMEOUT ?= 1800
TEST_JOBS ?= $(shell nproc)

include tools/tools.mk
-include model/model.mk

# Shipped configurations as file list and top
CONFIGS := full layout
full_FILES := rtl/cbg_full.f
full_TOP := cbg_top
layout_FILES := rtl/cbg_layout.f
layout_TOP := cbg_top_layout

# Units built and tested on their own before they join the tops, linted alone
LINT_UNITS := lz4
lz4_UNIT_FILES := rtl/cbg_pkg.sv -f rtl/common/common.f -f rtl/lz4/lz4.f
lz4_UNIT_TOP := cbg_lz4

MACRO_MODELS := $(sort $(wildcard rtl/common/macros/*.sv))
LINT_WAIVERS := rtl/common/lint_waivers.vlt

VERILATOR ?= verilator
VERILATOR_JOBS ?= 2
VERILATOR_TOP_JOBS ?= 6
VERILATOR_TEST_FLAGS := --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
	-LDFLAGS "-lcrypto -llz4"
# These testbenches compile at -O1, which takes less than half the time of
# Verilator's -Os on the top level, for top-level tests that run about 6%
# longer. Every test of the unit testbenches listed, and ten of the top
# level's, wrote the same coverage data at both levels. Index stays at -Os
# because -O1 was slower on its old 200,000-line initial block; since its
# model update moved into a class it has not been measured at -O1. Inflight and
# prp_dma stay because their builds took as long or longer at -O1, for the
# same coverage data. Move a testbench only after comparing the coverage data
# of its tests, because the stimulus can depend on the level (index drew
# other stimulus from the same seed at -O0).
VERILATOR_O1_TESTBENCHES ?= top backend common cq_post formal_sva map_ref meta_cache models qos regs \
	sha_farm
# The sq_fetch pair compiles at -O0, because its testbench becomes one
# coroutine of about 180,000 lines. Built side by side on a loaded machine,
# sq_fetch took 662 CPU seconds at -Os, 489 at -O1 and 133 at -O0 (sq_fetch_sgl
# 657 at -Os and 133 at -O0), and its 32 tests took 36 CPU seconds at -Os and
# 133 at -O0. Every test of both testbenches wrote the same coverage data at
# -Os and -O0.
VERILATOR_O0_TESTBENCHES ?= sq_fetch sq_fetch_sgl
verilator_opt = -MAKEFLAGS "OPT_FAST=$(if $(filter $(1),$(VERILATOR_O0_TESTBENCHES)),-O0,$(if \
	$(filter $(1),$(VERILATOR_O1_TESTBENCHES)),-O1,-Os))"
# Verilator's runtime library is the same in every testbench build, so a
# compiler cache in the build folder compiles it once. The precompiled headers
# stay out of the cache because of their size (over 100 MB for the top level).
CCACHE := $(shell command -v ccache)
verilator_cache = $(if $(CCACHE),OBJCACHE=$(CCACHE) CCACHE_DIR=$(abspath $(BUILD))/ccache \
	CCACHE_DEPEND=1 CCACHE_SLOPPINESS=time_macros)
VERILATOR_RUN_FLAGS := +verilator+rand+reset+2
SLANG ?= slang
VERILATOR_LINT := $(VERILATOR) --lint-only -Wall $(LINT_WAIVERS)
SLANG_LINT := $(SLANG) -Wextra -Werror -q

# Testbenches: every folder dv/unit/NAME and dv/top, top module tb_NAME
TESTBENCH_DIRS := $(patsubst %/,%,$(wildcard dv/unit/*/ dv/top/ dv/tests/*/))
TESTBENCHES := $(notdir $(TESTBENCH_DIRS))
SIMULATORS := verilator sim
KNOWN_FAILURES := dv/known_failures.txt

tb_dir = $(filter %/$(1),$(TESTBENCH_DIRS))

.PHONY: help lint elab test coverage formal mutants synth pnr clean \
	$(foreach config,$(CONFIGS),lint-$(config) elab-$(config)) $(foreach unit,$(LINT_UNITS),lint-unit-$(unit)) \
	$(foreach sim,$(SIMULATORS),$(foreach tb,$(TESTBENCHES),suite-$(sim)-$(tb)))

help:
	@echo "make lint test elab coverage formal   checks run by CI"
	@echo "make mutants                          planted faults against their tests"
	@echo "make model                            protocol models (outside CI)"
	@echo "make synth                            synthesis (outside CI)"
	@echo "make pnr                              layout, equivalence and gate-level test (outside CI)"

# Lint: Verilator -Wall and slang on each shipped configuration, and the
# gate-level test's copy of the top ports
lint: $(foreach config,$(CONFIGS),lint-$(config)) $(foreach unit,$(LINT_UNITS),lint-unit-$(unit)) \
	lint-gate-ports

$(foreach config,$(CONFIGS),lint-$(config)): lint-%:
	@test -f $($*_FILES) || { echo "lint: $($*_FILES) is missing" >&2; exit 1; }
	$(VERILATOR_LINT) -f $($*_FILES) --top-module $($*_TOP)
	$(SLANG_LINT) -f $($*_FILES) --top $($*_TOP)

$(foreach unit,$(LINT_UNITS),lint-unit-$(unit)): lint-unit-%:
	$(VERILATOR_LINT) rtl/common/lint_unit_waivers.vlt $($*_UNIT_FILES) --top-module $($*_UNIT_TOP)
	$(SLANG_LINT) $($*_UNIT_FILES) --top $($*_UNIT_TOP)

.PHONY: lint-gate-ports
lint-gate-ports:
	python3 dv/gate/compare_ports.py --slang $(SLANG) --package rtl/cbg_pkg.sv --top cbg_top \
	  rtl/cbg_top.sv dv/gate/cbg_top_netlist.sv

# Elaboration: no latch, loop, undriven or multiply driven net
elab: $(foreach config,$(CONFIGS),elab-$(config))

$(foreach config,$(CONFIGS),elab-$(config)): elab-%:
	@test -f $($*_FILES) || { echo "elab: $($*_FILES) is missing" >&2; exit 1; }
	$(call elab_run,$($*_FILES),$($*_TOP),$(MACRO_MODELS))

# Tests. Every line of a testbench's tests.txt is a make target of its own, so
# that make -j spreads the runs of all testbenches over the cores. A result
# file holds one line: PASS, FAIL, KNOWN (a listed known failure that failed)
# or FIXED (one that passed), then simulator, testbench, test, seed and rc.
# A line that carries +simulator=NAME runs in that simulator only. The test
# plan gives the reason for each such line, and the testbench ignores the
# plusarg.
test_lines = $(shell awk -v sim=$(2) 'NF && $$1 !~ /^\#/ { n++; only = ""; \
	for (i = 3; i <= NF; i++) if ($$i ~ /^\+simulator=/) only = substr($$i, 12); \
	if (only == "" || only == sim) print n }' $(call tb_dir,$(1))/tests.txt 2>/dev/null)
# The testbenches that take longest to compile start first, the top level
# ahead of all
TEST_FIRST := top sq_fetch sq_fetch_sgl index
TEST_ORDER := $(foreach tb,$(TEST_FIRST),$(filter $(tb),$(TESTBENCHES))) $(filter-out $(TEST_FIRST),$(TESTBENCHES))
TEST_IDS := $(foreach sim,$(SIMULATORS),$(foreach tb,$(TEST_ORDER),\
	$(foreach line,$(or $(call test_lines,$(tb),$(sim)),0),$(sim)/$(tb)/$(line))))
TEST_RESULTS := $(addprefix $(BUILD)/test/,$(addsuffix .result,$(TEST_IDS)))

# Build of one testbench; the stamp says ok or failed, so its tests still run
# and report the failure. Verilator builds carry the coverage counters.
# Verilator's compile step takes its jobs from make's shared job slots, which
# the unit builds hold by the time the top level is verilated. The top level
# therefore leaves the slots and compiles on VERILATOR_TOP_JOBS jobs of its own.
top_build_env = $(if $(filter top,$(word 2,$(subst /, ,$(1)))),MAKEFLAGS=)
top_build_jobs = $(if $(filter top,$(word 2,$(subst /, ,$(1)))),$(VERILATOR_TOP_JOBS),$(VERILATOR_JOBS))
$(BUILD)/test/%/build.stamp:
	@set -u; sim=$(word 1,$(subst /, ,$*)); tb=$(word 2,$(subst /, ,$*)); \
	dir=$(call tb_dir,$(word 2,$(subst /, ,$*))); out=$(@D); mkdir -p $$out; \
	status=ok; start=$$SECONDS; \
	for need in files.f tests.txt; do [ -f $$dir/$$need ] || status=failed; done; \
	if [ $$status = ok ] && [ $$sim = verilator ]; then \
	  $(call top_build_env,$*) $(verilator_cache) $(VERILATOR) $(VERILATOR_TEST_FLAGS) $(COVERAGE_FLAGS) \
	    $(call verilator_opt,$(word 2,$(subst /, ,$*))) \
	    -f $$dir/files.f --top-module tb_$$tb -j $(call top_build_jobs,$*) \
	    -Mdir $$out/obj -o tb_$$tb > $$out/build.log 2>&1 || status=failed; \
	  echo "build $$sim $$tb $$status seconds=$$((SECONDS - start))"; \
	fi; \
	echo $$status > $@

.SECONDEXPANSION:
$(BUILD)/test/%.result: $$(dir $$@)build.stamp
	@set -u; sim=$(word 1,$(subst /, ,$*)); tb=$(word 2,$(subst /, ,$*)); line=$(word 3,$(subst /, ,$*)); \
	dir=$(call tb_dir,$(word 2,$(subst /, ,$*))); out=$(@D); \
	read -r test seed args <<< "$$(awk -v n=$$line 'NF && $$1 !~ /^#/ { k++; if (k == n) print }' $$dir/tests.txt)"; \
	test=$${test:-missing}; seed=$${seed:-0}; args=$${args:-}; \
	log=$$out/$$test.$$seed.log; data=$$out/$$test.$$seed.dat; rm -f $$data; start=$$SECONDS; \
	if [ "$$(cat $<)" != ok ]; then \
	  echo "build failed, see $$out/build.log" > $$log; rc=1; \
	elif [ $$sim = verilator ]; then \
	  timeout $(TEST_TIMEOUT) $$out/obj/tb_$$tb +test=$$test +seed=$$seed \
	    +verilator+seed+$$seed $(VERILATOR_RUN_FLAGS) +verilator+coverage+file+$$data $$args \
	    > $$log 2>&1 < /dev/null; rc=$$?; \
	else \
	  random_state=""; \
	  if [ $$tb = top ]; then random_state="$(call sim_random_state,$$seed,cbg_top)"; fi; \
	  timeout $(TEST_TIMEOUT) $(call sim_run,$$dir/files.f,tb_$$tb,$$seed,$$random_state +test=$$test +seed=$$seed $$args) \
	    > $$log 2>&1 < /dev/null; rc=$$?; \
	fi; \
	if [ $$rc = 0 ] && grep -qx 'TEST PASSED' $$log; then status=PASS; else status=FAIL; fi; \
	known=$$(awk -v tb=$$tb -v test=$$test -v sim=$$sim \
	  '$$1 == tb && $$2 == test && ($$3 == sim || $$3 == "any") { print "yes"; exit }' \
	  $(wildcard $(KNOWN_FAILURES)) /dev/null); \
	if [ -n "$$known" ]; then status=$$([ $$status = PASS ] && echo FIXED || echo KNOWN); fi; \
	seconds=$$((SECONDS - start)); \
	echo "$$status $$sim $$tb $$test $$seed rc=$$rc seconds=$$seconds" > $@; \
	echo "$$status $$sim $$tb $$test $$seed $${seconds}s"

# One testbench in one simulator, for work on a unit
define suite_rule
suite-$(1)-$(2): $$(filter $(BUILD)/test/$(1)/$(2)/%,$(TEST_RESULTS))
endef
$(foreach sim,$(SIMULATORS),$(foreach tb,$(TESTBENCHES),$(eval $(call suite_rule,$(sim),$(tb)))))

test:
	@rm -rf $(BUILD)/test
	@$(MAKE) --no-print-directory -k $(if $(filter -j%,$(MAKEFLAGS)),,-j$(TEST_JOBS)) $(TEST_RESULTS) || true
	@cat $(TEST_RESULTS) 2>/dev/null > $(BUILD)/test/results.txt || true
	@echo "longest runs, in seconds:"
	@awk '{ for (i = 6; i <= NF; i++) if ($$i ~ /^seconds=/) print substr($$i, 9), $$2, $$3, $$4, $$5 }' \
	  $(BUILD)/test/results.txt | sort -rn | awk 'NR <= 15'
	@awk '$$1 == "FAIL" { print "failed: " $$0 } \
	  $$1 == "KNOWN" { print "known failure: " $$0 } \
	  $$1 == "FIXED" { print "known failure now passes: " $$0 }' $(BUILD)/test/results.txt
	@passed=$$(grep -c -E '^(PASS|FIXED) ' $(BUILD)/test/results.txt); \
	failed=$$(grep -c '^FAIL ' $(BUILD)/test/results.txt); \
	known=$$(grep -c '^KNOWN ' $(BUILD)/test/results.txt); \
	missing=$$(($(words $(TEST_RESULTS)) - passed - failed - known)); \
	if [ $$missing -gt 0 ]; then echo "$$missing tests did not report a result"; failed=$$((failed + missing)); fi; \
	echo "$$known known failures"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]

# Model checking, from model/model.mk
ifeq ($(wildcard model/model.mk),)
.PHONY: model
model:
	@echo "model: model/model.mk is missing" >&2; exit 1
endif

include dv/mutants/mutants.mk
include formal/formal.mk
include dv/coverage/coverage.mk

# Synthesis: the full configuration as a whole, and every unit in the layout
# configuration. Measures cells, area and the clock estimate.
SYNTH_UNITS := $(filter-out common,$(patsubst rtl/%/,%,$(wildcard rtl/*/)))
SYNTH_TARGETS := synth-full $(addprefix synth-,$(SYNTH_UNITS))
.PHONY: $(SYNTH_TARGETS)
synth:
	@$(MAKE) --no-print-directory -k $(if $(filter -j%,$(MAKEFLAGS)),,-j4) $(SYNTH_TARGETS) || true
	@cat $(foreach target,$(SYNTH_TARGETS),$(BUILD)/syn/$(target:synth-%=%)/summary.txt) > $(BUILD)/syn/summary.txt
	@! grep -v -q 'layout_estimate=met.* loops=0 latch_warnings=0' $(BUILD)/syn/summary.txt || \
	  { echo "make synth: a top failed, missed the clock or holds a loop or latch, see $(BUILD)/syn/summary.txt" >&2; exit 1; }
synth-full:
	@$(call synth_run,cbg_top,$(BUILD)/syn/full,,rtl/cbg_full.f)
$(addprefix synth-,$(SYNTH_UNITS)): synth-%:
	@$(call synth_run,cbg_$*,$(BUILD)/syn/$*,Cfg=cbg_pkg::CbgCfgLayout,rtl/cbg_pkg.sv rtl/common/common.f rtl/$*/$*.f)

# Layout: every unit in the layout configuration through synthesis, the flow,
# and the equivalence check of its routed netlist; then the gate-level test of
# the layout top's synthesized netlist and the summary of the flow's reports
PNR_UNITS := $(SYNTH_UNITS)
PNR_TARGETS := $(addprefix pnr-,$(PNR_UNITS))
# Largest units start first, so that the run does not end on one of them alone
PNR_LARGE_UNITS := $(filter $(PNR_UNITS),sq_fetch index cq_post meta_cache prp_dma inflight)
PNR_ORDER := $(addprefix pnr-,$(PNR_LARGE_UNITS)) pnr-gate $(addprefix pnr-,$(filter-out $(PNR_LARGE_UNITS),$(PNR_UNITS)))
.PHONY: $(PNR_TARGETS) pnr-gate
.PRECIOUS: $(BUILD)/pnr/%/syn/netlist.v $(BUILD)/pnr/%/flow.done
$(BUILD)/pnr/%/syn/netlist.v $(BUILD)/pnr/gate/result.txt: SYNTH_THREADS = $(PNR_CORES)
pnr:
	@$(MAKE) --no-print-directory -k $(if $(filter -j%,$(MAKEFLAGS)),,-j2) $(PNR_ORDER) || true
	python3 syn/pnr_report.py $(BUILD)/pnr $(PNR_UNITS)
	@grep -qx PASS $(BUILD)/pnr/gate/result.txt || { echo "make pnr: the gate-level test failed" >&2; exit 1; }
$(PNR_TARGETS): pnr-%: $(BUILD)/pnr/%/equivalence.txt
$(BUILD)/pnr/%/syn/netlist.v: rtl/cbg_pkg.sv $$(wildcard rtl/common/*.sv rtl/$$*/*)
	@$(call pnr_synth_run,cbg_$*,$(@D),Cfg=cbg_pkg::CbgCfgLayout,rtl/cbg_pkg.sv rtl/common/common.f rtl/$*/$*.f)
	@test -s $@
$(BUILD)/pnr/%/flow.done: $(BUILD)/pnr/%/syn/netlist.v
	rm -rf $(@D)/flow
	$(call pnr_flow_run,$*,cbg_$*,$<,$(@D)/flow) > $(@D)/flow.log 2>&1
	touch $@
$(BUILD)/pnr/%/equivalence.txt: $(BUILD)/pnr/%/flow.done
	@$(call pnr_equivalence_run,cbg_$*,$(@D),Cfg=cbg_pkg::CbgCfgLayout,rtl/cbg_pkg.sv rtl/common/common.f rtl/$*/$*.f)
pnr-gate: $(BUILD)/pnr/gate/result.txt
$(BUILD)/pnr/gate/result.txt: $(wildcard rtl/*.sv rtl/*/*.sv dv/gate/* dv/top/* dv/models/*)
	@$(call pnr_gate_run,$(@D))

clean:
	rm -rf $(BUILD)
