RB_DIR := $(BUILD)/rb
RB_TIMEOUT ?= 600
RB_RAM := rtl/bz_ram_1r1w.v
RB_RTL := rtl/bz_req_buffer.v rtl/bz_rb_chain.v rtl/bz_rb_dispatch.v rtl/bz_rb_head_copy.v rtl/bz_rb_credit.v $(RB_RAM)
RB_TESTS := first_access credit_reserved credit_shared credit_rotation chain_one_line trackers_busy recall_block \
  interleaved reset_mid fair random handover recall_release dispatch_b2b sources source_waits
RB_VLT := rtl/lint.vlt dv/unit/rb/bz_rb_tb.vlt
RB_VFLAGS := $(COVERAGE_FLAGS) $(VL_GROUPS) --main --exe --timing --assert -O1 --x-assign unique --x-initial unique \
  $(RTL_INC) -j $(JOBS) --Mdir $(RB_DIR)/obj --top-module bz_rb_tb $(RB_VLT)
RB_SBY := $(wildcard formal/rb/*.sby)
RB_RECALL_TESTS := recall_unloaded recall_random recall_stall recall_beat_swap recall_data_first recall_data_after \
  recall_snoop_count
RB_RECALL_VFLAGS := $(COVERAGE_FLAGS) $(VL_GROUPS) --main --exe --timing --assert -O1 --x-assign unique --x-initial unique \
  $(RTL_INC) -j $(JOBS) --Mdir $(RB_DIR)/recall_obj --top-module bz_recall_tb
# rows as test:seed, all on seed 7 but the further seeds of random, and the file of the known failing rows
RB_ROWS := $(addsuffix :7,$(RB_TESTS) $(RB_RECALL_TESTS) order_wrapper) random:5 random:11 random:12 random:19 random:60 random:79
RB_KNOWN := dv/unit/known_issues.txt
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

# A wall-clock time-out or a signal prints TIMEOUT or CRASH apart from FAIL. A row listed in
# $(RB_KNOWN) prints XFAIL where it fails, times out or crashes, and XPASS where it passes, and fails
# neither way; only lines whose first field is test-rb are read there.
test-rb: $(RB_DIR)/obj/Vbz_rb_tb $(RB_DIR)/fv_obj/Vbz_rb_fv_tb $(RB_DIR)/recall_obj/Vbz_recall_tb
	@known=$$(awk '$$1 == "test-rb"' $(RB_KNOWN)) || { echo "FAIL test-rb: cannot read $(RB_KNOWN)"; exit 1; }; \
	bad=$$(grep -Ev '^test-rb [A-Za-z0-9_]+ [0-9]+ +[^ ].*$$' <<<"$$known" || true); \
	if [ -n "$$bad" ]; then echo "FAIL test-rb: unparsed line in $(RB_KNOWN): $$bad"; exit 1; fi; \
	pass=0; fail=0; late=0; xfail=0; xpass=0; \
	for row in $(RB_ROWS); do \
	  t=$${row%:*}; seed=$${row#*:}; log=$(RB_DIR)/$$t.$$seed.log; \
	  case " $(RB_RECALL_TESTS) " in *" $$t "*) run="$(RB_DIR)/recall_obj/Vbz_recall_tb +test=$$t +verilator+rand+reset+2" ;; \
	    *) run="$(RB_DIR)/obj/Vbz_rb_tb +test=$$t +verilator+rand+reset+2" ;; esac; \
	  if [ $$t = order_wrapper ]; then run=$(RB_DIR)/fv_obj/Vbz_rb_fv_tb; fi; \
	  rc=0; rm -f $(RB_DIR)/$$t.$$seed.dat; \
	  timeout $(RB_TIMEOUT) $$run +verilator+seed+$$seed +verilator+coverage+file+$(RB_DIR)/$$t.$$seed.dat \
	    > $$log 2>&1 || rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q "^PASS $$t" $$log; then result=PASS; \
	  elif [ $$rc -eq 124 ]; then result="TIMEOUT after $(RB_TIMEOUT) s"; \
	  elif [ $$rc -gt 128 ] && ! grep -q "^%Error" $$log; then result="CRASH status $$rc"; \
	  else result=FAIL; fi; \
	  if [ -n "$$(awk -v t=$$t -v s=$$seed '$$2 == t && $$3 == s' <<<"$$known")" ]; then \
	    if [ "$$result" = PASS ]; then echo "XPASS $$t $$seed (listed in $(RB_KNOWN), see $$log)"; xpass=$$((xpass + 1)); \
	    else echo "XFAIL $$t $$seed ($$result$$(grep -m1 -o '%Error: .*' $$log | sed 's/^/, /'), see $$log)"; xfail=$$((xfail + 1)); fi; \
	  elif [ "$$result" = PASS ]; then echo "PASS $$t $$seed"; pass=$$((pass + 1)); \
	  elif [ "$$result" = FAIL ]; then echo "FAIL $$t $$seed (see $$log)"; fail=$$((fail + 1)); \
	  else echo "$${result%% *} $$t $$seed $${result#* } (see $$log)"; late=$$((late + 1)); fi; \
	done; \
	echo "$$pass passed, $$fail failed, $$late timed out or crashed, $$xfail known issues failed, $$xpass known issues passed"; \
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
