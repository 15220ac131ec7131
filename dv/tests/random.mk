# Constrained-random top-level cases. gen_random.py draws a whole case from a
# seed, and the case then runs like a hand-written one. The CI seeds run in
# make test, the long list with make random-long. make top-rnd_ci_N reruns one
# seed, top-rnd_ci_N-random runs it from a random start state and
# vlt-top-rnd_ci_N under Verilator. The drawn JSON stays beside the results.

RANDOM_SEED_DIR := dv/tests/cases/random
random_seeds = $(shell sed -e 's/#.*//' $(RANDOM_SEED_DIR)/$(1).seeds)
RANDOM_CI := $(addprefix rnd_ci_,$(call random_seeds,ci))
RANDOM_LONG := $(addprefix rnd_long_,$(call random_seeds,long))
RANDOM_NAMES := $(RANDOM_CI) $(RANDOM_LONG)

TOP_TESTS += test-random

.PHONY: test-random test-random-start random-long
.PHONY: $(addprefix top-,$(RANDOM_NAMES) $(addsuffix -random,$(RANDOM_NAMES)))

test-random: $(addprefix top-,$(RANDOM_CI))
	@$(PYTHON) dv/tb/summarize.py $(TOP_OUT) $(RANDOM_CI)

test-random-start: $(addprefix top-,$(addsuffix -random,$(RANDOM_CI)))
	@$(PYTHON) dv/tb/summarize.py $(TOP_OUT) $(addsuffix -random,$(RANDOM_CI))

random-long: $(addprefix top-,$(RANDOM_LONG))
	@$(PYTHON) dv/tb/summarize.py $(TOP_OUT) $(RANDOM_LONG)

# $(call random_case,NAME,OUTDIR,SIMULATION): draw the case, generate it, run it
random_profile = $(word 2,$(subst _, ,$(1)))
random_seed = $(word 3,$(subst _, ,$(1)))
define random_case
	@rm -rf $(2)
	@mkdir -p $(2)/case
	@if $(PYTHON) dv/model/gen_random.py $(call random_seed,$(1)) --profile $(call random_profile,$(1)) \
	  -o $(2)/$(1).json > $(2)/gen.log 2>&1 && \
	  $(PYTHON) dv/model/gen_case.py $(2)/$(1).json $(2)/case >> $(2)/gen.log 2>&1 && \
	  $(3) > $(2)/sim.log 2>&1; then echo pass > $(2)/result; else echo fail > $(2)/result; fi
	@echo "top $(notdir $(2)): $$(cat $(2)/result)"
endef

# The case seed also seeds the simulation, so the memory model's stalls differ
$(addprefix top-,$(RANDOM_NAMES)): top-%:
	$(call random_case,$*,$(TOP_OUT)/$*,$(call sim_run,$(TOP_TB_F),tb_anm_cfar,$(call random_seed,$*),+case=$(TOP_OUT)/$*/case))

$(addprefix top-,$(addsuffix -random,$(RANDOM_NAMES))): top-%-random:
	$(call random_case,$*,$(TOP_OUT)/$*-random,$(call sim_run_random,$(TOP_TB_F),tb_anm_cfar,$(call random_seed,$*),+case=$(TOP_OUT)/$*-random/case,anm_cfar))

# Under Verilator from a random start state, with line coverage
.PHONY: test-random-verilator $(addprefix vlt-top-,$(RANDOM_NAMES))

$(addprefix vlt-top-,$(RANDOM_NAMES)): vlt-top-%: $(VLT_TOP_BIN)
	$(call random_case,$*,$(VLT_TOP_DIR)/$*,$(VLT_TOP_BIN) +case=$(VLT_TOP_DIR)/$*/case \
	  +verilator+seed+$(call random_seed,$*) +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(VLT_TOP_DIR)/$*/coverage.dat)

test-random-verilator: $(addprefix vlt-top-,$(RANDOM_CI))
	@$(PYTHON) dv/tb/summarize.py $(VLT_TOP_DIR) $(RANDOM_CI)
