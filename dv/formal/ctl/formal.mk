# Job end proof of the sequencer, unbounded by k-induction, and its reach runs

FORMAL_JOBS += formal-ctl

CTL_FORMAL_DIR := $(BUILD_DIR)/formal/ctl

# sby exits non-zero unless every task ends as expected
.PHONY: formal-ctl
formal-ctl:
	@mkdir -p $(CTL_FORMAL_DIR)
	TMPDIR=/tmp sby -f --prefix $(CTL_FORMAL_DIR)/ctl dv/formal/ctl/ctl.sby prove reach_done reach_timeout
