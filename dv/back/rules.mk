# Back transformation stage: unit tests on the three K_MAX builds, and lint
BACK_BUILD := build/back
BACK_SEED ?= 1
BACK_RTL := rtl/msv_pkg.sv rtl/msv_sched_pkg.sv $(shell cat rtl/fpu/files.f) \
  $(shell cat rtl/back/files.f)
BACK_CHK := rtl/back/msv_back_chk.sv rtl/common/msv_ram_chk.sv
BACK_MODEL_SRCS := $(addprefix dv/model/,msv_fp.c msv_model.c msv_model_ub.c msv_model_hh.c \
  msv_model_dc.c msv_model_back.c msv_dpi.c)
BACK_CFLAGS := -ffp-contract=off -fno-math-errno -I$(abspath dv/model)
# Every run takes seconds, so the C++ is compiled without optimization, which saves most of
# the compile time, the mutant rows that rebuild K_MAX 8 included
BACK_OPT_8 := -O0
BACK_OPT_16 := -O0
BACK_OPT_32 := -O0

.PHONY: back-test back-lint back-test-k8 back-test-k16 back-test-k32

back-test: back-test-k8 back-test-k16 back-test-k32

back-test-k8 back-test-k16 back-test-k32: back-test-k%:
	@mkdir -p $(BACK_BUILD)/k$*
	$(VERILATOR) --binary -j 4 --timing --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style +define+MSV_K_MAX=$* -CFLAGS "$(BACK_OPT_$*) $(BACK_CFLAGS)" \
	  +incdir+dv/model --top-module tb_back -Mdir $(BACK_BUILD)/k$*/obj $(BACK_RTL) $(BACK_CHK) \
	  dv/back/tb_back.sv $(BACK_MODEL_SRCS) -o Vtb_back > $(BACK_BUILD)/k$*/build.log 2>&1 \
	  || { tail -30 $(BACK_BUILD)/k$*/build.log; exit 1; }
	(cd $(BACK_BUILD)/k$* && ./obj/Vtb_back +verilator+rand+reset+2 \
	  +verilator+seed+$(BACK_SEED) > sim.log 2>&1) || true
	@grep -E "^(FAIL|measured|jobs by|%Error)" $(BACK_BUILD)/k$*/sim.log | head -20
	@grep -E "^[0-9]+ passed, [0-9]+ failed$$" $(BACK_BUILD)/k$*/sim.log \
	  || { echo "0 passed, 1 failed"; exit 1; }
	@grep -qE "^[0-9]+ passed, 0 failed$$" $(BACK_BUILD)/k$*/sim.log

back-lint:
	for k in 8 16 32; do \
	  $(VERILATOR) --lint-only -Wall +define+MSV_K_MAX=$$k --top-module msv_back \
	    rtl/msv_lint_waivers.vlt $(BACK_RTL) $(BACK_CHK) || exit 1; \
	  $(SLANG) -q +define+MSV_K_MAX=$$k --top msv_back $(BACK_RTL) $(BACK_CHK) || exit 1; \
	done
	@echo "back-lint: Verilator -Wall and slang clean on K_MAX 8, 16 and 32"
