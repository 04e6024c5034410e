DB_DIR := $(BUILD)/db
DB_TIMEOUT ?= 300
DB_RTL := rtl/bz_fifo.v rtl/bz_ram_1r1w.v rtl/bz_ram_fifo.v rtl/bz_ram_1r1w_be.v rtl/bz_db_grant.v rtl/bz_db_lines.v rtl/bz_data_buf.v
DB_SRC := $(DB_RTL) dv/chk/bz_data_buf_chk.sv dv/chk/bz_data_buf_prop_chk.sv dv/unit/db/bz_db_tb.sv
DB_VFLAGS := $(COVERAGE_FLAGS) $(VL_GROUPS) --main --exe --timing --assert -O1 --x-assign unique --x-initial unique \
  $(RTL_INC) -j $(JOBS) --Mdir $(DB_DIR)/obj --top-module bz_db_tb

.PHONY: test-db

$(DB_DIR)/obj/Vbz_db_tb: $(DB_SRC) rtl/lint.vlt rtl/include/bz_defs.vh
	mkdir -p $(DB_DIR)
	( $(VERILATOR) $(DB_VFLAGS) rtl/lint.vlt $(DB_SRC) && $(call VL_MAKE,$(DB_DIR)/obj,Vbz_db_tb) ) > $(DB_DIR)/build.log 2>&1 \
	  || { tail -40 $(DB_DIR)/build.log; exit 1; }

# the testbench prints one line per test and the totals; a run that ends early is a failure, and one
# stopped by the wall-clock time-out or a signal prints TIMEOUT or CRASH, which scripts/mutants.sh does
# not count as a kill
test-db: $(DB_DIR)/obj/Vbz_db_tb
	@rc=0; \
	timeout $(DB_TIMEOUT) $(DB_DIR)/obj/Vbz_db_tb +verilator+rand+reset+2 +verilator+coverage+file+$(DB_DIR)/run.dat +verilator+seed+11 > $(DB_DIR)/run.log 2>&1 || rc=$$?; \
	grep -E "^(PASS|FAIL) " $(DB_DIR)/run.log || true; \
	if [ $$rc -eq 124 ]; then \
	  echo "TIMEOUT run after $(DB_TIMEOUT) s (see $(DB_DIR)/run.log)"; \
	  exit 1; \
	fi; \
	if [ $$rc -gt 128 ] && ! grep -q "^%Error" $(DB_DIR)/run.log; then \
	  echo "CRASH run ended with status $$rc (see $(DB_DIR)/run.log)"; \
	  exit 1; \
	fi; \
	if ! grep -qE "^[0-9]+ passed, [0-9]+ failed" $(DB_DIR)/run.log; then \
	  echo "FAIL run ended early with status $$rc (see $(DB_DIR)/run.log)"; \
	  echo "0 passed, 1 failed"; \
	  exit 1; \
	fi; \
	grep -E "^[0-9]+ passed, [0-9]+ failed" $(DB_DIR)/run.log; \
	test $$rc -eq 0 && grep -qE "^[0-9]+ passed, 0 failed" $(DB_DIR)/run.log
