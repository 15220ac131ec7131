=======================================
Anemone-CFAR interface specification
=======================================

Anemone-CFAR takes jobs from software over APB. A job names up to four looks of a
radar cube in memory. The block integrates the channel power of each cell into a
32-bit power map per look and writes the maps back to memory. It then runs a
two-dimensional CFAR over the maps, fuses the looks and writes one 32-byte record
per detection, together with a snapshot of that cell's channel data for each
look. This page defines everything that can be seen at the ports and registers.
The reference model and the tests are written from it alone, and where the RTL
and this page disagree, this page decides which one is fixed.

Numbers are decimal unless written in hex (``0x``). Bit ranges are written
``[msb:lsb]``. Every sum, product and comparison in the datapath is an exact
integer operation with no truncation.


Ports
=====

There is one clock and one synchronous reset. The ports are sampled on, and
change after, the rising edge of ``clk``.

================  =====  =====  =================================================
Port              Dir    Width  Meaning
================  =====  =====  =================================================
clk               in     1      Clock, 320 MHz target
rst_n             in     1      Synchronous reset, active low
s_apb_psel        in     1      APB4 select
s_apb_penable     in     1      APB4 enable (access phase)
s_apb_pwrite      in     1      APB4 write
s_apb_paddr       in     16     Byte address of the register
s_apb_pwdata      in     32     Write data
s_apb_pstrb       in     4      Write strobes, see `APB access rules`_
s_apb_pprot       in     3      Ignored
s_apb_prdata      out    32     Read data
s_apb_pready      out    1      Transfer done, low in wait states and in reset
s_apb_pslverr     out    1      Transfer failed, valid with ``s_apb_pready``
m_axi_awvalid     out    1      Write address valid
m_axi_awready     in     1      Write address ready
m_axi_awid        out    4      Always 0
m_axi_awaddr      out    40     Burst start address, a multiple of 32
m_axi_awlen       out    8      Beats minus one, 0 to 15
m_axi_awsize      out    3      Always 5 (32 bytes a beat)
m_axi_awburst     out    2      Always INCR (``01``)
m_axi_awcache     out    4      Always ``0011`` (normal, non-cacheable, bufferable)
m_axi_awprot      out    3      Always ``000``
m_axi_wvalid      out    1      Write data valid
m_axi_wready      in     1      Write data ready
m_axi_wdata       out    256    Write data, byte k of the beat in bits [8k+7:8k]
m_axi_wstrb       out    32     Byte strobes, all ones except the last beat of a
                                map row or clutter row (see `Power map`_ and
                                `Clutter map layout`_)
m_axi_wlast       out    1      Last beat of the burst
m_axi_bvalid      in     1      Write response valid
m_axi_bready      out    1      Write response ready
m_axi_bid         in     4      Not used, responses must return in AW order
m_axi_bresp       in     2      Write response
m_axi_arvalid     out    1      Read address valid
m_axi_arready     in     1      Read address ready
m_axi_arid        out    4      0 for cube and map read-back, 1 for snapshots,
                                2 for clutter map reads
m_axi_araddr      out    40     Burst start address, a multiple of 32
m_axi_arlen       out    8      Beats minus one, 0 to 23
m_axi_arsize      out    3      Always 5
m_axi_arburst     out    2      Always INCR
m_axi_arcache     out    4      Always ``0011``
m_axi_arprot      out    3      Always ``000``
m_axi_rvalid      in     1      Read data valid
m_axi_rready      out    1      Read data ready
m_axi_rid         in     4      Read ID, must be one the block issued
m_axi_rdata       in     256    Read data
m_axi_rresp       in     2      Read response
m_axi_rlast       in     1      Last beat of the burst
irq               out    1      Level interrupt, from a flop
================  =====  =====  =================================================

The AXI port has no lock, QoS, region or user signals, so the interconnect
should tie them to their normal-access defaults. The peer must follow AXI4. In
particular, read data of one ID returns in order, write responses return in AW
order, and ``m_axi_rlast`` marks the last beat of each read burst. An ID that
the block did not issue gives undefined results.

Parameters
----------

===========  =======  ==========================================================
Parameter    Default  Meaning
===========  =======  ==========================================================
MAX_RANGE    512      Largest range size R a job may use (at most 512)
MAX_DOPPLER  256      Largest Doppler size D a job may use (at most 256)
===========  =======  ==========================================================

Smaller values are used for formal proofs and for layout at reduced sizes. A job
that asks for more gets a config error (RANGE or DOPPLER).


Clock and reset
===============

The block is one clock domain, and a reset always resets all of it. In each
cycle in which ``rst_n`` is low, ``s_apb_pready``, ``m_axi_awvalid``,
``m_axi_wvalid``, ``m_axi_arvalid``, ``m_axi_bready`` and ``m_axi_rready`` are
low, so no port accepts a transfer while the block is in reset. These outputs
are therefore gated by ``rst_n`` and do not wait for a clock edge. ``irq`` is low
from the first rising edge in reset. The other outputs are undefined during
reset.

Reset returns the registers to the reset values in the tables below, empties
both queues, clears the queue halt and forgets all jobs and all outstanding
AXI transactions. Reset neither clears the threshold table RAM nor promises to
keep it, so software reloads the table after every reset. Because outstanding transactions are forgotten, the AXI peer
must be reset together with the block. An APB access in progress when reset is
asserted is abandoned and must be started again.

An APB access whose setup phase falls in the first cycle with ``rst_n`` high is
answered normally, with the same wait states and results as at any later time.


Normal operation
================

Software loads the threshold table once, writes a job into the staging
registers and writes ``CTRL.PUSH``. The job enters a four-deep job queue, and
the staging registers keep their values, so the next job can be edited and
pushed at once. The head job starts when the block is free, the queue is not
halted and the result queue has room for its entry. At its start the job is
copied into an active set of registers, its table row is copied into the
decision unit, and it runs from cube to records. When it ends, a result entry
is added to a four-deep result queue and ``IRQ_STATUS.JOB_END`` is set.
Software reads the ``RESULT_*`` registers and writes ``CTRL.POP``.

A minimal sequence for one job:

1. Write ``TABLE_ADDR`` = 0, then the 4,096 entries to ``TABLE_DATA``.
2. Write the staging registers (``0x100`` to ``0x1F4``), with the ``CHMASK``
   words set to ``0xFFFFFFFF`` to use all channels.
3. Write ``IRQ_EN`` = 1 and ``CTRL`` = 1 (PUSH).
4. Wait for ``irq``. Read ``RESULT_STATUS``, ``RESULT_RECORDS``, ``RESULT_SAT``
   and ``RESULT_TAG``.
5. Write ``CTRL`` = 8 (POP) and ``IRQ_STATUS`` = 1.


Registers
=========

APB access rules
----------------

Registers are 32 bits wide at byte offsets that are multiples of 4. An
access completes with no wait state, except for these:

* A read of ``TABLE_DATA`` takes one or two wait states.
* An access to ``TABLE_DATA`` while a job's start-up table copy runs waits until
  the copy has ended (at most 640 cycles plus a few).

A bus master must accept any number of wait states. ``s_apb_pprot`` is ignored.
``s_apb_pstrb`` is ignored on reads. A write changes a register only when
``s_apb_pstrb`` is ``1111``. A write with any other strobe value answers
PSLVERR and changes nothing.

An access answers PSLVERR, has no effect and reads 0 in these cases:

* the address is not in the register map (including any address whose two low
  bits are not zero, and the gaps of the map),
* a write to a read-only register,
* a write with a partial strobe.

A ``CTRL`` write whose PUSH or POP is refused also answers PSLVERR, as described
under `CTRL`_.

Unused bits of a register read as 0 and ignore writes. ``CTRL`` reads as 0.

Register map
------------

======  =================  ======  ============  ==================================
Offset  Name               Access  Reset         Description
======  =================  ======  ============  ==================================
0x000   ID                 RO      0x414E4D05    Block identifier and version
0x004   CTRL               WO      0             Queue actions, write one to act
0x008   STATUS             RO      0             Job, queue and table state
0x00C   IRQ_EN             RW      0             Interrupt enables
0x010   IRQ_STATUS         W1C     0             Interrupt causes
0x014   WATCHDOG           RW      0             Job cycle budget, 0 disables it
0x018   ERR_INFO           RO      0             First AXI error of the job
0x01C   ERR_ADDR_LO        RO      0             Its burst address, bits [31:0]
0x020   ERR_ADDR_HI        RO      0             Its burst address, bits [39:32]
0x024   OUTSTANDING        RO      0             AXI bursts in flight
0x028   RESULT_TAG         RO      0             Head result, job tag
0x02C   RESULT_STATUS      RO      0             Head result, status and flags
0x030   RESULT_RECORDS     RO      0             Head result, records written
0x034   RESULT_SAT         RO      0             Head result, saturated map words
0x038   TABLE_ADDR         RW      0             Threshold table entry index
0x03C   TABLE_DATA         RW      unknown       Threshold table entry at TABLE_ADDR
0x040   CFG_ERR            RO      0             Config check failures of the job
0x100   JOB_CTRL           RW      0             Looks, estimator, fusion, filter
0x104   JOB_SIZE           RW      0             Range and Doppler sizes
0x108   JOB_WINDOW         RW      0             Training and guard cells
0x10C   JOB_INTEG          RW      0             Integration shift
0x110   JOB_CENSOR         RW      0             Censor threshold
0x114   JOB_OSRANK         RW      0             Rank k of OS, CMLD, OS2D, CMLD2D
0x118   JOB_WEIGHTS        RW      0             WCA weights
0x11C   JOB_CAP            RW      0             Detection cap
0x120   JOB_TROWS          RW      0             Threshold row and pooled region
0x124   JOB_TAG            RW      0             Tag returned in the result
0x128   REC_BASE_LO        RW      0             Record base, bits [31:0]
0x12C   REC_BASE_HI        RW      0             Record base, bits [39:32]
0x130   SNAP_BASE_LO       RW      0             Snapshot base, bits [31:0]
0x134   SNAP_BASE_HI       RW      0             Snapshot base, bits [39:32]
0x138   JOB_CMAP           RW      0             Clutter map mode and shift
0x13C   JOB_CMAP_TC        RW      0             Clutter test multiplier
0x140   CHMASK0..CHMASK5   RW      0             Channel mask, six words to 0x154
0x158   JOB_INTF           RW      0             Interference detection mode
0x15C   JOB_INTF_TI        RW      0             Interference test multiplier
0x160   JOB_INTF_PC        RW      0             Column sum clip level
0x164   MASK_BASE_LO       RW      0             Blanking mask base, bits [31:0]
0x168   MASK_BASE_HI       RW      0             Blanking mask base, bits [39:32]
0x16C   JOB_STAGGER        RW      0             Stagger mode, fold limit, tolerance
0x170   JOB_RHO1..RHO3     RW      0             Look bin ratios, three words to 0x178
0x180   LOOK0 block        RW      0             Look 0 addresses, see below
0x1A0   LOOK1 block        RW      0             Look 1 addresses
0x1C0   LOOK2 block        RW      0             Look 2 addresses
0x1E0   LOOK3 block        RW      0             Look 3 addresses
0x200   CMAP0 block        RW      0             Look 0 clutter map bases
0x210   CMAP1 block        RW      0             Look 1 clutter map bases
0x220   CMAP2 block        RW      0             Look 2 clutter map bases
0x230   CMAP3 block        RW      0             Look 3 clutter map bases
======  =================  ======  ============  ==================================

Each look block holds seven registers. Offset 0x1C of a block is not mapped.

======  ============  ======  =====  ============================================
Offset  Name          Access  Reset  Description
======  ============  ======  =====  ============================================
+0x00   CUBE_LO       RW      0      Cube base, bits [31:0]
+0x04   CUBE_HI       RW      0      Cube base, bits [39:32] in [7:0]
+0x08   DSTRIDE       RW      0      Doppler stride in bytes, 32 bits
+0x0C   RSTRIDE       RW      0      Range stride in bytes, 32 bits
+0x10   MAP_LO        RW      0      Power map base, bits [31:0]
+0x14   MAP_HI        RW      0      Power map base, bits [39:32] in [7:0]
+0x18   NFLOOR        RW      0      Noise floor Nf of the look for Absolute
                                     interference detection, a map word
======  ============  ======  =====  ============================================

Each clutter block holds four registers.

======  ============  ======  =====  ============================================
Offset  Name          Access  Reset  Description
======  ============  ======  =====  ============================================
+0x00   CIN_LO        RW      0      Clutter map input base, bits [31:0]
+0x04   CIN_HI        RW      0      Clutter map input base, bits [39:32] in [7:0]
+0x08   COUT_LO       RW      0      Clutter map output base, bits [31:0]
+0x0C   COUT_HI       RW      0      Clutter map output base, bits [39:32] in
                                     [7:0]
======  ============  ======  =====  ============================================

The ``*_HI`` registers of the 40-bit addresses (REC_BASE_HI, SNAP_BASE_HI,
CUBE_HI, MAP_HI, CIN_HI, COUT_HI, MASK_BASE_HI and ERR_ADDR_HI) use bits [7:0].

CTRL
----

======  ======  ======  =====================================================
Bit     Field   Access  Action when written with 1
======  ======  ======  =====================================================
0       PUSH    WO      Copy the staging registers into the tail of the job
                        queue
1       ABORT   WO      Empty the job queue and abort the running job
2       RESUME  WO      Clear the queue halt
3       POP     WO      Remove the head of the result queue
======  ======  ======  =====================================================

Several bits in one write act in the order ABORT, RESUME, POP, PUSH, each seeing
the result of the ones before it. Thus ABORT with PUSH leaves the new job alone
in the queue. A PUSH that finds the queue full, or a POP that finds the
result queue empty, is skipped and the write answers PSLVERR. The other actions
of that write still take effect. The queues are judged as they stood before the
cycle of the write, so a job that starts, or a result that arrives, in that same
cycle does not change the outcome. The one exception is the order above: a PUSH
in the same write as ABORT always finds room, even when the queue was full.

A STATUS read started after an ABORT write has completed shows ``UNWINDING`` set,
or ``BUSY`` clear if the job has already ended. A job issues no AXI transaction
before its config check and table copy have ended.

STATUS
------

=======  ==========  ======  =====  ===============================================
Bits     Field       Access  Reset  Description
=======  ==========  ======  =====  ===============================================
0        BUSY        RO      0      A job has started and has not ended
1        HALTED      RO      0      The job queue is halted, no job starts
2        TABLE_BUSY  RO      0      The start-up table copy is running
3        UNWINDING   RO      0      The running job is unwinding (error, abort,
                                    timeout)
[6:4]    JOBQ        RO      0      Jobs in the job queue, 0 to 4 (the running job
                                    is not counted)
[10:8]   RESQ        RO      0      Entries in the result queue, 0 to 4
=======  ==========  ======  =====  ===============================================

Interrupts
----------

``IRQ_EN`` and ``IRQ_STATUS`` share one layout. ``IRQ_STATUS`` bits are set by
the events below and cleared by writing 1. When an event sets a bit in the same
cycle as a write clears it, the bit stays set. The ``irq`` output is a flop that
takes ``|(IRQ_STATUS & IRQ_EN)`` each cycle and follows a change of either
register one cycle later.

====  ========  ======  =====  ====================================================
Bit   Field     Access  Reset  Set when
====  ========  ======  =====  ====================================================
0     JOB_END   W1C     0      Any job ends, in the cycle its result entry is added
1     ERROR     W1C     0      A job ends with status CONFIG or BUS
2     TIMEOUT   W1C     0      The watchdog of the running job expires (at once,
                               before the job has unwound)
====  ========  ======  =====  ====================================================

WATCHDOG
--------

Bits [31:0] hold a budget B in clock cycles, RW, reset 0. A job samples the
value when it starts. The watchdog expires B+1 cycles after the cycle in which
the job starts, unless the job has ended or is unwinding by then, and the
TIMEOUT cause is set within two cycles of the expiry. A budget of 0 disables
it. Writes never affect a job that has already started.

ERR_INFO and ERR_ADDR
---------------------

These registers hold the first AXI error response of the most recent job. They
are cleared when a job starts and are then written once, by the first read or
write burst of that job whose response is not OKAY. A read burst and a write
burst that fail in the same cycle capture the read. Later errors of the same job
are not recorded.

=======  ======  ======  =====  ==================================================
Bits     Field   Access  Reset  Description
=======  ======  ======  =====  ==================================================
0        VALID   RO      0      An error has been captured
[2:1]    RESP    RO      0      The response (2 SLVERR, 3 DECERR, 1 EXOKAY)
[6:4]    SOURCE  RO      0      0 cube or map read-back read, 1 snapshot read,
                                2 map write, 3 snapshot or record write,
                                4 clutter map read, 5 clutter map write,
                                6 blanking mask write
=======  ======  ======  =====  ==================================================

``ERR_ADDR_LO`` and ``ERR_ADDR_HI`` hold the start address (AxADDR) of the failing
burst, not the address of the failing beat. The block never asks for exclusive
access, so EXOKAY is treated as an error like SLVERR and DECERR.

OUTSTANDING
-----------

=========  =====  ======  =====  ================================================
Bits       Field  Access  Reset  Description
=========  =====  ======  =====  ================================================
[4:0]      RD     RO      0      Read bursts issued whose last beat has not
                                 arrived, over all three ARIDs, 0 to 16
[20:16]    WR     RO      0      Write bursts issued whose response has not
                                 arrived, 0 to 31
=========  =====  ======  =====  ================================================

Result queue
------------

The ``RESULT_*`` registers show the head of the result queue. Reading them does
not remove it, ``CTRL.POP`` does. When the queue is empty all fields read 0.

================  =======  ========  ======  =====  ======================================
Register          Bits     Field     Access  Reset  Description
================  =======  ========  ======  =====  ======================================
RESULT_TAG        [15:0]   TAG       RO      0      JOB_TAG of the job
RESULT_STATUS     [2:0]    CODE      RO      0      End status, see below
RESULT_STATUS     8        OVF       RO      0      Detections were dropped at the cap
RESULT_STATUS     9        BLANK     RO      0      The interference tests of the job ran
RESULT_STATUS     10       TOVF      RO      0      A stagger match table was full
RESULT_STATUS     [27:16]  NBLANK    RO      0      Blanked (look, column) pairs, 0 to
                                                    2,048
RESULT_STATUS     31       VALID     RO      0      The result queue is not empty
RESULT_RECORDS    [12:0]   RECORDS   RO      0      Records written, 0 to 4,096
RESULT_SAT        [19:0]   SAT       RO      0      Map words that saturated
================  =======  ========  ======  =====  ======================================

====  =========  ===================================================================
Code  Status     Meaning
====  =========  ===================================================================
0     NONE       Only seen when the queue is empty
1     DONE       The frame completed
2     CONFIG     The job failed its config checks and issued no AXI transaction
3     BUS        An AXI error response ended the job
4     TIMEOUT    The watchdog ended the job
5     ABORTED    Software aborted the job
====  =========  ===================================================================

TOVF is set when a detection of a look l >= 1 was dropped because its
range already held eight (see `Match tables`_). It is 0 outside stagger mode
and for a CONFIG result, and for BUS, TIMEOUT and ABORTED it shows what the
scan had reached. BLANK is set when the job's interference tests have completed (IMODE not
Off), whatever the end status, and NBLANK then counts the pairs (l, r) with
l < L and r < R whose flag is set. A job that ends before its tests have
completed, and a job with IMODE Off, report both as 0. For a CONFIG result RECORDS, OVF and SAT are 0. For BUS, TIMEOUT and ABORTED
they show the counts reached when the job ended, so RECORDS is at most the
count the job would have reached as DONE and SAT at most its full count. These
counts depend on timing and are for information only. A job that does not end
DONE may have written parts of its maps, records and snapshots, and software
must treat them as invalid.

Threshold table
---------------

The table holds 4,096 entries of 24 bits. ``TABLE_ADDR`` bits [11:0] (RW, reset
0) select an entry. ``TABLE_DATA`` bits [23:0] write or read the selected entry,
and each completed ``TABLE_DATA`` access, read or write, then increments
``TABLE_ADDR`` modulo 4,096. An access that answers PSLVERR does not increment
it. The table is not reset. Its use is given in `Threshold table use`_.

CFG_ERR
-------

Bits [21:0] (RO, reset 0) hold the config check failures of the most recent job.
They are cleared when a job starts and set when a job ends with status CONFIG.
The bits are listed in `Config checks`_.

ID
--

Reads ``0x414E4D05`` (the characters ``ANM`` and version 5). Version 2 was the
first with the clutter map registers, version 3 the first with the four-bit
EST field and the two-dimensional estimators, version 4 the first with
interference detection and blanking, and version 5 the first with stagger
mode.


Job parameters
==============

Staging registers
-----------------

The staging registers are RW with reset value 0. PUSH copies all of them, and
they keep their values afterwards.

===========  =======  ========  ===================================================
Register     Bits     Field     Meaning and legal range
===========  =======  ========  ===================================================
JOB_CTRL     [2:0]    LOOKS     Look count L, 1 to 4
JOB_CTRL     [7:4]    EST       Estimator: 0 CA, 1 GO, 2 SO, 3 WCA, 4 CC, 5 OS,
                                6 CMLD, 7 OS2D, 8 CMLD2D
JOB_CTRL     [10:8]   FUSE_K    k of the k-of-L rule, 1 to L, ignored when pooled
JOB_CTRL     11       POOLED    1 selects pooled fusion
JOB_CTRL     12       FILTER    1 enables the local-maximum filter
JOB_SIZE     [9:0]    RANGE     Range size R, 1 to MAX_RANGE
JOB_SIZE     [24:16]  DOPPLER   Doppler size D, 1 to MAX_DOPPLER
JOB_WINDOW   [5:0]    TR        Range training cells a side Tr, 1 to 32
JOB_WINDOW   [10:8]   GR        Range guard cells a side Gr, 0 to 4
JOB_WINDOW   [19:16]  TD        Doppler training cells a side Td, 0 to 8
JOB_WINDOW   [25:24]  GD        Doppler guard cells a side Gd, 0 to 3
JOB_INTEG    [4:0]    SHIFT     Integration shift, 0 to 31
JOB_CENSOR   [31:0]   CENSOR    CC censor threshold C (map word units)
JOB_OSRANK   [6:0]    K         Rank K, 1 to 2*Tr for OS and CMLD, 1 to 2*Tr+2*Td
                                for OS2D and CMLD2D, ignored by the others
JOB_WEIGHTS  [15:0]   A         WCA weight a, UQ2.14
JOB_WEIGHTS  [31:16]  B         WCA weight b, UQ2.14
JOB_CAP      [12:0]   CAP       Detection cap, 1 to 4,096
JOB_TROWS    [4:0]    ROW       Threshold row for the per-look tests, 0 to 31
JOB_TROWS    [10:8]   PREGION   Pooled threshold region, 0 to 7
JOB_TAG      [15:0]   TAG       Returned in RESULT_TAG
JOB_CMAP     [2:0]    CMODE     Clutter map mode: 0 Off, 1 Init, 2 Learn,
                                3 Detect, 4 Alone
JOB_CMAP     [11:8]   CSHIFT    Clutter averaging shift s, 1 to 8 (weight 2^-s),
                                used by Learn, Detect and Alone
JOB_CMAP_TC  [23:0]   TC        Clutter test multiplier Tc, UQ8.16
JOB_INTF     [1:0]    IMODE     Interference detection: 0 Off, 1 Absolute,
                                2 Cross
JOB_INTF_TI  [23:0]   TI        Interference test multiplier Ti, UQ8.16
JOB_INTF_PC  [31:0]   PC        Clip level Pc of the column sums, a map word
NFLOOR       [31:0]   NF        Per look, noise floor Nf[l] for Absolute, a map
                                word
MASK_BASE    [39:0]   MBASE     Blanking mask base, LO and HI halves
JOB_STAGGER  0        SMODE     1 selects stagger mode
JOB_STAGGER  [10:8]   FOLDS     Fold limit M, 0 to 7 (hypotheses -M to M)
JOB_STAGGER  [23:16]  TAU       Match tolerance tau in look bins, UQ3.5
JOB_RHOn     [17:0]   RHO       Bin ratio rho[n] of look n = 1 to 3 against
                                look 0, UQ2.16
===========  =======  ========  ===================================================

The 40-bit record base, snapshot base, mask base and the per-look cube, map and
clutter map bases are written as LO and HI halves. ``CHMASK`` word w bit b is the mask bit of channel
32w+b (channel 0 is ``CHMASK0`` bit 0, channel 191 is ``CHMASK5`` bit 31). A set
bit includes the channel in the sum. The reset value includes no channel, so
software writes ``0xFFFFFFFF`` to all six words to use every channel. Looks
l >= L are not used and their registers are not checked.

Config checks
-------------

A job is checked when it starts. If any check fails, the job ends at once with
status CONFIG, issues no AXI transaction and writes its failures to ``CFG_ERR``.
Each check is made on the raw field values, independently of the others, and
all failing checks are reported together.

===  ========  ===================================================================
Bit  Name      Fails when
===  ========  ===================================================================
0    LOOKS     L = 0 or L > 4
1    RANGE     R = 0 or R > MAX_RANGE
2    DOPPLER   D = 0 or D > MAX_DOPPLER
3    WINDOW    Tr = 0, Tr > 32, Gr > 4 or Td > 8 (every 2-bit Gd is legal)
4    RSPAN     R < 2*(Tr+Gr)+1
5    DSPAN     2*(Td+Gd)+1 > D
6    EST       EST > 8
7    FUSE      POOLED = 0, SMODE = 0 and (FUSE_K = 0 or FUSE_K > L)
8    OSK       EST is OS or CMLD and (K = 0 or K > 2*Tr), or EST is OS2D or
               CMLD2D and (K = 0 or K > 2*Tr+2*Td)
9    CAP       CAP = 0 or CAP > 4,096
10   ALIGN     For some look l < min(L, 4), the cube base, DSTRIDE, RSTRIDE or map
               base is not a multiple of 32, or the record base or snapshot base
               is not
11   STRIDE    For some look l < min(L, 4), RSTRIDE < 768
12   CMODE     CMODE > 4
13   CSHIFT    CMODE is Learn, Detect or Alone and (CSHIFT = 0 or CSHIFT > 8)
14   CALIGN    For some look l < min(L, 4), the clutter output base is not a
               multiple of 32 with CMODE Init, Learn, Detect or Alone, or the
               clutter input base is not with CMODE Learn, Detect or Alone
15   IMODE     IMODE = 3
16   ICROSS    IMODE is Cross and L < 2
17   IEST      IMODE is not Off and EST is WCA, or IMODE is not Off, POOLED = 1
               and EST is neither CA nor CC
18   IALIGN    IMODE is not Off and the mask base is not a multiple of 64
19   SLOOKS    SMODE = 1 and L < 2
20   SPOOL     SMODE = 1 and POOLED = 1
21   SALIAS    SMODE = 1 and two fold hypotheses cannot be told apart, see
               `Fold constants`_
===  ========  ===================================================================

RSPAN means that at most one side of the range window is ever cut off by a range
edge. DSPAN means that the Doppler window never wraps onto itself. The block does
not check that memory regions are disjoint. Overlapping cube, map, record and
snapshot regions give undefined results.


Memory formats
==============

All addresses are byte addresses modulo 2^40 and all data is little-endian.

Cube
----

Cell (d, r) of look l starts at ``cube_base[l] + d*DSTRIDE[l] + r*RSTRIDE[l]``.
It holds 192 channels of 4 bytes, 768 bytes or 24 beats. Channel c is at bytes
4c to 4c+3 of the cell, with I (signed 16 bits) in bytes 4c and 4c+1 and Q
(signed 16 bits) in bytes 4c+2 and 4c+3. Beat b of a cell holds channels 8b to
8b+7. With RSTRIDE = 768 the cells of a Doppler row are contiguous.

Power map
---------

Row d of look l starts at ``map_base[l] + 2048*d`` whatever R is, and word r
(32 bits) of the row is at byte 4r. A row is written as ceil(R/8) beats. When R
is not a multiple of 8, the last beat has strobes only for its R mod 8 words
(bytes 0 to 4*(R mod 8)-1), and the bytes from 4R to 2047 of the row are never
written. Each row d < D of each look l < L is written once per job.

Record
------

Record j is one beat at ``record_base + 32*j``. Word k is bytes 4k to 4k+3.
Unused bits are 0.

====  =========  ==========  =====================================================
Word  Bits       Field       Content
====  =========  ==========  =====================================================
0     [9:0]      RANGE       Range index r
0     [24:16]    DOPPLER     Doppler index d
0     [31:28]    BLANK       Looks blanked in column r, bit l for look l
1     [15:0]     SNR         SNR in dB, signed Q8.8
1     [19:16]    MASK        Per-look decisions, bit l for look l, 0 for l >= L
1     [22:20]    NPART       Number of participating looks
1     24         NOISE_ZERO  The SNR noise sum was 0
1     25         CUT_ZERO    The SNR CUT sum was 0
1     [29:28]    FP_HI       Fused power bits [33:32] (over the looks not
                             blanked in column r)
2     [15:0]     ROFF        Range offset, signed, LSB 2^-12 bin
2     [31:16]    DOFF        Doppler offset, signed, LSB 2^-12 bin
3     [31:0]     FP_LO       Fused power bits [31:0]
4..7  [31:0]     CUT         Map word of look 0 to 3 at (d, r), 0 for l >= L
====  =========  ==========  =====================================================

Blanking mask
-------------

With IMODE not Off, the flags of look l < L are written as 64 bytes at
``mask_base + 64*l``. Bit r of the look is bit (r mod 8) of byte r/8, and is 1
when column r is blanked. Bits for r >= R are 0. Each look's mask is written
once per job, as one burst of two beats with full strobes.

Snapshot
--------

The snapshot of record j and look l is a copy of the 768 bytes of cube cell
(d, r) of look l, written at ``snapshot_base + 768*(j*L + l)``.
In stagger mode the cell of look l >= 1 is its matched cell, see `Records in
stagger mode`_.

Clutter map layout
------------------

Each look has a clutter level C for every cell, a 64-bit unsigned word in
UQ32.32 format, so C = 2^32 stands for one map-word unit. Row d of look l starts
at ``cin[l] + 4096*d`` whatever R is, and word r of the row is at byte 8r. The
updated map has the same layout at ``cout[l]``. A row is read and written in
chunks of up to 64 words (16 beats), chunk k holding words 64k to 64k+63. When
R is not a multiple of 4, the last beat of a row carries R mod 4 words, is
written with strobes for bytes 0 to 8*(R mod 4)-1 only, and may be read whole.
The bytes from 8R to 4095 of a row are never written.

``cin[l]`` and ``cout[l]`` may be equal, which updates the map in place,
because the block reads every word before it writes the same word. Any other
overlap between the two maps, or between a clutter map and the cube, power map,
record or snapshot regions, gives undefined results.


Integration
===========

For each cell (d, r) of each look l < L the block forms

``S = sum over channels c with mask bit 1 of (I_c^2 + Q_c^2)``

exactly (at most 39 bits) and writes the map word

``word = min(round_half_even(S / 2^SHIFT), 2^32 - 1)``.

Round half to even means that a quotient exactly halfway between two integers
goes to the even one (with SHIFT = 2, S = 6 gives 2 and S = 10 gives 2). A word
that is clamped to 2^32-1 counts one saturation in ``RESULT_SAT``, and the
looks count separately. Map words read back from memory are not counted
again.


Detection
=========

Window
------

Every cell (d, r) with 0 <= d < D and 0 <= r < R is a cell under test (CUT). Its
window is a cross with four arms of training cells, in the same look.

===  ================================  =====================================
Arm  Cells                             Count
===  ================================  =====================================
U    (d, r-Gr-Tr) to (d, r-Gr-1)       nU, those with range index >= 0
V    (d, r+Gr+1) to (d, r+Gr+Tr)       nV, those with range index < R
A    (d-Gd-Td, r) to (d-Gd-1, r)       Td
B    (d+Gd+1, r) to (d+Gd+Td, r)       Td
===  ================================  =====================================

Range does not wrap, so cells outside 0 to R-1 are left out of U and V. Doppler
wraps, so the row indices of A and B are taken modulo D. U, V, A and B also
name the sums of the map words of their cells. The leading half is U and A, with
n1 = nU+Td cells, and the lagging half is V and B, with n2 = nV+Td cells. A
range arm is shortened when its count is below Tr.

Estimators
----------

Each look's estimator gives a noise sum Z, a divisor m (so that Z/m is the noise
level per cell), a table index n and a used flag. A look makes no decision when
its estimator is not used.

======  =====================================================================
Est.    Z, m, n and used
======  =====================================================================
CA      Z = U+V+A+B, m = n = n1+n2. Used when m > 0.
GO      A half is eligible when it has at least one cell. With both eligible,
        the leading half is taken when (U+A)*n2 >= (V+B)*n1, else the lagging
        half. With one eligible, that one is taken. Z is the sum of the half
        taken and m its cell count. n = n1+n2. Used when a half is eligible.
SO      A half is eligible when it has at least one cell and its range arm is
        not shortened. With both eligible, the leading half is taken when
        (U+A)*n2 <= (V+B)*n1, else the lagging half. Otherwise as GO.
WCA     A half is eligible when its weight is non-zero (a for leading, b for
        lagging) and it has at least one cell. Z = a*(U+A) + b*(V+B) with the
        raw 16-bit weights, m = n1+n2, n = 64+n1-n2. Used when a half is
        eligible.
CC      A training cell of any arm survives when its word is <= CENSOR. Z is
        the sum of the survivors, m = n = their count. Used when m > 0.
OS      Range arms only. n = nU+nV, k' = ceil(K*n/(2*Tr)), Z is the k'-th
        smallest of the n words (counting equal words separately), m = 1.
        Used when n > 0.
CMLD    Range arms only. n and k' as OS, Z is the sum of the k' smallest words,
        m = k'. Used when n > 0.
OS2D    All four arms. n = nU+nV+2*Td, k' = ceil(K*n/(2*Tr+2*Td)), Z is the
        k'-th smallest of the n words (counting equal words separately),
        m = 1. Used when n > 0.
CMLD2D  All four arms. n and k' as OS2D, Z is the sum of the k' smallest
        words, m = k'. Used when n > 0.
======  =====================================================================

On a GO or SO tie both halves have the same mean, so the choice does not change
the decision. The table index counts the cells that the estimator looked at, so
a cell at a range edge reads a different table entry from an interior cell. For
WCA the index is 64+n1-n2 because with a different from b the two edges need
different entries. The SO rule keeps an edge cell from testing against a single
short half, for which the 24-bit table cannot hold a large enough multiplier.

The four rank estimators scale K from a full window of N words to the n words a
cell has, with k' = ceil(K*n/N). N is 2*Tr for OS and CMLD and 2*Tr+2*Td for
OS2D and CMLD2D. The words of OS2D and CMLD2D are those of the nU+nV range cells
inside the map and of the Td cells of each of the arms A and B. Doppler wraps and
DSPAN keeps the window from overlapping itself, so every cell has exactly 2*Td
Doppler cells and only the range edges shorten n. The table index n is
therefore at most 2*32+2*8 = 80, and the pooled index n_p, the sum over the
looks, at most 320. Because K <= N, k' never exceeds n, and RSPAN keeps n at Tr
or more, so every rank estimator is used at every cell of a job that passed its
checks. With Td = 0, OS2D and CMLD2D give exactly the Z, m and n of OS and CMLD.
CENSOR is used by CC alone and is ignored by the rank estimators.

Decision test
-------------

Look l declares the CUT when its estimator is used and

``CUT * m * 2^16 >= T * Z``

where CUT is the look's map word at (d, r) and T is the 24-bit table entry at
index ``ROW*128 + n``. For WCA the weights carry 14 fraction bits, so the test
is ``CUT * m * 2^30 >= T * Z``. The test is inclusive, so a window of zeros
declares any CUT, including 0.

Fusion
------

========  ====================================================  =====================
Rule      Fused decision                                        Participating looks
========  ====================================================  =====================
k-of-L    At least FUSE_K of the L looks declare the cell       The declaring looks
Pooled    One test on the sums over the L looks, see below      All L looks
========  ====================================================  =====================

The pooled test sums CUT, Z, m and n over the L looks into CUT_p, Z_p, m_p and
n_p. It declares the cell when at least one look's estimator is used and
``CUT_p * m_p * 2^16 >= T_p * Z_p`` (``2^30`` for WCA), with T_p the entry at
index ``PREGION*512 + n_p``. The looks share one window geometry, so n_p stays
below 512 and still tells the window shapes apart. The per-look decisions are
made under either rule and reported in the record's MASK.

The fused power of a cell is ``P(d, r) = sum over l < L of CUT_l(d, r)``, 34
bits.

Threshold table use
-------------------

The entries are unsigned UQ8.16 multipliers, so entry value e stands for
e/65536 (``0x0A0000`` is 10.0). The table can be seen as 32 rows of 128 entries
or 8 pooled regions of 512 entries, each region covering four rows. A job reads
entries ``ROW*128`` to ``ROW*128+127`` for its per-look tests and, when pooled,
``PREGION*512`` to ``PREGION*512+511`` for the pooled test. Queued jobs with
different estimators, windows or look counts should use different rows.

For the rank estimators an entry stands for a rank as well as a cell count, and
k' depends on N and K besides n. Jobs that share an index n but differ in N or
K therefore need different rows. For example, with K = 12 an interior OS2D cell
with Tr = 4 and Td = 4 has n = 16 and k' = 12, while an OS2D cell with Tr = 8
and Td = 2 and nr = 12 range words at an edge also has n = 16, but
k' = ceil(12*16/20) = 10.

When a job starts and passes its checks, the block copies its row, and its
pooled region if pooled, into internal shadows (640 cycles at most). A job
therefore uses the table as it stood when the job started. A
``TABLE_DATA`` access that would complete after the start waits until the copy
has ended, and later writes never affect the running job.

Local-maximum filter
--------------------

With ``FILTER`` = 0 every cell with a true fused decision is a detection. With
``FILTER`` = 1 a cell with a true fused decision is a detection unless one of
its neighbours N has

* P(N) > P(CUT), or
* P(N) = P(CUT), N precedes the CUT in scan order and N's fused decision is
  true.

The neighbours of (d, r) are the positions ((d+i) mod D, r+j) for i and j in
{-1, 0, 1} with 0 <= r+j < R, taken as a set and leaving out (d, r) itself. So
range neighbours stop at the edges, Doppler neighbours wrap, and with D = 1 or
D = 2 positions that coincide count once and the CUT never counts as its own
neighbour. Scan order runs d from 0 to D-1 and, within a row, r from 0 to R-1,
so N precedes the CUT when its row index is smaller, or its row index is the
same and its range index smaller. Note that a wrapped neighbour in row D-1 of a
CUT in row 0 follows the CUT, and a wrapped neighbour in row 0 of a CUT in row
D-1 precedes it. On a plateau of equal declared cells this rule keeps exactly
the first one in scan order, and a declared cell next to an equal cell that was
not declared is still kept.

Offsets
-------

The range offset uses p- = P(d, r-1), p0 = P(d, r) and p+ = P(d, r+1). It is
computed only when 0 < r < R-1, p0 >= p-, p0 >= p+ and the curvature
``c = p- - 2*p0 + p+`` is negative. Then ``delta = (p- - p+) / (2*c)`` bins, which
lies in [-0.5, 0.5], and ROFF is delta*4096. Otherwise ROFF is 0. The
Doppler offset follows the same rule on P((d-1) mod D, r), P(d, r) and
P((d+1) mod D, r). These rows wrap, so there is no edge condition, and with
D <= 2 the offset is always 0. An offset may differ from
the double-precision value of delta*4096 by at most 8 LSB (2^-9 bin).

SNR
---

Over the participating looks, let Lp be their number, Ps the sum of their CUT
words, Ns the sum of their n1+n2 and Zs the sum of their U+V+A+B. The CA sums are
used whatever the estimator, so the SNR does not depend on the estimator or the
look count. Note that n1+n2 and U+V+A+B here are the CA counts and sums of the
window, not the estimator's n and Z. For OS2D and CMLD2D the count equals n, but
Zs is still the sum of all the training words. The SNR is

``SNR = 10*log10((Ps/Lp) / (Zs/Ns))`` dB

and the field is ``round(256*SNR)`` saturated to -32768 to 32767. It may differ
from 256*SNR computed in double precision by at most 2 LSB. When Ps = 0 the
field is ``0x8000`` and CUT_ZERO is set. Otherwise, when Zs = 0 the field is ``0x7FFF`` and
NOISE_ZERO is set. When both are 0 both flags are set and the field is
``0x8000``. NPART is Lp.

Cap and record count
--------------------

Detections are numbered j = 0, 1, 2 and so on in scan order. Detection j < CAP
is written as record j with its L snapshots. A detection with j >= CAP is
dropped with no AXI traffic, and the job's OVF flag is set. A detection counts
towards ``RESULT_RECORDS`` only when all of its snapshot writes and its
record write has its write response, and the count rises in scan order. A DONE
job reports ``RESULT_RECORDS = min(detections, CAP)`` and OVF set exactly when
there were more than CAP detections. Record slots and snapshot slots j >=
``RESULT_RECORDS`` are never written by a DONE job.


Clutter map
===========

The clutter map is a per-look average of each cell's power over earlier frames.
A job selects one of five modes with CMODE, a shift s from CSHIFT (the weight
is w = 2^-s) and a multiplier Tc from TC.

======  ==========  ===============================================  ============================
CMODE   Reads       Writes C' for every cell (d, r) of every look    Per-look decision
======  ==========  ===============================================  ============================
Off     nothing     nothing                                          Spatial test
Init    nothing     ``C' = CUT*2^32``                                Spatial test
Learn   C           ``C' = C + floor((CUT*2^32 - C) / 2^s)``         Spatial test
Detect  C           as Learn                                         Spatial test and clutter test
Alone   C           as Learn                                         Clutter test
======  ==========  ===============================================  ============================

CUT is the look's map word at (d, r) and C its clutter level read from
``cin``. The update is exact. ``CUT*2^32 - C`` is a signed 65-bit difference,
the division by 2^s rounds towards minus infinity, and C' always lies between C
and ``CUT*2^32``, so it never leaves the 64-bit range. Every cell of every look
l < L is written once per job in Init, Learn, Detect and Alone, whether or not
it is declared.

The clutter test of look l passes when

``CUT * 2^32 >= Tc * floor(C / 2^16)``

with Tc the raw 24-bit TC field, so Tc = 0 passes every cell. In Detect a look
declares the CUT when both its spatial test (see `Decision test`_) and its
clutter test pass. In Alone the clutter test replaces the spatial test, and a
look declares on it even where its estimator is not used (a CC window whose
cells are all censored, for example). The per-look decisions so formed are the
ones that k-of-L fusion counts, that MASK reports and that choose the
participating looks of the SNR.

With pooled fusion the pooled clutter test passes when

``(CUT_0 + ... + CUT_{L-1}) * 2^32 >= Tc * (floor(C_0/2^16) + ... + floor(C_{L-1}/2^16))``.

In Detect the fused decision is the pooled test of `Fusion`_ and the pooled
clutter test. In Alone it is the pooled clutter test alone. The per-look
decisions of a pooled job are formed as above and are reported in MASK.

The local-maximum filter, offsets, SNR, records and snapshots are the same in
every mode. Software starts a map with an Init job and then runs Learn or
Detect jobs, each writing the map that the next one reads. In steady state over
homogeneous exponential noise the false-alarm rate of the clutter test is
``prod over k >= 0 of 1/(1 + T*w*(1-w)^k)`` with T = Tc/2^16.


Interference detection and blanking
===================================

A chirp from another radar raises the floor of whole range columns of one look.
With IMODE not Off the block tests every range column of every look once the
look's map is complete, and blanks the columns that fail before the CFAR sees
them.

Column test
-----------

For look l < L and column r < R the clipped column sum is

``F[l][r] = sum over d < D of min(P[l][d][r], PC)``

where P is the map word. It is exact in 40 bits. Column r of look l is blanked
when

======== ===================================================================
IMODE    Column r of look l is blanked when
======== ===================================================================
Off      never
Absolute ``F[l][r] * 2^16 >= TI * NF[l] * D``
Cross    ``F[l][r] * 2^16 >= TI * min over m < L, m != l of F[m][r]``
======== ===================================================================

TI is the raw 24-bit field (UQ8.16), so TI = 0 blanks every column, which is
legal. Cross needs at least two looks (see `Config checks`_). A column that
every look sees raised, such as clutter or a wide target, is not blanked in
Cross mode. The flags are fixed for the rest of the job.

Two passes
----------

With IMODE not Off the frame runs in two passes. Pass 1 integrates every row of
every look and writes the maps, as a job without blanking does, but runs no
CFAR. When every word of pass 1 has been formed the column tests run, the
mask is written (see `Blanking mask`_) and pass 2 reads every map row back
and runs the CFAR of `Detection`_ with the flags. The order of reads and writes
is given under `Fill order`_. The CFAR of pass 2 sees the map words that pass 1
wrote into memory.

Blanked cells
-------------

A cell (d, r) of look l is blanked when column r of look l is blanked. Its
effects are these.

==============  ==================================================================
Where           Effect
==============  ==================================================================
CUT             Look l does not declare the cell, on neither the spatial nor the
                clutter test, and its MASK bit is 0.
Range arms      A blanked cell is left out of U, V, nU and nV, of the CC
                survivors and of the rank estimators' words, exactly as a cell
                outside the map. So nU, nV, n1, n2, m and n count the cells
                actually used. An arm with a count below Tr is shortened for
                the SO rule.
Doppler arms    Never blanked, because A and B lie in the CUT's own column.
k-of-L          A blanked look counts as not declaring. FUSE_K is unchanged.
Pooled          No cell of a column blanked in any look l < L is declared.
Fused power     The sum over the looks l < L not blanked in column r.
Filter          A range neighbour (j != 0) whose column has a different set of
                blanked looks from the CUT's column is left out, as a position
                outside the map.
Offsets         ROFF is 0 unless both range neighbours' columns have the CUT's
                set of blanked looks. DOFF is unchanged (same column).
Record          BLANK gives the set of column r, FP is the fused power above, and
                CUT holds every look's map word.
Clutter map     A blanked cell keeps C' = C in Learn, Detect and Alone, and Init
                writes C' = 0.
==============  ==================================================================

With FILTER = 1 the neighbour rule of `Local-maximum filter`_ compares P(N), the
fused power of N over N's own unblanked looks, with P(CUT). A neighbour that is
kept has the CUT's set, so both are sums over the same looks.

The rank estimators scale K as before, with n now the count of words used, so
``k' = ceil(K*n/N)``. A look whose range arms are all blanked has n = 0 for OS
and CMLD (not used) and n = 2*Td for OS2D and CMLD2D. GO and SO keep the index
n1+n2, so two window shapes with the same count share a table entry. For WCA
the index 64+n1-n2 would no longer tell window shapes apart, so WCA with
blanking is a config error, and pooled fusion with blanking is allowed with CA
and CC only, whose thresholds depend on the total count alone.

SNR uses the participating looks as before, with the counts n1+n2 and sums
U+V+A+B of `SNR`_ taken without the blanked cells, as for the estimators. A
blanked look never declares, so it never participates under k-of-L, and a
pooled detection has no blanked look.
With IMODE = Off every result, record, map and clutter word is exactly that of a
job without this feature.


Doppler ambiguity resolution
============================

With staggered chirp timing the looks have different chirp periods, so one
radial velocity folds into a different Doppler bin in each look. In stagger
mode (SMODE = 1) every look detects on its own, each look-0 detection is
paired with the other looks' detections at the same range, and the block finds
the fold m for which the unwrapped position ``u = d0 + m*D`` predicts the bins
of the other looks. The ratio ``rho[l] = (f[l]*T[l]) / (f[0]*T[0])`` of look l
includes the carrier frequency f as well as the chirp period T, because the
looks are frequency diverse, so a target at u look-0 bins appears in look l at
``u*rho[l] mod D``.

Per-look detection
------------------

Each look l < L declares a cell on its own test, with the spatial test, the
clutter test and blanking exactly as in `Clutter map`_ and
`Interference detection and blanking`_. There is no fusion, FUSE_K is not
used, and pooled fusion is a config error. A look's declared cell is a
detection of that look when FILTER = 0, or when FILTER = 1 and no neighbour N
of the cell has

* P_l(N) > P_l(CUT), or
* P_l(N) = P_l(CUT), N precedes the CUT in scan order and look l declares N,

where P_l is look l's map word. The neighbours are those of
`Local-maximum filter`_, except that a neighbour in a column blanked for look l
is left out, as a position outside the map.

For a look-0 detection the offsets of `Offsets`_ use P_0 in place of P, and
ROFF is 0 unless neither range neighbour's column is blanked for look 0. The
SNR of `SNR`_ is that of look 0 alone, so Lp = 1, Ps is look 0's CUT word, Ns
its n1+n2 and Zs its U+V+A+B. MASK still gives every look's decision at
(d, r) and BLANK the blanked set of column r.

Match tables
------------

Look-0 detections are numbered j = 0, 1, 2 and so on in scan order. Detection
j < CAP enters the look-0 list as entry j. A look-0 detection with j >= CAP is
dropped and sets OVF, exactly as in `Cap and record count`_.

A detection (d, r) of look l >= 1 enters the match table of look l at range r,
which holds up to eight detections a range in scan order. A ninth and later
detection of one look at one range is dropped and sets TOVF. It never costs a
record, but the look-0 detection it would have matched may then be unresolved.

Fold constants
--------------

All positions are kept in units of 2^-16 bin, modulo ``Q = D*2^16``. With
ρ_l the raw RHO field of look l (rho[l] = ρ_l/2^16) and τ the raw TAU field
(tau = τ/32), the block forms at job start

* ``S_l = (D*ρ_l) mod Q``,
* ``K_l(m) = (m*S_l) mod Q`` for m = 0 to 2M, by repeated addition of S_l,
* ``K_l(-m) = (Q - K_l(m)) mod Q`` for m = 1 to M.

The circular distance of two positions x and y is
``dist(x, y) = min((x - y) mod Q, (y - x) mod Q)``. The job fails with SALIAS
when some h with 1 <= h <= 2M has ``dist(K_l(h), 0) <= τ*2^12`` (that is,
2*tau) for every look l = 1 to min(L, 4)-1. Then hypotheses m and m+h lie
within 2*tau of each other in every other look and cannot be told apart.
SALIAS is never set with L < 2, which SLOOKS reports. With D = 0 every position
is 0, so SALIAS is set when M >= 1. For
example, with rho[1] = 9/8 and D = 256, S_1 = 32 bins and K_1(8) = 0, so a
two-look job with M = 4 or more fails. With M = 3 the closest hypotheses are
32 bins apart in look 1, so the job passes at any tau. The check runs with every SMODE job, so a stagger job reaches its
verdict later than other jobs (see `Job-end bound`_).

Resolve pass
------------

The resolve pass starts once the scan has finished its last row and handles
the look-0 list in order, entry j = 0 to N0-1. For an entry at (d0, r) look
l = 1 to L-1 takes part when column r is not blanked for look l. For each
taking-part look, the candidates are the table entries of look l at ranges
r-1, r and r+1 that lie inside the map, in that range order and in table order
within a range, each with its index d and range step s = -1, 0 or +1. The
prediction and the error of hypothesis m are

* ``p_l(m) = ((d0*ρ_l) mod Q + K_l(m)) mod Q``,
* ``e_l(m) = min over the candidates c of dist(p_l(m), d_c*2^16)``,

with the first candidate in the order above chosen among equal distances. A
look with no candidate has no error and accepts no hypothesis. Hypothesis m
(-M <= m <= M) is accepted when ``e_l(m) <= τ*2^11`` for every taking-part
look. Its score is the sum of e_l(m) over the taking-part looks, exact in
2^-16 bin.

The hypotheses are compared in the order m = 0, 1, -1, 2, -2, ..., M, -M and
the first accepted one with the smallest score is chosen, so ties go to the
smaller ``|m|`` and then to m >= 0. With NACC the number of accepted hypotheses,
the entry's state is

=============  ==  ==========================================================
State          #   When
=============  ==  ==========================================================
UNRESOLVED     0   No look takes part, or NACC = 0
RESOLVED       1   NACC = 1
AMBIGUOUS      2   NACC >= 2
=============  ==  ==========================================================

A RESOLVED or AMBIGUOUS entry carries the chosen m and, for each taking-part
look, the matched candidate of m (its d, range step and map word). An
UNRESOLVED entry has m = 0 and no matched cells, and with no taking-part look
NACC is reported as 0. Candidates are not assigned exclusively, so two targets
at one range whose look-1 bins sit one hypothesis step apart can both match
the same cell, and each is then AMBIGUOUS rather than wrong.

As an example take D = 256, rho[1] = 17/16 (ρ_1 = 69,632), M = 7 and tau =
1.25 (τ = 40). Then S_1 = 16 bins and K_1(m) = 16m bins. A target at u = 562.3
bins is detected in look 0 at d0 = 50 (m = 2) and in look 1 at
round(562.3*17/16 mod 256) = 85. The predictions are ``53.125 + 16m`` mod 256,
so m = 2 gives 85.125 with error 0.125, and every other m misses by 15 bins or
more. The entry is RESOLVED with m = 2.

Records in stagger mode
-----------------------

Entry j of the list is written as record j, in list order, after the scan. It
uses the record layout of `Record`_ with these fields changed.

====  =========  ==========  =====================================================
Word  Bits       Field       Content in stagger mode
====  =========  ==========  =====================================================
0     [13:10]    NACC        Number of accepted hypotheses, 0 to 15
0     [27:25]    MATCHED     Bit l-1 set when look l has a matched cell
1     [22:20]    NPART       1
1     [27:26]    STATE       0 UNRESOLVED, 1 RESOLVED, 2 AMBIGUOUS
1     [31:28]    FOLD        Chosen m, signed, 0 when UNRESOLVED
3     [7:0]      D1          Matched d of look 1
3     [9:8]      S1          Matched range step of look 1, signed
3     [17:10]    D2          Matched d of look 2
3     [19:18]    S2          Matched range step of look 2, signed
3     [27:20]    D3          Matched d of look 3
3     [29:28]    S3          Matched range step of look 3, signed
4     [31:0]     CUT0        Map word of look 0 at (d0, r)
5..7  [31:0]     CUTl        Map word of look l at its matched cell, 0 when
                             look l has none
====  =========  ==========  =====================================================

FP_HI and FP_LO are not written, because fused power means nothing across
staggered looks, and Dl and Sl are 0 for a look without a matched cell. RANGE,
DOPPLER, ROFF, DOFF, SNR, the flags and BLANK are those of the look-0
detection. Snapshot l of record j is taken from look l's matched cell
``(Dl, r+Sl)`` when MATCHED bit l-1 is set, and from (d0, r) otherwise, at the
usual ``snapshot_base + 768*(j*L + l)``. The count rises on write responses in
record order, and a DONE job reports ``RESULT_RECORDS = min(N0, CAP)`` with OVF
as in `Cap and record count`_.

With SMODE = 0 the fields above and TOVF are those of a job without this
feature.


AXI traffic of a frame
======================

Fill order
----------

The frame is processed row by row in Doppler. Let W = max(Td+Gd, 1). The block
works through fill indices i = 0 to D+2W-1, where fill index i stands for
Doppler row d = (D-W+i) mod D.

1. For i < D, each look l = 0 to L-1 in turn: read the cube cells of row d,
   integrate them and write map row d of look l.
2. For i >= D, each look l in turn: read back map row d of look l (ceil(R/8)
   beats at ``map_base[l] + 2048*d``). The read-back of fill index i is issued
   only after all map write bursts of fill index i-D, for all looks, has its
   write response.

Fill indices D to D+2W-1 read back rows D-W to D-1 and 0 to W-1, which were
integrated first, so the CFAR at the wrap sees the map words in memory.
Every row is integrated once. CUT row c is processed once fill index c+2W is
complete, so detections come out in scan order.

With IMODE not Off the order has two passes.

1. Pass 1, fill indices i = 0 to D-1, each look l = 0 to L-1 in turn: read the
   cube cells of row d = (D-W+i) mod D, integrate them and write map row d of
   look l.
2. The column tests run once every map word of pass 1 has been formed, and the
   mask of each look l < L is written.
3. Pass 2, fill indices i = 0 to D+2W-1, each look in turn: read back map row
   d = (D-W+i) mod D of look l. The first read-back of pass 2 is issued only
   after the column tests have ended and every map write burst of pass 1 has
   its write response.

CUT row c is processed once pass-2 fill index c+2W is complete. Pass 2 reads
every map row of the frame, rows D-W to D-1 and 0 to W-1 twice.

Bursts
------

Cube reads are address runs. With RSTRIDE = 768 a look row is one run of 24*R
beats at ``cube_base + d*DSTRIDE``. Otherwise each cell is a run of 24 beats,
cells r = 0 to R-1 in order. A read-back is a run of ceil(R/8) beats, and a
snapshot read is a run of 24 beats at the cube cell.

In Learn, Detect and Alone the clutter map is read in chunks. For each CUT row
d from 0 to D-1, each chunk k from 0 to ceil(R/64)-1 and each look l from 0 to
L-1 in turn, the block reads a run of min(16, ceil((R-64k)/4)) beats at
``cin[l] + 4096*d + 512*k``. In Init, Learn, Detect and Alone it writes the
updated words as runs of the same size at ``cout[l] + 4096*d + 512*k``, in the
same order.

Read runs are cut at every 4 KB boundary into pieces. A piece of 24 beats or
less is one burst. A longer piece is cut into bursts of 16 beats from its start,
with a shorter last burst. Write runs (a map row of ceil(R/8) beats, a snapshot
of 24 beats, a record of one beat, a clutter chunk of up to 16 beats) are cut at every 4 KB boundary and then into
bursts of 16 beats, with a shorter last burst. No burst crosses a 4 KB boundary.

Order guarantees
----------------

* ARID 0 carries the cube runs of the whole frame in fill order, then the
  read-back runs in fill order. Its bursts are issued in that order.
* ARID 1 carries the snapshot reads, in record order and looks 0 to L-1 within a
  record.
* ARID 2 carries the clutter map reads in the order given under `Bursts`_.
* At most 16 read bursts are outstanding, over all three IDs together.
* Every write uses AWID 0. Map writes are issued in fill order, looks in turn.
  The gather writes of record j (snapshot of look 0 to L-1, then the record)
  are issued after those of record j-1. Clutter writes are issued in the
  order given under `Bursts`_.
* A clutter word is written only after it has been read, so an in-place
  update never reads a word that this job has written.
* A read-back of map row data is issued only after the map write of that row
  has its response (see `Fill order`_).
* With IMODE not Off, the mask writes are issued once the column tests have
  ended, looks 0 to L-1 in order. Their order against the read-backs of pass 2
  and against other writes is free.

The order is free between bursts of different ARIDs, between map, gather and
clutter writes, and between a write burst's AW and its W beats (the block may
present W beats before, with or after their AW). Read data of different IDs may
arrive interleaved. The block can stall any channel at any time, and the peer
may too.

Written bytes
-------------

A job writes only the bytes named here: its map rows (bytes 0 to 4R-1 of rows
d < D of looks l < L), its record slots j < CAP, its snapshot slots j < CAP,
in modes other than Off its clutter rows (bytes 0 to 8R-1 of rows d < D
at ``cout[l]`` of looks l < L) and, with IMODE not Off, bytes 0 to 64L-1 at
the mask base. After a DONE job each map word holds its value
from `Integration`_, each clutter word its value from `Clutter map`_, and
exactly records and snapshots 0 to ``RESULT_RECORDS``-1 have been written. A
job that ends otherwise may have written part of its clutter map, so software
that wants to repeat a frame keeps the input map by using separate bases.


Errors, abort and watchdog
==========================

Job end
-------

A job ends when its frame is complete, when its config check fails, or when it
has unwound after a bus error, an abort or a watchdog expiry. A job is reported
ended only after all AXI transactions it issued have completed. Each read burst
has its last beat and each write burst has sent its last beat and received its
response. No write of a job lands after its result appears. When a job ends, its
result entry is added, ``IRQ_STATUS`` is updated and, for status CONFIG, BUS or
TIMEOUT, the queue halt is set.

Unwinding
---------

An error response, a ``CTRL.ABORT`` or a watchdog expiry starts unwinding of the
running job, and ``STATUS.UNWINDING`` rises. The block may still present a new
AR or AW burst in the two cycles after the cause (the error response, the ABORT
write or the watchdog expiry), and no new burst later. It takes and drops all
outstanding read beats, completes every write burst whose AW it has presented,
and takes all write responses. It issues no other write, so data held for a
burst whose AW was not yet presented is dropped. When nothing is outstanding the
job ends. The first cause decides the status (BUS, ABORTED or TIMEOUT). An ABORT
written in the cycle of an error response comes first. Later causes change
neither the status nor the error capture, except that an ABORT always empties
the job queue and a later error is still captured if it is the first of the job.
The watchdog stops counting once unwinding has begun.

A peer that never answers keeps a job from ending, and only a reset of the block
together with the peer recovers it. Given a peer that answers each transaction
within a bounded latency, a job ends within its watchdog budget plus the
time to drain what is outstanding.

Job-end bound
-------------

Every job ends within a bound set by its fields, its watchdog budget B and the
response times around it. We count cycles from the cycle in which the job
starts (``STATUS.BUSY`` is set from the next cycle) to the cycle in which it
ends.

==========  ==================================================================
Status      Latest end
==========  ==================================================================
CONFIG      Cycle 3 with SMODE = 0 and cycle 3 + T\ :sub:`k` with SMODE = 1,
            always exactly
ABORTED     Cycle t + Δ + 3, where t is the cycle of the ``CTRL.ABORT`` write
BUS         Cycle t + Δ + 3, where t is the cycle of the error response
TIMEOUT     Cycle B + Δ + 3
DONE        Cycle T\ :sub:`done`, given below
==========  ==================================================================

Δ is the drain time. It is the larger of 98 and c - t - 1, where c is the cycle
in which the last AXI transaction of the job completes (its last read beat or
its last write response is taken), if the job issued any, and t = B for
TIMEOUT. So the job ends by the later of cycles t + 101 and c + 2. The 98
cycles are needed because the gather unit still passes to the writer the data
of snapshot and record bursts that were queued but whose AW was not presented,
and the writer drops it. That is at most four snapshots and a record (97 beats)
at one beat a cycle.

A job that nothing stops ends DONE by cycle

  T\ :sub:`done` = 4 + T\ :sub:`copy` + (C+1)(N\ :sub:`cube` + 2WL) +
  (A+1) L min(2W, D) + E + 3

with these terms:

* T\ :sub:`copy` = max(N\ :sub:`table` + 3, 82) is the start-up copy. N\ :sub:`table`
  is 128 threshold entries, or 640 with POOLED, and the k' table of 81 entries
  (n = 0 to 80) takes 82 cycles alongside.
* N\ :sub:`cube` = D (n\ :sub:`0` + ... + n\ :sub:`L-1`) counts the cube read runs,
  where n\ :sub:`l` is 1 for a look with RSTRIDE = 768 and R otherwise. 2WL
  counts the read-back runs.
* C + 1 is the longest time from the presentation of one ARID 0 run to that of
  the next. A run is presented in the cycle in which the AR of its first burst
  is first offered. The first run is counted from cycle 4 + T\ :sub:`copy`, and a
  read-back run from the later of the previous run and the write response of
  the last map row it waits for (see `Fill order`_). A burst is offered only
  when the read buffer has room for it, so C grows with the cube data still in
  flight.
* A is the longest stretch of cycles in which a map row is owed and no map row
  is completed. A row is owed from the presentation of its last cube run and
  is completed by the write response of its last burst. The read-back waits
  for the first L min(2W, D) rows to complete.
* E is the time from the presentation of the last read-back run until the job
  ends. It covers the scan, the gather, the clutter map and every AXI
  transaction still to finish.

With the clutter map on, its reads and writes enter the bound through C, A and
E. A row scan waits for clutter words and for room to stage the updated words,
so a slow clutter read or write holds the scan, which holds the row slots and
so the cube read runs (C). The last clutter chunks of the frame are read,
tested, written and acknowledged within E. The formula is unchanged.

With IMODE not Off the read-back runs of pass 2 replace the 2WL of the
formula by (D+2W)L, the acks awaited before pass 2 are all LD of pass 1, and
the column tests end within T\ :sub:`test` = LR + 26 cycles of the last word
of pass 1. C counts the first read-back run of pass 2 from T\ :sub:`test` cycles
after the later of the previous run and the last map row write response of
pass 1:

  T\ :sub:`done` = 4 + T\ :sub:`copy` + (C+1)(N\ :sub:`cube` + (D+2W)L) +
  (A+1) L D + T\ :sub:`test` + E + 3

With SMODE = 1 the fold constants of `Fold constants`_ take T\ :sub:`k` = 16
cycles before the verdict of the config check, and they are added to
T\ :sub:`copy`. E then includes the resolve pass, which starts when the
frame's last cell has left the filter and ends within
T\ :sub:`res` = N\ :sub:`0` (2M + 32) + 32 cycles, N\ :sub:`0` being the
length of the look-0 list, not counting the cycles in which gather has no
room for a record.

With B >= T\ :sub:`done` the watchdog never fires before the frame completes.
With a smaller budget the job may end TIMEOUT instead. For example, a job with
B = 1,000,000 that the watchdog stops ends by cycle 1,000,101, or two cycles
after its last AXI transaction completes if that is later.

As an example, take two packed looks, R = 4, D = 3, W = 1 and no pooling, a
frame with no detections and a peer that answers reads and writes after one
cycle with no stalls. Then T\ :sub:`copy` = 131 and N\ :sub:`cube` = 6, so there
are ten runs of which the six cube runs have 96 beats each. The first run is
presented in cycle 138. The read buffer takes the first two runs and part of
the third at once. After that each cube run waits until the integration has
drained 96 beats, so runs are presented up to 96 cycles apart and C = 95. The
first map row write response arrives in cycle 250, after 112 cycles in which
its row was owed, and no later stretch is longer, so A = 112. The last
read-back run is presented in cycle 545 and the job ends in cycle 802, so
E = 257. The read runs take 96 x 10 = 960 cycles and the acks
113 x 2 x 2 = 452, so the job ends DONE by cycle
4 + 131 + 960 + 452 + 257 + 3 = 1,807. The bound is loose because every run is
charged C + 1, the one-beat read-back runs as well, and the acks are charged on
top of the runs although here they all arrive while runs are still being
presented.

``make formal`` proves these bounds for the sequencer alone at R <= 4 and
D <= 3, with the copy lengths cut to 32 and 64 entries. There C, A, E and Δ are
the waits that the sequencer sees from the units rather than times at the
ports (2, 4, 4 and 4 cycles), and blanking jobs have column tests that end
within T\ :sub:`test` of the last map row ack of pass 1, which follows the
last word.

Queue halt and abort
--------------------

While ``STATUS.HALTED`` is set no job starts, though PUSH is still accepted.
``CTRL.RESUME`` clears the halt. ``CTRL.ABORT`` empties the job queue in the
cycle of the write and unwinds the running job, which ends with ABORTED unless
`Where requests meet`_ gives another outcome. Queued jobs that are removed leave
no result entry. An abort does not change the halt.

A job starts only when the result queue holds at most three entries, so its
entry is reserved and a job never waits to end. With four results waiting,
queued jobs wait until software pops one.


Where requests meet
===================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - TABLE_DATA access during the start-up copy
     - Held with PREADY low until the copy ends, then completed. Other registers answer normally.
   * - PUSH to a full job queue
     - PSLVERR, queue unchanged
   * - PUSH to a full queue in the cycle its head job starts
     - PSLVERR, because the queue is judged as it stood before that cycle
   * - POP of an empty result queue, also in the cycle a result arrives
     - PSLVERR, nothing removed
   * - A job finishing into a full result queue
     - Cannot happen, because a job starts only with its entry reserved
   * - ABORT at job start (checks or table copy)
     - The job ends ABORTED and no AXI transaction is issued after the abort. An ABORT written in the cycle before the end cycle of a job that fails its checks, or in that end cycle, leaves it CONFIG.
   * - ABORT with no running job
     - The job queue is emptied. No result, no interrupt.
   * - ABORT and PUSH in one write
     - The queue is emptied and then holds the new job, which starts after the running job has ended ABORTED
   * - ABORT while unwinding for BUS or TIMEOUT
     - The queue is emptied. The status stays BUS or TIMEOUT and the halt is set when the job ends.
   * - A second AXI error while unwinding
     - Not captured, status stays BUS
   * - An AXI error while aborting
     - Status stays ABORTED. The error is captured if it is the first of the job. ERROR is not raised.
   * - Read and write error in the same cycle
     - The read error is captured
   * - Watchdog expiry
     - TIMEOUT is raised at once, the job unwinds and ends with TIMEOUT, and the queue halts
   * - Watchdog expiry while unwinding
     - Cannot happen, the watchdog stops when unwinding begins
   * - Watchdog expiry in the cycle the frame completes
     - Order free: DONE, or TIMEOUT with its cause raised
   * - ABORT after the job's last write response
     - Order free: DONE, or ABORTED
   * - An error response to the last record write
     - The job ends BUS
   * - An error response to a clutter map read or write
     - As any other error, with SOURCE 4 or 5. The output clutter map is partly written.
   * - Clutter input and output bases equal
     - Each word is read before it is written, so the map is updated in place
   * - A job whose CMODE differs from the job before it (Off after Detect, Detect after Init)
     - Each job reads only its own clutter words, so nothing of the previous job's map traffic is used
   * - ABORT, watchdog expiry or reset with clutter reads and writes outstanding
     - As for other traffic. Staged clutter words not yet written are dropped.
   * - An error, ABORT or watchdog expiry in pass 1, during the column tests or in pass 2
     - The job unwinds as at any other time. A mask burst whose AW was presented completes. SOURCE 6 marks an error on a mask write.
   * - A blanking job after a job that ended in pass 1, or the first job after reset
     - The column sums are written, not added, by the first row of pass 1, so nothing of an earlier job or of the state after reset is used
   * - A job with blanking after one without, or the reverse
     - Each job runs with its own IMODE. The flags of an earlier job are never used.
   * - RESUME before the halting job has ended
     - No effect, the halt is set when the job ends. Software resumes after reading the result.
   * - IRQ_STATUS W1C write in the cycle the same cause is set
     - The bit stays set
   * - Staging, WATCHDOG or TABLE_DATA write while jobs are queued or running
     - No effect on jobs already started. A queued job holds its own copy of the staging registers and uses the table as it stands when it starts.
   * - Register read in the cycle an event updates it
     - Shows the state before the event
   * - Detection with j >= CAP
     - Dropped, OVF set, no AXI traffic for it
   * - Reset in mid-traffic
     - Jobs, queues, halt and outstanding transactions are forgotten. The AXI peer must be reset too. The APB access in progress is abandoned.
   * - APB access in the first cycle after reset
     - Answered normally
   * - An error, ABORT or watchdog expiry during the scan or the resolve pass of a stagger job
     - The job unwinds as at any other time. Entries not yet written as records are dropped.
   * - A stagger job after a job without stagger, or the reverse
     - Each job runs with its own SMODE. The tables are cleared at job start, so nothing of an earlier job is matched.
   * - A ninth detection of one look at one range in stagger mode
     - Dropped, TOVF set. The record of its look-0 partner is still written, maybe UNRESOLVED.


Worked examples
===============

A window at a range edge
------------------------

Take R = 64, D = 16, Tr = 8, Gr = 2, Td = 2, Gd = 1 and the CUT at (d, r) =
(5, 3). The leading range arm would be cells -7 to 0, so only cell 0 remains and
nU = 1. The lagging arm is cells 6 to 13, nV = 8. Arm A is rows 2 and 3 of
column 3 and arm B rows 7 and 8. So n1 = 1+2 = 3 and n2 = 8+2 = 10.

======  ======================================  =====  ============================
Est.    Z                                       m      Table index
======  ======================================  =====  ============================
CA      U+V+A+B                                 13     13
GO      U+A if (U+A)*10 >= (V+B)*3, else V+B    3/10   13
SO      V+B (the leading arm is shortened)      10     13
WCA     a*(U+A) + b*(V+B)                       13     64+3-10 = 57
OS      7th smallest of the 9 range cells       1      9
CMLD    sum of the 7 smallest                   7      9
OS2D    8th smallest of the 13 cells            1      13
CMLD2D  sum of the 8 smallest                   8      13
======  ======================================  =====  ============================

For OS and CMLD with K = 12, k' = ceil(12*9/16) = ceil(6.75) = 7. OS2D and
CMLD2D rank the 9 range and 4 Doppler cells out of a full window of N = 20, so
k' = ceil(12*13/20) = ceil(7.8) = 8. With ROW = 2 the CA test reads entry
2*128+13 = 269. With the same settings an interior cell reads entry
256+20 = 276.

Two-dimensional OS at a range edge
----------------------------------

Take R = 64, D = 16, Tr = 6, Gr = 1, Td = 2, Gd = 1, K = 12 and the CUT at
r = 0. The leading range arm lies outside the map, so nU = 0, nV = 6 and the
range arms hold nr = 6 words. With the four Doppler words, n = 10, N = 16 and
k' = ceil(12*10/16) = ceil(7.5) = 8. Let the range words be 5, 9, 12, 20, 31
and 40, and the Doppler words of rows d-3, d-2, d+2 and d+3 be 16, 50, 7 and
15. Sorted together the ten words are 5, 7, 9, 12, 15, 16, 20, 31, 40 and 50.

======  ====================================  =====  ===========
Est.    Z                                     m      Table index
======  ====================================  =====  ===========
OS2D    31, the 8th smallest                  1      10
CMLD2D  5+7+9+12+15+16+20+31 = 115            8      10
======  ====================================  =====  ===========

Here k' = 8 exceeds the six range words, so at least two Doppler words are
among the k' smallest whatever their values. With K = 14, k' = ceil(140/16) = 9
and OS2D gives Z = 40.

A Doppler window that wraps
---------------------------

Keep the settings above and take the CUT at (0, 20). Arm A is rows -3 and -2,
that is rows 13 and 14, and arm B is rows 2 and 3. The guard rows are 15 and 1.
Both range arms are full, so n1 = n2 = 10 and CA reads index 20.

W = 3, so fill indices 0 to 15 integrate rows 13, 14, 15, 0, 1 to 12, and fill
indices 16 to 21 read back rows 13, 14, 15, 0, 1 and 2. CUT row 0 is processed
once fill index 6 is complete, using fill indices 0 to 6 (rows 13 to 3). CUT row
15 uses fill index 15 (row 12, integrated) and fill indices 16 to 21 (rows 13,
14, 15, 0, 1 and 2, all read back).

With the filter on, the neighbours of (0, 20) are (15, 19..21), (0, 19), (0, 21)
and (1, 19..21). Only (0, 19) precedes the CUT in scan order, so only that cell
suppresses the CUT on equal power, and only when it is itself declared. Any
neighbour with greater power suppresses it.

A saturated plateau
-------------------

One look, CA, Tr = 8, Gr = 1, Td = 0, T = 12.45 (entry ``0x0C7333``), filter on,
and cells 100 to 103 of a row saturated at 2^32-1 over a low noise floor. Cells 100 and 103 each see two
saturated cells in their training arms and are not declared. Cells 101 and 102
see one and are declared. Cell 101 has equal neighbours 100 (precedes, not
declared) and 102 (follows), so it is reported. Cell 102 has the equal, declared
and preceding neighbour 101, so it is not. The frame gives one record, at 101.
