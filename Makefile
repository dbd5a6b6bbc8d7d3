# Massa-SVD build, lint, elaboration and tests
SHELL := /bin/bash
.DEFAULT_GOAL := help

BUILDS := default k8 k16 m32 m64
CHECKERS := $(sort $(wildcard rtl/*/msv_*_chk.sv))
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
export TMPDIR ?= /tmp

# Compiler cache for every Verilator build. Paths are hashed relative to CCACHE_BASEDIR, so
# a mutant copy under build/mutants reuses the objects of every generated file that its
# planted line leaves unchanged. The precompiled headers of Verilator's makefiles need the
# pch and time sloppiness, and the generated headers are younger than ccache accepts.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
endif
ifndef CCACHE_DIR
export CCACHE_DIR := $(CURDIR)/build/ccache
export CCACHE_BASEDIR := $(CURDIR)
endif
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_MAXSIZE ?= 20G

# The per-build targets are pattern rules, which make skips when they are marked phony,
# so they are forced instead
.PHONY: help lint lint-verilator lint-slang lint-format elab test test-full test-quick mutants clean FORCE
FORCE:

help:
	@echo "make lint    Verilator -Wall and slang on every shipped build"
	@echo "make elab    Yosys elaboration checks (latches, loops, drivers)"
	@echo "make test    unit, model and top-level regression, the ci tier of the top-level runs"
	@echo "make test-full   the same with both tiers of the top-level runs"
	@echo "make synth UNIT=<module>   ASAP7 synthesis of one unit"
	@echo "make mutants run the mutant table against its tests"

# Lint
lint: lint-verilator lint-slang lint-format

lint-verilator: $(addprefix lint-verilator-,$(BUILDS))

lint-verilator-%: FORCE
	$(VERILATOR) --lint-only -Wall -Wno-MULTITOP --top-module msv_top -f rtl/builds/msv_$*.f \
	  rtl/msv_lint_waivers.vlt $(CHECKERS)

lint-slang: $(addprefix lint-slang-,$(BUILDS))

lint-slang-%: FORCE
	$(SLANG) -q --top msv_top -f rtl/builds/msv_$*.f $(CHECKERS)

# Every RTL file must be as verible-verilog-format writes it with its default flags
RTL_SOURCES := $(sort $(shell find rtl -name '*.sv'))

lint-format:
	@status=0; for file in $(RTL_SOURCES); do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1 || { echo "not formatted: $$file"; status=1; }; \
	done; exit $$status

# Elaboration
# read_slang flattens the whole design into one module, so each check below sees the nets
# between modules. Elaborated that way a K_MAX 32 build needs 12 to 13 GB, so those builds
# are split into parts: each unit of ELAB_UNITS is elaborated as its own top, once however
# often it is instantiated, and its parent (ELAB_STUBS_<parent>) sees it as a stub written
# by dv/elab/stub_units.py. A stub reads every input and drives every output from a flop,
# and an output that the unit's own part found reachable from inputs through logic alone
# also takes those inputs without a flop, so the parent still finds an undriven or multiply
# driven net and a loop through the unit (doc/verification.rst, section Continuous
# integration). A unit's part therefore runs before its parent's. The largest process is
# the whole K_MAX 16 build at about 5.3 GB and a K_MAX 32 top part needs 3.4 GB, so no target
# takes a lock and make -j3 elab stays near 12 GB.
ELAB_BUILDS := default k8 k16 m32 m64
ELAB_FLAT_BUILDS := k8 k16
ELAB_SPLIT_BUILDS := $(filter-out $(ELAB_FLAT_BUILDS),$(ELAB_BUILDS))
ELAB_UNITS := msv_dcvec_lane msv_dcsec_lane msv_dc_lane_ops msv_dc_engine
ELAB_STUBS_msv_top := msv_dc_engine
ELAB_STUBS_msv_dc_engine := msv_dcvec_lane msv_dcsec_lane msv_dc_lane_ops
ELAB_CHECKS = hierarchy -check -top $(1); proc; opt_clean; check -assert; \
  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr
comma := ,
empty :=
space := $(empty) $(empty)

elab: $(addprefix elab-,$(ELAB_BUILDS))

$(addprefix elab-,$(ELAB_FLAT_BUILDS)): elab-%: FORCE
	@mkdir -p build/elab
	$(YOSYS) -q -l build/elab/$*.log \
	  -p "read_slang -f rtl/builds/msv_$*.f --top msv_top; $(call ELAB_CHECKS,msv_top)"
	@echo "elab $*: no latch, loop, undriven or multiply driven net"

# One part of a split build, named elab-<build>/<top>
define ELAB_PART_RULE
elab-$(1)/$(2): $(addprefix elab-$(1)/,$(ELAB_STUBS_$(2))) FORCE
	@mkdir -p build/elab/$(1)
	python3 dv/elab/stub_units.py --list rtl/builds/msv_$(1).f --top $(2) --out build/elab/$(1)/$(2).f \
	  --arcs build/elab/$(1) --stub=$(subst $(space),$(comma),$(ELAB_STUBS_$(2)))
	$(YOSYS) -q -l build/elab/$(1)/$(2).log -p "read_slang -f build/elab/$(1)/$(2).f --top $(2); \
	  $$(call ELAB_CHECKS,$(2))$(if $(filter $(2),$(ELAB_UNITS)),; script build/elab/$(1)/$(2)_arcs.ys)"
endef

define ELAB_SPLIT_RULES
elab-$(1): $(addprefix elab-$(1)/,msv_top $(ELAB_UNITS))
	@echo "elab $(1): no latch, loop, undriven or multiply driven net"
$(foreach part,msv_top $(ELAB_UNITS),$(eval $(call ELAB_PART_RULE,$(1),$(part))))
endef
$(foreach build,$(ELAB_SPLIT_BUILDS),$(eval $(call ELAB_SPLIT_RULES,$(build))))

# Tests
test:
	python3 dv/regress.py

test-full:
	python3 dv/regress.py --tier full

test-quick:
	python3 dv/regress.py --quick

mutants:
	python3 dv/mutants/run_mutants.py

clean:
	rm -rf build

-include dv/*/rules.mk
-include formal/rules.mk
-include syn/rules.mk
-include syn/pnr.mk
