# Line, branch and cover point coverage of the RTL from every testbench

COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_DIR := dv/coverage
COVERAGE_TARGET ?= 90
COVERAGE_JOBS ?= $(TEST_JOBS)
COVERAGE_TOP_JOBS ?= 4
COVERAGE_FLAGS := --coverage-line --coverage-user
COVERAGE_CONFIG := $(COVERAGE_BUILD)/coverage.vlt

# One run target per test line, named coverage-run-TESTBENCH.LINE
coverage_lines = $(shell f=$(call tb_dir,$(1))/tests.txt; \
	test -f $$f && awk 'NF && $$1 !~ /^#/ { print NR }' $$f)
COVERAGE_RUNS := $(foreach tb,$(filter top,$(TESTBENCHES)) $(filter-out top,$(TESTBENCHES)),$(addprefix coverage-run-$(tb).,$(call coverage_lines,$(tb))))
# The top-level testbench takes longest to compile, so it starts first and
# compiles on more jobs than the unit testbenches
COVERAGE_BUILDS := $(addprefix coverage-build-,$(filter top,$(TESTBENCHES)) $(filter-out top,$(TESTBENCHES)))

.PHONY: coverage coverage-runs $(COVERAGE_RUNS) $(COVERAGE_BUILDS)

coverage:
	@rm -rf $(COVERAGE_BUILD)
	@mkdir -p $(COVERAGE_BUILD)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j$(COVERAGE_JOBS) coverage-runs > $(COVERAGE_BUILD)/runs.log 2>&1; \
	echo "coverage: builds and runs took $$(( $$(date +%s) - start )) s on $(COVERAGE_JOBS) jobs"
	python3 $(COVERAGE_DIR)/report.py --build $(COVERAGE_BUILD) --target $(COVERAGE_TARGET) \
	  --exclusions $(COVERAGE_DIR)/exclusions.txt --known-failures $(KNOWN_FAILURES) \
	  --test-plan doc/test_plan.rst --testbenches "$(TESTBENCHES)"

coverage-runs: $(COVERAGE_BUILDS) $(COVERAGE_RUNS)

# Testbench code carries no line or branch counters. Its cover properties and
# covergroups are still counted, because coverage_off leaves user coverage on.
$(COVERAGE_CONFIG):
	@mkdir -p $(@D)
	@printf '%s\n' '`verilator_config' 'coverage_off -file "dv/*"' > $@

# A failed build is recorded and leaves every run of that testbench without data
$(COVERAGE_BUILDS): coverage-build-%: $(COVERAGE_CONFIG)
	@set -u; dir=$(call tb_dir,$*); out=$(COVERAGE_BUILD)/$*; \
	mkdir -p $$out/runs; \
	if [ ! -f $$dir/files.f ] || [ ! -f $$dir/tests.txt ]; then \
	  echo "missing files.f or tests.txt" > $$out/build.status; exit 0; \
	fi; \
	if $(VERILATOR) $(VERILATOR_TEST_FLAGS) $(COVERAGE_FLAGS) $(COVERAGE_CONFIG) \
	    -f $$dir/files.f --top-module tb_$* \
	    -j $(if $(filter top,$*),$(COVERAGE_TOP_JOBS),$(VERILATOR_JOBS)) \
	    -Mdir $$out/obj -o tb_$* > $$out/build.log 2>&1; then \
	  echo built > $$out/build.status; \
	else \
	  echo "build failed, see $$out/build.log" > $$out/build.status; \
	fi

define coverage_run_rule
coverage-run-$(1).$(2): coverage-build-$(1)
	@set -u; tb=$(1); out=$(COVERAGE_BUILD)/$(1); \
	read -r test seed args < <(sed -n '$(2)p' $(call tb_dir,$(1))/tests.txt); \
	name=$$$$test.$$$$seed.line$(2); log=$$$$out/runs/$$$$name.log; dat=$$$$out/runs/$$$$name.dat; \
	if [ "$$$$(cat $$$$out/build.status)" = built ]; then \
	  timeout $(TEST_TIMEOUT) $$$$out/obj/tb_$(1) +test=$$$$test +seed=$$$$seed \
	    +verilator+seed+$$$$seed $(VERILATOR_RUN_FLAGS) +verilator+coverage+file+$$$$dat $$$$args \
	    > $$$$log 2>&1 < /dev/null; rc=$$$$?; \
	else \
	  cat $$$$out/build.status > $$$$log; rc=1; \
	fi; \
	if [ $$$$rc = 0 ] && grep -qx 'TEST PASSED' $$$$log; then status=PASS; else status=FAIL; fi; \
	echo "$$$$status $$$$tb $$$$test $$$$seed $(2) rc=$$$$rc" > $$$$out/runs/$$$$name.result; \
	echo "$$$$status $$$$tb $$$$test $$$$seed"
endef
$(foreach tb,$(TESTBENCHES),$(foreach line,$(call coverage_lines,$(tb)),\
	$(eval $(call coverage_run_rule,$(tb),$(line)))))
