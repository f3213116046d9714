# OpenROAD flow configuration for Tegmine-GCH and its units on ASAP7
#
# Make variables select the design: SYN_TOP names the top module (tg_top,
# tg_l1, tg_xbar, tg_l2, tg_mem or tg_csr) and SYN_PARAMS its parameter
# overrides, for example SYN_PARAMS="NumCu=2 NumSlice=2" for the reduced top.
SYN_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SYN_TOP ?= tg_top
SYN_PARAMS ?=
SYN_TAG ?= $(SYN_TOP)

export PLATFORM = asap7
export DESIGN_NAME = $(SYN_TOP)
export DESIGN_NICKNAME = $(SYN_TAG)

# Sources
SYN_LIST := $(shell cat $(SYN_HOME)/rtl/tg_top.f)
export VERILOG_FILES = $(addprefix $(SYN_HOME)/,$(filter-out +%,$(SYN_LIST)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(SYN_HOME)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(SYN_LIST))))
export VERILOG_DEFINES = -DTG_ASAP7_MACROS
export VERILOG_TOP_PARAMS = $(subst =, ,$(SYN_PARAMS))
export SDC_FILE = $(SYN_HOME)/syn/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Corners: setup at the slow corner, hold at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros the wrappers can choose
SYN_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram_256x128 \
  fakeram_256x64 fakeram7_256x32 fakeram7_2048x39 fakeram_512x8 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(SYN_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(SYN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# Hold is repaired with 20 ps to spare, on top of the 10 ps hold uncertainty
# of syn/constraint.sdc, because the repair after the clock tree and after
# global routing works on estimated wires. tg_l1wr_track lost up to 13 ps of
# hold once its routed wires were extracted, most of it at ports and the write
# pins of its register file, and missed hold by 0.2 ps with 15 ps to spare. A
# sum of 45 ps needed more hold buffers than the repair may insert in that unit.
export HOLD_SLACK_MARGIN = 20

# Reports
export POST_FINAL_REPORT_TCL = $(SYN_HOME)/syn/corners.tcl
