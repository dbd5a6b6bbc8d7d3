# D&C stage: unit testbench, listing reference accuracy and lint

DC_BUILD := build/dc
DC_RTL := rtl/msv_pkg.sv rtl/msv_sched_pkg.sv $(shell cat rtl/fpu/files.f) $(shell cat rtl/dc/files.f)
DC_CHECKERS := $(wildcard rtl/dc/msv_dc*_chk.sv)
DC_CFLAGS := -O2 -ffp-contract=off -fno-math-errno -Wall -Wextra
DC_C_SRCS := dv/dc/dc_ref.c dv/dc/dc_tb_dpi.c dv/model/msv_fp.c
DC_BUILDS := default k8

# Simulations start from random flop and RAM contents, drawn from this seed
DC_RANDOM_STATE_SEED := 7

DC_DEFINES_default :=
DC_DEFINES_k8 := +define+MSV_K_MAX=8 +define+MSV_M_MAX=32

.PHONY: dc-test dc-test-ref dc-lint dc-test-default dc-test-k8

dc-test: dc-test-ref $(addprefix dc-test-,$(DC_BUILDS))

$(DC_BUILD)/libdcref.so: dv/dc/dc_ref.c dv/dc/dc_ref.h dv/model/msv_fp.c
	@mkdir -p $(DC_BUILD)
	gcc $(DC_CFLAGS) -fPIC -shared -Idv/model -Idv/dc -o $@ dv/dc/dc_ref.c dv/model/msv_fp.c -lm

# The listing itself against numpy, over every size and the degenerate cases
dc-test-ref: $(DC_BUILD)/libdcref.so
	python3 dv/dc/dc_numerics.py $(DC_BUILD)/libdcref.so 10

# The C reference is built with -O2 on its own, and the generated model with
# -fno-inline and -O1, which keeps the per-lane operators shared and the build short.
$(DC_BUILD)/libdctb.a: $(DC_C_SRCS) dv/dc/dc_ref.h dv/model/msv_fp.h
	@mkdir -p $(DC_BUILD)/cobj
	for src in $(DC_C_SRCS); do \
	  gcc $(DC_CFLAGS) -Idv/model -Idv/dc -c $$src -o $(DC_BUILD)/cobj/$$(basename $$src .c).o || exit 1; \
	done
	ar rcs $@ $(DC_BUILD)/cobj/*.o

$(DC_BUILD)/%/Vtb_dc: $(DC_RTL) $(DC_CHECKERS) dv/dc/tb_dc.sv $(DC_BUILD)/libdctb.a
	@mkdir -p $(DC_BUILD)/$*
	verilator --binary --timing --assert --x-assign unique --x-initial unique -fno-inline \
	  --build-jobs 4 -Wno-fatal -Wno-lint -Wno-style --top-module tb_dc \
	  $(DC_DEFINES_$*) -Mdir $(DC_BUILD)/$* -o Vtb_dc -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1" \
	  $(DC_RTL) $(DC_CHECKERS) dv/dc/tb_dc.sv -LDFLAGS "$(abspath $(DC_BUILD)/libdctb.a) -lm" \
	  > $(DC_BUILD)/$*.build.log 2>&1 || (tail -30 $(DC_BUILD)/$*.build.log; exit 1)

define DC_RUN
dc-test-$(1): $(DC_BUILD)/$(1)/Vtb_dc
	$(DC_BUILD)/$(1)/Vtb_dc +verilator+rand+reset+2 +verilator+seed+$(DC_RANDOM_STATE_SEED) | tee $(DC_BUILD)/$(1).log
	@grep -E '^[0-9]+ passed, [0-9]+ failed' $(DC_BUILD)/$(1).log | tail -1 | grep -q ' 0 failed'
endef
$(foreach build,$(DC_BUILDS),$(eval $(call DC_RUN,$(build))))

dc-lint:
	verilator --lint-only -Wall --top-module msv_dc $(DC_RTL) $(DC_CHECKERS) dv/dc/lint.vlt
	slang -q --top msv_dc $(DC_RTL) $(DC_CHECKERS)
