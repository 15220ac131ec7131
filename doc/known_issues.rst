==============
Known issues
==============

Every feature of both specifications is built and runs at the top level, and
no known issue corrupts data or hangs either block. One target is missed, CI
on two cores runs past its aim and past 100 minutes, and the other issues are limits of the proofs,
the layout and the tests, each with the reason it stands and what covers the
gap.

A test that fails for one of these reasons is also listed in
``dv/tests/known_issues.tsv``, which the summary scripts read so that they
report it as a known issue rather than a failure. That file holds one test,
``targets-stagger``, for the fold resolution figure in the first row.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - The stagger fold resolution of ``make targets`` (two looks, rho = 17/16,
       D = 256, M = 7, tau = 1.25 bins, 20 dB) is 98.89% of 10,010 targets
       against the 99% target (``targets-stagger``)
     - No target is resolved at a wrong fold. 108 are AMBIGUOUS and 3
       unresolved. A look-1 false alarm at the design rate of 1e-4 that lands
       within tau of a wrong fold's prediction is a second accepted hypothesis,
       and the rule of review finding 27 then reports the record as ambiguous.
       The measured false-alarm rate predicts 1.02% of such records, and 1.08%
       were seen
   * - CI takes 105 minutes 30 seconds pinned to two cores (``.ci/run`` from a
       clean clone with an empty HOME, nothing else running), above the aim of
       half an hour and above the 100 minutes that we hold a two-core run to.
       With the release runs on the other six cores it took 126 minutes 29
       seconds
     - The test step is 60% of the CPU time. Most of it goes to the 199
       top-level Verilator runs of the CFAR block, its 76 simulator runs from
       unknown state and the Verilator build of its testbench, and ``anm_os``
       takes about 45% of a run's time. The machine of that run was slow: the
       same proofs took 1,097 s of CPU time against 613 s for release 2.0.3,
       whose CI took 80 minutes 43 seconds. The long runs stay in release
       targets (the full throughput, the long random regressions, every case in
       the simulator and the accuracy sweep over 10,000 targets), each with a
       shorter form in CI that still measures its figure
   * - Layout is unit by unit, and neither whole top is laid out. The wires
       between units and the glue cells have no layout, the routed part of each
       boundary net inside its unit is not annotated in the assembled timing,
       and the clock tree at the top is not built
     - ``make pnr-top-timing`` times each block assembled from its routed units
       and their parasitics. It takes the top's clock tree to balance the
       units' latest sinks exactly, and asks every path through a unit
       boundary to keep 400 ps of setup slack for the wires it leaves out,
       which is not measured. The worst such path keeps +696.1 ps
       (``anm_cfar``, WC). Hold through a boundary is checked without wire
       delay, with the hold uncertainty of the SDC (20 ps) as the only margin
       for the skew of a real tree. The worst such path keeps +4.9 ps
       (``anm_cfar``, BC)
   * - Hold at the fast corner after routing is below the repair margin in
       eleven units of the CFAR block and four of the angle block (lowest
       ``anm_dres`` +3.5 ps, ``anm_rowbuf`` +4.4 ps and ``anm_angle_fft`` +5.3
       ps), and at the slow corner in ``anm_intf`` (+9.0 ps)
     - None is negative. Detailed routing moves the repaired paths after the
       repair. ``anm_dres`` repairs to 20 ps, because at 10 ps it kept
       -2.5 ps. The layout tables of ``doc/signoff.rst`` give every slack
   * - ``anm_gather`` routes clean only with its register files placed in
       columns (``syn/macro_columns.tcl``) at 31% utilization and a placement
       density of 0.45
     - The layout of that unit is sensitive to where its four register files
       land. Without the columns it leaves spacing faults at a register file
       edge (77 at these settings, 1 at a density of 0.40). The settings are
       made for it alone in ``syn/config.mk``
   * - The 2D estimators make ``anm_os`` 2.6 times larger (393,203 cells at
       full size in unit synthesis against 152,144, and 394,335 with the holds)
       and the whole design 43% larger (777,560 cells against 543,914 in
       ``make synth``)
     - The 17-lane pick of range ranks k'-16 to k' from 73 window slots is the
       largest part, about 25,000 cells a look
   * - A few paths still switch in jobs that do not read them
     - ``doc/architecture.rst`` (Holding unused datapaths) lists them with
       their reasons
   * - The read-master proof is unbounded at 4 and at 8 outstanding bursts, not
       at the shipped 16, and the proof at 8 (``make formal-axi_rd-wide``)
       takes 537 s of its 900 s limit
     - At 16 the induction step does not finish within 45 minutes. The cover
       reaches 16 outstanding with all three clients delivering, and the bound
       checker runs at 16 in every simulation
   * - The split select is proved at four Doppler words with the arm rotation
       left out. Its 17 positions at full size are checked in simulation only
     - The os unit testbench compares every cell against a sorted union, the os
       checker bounds Z and the CMLD2D sum on every cell of every run, and
       every split position is a cover point
   * - The job-end bounds are proved for the sequencer alone, with the units
       and the peer answering within fixed waits as the sequencer sees them (2
       cycles for a read command, 4 for a map row ack, 4 from the last
       read-back command to the frame's end and 4 for the unwind drain). No
       proof, assertion or test compares a job's end with the bounds as the
       specification states them at the ports (the 98 cycles and c + 2 of the
       drain time, and C, A and E at the ports)
     - In simulation the sequencer's checker (``anm_ctl_bound_chk``) compares
       the end of every job, clutter traffic included, with the same formulas,
       computed from waits of its own: the wait of a read command at its
       handshake, the longest gap between map row acks while a row is owed,
       the time from the last read-back command to the end and the unwind time
       until every unit is idle. These are internal times, not the port values
   * - The row-buffer proof tracks slot ownership, not the data in the slots
     - Data through the row buffer is checked by the top-level cases
   * - The clutter checker proves that ``cm_room`` never rises early, not that
       it rises as soon as it could
     - A late ``cm_room`` only slows the scan, and the Detect throughput case
       measures the rate
   * - The blanking proofs cover the running sums of one winsum look engine and
       the os sorted window. The per-look blank counts, n and k' of ``anm_os``,
       the CUT column's set and the masked fused powers of ``anm_winsum`` are
       checked by assertions and tests only
     - The bound checkers of both units assert those paths in every run, and
       the winsum and os unit testbenches compare every bundle with their own
       sums and sorts over random blank flags
   * - The DONE bound of a blanking job is proved with the column tests assumed
       to end within T_test = LR + 26 cycles of the last map row ack of pass 1
     - The interference unit ends its tests within R + 26 cycles of the last
       word of pass 1, which comes before that ack, and the sequencer's bound
       checker asserts the assumption in every simulation
   * - The resolve-table proof covers the list and match tables of ``anm_dres``
       (insert order, cap, slot counts, TOVF). The candidate fetch, the fold
       arithmetic and the hypothesis choice are checked by the dres unit
       testbench (expected values from the specification's formulas), its
       checkers and the top-level cases only. The sequencer proof takes the
       fold check as ending 16 cycles after job_clear and the resolve unit's
       idle as a free input
     - The dres checker asserts the record order, the 16-cycle fold check and
       the resolve-pass bound in every simulation
   * - The resolve pass can take exactly its bound, N0 (2M + 32) + 32 cycles,
       with no cycle to spare when M = 0 and an entry has 24 candidates after a
       spell without room
     - The checker asserts the bound in every run. A third waiting entry in
       dres would add margin
   * - The sequencer proof of the angle block (``formal-angle_ctl``) takes the
       units and the AXI peer at fixed response times (R = W = 2, T_look =
       T_rec = 3) and jobs of up to three records
     - Other latencies, grid sizes and record counts are checked against the
       same T_done formula by the sequencer's checker in every angle case, and
       ``bound_128x8`` and ``count_1`` meet it at 128 x 8
   * - Four looks at R = 512 with the largest window run only in the release
       case ``dir_wide_os2d_full`` (``make release-dir_wide_os2d_full``), not
       in CI
     - That case takes about 2.3 million cycles. In CI ``dir_wide_os2d`` runs
       OS2D on one look at R = 512 and CMLD2D on four pooled looks at R = 73,
       and ``est2d_looks_fusion`` runs every look count under both fusions at
       small windows
   * - In ``est2d_thesis`` the OS and CMLD jobs keep N = 16 with Tr = 8, while
       the 2D jobs have Tr = 4 and Td = 4
     - OS and CMLD refuse K = 12 with Tr = 4, because their K is limited to
       2*Tr
   * - In the random regression the read latency is fixed within a job and
       changes only between steps, and the CI jobs write about 1.7 records
       each. Clutter Detect jobs in the CI seeds give few records
     - The memory model sets latency per case. The long regression writes more
       records a job, every clutter word of every job is compared, and the
       directed ``cm_*`` cases check Detect decisions
   * - Random stagger jobs at small Doppler sizes often draw M = 0, because
       most ratios alias there
     - The directed ``st_*`` cases run M = 1 to 7 with D from 32 to 256
   * - ``bl_raise_3db``, the Cross cases and the counts pinned in
       ``bl_fuse_false_alarms`` hold for their seeds. At Ti = 1.5 noise alone
       can flag a column or leave a raised one unflagged
     - Every case compares the flags, mask and records with the model. The
       flags are also checked against the raised columns where the case says
       so, and generation fails if they differ
   * - The "between the passes" placement of an abort, a watchdog expiry or an
       error is judged from the ports (after the last map write of pass 1 was
       issued and before the first read-back), not while the column tests are
       known to run
     - The blanking cover points count where each stop lands from the block's
       own signals, the end of the tests and the first read-back command
       (``c_abort_between``, ``c_timeout_between``, ``c_error_between``), and
       all are hit
   * - The cases of review finding 23 (sums left from an earlier job, an abort
       or reset) see a stale sum only where it pushes a column over its
       threshold
     - The job before each of them has most or all columns raised. The intf
       unit testbench also starts from random RAM contents and checks every sum
   * - The holds of ``anm_dres`` are exercised by its unit testbench only
     - The top-level stagger cases write RHO = 0 for the looks a job does not
       use, so a product of such a look stays zero with or without its hold
   * - Hold row H08 (decide's os fields) fails its copy only under Verilator
       from a random start state
     - Decide's os fields sit behind the os unit's own hold, so in a job that
       does not rank their input does not move. The copy then shows a change
       only where the register and the os bundle start apart
   * - The hold assertions of ``anm_intf``, ``anm_dres`` and ``anm_gather``
       take the job's mode, look count or stagger flag from the unit's own
       registers, not from the job word, and the Z assertion of ``anm_intf``
       restates its RTL line
     - A wrong setting there would go unseen by these assertions, though not by
       the cases, which compare every record, map word and mask with the model
   * - The check of ``anm_cmap`` on the looks beyond L and that of ``anm_intf``
       on the column sums outside blanking jobs have no hold row, and the check
       of ``anm_decide`` on the looks at or above L sees the zeros that winsum
       gives those looks rather than an enable of its own
     - Looks beyond L reach cmap as zeros and its cell registers clear at
       ``job_clear``. Intf starts a read-modify-write only from its queue,
       which a job without blanking never fills. Neither has an enable that a
       copy could remove
   * - The case generator treats a clutter map buffer as known in full once a
       job that ends DONE has written it, and takes an interrupted job as
       having written all of its output map
     - A later job that reads a partly written map would be compared against
       wrong expected words and fail. The error, abort and reset cases give
       each interrupted job a map of its own, so none reads such a map
   * - The case step that reads a result does not clear ``IRQ_STATUS``, so a
       later wait for the interrupt in the same case returns at once if a
       JOB_END is still set
     - A check that then runs early fails rather than passes. The clutter
       error, abort and reset cases clear ``IRQ_STATUS`` after each DONE job
   * - ``err_meet_watchdog_end`` places 17 watchdog budgets around the length
       of its job as this design runs it
     - If the job length moved by more than 8 cycles the exact-cycle cover
       point would be missed and ``make coverage`` would fail, so the drift
       cannot pass unseen
   * - In the write master's unit testbench the sources drop their valid when
       unwinding begins, and gather requests are 24 or 1 beats
     - A source that keeps valid up during an unwind is checked by the
       top-level error cases only
   * - The gate-level run is zero-delay and samples the outputs once a cycle
     - Timing is left to the layout's static analysis
   * - The CFAR model's parabolic offset rounds a double with round-half-even,
       while the RTL rounds (q + 1) >> 1 on an exact quotient, so the two could
       differ by 1 LSB at an exact half
     - Found by reading, not by a failing case. The offsets are compared within
       8 LSB of the model's rounded value on every record, and the angle model
       follows the RTL's integer rule exactly
   * - The testbench compares the SNR field and the range and Doppler offsets
       with the model's rounded values within 2 LSB and 8 LSB, so it accepts
       up to 2.5 LSB and 8.5 LSB from the double-precision values that the
       specification bounds by 2 LSB and 8 LSB
     - The model (``dv/model/anm_model.py``) hands over ``round(256*SNR)`` and
       the rounded offsets, not the doubles, and the record compare of
       ``dv/tb/anm_tb_pkg.sv`` sets its tolerances on those. Found by reading,
       not by a failing case. The SNR and offset figures of the README come
       from the same compare
   * - No case or check covers SALIAS with D = 0, which the specification sets
       for a stagger job with two or more looks and M >= 1
     - The sequencer's bound checker leaves the SALIAS bit out of its compare
       when D = 0, because its fold arithmetic takes positions modulo
       Q = D*2^16 and would divide by zero. The directed cases with D = 0
       (``cfg_doppler``, ``cfg_multi``) run without stagger, and the random
       generator draws D >= 1. The fold unit and the model both take every
       position as 0 there and set SALIAS, found by reading
   * - The accuracy figures of the angle block (``targets-angle``) hold for a
       per-look peak magnitude of 2^14 or more, and the targets draw peaks from
       2^16 to 2^22
     - Below that the rounding of the transform alone moves the dB field by
       more than 2 LSB (3.3 LSB at 2^13 to 2^14, 19 LSB below 2^12) and the
       offsets by up to 90 LSB below 2^12, against 1.2 and 5 LSB at 2^14 to
       2^15
   * - The angle block's write master is reported, not held to the coverage
       target, in ``make coverage-angle`` (74.6% of lines, 65.4% of branches)
     - The angle block writes one-beat records through the gather source only,
       so the map packer, the clutter and mask sources and multi-beat bursts
       never run there. The CFAR block's runs hold the same files to the target
   * - A RESUME write in the cycle that a halting angle job ends is not tested
     - The halt is then set (the end wins, as in the CFAR block), as the
       specification states. The register file's unit testbench checks RESUME
       only apart from a job end
   * - The angle block's top declares its APB, AXI and interrupt ports in a
       port list of its own, which repeats the CFAR top's
     - Verilog-2005 has no interfaces, and each top is read on its own by its
       file list. The register files behind the two APB slaves share one front
       end, ``anm_apb_front``
   * - A few names stay as they were, among them ``sh_wr_addr``, which is
       ``[8:0]`` in ``anm_cfar`` and ``anm_ctl`` and ``ANM_PIDX_W`` wide in
       ``anm_decide``
     - The release notes of 2.0.3 list each with its reason. ``sh_wr_addr`` has
       the same width in all three, and the name is left for the next change of
       those files
   * - The stop and timeout bounds of the sequencer's bound checker
       (``a_stop_bound``, ``a_timeout_bound`` in ``anm_ctl_bound_chk``) read a
       start time of 0 in the first cycle of an unwind, so when a unit is busy
       in that cycle the drain they allow is at least the job's age
     - Found by reading. The DONE bound of the same checker is not affected
   * - The clutter, blanking and offset rules of the decide and peak checkers
       look back over the 17-cycle cell latency, so they are not checked in
       the first 17 cycles after a reset
     - A cell that enters after the reset reaches these outputs no sooner
       than 17 cycles later. The latency rules of both checkers are held off
       over the same cycles by a counter that the reset clears
   * - Under Verilator the angle block's cases with a one-cycle reset
       (``reset_short_job``, ``reset_short_unwind``) would pass with checkers
       that look back across the reset. Only the simulator run catches such a
       checker in the angle block
     - Verilator reads a disable condition before the clock edge and the
       simulator after it. Both run these cases in ``make test``, and the CFAR
       block's one-cycle reset cases catch it in both
   * - The disable clauses of the checkers are not laid out as Verible would
       format them
     - Verible splits ``$sampled(rst_n)`` of each disable clause over three
       lines. Only the bound checkers are affected, not the RTL
   * - The planted-fault and hold-fault scripts work in ``build/`` whatever
       ``BUILD_DIR`` says, so two of their runs cannot share one clone
     - Each release run of them uses a clone of its own
   * - The one-off equivalence check of ``anm_os`` against release 2.0.2 is
       proved at ``MAX_TR=4`` only. At full size 418 of 182,265 pairs are
       undecided
     - Their induction step did not end within an hour. The changes (three
       duplicate registers merged and one register renamed) do not depend on
       ``MAX_TR``, and every test of the unit and the block passes as before
