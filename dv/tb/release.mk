# Long top-level cases, kept out of CI

RELEASE_CASE_DIR := dv/tests/cases/release
RELEASE_OUT := $(BUILD_DIR)/release
RELEASE_CASE_NAMES := $(sort $(basename $(notdir $(wildcard $(RELEASE_CASE_DIR)/*.json))))

.PHONY: test-full-frame $(addprefix release-,$(RELEASE_CASE_NAMES))

# The blanking frame must also end within 30 ms at 320 MHz (9,600,000 cycles)
FULL_FRAME_CASES := dir_full_frame bl_frame_full

test-full-frame: $(addprefix release-,$(FULL_FRAME_CASES))
	@$(PYTHON) dv/scripts/summarize.py --runs $(RELEASE_OUT) $(FULL_FRAME_CASES)

$(addprefix release-,$(RELEASE_CASE_NAMES)): release-%:
	@rm -rf $(RELEASE_OUT)/$*
	@mkdir -p $(RELEASE_OUT)/$*/case
	@set +e; start=$$(date +%s); \
	$(PYTHON) dv/model/gen_case.py $(RELEASE_CASE_DIR)/$*.json $(RELEASE_OUT)/$*/case > $(RELEASE_OUT)/$*/gen.log 2>&1; \
	generated=$$?; middle=$$(date +%s); simulated=1; \
	if [ $$generated -eq 0 ]; then \
	  $(call sim_run,$(TOP_TB_F),tb_anm_cfar,$(TOP_SEED),+case=$(RELEASE_OUT)/$*/case) > $(RELEASE_OUT)/$*/sim.log 2>&1; \
	  simulated=$$?; \
	fi; \
	end=$$(date +%s); \
	if [ $$simulated -eq 0 ]; then echo pass > $(RELEASE_OUT)/$*/result; else echo fail > $(RELEASE_OUT)/$*/result; fi; \
	echo "generation $$((middle - start)) s, simulation $$((end - middle)) s" > $(RELEASE_OUT)/$*/time; \
	echo "release $*: $$(cat $(RELEASE_OUT)/$*/result), $$(cat $(RELEASE_OUT)/$*/time)"
