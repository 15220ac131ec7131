# Window sum proof

# Put first in the proof list, whatever the order the fragments are read in:
# its PDR run is the longest single process of make formal, so it starts at
# once and the other proofs fill the second core around it
FORMAL_JOBS := formal-winsum $(FORMAL_JOBS)

WINSUM_FORMAL_DIR := $(BUILD_DIR)/formal/winsum

# sby exits non-zero unless every task ends as expected. The + lets its tasks
# share make's job slots.
.PHONY: formal-winsum
formal-winsum:
	@mkdir -p $(WINSUM_FORMAL_DIR)
	+TMPDIR=/tmp sby -f --prefix $(WINSUM_FORMAL_DIR)/winsum dv/formal/winsum/winsum.sby prove reach
