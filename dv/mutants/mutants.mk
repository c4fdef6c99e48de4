# Mutation testing: one-line RTL faults from the mutant table, each run against
# its own test on a copy of rtl/ and dv/

MUTANT_DIR := dv/mutants
MUTANT_TABLE ?= $(MUTANT_DIR)/mutants.tsv
MUTANT_ACTIVE ?= $(MUTANT_DIR)/active_units.txt
MUTANT_BUILD ?= $(BUILD)/mutants
MUTANT_JOBS ?= $(shell nproc)
MUTANT_TIMEOUT ?= 300
MUTANT_SEED ?=

# Commands run inside each copy, so the simulator keeps its work in the copy.
# run.py fills in {files}, {top}, {seed} and {args}.
MUTANT_LINT = $(SLANG_LINT) -f $(full_FILES) --top $(full_TOP)
MUTANT_COMPILE = $(let BUILD,out,$(call sim_compile,{files},{top}))
MUTANT_SIMULATE = $(let BUILD,out,$(call sim_run,{files},{top},{seed},{args}))
MUTANT_RANDOM_STATE = $(call sim_random_state,{seed},cbg_top)

mutants:
	python3 $(MUTANT_DIR)/run.py --table $(MUTANT_TABLE) --active $(MUTANT_ACTIVE) \
	  --waivers $(MUTANT_DIR)/waivers.txt --build $(MUTANT_BUILD) --jobs $(MUTANT_JOBS) \
	  --timeout $(MUTANT_TIMEOUT) --lint '$(MUTANT_LINT)' --compile '$(MUTANT_COMPILE)' \
	  --simulate '$(MUTANT_SIMULATE)' --random-state '$(MUTANT_RANDOM_STATE)' $(MUTANT_FLAGS)

# Adds rows to the table, for example make mutants-draw MUTANT_SEED=1234
mutants-draw:
	@test -n "$(MUTANT_SEED)" || { echo "mutants-draw: set MUTANT_SEED" >&2; exit 1; }
	python3 $(MUTANT_DIR)/draw.py --seed $(MUTANT_SEED) --table $(MUTANT_TABLE)

.PHONY: mutants mutants-draw
