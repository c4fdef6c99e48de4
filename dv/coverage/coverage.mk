# Line, branch and cover point coverage of the RTL from every testbench

COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_DIR := dv/coverage
COVERAGE_TARGET ?= 90

# Every Verilator test build of make test carries these counters, and every
# run writes its own data file beside its log
COVERAGE_FLAGS := --coverage-line --coverage-user $(COVERAGE_DIR)/coverage.vlt
COVERAGE_RESULTS := $(filter $(BUILD)/test/verilator/%,$(TEST_RESULTS))

.PHONY: coverage

# After make test this only reports. Alone, it builds and runs the Verilator
# tests whose results are missing.
coverage:
	@$(MAKE) --no-print-directory -k $(if $(filter -j%,$(MAKEFLAGS)),,-j$(TEST_JOBS)) $(COVERAGE_RESULTS) || true
	@rm -rf $(COVERAGE_BUILD)
	@mkdir -p $(COVERAGE_BUILD)
	@python3 $(COVERAGE_DIR)/report.py --build $(COVERAGE_BUILD) --target $(COVERAGE_TARGET) \
	  --exclusions $(COVERAGE_DIR)/exclusions.txt --test-plan doc/test_plan.rst \
	  $(COVERAGE_RESULTS)
