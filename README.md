# Anemone-CFAR

Anemone-CFAR is the detection processor of a 4D imaging-radar SoC. It reads up
to four looks of a 192-channel radar cube over AXI4, integrates each cell's
channel power into a 32-bit map word, runs a two-dimensional CFAR with seven
noise estimators and fusion across looks at one cell a cycle, and writes power
maps, 32-byte detection records and per-look channel snapshots. Software drives
it through an APB4 register file with a four-deep job queue.

```
        APB                                                   AXI read         AXI write
         |                                                      |  ^               ^
       regs <--> ctl ------------ read runs ---------------> axi_rd             axi_wr
                                                          ID0 |   | ID1          ^   ^
                          map read-back                       |    \__ gather __/    |
             rowbuf <-----------------------------------------+          ^           |
               ^   \                                           |          |      map words
               |    scan columns -> winsum -> decide -> peak --+----------+           |
               |               \--> os ------/                                        |
               +------------------------------- integ <--- cube beats (ID0) ---------+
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
- Error capture, abort, watchdog and unwinding: a job ends only once every
  AXI transaction it issued has completed.

The interface specification is `doc/interface.rst`, the design is explained in
`doc/architecture.rst`, and `doc/design_review.rst` keeps the review findings
with the tests that cover them. Software includes `sw/anm_cfar_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | Verilog-2005 RTL, `anm_defs.vh`, the file list `anm_cfar.f`, and bound SystemVerilog checkers in `rtl/checkers/` (`checkers.f`) |
| `dv/` | Top-level testbench (`tb/`), unit testbenches (`units/`), proofs (`formal/`), the Python reference model (`model/`), case files (`tests/cases/`), RAM macro models (`models/`) and planted-fault runs (`mutants/`) |
| `syn/` | Timing constraints and the layout configuration |
| `sw/` | C register header |
| `tools/` | Commands and versions of the simulator, synthesis, the router and equivalence (see `tools/README.rst`) |

## Build and test

The machine needs the simulator and synthesis named in `tools/README.rst`,
Verilator 5.052, slang, SymbiYosys with Yosys, and Python 3 with the packages
in `dv/model/requirements.txt`. `.ci/run` installs the Python packages and runs
the test command:

```
make lint && make elab && make -j"$(nproc)" test && make mutants-ci MUTANT_JOBS="$(nproc)"
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size and reduced builds, and on the checkers |
| `make elab` | Synthesis read of the whole design, refusing latches, loops, undriven and multiply driven nets |
| `make test` | Unit testbenches, model tests, target measurements and every top-level case, each from unknown and from random start state; ends with `N passed, N failed` |
| `make formal` | SymbiYosys proofs |
| `make mutants`, `make mutants-ci`, `make mutant-equiv ID=...` | Planted-fault runs of `dv/mutants/mutants.tsv` (deliberate test bugs, each applied to a copy of the tree), all rows or the rows of the units listed in `dv/mutants/ci_units.txt`, and the equivalence proof of a surviving row |
| `make synth-units`, `make synth` | Synthesis of each unit, or of the whole design, at the slow corner |
| `make pnr-unit UNIT=...` | Layout of one synthesized unit |

## Measured results

Each figure names the make target that measured it. Rates are complex
samples a cycle over whole two-look frames at 200 cycles of read latency with
10% random read-data stalls.

| Figure | Make target | Measured | Required |
|---|---|---|---|
| Integration rate, packed rows (range stride 768) | `make test-top` (case throughput_packed) | 7.10 | at least 6.8 |
| Integration rate, one cell a run, cells crossing 4 KB | `make test-top` (case throughput_cell_runs) | 7.04 | at least 6.8 |
| False-alarm rate over 10^7 homogeneous cells, design 1e-4, N = 16, noise mean 2^10 | `make targets` | CA +0.2%, GO +2.1%, SO -1.7%, OS -1.9% | within 10% |
| CA detection probability, Swerling 1, N = 16, 5 to 20 dB | `make targets` | largest difference 0.0013 | within 0.02 of the closed form |
| Two-look AND fusion detection probability | `make targets` | largest difference 0.0016 | within 0.02 of the product form |
| SNR field and offsets against the double-precision model | `make test-top` (every case) | within 2 LSB and 8 LSB on every record | 2/256 dB, 2^-9 bin |
| Planted faults (deliberate test bugs) | `make mutants-ci`, `make mutant-equiv ID=M22` | 27 of 30 killed, 1 proved equivalent, 2 waived as equivalent | every fault killed or proved equivalent, at most 2 waived |
| Whole design at the slow corner against 3,125 ps (491,006 cells, 163,301 um^2 with the RAM macros) | `make synth` | worst slack +5.7 ps on the timed netlist | no negative slack |

At 7.10 samples a cycle the default two-look frame of 50.3 million samples
takes 7.1 million cycles, 22 ms at 320 MHz, against the 30 ms budget.

## Known issues

| Issue | Reason |
|---|---|
| Layout, equivalence and gate-level runs (`make pnr-unit`, the release checks) have not been run on this revision | The release checks come after the first release; synthesis (`make synth`) is the only figure from the implementation flow here |
| The whole design meets the clock by 5.7 ps on the timed netlist and by 15 ps on the layout estimate | Thin margin; the paths nearest the limit are the sorted-window sum tree and the row-address adders of the sequencer |
| Line and branch coverage are not measured yet, and the proofs (`make formal`, all passing) are not part of CI yet | They join CI after this release, as planned; the testbench already runs under Verilator in every test run |
| The proofs run at small sizes: the read master bounded at 15 cycles (pools of 4 and 2 beats), the row buffer bounded at 44 cycles on one pinned frame, the window sums unbounded at Tr <= 2, Gr <= 1, R <= 8 with 2-bit cells, the sorted window unbounded at 9 slots, the sequencer unbounded at MAX_RANGE 4, MAX_DOPPLER 3 with a peer that drains within 4 cycles | Larger sizes did not finish within 20 minutes; the same properties run as bound assertions in every simulation |
| CI takes longer than the ten minutes aimed at: `.ci/run` took 10 min 37 s on eight cores (63 CPU-minutes), so about 35 minutes on two | Every top-level case runs twice (from unknown and from random start state) and the 30 planted faults run top-level cases |
