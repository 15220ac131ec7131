# Running sums of one look against the recomputed window, unbounded (PDR), and a reach run

FORMAL_JOBS += formal-winsum

WINSUM_FORMAL_DIR := $(BUILD_DIR)/formal/winsum

# sby exits non-zero unless every task ends as expected. The + lets its tasks
# share make's job slots.
.PHONY: formal-winsum
formal-winsum:
	@mkdir -p $(WINSUM_FORMAL_DIR)
	+TMPDIR=/tmp sby -f --prefix $(WINSUM_FORMAL_DIR)/winsum dv/formal/winsum/winsum.sby prove reach
