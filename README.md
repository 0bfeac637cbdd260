# Ormoc-MLSE

Ormoc-MLSE is the per-subcarrier back end of a faster-than-Nyquist coherent
optical receiver. It equalizes dual-polarization 16QAM with a 2x2 MIMO FIR to
a partial-response target, recovers the carrier from pilots, detects each real
dimension with an exact 16-state max-log-MAP (BCJR) array and streams 6-bit
LLRs to the FEC over AXI4-Stream. It runs on one 400 MHz clock on ASAP7.

This is release 1.1 of the design, which the `VERSION` register reads.
Release 1.1 adds decision-directed equalizer tracking, a middle pilot and
matched smoothing weights in the boundary phase, a pilot check that sees a
lost carrier, the layout of the reduced build unit by unit and a coverage
target over the whole test set. Section 2 lists the features as built and section 5
the measured results, each with the make target that measured it. Section 6
lists every missed target and every check that did not finish, with its
best figure.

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
  target. Acquisition runs a fixed number of normalized passes over the
  captured preamble and is checked on the pilots that follow. Tracking
  follows the target in force made monic, from the pilots and from the
  detector's own decisions at eleven data positions a segment, and a commit
  that changes the target starts a retrain at its epoch.
- Detection target fixed by the registers or fitted by least squares to the
  equalizer's output, least squares by default.
- Pilot-aided carrier recovery with a coarse offset estimate, a fine
  frequency loop, boundary phases from the last pilot and the weighted middle
  pilot, smoothing weights matched to the phase noise, unwrapping over the
  full turn and quadrant slip detection confirmed by the next boundary.
- Pilot checks of each segment on amplitude and on the phase track, which end
  the frame after a run of failures at a boundary fixed by the segment, and
  input gaps of any length with a defined outcome.
- The detector's hard decisions returned to the equalizer ahead of the
  output FIFO, so the taps never depend on TREADY.
- Exact 16-state max-log-MAP detection per real dimension, 40 engines at full
  size.
- 6-bit LLRs on a 384-bit AXI4-Stream output that honors TREADY.
- APB4 32-bit register interface and one interrupt, with a monitor of
  counts, pilot errors and SNR per superframe, which also closes a
  superframe whose reports stop. The reset values are the operating point at
  both accelerations (0.85 and 0.9).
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
| `syn/`                                | Timing constraints and layout settings                |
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
make lint test coverage-ci elab mutants-ci MUTANT_TIMEOUT=1800
```

`.ci/run` starts the proofs first and runs the other checks beside them, and
fails when either command fails. `make coverage-ci` measures the unit tests
of the reduced build and the `common_*` tests from the Verilator runs of
`make test`, whose models of those tests get the coverage counters. It
leaves out the whole-chain tests, the detector's tests and the full size,
and lists `orm_top` and `orm_bcjr` as not measured. `make coverage` measures
the whole test set outside CI (section 6).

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
| `make coverage-ci`       | The same for the unit tests of the reduced build, as in CI       |
| `make coverage-report`   | The coverage table of runs made in parts                         |
| `make check-qa-tools`    | Presence of the proof, equivalence and coverage tools            |
| `make accuracy`          | BER gap to the floating-point detector (outside CI, about 1 h)   |
| `make accuracy-floor`    | BER floor of pilot-only carrier phase (floating point)           |
| `make accuracy-terms`    | Gaps to the pilot-only reference and of the detector alone       |
| `make accuracy-steady`   | Front-end loss in steady state and the time to reach it          |
| `make convergence`       | BER and pilot MSE by superframe after lock (model, minutes)      |
| `make dd-study`          | Decision-directed phase refinement study (floating point)        |
| `make fe-study`          | Front-end loss split and tracking and phase settings (floating point) |
| `make model-test`        | Self-tests of the Python model (outside CI, under a minute)      |
| `make regs`              | C register header `sw/orm_regs.h` from its register table        |
| `make regs-check`        | Header and register package against the register table          |
| `make synth`             | Full-size synthesis and timing at the slow corner, 400 MHz       |
| `make synth-bcjr`        | Synthesis and timing of the detector array, engine kept          |
| `make synth-unit UNIT=m` | Synthesis and timing of module `m` at full size, with `PARAMS`   |
| `make pnr`               | Layout of every unit of the reduced build, timed at both corners |
| `make pnr-table`         | Figures of the unit layouts in one table                         |
| `make pnr UNIT=m`        | Layout of module `m` at full size (`SIZE=reduced` for reduced)   |
| `make equiv`             | Synthesized netlist of the reduced `orm_top` (or `UNIT`) against the RTL |
| `make equiv-routed`      | Routed netlists from `make pnr` (or of `UNIT`) against the RTL   |
| `make equiv-units`       | Reduced build against the RTL piece by piece, with a table       |
| `make gls`               | `top_clean_reduced` (or the unit's test) on the synthesized netlist, from X |
| `make gls-routed`        | Each unit's own test on its routed netlist from `make pnr`, from X |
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
| `COVERAGE_TESTS`       | all of `make test`            | Tests that `make coverage` runs and measures     |
| `RUN_KINDS`            | `verilator sim`               | Simulators that `make test` runs                 |
| `EQ_BUDGET`            | `3600`                        | Seconds for an equivalence search                |
| `EQ_PIECE_BUDGET`      | `1200`                        | Seconds for each piece of `make equiv-units`     |
| `EQ_ONLY`              | all pieces                    | Pieces of `make equiv-units`, with those below   |
| `EQ_AGAIN`             | none                          | `1` proves every piece anew, kept proofs too     |
| `EQ_PLAN`              | none                          | `1` lists pieces and kept results, runs nothing  |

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

The following table gives the figures measured on the RTL of this release,
each with the command that measured it. Timing figures are the synthesis
tool's estimate of the layout at the ASAP7 slow corner with a 2,500 ps clock,
unless a line says otherwise.

| Figure                                                   | Result                                                                      | Measured by                                             |
|----------------------------------------------------------|-----------------------------------------------------------------------------|---------------------------------------------------------|
| Latency, input sample to LLR, full size, `N` = 4         | 305 clocks (limit 400)                                                      | `make test TESTS=top_clean_full`                        |
| Latency, reduced build, `N` = 4 (reported only)          | 579 clocks                                                                  | `make test TESTS=top_clean_reduced`                     |
| Detector latency, last input beat to first output beat   | 110 clocks, both builds                                                     | `make test TESTS=bcjr_full`                             |
| Recovery after 1,000 blanked symbols, new rotation       | 0.67 superframes, reduced (limit 3)                                         | `make test TESTS=top_blank_reduced`                     |
| Recovery after loss of signal, new rotation and offset   | 0.51 superframes, reduced                                                   | `make test TESTS=top_los_reduced`                       |
| Coarse offset at +400 MHz and -400 MHz                   | 399.9 and -400.5 MHz, NCO at the end 399.97 and -400.04 MHz                 | `make test TESTS=top_offset_pos_reduced` (and `_neg_`)  |
| pi/2 step: extra bit errors                              | 85 in the two segments around it, -6 elsewhere (limit 54), at most 13 in a segment (limit 74), one slip | `make test TESTS=top_step_reduced` |
| Pilot-check loss of frame after a wrong alignment        | 26.2 segments after it, 68 % of valid checks failing                        | `make test TESTS=top_lof_mid_reduced`                   |
| Pilot-check loss of frame, buried signal, full size      | 32.4 segments after it, stream stopped at the model's boundary              | `make test TESTS=top_pilot_los_full`                    |
| Pilot-check loss of frame, lost carrier                  | 92.9 segments after it (50 MHz linewidth), 64.4 % of checks failing         | `make test TESTS=top_pilot_carrier_reduced`             |
| Clean runs at the lowest Es/N0, 3-tap and 2-tap target   | no pilot-check loss of frame, longest run of failed checks 1 (of 16)        | `make test TESTS=top_pilot_low_2tap_85_reduced` (and the 90, 3-tap twins) |
| Accuracy at reset values, gap to the reference at 2e-2   | 2.63 dB at 0.85, 1.42 dB at 0.9, RTL, full size (limit 0.3); RTL crosses at 18.22 and 15.52 dB | `make accuracy`                            |
| Accuracy, gap to the pilot-only reference                | 1.90 dB at 0.85, 0.90 dB at 0.9, RTL                                        | `make accuracy`, `make accuracy-terms`                  |
| Accuracy, detector alone, fitted taps, same input        | 0.07 dB at 0.85, 0.04 dB at 0.9                                             | `make accuracy`, `make accuracy-terms`                  |
| Front end in steady state against pilot only (goal 0.5)  | 1.54 dB at 0.85, 0.76 dB at 0.9; steady 1 superframe after lock             | `make accuracy-steady`                                  |
| Floor of pilot-only phase, same reference and point      | 0.85 dB at 0.85, 0.49 dB at 0.9 (floating point, independent of the RTL)    | `make accuracy-floor`                                   |
| Front-end study, floating point, chosen settings         | front end 1.65 dB at 0.85, 0.79 dB at 0.9 against pilot only (goal 0.5); release 1.0 settings 2.89 and 1.22 dB | `make fe-study`        |
| Front-end study, loss split against the reference        | equalizer 0.82 dB and 0.47 dB, phase 1.45 dB and 0.84 dB (pilot-only floor 0.71 and 0.48 dB) | `make fe-study`                         |
| Decision-directed tracking, floating point               | 0.47 dB at 0.85, 0.18 dB at 0.9 over pilot-only tracking; M from 4 to 24 within 0.13 dB | `make fe-study`                             |
| Decision-directed phase refinement, floating point       | 1.49 dB of the gap at 0.85, 0.65 dB at 0.9; half the pilot-only floor (not built) | `make dd-study` (study only)                      |
| Convergence at the reference's 2e-2 point, chain BER     | reduced: 0.0521 first, 0.0374 last 8 of 16 SF (0.85); 0.0429, 0.0329 (0.9)  | `make convergence`                                      |
| Convergence 6 dB above that point, chain BER             | reduced: 0.0131 first, 0.0065 last 8 of 16 SF (0.85); 0.0037, 0.0018 (0.9)  | `make convergence`                                      |
| Convergence at the 2e-2 point, full size, chain BER      | 0.0539 first, 0.0376 last 8 of 16 SF (0.85); 0.0419, 0.0337 (0.9)           | `make convergence CONVERGENCE_SIZE=full`                |
| Convergence 6 dB above, full size, chain BER             | 0.0113 first, 0.0070 last 8 of 16 SF (0.85); 0.0048, 0.0019 (0.9)           | `make convergence CONVERGENCE_SIZE=full`                |
| `orm_tap` at full size, before and after                 | 615,503 and 728,264 cells, 90,195 and 115,179 um2, RAM 21,760 and 267,072 bits; met, 8 and 5 ps; ideal clocks -160 and -170 ps | `make synth-unit UNIT=orm_tap` |
| `orm_cpr_raw`, `orm_cpr_corr`, `orm_cpr_pilot`, `orm_cpr_interp` at full size | met, 14, 10, 18 and 3 ps slack; ideal clocks -86 ps in `orm_cpr_raw` (middle-pilot product) | `make synth-unit UNIT=orm_cpr_raw` (and the others) |
| `orm_frm` at full size                                   | met, 24 ps slack; ideal-clock misses only in `orm_frm_corr`                 | `make synth-unit UNIT=orm_frm`                          |
| One detector engine (RTL unchanged since release 1.0)    | 404,637 cells, met, 82 ps slack; ideal clocks WNS +210 ps, TNS 0            | `make synth-unit UNIT=orm_bcjr_engine`                  |
| `orm_meq`, `orm_cfo` at full size (RTL unchanged)        | 527,254 and 90,565 cells, met, 24 and 64 ps; ideal clocks -197 and -77 ps   | `make synth-unit UNIT=orm_meq` (and `orm_cfo`)          |
| Layout of the reduced build, unit by unit, 2,500 ps      | 15 of 16 modules routed with every net routed, 0 DRC, setup and hold met at both corners; worst setup +102.5 ps (`orm_mon`, slow), worst hold +0.6 ps (engine, fast); `orm_tap_track` not laid out | `make pnr`, `make pnr-table` |
| Largest layouts: engine, `orm_tap_pass`, `orm_meq`       | 463,346, 342,353 and 161,407 cells; 0 DRC each; 3,992, 1,989 and 2,496 s; 5.4, 4.7 and 2.4 GB | `make pnr UNIT=... SIZE=reduced` |
| Routed netlists against the RTL                          | 15 modules proved, the engine, `orm_cpr` and `orm_tap_pass` included       | `make equiv-routed`                                     |
| Reduced build piece by piece, final constraints          | 34 of 51 pieces proved, `orm_tap_pass` (1,576 s on two threads) and `orm_tap_track` among them | `make equiv-units`                  |
| Unit tests on routed netlists from X                     | 8 of 8 pass (cell models without timing)                                    | `make gls-routed`                                       |
| Coverage of the reduced unit and common tests            | every unit at or above 90 %; total 99.4 % lines, 99.0 % branches (71 runs)  | `make coverage-ci`                                      |
| Formal proofs of CI                                      | 6 of 6 passed (dispatch 266 s), each of the 6 planted faults found          | `make formal-ci`                                        |
| Formal proofs, all window jobs                           | 36 of 36 passed, 6 of 6 planted faults found, 67 min on two jobs (section 6) | `make formal`                                          |
| Mutants (30 deliberate test bugs)                        | 24 killed, 4 equivalent (m22 with one written step), 2 waived; every recorded result held | `make mutants-ci`                         |
| Continuous integration, 8 cores, clean clone, empty `HOME` | passed in 21 minutes, 140 CPU-minutes; 175 tests, 341 runs passed, 6 expected failures | `.ci/run`                                  |

The detector engine, `orm_meq` and `orm_cfo` rows were measured at release
1.0 on RTL that this release does not change. `make synth` and
`make synth-bcjr` were not run on this release (section 6). The
verification document (`doc/verification.rst`) gives the formal, coverage,
mutant, accuracy, front-end study and netlist results in detail.

Continuous integration (`.ci/run`, with the commands of section 4) runs every
unit test in the simulator and in Verilator at both builds, 29 whole-chain
tests (the two full-size ones in the simulator only), every mutant recorded
as killed or equivalent, `make formal-ci`, which is every proof and planted
fault but 30 of the 32 window jobs of the add-compare-select, and
`make coverage-ci`. It leaves out the coverage of the whole-chain, detector
and full-size tests, the full `make formal`, the mutants that can't fail
`make mutants-ci`, `make test-long`, the accuracy sweep, synthesis, layout
and the netlist checks. The other whole-chain tests run in `make test-long`,
because the whole-chain model takes one to three minutes of CPU time a test
to write its expected files (116 s for the generation of
`top_clean_reduced` on a loaded machine), and several minutes for the
22-superframe runs. The model finds the feedback of the chain's loops one
window of beats at a time, and each window now runs the detector model for
the decisions that the equalizer tracks from, so its time grows in
proportion to the run (`doc/verification.rst`, section Convergence).

## 6. Known issues

Each line below is a missed target, a failing test, a feature not yet built
or a check that does not run yet, with its reason.

- Accuracy target missed at the reset values: the full-size RTL crosses BER
  2e-2 at 18.22 dB (0.85) and 15.52 dB (0.9), the floating-point reference
  at 15.58 dB and 14.10 dB, a gap of 2.63 dB and 1.42 dB against the 0.3 dB
  limit (`make accuracy`, 400,272 bits a point, seed 1), down from 3.76 dB
  and 1.95 dB at release 1.0. The loss lies in the front end. The
  floating-point detector on the chain's own detector input crosses within
  0.07 dB and 0.04 dB of the chain, and the best pilot-only receiver crosses
  at 16.32 dB and 14.62 dB, 1.90 dB and 0.90 dB below the chain. The
  pilot-only floor itself, 0.85 dB at 0.85 and 0.49 dB at 0.9 with 100 kHz
  (`make accuracy-floor`), is beyond the limit, so no pilot-only recovery
  can meet it. A decision-directed phase refinement ahead of the detector
  would recover about half of that floor (`make dd-study`), at a latency
  above 400 clocks, and is not built.
- Front-end goal missed: in steady state, from two
  superframes after lock, the front end loses 1.54 dB at 0.85 and 0.76 dB at
  0.9 against the pilot-only receiver (`make accuracy-steady`), against the
  goal of 0.5 dB (2.61 dB and 1.23 dB at release 1.0). The floating-point
  study (`make fe-study`) puts most of what is left in the boundary phase:
  with a genie equalizer the chosen phase recovery alone still sits 0.74 dB
  and 0.35 dB above pilot only, and the tracked equalizer with the true
  phase loses 0.82 dB and 0.47 dB against the reference. Decision-directed
  tracking gains 0.47 dB and 0.18 dB over pilot-only tracking in that study,
  and M from 4 to 24 data positions measure within 0.13 dB of each other
  with one seed. The equalizer's loss at 0.85 is no smaller after ten
  superframes than after four, which suggests slowly converging modes that
  were not examined.
- Polarization rotation: the requirements give no rotation speed. At the
  reset values the tap model holds a drift of 2e5 rad/s at the reduced build
  (3e5 rad/s lost) and 1e5 rad/s at full size (2e5 rad/s lost), measured
  with the stimulus of `tap_track_*` (`dv/model/gen_tap.py --case track`)
  with its drift rate changed by hand, which no make target does.
- The pilot check's phase test samples the carrier once a segment, so a
  residual frequency close to a multiple of 33.3 MHz (the symbol rate over
  96, such as 600 MHz) leaves the boundary phases nearly in place, and only
  the checks of segments 127 and 0 fail. Such a carrier is left to the
  amplitude test and to the equalizer's divergence check (carrier
  specification, section Lost carrier). A carrier whose boundary phases are
  independent fails about three checks in four, because a random step that
  the next boundary confirms is taken as a slip and passes. The lost carrier
  of `top_pilot_carrier_reduced` (50 MHz of linewidth for 1.5 superframes)
  therefore ended the frame 92.9 segments after it began, against 26.2 for
  the wrong alignment of `top_lof_mid_reduced` and the buried signal of
  `top_pilot_los_reduced`. The reset `pilot_phase_thr` (30 degrees) was not
  studied; clean model runs show a track error of about 11 degrees rms.
- Every tracking outcome, pilot-only updates and retrains included, now
  applies at segment `k + D_DD` (28 at full size, 13 reduced), where the
  pilot-only update applied at 16 and 9 before. At full size the longer
  delay makes the boosted step of `mu_trk_log2` 7 and a leak-free
  superframe oscillate in `tap_track_full` and `tap_track_gaps_full`
  (pilot MSE 14,472 at the end of the run against `div_mse_thr` 2,048),
  so their generation fails, and both are listed in
  `dv/known_failures.txt`. The reset values are not affected, and the
  reduced twins pass. Applying the pilot
  terms at the shorter distance and the data terms at `D_DD` would remove
  this, and needs a change of the specification, the model and the RTL.
- `tap_low_reduced` fails its generation and is listed: one pilot MSE of
  the tracking period (2,309) lies above `div_mse_thr` at the lowest
  operating Es/N0, which the case forbids. A pilot MSE comes from one
  position a polarization, and divergence needs a run of `div_run` (32),
  which does not occur.
- At full size an update's swap request comes at least 9 clocks before the
  first beat of its segment enters `orm_meq` (`make test TESTS=tap_dd_full`),
  set by the acknowledge of the previous swap. `orm_tap` learns that a
  segment has no decisions (dropped at dispatch) only when a later segment's
  decision beat arrives, which the specification states as an assumption
  tied to the detector's own dispatch-drop assertion.
- The decision-directed tracking doubles the whole-chain model's time,
  because each window runs the detector model on its segments: the
  generation of `top_clean_reduced` took 116 s against 52.5 s before, on a
  loaded machine.
- The monitor closes a superframe 4,096 clocks after its last report, so
  an input gap of that length or more in mid-superframe, after which the
  stream resumes, splits that superframe into two snapshots. The
  whole-chain model has no report clocks, so no whole-chain test shows this
  split.
- Timing: `make synth` at full size and `make synth-bcjr` were not run
  again after this release's RTL changes, so their figures in section 5 are
  of release 1.0's RTL. Then the flat full-size run met 2,500 ps by the
  estimate with 42 ps to spare and missed by 140 ps with ideal clocks
  (TNS -62.2 ns, 2,320 endpoints, none in the detector), most of them in
  `orm_meq`'s FIR products and `orm_tap`. With ideal clocks every unit but
  `orm_csr` misses as a unit, by 51 ps (`orm_tgt`) to 197 ps (`orm_meq`),
  and `orm_tap` with decision-directed tracking by 170 ps
  (`make synth-unit UNIT=orm_tap`). `make synth-bcjr` fails its own check
  because the array (4,044,218 cells) is over the size at which paths across
  kept borders are estimated.
- Layout of the reduced build unit by unit, from one config and one SDC
  with the flow's timing repairs on: 15 of 16 modules reached every net
  routed, no router DRC violation and no negative slack at both corners
  (`make pnr`, table in the verification document, section Netlist checks).
  `orm_cpr` needed three attempts: its register-file macros left 744 and
  then 380 router markers until each macro was moved so that its pin column
  lies between two M5 tracks and clear of the supply straps. `orm_tap_track`
  (about 300,000 cells) was not laid out, for want of time. The own logic of
  `orm_top`, `orm_tap` and `orm_bcjr` (83, about 8,800 and 1,657 cells) is
  not laid out as a module of its own. The layouts of `orm_llr` and the
  engine were made before the final macro step, and only `orm_llr` was laid
  out again with it (0 DRC).
- Equivalence: the new port constraints invalidated every kept proof of
  `make equiv-units`, and 34 of its 51 pieces were proved again on this
  release's sources, `orm_tap_pass` (1,576 s on two threads) and
  `orm_tap_track` with its new submodules boxed among them. Not proved:
  `orm_tap_acc` (stopped mid-run), the glue of `orm_top`, and `orm_frm` and
  `orm_cpr` with their submodules (not run), so `make equiv-units` fails.
  `make equiv-routed` proved the routed netlists of 15 modules, the
  engine's among them. The macros are compared at their pins only.
- Netlist runs: `make gls-routed` ran each unit's own reduced test on its
  routed netlist from X, with typical-corner cell models and no timing, and
  8 of 8 passed. `orm_mon`, the detector's parts and `orm_tap`'s parts have
  no test of their own, so no netlist run covers them. `make gls`
  (`top_clean_reduced` on the reduced top assembled from the unit netlists,
  about 2.2 million cells) was not run, and `orm_tap_track` has no routed
  netlist. The top testbench now checks that
  the handshake and interrupt outputs are known at the end of reset.
- Mutants: m22 (`orm_cpr_smooth` flag set by reset) is recorded as
  equivalent on a SymbiYosys invariant and a cone check of each copy. The
  last step, from these facts to equal outputs, is a written induction in
  the verification document. A miter of both copies with the invariants as
  lemmas passed its base case, and its induction step gave no answer in 18
  minutes (bitwuzla) and 12 minutes (yices), so m22 is still not checked by
  a tool. m12 and m27 are waived, with the reasons in the verification
  document.
  In the CI run of this release every row of `make mutants-ci` gave its
  recorded result.
- Coverage: `make coverage` now runs every registered test that runs in
  Verilator, the long whole-chain tests and the full-size unit tests
  included, and lists each cover point of the test plan as reached or not.
  It was not run on this release's RTL, for want of time on a machine
  shared by the layout runs. In the CI run `make coverage-ci` measured the reduced unit and
  common tests (71 Verilator runs), with every unit at or above 90 %, and
  left out the detector and `orm_top`. The figures of release 1.0
  (every measured unit at or above 90 % at the reduced build, on part of
  the test set) are the last of the whole set.
- Formal proofs: `make formal` (all 32 window jobs of the
  add-compare-select) passed 36 of 36 proofs and found all 6 planted faults
  in 67 minutes with two jobs, on sources whose add-compare-select,
  dispatcher, collector and packages are those of this release. The
  framer's sync and the register package changed afterwards, and their
  proofs ran again in `make formal-ci`. The framer's lock-drop assertions are
  reached on only one or two clocks in their named test.
- CI time on two cores misses its aim. `.ci/run` took 21 minutes and 140
  CPU-minutes on 8 cores with no other load (section 5), which gives about
  75 minutes on two cores by CPU time, inside the 120-minute limit but above
  the aim of 60 minutes. No run on two cores was made. The test step took
  53 CPU-minutes of stimulus generation, 42 of Verilator builds and 24 of
  runs. The runner now keeps
  stimulus for the mutant runs, shares the reach-counting models and
  records the CPU time of every step (`build/test/times.txt`). Reaching 60
  minutes needs about 30 more CPU-minutes cut, most of it in the
  whole-chain model's window loop, whose time the decision-directed tracking
  doubled, and in the Verilator builds. No test was moved to
  `make test-long` for it.
- `make test-long` was not run on this release's final tree, for want of
  time. Its new tests ran alone (section 5), and the 22-superframe clean
  runs `top_run_long_*` did not run on this release.
- `top_epoch_reduced` runs in the simulator only, and has no full-size twin.
- Equalizer adaptation: acquisition runs 15 passes over 59 symbols and
  leaves the equalizer's MSE well above that of a least-squares equalizer;
  tracking now takes the detector's decisions at eleven data positions a
  segment besides the pilots, from the ninth counted report of a tracking
  period on. A data-aided update from the matched preambles in tracking is
  not built. The pass count is limited by the 4-bit `acq_max_pass` and by
  the full-size slots, which must end inside the superframe, and the leak by
  the 4-bit `leak_log2` (2^-15 at the weakest). Only `top_run_long_*` track
  for more than 512 segments, and CTRL.retrain and divergence are tested at
  the reduced build only.
- The `orm_tap` unit tests stand in for the carrier recovery, the target
  unit and the detector: each segment report carries a phase estimated from
  the pilots with the active taps and arrives a fixed time after its
  segment, the phase of every other symbol follows a line through it, the
  decisions come from the detector model run on the stand-in's symbols, and
  the tracking targets are driven before their epoch. Decision beats in the
  tap stimulus never have bubbles. Only the whole-chain tests check these
  inputs against `orm_cpr`, `orm_bcjr` and `orm_tgt`. `tap_monic_*` turns
  divergence off in the superframes of a 2-tap set and of leading taps below
  0.25. The tracking target of an epoch is driven on the clock before its
  preamble and held until after the coarse estimate, so `tap_fixed_*` and
  `tap_refix_*` don't check the clock at which fixed-mode acquisition reads
  it, and their fixed taps all have a leading tap of at least 0.25.
- At full size the acquired swap comes at segment 123, about 11,800 symbols
  after the captured preamble, so a polarization rotation that drifts from
  the preamble on leaves the acquired set stale. `tap_track_*` start the
  drift at the acquired swap. The requirements' channel has a fixed
  rotation and is not affected.
- Target fit: its thresholds (96 positions, pivot of a quarter, energy 0.25)
  are constants, not registers. Tracking follows the fitted set made monic,
  and a set whose leading tap is below 0.25 is followed as it is. After a
  re-acquisition the training target starts one superframe later than the
  new taps. No real stream reaches the pivot test, which only the unit test
  exercises.
- Monitor: pilot errors are counted only on fully known symbols (symbol 95
  with the 3-tap target, 94 and 95 with the 2-tap target). The SNR is
  accurate to about 0.1 dB.
- Carrier unit: an input gap of more than `IDLE_END` clocks inside a
  preamble or segment ends the carrier stream. The units held in its ring
  are flushed, and the rest of the unit in which the gap fell leaves invalid
  and unrotated. The next unit starts a new carrier stream, while the framer
  and the equalizer carry on. The new middle-pilot product of
  `orm_cpr_raw` misses by 86 ps with ideal clocks
  (`make synth-unit UNIT=orm_cpr_raw`), which meets by the estimate with
  14 ps.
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
  and the default target mode is least squares. The accuracy reference is
  given the least-squares target of each acceleration, (1, 0.60, -0.27) at
  0.85 and (1, 0.41, -0.37) at 0.9, fitted jointly with an 11-tap
  equalizer, while the chain runs with the target that it fits itself.
