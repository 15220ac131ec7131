# Top-level testbench under Verilator, built once with assertions and line
# coverage on. Each run starts the block from random register values.

VLT_TOP_DIR := $(BUILD_DIR)/top-verilator
VLT_TOP_BIN := $(VLT_TOP_DIR)/obj/Vtb_anm_cfar
VLT_TOP_COVERAGE ?= --coverage-line --coverage-user
VLT_TOP_JOBS ?= 4
VLT_TOP_SOURCES := $(shell cat rtl/anm_cfar.f dv/models/models.f rtl/checkers.f 2>/dev/null | grep -v '^[-+]') \
  rtl/anm_defs.vh dv/tb/anm_tb_pkg.sv dv/tb/anm_apb_driver.sv dv/tb/anm_axi_mem.sv dv/tb/tb_anm_cfar.sv

.PHONY: vlt-top-build test-top-verilator $(addprefix vlt-top-,$(TOP_CASE_NAMES))

vlt-top-build: $(VLT_TOP_BIN)

$(VLT_TOP_BIN): $(VLT_TOP_SOURCES) $(TOP_TB_F)
	@mkdir -p $(VLT_TOP_DIR)
	verilator --binary --timing --assert -Wno-fatal --timescale 1ns/1ps \
	  --x-assign unique --x-initial unique $(VLT_TOP_COVERAGE) \
	  -f $(TOP_TB_F) --top-module tb_anm_cfar \
	  -Mdir $(VLT_TOP_DIR)/obj -o Vtb_anm_cfar -j $(VLT_TOP_JOBS) > $(VLT_TOP_DIR)/build.log 2>&1 \
	  || { tail -30 $(VLT_TOP_DIR)/build.log; exit 1; }

# make vlt-top-NAME runs one case; coverage goes to its own folder
$(addprefix vlt-top-,$(TOP_CASE_NAMES)): vlt-top-%: $(VLT_TOP_BIN)
	$(call top_case,$*,$(VLT_TOP_DIR)/$*,$(VLT_TOP_BIN) +case=$(VLT_TOP_DIR)/$*/case \
	  +verilator+seed+$(TOP_SEED) +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(VLT_TOP_DIR)/$*/coverage.dat)

test-top-verilator: $(addprefix vlt-top-,$(TOP_CASE_NAMES))
	@$(PYTHON) dv/tb/summarize.py $(VLT_TOP_DIR) $(TOP_CASE_NAMES)

# Two cases in every test run keep the testbench working under Verilator
VLT_TOP_SMOKE := ca_one_look ca_two_look
TOP_TESTS += test-verilator

.PHONY: test-verilator
test-verilator: $(addprefix vlt-top-,$(VLT_TOP_SMOKE))
	@$(PYTHON) dv/tb/summarize.py $(VLT_TOP_DIR) $(VLT_TOP_SMOKE)
