# Maceio-IPsec build and verification

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
TESTS ?=
UNITS ?=
PYTHON ?= python3

# Top-level tests that also run in Verilator for line coverage; every top-level run of make test gives cover points.
COVERAGE_TOP_TESTS ?= top_smoke_outbound,top_smoke_inbound

# Test generators need scapy and cryptography from the venv that .ci/run or make venv builds
VENV := $(BUILD)/venv
ifneq ($(wildcard $(VENV)/bin/python3),)
export PATH := $(abspath $(VENV))/bin:$(PATH)
endif

include tools/tools.mk

.DEFAULT_GOAL := help

.PHONY: help
help:
	@echo "make lint          Verilator -Wall and slang on every shipped build"
	@echo "make elab          synthesis lint: no latch, loop, undriven or multiply driven net"
	@echo "make test          every test of dv/*/tests.list for every seed (TESTS=a,b for a subset, SEEDS=a,b for other seeds)"
	@echo "make mutants       run the mutant table rows of UNITS=\"unit ...\""
	@echo "make mutants-ci    run the mutant rows of the units in dv/mutants.units"
	@echo "make coverage      line and branch coverage in Verilator, cover points from the make test runs (TESTS=a,b)"
	@echo "make coverage-lines, coverage-report  the Verilator half of make coverage, then the verdict"
	@echo "make formal        SymbiYosys proofs of commit order, DRR progress and buffer pages"
	@echo "make model         run the Murphi models"
	@echo "make fairness-long four two-way fairness windows (outside CI)"
	@echo "make synth         synthesize and time the full design (outside CI)"
	@echo "make synth-units   synthesize every unit top (SYNTH_TOPS=\"a b\" for a subset)"
	@echo "make pnr           lay out every block of pnr/blocks, prove each equal to its RTL, run the netlist test (outside CI)"
	@echo "make ci            lint, elab, test, mutants-ci, formal and coverage, with a table of their wall times"
	@echo "make venv          Python venv with scapy and cryptography for the test generators"

.PHONY: venv
venv:
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install --quiet --disable-pip-version-check scapy cryptography

.PHONY: lint
lint:
	scripts/lint.sh $(BUILD)/lint $(JOBS)

.PHONY: test
test:
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --build $(BUILD)/test $(if $(TESTS),--tests $(TESTS)) \
	  $(if $(SEEDS),--seeds $(SEEDS))

# Passing runs of make test under MUTANTS_BASELINE stand in for the fault-free runs
MUTANTS_BASELINE ?=

.PHONY: mutants
mutants:
	@test -n "$(UNITS)" || { echo "make mutants: give UNITS=\"unit ...\""; exit 1; }
	$(PYTHON) scripts/mutants.py run --jobs $(JOBS) --build $(BUILD)/mutants $(UNITS) \
	  $(if $(MUTANTS_BASELINE),--baseline-runs $(MUTANTS_BASELINE))

.PHONY: mutants-ci
mutants-ci:
	$(PYTHON) scripts/mutants.py run --jobs $(JOBS) --build $(BUILD)/mutants --units-file dv/mutants.units \
	  $(if $(MUTANTS_BASELINE),--baseline-runs $(MUTANTS_BASELINE))

COVERAGE = $(PYTHON) scripts/coverage.py --jobs $(JOBS) --build $(BUILD)/coverage --test-runs $(BUILD)/test \
  $(if $(TESTS),--tests $(TESTS)) $(if $(COVERAGE_TOP_TESTS),--top-in-verilator $(COVERAGE_TOP_TESTS))

.PHONY: coverage
coverage:
	$(COVERAGE)

# The two halves of make coverage, which make ci runs beside and after make test
.PHONY: coverage-lines coverage-report
coverage-lines:
	$(COVERAGE) --lines-only

coverage-report:
	$(COVERAGE) --report-only

.PHONY: formal
formal:
	scripts/formal.sh $(BUILD)/formal

.PHONY: model
model:
	@test -x model/run.sh || { echo "make model: model/run.sh is missing or not executable"; exit 1; }
	model/run.sh

# Stages side by side with a table of their wall times, and the test summary last, where CI reads it
.PHONY: ci
ci:
	@MAKE="$(MAKE)" JOBS="$(JOBS)" scripts/ci.sh $(BUILD)

# Four consecutive two-way fairness windows, too long for CI
.PHONY: fairness-long
fairness-long:
	$(PYTHON) dv/run_tests.py --jobs 1 --build $(BUILD)/long --lists dv/top/long.list
