# Layout of each block with the OpenROAD flow, outside CI
PNR_DIR = build/pnr/$(BUILD)
PNR_UNIT_DIR = $(PNR_DIR)/$(UNIT)
PNR_RESULTS = build/pnr/results.txt
PNR_CORES ?= 2

# Blocks of make pnr as unit@build, smallest first, with the utilization of memory blocks
PNR_BLOCKS ?= msv_fp_i2f@default msv_fp_f2i16@default msv_fp_add@default msv_fp_mul@default \
              msv_fp_div@default msv_fp_recip@default msv_fp_sqrt@default msv_fp_cmac@default \
              msv_reflstore@default msv_regs@default msv_xbuf@default msv_dma_pfq@default \
              msv_dma_wsched@default msv_dma_rd@default msv_dma_wr@default \
              msv_cmd_time@default msv_cmd_fetch@default msv_cmd_exports@default \
              msv_cmd_calc@default msv_cmd_jobs@default msv_cmd_admit@default \
              msv_gram_lane@default msv_dcsec_lane@default msv_dc_seq@default \
              msv_dc_outbank@default msv_ubuild_tree@default msv_ubuild_pack@default \
              msv_fp_lane_tree@k8 msv_back_sigma@k8 msv_back_store@k8 msv_back_sort@k8 \
              msv_hh_scalar@k8 msv_chbuf@k8 msv_hh_store@k8 msv_dcvec_lane@k8
PNR_UTIL_msv_reflstore = 20
PNR_UTIL_msv_xbuf = 20
PNR_UTIL_msv_chbuf = 10
PNR_UTIL_msv_hh_store = 10
PNR_UTIL_msv_back_store = 10
PNR_UTIL_msv_dc_outbank = 15
PNR_UTIL_msv_ubuild_pack = 20
PNR_UTIL_msv_dcvec_lane = 20
# The blocks of msv_cmd carry the job table as port arrays, thousands of pins, and the pin placer
# needs a die perimeter of two tracks a pin (PPL-0024 at 40 %). A secular lane has 4,300 pins.
PNR_UTIL_msv_cmd_exports = 8
PNR_UTIL_msv_cmd_fetch = 25
PNR_UTIL_msv_dcsec_lane = 24
CORE_UTILIZATION ?= $(or $(PNR_UTIL_$(UNIT)),40)

# Blocks whose clock tree is built without dummy loads. CTS puts a dummy load beside the clock
# pins of a macro cluster, and where the macro placer packs the macros at their halo spacing
# the legalizer finds no free site within its reach of 500 sites and 100 rows (DPL-0036 in
# msv_reflstore). The loads only even out the leaf capacitance for skew, and the timing is
# repaired after CTS with the skew of the built tree. Every block with macros is built this way.
# CTS_ARGS replaces the flow's own arguments, so it repeats them.
PNR_NO_DUMMY_LOAD ?= msv_reflstore msv_xbuf msv_chbuf msv_hh_store msv_back_store \
                     msv_dc_outbank msv_ubuild_pack msv_dcvec_lane
PNR_CTS_OPTIONS = -sink_clustering_enable -repair_clock_nets -dont_use_dummy_load
PNR_CTS_ARGS = $(if $(filter $(UNIT),$(PNR_NO_DUMMY_LOAD)),CTS_ARGS="$(PNR_CTS_OPTIONS)")

# make pnr-cts builds the clock tree of a placed block with PNR_CTS_TRY and times it before repair
PNR_CTS_TRY ?= $(PNR_CTS_OPTIONS)
PNR_CTS_REPAIR ?= 0

PNR_CAP ?=
# Flow target to stop at, such as synth or place, for a look at a block before routing it
PNR_STAGE ?= finish
PNR_ABC_AREA ?= 0
PNR_FLOW = env TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
           DESIGN_CONFIG=$(CURDIR)/syn/config.mk MSV_ROOT=$(CURDIR) UNIT=$(UNIT) \
           MSV_FILES="$(addprefix $(CURDIR)/,$(SYN_FILES))" \
           VERILOG_DEFINES="$(SYN_DEFINES)" ABC_AREA=$(PNR_ABC_AREA) \
           VERILOG_TOP_PARAMS="$(SYN_PARAMS)" CORE_UTILIZATION=$(CORE_UTILIZATION) \
           NUM_CORES=$(PNR_CORES) WORK_HOME=$(CURDIR)/$(PNR_UNIT_DIR) $(PNR_CTS_ARGS)

.PHONY: pnr pnr-block pnr-report pnr-cts

# One block with UNIT set, otherwise every block of the table
ifneq ($(strip $(UNIT)),)
pnr: pnr-block
else
PNR_TARGETS = $(addprefix pnr-block/,$(PNR_BLOCKS))
pnr: $(PNR_TARGETS)
	@python3 syn/pnr_report.py $(PNR_BLOCKS)

$(PNR_TARGETS): pnr-block/%: FORCE
	-@$(MAKE) --no-print-directory pnr-block UNIT=$(firstword $(subst @, ,$*)) \
	  BUILD=$(lastword $(subst @, ,$*))
endif

pnr-block:
	@mkdir -p $(PNR_UNIT_DIR)
	@echo "pnr: $(UNIT) at $(BUILD), utilization $(CORE_UTILIZATION), log in $(PNR_UNIT_DIR)/flow.log"
	@$(PNR_CAP) $(PNR_FLOW) $(PNR_STAGE) >> $(PNR_UNIT_DIR)/flow.log 2>&1 || \
	  { echo "pnr: $(UNIT) at $(BUILD) stopped, see $(PNR_UNIT_DIR)/flow.log"; tail -5 $(PNR_UNIT_DIR)/flow.log; }
ifeq ($(PNR_STAGE),finish)
	@python3 syn/pnr_report.py $(UNIT)@$(BUILD) | tee -a $(PNR_RESULTS)
endif

pnr-report:
	@python3 syn/pnr_report.py $(PNR_BLOCKS)

pnr-cts:
	@test -f $(PNR_UNIT_DIR)/results/asap7/$(UNIT)/base/3_place.odb || \
	  { echo "pnr-cts: no placement of $(UNIT) at $(BUILD), run make pnr UNIT=$(UNIT) PNR_STAGE=place"; exit 1; }
	@MSV_CTS_OPTIONS="$(PNR_CTS_TRY)" MSV_CTS_REPAIR=$(PNR_CTS_REPAIR) RUN_SCRIPT=$(CURDIR)/syn/pnr_cts.tcl \
	  RUN_LOG_NAME_STEM=pnr_cts $(PNR_CAP) $(PNR_FLOW) run > $(PNR_UNIT_DIR)/pnr_cts.log 2>&1 || \
	  { echo "pnr-cts: $(UNIT) stopped, see $(PNR_UNIT_DIR)/pnr_cts.log"; exit 1; }
	@grep -E '^(options|arrival|reference|hold violations)|^worst slack|^tns|RSZ-00(32|46|60)' $(PNR_UNIT_DIR)/pnr_cts.log

# Gate-level check: each unit's netlist at GATE_BUILD in place of its RTL in one top-level
# test, and the reset check from X in Icarus of that netlist and of every routed block
GATE_BUILD ?= k8
GATE_TEST ?= single
GATE_SEED ?= 1
# GATE_TOP=0 stops after the reset check
GATE_TOP ?= 1
# Units with a reset that synthesize flattened at K_MAX 8 and replace one module of the design,
# then the units synthesized over the netlists of their blocks
GATE_UNITS ?= msv_regs msv_cmd msv_dma msv_chbuf msv_reflstore msv_dcsec_lane msv_dcvec_lane \
              msv_dc_lane_ops $(SYN_FP_OPS) $(GATE_HIER_UNITS)
# Units too large to flatten, and the D&C engine. Each is synthesized with the blocks and
# operators that its hierarchical timing keeps as black boxes, and every block once on its own,
# flattened, at the parameters that its instances carry. A block without parameters shares the
# netlist of its own gate-unit run.
GATE_HIER_UNITS = msv_gram msv_hh msv_back msv_ubuild msv_dc_engine
GATE_BLOCKS = $(if $(filter $(GATE_HIER_UNITS),$(UNIT)),$(SYN_HIER_BLOCKS_$(UNIT)))
GATE_DIR = build/gate/$(GATE_BUILD)
GATE_UNIT_DIR = $(GATE_DIR)/$(UNIT)
GATE_NETLIST = $(GATE_UNIT_DIR)/flow/results/asap7/$(UNIT)/base/1_2_yosys.v
GATE_RESULTS = build/gate/results.txt
GATE_DEFINES = $(shell sed -n 's/^+define+\(.*\)/-D \1/p' rtl/builds/msv_$(GATE_BUILD).f)
STDCELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_COMB_MODELS = $(sort $(filter-out %_SEQ_RVT_TT_220101.v,$(wildcard $(STDCELL_DIR)/*RVT*.v)))
GATE_RTL = $(shell grep -l -E '^module $(UNIT)\b' $$(find rtl -name '*.sv'))
GATE_CHECKERS = $(filter-out $(shell grep -l -E '^bind $(UNIT) ' $(CHECKERS)) \
                  rtl/dc/msv_dcvec_lane_chk.sv rtl/dc/msv_dcvec_select_chk.sv \
                  rtl/dc/msv_dc_decode_chk.sv,$(CHECKERS))

.PHONY: gate gate-unit gate-netlist gate-blocks

gate:
	@mkdir -p build/gate
	@rm -f $(GATE_RESULTS)
	@status=0; for unit in $(GATE_UNITS); do \
	  $(MAKE) --no-print-directory gate-unit UNIT=$$unit || status=1; \
	done; \
	$(MAKE) --no-print-directory gate-blocks || status=1; \
	cat $(GATE_RESULTS); exit $$status

# One unit: netlist, reset check from X, then the top-level test with the netlist in place.
# An operator netlist is verilated once as its own block, because hundreds of inlined copies
# exhaust the memory of the build.
gate-unit:
	@mkdir -p $(GATE_UNIT_DIR)
	@$(MAKE) --no-print-directory gate-netlist GATE_NET_BLACKBOXES="$(GATE_BLOCKS)"
	@rm -f $(GATE_UNIT_DIR)/blocks.txt; for block in $(GATE_BLOCKS); do \
	  grep -q "^  $$block " $(GATE_NETLIST) || continue; \
	  params=$$(python3 dv/gate/block_params.py $(GATE_NETLIST) $$block) || \
	    { echo "$(UNIT) $(GATE_BUILD) netlist FAIL: parameters of $$block" | tee -a $(GATE_RESULTS); exit 1; }; \
	  dir=$(GATE_DIR)/$$block; test -z "$$params" || dir=$(GATE_UNIT_DIR)/blocks/$$block; \
	  $(MAKE) --no-print-directory gate-netlist UNIT=$$block GATE_NET_DIR=$$dir GATE_NET_PARAMS="$$params" || exit 1; \
	  echo "$$dir/flow/results/asap7/$$block/base/1_2_yosys.v $$params" >> $(GATE_UNIT_DIR)/blocks.txt; \
	done
ifneq ($(strip $(GATE_BLOCKS)),)
	@python3 syn/hier_netlist.py $(GATE_NETLIST) $(GATE_UNIT_DIR)/over_blocks.v $(GATE_BLOCKS)
endif
	@python3 dv/gate/xstart.py $(if $(GATE_BLOCKS),$(GATE_UNIT_DIR)/over_blocks.v,$(GATE_NETLIST)) \
	  --top $(UNIT) --out $(GATE_UNIT_DIR)/xstart \
	  $(if $(GATE_BLOCKS),--blocks $$(cut -d' ' -f1 $(GATE_UNIT_DIR)/blocks.txt)) \
	  | sed 's/^/xstart $(GATE_BUILD) /' | tee -a $(GATE_RESULTS); echo $${PIPESTATUS[0]} > $(GATE_UNIT_DIR)/xstart.status
ifneq ($(GATE_TOP),0)
ifneq ($(strip $(GATE_BLOCKS)),)
	@echo "$(UNIT) $(GATE_BUILD) top-level FAIL: not run, no testbench rule for a unit over block netlists" \
	  | tee -a $(GATE_RESULTS); exit 1
endif
	@{ grep '^+define' rtl/builds/msv_$(GATE_BUILD).f; \
	  $(foreach file,$(filter-out $(GATE_RTL),$(SYN_FILES)),echo $(file);) \
	  echo $(GATE_NETLIST); $(foreach model,$(GATE_COMB_MODELS),echo $(model);) \
	  echo dv/gate/asap7_seq_2state.v; \
	  $(if $(filter $(SYN_FP_OPS),$(UNIT)),echo $(GATE_UNIT_DIR)/hier.vlt;) } > $(GATE_UNIT_DIR)/files.f
	@printf '`verilator_config\nhier_block -module "$(UNIT)"\n' > $(GATE_UNIT_DIR)/hier.vlt
	@$(MAKE) --no-print-directory tb-build BUILD=$(GATE_BUILD) TB_BUILD=$(GATE_UNIT_DIR)/tb \
	  TB_RTL_F=$(GATE_UNIT_DIR)/files.f TB_CHECKER_FILES="$(GATE_CHECKERS)" > $(GATE_UNIT_DIR)/tb.log 2>&1 || \
	  { echo "$(UNIT) $(GATE_BUILD) top-level FAIL: testbench build, see $(GATE_UNIT_DIR)/tb.log" | tee -a $(GATE_RESULTS); exit 1; }
	@$(MAKE) --no-print-directory tb-run BUILD=$(GATE_BUILD) TB_BUILD=$(GATE_UNIT_DIR)/tb \
	  TB_RTL_F=$(GATE_UNIT_DIR)/files.f TEST=$(GATE_TEST) SEED=$(GATE_SEED) \
	  | sed 's/^/$(UNIT) $(GATE_BUILD) netlist in top-level test: /' | tee -a $(GATE_RESULTS); \
	  test $${PIPESTATUS[0]} -eq 0
endif
	@test "$$(cat $(GATE_UNIT_DIR)/xstart.status)" = 0

# One netlist of UNIT at GATE_BUILD in GATE_NET_DIR, with the parameters GATE_NET_PARAMS and
# the black boxes GATE_NET_BLACKBOXES, kept once it is there
GATE_NET_DIR ?= $(GATE_UNIT_DIR)
GATE_NET_PARAMS ?= $(SYN_PARAMS)
GATE_NET_BLACKBOXES ?=
GATE_NET_FILE = $(GATE_NET_DIR)/flow/results/asap7/$(UNIT)/base/1_2_yosys.v

gate-netlist:
	@mkdir -p $(GATE_NET_DIR)
	@test -f $(GATE_NET_FILE) || $(PNR_CAP) env TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk MSV_ROOT=$(CURDIR) UNIT=$(UNIT) \
	  MSV_FILES="$(addprefix $(CURDIR)/,$(SYN_FILES))" VERILOG_DEFINES="$(GATE_DEFINES)" \
	  ABC_AREA=1 VERILOG_TOP_PARAMS="$(GATE_NET_PARAMS)" SYNTH_BLACKBOXES="$(GATE_NET_BLACKBOXES)" \
	  NUM_CORES=$(PNR_CORES) WORK_HOME=$(CURDIR)/$(GATE_NET_DIR)/flow $(CURDIR)/$(GATE_NET_FILE) \
	  > $(GATE_NET_DIR)/synth.log 2>&1 || \
	  { echo "$(UNIT) $(GATE_BUILD) netlist FAIL: synthesis, see $(GATE_NET_DIR)/synth.log" | tee -a $(GATE_RESULTS); exit 1; }

# Reset check from X of the routed netlist of every block of make pnr that has one
gate-blocks:
	@mkdir -p build/gate
	@status=0; for block in $(PNR_BLOCKS); do \
	  unit=$${block%@*}; build=$${block#*@}; \
	  python3 dv/gate/xstart.py build/pnr/$$build/$$unit/results/asap7/$$unit/base/6_final.v \
	    --top $$unit --out build/gate/blocks/$$build/$$unit | sed "s/^/xstart routed $$build /" \
	    | tee -a $(GATE_RESULTS); test $${PIPESTATUS[0]} -eq 0 || status=1; \
	done; exit $$status
