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

# COVERAGE BUILDS
# Line, branch and cover-point counters, in folders of their own so that the normal binaries are
# never replaced by instrumented ones. Each CI case writes its own data file. The generated code
# is split because the unsplit large build spends over 20 minutes compiling one file.
COV_DIR ?= build/coverage
COV_TB_DIR := $(COV_DIR)/tb
COV_TB_CASES := $(COV_DIR)/cases
COV_FLAGS := --coverage-line --coverage-user
COV_TOP_CASES := $(shell python3 -c 'import glob, json; \
	print(" ".join(p.split("/")[-1][:-5] for p in sorted(glob.glob("dv/tests/cases/*.json")) \
	if json.load(open(p)).get("ci") is True))')

.PHONY: coverage-top coverage-tb-build

$(COV_TB_DIR)/large/Vtb_top: $(TB_DEPENDS) rtl/large.f
	rm -f $@
	mkdir -p $(@D)
	verilator $(TB_FLAGS) $(COV_FLAGS) $(SPLIT) -j $(JOBS) -f rtl/large.f $(TB_SOURCES) \
	  --Mdir $(@D) -o Vtb_top >$(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

$(COV_TB_DIR)/small/Vtb_top: $(TB_DEPENDS) rtl/small.f
	rm -f $@
	mkdir -p $(@D)
	verilator $(TB_FLAGS) $(COV_FLAGS) $(SPLIT) -j $(JOBS) -DCCT_SMALL -f rtl/small.f $(TB_SOURCES) \
	  --Mdir $(@D) -o Vtb_top >$(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

coverage-tb-build: $(COV_TB_DIR)/large/Vtb_top $(COV_TB_DIR)/small/Vtb_top

# A stale data file must not stand in for a failed run, so it is removed before the case runs.
$(COV_DIR)/data/top_%.dat: coverage-tb-build
	@test -f dv/tests/cases/$*.json || { echo "no case file dv/tests/cases/$*.json" >&2; exit 1; }
	rm -f $@
	mkdir -p $(@D)
	TB_SEED=$(SEED) TB_TIMEOUT=$(TB_TIMEOUT) TB_JOBS=$(JOBS) MODEL_WORKERS=$(JOBS) \
	  TB_DIR=$(COV_TB_DIR) TB_CASES=$(COV_TB_CASES) dv/tb/run_top.sh coverage-$* \
	  +verilator+coverage+file+$@ $*
	@test -s $@ || { echo "coverage-top: case $* left no data file $@" >&2; exit 1; }

COV_TOP_DATA := $(addprefix $(COV_DIR)/data/top_,$(addsuffix .dat,$(COV_TOP_CASES)))

coverage-top: $(COV_TOP_DATA)
