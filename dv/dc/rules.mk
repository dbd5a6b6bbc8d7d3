# D&C stage: unit testbench against the reference model, model accuracy and lint

DC_BUILD := build/dc
DC_RTL := rtl/msv_pkg.sv rtl/msv_sched_pkg.sv $(shell cat rtl/fpu/files.f) $(shell cat rtl/dc/files.f)
DC_CHECKERS := $(wildcard rtl/dc/msv_dc*_chk.sv) rtl/common/msv_ram_chk.sv
DC_CFLAGS := -O2 -ffp-contract=off -fno-math-errno -std=c11 -Wall -Wextra
# dv/model/rules.mk is read after this file, so its variables are not set yet here
DC_MODEL_DIR := dv/model
DC_MODEL_LIB := build/model/libmsv_model.so
DC_C_SRCS := dv/dc/dc_tb_dpi.c $(wildcard $(DC_MODEL_DIR)/msv_fp.c $(DC_MODEL_DIR)/msv_model*.c) \
  $(DC_MODEL_DIR)/msv_dpi.c
DC_BUILDS := default k8
# Builds with their own targets that dc-test leaves out
DC_EXTRA_BUILDS := k8macro
DC_CXX_JOBS ?= 2

# Test groups of tb_dc.sv (+TEST=<group>), one simulation each
DC_GROUPS := sizes every-size iters close deflate back-to-back short-after-long

# Simulations start from random flop and RAM contents, drawn from this seed
DC_RANDOM_STATE_SEED := 7

DC_DEFINES_default :=
DC_DEFINES_k8 := +define+MSV_K_MAX=8 +define+MSV_M_MAX=32
# The lane RAMs on the fakeregfile models instead of the flop arrays
DC_DEFINES_k8macro := $(DC_DEFINES_k8) +define+MSV_RAM_MACROS

.PHONY: dc-test dc-test-ref dc-lint dc-build $(addprefix dc-test-,$(DC_BUILDS) $(DC_EXTRA_BUILDS)) \
  $(foreach build,$(DC_BUILDS) $(DC_EXTRA_BUILDS),$(addprefix dc-test-$(build)-,$(DC_GROUPS)))

dc-test: dc-test-ref $(addprefix dc-test-,$(DC_BUILDS))

dc-build: $(foreach build,$(DC_BUILDS),$(DC_BUILD)/$(build)/Vtb_dc)

# The model's D&C stage against numpy, over every size and the degenerate cases
dc-test-ref: $(DC_MODEL_LIB)
	python3 dv/dc/dc_numerics.py $(DC_MODEL_LIB) 10

# The model and the DPI helpers are built with -O2 on their own, and the generated
# testbench with -O1, which keeps the per-lane operators shared and the build short.
$(DC_BUILD)/libdctb.a: $(DC_C_SRCS) $(wildcard $(DC_MODEL_DIR)/*.h)
	@mkdir -p $(DC_BUILD)/cobj
	for src in $(DC_C_SRCS); do \
	  gcc $(DC_CFLAGS) -I$(DC_MODEL_DIR) -I$(shell verilator --getenv VERILATOR_ROOT)/include/vltstd \
	    -c $$src -o $(DC_BUILD)/cobj/$$(basename $$src .c).o || exit 1; \
	done
	rm -f $@
	ar rcs $@ $(DC_BUILD)/cobj/*.o

.PRECIOUS: $(DC_BUILD)/%/Vtb_dc

# The C++ is compiled after Verilator has exited and in 32 groups, which keeps the
# default build below 5 GB (4 GB in Verilator, then two compilers of about 1 GB).
$(DC_BUILD)/%/Vtb_dc: $(DC_RTL) $(DC_CHECKERS) dv/dc/tb_dc.sv $(DC_MODEL_DIR)/msv_model_dpi.svh $(DC_BUILD)/libdctb.a
	@mkdir -p $(DC_BUILD)/$*
	verilator --cc --exe --main --timing --assert --x-assign unique --x-initial unique -fno-inline \
	  --output-groups 32 -Wno-fatal -Wno-lint -Wno-style --top-module tb_dc +incdir+$(DC_MODEL_DIR) \
	  $(DC_DEFINES_$*) -Mdir $(DC_BUILD)/$* -o Vtb_dc \
	  $(DC_RTL) $(DC_CHECKERS) dv/dc/tb_dc.sv -LDFLAGS "$(abspath $(DC_BUILD)/libdctb.a) -lm" \
	  > $(DC_BUILD)/$*.build.log 2>&1 || (tail -30 $(DC_BUILD)/$*.build.log; exit 1)
	$(MAKE) -C $(DC_BUILD)/$* -f Vtb_dc.mk -j$(DC_CXX_JOBS) OPT_FAST=-O1 OPT_SLOW=-O1 Vtb_dc \
	  >> $(DC_BUILD)/$*.build.log 2>&1 || (tail -30 $(DC_BUILD)/$*.build.log; exit 1)

# One simulation: build, group, log name
define DC_SIM
	$(DC_BUILD)/$(1)/Vtb_dc +verilator+rand+reset+2 +verilator+seed+$(DC_RANDOM_STATE_SEED) \
	  +TEST=$(2) | tee $(DC_BUILD)/$(3).log
	@grep -E '^[0-9]+ passed, [0-9]+ failed' $(DC_BUILD)/$(3).log | tail -1 | grep -q ' 0 failed'
endef

define DC_RUN
dc-test-$(1): $(addprefix dc-test-$(1)-,$(DC_GROUPS))

$(addprefix dc-test-$(1)-,$(DC_GROUPS)): dc-test-$(1)-%: $(DC_BUILD)/$(1)/Vtb_dc
	$(call DC_SIM,$(1),$$*,$(1)-$$*)
endef
$(foreach build,$(DC_BUILDS) $(DC_EXTRA_BUILDS),$(eval $(call DC_RUN,$(build))))

dc-lint:
	verilator --lint-only -Wall --top-module msv_dc $(DC_RTL) $(DC_CHECKERS) dv/dc/lint.vlt
	slang -q --top msv_dc $(DC_RTL) $(DC_CHECKERS)
