export PLATFORM = asap7
BZ_UNIT ?= bz_home
export DESIGN_NAME = $(BZ_UNIT)
export DESIGN_NICKNAME = $(BZ_UNIT)

BZ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
BZ_RTL_ROOT ?= $(BZ_ROOT)
BZ_SIZE ?= full

# the macro tiling is synthesis only, so the shipped file list leaves it out
export VERILOG_FILES = $(addprefix $(BZ_RTL_ROOT)/,$(sort $(shell grep -v '^[-+]' $(BZ_RTL_ROOT)/rtl/bz_home.f) rtl/bz_ram_asap7_1rw.v rtl/bz_ram_asap7_1r1w.v))
export VERILOG_INCLUDE_DIRS = $(BZ_RTL_ROOT)/rtl/include
export VERILOG_TOP_PARAMS = $(if $(filter bz_data_buf,$(BZ_UNIT)),IO_LINES 8)
export VERILOG_DEFINES = -DBZ_ASAP7 $(if $(filter layout,$(BZ_SIZE)),-DBZ_SIZE_LAYOUT)
export SDC_FILE = $(BZ_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE :=

BZ_MACROS = fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_64x256 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(BZ_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(BZ_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Global routing of the data buffer overflowed at 40%, and the detailed router
# of the trackers, the request buffer and the filter pipeline still had 1,244 to
# 3,951 violations open in its first pass at 40%, so these units get more area.
BZ_SPARSE_UNITS = bz_data_buf bz_tracker bz_req_buffer bz_sf_pipe
export CORE_UTILIZATION = $(if $(filter $(BZ_SPARSE_UNITS),$(BZ_UNIT)),30,40)
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
# The macro placer put the register files of the data buffer against the left
# edge, and the pin placer then packed most pins beside them, which overflowed
# global routing at the inner corners of the macro rows. A fence for the macro
# placer was tried and not kept to, so the macros are placed by a script, in
# rows clear of every core edge.
export MACRO_PLACEMENT_TCL = $(if $(filter bz_data_buf,$(BZ_UNIT)),$(BZ_ROOT)/syn/data_buf_macros.tcl)
# the mesh units carry more port bits than the die edge takes at two tracks apart
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
# The pin placer left the clock pin near a corner of several units, where its
# wire to the root buffer added up to 39 ps to the clock insertion delay and so
# to the hold repair behind every block input. It is kept at the middle of the
# bottom edge instead.
export PRE_IO_PLACEMENT_TCL = $(BZ_ROOT)/syn/clock_pin.tcl
export TNS_END_PERCENT = 100
export PRE_CTS_TCL = $(BZ_ROOT)/syn/port_latency.tcl
# The last hold repair works on global-route parasitics, which were up to
# 14.3 ps optimistic against the extracted ones, so it keeps a 20 ps margin.
# The repair after clock-tree synthesis takes the same margin.
export HOLD_SLACK_MARGIN = 20
