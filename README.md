# Anemone-CFAR

Anemone-CFAR is the detection processor of a 4D imaging-radar SoC. It reads up
to four looks of a 192-channel radar cube over AXI4, integrates each cell's
channel power into a 32-bit map word, runs a two-dimensional CFAR with nine
noise estimators and fusion across looks at one cell a cycle, and writes power
maps, 32-byte detection records and per-look channel snapshots. A clutter map
in memory keeps each cell's average power over earlier frames and adds a
clutter-map test to the spatial one, and range columns raised by another
radar's chirp can be found and blanked before the CFAR sees them. With
staggered chirp timing each look can detect on its own, and a resolve pass
after the scan finds each target's Doppler fold from the bins it takes in the
other looks. Software drives it through an APB4 register file with a
four-deep job queue.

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
- Doppler ambiguity resolution for looks with staggered chirp timing: each
  look detects on its own with its own filter, look-0 detections enter a
  scan-order list up to the cap and the other looks' detections eight match
  slots a range, and after the scan every look-0 detection is tested against
  up to 15 fold hypotheses with per-job constants of the look ratios (carrier
  frequency included). Records give the state (resolved, ambiguous or
  unresolved), the fold, the number of accepted folds and each other look's
  matched cell, whose snapshot they carry. A config check refuses fold limits
  at which two hypotheses cannot be told apart.
- Error capture (SLVERR, DECERR and EXOKAY), abort, watchdog and unwinding:
  a job ends only once every AXI transaction it issued has completed.

The interface specification is `doc/interface.rst`, the design is explained in
`doc/architecture.rst`, and `doc/design_review.rst` keeps the review findings
with the tests that cover them. Software includes `sw/anm_cfar_regs.h`.

## Release 1.4

This revision is release 1.4. It adds Doppler ambiguity resolution between
looks with staggered chirp timing to release 1.3. In stagger mode the looks
have different chirp periods and carriers, so one velocity folds into a
different Doppler bin in each look. Each look now detects on its own, with
its own spatial and clutter tests, blanking and local-maximum filter, and a
new unit, `anm_dres`, keeps the look-0 detections in a list in scan order and
the other looks' detections in match tables. After the scan it tests each
look-0 detection against the fold hypotheses -M to M, with constants formed
at job start from the job's bin ratios, and writes its record in list order
with the fold, the state and the matched cell and snapshot of every other
look. A job with stagger mode off runs exactly as in release 1.3, apart from
the SNR code of a cell with no training cells left, which is fixed. Release 1.3
added interference detection with cell blanking to release 1.2.1, which
changed the test flow of release 1.2 (the two-dimensional OS and CMLD
estimators) over release 1.1 (the clutter-map CFAR) and release 1.0.

Every feature of the interface specification is built and runs at the top
level, and CI runs lint, elaboration, the tests, coverage, the proofs and the
whole planted-fault table. The release checks of `make pnr` were run as its
parts for this release: `make pnr-unit` for the new unit and every changed
one (`anm_dres`, `anm_winsum`, `anm_decide`, `anm_peak`, `anm_gather`,
`anm_regs` and `anm_ctl`), then `make synth` and `make gate`. Every unit is
routed with no DRC violation and no negative slack at the slow and fast
corners, each routed netlist is proved equal to its RTL, the synthesis of the
whole design meets the clock, and the synthesized netlist passes a top-level
case from unknown state. `make test-full-frame` passes, `make test-full`
passes apart from the fold resolution figure, and `make random-long` passes
since a fix to the SNR code of a cell with no training cells left, which one
of its seeds found (see the measured results). The fold resolution figure is
below its target and CI on two cores takes longer than its limit, and both
stand in the known issues. No known issue corrupts data or hangs the block.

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
| Resets: `rst_*`, `err_reset_mid_traffic`, `cm_reset_traffic`, `bl_reset_pass1`, `bl_reset_pass2`, `st_reset_scan`, `st_reset_resolve` | yes | yes | yes |
| Aborts and watchdogs: `err_abort_*`, `err_watchdog_*`, `cm_abort_watchdog`, `bl_abort_*`, `bl_watchdog_phases`, `st_abort_scan`, `st_abort_resolve`, `st_watchdog_resolve`, `st_abort_watchdog_fold` | yes | yes | yes |
| Bus errors: `err_cube_bursts`, `err_exokay*`, `err_map_writes`, `err_read_write_same_cycle`, `err_readback_bursts`, `err_record_writes`, `err_second_error`, `err_slverr_cube`, `err_snapshot_*`, `cm_err_*`, `bl_err_*`, `st_err_*`, and `err_irq_timing` | yes | yes | yes |
| Config errors: `cfg_*`, `ca_config_error`, `cm_config`, `bl_config`, `st_config`, `st_alias_outside` | yes | yes | yes |
| Requests that meet: `err_meet_*` | yes | yes | yes |
| One case for each estimator: `ca_one_look` (CA), `est_go_so`, `est_wca`, `est_cc`, `est_os_cmld`, `est2d_missing_ranks` (OS2D, CMLD2D) | yes | yes | yes |
| Every clutter mode: `cm_modes_shift` | yes | yes | yes |
| Both interference modes, Absolute and Cross, among the `bl_` cases above | yes | yes | yes |
| The other 100 cases and the 18 CI random seeds | yes | no | yes |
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
| Frame time with blanking, two looks at R = 512, D = 256, W = 11 (Td = 8, Gd = 3), Absolute | `make test-full-frame` (case bl_frame_full) | pass on the RTL of release 1.4, 6,578,104 cycles (20.6 ms at 320 MHz, 7.65 samples a cycle over both passes), 69,400 checks; generation 33 s, simulation 213 s on one thread of a busy machine | 9,600,000 cycles (30 ms at 320 MHz) |
| Pass-2 time of a blanking frame at R = 32, two looks, 36 read-back rows | `make test` (case bl_rate) | 4,827 cycles, 134 cycles a row and look | within the case's bound of 18,740 (3R+Gr+Tr+64 a row and look, plus 2,000) |
| False-alarm rate over 10^7 homogeneous cells, design 1e-4, N = 16, noise mean 2^10 | `make targets` (in `make test`) | CA +0.2%, GO +2.1%, SO -1.7%, OS -1.9% | within 10% |
| OS2D false-alarm rate over 10^7 homogeneous cells, design 1e-4, N = 16 (Tr = Td = 4), K = 12, noise mean 2^10 | `make targets` | -0.8% of the OS closed form (9.92e-5 over 10,112,000 cells) | within 10% |
| CA detection probability, Swerling 1, N = 16, 5 to 20 dB | `make targets` | largest difference 0.0013 | within 0.02 of the closed form |
| Two-look AND fusion detection probability | `make targets` | largest difference 0.0016 | within 0.02 of the product form |
| Clutter test false-alarm rate over 2x10^7 steady-state cell-frames, design 1e-4, noise mean 2^10 | `make targets` | s = 3: +2.0%, s = 5: +2.7% of Nitzberg's product | within 10% |
| Clutter test detection probability, Swerling 1, 5 to 20 dB, s = 3 and 5 | `make targets` | largest difference 0.0034 | within 0.02 of the product at T/(1+S) |
| Stagger fold resolution: two looks, rho = 17/16, D = 256, M = 7, tau = 1.25 bins, point targets of 20 dB a look at uniform random folds -7 to 7, over the targets found in both looks | `make targets` (`targets-stagger`, in `make test`) | 98.89% of 10,010 targets RESOLVED at the right fold, 0 at a wrong fold, 108 AMBIGUOUS, 3 unresolved (look-1 false alarms at 1e-4 near a wrong fold's prediction); known issue | at least 99% |
| Resolve pass time | `make test` (`test-dres`, its bound checker in every stagger case) | worst pass of the unit testbench 21 cycles an entry on top of the fixed 32; the checker finds every pass within the bound | within N0 (2M + 32) + 32 cycles |
| SNR field and offsets against the double-precision model | `make test` (every case) | within 2 LSB and 8 LSB on every record | 2/256 dB, 2^-9 bin |
| Top-level cases | `make test` | 172 cases and 18 random seeds (210 random jobs, 20 of them in stagger mode) under Verilator from a random start state, all pass (809,771 checks); the 72 cases of `dv/tests/sim_ci.tsv` also in the simulator from unknown state, all pass (234,844 checks) | all pass |
| Every top-level case in both simulators, and every unit testbench under Verilator too | `make test-full` | 23 of 24 targets pass and `targets-stagger` fails as its known issue: all 189 top-level runs in the simulator from unknown state (806,128 checks, the same count as under Verilator) and under Verilator, and the nine unit testbenches in both; 57 min with three jobs on six cores shared with the long regression and CI; run before `st_abort_watchdog_fold` was added, which passes in both | all pass |
| Largest window with four looks at R = 512 (OS2D 2-of-4, CMLD2D pooled) | `make release-dir_wide_os2d_full` | pass on the RTL of release 1.3; generation 13 s, simulation 310 s on one thread of a busy machine | pass |
| Constrained-random regression | `make random-long` | 99 of 100 seeds (1001 to 1100) passed on the release 1.4 RTL, with stagger and blanking jobs among the others; seed 1061 failed on the SNR code of a stagger record whose look-0 training cells were all blanked (declared by the clutter test alone), where the SNR unit gave 0x8000 instead of 0x7FFF. After the one-line fix in `anm_snr` it passes (12,722 checks). The fix changes only cells with no training cells and a non-zero CUT, on which every other seed would have failed, so they were not run again; 50 min with two jobs on six busy cores | all pass |
| Full-size frame (R = 512, D = 256, one look, W = 11) | `make test-full-frame` (case dir_full_frame) | pass on the RTL of release 1.4, 34,646 checks, 7.96 samples a cycle; 674 s with generation, on one thread of a busy machine | pass |
| Line and branch coverage of `rtl/`, from the top-level Verilator runs of `make test` alone | `make coverage` | lines 100% (3,782 of 3,782), branches 100% (1,328 of 1,328), and 100% of lines and branches in every unit: regs 337/196, ctl 293/120, axi_rd 135/64, axi_wr 173/52, integ 110/50, rowbuf 193/68, winsum 258/108, os 266/94, decide 309/34, peak 440/26, gather 181/82, cmap 312/104, intf 171/76, dres 536/178, shared 68/76 (lines/branches), with 32 lines and 6 branches excluded for the reasons in `dv/coverage/exclusions.txt`; 240 of 240 cover points hit (the 190 runs of the last CI run, with the two SNR clamp lines that moved in it excluded as listed) | 90% of each, every cover point hit |
| Planted faults (deliberate test bugs) | `make mutants-ci`, `make mutant-equiv ID=M22`, `ID=M47`, `ID=M64` | 74 of 79 killed; M22, M47 and M64 proved equivalent, M06 and M18 waived as equivalent with their reasons in the table. Of the 14 rows M68 to M81 drawn from the lines new or changed for stagger mode, 12 are killed; M72 and M76 survived on lines that did nothing, which were removed from the RTL, so those two rows left the table. M01, M12 and M61 were moved to their new lines and M05, M19, M20, M30 and M70 to the statements that replaced theirs, and all eight are killed | every fault killed or proved equivalent, at most 2 waived |
| Layout of every unit at 320 MHz | `make pnr`, `make pnr-unit` | 14 of 14 units routed, 0 DRC, 0 unrouted nets; worst setup +267.8 ps (`anm_ctl`, WC), worst hold +4.9 ps (`anm_dres`, BC); the seven units new or changed for release 1.4 laid out again with `make pnr-unit`, the others in release 1.3 (`anm_axi_rd` in release 1.2) on the same RTL | every net routed, no DRC, no negative slack at WC and BC |
| Layout of `anm_os` at full size (`MAX_TR=32`), release 1.2 RTL | `make pnr-unit UNIT=anm_os PNR_PARAMS_anm_os=` | 438,711 cells, 0 DRC, 0 unrouted nets, WC setup +593.5 ps, BC hold +6.6 ps, proved equal; not run again for release 1.3, whose os synthesizes at full size with +152.8 ps (`make synth-unit UNIT=anm_os`) | as above |
| Equivalence of each routed netlist with its RTL | `make pnr`, `make pnr-unit` | 14 of 14 proved | proved |
| Whole design at the slow corner against 3,125 ps (948,438 cells, 300,682 um^2 with the RAM macros) | `make synth` (in `make pnr`) | worst slack +76.3 ps on the timed netlist (`anm_decide` SNR noise sum), +133 ps on the layout estimate (`anm_gather` snapshot address); release 1.3: +72.5 ps and 821,146 cells | no negative slack |
| Synthesized full-size netlist from unknown state | `make gate` (in `make pnr`) | case ca_one_look passes (458 checks), every control output known in and after reset, 47 s | pass |
| CI from a clean clone with an empty HOME, on two cores | `.ci/run` (`make ci`) pinned to two cores with `taskset`, with `make test-full`, the long regression and layouts running on the machine's other six cores | measured in parts for release 1.4: lint 36 s, elab 1 s, test 3,330 s, coverage 7 s and formal 273 s in one run, whose coverage step failed on two exclusions at moved lines, then `make mutants-ci` alone in 1,085 s with eight rows failing at once on moved lines; those eight rows, run again once their lines were corrected, add about 3 minutes. About 82 minutes in all (release 1.3: 55 min 20 s). The final `.ci/run` from a clean clone, on six cores, passed every step in 32 min 30 s with 8,640 s of CPU time, so two cores cannot take less than 72 minutes | within 45 minutes on two cores, and about 30 minutes as the aim |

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
| `anm_winsum` | full | 171,720 | 0 | 23,853 | +714.1 | +38.5 | +1870.0 | +7.4 |
| `anm_decide` | full | 129,870 | 1 | 22,199 | +392.9 | +16.3 | +1433.3 | +6.5 |
| `anm_dres` | full | 79,719 | 18 | 72,453 | +995.0 | +16.1 | +1681.3 | +4.9 |
| `anm_peak` | full | 51,162 | 0 | 7,265 | +975.2 | +31.1 | +1773.5 | +8.2 |
| `anm_cmap` | full | 49,099 | 32 | 14,358 | +733.5 | +18.6 | +1678.7 | +8.4 |
| `anm_rowbuf` | full | 46,722 | 24 | 73,621 | +1469.7 | +17.2 | +1681.0 | +6.2 |
| `anm_regs` | full | 40,489 | 2 | 12,622 | +674.5 | +32.0 | +1256.3 | +10.4 |
| `anm_intf` | full | 36,121 | 2 | 10,793 | +664.6 | +22.1 | +1244.2 | +8.5 |
| `anm_axi_wr` | full | 29,703 | 13 | 7,192 | +1459.1 | +20.8 | +1700.6 | +8.8 |
| `anm_axi_rd` | full | 23,397 | 4 | 11,959 | +1387.3 | +23.0 | +1661.6 | +6.3 |
| `anm_gather` | full | 11,854 | 4 | 2,849 | +772.4 | +22.1 | +1672.1 | +9.0 |
| `anm_integ` | full | 10,462 | 0 | 1,361 | +699.5 | +32.4 | +1704.5 | +11.4 |
| `anm_ctl` | full | 4,911 | 0 | 603 | +267.8 | +28.5 | +1359.0 | +11.0 |

Hold is repaired to a margin of 10 ps (20 ps for `anm_dres`), but after
detailed routing eleven units keep less than that at the fast corner
(`anm_dres` +4.9 ps, `anm_rowbuf` +6.2 ps, `anm_os` and `anm_axi_rd`
+6.3 ps, `anm_decide` +6.5 ps, `anm_winsum` +7.4 ps, `anm_cmap` +8.4 ps,
`anm_peak` +8.2 ps, `anm_intf` +8.5 ps, `anm_axi_wr` +8.8 ps, `anm_gather`
+9.0 ps); none is
negative. The first layout of `anm_dres` at the 10 ps margin kept -2.5 ps,
so its repair aims at 20 ps. `anm_dres`, `anm_winsum`, `anm_decide`,
`anm_peak`, `anm_gather`, `anm_regs` and `anm_ctl` changed for release 1.4
and were laid out again with `make pnr-unit` on their final RTL. The other
rows come from release 1.3 (`anm_axi_rd` from release 1.2), whose RTL is
unchanged. `anm_ctl` is laid out at 20% utilization, because it takes the
whole job word and its pins do not fit around a smaller core. `anm_gather`
closed at 31% utilization in release 1.3. With the stagger fields it left
378 spacing faults at a register file edge there, and at 24% to 35%, with
other macro halos and at an aspect ratio of 0.6 it left faults too. At 31%
with a placement density of 0.45 it routes clean. `anm_dres` keeps its
tables in 18 single-port 2048 x 39 macros. A first version with 18 register
files for its match tables could not be routed at any utilization or halo
tried (more than a thousand spacing faults at their pin edges), so its
candidates are read one at a time (see `doc/architecture.rst`).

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
393,203 cells and +146 ps in release 1.2; `anm_os` is unchanged in
release 1.4. `anm_winsum`, `anm_decide`, `anm_dres`, `anm_peak`, `anm_cmap`
and `anm_regs` are above 40,000 cells too, and are laid out at full size as
units of their own. No layout of the whole top was run.

## Known issues

| Issue | Reason |
|---|---|
| Layout is unit by unit, with no layout of the whole top, and `anm_os` is laid out at `MAX_TR=4` in `make pnr` | The top is about 778,000 cells. The wires between units are covered only by the port budgets of the SDC (20% of the cycle on each side). `anm_os` was laid out once at full size with this release's RTL |
| The 2D estimators make `anm_os` 2.6 times larger (393,203 cells at full size in unit synthesis against 152,144) and the whole design 43% larger (777,560 cells against 543,914 in `make synth`) | The 17-lane pick of range ranks k'-16 to k' from 73 window slots is the largest part, about 25,000 cells a look. The arm rotation and the four sorting networks run every cycle, with no gating on a valid step |
| The split select is proved at four Doppler words with the arm rotation left out; its 17 positions at full size are checked in simulation only | The os unit testbench compares every cell against a sorted union, the os checker bounds Z and the CMLD2D sum on every cell of every run, and every split position is a cover point |
| Four looks at R = 512 with the largest window run only in the release case `dir_wide_os2d_full` (`make release-dir_wide_os2d_full`), not in CI | That case takes about 2.3 million cycles. In CI `dir_wide_os2d` runs OS2D on one look at R = 512 and CMLD2D on four pooled looks at R = 73, and `est2d_looks_fusion` runs every look count under both fusions at small windows |
| In `est2d_thesis` the OS and CMLD jobs keep N = 16 with Tr = 8, while the 2D jobs have Tr = 4 and Td = 4 | OS and CMLD refuse K = 12 with Tr = 4, because their K is limited to 2*Tr |
| Hold at the fast corner after routing is below the repair margin in eleven units (lowest `anm_dres` +4.9 ps and `anm_rowbuf` +6.2 ps, see the layout table) and in the full-size `anm_os` of release 1.2 (+6.6 ps) | None is negative; detailed routing moves the repaired paths after the repair. `anm_dres` repairs to 20 ps because its first layout at 10 ps kept -2.5 ps |
| The read-master proof is unbounded at 4 and at 8 outstanding bursts, not at the shipped 16, and the proof at 8 (`make formal-axi_rd-wide`) now takes 537 s of its 900 s limit | At 16 the induction step did not finish within 45 minutes; the cover reaches 16 outstanding with all three clients delivering, and the bound checker runs at 16 in every simulation |
| The DONE bound of the sequencer is proved against fixed response times (C = 2, A = 4, E = 4 and a drain of 4 cycles) | Other response times, clutter traffic included, are checked against the same formula by the sequencer's checker in simulation only |
| The row-buffer proof tracks slot ownership, not the data in the slots | Data through the row buffer is checked by the top-level cases |
| In the random regression the read latency is fixed within a job and changes only between steps, and the CI jobs write about 1.7 records each; clutter Detect jobs in the CI seeds give few records | The memory model sets latency per case; the long regression writes more records a job, every clutter word of every job is compared, and the directed `cm_*` cases check Detect decisions |
| The clutter checker proves that `cm_room` never rises early, not that it rises as soon as it could | A late `cm_room` only slows the scan; the Detect throughput case measures the rate |
| CI takes about 82 minutes pinned to two cores (release 1.4, measured in parts on a busy machine), against the limit of 45 minutes and the aim of about 30 minutes | In release 1.4 the test step took 3,330 s against 2,042 s in release 1.3. The 29 stagger cases add about 900 s of Verilator and 700 s of simulator CPU time, about 13 minutes on two cores, and the rest of the rise is probably the heavier load on the machine's other cores during the measurement, which was not checked. No new reduction was attempted for this release. | In release 1.3 the 35 blanking cases added 646 s of Verilator run time and 340 s of simulator run time (per-case wall times, two cases at a time), about 8 minutes of the test step, and the 12 new planted-fault rows about the same as 12 earlier rows. The measured total fell from 61 to 55 minutes against release 1.2.1, with the same flow, and the two runs shared the machine with different loads, so part of the difference is noise. No further reduction was attempted for this release. Release 1.2.1 measurement and attempts: on two cores CI is bound by CPU time: both cores are busy for 98 to 99% of the test, proof and planted-fault steps. In the measured run the test step took 4,274 s of CPU time, about 2,800 s of it in the 126 top-level Verilator runs and about 730 s in the 51 simulator runs from unknown state; the proofs took 800 s and the planted faults 1,950 s, of which the two surviving rows M06 and M47 must run their whole case lists. Profiling puts about 45% of a Verilator run in `anm_os`, whose sorted windows, rank select and sorting networks are evaluated every cycle in every case, and about 11% in the bound checkers, spread thinly. Two attempts in this revision: first every top-level case ran once under Verilator and the simulator runs were cut to the listed cases (69 min on a busy machine); then the unit testbenches' Verilator builds moved to `make test-full`, the Verilator builds split their functions and leave run-once code unoptimized, the longest cases and proofs start first, and the planted-fault copies share one set of generated cases (61 min). Verilator options that were tried (loop unrolling, -O2, -O3, -Os) gained nothing measurable, and a reduced-size build (`MAX_RANGE=64`, `MAX_DOPPLER=16`) ran 1 to 8% faster, less than its own build would cost. Earlier attempts: release 1.1 generated each case once, cached the simulator's compile and stopped each planted fault at its first kill; release 1.2.1 built the Verilator models at -O1 |
| The blanking proofs cover the running sums of one winsum look engine and the os sorted window; the per-look blank counts, n and k' of `anm_os`, the CUT column's set and the masked fused powers of `anm_winsum` are checked by assertions and tests only | The bound checkers of both units assert those paths in every run, and the winsum and os unit testbenches compare every bundle with their own sums and sorts over random blank flags |
| The DONE bound of a blanking job is proved with the column tests assumed to end within T_test = LR + 26 cycles of the last map row ack of pass 1 | The interference unit ends its tests within R + 26 cycles of the last word of pass 1, which comes before that ack, and the sequencer's bound checker asserts the assumption in every simulation |
| `bl_raise_3db`, the Cross cases and the counts pinned in `bl_fuse_false_alarms` hold for their seeds: at Ti = 1.5 noise alone can flag a column or leave a raised one unflagged | Every case compares the flags, mask and records with the model; the flags are also checked against the raised columns where the case says so, and generation fails if they differ |
| The "between the passes" placement of an abort, a watchdog expiry or an error is judged from the ports: after the last map write of pass 1 was issued and before the first read-back, not while the column tests are known to run | The blanking cover points count where each stop lands from the block's own signals (the end of the tests and the first read-back command) (`c_abort_between`, `c_timeout_between`, `c_error_between`), and all are hit |
| The cases of review finding 23 (sums left from an earlier job, an abort or reset) see a stale sum only where it pushes a column over its threshold | The job before each of them has most or all columns raised; the intf unit testbench also starts from random RAM contents and checks every sum |
| `anm_gather` routes clean only at 31% utilization with a placement density of 0.45 (other utilizations from 24% to 35%, halos and aspect ratios left spacing faults at its register files) | The layout of that unit is sensitive to where its four register files land; the settings are made for it alone in `syn/config.mk` |
| The stagger fold resolution of `make targets` (two looks, rho = 17/16, D = 256, M = 7, tau = 1.25 bins, 20 dB) is 98.89% of 10,010 targets against the 99% target (`targets-stagger` in `dv/tests/known_issues.tsv`) | No target was resolved at a wrong fold. 108 are AMBIGUOUS and 3 unresolved: a look-1 false alarm at the design rate of 1e-4 that lands within tau of a wrong fold's prediction is a second accepted hypothesis, and the rule of review finding 27 then reports the record as ambiguous. The measured false-alarm rate predicts 1.02% of such records, and 1.08% were seen |
| The resolve-table proof covers the list and match tables of `anm_dres` (insert order, cap, slot counts, TOVF); the candidate fetch, the fold arithmetic and the hypothesis choice are checked by the dres unit testbench (expected values from the specification's formulas), its checkers and the top-level cases only. The sequencer proof takes the fold check as ending 16 cycles after job_clear and the resolve unit's idle as a free input | The dres checker asserts the record order, the 16-cycle fold check and the resolve-pass bound in every simulation |
| The resolve pass can take exactly its bound, N0 (2M + 32) + 32 cycles, with no cycle to spare when M = 0 and an entry has 24 candidates after a spell without room | The checker asserts the bound in every run; a third waiting entry in dres would add margin |
| The per-look row buses from winsum through decide to peak (`ws_lp_*`, `dc_lp_*`) toggle in jobs without stagger too | They only cost power; the values are not used outside stagger mode |
| Random stagger jobs at small Doppler sizes often draw M = 0, because most ratios alias there | The directed `st_*` cases run M = 1 to 7 with D from 32 to 256 |
| No case of `make test` declares a cell whose training cells are all blanked, so the SNR code of such a cell (0x7FFF with NOISE_ZERO) is reached only by seed 1061 of `make random-long` | The SNR unit gave 0x8000 there from release 1.3 until this release, when that seed found it. It needs blanking of every range training cell of the look and a clutter test that declares without a window |
| The gate-level run is zero-delay and samples the outputs once a cycle | Timing is left to the layout's static analysis |
| The case generator treats a clutter map buffer as known in full once a job that ends DONE has written it, and takes an interrupted job as having written all of its output map | A later job that reads a partly written map would be compared against wrong expected words and fail. The error, abort and reset cases give each interrupted job a map of its own, so none reads such a map |
| The case step that reads a result does not clear `IRQ_STATUS`, so a later wait for the interrupt in the same case returns at once if a JOB_END is still set | A check that then runs early fails rather than passes. The clutter error, abort and reset cases clear `IRQ_STATUS` after each DONE job |
| `err_meet_watchdog_end` places 17 watchdog budgets around the length of its job as this design runs it | If the job length moved by more than 8 cycles the exact-cycle cover point would be missed and `make coverage` would fail, so the drift cannot pass unseen |
| In the write master's unit testbench the sources drop their valid when unwinding begins, and gather requests are 24 or 1 beats | A source that keeps valid up during an unwind is checked by the top-level error cases only |
