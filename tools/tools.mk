# Team tool commands: simulation, synthesis lint, synthesis

SIM ?= poppy
SYNTH ?= gatesyn

# Runs of one build share its compiled image through this folder; the
# simulator checks the sources on every run, so a changed file is never
# taken from it. make already runs one case a core, so each run builds and
# simulates on one thread rather than compete with the other runs for cores.
# On a busy eight-core machine a build on poppy's default thread count took
# twice the CPU time of one on a single thread.
SIM_CACHE ?= $(BUILD_DIR)/sim-cache
SIM_OPTIONS ?= --cache $(SIM_CACHE) --threads 1 --build-threads 1

# $(call sim_run,FILELIST,TOP,SEED,PLUSARGS)
sim_run = $(SIM) sim $(SIM_OPTIONS) -f $(1) --top $(2) --seed $(3) $(4)

# $(call sim_run_random,FILELIST,TOP,SEED,PLUSARGS,MODULE): random start state in MODULE
sim_run_random = $(SIM) sim $(SIM_OPTIONS) -f $(1) --top $(2) --seed $(3) --two-state=random:$(3) --two-state-module $(5) $(4)

# $(call elab_run,TOP,FILELIST,TRUSTED_FILES): refuses latches, loops, undriven and
# multiply driven nets, also in logic that no output reads (--portable)
elab_run = $(SYNTH) lint --top $(1) --rules chip --no-latches --portable $(foreach f,$(3),--ours $(f)) -f $(2)

.PHONY: tool-check
tool-check:
	@command -v $(SIM) >/dev/null || { echo "simulator $(SIM) not found"; exit 1; }
	@command -v $(SYNTH) >/dev/null || { echo "synthesis $(SYNTH) not found"; exit 1; }
