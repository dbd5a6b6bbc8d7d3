# FP operators, RAM wrappers and reset synchronizer: tests and lint
FPU_BUILD = build/fpu
FPU_RTL = rtl/msv_pkg.sv $(shell cat rtl/fpu/files.f)
FPU_CHECKERS = rtl/fpu/msv_fpu_chk.sv rtl/common/msv_ram_chk.sv
FPU_LINT_TOPS = msv_fp_add msv_fp_mul msv_fp_cmac msv_fp_div msv_fp_recip msv_fp_sqrt \
                msv_fp_i2f msv_fp_f2i16 msv_ram_1p msv_ram_1r1w msv_reset_sync
FPU_VECTOR_COUNT = 200000

# Lint warnings are left to fpu-lint, which covers the RTL
FPU_SIM_FLAGS = --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style \
                --x-initial unique --timescale 1ns/100ps -O2 -CFLAGS "-O2 -ffp-contract=off"

.PHONY: fpu-test fpu-lint fpu-sweep

$(FPU_BUILD)/vectors/stamp: dv/fpu/fpu_vectors.py
	@mkdir -p $(FPU_BUILD)/vectors
	python3 dv/fpu/fpu_vectors.py --out $(FPU_BUILD)/vectors --count $(FPU_VECTOR_COUNT)
	@touch $@

$(FPU_BUILD)/tb/tb_fpu: $(FPU_RTL) $(FPU_CHECKERS) dv/fpu/tb_fpu.sv dv/fpu/tb_fpu_lane.sv
	verilator $(FPU_SIM_FLAGS) --top-module tb_fpu -Mdir $(FPU_BUILD)/tb -o tb_fpu \
	  $(FPU_RTL) $(FPU_CHECKERS) dv/fpu/tb_fpu_lane.sv dv/fpu/tb_fpu.sv

$(FPU_BUILD)/ram/tb_ram: $(FPU_RTL) $(FPU_CHECKERS) dv/fpu/tb_ram.sv
	verilator $(FPU_SIM_FLAGS) --top-module tb_ram -Mdir $(FPU_BUILD)/ram -o tb_ram \
	  $(FPU_RTL) $(FPU_CHECKERS) dv/fpu/tb_ram.sv

fpu-test: $(FPU_BUILD)/vectors/stamp $(FPU_BUILD)/tb/tb_fpu $(FPU_BUILD)/ram/tb_ram
	$(FPU_BUILD)/ram/tb_ram +verilator+seed+7 +verilator+rand+reset+2 > $(FPU_BUILD)/ram/run.log 2>&1; \
	  status=$$?; cat $(FPU_BUILD)/ram/run.log; test $$status -eq 0
	$(FPU_BUILD)/ram/tb_ram +verilator+seed+7 +verilator+rand+reset+2 +COLLIDE \
	  > $(FPU_BUILD)/ram/collide.log 2>&1; status=$$?; cat $(FPU_BUILD)/ram/collide.log; \
	  test $$status -ne 0 && grep -q "a_no_collision.*read and write of address 5 in one cycle" \
	    $(FPU_BUILD)/ram/collide.log || { echo "ram: collision did not fail the run"; exit 1; }
	$(FPU_BUILD)/tb/tb_fpu +verilator+seed+7 +verilator+rand+reset+2

fpu-lint:
	@for top in $(FPU_LINT_TOPS); do \
	  echo "verilator lint $$top"; \
	  verilator --lint-only -Wall dv/fpu/lint.vlt $(FPU_RTL) $(FPU_CHECKERS) \
	    --top-module $$top || exit 1; \
	done
	verilator --lint-only -Wall -DMSV_RAM_MACROS dv/fpu/lint.vlt $(FPU_RTL) $(FPU_CHECKERS) \
	  --top-module msv_ram_1p -GWIDTH=100 -GDEPTH=300
	verilator --lint-only -Wall -DMSV_RAM_MACROS dv/fpu/lint.vlt $(FPU_RTL) $(FPU_CHECKERS) \
	  --top-module msv_ram_1r1w -GWIDTH=70 -GDEPTH=300
	slang --lint-only $(FPU_RTL) $(FPU_CHECKERS)

# Every significand through the divider, reciprocal and square root against
# the host SSE unit, kept out of fpu-test because it runs for about 40 s
$(FPU_BUILD)/sweep/fpu_sweep: $(FPU_RTL) $(FPU_CHECKERS) dv/fpu/tb_fpu_sweep.sv dv/fpu/fpu_sweep.cpp
	verilator --cc --exe --build -j 4 --assert -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_fpu_sweep -Mdir $(FPU_BUILD)/sweep -o fpu_sweep \
	  -CFLAGS "-O2 -ffp-contract=off" $(FPU_RTL) $(FPU_CHECKERS) dv/fpu/tb_fpu_sweep.sv \
	  dv/fpu/fpu_sweep.cpp

fpu-sweep: $(FPU_BUILD)/sweep/fpu_sweep
	$(FPU_BUILD)/sweep/fpu_sweep
