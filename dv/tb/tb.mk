# Top-level cases: every case JSON gets its own target, so make -j runs them
# side by side. Each case runs twice, from unknown (X) state and from a random
# start state of the block.

TOP_CASE_DIR := dv/tests/cases
TOP_OUT := $(BUILD_DIR)/top
TOP_TB_F := dv/tb/tb.f
TOP_SEED ?= 1
TOP_CASE_NAMES := $(sort $(basename $(notdir $(wildcard $(TOP_CASE_DIR)/*.json))))
TOP_RUNS := $(TOP_CASE_NAMES) $(addsuffix -random,$(TOP_CASE_NAMES))

TOP_TESTS += test-top

.PHONY: test-top $(addprefix top-,$(TOP_RUNS))

test-top: $(addprefix top-,$(TOP_RUNS))
	@$(PYTHON) dv/tb/summarize.py $(TOP_OUT) $(TOP_RUNS)

# $(call top_case,NAME,OUTDIR,SIMULATION): generate the case, run it, record the result
define top_case
	@rm -rf $(2)
	@mkdir -p $(2)/case
	@if $(PYTHON) dv/model/gen_case.py $(TOP_CASE_DIR)/$(1).json $(2)/case > $(2)/gen.log 2>&1 && \
	  $(3) > $(2)/sim.log 2>&1; then echo pass > $(2)/result; else echo fail > $(2)/result; fi
	@echo "top $(notdir $(2)): $$(cat $(2)/result)"
endef

$(addprefix top-,$(TOP_CASE_NAMES)): top-%:
	$(call top_case,$*,$(TOP_OUT)/$*,$(call sim_run,$(TOP_TB_F),tb_anm_cfar,$(TOP_SEED),+case=$(TOP_OUT)/$*/case))

$(addprefix top-,$(addsuffix -random,$(TOP_CASE_NAMES))): top-%-random:
	$(call top_case,$*,$(TOP_OUT)/$*-random,$(call sim_run_random,$(TOP_TB_F),tb_anm_cfar,$(TOP_SEED),+case=$(TOP_OUT)/$*-random/case,anm_cfar))

include dv/tb/verilator.mk
include dv/tb/release.mk
