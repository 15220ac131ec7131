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

A companion block, `anm_angle`, turns the records and snapshots that a CFAR
job leaves in memory into azimuth and elevation. It is a second top with its
own APB4 slave, AXI4 master and interrupt, and shares nothing with `anm_cfar`
but memory. For each record it takes the looks the record may use, removes
the phase that a moving target picks up between transmit slots, calibrates
the 192 channels, places them on an azimuth by elevation grid of up to
128 x 8, takes a fixed-point 2D FFT and writes a 32-byte angle record with the
two strongest peaks.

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

The angle block:

- Same clock, reset and port rules as `anm_cfar`, a four-deep job queue and
  result queue, and two table banks (channel positions, transmit slots,
  enables and a Q1.15 coefficient a look and channel), so the next frame's
  tables load while a job runs on the other bank. A write to a bank in use is
  refused.
- The looks of each record that are in the job's mask and not blanked, and
  only look 0 for a stagger record that was not resolved. A record with no
  look left gets an empty angle record.
- Doppler compensation per record and look from the record's Doppler index,
  offset and fold, with phasors from a generated quarter-wave table; exact
  24-bit grid sums where channels share a position.
- A radix-2 2D FFT with 25-bit parts and a stated rounding of every twiddle
  product, at two samples a cycle with the passes of consecutive looks
  overlapped: 555 cycles for a 128 x 8 look.
- Power summed exactly over the looks, the largest bin and the largest other
  local maximum within a threshold (both axes wrap), parabolic offsets in
  azimuth and elevation and power in Q8.8 dB.
- The read and write masters, the parabolic divider and the log2 table of
  `anm_cfar`, reused by parameter, and one APB front end (`anm_apb_front`)
  that both register files use for the access rules, the control registers,
  the queue pointers, the result queue, the interrupt and the error capture.

The interface specification is `doc/interface.rst`, the design is explained in
`doc/architecture.rst`, and `doc/design_review.rst` keeps the review findings
with the tests that cover them. Software includes `sw/anm_cfar_regs.h`. The
angle block has its own specification, `doc/angle_interface.rst`, design page,
`doc/angle_architecture.rst`, and register header, `sw/anm_angle_regs.h`.

## Release 2.0.2

This revision is release 2.0.2. It adds no feature. The datapaths that a job
does not read now hold still: the first registers of such a path load only on
the steps of a job that uses it, so the logic behind them sees constant inputs
and does not switch. Each enable is a bit that the unit registers from the job
word at `job_clear`, or the valid of the step, and none comes from a result of
the path. No clock is gated. Results, latencies, rates and the
specification's cycle bounds are unchanged, and a held window starts the next
job that reads it as it would after a reset. `doc/architecture.rst` describes
the design (Holding unused datapaths).

| Unit | Held path | Loads only in |
|---|---|---|
| `anm_os` | Range side of each look: lead registers, blank history, stage 3 and 4 registers, the window step and the select's input | Steps of OS, CMLD, OS2D and CMLD2D jobs, looks below L |
| `anm_os` | Doppler side of each look: the column and arm-mask registers ahead of the arm rotation, and so the rotation, the sorting network, lanes 1 to 16 of the split select and its tests against Doppler words | Steps of OS2D and CMLD2D jobs with Td above 0, looks below L |
| `anm_winsum` | Censor compares, and with them the censored sums and counts | CC jobs |
| `anm_winsum` | Per-look row buses `ws_lp_*` (cleared at `job_clear`) and the words written into their delay | Stagger jobs |
| `anm_decide` | Operands of the GO and SO cross products, the WCA halves, the CC sums and the os fields | Valid cells of jobs whose estimator reads them, looks below L |
| `anm_decide` | Halves after the CA sum | GO and SO jobs |
| `anm_decide` | Pooled pair sums and the pooled threshold read | Pooled jobs |
| `anm_cmap` | Cell operands of the update (cleared at `job_clear`) | Jobs that read or initialize the clutter map |
| `anm_cmap` | The clutter tests' copies of the CUTs and map words, zero otherwise | Detect and Alone jobs |
| `anm_intf` | Column test sums and pair minima | Columns under test |
| `anm_intf` | Floor Nf*D, zero otherwise | Absolute jobs |
| `anm_intf` | Z of each look, zero otherwise | Looks below L |
| `anm_dres` | r x rho products and fold predictions of each look | Looks below L |
| `anm_gather` | Matched-cell fields of the record | Stagger jobs |

`anm_rowbuf` needed no change, because looks at or above L already reach its
scan outputs as zero. Its checker now asserts this. A few paths still switch
in jobs that do not read them:

| Unit | Path | Reason |
|---|---|---|
| `anm_peak` | Lane decision history | An enable added 2,887 cells and took the unit's slack from +489.8 ps to +129.8 ps in unit synthesis, for a narrow register |
| `anm_winsum` | OR gates in front of the censor compares, and the multiplexers in front of `ws_lp_*` | Their data inputs are the words that feed the fused powers in every job. The compares and buses behind them hold |
| `anm_decide` | `dc_lp` delay | Its input is constant outside stagger jobs, because `ws_lp_*` hold |
| `anm_decide` | Per-look tests in pooled jobs | Their flags go into the record's look mask |
| `anm_decide` | SNR and CA sums, clutter gating bits | Read in every job, or narrow |
| `anm_cmap` | Pooled clutter test in Detect and Alone jobs that are not pooled | Its flag is an output of the unit in every job with clutter tests |
| `anm_cmap` | Tag bits | Narrow |
| `anm_intf` | Column-sum lane adders of looks that a map word does not write | Each read-modify-write adds across the whole RAM word |
| `anm_dres` | Multipliers of looks at or above L | Their row input is shared with the looks in use. Their product registers hold |
| `anm_os` | k' table write | Once a job, not once a step |

Each held path has a concurrent assertion in its unit's bound checker that its
first registers stay stable, or at zero, while the job does not use it. Like
the other checkers, they run in every simulation, under Verilator and in the
simulator alike. `make hold-faults` runs the 25 rows of `dv/mutants/holds.tsv`
(deliberate test bugs, listed in `doc/verification_plan.rst`). Each row
removes one enable in a copy of the RTL and passes when its test passes on the
tree and fails on the copy with the row's assertion message. Four top-level
cases (`iso_estimator_walk`, `iso_mode_walk`, `iso_stagger_walk` and
`iso_abort_os2d`) walk the estimators, look counts, clutter and interference
modes, stagger mode and aborts from job to job, so that a held path that
starts the next job from the wrong state changes a decision, a record, a mask
or the clutter map. They also pass on the release 2.0.1 RTL, so the
assertions, not these cases, check the holds themselves.

The table gives unit synthesis (`make synth-unit UNIT=...`, slow corner,
3,125 ps) of both releases, with the release 2.0.1 RTL synthesized again for
this comparison, and `make synth` of the whole CFAR block.

| Unit | Cells, 2.0.1 | Slack, 2.0.1 | Cells, 2.0.2 | Slack, 2.0.2 |
|---|---|---|---|---|
| `anm_os` (full size, `MAX_TR=32`) | 392,806 | +281.8 ps | 394,335 | +319.0 ps |
| `anm_winsum` | 139,943 | +151.2 ps | 143,244 | +150.3 ps |
| `anm_decide` | 108,375 | +69.8 ps | 111,727 | +175.9 ps |
| `anm_dres` | 73,612 | +172.2 ps | 74,023 | +191.0 ps |
| `anm_cmap` | 37,858 | +176.9 ps | 38,817 | +295.2 ps |
| `anm_intf` | 31,757 | +388.6 ps | 31,650 | +312.1 ps |
| `anm_gather` | 9,336 | +260.3 ps | 9,317 | +408.3 ps |
| `anm_cfar` (`make synth`) | 947,517 | +25.4 ps | 959,038 | +76.3 ps |

Most units grow slightly with the added registers, while `anm_intf` and
`anm_gather` come out a little smaller. The worst path of `anm_intf` is now the
floor's shift and add (`floor_bits_reg` to `floor_reg`), whose load the hold
changed. `anm_peak` and `anm_rowbuf` did not change.

The register files' unit testbenches and bound checkers now take the queue
depth and the widths of the queue counts from the defines, as the RTL does.
The STATUS fields of `anm_regs` are 3 bits wide, so a depth above four is not
supported, and its checker asserts that the counts fit.

Release 2.0.1 took every unit of both blocks through `make pnr` clean. The
calibration, transform and peak units of the angle block, which left router
spacing faults at the pin edges of their register files in release 2.0, route
with their macros placed by a script of our own (`syn/macro_columns.tcl`),
which stacks the register files in columns with every pin edge facing a 20 um
channel of standard cells and puts each pin halfway between two M5 tracks. No
memory changed. The two register files now share one APB front end,
`anm_apb_front`, which holds the access rules, the control registers, the job
queue pointers, the result queue, the interrupt and the error capture, so each
register file keeps only its own map, job words and tables. Neither register
map nor any behaviour at the ports changed: one-off equivalence checks with
Yosys, which are not part of the project's targets, showed both register files
equal to release 2.0 from any state in which their matched registers agree,
and every case of both blocks passes as before.

Release 2.0 added the angle block, `anm_angle`, a second top beside the CFAR
block, with its own specification, register header, reference model,
testbenches, proofs and planted faults. A scene can run through both blocks
in one testbench (`tb_anm_chain`), the CFAR block writing the records and
snapshots that the angle block then reads. Release 1.4 added Doppler
ambiguity resolution between looks with staggered chirp timing to release 1.3
(interference blanking), which followed release 1.2.1, release 1.2 (the
two-dimensional OS and CMLD estimators), release 1.1 (the clutter-map CFAR)
and release 1.0.

Every feature of both specifications is built and runs at the top level, and
CI runs lint, elaboration, the tests, coverage, the proofs and the whole
planted-fault table for both blocks. For this release `make pnr` ran once on
the final tree and laid out all 19 units, then ran `make synth`,
`make synth-angle`, `make gate` and `make gate-angle`, and `anm_os` was laid
out at full size as well. `make test-full`, `make test-full-frame`,
`make random-long`, `make test-angle-top-all` and `make hold-faults` ran on
the final RTL (see the measured results). `make random-angle-long`,
`make test-angle-throughput-full` and `make targets-angle-full` were not run
again, because no RTL of the angle block changed. The release case
`dir_wide_os2d_full` ran too. The planted-fault rows kept their lines,
some of which moved, and no row was left without its line. The fold
resolution figure of release 1.4 stays below its target, and CI on two cores
takes longer than the aim of 45 minutes, though within its limit, and both
stand in the known issues. No known issue corrupts data or hangs either
block.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | Verilog-2005 RTL, `anm_defs.vh` and `anm_angle_defs.vh`, the file lists `anm_cfar.f` and `anm_angle.f`, and bound SystemVerilog checkers in `rtl/checkers/` (`checkers.f` and `angle_checkers.f`), among them the cover points |
| `dv/` | Top-level testbenches of both blocks and the chained testbench (`tb/`), unit testbenches (`units/`), proofs (`formal/`), the Python reference models, scene and random case generators (`model/`), case files and seed lists (`tests/cases/`, the angle block's in `tests/cases/angle/` and the chained ones in `tests/cases/chain/`), known issues (`tests/known_issues.tsv`), coverage exclusions (`coverage/`), RAM macro models (`models/`) and planted-fault runs (`mutants/`) |
| `doc/` | Interface specifications and architecture pages of both blocks, design review and verification plan |
| `scripts/` | Generators of the constant tables (log2, quarter-wave and twiddle tables) |
| `syn/` | Timing constraints, the layout configuration and its hooks |
| `sw/` | C register headers of both blocks |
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
| `make test` | Unit testbenches in the simulator, model tests, target measurements, every top-level case of both blocks and the chained cases once under Verilator from a random start state with coverage on, and the cases of `dv/tests/sim_ci.tsv` (resets, aborts, watchdogs, errors, config errors, requests that meet, one case for each estimator and one for every clutter mode) also in the simulator from unknown state |
| `make test-full` | Release check: what `make test` runs, with every top-level case and CI random seed also in the simulator from unknown state, and every unit testbench also under Verilator |
| `make coverage` | Line, branch and cover-point figures of the Verilator runs, against 90% and every cover point hit |
| `make formal` | SymbiYosys proofs (sizes and times in `doc/architecture.rst`) |
| `make mutants-ci`, `make mutants`, `make mutant-equiv ID=...` | Planted-fault runs of `dv/mutants/mutants.tsv` (deliberate test bugs, each applied to a copy of the tree), and the equivalence proof of a surviving row |
| `make hold-faults` | Release check: each hold assertion against a copy of the RTL with its enable removed (`dv/mutants/holds.tsv`) |
| `make ci` | The six CI steps above, with the time of each |
| `make pnr`, `make pnr-unit UNIT=...` | Release checks: synthesis, layout at the WC and BC corners and equivalence of every unit (or one), then `make synth` and `make gate` |
| `make synth`, `make synth-units` | Synthesis of the whole design, or of each unit, at the slow corner |
| `make gate` | One top-level case on the synthesized full-size netlist from unknown state, with the reset checks |
| `make random-long` | The long constrained-random regression, run before a release |
| `make test-full-frame` | Two frames at the full size of the shipped build, one look without blanking and two looks with it, run before a release |
| `make formal-axi_rd-wide` | The read-master proof at eight outstanding bursts |
| `make coverage-angle` | The coverage figures of the angle block's runs alone (also run by `make coverage`) |
| `make pnr-angle` | Release check of the angle block: layout and equivalence of its units, then `make synth-angle` and `make gate-angle` |
| `make synth-angle`, `make gate-angle` | Synthesis of the whole angle block, and one angle case on its netlist from unknown state |
| `make test-angle-top-all` | Every angle case also in the simulator from unknown state (release) |
| `make test-angle-throughput-full` | The angle block's throughput over 4,096 records of one, two and four looks (release) |
| `make random-angle-long` | The long random regression of angle jobs (release) |
| `make targets-angle-full` | The accuracy figures of the angle model over 10,000 targets (release) |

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
| Aborts and watchdogs: `err_abort_*`, `err_watchdog_*`, `cm_abort_watchdog`, `bl_abort_*`, `bl_watchdog_phases`, `st_abort_scan`, `st_abort_resolve`, `st_watchdog_resolve`, `st_abort_watchdog_fold`, `iso_abort_os2d` | yes | yes | yes |
| Bus errors: `err_cube_bursts`, `err_exokay*`, `err_map_writes`, `err_read_write_same_cycle`, `err_readback_bursts`, `err_record_writes`, `err_second_error`, `err_slverr_cube`, `err_snapshot_*`, `cm_err_*`, `bl_err_*`, `st_err_*`, and `err_irq_timing` | yes | yes | yes |
| Config errors: `cfg_*`, `ca_config_error`, `cm_config`, `bl_config`, `st_config`, `st_alias_outside` | yes | yes | yes |
| Requests that meet: `err_meet_*` | yes | yes | yes |
| One case for each estimator: `ca_one_look` (CA), `est_go_so`, `est_wca`, `est_cc`, `est_os_cmld`, `est2d_missing_ranks` (OS2D, CMLD2D) | yes | yes | yes |
| Every clutter mode: `cm_modes_shift` | yes | yes | yes |
| Both interference modes, Absolute and Cross, among the `bl_` cases above | yes | yes | yes |
| A declared cell with every range training cell blanked: `bl_empty_window_cmap` | yes | yes | yes |
| The other 105 cases and the 18 CI random seeds | yes | no | yes |
| Angle block: the reset, abort, watchdog, bus-error, config-error and requests-meet cases of `dv/tests/angle_sim_ci.tsv` (18) | yes | yes | yes (`make test-angle-top-all`) |
| Angle block: the other 31 cases and 3 random seeds | yes | no | yes (`make test-angle-top-all`) |
| Chained cases (`dv/tests/cases/chain`, `tb_anm_chain`) | yes | no | no |
| Unit testbenches (`dv/units`, those of the angle block included) | no | yes, from reset and from a random start state | yes |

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
| Frame time with blanking, two looks at R = 512, D = 256, W = 11 (Td = 8, Gd = 3), Absolute | `make test-full-frame` (case bl_frame_full) | pass on the RTL of release 2.0.2, 6,578,104 cycles (20.6 ms at 320 MHz, 7.65 samples a cycle over both passes), 69,400 checks; generation 28 s, simulation 230 s on one thread of a busy machine | 9,600,000 cycles (30 ms at 320 MHz) |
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
| Top-level cases of the CFAR block | `make test` | 179 cases and 18 random seeds (210 random jobs, 20 of them in stagger mode) under Verilator from a random start state, all pass on the release 2.0.2 RTL; the 74 cases of `dv/tests/sim_ci.tsv` also in the simulator from unknown state, all pass | all pass |
| Every top-level case in both simulators, and every unit testbench under Verilator too | `make test-full` | 36 of 37 targets pass and `targets-stagger` fails as its known issue: all 197 top-level runs of the CFAR block (179 cases and 18 seeds) in the simulator from unknown state (852,546 checks) and under Verilator, the angle cases and chained cases as in `make test`, and the 13 unit testbenches of both blocks in both, on the release 2.0.2 RTL; 29 min with four jobs on six cores shared with other release runs | all pass |
| Largest window with four looks at R = 512 (OS2D 2-of-4, CMLD2D pooled) | `make release-dir_wide_os2d_full` | pass on the RTL of release 2.0.2; generation 8 s, simulation 160 s on one thread of a busy machine | pass |
| Constrained-random regression | `make random-long` | 100 of 100 seeds (1001 to 1100) pass on the release 2.0.2 RTL (1,393,655 checks), with stagger and blanking jobs among the others, in 36 minutes with three jobs on six cores shared with the layout runs; in release 1.4 seed 1061 found the SNR code of a cell with no training cells left, now covered by `bl_empty_window_cmap` and `st_empty_window_cmap` in `make test` | all pass |
| Full-size frame (R = 512, D = 256, one look, W = 11) | `make test-full-frame` (case dir_full_frame) | pass on the RTL of release 2.0.2, 34,646 checks, 7.96 samples a cycle; generation 16 s, simulation 172 s on one thread of a busy machine | pass |
| Line and branch coverage of `rtl/`, from the top-level Verilator runs of `make test` alone | `make coverage` | CFAR block, release 2.0.2 RTL: lines 100% (3,875 of 3,875), branches 100% (1,382 of 1,382), and 100% of lines and branches in every unit: regs 341/196, ctl 293/120, axi_rd 135/64, axi_wr 173/52, integ 110/50, rowbuf 193/68, winsum 269/112, os 294/112, decide 330/48, peak 442/26, gather 182/84, cmap 324/110, intf 179/82, dres 542/182, shared 68/76 (lines/branches), with the same 32 lines and 6 branches excluded as in release 2.0.1, for the reasons in `dv/coverage/exclusions.txt`; 243 of 243 cover points hit, among them the three hold points of os | 90% of each, every cover point hit |
| Line and branch coverage of the angle block, from its Verilator runs in `make test` | `make coverage` (`coverage-angle`) | lines 98.6% (2,315 of 2,349), branches 98.6% (718 of 728); regs 100%/100%, ctl 99.0%/100%, cal 97.8%/99.3%, fft 99.4%/100%, peak 99.3%/97.3%, axi_rd 91.1%/93.8%, shared 100%/91.7% (lines/branches), no exclusion; the write master is reported at 74.6%/65.4% and not held to the target (see the known issues); 29 of 29 cover points hit | 90% of each for every unit, every cover point hit |
| Planted faults (deliberate test bugs) | `make mutants-ci`, `make mutant-equiv ID=M22`, `ID=M47`, `ID=M64`, `ID=M88` | 89 of 95 killed on the release 2.0.2 RTL, with 32 rows moved to the new line numbers of their unchanged lines and none left without its line; M22, M47, M64 and M88 proved equivalent (M22 and M64, in the winsum unit, proved again on the release 2.0.2 RTL in 40 s and 320 s), M06 and M18 waived as equivalent with their reasons in the table. The 16 rows M82 to M97 are drawn from the angle block's units (8 control, 8 datapath): 15 are killed and M88 is proved equivalent. The proofs of M22, M47 and M64 were remade for this release so that each fails on a non-equivalent control change of its line: they flatten the design, keep the tap outputs they reason about, and read every file the unit now needs (the earlier M64 job no longer read the RAM wrapper of the winsum unit) | every fault killed or proved equivalent, at most 2 waived |
| Hold assertions against copies with the enable of each held path removed (deliberate test bugs) | `make hold-faults` | 25 of 25 rows caught on the release 2.0.2 RTL: each test passes on the tree and fails on its copy with the row's assertion message; 558 s with two jobs | every row caught |
| Layout of every unit at 320 MHz | `make pnr`, `make pnr-unit` | 19 of 19 units of both blocks routed, 0 DRC, 0 unrouted nets, in one run on the release 2.0.2 tree; worst setup +267.8 ps (`anm_ctl`, WC), worst hold +3.5 ps (`anm_dres`, BC). The first run on the 2.0.2 RTL routed 18 of 19, and `anm_gather` left 77 spacing faults until its register files were placed in columns (see Layout by unit) | every net routed, no DRC, no negative slack at WC and BC |
| Layout of `anm_os` at full size (`MAX_TR=32`), release 2.0.2 RTL | `make pnr-unit UNIT=anm_os PNR_PARAMS_anm_os=` | 442,932 cells, 60,031 um^2, 0 DRC, 0 unrouted nets, WC setup +651.2 ps and hold +34.5 ps, BC setup +1866.0 ps and hold +8.1 ps, proved equal, in 12.7 minutes on four cores; release 1.2: 438,711 cells, WC setup +593.5 ps | as above |
| Equivalence of each routed netlist with its RTL | `make pnr`, `make pnr-unit` | 19 of 19 proved on the release 2.0.2 tree | proved |
| Whole design at the slow corner against 3,125 ps (959,038 cells, 302,244 um^2 with the RAM macros) | `make synth` (in `make pnr`) | worst slack +76.3 ps on the timed netlist (`anm_decide` SNR noise sum), +21 ps on the layout estimate, on the release 2.0.2 RTL; release 2.0.1: +25.4 ps (`anm_winsum` lead-sum pipeline) and 947,517 cells. The same `anm_decide` laid out as a unit keeps +417.6 ps | no negative slack |
| Synthesized full-size netlist from unknown state | `make gate` (in `make pnr`) | case ca_one_look passes (458 checks) on the release 2.0.2 netlist, every control output known in and after reset, 39 s | pass |
| Angle block throughput, 4,096 records at 128 x 8 with four looks, 200 cycles of read latency, 10% random stalls on every channel, PUSH to interrupt | `make test-angle-throughput-full` | 9,110,934 cycles (28.5 ms at 320 MHz), 2,224.3 a record; two looks 4,556,184 and one look 2,278,828 cycles | 12,800,000 cycles (40 ms) for four looks |
| Angle block throughput, CI form: 256 records at 128 x 8 with four looks, same latency and stalls | `make test` (angle case throughput_ci) | 570,759 cycles on the RTL before the timing fixes, whose transform rate is unchanged | within 813,000 (12.8 million scaled to 256 records, plus 13,000 cycles for one record's pass through the pipeline) |
| Angle transform, cycles a look at full rate | `make test` (`test-angle_fft`) | 128 x 8: 555 (the unit testbench fails above 600), 16 x 1: 18 | two samples a cycle |
| Angle accuracy over random single targets against a double-precision FFT (peaks 2^16 to 2^22 a look, 0 to 30 dB a channel, one to four looks, half compensated) | `make targets` (`targets-angle`, 2,000 targets), `make targets-angle-full` (10,000) | peak bins: 1,984 and 9,943 compared, none differ (16 and 57 within the fixed-point bound, none of them moved); offsets worst 1.29 and 1.18 LSB of 2^-12 bin; DB worst 0.59 and 0.61 LSB | bins equal outside the bound, offsets within 2^-9 bin (8 LSB), DB within 2/256 dB |
| Angle block top-level cases | `make test` (`test-angle-top`) | 49 cases and 3 random seeds under Verilator from a random start state, all pass; the 18 cases of `dv/tests/angle_sim_ci.tsv` also in the simulator from unknown state, all pass | all pass |
| Chained cases through both blocks (plain, blanking, stagger, moving targets at several folds) | `make test` (`test-chain`) | 4 of 4 pass | all pass |
| Every angle case in the simulator too | `make test-angle-top-all` | all 49 cases and 3 seeds pass in the simulator from unknown state (77,070 checks) on the release 2.0.2 tree | all pass |
| Angle random regression | `make random-angle-long` | 40 of 40 seeds (101 to 140) pass under Verilator (127,592 checks) on the release 2.0.1 RTL | all pass |
| Angle block synthesis at the slow corner against 3,125 ps (199,795 cells, 46,118 um^2 with the RAM macros) | `make synth-angle` | worst slack +244.5 ps on the timed netlist (`anm_angle_cal` coefficient product), +240 ps by the layout estimate, on the release 2.0.1 RTL and again the same on the release 2.0.2 tree (in `make pnr`); release 2.0: +264.7 ps and +97 ps | no negative slack |
| Angle block netlist from unknown state | `make gate-angle` | case grid_32x2 passes (1,007 checks) on the release 2.0.2 tree, every control output known in and after reset, 6 s | pass |
| Angle block proofs | `make formal` (`formal-angle_grid`, `formal-angle_ctl`) | both unbounded by k-induction, all eight reach runs find their goal; about 40 s and 2 min of CPU | proved |
| Angle block planted faults (deliberate test bugs) | `make mutants-ci`, `make mutant-equiv ID=M88` | M82 to M97: 15 killed, M88 proved equivalent; about 220 s of CPU | every fault killed or proved equivalent |
| CI from a clean clone with an empty HOME, on two cores | `.ci/run` (`make ci`) pinned to two cores with `taskset` | release 2.0.2: every step passes in 66 min 27 s of wall time and 7,883 s of CPU time (198% of one core); lint 27 s wall and 45 s CPU, elab 1 s and 1 s, test 2,680 s and 5,324 s, coverage 7 s and 7 s, formal 310 s and 617 s, mutants-ci 945 s and 1,872 s (89 of 95 planted faults killed, the rest proved equivalent or waived as before), the rest installing. The other six cores ran `make test-full` and the equivalence proofs of M22 and M64 for part of that time. Release 2.0.1 took 71 min 3 s and 8,395 s of CPU time the same way | within 100 minutes, and 45 minutes on two cores as the aim |

At 7.09 samples a cycle the default two-look frame of 50.3 million samples
takes 7.1 million cycles, 22 ms at 320 MHz, against the 30 ms budget.

### Layout by unit

`make pnr` lays out each unit of both blocks on its own, from the one
configuration `syn/config.mk` and the one SDC `syn/anm_cfar.sdc`, at 3,125 ps
with 20% of the cycle for each port on the far side. Slacks are in picoseconds
at the worst (WC) and best (BC) corners, areas in square microns with the RAM
macros, and cells are the routed cells without fill and tap cells. Every unit
of both blocks has 0 DRC violations and 0 unrouted nets, and its routed
netlist is proved equal to its RTL. All 19 units were laid out for release
2.0.2 in one `make pnr` run on its final tree, two units at a time on six
cores, whose layouts took 1,820 s. With the syntheses of both blocks and both
gate-level runs after them, the invocation took 1,968 s (32.8 minutes). The units that the holds did not
change gave the same figures as in release 2.0.1.

| Unit | Size | Cells | RAM macros | Area | WC setup | WC hold | BC setup | BC hold |
|---|---|---|---|---|---|---|---|---|
| `anm_os` | `MAX_TR=4` | 210,655 | 0 | 29,488 | +613.6 | +25.1 | +1936.3 | +7.3 |
| `anm_winsum` | full | 172,489 | 0 | 23,966 | +698.2 | +10.4 | +1716.7 | +8.1 |
| `anm_decide` | full | 131,096 | 1 | 22,542 | +417.6 | +21.6 | +1435.1 | +7.7 |
| `anm_dres` | full | 80,600 | 18 | 72,458 | +1046.4 | +20.1 | +1667.5 | +3.5 |
| `anm_peak` | full | 51,162 | 0 | 7,265 | +975.2 | +31.1 | +1773.5 | +8.2 |
| `anm_cmap` | full | 50,277 | 32 | 14,488 | +489.7 | +16.4 | +1688.6 | +5.8 |
| `anm_rowbuf` | full | 48,877 | 24 | 73,564 | +1421.4 | +10.5 | +1673.2 | +4.4 |
| `anm_regs` | full | 40,614 | 2 | 12,636 | +752.1 | +35.2 | +1294.9 | +13.7 |
| `anm_intf` | full | 36,471 | 2 | 10,836 | +566.8 | +9.0 | +1192.2 | +7.3 |
| `anm_axi_wr` | full | 30,092 | 13 | 7,234 | +1421.0 | +14.6 | +1709.9 | +7.9 |
| `anm_axi_rd` | full | 23,397 | 4 | 11,959 | +1387.3 | +23.0 | +1661.6 | +6.3 |
| `anm_gather` | full | 11,923 | 4 | 2,868 | +731.4 | +24.9 | +1637.3 | +9.8 |
| `anm_integ` | full | 10,448 | 0 | 1,363 | +688.1 | +32.0 | +1703.9 | +10.1 |
| `anm_ctl` | full | 4,911 | 0 | 603 | +267.8 | +28.5 | +1359.0 | +11.0 |

Hold is repaired to a margin of 10 ps (20 ps for `anm_dres`), but after
detailed routing eleven units of the CFAR block keep less than that at the
fast corner (`anm_dres` +3.5 ps, `anm_rowbuf` +4.4 ps, `anm_cmap` +5.8 ps,
`anm_axi_rd` +6.3 ps, `anm_os` and `anm_intf` +7.3 ps, `anm_decide` +7.7 ps,
`anm_axi_wr` +7.9 ps, `anm_winsum` +8.1 ps, `anm_peak` +8.2 ps, `anm_gather`
+9.8 ps), and `anm_intf` keeps +9.0 ps at the slow corner. None is negative. The first layout of `anm_dres` at the 10 ps
margin kept -2.5 ps, so its repair aims at 20 ps. `anm_ctl` is laid out at
20% utilization, because it takes the whole job word and its pins do not fit
around a smaller core. `anm_gather` closed at 31% utilization in release 1.3.
With the stagger fields it left 378 spacing faults at a register file edge
there, and at 24% to 35%, with other macro halos and at an aspect ratio of
0.6 it left faults too. At 31% with a placement density of 0.45 it routed
clean until the hold of its matched-cell fields in release 2.0.2, after which
the same settings left 77 faults at a register file edge and a density of
0.40 left one. With its four register files placed in columns by
`syn/macro_columns.tcl`, as in the angle units, it routes clean again. `anm_dres` keeps its tables in 18 single-port 2048 x 39 macros. A
first version with 18 register files for its match tables could not be
routed at any utilization or halo tried (more than a thousand spacing faults
at their pin edges), so its candidates are read one at a time (see
`doc/architecture.rst`).

The angle block is laid out unit by unit too (`make pnr-angle`), from its own
file list and the same configuration and SDC. Its whole top is 199,795 cells
after synthesis.

| Unit | Size | Cells | RAM macros | Area | WC setup | WC hold | BC setup | BC hold |
|---|---|---|---|---|---|---|---|---|
| `anm_angle_fft` | full | 79,341 | 16 | 16,320 | +1153.6 | +27.0 | +1582.8 | +5.3 |
| `anm_angle_peak` | full | 54,140 | 8 | 10,324 | +849.4 | +27.6 | +1708.6 | +8.6 |
| `anm_angle_regs` | full | 29,816 | 6 | 6,460 | +905.1 | +24.5 | +1381.9 | +11.1 |
| `anm_angle_cal` | full | 27,593 | 16 | 8,419 | +948.4 | +18.6 | +1671.9 | +9.0 |
| `anm_angle_ctl` | full | 3,927 | 0 | 479 | +1229.9 | +26.7 | +1629.5 | +10.7 |

The calibration, transform and peak units hold 16, 16 and 8 register files
of 128 x 64 bits (the grid buffers, the transpose buffers and the power
buffer). Each has all of its 210 signal pins on one 33.6 um edge on M4, and
in release 2.0 the macro placer put pairs of them pin edge to pin edge, where
the router could not reach every pin. Their macros are now placed by
`syn/macro_columns.tcl` in columns from the left of the core. Every macro is
turned so that its pins face left, and each column has a 20 um channel of
standard cells in front of its pin edge, so no two pin edges face each other.
Each macro is also moved right by less than one track, so that its pins lie
on M4 tracks and halfway between two M5 tracks. A first layout of
`anm_angle_fft` with the columns alone left 1,755 faults, almost all at the
one column whose pins lay within 4 nm of an M5 track: the router dropped vias
onto those pins, and their M4 enclosures came too close to the macro's rails
just inside the edge. The first layout of `anm_angle_cal` (at 28%) showed the
same at its one column placed that way (1,283 faults). With the pins aligned
between the tracks, all three units route with no fault. `anm_angle_peak`
had also routed clean before the alignment, since the pins of its two
columns lay 12 and 20 nm from the nearest M5 track. `anm_angle_cal` is laid out at 28% utilization, because a
square core at 40% holds three of these macros a column, and six columns do
not fit across it. The macro placement is set for these three units and
`anm_gather` alone, so no other unit is affected. No memory of the angle block changed.

`anm_os` is laid out at `MAX_TR=4` in `make pnr`. The Doppler sort and split
select of the 2D estimators do not shrink with `MAX_TR`, so the reduced unit
is 210,655 routed cells. At full size it was laid out again for release 2.0.2
with `make pnr-unit UNIT=anm_os PNR_PARAMS_anm_os=`: 442,932 cells,
60,031 um^2, WC setup +651.2 ps and hold +34.5 ps, BC setup +1866.0 ps and
hold +8.1 ps, 0 DRC, 0 unrouted nets, equivalence proved, in 12.7 minutes on
four cores. The last full-size layout before it, of release 1.2, had
438,711 cells and +593.5 ps of WC setup. Unit synthesis at full size
(`make synth-unit UNIT=anm_os`) gives 394,335 cells, 55,495 um^2 and
+319.0 ps of slack on the timed netlist (+376 ps by the layout estimate).
`anm_winsum`, `anm_decide`, `anm_dres`, `anm_peak`, `anm_cmap`,
`anm_regs` and the angle block's transform and peak units are above 40,000
cells too, and are laid out at full size as units of their own. No layout of
the whole top of either block was run.

## Known issues

| Issue | Reason |
|---|---|
| Layout is unit by unit, with no layout of the whole top, and `anm_os` is laid out at `MAX_TR=4` in `make pnr` | The top is about 959,000 cells after synthesis. The wires between units are covered only by the port budgets of the SDC (20% of the cycle on each side). `anm_os` was laid out once at full size with this release's RTL |
| The 2D estimators make `anm_os` 2.6 times larger (393,203 cells at full size in unit synthesis against 152,144, and 394,335 with the holds of release 2.0.2) and the whole design 43% larger (777,560 cells against 543,914 in `make synth`) | The 17-lane pick of range ranks k'-16 to k' from 73 window slots is the largest part, about 25,000 cells a look |
| The split select is proved at four Doppler words with the arm rotation left out; its 17 positions at full size are checked in simulation only | The os unit testbench compares every cell against a sorted union, the os checker bounds Z and the CMLD2D sum on every cell of every run, and every split position is a cover point |
| Four looks at R = 512 with the largest window run only in the release case `dir_wide_os2d_full` (`make release-dir_wide_os2d_full`), not in CI | That case takes about 2.3 million cycles. In CI `dir_wide_os2d` runs OS2D on one look at R = 512 and CMLD2D on four pooled looks at R = 73, and `est2d_looks_fusion` runs every look count under both fusions at small windows |
| In `est2d_thesis` the OS and CMLD jobs keep N = 16 with Tr = 8, while the 2D jobs have Tr = 4 and Td = 4 | OS and CMLD refuse K = 12 with Tr = 4, because their K is limited to 2*Tr |
| Hold at the fast corner after routing is below the repair margin in eleven units of the CFAR block and three of the angle block (lowest `anm_dres` +3.5 ps, `anm_rowbuf` +4.4 ps and `anm_angle_fft` +5.3 ps, see the layout tables), and at the slow corner in `anm_intf` (+9.0 ps) and in the full-size `anm_os` of release 1.2 (+6.6 ps) | None is negative; detailed routing moves the repaired paths after the repair. `anm_dres` repairs to 20 ps because its first layout at 10 ps kept -2.5 ps |
| The read-master proof is unbounded at 4 and at 8 outstanding bursts, not at the shipped 16, and the proof at 8 (`make formal-axi_rd-wide`) now takes 537 s of its 900 s limit | At 16 the induction step did not finish within 45 minutes; the cover reaches 16 outstanding with all three clients delivering, and the bound checker runs at 16 in every simulation |
| The DONE bound of the sequencer is proved against fixed response times (C = 2, A = 4, E = 4 and a drain of 4 cycles) | Other response times, clutter traffic included, are checked against the same formula by the sequencer's checker in simulation only |
| The row-buffer proof tracks slot ownership, not the data in the slots | Data through the row buffer is checked by the top-level cases |
| In the random regression the read latency is fixed within a job and changes only between steps, and the CI jobs write about 1.7 records each; clutter Detect jobs in the CI seeds give few records | The memory model sets latency per case; the long regression writes more records a job, every clutter word of every job is compared, and the directed `cm_*` cases check Detect decisions |
| The clutter checker proves that `cm_room` never rises early, not that it rises as soon as it could | A late `cm_room` only slows the scan; the Detect throughput case measures the rate |
| CI takes 66 minutes pinned to two cores (release 2.0.2, `.ci/run` from a clean clone with an empty HOME, with other cores of the machine busy), within the limit of 100 minutes but above the aim of 45 minutes | The test step is 68% of the CPU time: the 197 top-level Verilator runs of the CFAR block, its 74 simulator runs from unknown state and the Verilator build of its testbench, of which `anm_os` takes about 45% of a run's time. The angle block adds about 950 s of CPU time in all (its cases, chained cases, unit testbenches, two proofs and 16 planted-fault rows). Release 2.0.1 took 71 minutes and release 2.0 63 minutes the same way. Long runs stay out of CI: the full throughput, the long random regressions, every case in the simulator and the accuracy sweep over 10,000 targets run in release targets, each with a shorter form in CI that still measures its figure. No further reduction was attempted in this release. Earlier attempts: release 1.2.1 ran each case once under Verilator and cut the simulator runs to the listed cases, split the Verilator builds' functions, started the longest cases first and let the planted-fault copies share one set of generated cases; release 1.1 generated each case once, cached the simulator's compile and stopped each planted fault at its first kill; Verilator options (loop unrolling, -O2, -O3, -Os) and a reduced-size build gained nothing measurable |
| The blanking proofs cover the running sums of one winsum look engine and the os sorted window; the per-look blank counts, n and k' of `anm_os`, the CUT column's set and the masked fused powers of `anm_winsum` are checked by assertions and tests only | The bound checkers of both units assert those paths in every run, and the winsum and os unit testbenches compare every bundle with their own sums and sorts over random blank flags |
| The DONE bound of a blanking job is proved with the column tests assumed to end within T_test = LR + 26 cycles of the last map row ack of pass 1 | The interference unit ends its tests within R + 26 cycles of the last word of pass 1, which comes before that ack, and the sequencer's bound checker asserts the assumption in every simulation |
| `bl_raise_3db`, the Cross cases and the counts pinned in `bl_fuse_false_alarms` hold for their seeds: at Ti = 1.5 noise alone can flag a column or leave a raised one unflagged | Every case compares the flags, mask and records with the model; the flags are also checked against the raised columns where the case says so, and generation fails if they differ |
| The "between the passes" placement of an abort, a watchdog expiry or an error is judged from the ports: after the last map write of pass 1 was issued and before the first read-back, not while the column tests are known to run | The blanking cover points count where each stop lands from the block's own signals (the end of the tests and the first read-back command) (`c_abort_between`, `c_timeout_between`, `c_error_between`), and all are hit |
| The cases of review finding 23 (sums left from an earlier job, an abort or reset) see a stale sum only where it pushes a column over its threshold | The job before each of them has most or all columns raised; the intf unit testbench also starts from random RAM contents and checks every sum |
| `anm_gather` routes clean only with its register files placed in columns (`syn/macro_columns.tcl`) at 31% utilization and a placement density of 0.45. Without the columns, the release 2.0.2 unit left 77 spacing faults at those settings and 1 at a density of 0.40, and earlier releases left faults at other utilizations from 24% to 35% and at other halos and aspect ratios | The layout of that unit is sensitive to where its four register files land, and the settings are made for it alone in `syn/config.mk` |
| The stagger fold resolution of `make targets` (two looks, rho = 17/16, D = 256, M = 7, tau = 1.25 bins, 20 dB) is 98.89% of 10,010 targets against the 99% target (`targets-stagger` in `dv/tests/known_issues.tsv`) | No target was resolved at a wrong fold. 108 are AMBIGUOUS and 3 unresolved: a look-1 false alarm at the design rate of 1e-4 that lands within tau of a wrong fold's prediction is a second accepted hypothesis, and the rule of review finding 27 then reports the record as ambiguous. The measured false-alarm rate predicts 1.02% of such records, and 1.08% were seen |
| The resolve-table proof covers the list and match tables of `anm_dres` (insert order, cap, slot counts, TOVF); the candidate fetch, the fold arithmetic and the hypothesis choice are checked by the dres unit testbench (expected values from the specification's formulas), its checkers and the top-level cases only. The sequencer proof takes the fold check as ending 16 cycles after job_clear and the resolve unit's idle as a free input | The dres checker asserts the record order, the 16-cycle fold check and the resolve-pass bound in every simulation |
| The resolve pass can take exactly its bound, N0 (2M + 32) + 32 cycles, with no cycle to spare when M = 0 and an entry has 24 candidates after a spell without room | The checker asserts the bound in every run; a third waiting entry in dres would add margin |
| A few paths still switch in jobs that do not read them | The table under Release 2.0.2 lists them with their reasons |
| The holds of `anm_dres` are exercised by its unit testbench only | The top-level stagger cases write RHO = 0 for the looks a job does not use, so a product of such a look stays zero with or without its hold |
| Hold row H08 (decide's os fields) fails its copy only under Verilator from a random start state | Decide's os fields sit behind the os unit's own hold, so in a job that does not rank, their input does not move. The copy then shows a change only where the register and the os bundle start apart |
| The hold assertions of `anm_intf`, `anm_dres` and `anm_gather` take the job's mode, look count or stagger flag from the unit's own registers, not from the job word, and `anm_intf`'s Z assertion restates its RTL line | A wrong setting there would go unseen by these assertions, though not by the cases, which compare every record, map word and mask with the model |
| `anm_cmap`'s check of the looks beyond L and `anm_intf`'s check of the column sums outside blanking jobs have no hold row, and decide's check of the looks at or above L sees the zeros that winsum gives those looks rather than an enable of its own | Looks beyond L reach cmap as zeros and its cell registers clear at `job_clear`, and intf starts a read-modify-write only from its queue, which a job without blanking never fills, so neither has an enable that a copy could remove |
| Random stagger jobs at small Doppler sizes often draw M = 0, because most ratios alias there | The directed `st_*` cases run M = 1 to 7 with D from 32 to 256 |
| The angle block is laid out unit by unit, and the whole top (199,795 cells after synthesis) is not laid out | The wires between its units are covered only by the port budgets of the SDC, as for the CFAR block |
| The accuracy figures of the angle block (`targets-angle`) hold for a per-look peak magnitude of 2^14 or more; the targets draw peaks from 2^16 to 2^22 | Below that the rounding of the transform alone moves the dB field by more than 2 LSB (3.3 LSB at 2^13 to 2^14, 19 LSB below 2^12) and the offsets by up to 90 LSB below 2^12, against 1.2 and 5 LSB at 2^14 to 2^15 |
| The sequencer proof of the angle block (`formal-angle_ctl`) takes the units and the AXI peer at fixed response times (R = W = 2, T_look = T_rec = 3) and jobs of up to three records | Other latencies, grid sizes and record counts are checked against the same T_done formula by the sequencer's checker in every angle case, and `bound_128x8` and `count_1` meet it at 128 x 8 |
| The angle block's top declares its APB, AXI and interrupt ports in a port list of its own, which repeats the CFAR top's | Verilog-2005 has no interfaces, and each top is read on its own by its file list; the register files behind the two APB slaves share one front end, `anm_apb_front` |
| The angle block's write master is reported, not held to the coverage target, in `make coverage-angle` (74.6% of lines, 65.4% of branches) | The angle block writes one-beat records through the gather source only, so the map packer, the clutter and mask sources and multi-beat bursts never run there. The CFAR block's runs hold the same files to the target |
| A RESUME write in the cycle that a halting angle job ends is not tested | The halt is then set (the end wins, as in the CFAR block), as the specification now states; the register file's unit testbench checks RESUME only apart from a job end |
| The CFAR model's parabolic offset rounds a double with round-half-even, while the RTL rounds (q + 1) >> 1 on an exact quotient, so the two could differ by 1 LSB at an exact half | Found by reading, not by a failing case. The offsets are compared within 8 LSB of the double model on every record, and the angle model follows the RTL's integer rule exactly |
| The gate-level run is zero-delay and samples the outputs once a cycle | Timing is left to the layout's static analysis |
| The case generator treats a clutter map buffer as known in full once a job that ends DONE has written it, and takes an interrupted job as having written all of its output map | A later job that reads a partly written map would be compared against wrong expected words and fail. The error, abort and reset cases give each interrupted job a map of its own, so none reads such a map |
| The case step that reads a result does not clear `IRQ_STATUS`, so a later wait for the interrupt in the same case returns at once if a JOB_END is still set | A check that then runs early fails rather than passes. The clutter error, abort and reset cases clear `IRQ_STATUS` after each DONE job |
| `err_meet_watchdog_end` places 17 watchdog budgets around the length of its job as this design runs it | If the job length moved by more than 8 cycles the exact-cycle cover point would be missed and `make coverage` would fail, so the drift cannot pass unseen |
| In the write master's unit testbench the sources drop their valid when unwinding begins, and gather requests are 24 or 1 beats | A source that keeps valid up during an unwind is checked by the top-level error cases only |
