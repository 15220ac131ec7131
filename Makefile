# Anemone-CFAR build, lint and test

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
.SECONDEXPANSION:

BUILD_DIR ?= build
PYTHON ?= python3
RESULTS := $(BUILD_DIR)/results

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include tools/gate.mk

RTL_F := rtl/anm_cfar.f
MODELS_F := dv/models/models.f
CHECKERS_F := rtl/checkers.f
ANGLE_F := rtl/anm_angle.f
ANGLE_CHECKERS_F := rtl/angle_checkers.f
MACRO_MODELS := $(shell cat $(MODELS_F))

# Fragments add their targets to these lists
UNIT_TESTS :=
FULL_UNIT_TESTS :=
TOP_TESTS :=
FORMAL_JOBS :=
MODEL_TESTS :=
VLT_UNITS :=
-include $(wildcard dv/units/*/unit.mk)
-include $(wildcard dv/formal/*/formal.mk)
-include $(wildcard dv/tb/tb.mk)
-include $(wildcard dv/tb/angle.mk)
-include $(wildcard dv/model/model.mk)
-include $(wildcard dv/mutants/mutants.mk)

# Reduced build used by proofs and fast top-level runs
SMALL_PARAMS := -GMAX_RANGE=64 -GMAX_DOPPLER=16

.PHONY: help
help:
	@echo "make lint      Verilator -Wall and slang on the shipped builds"
	@echo "make test      unit, model and top-level tests, as CI runs them"
	@echo "make test-full the same with every top-level case also in the simulator (release)"
	@echo "make coverage  line, branch and cover-point figures of the test runs"
	@echo "make coverage-angle  the same for the angle block's runs alone"
	@echo "make elab      synthesis read of the whole design (latches, loops, drivers)"
	@echo "make formal    SymbiYosys proofs"
	@echo "make pnr       layout and equivalence of every unit, timing of the assembled blocks, full-size synthesis, gate-level runs"
	@echo "make gate      one top-level case on the synthesized netlist"
	@echo "make random-long  the long constrained-random regression (release)"
	@echo "make test-full-frame  full-size frames of the shipped build, with and without blanking (release)"
	@echo "make test-angle-throughput-full  the angle block's throughput over 4,096 records (release)"
	@echo "make random-angle-long  the long random regression of angle jobs (release)"
	@echo "make pnr-angle  layout of the angle block's units, its assembled timing and its synthesis"
	@echo "make mutants   planted-fault runs"
	@echo "make hold-faults  each hold assertion against a copy with its enable removed (release)"
	@echo "make ci        what CI runs, with a summary of the steps"

# Lint

.PHONY: lint lint-verilator lint-slang lint-checkers
lint: lint-verilator lint-slang lint-checkers

lint-verilator:
	verilator --lint-only -Wall -f $(RTL_F) $(MACRO_MODELS) --top-module anm_cfar
	verilator --lint-only -Wall -f $(RTL_F) $(MACRO_MODELS) --top-module anm_cfar $(SMALL_PARAMS)
	verilator --lint-only -Wall -f $(ANGLE_F) $(MACRO_MODELS) --top-module anm_angle

lint-slang:
	slang -q -f $(RTL_F) $(MACRO_MODELS) --top anm_cfar
	slang -q -f $(RTL_F) $(MACRO_MODELS) --top anm_cfar $(SMALL_PARAMS)
	slang -q -f $(ANGLE_F) $(MACRO_MODELS) --top anm_angle

# Checkers are linted with the design they bind to
lint-checkers:
	verilator --lint-only -Wall -Wno-UNUSEDSIGNAL -f $(RTL_F) -f $(CHECKERS_F) $(MACRO_MODELS) --top-module anm_cfar
	slang -q -f $(RTL_F) -f $(CHECKERS_F) $(MACRO_MODELS) --top anm_cfar
	verilator --lint-only -Wall -Wno-UNUSEDSIGNAL -f $(ANGLE_F) -f $(ANGLE_CHECKERS_F) $(MACRO_MODELS) --top-module anm_angle
	slang -q -f $(ANGLE_F) -f $(ANGLE_CHECKERS_F) $(MACRO_MODELS) --top anm_angle

# Synthesis read

.PHONY: elab
elab:
	$(call elab_run,anm_cfar,$(RTL_F),$(MACRO_MODELS))
	$(call elab_run,anm_angle,$(ANGLE_F),$(MACRO_MODELS))

# Tests: every test target runs even when an earlier one fails, and the
# summary line counts them

# The top-level targets go first so that the long Verilator build of the
# top-level testbench starts at once and overlaps the shorter targets.
# make test-full also runs every top-level case in the simulator from X and
# every unit testbench under Verilator.
TEST_TARGETS := $(TOP_TESTS) $(UNIT_TESTS) $(MODEL_TESTS)
FULL_TEST_TARGETS := $(patsubst test-top,$(FULL_TOP_TESTS),$(TEST_TARGETS)) $(FULL_UNIT_TESTS)

# Generated cases and Verilator runs are file targets, so they are cleared
# here to run again
define run_tests
	@rm -rf $(RESULTS) $(TOP_CASES) $(VLT_TOP_RUNS) $(VLT_UNIT_RUNS) $(ANGLE_CASES) \
	  $(ANGLE_VLT_RUNS) $(CHAIN_DIR)/runs
	@mkdir -p $(RESULTS)
	@$(MAKE) --no-print-directory -k top-generate || true
	@$(MAKE) --no-print-directory -k $(addprefix $(RESULTS)/,$(addsuffix .status,$(1))) || true
	@$(PYTHON) dv/scripts/summarize.py --targets $(RESULTS) $(1)
endef

.PHONY: test test-full
test:
	$(call run_tests,$(TEST_TARGETS))

test-full:
	$(call run_tests,$(FULL_TEST_TARGETS))

$(RESULTS)/%.status:
	@mkdir -p $(RESULTS)
	@echo "running $*"
	@TIMEFORMAT="%R s wall, %U s user, %S s system"; \
	if ( time $(MAKE) --no-print-directory $* > $(RESULTS)/$*.log 2>&1 ) 2> $(RESULTS)/$*.time; \
	then echo pass > $@; else echo fail > $@; fi

# Coverage of the top-level Verilator runs of make test, which it runs where
# they are missing or out of date

COVERAGE_DIR := $(BUILD_DIR)/coverage
COVERAGE_TARGET ?= 90

.PHONY: coverage coverage-cfar
coverage:
	@status=0; \
	$(MAKE) --no-print-directory coverage-cfar || status=1; \
	$(MAKE) --no-print-directory coverage-angle || status=1; \
	exit $$status

coverage-cfar: $$(addsuffix /result,$$(COVERAGE_RUNS))
	@$(PYTHON) dv/scripts/coverage_report.py --runs $(COVERAGE_RUNS) \
	  --known-issues dv/tests/known_issues.tsv --merged $(COVERAGE_DIR)/merged.dat \
	  --units dv/coverage/units.tsv --file-list $(RTL_F) \
	  --exclusions dv/coverage/exclusions.txt --target $(COVERAGE_TARGET) \
	  --out $(COVERAGE_DIR)/report.txt

.PHONY: formal
formal: $(FORMAL_JOBS)
	@test -n "$(FORMAL_JOBS)" || { echo "no proofs found"; exit 1; }

# CI steps in order, each to the end; a step listed in the known issues does
# not fail the summary
CI_STEPS := lint elab test coverage formal mutants-ci
CI_DIR := $(BUILD_DIR)/ci

.PHONY: ci
ci:
	@rm -rf $(CI_DIR)
	@mkdir -p $(CI_DIR)
	@TIMEFORMAT="%R s wall, %U s user, %S s system"; \
	for step in $(CI_STEPS); do \
	  echo "ci step $$step"; \
	  if ( time $(MAKE) --no-print-directory $$step > $(CI_DIR)/$$step.log 2>&1 ) 2> $(CI_DIR)/$$step.time; \
	  then echo pass > $(CI_DIR)/$$step.status; else echo fail > $(CI_DIR)/$$step.status; fi; \
	  echo "ci step $$step: $$(cat $(CI_DIR)/$$step.status), $$(tail -1 $(CI_DIR)/$$step.time)"; \
	done
	@$(PYTHON) dv/scripts/summarize.py --targets $(CI_DIR) $(CI_STEPS)

.PHONY: clean
clean:
	rm -rf $(BUILD_DIR)
