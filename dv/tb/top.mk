# TOP-LEVEL TESTBENCH

SEED ?= 1
JOBS ?= 2
TB_TIMEOUT ?= 4h
TOP_LATENCY_CASE ?= latency_20k
TOP_LATENCY_FRAMES := 20000
TOP_SHOWERS_CASE ?= showers_20k
TOP_CONVERGENCE_CASE ?= occupancy_10k

# Separate TB_DIR and TB_CASES let two runs share a checkout without sharing binaries
TB_DIR ?= build/tb
TB_CASES ?= build/cases
TB_SOURCES := dv/tb/tb_pkg.sv dv/tb/tb_lane_bfm.sv dv/tb/tb_axil_master.sv \
	dv/tb/tb_stream_sink.sv dv/tb/tb_spy_sink.sv dv/tb/tb_scoreboard.sv dv/tb/tb_top.sv
TB_FLAGS := --binary --timing --assert --x-assign unique --x-initial unique \
	--timescale 1ns/1ps -Wno-fatal --top-module tb_top
TB_DEPENDS := $(TB_SOURCES) $(wildcard rtl/*.sv) rtl/common.f dv/tb/top.mk
TB_RUN := TB_SEED=$(SEED) TB_TIMEOUT=$(TB_TIMEOUT) TB_JOBS=$(JOBS) MODEL_WORKERS=$(JOBS) \
	TB_DIR=$(TB_DIR) TB_CASES=$(TB_CASES) dv/tb/run_top.sh

# Missing-ET accuracy of the expanded events, printed whether or not the simulation passed. A
# summary older than the stimulus is left from an earlier expansion and is not used.
MET_REPORT = test -f $(TB_CASES)/$(1)/stim.txt \
	&& test ! $(TB_CASES)/$(1)/summary.txt -ot $(TB_CASES)/$(1)/stim.txt \
	&& grep -E '^missing ET (magnitude|angle):' $(TB_CASES)/$(1)/summary.txt \
	|| { echo "$(1): no missing-ET accuracy from this expansion in $(TB_CASES)/$(1)"; false; }

.PHONY: tb-build test-model test-top test-latency test-showers test-convergence

$(TB_DIR)/large/Vtb_top: $(TB_DEPENDS) rtl/large.f
	rm -f $@
	mkdir -p $(@D)
	verilator $(TB_FLAGS) -j $(JOBS) -f rtl/large.f $(TB_SOURCES) --Mdir $(@D) -o Vtb_top \
	  >$(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

$(TB_DIR)/small/Vtb_top: $(TB_DEPENDS) rtl/small.f
	rm -f $@
	mkdir -p $(@D)
	verilator $(TB_FLAGS) -j $(JOBS) -DCCT_SMALL -f rtl/small.f $(TB_SOURCES) --Mdir $(@D) \
	  -o Vtb_top >$(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

tb-build: $(TB_DIR)/large/Vtb_top $(TB_DIR)/small/Vtb_top

test-model:
	python3 -m dv.model.selftest

test-top: tb-build test-model
	$(TB_RUN) test-top

test-latency: tb-build
	$(TB_RUN) test-latency +min_exact=$(TOP_LATENCY_FRAMES) $(TOP_LATENCY_CASE); status=$$?; \
	  $(call MET_REPORT,$(TOP_LATENCY_CASE)) || status=1; exit $$status

test-showers: tb-build
	$(TB_RUN) test-showers +min_exact=$(TOP_LATENCY_FRAMES) $(TOP_SHOWERS_CASE); status=$$?; \
	  $(call MET_REPORT,$(TOP_SHOWERS_CASE)) || status=1; exit $$status

test-convergence: tb-build
	$(TB_RUN) test-convergence +min_frames=1 $(TOP_CONVERGENCE_CASE); status=$$?; \
	  $(call MET_REPORT,$(TOP_CONVERGENCE_CASE)) || status=1; exit $$status
