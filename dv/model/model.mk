# Reference model: unit tests, target measurements and case generation

MODEL_DIR := dv/model
MODEL_CASES := $(sort $(wildcard dv/tests/cases/*.json))
MODEL_CASE_DIR ?= $(BUILD_DIR)/cases

# The stagger resolution figure runs as its own test, so that a miss of it
# can stand in the known issues without hiding the other figures
MODEL_TESTS += model-test targets-spatial targets-stagger

.PHONY: model-test targets targets-spatial targets-stagger model-cases
model-test:
	$(PYTHON) -m pytest -q $(MODEL_DIR)/test_model.py

targets:
	$(PYTHON) $(MODEL_DIR)/targets.py

targets-spatial:
	$(PYTHON) $(MODEL_DIR)/targets.py --part spatial

targets-stagger:
	$(PYTHON) $(MODEL_DIR)/targets.py --part stagger

# Every case file must produce its three files (the top-level runs also do this)
model-cases:
	@test -n "$(MODEL_CASES)" || { echo "no case files found"; exit 1; }
	@for case in $(MODEL_CASES); do \
	  name=$$(basename $$case .json); \
	  $(PYTHON) $(MODEL_DIR)/gen_case.py --quiet $$case $(MODEL_CASE_DIR)/$$name || exit 1; \
	  for file in mem.hex apb.txt expect.txt; do \
	    test -s $(MODEL_CASE_DIR)/$$name/$$file || { echo "$$name: $$file missing"; exit 1; }; \
	  done; \
	  echo "$$name: generated"; \
	done

# Software register header against the specification, the model and the RTL defines
MODEL_TESTS += header-check

.PHONY: header-check
header-check:
	$(PYTHON) $(MODEL_DIR)/check_header.py --work $(BUILD_DIR)/header

# Angle block model: unit tests and the accuracy figures. targets-angle runs
# in CI and targets-angle-full at release.
MODEL_TESTS += model-test-angle targets-angle

.PHONY: model-test-angle targets-angle targets-angle-full
model-test-angle:
	$(PYTHON) -m pytest -q $(MODEL_DIR)/test_angle_model.py

targets-angle:
	$(PYTHON) $(MODEL_DIR)/angle_targets.py --count 2000 --seed 1

targets-angle-full:
	$(PYTHON) $(MODEL_DIR)/angle_targets.py --count 10000 --seed 2
