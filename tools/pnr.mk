# Layout, equivalence and gate-level commands of the team's tools, included by the Makefile

LAYPNR ?= /usr/local/bin/laypnr
EQCHECK ?= eqcheck
PNR_CORES ?= 2
PNR_EQCHECK_WALL ?= 3600
PNR_GATE_TIMEOUT ?= 7200
comma := ,
empty :=
space := $(empty) $(empty)

# Synthesis for layout: make synth's run, keeping the inner stages that guide
# the equivalence check. Arguments: top, output folder, parameters, sources.
pnr_synth_run = export SYNTH_STAGES=$(abspath $(2))/stages; $(call synth_run,$(1),$(2),$(3),$(4))

# The stock flow on laypnr, from the synthesized netlist. The hook before
# floorplan has the virtual port clock of the SDC follow the clock tree; the
# setting is kept in the database for every later step. PNR_ALIGN_VIRTUAL_CLOCKS=1,
# given to the flow's make, did not reach laypnr (LPN-0034 at clock tree synthesis).
# The flow's make runs serially and stops at the first error: its rules name
# the .sdc of floorplan and global route with no recipe, so a parallel or
# keep-going make gives up on them before the step that writes them has run.
# Arguments: unit, top, netlist, flow folder.
pnr_flow_run = $(MAKE) -j1 --no-keep-going --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/config.mk) \
	DESIGN_NAME=$(2) DESIGN_NICKNAME=$(1) WORK_HOME=$(abspath $(4)) \
	SYNTH_NETLIST_FILES=$(abspath $(3)) \
	OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) \
	PRE_FLOORPLAN_TCL=$(abspath tools/pnr_align_ports.tcl)

# Equivalence of the routed netlist with the RTL, guided by the stages of its
# synthesis. eqcheck runs in the folder above its inputs and refuses symbolic
# links, so the stages are hard links where the file system allows (a copy
# holds a few hundred megabytes). Where the reference holds x (findings x,
# undriven, full_case, parallel_case), the netlist may take any value there
# (golden_x: dont_care), as synthesis did. No reset is named, so the proof
# does not rest on one. A difference leaves its waves in eq/difference.vcd.
# Arguments: top, unit folder, parameters, sources. Only exit 0 passes.
PNR_EQCHECK_LIBS = $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)
pnr_source_words = $(foreach source,$(1),$(if $(filter %.f,$(source)),-f $(source),$(source)))
pnr_source_files = $(foreach source,$(1),$(if $(filter %.f,$(source)),$(shell sed 's,//.*,,' $(source)),$(source)))

# A netlist synthesized from other sources than the reference ends with no
# answer after the whole budget, with the changed registers and all those that
# synthesis removed left without a partner. A source newer than the unit's
# synthesis therefore fails the check at once.
pnr_equivalence_run = set -u; eq=$(2)/eq; rm -rf $$eq; mkdir -p $$eq/in; start=$$(date +%s); \
	newer=$$(find $(call pnr_source_files,$(4)) -newer $(2)/syn/netlist.v | tr '\n' ' '); \
	if [ -n "$$newer" ]; then \
	  echo "sources newer than $(2)/syn/netlist.v: $$newer" > $$eq/eqcheck.log; rc=stale; \
	else \
	cp $(2)/flow/results/asap7/$(notdir $(2))/base/6_final.v $$eq/in/netlist.v && \
	{ cp -r -l $(2)/syn/stages $$eq/in/stages 2> /dev/null || { rm -rf $$eq/in/stages; cp -r $(2)/syn/stages $$eq/in/stages; }; } && \
	$(GATESYN) ref --top $(1) $(foreach parameter,$(3),-G $(parameter)) \
	  $(foreach lib,$(PNR_EQCHECK_LIBS),--lib $(lib)) --findings $$eq/in/findings.txt \
	  -o $$eq/in/ref.v $(call pnr_source_words,$(4)) > $$eq/ref.log 2>&1 && \
	golden_x=free && \
	if grep -q -E '^(x|undriven|full_case|parallel_case)[[:space:]]' $$eq/in/findings.txt; then golden_x=dont_care; fi && \
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/netlist.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(1)'"; \
	  echo "verilog_design2_top: '$(1)'"; \
	  echo "liberty_files: [$(subst $(space),$(comma)$(space),$(foreach lib,$(PNR_EQCHECK_LIBS),'$(lib)'))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: $$golden_x"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "report_json: 'report.json'"; \
	  echo "trace_vcd: 'difference.vcd'"; \
	  echo "threads: $(PNR_CORES)"; \
	  echo "budget_wall_s: $(PNR_EQCHECK_WALL)"; } > $$eq/job.yaml && \
	(cd $$eq && $(EQCHECK) --config job.yaml > eqcheck.log 2>&1); rc=$$?; \
	fi; \
	if [ $$rc = 0 ]; then status=PASS; else status=FAIL; fi; \
	unpartnered=$$(sed -n 's/.*diagnosis: \([0-9]*\) registers have no partner.*/\1/p' $$eq/eqcheck.log | tail -1); \
	echo "$$status rc=$$rc seconds=$$(($$(date +%s) - start))$${unpartnered:+ unpartnered_registers=$$unpartnered}" > $(2)/equivalence.txt; \
	echo "eqcheck $(1): $$(cat $(2)/equivalence.txt)"

# Gate-level test: the layout top synthesized as make synth does, then one
# top-level test on its netlist, started from x with the kit's cell models and
# no delays. Argument: output folder.
PNR_GATE_TEST ?= first_cycle_access
PNR_GATE_SEED ?= 1
PNR_GATE_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
pnr_gate_run = set -u; rm -rf $(1); mkdir -p $(1); start=$$(date +%s); \
	$(call synth_run,cbg_top_layout,$(1)/syn,,rtl/cbg_layout.f) > /dev/null; \
	if [ -s $(1)/syn/netlist.v ]; then \
	  timeout $(PNR_GATE_TIMEOUT) $(POPPY) sim -f dv/gate/files.f $(1)/syn/netlist.v $(PNR_GATE_CELL_MODELS) \
	    -nospecify --threads 1 --build-threads $(PNR_CORES) -sv_lib $(LIBCRYPTO) --cache $(1)/sim-cache \
	    --top tb_top --seed $(PNR_GATE_SEED) \
	    +test=$(PNR_GATE_TEST) +seed=$(PNR_GATE_SEED) > $(1)/test.log 2>&1 < /dev/null; rc=$$?; \
	else \
	  echo "synthesis of cbg_top_layout failed, see $(1)/syn/synth.log" > $(1)/test.log; rc=1; \
	fi; \
	if [ $$rc = 0 ] && grep -qx 'TEST PASSED' $(1)/test.log; then status=PASS; else status=FAIL; fi; \
	echo $$status > $(1)/result.txt; \
	echo "gate-level $(PNR_GATE_TEST) seed $(PNR_GATE_SEED): $$status rc=$$rc seconds=$$(($$(date +%s) - start))" | tee $(1)/summary.txt
