# Silkeborg-DFE build targets

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

export TMPDIR := /tmp

BUILD := build/flow
PYTHON ?= python3

# Shipped builds
BUILDS := default one-branch
TOP_default := sdf_top
SOURCES_default := -f rtl/sdf.f
TOP_one-branch := sdf_top_one_branch
SOURCES_one-branch := -f rtl/sdf.f syn/sdf_top_one_branch.sv

LINT_WAIVERS := syn/lint.vlt
VERILATOR_FLAGS := --lint-only -Wall --quiet-stats

# A unique case keeps its default branch in this team's style, so that
# simulation flags overlapping items and synthesis still sees a full case.
SLANG_FLAGS := -Wextra -Wno-case-redundant-default -Werror --error-limit=0 -q

# Tests
# One pytest worker per core, each compiling with two jobs, because most of the
# time goes to single-threaded simulations and few builds run at once
TEST_JOBS ?= $(shell nproc)
TEST_ARGS ?=
TEST_RESULTS := $(BUILD)/test/results.xml
# Run only the test files that TEST_ARGS names, or every test under dv/tests
TEST_PATHS = $(if $(filter dv/tests/%,$(TEST_ARGS)),,dv/tests)

# Coverage, read from the instrumented simulations of make test
COVERAGE ?= 1
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_DATA := $(COVERAGE_DIR)/data

# CFR study in the float model, outside CI
CFR_STUDY_PART ?= designs

# Synthesis
SYNTH_TOP := sdf_top
# The budget gates are synthesized inside their stage, because their room tests and the stage's
# decision form one single-clock loop that crosses the gate's ports twice, and the mapping of a
# kept module does not see the time that the other side of its ports takes.
SYNTH_KEEP := sdf_ctrl sdf_branch sdf_combiner sdf_carrier sdf_cfr_stage sdf_cfr_peak_detect \
  sdf_cfr_cpg sdf_dpd_actuator sdf_dpd_term sdf_coef_bank \
  sdf_power_protect sdf_obs_sched sdf_capture sdf_align sdf_basis_accum sdf_solver sdf_lut_builder
SYNTH_JOBS ?= 4
SYNTH_DIR := $(BUILD)/synth

# Formal proofs, each with a time limit in seconds
FORMAL_PROOFS := dv/formal/sched/sdf_obs_sched.sby \
  dv/formal/alloc/sdf_cfr_alloc.sby dv/formal/alloc/sdf_cfr_alloc_cover.sby \
  dv/formal/bank/sdf_coef_bank.sby dv/formal/bank/sdf_coef_bank_cover.sby \
  dv/formal/engine/sdf_engine_capture.sby dv/formal/engine/sdf_engine_capture_cover.sby \
  dv/formal/engine/sdf_engine_record.sby dv/formal/engine/sdf_engine_record_cover.sby \
  dv/formal/engine/sdf_engine_grant.sby dv/formal/engine/sdf_engine_grant_cover.sby
FORMAL_TIMEOUT ?= 1200
FORMAL_DIR := $(BUILD)/formal

# Mutants
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_JOBS ?= $(shell nproc)
MUTANT_TIMEOUT ?= 900
MUTANT_ARGS ?=

.PHONY: help lint test coverage elab synth formal mutants builds cfr-study
.PHONY: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))
.PHONY: $(addprefix elab-,$(BUILDS))

help:
	@echo "targets: lint test coverage elab synth netlist-sim netlist-random formal mutants cfr-study pnr"
	@echo "  lint     Verilator -Wall and slang on every shipped build"
	@echo "  test     every cocotb test under dv/tests, instrumented for coverage unless COVERAGE=0"
	@echo "  coverage line, branch and cover-point coverage of rtl/ from the runs of make test"
	@echo "  elab     Yosys elaboration check of every shipped build"
	@echo "  synth    ASAP7 synthesis and static timing of the four-branch build"
	@echo "  netlist-sim  bit-true test $(NETLIST_TESTS) on the netlist of $(NETLIST_TOP)"
	@echo "  netlist-random  generic netlists of single modules against their RTL, RANDOM_CHECKS=$(RANDOM_CHECKS)"
	@echo "  formal   SymbiYosys proofs of $(FORMAL_PROOFS)"
	@echo "  mutants  mutation runs of $(MUTANT_TABLE)"
	@echo "  cfr-study  one part of the CFR study (float or bit-true model), CFR_STUDY_PART=$(CFR_STUDY_PART)"
	@echo "  pnr      OpenROAD layout of every job of syn/pnr/jobs.tsv (pnr-job JOB=<name> for one)"

# List the shipped builds for CI
builds:
	@echo $(BUILDS)

# Lint every build with both tools
lint: $(foreach build,$(BUILDS),lint-verilator-$(build) lint-slang-$(build)) lint-format
	@echo "lint: passed"

# Fail on an RTL file that differs from Verible's default format
.PHONY: lint-format
lint-format:
	@echo "lint: verible-verilog-format --verify on rtl/"
	@command -v verible-verilog-format >/dev/null || { echo "lint: FAILED, verible-verilog-format not on PATH"; exit 1; }
	@status=0; for file in $$(find rtl -name '*.sv' | sort); do \
	  verible-verilog-format --verify $$file >/dev/null 2>&1 || { echo "lint: FAILED, $$file differs from verible-verilog-format"; status=1; }; \
	done; exit $$status

$(addprefix lint-verilator-,$(BUILDS)): lint-verilator-%:
	@echo "lint: Verilator -Wall on the $* build (top $(TOP_$*))"
	verilator $(VERILATOR_FLAGS) --top-module $(TOP_$*) $(LINT_WAIVERS) $(SOURCES_$*)
	@echo "lint: Verilator on the $* build passed"

$(addprefix lint-slang-,$(BUILDS)): lint-slang-%:
	@echo "lint: slang on the $* build (top $(TOP_$*))"
	slang $(SLANG_FLAGS) --top $(TOP_$*) $(SOURCES_$*)
	@echo "lint: slang on the $* build passed"

# Run every test on fixed seeds
test:
	@mkdir -p $(dir $(TEST_RESULTS))
	@rm -rf $(COVERAGE_DATA) build/sim/times.log
	@if [ "$(COVERAGE)" = 1 ]; then echo "test: coverage data in $(COVERAGE_DATA)"; fi
	@if $(PYTHON) -c "import xdist" 2>/dev/null && [ "$(TEST_JOBS)" -gt 1 ]; then \
	  echo "test: pytest on dv/tests, $(TEST_JOBS) workers"; \
	  parallel="-n $(TEST_JOBS) --dist loadfile --no-loadscope-reorder"; \
	  export SDF_SIM_JOBS=2; \
	else \
	  echo "test: pytest on dv/tests, sequential"; \
	  parallel=""; \
	fi; \
	if [ "$(COVERAGE)" = 1 ]; then export SDF_COVERAGE=$(abspath $(COVERAGE_DATA)); fi; \
	status=0; \
	PYTHONPATH=dv $(PYTHON) -m pytest $(TEST_PATHS) $$parallel -ra -p no:cacheprovider -p common.sim \
	  --durations=15 --junitxml=$(TEST_RESULTS) $(TEST_ARGS) || status=$$?; \
	if [ $$status -eq 5 ]; then echo "test: FAILED, pytest collected no test"; fi; \
	exit $$status

# Merge the coverage data of the last make test and check the limits
coverage:
	$(PYTHON) scripts/coverage_report.py --data $(COVERAGE_DATA) --out $(COVERAGE_DIR)

# Elaborate every build in Yosys
elab: $(addprefix elab-,$(BUILDS))
	@echo "elab: passed"

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "elab: Yosys on the $* build (top $(TOP_$*)), log in $(BUILD)/elab/$*.log"
	ELAB_TOP=$(TOP_$*) ELAB_SOURCES="$(SOURCES_$*)" yosys -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl

# Synthesize and time the four-branch build, one run per kept module
synth:
	$(PYTHON) syn/synth.py --out $(SYNTH_DIR) --top $(SYNTH_TOP) --keep "$(SYNTH_KEEP)" --jobs $(SYNTH_JOBS)

# Simulate the netlist of the reduced one-branch top on a bit-true test, outside CI
NETLIST_TOP := sdf_top_reduced
NETLIST_TESTS ?= dpd_path
NETLIST_DIR := $(BUILD)/netlist
NETLIST_MEMORY ?= 8

.PHONY: netlist-sim
netlist-sim:
	$(PYTHON) syn/synth.py --out $(NETLIST_DIR)/synth --top $(NETLIST_TOP) --keep "$(SYNTH_KEEP)" --jobs $(SYNTH_JOBS) \
	  --netlists-only
	$(PYTHON) syn/netlist/netlist_sim.py --synth $(NETLIST_DIR)/synth --top $(NETLIST_TOP) --out $(NETLIST_DIR) \
	  --tests "$(NETLIST_TESTS)" --memory $(NETLIST_MEMORY)

# Run generic netlists of the modules of syn/netlist/random_lockstep.tsv
# beside their RTL on random inputs or a unit test, outside CI (RANDOM_CHECKS empty for all)
RANDOM_CHECKS ?=
RANDOM_CLOCKS ?= 4000
RANDOM_JOBS ?= 2

.PHONY: netlist-random
netlist-random:
	$(PYTHON) syn/netlist/random_lockstep.py --out $(BUILD)/random_lockstep --clocks $(RANDOM_CLOCKS) \
	  --jobs $(RANDOM_JOBS) $(RANDOM_CHECKS)

# Prove every property of each proof, and fail on anything short of a pass
formal:
	@mkdir -p $(FORMAL_DIR)
	@for proof in $(FORMAL_PROOFS); do \
	  name=$$(basename $$proof .sby); \
	  echo "formal: $$proof, limit $(FORMAL_TIMEOUT) s, run folder $(FORMAL_DIR)/$$name"; \
	  status=0; \
	  timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_DIR)/$$name $$proof 2>&1 | tee $(FORMAL_DIR)/$$name.log || status=$$?; \
	  if [ $$status -eq 124 ]; then echo "formal: $$name FAILED, no result within $(FORMAL_TIMEOUT) s"; exit 1; fi; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' $(FORMAL_DIR)/$$name/status 2>/dev/null; then \
	    echo "formal: $$name FAILED, see $(FORMAL_DIR)/$$name.log"; exit 1; \
	  fi; \
	  echo "formal: $$name proved"; \
	done
	@echo "formal: passed"

# Run the mutant table
mutants:
	$(PYTHON) scripts/mutants_run.py --table $(MUTANT_TABLE) --jobs $(MUTANT_JOBS) \
	  --timeout $(MUTANT_TIMEOUT) $(MUTANT_ARGS)

# Run one part of the CFR study in the float model
cfr-study:
	PYTHONPATH=dv $(PYTHON) dv/nr/cfr_study.py $(CFR_STUDY_PART)

# Layout
# Each job of syn/pnr/jobs.tsv is one unit or sub-module laid out alone, and
# make pnr runs up to PNR_PARALLEL of them at a time, each on PNR_CORES cores,
# while the memory that the table reserves for them fits in PNR_MEMORY GB
# (the machine's memory less 2 GB when empty).
PNR_DIR := $(BUILD)/pnr
PNR_PARALLEL ?= 2
PNR_CORES ?= $(shell echo $$(( $$(nproc) / $(PNR_PARALLEL) > 0 ? $$(nproc) / $(PNR_PARALLEL) : 1 )))
PNR_MEMORY ?=
PNR_JOBS := $(shell awk '!/^\#/ && NF {print $$1}' syn/pnr/jobs.tsv)
PNR_BLOCK_ORDER := $(shell awk -F'\t' '!/^\#/ && NF && $$5 != "-" {count = split($$5, blocks, ","); \
  for (item = 1; item <= count; item++) print "pnr-run-" $$1 ":pnr-run-" blocks[item]}' syn/pnr/jobs.tsv)

.PHONY: pnr pnr-job pnr-check $(addprefix pnr-run-,$(PNR_JOBS))

pnr:
	$(PYTHON) syn/pnr/run_queue.py --out $(PNR_DIR) --cores $(PNR_CORES) --parallel $(PNR_PARALLEL) \
	  $(if $(PNR_MEMORY),--memory $(PNR_MEMORY)) || true
	$(PYTHON) syn/pnr/check_reports.py --out $(PNR_DIR)

pnr-job:
	@test -n "$(JOB)" || { echo "pnr: set JOB to one of: $(PNR_JOBS)"; exit 1; }
	$(MAKE) --no-print-directory pnr-run-$(JOB)
	$(PYTHON) syn/pnr/check_reports.py --out $(PNR_DIR) $(JOB)

# Lay out the blocks of a job before the job
$(foreach pair,$(PNR_BLOCK_ORDER),$(eval $(subst :,: ,$(pair))))

# Lay out one job and simulate its netlist through reset
$(addprefix pnr-run-,$(PNR_JOBS)): pnr-run-%:
	@mkdir -p $(PNR_DIR)
	$(PYTHON) syn/pnr/run_job.py $* --out $(PNR_DIR) --cores $(PNR_CORES)
	$(PYTHON) syn/pnr/reset_x.py $* --out $(PNR_DIR)

# Check the reports of every job
pnr-check:
	$(PYTHON) syn/pnr/check_reports.py --out $(PNR_DIR)
