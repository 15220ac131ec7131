# Job-end proofs of the angle sequencer and their reach runs

FORMAL_JOBS += formal-angle_ctl

ANGLE_CTL_FORMAL_DIR := $(BUILD_DIR)/formal/angle_ctl

# sby exits non-zero unless every task ends as expected. The + lets its tasks
# share make's job slots. The DONE reach run, the longest task, is listed
# first so that it starts first.
.PHONY: formal-angle_ctl
formal-angle_ctl:
	@mkdir -p $(ANGLE_CTL_FORMAL_DIR)
	+TMPDIR=/tmp sby -f --prefix $(ANGLE_CTL_FORMAL_DIR)/angle_ctl dv/formal/angle_ctl/angle_ctl.sby reach_done prove bound_done reach_config reach_abort reach_bus reach_timeout
