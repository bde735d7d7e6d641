# FORMAL PROOFS
# Every dv/formal/NAME.sby is a proof of its own, run by SymbiYosys in FORMAL_OUT/NAME. Each proof takes one
# slot of the job server.
FORMAL_OUT := $(BUILD)/formal
FORMAL_PROOFS := $(sort $(basename $(notdir $(wildcard dv/formal/*.sby))))
formal_result = $(FORMAL_OUT)/$(1).result

.PHONY: formal

$(foreach proof,$(FORMAL_PROOFS),$(call formal_result,$(proof))): $(FORMAL_OUT)/%.result: dv/formal/%.sby FORCE
	@bash dv/formal/run.sh $* $(FORMAL_OUT) >/dev/null || true

# SUMMARY
# A proof fails when its result file is missing or does not start with PASS.
formal: $(call ci_order,$(foreach proof,$(FORMAL_PROOFS),formal:$(proof)=$(call formal_result,$(proof))))
	@pass=0; fail=0; \
	for proof in $(FORMAL_PROOFS); do \
	  result=$(call formal_result,$$proof); \
	  if [[ -f $$result ]]; then cat $$result; else echo "FAIL formal $$proof: no result"; fi; \
	  if [[ -f $$result && $$(head -1 $$result) == PASS* ]]; then pass=$$((pass + 1)); else fail=$$((fail + 1)); fi; \
	done; \
	echo "$$pass proved, $$fail failed"; \
	test $$fail -eq 0 -a $$pass -gt 0
