# Top-level testbench of msv_top

TB_DIR := dv/tb
TB_BUILD := build/tb
TB_BIN := $(TB_BUILD)/obj/msv_tb_top
TB_RTL_F ?= rtl/builds/msv_default.f
TB_JOBS ?= 8
TB_MAX_CYCLES ?=
TEST ?= single
SEED ?= 1

TB_SOURCES := $(TB_DIR)/msv_tb_if.sv $(TB_DIR)/msv_tb_pkg.sv $(TB_DIR)/msv_tb_top.sv
TB_INCLUDES := $(wildcard $(TB_DIR)/*.svh) dv/model/msv_model_dpi.svh
TB_MODEL_C_ALL = $(if $(MODEL_DPI_SRCS),$(MODEL_DPI_SRCS),$(abspath $(wildcard dv/model/*.c)))
TB_RTL_FILES = $(shell find rtl -name '*.sv' -o -name '*.f')

# Random initial state, assertions and timing. The model's C must not be contracted.
TB_VERILATOR_FLAGS := --cc --exe --main --timing --assert --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-UNUSEDSIGNAL -Wno-TIMESCALEMOD \
  -CFLAGS "-ffp-contract=off -fno-math-errno -I$(abspath dv/model)" \
  +incdir+$(TB_DIR) +incdir+dv/model --top-module msv_tb_top

# The generated C++ of the full design is large, so its optimization is kept low and Verilator
# exits before the compile starts, to bound the build's time and memory
TB_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
TB_CXX_JOBS ?= 4

.PHONY: tb-build tb-run tb-test tb-latency tb-lint

tb-build: $(TB_BIN)

$(TB_BIN): $(TB_SOURCES) $(TB_INCLUDES) $(TB_RTL_FILES) $(wildcard dv/model/*.c dv/model/*.h)
	@mkdir -p $(TB_BUILD)
	verilator $(TB_VERILATOR_FLAGS) --Mdir $(TB_BUILD)/obj -f $(TB_RTL_F) \
	  $(TB_SOURCES) $(TB_MODEL_C_ALL) -o msv_tb_top > $(TB_BUILD)/build.log 2>&1 \
	  || (tail -60 $(TB_BUILD)/build.log; exit 1)
	$(MAKE) -C $(TB_BUILD)/obj -f Vmsv_tb_top.mk -j $(TB_CXX_JOBS) $(TB_OPT) >> $(TB_BUILD)/build.log 2>&1 \
	  || (tail -60 $(TB_BUILD)/build.log; exit 1)

# One test; the last line of its log must report no failure
tb-run: $(TB_BIN)
	@$(TB_DIR)/run_test.sh $(TB_BIN) $(TEST) $(SEED) $(TB_BUILD)/logs $(TB_MAX_CYCLES)

TB_REGRESSION := $(shell sed -e 's/\#.*//' -e '/^ *$$/d' -e 's/  */:/' $(TB_DIR)/regression.list)

tb-test: $(TB_BIN)
	@rm -rf $(TB_BUILD)/logs
	@mkdir -p $(TB_BUILD)/logs
	@printf '%s\n' $(TB_REGRESSION) | xargs -P $(TB_JOBS) -I{} sh -c \
	  'test=$${1%%:*}; seed=$${1##*:}; $(TB_DIR)/run_test.sh $(TB_BIN) $$test $$seed $(TB_BUILD)/logs' sh {} \
	  > $(TB_BUILD)/regression.txt; status=$$?; \
	  sort $(TB_BUILD)/regression.txt; \
	  $(TB_DIR)/cover_holes.sh $(TB_DIR)/cover_points.list $(TB_BUILD)/logs; \
	  echo "$$(grep -c '^PASS' $(TB_BUILD)/regression.txt) passed, $$(grep -vc '^PASS' $(TB_BUILD)/regression.txt) failed"; \
	  exit $$status

# The requirements' counts, 2,000 random and 200 degenerate channels per shape, on the default
# build. Each shape is split into TB_LATENCY_PARTS runs of its own seed, run TB_JOBS at a time,
# and the closing lines of all parts must show one latency, the table value, and every job run.
TB_LATENCY_PARTS ?= 8
TB_LATENCY_RANDOM ?= 2000
TB_LATENCY_DEGENERATE ?= 200
TB_LATENCY_LOGS := $(TB_BUILD)/latency
TB_LATENCY_RUNS = $(foreach part,$(shell seq 1 $(TB_LATENCY_PARTS)), \
  $(shell expr 100 + $(part)):0 $(shell expr 200 + $(part)):1)

tb-latency: $(TB_BIN)
	@rm -rf $(TB_LATENCY_LOGS)
	@mkdir -p $(TB_LATENCY_LOGS)
	@printf '%s\n' $(TB_LATENCY_RUNS) | xargs -P $(TB_JOBS) -I{} sh -c \
	  'seed=$${1%%:*}; square=$${1##*:}; $(TB_DIR)/run_test.sh $(TB_BIN) latency $$seed \
	  $(TB_LATENCY_LOGS) 40000000 +COUNT=$(shell expr $(TB_LATENCY_RANDOM) / $(TB_LATENCY_PARTS)) \
	  +DEGENERATE=$(shell expr $(TB_LATENCY_DEGENERATE) / $(TB_LATENCY_PARTS)) +SQUARE=$$square' sh {} \
	  > $(TB_LATENCY_LOGS)/runs.txt; status=$$?; sort $(TB_LATENCY_LOGS)/runs.txt; \
	  $(TB_DIR)/latency_summary.sh $(TB_LATENCY_LOGS) \
	    $$(expr $(TB_LATENCY_RANDOM) / $(TB_LATENCY_PARTS) \* $(TB_LATENCY_PARTS) \
	    + $(TB_LATENCY_DEGENERATE) / $(TB_LATENCY_PARTS) \* $(TB_LATENCY_PARTS)) || status=1; \
	  exit $$status

# The register names follow the specification's upper-case style, not Verible's default
tb-lint:
	verible-verilog-lint --rules=-parameter-name-style,-undersized-binary-literal,-line-length \
	  $(TB_SOURCES) $(wildcard $(TB_DIR)/*.svh)
