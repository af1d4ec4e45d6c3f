# Formal proofs, one SymbiYosys job per folder under formal/, $(JOBS) proofs at a time
FORMAL_PROOFS  := $(sort $(patsubst formal/%/,%,$(dir $(wildcard formal/*/*.sby))))
FORMAL_DIR     := $(BUILD)/formal
FORMAL_TIMEOUT ?= 300
FORMAL_RESULTS := $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_PROOFS)))

.PHONY: formal

# Each proof writes one result line and never fails its recipe, so the others run to the end.
# The summary below reads the lines in a fixed order and fails on a missing one.
formal:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_RESULTS)
	@$(MAKE) --no-print-directory -j $(JOBS) $(FORMAL_RESULTS) || true
	@passed=0; failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  result=$(FORMAL_DIR)/$$proof.result; \
	  if [ -s $$result ]; then cat $$result; else printf '%-16s %s\n' $$proof NORESULT; fi; \
	  if [ -s $$result ] && [ "$$(awk '{print $$2}' $$result)" = PASS ]; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]

$(FORMAL_DIR)/%.result: FORCE
	@proof=$*; \
	job=$(abspath $(FORMAL_DIR))/$$proof; \
	rm -rf $$job; \
	start=$$(date +%s); \
	( cd formal/$$proof && timeout $(FORMAL_TIMEOUT) sby -f -d $$job $$proof.sby ) \
	  > $(FORMAL_DIR)/$$proof.log 2>&1; \
	rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	engine=$$(sed -n '/^\[engines\]/{n;p;}' formal/$$proof/$$proof.sby); \
	mode=$$(sed -n 's/^mode //p' formal/$$proof/$$proof.sby); \
	depth=$$(sed -n 's/^depth //p' formal/$$proof/$$proof.sby); \
	if [ "$$mode" != prove ]; then scope="depth $$depth"; \
	elif [ -n "$$depth" ]; then scope="unbounded k=$$depth"; else scope=unbounded; fi; \
	status=$$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' $(FORMAL_DIR)/$$proof.log | tail -1); \
	if [ $$rc -eq 124 ]; then status=TIMEOUT; fi; \
	if [ -z "$$status" ]; then status=ERROR; fi; \
	if [ $$rc -ne 0 ] && [ "$$status" = PASS ]; then status=ERROR; fi; \
	printf '%-16s %-8s %-14s %-14s %4ds\n' $$proof $$status "$$engine" "$$scope" $$seconds > $@
