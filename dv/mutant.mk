# top-level tests for mutants: a shorter list, built with the flags of make test-top so that the
# compiler cache holds every file that the row leaves unchanged
MUTANT_LIST ?= dv/mutant.list
MUTANT_FIRST ?= 0

.PHONY: test-top-mutant test-top-layout-mutant

# A wall-clock time-out and a simulator crash are printed as TIMEOUT and CRASH, apart from
# FAIL, because neither counts as a kill. The cycle watchdog of the testbench ends in FAIL.
# $(call MUTANT_RUN,build directory)
define MUTANT_RUN
	@pass=0; fail=0; other=0; \
	while read -r t seed; do \
	  case "$$t" in ''|\#*) continue ;; esac; \
	  if [ -n "$$(awk -v t=$$t -v s=$$seed '$$1 == t && $$2 == s' $(TOP_KNOWN))" ]; then \
	    echo "ERROR $$t $$seed is a known issue and cannot judge a mutant"; other=$$((other + 1)); continue; \
	  fi; \
	  log=$(1)/$$t.$$seed.log; rc=0; \
	  timeout $(TOP_TIMEOUT) $(1)/obj/Vbz_tb_top +TEST=$$t +SEED=$$seed +verilator+rand+reset+2 \
	    +verilator+seed+$$seed > $$log 2>&1 || rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q "^TEST $$t PASS" $$log && ! grep -q "%Error" $$log; then \
	    echo "PASS $$t"; pass=$$((pass + 1)); \
	  elif [ $$rc -eq 124 ]; then \
	    echo "TIMEOUT $$t after $(TOP_TIMEOUT) s (see $$log)"; other=$$((other + 1)); \
	  elif grep -Eq "^TEST $$t FAIL|%Error: .*(Assertion failed|\\\$$stop)" $$log; then \
	    echo "FAIL $$t (see $$log)"; fail=$$((fail + 1)); \
	    if [ $(MUTANT_FIRST) -eq 1 ]; then break; fi; \
	  else \
	    echo "CRASH $$t exit $$rc (see $$log)"; other=$$((other + 1)); \
	  fi; \
	done < $(MUTANT_LIST); \
	echo "$$pass passed, $$fail failed, $$other neither"; \
	test $$fail -eq 0 -a $$other -eq 0
endef

test-top-mutant:
	$(MAKE) test-top-build
	$(call MUTANT_RUN,$(TOP_DIR))

# the same at the layout size, for rows that only the layout size shows
test-top-layout-mutant:
	$(MAKE) test-top-layout-build
	$(call MUTANT_RUN,$(TOP_LAYOUT_DIR))
