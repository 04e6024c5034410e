# top-level tests for mutants: a shorter list and an unoptimized c++ build
MUTANT_LIST := dv/mutant.list

.PHONY: test-top-mutant

test-top-mutant:
	$(MAKE) test-top TOP_LIST=$(MUTANT_LIST) OPT_FAST=-O0
