MP_DIR := $(BUILD)/mp
MP_TIMEOUT ?= 600
MP_RTL := rtl/bz_fifo.v rtl/bz_ram_1r1w.v rtl/bz_ram_fifo.v rtl/bz_mp_write.v rtl/bz_mem_port.v
MP_SRC := $(MP_RTL) dv/chk/bz_mem_port_chk.sv dv/chk/bz_mem_port_prop_chk.sv dv/chk/bz_mp_write_chk.sv \
  dv/unit/mp/bz_mp_tb.sv
MP_VFLAGS := $(COVERAGE_FLAGS) $(VL_GROUPS) --main --exe --timing --assert -O1 --x-assign unique --x-initial unique \
  $(RTL_INC) -j $(JOBS) --Mdir $(MP_DIR)/obj --top-module bz_mp_tb

.PHONY: test-mp

$(MP_DIR)/obj/Vbz_mp_tb: $(MP_SRC) rtl/lint.vlt rtl/include/bz_defs.vh
	mkdir -p $(MP_DIR)
	( $(VERILATOR) $(MP_VFLAGS) rtl/lint.vlt $(MP_SRC) && $(call VL_MAKE,$(MP_DIR)/obj,Vbz_mp_tb) ) > $(MP_DIR)/build.log 2>&1 \
	  || { tail -40 $(MP_DIR)/build.log; exit 1; }

# the testbench prints one line per test and the totals; a run that ends early is a failure, and one
# stopped by the wall-clock time-out or a signal prints TIMEOUT or CRASH, which scripts/mutants.sh does
# not count as a kill
test-mp: $(MP_DIR)/obj/Vbz_mp_tb
	@rc=0; \
	timeout $(MP_TIMEOUT) $(MP_DIR)/obj/Vbz_mp_tb +verilator+rand+reset+2 +verilator+coverage+file+$(MP_DIR)/run.dat +verilator+seed+7 > $(MP_DIR)/run.log 2>&1 || rc=$$?; \
	grep -E "^(PASS|FAIL) |^ +throughput" $(MP_DIR)/run.log || true; \
	if [ $$rc -eq 124 ]; then \
	  echo "TIMEOUT run after $(MP_TIMEOUT) s (see $(MP_DIR)/run.log)"; \
	  exit 1; \
	fi; \
	if [ $$rc -gt 128 ] && ! grep -q "^%Error" $(MP_DIR)/run.log; then \
	  echo "CRASH run ended with status $$rc (see $(MP_DIR)/run.log)"; \
	  exit 1; \
	fi; \
	if ! grep -qE "^[0-9]+ passed, [0-9]+ failed" $(MP_DIR)/run.log; then \
	  echo "FAIL run ended early with status $$rc (see $(MP_DIR)/run.log)"; \
	  echo "0 passed, 1 failed"; \
	  exit 1; \
	fi; \
	grep -E "^[0-9]+ passed, [0-9]+ failed" $(MP_DIR)/run.log; \
	test $$rc -eq 0 && grep -qE "^[0-9]+ passed, 0 failed" $(MP_DIR)/run.log
