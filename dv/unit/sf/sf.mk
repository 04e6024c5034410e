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

# a wall-clock time-out or a signal prints TIMEOUT or CRASH apart from FAIL
test-sf: $(SF_BUILD)/obj/Vbz_sf_tb
	@rc=0; \
	timeout $(SF_TIMEOUT) $(SF_BUILD)/obj/Vbz_sf_tb +verilator+rand+reset+2 +verilator+seed+$(SF_SEED) +seed=$(SF_SEED) \
	  +verilator+error+limit+100000 +verilator+coverage+file+$(SF_BUILD)/test-sf.dat 2>&1 \
	  | tee $(SF_BUILD)/test-sf.log || rc=$$?; \
	if [ $$rc -eq 124 ]; then \
	  echo "TIMEOUT test-sf after $(SF_TIMEOUT) s (see $(SF_BUILD)/test-sf.log)"; \
	elif [ $$rc -gt 128 ] && ! grep -q "^%Error" $(SF_BUILD)/test-sf.log; then \
	  echo "CRASH test-sf status $$rc (see $(SF_BUILD)/test-sf.log)"; \
	fi; \
	exit $$rc

$(SF_BUILD)/obj/Vbz_sf_tb: $(SF_RTL) $(SF_TB) rtl/include/bz_defs.vh dv/unit/sf/sf.mk
	mkdir -p $(SF_BUILD)
	$(VERILATOR) --main --exe --timing --assert --x-assign unique --x-initial unique -O1 \
	  $(SF_VFLAGS) -j $(JOBS) $(RTL_INC) --top-module bz_sf_tb --Mdir $(SF_BUILD)/obj -o Vbz_sf_tb \
	  $(SF_RTL) $(SF_TB)
	$(call VL_MAKE,$(SF_BUILD)/obj,Vbz_sf_tb,$(SF_MAKE))

# random and walk tests at layout size (not part of test-sf); the other directed tests use full-size
# trackers and sets and are compiled but not run, hence the SELRANGE waiver in bz_sf_layout.vlt
.PHONY: test-sf-layout

test-sf-layout: $(SF_BUILD)/obj_layout/Vbz_sf_tb
	$(SF_BUILD)/obj_layout/Vbz_sf_tb +verilator+rand+reset+2 +verilator+seed+$(SF_SEED) +seed=$(SF_SEED) \
	  +verilator+error+limit+100000 +random_only +walk_tests \
	  | tee $(SF_BUILD)/test-sf-layout.log

$(SF_BUILD)/obj_layout/Vbz_sf_tb: $(SF_RTL) $(SF_TB) rtl/include/bz_defs.vh dv/unit/sf/sf.mk dv/unit/sf/bz_sf_layout.vlt
	mkdir -p $(SF_BUILD)
	$(VERILATOR) --main --exe --timing --assert --x-assign unique --x-initial unique -O1 \
	  $(SF_VFLAGS) -j $(JOBS) $(RTL_INC) +define+BZ_SIZE_LAYOUT --top-module bz_sf_tb \
	  --Mdir $(SF_BUILD)/obj_layout -o Vbz_sf_tb dv/unit/sf/bz_sf_layout.vlt $(SF_RTL) $(SF_TB)
	$(call VL_MAKE,$(SF_BUILD)/obj_layout,Vbz_sf_tb,$(SF_MAKE))
