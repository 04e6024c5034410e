# filter pipeline unit tests
SF_BUILD := $(BUILD)/sf
SF_RTL := rtl/bz_ram_1rw.v rtl/bz_copy_reg.v $(wildcard rtl/bz_sf_*.v)
SF_TB := dv/chk/bz_sf_pipe_chk.sv dv/chk/bz_sf_walk_chk.sv dv/chk/bz_sf_update_prop_chk.sv dv/unit/sf/bz_sf_tb.sv
SF_SEED ?= 1
SF_TIMEOUT ?= 900
# the testbench model makes one large C++ file: split it and compile without optimization
SF_VFLAGS := $(COVERAGE_FLAGS) $(VL_GROUPS) --output-split 5000
SF_MAKE := OPT_FAST=-O0 OPT_SLOW=-O0

.PHONY: test-sf

# The error limit lets the run go on past a failed assertion, so that every test reports. Every %Error
# line fails the target and is counted against the test it fell in, printed or not, because only two of
# the bound checkers keep a failure count that the testbench reads.
SF_REPORT := /%Error/ { errors++; total++; if (total <= 10) print; next } \
  /^-Info: .*ignored due to \+verilator\+error\+limit/ { next } \
  /^PASS / && errors { $$0 = "FAIL " $$2 " (" errors " %Error lines)" } \
  /^(PASS|FAIL) / { if ($$1 == "PASS") passed++; else failed++; errors = 0; print; next } \
  /^[0-9]+ passed, [0-9]+ failed$$/ { totals = 1; next } \
  { print } \
  END { if (errors) { print "FAIL " run ": " errors " %Error lines after the last test"; failed++ } \
    if (totals) printf "%d passed, %d failed, %d %%Error lines\n", passed, failed, total; \
    exit !(totals && failed == 0 && total == 0) }

# A wall-clock time-out or a signal prints TIMEOUT or CRASH apart from FAIL.
# $(call SF_RUN,obj directory,run name,arguments)
define SF_RUN
	@rc=0; log=$(SF_BUILD)/$(2).log; \
	timeout $(SF_TIMEOUT) $(SF_BUILD)/$(1)/Vbz_sf_tb +verilator+rand+reset+2 +verilator+seed+$(SF_SEED) +seed=$(SF_SEED) \
	  +verilator+error+limit+100000 +verilator+coverage+file+$(SF_BUILD)/$(2).dat $(3) > $$log 2>&1 || rc=$$?; \
	ok=0; awk -v run=$(2) '$(SF_REPORT)' $$log || ok=$$?; \
	if [ $$rc -eq 124 ]; then \
	  echo "TIMEOUT $(2) after $(SF_TIMEOUT) s (see $$log)"; \
	elif [ $$rc -gt 128 ] && ! grep -q "%Error" $$log; then \
	  echo "CRASH $(2) status $$rc (see $$log)"; \
	elif ! grep -qE "^[0-9]+ passed, [0-9]+ failed$$" $$log; then \
	  echo "FAIL $(2) ended early with status $$rc (see $$log)"; \
	fi; \
	test $$rc -eq 0 -a $$ok -eq 0
endef

# a listed test is left out of the main run and then runs alone on SF_SEED, where it prints XFAIL or
# XPASS without failing the target; an unparsed row or a listed test the bench lacks fails it
SF_KNOWN := dv/unit/known_issues.txt
SF_LISTED = $(shell awk -v s=$(SF_SEED) '$$1 == "test-sf" && $$2 ~ /^[A-Za-z0-9_]+$$/ && $$3 == s { print $$2 }' $(SF_KNOWN) 2> /dev/null)
SF_COMMA := ,
SF_EMPTY :=
SF_SPACE := $(SF_EMPTY) $(SF_EMPTY)

test-sf: $(SF_BUILD)/obj/Vbz_sf_tb
	@test -f $(SF_KNOWN) || { echo "FAIL test-sf: no $(SF_KNOWN)"; exit 1; }; \
	bad=$$(grep -Ev '^[[:space:]]*(#|$$)|^test-[a-z-]+ [A-Za-z0-9_]+ [0-9]+ +[^ ].*$$' $(SF_KNOWN) || true); \
	test -z "$$bad" || { echo "FAIL test-sf: unparsed line in $(SF_KNOWN): $$bad"; exit 1; }
	$(call SF_RUN,obj,test-sf,$(if $(SF_LISTED),+skip=$(subst $(SF_SPACE),$(SF_COMMA),$(strip $(SF_LISTED)))))
	@rm -f $(SF_BUILD)/test-sf.*.dat; \
	for t in $(SF_LISTED); do \
	  rc=0; log=$(SF_BUILD)/test-sf.$$t.log; \
	  timeout $(SF_TIMEOUT) $(SF_BUILD)/obj/Vbz_sf_tb +verilator+rand+reset+2 +verilator+seed+$(SF_SEED) +seed=$(SF_SEED) \
	    +verilator+error+limit+100000 +verilator+coverage+file+$(SF_BUILD)/test-sf.$$t.dat +test=$$t > $$log 2>&1 || rc=$$?; \
	  if grep -q "no test named $$t" $$log; then \
	    echo "FAIL test-sf: no test $$t in the testbench, listed in $(SF_KNOWN)"; exit 1; \
	  elif [ $$rc -eq 0 ] && grep -q "^PASS $$t$$" $$log && ! grep -q "%Error" $$log; then \
	    echo "XPASS $$t $(SF_SEED) (listed in $(SF_KNOWN), see $$log)"; \
	  elif [ $$rc -eq 124 ]; then \
	    echo "XFAIL $$t $(SF_SEED) (timed out after $(SF_TIMEOUT) s, see $$log)"; \
	  elif [ $$rc -gt 128 ]; then \
	    echo "XFAIL $$t $(SF_SEED) (crashed with status $$rc, see $$log)"; \
	  else \
	    echo "XFAIL $$t $(SF_SEED) (exit status $$rc, $$(grep -c "%Error" $$log) %Error lines, see $$log)"; \
	  fi; \
	done

$(SF_BUILD)/obj/Vbz_sf_tb: $(SF_RTL) $(SF_TB) rtl/include/bz_defs.vh dv/unit/sf/sf.mk
	mkdir -p $(SF_BUILD)
	$(VERILATOR) --main --exe --timing --assert --x-assign unique --x-initial unique -O1 \
	  $(SF_VFLAGS) -j $(JOBS) $(RTL_INC) --top-module bz_sf_tb --Mdir $(SF_BUILD)/obj -o Vbz_sf_tb \
	  $(SF_RTL) $(SF_TB)
	$(call VL_MAKE,$(SF_BUILD)/obj,Vbz_sf_tb,$(SF_MAKE))

# random and walk tests at layout size, run by make test; the other directed tests use full-size
# trackers and sets and are compiled but not run, hence the SELRANGE waiver in bz_sf_layout.vlt
.PHONY: test-sf-layout

test-sf-layout: $(SF_BUILD)/obj_layout/Vbz_sf_tb
	$(call SF_RUN,obj_layout,test-sf-layout,+random_only +walk_tests)

$(SF_BUILD)/obj_layout/Vbz_sf_tb: $(SF_RTL) $(SF_TB) rtl/include/bz_defs.vh dv/unit/sf/sf.mk dv/unit/sf/bz_sf_layout.vlt
	mkdir -p $(SF_BUILD)
	$(VERILATOR) --main --exe --timing --assert --x-assign unique --x-initial unique -O1 \
	  $(SF_VFLAGS) -j $(JOBS) $(RTL_INC) +define+BZ_SIZE_LAYOUT --top-module bz_sf_tb \
	  --Mdir $(SF_BUILD)/obj_layout -o Vbz_sf_tb dv/unit/sf/bz_sf_layout.vlt $(SF_RTL) $(SF_TB)
	$(call VL_MAKE,$(SF_BUILD)/obj_layout,Vbz_sf_tb,$(SF_MAKE))
