# Constrained-random top-level cases

RANDOM_SEED_DIR := dv/tests/cases/random
RANDOM_JSON := $(BUILD_DIR)/random-json
random_seeds = $(shell sed -e 's/#.*//' $(RANDOM_SEED_DIR)/$(1).seeds)
RANDOM_CI := $(addprefix rnd_ci_,$(call random_seeds,ci))
RANDOM_LONG := $(addprefix rnd_long_,$(call random_seeds,long))

# The CI seeds run like hand-written cases in make test
TOP_CASE_NAMES += $(RANDOM_CI)

.PHONY: test-random random-long

# make test-random reruns only the CI seeds, make top-rnd_ci_N one of them
test-random: $(addprefix top-,$(RANDOM_CI))
	@$(PYTHON) dv/scripts/summarize.py --runs $(TOP_OUT) $(RANDOM_CI)

random-long: $(addprefix top-,$(RANDOM_LONG))
	@$(PYTHON) dv/scripts/summarize.py --runs $(TOP_OUT) $(RANDOM_LONG)

# rnd_PROFILE_SEED.json; the drawn JSON is kept so a failing seed can be rerun alone
random_profile = $(word 2,$(subst _, ,$(1)))
random_seed = $(word 3,$(subst _, ,$(1)))

$(RANDOM_JSON)/rnd_%.json: dv/model/gen_random.py $(MODEL_DEPS)
	@mkdir -p $(@D)
	$(PYTHON) dv/model/gen_random.py $(call random_seed,rnd_$*) --profile $(call random_profile,rnd_$*) -o $@

# The shorter stem makes make take this rule ahead of the one for case files
ifndef TOP_CASES_READY
$(TOP_CASES)/rnd_%/generated: $(RANDOM_JSON)/rnd_%.json $(MODEL_DEPS)
	@rm -rf $(@D)
	@mkdir -p $(@D)/case
	@if $(PYTHON) $(TOP_GEN) $< $(@D)/case > $(@D)/gen.log 2>&1; \
	  then echo pass > $@; else echo fail > $@; fi
endif

.PRECIOUS: $(RANDOM_JSON)/rnd_%.json $(TOP_CASES)/rnd_%/generated
