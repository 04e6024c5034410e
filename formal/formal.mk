FORMAL_DIR := $(BUILD)/formal
FORMAL_SBY := $(sort $(wildcard formal/*/*.sby))
FORMAL_TIMEOUT ?= 600

# one line per property, then the totals; a proof that errs, times out or stays undecided fails,
# and the later proofs still run
formal:
	@test -n "$(FORMAL_SBY)" || { echo "FAIL formal: no proof files"; exit 1; }
	@mkdir -p $(FORMAL_DIR); \
	start=$$(date +%s); \
	for f in $(FORMAL_SBY); do \
	  formal/prove.sh $$f $(FORMAL_DIR) $(FORMAL_TIMEOUT) || echo "FAIL $$f: proof failed"; \
	done | tee $(FORMAL_DIR)/summary.txt; \
	pass=$$(grep -c '^PASS ' $(FORMAL_DIR)/summary.txt || true); \
	fail=$$(grep -vc '^PASS ' $(FORMAL_DIR)/summary.txt || true); \
	echo "$$pass passed, $$fail failed in $$(($$(date +%s) - start)) s"; \
	test "$$fail" -eq 0 && test "$$pass" -gt 0

# the proofs of one unit
formal-atm formal-sync formal-trk: formal-%:
	@mkdir -p $(FORMAL_DIR); \
	fail=0; \
	for f in $(sort $(wildcard formal/$*/*.sby)); do \
	  formal/prove.sh $$f $(FORMAL_DIR) $(FORMAL_TIMEOUT) || fail=1; \
	done; \
	test -n "$(wildcard formal/$*/*.sby)" && test $$fail -eq 0
