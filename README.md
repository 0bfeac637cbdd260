# Ormoc-MLSE

Ormoc-MLSE is the per-subcarrier back end of a faster-than-Nyquist coherent
optical receiver. It equalizes dual-polarization 16QAM with a 2x2 MIMO FIR to
a partial-response target, recovers the carrier from pilots, detects each real
dimension with an exact 16-state max-log-MAP (BCJR) array and streams 6-bit
LLRs to the FEC over AXI4-Stream. It runs on one 400 MHz clock on ASAP7.

This is version 1.0 of the design, which the `VERSION` register reads. The
checks that a release needs and that are still open (accuracy, the layout of
the reduced build, full-size timing, coverage) are listed in section 6.

## 1. Block diagram

Each arrow of the main chain carries one beat a clock with its valid and
position tag. `orm_tap` updates the equalizer taps and `orm_tgt` the detection
target, both from the rotated preamble and pilots.

```
samples -> orm_in -> orm_frm -> orm_cfo -> orm_meq -> orm_cpr -> orm_bcjr -> orm_llr -> AXI4-Stream
             |          |         ^ ^         ^        | | |        ^
             |          +---------+ |         +-orm_tap+ | +-orm_tgt+
             |            coarse    +---- fine drift ----+
             v
          events -> orm_mon -> orm_csr <-> APB4, o_irq
```

## 2. Features

- Input of 16 complex samples per polarization a clock at two samples per
  symbol, 8-bit I and Q, with valid and no ready.
- Superframe sync on a 64-symbol QPSK preamble, tolerant of any polarization
  rotation and of offsets up to ±400 MHz.
- 2x2 butterfly FIR equalizer trained toward a 2- or 3-tap partial-response
  target.
- Pilot-aided carrier recovery with quadrant slip detection and correction.
- Exact 16-state max-log-MAP detection per real dimension, 40 engines at full
  size.
- 6-bit LLRs on a 384-bit AXI4-Stream output that honors TREADY.
- APB4 32-bit register interface and one interrupt.
- Two builds from one source: full size (`SYM_PER_CLK = 8`,
  `ENGINES_PER_DIM = 10`) by default, and a reduced build (`SYM_PER_CLK = 2`,
  `ENGINES_PER_DIM = 3`) selected by the macro `ORM_REDUCED`.

## 3. Directory layout

The repository is laid out as follows.

| Path                                  | Contents                                              |
|---------------------------------------|-------------------------------------------------------|
| `rtl/pkg/`                            | Package `orm_pkg` and its generated preamble table    |
| `rtl/common/`                         | Queues, FIFO, RAM wrappers, CORDIC, reciprocal, reset |
| `rtl/<unit>/`                         | One folder per unit, `orm_in` to `orm_csr`            |
| `rtl/top/`                            | Top level `orm_top`                                   |
| `rtl/orm_full.f`, `rtl/orm_reduced.f` | File lists of the two builds                          |
| `rtl/lint_waivers.vlt`                | Lint waivers, each with its reason                    |
| `dv/<testbench>/`                     | Testbenches, each registered by its `test.mk`         |
| `dv/macros/`                          | Simulation models of the ASAP7 memory macros          |
| `dv/model/`                           | Python reference model                                |
| `dv/tests/cases/`                     | Small test inputs written by the project              |
| `dv/tests/fixtures/`                  | Test inputs taken from elsewhere                      |
| `dv/known_failures.txt`               | Test runs that are expected to fail                   |
| `doc/`                                | Specification and interface (reStructuredText)        |
| `syn/`                                | Timing constraints                                    |
| `scripts/`                            | Test runner and table generators                      |
| `tools/`                              | Tool-specific make includes, scripts and versions     |

Every tool runs from the repository root, and every output goes under
`build/` (or the folder given as `BUILD`).

## 4. Building and testing

The tools, their versions and the step that each one runs are listed in
`tools/README.rst`. Python 3.11 with NumPy and SciPy runs the reference
model. The checks that continuous integration runs are started by:

```
make formal-ci JOBS=2 FORMAL_TIMEOUT=3600 &
make lint test elab mutants-ci MUTANT_TIMEOUT=1800
```

`.ci/run` starts the proofs first and runs the other checks beside them, and
fails when either command fails. Coverage is not part of CI yet, because the
coverage step has not yet run end to end on the whole test set (section 6).

The following table lists the targets.

| Target                   | Action                                                           |
|--------------------------|------------------------------------------------------------------|
| `make lint`              | Verilator `-Wall` and slang on both builds                       |
| `make test`              | Every registered test but the long ones, in both simulators      |
| `make test-long`         | The long whole-chain tests (outside continuous integration)      |
| `make elab`              | Elaboration with no latch, loop, undriven or multiply driven net |
| `make mutants-ci`        | Every deliberate test bug; fails where a killed row survives     |
| `make mutants`           | Every deliberate test bug; fails while any row survives          |
| `make formal`            | SymbiYosys proofs and their planted faults                       |
| `make formal-ci`         | The proofs of CI: all but 30 of the 32 window jobs               |
| `make coverage`          | Line, branch and cover-point coverage of the test set, per unit  |
| `make check-qa-tools`    | Presence of the proof, equivalence and coverage tools            |
| `make accuracy`          | BER gap to the floating-point detector (outside CI, about 1 h)   |
| `make accuracy-floor`    | BER floor of pilot-only carrier phase (floating point)           |
| `make accuracy-terms`    | Gaps to the pilot-only reference and of the detector alone       |
| `make accuracy-steady`   | Front-end loss in steady state and the time to reach it          |
| `make convergence`       | BER and pilot MSE by superframe after lock (model, minutes)      |
| `make dd-study`          | Decision-directed phase refinement study (floating point)        |
| `make model-test`        | Self-tests of the Python model (outside CI, under a minute)      |
| `make regs`              | C register header `sw/orm_regs.h` from its register table        |
| `make regs-check`        | Header and register package against the register table          |
| `make synth`             | Full-size synthesis and timing at the slow corner, 400 MHz       |
| `make synth-bcjr`        | Synthesis and timing of the detector array, engine kept          |
| `make synth-unit UNIT=m` | Synthesis and timing of module `m` at full size, with `PARAMS`   |
| `make pnr`               | Layout of the reduced build of `orm_top`, timed at both corners  |
| `make pnr UNIT=m`        | Layout of module `m` at full size (`SIZE=reduced` for reduced)   |
| `make equiv`             | Synthesized netlist of the reduced `orm_top` (or `UNIT`) against the RTL |
| `make equiv-routed`      | Routed netlist from `make pnr` (or of `UNIT`) against the RTL    |
| `make gls`               | `top_clean_reduced` (or the unit's test) on the synthesized netlist, from X |
| `make gls-routed`        | The same test on the routed netlist from `make pnr`, from X      |
| `make list-tests`        | Registered tests                                                 |
| `make check-tools`       | Presence and versions of the tools                               |

The following variables change a run.

| Variable               | Default                       | Meaning                                          |
|------------------------|-------------------------------|--------------------------------------------------|
| `BUILD`                | `build`                       | Output folder, absolute or relative to the root  |
| `TESTS`                | all but `LONG_TESTS`          | Tests to run, for example `TESTS="a b"`          |
| `JOBS`                 | `nproc`                       | Runs in parallel                                 |
| `SEED`                 | `1`                           | Seed of both simulators                          |
| `TEST_TIMEOUT`         | `600`                         | Seconds for stimulus generation and for each run |
| `BUILD_TIMEOUT`        | `900`                         | Seconds for a Verilator build                    |
| `VERILATOR_MAKE_FLAGS` | `OPT_FAST=-O1 OPT_GLOBAL=-O1` | Compile options of the Verilator models          |
| `LINT_TOP`             | `orm_top`                     | Top of `make lint` and `make elab`               |
| `PARAMS`               | none                          | Parameters of `UNIT`, for example `"WORDS=48"`   |
| `GLS_TEST`             | first test of the same size   | Test that `make gls` runs on the netlist         |
| `GLS_TIMEOUT`          | the test's own                | Seconds for the netlist run                      |
| `SIZE`                 | `full`                        | Build of `UNIT` in `make pnr`, `equiv` and `gls` |
| `PNR_TIMEOUT`          | `7200`                        | Seconds for the layout flow                      |
| `COVERAGE`             | `1` with `make coverage`      | Verilator models of `make test` count coverage   |
| `COVERAGE_BUILDS`      | `reduced full`                | Sizes whose models count coverage                |
| `RUN_KINDS`            | `verilator sim`               | Simulators that `make test` runs                 |
| `EQ_BUDGET`            | `3600`                        | Seconds for an equivalence search                |

Until `orm_top` exists, `make lint` and `make elab` check, as a top of its
own, every module of the file list that no other module instantiates.

### 4.1 Test registration

Each testbench folder `dv/<testbench>/` holds a `test.mk`, which the Makefile
includes. The following table gives what it sets for each test.

| Variable          | Meaning                                                                  |
|-------------------|--------------------------------------------------------------------------|
| `TESTS += t`      | Registers test `t`                                                       |
| `t_TOP`           | Top module of the testbench                                              |
| `t_FILES`         | File list (`.f`) of design and testbench, relative to the root           |
| `t_DEFINES`       | Macros, for example `ORM_REDUCED`, or empty                              |
| `t_GEN`           | Shell command that writes stimulus and expected files into `$(TEST_DIR)` |
| `t_ARGS`          | Plusargs, for example `+dir=$(TEST_DIR)`                                 |
| `t_TIMEOUT`       | Optional, seconds instead of `TEST_TIMEOUT`                              |
| `t_SEED`          | Optional, seed instead of `SEED`                                         |
| `t_SIMS`          | Optional, the simulators that run it (`sim`, `verilator` or both)        |
| `LONG_TESTS += t` | Optional, runs `t` in `make test-long` only                              |

`TEST_DIR` is `$(BUILD)/test/t`. The runner fills it in when the command
runs, so it may be used with `:=`. `make test` runs the generation commands,
the Verilator model builds and the runs of every testbench in the simulator
and in Verilator under one job server. Every generation and build is started
before the first run, and each run starts as soon as its own stimulus and
model are ready. Tests with the same top, file
lists and macros share one Verilator model in `$(BUILD)/test/verilator.models/`,
and the simulator keeps its compiled image in `$(BUILD)/test/t`. Both are
reused while no source changes. Verilator runs the testbench from a random
start state (`--x-initial unique`, `+verilator+rand+reset+2`) drawn from the
seed.

A run passes only if the tool exits with status 0, the log holds exactly one
line `PASS t`, and no line of the log contains `FAIL`, `ERROR`, `Error`,
`FATAL`, `Fatal` or `Assertion failed`. A crash, a time-out, a build error or
a missing `PASS` line is a failure. The runner prints one line a run
(`PASS t [sim]`, `FAIL t [verilator] (log) reason`), then the count of
expected failures, and ends with the line `N passed, M failed`.

Note that Verilator runs the rest of the current process after `$finish`
within the same time step, so a testbench must not reach its `PASS` line
after it has decided to stop.

### 4.2 Known failures

`dv/known_failures.txt` lists runs that are known to fail, one a line, as
`<test> <sim|verilator|both> <reason>`. A listed run that fails prints
`XFAIL` and does not fail `make test`. A listed run that passes prints
`XPASS` and counts as passed, so the line can be removed.

## 5. Measured results

The following table gives the figures measured so far, each with the command
that measured it. Timing figures are the synthesis tool's estimate of the
layout at the ASAP7 slow corner with a 2,500 ps clock, unless a line says
otherwise.

| Figure                                                 | Result                                                                     | Measured by                                            |
|--------------------------------------------------------|----------------------------------------------------------------------------|--------------------------------------------------------|
| Latency, input sample to LLR, full size, `N` = 4       | 305 clocks (limit 400)                                                     | `make test TESTS=top_clean_full`                       |
| Latency, reduced build, `N` = 4 (reported only)        | 579 clocks                                                                 | `make test TESTS=top_clean_reduced`                    |
| Detector latency, last input beat to first output beat | 110 clocks, both builds                                                    | `make test TESTS=bcjr_full`                            |
| Recovery after 1,000 blanked symbols, new rotation     | 0.49 superframes reduced, 0.70 full (limit 3)                              | `make test TESTS=top_blank_reduced`                    |
| Recovery after loss of signal, new rotation and offset | 0.34 superframes, reduced                                                  | `make test TESTS=top_los_reduced`                      |
| Coarse offset at +400 MHz and -400 MHz                 | 399.9 and -400.5 MHz, loop ends within 0.5 MHz                             | `make test TESTS=top_offset_pos_reduced` (and `_neg_`) |
| pi/2 step: extra bit errors outside the two segments   | 195 in all, at most 32 in a segment (limits 270, 74)                       | `make test TESTS=top_step_reduced`                     |
| Accuracy at reset values, gap to the reference at 2e-2 | 3.76 dB at 0.85, 1.95 dB at 0.9, RTL, full size (limit 0.3)                | `make accuracy`                                        |
| Accuracy, gap to the pilot-only reference              | 3.02 dB at 0.85, 1.42 dB at 0.9, RTL                                       | `make accuracy`, `make accuracy-terms`                 |
| Accuracy, detector alone, fitted taps, same input      | 0.09 dB at 0.85, 0.05 dB at 0.9                                            | `make accuracy`, `make accuracy-terms`                 |
| Front end in steady state against pilot only (goal 0.5) | 2.61 dB at 0.85, 1.23 dB at 0.9; steady 1 to 2 superframes after lock      | `make accuracy-steady`                                 |
| Floor of pilot-only phase, same reference and point    | 0.85 dB at 0.85, 0.49 dB at 0.9                                            | `make accuracy-floor`                                  |
| Decision-directed phase refinement, floating point     | 1.49 dB of the gap at 0.85, 0.65 dB at 0.9; half the pilot-only floor      | `make dd-study` (study only)                           |
| Convergence at the reference's 2e-2 point, chain BER   | 0.0558 first, 0.0460 last 8 of 16 SF (0.85); 0.0448, 0.0390 (0.9)          | `make convergence` (`--full`)                          |
| Full-size synthesis, flat                              | not re-run on the RTL of this release (needs 15 GB free)                   | `make synth`                                           |
| Full-size timing, every path by the estimate           | not re-run on the RTL of this release                                      | `make synth`                                           |
| Full-size timing, ideal clocks before buffering        | not re-run on the RTL of this release                                      | `make synth`                                           |
| Detector array `orm_bcjr`, engine kept, whole timed    | 3,975,234 cells, 695,728 um2, met, 36 ps slack, TNS 0                      | `make synth-bcjr`                                      |
| Detector array, ideal clocks before buffering          | WNS -228 ps (engine, `P S H[i]` product), TNS -31.9 ns; target 0, missed   | `make synth-bcjr`                                      |
| One detector engine                                    | 390,968 cells, met, 2 ps slack; ideal clocks WNS -55 ps, TNS -0.84 ns      | `make synth-unit UNIT=orm_bcjr_engine`                 |
| `orm_tap` at full size                                 | 646,653 cells, met, 51 ps slack; ideal clocks WNS -122 ps                  | `make synth-unit UNIT=orm_tap`                         |
| `orm_tgt` at full size                                 | 55,735 cells, met, 88 ps slack; ideal clocks WNS -51 ps                    | `make synth-unit UNIT=orm_tgt`                         |
| `orm_mon`, `orm_csr` at full size                      | met, 9 ps and 537 ps slack; ideal clocks WNS -162 ps and +464 ps           | `make synth-unit UNIT=orm_mon`, `UNIT=orm_csr`         |
| `orm_meq` at full size                                 | 527,731 cells, missed by 7 ps; ideal clocks WNS -204 ps                    | `make synth-unit UNIT=orm_meq`                         |
| `orm_frm` at full size                                 | 98,363 cells, met, 71 ps slack; ideal clocks WNS -63 ps                    | `make synth-unit UNIT=orm_frm`                         |
| `orm_cfo` at full size                                 | 90,565 cells, met, 64 ps slack; ideal clocks WNS -77 ps                    | `make synth-unit UNIT=orm_cfo`                         |
| `orm_llr` layout, full size, 2,500 ps                  | setup +869.6 ps slow, +1,484.9 ps fast; hold +58.0 ps, +2.0 ps; 0 DRC; 47.6 % utilization, die 15,667 um2 | `make pnr UNIT=orm_llr`        |
| `orm_cfo` layout, full size, 2,500 ps                  | setup +368.3 ps slow, +1,312.6 ps fast; hold +44.3 ps, +12.7 ps; 0 DRC; 43.5 % utilization, die 32,654 um2 | `make pnr UNIT=orm_cfo`        |
| Reduced `orm_top`, synthesized for layout             | 2,245,006 cells, 369,670 um2, met, 16 ps slack; ideal clocks WNS -299 ps   | `make equiv` (its synthesis step, as in `make pnr`)    |
| Reduced `orm_top` layout, 2,500 ps                     | not finished, stopped in clock-tree synthesis (section 6)                  | `make pnr`                                             |
| Reduced build equivalence, synthesized netlists        | whole top no answer in 1,500 s; 6 units proved, 1 no answer, 4 not finished (section 6) | `make equiv`, `make equiv UNIT=m SIZE=reduced`         |
| Reduced build, `top_clean_reduced` on routed netlist   | not run, no routed netlist                                                 | `make gls-routed`                                      |
| `orm_llr`, `orm_cfo` equivalence                       | synthesized and routed netlists proved equal to the RTL                    | `make equiv`, `make equiv-routed` with `UNIT=`         |
| `orm_llr`, `orm_cfo` netlist runs from X               | `llr_full`, `llr_full_ready`, `llr_full_stall`, `cfo_coarse_full`, `cfo_fine_full`, `cfo_coarse_gaps_full` pass | `make gls UNIT=orm_llr` (and `GLS_TEST=`) |
| `orm_cpr` at full size                                 | 162,523 cells, met, 30 ps slack; ideal clocks WNS -106 ps                  | `make synth-unit UNIT=orm_cpr`                         |
| Line and branch coverage, 17 tests, reduced build      | 93.1 % lines, 92.6 % branches on earlier RTL; not measured on this release | `make coverage`                                        |
| Formal proofs                                          | 36 of 36 passed before the last package change; on the final RTL all but the dispatch proof (30 min limit) passed, every planted fault found | `make formal`, `make formal-ci`                        |
| Mutants (30 deliberate test bugs)                      | 24 killed, 3 equivalent, 2 waived, 1 not proved; final `mutants-ci`: m28's job over its 900 s limit | `make mutants`, `make mutants-ci`                      |

Every unit timing figure, the detector array, the engine and the reduced
`orm_top`'s synthesis were measured on the RTL of this release. The full
size was not re-run (section 6). The layout, equivalence and netlist figures
of `orm_llr` and `orm_cfo` come from earlier runs on RTL of those units that
has not changed since. The coverage,
formal and mutant rows say which RTL they were measured on. The verification
document
(`doc/verification.rst`) gives the formal, coverage, mutant and accuracy
results in detail.

Continuous integration (`.ci/run`, with the commands of section 4) runs every
unit test in the simulator and in Verilator at both builds, 27 whole-chain
tests (the full-size one in the simulator only), every mutant recorded as
killed or equivalent, and `make formal-ci`, which is every proof and planted
fault but 30 of the 32 window jobs of the add-compare-select. It leaves out
coverage, the full `make formal`, the mutants that can't fail
`make mutants-ci`, `make test-long`, the accuracy sweep, synthesis, layout
and the netlist checks. The other 34 whole-chain tests run in
`make test-long`, because
the whole-chain model takes up to four minutes of CPU time a test to write
its expected files (58 s for the generation command of
`make test TESTS=top_clean_reduced`, 159 s before the model was made faster,
with the same output).

Before the proofs and the new whole-chain tests were added to it, on a clean clone with an
empty HOME and 8 cores, `.ci/run` passed in 24 minutes, using 121 CPU-minutes,
while `make test-long` ran beside it with
three jobs. The 122 tests gave 242 passing runs, `make elab` reported no
warning, and `make mutants-ci` gave 24 killed, 3 equivalent and 3 left out.
The run kept 7 GB of the build folder. A machine with two cores should take
about 65 minutes, which is an estimate from the CPU time; no run on two cores
has been made. `make test-long` passed its 25 tests (31 runs, the full-size
ones in the simulator only) in 18 minutes on the same tree.

## 6. Known issues

Each line below is a missed target, a failing test, a feature not yet built
or a check that does not run yet, with its reason.

- Accuracy target missed at the reset values: the full-size RTL crosses BER
  2e-2 at 19.35 dB (0.85) and 16.04 dB (0.9), the floating-point reference
  at 15.58 dB and 14.10 dB, a gap of 3.76 dB and 1.95 dB against the 0.3 dB
  limit (`make accuracy`). The loss lies in the front end. The
  floating-point detector on the chain's own detector input, with the taps
  that fit it best, crosses within 0.09 dB and 0.05 dB of the chain, and the
  best pilot-only receiver crosses at 16.32 dB and 14.62 dB. Against that
  receiver the chain loses 3.02 dB and 1.42 dB, and in steady state, from
  two superframes after lock, the front end loses 2.61 dB and 1.23 dB
  (`make accuracy-steady`), far from its goal of 0.5 dB. The pilot-only
  floor itself, 0.85 dB at 0.85 and 0.49 dB
  at 0.9 with 100 kHz (`make accuracy-floor`), is beyond the limit, so no
  pilot-only recovery can meet it. A decision-directed phase refinement
  ahead of the detector recovers, in the floating-point model, about half of
  that floor and 1.49 dB and 0.65 dB of the chain's gap (`make dd-study`),
  at an estimated 40 % more area and a latency above 400 clocks, and is not
  built.
- `make convergence` runs the chain model, whose frequency-loop iteration
  grows with the square of the run: a 16-superframe curve takes about 14
  minutes at the full-size build (`--full`), and two runs at the reduced
  build were stopped unfinished. The curves 6 dB above the reference's
  crossing were run over 4 superframes only.
- Pilot checks and slips: a check reads one known position of each
  polarization with the 3-tap target, so a single check is noisy. The reset
  `pilot_err_thr` (4.0) and `lof_pilot_run` (16) were placed between the
  pilot MSE of clean model runs at the lowest operating Es/N0 and that of a
  wrong alignment, a lost signal and a lost carrier, all with the 3-tap
  target. The 2-tap target was not measured. A slip is declared only for a
  step within 22.5 degrees of a quarter turn off the predicted track that the
  next boundary confirms, so a true quarter-turn step that the laser phase
  noise moves outside that window is followed linearly instead, and the
  segments on both sides of it are damaged without a slip being counted. The
  coarse estimate keeps the small bias that the preamble's faster-than-Nyquist
  ISI gives it, and the fine loop removes it.
- The carrier unit's own tests can't show a lost carrier failing the pilot
  check. Their symbols are an ideal equalizer's output, and the phase at the
  known position is measured from that position itself, so with the 3-tap
  target a frequency step is tracked and the check still passes (1.2 % of
  checks fail at 600 MHz in the unit model, at every span). A lost carrier
  fails the check only through the equalizer's errors, which the
  whole-chain case `top_pilot_carrier_reduced` exercises. Wrong pilots fail
  about 93 % of the checks at the unit, because the raw phase is fitted to
  the same wrong pilots, so a run of 16 takes 31 segments on average.
- Timing: the detector array meets 2,500 ps by the estimate with 36 ps to
  spare, but before buffering its ideal-clock report still misses, by 228 ps
  (TNS -31.9 ns, `make synth-bcjr`), now in the engine's `P S H[i]`
  products. The setup loader's products, the earlier worst path (319 ps in
  the array, 255 ps at full size), are split into narrow tiles with a copy
  of the scale for each lane, and have 303 ps of ideal-clock slack in a
  synthesis of the loader alone with its ports untimed, outside the flow.
  The engine's sample and word-select copies and the tiled `S P^2` took one
  engine from -148 ps to -55 ps. Synthesis trades spare time for area, so
  each product that is fixed moves the worst ideal-clock path to the next
  one, and three variants of the engine gave -47 ps to -226 ps as a unit.
  `make synth` was not re-run on the RTL of this release, because it needs
  15 GB and the machine never had that much free in the time, so the
  full-size figures are not known. `orm_meq` misses 2,500 ps by 7 ps by the
  estimate as a unit (`make synth-unit UNIT=orm_meq`, in its FIR group
  sums).
- Layout of the reduced build does not finish. The reduced `orm_top` is
  2,245,006 cells (369,670 um2, met by the estimate with 16 ps), about 15
  times what the router lays out in five minutes. Its one run of
  `make pnr`, on earlier RTL, was driven by wire length alone in placement
  and reached clock-tree synthesis after 1 h 44 min, where the timing repair
  was stopped by the machine's memory at 14.2 GB. After placement the core
  was 827,574 um2 at 41.5 % utilization and the slow-corner setup slack
  -572 ps (TNS -1,199 ns, in `orm_tap`). Hold, DRC and the fast corner were
  not reached, and no second run fitted in the time. There is no routed
  netlist, so `make equiv-routed` and `make gls-routed` have not run on the
  reduced build.
- Equivalence of the reduced build: `make equiv` on the whole reduced
  `orm_top` gave no answer within its 1,500 s budget, which fails.
  Unit by unit (`make equiv UNIT=m SIZE=reduced`) `orm_in`, `orm_llr`,
  `orm_mon`, `orm_csr`, `orm_tgt` and `orm_cfo` were proved equal to the
  RTL. `orm_frm` gave no answer in 1,500 s (453 compare points open).
  `orm_cpr`, `orm_meq` and `orm_tap` had not finished and `orm_bcjr` had not
  started when the time ran out, and the top level's own logic is not
  covered by the unit checks.
- Layout, equivalence and netlist runs of single units: only `orm_llr` and
  `orm_cfo` have been laid out, proved and run from X at full size. The
  netlist runs use typical-corner cell models without timing. The macros are
  compared at their pins only. The fast-corner hold slack of `orm_llr` is
  2.0 ps after the flow's repair, and those paths were not examined.
  `orm_bcjr_engine` has no testbench of its own, so `make gls` refuses it.
- Mutants: m22 (`orm_cpr_smooth` flag set by reset) is equivalent by
  argument, but neither its equivalence job (nine weight-product partitions
  time out), an induction proof of a miter, a sequential comparison of both
  netlists with ABC nor property-directed reachability of a miter closes, so
  it is recorded as not proved, and no test can kill it. m12 and m27 are
  waived, with the reasons in the verification document. In the last
  `make mutants-ci`, on the final RTL and a loaded machine, m28's
  equivalence job did not finish within `MUTANT_TIMEOUT` (900 s), which
  fails that check, so CI gives each mutant 1,800 s. The other 26 rows it
  runs gave their recorded results.
- Whole-chain tests of the operating point: every test of `make test`
  (152 tests, 302 runs) was run on the final tree and passed. The Verilator
  runs of `top_tgt_rewrite_reduced` and `top_tgt_mode_reduced` passed on a
  model of the final RTL, after the assertion of `orm_meq` that a swap
  request is held until its acknowledge was made to allow the withdrawal
  that the equalizer's target-change rule makes at a changed epoch.
  In `top_tgt_rewrite_reduced` every acquisition after the first
  fixed-target commit fails its acquisition check, because acquisition
  trains toward the training target while the check measures the pilot MSE
  against the fixed set, so a fixed target that differs from `train_h` is
  never tracked. The second commit then finds the equalizer waiting, which
  needs no retrain. The long-test cases `top_run_long_*`,
  `top_pilot_low_85_reduced`, `top_pilot_los_reduced`,
  `top_pilot_carrier_reduced` and the full-size whole-chain tests other
  than `top_clean_full` have not been run on this release (`make test-long`),
  because the 22-superframe runs take hours of model time. In
  `top_lof_mid_reduced` the wrong alignment fails 79 % of the valid pilot
  checks, and the loss of frame came 65 segments after it.
- The whole-chain model gives a pilot check to the framer on the clock of
  its segment report at `orm_tap` (the segment's first framer beat and a
  fixed count), which input bubbles move in the RTL. At full size a report
  that follows a preamble lands two clocks before a segment boundary, so a
  pilot-check loss of frame there could stop the stream one boundary away
  from the model. No full-size case ends a frame by its pilot checks.
- Continuous integration runs 27 of the 61 whole-chain tests. The rest,
  including every full-size whole-chain test but `top_clean_full` and the
  22-superframe clean runs `top_run_long_*`, run in `make test-long`. The CI time on two cores is an estimate; no run on two
  cores has been made.
- Coverage is not part of CI. Coverage of the whole test set
  (`make coverage`, taken from the Verilator runs of `make test`) has not
  finished on this release's RTL, so no unit is known to meet 90 %, and the
  coverage step has not been run end to end. The last figures, one test a unit on
  earlier RTL, had one `orm_top` branch (the idle count of an empty chain)
  below 90 % with no exclusion, which would fail that step. The RAM wrappers'
  shortfall was their elaboration-time functions, now excluded with a
  reason. The full size is left out of CI.
- Formal proofs in CI: `make formal-ci` runs 2 of the 32 window jobs of the
  add-compare-select; the other 30 run only in `make formal`. On the final
  RTL the dispatch proof exceeded `FORMAL_TIMEOUT` (1,800 s) on a loaded
  machine, after passing in 1,506 s on sources that differ only in unused
  package declarations, so CI gives each proof 3,600 s.
- CI time with the proofs is an estimate: the jobs of `make formal-ci` took
  about 60 minutes one after another on a loaded machine and run beside the
  tests on two jobs. With the earlier 121 CPU-minutes and the new
  whole-chain tests this gives about 35 minutes on 8 cores and up to about
  100 minutes on 2 cores, close to the 120-minute limit. Neither has been
  run. With coverage counters the Verilator models took 1.3 to 2.1 times the
  compile CPU time (`tb_orm_frm`, `tb_orm_csr`), which is one reason coverage
  stays out of CI.
- `top_epoch_reduced` runs in the simulator only, and has no full-size twin.
- Equalizer adaptation: the reset values follow floating-point studies of
  the acquisition and tracking curves that are not part of the repository,
  and `make convergence` was run on them afterwards at the full-size build
  only (section 5). The
  acquisition's 15 passes over 59 symbols leave the equalizer's MSE well
  above that of a least-squares equalizer, and tracking from one known pilot
  position per polarization and segment closes the gap over hundreds of
  segments. A data-aided update from the matched preambles in tracking is
  not built. The pass count is limited by the 4-bit `acq_max_pass` and by
  the full-size slots, which must end inside the superframe, and the leak by
  the 4-bit `leak_log2` (2^-15 at the weakest). Only `top_run_long_*` track
  for more than 512 segments (20 superframes), and CTRL.retrain and
  divergence are tested at the reduced build only.
- The `orm_tap` unit tests stand in for the carrier recovery and the target
  unit: each segment report carries a phase estimated from the pilots with
  the active taps and arrives a fixed time after its segment, the reports
  drained in a gap longer than `IDLE_END` (`tap_gap_*`) follow the
  generator's own rule, and the tracking targets are driven before their
  epoch. Only the whole-chain tests check these inputs against `orm_cpr` and
  `orm_tgt`. `tap_monic_*` turns divergence off in the superframes of a
  2-tap set and of leading taps below 0.25, which the taps can't follow at
  once.
- At full size the acquired swap comes at segment 123, about 11,800 symbols
  after the captured preamble. A polarization rotation that drifts at
  1e5 rad/s from the preamble on leaves the acquired set stale, and the
  acquisition check fails at every attempt (seen in the model with the
  former `tap_track_full` stimulus). The reduced build, whose swap comes at
  segment 31, passes. `tap_track_*` now start the drift at the acquired swap.
  The requirements give no rotation speed. At the reset step the model holds
  a drift of 1e5 rad/s at both sizes and loses 2e5 rad/s at full size and
  3e5 rad/s reduced.
  The requirements' channel has a fixed rotation and is not affected.
- Target fit: its thresholds (96 positions, pivot of a quarter, energy 0.25)
  are constants, not registers. Tracking follows the fitted set made monic,
  and a set whose leading tap is below 0.25 is followed as it is. After a re-acquisition the training target
  starts one superframe later than the new taps. No real stream reaches the
  pivot test, which only the unit test exercises.
- Monitor: pilot errors are counted only on fully known symbols (symbol 95
  with the 3-tap target, 94 and 95 with the 2-tap target). A superframe cut
  before segment 127 is closed by the first report of the next one, so it
  stays open, and no snapshot is taken, while no report follows (loss of
  signal). The SNR is accurate to about 0.1 dB.
- Carrier unit: an input gap of more than `IDLE_END` clocks inside a
  preamble or segment ends the carrier stream. The units held in its ring
  are flushed, and the rest of the unit in which the gap fell leaves invalid
  and unrotated. The next unit starts a new carrier stream, while the framer
  and the equalizer carry on.
- Reset loop settings: the model at 0.85 and 17 dB improves from BER 0.073
  to 0.042 with `mu_trk_log2` 10, `leak_log2` 15, `cpr_span` 0, `cfo_kp`
  0x40 and `cfo_ki` 0x80. The reset values have since become `cfo_kp` 0x40,
  `cfo_ki` 0xC0 and `cpr_span` 0, and the measurement has not been repeated
  with them. `mu_trk_log2` and `mu_acq_log2` are now steps normalized to the
  capture power, so a `mu_trk_log2` of 10 is no longer the step of the
  measurement above. The accuracy tests run at the reset values.
- The preamble-corner function is defined locally in `orm_tgt_acc`, and its
  known-symbol loop is written again in `orm_cpr_corr` (a variant in
  `orm_cpr_nrg`). A shared package function needs a bit-vector index: the
  integer-indexed `orm_pre_corner` made the solver's range assertions fail in
  the simulator when it was tried.
- The empty-chain assertion of `orm_top` is exercised only after reset,
  because no test hunts with beats still in flight.
- The full-size whole-chain tests run in the simulator only, because their
  Verilator model takes over 20 minutes to build.
- The reset training target (1, 0.5625, -0.3125), also the reset fixed
  target, lies between the least-squares targets of the two accelerations,
  and the default target mode is least squares. Before this change the reset
  target (1, 0.5, 0.25) suited the faster-than-Nyquist channel poorly. The
  accuracy reference is given the least-squares target of each acceleration,
  (1, 0.60, -0.27) at 0.85 and (1, 0.41, -0.37) at 0.9, fitted jointly with
  an 11-tap equalizer, while the chain runs with the target that it fits
  itself.
