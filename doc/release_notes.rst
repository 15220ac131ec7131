===============
Release notes
===============

Releases are listed newest first, and each builds on the one below it. The
figures of the current release are in the README's measured results, and how
they were run is on the sign-off page (``doc/signoff.rst``).


Release 2.0.4
=============

This release mends the checkers for a reset of one cycle, makes the
release synthesis fail on negative slack, and times the paths between units.
Its only logic change is in the angle block's top.

* Checkers. A reset of one rising edge fired the block's own checkers, because
  their sampled-value functions looked back across the reset and the
  simulator ran the attempts of the reset edge itself. Every disable clause
  now takes the reset as sampled at the edge, and every rule that looks back n
  edges requires those edges to be out of reset. The flags that hold rules off
  after a ``job_clear`` or an unwind are cleared by the reset. Four top-level
  cases reset for one edge in mid-job and during an unwind (``rst_short_job``,
  ``rst_short_unwind``, ``angle/reset_short_job``,
  ``angle/reset_short_unwind``). They failed before the mend, the angle
  cases in the simulator only.
* Synthesis. Every synthesis target, and the unit synthesis of each layout,
  fails on negative slack, on a negative layout estimate and on a clock that
  synthesis could not reach. ``make synth`` and ``make synth-angle`` are
  steps of ``make pnr``.
* Timing between units. ``make pnr`` lays out every instance of both tops at
  the size its top gives it (``anm_os`` at full size, and the angle block's
  read and write masters as units of their own), and ``make pnr-top-timing``
  times each block assembled from its routed units and their parasitics.
  The angle block's top now takes PREADY from its register file alone,
  because the AND gate with ``rst_n`` at the top left the ``rst_n`` to
  ``s_apb_pready`` path short of hold at BC. The APB front end already holds
  PREADY low in reset.
* Specifications. The interface specification gives the cycles in which a
  burst may still start after an unwind cause, the order of an ABORT and an
  error response in one cycle, the drain time in terms of the ports, a
  job-end example with response times measured at the ports, the outcome of
  an ABORT near a CONFIG end or after the last write response, what the SNR
  field is compared with and the fold check with D = 0. The angle
  specification gives the end of a job three cycles after its last record's
  write response, and the outcome of an ABORT in those cycles.

Release 2.0.3
=============

This release changes no logic. The README is now short, with the blocks, their
features, the build and one table of measured results. The release history has
moved to this page, the layout by unit and the details of the release runs to
the sign-off page (``doc/signoff.rst``), and the known issues to a page of
their own (``doc/known_issues.rst``). Every RTL module now opens with its
purpose and operation in at most four sentences, and a small module, checker,
testbench, script or make fragment with one line. What the longer headers
said is next to the code it explains, or was already in the architecture
pages. A few names were changed as the house style asks.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Unit
     - Name change
   * - ``anm_os_sort``
     - ``STAGES`` defaults to 5, the value that ``anm_os`` passes
   * - ``anm_os``
     - ``rank_reg`` is gone, and the shared step valid reads
       ``look_rank_reg[0]``. ``train_end_reg`` and ``guard_end_reg`` are gone
       too, because ``arm_max_reg`` and ``lag_in_age_reg`` always hold the same
       values, and the selects read those. ``blank_count`` is now
       ``blank_count_reg``
   * - ``anm_os_arms``
     - ``SLOT_W`` defaults to ``ANM_POWER_W``, the width its instance passes
   * - ``anm_rowbuf``
     - ``s1_lead_odd_reg`` is gone, and its readers take ``s1_lead_col_reg[0]``,
       which always holds the same bit
   * - ``anm_cmap_update``
     - The ports are named for their use: ``update_cut`` and ``update_word``
       (was ``word``) feed the update, ``test_cut`` (was ``cut``) and
       ``test_word`` the clutter tests. The wire in ``anm_cmap`` and the
       checker's ports follow
   * - ``anm_dres``, ``anm_dres_store``
     - The localparam ``WORD`` is now ``WORD_W``
   * - ``anm_decide``, ``anm_mulcmp``, ``anm_ctl``, ``anm_regs``,
       ``anm_axi_split`` and the angle block
     - Literal widths and defaults are written with the named width of the
       same value (for example ``ANM_PIDX_W``, ``ANM_NLOOK_W``, ``ANM_LOOK_W``,
       ``ANM_APB_ADDR_W``, ``ANM_CELL_BEATS``, ``ANM_APB_STRB_W``,
       ``ANG_COEF_W`` and ``ANG_LOG2_W``)
   * - Checkers and proof harnesses
     - Registers take the ``_reg`` suffix (the os hold checker's previous
       values, the os and winsum harnesses' job fields)

The scan for the same kinds of names left these alone.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Name
     - Reason
   * - ``sh_wr_addr`` is ``[8:0]`` in ``anm_cfar`` and ``anm_ctl`` and
       ``ANM_PIDX_W`` wide in ``anm_decide``
     - The same width. It was found after the layout of this release had
       started, and it is left for the next change of those files
   * - Job field widths (Tr, Gr, Td), the window tag and age widths of
       ``anm_os`` (7), ``T_W`` (5), the AXI attribute widths, the 32-bit
       watchdog and record words, and the map pitch shift (11)
     - No define has that meaning
   * - ``11'd1`` in ``anm_os`` (row M24), ``{29'd0, job_looks}`` in
       ``anm_decide`` and ``anm_winsum`` (M26, M80) and ``{5'd0, ...}`` in
       ``anm_winsum_arm`` (M17)
     - Planted-fault lines, which keep their text
   * - Memories and register arrays without the suffix (``jobq_mem``,
       ``jobq_tail_mem``, ``resq_mem``, the FIFO and RAM wrapper arrays)
     - Memories, named as such
   * - Unit outputs driven straight from registers (``ws_*``, ``dc_*``)
     - Port names of the units, used across the top and the documents
   * - Copies kept on purpose (``weight_a_local_reg`` in ``anm_decide_est``,
       the twiddle copies of ``anm_angle_fft_stage``, the read copies of
       ``anm_angle_cal_grid``, the threshold copies of
       ``anm_angle_peak_finish``, the size copies of
       ``anm_angle_peak_search``)
     - Fanout and timing copies, marked to be kept
   * - ``q_reg`` of ``anm_dres_fold``, and the look and fold counts registered
       in both ``anm_dres`` and ``anm_dres_fold``
     - ``q_reg`` is derived from ``doppler_reg`` rather than equal to it, and
       merging the counts would change the ports
   * - ``init_multiply`` and ``init_add_base`` in ``anm_ctl``, and the two
       ports ``ctl_unwinding`` and ``unwind``, which carry one value
     - Wires, not registers, and the ports are wired into the register file
       and the checkers
   * - Defaults that the instances set to different values (the select,
       window and split of ``anm_os``, ``anm_winsum_delay``, ``anm_mulcmp``,
       ``anm_fifo``, the RAM wrappers and ``anm_axi_split``)
     - No one value is in use
   * - The checkers' own model state (``anm_cmap_chk``, ``anm_dres_chk``)
     - State of the checker's model, not of the design

Every RTL file whose text changed other than in comments was checked against
release 2.0.2 with a one-off equivalence check in Yosys, which is not one of
the project's targets. The check reads the 2.0.2 and 2.0.3 RTL of the unit
that holds the file, at full size and flattened, with the RAM macros as black
boxes. ``equiv_make`` pairs the signals by name, and ``equiv_struct``,
``equiv_simple`` and ``equiv_induct`` prove every pair equal. The same check
failed, as it should, on two changed copies (two inputs of a multiplexer in
the top swapped, and a reset value in the clutter update changed).

.. list-table::
   :header-rows: 1
   :widths: 46 24 30

   * - Files changed other than in comments
     - Checked as
     - Pairs proved equal
   * - ``anm_angle.v``, ``anm_angle_cal.v``, ``anm_angle_cal_channel.v``,
       ``anm_angle_ctl.v``, ``anm_angle_fft.v``, ``anm_angle_fft_reorder.v``,
       ``anm_angle_regs.v``
     - ``anm_angle``, the whole block
     - 85,634 of 85,634
   * - ``anm_axi_split.v``
     - ``anm_axi_rd``, ``anm_axi_wr``
     - 9,183 and 13,669, all
   * - ``anm_cmap.v``, ``anm_cmap_update.v``
     - ``anm_cmap``
     - 18,896 of 18,896
   * - ``anm_ctl.v``
     - ``anm_ctl``
     - 2,501 of 2,501
   * - ``anm_decide.v``, ``anm_mulcmp.v``
     - ``anm_decide``
     - 35,392 of 35,392
   * - ``anm_dres.v``, ``anm_dres_store.v``
     - ``anm_dres``
     - 26,508 of 26,508
   * - ``anm_regs.v``
     - ``anm_regs``
     - 13,130 of 13,130
   * - ``anm_rowbuf.v``
     - ``anm_rowbuf``
     - 21,430 of 21,430
   * - ``anm_os.v``, ``anm_os_arms.v``, ``anm_os_sort.v``
     - ``anm_os``, as described below
     - 110,291 of 110,291 at ``MAX_TR=4``, 181,847 of 182,265 at full size
   * - ``anm_cfar.v`` and ``anm_angle.v`` (comments only in the first)
     - Each top with its units as black boxes
     - 11,768 and 3,118, all

The units whose files changed in comments alone were checked the same way
(``anm_winsum`` 64,614 pairs, ``anm_peak`` 15,076, ``anm_intf`` 10,839,
``anm_gather`` 4,457 and ``anm_integ`` 2,968, all proved).

``rank_reg`` and ``look_rank_reg[0]`` of ``anm_os`` hold the same value in the
block, but not in the unit alone. A job word with L = 0 at ``job_clear``
loads ``rank_reg`` with 1 and ``look_rank_reg[0]`` with 0. The sequencer
refuses L = 0 in its configuration check and ends such a job before any scan
step, so ``sc_valid`` never meets it and the block behaves as before. We
therefore compare release 2.0.3 with the 2.0.2 RTL of ``anm_os`` in which the
one line ``s1_valid_reg <= sc_valid & rank_reg;`` reads ``look_rank_reg[0]``.
The check also names ``arm_max_reg``, ``lag_in_age_reg`` and
``blank_count_reg`` of release 2.0.3 as ``train_end_reg``, ``guard_end_reg``
and ``blank_count``, so that induction can pair the registers that were
merged or renamed. At ``MAX_TR=4``, the size that ``make pnr`` lays out, all
110,291 pairs are proved, in 26 minutes. At full size ``equiv_simple`` proves
181,847 of the 182,265 pairs. The other 418 are the merged and renamed
registers and the ranks and counts that read them, the same pairs that need
induction at ``MAX_TR=4``. The whole check timed out after an hour, and the
induction on their cone alone had not ended after 30 minutes, so the full-size
check is undecided and stands in the known issues.

The planted-fault and hold-fault rows moved with their lines (68 of the 95
planted-fault rows, 15 of the 25 hold rows and 7 of the 38 coverage
exclusions), and none left the tables. M46 and M50 keep their lines with the
new port and register names in their text. Hold row H19 removed the enable
on ``rank_reg <= job_rank;``, a line that is gone, so it now removes the same
enable where it is read (``s1_valid_reg <= sc_valid;`` in place of
``s1_valid_reg <= sc_valid & look_rank_reg[0];``), and ``ca_one_look`` still
catches it with the row's message.

For this release ``make pnr`` ran once on the final tree, 33 minutes for all
19 units, both syntheses and both gate-level runs. ``make ci`` ran from a
clean clone on two cores, and ``make hold-faults``, ``make test-full``,
``make test-full-frame``, ``make random-long``, ``make test-angle-top-all``
and the release case ``dir_wide_os2d_full`` ran on the final RTL. Every unit
laid out as before, with ``anm_os`` a little different because it lost its
duplicate registers. The full synthesis of the CFAR block gave 962,699 cells
and +25.4 ps (``anm_winsum`` lead-sum pipeline) against 959,038 cells and
+76.3 ps for release 2.0.2, with the same logic. The full-size layout of
``anm_os``, ``make random-angle-long``, ``make test-angle-throughput-full``
and ``make targets-angle-full`` were not run again, because the logic did not
change.


Release 2.0.2
=============

This release adds no feature. The datapaths that a job does not read now hold
still. The first registers of such a path load only on the steps of a job that
uses it, so the logic behind them sees constant inputs and does not switch.
Each enable is a bit that the unit registers from the job word at
``job_clear``, or the valid of the step, and none comes from a result of the
path. No clock is gated. Results, latencies, rates and the specification's
cycle bounds are unchanged, and a held window starts the next job that reads
it as it would after a reset. The architecture page describes the design
(Holding unused datapaths).

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - Unit
     - Held path
     - Loads only in
   * - ``anm_os``
     - Range side of each look: lead registers, blank history, stage 3 and 4
       registers, the window step and the select's input
     - Steps of OS, CMLD, OS2D and CMLD2D jobs, looks below L
   * - ``anm_os``
     - Doppler side of each look: the column and arm-mask registers ahead of
       the arm rotation, and so the rotation, the sorting network, lanes 1 to
       16 of the split select and its tests against Doppler words
     - Steps of OS2D and CMLD2D jobs with Td above 0, looks below L
   * - ``anm_winsum``
     - Censor compares, and with them the censored sums and counts
     - CC jobs
   * - ``anm_winsum``
     - Per-look row buses ``ws_lp_*`` (cleared at ``job_clear``) and the words
       written into their delay
     - Stagger jobs
   * - ``anm_decide``
     - Operands of the GO and SO cross products, the WCA halves, the CC sums
       and the os fields
     - Valid cells of jobs whose estimator reads them, looks below L
   * - ``anm_decide``
     - Halves after the CA sum
     - GO and SO jobs
   * - ``anm_decide``
     - Pooled pair sums and the pooled threshold read
     - Pooled jobs
   * - ``anm_cmap``
     - Cell operands of the update (cleared at ``job_clear``)
     - Jobs that read or initialize the clutter map
   * - ``anm_cmap``
     - The clutter tests' copies of the CUTs and map words, zero otherwise
     - Detect and Alone jobs
   * - ``anm_intf``
     - Column test sums and pair minima
     - Columns under test
   * - ``anm_intf``
     - Floor Nf*D, zero otherwise
     - Absolute jobs
   * - ``anm_intf``
     - Z of each look, zero otherwise
     - Looks below L
   * - ``anm_dres``
     - r x rho products and fold predictions of each look
     - Looks below L
   * - ``anm_gather``
     - Matched-cell fields of the record
     - Stagger jobs

``anm_rowbuf`` needed no change, because looks at or above L already reach its
scan outputs as zero. Its checker now asserts this. A few paths still switch
in jobs that do not read them.

.. list-table::
   :header-rows: 1
   :widths: 14 36 50

   * - Unit
     - Path
     - Reason
   * - ``anm_peak``
     - Lane decision history
     - An enable added 2,887 cells and took the unit's slack from +489.8 ps to
       +129.8 ps in unit synthesis, for a narrow register
   * - ``anm_winsum``
     - OR gates in front of the censor compares, and the multiplexers in front
       of ``ws_lp_*``
     - Their data inputs are the words that feed the fused powers in every job.
       The compares and buses behind them hold
   * - ``anm_decide``
     - ``dc_lp`` delay
     - Its input is constant outside stagger jobs, because ``ws_lp_*`` hold
   * - ``anm_decide``
     - Per-look tests in pooled jobs
     - Their flags go into the record's look mask
   * - ``anm_decide``
     - SNR and CA sums, clutter gating bits
     - Read in every job, or narrow
   * - ``anm_cmap``
     - Pooled clutter test in Detect and Alone jobs that are not pooled
     - Its flag is an output of the unit in every job with clutter tests
   * - ``anm_cmap``
     - Tag bits
     - Narrow
   * - ``anm_intf``
     - Column-sum lane adders of looks that a map word does not write
     - Each read-modify-write adds across the whole RAM word
   * - ``anm_dres``
     - Multipliers of looks at or above L
     - Their row input is shared with the looks in use. Their product registers
       hold
   * - ``anm_os``
     - k' table write
     - Once a job, not once a step

Each held path has a concurrent assertion in its unit's bound checker that its
first registers stay stable, or at zero, while the job does not use it. Like
the other checkers, they run in every simulation, under Verilator and in the
simulator alike. ``make hold-faults`` runs the 25 rows of
``dv/mutants/holds.tsv``, each of which removes one enable in a copy of the
RTL. A row passes when its test passes on the tree and fails on the copy with
the row's assertion message. Four top-level cases (``iso_estimator_walk``,
``iso_mode_walk``, ``iso_stagger_walk`` and ``iso_abort_os2d``) walk the
estimators, look counts, clutter and interference modes, stagger mode and
aborts from job to job, so that a held path that starts the next job from the
wrong state changes a decision, a record, a mask or the clutter map. They also
pass on the release 2.0.1 RTL, so the assertions, not these cases, check the
holds themselves.

The table gives unit synthesis (``make synth-unit UNIT=...``, slow corner,
3,125 ps) of both releases, with the release 2.0.1 RTL synthesized again for
this comparison, and ``make synth`` of the whole CFAR block. The worst path of
the whole block in release 2.0.1 was in the ``anm_winsum`` lead-sum pipeline.

=====================================  ============  ============  ============  ============
Unit                                   Cells, 2.0.1  Slack, 2.0.1  Cells, 2.0.2  Slack, 2.0.2
=====================================  ============  ============  ============  ============
``anm_os`` (full size, ``MAX_TR=32``)  392,806       +281.8 ps     394,335       +319.0 ps
``anm_winsum``                         139,943       +151.2 ps     143,244       +150.3 ps
``anm_decide``                         108,375       +69.8 ps      111,727       +175.9 ps
``anm_dres``                           73,612        +172.2 ps     74,023        +191.0 ps
``anm_cmap``                           37,858        +176.9 ps     38,817        +295.2 ps
``anm_intf``                           31,757        +388.6 ps     31,650        +312.1 ps
``anm_gather``                         9,336         +260.3 ps     9,317         +408.3 ps
``anm_cfar`` (``make synth``)          947,517       +25.4 ps      959,038       +76.3 ps
=====================================  ============  ============  ============  ============

Most units grow slightly with the added registers, while ``anm_intf`` and
``anm_gather`` come out a little smaller. The worst path of ``anm_intf`` is now
the floor's shift and add (``floor_bits_reg`` to ``floor_reg``), whose load the
hold changed. ``anm_peak`` and ``anm_rowbuf`` did not change.

The register files' unit testbenches and bound checkers now take the queue
depth and the widths of the queue counts from the defines, as the RTL does.
The STATUS fields of ``anm_regs`` are 3 bits wide, so a depth above four is not
supported, and its checker asserts that the counts fit.

The first ``make pnr`` run on the new RTL routed 18 of the 19 units.
``anm_gather``, which had routed clean at 31% utilization and a placement
density of 0.45, left 77 spacing faults at a register file edge once its
matched-cell fields were held, and 1 at a density of 0.40. Its four register
files are now placed in columns by ``syn/macro_columns.tcl``, as in the angle
units, and it routes clean.

The planted-fault rows kept their lines. 32 rows moved to the new line numbers
of their unchanged lines, and no row was left without its line. The
equivalence proofs of M22, M47 and M64 were remade so that each fails on a
non-equivalent control change of its line. They flatten the design, keep the
tap outputs they reason about, and read every file the unit now needs (the
earlier M64 job no longer read the RAM wrapper of the winsum unit). M22 and
M64 were proved again on the release 2.0.2 RTL.

For this release ``make pnr`` ran once on the final tree and laid out all 19
units, then ran ``make synth``, ``make synth-angle``, ``make gate`` and ``make
gate-angle``, and ``anm_os`` was laid out at full size as well. ``make
test-full``, ``make test-full-frame``, ``make random-long``, ``make
test-angle-top-all``, ``make hold-faults`` and the release case
``dir_wide_os2d_full`` ran on the final RTL. ``make random-angle-long``,
``make test-angle-throughput-full`` and ``make targets-angle-full`` were not
run again, because no RTL of the angle block changed. CI on two cores took 66
minutes 27 seconds. The fold resolution figure of release 1.4 stays below its
target, and CI on two cores stays above its aim.


Release 2.0.1
=============

Every unit of both blocks now goes through ``make pnr`` clean. The
calibration, transform and peak units of the angle block, which left router
spacing faults at the pin edges of their register files in release 2.0, route
with their macros placed by a script of our own (``syn/macro_columns.tcl``).
It stacks the register files in columns with every pin edge facing a 20 um
channel of standard cells and puts each pin halfway between two M5 tracks. No
memory changed.

The two register files now share one APB front end, ``anm_apb_front``, which
holds the access rules, the control registers, the job queue pointers, the
result queue, the interrupt and the error capture. Each register file keeps
only its own map, job words and tables. Neither register map nor any behaviour
at the ports changed. One-off equivalence checks with Yosys, which are not
part of the project's targets, showed both register files equal to release 2.0
from any state in which their matched registers agree, and every case of both
blocks passes as before.

Every unit of both blocks was laid out again, and ``make synth``, ``make
synth-angle``, ``make gate`` and ``make gate-angle`` ran on the final RTL.
``make test-full``, ``make test-full-frame``, ``make random-long``, ``make
test-angle-top-all`` and ``make random-angle-long`` ran before the last
clean-up of the register files, which names each queue depth once and takes
the APB rules from the front end's own outputs. That clean-up was checked the
same way (both register files again equal to release 2.0), and the layouts of
both register files, the syntheses, the gate-level runs, ``make test`` and
``make coverage`` ran after it. ``make test-angle-throughput-full`` and ``make
targets-angle-full`` were not run again, because no unit of the angle block's
datapath changed. The angle block's synthesis gave +244.5 ps of slack on the
timed netlist and +240 ps by the layout estimate. CI on two cores took 71
minutes 3 seconds and 8,395 s of CPU time.


Release 2.0
===========

This release adds the angle block, ``anm_angle``, a second top beside the CFAR
block, with its own specification, register header, reference model,
testbenches, proofs and planted faults. A scene can run through both blocks in
one testbench (``tb_anm_chain``), the CFAR block writing the records and
snapshots that the angle block then reads.

The CFAR block is unchanged in function from release 1.4. The ports of the
Doppler resolve units and the interference compare are now sized from named
counts, a label with nothing under it was removed, and three directed cases
declare a cell whose range training cells are all blanked. The parabolic
divider that both blocks use gained two parameters, a value width and an
optional split of each carry chain for the wider angle powers, whose defaults
leave the CFAR block's divider as it was.

Each unit of the angle block was laid out with ``make pnr-unit``, and ``make
synth-angle`` and ``make gate-angle`` ran on the final RTL. The register file
and the sequencer routed clean with no negative slack and were proved equal to
their RTL. The calibration, transform and peak units met the clock after
layout but left router spacing faults at the pin edges of their register-file
macros in every setting tried. The angle block's synthesis gave +264.7 ps of
slack on the timed netlist and +97 ps by the layout estimate. The CFAR block's
units were not laid out again, and ``make synth`` was not run again, because
their RTL changed only in how the widths of ``anm_dres`` and ``anm_intf`` are
written and in the parameters of the shared divider. One-off equivalence
checks with Yosys showed the resolve units and ``anm_intf`` equal to release
1.4 at small sizes, and the divider's default build equal to release 1.4 at the
CFAR width. ``make test-full-frame``, ``make random-long`` and the angle
block's release runs (``make test-angle-throughput-full``, ``make
random-angle-long``, ``make test-angle-top-all``, ``make targets-angle-full``)
ran for this release. CI on two cores took 63 minutes.


Release 1.4
===========

This release adds Doppler ambiguity resolution between looks with staggered
chirp timing. In stagger mode the looks have different chirp periods and
carriers, so one velocity folds into a different Doppler bin in each look.
Each look detects on its own, with its own spatial and clutter tests, blanking
and local-maximum filter. A new unit, ``anm_dres``, keeps the look-0
detections in a list in scan order and the other looks' detections in match
tables. After the scan it tests each look-0 detection against the fold
hypotheses -M to M, with constants formed at job start from the job's bin
ratios, and writes its record in list order with the fold, the state and the
matched cell and snapshot of every other look.

A job with stagger mode off runs as in release 1.3, apart from the SNR code of
a cell with no training cells left. Seed 1061 of ``make random-long`` found
that the SNR unit gave 0x8000 instead of 0x7FFF for a stagger record whose
look-0 training cells were all blanked and which the clutter test alone
declared. The one-line fix in ``anm_snr`` changes only cells with no training
cells and a non-zero CUT.

``make pnr-unit`` laid out the new unit and every changed one (``anm_dres``,
``anm_winsum``, ``anm_decide``, ``anm_peak``, ``anm_gather``, ``anm_regs`` and
``anm_ctl``), and ``make synth`` and ``make gate`` ran after them. With the
stagger fields ``anm_gather`` left 378 spacing faults at a register file edge
at 31% utilization, and other utilizations from 24% to 35%, other macro halos
and an aspect ratio of 0.6 left faults too. At 31% with a placement density of
0.45 it routed clean. ``make test-full-frame`` passed, ``make test-full``
passed apart from the fold resolution figure, and ``make random-long`` passed
after the SNR fix. The fold resolution figure is below its target.


Release 1.3
===========

This release adds interference detection with cell blanking. A chirp from
another radar raises the floor of whole range columns of one look. A job can
test every range column of every look on its clipped column sum, against a
calibrated floor (Absolute) or against the other looks (Cross), and blank the
columns that fail. A blanking job runs in two passes. The first integrates the
cube and writes the maps while a new unit, ``anm_intf``, sums the columns.
Then the tests run and a mask of the flags is written, and the second pass
reads the maps back and runs the CFAR with the blanked cells left out of every
estimator and of the decisions of their look. A job with blanking off runs as
in release 1.2.1.

``make pnr`` was run as its parts, ``make pnr-unit`` for the new unit and every
changed one (all but ``anm_axi_rd``, whose RTL and layout were those of
release 1.2), then ``make synth`` and ``make gate``. ``anm_gather`` routed
clean at 31% utilization. ``make test-full``, ``make random-long`` and ``make
test-full-frame`` passed.


Release 1.2.1
=============

This release fixes two faults of release 1.2. The write master now presents W
beats from the cycle it presents their AW, where it used to wait for AWREADY.
That would hang against a slave that holds AWREADY until it sees W, which AXI4
allows. The clutter update now takes the high half of its 64-bit sum a stage
after the low half, so synthesis of the whole design meets the clock.

The test flow was also made shorter. Each case runs once under Verilator, the
simulator runs are cut to the listed cases, the Verilator builds' functions are
split, the longest cases start first, and the planted-fault copies share one
set of generated cases. Every release check of ``make pnr`` passed.


Release 1.2
===========

This release adds the two-dimensional OS and CMLD estimators (OS2D and
CMLD2D), which rank the Doppler arms of the cross together with the range
arms. Every unit was routed with no DRC violation and no negative slack at
the slow and fast corners, each routed netlist was proved equal to its RTL, and
the synthesized netlist passed a top-level case from unknown state. The
full-size ``anm_os`` was laid out with 438,711 cells, +593.5 ps of WC setup
slack and +6.6 ps of hold slack at the slow corner. The synthesis of the whole
design missed the clock by 13.0 ps on its timed netlist at one path of the
clutter update, which release 1.2.1 fixed. Planted fault M47 was proved
equivalent.


Release 1.1
===========

This release adds the clutter-map CFAR across frames. Every release check of
``make pnr`` passed, the synthesis of the whole design included. The test flow
generates each case once, caches the simulator's compile and stops each
planted fault at its first kill.


Release 1.0
===========

The first release contains the integration, the row band, the CA, GO, SO,
weighted CA, cell-censored CA, OS and censored-mean estimators, fusion across
looks, the local-maximum filter with offsets and SNR, the detection cap, and
error capture, abort, watchdog and unwinding. Every feature of the interface
specification was built and ran at the top level, every release check of
``make pnr`` passed, and CI ran lint, elaboration, the tests, coverage, the
proofs and the whole planted-fault table.
