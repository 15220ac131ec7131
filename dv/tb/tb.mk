# Top-level cases of anm_cfar

TOP_CASE_DIR := dv/tests/cases
TOP_OUT := $(BUILD_DIR)/top
TOP_TB_F := dv/tb/tb.f
TOP_SEED ?= 1
TOP_CASE_NAMES := $(sort $(basename $(notdir $(wildcard $(TOP_CASE_DIR)/*.json))))
TOP_GEN := dv/model/gen_case.py
TOP_CASES := $(BUILD_DIR)/top-cases
MODEL_DEPS := $(wildcard dv/model/*.py)

# Cases that CI also runs from X, each with its reason. sim_list.py refuses
# the list unless it holds every reset, abort, watchdog, error and
# requests-meet case and runs every estimator and clutter mode.
SIM_CI_LIST := dv/tests/sim_ci.tsv
SIM_CI_NAMES := $(shell $(PYTHON) dv/scripts/sim_list.py --list $(SIM_CI_LIST) --cases $(TOP_CASE_DIR) --names 2>/dev/null)

TOP_TESTS += test-top
FULL_TOP_TESTS := test-top-all

.PHONY: test-top test-top-all sim-list-check

sim-list-check:
	@$(PYTHON) dv/scripts/sim_list.py --list $(SIM_CI_LIST) --cases $(TOP_CASE_DIR)

# make test runs the listed cases from X here and every case under Verilator
# (verilator.mk). Lists are expanded once every fragment has been read, so
# fragments may add case names after this one.
test-top: sim-list-check $$(addprefix top-,$$(SIM_CI_NAMES))
	@$(PYTHON) dv/scripts/summarize.py --runs $(TOP_OUT) $(SIM_CI_NAMES)

# Every case from X, for make test-full
test-top-all: $$(addprefix top-,$$(TOP_CASE_NAMES))
	@$(PYTHON) dv/scripts/summarize.py --runs $(TOP_OUT) $(TOP_CASE_NAMES)

# Each case is generated once for all of its runs; a generation failure is
# recorded and fails every run of the case. With TOP_CASES_READY set, the
# caller has generated the cases in TOP_CASES (the planted-fault runs share
# those of the tree they copy), and a missing one fails its run.
ifdef TOP_CASES_READY
$(TOP_CASES)/%/generated:
	@test -f $@ || { echo "case $* was not generated in $(TOP_CASES)"; exit 1; }
else
$(TOP_CASES)/%/generated: $(TOP_CASE_DIR)/%.json $(MODEL_DEPS)
	@rm -rf $(@D)
	@mkdir -p $(@D)/case
	@if $(PYTHON) $(TOP_GEN) $< $(@D)/case > $(@D)/gen.log 2>&1; \
	  then echo pass > $@; else echo fail > $@; fi
endif

.PRECIOUS: $(TOP_CASES)/%/generated

# make test generates every case here first, because its two top-level
# targets run as separate make processes and would otherwise both write the
# folder of a case at the same time
.PHONY: top-generate
top-generate: $$(addprefix $(TOP_CASES)/,$$(addsuffix /generated,$$(TOP_CASE_NAMES)))

# $(call top_case,NAME,OUTDIR,SIMULATION): run a generated case and record the result
define top_case
	@rm -rf $(2)
	@mkdir -p $(2)
	@cp $(TOP_CASES)/$(1)/gen.log $(2)/gen.log
	@start=$$(date +%s); \
	if grep -qx pass $(TOP_CASES)/$(1)/generated && $(3) > $(2)/sim.log 2>&1; \
	  then echo pass > $(2)/result; else echo fail > $(2)/result; fi; \
	echo $$(($$(date +%s) - start)) > $(2)/seconds
	@echo "top $(notdir $(2)): $$(cat $(2)/result)"
endef

# make top-NAME runs one case from X; make top-NAME-random runs it in the
# simulator from a random start state, which make test leaves to Verilator
top-%-random: $(TOP_CASES)/%/generated
	$(call top_case,$*,$(TOP_OUT)/$*-random,$(call sim_run_random,$(TOP_TB_F),tb_anm_cfar,$(TOP_SEED),+case=$(TOP_CASES)/$*/case,anm_cfar))

top-%: $(TOP_CASES)/%/generated
	$(call top_case,$*,$(TOP_OUT)/$*,$(call sim_run,$(TOP_TB_F),tb_anm_cfar,$(TOP_SEED),+case=$(TOP_CASES)/$*/case))

include dv/tb/verilator.mk
include dv/tb/release.mk
include dv/tests/random.mk
