# OpenROAD flow configuration for ASAP7

# Build and top module, set by the caller
AU_BUILD ?= large
AU_TOP   ?= au_dcoh
AU_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM        = asap7
export DESIGN_NAME     = $(AU_TOP)
export DESIGN_NICKNAME = aurochs_dcoh

# Read the sources of the build's file lists
export VERILOG_FILES = $(addprefix $(AU_ROOT)/,$(shell sed -n 's/^\(rtl\/.*\.sv\)$$/\1/p' \
  $(AU_ROOT)/rtl/au_common.f $(AU_ROOT)/rtl/au_units.f)) $(AU_ROOT)/rtl/top/au_dcoh.sv
export VERILOG_INCLUDE_DIRS = $(AU_ROOT)/rtl/include
export VERILOG_DEFINES = -D AU_ASAP7_MACROS $(shell sed -n 's/^+define+/-D /p' \
  $(AU_ROOT)/rtl/au_$(AU_BUILD).f)
export SDC_FILE = $(AU_ROOT)/syn/au_dcoh.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=

# Macros the RAM wrappers can pick
AU_MACROS = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 \
  fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28 \
  fakeram_256x128 fakeram_256x64 fakeram_32x46 fakeram_512x8 fakeram_64x20 fakeram_64x22 \
  fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(AU_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(AU_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and layout
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
