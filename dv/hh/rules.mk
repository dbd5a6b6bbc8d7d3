# Householder stage: unit tests on the three K_MAX builds, and lint
HH_BUILD := build/hh
HH_FPU ?= rtl
# The runs take seconds, so the C++ is compiled without optimization
HH_CFLAGS := -O0 -ffp-contract=off
# Flops and RAMs start from random values drawn from this seed
HH_SEED ?= 1
HH_JOBS ?= 4
HH_RTL := rtl/msv_pkg.sv rtl/msv_sched_pkg.sv $(shell cat rtl/hh/files.f)
HH_CHK := rtl/hh/msv_hh_chk.sv rtl/hh/msv_hh_store_chk.sv rtl/hh/msv_reflstore_chk.sv \
  rtl/common/msv_ram_chk.sv
HH_MODEL_SRCS := $(addprefix dv/model/,msv_fp.c msv_model.c msv_model_ub.c msv_model_hh.c \
  msv_model_dc.c msv_model_back.c msv_dpi.c)
HH_LINT_FILES := rtl/msv_lint_waivers.vlt dv/hh/hh_lint.vlt rtl/msv_pkg.sv rtl/msv_sched_pkg.sv \
  $(shell cat rtl/fpu/files.f) $(shell cat rtl/hh/files.f) $(HH_CHK)

# FP operators: the RTL ones, or with HH_FPU=model the C-model test models of dv/hh
ifeq ($(HH_FPU),rtl)
HH_FP := $(shell cat rtl/fpu/files.f)
else
HH_FP := rtl/common/msv_ram_1r1w.sv rtl/common/msv_ram_1r1w_tiled.sv dv/hh/hh_fp_test_models.sv
endif

.PHONY: hh-test hh-lint hh-test-k8 hh-test-k16 hh-test-k32

hh-test: hh-test-k8 hh-test-k16 hh-test-k32

# The closing count comes from hh_numerics.py, which adds the simulation's own and the
# agreement with the transaction model
hh-test-k8 hh-test-k16 hh-test-k32: hh-test-k%:
	@mkdir -p $(HH_BUILD)/k$*
	$(VERILATOR) --binary -j $(HH_JOBS) --timing --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style \
	  +define+MSV_K_MAX=$* -CFLAGS "$(HH_CFLAGS) -I$(abspath dv/model)" +incdir+dv/model \
	  --top-module tb_hh -Mdir $(HH_BUILD)/k$*/obj $(HH_RTL) $(HH_FP) $(HH_CHK) dv/hh/tb_hh.sv \
	  dv/hh/hh_ref.c $(HH_MODEL_SRCS) -o Vtb_hh > $(HH_BUILD)/k$*/build.log 2>&1 \
	  || { tail -30 $(HH_BUILD)/k$*/build.log; exit 1; }
	(cd $(HH_BUILD)/k$* && ./obj/Vtb_hh +verilator+rand+reset+2 +verilator+seed+$(HH_SEED) \
	  +dump=hh_values.txt > sim.log 2>&1); tail -8 $(HH_BUILD)/k$*/sim.log
	python3 dv/hh/hh_numerics.py $(HH_BUILD)/k$*/hh_values.txt $(HH_BUILD)/k$*/sim.log

hh-lint:
	@mkdir -p $(HH_BUILD)
	for k in 8 16 32; do \
	  $(VERILATOR) --lint-only -Wall +define+MSV_K_MAX=$$k --top-module msv_hh $(HH_LINT_FILES) \
	    || exit 1; \
	  $(VERILATOR) --lint-only -Wall +define+MSV_K_MAX=$$k --top-module msv_reflstore \
	    rtl/msv_lint_waivers.vlt dv/hh/hh_lint.vlt rtl/msv_pkg.sv $(shell cat rtl/fpu/files.f) \
	    rtl/hh/msv_reflstore.sv rtl/hh/msv_reflstore_chk.sv || exit 1; \
	  $(SLANG) -q +define+MSV_K_MAX=$$k --top msv_hh $(filter %.sv,$(HH_LINT_FILES)) || exit 1; \
	done
	@echo "hh-lint: Verilator -Wall and slang clean on K_MAX 8, 16 and 32"
