# OpenROAD flow settings for the layout units of make pnr (UNIT selects one)
REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
UNIT ?= macros

export PLATFORM = asap7
export DESIGN_NICKNAME = $(UNIT)

# Sources
file_list = $(if $(1),$(addprefix $(REPO)/,$(shell grep -v '^-f' $(REPO)/rtl/$(1).f)))
export VERILOG_FILES := $(call file_list,common) $(call file_list,router) \
  $(call file_list,endpoint) $(sort $(wildcard $(REPO)/syn/pnr/cj_pnr_*.sv))
export SDC_FILE = $(REPO)/syn/pnr/cj_pnr.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = --ignore-timing --unroll-limit=100000
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros
# Every unit gets the views of all four macro kinds, and synthesis picks what the wrappers use
platform_views := $(FLOW_HOME)/platforms/asap7
macros = fakeram7_64x256 fakeram7_256x256 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(macros),$(platform_views)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(macros),$(platform_views)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Per-corner figures for summary.py
export POST_FINAL_REPORT_TCL = $(REPO)/syn/pnr/corners.tcl

# Units
# The first try at 100 x 80 um around the two banks of one shallow port took 14 minutes of global
# route and left over a thousand violations after the first detailed route pass, so the macros get
# about four times their own area.
ifeq ($(UNIT),macros)
  export DESIGN_NAME = cj_pnr_macros
  export DIE_AREA = 0 0 240 240
  export CORE_AREA = 5 5 235 235
  export MACRO_PLACEMENT_TCL = $(REPO)/syn/pnr/macros_place.tcl
else ifeq ($(UNIT),xbar4)
  export DESIGN_NAME = cj_pnr_xbar_output
  export VERILOG_TOP_PARAMS = NumPorts 4
  export CORE_UTILIZATION = 30
else ifeq ($(UNIT),xbar8)
  export DESIGN_NAME = cj_pnr_xbar_output
  export VERILOG_TOP_PARAMS = NumPorts 8
  export CORE_UTILIZATION = 30
else ifeq ($(UNIT),vc_alloc8)
  export DESIGN_NAME = cj_pnr_vc_alloc
  export VERILOG_TOP_PARAMS = NumPorts 8
  export CORE_UTILIZATION = 40
else ifeq ($(UNIT),switch_alloc8)
  export DESIGN_NAME = cj_pnr_switch_alloc
  export VERILOG_TOP_PARAMS = NumPorts 8
  export CORE_UTILIZATION = 40
else
  $(error config.mk: unknown UNIT $(UNIT))
endif
