# TOP-LEVEL TESTBENCH

SEED ?= 1
JOBS ?= $(shell nproc)
TB_TIMEOUT ?= 4h
TOP_LATENCY_CASE ?= latency_20k
TOP_LATENCY_FRAMES := 20000
TOP_SHOWERS_CASE ?= showers_20k
# The sweep break rows were chosen on occupancy_10k. HOLDOUT=1 runs occupancy_holdout_10k
# instead, the same generator and options with a seed that chose nothing in the design.
HOLDOUT ?= 0
ifeq ($(filter 0 1,$(HOLDOUT)),)
$(error HOLDOUT must be 0 or 1)
endif
TOP_CONVERGENCE_CASE ?= $(if $(filter 1,$(HOLDOUT)),occupancy_holdout_10k,occupancy_10k)

# Separate TB_DIR and TB_CASES let two runs share a checkout without sharing binaries
TB_DIR ?= build/tb
TB_CASES ?= build/cases
TB_SOURCES := dv/tb/tb_pkg.sv dv/tb/tb_lane_bfm.sv dv/tb/tb_axil_master.sv \
	dv/tb/tb_axil_monitor.sv dv/tb/tb_stream_sink.sv dv/tb/tb_spy_sink.sv dv/tb/tb_scoreboard.sv \
	dv/tb/tb_top.sv
TB_FLAGS := --binary --timing --assert --x-assign unique --x-initial unique \
	--timescale 1ns/1ps -Wno-fatal --top-module tb_top
TB_DEPENDS := $(TB_SOURCES) $(wildcard rtl/*.sv) rtl/common.f dv/tb/top.mk
TB_RUN := TB_SEED=$(SEED) TB_TIMEOUT=$(TB_TIMEOUT) TB_JOBS=$(JOBS) MODEL_WORKERS=$(JOBS) \
	TB_DIR=$(TB_DIR) TB_CASES=$(TB_CASES) dv/tb/run_top.sh

# Missing-ET accuracy of the expanded events, printed whether or not the simulation passed, and
# failing where an event is beyond either tolerance or no event was compared. A summary older than
# the stimulus is left from an earlier expansion and is not used.
MET_REPORT = test -f $(TB_CASES)/$(1)/stim.txt \
	&& test ! $(TB_CASES)/$(1)/summary.txt -ot $(TB_CASES)/$(1)/stim.txt \
	&& awk '/^missing ET (magnitude|angle):/ {print; found++; if (/NOT MET/ || $$4 == 0) missed++} \
	  END {exit found != 2 || missed}' $(TB_CASES)/$(1)/summary.txt \
	|| { echo "$(1): missing-ET target not met, no event compared, or no accuracy from this" \
	  "expansion in $(TB_CASES)/$(1)"; false; }

# Centroid accuracy and the scipy check, each with the entries listed under it and the same age
# check, failing on a centroid beyond 1/16 tower, a failed check, or no cluster or event compared
CLUSTER_REPORT = test -f $(TB_CASES)/$(1)/stim.txt \
	&& test ! $(TB_CASES)/$(1)/summary.txt -ot $(TB_CASES)/$(1)/stim.txt \
	&& awk '/^centroids: / && (!/ 0 beyond 1\/16/ || $$2 == 0) {missed++} \
	  /^scipy check: / && (!/ 0 failures/ || $$3 == 0) {missed++} \
	  /^(centroids|scipy check): / {print; found++; listed = 1; next} \
	  listed && /^  / {print; next} {listed = 0} END {exit found != 2 || missed}' \
	  $(TB_CASES)/$(1)/summary.txt \
	|| { echo "$(1): centroid target not met, scipy check failed, nothing compared, or no report" \
	  "from this expansion in $(TB_CASES)/$(1)"; false; }

# Convergence against the target, failing while it is not met
CONVERGENCE_REPORT = test -f $(TB_CASES)/$(1)/stim.txt \
	&& test ! $(TB_CASES)/$(1)/summary.txt -ot $(TB_CASES)/$(1)/stim.txt \
	&& awk '/^convergence / {found = 1; if (/NOT MET/) missed = 1} END {exit !found || missed}' \
	  $(TB_CASES)/$(1)/summary.txt \
	|| { echo "$(1): convergence target not met, or no figure from this expansion in" \
	  "$(TB_CASES)/$(1)"; false; }

# Events with the far-drop flag among the expanded events, with the same age check
FAR_REPORT = test -f $(TB_CASES)/$(1)/stim.txt \
	&& test ! $(TB_CASES)/$(1)/summary.txt -ot $(TB_CASES)/$(1)/stim.txt \
	&& awk '/^events evaluated / {n = $$3; sub(/,/, "", n)} \
	  /^events with seed overflow / {sub(/.*far drop /, ""); sub(/,.*/, ""); \
	  print "$(1): events with a far drop: " $$0 " of " n; found = 1} \
	  END {exit !found}' $(TB_CASES)/$(1)/summary.txt \
	|| { echo "$(1): no far-drop count from this expansion in $(TB_CASES)/$(1)"; false; }

# Every case outside CI except the long runs of their own targets, run for each release
TOP_LONG_CASES := latency_20k small_latency_20k showers_20k occupancy_10k occupancy_holdout_10k
TOP_RELEASE_CASES = $(filter-out $(TOP_LONG_CASES),$(shell python3 -c 'import glob, json; \
	print(" ".join(p.split("/")[-1][:-5] for p in sorted(glob.glob("dv/tests/cases/*.json")) \
	if json.load(open(p)).get("ci") is False))'))

.PHONY: tb-build test-model test-top test-startup test-latency test-showers test-convergence \
	test-release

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

# The CI cases run on the instrumented builds below, so that make coverage reuses their data files
test-top: coverage-tb-build test-model
	$(TOP_CI_RUN)

test-latency: tb-build
	status=0; \
	  $(TB_RUN) test-latency +min_exact=$(TOP_LATENCY_FRAMES) $(TOP_LATENCY_CASE) || status=1; \
	  $(call MET_REPORT,$(TOP_LATENCY_CASE)) || status=1; \
	  $(call FAR_REPORT,$(TOP_LATENCY_CASE)) || status=1; exit $$status

test-showers: tb-build
	status=0; \
	  $(TB_RUN) test-showers +min_exact=$(TOP_LATENCY_FRAMES) $(TOP_SHOWERS_CASE) || status=1; \
	  $(call CLUSTER_REPORT,$(TOP_SHOWERS_CASE)) || status=1; \
	  $(call MET_REPORT,$(TOP_SHOWERS_CASE)) || status=1; \
	  $(call FAR_REPORT,$(TOP_SHOWERS_CASE)) || status=1; exit $$status

test-convergence: tb-build
	status=0; \
	  $(TB_RUN) test-convergence +min_frames=1 $(TOP_CONVERGENCE_CASE) || status=1; \
	  $(call CLUSTER_REPORT,$(TOP_CONVERGENCE_CASE)) || status=1; \
	  $(call MET_REPORT,$(TOP_CONVERGENCE_CASE)) || status=1; \
	  $(call FAR_REPORT,$(TOP_CONVERGENCE_CASE)) || status=1; \
	  $(call CONVERGENCE_REPORT,$(TOP_CONVERGENCE_CASE)) || status=1; exit $$status

test-release: tb-build
	@test -n "$(TOP_RELEASE_CASES)" || { echo "test-release: no case outside CI found" >&2; exit 1; }
	$(TB_RUN) test-release $(TOP_RELEASE_CASES)

# COVERAGE BUILDS
# Line, branch and cover-point counters, in folders of their own so that the long runs above keep
# uninstrumented binaries. The generated code is split because the unsplit large build spends
# over 20 minutes compiling one file. TEST_OPT (-O1) compiles the small build in about 30 %
# less time than Verilator's -Os, and its model runs no slower.
# The large build's model goes up to -O2 (COV_OPT_large), because most of the simulation time of
# test-top is spent in it. Its cases run about a quarter faster than at -O1, for a longer compile
# that is a fraction of what that saves. Its counts and logs are those of -O1.
# Procedural loops stay rolled, as in the unit builds, which more than halves the build time. The
# testbench must therefore write whole variables in its waiting processes (verification notes,
# Top-level testbench). The binaries of the long runs keep Verilator's default unrolling, with
# which the long runs last passed.
COV_TB_FLAGS := $(TB_FLAGS) $(COV_FLAGS) $(SPLIT) --unroll-count 1
COV_OPT_large ?= -O2
COV_DIR ?= build/coverage
COV_DATA ?= $(COV_DIR)/data/seed$(SEED)
COV_TB_DIR := $(COV_DIR)/tb
COV_TOP_STAMP := $(COV_DATA)/top.passed
# A known-issue case keeps no data file, so it is left out of the merge
COV_TOP_CASES = $(shell python3 -c 'import glob, json; \
	print(" ".join(p.split("/")[-1][:-5] for p in sorted(glob.glob("dv/tests/cases/*.json")) \
	if json.load(open(p)).get("ci") is True and not json.load(open(p)).get("known_issue")))')
COV_TOP_DATA = $(addprefix $(COV_DATA)/top_,$(addsuffix .dat,$(COV_TOP_CASES)))

.PHONY: coverage-top coverage-tb-build

$(COV_TB_DIR)/large/Vtb_top: $(TB_DEPENDS) rtl/large.f | $(RUNTIME_FIRST)
	rm -f $@
	mkdir -p $(@D)
	verilator $(COV_TB_FLAGS) -j $(JOBS) -f rtl/large.f $(TB_SOURCES) \
	  -MAKEFLAGS "OPT_FAST=$(COV_OPT_large) OPT_GLOBAL=$(TEST_OPT)" \
	  --Mdir $(@D) -o Vtb_top >$(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

$(COV_TB_DIR)/small/Vtb_top: $(TB_DEPENDS) rtl/small.f | $(RUNTIME_FIRST)
	rm -f $@
	mkdir -p $(@D)
	verilator $(COV_TB_FLAGS) -j $(JOBS) -DCCT_SMALL -f rtl/small.f $(TB_SOURCES) \
	  -MAKEFLAGS "OPT_FAST=$(TEST_OPT) OPT_GLOBAL=$(TEST_OPT)" \
	  --Mdir $(@D) -o Vtb_top >$(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

coverage-tb-build: $(COV_TB_DIR)/large/Vtb_top $(COV_TB_DIR)/small/Vtb_top

# Every case removes its own data file before it runs and keeps a new one only if it passed. The
# stamp is written once every case has passed, and make coverage takes the data files only with
# a stamp newer than the binaries, the model and the case files.
define TOP_CI_RUN
rm -f $(COV_TOP_STAMP)
mkdir -p $(COV_DATA)
TB_SEED=$(SEED) TB_TIMEOUT=$(TB_TIMEOUT) TB_JOBS=$(JOBS) MODEL_WORKERS=$(JOBS) \
  TB_DIR=$(COV_TB_DIR) TB_CASES=$(TB_CASES) TB_COVERAGE=$(COV_DATA) dv/tb/run_top.sh test-top
touch $(COV_TOP_STAMP)
endef

# START-UP SEEDS
# Short cases of both builds run again from the flop values of other start-up seeds, on the
# instrumented builds of test-top. Their cases and coverage files go to a folder of their own, so
# that they meet no run of test-top and make coverage never reads them.
STARTUP_SEEDS ?= 3
STARTUP_CASES ?= registers small_registers
STARTUP_DIR := build/startup

test-startup: coverage-tb-build
	mkdir -p $(STARTUP_DIR)/coverage
	status=0; \
	for seed in $(STARTUP_SEEDS); do \
	  TB_SEED=$$seed TB_TIMEOUT=$(TB_TIMEOUT) TB_JOBS=$(JOBS) MODEL_WORKERS=$(JOBS) \
	    TB_DIR=$(COV_TB_DIR) TB_CASES=$(STARTUP_DIR)/cases TB_COVERAGE=$(STARTUP_DIR)/coverage \
	    dv/tb/run_top.sh test-startup-seed$$seed $(STARTUP_CASES) || status=1; \
	done; \
	exit $$status

$(COV_TOP_STAMP): $(COV_TB_DIR)/large/Vtb_top $(COV_TB_DIR)/small/Vtb_top dv/tb/run_top.sh \
  $(wildcard dv/model/*.py) $(wildcard dv/tests/cases/*.json)
	$(TOP_CI_RUN)

coverage-top: $(if $(filter test test-top,$(MAKECMDGOALS)),test-top,$(COV_TOP_STAMP))
