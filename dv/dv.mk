TOP_DIR := $(BUILD)/top
TOP_LIST := dv/tests/top.list
TOP_KNOWN := dv/tests/known_issues.txt
TOP_TB := dv/tb/bz_tb_sb_pkg.sv dv/tb/bz_tb_cfg_pkg.sv dv/tb/bz_tb_agent.sv dv/tb/bz_tb_mesh.sv \
  dv/tb/bz_tb_axi_mem.sv dv/tb/bz_tb_axi_io.sv dv/tb/bz_tb_apb.sv dv/tb/bz_tb_refmodel.sv \
  dv/tb/bz_tb_inv_chk.sv dv/tb/bz_tb_top.sv
TOP_CHK := $(wildcard dv/chk/*.sv)
TOP_VLT := dv/tb/bz_tb.vlt
TOP_VFLAGS := --binary --timing --assert -O2 --x-assign unique --x-initial unique $(RTL_INC) -Idv/tb -Idv/tests \
  --unroll-count 8 -j $(JOBS) --Mdir $(TOP_DIR)/obj --top-module bz_tb_top
TOP_TIMEOUT ?= 300

.PHONY: test-top test-top-build

test-top-build: $(TOP_DIR)/obj/Vbz_tb_top

$(TOP_DIR)/obj/Vbz_tb_top: $(TOP_TB) $(wildcard dv/tb/*.svh dv/tests/*.svh) $(TOP_CHK) $(TOP_VLT) $(RTL_F) $(wildcard rtl/*.v rtl/include/*.vh)
	mkdir -p $(TOP_DIR)
	$(VERILATOR) $(TOP_VFLAGS) $(TOP_VLT) -f $(RTL_F) $(TOP_CHK) $(TOP_TB) > $(TOP_DIR)/build.log 2>&1 \
	  || { tail -40 $(TOP_DIR)/build.log; exit 1; }

# one line per test, then the totals; a failing known issue counts as XFAIL
test-top: test-top-build
	@pass=0; fail=0; \
	while read -r t seed; do \
	  case "$$t" in ''|\#*) continue ;; esac; \
	  log=$(TOP_DIR)/$$t.log; \
	  if timeout $(TOP_TIMEOUT) $(TOP_DIR)/obj/Vbz_tb_top +TEST=$$t +SEED=$$seed +verilator+rand+reset+2 \
	       +verilator+seed+$$seed > $$log 2>&1 && grep -q "^TEST $$t PASS" $$log; then \
	    echo "PASS $$t"; pass=$$((pass + 1)); \
	  elif grep -q "^$$t " $(TOP_KNOWN); then \
	    echo "XFAIL $$t (see $$log)"; \
	  else \
	    echo "FAIL $$t (see $$log)"; fail=$$((fail + 1)); \
	  fi; \
	done < $(TOP_LIST); \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0
