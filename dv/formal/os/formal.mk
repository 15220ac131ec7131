# Sorted window proof and its reach check

FORMAL_JOBS += formal-os

OS_FORMAL_DIR := $(BUILD_DIR)/formal/os

.PHONY: formal-os
formal-os:
	@mkdir -p $(OS_FORMAL_DIR)
	TMPDIR=/tmp sby -f -d $(OS_FORMAL_DIR)/prove dv/formal/os/os.sby prove
	TMPDIR=/tmp sby -f -d $(OS_FORMAL_DIR)/reach dv/formal/os/os.sby reach
