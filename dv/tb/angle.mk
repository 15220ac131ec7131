# Top-level cases of anm_angle

ANGLE_CASE_DIR := dv/tests/cases/angle
ANGLE_RELEASE_DIR := $(ANGLE_CASE_DIR)/release
ANGLE_TB_F := dv/tb/angle_tb.f
ANGLE_GEN := dv/model/gen_angle_case.py
ANGLE_CASES := $(BUILD_DIR)/angle-cases
ANGLE_OUT := $(BUILD_DIR)/angle-top
ANGLE_SIM_LIST := dv/tests/angle_sim_ci.tsv
ANGLE_SEED ?= 1

ANGLE_RANDOM_CI := $(addprefix rnd_angle_,1 2 3)
ANGLE_RANDOM_LONG := $(addprefix rnd_angle_,$(shell seq 101 140))
ANGLE_CASE_NAMES := $(sort $(basename $(notdir $(wildcard $(ANGLE_CASE_DIR)/*.json)))) \
  $(ANGLE_RANDOM_CI)
ANGLE_RELEASE_NAMES := $(sort $(basename $(notdir $(wildcard $(ANGLE_RELEASE_DIR)/*.json))))
ANGLE_SIM_NAMES := $(shell $(PYTHON) $(ANGLE_GEN) --sim-list $(ANGLE_SIM_LIST) \
  --cases $(ANGLE_CASE_DIR) --names 2>/dev/null)
ANGLE_MODEL_DEPS := $(wildcard dv/model/*.py)

TOP_TESTS += test-angle-top test-chain

.PHONY: test-angle-top test-angle-top-all angle-sim-list-check test-angle-throughput-full \
  test-angle-release random-angle-long test-chain coverage-angle

angle-sim-list-check:
	@$(PYTHON) $(ANGLE_GEN) --sim-list $(ANGLE_SIM_LIST) --cases $(ANGLE_CASE_DIR)

# Generation: a failure is recorded and fails every run of the case

$(ANGLE_CASES)/%/generated: $(ANGLE_CASE_DIR)/%.json $(ANGLE_MODEL_DEPS)
	@rm -rf $(@D)
	@mkdir -p $(@D)/case
	@if $(PYTHON) $(ANGLE_GEN) $< $(@D)/case > $(@D)/gen.log 2>&1; \
	  then echo pass > $@; else echo fail > $@; fi

# The shorter stem makes make take this rule ahead of the one for case files
$(ANGLE_CASES)/rnd_angle_%/generated: $(ANGLE_MODEL_DEPS)
	@rm -rf $(@D)
	@mkdir -p $(@D)/case
	@if $(PYTHON) $(ANGLE_GEN) --random $* $(@D)/case > $(@D)/gen.log 2>&1; \
	  then echo pass > $@; else echo fail > $@; fi

$(ANGLE_CASES)/release-%/generated: $(ANGLE_RELEASE_DIR)/%.json $(ANGLE_MODEL_DEPS)
	@rm -rf $(@D)
	@mkdir -p $(@D)/case
	@if $(PYTHON) $(ANGLE_GEN) $< $(@D)/case > $(@D)/gen.log 2>&1; \
	  then echo pass > $@; else echo fail > $@; fi

.PRECIOUS: $(ANGLE_CASES)/%/generated $(ANGLE_CASES)/rnd_angle_%/generated \
  $(ANGLE_CASES)/release-%/generated

# $(call angle_case,CASE,OUTDIR,COMMAND): run a generated case and record the result
define angle_case
	@rm -rf $(2)
	@mkdir -p $(2)
	@cp $(ANGLE_CASES)/$(1)/gen.log $(2)/gen.log
	@start=$$(date +%s); \
	if grep -qx pass $(ANGLE_CASES)/$(1)/generated && $(3) > $(2)/sim.log 2>&1; \
	  then echo pass > $(2)/result; else echo fail > $(2)/result; fi; \
	echo $$(($$(date +%s) - start)) > $(2)/seconds
	@echo "angle $(notdir $(2)): $$(cat $(2)/result)"
endef

# Verilator: one build, every case from a random start state with coverage

ANGLE_VLT_DIR := $(BUILD_DIR)/angle-verilator
ANGLE_VLT_BIN := $(ANGLE_VLT_DIR)/obj/Vtb_anm_angle
ANGLE_VLT_RUNS := $(ANGLE_VLT_DIR)/runs
ANGLE_TB_DEPS := $(wildcard dv/tb/anm_*.sv dv/tb/tb_anm_angle.sv $(ANGLE_TB_F))

$(ANGLE_VLT_BIN): $(VLT_DEPS) $(ANGLE_TB_DEPS)
	$(call vlt_build,$(ANGLE_TB_F),tb_anm_angle,$(ANGLE_VLT_DIR)/obj,Vtb_anm_angle,$(VLT_TOP_OPT))

$(ANGLE_VLT_RUNS)/%/result: $(ANGLE_VLT_BIN) $(ANGLE_CASES)/%/generated
	$(call angle_case,$*,$(ANGLE_VLT_RUNS)/$*,$(ANGLE_VLT_BIN) +case=$(ANGLE_CASES)/$*/case \
	  +verilator+seed+$(ANGLE_SEED) $(VLT_RUN_FLAGS) \
	  +verilator+coverage+file+$(ANGLE_VLT_RUNS)/$*/coverage.dat)

.PRECIOUS: $(ANGLE_VLT_RUNS)/%/result

# The longest cases start first
ANGLE_LONG_CASES := throughput_ci count_4096 grid_128x8 meet_queued_banks
angle_case_order = $(filter $(ANGLE_LONG_CASES),$(1)) $(filter-out $(ANGLE_LONG_CASES),$(1))

# The simulator, from X. make test runs the cases of angle_sim_ci.tsv here
# and every case and CI seed under Verilator.

angle-top-%: $(ANGLE_CASES)/%/generated
	$(call angle_case,$*,$(ANGLE_OUT)/$*,$(call sim_run,$(ANGLE_TB_F),tb_anm_angle,$(ANGLE_SEED),+case=$(ANGLE_CASES)/$*/case))

test-angle-top: angle-sim-list-check \
  $$(addprefix $(ANGLE_VLT_RUNS)/,$$(addsuffix /result,$$(call angle_case_order,$$(ANGLE_CASE_NAMES)))) \
  $$(addprefix angle-top-,$$(ANGLE_SIM_NAMES))
	@echo "Verilator, from a random start state:"
	@$(PYTHON) dv/scripts/summarize.py --runs $(ANGLE_VLT_RUNS) $(ANGLE_CASE_NAMES) > $(ANGLE_VLT_DIR)/summary.txt || true
	@cat $(ANGLE_VLT_DIR)/summary.txt
	@echo "The simulator, from X:"
	@$(PYTHON) dv/scripts/summarize.py --runs $(ANGLE_OUT) $(ANGLE_SIM_NAMES)
	@tail -1 $(ANGLE_VLT_DIR)/summary.txt | grep -q " 0 failed"

# Every case in the simulator too (release)
test-angle-top-all: $$(addprefix angle-top-,$$(ANGLE_CASE_NAMES))
	@$(PYTHON) dv/scripts/summarize.py --runs $(ANGLE_OUT) $(ANGLE_CASE_NAMES)

# Release: the long cases, the full throughput and the long random list, all
# under the Verilator build

ANGLE_THROUGHPUT_FULL := throughput_1look throughput_2look throughput_4look

release-angle-%: $(ANGLE_VLT_BIN) $(ANGLE_CASES)/release-%/generated
	$(call angle_case,release-$*,$(ANGLE_VLT_RUNS)/release-$*,$(ANGLE_VLT_BIN) \
	  +case=$(ANGLE_CASES)/release-$*/case +verilator+seed+$(ANGLE_SEED) $(VLT_RUN_FLAGS) \
	  +verilator+coverage+file+$(ANGLE_VLT_RUNS)/release-$*/coverage.dat)

test-angle-throughput-full: $(addprefix release-angle-,$(ANGLE_THROUGHPUT_FULL))
	@grep -h "^CYCLES" $(addsuffix /sim.log,$(addprefix $(ANGLE_VLT_RUNS)/release-,$(ANGLE_THROUGHPUT_FULL))) || true
	@$(PYTHON) dv/scripts/summarize.py --runs $(ANGLE_VLT_RUNS) $(addprefix release-,$(ANGLE_THROUGHPUT_FULL))

test-angle-release: $(addprefix release-angle-,$(ANGLE_RELEASE_NAMES))
	@$(PYTHON) dv/scripts/summarize.py --runs $(ANGLE_VLT_RUNS) $(addprefix release-,$(ANGLE_RELEASE_NAMES))

random-angle-long: $$(addprefix $(ANGLE_VLT_RUNS)/,$$(addsuffix /result,$$(ANGLE_RANDOM_LONG)))
	@$(PYTHON) dv/scripts/summarize.py --runs $(ANGLE_VLT_RUNS) $(ANGLE_RANDOM_LONG)

# Coverage of the angle runs of make test, per angle unit

ANGLE_COVERAGE_DIR := $(BUILD_DIR)/coverage-angle
ANGLE_RTL_F := rtl/anm_angle.f
ANGLE_COVERAGE_RUNS = $(addprefix $(ANGLE_VLT_RUNS)/,$(ANGLE_CASE_NAMES))

coverage-angle: $$(addsuffix /result,$$(ANGLE_COVERAGE_RUNS))
	@$(PYTHON) dv/scripts/coverage_report.py --runs $(ANGLE_COVERAGE_RUNS) \
	  --known-issues dv/tests/known_issues.tsv --merged $(ANGLE_COVERAGE_DIR)/merged.dat \
	  --units dv/coverage/angle_units.tsv --file-list $(ANGLE_RTL_F) \
	  --exclusions dv/coverage/angle_exclusions.txt --target $(COVERAGE_TARGET) \
	  --cover-files dv/tb/tb_anm_angle.sv --out $(ANGLE_COVERAGE_DIR)/report.txt

# Chained cases: one scene through anm_cfar and then anm_angle in one
# testbench (tb_anm_chain) on one memory image, under Verilator at the CFAR
# block's reduced sizes

CHAIN_CASE_DIR := dv/tests/cases/chain
CHAIN_TB_F := dv/tb/chain_tb.f
CHAIN_GEN := dv/model/gen_chain_case.py
CHAIN_CASE_NAMES := $(sort $(basename $(notdir $(wildcard $(CHAIN_CASE_DIR)/*.json))))
CHAIN_DIR := $(BUILD_DIR)/angle-chain
CHAIN_BIN := $(CHAIN_DIR)/obj/Vtb_anm_chain

$(CHAIN_BIN): $(VLT_DEPS) $(ANGLE_TB_DEPS) dv/tb/tb_anm_chain.sv $(CHAIN_TB_F)
	$(call vlt_build,$(CHAIN_TB_F),tb_anm_chain,$(CHAIN_DIR)/obj,Vtb_anm_chain,$(VLT_TOP_OPT))

$(ANGLE_CASES)/chain-%/generated: $(CHAIN_CASE_DIR)/%.json $(ANGLE_MODEL_DEPS)
	@rm -rf $(@D)
	@mkdir -p $(@D)/case
	@if $(PYTHON) $(CHAIN_GEN) $< $(@D)/case > $(@D)/gen.log 2>&1; \
	  then echo pass > $@; else echo fail > $@; fi

.PRECIOUS: $(ANGLE_CASES)/chain-%/generated $(CHAIN_DIR)/runs/%/result

$(CHAIN_DIR)/runs/%/result: $(CHAIN_BIN) $(ANGLE_CASES)/chain-%/generated
	$(call angle_case,chain-$*,$(CHAIN_DIR)/runs/$*,$(CHAIN_BIN) +case=$(ANGLE_CASES)/chain-$*/case \
	  +verilator+seed+$(ANGLE_SEED) $(VLT_RUN_FLAGS) \
	  +verilator+coverage+file+$(CHAIN_DIR)/runs/$*/coverage.dat)

test-chain: $$(addprefix $(CHAIN_DIR)/runs/,$$(addsuffix /result,$$(CHAIN_CASE_NAMES)))
	@$(PYTHON) dv/scripts/summarize.py --runs $(CHAIN_DIR)/runs $(CHAIN_CASE_NAMES)
