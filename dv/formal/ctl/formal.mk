# Sequencer job end proofs and their reach runs

FORMAL_JOBS += formal-ctl

CTL_FORMAL_DIR := $(BUILD_DIR)/formal/ctl

# The run fails unless every task ends as expected. The + lets its tasks
# share make's job slots. The DONE bound, the longest task, is listed first so
# that it starts first.
.PHONY: formal-ctl
formal-ctl:
	@mkdir -p $(CTL_FORMAL_DIR)
	+TMPDIR=/tmp sby -f --prefix $(CTL_FORMAL_DIR)/ctl dv/formal/ctl/ctl.sby bound_done prove_size prove reach_done reach_config reach_timeout reach_abort reach_bus reach_cm_config reach_two_d reach_blank reach_blank_stop reach_stagger reach_alias
