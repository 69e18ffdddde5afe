# ASAP7 settings shared by both builds
SLV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# Design
export PLATFORM = asap7
export DESIGN_NAME ?= slv_top
export DESIGN_NICKNAME ?= slv_$(SLV_BUILD)
export VERILOG_FILES = $(addprefix $(SLV_ROOT)/,$(shell sed -e 's://.*::' -e '/^[-+]/d' $(SLV_ROOT)/rtl/slv.f))

# Macro pin lists, blackboxed by the slang frontend in favour of their Liberty views
export VERILOG_FILES += $(SLV_ROOT)/dv/stubs/asap7_macro_stubs.sv
export VERILOG_INCLUDE_DIRS = $(SLV_ROOT)/rtl
export VERILOG_DEFINES = -D SLV_ASAP7_MACROS
# Per-slot and per-entry loops at full size unroll past slang's default limit of 4000
export SYNTH_SLANG_ARGS = --unroll-limit=100000
export VERILOG_TOP_PARAMS = $(shell sed -n 's/^-G\([A-Za-z0-9_]*\)=\(.*\)/\1 \2/p' $(SLV_ROOT)/rtl/$(SLV_BUILD).f)
export SDC_FILE = $(SLV_ROOT)/syn/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros
SLV_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(SLV_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SLV_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Machine share
export NUM_CORES ?= 2
