# One configuration for both builds: BUILD_NAME=telemetry or gateway
# SYNTH_TOP and SYNTH_PARAMS (a Tcl dict) select one unit of the build as top
export PLATFORM = asap7
export BUILD_NAME ?= telemetry
export SYNTH_TOP ?= rdm_$(BUILD_NAME)
export DESIGN_NAME = $(SYNTH_TOP)
export DESIGN_NICKNAME = rdm_$(BUILD_NAME)
export VERILOG_TOP_PARAMS = $(SYNTH_PARAMS)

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
# The matched-filter lane and the correlator take Booth multipliers and the default
# Brent-Kung carry chains in place of Kogge-Stone, which halves the lane. Both keep over
# 740 ps of slack at WC. Every other unit keeps the flow's mapping, under which its figures
# were taken.
ifneq ($(filter $(SYNTH_TOP),rdm_mfilt_lane rdm_demap_sync_corr),)
export SYNTH_OPERATIONS_ARGS ?= -booth
endif
# the speed script ran over an hour on the large datapath modules and gave less slack on rdm_derot
export ABC_AREA = 1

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
