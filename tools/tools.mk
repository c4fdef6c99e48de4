# Commands of the team's simulator and synthesis tool, included by the Makefile

# Simulator: compiles and runs one test. Arguments: file list, top, seed,
# plusargs. DPI-C code finds libcrypto and liblz4 through -sv_lib.
# sim_random_state gives the options that start one design module from a
# random two-state value drawn from the seed instead of X. Arguments: seed,
# module.
POPPY ?= poppy
LIBCRYPTO ?= $(basename $(shell $(CC) -print-file-name=libcrypto.so))
LIBLZ4 ?= $(basename $(shell $(CC) -print-file-name=liblz4.so))
sim_libs = -sv_lib $(LIBCRYPTO) -sv_lib $(LIBLZ4)
sim_run = $(POPPY) sim -f $(1) $(sim_libs) --cache $(BUILD)/sim-cache/$(2) --top $(2) --seed $(3) $(4)
sim_random_state = --two-state=random:$(1) --two-state-module $(2)

# Compiles one testbench without running it, and exits 1 when the simulator
# refuses the source. Arguments: file list, top.
sim_compile = $(POPPY) sim -f $(1) $(sim_libs) --cache $(BUILD)/sim-cache/$(2) --top $(2) --lint-only

# Elaboration check of a whole configuration: refuses latches, combinational
# loops, and undriven or multiply driven nets. Macro models are trusted input.
# Arguments: file list, top, macro model files.
GATESYN ?= gatesyn
elab_run = $(GATESYN) lint --top $(2) --rules chip --no-latches --check-all \
	$(foreach model,$(3),--ours $(model)) -f $(1)

include tools/synth.mk
include tools/pnr.mk
