# Planted-fault runs

MUTANT_JOBS ?= 2
MUTANT_LIMIT ?= 1200
MUTANT_CI_UNITS := $(shell cat dv/mutants/ci_units.txt 2>/dev/null)

# Top-level case sets that catch faults in units without a testbench of their own
MTEST_CTL := ca_config_error ca_back_to_back err_abort_mid_frame ca_range_stride cm_config cm_abort_watchdog cfg_est_fuse est2d_k_limits bl_config bl_abs_one_look bl_after_off_slow_acks st_config st_abort_resolve
MTEST_AXI_WR := ca_two_look ca_snapshot_4k ca_range_edges cm_cross_4k cm_looks_ranges cm_err_writes
MTEST_ROWBUF := ca_doppler_shapes ca_two_look ca_doppler_wrap ca_one_row cm_modes_shift cm_throughput_detect bl_abs_two_looks
MTEST_GATHER := ca_write_backpressure ca_cap_overflow ca_snapshot_4k st_two_looks st_err_snap_read
MTEST_INTEG := ca_two_look ca_saturating_map bl_abs_one_look
MTEST_DECIDE := ca_two_look est_go_so est_wca est_pooled cm_pooled cm_cc_alone cm_tc_limits est2d_looks_fusion bl_neighbours_two_looks bl_fuse_and_or st_two_looks
MTEST_PEAK := ca_doppler_shapes ca_saturated_run ca_one_row ca_filter_off_slope st_lane_rules st_four_looks
MTEST_CMAP := cm_modes_shift cm_looks_ranges cm_pooled cm_tc_limits cm_cross_4k cm_err_reads cm_err_writes cm_abort_watchdog
MTEST_INTF := bl_abs_two_looks bl_cross_two_looks bl_back_to_back bl_err_mask_write bl_all_columns
MTEST_DRES := st_two_looks st_ghost_pair st_table_overflow st_cap_one st_walk st_blank_look st_alias_outside st_abort_resolve

# Angle block case sets, run through its own per-case targets
MTEST_ANGLE_REGS := cfg_fields meet_queued_banks meet_push_full meet_pop_empty meet_irq_w1c
MTEST_ANGLE_CTL := cfg_fields cfg_pos cfg_check_time abort_config_check abort_mid_job meet_abort_push \
  watchdog_expiry err_record_read err_record_write err_snapshot_read looks_1to4 adjacent_targets \
  stagger_states empty_records meet_queued_banks
MTEST_ANGLE_CAL := comp_moving chan_disabled chan_summed coef_full_range grid_16x2
MTEST_ANGLE_FFT := grid_16x1 grid_32x8 grid_128x2 looks_1to4
MTEST_ANGLE_PEAK := adjacent_targets peaks2_16x2 edge_wrap empty_records

# $(call mutant_cases,NAMES): run the cases one after another and fail at the
# first one that does not pass. MUTANT_FIRST (set per row by run.py) names
# the cases to run ahead of the others; every case of NAMES still runs.
mutant_order = $(filter $(1),$(MUTANT_FIRST)) $(filter-out $(MUTANT_FIRST),$(1))
mutant_cases = for name in $(call mutant_order,$(1)); do \
	$(MAKE) --no-print-directory top-$$name && \
	$(PYTHON) dv/scripts/summarize.py --runs $(TOP_OUT) $$name || exit 1; \
	done
mutant_angle_cases = for name in $(call mutant_order,$(1)); do \
	$(MAKE) --no-print-directory angle-top-$$name && \
	$(PYTHON) dv/scripts/summarize.py --runs $(ANGLE_OUT) $$name || exit 1; \
	done

.PHONY: mutants mutants-ci mutants-measure mtest-ctl mtest-axi_wr mtest-rowbuf mtest-gather mtest-integ mtest-decide mtest-peak mtest-cmap mtest-intf mtest-dres \
  mtest-angle_regs mtest-angle_ctl mtest-angle_cal mtest-angle_fft mtest-angle_peak

mtest-ctl:
	$(call mutant_cases,$(MTEST_CTL))
mtest-axi_wr:
	$(MAKE) --no-print-directory test-axi_wr
	$(call mutant_cases,$(MTEST_AXI_WR))
mtest-rowbuf:
	$(call mutant_cases,$(MTEST_ROWBUF))
mtest-gather:
	$(MAKE) --no-print-directory test-gather
	$(call mutant_cases,$(MTEST_GATHER))
mtest-integ:
	$(call mutant_cases,$(MTEST_INTEG))
mtest-decide:
	$(call mutant_cases,$(MTEST_DECIDE))
mtest-peak:
	$(call mutant_cases,$(MTEST_PEAK))
mtest-cmap:
	$(MAKE) --no-print-directory test-cmap
	$(call mutant_cases,$(MTEST_CMAP))
mtest-intf:
	$(MAKE) --no-print-directory test-intf
	$(call mutant_cases,$(MTEST_INTF))
mtest-dres:
	$(MAKE) --no-print-directory test-dres
	$(call mutant_cases,$(MTEST_DRES))
mtest-angle_regs:
	$(MAKE) --no-print-directory test-angle_regs
	$(call mutant_angle_cases,$(MTEST_ANGLE_REGS))
mtest-angle_ctl:
	$(call mutant_angle_cases,$(MTEST_ANGLE_CTL))
mtest-angle_cal:
	$(MAKE) --no-print-directory test-angle_cal
	$(call mutant_angle_cases,$(MTEST_ANGLE_CAL))
mtest-angle_fft:
	$(MAKE) --no-print-directory test-angle_fft
	$(call mutant_angle_cases,$(MTEST_ANGLE_FFT))
mtest-angle_peak:
	$(MAKE) --no-print-directory test-angle_peak
	$(call mutant_angle_cases,$(MTEST_ANGLE_PEAK))

# The case sets of the targets above, read by run.py; angle cases carry an
# angle/ prefix
.PHONY: mutant-cases
mutant-cases:
	@echo "mtest-ctl: $(MTEST_CTL)"
	@echo "mtest-axi_wr: $(MTEST_AXI_WR)"
	@echo "mtest-rowbuf: $(MTEST_ROWBUF)"
	@echo "mtest-gather: $(MTEST_GATHER)"
	@echo "mtest-integ: $(MTEST_INTEG)"
	@echo "mtest-decide: $(MTEST_DECIDE)"
	@echo "mtest-peak: $(MTEST_PEAK)"
	@echo "mtest-cmap: $(MTEST_CMAP)"
	@echo "mtest-intf: $(MTEST_INTF)"
	@echo "mtest-dres: $(MTEST_DRES)"
	@echo "mtest-angle_regs: $(addprefix angle/,$(MTEST_ANGLE_REGS))"
	@echo "mtest-angle_ctl: $(addprefix angle/,$(MTEST_ANGLE_CTL))"
	@echo "mtest-angle_cal: $(addprefix angle/,$(MTEST_ANGLE_CAL))"
	@echo "mtest-angle_fft: $(addprefix angle/,$(MTEST_ANGLE_FFT))"
	@echo "mtest-angle_peak: $(addprefix angle/,$(MTEST_ANGLE_PEAK))"

# Equivalence proof of one surviving row: make mutant-equiv ID=Mnn
.PHONY: mutant-equiv
mutant-equiv:
	@test -n "$(ID)" || { echo "give ID=Mnn"; exit 1; }
	$(PYTHON) dv/mutants/equiv.py --id $(ID) --work $(BUILD_DIR)/mutant-equiv --jobs $(MUTANT_JOBS)

# Every row of the table
mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) --limit $(MUTANT_LIMIT)

# Rows of the units whose own tests pass, as CI runs them
mutants-ci:
	@test -n "$(MUTANT_CI_UNITS)" || { echo "no units listed in dv/mutants/ci_units.txt"; exit 1; }
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) --limit $(MUTANT_LIMIT) --units "$(MUTANT_CI_UNITS)"

# Rewrites order.tsv from runs of every case of every row
mutants-measure:
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) --measure

# Hold assertions, each against a copy with its enable removed (release)
.PHONY: hold-faults
hold-faults:
	$(PYTHON) dv/mutants/holds.py --jobs $(MUTANT_JOBS) --limit $(MUTANT_LIMIT)
