# Anemone-CFAR

Anemone-CFAR is the detection processor of a 4D imaging-radar SoC. It reads up
to four looks of a 192-channel radar cube over AXI4, integrates each cell's
channel power into a 32-bit map word, runs a two-dimensional CFAR with nine
noise estimators and fusion across looks at one cell a cycle, and writes power
maps, 32-byte detection records and per-look channel snapshots. A clutter map
in memory keeps each cell's average power over earlier frames and adds a
clutter-map test to the spatial one, and range columns raised by another
radar's chirp can be found and blanked before the CFAR sees them. Software
drives it through an APB4 register file with a four-deep job queue.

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
               | |                                           +-----> gather <+----+   |   |
               | +--- column flags --- intf ------------------------- mask -----------+   |
               |                        ^                                                 |
               +--------------------- integ <--- cube beats (ID0)                         |
                                        |                                                 |
                                        +------------------- map words -------------------+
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
- Two-dimensional OS and censored-mean estimators (OS2D, CMLD2D) that rank the
  Doppler arms of the cross together with the range arms, up to 80 training
  words a look, with a sorting network and a parallel split select at one
  cell a cycle.
- k-of-L fusion (AND, OR) or a pooled test across looks, a 3x3 local maximum,
  parabolic offsets in range and Doppler and SNR in Q8.8 dB.
- A detection cap with an overflow flag; the record count rises only on write
  responses.
- Clutter-map CFAR across frames: a 64-bit average per cell and look in
  memory, five modes (Off, Init, Learn, Detect, Alone) with a weight of 2^-s
  for s from 1 to 8, a per-look and a pooled clutter test, exact updates in
  place or into a separate map, and prefetch through a third read ID.
- Interference detection with cell blanking: a clipped 40-bit column sum per
  look and range column, Absolute (against a per-look floor) and Cross
  (against the other looks) tests on a UQ8.16 multiplier, a 512-bit mask a
  look in memory, and a second pass that leaves the blanked cells out of the
  windows, the decisions, the filter and the clutter update. A frame of two
  looks at 512 x 256 with blanking ends in about 21 ms.
- Error capture (SLVERR, DECERR and EXOKAY), abort, watchdog and unwinding:
  a job ends only once every AXI transaction it issued has completed.

The interface specification is `doc/interface.rst`, the design is explained in
`doc/architecture.rst`, and `doc/design_review.rst` keeps the review findings
with the tests that cover them. Software includes `sw/anm_cfar_regs.h`.

## Release 1.3

This revision is release 1.3. It adds interference detection with cell
blanking to release 1.2.1. A chirp from another radar raises the floor of
whole range columns of one look. A job can now test every range column of
every look on its clipped column sum, against a calibrated floor (Absolute)
or against the other looks (Cross), and blank the columns that fail. A
blanking job runs in two passes: the first integrates the cube and writes the
maps while a new unit, `anm_intf`, sums the columns, then the tests run and a
mask of the flags is written, and the second reads the maps back and runs the
CFAR with the blanked cells left out of every estimator and of the decisions
of their look. A job with blanking off runs exactly as in release 1.2.1.
Release 1.2.1 changed the test flow of release 1.2, which added the
two-dimensional OS and CMLD estimators to release 1.1 (the clutter-map CFAR)
and release 1.0.

Every feature of the interface specification is built and runs at the top
level, and CI runs lint, elaboration, the tests, coverage, the proofs and the
whole planted-fault table. The release checks of `make pnr` were run as its
parts for this release: `make pnr-unit` for the new unit and every changed
one (all but `anm_axi_rd`, whose RTL and layout are those of release 1.2),
then `make synth` and `make gate`. Every unit is routed with no DRC violation
and no negative slack at the slow and fast corners, each routed netlist is
proved equal to its RTL, the synthesis of the whole design meets the clock,
and the synthesized netlist passes a top-level case from unknown state.
`make test-full`, `make random-long` and `make test-full-frame` pass. No
known issue corrupts data or hangs the block.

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
OpenROAD-flow-scripts from `$FLOW_HOME`. `.ci/run` installs what CI needs,
with the Python packages in a virtual environment of its own under `build/`,
and runs the test command:

```
make -j"$(nproc)" ci MUTANT_JOBS="$(nproc)"
```

which runs lint, elab, test, coverage, formal and mutants-ci in turn and
summarizes them.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size and reduced builds, and on the checkers |
| `make elab` | Synthesis read of the whole design, refusing latches, loops, undriven and multiply driven nets |
| `make test` | Unit testbenches in the simulator, model tests, target measurements, every top-level case and CI random seed once under Verilator from a random start state with coverage on, and the cases of `dv/tests/sim_ci.tsv` (resets, aborts, watchdogs, errors, config errors, requests that meet, one case for each estimator and one for every clutter mode) also in the simulator from unknown state |
| `make test-full` | Release check: what `make test` runs, with every top-level case and CI random seed also in the simulator from unknown state, and every unit testbench also under Verilator |
| `make coverage` | Line, branch and cover-point figures of the Verilator runs, against 90% and every cover point hit |
| `make formal` | SymbiYosys proofs (sizes and times in `doc/architecture.rst`) |
| `make mutants-ci`, `make mutants`, `make mutant-equiv ID=...` | Planted-fault runs of `dv/mutants/mutants.tsv` (deliberate test bugs, each applied to a copy of the tree), and the equivalence proof of a surviving row |
| `make ci` | The six CI steps above, with the time of each |
| `make pnr`, `make pnr-unit UNIT=...` | Release checks: synthesis, layout at the WC and BC corners and equivalence of every unit (or one), then `make synth` and `make gate` |
| `make synth`, `make synth-units` | Synthesis of the whole design, or of each unit, at the slow corner |
| `make gate` | One top-level case on the synthesized full-size netlist from unknown state, with the reset checks |
| `make random-long` | The long constrained-random regression, run before a release |
| `make test-full-frame` | Two frames at the full size of the shipped build, one look without blanking and two looks with it, run before a release |
| `make formal-axi_rd-wide` | The read-master proof at eight outstanding bursts |

### Where the cases run

Every top-level case runs under Verilator from a random start state in
`make test`, with assertions and coverage on. The simulator run from unknown
state is kept in CI for the cases where an unknown value is most likely to
hide, which `dv/tests/sim_ci.tsv` lists with a reason each. The make step
refuses that list if it leaves out a case of the kinds below, or if its cases
together leave out an estimator, a clutter mode or an interference mode.

| Cases | Verilator, random start (`make test`) | Simulator from unknown state (`make test`) | Both (`make test-full`) |
|---|---|---|---|
| Resets: `rst_*`, `err_reset_mid_traffic`, `cm_reset_traffic`, `bl_reset_pass1`, `bl_reset_pass2` | yes | yes | yes |
| Aborts and watchdogs: `err_abort_*`, `err_watchdog_*`, `cm_abort_watchdog`, `bl_abort_*`, `bl_watchdog_phases` | yes | yes | yes |
| Bus errors: `err_cube_bursts`, `err_exokay*`, `err_map_writes`, `err_read_write_same_cycle`, `err_readback_bursts`, `err_record_writes`, `err_second_error`, `err_slverr_cube`, `err_snapshot_*`, `cm_err_*`, `bl_err_*`, and `err_irq_timing` | yes | yes | yes |
| Config errors: `cfg_*`, `ca_config_error`, `cm_config`, `bl_config` | yes | yes | yes |
| Requests that meet: `err_meet_*` | yes | yes | yes |
| One case for each estimator: `ca_one_look` (CA), `est_go_so`, `est_wca`, `est_cc`, `est_os_cmld`, `est2d_missing_ranks` (OS2D, CMLD2D) | yes | yes | yes |
| Every clutter mode: `cm_modes_shift` | yes | yes | yes |
| Both interference modes, Absolute and Cross, among the `bl_` cases above | yes | yes | yes |
| The other 81 cases and the 18 CI random seeds | yes | no | yes |
| Unit testbenches (`dv/units`) | no | yes, from reset and from a random start state | yes |

## Measured results

Each figure names the make target that measured it. Rates are complex samples
a cycle over whole two-look frames at 200 cycles of read latency with 10%
random read-data stalls.

| Figure | Make target | Measured | Required |
|---|---|---|---|
| Integration rate, packed rows (range stride 768) | `make test` (case throughput_packed) | 7.09 | at least 6.8 |
| Integration rate, one cell a run, cells crossing 4 KB | `make test` (case throughput_cell_runs) | 7.04 | at least 6.8 |
| Integration rate, one look at R = 512, D = 256 | `make test-full-frame` (case dir_full_frame) | 7.96 | at least 6.8 |
| Integration rate, four looks in clutter Detect mode, packed rows | `make test` (case cm_throughput_detect) | 7.06 | at least 6.8 |
| Frame time with blanking, two looks at R = 512, D = 256, W = 11 (Td = 8, Gd = 3), Absolute | `make test-full-frame` (case bl_frame_full) | pass, 6,578,104 cycles (20.6 ms at 320 MHz, 7.65 samples a cycle over both passes), 69,396 checks; generation 85 s, simulation 334 s on one thread of a busy machine | 9,600,000 cycles (30 ms at 320 MHz) |
| Pass-2 time of a blanking frame at R = 32, two looks, 36 read-back rows | `make test` (case bl_rate) | 4,827 cycles, 134 cycles a row and look | within the case's bound of 18,740 (3R+Gr+Tr+64 a row and look, plus 2,000) |
| False-alarm rate over 10^7 homogeneous cells, design 1e-4, N = 16, noise mean 2^10 | `make targets` (in `make test`) | CA +0.2%, GO +2.1%, SO -1.7%, OS -1.9% | within 10% |
| OS2D false-alarm rate over 10^7 homogeneous cells, design 1e-4, N = 16 (Tr = Td = 4), K = 12, noise mean 2^10 | `make targets` | -0.8% of the OS closed form (9.92e-5 over 10,112,000 cells) | within 10% |
| CA detection probability, Swerling 1, N = 16, 5 to 20 dB | `make targets` | largest difference 0.0013 | within 0.02 of the closed form |
| Two-look AND fusion detection probability | `make targets` | largest difference 0.0016 | within 0.02 of the product form |
| Clutter test false-alarm rate over 2x10^7 steady-state cell-frames, design 1e-4, noise mean 2^10 | `make targets` | s = 3: +2.0%, s = 5: +2.7% of Nitzberg's product | within 10% |
| Clutter test detection probability, Swerling 1, 5 to 20 dB, s = 3 and 5 | `make targets` | largest difference 0.0034 | within 0.02 of the product at T/(1+S) |
| SNR field and offsets against the double-precision model | `make test` (every case) | within 2 LSB and 8 LSB on every record | 2/256 dB, 2^-9 bin |
| Top-level cases | `make test` | 143 cases and 18 random seeds (210 random jobs, 44 of them with OS2D or CMLD2D and 39 with blanking, 25 Absolute and 14 Cross) under Verilator from a random start state, all pass (700,266 checks); the 62 cases of `dv/tests/sim_ci.tsv` also in the simulator from unknown state, all pass (186,004 checks) | all pass |
| Every top-level case in both simulators, and every unit testbench under Verilator too | `make test-full` | 21 of 21 targets pass: all 161 top-level runs in the simulator from unknown state (700,266 checks, the same count as under Verilator) and under Verilator, and the eight unit testbenches in both; 48 min with three jobs on six cores shared with the long regression and the layouts | all pass |
| Largest window with four looks at R = 512 (OS2D 2-of-4, CMLD2D pooled) | `make release-dir_wide_os2d_full` | pass on the RTL of release 1.3; generation 13 s, simulation 310 s on one thread of a busy machine | pass |
| Constrained-random regression | `make random-long` | 100 of 100 seeds (1001 to 1100) pass on the RTL of release 1.3, with blanking jobs drawn among the others; 49 min with two jobs on six busy cores | all pass |
| Full-size frame (R = 512, D = 256, one look, W = 11) | `make test-full-frame` (case dir_full_frame) | pass, 34,642 checks, 7.96 samples a cycle; 664 s with generation, on one thread of a busy machine | pass |
| Line and branch coverage of `rtl/`, from the top-level Verilator runs of `make test` alone | `make coverage` | lines 100% (3,078 of 3,078), branches 100% (1,064 of 1,064), and 100% of lines and branches in every unit: regs 316/180, ctl 278/120, axi_rd 135/64, axi_wr 173/52, integ 110/50, rowbuf 193/68, winsum 243/96, os 266/94, decide 291/36, peak 397/20, gather 150/70, cmap 312/104, intf 171/76, shared 43/34 (lines/branches), with 32 lines and 4 branches excluded for the reasons in `dv/coverage/exclusions.txt`; 219 of 219 cover points hit | 90% of each, every cover point hit |
| Planted faults (deliberate test bugs) | `make mutants-ci`, `make mutant-equiv ID=M22`, `ID=M47`, `ID=M64` | 62 of 67 killed; M22, M47 and M64 proved equivalent, M06 and M18 waived as equivalent with their reasons in the table. Of the 12 rows M56 to M67 drawn from the lines new or changed for blanking, 11 are killed (M61 by `bl_after_off_slow_acks`, which was added for it) and M64 is proved equivalent | every fault killed or proved equivalent, at most 2 waived |
| Layout of every unit at 320 MHz | `make pnr`, `make pnr-unit` | 13 of 13 units routed, 0 DRC, 0 unrouted nets; worst setup +243.3 ps (`anm_ctl`, WC), worst hold +6.2 ps (`anm_rowbuf`, BC); every unit but `anm_axi_rd` laid out again for release 1.3 with `make pnr-unit`, `anm_axi_rd` in the `make pnr` of release 1.2 on the same RTL | every net routed, no DRC, no negative slack at WC and BC |
| Layout of `anm_os` at full size (`MAX_TR=32`), release 1.2 RTL | `make pnr-unit UNIT=anm_os PNR_PARAMS_anm_os=` | 438,711 cells, 0 DRC, 0 unrouted nets, WC setup +593.5 ps, BC hold +6.6 ps, proved equal; not run again for release 1.3, whose os synthesizes at full size with +152.8 ps (`make synth-unit UNIT=anm_os`) | as above |
| Equivalence of each routed netlist with its RTL | `make pnr`, `make pnr-unit` | 13 of 13 proved | proved |
| Whole design at the slow corner against 3,125 ps (821,146 cells, 222,354 um^2 with the RAM macros) | `make synth` (in `make pnr`) | worst slack +72.5 ps on the timed netlist (`anm_decide` SNR noise sum), +109 ps on the layout estimate (release 1.2.1: +55.3 ps and 777,560 cells) | no negative slack |
| Synthesized full-size netlist from unknown state | `make gate` (in `make pnr`) | case ca_one_look passes (454 checks), every control output known in and after reset, 20 s | pass |
| CI from a clean clone with an empty HOME, on two cores | `.ci/run` (`make ci`) pinned to two cores with `taskset`, with the long regression, `make test-full` and layouts running on the machine's other six cores | 55 min 20 s wall, every step passes: lint 32 s, elab 1 s, test 2,042 s, coverage 5 s, formal 225 s, mutants-ci 993 s (release 1.2.1: 60 min 39 s) | within 45 minutes on two cores, and about 30 minutes as the aim |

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
| `anm_os` | `MAX_TR=4` | 201,601 | 0 | 28,300 | +565.8 | +10.1 | +1740.8 | +6.3 |
| `anm_winsum` | full | 150,916 | 0 | 21,100 | +705.7 | +15.4 | +1850.7 | +8.4 |
| `anm_decide` | full | 103,973 | 1 | 18,482 | +396.5 | +35.7 | +1432.4 | +7.7 |
| `anm_cmap` | full | 49,099 | 32 | 14,358 | +733.5 | +18.6 | +1678.7 | +8.4 |
| `anm_rowbuf` | full | 46,722 | 24 | 73,621 | +1469.7 | +17.2 | +1681.0 | +6.2 |
| `anm_regs` | full | 39,171 | 2 | 12,413 | +536.2 | +39.8 | +1194.7 | +11.1 |
| `anm_intf` | full | 36,121 | 2 | 10,793 | +664.6 | +22.1 | +1244.2 | +8.5 |
| `anm_peak` | full | 31,233 | 0 | 4,377 | +980.5 | +29.7 | +1858.0 | +8.7 |
| `anm_axi_wr` | full | 29,703 | 13 | 7,192 | +1459.1 | +20.8 | +1700.6 | +8.8 |
| `anm_axi_rd` | full | 23,397 | 4 | 11,959 | +1387.3 | +23.0 | +1661.6 | +6.3 |
| `anm_gather` | full | 11,535 | 4 | 2,796 | +659.0 | +24.6 | +1647.9 | +10.3 |
| `anm_integ` | full | 10,462 | 0 | 1,361 | +699.5 | +32.4 | +1704.5 | +11.4 |
| `anm_ctl` | full | 4,851 | 0 | 598 | +243.3 | +27.0 | +1351.3 | +9.2 |

Hold is repaired to a margin of 10 ps, but after detailed routing ten units
keep less than that at the fast corner (`anm_rowbuf` +6.2 ps, `anm_os` and
`anm_axi_rd` +6.3 ps, `anm_decide` +7.7 ps, `anm_winsum` and `anm_cmap`
+8.4 ps, `anm_intf` +8.5 ps, `anm_peak` +8.7 ps, `anm_axi_wr` +8.8 ps,
`anm_ctl` +9.2 ps); none is negative. Every unit but `anm_axi_rd` changed for
release 1.3 and was laid out again with `make pnr-unit` on its final RTL;
the `anm_axi_rd` row comes from the layout of release 1.2, whose RTL is
unchanged. `anm_ctl` is laid out at 20% utilization, because it takes the
whole job word and its pins do not fit around a smaller core. `anm_gather`
closed at 31% utilization. At 35% it left 405 spacing faults at a register
file edge, at 30% two end-of-line faults, and at 25% and at 30% with a 5 um
macro halo (1,153 faults) the register file edge faults came back.

`anm_os` is laid out at `MAX_TR=4` in `make pnr`. The Doppler sort and split
select of the 2D estimators do not shrink with `MAX_TR`, so the reduced unit
is 201,601 routed cells. At full size it was laid out once for release 1.2
with `make pnr-unit UNIT=anm_os PNR_PARAMS_anm_os=`: 438,711 cells,
58,989 um^2, WC setup +593.5 ps and hold +33.8 ps, BC setup +1660.7 ps and
hold +6.6 ps, 0 DRC, 0 unrouted nets, equivalence proved, in 35 minutes on
eight cores. That layout was not run again for the blanking counts of
release 1.3. Unit synthesis of the release 1.3 unit at full size
(`make synth-unit UNIT=anm_os`) gives 393,257 cells, 55,020 um^2 and +152.8 ps
of slack on the timed netlist (+97 ps by the layout estimate), against
393,203 cells and +146 ps in release 1.2. `anm_winsum`, `anm_decide` and
`anm_cmap` are above 40,000 cells too but have no size parameter, so they are
laid out at full size as units of their own. No layout of the whole top was
run.

## Known issues

| Issue | Reason |
|---|---|
| Layout is unit by unit, with no layout of the whole top, and `anm_os` is laid out at `MAX_TR=4` in `make pnr` | The top is about 778,000 cells. The wires between units are covered only by the port budgets of the SDC (20% of the cycle on each side). `anm_os` was laid out once at full size with this release's RTL |
| The 2D estimators make `anm_os` 2.6 times larger (393,203 cells at full size in unit synthesis against 152,144) and the whole design 43% larger (777,560 cells against 543,914 in `make synth`) | The 17-lane pick of range ranks k'-16 to k' from 73 window slots is the largest part, about 25,000 cells a look. The arm rotation and the four sorting networks run every cycle, with no gating on a valid step |
| The split select is proved at four Doppler words with the arm rotation left out; its 17 positions at full size are checked in simulation only | The os unit testbench compares every cell against a sorted union, the os checker bounds Z and the CMLD2D sum on every cell of every run, and every split position is a cover point |
| Four looks at R = 512 with the largest window run only in the release case `dir_wide_os2d_full` (`make release-dir_wide_os2d_full`), not in CI | That case takes about 2.3 million cycles. In CI `dir_wide_os2d` runs OS2D on one look at R = 512 and CMLD2D on four pooled looks at R = 73, and `est2d_looks_fusion` runs every look count under both fusions at small windows |
| In `est2d_thesis` the OS and CMLD jobs keep N = 16 with Tr = 8, while the 2D jobs have Tr = 4 and Td = 4 | OS and CMLD refuse K = 12 with Tr = 4, because their K is limited to 2*Tr |
| Hold at the fast corner after routing is below the 10 ps repair margin in ten units (lowest `anm_rowbuf` +6.2 ps and `anm_os` +6.3 ps, see the layout table) and in the full-size `anm_os` of release 1.2 (+6.6 ps) | None is negative; detailed routing moves the repaired paths after the repair |
| The read-master proof is unbounded at 4 and at 8 outstanding bursts, not at the shipped 16, and the proof at 8 (`make formal-axi_rd-wide`) now takes 537 s of its 900 s limit | At 16 the induction step did not finish within 45 minutes; the cover reaches 16 outstanding with all three clients delivering, and the bound checker runs at 16 in every simulation |
| The DONE bound of the sequencer is proved against fixed response times (C = 2, A = 4, E = 4 and a drain of 4 cycles) | Other response times, clutter traffic included, are checked against the same formula by the sequencer's checker in simulation only |
| The row-buffer proof tracks slot ownership, not the data in the slots | Data through the row buffer is checked by the top-level cases |
| In the random regression the read latency is fixed within a job and changes only between steps, and the CI jobs write about 1.7 records each; clutter Detect jobs in the CI seeds give few records | The memory model sets latency per case; the long regression writes more records a job, every clutter word of every job is compared, and the directed `cm_*` cases check Detect decisions |
| The clutter checker proves that `cm_room` never rises early, not that it rises as soon as it could | A late `cm_room` only slows the scan; the Detect throughput case measures the rate |
| CI takes 55 minutes pinned to two cores (release 1.3), against the limit of 45 minutes and the aim of about 30 minutes | In release 1.3 the 35 blanking cases added 646 s of Verilator run time and 340 s of simulator run time (per-case wall times, two cases at a time), about 8 minutes of the test step, and the 12 new planted-fault rows about the same as 12 earlier rows. The measured total fell from 61 to 55 minutes against release 1.2.1, with the same flow, and the two runs shared the machine with different loads, so part of the difference is noise. No further reduction was attempted for this release. Release 1.2.1 measurement and attempts: on two cores CI is bound by CPU time: both cores are busy for 98 to 99% of the test, proof and planted-fault steps. In the measured run the test step took 4,274 s of CPU time, about 2,800 s of it in the 126 top-level Verilator runs and about 730 s in the 51 simulator runs from unknown state; the proofs took 800 s and the planted faults 1,950 s, of which the two surviving rows M06 and M47 must run their whole case lists. Profiling puts about 45% of a Verilator run in `anm_os`, whose sorted windows, rank select and sorting networks are evaluated every cycle in every case, and about 11% in the bound checkers, spread thinly. Two attempts in this revision: first every top-level case ran once under Verilator and the simulator runs were cut to the listed cases (69 min on a busy machine); then the unit testbenches' Verilator builds moved to `make test-full`, the Verilator builds split their functions and leave run-once code unoptimized, the longest cases and proofs start first, and the planted-fault copies share one set of generated cases (61 min). Verilator options that were tried (loop unrolling, -O2, -O3, -Os) gained nothing measurable, and a reduced-size build (`MAX_RANGE=64`, `MAX_DOPPLER=16`) ran 1 to 8% faster, less than its own build would cost. Earlier attempts: release 1.1 generated each case once, cached the simulator's compile and stopped each planted fault at its first kill; release 1.2.1 built the Verilator models at -O1 |
| The blanking proofs cover the running sums of one winsum look engine and the os sorted window; the per-look blank counts, n and k' of `anm_os`, the CUT column's set and the masked fused powers of `anm_winsum` are checked by assertions and tests only | The bound checkers of both units assert those paths in every run, and the winsum and os unit testbenches compare every bundle with their own sums and sorts over random blank flags |
| The DONE bound of a blanking job is proved with the column tests assumed to end within T_test = LR + 26 cycles of the last map row ack of pass 1 | The interference unit ends its tests within R + 26 cycles of the last word of pass 1, which comes before that ack, and the sequencer's bound checker asserts the assumption in every simulation |
| `bl_raise_3db`, the Cross cases and the counts pinned in `bl_fuse_false_alarms` hold for their seeds: at Ti = 1.5 noise alone can flag a column or leave a raised one unflagged | Every case compares the flags, mask and records with the model; the flags are also checked against the raised columns where the case says so, and generation fails if they differ |
| The "between the passes" placement of an abort, a watchdog expiry or an error is judged from the ports: after the last map write of pass 1 was issued and before the first read-back, not while the column tests are known to run | The blanking cover points count where each stop lands from the block's own signals (the end of the tests and the first read-back command) (`c_abort_between`, `c_timeout_between`, `c_error_between`), and all are hit |
| The cases of review finding 23 (sums left from an earlier job, an abort or reset) see a stale sum only where it pushes a column over its threshold | The job before each of them has most or all columns raised; the intf unit testbench also starts from random RAM contents and checks every sum |
| `anm_gather` routes clean at 31% utilization only (35%, 30% and 25% left spacing faults at its register files) | The layout of that unit is sensitive to where its four register files land; the utilization is set for it alone in `syn/config.mk` |
| The gate-level run is zero-delay and samples the outputs once a cycle | Timing is left to the layout's static analysis |
| The case generator treats a clutter map buffer as known in full once a job that ends DONE has written it, and takes an interrupted job as having written all of its output map | A later job that reads a partly written map would be compared against wrong expected words and fail. The error, abort and reset cases give each interrupted job a map of its own, so none reads such a map |
| The case step that reads a result does not clear `IRQ_STATUS`, so a later wait for the interrupt in the same case returns at once if a JOB_END is still set | A check that then runs early fails rather than passes. The clutter error, abort and reset cases clear `IRQ_STATUS` after each DONE job |
| `err_meet_watchdog_end` places 17 watchdog budgets around the length of its job as this design runs it | If the job length moved by more than 8 cycles the exact-cycle cover point would be missed and `make coverage` would fail, so the drift cannot pass unseen |
| In the write master's unit testbench the sources drop their valid when unwinding begins, and gather requests are 24 or 1 beats | A source that keeps valid up during an unwind is checked by the top-level error cases only |
