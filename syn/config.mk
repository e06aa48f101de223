# OpenROAD flow configuration, one config for the whole design and for single units
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM         = asap7
export DESIGN_NAME     ?= pv_top
export DESIGN_NICKNAME  = $(DESIGN_NAME)

export VERILOG_FILES        = $(addprefix $(ROOT)/,$(filter %.v,$(shell cat $(ROOT)/rtl/pv_top.f)))
export VERILOG_INCLUDE_DIRS = $(ROOT)/rtl/include
export VERILOG_DEFINES      = -D PV_ASAP7_MACROS
export SDC_FILE            ?= $(ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
# The pick and readiness loops run over 112 candidates and 64 banks
export SYNTH_SLANG_ARGS   = --unroll-limit=20000

# Units are mapped one by one, because ABC on the flat design does not finish within an hour.
export SYNTH_HIERARCHICAL ?= 1
export ADDER_MAP_FILE    :=

# Register-file macros behind pv_ram_1r1w
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# Slow and fast corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.55
