# Running sums of one look against the recomputed window, unbounded (PDR)

FORMAL_JOBS += formal-winsum

WINSUM_FORMAL_DIR := $(BUILD_DIR)/formal/winsum

.PHONY: formal-winsum
formal-winsum:
	@mkdir -p $(WINSUM_FORMAL_DIR)
	TMPDIR=/tmp sby -f -d $(WINSUM_FORMAL_DIR)/prove dv/formal/winsum/winsum.sby prove
