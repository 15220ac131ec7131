# Anemone-CFAR

Anemone-CFAR is the detection processor of a 4D imaging-radar SoC. It reads up
to four looks of a 192-channel radar cube over AXI4, integrates each cell's
channel power into a 32-bit map word, and runs a two-dimensional CFAR with nine
noise estimators and fusion across looks at one cell a cycle. It writes power
maps, 32-byte detection records and per-look channel snapshots. A clutter map
in memory adds a test against each cell's average over earlier frames, columns
raised by another radar's chirp can be blanked, and with staggered chirp timing
a resolve pass finds each target's Doppler fold. Software drives the block
through an APB4 register file with a four-deep job queue.

A companion block, `anm_angle`, turns the records and snapshots that a CFAR
job leaves in memory into azimuth and elevation. It is a second top with its
own APB4 slave, AXI4 master and interrupt, and shares only memory with
`anm_cfar`. For each record it removes the phase that a moving target picks up
between transmit slots, calibrates the 192 channels, places them on a grid of
up to 128 x 8, takes a fixed-point 2D FFT and writes a 32-byte angle record
with the two strongest peaks.

```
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
```

The angle block (`anm_angle`), which reads the records and snapshots the CFAR
block wrote:

```
        APB                                              AXI read        AXI write
         |                                                 |  ^              ^
       regs <--> ctl ----- record and snapshot reads ---> axi_rd          axi_wr
         |        | |  ^                                   |  |              ^
         |        | |  +---------- record beats (ID0) -----+  |              |
         |        | +--- descriptors --> cal <-- snapshot beats (ID1)        |
         +--------|------- table banks ---^  |                               |
                  |                          | grid buffers (two)            |
                  |                          v                               |
                  |                         fft   two bins a cycle           |
                  |                          |                               |
                  +----- descriptors ----> peak ------- angle records -------+
```

## Features

- One clock (320 MHz target in ASAP7), one synchronous reset, APB4 slave and
  AXI4 master (256-bit data, 40-bit address, at most 16 reads outstanding).
- Exact integration: |I|^2+|Q|^2 over the unmasked channels in 39 bits, one
  round-half-even rounding to the map word, saturation count.
- A 24-row on-chip band (1.5 Mbit) with circular Doppler addressing, so every
  cube row is integrated once and records leave in scan order.
- CA, GO, SO, weighted CA, cell-censored CA, OS and censored-mean estimators,
  and their two-dimensional forms OS2D and CMLD2D, which rank up to 80 training
  words a look across range and Doppler. Range edges are truncated, and the
  decision `CUT*m*2^16 >= T[n]*Z` is division-free and bit-exact to the model.
- k-of-L fusion (AND, OR) or a pooled test across looks, a 3x3 local maximum,
  parabolic offsets in range and Doppler, SNR in Q8.8 dB, and a detection cap
  with an overflow flag. The record count rises only on write responses.
- Clutter-map CFAR across frames, with a 64-bit average per cell and look in
  memory, five modes (Off, Init, Learn, Detect, Alone) and weights 2^-1 to 2^-8.
- Interference detection on clipped column sums, Absolute (against a per-look
  floor) or Cross (against the other looks), and a second pass that leaves the
  blanked cells out of the windows, decisions, filter and clutter update.
- Doppler ambiguity resolution for staggered chirp timing. After the scan each
  look-0 detection is tested against up to 15 fold hypotheses, and its record
  gives the state, the fold and each other look's matched cell and snapshot.
- Error capture (SLVERR, DECERR and EXOKAY), abort, watchdog and unwinding. A
  job ends only once every AXI transaction it issued has completed.

The angle block has the same clock, reset and port rules, four-deep job and
result queues, and two table banks, so the next frame's tables load while a
job runs. It compensates each look for the record's Doppler and fold and runs
a radix-2 2D FFT with 25-bit parts at two samples a cycle. The record gives
the largest bin and the largest other local maximum of the power summed over
the looks, with parabolic offsets and power in Q8.8 dB. It reuses the AXI
masters, divider and log2 table of `anm_cfar` by parameter, and both register
files are built on one APB front end (`anm_apb_front`).

## Documents

The interface specifications are `doc/interface.rst` and
`doc/angle_interface.rst`, and the design is explained in `doc/architecture.rst`
and `doc/angle_architecture.rst`. `doc/design_review.rst` keeps the review
findings, and `doc/verification_plan.rst` maps the features onto the tests.
`doc/signoff.rst` gives the layout of every unit, the release runs and every
make target, `doc/release_notes.rst` the releases, and `doc/known_issues.rst`
the known issues. Software includes `sw/anm_cfar_regs.h` and
`sw/anm_angle_regs.h`, and the tools are described in `tools/README.rst`.

## Folders

| Folder | Contents |
|---|---|
| `rtl/` | Verilog-2005 RTL, `anm_defs.vh` and `anm_angle_defs.vh`, the file lists `anm_cfar.f` and `anm_angle.f`, and the bound SystemVerilog checkers with the cover points in `rtl/checkers/` |
| `dv/` | Top-level and chained testbenches (`tb/`), unit testbenches (`units/`), proofs (`formal/`), the Python reference models and case generators (`model/`), cases and seed lists (`tests/cases/`), the failing tests of the known issues (`tests/known_issues.tsv`), coverage exclusions (`coverage/`), RAM macro models (`models/`) and planted-fault runs (`mutants/`) |
| `doc/` | Specifications, architecture, design review, verification plan, sign-off, release notes and known issues |
| `scripts/` | Generators of the constant tables (log2, quarter-wave and twiddle tables) |
| `syn/` | Timing constraints, the layout configuration and its hooks, and the timing script of the assembled blocks |
| `sw/` | C register headers of both blocks |
| `tools/` | Commands and versions of the simulator, synthesis, the router and equivalence |

## Build and test

The machine needs the simulator, synthesis, the router and equivalence named in
`tools/README.rst`, Verilator 5.052, slang, SymbiYosys with Yosys, and Python 3
with the packages in `dv/model/requirements.txt`. The layout runs the stock
OpenROAD-flow-scripts from `$FLOW_HOME`. `.ci/run` installs what CI needs,
with the Python packages in a virtual environment under `build/`, and runs

```
make -j"$(nproc)" ci MUTANT_JOBS="$(nproc)"
```

which runs lint, elab, test, coverage, formal and mutants-ci in turn and
summarizes them. `doc/signoff.rst` lists every target and where each case runs.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped builds and the checkers |
| `make elab` | Synthesis read of the whole design, refusing latches, loops, undriven and multiply driven nets |
| `make test` | Unit testbenches, model tests, target measurements and every top-level case of both blocks |
| `make coverage` | Line, branch and cover-point figures of the top-level runs |
| `make formal` | SymbiYosys proofs |
| `make mutants-ci` | Planted-fault runs of `dv/mutants/mutants.tsv` |
| `make test-full` | Every top-level case also in the simulator from unknown state, before a release |
| `make pnr` | Layout and equivalence of every unit, timing of each block assembled from its routed units, then synthesis and a gate-level run of both blocks, before a release |

## Measured results

`make pnr` lays out each unit of both blocks on its own from one configuration
(`syn/config.mk`) and one SDC (`syn/anm_cfar.sdc`), at the size its top gives
it, and times each block assembled from its routed units. The top-level wires
and clock tree have no layout. That timing takes the top-level tree to balance
the units and asks every path through a unit boundary to keep 400 ps of setup
slack for the wires, which is not measured. The figures are of release 2.0.4,
apart from a few runs on earlier trees with the same logic (`doc/signoff.rst`
gives the tree and time of each run). Rates are complex samples a cycle at 200
cycles of read latency with 10% random read-data stalls.

| Figure | Make target | Measured | Required |
|---|---|---|---|
| Integration rate, packed rows (range stride 768) | `make test` (throughput_packed) | 7.10 | at least 6.8 |
| Integration rate, one cell a run, cells crossing 4 KB | `make test` (throughput_cell_runs) | 7.03 | at least 6.8 |
| Integration rate, four looks in clutter Detect mode | `make test` (cm_throughput_detect) | 7.06 | at least 6.8 |
| Integration rate, one look at R = 512, D = 256 | `make test-full-frame` (dir_full_frame) | 7.96 | at least 6.8 |
| Default two-look frame of 50.3 million samples at 7.10 a cycle | `make test` (throughput_packed) | 7.1 million cycles, 22 ms | under 30 ms |
| Frame with blanking, two looks at R = 512, D = 256, W = 11, Absolute | `make test-full-frame` (bl_frame_full) | 6,578,104 cycles (20.6 ms) | 9,600,000 cycles (30 ms) |
| Pass-2 time of a blanking frame at R = 32, two looks | `make test` (bl_rate) | 4,827 cycles | the case's bound of 18,740 |
| False-alarm rate, N = 16, design 1e-4, noise mean 2^10 | `make targets` | CA +0.2%, GO +2.1%, SO -1.7%, OS -1.9% | within 10% |
| OS2D false-alarm rate, Tr = Td = 4, K = 12 | `make targets` | -0.8% of the OS closed form | within 10% |
| CA detection probability, Swerling 1, 5 to 20 dB | `make targets` | largest difference 0.0013 | within 0.02 |
| Two-look AND fusion detection probability | `make targets` | largest difference 0.0016 | within 0.02 |
| Clutter test false-alarm rate, design 1e-4 | `make targets` | +2.0% at s = 3, +2.7% at s = 5 | within 10% |
| Clutter test detection probability, s = 3 and 5 | `make targets` | largest difference 0.0034 | within 0.02 |
| Stagger fold resolution, rho = 17/16, M = 7, 20 dB | `make targets` (targets-stagger) | 98.89% of 10,010 targets, none at a wrong fold (known issue) | at least 99% |
| Resolve pass time | `make test` (test-dres) | 21 cycles an entry above the fixed 32 | N0 (2M + 32) + 32 cycles |
| SNR field and offsets against the double-precision model | `make test` (every case) | within 2 LSB and 8 LSB | 2/256 dB, 2^-9 bin |
| Angle block, 4,096 records at 128 x 8 with four looks | `make test-angle-throughput-full` | 9,110,934 cycles (28.5 ms) | 12,800,000 cycles (40 ms) |
| Angle block, 256 records at 128 x 8 with four looks | `make test` (throughput_ci) | 570,774 cycles | 813,000 cycles |
| Angle transform of a 128 x 8 look | `make test` (test-angle_fft) | 555 cycles | two samples a cycle |
| Angle peak bins against a double-precision FFT | `make targets` (2,000 targets), `make targets-angle-full` (10,000) | none differ | equal outside the fixed-point bound |
| Angle offsets and power, worst | as above | 1.29 and 1.18 LSB of 2^-12 bin, 0.59 and 0.61 LSB of power | 2^-9 bin (8 LSB), 2/256 dB |
| CFAR top-level cases | `make test` | 181 cases and 18 seeds pass, 76 of them also in the simulator | all pass |
| Every top-level case in both simulators | `make test-full` | 199 runs pass, 36 of 37 targets (targets-stagger is a known issue) | all pass |
| Largest window, four looks at R = 512 | `make release-dir_wide_os2d_full` | pass | pass |
| Constrained-random regression | `make random-long` | 100 of 100 seeds | all pass |
| Angle top-level cases | `make test` (test-angle-top) | 51 cases and 3 seeds pass, 20 of them also in the simulator | all pass |
| Every angle case in the simulator | `make test-angle-top-all` | 51 cases and 3 seeds pass | all pass |
| Angle random regression | `make random-angle-long` | 40 of 40 seeds | all pass |
| Chained cases through both blocks | `make test` (test-chain) | 4 of 4 | all pass |
| CFAR line and branch coverage | `make coverage` | 100% of 3,868 lines and 1,382 branches, 243 of 243 cover points | 90% of each, every cover point hit |
| Angle line and branch coverage | `make coverage` (coverage-angle) | 98.6% and 98.6%, 29 of 29 cover points, write master apart (known issue) | 90% of each, every cover point hit |
| Angle block proofs | `make formal` | both unbounded | proved |
| Planted faults | `make mutants-ci`, `make mutant-equiv` | 89 of 95 killed, 4 proved equivalent, 2 waived | all killed or equivalent, at most 2 waived |
| Hold faults | `make hold-faults` | 25 of 25 caught | every row caught |
| Layout of every unit at 320 MHz | `make pnr` | 21 of 21 routed, 0 DRC, worst setup +267.8 ps, worst hold +3.5 ps | every net routed, no DRC, no negative slack at WC and BC |
| Largest unit, `anm_os` at full size | `make pnr` | 442,662 cells, 0 DRC, worst setup +713.2 ps, worst hold +7.5 ps | as above |
| CFAR block assembled from its routed units | `make pnr` (pnr-top-timing) | worst setup +489.2 ps and hold +3.5 ps, and +696.1 ps and +4.9 ps through a unit boundary | no negative slack at WC and BC, and 400 ps of setup slack through a unit boundary |
| Angle block assembled from its routed units | `make pnr` (pnr-top-timing) | worst setup +849.5 ps and hold +5.8 ps, and +924.3 ps and +6.4 ps through a unit boundary | no negative slack at WC and BC, and 400 ps of setup slack through a unit boundary |
| Equivalence of each routed netlist with its RTL | `make pnr` | 21 of 21 proved | proved |
| CFAR block synthesis at 3,125 ps | `make synth` | +25.4 ps on the timed netlist, +5 ps by the layout estimate, 962,699 cells | no negative slack or estimate, clock within reach |
| Angle block synthesis at 3,125 ps | `make synth-angle` | +244.5 ps on the timed netlist, +240 ps by the layout estimate, 199,795 cells | no negative slack or estimate, clock within reach |
| Synthesized netlists from unknown state | `make gate`, `make gate-angle` | ca_one_look and grid_32x2 pass, every control output known after reset | pass |
| CI on two cores | `.ci/run` (`make ci`) | 105 min 30 s | aim of half an hour, at most 100 minutes (known issue) |

No known issue corrupts data or hangs either block. The missed target, the CI
time and the limits of the proofs and tests are in `doc/known_issues.rst`.
