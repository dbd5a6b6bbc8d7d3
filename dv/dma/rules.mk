# msv_dma and msv_xbuf: unit testbench and lint

DMA_BUILD := build/dma
DMA_VERILATOR ?= verilator
DMA_SLANG ?= slang
DMA_RTL := rtl/msv_pkg.sv $(shell cat rtl/ctrl/dma_files.f)
DMA_RAMS := rtl/common/msv_ram_1r1w.sv rtl/common/msv_ram_1r1w_tiled.sv
DMA_CHK := rtl/ctrl/msv_dma_chk.sv rtl/ctrl/msv_dma_fifo_chk.sv rtl/ctrl/msv_xbuf_chk.sv \
  rtl/common/msv_ram_chk.sv
DMA_TB := dv/dma/dma_tb_mem.sv dv/dma/tb_dma.sv
DMA_TB_INC := dv/dma/tb_dma_tests.svh dv/dma/tb_dma_seq.svh dv/dma/tb_dma_first_segment.svh

# Builds under test and their seeds
DMA_BUILDS := default k16 k8
DMA_DEFINES_default :=
DMA_DEFINES_k16 := +define+MSV_K_MAX=16 +define+MSV_M_MAX=64
DMA_DEFINES_k8 := +define+MSV_K_MAX=8 +define+MSV_M_MAX=32
DMA_SEEDS := 1 2 3 4

# The K_MAX 8 runs take a second or two each, so that build is compiled without
# optimization, which makes the mutant rows that rebuild it several times shorter
DMA_CFLAGS_k8 := -CFLAGS -O0

.PHONY: dma-test dma-lint dma-share dma-share-slow

$(DMA_BUILD)/%/tb_dma: $(DMA_RTL) $(DMA_RAMS) $(DMA_CHK) $(DMA_TB) $(DMA_TB_INC)
	@mkdir -p $(DMA_BUILD)/$*
	$(DMA_VERILATOR) --binary --timing --assert -Wno-fatal -Wno-WIDTH -Wno-UNUSED \
	  $(DMA_DEFINES_$*) $(DMA_CFLAGS_$*) --top-module tb_dma -Mdir $(DMA_BUILD)/$* -o tb_dma -Idv/dma \
	  $(DMA_RTL) $(DMA_RAMS) $(DMA_CHK) $(DMA_TB) > $(DMA_BUILD)/$*.build.log 2>&1 \
	  || (tail -30 $(DMA_BUILD)/$*.build.log; exit 1)

# A run that stops on an assertion or leaves no closing line counts as one failure
dma-test: $(foreach b,$(DMA_BUILDS),$(DMA_BUILD)/$(b)/tb_dma)
	@rm -f $(DMA_BUILD)/summary.txt
	@for b in $(DMA_BUILDS); do for s in $(DMA_SEEDS); do \
	  log=$(DMA_BUILD)/$$b.seed$$s.log; \
	  $(DMA_BUILD)/$$b/tb_dma +seed=$$s > $$log 2>&1; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -1); \
	  if [ -z "$$line" ]; then line="0 passed, 1 failed"; grep -E 'Error|FAIL' $$log | head -5; fi; \
	  echo "$$b seed $$s: $$line"; echo "$$line" >> $(DMA_BUILD)/summary.txt; \
	  grep '^FAIL' $$log | head -5; \
	done; done
	@awk '{p += $$1; f += $$3} END {printf "%d passed, %d failed\n", p, f; exit (f != 0)}' \
	  $(DMA_BUILD)/summary.txt

# Verilator -Wall and slang on the shipped files of every build
dma-lint:
	@mkdir -p $(DMA_BUILD)
	@for b in $(DMA_BUILDS); do \
	  case $$b in default) d="";; k16) d="+define+MSV_K_MAX=16 +define+MSV_M_MAX=64";; \
	    k8) d="+define+MSV_K_MAX=8 +define+MSV_M_MAX=32";; esac; \
	  $(DMA_VERILATOR) --lint-only -Wall $$d dv/dma/lint.vlt --top-module msv_dma \
	    $(filter-out %msv_xbuf.sv,$(DMA_RTL)) rtl/ctrl/msv_dma_chk.sv rtl/ctrl/msv_dma_fifo_chk.sv || exit 1; \
	  for w in 1 4; do \
	    $(DMA_VERILATOR) --lint-only -Wall $$d -GWR_WORDS=$$w dv/dma/lint.vlt --top-module msv_xbuf \
	      rtl/msv_pkg.sv $(DMA_RAMS) rtl/ctrl/msv_xbuf.sv rtl/ctrl/msv_xbuf_chk.sv || exit 1; \
	  done; \
	  echo "dma-lint verilator $$b: clean"; \
	done
	$(DMA_SLANG) --top msv_dma $(filter-out %msv_xbuf.sv,$(DMA_RTL)) rtl/ctrl/msv_dma_chk.sv rtl/ctrl/msv_dma_fifo_chk.sv
	$(DMA_SLANG) --top msv_xbuf rtl/msv_pkg.sv $(DMA_RAMS) rtl/ctrl/msv_xbuf.sv rtl/ctrl/msv_xbuf_chk.sv
	$(DMA_SLANG) --top msv_xbuf -G WR_WORDS=4 rtl/msv_pkg.sv $(DMA_RAMS) rtl/ctrl/msv_xbuf.sv \
	  rtl/ctrl/msv_xbuf_chk.sv

# Write port share over memory latencies of 10 to 600 cycles on the default build, with long,
# one-beat and mixed bursts, and at the share latency of 448 (447 and 448, responses after 448
# and 449 cycles). WRITE_ALLOW covers the latency up to 448 and is 256 beyond it, and four
# latencies also run with WRITE_ALLOW 448, 449 and 1000, responses after 449, 560, 600 and 1000
# cycles. Two latencies run with AW or W ready in half of the cycles, where the turns and the
# drain bound do not apply and the answers, the shares, the export ends and the bytes written
# are checked. Each line gives the longest waits, turns and export spans and the stopped
# exports, and a run that fails is marked late. One run joins an export behind the longest
# backlog of the write port and measures its turn. The last joins one-burst exports of every
# first segment and holds them to the drain bound at WRITE_ALLOW and WRITE_ALLOW + 1.
DMA_SHARE_MODES := long short mixed
DMA_SHARE_LATENCIES := $(shell seq 10 10 600) 447 448
DMA_SHARE_ALLOWS := 448 449 1000
DMA_SHARE_ALLOW_LATENCIES := 448 559 599 999
DMA_SHARE_STALLS := aw w
DMA_SHARE_STALL_LATENCIES := 100 448

dma-share: $(DMA_BUILD)/default/tb_dma
	@total=0; late=0; for mode in $(DMA_SHARE_MODES); do \
	  runs="$(foreach l,$(DMA_SHARE_LATENCIES),$(l):0:) $(foreach a,$(DMA_SHARE_ALLOWS),$(foreach l,$(DMA_SHARE_ALLOW_LATENCIES),$(l):$(a):)) $(foreach t,$(DMA_SHARE_STALLS),$(foreach l,$(DMA_SHARE_STALL_LATENCIES),$(l):0:$(t)))"; \
	  for run in $$runs; do \
	  lat=$${run%%:*}; rest=$${run#*:}; allow=$${rest%%:*}; stall=$${rest#*:}; \
	  if [ $$mode = long ]; then arg=; else arg=+share_$$mode; fi; \
	  if [ $$allow != 0 ]; then arg="$$arg +share_allow=$$allow"; fi; \
	  if [ -n "$$stall" ]; then arg="$$arg +share_stall=$$stall"; fi; \
	  log=$(DMA_BUILD)/share.$$mode.$$lat.$$allow.$$stall.log; \
	  $(DMA_BUILD)/default/tb_dma +share_latency=$$lat $$arg > $$log 2>&1; \
	  line=$$(grep '^write share' $$log | tr '\n' ' '); \
	  total=$$((total + 1)); \
	  if [ -z "$$line" ]; then echo "L $$lat: no result line"; late=$$((late + 1)); \
	  elif grep -q '^[0-9]* passed, 0 failed$$' $$log; then echo "$$line"; \
	  else echo "late: $$line"; grep '^FAIL' $$log | head -3; late=$$((late + 1)); fi; \
	done; done; \
	log=$(DMA_BUILD)/share.join.log; $(DMA_BUILD)/default/tb_dma +share_join > $$log 2>&1; \
	total=$$((total + 1)); line=$$(grep '^turn from a join' $$log | tr '\n' ' '); \
	if grep -q '^[0-9]* passed, 0 failed$$' $$log; then echo "$$line"; \
	else echo "late: $$line"; grep '^FAIL' $$log | head -3; late=$$((late + 1)); fi; \
	log=$(DMA_BUILD)/share.first.log; $(DMA_BUILD)/default/tb_dma +first_segment > $$log 2>&1; \
	total=$$((total + 1)); line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -1); \
	if grep -q '^[0-9]* passed, 0 failed$$' $$log; then echo "first segment: $$line"; \
	else echo "late: first segment: $$line"; grep '^FAIL' $$log | head -3; late=$$((late + 1)); fi; \
	echo "dma-share: $$total runs, $$late late or without a result"; [ $$late -eq 0 ]

# The share test with memory latencies of 256 and 400 cycles after the last beat, where one
# tracker shared by every requester held up the port (K_MAX 8 build)
DMA_SLOW_LATENCIES := 256 400

dma-share-slow: $(DMA_BUILD)/k8/tb_dma
	@rm -f $(DMA_BUILD)/slow.txt
	@for mode in $(DMA_SHARE_MODES); do for lat in $(DMA_SLOW_LATENCIES); do \
	  if [ $$mode = long ]; then arg=; else arg=+share_$$mode; fi; \
	  log=$(DMA_BUILD)/slow.$$mode.$$lat.log; \
	  $(DMA_BUILD)/k8/tb_dma +share_latency=$$lat $$arg > $$log 2>&1; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -1); \
	  if [ -z "$$line" ]; then line="0 passed, 1 failed"; fi; \
	  echo "k8 latency $$lat $$mode: $$line"; echo "$$line" >> $(DMA_BUILD)/slow.txt; \
	  grep '^FAIL' $$log | head -3; \
	done; done
	@awk '{p += $$1; f += $$3} END {printf "%d passed, %d failed\n", p, f; exit (f != 0)}' \
	  $(DMA_BUILD)/slow.txt
