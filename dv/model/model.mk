# MURPHI MODELS OF THE REPLAY PROTOCOL

MODEL_DIR     ?= $(or $(BUILD),build)/model
MODEL_SRC     := dv/model
MODEL_TIMEOUT ?= 600
RUMUR         ?= rumur
MODEL_CC      ?= cc
MODEL_CFLAGS  := -O2 -mcx16

# run name, model file, constants changed (name=value, joined by +)
MODEL_PASS := \
  msg:ag_replay_msg: \
  pipe:ag_replay_pipe:

# run name, model file, constants changed, error the run must report
MODEL_FAIL := \
  msg_old_linkup:ag_replay_msg:ColdAtTrain=false+ColdUntilUp=false:link-up_expected_sequence_outside_the_replay_window \
  msg_cold_cleared:ag_replay_msg:ColdUntilUp=false:credits_conserved_once_both_are_open \
  msg_nak_kept:ag_replay_msg:NakWithdrawn=false:nak_for_a_flit_not_yet_sent \
  msg_stale_ack:ag_replay_msg:StaleIgnored=false+Credits=2:ack_outside_the_replay_window \
  pipe_restart_lost:ag_replay_pipe:RestartWins=false:replay_not_picked_in_time_after_a_restart \
  pipe_pointer_behind:ag_replay_pipe:AckMovesPointer=false:pointers_ordered \
  pipe_retrain_cut:ag_replay_pipe:DrainOnRetrain=false:accepted_flit_read_from_a_retired_or_unwritten_slot \
  pipe_bound_tight:ag_replay_pipe:NakBound=0:replay_not_picked_in_time_after_a_restart

model_field = $(word $(2),$(subst :, ,$(1)))
model_sets  = $(subst +, ,$(call model_field,$(1),3))
model_name  = $(word 1,$(subst =, ,$(1)))
model_value = $(word 2,$(subst =, ,$(1)))

# A variant is the model with some constants changed. The sed result is checked, so a renamed
# constant stops the build instead of running the unchanged model.
define model_variant
$(MODEL_DIR)/$(call model_field,$(1),1).m: $(MODEL_SRC)/$(call model_field,$(1),2).m
	@mkdir -p $(MODEL_DIR)
	sed -e '' $(foreach c,$(call model_sets,$(1)),-e 's/^\( *$(call model_name,$(c)) *: *\)[^;]*;/\1$(call model_value,$(c));/') $$< > $$@
	$(foreach c,$(call model_sets,$(1)),grep -q '^ *$(call model_name,$(c)) *: *$(call model_value,$(c));' $$@ &&) true

$(MODEL_DIR)/$(call model_field,$(1),1): $(MODEL_DIR)/$(call model_field,$(1),1).m
	$(RUMUR) --output $$@.c $$<
	$(MODEL_CC) $(MODEL_CFLAGS) -o $$@ $$@.c -lpthread
endef

$(foreach v,$(MODEL_PASS) $(MODEL_FAIL),$(eval $(call model_variant,$(v))))

MODEL_PASS_LOGS := $(foreach v,$(MODEL_PASS),$(MODEL_DIR)/$(call model_field,$(v),1).log)
MODEL_FAIL_LOGS := $(foreach v,$(MODEL_FAIL),$(MODEL_DIR)/$(call model_field,$(v),1).log)

# the adopted rules must pass in full
$(MODEL_PASS_LOGS): $(MODEL_DIR)/%.log: $(MODEL_DIR)/%
	timeout $(MODEL_TIMEOUT) $< > $@.tmp 2>&1 || { tail -40 $@.tmp; false; }
	grep -q 'No error found' $@.tmp
	mv $@.tmp $@
	@grep -E 'states, .* rules fired' $@

# with a rule removed, the model must find its known counterexample
$(MODEL_FAIL_LOGS): $(MODEL_DIR)/%.log: $(MODEL_DIR)/%
	timeout $(MODEL_TIMEOUT) $< > $@.tmp 2>&1; test $$? -eq 1
	grep -q "$(subst _, ,$(call model_field,$(filter $*:%,$(MODEL_FAIL)),4))" $@.tmp
	mv $@.tmp $@
	@echo "$*: counterexample found as expected"

.PHONY: model
model: $(MODEL_PASS_LOGS) $(MODEL_FAIL_LOGS)
