===============
Design review
===============

The architecture plan was reviewed before design work began, by reviewers who
worked concrete cases through it to break it, and the estimator and filter edge
rules were reviewed again when the interface specification was written. Each row
below is one failing case that was found, with the fix that went into the plan
or the specification and the test or run that covers it. Rows 1 to 12 come from
the plan review and rows 13 to 16 from the second review. A row's last column is
filled in with the test's name when that test lands.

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
     - Planned: back-to-back jobs with different D and W, with a checker that
       every slot is free at job end
   * - 2
     - GO and SO read the table entry of the winning half's count. With Tr = 8
       and Td = 0 an edge cell that sees one half used the interior GO entry,
       ran at a false-alarm rate near 1e-3, and put the row average 12% high.
       CMLD (indexed by k') and WCA with a different from b failed the same way.
     - High
     - The index is the number of cells looked at: n1+n2 for GO and SO, the
       window count for CMLD and 64+n1-n2 for WCA. R >= 2*(Tr+Gr)+1 is required
       so that only one side is ever cut off.
     - Planned: false-alarm measurement for GO and SO over full rows with
       edges, and model against RTL on edge cells for every estimator
   * - 3
     - The AXI read buffer is written and read on every beat, but the ASAP7
       macros have one port. As one macro it gives 0.5 beat a cycle and a
       39 ms frame.
     - High
     - The buffer is two one-port banks or one double-width word.
     - Planned: throughput test at 200 cycles of read latency and 10% R stalls,
       passing at 6.8 samples a cycle or more
   * - 4
     - With range_stride other than 768 each cell is a 24-beat run. Cut 16+8,
       16 bursts in flight hold only 192 beats, and cells that cross 4 KB split
       three ways, so the frame averaged 6.79 samples a cycle.
     - Medium
     - A piece of up to 24 beats goes out as one burst, longer pieces as
       16-beat bursts, cut at 4 KB. Buffer space is reserved in beats.
     - Planned: throughput test with range_stride = 256*768 and a base that
       makes cells cross 4 KB
   * - 5
     - A job that finished into a full result queue waited for software, so
       either the watchdog killed a good job or the job-end bound depended on
       software and could not be proved.
     - Medium
     - A job starts only when it can reserve its result entry.
     - Planned: five jobs pushed with no result popped, and the job-end proof
   * - 6
     - A job that the watchdog ended could still have write bursts in flight,
       which landed later in memory that software had reused.
     - Medium
     - A job is reported ended only when all its AXI transactions have
       completed. The timeout cause is raised at once and OUTSTANDING shows what
       is in flight. The bound proof assumes a peer with a stated latency.
     - Planned: watchdog expiry while the memory model holds back a write
       response, checking that no write lands after the result
   * - 7
     - SNR depended on the look count and the estimator. A 10 dB target read
       13 dB with two looks and 1.1 dB low under OS.
     - Medium
     - SNR is the mean CUT of the participating looks over their mean CA noise
       per cell, whatever the estimator.
     - Planned: SNR against the double-precision model for one, two and four
       looks and every estimator
   * - 8
     - With the filter off, an interpolation offset on a slope could reach 2^32
       bins, which an 11-stage divider cannot resolve to 2^-9.
     - Medium
     - An axis offset is computed only where the centre is at least both
       neighbours and the curvature is negative, so it stays within half a
       bin. Otherwise it is 0.
     - Planned: filter-off test on monotone slopes
   * - 9
     - Pooled WCA over four saturating looks needs a 57-bit Z and an 81-bit
       product, two bits more than planned.
     - Medium
     - Widths are 57 bits for pooled Z, 81 for T*Z and 73 for the CUT side.
     - Planned: saturating maps with pooled WCA, weights near 4 and a full
       table entry
   * - 10
     - One pooled row served every look count and estimator. Pooled jobs with
       L = 2 and L = 4 and the same n_pool shared an entry, so one of them ran
       at 30 times its design false-alarm rate.
     - Low
     - Every job names its own threshold row and pooled region.
     - Planned: a queue of jobs with different estimators and look counts,
       each compared with the model
   * - 11
     - SNR was undefined for a zero noise sum or a zero CUT sum, which occurs at
       a noise mean of 2^10 under OS with k = 1.
     - Low
     - A zero noise sum gives the largest code, a zero CUT sum the smallest,
       and each sets its record flag.
     - Planned: directed cells with zero windows and zero CUTs
   * - 12
     - Read-back words go into the slots by read-modify-write at two port
       cycles a word. At W = 11 that is about 45,000 cycles, 0.6% of a
       two-look frame.
     - Low
     - Accepted, and the cost is stated in the architecture.
     - Planned: the full-frame throughput measurement at reduced range reports
       it
   * - 13
     - One look, CA, Tr = 8, Gr = 1, Td = 0, T = 12.45, cells 100 to 103
       saturated. Only 101 and 102 are declared, and under "strictly greater
       than earlier neighbours" each rejects the other, so the target gives no
       record.
     - High
     - An equal neighbour suppresses the CUT only if it precedes it in scan
       order and was itself declared. Peak keeps the fused decisions of the
       previous row and of row 0.
     - Planned: this saturated plateau, checking one record at cell 101, plus
       random plateaus against the model
   * - 14
     - SO with Tr = 8 and Td = 0 at r = Gr+1 has one cell in its leading half.
       A false-alarm rate of 1e-4 needs a multiplier near 10,000, but UQ8.16
       stops below 256, so that cell runs at about 1/257 and the row average is
       15% high.
     - Medium
     - SO skips a half whose range arm is cut off by the edge and uses the full
       half alone, with a multiplier near 17.
     - Planned: SO false-alarm measurement over full rows with edges, and SO
       edge cells against the model
   * - 15
     - WCA with a = 1, b = 0, Tr = 8, Gr = 2, Td = 0 at r = 0 to 2 gives Z = 0
       with m = 8, so every edge cell is declared and noise fills the cap.
     - Medium
     - A half counts as used only if its weight is non-zero, and there is no
       decision when no used half has a cell. The pooled test follows the same
       rule.
     - Planned: WCA with one zero weight on a noise map, checking no records at
       the edge and the count against the model
   * - 16
     - A job with D = 1 and the filter on never reports a detection, because
       row d-1 wraps onto the CUT itself. With D = 2 two equal cells reject each
       other.
     - Medium
     - The scan-order tie rule, and a neighbour that is the CUT itself is
       ignored.
     - Planned: jobs with D = 1 and D = 2, filter on, targets and equal pairs,
       against the model
