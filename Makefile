# Cormorant-SCL build and test entry points

SHELL := /bin/bash
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
JOBS ?= $(shell nproc)
FORMAL_JOBS ?= 2
TEST_ROOT ?= build/tests

include tools/tools.mk
include tools/synth.mk

export PYTHON

TOP := cmr_top
TOP_F := rtl/top/top.f
BUILD := build

# Suites that run in make test (each has tb.f and tests.txt)
UNIT_SUITES := dv/unit/ram dv/unit/regs dv/unit/sched dv/unit/softbit dv/unit/rate dv/unit/code \
	dv/unit/sorter dv/unit/tracker dv/unit/scl dv/unit/result
TOP_SUITES := dv/top dv/perf
SUITES := $(UNIT_SUITES) $(TOP_SUITES)

# Units whose mutants run in make mutants
MUTANT_UNITS := regs sched softbit rate code result sorter tracker scl

.PHONY: bler perf-full formal all ci lint lint-verilator lint-slang test test-model test-event test-verilator elab mutants mutants-draw clean

all: lint test elab

# What continuous integration runs
ci: lint test elab mutants formal

lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall rtl/lint/waivers.vlt -f $(TOP_F) --top-module $(TOP)

lint-slang:
	$(SLANG) -q -f $(TOP_F) --top $(TOP)

test: test-model test-event test-verilator

test-model:
	$(PYTHON) dv/model/tests/run_all.py

test-event:
	$(PYTHON) scripts/run_tests.py --sim event --jobs $(JOBS) --build-root $(TEST_ROOT) $(addprefix --suite ,$(SUITES))

test-verilator:
	VERILATOR=$(VERILATOR) $(PYTHON) scripts/run_tests.py --sim verilator --jobs $(JOBS) --build-root $(TEST_ROOT) $(addprefix --suite ,$(SUITES))

# Error-rate run: 2 x 5,000 realizations through the instance against the floating-point baseline
bler:
	$(PYTHON) dv/bler/run_bler.py --sim event --jobs $(JOBS)

# Reconfiguration stress at full length: 200 commits and 20 aborts
perf-full:
	$(PYTHON) scripts/run_tests.py --sim event --jobs $(JOBS) --timeout 7200 --suite dv/perf/reconfig_full

elab:
	mkdir -p $(BUILD)/elab
	$(ELAB_CMD) -f $(TOP_F)

# Formal proofs: every task of every formal/*.sby must end in PASS
formal:
	$(PYTHON) formal/run_formal.py --jobs $(FORMAL_JOBS)

mutants:
	$(PYTHON) scripts/mutants.py run $(addprefix --unit ,$(MUTANT_UNITS))

mutants-draw:
	$(PYTHON) scripts/mutants.py draw

clean:
	rm -rf $(BUILD)
