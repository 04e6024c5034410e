SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

FLOW_HOME ?= /opt/orfs/flow
ROOT := $(abspath ..)
BZ_RTL_ROOT ?= $(ROOT)
CORES ?= 4
ORFS = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/config.mk NUM_CORES=$(CORES) BZ_RTL_ROOT=$(BZ_RTL_ROOT)
FULL ?= $(ROOT)/build/syn/full
LAYOUT ?= $(ROOT)/build/syn/layout

.PHONY: synth pnr

# full size: synthesis, then flip-flops by unit and timing of the netlist at both corners
synth:
	$(ORFS) WORK_HOME=$(FULL) BZ_SIZE=full synth
	BZ_NETLIST=$(FULL)/results/asap7/bz_home/base/1_2_yosys.v BZ_REPORT=$(FULL)/bz_timing.rpt \
	  BZ_WC_LIBS="$$($(ORFS) -s --no-print-directory WORK_HOME=$(FULL) print-WC_LIB_FILES | sed 's/^[^:]*: //')" \
	  BZ_BC_LIBS="$$($(ORFS) -s --no-print-directory WORK_HOME=$(FULL) print-BC_LIB_FILES | sed 's/^[^:]*: //')" \
	  sta -no_init -no_splash -threads $(CORES) -exit sta.tcl | tee $(FULL)/bz_sta.log
	./report.sh $(FULL)

# layout size: the whole flow to a routed design
pnr:
	$(ORFS) WORK_HOME=$(LAYOUT) BZ_SIZE=layout
	./report.sh $(LAYOUT) layout
