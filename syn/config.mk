export PLATFORM = asap7
export DESIGN_NICKNAME = pzl
export DESIGN_NAME ?= pzl_stage
export PZL_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export VERILOG_FILES = $(PZL_ROOT)/rtl/top/pzl_top.sv
export SDC_FILE = $(PZL_ROOT)/syn/pzl.sdc

export CORNER = WC
export CORNERS = WC BC

export MACRO_NAMES = fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_128x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
