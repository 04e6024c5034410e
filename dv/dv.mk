TOP_DIR := $(BUILD)/top
TOP_LIST := dv/tests/top.list
TOP_KNOWN := dv/tests/known_issues.txt
TOP_COVER ?=
TOP_TB := dv/tb/bz_tb_sb_pkg.sv dv/tb/bz_tb_cfg_pkg.sv dv/tb/bz_tb_agent.sv dv/tb/bz_tb_mesh.sv \
  dv/tb/bz_tb_axi_mem.sv dv/tb/bz_tb_axi_io.sv dv/tb/bz_tb_apb.sv dv/tb/bz_tb_refmodel.sv \
  dv/tb/bz_tb_inv_chk.sv dv/tb/bz_tb_top.sv $(if $(TOP_COVER),dv/tb/bz_tb_cover.sv)
TOP_CHK := $(wildcard dv/chk/*.sv)
TOP_VLT := rtl/lint.vlt dv/tb/bz_tb.vlt
TOP_VFLAGS_COMMON := --main --exe --timing --assert -O2 --x-assign unique --x-initial unique $(RTL_INC) -Idv/tb -Idv/tests \
  --unroll-count 8 -j $(JOBS) $(VL_GROUPS) --top-module bz_tb_top
TOP_VFLAGS := $(if $(TOP_COVER),--coverage-line --coverage-user) $(TOP_VFLAGS_COMMON) --Mdir $(TOP_DIR)/obj
TOP_TIMEOUT ?= 900

# the same testbench at the layout size, with its own short list
TOP_LAYOUT_DIR := $(BUILD)/top_layout
TOP_LAYOUT_LIST := dv/tests/top_layout.list

.PHONY: test-top test-top-build test-top-layout test-top-layout-build test-top-layout-all

test-top-build: $(TOP_DIR)/obj/Vbz_tb_top

# Each test group is an initial block with the tasks of its tests inlined, and becomes one C++
# coroutine of up to 10 MB, compiled at -O0 by VL_MAKE.
$(TOP_DIR)/obj/Vbz_tb_top: $(TOP_TB) $(wildcard dv/tb/*.svh dv/tests/*.svh) $(TOP_CHK) $(TOP_VLT) $(RTL_F) $(wildcard rtl/*.v rtl/include/*.vh)
	mkdir -p $(TOP_DIR)
	( $(VERILATOR) $(TOP_VFLAGS) $(TOP_VLT) -f $(RTL_F) $(TOP_CHK) $(TOP_TB) \
	  && $(call VL_MAKE,$(TOP_DIR)/obj,Vbz_tb_top) ) > $(TOP_DIR)/build.log 2>&1 \
	  || { tail -40 $(TOP_DIR)/build.log; exit 1; }

# one line per test in list order, then the totals; JOBS tests run at once
test-top: test-top-build
	@scripts/top_tests.sh $(TOP_DIR)/obj/Vbz_tb_top $(TOP_LIST) $(TOP_KNOWN) $(TOP_DIR) $(JOBS) $(TOP_TIMEOUT)

test-top-layout-build: $(TOP_LAYOUT_DIR)/obj/Vbz_tb_top

$(TOP_LAYOUT_DIR)/obj/Vbz_tb_top: $(TOP_TB) $(wildcard dv/tb/*.svh dv/tests/*.svh) $(TOP_CHK) $(TOP_VLT) $(RTL_F) $(LAYOUT_F) \
  $(wildcard rtl/*.v rtl/include/*.vh)
	mkdir -p $(TOP_LAYOUT_DIR)
	( $(VERILATOR) $(TOP_VFLAGS_COMMON) --Mdir $(TOP_LAYOUT_DIR)/obj $(TOP_VLT) -f $(LAYOUT_F) $(TOP_CHK) $(TOP_TB) \
	  && $(call VL_MAKE,$(TOP_LAYOUT_DIR)/obj,Vbz_tb_top) ) > $(TOP_LAYOUT_DIR)/build.log 2>&1 \
	  || { tail -40 $(TOP_LAYOUT_DIR)/build.log; exit 1; }

test-top-layout: test-top-layout-build
	@scripts/top_tests.sh $(TOP_LAYOUT_DIR)/obj/Vbz_tb_top $(TOP_LAYOUT_LIST) $(TOP_KNOWN) $(TOP_LAYOUT_DIR) $(JOBS) $(TOP_TIMEOUT)

# every test of the full-size list on the layout-size build, outside CI, where the tests of full-size
# throughput and dr16_wait_cause_change fail as doc/test_plan.rst explains
test-top-layout-all: test-top-layout-build
	@scripts/top_tests.sh $(TOP_LAYOUT_DIR)/obj/Vbz_tb_top $(TOP_LIST) $(TOP_KNOWN) $(TOP_LAYOUT_DIR)/all $(JOBS) $(TOP_TIMEOUT)
