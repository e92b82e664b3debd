SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
export TMPDIR := /tmp

BUILD := build
BUILDS := large small
TOP_large := cct_top_large
TOP_small := cct_top_small

# Unit testbench folders under dv/unit, each run by test-unit-<name>
UNITS := cluster front ingest queue sort_out sweep

SEED ?= 1
JOBS ?= $(shell nproc)
PERIOD ?= 2500
UNIT ?=
SYNTH_FILES ?=
SYNTH_PARAMS ?=

SV_SOURCES := $(wildcard rtl/*.sv) $(shell find dv -name '*.sv' 2>/dev/null)
SYNTH_BASE := rtl/cct_pkg.sv rtl/cct_ram_1r1w.sv rtl/cct_ram_1p.sv rtl/cct_rst_sync.sv

need = command -v $(1) >/dev/null || { echo "$(1) not found" >&2; exit 1; }

# Verilator compiles through ccache where it is installed. The base folder makes the mutant
# copies under build/ hit the same cache entries as the tree itself.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR ?= 1
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

.PHONY: help lint elab test test-units check-unit-list format-check synth-unit clean
.PHONY: $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) $(addprefix test-unit-,$(UNITS))
.PHONY: $(addprefix unit-bin-,$(UNITS))

help:
	@echo "targets: lint elab test mutants synth synth-unit UNIT=<module> [PERIOD=2500] format-check clean"

# LINT
lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	@$(call need,verilator)
	@$(call need,slang)
	verilator --lint-only -Wall dv/lint/verilator.vlt -f rtl/$*.f --top-module $(TOP_$*)
	slang -q -Werror -f rtl/$*.f --top $(TOP_$*)

# ELABORATION
# check -assert fails on logic loops, conflicting drivers, used nets without a driver and latches.
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@$(call need,yosys)
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/$*.log -p "read_slang -D SYNTHESIS -f rtl/$*.f --top $(TOP_$*); \
	  hierarchy -check -top $(TOP_$*); proc; flatten; check -nolatches -assert; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"
	! grep -n "Latch inferred" $(BUILD)/elab/$*.log
	@echo "elab-$*: no latch, loop, undriven or multiply driven net"

# TESTS
# A unit passes only if its simulation exits 0 and prints TEST PASSED. Splitting the generated
# code cuts the compile time of wide datapaths by about two thirds.
SPLIT := --output-split 5000 --output-split-cfuncs 500

test: test-units

test-units: check-unit-list $(addprefix test-unit-,$(UNITS))

check-unit-list:
	@for dir in dv/unit/*/; do \
	  name=$$(basename $$dir); \
	  [[ " $(UNITS) " == *" $$name "* ]] || { echo "dv/unit/$$name is not in UNITS" >&2; exit 1; }; \
	done

# The mutant runner builds its copies with unit-bin-<name>, so both share one set of flags.
$(addprefix unit-bin-,$(UNITS)): unit-bin-%:
	@$(call need,verilator)
	@test -f dv/unit/$*/files.f || { echo "dv/unit/$*/files.f missing" >&2; exit 1; }
	mkdir -p $(BUILD)/unit/$*
	verilator --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
	  -f dv/unit/$*/files.f --top-module tb_$* -Mdir $(BUILD)/unit/$*/obj -j $(JOBS) $(SPLIT) \
	  >$(BUILD)/unit/$*/build.log 2>&1 || { tail -n 40 $(BUILD)/unit/$*/build.log; exit 1; }

$(addprefix test-unit-,$(UNITS)): test-unit-%: unit-bin-%
	rm -rf $(BUILD)/unit/$*/out
	mkdir -p $(BUILD)/unit/$*/out
	if [ -f dv/unit/$*/gen.py ]; then python3 dv/unit/$*/gen.py $(BUILD)/unit/$*/out; fi
	$(BUILD)/unit/$*/obj/Vtb_$* +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	  +outdir=$(BUILD)/unit/$*/out | tee $(BUILD)/unit/$*/run.log
	grep -q "TEST PASSED" $(BUILD)/unit/$*/run.log

# The top-level tests hook in through dv/tb/top.mk, which defines test-top.
-include dv/tb/top.mk
ifneq ($(wildcard dv/tb/top.mk),)
test: test-top
endif

# FORMAT
format-check:
	@$(call need,verible-verilog-format)
	verible-verilog-format --verify --inplace $(SV_SOURCES)

# SYNTHESIS OF ONE UNIT
synth-unit:
	@test -n "$(UNIT)" || { echo "usage: make synth-unit UNIT=<module> [PERIOD=2500]" >&2; exit 1; }
	SYNTH_PARAMS="$(SYNTH_PARAMS)" syn/synth_unit.sh $(UNIT) $(PERIOD) $(BUILD)/synth/$(UNIT) \
	  $(SYNTH_BASE) $(filter-out $(SYNTH_BASE),$(wildcard rtl/$(UNIT)*.sv)) $(SYNTH_FILES)

# WHOLE-DESIGN SYNTHESIS
# Both builds run one after the other to bound memory. Each build writes its summary; the target
# prints both and fails if either misses the period.
SYNTH_KEEP := cct_ingest cct_calib cct_pileup cct_csr cct_csr_spy cct_seed cct_sweep cct_queue \
	cct_queue_frame cct_split cct_split_delay cct_props cct_jet cct_sums cct_sort_out

.PHONY: synth $(addprefix synth-,$(BUILDS))

synth:
	status=0; \
	for build in $(BUILDS); do $(MAKE) --no-print-directory synth-$$build || status=1; done; \
	for build in $(BUILDS); do cat $(BUILD)/synth/$$build/summary.txt || status=1; done; \
	exit $$status

$(addprefix synth-,$(BUILDS)): synth-%:
	syn/synth_top.sh $(TOP_$*) $(PERIOD) $(BUILD)/synth/$* rtl/$*.f $(SYNTH_KEEP)

clean:
	rm -rf $(BUILD)

# MUTANTS
# Deliberate test bugs: every row of dv/mutants/mutants.tsv is applied to a copy of the tree and
# must be caught by the unit testbench named in its row. The runner first makes sure that each
# of these tests passes on the unmodified tree, which also gives the mutants their stimulus.
.PHONY: mutants mutants-relocate
mutants:
	JOBS=$(JOBS) SEED=$(SEED) dv/mutants/run.sh

mutants-relocate:
	dv/mutants/relocate.py --write
