# Mutation testing: one-line RTL faults from the mutant table, each run against
# its own test on a copy of rtl/ and dv/

MUTANT_DIR := dv/mutants
MUTANT_TABLE ?= $(MUTANT_DIR)/mutants.tsv
MUTANT_ACTIVE ?= $(MUTANT_DIR)/active_units.txt
MUTANT_BUILD ?= $(BUILD)/mutants
MUTANT_JOBS ?= $(shell nproc)
MUTANT_SEED ?=

mutants:
	@test -n "$(VERILATOR_TEST_FLAGS)" || { echo "mutants: VERILATOR_TEST_FLAGS is not set" >&2; exit 1; }
	python3 $(MUTANT_DIR)/run.py --table $(MUTANT_TABLE) --active $(MUTANT_ACTIVE) \
	  --waivers $(MUTANT_DIR)/waivers.txt --build $(MUTANT_BUILD) --jobs $(MUTANT_JOBS) \
	  --timeout $(TEST_TIMEOUT) --verilator "$(VERILATOR)" \
	  --verilator-flags "$(VERILATOR_TEST_FLAGS) -j $(VERILATOR_JOBS)" \
	  --run-flags "$(VERILATOR_RUN_FLAGS)"

# Adds rows to the table, for example make mutants-draw MUTANT_SEED=1234
mutants-draw:
	@test -n "$(MUTANT_SEED)" || { echo "mutants-draw: set MUTANT_SEED" >&2; exit 1; }
	python3 $(MUTANT_DIR)/draw.py --seed $(MUTANT_SEED) --table $(MUTANT_TABLE)

.PHONY: mutants mutants-draw
