RB_DIR := $(BUILD)/rb
RB_TIMEOUT ?= 600
RB_RAM := rtl/bz_ram_1r1w.v
RB_RTL := rtl/bz_req_buffer.v rtl/bz_rb_chain.v rtl/bz_rb_dispatch.v rtl/bz_rb_head_copy.v rtl/bz_rb_credit.v $(RB_RAM)
RB_TESTS := first_access credit_reserved credit_shared credit_rotation chain_one_line trackers_busy recall_block \
  interleaved reset_mid fair random handover recall_release dispatch_b2b sources
RB_VLT := rtl/lint.vlt dv/unit/rb/bz_rb_tb.vlt
RB_VFLAGS := $(COVERAGE_FLAGS) $(VL_GROUPS) --main --exe --timing --assert -O1 --x-assign unique --x-initial unique \
  $(RTL_INC) -j $(JOBS) --Mdir $(RB_DIR)/obj --top-module bz_rb_tb $(RB_VLT)
RB_SBY := $(wildcard formal/rb/*.sby)
RB_RECALL_TESTS := recall_unloaded recall_random recall_stall recall_beat_swap recall_data_first recall_data_after \
  recall_snoop_count
RB_RECALL_VFLAGS := $(COVERAGE_FLAGS) $(VL_GROUPS) --main --exe --timing --assert -O1 --x-assign unique --x-initial unique \
  $(RTL_INC) -j $(JOBS) --Mdir $(RB_DIR)/recall_obj --top-module bz_recall_tb
RB_FV_VFLAGS := $(COVERAGE_FLAGS) $(VL_GROUPS) --main --exe --timing --assert -O1 $(RTL_INC) -j $(JOBS) \
  --Mdir $(RB_DIR)/fv_obj --top-module bz_rb_fv_tb

# the waiver files reach the main bench through its flags and the other two through $^
$(RB_DIR)/obj/Vbz_rb_tb $(RB_DIR)/fv_obj/Vbz_rb_fv_tb $(RB_DIR)/recall_obj/Vbz_recall_tb: $(RB_VLT)

.PHONY: test-rb formal-rb

$(RB_DIR)/obj/Vbz_rb_tb: $(RB_RTL) dv/chk/bz_req_buffer_chk.sv dv/chk/bz_rb_progress_chk.sv dv/unit/rb/bz_rb_tb.sv
	mkdir -p $(RB_DIR)
	( $(VERILATOR) $(RB_VFLAGS) $(RB_RTL) dv/chk/bz_req_buffer_chk.sv dv/chk/bz_rb_progress_chk.sv dv/unit/rb/bz_rb_tb.sv \
	  && $(call VL_MAKE,$(RB_DIR)/obj,Vbz_rb_tb) ) > $(RB_DIR)/build.log 2>&1 \
	  || { tail -40 $(RB_DIR)/build.log; exit 1; }

$(RB_DIR)/fv_obj/Vbz_rb_fv_tb: rtl/bz_rb_chain.v rtl/bz_rb_dispatch.v formal/rb/bz_rb_order_fv.sv dv/unit/rb/bz_rb_fv_tb.sv
	mkdir -p $(RB_DIR)
	( $(VERILATOR) $(RB_FV_VFLAGS) $^ && $(call VL_MAKE,$(RB_DIR)/fv_obj,Vbz_rb_fv_tb) ) > $(RB_DIR)/fv_build.log 2>&1 \
	  || { tail -40 $(RB_DIR)/fv_build.log; exit 1; }

$(RB_DIR)/recall_obj/Vbz_recall_tb: rtl/bz_recall.v rtl/bz_snoop_gen.v dv/chk/bz_recall_chk.sv dv/chk/bz_recall_prop_chk.sv \
  dv/chk/bz_snoop_gen_chk.sv dv/unit/rb/bz_recall_tb.sv
	mkdir -p $(RB_DIR)
	( $(VERILATOR) $(RB_RECALL_VFLAGS) $^ && $(call VL_MAKE,$(RB_DIR)/recall_obj,Vbz_recall_tb) ) > $(RB_DIR)/recall_build.log 2>&1 \
	  || { tail -40 $(RB_DIR)/recall_build.log; exit 1; }

# a wall-clock time-out or a signal prints TIMEOUT or CRASH apart from FAIL
test-rb: $(RB_DIR)/obj/Vbz_rb_tb $(RB_DIR)/fv_obj/Vbz_rb_fv_tb $(RB_DIR)/recall_obj/Vbz_recall_tb
	@pass=0; fail=0; late=0; \
	for t in $(RB_TESTS) $(RB_RECALL_TESTS); do \
	  case " $(RB_RECALL_TESTS) " in *" $$t "*) bin=$(RB_DIR)/recall_obj/Vbz_recall_tb ;; *) bin=$(RB_DIR)/obj/Vbz_rb_tb ;; esac; \
	  rc=0; \
	  timeout $(RB_TIMEOUT) $$bin +test=$$t +verilator+rand+reset+2 +verilator+seed+7 +verilator+coverage+file+$(RB_DIR)/$$t.dat \
	    > $(RB_DIR)/$$t.log 2>&1 || rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q "^PASS $$t" $(RB_DIR)/$$t.log; then \
	    echo "PASS $$t"; pass=$$((pass + 1)); \
	  elif [ $$rc -eq 124 ]; then \
	    echo "TIMEOUT $$t after $(RB_TIMEOUT) s (see $(RB_DIR)/$$t.log)"; late=$$((late + 1)); \
	  elif [ $$rc -gt 128 ] && ! grep -q "^%Error" $(RB_DIR)/$$t.log; then \
	    echo "CRASH $$t status $$rc (see $(RB_DIR)/$$t.log)"; late=$$((late + 1)); \
	  else \
	    echo "FAIL $$t (see $(RB_DIR)/$$t.log)"; fail=$$((fail + 1)); \
	  fi; \
	done; \
	rc=0; \
	timeout $(RB_TIMEOUT) $(RB_DIR)/fv_obj/Vbz_rb_fv_tb +verilator+seed+7 +verilator+coverage+file+$(RB_DIR)/order_wrapper.dat \
	  > $(RB_DIR)/order_wrapper.log 2>&1 || rc=$$?; \
	if [ $$rc -eq 0 ] && grep -q "^PASS order_wrapper" $(RB_DIR)/order_wrapper.log; then \
	  echo "PASS order_wrapper"; pass=$$((pass + 1)); \
	elif [ $$rc -eq 124 ]; then \
	  echo "TIMEOUT order_wrapper after $(RB_TIMEOUT) s (see $(RB_DIR)/order_wrapper.log)"; late=$$((late + 1)); \
	elif [ $$rc -gt 128 ] && ! grep -q "^%Error" $(RB_DIR)/order_wrapper.log; then \
	  echo "CRASH order_wrapper status $$rc (see $(RB_DIR)/order_wrapper.log)"; late=$$((late + 1)); \
	else \
	  echo "FAIL order_wrapper (see $(RB_DIR)/order_wrapper.log)"; fail=$$((fail + 1)); \
	fi; \
	echo "$$pass passed, $$fail failed, $$late timed out or crashed"; \
	test $$fail -eq 0 -a $$late -eq 0

formal-rb:
	@test -n "$(RB_SBY)" || { echo "FAIL formal-rb: no proof files"; exit 1; }
	@mkdir -p $(RB_DIR)
	@pass=0; fail=0; \
	for f in $(RB_SBY); do \
	  n=$$(basename $$f .sby); \
	  if (cd formal/rb && timeout 1800 sby -f -d $(abspath $(RB_DIR))/$$n $$n.sby > $(abspath $(RB_DIR))/$$n.log 2>&1) \
	       && grep -q "DONE (PASS" $(RB_DIR)/$$n.log; then \
	    echo "PASS $$n"; pass=$$((pass + 1)); \
	  else \
	    echo "FAIL $$n (see $(RB_DIR)/$$n.log)"; fail=$$((fail + 1)); \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0
