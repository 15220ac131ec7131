============================
Anemone-CFAR architecture
============================

Anemone-CFAR reads up to four looks of a radar cube, squares and sums the 192
channels of each cell into a 32-bit power word, and keeps a sliding band of
power rows on chip. A CFAR runs over that band at one cell a cycle, and cells
that pass the per-look tests, the fusion rule and the local-maximum filter are
written out as 32-byte records, each with a copy of the cell's channel data for
each look. Everything runs on one clock at 320 MHz in ASAP7. This page explains
how the work is split and why. The exact behaviour at the ports and registers, with
every number a verifier needs, is in the interface specification
(``doc/interface.rst``).

The companion angle block (``anm_angle``) estimates azimuth and elevation from
the records and snapshots that this block leaves in memory. It is a separate
top that shares nothing with this block but memory, and its design is
explained on its own page, the Anemone-CFAR angle block architecture.


Units
=====

::

            APB                                           AXI read                AXI write
             |                                              |  ^                      ^
           regs <--> ctl ------ fill and read-back runs --> axi_rd                 axi_wr
                                                      ID0 |  ID1 |  ID2 |         ^   ^   ^   ^
                                                          |      |      v         |   |   |   |
                         map read-back beats              |      |     cmap ------+   |   |   |
                 rowbuf <---------------------------------+      |     ^  |           |   |   |
                   ^ ^ \                                         |     |  | clutter   |   |   |
                   | |  scan columns -> winsum ------------------|-----+  | tests     |   |   |
                   | |              \          \                 |        v           |   |   |
                   | |               \          +------------------> decide -> peak   |   |   |
                   | |                \--> os -------------------|----^         |     |   |   |
                   | |                                           |        dres <--+     |   |   |
                   | |                                           |         |      |     |   |   |
                   | |                                           +-----> gather <-+-----+   |   |
                   | +--- column flags --- intf ------------------------- mask -----------+   |
                   |                        ^                                                 |
                   +--------------------- integ <--- cube beats (ID0)                         |
                                            |                                                 |
                                            +------------------- map words -------------------+


Order of work in a frame
========================

The scan wants rows c-W to c+W on chip for CUT row c, where W = max(Td+Gd, 1).
W is at least 1 because the local-maximum filter needs rows c-1 and c+1 even
without Doppler training. Doppler wraps, so row 0 needs rows D-W to D-1, which a
naive order would integrate last. We do not want to integrate any row twice,
because integration is where all the bandwidth goes.

So ctl starts the frame at row D-W. Fill index i (0 to D-1) integrates row
(D-W+i) mod D for each look, writes its map row and stores it in slot i mod 24.
Fill indices D to D+2W-1 then read back the first 2W rows from the maps in
memory instead of integrating them again. The read-back of a row waits until
every map write of that row has its response, so it always sees the data. CUT
row c is scanned once fill index c+2W is in, using the slots of fill indices c
to c+2W, and records come out in scan order.

With W at most 11 the window uses at most 23 slots, so the 24th is always free
for the next fill. That is our row prefetch. The slot of fill index i is freed
once the scan of CUT row min(i, D-1) has read its last column. The min matters
because read-back slots are only ever read by the last scans of the frame, and
without it they were never freed (review finding 1). Slot states, fill and scan
indices, running sums and the os windows are all cleared at each job start.

The read-back costs 2W rows of map reads per look, about 0.1% of the cube
traffic. Its words go into the slots by read-modify-write, two port cycles a
word, which at W = 11 adds about 45,000 cycles (0.6%) to a two-look frame.

Cube reads are address runs. With ``range_stride`` = 768 a look row is one run
of 24R beats, otherwise each cell is its own 24-beat run. axi_rd cuts a run at
4 KB boundaries and issues a piece of up to 24 beats as one burst, so a cell
that does not cross 4 KB costs one burst rather than two. Longer pieces go out
as 16-beat bursts. Snapshots use ARID 1 and their own buffer pool so that they
never queue behind cube data, and clutter map reads use ARID 2, whose space is
reserved in cmap's FIFOs. AR and AW are granted round robin over the clients,
so a waiting client sees at most two grants to the others. All writes use one AWID, so write responses come
back in issue order and the record count can advance in scan order.


Scan pipeline
=============

For CUT row c the scan controller steps the leading-edge column q = r+Gr+Tr
from 0 to R-1+Gr+Tr, so a row takes R+Gr+Tr steps, at most 548. At each step it
reads the CUT row's slot at column q (the cell entering the leading range arm)
and each other window slot at column r+1 (the Doppler arms and the peak
neighbours). Each slot is its own macro with its own address, and one word
holds all looks of a cell, so a whole column is one read per slot. The fill slot
is written by read-modify-write, which costs nothing because no scan reads it.

From the rowbuf read to gather's detection queue the pipeline has no internal
stall. Each cell moves as one valid bundle through winsum and os (which present
it exactly ``ANM_CELL_LATENCY`` cycles after the scan step, os only in jobs that
read it), decide and peak.
Units that need side data, such as peak's neighbourhood powers and the SNR
sums, carry it along at fixed latency.

Only a few recurrences have to close in one cycle: the integ accumulator, the
winsum running sums (a three-input add), the os insert and delete, and the AXI
credit counters. Everything else is pipelined for about two 32-bit adds a stage:
the integ squares and adder tree, the T*Z products as partial products over
several stages, the compares, the rank select and sum tree over up to 64 ranked
entries, the log2 table and one quotient bit per divider stage. The last five
partial sums of the os sum tree are reduced in carry-save form, so that its
stage holds no carry chain and only the final stage makes one add. Two
ripple adds of 37 bits in one stage had missed the clock by 10 ps in
``make synth``.

The os window spans at most 2*32+2*4+1 = 73 cells. It is kept sorted with one
insert (the new leading cell) and one delete (the oldest, found by its position
tag) per step. Entries carry their position, so rank select and the k'-smallest
sum count only training cells inside the map, never guard, CUT or void entries.


The os unit
===========

In OS, CMLD, OS2D and CMLD2D jobs, os hands decide, for every CUT and every
look below L, the k'-th smallest training word, the sum of the k' smallest, n
and k'. Other jobs and looks leave it still (see Holding unused datapaths).
The range words stay in the sorted window above. OS2D and CMLD2D (codes 7
and 8) also rank the 2*Td Doppler words of the CUT column. We do not insert
those into the window. A sorting network orders them on their own, and the
k'-th smallest of the union follows from testing every way of splitting k'
between the two sorted lists at once. For the other codes the Doppler count T
is 0, and the same datapath gives OS and CMLD bit for bit, so all four
estimators share one path.

Doppler arms
------------

The Doppler words come from the column that rowbuf reads for winsum
(``sc_col_data``, column r+1 of all 24 slots), with one slot mask per arm. The
slots of an arm are a run of Td consecutive slots, counted modulo 24, which
moves by one slot a row. ``anm_os_arms`` finds the first slot of each run as
``mask & ~rotl(mask)``, encodes it and rotates the 24 slots by it through a
five-level barrel shifter, so arm A lands in lanes 0 to 7 and arm B in lanes 8
to 15. The mask bit travels with its slot and becomes the lane's live flag, so
lanes at and above Td are dead, and guard, CUT and other rows are never read.
Each look has its own column register and rotator, so that a look at or above
L can hold its Doppler path while the others run.

A step reads column r+1, but its CUT is r. Each look registers its words of the
column on ``sc_valid``, with the two arm masks, so during the step for CUT r
the register still holds column r. The rotator works on it in that cycle, and
the lane register behind the rotator loads every cycle. The column register
takes only the slots of the two arms, because the other slots give dead lanes
whose words are never read. It loads only on ``sc_valid`` and only in OS2D and
CMLD2D jobs with Td above 0 (``look_doppler_reg``), so gaps between steps do
no harm and other jobs leave the whole Doppler path still.

Sorting network
---------------

``anm_os_sort``, one per look, is Batcher's odd-even merge sort of the 16
lanes. A key is ``{~live, word}``, 33 bits, so a dead lane sorts above every
word, saturated words included, and the first 2*Td keys out are the live words
in order. The 63 compare-and-swaps sit in 10 layers, two in each of 5 register
stages. The compare is written as a tree of 4-bit groups, because synthesis
mapped a plain compare to a ripple chain that left no room for two layers in a
cycle. The network has no valid of its own and takes the lane register every
cycle. In a job without Doppler words the column register holds, so the lane
register and the network keep their values too. The network's output reaches
the split in the same cycle as the range lanes.

Select and split
----------------

``anm_os_select`` ranks the training entries of the window as before. Stage 1
forms each entry's rank with a prefix count over the sorted slots. Stage 2
fills 17 lanes, lane i holding the range entry ranked k'-i for i = 0 to 16,
by a one-hot match on k' minus the rank. A rank that no entry holds leaves its
lane at 0. The adder tree sums the entries ranked up to max(k'-T, 0) in stages
3 to 6.

``anm_os_split`` then merges the two lists at rank k'. Write nr = nU+nV for
the range count, R_i for the range word of rank i and D_j for the j-th
smallest Doppler word. Split j takes D_1 to D_j and R_1 to R_(k'-j). It is
possible when max(0, k'-nr) <= j <= min(T, k'), and it is right when
D_j <= R_(k'-j+1) and R_(k'-j) <= D_(j+1), the second test being dropped for
j = T. The k'-th smallest is then the larger of D_j and R_(k'-j). All 17 splits
are tested in parallel in stage 3.

The tests reach ranks that do not exist: R_(k'-j+1) above nr at a range edge,
and R_(k'-j) below 1 when j = k'. Such a lane reads 0, so each range key
carries two flags above its word, ``{above, ~below, word}``, and a rank above
nr compares as plus infinity and a rank below 1 as minus infinity. The flags
cannot be folded into the word, because a saturated map word already equals
2^32-1. A Doppler key is ``{dead, 1, word}``, so a dead lane is plus infinity
too. Read as 0, the missing ranks 7 and 8 of a cell at r = 0 with Tr = 6,
Td = 2 and K = 12 would pass the impossible split 0 and fail the right one,
giving Z = 0 (review finding 21). The bounds on j reject the impossible splits,
and the flags keep the tests of the possible ones exact.

Ties can make several splits right. They all give the same k'-th word and the
same sum, but the AND-OR pick needs exactly one, so we take the lowest right
split j*, both as a one-hot and as a prefix OR of the right splits. For CMLD2D
the sum of the k' smallest is the tree's range sum up to rank k'-T, plus range
lanes j* to T-1 (ranks k'-j* down to k'-T+1), plus the Doppler prefix D_1 to
D_j*. Split stage 4 masks these 32 words with the prefix OR and adds them in
pairs, stage 5 adds two more levels, and stage 6 leaves a sum and a carry word.
Select stage 7 joins them to the range sum in a 3:2 compressor and one 39-bit
add, and holds the result until the next CUT. With T = 0 only split 0 is
possible, lane 0 is R_k', the tree limit is k' and the split adds nothing.
Such a job also drives the select's ``two_d`` input low. Lanes 1 to 16 then
stay at zero and the split's tests against Doppler words see constants, so
only the range side and split 0 switch.

As an example, take the edge cell of the specification (Tr = 6, Td = 2, K = 12
at r = 0) with range words 5, 9, 12, 20, 31 and 40 and sorted Doppler words 7,
15, 16 and 50. Here nr = 6, T = 4 and k' = 8, so splits 2 to 4 are possible.
Split 2 fails because R_6 = 40 is above D_3 = 16, and split 4 because D_4 = 50
is above R_5 = 31. Split 3 is right, so OS2D gives max(D_3, R_5) = 31. For
CMLD2D the tree sums ranks 1 to 4 (46), lane 3 adds R_5 = 31 and the prefix
adds 7+15+16 = 38, so Z = 115.

Stages and latency
------------------

Cycle 0 is the cycle of ``sc_valid`` for the step with lead column r+Gr+Tr.
Each row is the work of one cycle, registered at its end.

=========  ===============================================  ==============================
Cycle      Range path                                       Doppler path
=========  ===============================================  ==============================
0          Entry 1: scan inputs                             Column r+1 registered, arms
                                                            of column r rotated
1          Entry 2: CUT distances from the arm ends         Sort stage 1
2          Entry 3: n, nr and table index, and the          Sort stage 2
           window takes the step
3          Entry 4: k' lookup, and the window applies the   Sort stage 3
           step
4          Select 1: training entries, ranks,               Sort stage 4
           max(k'-T, 0)
5          Select 2: 17 lanes, tree mask                    Sort stage 5
6          Select 3: tree levels 1 and 2                    Split 3: keys, 17 tests,
                                                            lowest right split
7          Select 4: tree levels 3 and 4                    Split 4: k'-th word, 32 masked
                                                            words, level 1
8          Select 5: carry-save of five partial sums        Split 5: levels 2 and 3
9          Select 6: range sum                              Split 6: sum and carry words
10         Select 7: total sum and k'-th word, held
11 to 15   Output delay, 4 x 85-bit bundle
16         ``os_look`` with winsum's ``ws_*``
=========  ===============================================  ==============================

The bundle still leaves ``ANM_CELL_LATENCY`` = 16 cycles after the step, in the
same cycle as winsum's, so decide's alignment did not change. The select grew
from 6 to 7 stages and the Doppler path takes 6 cycles ahead of the split (the
rotation and five sort stages), but in release 1.1 the narrow lead
stream waited four stages ahead of the window. We moved that wait to the
output, because each cycle between the step and the split would cost a
register of 4 x 16 x 33 bits on the Doppler path. The window now takes its step
straight from entry stage 2 and the output delay is 5 stages, which leaves the
select room for more stages before the latency would have to change.

Up to release 2.0.1 a shared rotator fed one lane register, loaded on
``sc_valid``, and the sort spread its 10 layers over 6 stages. To hold the
Doppler path at its head we moved the register ahead of the rotator and gave
each look its own, so the rotation now takes a cycle of its own between the
column register and the lane register. The sort gave up one stage for it and
now packs exactly two layers in each of five. The Doppler words still reach
split stage 3 in cycle 6, so the select, the output delay and the latency of
the unit are unchanged.

In unit synthesis at full size (``make synth-unit UNIT=anm_os``, MAX_TR = 32,
four looks) the 2D estimators grew os from about 152,000 cells to about
393,000. The 17-lane pick, 17 lanes over 73 slots of 32 bits in each look, is
its largest part.
``make pnr`` lays os out at full size, about 443,000 routed cells.

Clutter map
===========

The clutter map keeps a per-look average of every cell's power over earlier
frames in memory, and the clutter test compares the cell with it. This is the
clutter-map CFAR of O'Donnell, Muehe and Labitt as analysed by Nitzberg, and
it finds targets over stationary clutter that the spatial window cannot see.
It sits beside the spatial test, so fusion, the filter, offsets, SNR and
gather are unchanged. cmap does all of the work in four parts.

The fetch part (``anm_cmap_fetch``) walks the frame's chunks in scan order,
row by row, 64 cells a chunk and looks in turn, and requests each chunk from
axi_rd's client 2 once it has taken the chunk's beats from that look's FIFO
credit. Each look has a FIFO of four chunks (64 beats of 256 bits, 16 Kbit,
in 1R1W register-file macros). Because space is reserved before the request,
a returning beat always lands, so client 2 needs no data buffer in axi_rd and
its beats have no ready. A short list of requests in flight tells each
returning beat its look.

The scan claims one word per look for each step whose CUT lies in the map,
and ``cm_room`` allows such a step only while every look has an unclaimed word
and the write staging has a place for the cell. ``cm_room`` is built from
registers only, so no combinational loop runs through rowbuf's issue. The cell reaches cmap 18 cycles after its step, two stages of the row
buffer read and ``ANM_CELL_LATENCY`` of winsum, and only then reads its words
from the FIFOs, so no delay line of clutter words is needed.

The update part (``anm_cmap_update``) runs the four per-look tests and the
pooled test on multiply-compares (``anm_cmap_mulcmp``, 24 x 48 and 24 x 50
bits in 12-bit halves over six stages), whose results reach decide 12 cycles
after the cell, in time for its per-look decision. The update
``C + floor((CUT*2^32 - C)/2^s)`` is exact, done in 32-bit halves with a
registered carry over three stages. Init is the same update of a zero word at
a shift of zero.

The write part (``anm_cmap_write``) packs the updated words four to a beat
into two chunk slots of staging per look. Once a chunk is complete for every
look, which happens on the same cell for all of them, it requests the chunk's
write for looks 0 to L-1 in turn from axi_wr's clutter source and streams the
beats. The last beat of a row carries R mod 4 words when R is not a multiple
of 4, and axi_wr sets its strobes from the word count.

With four looks the scan needs one clutter beat a cycle, against the 0.9 that
the R channel gives at 10% stalls, so the scan then runs at the rate of the
clutter reads. Four chunks a look do not hide 200 cycles of latency behind a
full cube pool either, so a Detect row scan takes about 600 to 900 cycles
instead of R+Gr+Tr (review finding 19). This costs nothing that a target
depends on, because a two-look row takes about 27,000 cycles to fill. The
clutter reads add 8 bytes to the 768 of each cell and look (1.04%), reads and
writes together 2.1% of the cube traffic (review finding 20), so the packed
integration rate drops from about 7.2 to 7.13 samples a cycle.

An in-place update is safe because a word is always read before it is
written, and each job ends only after its last clutter write has its
response, so the next job reads the finished map. After an error or abort the
output map is partly written, and software that wants to run the frame again
keeps the input map by using separate bases.


Interference detection and blanking
===================================

A chirp from another radar that sweeps through our band leaves a short
broadband burst in a few chirps. After the range and Doppler FFTs the burst is
spread over every Doppler bin of the range cells it touched, so one look sees a
raised floor along whole range columns of its map. The two subframes are
frequency diverse and taken at different times, so an interferer seldom hits
both looks in the same columns. We test every column of every look once its map
is complete and blank the columns that fail, so that the CFAR does not see
them.

A column can only be tested once all of its rows are in, so a blanking job runs
the frame twice. Pass 1 is the normal cube pass without the scan. integ writes
the maps as usual but offers nothing to rowbuf and waits for no slot, and intf
adds every map word, clipped to PC, into its column sum. The first row of each
look writes its sums rather than adding to them, so nothing is left over from
an earlier job, an abort or the RAM contents after reset (review finding 23).
Once the last word of pass 1 is in, intf tests the columns, keeps the flags in
registers for the rest of the job and writes the mask. Pass 2 starts when the
tests have ended and every map write of pass 1 has its response. It reads every
row back in the usual fill order from row D-W, so all D+2W fill indices are
read-backs, and the scan runs over it exactly as over the normal fill. Pass 2
costs (D+2W)LR words at two rowbuf port cycles each, about 570,000 cycles
(1.8 ms) for a two-look frame of 512 by 256 at W = 11, and reads the maps once
more, 0.5% of the cube traffic.

intf keeps the sums in one RAM of 512 words of 160 bits, the four looks of a
column side by side, which the wrapper places as two 256 x 256 macros. A map
word takes three cycles of read, add and write. The words come from the map
writer's handshake, which intf cannot stall, so they wait in an eight-entry
queue. integ releases at most five words back to back after a stall and then
one every 24 cycles at best, so the queue never fills, and the checker asserts
it. The tests read one column a cycle with all looks at once, which Cross mode
needs anyway for the minimum over the other looks, and run on four copies of
cmap's multiply-compare. In an Absolute job the side NF*D is built by shift and
add in the first cycles of the job, and the other modes leave it at zero. From
the last word of pass 1 to the end of the tests takes R+14 cycles with an
empty queue and at most R+26. The mask is written as
one two-beat request a look through a fourth source of axi_wr, with error
source 6.

The flags reach the scan at its leading edge. rowbuf looks up the flags of the
lead column with each step and hands them to winsum and os beside the lead
data, and they travel down the range window with the cell, so every unit sees
the flags of the cells it holds. A blanked cell drops out of its look's range
sums, counts, censored sums and the os window exactly like a cell outside the
map. The Doppler arms lie in the CUT's own column and are never blanked.
winsum gives decide and cmap the CUT column's set (``ws_blank``), and forms the
fused powers over the looks that are not blanked in that column. Its fused
power stream runs one column ahead of the cells, so it carries its own copy of
the set (``ws_fp_blank``) for peak's range neighbours.

decide clears the per-look decision of a blanked look after the clutter test is
combined, so a blanked look neither declares nor participates, and FUSE_K is
not lowered (review finding 22). A pooled job declares nothing in a column with
a blanked look. peak leaves out a range neighbour whose column has a different
set of blanked looks, both in the filter and for the range offset (review
finding 25). cmap keeps a blanked cell's level in Learn, Detect and Alone and
writes 0 in Init (review finding 26). WCA and pooled fusion with any estimator
but CA and CC are refused at job start (review finding 24), because their
table indices assume one window shape for every cell.

The flags cost 2 Kbit of registers and the sums 80 Kbit (128 Kbit of macro).
With IMODE Off none of this changes a cycle of the job.


Doppler ambiguity resolution
============================

With staggered chirp timing each look has its own chirp period, so a fast
target folds into a different Doppler bin in each look. A look-0 bin d0 only
says that the unwrapped position is u = d0 + m*D for some fold m, and look l
then sees the target near ``u*rho[l] mod D``. Stagger mode finds m by pairing
each look-0 detection with the other looks' detections at the same range. The
ratio includes the carrier frequency as well as the chirp period, because the
looks are frequency diverse. At 77 GHz with carriers 1 GHz apart a fold-4
target lands 17 bins away from a prediction that ignores the carrier, which
resolved it at fold 5 (review finding 30).

The scan does not change. Every look already makes its own decision in
decide, so stagger mode only switches off fusion and lets each look's
decision stand. winsum hands peak the raw words of every look in rows d-1, d
and d+1 beside the fused stream, and peak runs one compare lane a look, each
with its own decision history for the tie rule and its own blanked columns. In
stagger mode the fused stream carries look 0's word alone, so the existing lane
becomes look 0's lane and the offsets and SNR come from look 0 without a second
copy of that logic. Every detection of any look goes to anm_dres instead of
gather.

Tables
------

dres keeps look-0 detections in a list in scan order, one single-port RAM of
4,096 entries, each with d0, r, the offsets, SNR, MASK, BLANK and the look-0
CUT. An entry beyond the cap is dropped with OVF, as outside stagger mode, so
the cap keeps the same detections in both modes (review finding 29). An earlier
plan kept every look in per-range slots and wrote records in range order, which
gave four records at most per range and, with a cap of 1, kept (200, 5) instead
of the first detection in scan order at (10, 300) (review findings 28 and 29).

The other looks go into match tables of eight slots per range and look. Up to
three looks insert in one cycle, so each look has its own RAMs, and the slot
counts sit in registers that job_clear resets, so an insert is a single write
with no read. A detection's bin and map word are written at address
{r, slot} of two single-port RAMs of the look. A ninth detection at one range
is dropped and sets TOVF. It costs a partner, never a record, because only
look-0 detections make records.

The plan banked the slots by r mod 3, so that ranges r-1, r and r+1 came out
of three RAMs in one cycle, with a bank word of eight bins written one slot at
a time through a write mask. Only the register-file macros have a write mask,
and eighteen of them could not be routed: every utilization and halo we tried
left more than a thousand spacing faults on M4 at their pin edges. The
resolve pass therefore reads the candidates one at a time, for all looks at
once, which costs up to 24 cycles an entry. That is still well under the
50 cycles or more that gather spends on each two-look record, and the tables
now sit in the same 2048 x 39 macros as the list.

Fold constants and the resolve pass
-----------------------------------

Positions are integers in units of 2^-16 bin modulo D*2^16, so the model can be
bit-exact. At job start dres forms ``S_l = D*rho[l] mod D`` and the constants
``K_l(m) = m*S_l mod D`` for m up to 2M by repeated addition, one addition a
cycle, and takes ``K_l(-m)`` as the complement. The constants also decide the
config check for aliasing: ``K_l(m1) - K_l(m2) = K_l(m1 - m2)``, so two
hypotheses can be told apart exactly when their difference h has
``K_l(h)`` more than 2*tau from 0 in some look. With rho[1] = 9/8 and D = 256,
K_1(8) = 0, so M = 7 would tie m = 5 with m = -3 (review finding 31). The
check takes 16 cycles, so a stagger job reaches its config verdict 16 cycles
later than other jobs.

The resolve pass runs once the scan's last cell has left peak. For each list
entry it reads the candidates of ranges r-1, r and r+1 in table order, forms
``d0*rho[l] mod D`` once, with an 8 x 18-bit multiply and a reduction by
compares, and then tests one hypothesis a cycle for all looks at once, adding K_l(m) and measuring the circular distance to each of the 24
candidates of a look. A registered tree picks the smallest error and its
candidate, the look errors are added, and the hypothesis counts as accepted
when every taking-part look is within tau. The best hypothesis replaces the
kept one only on a strictly smaller score, and the hypotheses go in the order
0, 1, -1, 2, -2 and so on, so ties go to the smaller ``|m|`` and then to m >= 0.

Two targets at one range whose look-1 bins sit one hypothesis step apart can
both match either cell. With rho = 17/16 and tau = 1, targets at u = 50.4 and
65 gave the first one two accepted folds, and it was reported resolved at the
wrong one (review finding 27). Candidates are therefore not assigned
exclusively, and a record is RESOLVED only with exactly one accepted
hypothesis. With two or more it is AMBIGUOUS, still with the best fold, and it
reports how many were accepted.

Records after the scan
----------------------

Records now leave after the scan, in list order. dres starts an entry only
while gather's detection queue has room, and the entry reaches gather well
inside the margin that ``det_room`` keeps for the scan pipeline. During the
scan dres sends gather nothing, so ``det_room`` stays high and never holds the
scan. After it, dres waits only on gather, which drains through its own read
and write clients, so the chain stays free of deadlock. A two-look record costs
gather about 50 cycles of AXI traffic, against the larger of 2M+1 and the
candidate count, plus a few cycles, an entry in dres, so gather sets the
pace. 4,096 two-look records take
about 200,000 cycles, under 3% of the frame.

Fused power means nothing across staggered looks, so the record carries the
resolution state, the fold, the number of accepted hypotheses and each other
look's matched bin, range step and map word in the fused-power fields. Each
look's snapshot comes from its matched cell, so a later angle estimate sees the
target in every look. A record that is not RESOLVED or AMBIGUOUS takes every
snapshot at (d0, r).


Flow control and deadlock
=========================

Flow control sits at the scan issue only. A column issues when its window slots
are complete and gather's detection queue has room for every cell that may still
be in flight (``ANM_PIPE_MAX`` plus a margin). When gather falls behind, the scan
waits. Then the fill waits for a free slot, integ stalls, and axi_rd stops
issuing client 0 bursts because it cannot reserve buffer space.

This chain cannot deadlock, for three reasons. Every wait points downstream to a
unit that drains without help from upstream: gather needs only snapshot reads
and writes, and snapshot reads have their own ID and their own buffer pool, so
they never wait behind a cube burst that cannot land. axi_rd reserves buffer
space before it issues a burst, so an R beat always has somewhere to go and the
R channel never backs up into the peer. axi_wr issues an AW only when all of its
W beats are buffered, so a write burst once started always completes. Its W
beats go out from the cycle the AW is presented, without waiting for AWREADY,
because a slave may wait for W before it accepts the address. axi_wr also keeps separate buffer space for map words and gather data. A map burst that
is still being packed waits on integ, which may itself be waiting on gather, so
it must never hold space that gather needs. With that, no unit waits on a unit
downstream of itself through a shared resource.

The clutter map adds one more wait at the scan issue. A step whose CUT lies in
the map issues only when every look's clutter FIFO holds that cell's word and
cmap's write staging has room for every cell in flight (``cm_room``). Neither
condition waits on anything upstream of cmap. The FIFOs are filled by client 2
of axi_rd, whose space is reserved in the FIFO before each read is issued, so
its beats always land. A clutter read waits at most for the round-robin turn
of the AR channel and for the limit of 16 bursts, and the bursts ahead of it
complete without the scan, because cube bursts have their row-buffer space
reserved too and snapshot bursts their own pool. The write staging drains
through the clutter source of axi_wr, which has its own buffer and depends only
on the peer. So every wait still points at a unit that drains by itself, and
the chain stays free of deadlock. The scan does run at the rate of the clutter
reads when they are slow, which only delays the fill and so the cube reads.

A job also never waits at its end. It starts only when it can reserve its entry
in the result queue, so software that is slow to pop results delays the next
job but never stalls the running one (review finding 5).


Errors, abort and the watchdog
==============================

A config error ends a job before it issues any AXI traffic. For everything else
the job unwinds. ctl raises ``unwind``, and from then on no unit starts new
work. axi_rd takes and drops all outstanding R beats, axi_wr finishes the W
beats of every burst whose AW it has presented and takes all B responses. When both are
idle, ctl pulses ``job_clear`` to return all units to their start state and then ends the
job with its status.

The point of waiting is that a job is reported ended only when all its AXI
transactions have completed. Otherwise a write could land in memory that
software had already reused (review finding 6). The watchdog raises its
interrupt cause at once, so software learns about a stuck job without waiting
for the drain, and the OUTSTANDING register shows what is still in flight. A
peer that never answers can only be recovered by resetting the block and the
peer together.

The first error response of a job is captured with its address, response and
source. Errors, the config check and the watchdog halt the job queue until
software resumes it. An abort empties the queue instead.


Register file
=============

regs (``anm_regs``) keeps the staging registers, the four-deep job queue of
job words with the active shadow ``job_cfg``, and the threshold table behind
``TABLE_ADDR`` and ``TABLE_DATA``. The APB access rules, the registers CTRL,
IRQ_EN, IRQ_STATUS, WATCHDOG, ERR_INFO, ERR_ADDR_LO/HI, OUTSTANDING and
CFG_ERR, the queue pointers and halt, the four-deep result queue, the interrupt
and the error capture above are in ``anm_apb_front``, which the angle block's
register file uses as well. regs decodes the rest of
the map and hands the front end its read word, which addresses are its own and
whether a ``TABLE_DATA`` access must wait, as it does while ctl owns the table.


Budgets
=======

================  ===============================================================
Item              Figure
================  ===============================================================
Default frame     2 looks x 512 x 256 cells x 192 channels = 50.3 M samples,
                  6.29 M beats
Reader, rows      16 bursts x 16 beats = 256 beats in flight against about 218
                  cycles of round trip at 200 cycles of latency. The R channel
                  limit of 0.9 beat a cycle (10% stalls) is reached: 7.2 samples
                  a cycle against the 6.8 target, 22 ms a frame.
Reader, cells     24-beat bursts, 10 in flight in the 256-beat pool, 1.06 beats
                  a cycle of capacity. Rows where every cell crosses 4 KB drop to
                  0.85, at most 2 rows in 16, so the frame averages about 0.89.
Read buffer       Written and read every cycle, so two one-port banks or a
                  double-width word (review finding 3)
Row scan          At most 548 steps plus the pipeline, against about 27,000
                  cycles to fill a two-look row
Row buffer        24 x 512 x 4 x 32 bits = 1,572,864 bits
Threshold table   4,096 x 24 bits, a 128 x 24-bit per-look shadow in flops and a
                  512 x 24-bit pooled shadow RAM
Detection cost    24L read beats and 24L+1 write beats, so 4,096 two-look
                  detections are about 3% of a frame
Widths            Map word 32 bits, cell sum 39, window sum 39 (pooled 41), WCA Z
                  55 (pooled 57), sum of the k' smallest 39 (80 words), CUT
                  side up to 73 and T*Z up to 81 bits
Clutter traffic   8 bytes read and 8 written per cell and look, 2.1% of the cube
                  traffic. At four looks the scan needs a clutter beat a cycle.
Clutter storage   FIFOs 4 x 64 x 256 bits = 64 Kbit, staging 4 x 32 x 256 bits
                  = 32 Kbit, both in 1R1W register-file macros
Clutter widths    C 64 bits, update difference 65 bits signed, per-look test
                  24 x 48 bits, pooled test 24 x 50 bits against a 66-bit side
Resolve tables    The look-0 list of 4,096 x 109 bits and, for each of looks 1
                  to 3, 4,096 bins of 8 bits and map words of 32 bits: about
                  940 Kbit in 18 single-port 2048 x 39 macros, and 6 Kbit of
                  slot counts in flops
================  ===============================================================


Unit interfaces
===============

The top level (``rtl/anm_cfar.v``) wires the units, and ``rtl/anm_defs.vh``
holds the shared widths, fields and encodings. All units keep these
conventions.

* All handshakes are valid and ready. A transfer happens on a rising edge with
  both high. Valid never depends combinationally on ready, and the payload holds
  still while valid is high and ready low.
* ``job_cfg`` is the active-job shadow. It changes only in the cycle after
  ``job_start`` and is stable from ``job_clear`` to the next ``job_start``. A unit
  registers derived values at ``job_clear`` if they sit on a critical path.
* ``job_clear`` is a one-cycle pulse from ctl, sent after the config check and
  again at the end of an unwind. Each unit returns all job state to its start
  value.
* ``unwind`` is a level from ctl. Units start no new work while it is high.
* ``idle`` from a unit means it holds no job work and has nothing outstanding.

================  ===============  =================================================
Between           Signals          Content
================  ===============  =================================================
regs, ctl         job_pending,     Start handshake. job_pending means a job is
                  job_start,       queued, the queue is not halted and a result
                  job_end          entry can be reserved. job_end carries the status
                                   and the config error bits. regs samples the
                                   record count, overflow and saturation count in
                                   that cycle.
regs, ctl         abort_req,       Abort pulse (regs has already emptied the
                  timeout,         queue), watchdog pulse, budget, and status bits
                  watchdog_budget  for STATUS
ctl, regs         table_busy,      ctl owns the table RAM while table_busy is high
                  tbl_rd_*         and reads it with one cycle of latency
ctl, decide       sh_wr_*          Table row copy into the per-look shadow (address
                                   0 to 127), then the pooled region (0 to 511)
ctl, os           kp_wr_*          k' for n = 0 to 80, computed without a divider,
                                   with N = 2*Tr, or 2*Tr+2*Td for OS2D and
                                   CMLD2D
ctl, axi_rd       rd0_cmd_*        One command per address run: address, beats,
                                   tag (sink, look, row end)
gather, axi_rd    rd1_cmd_*        Snapshot runs of 24 beats
axi_rd, sinks     cube_*,          Beats of each client in order, with tag and last
                  mapbk_*, snap_*  of run. Errors pulse err_* once per failing burst.
integ, rowbuf     rb_valid/ready,  One word forked to rowbuf and axi_wr with their
                  mw_valid/ready   own handshakes, in cube order, with look and row end
axi_wr, ctl       map_row_ack      One pulse per look row when all its responses
                                   are in, in order, gating the read-back
rowbuf, winsum    sc_*             One scan step: lead column data, the window
                                   column of every slot, slot masks for arms A and
                                   B and rows c-1 and c+1, first, last and frame
                                   last
rowbuf, os        sc_lead_*,       The lead column for the window, and the window
                  sc_col_data,     column and arm masks that winsum also gets,
                  sc_arm_a_mask,   for the Doppler words of OS2D and CMLD2D
                  sc_arm_b_mask
gather, rowbuf    det_room         A step may issue only while it is high
winsum, decide    ws_*             Per look CUT, U, V, A, B, edge counts and the
                                   censored sums and counts, plus the fused power
                                   of rows c-1, c and c+1
os, decide        os_look          Per look k'-th smallest, n, k' and the 39-bit
                                   sum of the k' smallest, in the same cycle as
                                   ws_*
decide, peak      dc_*             Per-look decisions, fused decision, CUT words,
                                   fused powers and the SNR sums
peak, gather      pk_*             One detection with all record fields, in scan
                                   order, and the frame end
gather, axi_wr    gw_req_*,        Write request (address, beats), then its beats.
                  gw_data_*,       gw_ack pulses once per request when all its
                  gw_ack           responses are in.
gather, regs      record_count,    Sampled by regs at job end
                  overflow
ctl, cmap         job_run          High in the run state, after the config check and
                                   the table copy. Clutter reads start only then.
cmap, axi_rd      rd2_cmd_*,       Clutter chunk runs, then their beats in order.
                  cmrd_*           cmap has reserved FIFO space for every beat, so
                                   the beats have no ready.
cmap, rowbuf      cm_room,         A step whose CUT lies in the map issues only
                  cm_step          while cm_room is high. cm_step marks such a step
                                   in its issue cycle, and the cell reaches ws_*
                                   18 cycles later.
cmap, decide      cm_look_pass,    Per-look and pooled clutter tests of a cell, 12
                  cm_pool_pass     cycles after its ws_* cycle
cmap, axi_wr      cw_req_*,        Clutter chunk write request (address, beats,
                  cw_data_*,       words in the last beat), then its beats. cw_ack
                  cw_ack           pulses once per request when its responses are in.
integ, intf       mw_fire          Each map word as the map writer takes it, with
                                   its look and row end
intf, ctl         intf_done,       The column tests have ended (pass 2 may start),
                  intf_idle        and nothing of intf is pending
intf, rowbuf      bl_col,          Flags of a column, one cycle after its index
                  bl_flags
rowbuf, winsum    sc_lead_blank    Blanked looks of the lead column, with the
                                   step. os takes it too.
winsum, decide    ws_blank,        Blanked looks of the CUT column, and of the
                  ws_fp_blank      column of the fused power stream. cmap takes
                                   ws_blank too.
decide, peak      dc_blank,        The same two sets at decide's output
                  dc_fp_blank
peak, gather      pk_blank         The record's BLANK field
intf, axi_wr      iw_req_*,        Mask write requests of two beats, one a look
                  iw_data_*,
                  iw_ack
intf, regs        blank_count      Blanked pairs, sampled at job end
================  ===============  =================================================


Holding unused datapaths
========================

A job reads only part of the datapath: one estimator, the looks below L, one
clutter and one interference mode, and the per-look rows only in stagger mode.
The registers at the head of each path that a job can leave unread load only on
the steps that read them, so the logic behind them sees steady inputs and does
not switch. No clock is gated. A hold is a load enable on an ordinary register,
or, where an enable would sit right in front of a multiplier and slow it, a
select that loads zero.

Every enable is either a bit that the unit registers from ``job_cfg`` at
``job_clear``, and so is static for the job, or the valid of the step, column
or record itself. None depends on a result of the path it holds, and no job
reads a path while it holds it, so results, latencies, rates and cycle bounds
are the same as without the holds.

.. list-table::
   :header-rows: 1
   :widths: 10 40 22 28

   * - Unit
     - Held path
     - Enable
     - Loads in
   * - os
     - Per-look stage-1 lead registers, blank history, stage-3 and stage-4
       registers, window step and the select's ``in_valid``
     - ``look_rank_reg`` (bit 0 for the shared step valid)
     - Steps of OS, CMLD, OS2D and CMLD2D jobs, looks below L
   * - os
     - Per-look Doppler column and arm-mask registers, select lanes 1 to 16
       and the split's tests against Doppler words
     - ``look_doppler_reg``, which is ``two_d`` in the select and split
     - Steps of OS2D and CMLD2D jobs with Td above 0, looks below L
   * - winsum
     - Censor keep bits, and with them the censored sums and counts
     - ``censor_used_reg`` (``censor_block`` ORed into the words)
     - CC jobs
   * - winsum
     - ``ws_lp_prev``, ``ws_lp_cur``, ``ws_lp_next`` and the words written
       into the raw delay
     - ``lp_load`` (``stagger_reg``)
     - Stagger jobs
   * - decide
     - Own operand registers of the GO and SO cross products, the WCA halves,
       the CC sums and the os fields
     - ``cross_load``, ``weighted_load``, ``cc_load``, ``os_load``, each
       with ``look_load`` (``ws_valid`` of a look below L)
     - Valid cells of a job whose estimator reads them
   * - decide
     - Halves after the CA sum
     - ``halves_pass_load``
     - GO and SO jobs
   * - decide
     - Pooled pair sums and test, pooled threshold read and its register
     - ``pool_load``, ``pool_ram_read``
     - Pooled jobs
   * - cmap
     - Cell CUTs and blanks at the update input, cleared at ``job_clear``
     - ``cell_load`` (``writes_reg``)
     - Init, Learn, Detect and Alone jobs
   * - cmap
     - The clutter tests' own copies of the CUTs and map words, zero
       otherwise
     - ``test_load`` (``tests_reg``)
     - Detect and Alone jobs
   * - intf
     - Column test sums and pair minima
     - ``sum_load`` (``col_valid``)
     - Columns under test
   * - intf
     - Absolute floor NF*D, zero otherwise
     - ``floor_bits_reg``
     - Absolute jobs
   * - intf
     - Z of each look, zero otherwise
     - ``z_load`` (``look_used``)
     - Looks below L
   * - dres
     - r x rho products and predictions of each look
     - ``look_on_reg`` (``look_on`` in ``anm_dres_match``)
     - Looks below L
   * - gather
     - Matched-cell fields of a record
     - ``start`` with ``stagger_reg``
     - Stagger jobs

A held path has to look to the next job that reads it as it would after a
reset. The os windows take no step while they hold, and ``job_clear`` marks
every slot empty and drops the pending step, so a window that held through
earlier jobs starts the next ranked job empty. The words left in its slots are
never live, and the first step of each row restarts the window and the blank
history in any case. The Doppler column registers are not cleared. Every CUT
sorts the column loaded by the step before it in the same row, and Tr is at
least 1, so a column from an earlier job never reaches a split.

In winsum, ``job_clear`` clears ``ws_lp_prev``, ``ws_lp_cur`` and
``ws_lp_next`` to zero, and they stay zero through a job without stagger. A
stagger job loads them every cycle from the cycle after the clear, with zeros
in cycles without a valid cell, exactly as after a reset. Outside CC every
word meets the censor compare ORed with all ones against a threshold of zero,
so every keep bit is zero and the censored sums and counts stay zero. A CC job
needs no clearing there, because the running sums restart on the first step of
each row. The other held registers (decide's operands, cmap's cell registers
and test copies, intf's sums, the dres products, gather's matched fields) are
loaded by the cell, column or entry that reads them, so what they held before
does not matter.

A few paths still switch in jobs that do not read them:

================  ==============================  ============================================
Unit              Path                            Reason
================  ==============================  ============================================
os                k' table write                  Written once a job, not once a step
winsum            OR gates of the censor block    Their data inputs still toggle, while the
                                                  compares behind them are constant
winsum            Multiplexers in front of        Their ``next_words`` input feeds the fused
                  ``ws_lp_*``                     powers in every job
decide            ``dc_lp`` delay                 Its input is constant outside stagger jobs,
                                                  because ``ws_lp_*`` hold
decide            Per-look tests in pooled jobs   Their ``dc_mask`` goes into the record
decide            Clutter gating bits             Narrow
decide            SNR and CA sums                 Read in every job
peak              Lane decision history           Narrow, and in unit synthesis an enable made
                                                  the unit larger and took most of its slack
cmap              Pooled test in Detect and       Its output is part of the unit's contract,
                  Alone jobs that are not pooled  which the testbench checks
cmap              Tag bits                        Narrow
intf              Column-sum lane adders of       The read-modify-write of each map word adds
                  unwritten looks                 the stale RAM lanes
dres              Multipliers                     The shared row input still toggles, and only
                                                  their product registers hold
================  ==============================  ============================================

rowbuf needed no change. A look-0 write clears the other looks of its cell and
slots outside the window read as zero, so looks at or above L already reach the
scan outputs as zero.

Each held path has a concurrent assertion in its unit's bound checker that its
registers stay stable while the job does not use the path, and these run in
every simulation like the other checkers. The os ones are in
``anm_os_hold_chk`` in ``rtl/checkers/anm_os_chk.sv``, and the others in
``anm_winsum_chk.sv``, ``anm_decide_chk.sv``, ``anm_cmap_chk.sv``,
``anm_intf_chk.sv``, ``anm_dres_chk.sv`` and ``anm_gather_chk.sv`` of the same
directory. ``anm_rowbuf_chk.sv`` asserts that the looks at or above L stay zero.
The top-level cases write RHO = 0 for unused looks, so only the dres unit
testbench exercises the dres holds. The verification plan lists the assertions.


Verification
============

The block is checked from the specification by a transaction-level model that
generates every top-level case and its expected memory image, by unit
testbenches for regs, axi_rd, axi_wr, winsum, os, gather, cmap, intf and dres, by bound checkers that run
in every simulation, and by the proofs below. How the cases map onto the
features is in ``doc/verification_plan.rst``.

The proofs run with ``make formal``, which fails on a failed, undecided or
timed-out proof and on a cover or reach goal that is not met. Each proof runs
at a reduced size set by parameters of the same RTL, and every property it
proves is also a concurrent assertion in the unit's bound checker, so the
simulator checks it at full size.

.. list-table::
   :header-rows: 1
   :widths: 12 30 16 30 12

   * - Target
     - Property
     - Mode
     - Size
     - Wall time, two cores
   * - formal-axi_rd
     - No beat lost, duplicated or reordered, bursts cover each run, at most
       the limit outstanding, no burst without reserved space, first error of
       each burst reported, unwind drops every beat and drains
     - Unbounded, k-induction of depth 2
     - Three clients, 4 outstanding bursts, pools of 8 and 4 beats, bursts of
       up to 4 beats (2 for the clutter client), runs of 1 to 7 beats; the
       cover reaches the limit with all three IDs outstanding
     - 81 s
   * - formal-axi_rd-wide
     - The same
     - Unbounded, k-induction of depth 2
     - 8 outstanding bursts, pools of 8 beats each
     - 537 s
   * - formal-rowbuf
     - No slot still in use is written by another fill index, every step reads
       its own filled window, a finished frame leaves every slot free
     - Unbounded, k-induction of depth 4
     - 8 slots, any legal job with 1 to 4 looks, R up to 16, D up to 12,
       W up to 3, blanking on or off (every fill a read-back with it on),
       clear, restart and unwind at any time
     - 6 s, reach checks up to 27 s
   * - formal-ctl
     - Every job ends within the bound of the interface specification
       (section Job-end bound), for DONE, CONFIG, BUS, ABORTED and TIMEOUT,
       with blanking on or off (two passes, column tests that end within
       T\ :sub:`test` of the last map row ack of pass 1) and stagger mode on
       or off (the fold check ends 16 cycles after job_clear with a free
       SALIAS verdict, and the resolve unit's idle is a free input)
     - Unbounded, k-induction of depth 4 (depth 3 for DONE)
     - MAX_RANGE 4, MAX_DOPPLER 3, copy of 32 and 81 entries, free clutter
       mode, shift and bases, C = 2, A = 4, E = 4 and a drain of 4 cycles;
       the k' entries and the OSK and EST checks also at range 65 and
       Doppler 17, where the k' remainder can reach its full width
     - 128 s
   * - formal-winsum
     - Each running sum of one look equals the recomputed window sum, with
       guard exclusion, edge counts, censoring and blanked cells left out
     - Unbounded, PDR
     - Tr up to 2, Gr up to 1, R up to 8, 2-bit cells, a free blank flag per
       column
     - 68 s
   * - formal-os
     - The sorted window stays sorted and holds exactly the window's
       unblanked cells
     - Unbounded, k-induction of depth 3
     - 9 slots (Tr up to 3, Gr up to 1), 3-bit values
     - 22 s
   * - formal-dres
     - The look-0 list holds exactly the first min(N0, CAP) look-0
       detections in scan order, with OVF set exactly when one was dropped,
       every insert of a look at a range takes the next slot, no slot is
       written twice in a job, and a ninth insert writes nothing and sets TOVF
     - Unbounded, k-induction of depth 2
     - The match tables and list of dres at MAX_RANGE 8, MAX_DOPPLER 9,
       MAX_CAP 4, any cap and R from 3, inserts of any looks in scan order,
       clear and reset at any time; the reach checks fill the list past the
       cap and one range past eight
     - 47 s
   * - formal-os (select)
     - The Doppler sort feeding the select gives n, k' and the k'-th smallest
       of the union by counting (rank), and the sum of the k' smallest (sum);
       the 16-key network sorts (network) and one compare-and-swap orders
       full 33-bit keys (compare)
     - Unbounded, k-induction of depth 10
     - rank: 7 slots (Tr up to 2, Gr up to 1), 4 Doppler words (Td up to 2),
       3-bit words; sum: 5 slots, 2-bit words; network: 16 one-bit keys over
       five stages; the arm rotation is left out
     - up to 61 s each

The times in the table were taken with the proofs pinned to two cores of a
machine that was busy with other work, so they are upper figures. For
release 1.3 the whole ``make formal`` step of CI, pinned to two cores, took
225 s wall and 430 s of CPU time, with these single runs among them:
formal-winsum 68 s, formal-axi_rd 81 s, the os window proof 22 s and its
select proofs up to 61 s each, the three sequencer proofs 114 to 128 s side by
side, and formal-rowbuf 6 s with its three reach checks up to 27 s. Earlier
sets took 262 s on six cores (release 1.2) and 274 s on two (release 1.1). It starts formal-winsum
first, as its PDR run is the longest single process, and every proof shares
make's job slots, so the rest fill the second core around it: pinned to two
cores of a busy machine the set took 342 s wall and 669 s of CPU time,
against 371 s and 719 s when formal-winsum came last. The wide read-master
proof is kept out of ``make formal`` for its run time. At the shipped limit of
16 bursts the induction step of the read-master proof did not finish within 45
minutes, although its cover reaches 16 bursts outstanding with all clients
delivering.

Two limits of the proofs are worth knowing. The row buffer proof tracks which
fill index owns each slot, not the data in it, so data through the row buffer
is checked by the top-level cases alone. The DONE bound is proved against fixed
response times C, A and E of the read path and the map writes. For other
values the bound is checked in simulation by the sequencer's checker, which
measures its own waits in every job and compares the job's end with the bound
computed from them in place of C, A, E and the drain time. These waits are the
wait of a read command at its handshake, the longest gap between map row acks
while a row is owed, the time from the last read-back command to the end, and
the unwind time until every unit is idle.
