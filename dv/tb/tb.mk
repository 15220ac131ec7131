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

TOP_TESTS += test-top

.PHONY: test-top

# Lists are expanded once every fragment has been read, so fragments may add
# case names after this one
test-top: $$(addprefix top-,$$(TOP_CASE_NAMES))
	@$(PYTHON) dv/scripts/summarize.py --runs $(TOP_OUT) $(TOP_CASE_NAMES)

# $(call top_case,NAME,OUTDIR,SIMULATION): generate the case, run it, record the result
define top_case
	@rm -rf $(2)
	@mkdir -p $(2)/case
	@if $(PYTHON) $(TOP_GEN) $(TOP_CASE_DIR)/$(1).json $(2)/case > $(2)/gen.log 2>&1 && \
	  $(3) > $(2)/sim.log 2>&1; then echo pass > $(2)/result; else echo fail > $(2)/result; fi
	@echo "top $(notdir $(2)): $$(cat $(2)/result)"
endef

# make top-NAME runs one case from X; make top-NAME-random runs it in the
# simulator from a random start state, which make test leaves to Verilator
top-%-random:
	$(call top_case,$*,$(TOP_OUT)/$*-random,$(call sim_run_random,$(TOP_TB_F),tb_anm_cfar,$(TOP_SEED),+case=$(TOP_OUT)/$*-random/case,anm_cfar))

top-%:
	$(call top_case,$*,$(TOP_OUT)/$*,$(call sim_run,$(TOP_TB_F),tb_anm_cfar,$(TOP_SEED),+case=$(TOP_OUT)/$*/case))

include dv/tb/verilator.mk
include dv/tb/release.mk
