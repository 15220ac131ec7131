# Anemone-CFAR

Anemone-CFAR is the detection processor of a 4D imaging-radar SoC. It reads up
to four looks of a 192-channel radar cube over AXI4, integrates each cell's
channel power into a 32-bit map word, runs a two-dimensional CFAR with seven
noise estimators and fusion across looks at one cell a cycle, and writes power
maps, 32-byte detection records and per-look channel snapshots. A clutter map
in memory keeps each cell's average power over earlier frames and adds a
clutter-map test to the spatial one. Software drives it through an APB4
register file with a four-deep job queue.

```
        APB                                           AXI read                AXI write
         |                                              |  ^                      ^
       regs <--> ctl ------ fill and read-back runs --> axi_rd                 axi_wr
                                                  ID0 |  ID1 |  ID2 |         ^   ^   ^
                                                      |      |      v         |   |   |
                     map read-back beats              |      |     cmap ------+   |   |
             rowbuf <---------------------------------+      |     ^  |           |   |
               ^   \                                         |     |  | clutter   |   |
               |    scan columns -> winsum ------------------|-----+  | tests     |   |
               |                \          \                 |        v           |   |
               |                 \          +------------------> decide -> peak   |   |
               |                  \--> os -------------------|----^         |     |   |
               |                                             +-----> gather <+----+   |
               |                                                                      |
               +----------------------------------- integ <--- cube beats (ID0)       |
                                                      |                               |
                                                      +------------ map words --------+
```

## Features

- One clock (320 MHz target in ASAP7), one synchronous reset, APB4 slave and
  AXI4 master (256-bit data, 40-bit address, at most 16 reads outstanding).
- Exact integration: |I|^2+|Q|^2 over the unmasked channels in 39 bits, one
  round-half-even rounding to the map word, saturation count.
- A 24-row on-chip band (1.5 Mbit) with circular Doppler addressing, so every
  cube row is integrated once and records leave in scan order.
- CA, GO, SO, weighted CA, cell-censored CA, OS and censored-mean estimators,
  with range-edge truncation and a division-free decision
  `CUT*m*2^16 >= T[n]*Z` that is bit-exact to the model.
- k-of-L fusion (AND, OR) or a pooled test across looks, a 3x3 local maximum,
  parabolic offsets in range and Doppler and SNR in Q8.8 dB.
- A detection cap with an overflow flag; the record count rises only on write
  responses.
- Clutter-map CFAR across frames: a 64-bit average per cell and look in
  memory, five modes (Off, Init, Learn, Detect, Alone) with a weight of 2^-s
  for s from 1 to 8, a per-look and a pooled clutter test, exact updates in
  place or into a separate map, and prefetch through a third read ID.
- Error capture (SLVERR, DECERR and EXOKAY), abort, watchdog and unwinding:
  a job ends only once every AXI transaction it issued has completed.

The interface specification is `doc/interface.rst`, the design is explained in
`doc/architecture.rst`, and `doc/design_review.rst` keeps the review findings
with the tests that cover them. Software includes `sw/anm_cfar_regs.h`.

## Release 1.1

This revision is release 1.1, release 1.0 with the clutter-map CFAR added.
Every feature of the interface specification is built and runs at the top
level, the release checks of `make pnr` pass on it (every unit routed with no
DRC violation and no negative slack at the slow and fast corners, each routed
netlist proved equal to its RTL, the whole design synthesized with no negative
slack, and the synthesized netlist passing a top-level case from unknown
state), and CI runs lint, elaboration, the tests, coverage, the proofs and the
whole planted-fault table. No known issue corrupts data or hangs the block.
The known issues below are limits of the verification and thin timing
margins.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | Verilog-2005 RTL, `anm_defs.vh`, the file list `anm_cfar.f`, and bound SystemVerilog checkers in `rtl/checkers/` (`checkers.f`), among them the cover points |
| `dv/` | Top-level testbench (`tb/`), unit testbenches (`units/`), proofs (`formal/`), the Python reference model and random case generator (`model/`), case files and seed lists (`tests/cases/`), known issues (`tests/known_issues.tsv`), coverage exclusions (`coverage/`), RAM macro models (`models/`) and planted-fault runs (`mutants/`) |
| `doc/` | Interface specification, architecture, design review and verification plan |
| `syn/` | Timing constraints, the layout configuration and its hooks |
| `sw/` | C register header |
| `tools/` | Commands and versions of the simulator, synthesis, the router and equivalence (see `tools/README.rst`) |

## Build and test

The machine needs the simulator, synthesis, the router and equivalence named in
`tools/README.rst`, Verilator 5.052, slang, SymbiYosys with Yosys, and Python 3
with the packages in `dv/model/requirements.txt`. The layout runs the stock
OpenROAD-flow-scripts from `$FLOW_HOME`. `.ci/run` installs what CI needs and
runs the test command:

```
make -j"$(nproc)" ci MUTANT_JOBS="$(nproc)"
```

which runs lint, elab, test, coverage, formal and mutants-ci in turn and
summarizes them.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size and reduced builds, and on the checkers |
| `make elab` | Synthesis read of the whole design, refusing latches, loops, undriven and multiply driven nets |
| `make test` | Unit testbenches, model tests, target measurements, and every top-level case and CI random seed twice: in the simulator from unknown state, and under Verilator from a random start state with coverage on |
| `make coverage` | Line, branch and cover-point figures of the Verilator runs, against 90% and every cover point hit |
| `make formal` | SymbiYosys proofs (sizes and times in `doc/architecture.rst`) |
| `make mutants-ci`, `make mutants`, `make mutant-equiv ID=...` | Planted-fault runs of `dv/mutants/mutants.tsv` (deliberate test bugs, each applied to a copy of the tree), and the equivalence proof of a surviving row |
| `make ci` | The six CI steps above, with the time of each |
| `make pnr`, `make pnr-unit UNIT=...` | Release checks: synthesis, layout at the WC and BC corners and equivalence of every unit (or one), then `make synth` and `make gate` |
| `make synth`, `make synth-units` | Synthesis of the whole design, or of each unit, at the slow corner |
| `make gate` | One top-level case on the synthesized full-size netlist from unknown state, with the reset checks |
| `make random-long` | The long constrained-random regression, run before a release |
| `make test-full-frame` | One frame at the full size of the shipped build, run before a release |
| `make formal-axi_rd-wide` | The read-master proof at eight outstanding bursts |

## Measured results

Each figure names the make target that measured it. Rates are complex samples
a cycle over whole two-look frames at 200 cycles of read latency with 10%
random read-data stalls.

| Figure | Make target | Measured | Required |
|---|---|---|---|
| Integration rate, packed rows (range stride 768) | `make test` (case throughput_packed) | 7.09 | at least 6.8 |
| Integration rate, one cell a run, cells crossing 4 KB | `make test` (case throughput_cell_runs) | 7.04 | at least 6.8 |
| Integration rate, one look at R = 512, D = 256 | `make test-full-frame` | 7.96 | at least 6.8 |
| Integration rate, four looks in clutter Detect mode, packed rows | `make test` (case cm_throughput_detect) | 7.06 | at least 6.8 |
| False-alarm rate over 10^7 homogeneous cells, design 1e-4, N = 16, noise mean 2^10 | `make targets` (in `make test`) | CA +0.2%, GO +2.1%, SO -1.7%, OS -1.9% | within 10% |
| CA detection probability, Swerling 1, N = 16, 5 to 20 dB | `make targets` | largest difference 0.0013 | within 0.02 of the closed form |
| Two-look AND fusion detection probability | `make targets` | largest difference 0.0016 | within 0.02 of the product form |
| Clutter test false-alarm rate over 2x10^7 steady-state cell-frames, design 1e-4, noise mean 2^10 | `make targets` | s = 3: +2.0%, s = 5: +2.7% of Nitzberg's product | within 10% |
| Clutter test detection probability, Swerling 1, 5 to 20 dB, s = 3 and 5 | `make targets` | largest difference 0.0034 | within 0.02 of the product at T/(1+S) |
| SNR field and offsets against the double-precision model | `make test` (every case) | within 2 LSB and 8 LSB on every record | 2/256 dB, 2^-9 bin |
| Top-level cases | `make test` | 97 cases and 18 random seeds (212 jobs, 77 of them with the clutter map on), each from unknown and from random start state, all pass | all pass |
| Constrained-random regression | `make random-long` | seeds 1001 to 1100 with clutter map chains in 60% of the cases, 100 of 100 pass | all pass |
| Full-size frame (R = 512, D = 256, one look, W = 11) | `make test-full-frame` | pass, 34,633 checks, 7.96 samples a cycle; generation 37 s, simulation 363 s on a busy machine | pass |
| Line and branch coverage of `rtl/` | `make coverage` | lines 99.9% (2,686 of 2,688), branches 100% (912 of 912); every unit at least 99.3%, `anm_cmap` 100%; 142 of 142 cover points hit | 90% of each, every cover point hit |
| Planted faults (deliberate test bugs) | `make mutants-ci`, `make mutant-equiv ID=M22` | 43 of 46 killed (the 16 rows M31 to M46 drawn from the lines new or changed for the clutter map all killed), M22 proved equivalent, M06 and M18 waived as equivalent with their reasons in the table | every fault killed or proved equivalent, at most 2 waived |
| Layout of every unit at 320 MHz | `make pnr`, `make pnr-unit` | 12 of 12 units routed, 0 DRC, 0 unrouted nets; worst setup +266.9 ps (`anm_ctl`, WC), worst hold +6.3 ps (`anm_axi_rd`, BC); 1,667 s for the layouts on 6 cores | every net routed, no DRC, no negative slack at WC and BC |
| Equivalence of each routed netlist with its RTL | `make pnr`, `make pnr-unit` | 12 of 12 proved | proved |
| Whole design at the slow corner against 3,125 ps (543,914 cells, 179,582 um^2 with the RAM macros) | `make synth` (in `make pnr`) | worst slack +27.5 ps on the timed netlist, +77 ps on the layout estimate | no negative slack |
| Synthesized full-size netlist from unknown state | `make gate` (in `make pnr`) | case ca_one_look passes (445 checks), every control output known in and after reset, 25 s | pass |
| CI on two cores, from a clean clone with an empty HOME | `.ci/run` (`make ci`) pinned to two cores with `taskset` | 63 min 19 s wall: lint 25 s, elab 1 s, test 2,500 s, coverage 7 s, formal 385 s, mutants-ci 881 s | about 30 minutes |

At 7.09 samples a cycle the default two-look frame of 50.3 million samples
takes 7.1 million cycles, 22 ms at 320 MHz, against the 30 ms budget.

### Layout by unit

`make pnr` lays out each unit of `anm_cfar` on its own, from the one
configuration `syn/config.mk` and the one SDC `syn/anm_cfar.sdc`, at 3,125 ps
with 20% of the cycle for each port on the far side. Slacks are in picoseconds
at the worst (WC) and best (BC) corners, areas in square microns with the RAM
macros, and cells are the routed cells without fill and tap cells. Every unit
has 0 DRC violations and 0 unrouted nets, and its routed netlist is proved
equal to its RTL.

| Unit | Size | Cells | RAM macros | Area | WC setup | WC hold | BC setup | BC hold |
|---|---|---|---|---|---|---|---|---|
| `anm_winsum` | full | 152,372 | 0 | 20,952 | +703.8 | +21.7 | +1865.5 | +8.8 |
| `anm_decide` | full | 101,179 | 1 | 18,022 | +396.3 | +12.0 | +1434.3 | +7.9 |
| `anm_cmap` | full | 49,281 | 32 | 14,402 | +699.1 | +17.1 | +1714.0 | +7.9 |
| `anm_rowbuf` | full | 48,357 | 24 | 73,881 | +1243.5 | +19.4 | +1599.9 | +7.7 |
| `anm_os` | `MAX_TR=4` | 43,461 | 0 | 6,691 | +940.8 | +33.4 | +2030.2 | +8.4 |
| `anm_regs` | full | 34,010 | 2 | 11,672 | +683.0 | +31.6 | +1269.3 | +11.5 |
| `anm_peak` | full | 31,358 | 0 | 4,374 | +974.2 | +13.2 | +1767.3 | +8.1 |
| `anm_axi_wr` | full | 23,934 | 13 | 6,408 | +1440.2 | +19.8 | +1709.3 | +7.7 |
| `anm_axi_rd` | full | 23,397 | 4 | 11,959 | +1387.3 | +23.0 | +1661.6 | +6.3 |
| `anm_gather` | full | 11,134 | 4 | 2,746 | +650.3 | +25.0 | +1660.4 | +10.1 |
| `anm_integ` | full | 10,465 | 0 | 1,364 | +713.0 | +36.6 | +1730.9 | +11.6 |
| `anm_ctl` | full | 4,818 | 0 | 591 | +266.9 | +23.5 | +1362.0 | +9.9 |

Hold is repaired to a margin of 10 ps, so every unit keeps at least 6 ps of
hold slack at the fast corner. `anm_ctl` is laid out at 20% utilization,
because it takes the whole job word and its pins do not fit around a smaller
core.

`anm_os` is laid out at `MAX_TR=4` (about 38,000 cells after synthesis),
because at the full size of 32 training cells a side it is about 152,000
cells, above the 40,000 at which a unit is laid out reduced. At full size the
select of release 1.0 was also routed once outside `make pnr`, with
`make pnr-unit UNIT=anm_os PNR_PARAMS_anm_os=` (161,731 cells, WC setup
+498 ps, hold +21 ps, BC hold +4 ps, 0 DRC, proved); the carry-save sum stage
of this release was not laid out at full size. `anm_winsum`, `anm_decide` and
`anm_cmap` are above 40,000 cells too but have no size parameter, so they are
laid out at full size as units of their own. No layout of the whole top was
run.

## Known issues

| Issue | Reason |
|---|---|
| Layout is unit by unit, with no layout of the whole top, and `anm_os` is laid out at `MAX_TR=4` | The top is about 544,000 cells. The wires between units are covered only by the port budgets of the SDC (20% of the cycle on each side) |
| The carry-save sum stage of the `anm_os` select has not been laid out at full size (`MAX_TR=32`) | Only the `MAX_TR=4` layout of `make pnr` was run on it; the full-size synthesis meets the clock with it |
| Thin timing margins: the whole design meets the clock by 27.5 ps on the timed netlist (`make synth`), and `anm_ctl` by 22 ps in its own synthesis | The worst synthesis path is now in the weighted estimator of `anm_decide`; the unit layouts meet setup with at least 266 ps |
| The read-master proof is unbounded at 4 and at 8 outstanding bursts, not at the shipped 16, and the proof at 8 (`make formal-axi_rd-wide`) now takes 537 s of its 900 s limit | At 16 the induction step did not finish within 45 minutes; the cover reaches 16 outstanding with all three clients delivering, and the bound checker runs at 16 in every simulation |
| The DONE bound of the sequencer is proved against fixed response times (C = 2, A = 4, E = 4 and a drain of 4 cycles) | Other response times, clutter traffic included, are checked against the same formula by the sequencer's checker in simulation only |
| The row-buffer proof tracks slot ownership, not the data in the slots | Data through the row buffer is checked by the top-level cases |
| Three rows of the specification's table of requests that meet are not hit at their exact cycle: PUSH to a full queue in the cycle the head job starts, ABORT during the config check, and watchdog expiry in the cycle the frame completes | The cycle is not visible at the ports, so the cases cover the cycles around it |
| In the random regression the read latency is fixed within a job and changes only between steps, and the CI jobs write about 1.7 records each; clutter Detect jobs in the CI seeds give few records | The memory model sets latency per case; the long regression writes more records a job, every clutter word of every job is compared, and the directed `cm_*` cases check Detect decisions |
| The clutter checker proves that `cm_room` never rises early, not that it rises as soon as it could | A late `cm_room` only slows the scan; the Detect throughput case measures the rate |
| `anm_axi_wr` has no testbench of its own, so its clutter source is checked by its bound checker and the top-level cases only | The clutter write path is compared word by word in every `cm_*` case, with backpressure and errors |
| CI takes 63 minutes when pinned to two cores, against the aim of about 30 | Measured the same way, the release 1.0 tree takes 1,656 s for its top-level runs in the simulator against 1,988 s now, so the clutter cases add about a fifth, and the 705 s once stated for the whole test step of release 1.0 cannot be compared with this figure. On the eight cores of the machines at hand CI runs each step with eight jobs |
| The gate-level run is zero-delay and samples the outputs once a cycle | Timing is left to the layout's static analysis |
