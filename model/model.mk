# Protocol models, checked with rumur

MODEL_DIR := $(BUILD)/model
MODEL_TIMEOUT := 300
RUMUR ?= rumur
RUMUR_FLAGS := --pack-state off --deadlock-detection stuck --colour off
MODEL_CC := cc -O2 -mcx16 -pthread

# Each run is a copy of a model with some constants set: name, model and sed script,
# separated by bars, with underscores standing for spaces
MODEL_PASS_RUNS := \
  protocol_two_tasks|chunk_protocol|s/TaskCount:_3;/TaskCount:_2;/ \
  protocol_store_single|chunk_protocol|s/Family:_0;/Family:_1;/;s/ImageSet:_0;/ImageSet:_1;/ \
  protocol_store_double|chunk_protocol|s/Family:_0;/Family:_1;/;s/ImageSet:_0;/ImageSet:_2;/ \
  protocol_hazard|chunk_protocol|s/Family:_0;/Family:_2;/ \
  pipeline_digest_delay1|pipeline|s/WriteDelay:_2;/WriteDelay:_1;/ \
  pipeline_digest_delay2|pipeline| \
  pipeline_hazard_delay1|pipeline|s/Part:_1;/Part:_2;/;s/WriteDelay:_2;/WriteDelay:_1;/ \
  pipeline_hazard_delay2|pipeline|s/Part:_1;/Part:_2;/ \
  pipeline_block_table|pipeline|s/Part:_1;/Part:_3;/ \
  extent_two_tasks|extent_protocol|s/TaskCount:_3;/TaskCount:_2;/ \
  extent_pack_empty|extent_protocol|s/Family:_0;/Family:_1;/;s/ImageLast:_5;/ImageLast:_1;/ \
  extent_pack_open|extent_protocol|s/Family:_0;/Family:_1;/;s/ImageFirst:_1;/ImageFirst:_2;/;s/ImageLast:_5;/ImageLast:_2;/ \
  extent_pack_shared|extent_protocol|s/Family:_0;/Family:_1;/;s/ImageFirst:_1;/ImageFirst:_3;/;s/ImageLast:_5;/ImageLast:_3;/ \
  extent_pack_closed|extent_protocol|s/Family:_0;/Family:_1;/;s/ImageFirst:_1;/ImageFirst:_4;/;s/ImageLast:_5;/ImageLast:_4;/ \
  extent_pack_raw|extent_protocol|s/Family:_0;/Family:_1;/;s/ImageFirst:_1;/ImageFirst:_5;/ \
  extent_fail_empty|extent_protocol|s/Family:_0;/Family:_2;/;s/ImageLast:_5;/ImageLast:_1;/ \
  extent_fail_open|extent_protocol|s/Family:_0;/Family:_2;/;s/ImageFirst:_1;/ImageFirst:_2;/;s/ImageLast:_5;/ImageLast:_2;/ \
  extent_fail_shared|extent_protocol|s/Family:_0;/Family:_2;/;s/ImageFirst:_1;/ImageFirst:_3;/;s/ImageLast:_5;/ImageLast:_3;/ \
  extent_fail_closed|extent_protocol|s/Family:_0;/Family:_2;/;s/ImageFirst:_1;/ImageFirst:_4;/;s/ImageLast:_5;/ImageLast:_4;/ \
  extent_fail_raw|extent_protocol|s/Family:_0;/Family:_2;/;s/ImageFirst:_1;/ImageFirst:_5;/

# Runs with a mechanism switched off must find their counterexample: name, model, sed script, message
MODEL_FAIL_RUNS := \
  pipeline_digest_no_acquire_forwarding|pipeline|s/ForwardAcquire:_true;/ForwardAcquire:_false;/|at_most_one_owner_per_key \
  pipeline_digest_no_release_forwarding|pipeline|s/ForwardRelease:_true;/ForwardRelease:_false;/|waiters_link_to_an_older_live_entry \
  pipeline_hazard_no_acquire_forwarding|pipeline|s/Part:_1;/Part:_2;/;s/ForwardAcquire:_true;/ForwardAcquire:_false;/|at_most_one_owner_per_key \
  pipeline_block_table_no_line_lock|pipeline|s/Part:_1;/Part:_3;/;s/LineLock:_true;/LineLock:_false;/|stale_block_table_read \
  extent_live_bit_at_decrement|extent_protocol|s/TaskCount:_3;/TaskCount:_2;/;s/Family:_0;/Family:_1;/;s/LiveClearedByDecrement:_false;/LiveClearedByDecrement:_true;/|push_of_a_block_still_indexed \
  extent_open_block_freed|extent_protocol|s/TaskCount:_3;/TaskCount:_2;/;s/OpenBlockFreed:_false;/OpenBlockFreed:_true;/|the_open_block_is_never_on_the_free_ring \
  extent_write_failure_frees_block|extent_protocol|s/TaskCount:_3;/TaskCount:_2;/;s/WriteFailureFreesBlock:_false;/WriteFailureFreesBlock:_true;/|push_of_a_block_with_a_counted_extent \
  extent_delete_by_block|extent_protocol|s/TaskCount:_3;/TaskCount:_2;/;s/DeleteMatchesSlot:_true;/DeleteMatchesSlot:_false;/|delete_of_the_index_entry_of_a_counted_extent

model_field = $(subst _, ,$(word $(2),$(subst |, ,$(1))))
model_name = $(word 1,$(subst |, ,$(1)))

MODEL_PASS_NAMES := $(foreach run,$(MODEL_PASS_RUNS),$(call model_name,$(run)))
MODEL_FAIL_NAMES := $(foreach run,$(MODEL_FAIL_RUNS),$(call model_name,$(run)))

$(MODEL_DIR):
	mkdir -p $@

# Source copy, generated verifier and binary of one run
define model_build
$(MODEL_DIR)/$(call model_name,$(1)).m: model/$(word 2,$(subst |, ,$(1))).m model/model.mk | $(MODEL_DIR)
	sed -e '$(call model_field,$(1),3)' $$< > $$@

$(MODEL_DIR)/$(call model_name,$(1)): $(MODEL_DIR)/$(call model_name,$(1)).m
	$(RUMUR) $(RUMUR_FLAGS) --output $$@.c $$<
	$(MODEL_CC) -o $$@ $$@.c
endef

$(foreach run,$(MODEL_PASS_RUNS) $(MODEL_FAIL_RUNS),$(eval $(call model_build,$(run))))

.PHONY: model $(addprefix model-,$(MODEL_PASS_NAMES) $(MODEL_FAIL_NAMES))

model: $(addprefix model-,$(MODEL_PASS_NAMES) $(MODEL_FAIL_NAMES))

# A pass run fails on any error, a deadlock, a liveness failure or the time limit
$(addprefix model-,$(MODEL_PASS_NAMES)): model-%: $(MODEL_DIR)/%
	@status=0; timeout $(MODEL_TIMEOUT) $< > $<.log 2>&1 || status=$$?; \
	if [ $$status -eq 124 ]; then echo "$*: over $(MODEL_TIMEOUT) s"; exit 1; fi; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found' $<.log; then \
	  grep -v 'states explored' $<.log | tail -60; echo "$*: FAILED (exit $$status)"; exit 1; fi; \
	echo "$*: passed, $$(grep -o '[0-9]* states, [0-9]* rules fired in [0-9]*s' $<.log)"

# A switched-off run passes only if it reports the expected counterexample
define model_expect
model-$(call model_name,$(1)): $(MODEL_DIR)/$(call model_name,$(1))
	@status=0; timeout $(MODEL_TIMEOUT) $$< > $$<.log 2>&1 || status=$$$$?; \
	if [ $$$$status -eq 124 ]; then echo "$(call model_name,$(1)): over $(MODEL_TIMEOUT) s"; exit 1; fi; \
	if [ $$$$status -eq 1 ] && grep -q '$(call model_field,$(1),4)' $$<.log; then \
	  echo "$(call model_name,$(1)): counterexample found as expected ($(call model_field,$(1),4))"; \
	else echo "$(call model_name,$(1)): expected counterexample missing (exit $$$$status)"; exit 1; fi
endef

$(foreach run,$(MODEL_FAIL_RUNS),$(eval $(call model_expect,$(run))))
