# Verilator builds and runs with assertions and coverage

# Functions are split at 500 statements because the compiler's time grows
# faster than the size of a function: the os unit then built in 255 s of CPU
# time against 354 s, and ran as fast.
VLT_FLAGS := --binary --timing --assert -Wno-fatal --timescale 1ns/1ps \
  --x-assign unique --x-initial unique --coverage-line --coverage-user \
  --output-split-cfuncs 500
VLT_RUN_FLAGS := +verilator+rand+reset+2
VLT_BUILD_JOBS ?= 2
# The top-level model is about 50 MB of C++. At -O1 it builds in a fraction
# of the time of the default -Os and runs as fast, and -O2 took twice as long
# to build and ran no faster. The code that runs once (OPT_SLOW) is left
# unoptimized.
VLT_TOP_OPT ?= -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
# Most unit runs take seconds, so their builds skip C++ optimization. The os
# unit runs for minutes at -O0, so its per-cycle code is built at -O1.
VLT_UNIT_OPT ?= -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
VLT_FAST_UNITS ?= os
VLT_FAST_UNIT_OPT ?= -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
vlt_unit_opt = $(if $(filter $(1),$(VLT_FAST_UNITS)),$(VLT_FAST_UNIT_OPT),$(VLT_UNIT_OPT))
VLT_DEPS := $(wildcard rtl/*.v rtl/*.vh rtl/checkers/*.sv rtl/*.f dv/models/*.v dv/models/*.f)

# $(call vlt_build,FILELIST,TOP,OBJDIR,BINARY,OPTIONS)
define vlt_build
	@mkdir -p $(3)
	@echo "verilator build of $(2)"
	@verilator $(VLT_FLAGS) $(5) -f $(1) --top-module $(2) -Mdir $(3) -o $(4) \
	  -j $(VLT_BUILD_JOBS) > $(3)/build.log 2>&1 || { tail -30 $(3)/build.log; exit 1; }
endef

# Top level

VLT_TOP_DIR := $(BUILD_DIR)/top-verilator
VLT_TOP_BIN := $(VLT_TOP_DIR)/obj/Vtb_anm_cfar
VLT_TOP_RUNS := $(VLT_TOP_DIR)/runs
TB_DEPS := $(wildcard dv/tb/*.sv dv/tb/*.f)

TOP_TESTS := test-top-random $(TOP_TESTS)

.PHONY: vlt-top-build test-top-random

vlt-top-build: $(VLT_TOP_BIN)

$(VLT_TOP_BIN): $(VLT_DEPS) $(TB_DEPS)
	$(call vlt_build,$(TOP_TB_F),tb_anm_cfar,$(VLT_TOP_DIR)/obj,Vtb_anm_cfar,$(VLT_TOP_OPT))

# make build/top-verilator/runs/NAME/result runs one case
$(VLT_TOP_RUNS)/%/result: $(VLT_TOP_BIN) $(TOP_CASES)/%/generated
	$(call top_case,$*,$(VLT_TOP_RUNS)/$*,$(VLT_TOP_BIN) +case=$(TOP_CASES)/$*/case \
	  +verilator+seed+$(TOP_SEED) $(VLT_RUN_FLAGS) \
	  +verilator+coverage+file+$(VLT_TOP_RUNS)/$*/coverage.dat)

# The longest cases start first, so that none of them is left running alone
# at the end while the other core idles
VLT_LONG_CASES := dir_wide_% cm_throughput_detect cm_frames_separate rnd_ci_8 throughput_% \
  cm_err_writes cm_err_reads cm_cross_4k
vlt_case_order = $(filter $(VLT_LONG_CASES),$(1)) $(filter-out $(VLT_LONG_CASES),$(1))

test-top-random: $$(addprefix $(VLT_TOP_RUNS)/,$$(addsuffix /result,$$(call vlt_case_order,$$(TOP_CASE_NAMES))))
	@$(PYTHON) dv/scripts/summarize.py --runs $(VLT_TOP_RUNS) $(TOP_CASE_NAMES)

# Units, for make test-full. Each unit.mk adds its name to VLT_UNITS, with its
# file list at dv/units/NAME/NAME.f and its testbench module tb_anm_NAME.

VLT_UNIT_DIR := $(BUILD_DIR)/units-verilator
VLT_UNIT_RUNS := $(VLT_UNIT_DIR)/runs
UNIT_SEED ?= 3

$(VLT_UNIT_DIR)/%/Vtb: $(VLT_DEPS) $$(wildcard dv/units/$$*/*.f dv/units/$$*/*.sv)
	$(call vlt_build,dv/units/$*/$*.f,tb_anm_$*,$(VLT_UNIT_DIR)/$*,Vtb,$(call vlt_unit_opt,$*))

$(VLT_UNIT_RUNS)/%/result: $(VLT_UNIT_DIR)/%/Vtb
	@rm -rf $(@D)
	@mkdir -p $(@D)
	@if $< +verilator+seed+$(UNIT_SEED) $(VLT_RUN_FLAGS) \
	  +verilator+coverage+file+$(@D)/coverage.dat > $(@D)/sim.log 2>&1; \
	  then echo pass > $@; else echo fail > $@; fi
	@echo "unit $*: $$(cat $@)"

# make test-NAME-verilator runs one unit testbench
test-%-verilator: $(VLT_UNIT_RUNS)/%/result
	@$(PYTHON) dv/scripts/summarize.py --runs $(VLT_UNIT_RUNS) $*

# Pattern-rule files would otherwise be removed as intermediate
.PRECIOUS: $(VLT_UNIT_DIR)/%/Vtb $(VLT_UNIT_RUNS)/%/result $(VLT_TOP_RUNS)/%/result

# The runs behind the coverage figures. They are file targets, so make
# coverage reuses what make test has run. The top-level cases alone reach
# every line, branch and cover point of the RTL, so the unit builds are left
# to make test-full.
COVERAGE_RUNS = $(addprefix $(VLT_TOP_RUNS)/,$(TOP_CASE_NAMES))
