# SymbiYosys proofs
#
# Included by the top Makefile. Each proof is dv/formal/NAME.sby and runs in
# its own work folder under $(BUILD)/formal. A proof passes only when sby ends
# with PASS. A failed, undecided, erroring or timed-out proof fails make formal.

SBY ?= sby
FORMAL_TIMEOUT ?= 600
FORMAL_PROOFS := $(sort $(basename $(notdir $(wildcard $(ROOT)/dv/formal/*.sby))))
FORMAL_RESULTS := $(FORMAL_PROOFS:%=$(RESULTS)/formal/%)

.PHONY: formal $(FORMAL_PROOFS:%=formal-%)

$(RESULTS)/formal/%: FORCE
	@mkdir -p $(@D) $(ABS_BUILD)/formal
	@rm -rf $@ $(ABS_BUILD)/formal/$*
	@start=$$(date +%s); rc=0; \
	(cd $(ABS_ROOT)/dv/formal && timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(ABS_BUILD)/formal/$* $*.sby) \
	  > $(ABS_BUILD)/formal/$*.log 2>&1 || rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	status=$$(awk '{print $$1}' $(ABS_BUILD)/formal/$*/status 2>/dev/null || true); \
	if [ $$rc -eq 124 ]; then echo timeout > $@; \
	elif [ $$rc -eq 0 ] && [ "$$status" = PASS ]; then echo pass > $@; \
	else echo "fail" > $@; fi; \
	echo "formal/$*: $$(cat $@) (sby $${status:-no status}, $$seconds s, log in $(ABS_BUILD)/formal/$*.log)"

$(FORMAL_PROOFS:%=formal-%): formal-%: $(RESULTS)/formal/%
	@[ "$$(cat $<)" = pass ]

formal: $(FORMAL_RESULTS)
	@pass=0; fail=0; \
	for result in $(FORMAL_RESULTS); do \
	  if [ "$$(cat $$result 2>/dev/null)" = pass ]; then pass=$$((pass + 1)); \
	  else echo "FAILED: $${result#$(RESULTS)/} ($$(cat $$result 2>/dev/null || echo missing))"; \
	    fail=$$((fail + 1)); fi; \
	done; \
	echo "$$pass proved, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$pass -gt 0 ]
