# FORMAL PROOFS
# Every dv/formal/NAME.sby is a proof of its own, run by SymbiYosys in FORMAL_OUT/NAME. Each proof takes one
# slot of the job server.
FORMAL_OUT := $(BUILD)/formal
FORMAL_PROOFS := $(sort $(basename $(notdir $(wildcard dv/formal/*.sby))))
formal_result = $(FORMAL_OUT)/$(1).result

.PHONY: formal

$(foreach proof,$(FORMAL_PROOFS),$(call formal_result,$(proof))): $(FORMAL_OUT)/%.result: dv/formal/%.sby FORCE
	@bash dv/formal/run.sh $* $(FORMAL_OUT) >/dev/null || true

# KNOWN FAILURES
# A proof listed here still runs and prints its result, marked KNOWN, without failing the target. Each entry
# stands in the README's known issues with its reason, and an entry that passes fails the target, so the list
# cannot go stale.
FORMAL_KNOWN_FAIL :=

# SUMMARY
# A proof fails when its result file is missing or does not start with PASS.
formal: $(call ci_order,$(foreach proof,$(FORMAL_PROOFS),formal:$(proof)=$(call formal_result,$(proof))))
	@pass=0; fail=0; known=0; \
	for proof in $(FORMAL_PROOFS); do \
	  result=$(call formal_result,$$proof); \
	  if [[ -f $$result && $$(head -1 $$result) == PASS* ]]; then ok=1; else ok=0; fi; \
	  if [[ " $(FORMAL_KNOWN_FAIL) " == *" $$proof "* ]]; then \
	    if [[ $$ok -eq 1 ]]; then \
	      echo "FAIL formal $$proof: listed in FORMAL_KNOWN_FAIL but proved, remove the entry"; fail=$$((fail + 1)); \
	    else \
	      echo "KNOWN-$$(head -1 $$result 2>/dev/null || echo "FAIL formal $$proof: no result")"; known=$$((known + 1)); \
	    fi; \
	    continue; \
	  fi; \
	  if [[ -f $$result ]]; then cat $$result; else echo "FAIL formal $$proof: no result"; fi; \
	  if [[ $$ok -eq 1 ]]; then pass=$$((pass + 1)); else fail=$$((fail + 1)); fi; \
	done; \
	echo "$$pass proved, $$fail failed, $$known known failures"; \
	test $$fail -eq 0 -a $$pass -gt 0
