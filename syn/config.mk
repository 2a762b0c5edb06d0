# One configuration for both builds: make synth BUILD_NAME=telemetry or gateway
export PLATFORM = asap7
export BUILD_NAME ?= telemetry
export DESIGN_NAME = rdm_$(BUILD_NAME)
export DESIGN_NICKNAME = $(DESIGN_NAME)

export RDM_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES = $(addprefix $(RDM_ROOT)/,$(shell grep -v '^\s*$$' $(RDM_ROOT)/rtl/$(BUILD_NAME).f))
export VERILOG_INCLUDE_DIRS = $(RDM_ROOT)/rtl
export VERILOG_DEFINES = -D RDM_ASAP7
export SDC_FILE = $(RDM_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 0
export ADDER_MAP_FILE =

# fakeram macros used by the RAM wrapper
RAMS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x32 fakeram7_256x34
export ADDITIONAL_LEFS = $(foreach r,$(RAMS),$(PLATFORM_DIR)/lef/$(r).lef)
export ADDITIONAL_LIBS = $(foreach r,$(RAMS),$(PLATFORM_DIR)/lib/NLDM/$(r).lib)
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export CORE_UTILIZATION = 40
