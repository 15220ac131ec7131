# Sorted window proof, unbounded by k-induction, and its reach check

FORMAL_JOBS += formal-os

OS_FORMAL_DIR := $(BUILD_DIR)/formal/os

# sby exits non-zero unless every task ends as expected. The + lets its tasks
# share make's job slots.
.PHONY: formal-os
formal-os:
	@mkdir -p $(OS_FORMAL_DIR)
	+TMPDIR=/tmp sby -f --prefix $(OS_FORMAL_DIR)/os dv/formal/os/os.sby prove reach
