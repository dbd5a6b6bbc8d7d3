# Channel buffer, Gram and U builder: lint and unit tests

CHAN_BUILD := build/chan
CHAN_DIR := dv/chan
CHAN_MODEL_DIR := dv/model

# FP code must not fuse multiplies and adds
CHAN_CFLAGS := -O0 -ffp-contract=off -fno-math-errno -I$(abspath $(CHAN_MODEL_DIR))
# The model's own source list when its fragment is loaded, else every model file
CHAN_MODEL_C = $(or $(MODEL_DPI_SRCS),$(abspath $(wildcard $(CHAN_MODEL_DIR)/msv_fp.c \
  $(CHAN_MODEL_DIR)/msv_model*.c) $(CHAN_MODEL_DIR)/msv_dpi.c))
CHAN_C_tb_chan_chbuf :=
CHAN_C_tb_chan_gram = $(CHAN_MODEL_C)
CHAN_C_tb_chan_ubuild = $(CHAN_MODEL_C)

# The U builder's testbench also writes the U export buffer
CHAN_EXTRA_tb_chan_ubuild := rtl/ctrl/msv_xbuf.sv rtl/ctrl/msv_xbuf_chk.sv

CHAN_RTL := rtl/msv_pkg.sv rtl/msv_sched_pkg.sv -f rtl/fpu/files.f -f rtl/chan/files.f
CHAN_CHECKERS := rtl/common/msv_ram_chk.sv rtl/chan/msv_chbuf_chk.sv rtl/chan/msv_gram_chk.sv \
  rtl/chan/msv_ubuild_chk.sv
CHAN_SV_DEPS = rtl/msv_pkg.sv rtl/msv_sched_pkg.sv $(shell cat rtl/fpu/files.f rtl/chan/files.f) \
  $(CHAN_CHECKERS) $(CHAN_DIR)/chan_tb_h.svh $(CHAN_DIR)/rules.mk

# Every flop and RAM word starts random, set by the seed given at run time
CHAN_VERILATOR := verilator --binary --timing --assert --build-jobs 4 -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -CFLAGS "$(CHAN_CFLAGS)" +incdir+$(CHAN_DIR) \
  +incdir+$(CHAN_MODEL_DIR)
CHAN_SEED_INIT := 4004

# Builds: the default one, a middle one and the smallest tested one
CHAN_BUILDS := default mid small
CHAN_DEFINES_default :=
CHAN_DEFINES_mid := +define+MSV_M_MAX=64 +define+MSV_K_MAX=16
CHAN_DEFINES_small := +define+MSV_M_MAX=32 +define+MSV_K_MAX=8

.PHONY: chan-test chan-lint chan-test-chbuf chan-test-gram chan-test-ubuild

chan-test: chan-test-chbuf chan-test-gram chan-test-ubuild

# One rule per testbench, because a pattern rule cannot take two stems
define chan_tb_rule
$$(CHAN_BUILD)/%/$(1)/tb: $$(CHAN_DIR)/$(1).sv $$(CHAN_SV_DEPS) $$(CHAN_EXTRA_$(1))
	@mkdir -p $$(dir $$@)
	$$(CHAN_VERILATOR) $$(CHAN_DEFINES_$$*) --Mdir $$(dir $$@) --top-module $(1) $$(CHAN_RTL) \
	  $$(CHAN_CHECKERS) $$(CHAN_EXTRA_$(1)) $$< $$(CHAN_C_$(1)) -o tb > $$(dir $$@)build.log 2>&1 \
	  || (tail -40 $$(dir $$@)build.log; exit 1)
endef

$(foreach tb,tb_chan_chbuf tb_chan_gram tb_chan_ubuild,$(eval $(call chan_tb_rule,$(tb))))

# Each run must end with a summary line and no failed check
define chan_run
	@status=0; for build in $(CHAN_BUILDS); do \
	  echo "$(1), $$build build"; \
	  $(CHAN_BUILD)/$$build/$(1)/tb +verilator+rand+reset+2 +verilator+seed+$(CHAN_SEED_INIT) \
	    > $(CHAN_BUILD)/$$build/$(1).log 2>&1 || status=1; \
	  grep -E "^measured|^FAIL|^  |passed, .* failed|Error|Assertion" $(CHAN_BUILD)/$$build/$(1).log | tail -30; \
	  grep -qE "^[0-9]+ passed, 0 failed$$" $(CHAN_BUILD)/$$build/$(1).log || status=1; \
	  grep -qE "%Error|Assertion failed" $(CHAN_BUILD)/$$build/$(1).log && status=1; \
	done; exit $$status
endef

chan-test-chbuf: $(foreach build,$(CHAN_BUILDS),$(CHAN_BUILD)/$(build)/tb_chan_chbuf/tb)
	$(call chan_run,tb_chan_chbuf)

chan-test-gram: $(foreach build,$(CHAN_BUILDS),$(CHAN_BUILD)/$(build)/tb_chan_gram/tb)
	$(call chan_run,tb_chan_gram)

chan-test-ubuild: $(foreach build,$(CHAN_BUILDS),$(CHAN_BUILD)/$(build)/tb_chan_ubuild/tb)
	$(call chan_run,tb_chan_ubuild)

# Lint of each unit with its checker, on every build of the tests
chan-lint:
	@status=0; \
	$(foreach build,$(CHAN_BUILDS),$(foreach unit,chbuf gram ubuild, \
	  echo "verilator -Wall msv_$(unit), $(build) build"; \
	  verilator --lint-only -Wall $(CHAN_DEFINES_$(build)) --top-module msv_$(unit) \
	    $(CHAN_DIR)/lint.vlt $(CHAN_RTL) rtl/common/msv_ram_chk.sv rtl/chan/msv_$(unit)_chk.sv \
	    || status=1;)) \
	echo "slang msv_chbuf msv_gram msv_ubuild"; \
	slang -q $(CHAN_RTL) $(CHAN_CHECKERS) --top msv_chbuf --top msv_gram --top msv_ubuild \
	  || status=1; \
	exit $$status
