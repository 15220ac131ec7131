Anemone-CFAR angle block interface specification
================================================

``anm_angle`` is the companion block of ``anm_cfar``. It takes the records and
channel snapshots that a CFAR job has left in memory and estimates each
detection's azimuth and elevation. For every record it reads the snapshots of
the looks it may use, removes the phase that a moving target picks up between
transmit slots, applies a calibration coefficient to every channel, places the
192 virtual channels on an azimuth by elevation grid, takes a two-dimensional
FFT, sums the power over the looks and writes a 32-byte angle record with the
largest and the second-largest peak. This page defines everything that can be
seen at its ports and registers. The reference model and the tests are written
from it alone, and where the RTL and this page disagree, this page decides
which one is fixed.

The two blocks share nothing but memory. Software pushes an angle job once the
CFAR job that wrote the records has ended DONE.

Bit ranges are written ``[msb:lsb]``. Every sum and product of the datapath is
an exact integer operation unless a rounding is stated, and ``>>`` is an
arithmetic shift to the right, which rounds toward minus infinity.


Ports
=====

There is one clock and one synchronous reset. The ports are those of
``anm_cfar`` with the same names, widths and timing, with these differences.

==============  ===  =====  ======================================================
Port            Dir  Width  Meaning
==============  ===  =====  ======================================================
m_axi_arid      out  4      0 for record reads, 1 for snapshot reads
m_axi_arlen     out  8      Beats minus one, 0 to 23
m_axi_awid      out  4      Always 0
m_axi_awlen     out  8      Always 0, every write is one beat
m_axi_wstrb     out  32     Always all ones
==============  ===  =====  ======================================================

The full port list is clk, rst_n, the APB4 slave ``s_apb_*`` (16-bit address,
32-bit data, pstrb and pprot), the AXI4 master ``m_axi_*`` (40-bit address,
256-bit data, AR, R, AW, W and B channels as in ``anm_cfar``) and irq. AWSIZE
and ARSIZE are 5, AWBURST and ARBURST are INCR, AWCACHE and ARCACHE are
``0011`` and AWPROT and ARPROT are ``000``. The peer must follow AXI4, return
the read data of one ID in order and the write responses in AW order.


Clock and reset
===============

The block is one clock domain, and a reset always resets all of it. In each
cycle in which ``rst_n`` is low, ``s_apb_pready``, ``m_axi_awvalid``,
``m_axi_wvalid``, ``m_axi_arvalid``, ``m_axi_bready`` and ``m_axi_rready`` are
low, so no port accepts a transfer while the block is in reset. These outputs
are gated by ``rst_n`` and do not wait for a clock edge. ``irq`` is low from
the first rising edge in reset. The other outputs are undefined during reset.

Reset returns the registers to their reset values, empties both queues, clears
the queue halt and forgets all jobs and outstanding AXI transactions, so the
AXI peer must be reset together with the block. Reset neither clears the table
banks nor promises to keep them, so software reloads the tables after every
reset. An APB access in progress when reset is asserted is abandoned. An APB
access whose setup phase falls in the first cycle with ``rst_n`` high is
answered normally.


Normal operation
================

Software loads a table bank, writes a job into the staging registers and writes
``CTRL.PUSH``. The job enters a four-deep job queue. The head job starts when
the block is free, the queue is not halted and the four-deep result queue has
room for its entry. At its start the job is copied into an active set, its
config and the channel positions of its bank are checked, and it then works
through records j = 0 to J-1. When it ends, a result entry is added and
``IRQ_STATUS.JOB_END`` is set. Software reads the ``RESULT_*`` registers and
writes ``CTRL.POP``.

A minimal sequence for one job:

1. Write ``TABLE_ADDR`` = 0 (channel entries of bank 0), then the 192 channel
   entries to ``TABLE_DATA``. Write ``TABLE_ADDR`` = ``0x1000`` (coefficients of
   bank 0), then the 768 coefficients.
2. Write the staging registers (``0x100`` to ``0x13C``).
3. Write ``IRQ_EN`` = 1 and ``CTRL`` = 1 (PUSH).
4. Wait for ``irq``. Read ``RESULT_STATUS``, ``RESULT_RECORDS`` and
   ``RESULT_TAG``.
5. Write ``CTRL`` = 8 (POP) and ``IRQ_STATUS`` = 1.

While a job runs on bank 0, software loads the next frame's tables into bank 1
and pushes the next job with ``BANK`` = 1.


Registers
=========

APB access rules
----------------

Registers are 32 bits wide at byte offsets that are multiples of 4. An access
completes with no wait state, except that a ``TABLE_DATA`` access takes one or
two wait states. ``s_apb_pprot`` is ignored and ``s_apb_pstrb`` is ignored on
reads. A write changes a register only when ``s_apb_pstrb`` is ``1111``.

An access answers PSLVERR, has no effect and reads 0 when the address is not in
the register map (including any address whose two low bits are not zero), when
it writes a read-only register, when it writes with a partial strobe, and in
the ``TABLE_DATA`` cases of `Table banks`_. A ``CTRL`` write whose PUSH or POP
is refused also answers PSLVERR. Unused bits read as 0 and ignore writes.

Register map
------------

======  ==============  ======  ==========  =======================================
Offset  Name            Access  Reset       Description
======  ==============  ======  ==========  =======================================
0x000   ID              RO      0x414E4701  Block identifier (``ANG``, version 1)
0x004   CTRL            WO      0           Queue actions, write one to act
0x008   STATUS          RO      0           Job, queue and bank state
0x00C   IRQ_EN          RW      0           Interrupt enables
0x010   IRQ_STATUS      W1C     0           Interrupt causes
0x014   WATCHDOG        RW      0           Job cycle budget, 0 disables it
0x018   ERR_INFO        RO      0           First AXI error of the job
0x01C   ERR_ADDR_LO     RO      0           Its burst address, bits [31:0]
0x020   ERR_ADDR_HI     RO      0           Its burst address, bits [39:32]
0x024   OUTSTANDING     RO      0           AXI bursts in flight
0x028   RESULT_TAG      RO      0           Head result, job tag
0x02C   RESULT_STATUS   RO      0           Head result, status
0x030   RESULT_RECORDS  RO      0           Head result, angle records written
0x038   TABLE_ADDR      RW      0           Table bank, kind and entry index
0x03C   TABLE_DATA      RW      unknown     Table entry at TABLE_ADDR
0x040   CFG_ERR         RO      0           Config check failures of the job
0x100   JOB_CTRL        RW      0           Record count, looks, mask, bank, modes
0x104   JOB_GRID        RW      0           Grid sizes
0x108   JOB_COMP        RW      0           Transmit slots and Doppler size
0x10C   JOB_SCALE       RW      0           Compensation scale S
0x110   JOB_THRESH      RW      0           Second-peak threshold
0x114   JOB_TAG         RW      0           Tag returned in the result
0x118   JOB_RHO1..RHO3  RW      0           Look bin ratios, three words to 0x120
0x128   REC_BASE_LO     RW      0           CFAR record base, bits [31:0]
0x12C   REC_BASE_HI     RW      0           CFAR record base, bits [39:32]
0x130   SNAP_BASE_LO    RW      0           Snapshot base, bits [31:0]
0x134   SNAP_BASE_HI    RW      0           Snapshot base, bits [39:32]
0x138   ANG_BASE_LO     RW      0           Angle record base, bits [31:0]
0x13C   ANG_BASE_HI     RW      0           Angle record base, bits [39:32]
======  ==============  ======  ==========  =======================================

The ``*_HI`` registers use bits [7:0].

CTRL
----

======  ======  =========================================================
Bit     Field   Action when written with 1
======  ======  =========================================================
0       PUSH    Copy the staging registers into the tail of the job queue
1       ABORT   Empty the job queue and abort the running job
2       RESUME  Clear the queue halt
3       POP     Remove the head of the result queue
======  ======  =========================================================

The actions of one write take effect in the order ABORT, RESUME, POP, PUSH,
each seeing the result of the ones before it. A PUSH that finds the job queue
full or a POP that finds the result queue empty is skipped and the write
answers PSLVERR, while its other actions still take effect. The queues are
judged as they stood before the cycle of the write, except that a PUSH in the
same write as ABORT always finds room.

STATUS
------

=======  ==========  ===================================================
Bits     Field       Description
=======  ==========  ===================================================
0        BUSY        A job has started and has not ended
1        HALTED      The job queue is halted, no job starts
2        CHECKING    The config check of the running job is in progress
3        UNWINDING   The running job is unwinding
[6:4]    JOBQ        Jobs in the job queue, 0 to 4
[10:8]   RESQ        Entries in the result queue, 0 to 4
[13:12]  BANK_USE    Bit b set when bank b is in use (see `Table banks`_)
=======  ==========  ===================================================

Interrupts, WATCHDOG and the result queue
-----------------------------------------

``IRQ_EN`` and ``IRQ_STATUS`` share one layout, with bit 0 JOB_END (any job
ends, in the cycle its result is added), bit 1 ERROR (a job ends with status
CONFIG or BUS) and bit 2 TIMEOUT (the watchdog of the running job expires, at
once). A bit is cleared by writing 1, and an event in the same cycle as the
clearing write leaves it set. ``irq`` is a flop that takes
``|(IRQ_STATUS & IRQ_EN)`` every cycle.

``WATCHDOG`` holds a budget B in cycles. A job samples it when it starts, and
the watchdog expires B+1 cycles after that cycle unless the job has ended or is
unwinding. B = 0 disables it.

The ``RESULT_*`` registers show the head of the result queue, and all read 0
when it is empty.

================  =======  =======  ================================================
Register          Bits     Field    Description
================  =======  =======  ================================================
RESULT_TAG        [15:0]   TAG      JOB_TAG of the job
RESULT_STATUS     [2:0]    CODE     1 DONE, 2 CONFIG, 3 BUS, 4 TIMEOUT, 5 ABORTED
RESULT_STATUS     31       VALID    The result queue is not empty
RESULT_RECORDS    [12:0]   RECORDS  Angle records written, 0 to 4,096
================  =======  =======  ================================================

ERR_INFO and OUTSTANDING
------------------------

``ERR_INFO``, ``ERR_ADDR_LO`` and ``ERR_ADDR_HI`` hold the first AXI response
other than OKAY of the most recent job, as in ``anm_cfar``: bit 0 VALID,
[2:1] RESP (1 EXOKAY, 2 SLVERR, 3 DECERR) and [6:4] SOURCE, with the start
address of the failing burst. They are cleared when a job starts. A read and a
write error in the same cycle capture the read.

====== ======================
SOURCE Burst
====== ======================
0      CFAR record read
1      Snapshot read
3      Angle record write
====== ======================

``OUTSTANDING`` bits [4:0] count the read bursts whose last beat has not
arrived and bits [20:16] the write bursts whose response has not arrived.

CFG_ERR
-------

Bits [6:0] hold the config check failures of the most recent job. They are
cleared when a job starts and set when a job ends with status CONFIG. Each
check is made on the raw fields, and all failing checks are reported together.

===  =======  ==================================================================
Bit  Name     Fails when
===  =======  ==================================================================
0    COUNT    J = 0 or J > 4,096
1    LOOKS    L = 0 or L > 4
2    MASK     MASK has a bit l set with l >= L
3    GRID     NA_LOG2 < 4, NA_LOG2 > 7 or NE_LOG2 > 3
4    COMP     COMP = 1 and (SLOTS = 0, SLOTS > 16, DSIZE = 0 or DSIZE > 256)
5    ALIGN    The record base, snapshot base or angle record base is not a
              multiple of 32
6    POS      A channel entry of the job's bank with EN = 1 has
              APOS >= 2^NA_LOG2 or EPOS >= 2^NE_LOG2, or COMP = 1 and
              SLOT >= SLOTS
===  =======  ==================================================================

Table banks
-----------

There are two banks, 0 and 1. Each holds 192 channel entries and 768
coefficients, four looks of 192 channels. ``TABLE_ADDR`` selects an entry.

=======  =====  ==================================================================
Bits     Field  Meaning
=======  =====  ==================================================================
[9:0]    INDEX  Entry index: channel c (0 to 191), or coefficient 192*l + c of
                look l and channel c (0 to 767)
12       KIND   0 channel entries, 1 coefficients
13       BANK   Bank 0 or 1
=======  =====  ==================================================================

``TABLE_DATA`` reads or writes the selected entry. A channel entry holds
[6:0] APOS (azimuth position), [10:8] EPOS (elevation position), [19:16] SLOT
(transmit slot) and 31 EN (the channel is used). A coefficient holds the
complex value c = CR + j*CI, with CR in [15:0] and CI in [31:16], both signed
Q1.15. Each ``TABLE_DATA`` access that completes without PSLVERR increments
INDEX, from 191 to 0 for channel entries and from 767 to 0 for coefficients.

A bank is in use while the running job or a job in the job queue names it in
``JOB_CTRL.BANK``. A ``TABLE_DATA`` read or write answers PSLVERR, changes
nothing and leaves INDEX unchanged when its bank is in use, or when INDEX is
192 or more for channel entries or 768 or more for coefficients. The bank state
is taken at the start of the cycle in which the access completes, so a job
ending in that cycle still holds its bank, and a job pushed by an earlier
access already holds its bank. Software therefore writes a bank before it
pushes the job that names it. The banks are not reset.

Job fields
----------

The staging registers are RW with reset value 0. PUSH copies all of them.

===========  =======  =========  =================================================
Register     Bits     Field      Meaning and legal range
===========  =======  =========  =================================================
JOB_CTRL     [12:0]   COUNT      Record count J, 1 to 4,096
JOB_CTRL     [18:16]  LOOKS      Look count L of the CFAR job, 1 to 4
JOB_CTRL     [23:20]  MASK       Looks that may be used, bit l for look l
JOB_CTRL     24       STAGGER    The CFAR job ran in stagger mode
JOB_CTRL     25       BANK       Table bank
JOB_CTRL     26       COMP       Doppler compensation on
JOB_GRID     [2:0]    NA_LOG2    Azimuth size Na = 2^NA_LOG2, 16 to 128
JOB_GRID     [6:4]    NE_LOG2    Elevation size Ne = 2^NE_LOG2, 1 to 8
JOB_COMP     [4:0]    SLOTS      Number of transmit slots, 1 to 16
JOB_COMP     [24:16]  DSIZE      Doppler size D of the CFAR job, 1 to 256
JOB_SCALE    [31:0]   S          Per-job scale 1/(SLOTS*D), UQ0.32
JOB_THRESH   [15:0]   THR        Second-peak threshold, UQ0.16
JOB_TAG      [15:0]   TAG        Returned in RESULT_TAG
JOB_RHOn     [17:0]   RHO        Bin ratio rho[n] of look n = 1 to 3, UQ2.16, as
                                 in the CFAR job
REC_BASE     [39:0]   RBASE      Base of the CFAR records
SNAP_BASE    [39:0]   SBASE      Base of the CFAR snapshots
ANG_BASE     [39:0]   ABASE      Base of the angle records
===========  =======  =========  =================================================

SLOTS, DSIZE, S and RHO are used only with COMP = 1. Software sets
S = round(2^32/(SLOTS*D)), for instance 0x00100000 for 16 slots and D = 256,
and S = 0xFFFFFFFF when SLOTS*D = 1.


Memory formats
==============

All addresses are byte addresses modulo 2^40 and all data is little-endian.
The CFAR record j is the beat at ``RBASE + 32*j`` and its snapshot of look l
the 768 bytes at ``SBASE + 768*(j*L + l)``, channel c at bytes 4c to 4c+3
with I (signed 16 bits) first and Q second, as the CFAR block writes them.
The angle block reads these fields of the CFAR record.

====  =======  =======  =========================================================
Word  Bits     Field    Use
====  =======  =======  =========================================================
0     [24:16]  DOPPLER  Doppler index d
0     [27:25]  MATCHED  With STAGGER = 1, bit l-1 set when look l has a match
0     [31:28]  BLANK    Looks blanked in the record's column
1     [27:26]  STATE    With STAGGER = 1, 0 UNRESOLVED, 1 RESOLVED, 2 AMBIGUOUS
1     [31:28]  FOLD     With STAGGER = 1, the fold m, signed
2     [31:16]  DOFF     Doppler offset, signed, LSB 2^-12 bin
====  =======  =======  =========================================================

Angle record
------------

Angle record j is one beat at ``ABASE + 32*j``, written with all strobes.

====  =======  ======  ==========================================================
Word  Bits     Field   Content
====  =======  ======  ==========================================================
0     [3:0]    LOOKS   Looks used, bit l for look l
0     4        EMPTY   No look was used
0     5        VALID1  Peak 1 is valid (EMPTY = 0)
0     6        VALID2  Peak 2 is valid
0     [28:16]  INDEX   Record index j
1     [6:0]    AZ1     Azimuth bin of peak 1
1     [10:8]   EL1     Elevation bin of peak 1
1     [31:16]  DB1     Power of peak 1 in dB, unsigned Q8.8
2     [15:0]   AOFF1   Azimuth offset of peak 1, signed, LSB 2^-12 bin
2     [31:16]  EOFF1   Elevation offset of peak 1, signed, LSB 2^-12 bin
3     [6:0]    AZ2     Azimuth bin of peak 2
3     [10:8]   EL2     Elevation bin of peak 2
3     [31:16]  DB2     Power of peak 2 in dB
4     [15:0]   AOFF2   Azimuth offset of peak 2
4     [31:16]  EOFF2   Elevation offset of peak 2
5     [31:0]   CWORD0  Word 0 of the CFAR record, as read
6     [31:0]   CWORD1  Word 1 of the CFAR record, as read
7     [31:0]   0
====  =======  ======  ==========================================================

Unused bits are 0. Words 1 and 2 are 0 when EMPTY is set, and words 3 and 4
are 0 when VALID2 is clear.


Processing of a record
======================

Looks used
----------

The looks used for record j are

``U = MASK & ~BLANK & (2^L - 1)``

and, with STAGGER = 1, U keeps look 0 and keeps a look l >= 1 only when MATCHED
bit l-1 is set and STATE is 1 or 2. So an UNRESOLVED stagger record uses look
0 alone, because the other looks' snapshots then come from cells without the
target. When U = 0 the record is empty: its angle record has EMPTY set and its
snapshots are not read. The looks of U are taken in increasing l.

Doppler compensation
--------------------

With COMP = 0 the sample of channel c of look l is x = I + jQ as read. With
COMP = 1 it is turned by ``exp(-j*2*pi*SLOT(c)*psi[l])``, where psi[l] is the
target's phase step between transmit slots in turns. For record j let

``u = 4096*d + DOFF + 4096*m*DSIZE``

in units of 2^-12 bin, where m is FOLD with STAGGER = 1 and 0 otherwise, so u
fits in 25 signed bits. With rho[0] = 65,536 and rho[l] = RHO of look l,

``psi[l] = ((u * rho[l] * S) >> 28) mod 2^32``

is psi in units of 2^-32 turn. For slot s the phase is
``phi = (s * psi[l]) mod 2^32`` and its index in a 1,024-point circle is
``k = ((phi + 2^21) >> 22) mod 1024``. The phasor components come from the
quarter-wave table ``Q[i] = floor(32768*sin(pi*i/512) + 0.5)`` for i = 0 to 256.
With q = k >> 8 and r = k mod 256,

=====  =================  =================
q      C = cos            N = sin
=====  =================  =================
0      Q[256-r]           Q[r]
1      -Q[r]              Q[256-r]
2      -Q[256-r]          -Q[r]
3      Q[r]               -Q[256-r]
=====  =================  =================

and the sample becomes

``x' = ((I*C + Q*N + 2^14) >> 15) + j*((Q*C - I*N + 2^14) >> 15)``

Slot 0 has k = 0, C = 32768 and N = 0, so it leaves the sample unchanged.

As an example take d = 10, DOFF = 0, no fold, 16 slots, D = 256 and look 0.
Then u = 40,960, S = 2^20, psi[0] = (40,960 * 65,536 * 2^20) >> 28 = 10 * 2^20,
which is 10/4096 turn, and slot 3 has k = 8, a phasor of 2.8 degrees.

Calibration and grid
--------------------

Each sample x' = a + jb of look l and channel c is multiplied by the
coefficient CR + j*CI of look l and channel c in the job's bank:

``y = sat((a*CR - b*CI + 2^14) >> 15) + j*sat((a*CI + b*CR + 2^14) >> 15)``

where sat limits to -32,768 to 32,767. The grid holds Na x Ne complex values
g[e][a], and g[e][a] is the exact sum of y over the channels with EN = 1,
APOS = a and EPOS = e, or 0 if there is none. Channels with EN = 0 are not
used. Each part of g fits in 24 signed bits.

Two-dimensional FFT
-------------------

The transform is a radix-2 decimation-in-frequency FFT, first along azimuth
for every row e and then along elevation for every azimuth bin. Every value in
it is a complex number with 25-bit signed parts. The values cannot leave that
range, because each is a sum of at most 192 values y of magnitude at most
32,768*sqrt(2), times factors of magnitude at most 1 + 2^-16, and so stays
below 2^24 in magnitude.

The twiddle table holds ``Wc[k] = floor(65536*cos(2*pi*k/128) + 0.5)`` and
``Ws[k] = floor(65536*sin(2*pi*k/128) + 0.5)`` for k = 0 to 63, 18-bit signed
values. Multiplying z = a + jb by twiddle k gives

``t(z, k) = ((a*Wc[k] + b*Ws[k] + 2^15) >> 16) + j*((b*Wc[k] - a*Ws[k] + 2^15) >> 16)``

which is z times exp(-j*2*pi*k/128), rounded. Twiddle 0 leaves z unchanged.

A transform of size N = 2^n on x[0] to x[N-1] runs n stages. In stage
s = 0 to n-1, with h = N/2^(s+1), every i with (i mod 2h) < h takes a = x[i] and
b = x[i+h] and sets

``x[i] = a + b``, ``x[i+h] = t(a - b, (i mod h) * 64/h)``

and the result is ``X[k] = x[rev(k)]``, where rev reverses the n bits of k.
A transform of size 1 leaves its input unchanged.

The azimuth pass transforms g[e][0..Na-1] into A[e][0..Na-1] for each e, and
the elevation pass transforms A[0..Ne-1][a] into F[0..Ne-1][a] for each a.
The power of bin (a, e) is the exact sum over the looks used

``P(a, e) = sum over l in U of (Re F_l[e][a])^2 + (Im F_l[e][a])^2``

which is below 2^49.

Peaks
-----

Bin (a, e) precedes bin (a', e') when a < a', or a = a' and e < e'. The
neighbours of (a, e) are the bins ((a+i) mod Na, (e+k) mod Ne) for i and k in
{-1, 0, 1}, taken as a set and leaving out (a, e) itself. Both axes wrap, an
axis of length 1 gives no neighbours along it, and on an axis of length 2 the
one neighbour counts once. Bin B is a local maximum unless one of its
neighbours N has P(N) > P(B), or P(N) = P(B) and N precedes B. This is the rule
of the CFAR block's local-maximum filter with every bin declared.

Peak 1 is the bin with the largest P, the first in order among equals. It is
always a local maximum. Peak 2 is the local maximum other than peak 1 with the
largest P, the first in order among equals, and it is valid when it exists and
``P2 * 2^16 >= THR * P1``. With THR = 0 any second local maximum is reported,
and with THR = 65,535 only one within 2^-16 of the first.

Offsets
-------

The azimuth offset of a peak at (a, e) uses p- = P((a-1) mod Na, e),
p0 = P(a, e) and p+ = P((a+1) mod Na, e). When p0 >= p-, p0 >= p+ and
c = 2*p0 - p- - p+ > 0,

``q = floor(|p+ - p-| * 2^13 / (2c))``, ``o = (q + 1) >> 1``

and the offset is o when p+ >= p- and -o otherwise. Otherwise the offset is 0.
It lies within 2,048 (half a bin). The elevation offset follows the same rule
on P(a, (e-1) mod Ne), P(a, e) and P(a, (e+1) mod Ne), and it is 0 when
Ne <= 2. An offset may differ from the double-precision value
``4096*(p+ - p-)/(2c)`` by at most 1 LSB.

Power in dB
-----------

DB is ``10*log10(P)`` in 256ths of a dB, through a base-2 logarithm with a
64-entry table. For P >= 1 let x = floor(log2 P) and
``f = (P * 2^18 >> x) mod 2^18`` the 18 bits below the leading one. With
``T[i] = round(2^18 * log2(1 + i/64))`` for i = 0 to 64, i = f >> 12 and
r = f mod 4096,

``G = x*2^18 + T[i] + ((r * (T[i+1] - T[i])) >> 12)``

``DB = (G * 3156528 + 2^29) >> 30``

where 3,156,528 is 2560*log10(2) with 12 fraction bits. P = 0 gives DB = 0.
DB may differ from ``256*10*log10(P)`` by at most 2 LSB. The table T is the
one of the CFAR block's SNR.


AXI traffic
===========

* Record reads use ARID 0, one beat each, in increasing j. The block reads
  record j at most once and may read up to four records ahead of the one it
  is transforming.
* Snapshot reads use ARID 1, 24 beats per look used, in increasing j and, within
  a record, increasing l, issued after record j's beat has arrived. A snapshot
  that crosses a 4 KB boundary is split there into two bursts. An empty record
  reads no snapshot.
* Angle record writes use AWID 0, one beat each with full strobes, in
  increasing j.

A DONE job reads each record and each snapshot of a used look once and writes
each angle record j < J once. The count of angle records rises only when a
write response arrives, in record order, and a DONE job reports
``RESULT_RECORDS = J``.


Errors, abort and watchdog
==========================

These follow ``anm_cfar``. A job that nothing stops ends three cycles after
its last angle record has its write response. A job also ends when its config
check fails, or when it has unwound after a bus error, an abort or a watchdog
expiry. A job is reported ended only after all AXI transactions it issued have
completed, so no write of a job lands after its result appears. When a job
ends its result entry is added, ``IRQ_STATUS`` is updated and, for CONFIG, BUS
and TIMEOUT, the queue halt is set.

An error response (SLVERR, DECERR or EXOKAY), a ``CTRL.ABORT`` or a watchdog
expiry starts unwinding and ``STATUS.UNWINDING`` rises. The block then issues
no new read burst, drops outstanding read beats, completes every write whose
AW it has presented, issues no other write and ends the job when nothing is
outstanding. The first cause decides the status. An ABORT always empties the
job queue, a later error is still captured if it is the first of the job, and
the watchdog stops counting once unwinding has begun. ``CTRL.RESUME`` clears
the halt. A job starts only when the result queue holds at most three entries.
For BUS, TIMEOUT and ABORTED, RESULT_RECORDS shows the count reached, and
angle records at or above it must be treated as invalid.

Job-end bound
-------------

Cycles are counted from the cycle in which the job starts, cycle 0. The config
check reads one channel entry a cycle in cycles 1 to T\ :sub:`chk`, with
T\ :sub:`chk` = 192, and ``STATUS.CHECKING`` is high in cycles 1 to
T\ :sub:`chk` + 2. A job that fails its config check ends in cycle
T\ :sub:`chk` + 3 = 195, always exactly.

ABORTED and BUS end by cycle t + Δ + 4, where t is the cycle in which the
``CTRL.ABORT`` write completes or the error response is taken on R or B, and
TIMEOUT ends by cycle B + Δ + 4. The drain time is Δ = max(R, W, 8), where 8
covers the units' own drain once unwinding has begun.

A job that nothing stops ends DONE by cycle

  T\ :sub:`done` = T\ :sub:`chk` + 3 + J ((n + 5) R + n T\ :sub:`look` + T\ :sub:`rec` + W + 32)

with these terms:

======================  ====================================================
Term                    Meaning
======================  ====================================================
n                       Looks in MASK, at most L
R                       Longest read latency of the job, from the cycle an
                        AR is first offered to the cycle its last beat is
                        taken
W                       Longest write latency of the job, from the cycle an
                        AW is first offered to the cycle its B is taken
T\ :sub:`look`          2 Na Ne + 400, one look through compensation, grid
                        and transform
T\ :sub:`rec`           2 Na Ne + 200, power, peak search, offsets, dB and
                        the record
======================  ====================================================

Stalls of the peer on any channel count as latency. The bound charges every
record as if it started only once the record before it had its write response.
Its reads then wait on AR behind at most the four records read ahead and the
snapshot bursts of its own earlier looks, which gives the n + 5 read latencies.
For example, four looks on a 128 x 8 grid with R = W = 200 allow 14,072 cycles
a record.


Where requests meet
===================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - TABLE_DATA access to a bank in use, read or write
     - PSLVERR, nothing changes, INDEX stays
   * - TABLE_DATA access in the cycle the job holding its bank ends
     - PSLVERR, the bank is still in use in that cycle
   * - TABLE_DATA write to a bank after a PUSH naming it
     - PSLVERR, the queued job already holds the bank
   * - Two queued jobs on different banks with different grids
     - Each job uses its own bank, grid and positions
   * - PUSH to a full job queue, also in the cycle its head starts
     - PSLVERR, queue unchanged
   * - POP of an empty result queue, also in the cycle a result arrives
     - PSLVERR, nothing removed
   * - ABORT during the config check
     - The job ends ABORTED and issues no AXI transaction
   * - ABORT write in the cycle the head job starts
     - The job has started. It ends ABORTED with a result entry, and the
       rest of the job queue is emptied.
   * - ABORT with no running job
     - The job queue is emptied. No result, no interrupt.
   * - ABORT and PUSH in one write
     - The queue is emptied and then holds the new job
   * - RESUME before or in the cycle the halting job ends
     - No effect, the halt is set when the job ends. Software resumes after
       reading the result.
   * - A second AXI error while unwinding
     - Not captured, status stays BUS
   * - An AXI error while aborting
     - Status stays ABORTED, the error is captured if it is the first of the job
   * - Read and write error in the same cycle
     - The read error is captured
   * - Watchdog expiry in the cycle the last write response arrives
     - Order free: DONE, or TIMEOUT with its cause raised
   * - ABORT after the last angle record's write response
     - Order free: DONE, or ABORTED
   * - An error response to the last angle record write
     - The job ends BUS and RESULT_RECORDS is J-1
   * - A record whose looks are all masked or blanked
     - An empty angle record, no snapshot read
   * - IRQ_STATUS W1C write in the cycle the same cause is set
     - The bit stays set
   * - Staging or WATCHDOG write while jobs are queued or running
     - No effect on jobs already pushed or started
   * - Register read in the cycle an event updates it
     - Shows the state before the event
   * - Reset in mid-traffic
     - Jobs, queues, halt and outstanding transactions are forgotten. The AXI peer must be reset too.
   * - APB access in the first cycle after reset
     - Answered normally
