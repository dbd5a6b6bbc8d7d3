# Transaction model, its FP checks and the accuracy harness

MODEL_DIR := dv/model
MODEL_BUILD := build/model
MODEL_PYTHON ?= python3
MODEL_CC ?= gcc

# FP code must not fuse or use host-specific instructions
MODEL_CFLAGS := -O2 -ffp-contract=off -fno-math-errno -std=c11 -Wall -Wextra -Werror
MODEL_SRCS := $(addprefix $(MODEL_DIR)/,msv_fp.c msv_model.c msv_model_hh.c msv_model_dc.c \
  msv_model_back.c msv_model_ub.c)
MODEL_HDRS := $(addprefix $(MODEL_DIR)/,msv_fp.h msv_model.h msv_model_int.h)
MODEL_LIB := $(MODEL_BUILD)/libmsv_model.so

# For testbenches that call the model: add these to the Verilator command line
MODEL_DPI_SRCS := $(abspath $(MODEL_SRCS) $(MODEL_DIR)/msv_dpi.c)
MODEL_VERILATOR_FLAGS := -CFLAGS "-O2 -ffp-contract=off -fno-math-errno -I$(abspath $(MODEL_DIR))" \
  +incdir+$(MODEL_DIR)

.PHONY: model-lib model-test model-test-fp model-test-dpi model-test-stages model-test-listing \
  model-test-dc-bounds model-test-dc-probe accuracy

model-lib: $(MODEL_LIB)

$(MODEL_LIB): $(MODEL_SRCS) $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -fPIC -shared -o $@ $(MODEL_SRCS) -lm

model-test: model-test-fp model-test-dpi model-test-stages model-test-listing

model-test-fp: $(MODEL_LIB)
	$(MODEL_PYTHON) $(MODEL_DIR)/tests/test_fp.py $(MODEL_LIB)

# The DPI test runs on the default build and on two reduced ones
MODEL_DPI_BUILDS := default mid small
MODEL_DPI_DEFINES_default :=
MODEL_DPI_DEFINES_mid := +define+MSV_M_MAX=64 +define+MSV_K_MAX=16
MODEL_DPI_DEFINES_small := +define+MSV_M_MAX=32 +define+MSV_K_MAX=8

.PHONY: $(addprefix model-test-dpi-,$(MODEL_DPI_BUILDS))

# Keep the binaries, which make would otherwise delete as intermediate files
.PRECIOUS: $(MODEL_BUILD)/dpi_%/tb_model_dpi

$(MODEL_BUILD)/dpi_%/tb_model_dpi: $(MODEL_DIR)/tests/tb_model_dpi.sv $(MODEL_DIR)/msv_model_dpi.svh \
  $(MODEL_SRCS) $(MODEL_HDRS) $(MODEL_DIR)/msv_dpi.c rtl/msv_pkg.sv rtl/msv_sched_pkg.sv
	@mkdir -p $(MODEL_BUILD)/dpi_$*
	verilator --binary --assert -Wno-fatal --Mdir $(MODEL_BUILD)/dpi_$* $(MODEL_VERILATOR_FLAGS) \
	  $(MODEL_DPI_DEFINES_$*) --top-module tb_model_dpi rtl/msv_pkg.sv rtl/msv_sched_pkg.sv \
	  $(MODEL_DIR)/tests/tb_model_dpi.sv $(MODEL_DPI_SRCS) -o tb_model_dpi \
	  > $(MODEL_BUILD)/dpi_$*.log 2>&1 || (tail -40 $(MODEL_BUILD)/dpi_$*.log; exit 1)

model-test-dpi: $(addprefix model-test-dpi-,$(MODEL_DPI_BUILDS))

$(addprefix model-test-dpi-,$(MODEL_DPI_BUILDS)): model-test-dpi-%: $(MODEL_BUILD)/dpi_%/tb_model_dpi
	$(MODEL_BUILD)/dpi_$*/tb_model_dpi

model-test-stages: $(MODEL_LIB)
	$(MODEL_PYTHON) $(MODEL_DIR)/tests/test_model.py --group core $(MODEL_LIB)

model-test-listing: $(MODEL_LIB)
	$(MODEL_PYTHON) $(MODEL_DIR)/tests/test_listing.py $(MODEL_LIB)

model-test-dc-bounds: $(MODEL_LIB)
	$(MODEL_PYTHON) $(MODEL_DIR)/tests/test_model.py --group dc-bounds $(MODEL_LIB)

# Runs for minutes, so it stays out of model-test
model-test-dc-probe: $(MODEL_LIB)
	$(MODEL_PYTHON) $(MODEL_DIR)/tests/test_dc_probe.py $(MODEL_LIB)

accuracy: $(MODEL_LIB)
	$(MODEL_PYTHON) dv/accuracy/accuracy.py $(MODEL_LIB)
