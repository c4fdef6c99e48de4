# Synthesis with gatesyn against the ASAP7 slow corner, included by the Makefile

ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
	AO_RVT_SS_nldm_211120.lib.gz \
	INVBUF_RVT_SS_nldm_220122.lib.gz \
	OA_RVT_SS_nldm_211120.lib.gz \
	SEQ_RVT_SS_nldm_220123.lib \
	SIMPLE_RVT_SS_nldm_211120.lib.gz)

# The macros' Liberty goes last, because the first file read sets the time unit.
SYNTH_MACRO_LIBS = $(patsubst rtl/common/macros/%.sv,$(ASAP7_LIB_DIR)/%.lib,$(MACRO_MODELS))

SYNTH_SDC ?= syn/constraints.sdc syn/unbuffered_reset.sdc
SYNTH_THREADS ?= 4

# Synthesis of one top, leaving reports and a one-line summary in the folder.
# Arguments: top, output folder, parameter overrides, sources (files or .f lists).
# Loops (WIR-003) and latches (SV-226, SV-227) only warn in synthesis, so they are counted from the log.
synth_run = rm -rf $(2); mkdir -p $(2); \
	if TMPDIR=/tmp SYNTH_THREADS=$(SYNTH_THREADS) $(GATESYN) tools/synth.tcl $(1) $(2) "$(SYNTH_SDC)" \
	  "$(3)" "$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)" "$(4)" > $(2)/synth.log 2>&1; then \
	  loops=$$(grep -c 'WIR-003' $(2)/synth.log); \
	  latch_warnings=$$(grep -c -e 'SV-226' -e 'SV-227' $(2)/synth.log); \
	  estimate=$$(sed -n 's/.*FLOW-040.* ps is \([^,]*\),.*/\1/p' $(2)/synth.log | tail -1 | tr ' ' _); \
	  latest=$$(sed -n 's/.*FLOW-046.* runs from \(.*\) to \(.*\); report_estimate.*/\1 -> \2/p' $(2)/synth.log | tail -1 | tr ' ' _); \
	  line="$$(cat $(2)/summary.txt) layout_estimate=$$estimate latest_path=$$latest loops=$$loops latch_warnings=$$latch_warnings"; \
	  echo "$$line" > $(2)/summary.txt; \
	else \
	  echo "$(1) failed: $$(grep -m1 '^ERROR' $(2)/synth.log)" > $(2)/summary.txt; \
	fi; \
	cat $(2)/summary.txt
