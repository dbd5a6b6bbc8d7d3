# OpenROAD flow settings shared by every Massa-SVD unit, selected by UNIT
MSV_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
UNIT ?= msv_fp_add

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

# Sources and build defines passed in by syn/rules.mk
MSV_FILES ?= $(MSV_ROOT)/rtl/msv_pkg.sv $(MSV_ROOT)/rtl/msv_sched_pkg.sv \
             $(addprefix $(MSV_ROOT)/,$(shell cat $(MSV_ROOT)/rtl/fpu/files.f))
export VERILOG_FILES = $(MSV_FILES)
export VERILOG_DEFINES ?=
export SDC_FILE = $(MSV_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
# MSV_SHARE=0 skips the SAT-based resource sharing pass, which stalls on the flattened design
MSV_SHARE ?= 1
export SYNTH_ARGS = -noabc $(if $(filter 0,$(MSV_SHARE)),-noshare)
export SYNTH_HIERARCHICAL ?= 0
# The area script maps in one pass, the speed script in five, too slow past 100,000 cells
export ABC_AREA ?= 0
export ADDER_MAP_FILE :=

# Slow corner by default, both corners in the timing report
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Memory macros that the RAM wrappers map to
MSV_MACROS = fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeram7_256x256 \
             fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(MSV_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MSV_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Units made mostly of macros need a lower utilization on the command line
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export TNS_END_PERCENT = 100

# Layout: per-corner sign-off figures after the final report
export POST_FINAL_REPORT_TCL = $(MSV_ROOT)/syn/pnr_corners.tcl
