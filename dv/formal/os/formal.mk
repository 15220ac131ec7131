# Sorted window and select proofs

FORMAL_JOBS += formal-os

OS_FORMAL_DIR := $(BUILD_DIR)/formal/os

# sby exits non-zero unless every task ends as expected. The + lets its tasks
# share make's job slots. The select proofs, the longer set, run first, with
# sum, their longest task, at the head of the list.
.PHONY: formal-os
formal-os:
	@mkdir -p $(OS_FORMAL_DIR)
	+TMPDIR=/tmp sby -f --prefix $(OS_FORMAL_DIR)/select dv/formal/os/select.sby sum rank network compare reach
	+TMPDIR=/tmp sby -f --prefix $(OS_FORMAL_DIR)/os dv/formal/os/os.sby prove reach
