# Top-level cases: every case JSON gets its own target, so make -j runs them
# side by side. Each case runs twice: in the simulator from unknown (X)
# state, and under Verilator from a random start state with coverage on
# (verilator.mk).

TOP_CASE_DIR := dv/tests/cases
TOP_OUT := $(BUILD_DIR)/top
TOP_TB_F := dv/tb/tb.f
TOP_SEED ?= 1
TOP_CASE_NAMES := $(sort $(basename $(notdir $(wildcard $(TOP_CASE_DIR)/*.json))))
TOP_GEN := dv/model/gen_case.py
TOP_CASES := $(BUILD_DIR)/top-cases
MODEL_DEPS := $(wildcard dv/model/*.py)

TOP_TESTS += test-top

.PHONY: test-top

# Lists are expanded once every fragment has been read, so fragments may add
# case names after this one
test-top: $$(addprefix top-,$$(TOP_CASE_NAMES))
	@$(PYTHON) dv/scripts/summarize.py --runs $(TOP_OUT) $(TOP_CASE_NAMES)

# Each case is generated once for all of its runs; a generation failure is
# recorded and fails every run of the case
$(TOP_CASES)/%/generated: $(TOP_CASE_DIR)/%.json $(MODEL_DEPS)
	@rm -rf $(@D)
	@mkdir -p $(@D)/case
	@if $(PYTHON) $(TOP_GEN) $< $(@D)/case > $(@D)/gen.log 2>&1; \
	  then echo pass > $@; else echo fail > $@; fi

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
	@if grep -qx pass $(TOP_CASES)/$(1)/generated && $(3) > $(2)/sim.log 2>&1; \
	  then echo pass > $(2)/result; else echo fail > $(2)/result; fi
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
