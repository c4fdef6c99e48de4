# Formal proofs, one SymbiYosys file each. A proof that fails, errors out or
# runs past FORMAL_TIMEOUT counts as failed.

BUILD ?= build
FORMAL_PROOFS := digest ring sq_arb chunk_buf axi_mux sha_dispatch ns_dispatch backend_dispatch
FORMAL_TIMEOUT ?= 300
SBY ?= sby

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

formal:
	@rm -rf $(BUILD)/formal
	@mkdir -p $(BUILD)/formal
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k $(if $(filter -j%,$(MAKEFLAGS)),,-j2) $(addprefix formal-,$(FORMAL_PROOFS)) || true
	@cat $(foreach proof,$(FORMAL_PROOFS),$(BUILD)/formal/$(proof).result) 2>/dev/null > $(BUILD)/formal/results.txt || true
	@passed=$$(grep -c '^PASS ' $(BUILD)/formal/results.txt); \
	failed=$$(( $(words $(FORMAL_PROOFS)) - passed )); \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@set -u; start=$$(date +%s); \
	TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f formal/$*.sby -d $(BUILD)/formal/$* \
	  > $(BUILD)/formal/$*.log 2>&1; rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$rc = 0 ] && grep -q 'DONE (PASS' $(BUILD)/formal/$*.log; then status=PASS; else status=FAIL; fi; \
	echo "$$status $* rc=$$rc $${seconds}s" | tee $(BUILD)/formal/$*.result; \
	if [ $$status = FAIL ]; then grep -E 'failed assertion|counterexample trace|DONE' $(BUILD)/formal/$*.log || true; fi
