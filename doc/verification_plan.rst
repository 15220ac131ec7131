===================
Verification plan
===================

Anemone-CFAR is verified against ``doc/interface.rst`` with a transaction-level
reference model (``dv/model``), a directed top-level testbench, unit testbenches
for the hardest units, SymbiYosys proofs at small sizes and bound SystemVerilog
checkers that are active in every simulation. The model generates the stimulus
and the expected memory image of each case, so expected values never come from
the design.

How the tests run
=================

A top-level case is a JSON file in ``dv/tests/cases``. The model turns it into a
memory image, an APB script and the expected output, and the testbench
(``dv/tb``) runs the script against the block with an AXI memory model that adds
latency, backpressure and error responses. At the end every written byte is
compared with the model, and the bound checkers report their own failures.

Jobs of a case run on the model one after the other on one memory, so a job
that reads a clutter map sees what the jobs before it wrote. Clutter maps are
named in the case file and shared by the jobs that name them, updated in place
or between two buffers. A clutter byte that a later job writes again is
expected to hold the later value. A job that ends early (error, abort,
watchdog or reset) may or may not have written its clutter words, so the
testbench allows those bytes without comparing them, unless a later job that
ends DONE writes them again. Every other byte that is written must be one that
the model expects. The key words of the case files are listed in
``dv/model/gen_case.py``.

Where the specification leaves the order of two events free, the model gives
the checks of both outcomes and the testbench picks one. A job marked
``done_or_timeout`` may end DONE or TIMEOUT, because its watchdog may expire in
the cycle its frame completes. The testbench reads ``RESULT_STATUS`` and then
checks either the DONE counts and every write and record of the job, or the
TIMEOUT cause, the halt and counts no larger than those of DONE. Its writes are
allowed at the end of the case but compared only after a DONE. A request that
must meet an event no port shows is repeated over a window of cycles around
it. For example, the ``push_race`` step repeats PUSH on a full job queue until
one is accepted. The testbench takes the arrival of the running job's result
from the rise of ``irq``, and every PUSH up to the next cycle, in which the
head job can start at the earliest, must answer PSLVERR.

``make test``, which CI runs, runs every case and every CI random seed once
under Verilator from a random start state, with assertions, line and branch
coverage and the cover points on. One Verilator build serves every case, so a
case added to ``dv/tests/cases`` is picked up by that run and by ``make
coverage`` with no other change. The cases listed in ``dv/tests/sim_ci.tsv``,
each with its reason, also run in the simulator from unknown (X) state. They
are the cases where an unknown value is most likely to hide: every reset,
abort, watchdog, error, config-error and requests-meet case, one case for each
estimator and one that runs every clutter mode. The make step refuses the
list if a case of those kinds is missing from it, or if its cases together
leave out an estimator, a clutter mode or an interference mode. ``make test-full`` runs every case
in both, and it is run before each release together with ``make
random-long``. Each unit testbench runs in the simulator as its own make
target, from reset and from a random start state, in both. ``make test-full``
also runs it under a Verilator build of its own from a random start state.
Those builds are left out of ``make test`` because the top-level cases alone
reach every line, branch and cover point, so the unit runs add nothing to the
coverage figures, and their builds took about 700 s of CPU time.

A reduced-size Verilator build (``MAX_RANGE=64``, ``MAX_DOPPLER=16``) was
timed against the full one on three small cases and ran only 1 to 8% faster,
because the per-cycle cost is in logic that does not shrink with the map
size (the sorted window and the rank select of ``anm_os``). Every case
therefore runs on the full-size build.

=====================  =====================================================
Target                 What it runs
=====================  =====================================================
``make test``          Unit testbenches, model tests (among them the check of
                       the C header ``sw/anm_cfar_regs.h`` against the
                       specification, the model and the RTL defines),
                       target measurements, every top-level case under
                       Verilator and the listed cases in the simulator
``make test-full``     The same, with every top-level case also in the
                       simulator from X and every unit testbench also under
                       Verilator
``make coverage``      Merges the coverage of the top-level Verilator runs,
                       applies ``dv/coverage/exclusions.txt`` and checks the
                       figures and the cover points
``make formal``        The proofs below
``make mutants-ci``    Planted faults of ``dv/mutants/mutants.tsv``
``make hold-faults``   Hold faults of ``dv/mutants/holds.tsv``, a release run
                       outside CI
Release targets        The sign-off page (``doc/signoff.rst``) lists every
                       target and where each case runs
=====================  =====================================================

A test that fails for a known, written-down reason is listed in
``dv/tests/known_issues.tsv`` (a test name or make target, and the reason). The
summaries report it as a known issue and do not count it as a failure. A
listed test that passes is reported so that its row can be removed.

Features
========

Each row names the cases, unit tests, proofs and cover points that exercise a
feature of the interface specification. Every case also runs every checker in
``rtl/checkers`` (port protocols, handshakes, queues and unit invariants).

Apart from the reset checks themselves, the checkers hold every property off at
a clock edge in reset, and take ``rst_n`` as sampled at that edge
(``disable iff (!$sampled(rst_n))``). A plain ``disable iff (!rst_n)`` reads the
reset after the edge, so the simulator would start attempts on the edge that
releases a one-cycle reset, with the state from before it. A property that
looks back n edges with ``$past``, ``$rose``, ``$fell`` or ``$stable`` also
waits until those n edges are out of reset, through ``$past(rst_n)`` or a count
of the edges since reset. A flag of a checker that holds rules off after a
``job_clear`` or an unwind is cleared by the reset, so the rules run again in
the first cycle after it.

.. list-table::
   :header-rows: 1
   :widths: 18 32 14 14 22

   * - Feature
     - Top-level cases
     - Unit tests
     - Proofs
     - Cover points
   * - APB access rules, register map, ID, interrupts
     - every case (each script reads and checks registers), ca_two_look
       (interrupt), ca_config_error, err_irq_timing, err_meet_races
     - test-regs
     -
     -
   * - Job queue, result queue, halt and resume
     - ca_back_to_back, ca_five_jobs_no_pop, ca_queue_full, ca_config_error,
       err_meet_ctrl, err_meet_races, every random seed (up to four jobs
       queued)
     - test-regs
     -
     - c_jobq_full, c_push_refused
   * - Threshold table and start-up copy
     - ca_rows_and_looks, est_pooled
     - test-regs
     -
     -
   * - Config checks
     - ca_config_error, ca_queue_full, cfg_looks, cfg_range, cfg_doppler,
       cfg_window, cfg_spans, cfg_est_fuse, cfg_osk, cfg_cap, cfg_align,
       cfg_stride, cfg_multi, cm_config (CMODE, CSHIFT, CALIGN). The EST
       bit is raised with the codes 9 and 15 in ca_config_error,
       cfg_est_fuse and cfg_multi.
     - test-regs
     -
     - c_end_config, c_cfg_* (one per bit)
   * - Integration, rounding, channel mask and saturation
     - every case, ca_saturating_map, ca_saturated_run, dir_round_even,
       dir_channel_masks, random seeds (masks and shifts drawn)
     -
     -
     -
   * - Fill order, bursts, 4 KB splits, read limit
     - ca_range_stride, ca_snapshot_4k, throughput_cell_runs,
       throughput_packed, random seeds (bases and strides drawn),
       dir_full_frame (``make test-full-frame``)
     - test-axi_rd
     - formal-axi_rd
     -
   * - Write bursts, strobes and order (map, record, snapshot and clutter
       writes), AWREADY held until W arrives
     - every case, ca_write_backpressure, cm_write_backpressure,
       cm_write_hold, cm_cross_4k
     - test-axi_wr
     -
     -
   * - Row buffer and Doppler wrap
     - ca_doppler_wrap, ca_one_row, ca_back_to_back, ca_doppler_shapes,
       dir_wide_* (W = 11), dir_full_frame
     -
     - formal-rowbuf
     -
   * - Window sums and range edges
     - ca_range_edges, ca_doppler_wrap, ca_thesis, dir_wide_*
     - test-winsum
     - formal-winsum
     -
   * - CA, GO, SO, WCA and CC estimators
     - ca_one_look, est_go_so, est_wca, est_cc, ca_thesis, est_thesis_go_so,
       dir_wide_so, dir_wide_wca, dir_wide_cc, random seeds
     - test-winsum
     -
     - cg_job (estimator bins)
   * - OS and CMLD estimators
     - est_os_cmld, est_pooled, est_thesis_os_cmld, dir_wide_os,
       dir_wide_cmld, est_pooled_one_look, random seeds
     - test-os
     - formal-os
     - cg_job (estimator bins)
   * - OS2D and CMLD2D estimators: Doppler arms, split at the range edges,
       Td = 0, K limits
     - est2d_missing_ranks, est2d_td0_equal, est2d_k_limits, dir_wide_os2d,
       est2d_doppler_interferers, est2d_thesis, cm_os2d_detect,
       est2d_looks_fusion
     - test-os
     - formal-os
     - cg_job (estimator bins), c_os_split_*, c_os_above_*, c_os_below_*
   * - Fusion, k-of-L and pooled
     - ca_two_look, ca_rows_and_looks, ca_saturating_map, est_pooled,
       dir_wide_ca_pooled, dir_wide_go_kofl, est_pooled_one_look,
       est_wca_pooled_one_look, est2d_looks_fusion, dir_wide_os2d, random
       seeds
     -
     -
     - cg_job (estimator by looks by fusion)
   * - Local-maximum filter and tie rule
     - ca_one_row, ca_saturated_run, ca_doppler_shapes, ca_filter_off_slope
     -
     -
     - c_lm_*
   * - Range and Doppler offsets
     - ca_doppler_shapes, ca_filter_off_slope, ca_thesis
     -
     -
     - c_roff_*, c_doff_*
   * - SNR field and its zero cases
     - ca_snr_looks, ca_zero_cells, cm_alone_zero_cut (a zero CUT declared
       in Alone at Tc = 0 under a noisy window)
     -
     -
     - c_snr_*
   * - Cap, overflow and record count
     - ca_cap_exact, ca_cap_overflow, ca_write_backpressure
     - test-gather
     -
     - c_cap_reached, c_cap_exceeded
   * - Records and snapshots, 4 KB crossing
     - ca_snapshot_4k, ca_write_backpressure, ca_two_look, random seeds
       (bases drawn, some wrapping past 2^40)
     - test-gather
     -
     -
   * - Error capture and unwinding
     - err_slverr_cube, err_cube_bursts, err_readback_bursts,
       err_snapshot_reads, err_map_writes, err_record_writes,
       err_snapshot_writes, err_second_error, err_read_write_same_cycle,
       err_exokay, err_exokay_cube, cm_err_reads, cm_err_writes
     - test-axi_rd, test-axi_wr
     - formal-ctl
     - c_end_bus, c_err_*
   * - Abort
     - err_abort_mid_frame, err_abort_start, err_abort_phases,
       err_abort_unwinding, err_meet_ctrl, err_abort_push_full,
       cm_abort_watchdog
     - test-regs
     - formal-ctl
     - c_end_aborted
   * - Watchdog
     - err_watchdog_holdb, err_watchdog_phases, cm_abort_watchdog
     -
     - formal-ctl
     - c_end_timeout
   * - Requests that meet a job start or a frame end in one cycle
     - err_meet_push_start (PUSH in each cycle parity while the head job
       starts), err_meet_abort_check (ABORT 0 to 7 cycles after the PUSH that
       starts a job), err_meet_watchdog_end (17 budgets around the length of
       a job), err_meet_races
     -
     -
     - c_push_refused_at_start, c_abort_in_check, c_watchdog_at_frame_end
   * - Reset in mid-traffic and first access after reset
     - err_reset_mid_traffic, rst_phases_idle, rst_phases_traffic,
       cm_reset_traffic, rst_short_job and rst_short_unwind (resets of one
       and two rising edges in mid-job, with the queue halted and during an
       unwind, after saturated words were counted), every case from a random
       start state
     - test-regs, test-axi_rd
     -
     -
   * - Integration rate at 200-cycle latency
     - throughput_packed, throughput_cell_runs, cm_throughput_detect
       (Detect at L = 4)
     - test-axi_rd
     -
     -
   * - Clutter map modes, update and test (Init, Learn, Detect, Alone, Off,
       s = 1 and 8, Tc = 0 and 0xFFFFFF)
     - cm_frames_in_place and cm_frames_separate (Init and ten frames, each
       frame's clutter map compared when it ends), cm_modes_shift,
       cm_tc_limits
     -
     -
     - c_cm_done_*, c_cm_cell_*, c_cm_in_place_write
   * - Clutter map layout, chunks, partial last beats and 4 KB splits
     - cm_looks_ranges (L = 1 to 4, R = 66, 100, 129, 131), cm_cross_4k,
       cm_frames_separate
     -
     -
     - c_cm_partial_read, c_cm_partial_write
   * - Clutter test in the decision: pooled clutter test, Alone without a
       used estimator, a target over stationary clutter
     - cm_pooled (zero pooled region), cm_cc_alone (every training cell
       censored), cm_bright_patch (the spatial test misses the target and
       Alone finds it, both checked on the model)
     -
     -
     - c_cm_done_detect_pooled, c_cm_done_alone_pooled
   * - Mode changes between queued jobs
     - cm_mode_changes (exact burst counts per ARID and of writes, so an Off
       job with stale bases that moves clutter words fails), cm_modes_shift
     -
     -
     -
   * - Clutter reads and writes under flow control
     - cm_slow_reads (latency on ARID 2 alone, interleaved read data),
       cm_write_backpressure, cm_write_hold (map-write staging full while the
       row buffer takes words), cm_throughput_detect
     -
     -
     - c_cm_fifo_wait, c_cm_stage_full, c_fork_rowbuf_alone,
       c_fork_map_alone
   * - Interference tests: Absolute and Cross with one, two and four looks,
       flags known by construction, every column blanked, mask bytes
     - bl_abs_one_look, bl_abs_two_looks, bl_abs_four_looks,
       bl_cross_two_looks, bl_cross_four_looks, bl_raise_3db (3 dB over 16
       columns of one look at Ti = 1.5, exactly those columns blanked),
       bl_all_columns (Ti = 0), bl_off_equal (blanking on with no column
       blanked gives the records of IMODE Off)
     - test-intf
     -
     - c_blank_absolute_done, c_blank_cross_done, c_blank_every_column,
       c_blank_no_column
   * - Blanked cells in the windows and estimators
     - bl_edges (blanked columns at r = 0, R-1 and in targets' range windows),
       bl_est_ca_go_so, bl_est_cc, bl_est_os_cmld, bl_est_2d
     - test-winsum, test-os
     - formal-winsum, formal-os
     -
   * - Fusion with blanked looks (review finding 22) and pooled CA and CC
       (finding 24)
     - bl_fuse_and_or, bl_fuse_2of4, bl_fuse_false_alarms (false alarms over
       the blanked columns), bl_pooled_ca_cc
     -
     -
     - c_blank_look_gated, c_blank_pooled_suppressed
   * - Filter and offsets next to blanked columns (finding 25), record BLANK
     - bl_neighbours_one_look, bl_neighbours_two_looks (offsets against the
       double model)
     - test-gather
     -
     - c_blank_neighbour_differs, c_blank_record
   * - Clutter map with blanking (finding 26)
     - bl_cmap_init_detect (Init with blanking, then Detect frames)
     - test-cmap
     -
     -
   * - A cell whose range training cells are all blanked, with Td = 0
     - bl_empty_window_cmap (after an Init frame, Alone declares the cell
       with NOISE_ZERO and SNR 0x7FFF, and Detect gives no record there),
       bl_empty_window (no clutter map: CA, GO, SO and CC make no decision
       at the cell)
     -
     -
     - c_snr_noise_zero
   * - Two passes, config checks and job sequences (finding 23)
     - bl_config (every refused combination, alone and together),
       bl_back_to_back, bl_off_on, bl_after_off_slow_acks (pass 2 waits
       for late pass-1 acks after an Off job), bl_rate (pass-2 cycles a row)
     - test-intf
     - formal-ctl, formal-rowbuf
     - c_cfg_imode, c_cfg_icross, c_cfg_iest_wca, c_cfg_iest_pooled,
       c_cfg_ialign
   * - Errors, abort, watchdog and reset in each pass and between them
     - bl_err_map_write, bl_err_readback, bl_err_mask_write,
       bl_err_between (an error that lands after the tests), bl_abort_pass1, bl_abort_between, bl_abort_pass2, bl_watchdog_phases,
       bl_reset_pass1, bl_reset_pass2 (each followed by a blanking job that
       ends DONE and is compared)
     - test-intf, test-axi_wr
     -
     - c_error_pass1, c_error_between, c_error_pass2, c_error_mask_write,
       c_abort_*, c_timeout_*
   * - Stagger mode: resolution with two, three and four looks, every fold,
       offset carriers (review finding 30), M = 0, range walk and Doppler
       wrap
     - st_two_looks, st_three_looks, st_four_looks, st_every_fold_carriers
       (every fold from -7 to 7 with carriers 1 GHz apart), st_fold_zero,
       st_walk (look 1 at r-1 and r+1), st_wrap (bins near 0 and D-1),
       st_filter_off
     - test-dres
     -
     - c_st_done, c_st_resolved, c_resolved, c_fold_positive,
       c_fold_negative, c_step_minus, c_step_plus, c_st_all_matched
   * - Ghost folds (finding 27)
     - st_ghost_pair (two targets at one range a hypothesis step apart in
       look 1, both AMBIGUOUS)
     - test-dres
     -
     - c_st_ambiguous, c_ambiguous, c_st_unresolved, c_unresolved
   * - List and match tables at their limits (findings 28 and 29)
     - st_cap_one, st_cap_small (cap 1 and 3 keep the first look-0
       detections in scan order), st_cap_many (the cap reached with many
       detections at one range), st_table_overflow (nine and more look-1
       detections at one range)
     - test-dres
     - formal-dres
     - c_st_list_overflow, c_list_overflow, c_st_table_overflow,
       c_table_overflow
   * - Per-look filter lanes, blanking and the clutter map in stagger mode
     - st_lane_rules (tie rule and blanked neighbours on look 1),
       st_blank_look (a look blanked at the target's column does not take
       part), st_cmap_detect (clutter map in Detect)
     - test-winsum
     -
     - c_look_only, c_lane_blank_left_out, c_lane_tie_suppressed,
       c_look_blanked
   * - Stagger mode with every range training cell of look 0 blanked at a
       look-0 detection
     - st_empty_window_cmap (Alone lists the cell on its clutter test, and
       its record resolves with NOISE_ZERO and SNR 0x7FFF, while Detect
       gives no record there)
     -
     -
     - c_snr_noise_zero
   * - Stagger config checks and job sequences (finding 31)
     - st_config (SLOOKS, SPOOL, FUSE_K unused), st_alias_inside,
       st_alias_outside (just inside and outside the aliasing limit),
       st_after_normal, st_before_normal
     - test-regs
     - formal-ctl
     - c_cfg_slooks, c_cfg_spool, c_cfg_salias, c_alias
   * - Errors, abort, watchdog and reset during the scan and the resolve
       pass
     - st_err_snap_read (SLVERR on a snapshot read of the resolve-pass
       output), st_err_record_write (DECERR on a record write),
       st_abort_scan, st_abort_resolve, st_watchdog_resolve, st_reset_scan,
       st_reset_resolve (each followed by a stagger job that ends DONE and
       is compared), st_abort_watchdog_fold (an ABORT and a watchdog expiry
       while a job waits for its fold check)
     - test-dres, test-gather
     - formal-ctl
     -
   * - Held datapaths, whose first registers keep their value in jobs that
       do not read them
     - iso_estimator_walk, iso_mode_walk, iso_stagger_walk,
       iso_abort_os2d, and the hold assertions in every case
     - test-os, test-winsum, test-dres
     -
     - c_hold_unranked, c_hold_doppler_1d, c_hold_looks

The random seeds are drawn by ``dv/model/gen_random.py`` from the seed lists in
``dv/tests/cases/random``. Each seed is a whole case of several jobs queued back
to back, with every job field, scene and memory-model setting drawn within the
specification's limits. ``make test`` runs the 18 CI seeds and ``make
random-long`` the 100 seeds of the long list before a release.

The false-alarm and detection-probability targets are measured on the model
alone by ``make targets``, which the test run includes. The model is checked
bit for bit against the RTL by every case above.

The register file testbenches (``test-regs`` and ``test-angle_regs``) and the
register checkers take the queue depth from ``ANM_QUEUE_DEPTH`` and
``ANG_QUEUE_DEPTH`` in the defines and derive the pointer and count widths
(``QPTR_W``, ``QCOUNT_W``) from it as the register files do, where they used to
assume four entries and 3-bit counts. Both testbenches and the CFAR register
checker also check that the counts fit their STATUS fields. Those of the CFAR
block are three bits wide, so a depth above four is not supported.

Two-dimensional OS
------------------

OS2D and CMLD2D are checked at three levels: the os unit testbench against a
brute-force sort, the top-level cases against the model, and the os checker
and proof on the split itself.

The os unit testbench (``test-os`` and ``test-os-verilator``) compares every
bundle with its own sort of the union of the CUT's range training words and its
2*Td Doppler words, and computes k' = ceil(K*n/N) itself to fill the k' table.
Its columns look like rowbuf's, with each row's arms at a random rotation of
the 24 slots and noise in every slot outside them, which os must not read.
Words are drawn from the full 32-bit range, from 0 to 3 for ties, and from 0,
1, 2^32-2 and 2^32-1 for saturated words. The jobs are:

* range-only jobs, directed and 20 random;
* the jobs of review finding 21, Tr = 6, Td = 2, K = 12 and 14 at R = 13 and
  20, where k' exceeds the range words at r = 0 and r = R-1 of every row;
* every Tr from 1 to 32 with every Td from 0 to 8, K and Gr drawn;
* every K from 1 to N for (Tr, Td) = (1, 8), (6, 2), (32, 8), (3, 5) and
  (16, 0);
* 30 random 2D jobs, rows abandoned mid-way, and a reset in mid-row.

Every CUT of every row is checked, both range edges included.

The os checker asserts on every bundle of a 2D job that a right split was
found whenever k' <= n and that at most one split was taken. It also asserts
the rank of the result against the CUT's training words: fewer than k' words
are below Z and at least k' are at or below it. For CMLD2D the sum must equal
the sum of the c words below Z plus (k'-c) times Z.
``formal-os`` proves the sorting network and the split at a small size against
a brute-force merge.

Each top-level case below adds one property of the new estimators to the
comparison with the model.

==========================  ====================================================
Case                        What it shows
==========================  ====================================================
est2d_missing_ranks         OS2D and CMLD2D at r = 0 and r = R-1 with Tr = 6,
                            Td = 2 and K = 12 and 14, where k' exceeds the
                            range words (review finding 21)
est2d_td0_equal             OS2D and CMLD2D with Td = 0 write the same records
                            as OS and CMLD on the same maps
est2d_k_limits              K = 1 and K = N, so k' = 1 and k' = n
dir_wide_os2d               The largest window, Tr = 32, Gr = 4, Td = 8,
                            Gd = 3, with OS2D on one look at R = 512 and
                            CMLD2D on four looks pooled at R = 73, where one
                            cell has all 80 words of every look saturated
                            (n up to 80, n_p up to 320)
est2d_doppler_interferers   Interferers in the Doppler arms and in the range
                            arms, with the same scene under OS, OS2D, CMLD and
                            CMLD2D
est2d_thesis                The thesis scenarios at N = 16 and K = 12 with
                            Tr = 4 and Td = 4
cm_os2d_detect              OS2D as the spatial test of a clutter map job in
                            Detect
est2d_looks_fusion          Each 2D estimator with one to four looks under
                            k-of-L and pooled fusion
==========================  ====================================================

Four looks at R = 512 with the largest window take about 2.3 million cycles,
too long for CI, so ``make release-dir_wide_os2d_full`` runs them before a
release (OS2D under 2-of-4 fusion and CMLD2D pooled, with targets at the range
edges and in each other's Doppler arms).

``make targets`` measures the OS2D false-alarm rate at N = 16 (Tr = Td = 4,
Gr = Gd = 1) and K = 12 on homogeneous exponential maps with 512-cell rows,
edges included, at a design rate of 1e-4. It must lie within 10% of the OS
closed form for each cell's n and k', averaged over the cells.

Held datapaths
--------------

From release 2.0.2 a datapath that a job does not read is held. Its first
registers load only on the steps of a job that uses it, with the enable taken
from the job shadow (registered at job_clear) or from the step's valid, never
from a result of the path. Results, latencies and rates are those of release
2.0.1, so the model comparison of every case is unchanged and cannot tell a
held path from a switching one. The holds are therefore checked by assertions
of their own.

Each held path has a concurrent assertion in its unit's bound checker that its
first registers stay stable, or zero where the design loads zeros, while the
job does not use the path. Like the other checks of the bound checkers they
run in every simulation, top-level case and unit testbench alike, under
Verilator and in the simulator. The os, winsum, rowbuf, decide and cmap
checks work out from the job fields which paths a job uses, rather than from
the unit's enables. The intf, dres and gather checks use the unit's own job
registers (``mode_reg``, ``look_used``, ``look_on_reg``, ``stagger_reg``).
Where steps of the previous job can still be in a path after job_clear, its
assertion waits for them to leave, 24 cycles (the cell latency plus 8) in os,
2 in winsum and 3 for the look check of decide. The os hold checker compares
with ``!==``, so a register held at X from an unknown start counts as held.

.. list-table::
   :header-rows: 1
   :widths: 10 22 22 46

   * - Unit
     - Checker
     - Assertion
     - What it states
   * - os
     - ``anm_os_chk.sv`` (``anm_os_hold_chk``)
     - a_hold_unranked
     - In a job whose estimator is not OS, CMLD, OS2D or CMLD2D, the stage
       registers that the looks share and each look's lead registers, blank
       history, counts, window, select and bundle stay put.
   * -
     -
     - a_hold_doppler
     - Outside OS2D and CMLD2D jobs with Td != 0, each look's Doppler column
       and arm-mask registers, arms, sorted Doppler words, select lanes past
       the first and split tests stay put.
   * -
     -
     - a_hold_looks
     - In a ranked job, the range and Doppler paths of every look at or above
       L stay put.
   * -
     - ``anm_os_chk.sv`` (``anm_os_chk``)
     - a_window_step
     - A scan step reaches the windows of exactly the looks below L of a
       ranked job, two cycles later, and no window steps otherwise.
   * - winsum
     - ``anm_winsum_chk.sv``
     - a_censor_held
     - Outside CC jobs the censor keep bits of the column and lead words stay
       put.
   * -
     -
     - a_lp_held
     - The per-look row buses ws_lp_prev, ws_lp_cur and ws_lp_next stay put,
       apart from the looks below L of a stagger job.
   * - rowbuf
     - ``anm_rowbuf_chk.sv``
     - a_looks_outside_zero
     - On every scan step the words of the looks at or above L are zero.
   * -
     -
     - a_looks_outside_held
     - From the first step of a job those words stay put.
   * - decide
     - ``anm_decide_chk.sv``
     - a_hold_go_so
     - The operands of each look's cross products stay put outside GO and SO.
   * -
     -
     - a_hold_go_so_halves
     - The halves past the CA sum stay put outside GO and SO.
   * -
     -
     - a_hold_weighted
     - The weighted halves stay put outside WCA.
   * -
     -
     - a_hold_cc
     - The CC sums stay put outside CC.
   * -
     -
     - a_hold_os
     - The os fields stay put outside OS, CMLD, OS2D and CMLD2D.
   * -
     -
     - a_hold_idle_look
     - Every first operand register of a look at or above L stays put.
   * -
     -
     - a_hold_pooled
     - The pooled pair sums and the pooled table read stay put outside
       pooled jobs.
   * - cmap
     - ``anm_cmap_chk.sv``
     - a_cell_hold
     - In a job that does not write the map, the CUTs and blank flags at the
       input of the update stay put.
   * -
     -
     - a_test_hold
     - Outside Detect and Alone the clutter tests' copies of the CUTs and map
       words stay put.
   * -
     -
     - a_look_hold
     - The operands of a look at or above L keep their value or drop to zero.
   * - intf
     - ``anm_intf_chk.sv`` (``anm_intf_chk``)
     - a_floor_hold
     - After job_clear the floors Nf*D and their step registers stay put in
       a job that is not Absolute.
   * -
     -
     - a_sum_hold
     - The read-modify-write operands of the column sums stay put in a job
       without blanking.
   * -
     - ``anm_intf_chk.sv`` (``anm_intf_test_chk``)
     - a_column_hold
     - The column test sums stay put in every cycle without a column.
   * -
     -
     - a_look_hold
     - The Z of a look at or above L is zero.
   * - dres
     - ``anm_dres_chk.sv``
     - a_unused_prod_held
     - The r x rho product of a look that the job does not resolve keeps its
       value.
   * -
     -
     - a_unused_predict_held
     - The prediction of such a look keeps its value.
   * - gather
     - ``anm_gather_chk.sv``
     - a_match_held
     - The matched-cell fields of the issuer stay put outside stagger jobs.

A few checks that were there before now follow the holds. The os checker
expects bundles and window steps only from the looks that a ranked job reads
(a_latency, a_window_blank, a_looks_together), and its rank check covers the
looks below L. The per-look power checks of winsum (a_lp_looks, a_lp_fused)
apply to stagger jobs, which alone read those buses, and its running sums
expect the censored fields to be zero outside CC.

The decide, cmap, intf, gather and dres checks compare each register with a
copy of the cycle before, kept in the checker together with the job setting
of that cycle, and take neither from a reset cycle. A register may load from
the unknown start state before the reset has cleared the job settings, and a
``$stable`` under ``disable iff`` could then compare against that value in the
first cycle out of reset, as Verilator runs from a random start showed. The
compare is ``===``, so a register held at X from an unknown start counts as
held too.

The top-level cases write RHO = 0 for the looks they do not use, so the
products of those looks would be zero even without the hold, and only the
dres unit testbench exercises the dres assertions. The os unit testbench runs
ten jobs of the estimators that do not read os (CA, GO, SO, WCA and CC)
between ranked jobs, whose windows must start clean. The winsum testbench
draws CA, GO, OS or CC for each job, expects zero censored sums outside CC and
compares the per-look buses in stagger jobs only.

Four top-level cases queue jobs without a reset between them so that each held
path goes idle and is then used again. The jobs put targets on the first
cells they scan, at the range edges and on the Doppler wrap, so a path that
starts the next job that reads it from the wrong state changes a decision, a
record, a mask or the clutter map.

======================  ======================================================
Case                    What it exercises
======================  ======================================================
iso_estimator_walk      Ten jobs that walk the estimators and look counts,
                        OS2D (L = 4), CA (1), CMLD (2), GO (3), pooled CMLD2D
                        (4), WCA (2), OS (4), CC (1), SO (3) and OS2D (2),
                        each with its own window and ending on a bright
                        clutter patch in its last row
iso_mode_walk           Seven jobs that switch the clutter tests, the column
                        tests, pooled fusion and the look count. One in-place
                        clutter map is read by Detect, pooled Alone, pooled CC
                        Detect and GO Alone jobs with Off jobs between them,
                        and blanking goes Absolute, Off, Cross, Off, Absolute,
                        Off and Cross on the same jobs.
iso_stagger_walk        Seven jobs in and out of stagger mode, stagger
                        (L = 3), CA (4), OS (1), stagger (2), OS2D (2),
                        stagger (4) and CA (1), with look-0 targets of the
                        stagger jobs in the first and last rows and at the
                        range edges
iso_abort_os2d          An OS2D job (L = 4) and a pooled CMLD2D job (L = 4)
                        aborted in mid-scan, each followed by jobs that leave
                        the rank windows, Doppler arms and upper looks alone
                        (CA, CC) and then by one that uses them again. An
                        OS2D job between them fails its config check, and the
                        OS2D job behind it (L = 2) runs after RESUME.
======================  ======================================================

iso_abort_os2d is an abort case, so it is listed in ``dv/tests/sim_ci.tsv``
and also runs in the simulator from unknown state in CI. All four cases pass on
the release 2.0.1 design as well, which switched these paths in every job.
They guard the state that the holds leave for the next job, while the
assertions guard the holds themselves.

The angle block
===============

``anm_angle`` is verified against the angle block interface specification in
the same way as the CFAR block. Its reference model,
``dv/model/anm_angle_model.py``, computes every field of every angle record,
the config check and the read order bit-exactly from the specification, and a
double-precision path (NumPy's FFT on the same calibrated grid, offsets from
the double powers and the dB value from ``log10``) serves the accuracy figures.
``dv/model/angle_scene.py`` builds the channel data of each look from targets
in azimuth, elevation, Doppler bin, fold and Doppler offset over a virtual
array of 12 transmitters and 16 receivers whose elements overlap, so several
channels share a grid position, and every sample carries the transmit-slot
phase of its target's Doppler and fold. ``make test`` runs the model's own
tests (``model-test-angle``, 97 tests against facts that do not come from the
model, such as the FFT of an impulse and a tone, the neighbour rule at Ne = 1
and 2 and the phase that compensation removes).

A top-level case is a JSON file in ``dv/tests/cases/angle``.
``dv/model/gen_angle_case.py`` turns it into a memory image with the CFAR
records and snapshots, an APB script that loads the table banks and pushes the
jobs, and the expected angle records and results, and ``tb_anm_angle`` runs
it with the AXI memory model and the APB driver of the CFAR testbench. At the
end every angle record is compared with the model. For a job that ends BUS,
TIMEOUT or ABORTED the records below ``RESULT_RECORDS`` must match and those
at or above it may be written at most once. A DONE job must read each record
and each snapshot beat of a used look exactly once, and the two read IDs are
checked each in its own order, since the specification leaves their
interleaving free. ``make test`` (``test-angle-top``) runs every angle case and
three random seeds under one Verilator build from a random start state with
coverage on, and the cases of ``dv/tests/angle_sim_ci.tsv`` (every reset,
abort, watchdog, bus-error, config-error and requests-meet case, each with a
reason) also in the simulator from unknown state. ``make test-angle-top-all``
runs every case in the simulator too.

The chained testbench ``tb_anm_chain`` holds ``anm_cfar`` at 64 by 16 cells
and ``anm_angle`` on one memory image. A chained case
(``dv/tests/cases/chain``) builds a cube from the scene generator, runs the
CFAR job on the CFAR block and then the angle job on the records and
snapshots that the CFAR block wrote, and compares both blocks' outputs with
their models (``test-chain`` in ``make test``). The SNR field of the CFAR
record, which the angle record copies, is compared within 2 LSB there, as the
CFAR block's own cases compare it.

=============================  ==================================================
Feature                        Cases, tests and checks
=============================  ==================================================
Record count and grid sizes    count_1, count_4096, every grid_NAxNE case (16
                               sizes, two targets each, half with compensation
                               on), the fft unit testbench (impulses and a tone
                               at every bin of every size, random full-scale
                               grids against the model)
Looks used (finding 32)        looks_1to4, empty_records (a mask that leaves no
                               look, records whose looks are all blanked),
                               stagger_states (RESOLVED, AMBIGUOUS and
                               UNRESOLVED with MATCHED bits), chain_blanking,
                               chain_stagger
Compensation (finding 33)      comp_moving, comp_off_moving, chain_moving, the
                               calibration unit testbench (every setting of d,
                               DOFF, fold, rho, slots and S against the model)
Calibration and grid           chan_disabled (all-zero grid), chan_summed (every
                               channel on one position), coef_full_range
                               (saturation)
Peaks, offsets (finding 34)    peaks2_128x1, peaks2_16x2, adjacent_targets,
                               edge_wrap (wrapping neighbours and offsets), the
                               peak unit testbench (ties, plateaus, THR 0 and
                               65,535, P near 2^49)
Table banks (finding 35)       meet_queued_banks, meet_table_end, cfg_pos, the
                               register file unit testbench
Config check                   cfg_fields (every CFG_ERR bit, alone and
                               together), cfg_pos, cfg_check_time (the CONFIG
                               end cycle)
Bus errors                     err_record_read, err_snapshot_read,
                               err_record_write (SLVERR, DECERR and EXOKAY, a
                               second error while unwinding, an error on the
                               last write), each followed by a DONE job
Abort, watchdog and reset      abort_config_check, abort_mid_job,
                               watchdog_expiry, reset_mid_traffic (an APB
                               access in the first cycle after each reset),
                               reset_short_job and reset_short_unwind (resets
                               of one and two rising edges in mid-job, with
                               the queue halted and during an unwind)
Requests that meet             meet_push_full, meet_pop_empty, meet_abort_idle,
                               meet_abort_push, meet_irq_w1c, meet_table_end
Job-end bound                  bound_128x8 and count_1 against T_done, the
                               sequencer checker in every run
Throughput (finding 36)        throughput_ci in make test, make
                               test-angle-throughput-full before a release
=============================  ==================================================

The bound checkers of the angle units (``rtl/angle_checkers.f``) run in every
angle and chained case. They assert the handshakes between the units, the
grid buffers' ownership (cal writes a buffer only while it owns it, and the
fft reads and frees only buffers it owns), descriptors and records in index
order, snapshot reads only for the looks used, the CONFIG end cycle, the
watchdog cycle, the DONE and unwinding bounds, and the APB and AXI rules at
the ports.

``make targets`` (``targets-angle``, 2,000 random single targets in CI, and
``make targets-angle-full`` with 10,000 before a release) measures the
accuracy of the bit-exact model against the double-precision one. The peak
bins must equal those of the double FFT wherever its two largest bins differ
by more than the fixed-point error bound, which ``dv/model/angle_targets.py``
derives from the rounding of each twiddle product and the widths of the
specification, the offsets must lie within 2^-9 bin and the dB field within
2/256 dB. Each look's peak magnitude is drawn between 2^16 and 2^22. Below a
per-look peak of about 2^14 the rounding of the transform alone moves the dB
field by more than 2 LSB, so the figure holds for peaks above that.


Proofs
======

=============  ==============================================================
Job            Property
=============  ==============================================================
formal-axi_rd  No read beat is lost, duplicated or reordered, at most the limit
               of bursts is outstanding, and the first error is reported
formal-winsum  Each running sum of one look equals the recomputed window sum
formal-os      The sorted window stays sorted and holds exactly the window's
               cells. The sorting network sorts, and the split gives the
               k'-th smallest and the sum of the k' smallest of the union.
formal-rowbuf  No row slot still in use is overwritten
formal-ctl     Every job ends, done or in error, within the stated bound
=============  ==============================================================

The modes, sizes and run times of each proof are given in the verification
section of ``doc/architecture.rst``. The angle block has two proofs of its
own, both unbounded by k-induction, each with reach runs that must find
their goal so that the properties are shown not to hold vacuously.

==================  =========================================================
Job                 Property
==================  =========================================================
formal-angle_grid   The calibration unit never writes a grid buffer (RAM or
                    written flag) that the transform owns, writes only the
                    buffer it is filling, puts exactly 192 channels into a
                    buffer between its clear and its end, and offers only a
                    buffer filled since its release, for any legal grid,
                    one to four looks, free snapshot and table data, and
                    job clears and unwinds at any time (depth 2, about 40 s
                    of CPU with its three reach runs)
formal-angle_ctl    A job that fails its config check ends in cycle
                    T_chk + 3 exactly with no AXI command; an abort, bus
                    error or watchdog ends the job within the drain bound; no
                    command or descriptor is issued while unwinding; a job of
                    up to three records that nothing stops ends DONE within
                    T_done, with the units and the AXI peer abstracted to
                    fixed response times (R = W = 2, T_look = T_rec = 3) and
                    any looks and mask (depth 4, about 2 minutes of CPU with
                    its five reach runs)
==================  =========================================================

Cover points
============

The cover points are cover properties and one covergroup in the bound checkers
``rtl/checkers/anm_cover_chk.sv`` and ``rtl/checkers/anm_blank_cover_chk.sv``,
which every top-level run carries, and the cover properties of the clutter map
and os checkers. Verilator
counts them with ``--coverage-user``, and ``make coverage`` reads the counts from
the coverage data. Each one must be hit at least once, unless it is listed by
name in ``dv/tests/known_issues.tsv`` with the reason it is not hit yet.

=====================================  ==========================================
Cover point                            Hit when
=====================================  ==========================================
c_end_done, c_end_config, c_end_bus,   A job ends with that status
c_end_timeout, c_end_aborted
c_cfg_looks to c_cfg_calign            A CONFIG job end reports that bit of
                                       CFG_ERR (fifteen points)
c_err_cube_slverr, c_err_cube_decerr   SLVERR or DECERR on a cube or map
                                       read-back read
c_err_snap_slverr, c_err_snap_decerr   The same on a snapshot read
c_err_map_slverr, c_err_map_decerr     The same on a map write response
c_err_gather_slverr,                   The same on a snapshot or record write
c_err_gather_decerr                    response
c_err_cmap_rd_slverr,                  The same on a clutter map read
c_err_cmap_rd_decerr
c_err_cmap_wr_slverr,                  The same on a clutter map write
c_err_cmap_wr_decerr                   response
c_cap_reached                          A DONE job writes exactly CAP records
                                       with OVF clear
c_cap_exceeded                         A DONE job ends with OVF set
c_jobq_full                            The job queue holds four jobs
c_push_refused                         A PUSH to the full queue answers PSLVERR
c_push_refused_at_start                The same in the cycle the head job
                                       starts
c_abort_in_check                       An ABORT stops a job in its config
                                       check, before the table copy
c_watchdog_at_frame_end                The watchdog expires in the cycle the
                                       frame completes
c_fork_rowbuf_alone                    rowbuf takes a map word while the map
                                       writer stalls
c_fork_map_alone                       The map writer takes a map word while
                                       rowbuf stalls
c_lm_greater_dropped                   A declared cell is dropped by a greater
                                       neighbour
c_lm_tie_earlier_declared_dropped      A declared cell with no greater
                                       neighbour is dropped by an equal,
                                       earlier, declared one
c_lm_tie_earlier_undeclared_kept       A cell is kept beside an equal, earlier
                                       neighbour that was not declared
c_lm_tie_later_kept                    A cell is kept beside an equal, later
                                       neighbour
c_lm_tie_wrap_row_kept                 A cell in row 0 is kept beside an equal
                                       neighbour in row D-1 (which follows it)
c_lm_tie_wrap_row_dropped              A cell in row D-1 is dropped by an
                                       equal, declared neighbour in row 0
c_lm_single_row_tie                    A tie with D = 1
c_lm_two_row_tie                       A tie with the other row when D = 2,
                                       whose rows above and below coincide
c_lm_off_greater_kept                  With the filter off, a cell is kept
                                       beside a greater neighbour
c_roff_taken, c_doff_taken             A reported cell gets a range or Doppler
                                       offset
c_roff_skipped_edge                    A reported cell at a range edge
c_roff_skipped_not_peak,               A reported cell below a neighbour in
c_doff_skipped_not_peak                that axis
c_roff_skipped_flat,                   A reported cell at least as large as
c_doff_skipped_flat                    both neighbours with zero curvature
c_snr_noise_zero, c_snr_cut_zero,      A record with NOISE_ZERO, CUT_ZERO or
c_snr_both_zero                        both
cg_job                                 A DONE job of each estimator, look count
                                       (1 to 4) and fusion rule (k-of-L or
                                       pooled), 72 cross bins
c_os_split_0 to c_os_split_16          A CUT of an OS2D or CMLD2D job takes
                                       split j, j Doppler words and k'-j range
                                       words (seventeen points)
c_os_above_low, c_os_above_high        A 2D CUT within Tr+Gr cells of the low
                                       or high range edge takes every range
                                       word, so its split test reads rank
                                       nr+1 as plus infinity
c_os_below_low, c_os_below_high        A 2D CUT near either edge takes no range
                                       word, so its split test reads rank 0
                                       as minus infinity
c_hold_unranked                        A job that does not rank holds the os
                                       stage registers at a non-zero value
c_hold_doppler_1d                      The range path of look 0 moves in a
                                       ranked job without Doppler words
c_hold_looks                           The Doppler path of look 0 moves in a
                                       2D job with Doppler words and fewer
                                       than four looks
c_blank_absolute_done,                 A DONE job with IMODE Absolute or Cross
c_blank_cross_done
c_blank_every_column,                  A DONE blanking job with every (look,
c_blank_no_column                      column) pair blanked, or none
c_error_pass1, c_error_between,        An AXI error response in pass 1, between
c_error_pass2                          the passes or in pass 2
c_error_mask_write                     An error response to a mask write
c_abort_pass1, c_abort_between,        An ABORT in pass 1, between the passes
c_abort_pass2                          or in pass 2
c_timeout_pass1, c_timeout_between,    A watchdog expiry in pass 1, between the
c_timeout_pass2                        passes or in pass 2
c_cfg_imode, c_cfg_icross,             A CONFIG job end with that CFG_ERR bit,
c_cfg_iest_wca, c_cfg_iest_pooled,     IEST once for WCA and once for a pooled
c_cfg_ialign                           job with another estimator
c_blank_look_gated                     A k-of-L cell with a blanked look and a
                                       declaring one
c_blank_pooled_suppressed              A pooled cell in a column with a blanked
                                       look
c_blank_neighbour_differs              A declared cell with the filter on whose
                                       left neighbour column has another set
c_blank_record                         A record with a non-zero BLANK field
c_cfg_slooks, c_cfg_spool,             A CONFIG job end with that CFG_ERR bit
c_cfg_salias
c_st_done                              A stagger job that ends DONE
c_st_resolved, c_st_ambiguous,         A stagger record sent to gather in that
c_st_unresolved                        state
c_st_all_matched                       A four-look record with every other look
                                       matched
c_st_list_overflow,                    A stagger job that ends DONE with OVF, or
c_st_table_overflow                    with TOVF
=====================================  ==========================================

The resolve unit's checker (``rtl/checkers/anm_dres_chk.sv``) carries the cover
points of the resolve pass, which ``make coverage`` also requires.

=====================================  ==========================================
Cover point                            Hit when
=====================================  ==========================================
c_resolved, c_ambiguous, c_unresolved  An entry resolved in that state
c_fold_positive, c_fold_negative       A RESOLVED or AMBIGUOUS entry with a
                                       positive or a negative fold
c_step_minus, c_step_plus              A matched cell at range step -1 or +1
c_look_blanked                         An entry with a look that does not take
                                       part because its column is blanked
c_table_overflow, c_list_overflow      A ninth detection at one range, a
                                       look-0 detection beyond the cap
c_alias                                A SALIAS verdict
=====================================  ==========================================

EXOKAY, which the block treats as an error too, is injected by err_exokay and
err_exokay_cube but has no cover point of its own.

Coverage
========

``make coverage`` merges the coverage data of the Verilator runs of every
top-level case with ``verilator_coverage`` and writes
``build/coverage/report.txt``. It reports lines and branches of each unit of
``rtl/`` and the total, and the count of every cover point. The checkers and
the testbench are not counted. The target is 90% of lines and 90% of branches
for each unit and for the total, and the target fails when a figure is below
it, when a run failed (unless it is a known issue, whose data is then left
out), when data is missing or when a cover point was never hit.

``make coverage`` then runs ``make coverage-angle`` on the Verilator runs of
the angle cases, against ``rtl/anm_angle.f`` with the units of
``dv/coverage/angle_units.tsv`` and the exclusions of
``dv/coverage/angle_exclusions.txt``, into ``build/coverage-angle/report.txt``.
The same target of 90% holds for each angle unit (regs, ctl, cal, fft, peak,
the read master and the shared files) and for the total. The write master is
reported there but not held to the target, because the angle block drives
only its one-beat gather source, so the map packer, the clutter and mask
sources and multi-beat bursts never run in that build. The CFAR block's runs
hold it to the target. The cover points of the angle testbench
(``tb_anm_angle.sv``) cover every grid size, both banks, compensation on and
off, an empty record, a second peak present and absent, four looks, and each
way a job ends, and each must be hit.

The figures use what Verilator 5.052 counts with ``--coverage-line``:

* A line is a source line named by a statement-block point or a branch point
  (the body of an always or initial block, an ``if``, ``else if`` or ``else`` arm,
  a case item). It counts as hit when every point that names it was hit.
  Continuous assignments carry no line point, so files of wiring alone
  (``anm_cfar.v``, ``anm_os_pair_sum.v``) have no figure.
* A branch is one outcome of an ``if`` (taken, or not taken, also where no
  ``else`` is written) or of a conditional operator ``?:`` (true or false), in
  procedural code and in continuous assignments. Case items are counted as
  lines, not as branches.

Points are summed over the instances of a module, so a line counts as hit when
any instance ran it. Lines that cannot be reached, such as the default of a
case that lists every value, are listed in ``dv/coverage/exclusions.txt`` with
their reasons. The report checks that each listed line still reads as written
and still has a point, so an exclusion cannot silently drift onto other code.

Planted faults
==============

Each row of ``dv/mutants/mutants.tsv`` is a deliberate test bug: one operator
of one RTL line changed, applied by ``dv/mutants/run.py`` to a copy of the
tree and run against the row's test. ``dv/mutants/draw.py`` draws the rows
from the lines of the units listed in ``dv/mutants/units.tsv`` and only adds
rows to the table. Declarations, constant loads, loop headers and replication
counts are not drawn. A later feature draws from the lines it added or
changed (``--changed-since`` with the revision before it), half of them in
control units where such lines exist.

=========  ==============================================================
Rows       Drawn from
=========  ==============================================================
M01-M30    Every unit of release 1.0
M31-M46    Lines new or changed for the clutter map (8 control, 8 datapath)
M47-M54    Lines new or changed for OS2D and CMLD2D (2 control in anm_ctl,
           the only control unit changed, and 6 datapath)
M55        Lines changed by the two-stage clutter update sum
           (``--draw axi_wr,cmap_update --control 1 --datapath 1 --seed 17``);
           the only changed control line of the write master is a
           declaration, so no control row could be drawn
M56-M67    Lines new or changed for interference blanking (6 control in
           intf, rowbuf and ctl, 6 datapath in winsum, integ, os, decide and
           intf_test), ``--changed-since`` the revision of release 1.2.1
           with seed 1.3. M61 survived its first run, because no case queued
           a blanking job right behind an Off job while map write responses
           were late, and is killed by ``bl_after_off_slow_acks``, added for
           it. M64 is proved equivalent, since the tap of the blank delay line
           it changes is not read.
M68-M81    Lines new or changed for stagger mode (7 control in dres and
           ctl, 7 datapath in the fold and hypothesis parts of dres, winsum
           and peak), ``--changed-since`` the revision of release 1.3 with
           seed 1.4. M72 and M76 survived their first run and showed lines
           that did nothing: a three-cycle settle count before the resolve
           pass, which the wait for the insert stages already covers, and
           the reset of two job values of the fold unit, which nothing
           reads before a job loads them. Both were removed from the RTL,
           so their lines and rows left the table. The other 12 are killed.
           The stagger changes moved or rewrote the lines of eight earlier
           rows: M01, M12 and M61 follow their lines, M05 moves to the
           S_CHECK compare of the new verdict signal, M19, M20 and M30 to
           the neighbour rule that peak now shares between its lanes, and
           M70 to the insert-busy wait that replaced its line.
M82-M97    The angle block's units, every line of them being new (8
           control in angle_regs and angle_ctl, 8 datapath in angle_cal,
           angle_fft and angle_peak, ``--draw`` of the five angle units
           with seed angle-1). M88 survived and is proved equivalent: it
           changes the tied command length of read client 2, whose command
           valid the angle top ties low. The other 15 are killed, by the
           unit testbenches of regs, cal, fft and peak and, for the
           sequencer, by top-level angle cases (``mtest-angle_*``). When
           the two register files took one APB front end, M84 followed the
           error-capture reset into ``anm_apb_front``, and M01, M83, M85
           and M87 moved to the new lines of their text.
=========  ==============================================================

A row that survives must be waived with its reason or proved equivalent by
``make mutant-equiv ID=...``, or ``make mutants-ci`` fails.

A row's top-level cases run in the simulator from X, one at a time, and stop
at the first failure. ``dv/mutants/order.tsv`` names the cases that killed each
row when all of its cases were run (``make mutants-measure``), quickest first,
and those run ahead of the rest of the row's list. The cases are generated
once in the tree, and every copy runs them from there, because a planted
fault changes only RTL.

Hold faults
-----------

The hold assertions are shown to fail with deliberate test bugs of their own.
Each row of ``dv/mutants/holds.tsv`` takes the job or step enable out of the
one line that holds a path, in a copy of the tree, and names one test whose
jobs do not use that path. The test is a top-level case, run in the simulator
from X, or the unit's testbench (``test-dres``, from reset and from a random
start state). A case written ``vlt:NAME`` runs under Verilator from its random
start state instead. H08 needs that, because decide's os fields sit behind the
os unit's own hold. In a job that does not rank, the os bundle does not move,
so a copy of decide that loads its fields on every cell only shows a change
where its register and the bundle start apart, as they do from a random start. ``make hold-faults`` runs every row through ``dv/mutants/holds.py``
before a release. It is not part of CI.

Every test named in the table must first pass on the tree, or the run fails as
a whole, because a failure on a copy would then say nothing. A row passes only
when its test fails on the copy and the log carries the message of the row's
assertion. A copy that does not build, a line that is no longer found, a run
past the time limit (``MUTANT_LIMIT``, 1,200 s of wall-clock time) or a
failure with any other message fails the row. The README's measured results
give the result of the last run, and ``doc/signoff.rst`` its time.

=====  ======  ==============================================  ===================
Row    Unit    Enable removed                                  Test
=====  ======  ==============================================  ===================
H01    winsum  CC condition of the censor compares             ca_one_look
H02    winsum  Stagger condition of the per-look row buses     ca_one_look
H03    rowbuf  Clearing of the other looks by a look-0 write   ca_one_look
H04    decide  GO and SO condition of the cross operands       ca_one_look
H05    decide  GO and SO condition of the halves past the CA   ca_one_look
               sum
H06    decide  WCA condition of the weighted halves            ca_one_look
H07    decide  CC condition of the CC sums                     ca_one_look
H08    decide  OS condition of the os fields                   vlt:ca_one_look
H09    decide  Look enable (below L) of the operand loads      iso_estimator_walk
H10    decide  Pooled condition of the pooled sums             ca_one_look
H11    cmap    Map-writing condition of the cell operands      ca_one_look
H12    cmap    Clutter-test condition of the test copies       cm_modes_shift
H13    intf    Column valid of the column test sums            bl_abs_one_look
H14    intf    Look enable of the column test Z                bl_cross_two_looks
H15    intf    Absolute condition of the floor                 bl_off_on
H16    dres    Look enable of the r x rho products             test-dres
H17    dres    Look enable of the predictions                  test-dres
H18    gather  Stagger condition of the matched-cell fields    ca_one_look
H19    os      Ranked condition of the shared stages           ca_one_look
               (``look_rank_reg[0]``)
H20    os      Ranked condition of each look's range path      ca_one_look
               (``look_rank_reg``)
H21    os      2D condition of each look's Doppler path        iso_estimator_walk
               (``look_doppler_reg``)
H22    os      2D mask of the split's seen flags               est_os_cmld
H23    os      2D mask of the select lanes past the first      est_os_cmld
H24    os      Look count condition of the range path          est_os_cmld
H25    os      Look count condition of the Doppler path        est2d_missing_ranks
=====  ======  ==============================================  ===================
