IO_DIR := $(BUILD)/io
IO_TIMEOUT ?= 600
IO_RTL := rtl/bz_ram_1r1w.v rtl/bz_fifo.v rtl/bz_io_port_dec.v rtl/bz_io_port_beat.v rtl/bz_io_port_wr.v rtl/bz_io_port_rd.v \
  rtl/bz_io_port.v
IO_SRC := $(IO_RTL) dv/chk/bz_io_port_chk.sv dv/chk/bz_io_port_prop_chk.sv dv/chk/bz_io_port_rd_chk.sv \
  dv/unit/io/bz_io_tb.sv
IO_VFLAGS := $(COVERAGE_FLAGS) $(VL_GROUPS) --main --exe --timing --assert -O1 --x-assign unique --x-initial unique \
  $(RTL_INC) -j $(JOBS) --Mdir $(IO_DIR)/obj --top-module bz_io_tb
IO_SEED ?= 11

.PHONY: test-io

$(IO_DIR)/obj/Vbz_io_tb: $(IO_SRC) rtl/lint.vlt rtl/include/bz_defs.vh
	mkdir -p $(IO_DIR)
	( $(VERILATOR) $(IO_VFLAGS) rtl/lint.vlt $(IO_SRC) && $(call VL_MAKE,$(IO_DIR)/obj,Vbz_io_tb) ) > $(IO_DIR)/build.log 2>&1 \
	  || { tail -40 $(IO_DIR)/build.log; exit 1; }

# the testbench prints one line per test and the totals; a run that ends early is a failure, and one
# stopped by the wall-clock time-out or a signal prints TIMEOUT or CRASH, which scripts/mutants.sh does
# not count as a kill
test-io: $(IO_DIR)/obj/Vbz_io_tb
	@rc=0; \
	timeout $(IO_TIMEOUT) $(IO_DIR)/obj/Vbz_io_tb +verilator+rand+reset+2 +verilator+coverage+file+$(IO_DIR)/run.dat +verilator+seed+$(IO_SEED) > $(IO_DIR)/run.log 2>&1 || rc=$$?; \
	grep -E "^(PASS|FAIL) " $(IO_DIR)/run.log || true; \
	if [ $$rc -eq 124 ]; then \
	  echo "TIMEOUT run after $(IO_TIMEOUT) s (see $(IO_DIR)/run.log)"; \
	  exit 1; \
	fi; \
	if [ $$rc -gt 128 ] && ! grep -q "^%Error" $(IO_DIR)/run.log; then \
	  echo "CRASH run ended with status $$rc (see $(IO_DIR)/run.log)"; \
	  exit 1; \
	fi; \
	if ! grep -qE "^[0-9]+ passed, [0-9]+ failed" $(IO_DIR)/run.log; then \
	  echo "FAIL run ended early with status $$rc (see $(IO_DIR)/run.log)"; \
	  echo "0 passed, 1 failed"; \
	  exit 1; \
	fi; \
	grep -E "^[0-9]+ passed, [0-9]+ failed" $(IO_DIR)/run.log; \
	test $$rc -eq 0 && grep -qE "^[0-9]+ passed, 0 failed" $(IO_DIR)/run.log
