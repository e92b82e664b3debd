SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
export TMPDIR := /tmp

BUILD := build
BUILDS := large small
TOP_large := cct_top_large
TOP_small := cct_top_small

# Unit testbench folders under dv/unit, each run by test-unit-<name>
UNITS := cluster front ingest jet queue sort_out sums sweep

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

.PHONY: help lint elab test test-units check-unit-list format-check synth-unit clean tables check-tables
.PHONY: $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) $(addprefix test-unit-,$(UNITS))
.PHONY: $(addprefix unit-bin-,$(UNITS))

help:
	@echo "targets: lint elab test mutants formal coverage synth synth-unit UNIT=<module> [PERIOD=2500] tables format-check clean"

# GENERATED TABLES
tables:
	python3 rtl/gen/trig_table.py >rtl/cct_sums_trig.sv.new
	mv rtl/cct_sums_trig.sv.new rtl/cct_sums_trig.sv

check-tables:
	python3 rtl/gen/trig_table.py | cmp - rtl/cct_sums_trig.sv \
	  || { echo "rtl/cct_sums_trig.sv differs from its generator, run make tables" >&2; exit 1; }

# LINT
lint: check-tables $(addprefix lint-,$(BUILDS))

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
UNIT_FLAGS := --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique

# The units with the longest builds go first, so that none of them is left running alone at the
# end of make test
UNIT_HEAVY := sweep cluster front queue
test-units: check-unit-list \
  $(addprefix test-unit-,$(filter $(UNITS),$(UNIT_HEAVY)) $(filter-out $(UNIT_HEAVY),$(UNITS)))

check-unit-list:
	@for dir in dv/unit/*/; do \
	  name=$$(basename $$dir); \
	  [[ " $(UNITS) " == *" $$name "* ]] || { echo "dv/unit/$$name is not in UNITS" >&2; exit 1; }; \
	done

# The mutant runner builds its copies with unit-bin-<name>, which takes the flags of the unit
# tests without the coverage counters. UNIT_OPT sets the C++ optimization; the mutant runner
# lowers it because its copies are built once and run briefly. A copy differs from the tree in
# one line, so its model is compiled in eight groups and ccache reuses every group that did not
# change. With one job Verilator would make a single group, compiled in full for every copy.
UNIT_OPT ?=
UNIT_GROUPS ?= 8
$(addprefix unit-bin-,$(UNITS)): unit-bin-%:
	@$(call need,verilator)
	@test -f dv/unit/$*/files.f || { echo "dv/unit/$*/files.f missing" >&2; exit 1; }
	mkdir -p $(BUILD)/unit/$*
	verilator $(UNIT_FLAGS) \
	  -f dv/unit/$*/files.f --top-module tb_$* -Mdir $(BUILD)/unit/$*/obj -j $(JOBS) $(SPLIT) \
	  --output-groups $(UNIT_GROUPS) \
	  $(if $(UNIT_OPT),-MAKEFLAGS "OPT_FAST=$(UNIT_OPT) OPT_SLOW=$(UNIT_OPT) OPT_GLOBAL=$(UNIT_OPT)") \
	  >$(BUILD)/unit/$*/build.log 2>&1 || { tail -n 40 $(BUILD)/unit/$*/build.log; exit 1; }

# The unit tests run on builds with coverage counters, so that make coverage reuses their data
# files instead of building and running every unit again. Data files go to a folder per seed,
# and a run that fails leaves none. The runs are short, so TEST_OPT keeps the C++ compile cheap.
# The code that runs once at start-up stays at Verilator's default of no optimization.
TEST_OPT ?= -O1
COV_FLAGS := --coverage-line --coverage-user
COV_DIR ?= $(BUILD)/coverage
COV_DATA := $(COV_DIR)/data/seed$(SEED)
UNIT_DEPENDS := $(wildcard rtl/*.sv) $(wildcard dv/unit/*/*) Makefile

define UNIT_TEST
@$(call need,verilator)
@test -f dv/unit/$*/files.f || { echo "dv/unit/$*/files.f missing" >&2; exit 1; }
rm -rf $(BUILD)/unit/$*/out $(BUILD)/unit/$*/run.log $(COV_DATA)/unit_$*.dat
mkdir -p $(BUILD)/unit/$*/out $(COV_DIR)/unit/$* $(COV_DATA)
verilator $(UNIT_FLAGS) $(COV_FLAGS) \
  -f dv/unit/$*/files.f --top-module tb_$* -Mdir $(COV_DIR)/unit/$*/obj -j $(JOBS) $(SPLIT) \
  -MAKEFLAGS "OPT_FAST=$(TEST_OPT) OPT_GLOBAL=$(TEST_OPT)" \
  >$(COV_DIR)/unit/$*/build.log 2>&1 || { tail -n 40 $(COV_DIR)/unit/$*/build.log; exit 1; }
if [ -f dv/unit/$*/gen.py ]; then python3 dv/unit/$*/gen.py $(BUILD)/unit/$*/out; fi
$(COV_DIR)/unit/$*/obj/Vtb_$* +verilator+rand+reset+2 +verilator+seed+$(SEED) \
  +outdir=$(BUILD)/unit/$*/out +verilator+coverage+file+$(COV_DATA)/unit_$*.dat \
  | tee $(BUILD)/unit/$*/run.log || { rm -f $(COV_DATA)/unit_$*.dat; exit 1; }
grep -q "TEST PASSED" $(BUILD)/unit/$*/run.log || { rm -f $(COV_DATA)/unit_$*.dat; exit 1; }
@test -s $(COV_DATA)/unit_$*.dat \
  || { echo "unit $* left no coverage data file $(COV_DATA)/unit_$*.dat" >&2; exit 1; }
endef

$(addprefix test-unit-,$(UNITS)): test-unit-%: check-unit-list
	$(UNIT_TEST)

# The top-level tests hook in through dv/tb/top.mk, which defines test-top. It comes first in
# test, because its builds are the longest.
-include dv/tb/top.mk
ifneq ($(wildcard dv/tb/top.mk),)
test: test-top
endif
test: test-units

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
SYNTH_KEEP := cct_ingest cct_calib cct_pileup cct_csr_spy cct_seed cct_sweep cct_queue \
	cct_queue_engine cct_queue_readout \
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

# FORMAL
# Each proof in dv/formal must end in PASS. A failed, undecided, timed-out or broken proof fails
# the target. Proofs run one after another, each on two solver processes.
FORMAL_PROOFS := $(basename $(notdir $(wildcard dv/formal/*.sby)))

.PHONY: formal
formal:
	@$(call need,sby)
	@$(call need,yosys-smtbmc)
	@$(call need,yices-smt2)
	@$(call need,bitwuzla)
	@test -n "$(FORMAL_PROOFS)" || { echo "no proofs in dv/formal" >&2; exit 1; }
	rm -rf $(BUILD)/formal
	mkdir -p $(BUILD)/formal
	@failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  depth=$$(sed -n 's/^depth *//p' dv/formal/$$proof.sby); \
	  (cd dv/formal && sby -f -d ../../$(BUILD)/formal/$$proof $$proof.sby) \
	    >$(BUILD)/formal/$$proof.log 2>&1 || true; \
	  result=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $(BUILD)/formal/$$proof.log | tail -n 1); \
	  time=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' $(BUILD)/formal/$$proof.log | tail -n 1); \
	  echo "formal $$proof: $${result:-ERROR}, k-induction of depth $${depth:-?}, $${time:-?} s"; \
	  [[ "$$result" == PASS ]] || failed=1; \
	done; \
	exit $$failed

# MUTANTS
# Deliberate test bugs: every row of dv/mutants/mutants.tsv is applied to a copy of the tree and
# must be caught by the unit testbench named in its row. The runner first makes sure that each
# of these tests passes on the unmodified tree, which also gives the mutants their stimulus.
.PHONY: mutants mutants-relocate
mutants:
	JOBS=$(JOBS) SEED=$(SEED) dv/mutants/run.sh

mutants-relocate:
	dv/mutants/relocate.py --write


# COVERAGE
# The data files come from the unit tests and the top-level CI cases of make test (dv/tb/top.mk),
# which run on instrumented builds. A data file that is missing or older than its sources is made
# again by running its test. When make test is a goal of the same call, coverage waits for its
# runs instead of starting its own. The report fails below 90 % of lines or branches, on a cover
# point never hit, and on a data file missing or unreadable.
COV_MIN ?= 90
COV_UNIT_DATA := $(foreach unit,$(UNITS),$(COV_DATA)/unit_$(unit).dat)

.PHONY: coverage coverage-units coverage-report

coverage: coverage-report

$(COV_DATA)/unit_%.dat: $(UNIT_DEPENDS) | check-unit-list
	$(UNIT_TEST)

COV_UNIT_GOAL = $(if $(filter test test-units test-unit-$(1),$(MAKECMDGOALS)),test-unit-$(1),$(2))

coverage-units: $(foreach unit,$(UNITS),$(call COV_UNIT_GOAL,$(unit),$(COV_DATA)/unit_$(unit).dat))

coverage-report: coverage-top coverage-units
	@$(call need,verilator_coverage)
	verilator_coverage -write $(COV_DIR)/merged.dat $(COV_UNIT_DATA) $(COV_TOP_DATA)
	rm -rf $(COV_DIR)/annotated
	verilator_coverage --annotate $(COV_DIR)/annotated $(COV_DIR)/merged.dat >/dev/null
	python3 dv/coverage/report.py --min $(COV_MIN) --exclusions dv/coverage/exclusions.txt \
	  --uncovered $(COV_DIR)/uncovered.txt \
	  $(COV_DIR)/merged.dat | tee $(COV_DIR)/report.txt
