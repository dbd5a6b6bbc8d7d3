# Synthesis and floorplan-level timing with the OpenROAD flow scripts
FLOW_HOME ?= /opt/orfs/flow
SYN_UNIT_DIR = build/fpu/syn/$(UNIT)
SYN_OPS = msv_fp_add msv_fp_mul msv_fp_cmac msv_fp_div msv_fp_recip msv_fp_sqrt \
          msv_fp_i2f msv_fp_f2i16
# Common and FPU lists first, then every other unit
SYN_FILE_LISTS ?= rtl/fpu/files.f $(filter-out rtl/fpu/files.f,$(sort $(wildcard rtl/*/files.f)))
SYN_FLOW = env TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
           DESIGN_CONFIG=$(CURDIR)/syn/config.mk MSV_ROOT=$(CURDIR) UNIT=$(UNIT) \
           MSV_FILE_LISTS="$(addprefix $(CURDIR)/,$(SYN_FILE_LISTS))" \
           WORK_HOME=$(CURDIR)/$(SYN_UNIT_DIR)

.PHONY: synth synth-ops

synth:
	@test -n "$(UNIT)" || { echo "synth: set UNIT=<module>"; exit 1; }
	@mkdir -p $(SYN_UNIT_DIR)
	$(SYN_FLOW) synth floorplan
	$(SYN_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=msv_sta > $(SYN_UNIT_DIR)/sta.log 2>&1
	@python3 syn/slack.py $(UNIT) $(SYN_UNIT_DIR)/sta.log

# Every operator, keeping going past a miss, then the table
synth-ops:
	@mkdir -p build/fpu/syn
	@rm -f build/fpu/syn/ops.txt
	@status=0; for unit in $(SYN_OPS); do \
	  $(MAKE) --no-print-directory synth UNIT=$$unit SYN_FILE_LISTS=rtl/fpu/files.f || status=1; \
	done; cat build/fpu/syn/ops.txt; exit $$status
