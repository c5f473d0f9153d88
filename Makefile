# Cormorant-SCL build and test entry points

SHELL := /bin/bash
PYTHON ?= python3
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
SLANG ?= slang
JOBS ?= $(shell nproc)
FORMAL_JOBS ?= $(JOBS)
TEST_ROOT ?= build/tests
COVERAGE_ROOT ?= build/coverage

# What make coverage does when a suite's Verilator data is missing or was made
# from other sources: stale runs that suite first, never fails
COVERAGE_RUN ?= stale

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk

export PYTHON VERILATOR VERILATOR_COVERAGE

TOP := cmr_top
TOP_F := rtl/top/top.f
BUILD := build

# Suites that run in make test (each has tb.f and tests.txt)
UNIT_SUITES := dv/unit/ram dv/unit/regs dv/unit/sched dv/unit/softbit dv/unit/rate dv/unit/code \
	dv/unit/sorter dv/unit/tracker dv/unit/scl dv/unit/result dv/unit/screen
TOP_SUITES := dv/top dv/top_bs dv/perf
SUITES := $(UNIT_SUITES) $(TOP_SUITES)

.PHONY: screen-thresholds screen-model bler perf-full perf-bs perf-bs-event formal formal-full all ci ci-static ci-sim release release-static release-sim lint lint-verilator lint-slang test test-full test-plan test-model test-event test-verilator coverage compare-builds elab mutants mutants-full mutants-draw clean

RUN_TESTS = $(PYTHON) scripts/run_tests.py --jobs $(JOBS) --build-root $(TEST_ROOT) $(addprefix --suite ,$(SUITES))

# make test leaves the tests of dv/release_only.txt to make test-full, and
# coverage then merges what make test ran unless COVERAGE_SET is full
COVERAGE_SET ?= test

all: lint test elab

# What continuous integration runs, in two lanes at once: the proofs beside
# the simulation steps. Coverage reads the data of the Verilator pass of make
# test and fails if it is missing or stale, and mutants reuse its vectors and
# coverage, so those three run in order. On two CPUs or fewer the lanes run
# one after the other, because there the longest proof ran past its time limit
# while it shared the CPUs with the simulations.
CI_LANES ?= $(if $(filter 1 2,$(JOBS)),1,2)

ci:
	$(MAKE) --no-print-directory -j$(CI_LANES) ci-static ci-sim

ci-static: lint elab formal

ci-sim:
	$(MAKE) --no-print-directory test
	$(MAKE) --no-print-directory coverage COVERAGE_RUN=never
	$(MAKE) --no-print-directory perf-bs-event
	$(MAKE) --no-print-directory mutants

# The release run: the same lanes with what CI leaves out
release:
	$(MAKE) --no-print-directory -j$(CI_LANES) release-static release-sim

release-static: lint elab formal-full

release-sim:
	$(MAKE) --no-print-directory test-full
	$(MAKE) --no-print-directory coverage COVERAGE_RUN=never COVERAGE_SET=full
	$(MAKE) --no-print-directory compare-builds
	$(MAKE) --no-print-directory perf-bs
	$(MAKE) --no-print-directory mutants-full

lint: lint-verilator lint-slang

# Both builds: the phone build with the defaults and the base-station build
lint-verilator:
	$(VERILATOR) --lint-only -Wall rtl/lint/waivers.vlt -f $(TOP_F) --top-module $(TOP)
	$(VERILATOR) --lint-only -Wall rtl/lint/waivers.vlt -f $(TOP_F) --top-module $(TOP) -GUCI_EN=1

lint-slang:
	$(SLANG) -q -f $(TOP_F) --top $(TOP)
	$(SLANG) -q -f $(TOP_F) --top $(TOP) -G UCI_EN=1

# The model's own tests run beside the suites, which run in both simulators
# from one generation of their vectors. make test leaves the tests of
# dv/release_only.txt to make test-full.
test test-full:
	@mkdir -p $(BUILD)
	$(PYTHON) dv/model/tests/run_all.py > $(BUILD)/test-model.log 2>&1 & model=$$!; \
	$(RUN_TESTS) --sim event --sim verilator $(if $(filter test,$@),--skip-release-only); suites=$$?; \
	wait $$model; status=$$?; \
	echo "Model tests ($(BUILD)/test-model.log):"; cat $(BUILD)/test-model.log; \
	[ $$suites -eq 0 ] && [ $$status -eq 0 ]

# What make test would run and leave out, with the CPU seconds of the last run
test-plan:
	$(RUN_TESTS) --sim event --sim verilator --skip-release-only --dry-run

test-model:
	$(PYTHON) dv/model/tests/run_all.py

test-event:
	$(RUN_TESTS) --sim event

test-verilator:
	$(RUN_TESTS) --sim verilator

# Line, branch and cover-point coverage of every suite, merged
coverage:
	$(PYTHON) scripts/coverage.py --jobs $(JOBS) --build-root $(TEST_ROOT) --out $(COVERAGE_ROOT) \
		--run $(COVERAGE_RUN) $(if $(filter full,$(COVERAGE_SET)),,--skip-release-only) \
		$(addprefix --suite ,$(SUITES))

# The records of the phone cases on the base-station build against the phone
# build's, in both simulators, after make test-full
compare-builds:
	$(PYTHON) scripts/compare_builds.py --build-root $(TEST_ROOT) --sim event
	$(PYTHON) scripts/compare_builds.py --build-root $(TEST_ROOT) --sim verilator

# Error-rate run: every point's 5,000 realizations through the instance against
# its floating-point baseline. BLER_ONLY picks parts (dci, pbch, dci16, uci).
BLER_ONLY ?=

bler:
	$(PYTHON) dv/bler/run_bler.py --sim event --jobs $(JOBS) $(addprefix --only ,$(BLER_ONLY))

# UCI targets of the base-station build in both simulators, and in the event
# simulator only as CI runs them (perf-bs-event). Not in make test, because
# the suite adds a Verilator build of the whole instance.
perf-bs perf-bs-event:
	$(PYTHON) scripts/run_tests.py --jobs $(JOBS) --build-root $(TEST_ROOT) --sim event \
		$(if $(filter perf-bs,$@),--sim verilator) --suite dv/perf_bs

# Reconfiguration stress at full length, 200 commits and 20 aborts in each build
perf-full:
	$(PYTHON) scripts/run_tests.py --sim event --jobs $(JOBS) --timeout 7200 --suite dv/perf/reconfig_full --suite dv/perf_bs/reconfig_full_bs

elab:
	mkdir -p $(BUILD)/elab
	$(ELAB_CMD) -f $(TOP_F)
	$(ELAB_CMD) $(call ELAB_PARAM,UCI_EN=1) -f $(TOP_F)

# Formal proofs: every task of every formal/*.sby must end in PASS
# Each task gets 40 minutes of wall time, about eight times the longest task
# on two busy CPUs
FORMAL_TIMEOUT ?= 2400

# make formal leaves the tasks of formal/release_only.txt to make formal-full
formal:
	$(PYTHON) formal/run_formal.py --jobs $(FORMAL_JOBS) --timeout $(FORMAL_TIMEOUT) --skip-release-only

formal-full:
	$(PYTHON) formal/run_formal.py --jobs $(FORMAL_JOBS) --timeout $(FORMAL_TIMEOUT)

# Every row of the mutant table, failing on a survivor or on more than two waived rows.
# make mutants leaves the tests of waived rows, and of rows whose proof passes,
# to make mutants-full.
mutants:
	$(PYTHON) scripts/mutants.py run --all --ci --jobs $(JOBS) --build-root $(TEST_ROOT)

mutants-full:
	$(PYTHON) scripts/mutants.py run --all --jobs $(JOBS) --build-root $(TEST_ROOT)

mutants-draw:
	$(PYTHON) scripts/mutants.py draw

# The SC pre-screen on the model: the default thresholds by their rule, then
# the noise-only rejection and the screen-on error-rate points
screen-thresholds:
	$(PYTHON) dv/model/screen_thresholds.py thresholds --processes $(JOBS)

screen-model:
	$(PYTHON) dv/model/screen_thresholds.py noise --processes $(JOBS); noise=$$?; \
	$(PYTHON) dv/model/screen_thresholds.py bler --processes $(JOBS) && [ $$noise -eq 0 ]

clean:
	rm -rf $(BUILD)
