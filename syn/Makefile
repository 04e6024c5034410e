SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

FLOW_HOME ?= /opt/orfs/flow
ROOT := $(abspath ..)
BZ_RTL_ROOT ?= $(ROOT)
CORES ?= 4
ORFS = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/config.mk NUM_CORES=$(CORES) BZ_RTL_ROOT=$(BZ_RTL_ROOT)
FULL ?= $(ROOT)/build/syn/full
LAYOUT ?= $(ROOT)/build/syn/layout
LAYOUT_SYN ?= $(ROOT)/build/syn/layout_synth

# flip-flops and cells by unit, then timing of the synthesized netlist at both corners
define sta_netlist
	BZ_NETLIST=$(1)/results/asap7/bz_home/base/1_2_yosys.v BZ_REPORT=$(1)/bz_timing.rpt \
	  BZ_WC_LIBS="$$($(ORFS) -s --no-print-directory WORK_HOME=$(1) BZ_SIZE=$(2) print-WC_LIB_FILES | sed 's/^[^:]*: //')" \
	  BZ_BC_LIBS="$$($(ORFS) -s --no-print-directory WORK_HOME=$(1) BZ_SIZE=$(2) print-BC_LIB_FILES | sed 's/^[^:]*: //')" \
	  sta -no_init -no_splash -threads $(CORES) -exit sta.tcl | tee $(1)/bz_sta.log
endef

.PHONY: synth synth-layout pnr

# full size
synth:
	$(ORFS) WORK_HOME=$(FULL) BZ_SIZE=full synth
	$(call sta_netlist,$(FULL),full)
	./report.sh $(FULL)

# layout size, synthesis only, for the cell counts that plan the layout
synth-layout:
	$(ORFS) WORK_HOME=$(LAYOUT_SYN) BZ_SIZE=layout synth
	$(call sta_netlist,$(LAYOUT_SYN),layout)
	./report.sh $(LAYOUT_SYN)

# layout size: the whole flow to a routed design
pnr:
	$(ORFS) WORK_HOME=$(LAYOUT) BZ_SIZE=layout
	./report.sh $(LAYOUT) layout
