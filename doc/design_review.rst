===============
Design review
===============

The architecture plan was reviewed before design work began, by reviewers who
worked concrete cases through it to break it, and the estimator and filter edge
rules were reviewed again when the interface specification was written. Each row
below is one failing case that was found, with the fix that went into the plan
or the specification and the test or run that covers it. Rows 1 to 12 come from
the plan review, rows 13 to 16 from the second review, and rows 17 to 21 from
the review of the clutter map and two-dimensional OS plans, which a reviewer
with no part in them worked through where they meet the released design. Rows
22 to 26 come from the same kind of review of the interference blanking plan,
rows 27 to 31 from that of the Doppler ambiguity resolution plan, and rows 32
to 36 from that of the angle block plan. Row 37 concerns the power of the
release 2.0.1 design and is fixed in release 2.0.2.
The last column names the test, measurement or proof that covers each row.
All of them run in CI, apart from the make targets named there as release
runs, each of which has a shorter form in CI.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - 1
     - Read-back slots were never freed, because only scans of earlier CUT rows
       could free them. After a job with D = 256 and W = 3, the next job's fill
       into slot 16 waits forever or scans the old job's rows.
     - High
     - The slot of fill index i is freed after the scan of CUT row
       min(i, D-1). Slot states, indices, running sums and os windows are
       cleared at every job start, and all slots are free at job end.
     - Top-level case ca_back_to_back (five jobs, different D and W); the row
       buffer checker asserts every slot free at the end of each frame; proof
       formal-rowbuf (no slot in use is overwritten, for any small legal job
       and restarts)

   * - 2
     - GO and SO read the table entry of the winning half's count. With Tr = 8
       and Td = 0 an edge cell that sees one half used the interior GO entry,
       ran at a false-alarm rate near 1e-3, and put the row average 12% high.
       CMLD (indexed by k') and WCA with a different from b failed the same way.
     - High
     - The index is the number of cells looked at: n1+n2 for GO and SO, the
       window count for CMLD and 64+n1-n2 for WCA. R >= 2*(Tr+Gr)+1 is required
       so that only one side is ever cut off.
     - make targets (GO and SO false-alarm rate over full rows with edges);
       top-level cases est_go_so, est_wca, est_os_cmld compare edge cells with
       the model

   * - 3
     - The AXI read buffer is written and read on every beat, but the ASAP7
       macros have one port. As one macro it gives 0.5 beat a cycle and a
       39 ms frame.
     - High
     - The buffer is two one-port banks or one double-width word.
     - Top-level case throughput_packed (7.10 samples a cycle, limit 6.8); unit
       test test-axi_rd checks 0.9 beat a cycle

   * - 4
     - With range_stride other than 768 each cell is a 24-beat run. Cut 16+8,
       16 bursts in flight hold only 192 beats, and cells that cross 4 KB split
       three ways, so the frame averaged 6.79 samples a cycle.
     - Medium
     - A piece of up to 24 beats goes out as one burst, longer pieces as
       16-beat bursts, cut at 4 KB. Buffer space is reserved in beats.
     - Top-level case throughput_cell_runs (7.04 samples a cycle, limit 6.8)

   * - 5
     - A job that finished into a full result queue waited for software, so
       either the watchdog killed a good job or the job-end bound depended on
       software and could not be proved.
     - Medium
     - A job starts only when it can reserve its result entry.
     - Top-level case ca_five_jobs_no_pop; proof formal-ctl (job end within its
       bound)

   * - 6
     - A job that the watchdog ended could still have write bursts in flight,
       which landed later in memory that software had reused.
     - Medium
     - A job is reported ended only when all its AXI transactions have
       completed. The timeout cause is raised at once and OUTSTANDING shows what
       is in flight. The bound proof assumes a peer with a stated latency.
     - Top-level cases err_watchdog_holdb (held write responses, the job ends
       only after they are released) and err_watchdog_phases; the error cases
       check with their QUIET step that no AXI transaction is open when the
       result appears

   * - 7
     - SNR depended on the look count and the estimator. A 10 dB target read
       13 dB with two looks and 1.1 dB low under OS.
     - Medium
     - SNR is the mean CUT of the participating looks over their mean CA noise
       per cell, whatever the estimator.
     - Top-level cases ca_snr_looks (one, two and four looks) and est_go_so,
       est_wca, est_cc, est_os_cmld, est_pooled (SNR within 2 LSB of the
       double-precision model for every estimator)

   * - 8
     - With the filter off, an interpolation offset on a slope could reach 2^32
       bins, which an 11-stage divider cannot resolve to 2^-9.
     - Medium
     - An axis offset is computed only where the centre is at least both
       neighbours and the curvature is negative, so it stays within half a
       bin. Otherwise it is 0.
     - Top-level case ca_filter_off_slope

   * - 9
     - Pooled WCA over four saturating looks needs a 57-bit Z and an 81-bit
       product, two bits more than planned.
     - Medium
     - Widths are 57 bits for pooled Z, 81 for T*Z and 73 for the CUT side.
     - Top-level case est_pooled (pooled WCA on four saturating looks, weights
       near 4, full table entries)

   * - 10
     - One pooled row served every look count and estimator. Pooled jobs with
       L = 2 and L = 4 and the same n_pool shared an entry, so one of them ran
       at 30 times its design false-alarm rate.
     - Low
     - Every job names its own threshold row and pooled region.
     - Top-level cases ca_rows_and_looks and est_pooled (jobs naming their own
       rows, one to four looks)

   * - 11
     - SNR was undefined for a zero noise sum or a zero CUT sum, which occurs at
       a noise mean of 2^10 under OS with k = 1.
     - Low
     - A zero noise sum gives the largest code, a zero CUT sum the smallest,
       and each sets its record flag.
     - Top-level case ca_zero_cells

   * - 12
     - Read-back words go into the slots by read-modify-write at two port
       cycles a word. At W = 11 that is about 45,000 cycles, 0.6% of a
       two-look frame.
     - Low
     - Accepted, and the cost is stated in the architecture.
     - Top-level cases throughput_packed and throughput_cell_runs measure the
       rate over whole frames with the read-back included

   * - 13
     - One look, CA, Tr = 8, Gr = 1, Td = 0, T = 12.45, cells 100 to 103
       saturated. Only 101 and 102 are declared, and under "strictly greater
       than earlier neighbours" each rejects the other, so the target gives no
       record.
     - High
     - An equal neighbour suppresses the CUT only if it precedes it in scan
       order and was itself declared. Peak keeps the fused decisions of the
       previous row and of row 0.
     - Top-level case ca_saturated_run (one record at the first declared cell
       of the run)

   * - 14
     - SO with Tr = 8 and Td = 0 at r = Gr+1 has one cell in its leading half.
       A false-alarm rate of 1e-4 needs a multiplier near 10,000, but UQ8.16
       stops below 256, so that cell runs at about 1/257 and the row average is
       15% high.
     - Medium
     - SO skips a half whose range arm is cut off by the edge and uses the full
       half alone, with a multiplier near 17.
     - make targets (SO false-alarm rate over full rows with edges); top-level
       case est_go_so

   * - 15
     - WCA with a = 1, b = 0, Tr = 8, Gr = 2, Td = 0 at r = 0 to 2 gives Z = 0
       with m = 8, so every edge cell is declared and noise fills the cap.
     - Medium
     - A half counts as used only if its weight is non-zero, and there is no
       decision when no used half has a cell. The pooled test follows the same
       rule.
     - Top-level case est_wca (b = 0 job: no decision at the first range cells)

   * - 16
     - A job with D = 1 and the filter on never reports a detection, because
       row d-1 wraps onto the CUT itself. With D = 2 two equal cells reject each
       other.
     - Medium
     - The scan-order tie rule, and a neighbour that is the CUT itself is
       ignored.
     - Top-level case ca_one_row (D = 1 and D = 2, filter on)

   * - 17
     - Pooled fusion has no per-look decisions, so the clutter test gated
       nothing. A two-look pooled job in Detect mode over steady clutter
       declared the same cells as with the map off, and with a zero pooled
       region it declared every cell that passed the filter.
     - High
     - A pooled job in Detect and Alone uses a pooled clutter test,
       sum(CUT)*2^32 >= Tc*sum(floor(C/2^16)), on one more multiply-compare,
       ANDed with the pooled spatial test in Detect and in its place in Alone.
     - Top-level case cm_pooled (Detect and Alone over a learned patch with a
       zero pooled region); model tests of the pooled clutter test

   * - 18
     - Alone was to come from a zero spatial threshold row, but a CC window
       whose training cells are all censored uses no cell and never declares,
       which is the bright-clutter case the map exists for.
     - Medium
     - An Alone mode replaces the spatial test with the clutter test, and a
       look declares on it even where its estimator used no cell.
     - Top-level case cm_cc_alone (CC in Alone with every training cell
       censored)

   * - 19
     - Four chunks per look do not hide the read latency, and at four looks the
       clutter reads need a beat a cycle against the 0.9 that the R channel
       gives. A Detect row scan takes 600 to 900 cycles, not R+Gr+Tr.
     - Low
     - The scan runs at the clutter read rate, which no target depends on,
       since a two-look row takes about 27,000 cycles to fill. The
       architecture states it.
     - Top-level case cm_throughput_detect (four looks in Detect at 200 cycles
       of latency and 10% read stalls, integration rate checked against 6.8
       samples a cycle)

   * - 20
     - The clutter traffic was given as 1% of the cube traffic, but reads and
       writes together are 2.1% (reads alone 1.04%).
     - Low
     - Figures corrected. The packed integration rate drops to about 7.13
       samples a cycle.
     - Top-level case cm_throughput_detect

   * - 21
     - OS2D with Tr = 6, Td = 2 and K = 12 at r = 0 has six range words and
       k' = 8, so the split rule read range ranks 7 and 8, which do not exist.
       Read as 0, they passed the impossible split j = 0 and failed the right
       one, so Z = 0 and the cell was declared. K > 2*Tr fails the same way
       inside the map, and CMLD2D summed fewer than k' words.
     - High
     - Only splits with max(0, k'-nr) <= j <= min(2*Td, k') count. A
       rank above its list compares as plus infinity and a rank below 1 as
       minus infinity, by a flag beside the word, because a saturated word
       already equals 2^32-1. The lanes hold ranks k'-2*Td to k'.
     - Top-level case est2d_missing_ranks (OS2D and CMLD2D at r = 0 and r = R-1,
       K = 12 and 14); the edge jobs of test-os (Tr = 6, Td = 2, K = 12 and
       14) against a sorted union; the os checker's rank bound on Z and the
       CMLD2D sum; proof formal-os (the split at small size)

   * - 22
     - Blanking lowered k to the number of unblanked looks. A two-look AND job
       whose per-look row is set for 1e-2 (1e-4 fused) then declared on look 0
       alone at 1e-2 in every column where look 1 was blanked, about 51 false
       alarms in 20 columns against 13 expected over the whole map.
     - High
     - A blanked look counts as not declaring and FUSE_K is unchanged, so a
       cell with fewer than k unblanked looks is never declared.
     - Top-level cases bl_fuse_and_or, bl_fuse_2of4 and bl_fuse_false_alarms
       against the model; the model test of the false-alarm count over blanked
       columns; the decide checker (a blanked look never declares)

   * - 23
     - The column-sum RAM was only ever added into. A second job with the same
       Absolute settings summed onto the first job's sums, blanked every column
       and reported nothing, and the first job after reset summed onto unknown
       RAM contents.
     - High
     - The first row of pass 1 writes its column sums instead of adding to
       them.
     - Top-level cases bl_back_to_back, bl_abort_pass1 (a blanking job after an
       abort in pass 1) and bl_reset_pass1 (a blanking job right after reset,
       from a random start state); test-intf

   * - 24
     - WCA indexes its table by 64+n1-n2, which stops telling window shapes
       apart once cells are blanked. WCA with four cells blanked on each side
       read the interior entry and ran at 5.5e-4 for a design of 1e-4, and a
       pooled OS look with no range cells still added m = 1 and an undefined Z.
     - Medium
     - With blanking on, WCA is a config error, and pooled fusion is allowed
       with CA and CC only.
     - Top-level cases bl_config (every refused combination) and
       bl_pooled_ca_cc against the model

   * - 25
     - A blanked neighbour column entered the filter and the offsets as power
       0, or as the sum over a different set of looks, which moved the range
       offset of a centred target by up to half a bin.
     - Medium
     - The filter and the offsets use the fused power over the looks unblanked
       in the CUT's column, and a range neighbour whose column has a different
       set of blanked looks is ignored like one outside the map.
     - Top-level cases bl_neighbours_one_look and bl_neighbours_two_looks
       (offsets against the double model); the peak checker

   * - 26
     - Clutter-map Init wrote the interference of blanked cells into C, which
       desensitised those cells for some 70 frames.
     - Medium
     - Init writes a blanked cell as 0, and Learn, Detect and Alone keep its
       level.
     - Top-level case bl_cmap_init_detect (an Init frame with blanking, then
       Detect frames); test-cmap; the cmap checker

   * - 27
     - Ghost folds in stagger mode. With rho = 17/16 and tau = 1, targets at
       u = 50.4 and 65 at one range gave the first one two accepted folds,
       m = 0 at error 0.875 on its own look-1 bin and m = 1 at 0.125 on the
       other target's, and it was reported resolved at the wrong fold.
     - High
     - A record is RESOLVED only when exactly one hypothesis is accepted,
       AMBIGUOUS with two or more, and it gives the number accepted.
     - Top-level case st_ghost_pair against the model; the model test of
       this case; test-dres (every state); the dres cover points of each
       state

   * - 28
     - Four slots a look and range capped a stagger frame at 4R records, so
       eight targets at one range gave four records with no overflow flag,
       and 4,096 records could never be reached.
     - High
     - Look-0 detections go into a list in scan order up to the cap. The
       other looks keep eight slots a range, and a ninth costs a partner
       (TOVF), never a record.
     - Top-level cases st_cap_many (the cap reached with many detections at
       one range) and st_table_overflow (nine and more look-1 detections at
       one range); proof formal-dres (the list holds exactly the look-0
       detections up to the cap, no slot is written twice)

   * - 29
     - Stagger records left in range order, so with a cap of 1 the cap kept
       the detection at (200, 5) instead of the first one in scan order at
       (10, 300).
     - High
     - Records leave in the scan order of the look-0 list.
     - Top-level cases st_cap_one and st_cap_small against the model; the
       dres checker (records in list order); proof formal-dres

   * - 30
     - rho was defined as T[l]/T[0], but the looks are frequency diverse and
       a bin scales with f*T. With carriers 1 GHz apart a fold-4 target
       landed 17 bins from its prediction and was resolved at fold 5.
     - High
     - rho[l] = (f[l]*T[l]) / (f[0]*T[0]).
     - Top-level cases st_every_fold_carriers (every fold from -M to M with
       carriers 1 GHz apart at 77 GHz) and st_two_looks; the resolution
       figure of make targets

   * - 31
     - Fold hypotheses alias for rational rho. With rho = 9/8 and D = 256,
       m and m+8 predict the same bin, so a target at m = 5 tied with
       m = -3 and was reported at the wrong sign.
     - Medium
     - The config check refuses a job in which two hypotheses lie within
       2*tau of each other in every other look (SALIAS).
     - Top-level cases st_alias_inside and st_alias_outside (just inside
       and just outside the limit) and st_config; the model test of the
       9/8 example; the sequencer bound checker, which recomputes SALIAS

   * - 32
     - The angle job summed every look of the mask, so a look blanked for
       interference, or a stagger look whose snapshot came from a cell
       without the target, put the interferer or noise into the spectrum.
     - High
     - The block reads each CFAR record and uses only the looks that it does
       not mark as blanked, and only look 0 for a stagger record that is
       neither RESOLVED nor AMBIGUOUS. A record with no look left gets an
       empty angle record and no snapshot read.
     - Chained cases chain_blanking and chain_stagger (one scene through
       both blocks, against both models); angle cases stagger_states and
       empty_records; the model tests of the looks used; the sequencer
       checker (snapshot reads only for looks used)

   * - 33
     - With time-multiplexed transmitters a moving target carries a phase
       step between transmit slots that depends on its Doppler and fold.
       Nothing removed it, so virtual elements from different slots
       cancelled and peaks split.
     - High
     - Per-record Doppler compensation from the record's Doppler index,
       offset and fold, with a transmit slot per channel and a per-job
       scale, and phasors from a generated quarter-wave table.
     - Angle cases comp_moving and comp_off_moving, chained case
       chain_moving (folds from a stagger frame), the calibration unit
       testbench (every compensation setting against the model), the model
       test that compensation removes the slot phase, and the accuracy
       figures of make targets (targets-angle)

   * - 34
     - With Ne = 1 the elevation neighbours of a bin are the bin itself, so
       no bin was ever a strict local maximum and no second peak could be
       found.
     - High
     - An axis of length 1 has no neighbours along it, and on an axis of
       length 2 the one neighbour is compared once.
     - Angle cases peaks2_128x1 and peaks2_16x2 and every grid_* case
       (two targets); the peak unit testbench at Ne = 1 and 2; the model
       tests of the neighbour rule

   * - 35
     - One table for a four-deep queue. A queued job with another grid
       could not get its table, because every table write was refused while
       a job was queued or running, and it ran on the wrong positions.
     - Medium
     - Two table banks, each job names one, and a TABLE_DATA access to a
       bank in use gets PSLVERR. Enabled positions are checked against the
       job's grid at job start (CFG_ERR.POS).
     - Angle cases meet_queued_banks (queued jobs on both banks with
       different grids, writes to a bank in use), meet_table_end and
       cfg_pos; the register file unit testbench; the register checker (no
       write to a bank in use)

   * - 36
     - At one sample a cycle a 128 x 8 look took about 1,100 cycles, so
       4,096 four-look records took 56 ms against a four-look CFAR frame of
       about 44 ms, and the companion fell further behind every frame.
     - Medium
     - The passes run at two samples a cycle, and the elevation pass of one
       look overlaps the azimuth pass of the next, 555 cycles a 128 x 8 look.
     - Angle case throughput_ci (256 four-look records, in make test) and
       make test-angle-throughput-full (4,096 records of one, two and four
       looks, 9.11 million cycles for four looks against 12.8 million)

   * - 37
     - Datapaths switched in jobs that do not read them. The os windows and
       select moved in every job whose estimator is not OS, CMLD, OS2D or
       CMLD2D, and the arm rotation, the Doppler sorting networks and the
       split select lanes outside OS2D and CMLD2D. The per-look row buses
       ws_lp_* and dc_lp_* moved outside stagger jobs, and looks above the
       job's look count were computed. The clutter tests ran outside clutter
       jobs, the interference column tests took every read-modify-write of
       their sums, and decide formed the products of every estimator in
       every job.
     - Low
     - Power only, no result was wrong. The first registers of each path
       load only on the steps of a job that uses it, with the enable taken
       from the job shadow or from the step's valid. Results, latencies and
       rates are unchanged.
     - The hold assertions of the bound checkers, in every case; make
       hold-faults (release run), in which each assertion must fire on a
       copy with its enable removed; top-level cases iso_estimator_walk,
       iso_mode_walk, iso_stagger_walk and iso_abort_os2d
