# Ormoc-MLSE

Ormoc-MLSE is the per-subcarrier back end of a faster-than-Nyquist coherent
optical receiver. It equalizes dual-polarization 16QAM with a 2x2 MIMO FIR to
a partial-response target, recovers the carrier from pilots, detects each real
dimension with an exact 16-state max-log-MAP (BCJR) array and streams 6-bit
LLRs to the FEC over AXI4-Stream. It runs on one 400 MHz clock on ASAP7.

This is release 1.0 of the design, which the `VERSION` register reads.
Section 2 lists its features as built and section 5 its measured results,
each with the make target that measured it. The release misses some of its
targets, and some checks did not finish. Section 6 lists each of them with
its best figure: the accuracy limit, the layout of the reduced build (two
attempts, stopped in detailed routing), the ideal-clock timing of the units
outside the detector, two pieces of the reduced build's equivalence, the
coverage of part of the test set and the lost-carrier pilot check.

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
  follows the target in force made monic, and a commit that changes the
  target starts a retrain at its epoch.
- Detection target fixed by the registers or fitted by least squares to the
  equalizer's output, least squares by default.
- Pilot-aided carrier recovery with a coarse offset estimate, a fine
  frequency loop, boundary phases unwrapped over the full turn and quadrant
  slip detection confirmed by the next boundary.
- Pilot checks of each segment that end the frame after a run of failures,
  and input gaps of any length with a defined outcome.
- Exact 16-state max-log-MAP detection per real dimension, 40 engines at full
  size.
- 6-bit LLRs on a 384-bit AXI4-Stream output that honors TREADY.
- APB4 32-bit register interface and one interrupt, with a monitor of
  counts, pilot errors and SNR per superframe. The reset values are the
  operating point at both accelerations (0.85 and 0.9).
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
| `make equiv-units`       | Reduced build against the RTL piece by piece, with a table       |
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
| Convergence at the reference's 2e-2 point, chain BER   | reduced: 0.0561 first, 0.0451 last 8 of 16 SF (0.85); 0.0507, 0.0385 (0.9) | `make convergence`                                     |
| Convergence 6 dB above that point, chain BER           | reduced: 0.0179 first, 0.0103 last 8 of 16 SF (0.85); 0.0070, 0.0031 (0.9) | `make convergence`                                     |
| Convergence at the 2e-2 point, full size, chain BER    | 0.0558 first, 0.0460 last 8 of 16 SF (0.85); 0.0448, 0.0390 (0.9)          | `make convergence CONVERGENCE_SIZE=full`               |
| Convergence 6 dB above, full size, chain BER           | 0.0155 first, 0.0104 last 8 of 16 SF (0.85); 0.0055, 0.0032 (0.9)          | `make convergence CONVERGENCE_SIZE=full`               |
| Full-size synthesis, flat                              | 5,665,240 cells, 951,956 um2; 15.4 GB and 18 min on 2 threads              | `make synth`                                           |
| Full-size timing, every path by the estimate           | met, 42 ps slack                                                           | `make synth`                                           |
| Full-size timing, ideal clocks before buffering        | WNS -140 ps (`orm_tgt`), TNS -62.2 ns, 2,320 failing endpoints, none in the detector | `make synth`                                           |
| Detector array `orm_bcjr`, engine kept                 | 4,044,218 cells, 704,286 um2; met with 6 ps inside each module, paths across the engine's border not estimated (over 4 million cells), target fails | `make synth-bcjr`                                      |
| Detector array, ideal clocks before buffering          | WNS +0.9 ps (loader, `S H[i]` product), TNS 0, no failing endpoint; target 0, met | `make synth-bcjr`                                      |
| One detector engine                                    | 404,637 cells, met, 82 ps slack; ideal clocks WNS +210 ps, TNS 0           | `make synth-unit UNIT=orm_bcjr_engine`                 |
| `orm_tap` at full size                                 | 622,759 cells, met, 68 ps slack; ideal clocks WNS -117 ps                  | `make synth-unit UNIT=orm_tap`                         |
| `orm_tgt` at full size                                 | 55,735 cells, met, 88 ps slack; ideal clocks WNS -51 ps                    | `make synth-unit UNIT=orm_tgt`                         |
| `orm_mon`, `orm_csr` at full size                      | met, 9 ps and 537 ps slack; ideal clocks WNS -162 ps and +464 ps           | `make synth-unit UNIT=orm_mon`, `UNIT=orm_csr`         |
| `orm_meq` at full size                                 | 527,254 cells, met, 24 ps slack; ideal clocks WNS -197 ps                  | `make synth-unit UNIT=orm_meq`                         |
| `orm_frm` at full size                                 | 98,363 cells, met, 71 ps slack; ideal clocks WNS -63 ps                    | `make synth-unit UNIT=orm_frm`                         |
| `orm_cfo` at full size                                 | 90,565 cells, met, 64 ps slack; ideal clocks WNS -77 ps                    | `make synth-unit UNIT=orm_cfo`                         |
| `orm_llr` layout, full size, 2,500 ps                  | setup +869.6 ps slow, +1,484.9 ps fast; hold +58.0 ps, +2.0 ps; 0 DRC; 47.6 % utilization, die 15,667 um2 | `make pnr UNIT=orm_llr`        |
| `orm_cfo` layout, full size, 2,500 ps                  | setup +368.3 ps slow, +1,312.6 ps fast; hold +44.3 ps, +12.7 ps; 0 DRC; 43.5 % utilization, die 32,654 um2 | `make pnr UNIT=orm_cfo`        |
| Reduced `orm_top`, synthesized for layout             | 2,245,006 cells, 369,670 um2, met, 16 ps slack; ideal clocks WNS -299 ps   | `make equiv` (its synthesis step, as in `make pnr`)    |
| Reduced `orm_top` layout, 2,500 ps, to global routing | setup -587.7 ps slow, +902.8 ps fast; hold -892.1 ps, -574.7 ps; no timing repair; DRC not reached; 41.5 % utilization, core 927,178 um2 (section 6) | `make pnr` |
| Reduced build equivalence, synthesized netlists        | whole top no answer in 1,500 s; piece by piece 45 of 47 pieces proved, top glue and detector array included; `orm_tap_pass` no answer, `orm_tap_track` no answer (section 6) | `make equiv`, `make equiv-units`                       |
| Reduced build, `top_clean_reduced` on routed netlist   | not run, detailed routing not finished                                     | `make gls-routed`                                      |
| `orm_llr`, `orm_cfo` equivalence                       | synthesized and routed netlists proved equal to the RTL                    | `make equiv`, `make equiv-routed` with `UNIT=`         |
| `orm_llr`, `orm_cfo` netlist runs from X               | `llr_full`, `llr_full_ready`, `llr_full_stall`, `cfo_coarse_full`, `cfo_fine_full`, `cfo_coarse_gaps_full` pass | `make gls UNIT=orm_llr` (and `GLS_TEST=`) |
| `orm_cpr` at full size                                 | 162,523 cells, met, 30 ps slack; ideal clocks WNS -106 ps                  | `make synth-unit UNIT=orm_cpr`                         |
| Coverage, reduced build, 63 runs, earlier RTL          | every unit at or above 90 %; total 98.5 % lines, 98.7 % branches           | `make coverage`                                        |
| Coverage of tap, meq and bcjr by their own tests       | 99.8 / 96.9 %, 100 / 100 %, 99.8 / 97.5 % (lines / branches), this RTL     | `make coverage`                                        |
| Formal proofs of CI, final RTL                         | 6 of 6 passed (dispatch 349 s), each of the 6 planted faults found         | `make formal-ci`                                       |
| Formal proofs, all window jobs                         | 36 of 36 passed before the last package change; not re-run on this release | `make formal`                                          |
| Mutants (30 deliberate test bugs)                      | 24 killed, 4 equivalent (m22 with one written step), 2 waived; final `mutants-ci`: every recorded result held | `make mutants`, `make mutants-ci`                      |

Every unit timing figure, the detector array, the engine and the full size
were measured on the RTL of this release. The reduced `orm_top`'s synthesis
is of earlier RTL, before the last changes of `orm_tap`, the detector and
`orm_meq`. The layout, equivalence and netlist figures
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
fault but 30 of the 32 window jobs of the add-compare-select, and
`make coverage-ci`. It leaves out the coverage of the whole-chain, detector
and full-size tests, the full `make formal`, the mutants that can't fail
`make mutants-ci`, `make test-long`, the accuracy sweep, synthesis, layout
and the netlist checks. The other 34 whole-chain tests run in
`make test-long`, because
the whole-chain model takes up to a minute and a half of CPU time a test to
write its expected files, and several minutes for the 22-superframe runs
(50 s for the generation command of `make test TESTS=top_clean_reduced`,
measured on a loaded machine). The model finds the feedback of the chain's
loops one window of beats at a time, and its time grows in proportion to
the run (`doc/verification.rst`, section Convergence).

On a clean clone of this release with an empty HOME and 8 cores, and no
other load, `.ci/run` passed in 26 minutes, using 181 CPU-minutes. The 157
tests gave 312 passing runs, `make coverage-ci` met 90 % for every unit it
measures (64 Verilator runs), `make elab` reported no warning, `make
mutants-ci` gave 24 killed, 4 equivalent and 2 left out, and `make
formal-ci` passed its 6 proofs and found its 6 planted faults. A machine
with two cores should take about 95 minutes, which is an estimate from the
CPU time; no run on two cores has been made. On the tree of this release, with `JOBS=2` and `BUILD_TIMEOUT=3000` on a loaded machine,
`make test-long` ran its 34 tests (49 runs) in 30 minutes, the Verilator
model's build of 757 s included: 47 runs passed, none failed, and the two
runs of `top_pilot_carrier_reduced` failed as listed in
`dv/known_failures.txt`. Each 22-superframe generation took about 210 s.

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
- `top_pilot_carrier_reduced` fails its stimulus generation, so it is
  listed in `dv/known_failures.txt`. The specification states no largest
  carrier step that the loops follow, and no step tried ends the frame.
  With the 600 MHz step of the case every segment stays valid, with three
  slips and at most 4 failed pilot checks in a row against `lof_pilot_run`
  of 16 (the generation of `make test TESTS=top_pilot_carrier_reduced`). In
  model runs outside the make targets, over 1.6 superframes after the step,
  steps of 116.7, 616.7 and 900 MHz gave at most 7 failed checks in a row
  and no invalid segment. A
  check compares the known position with the phase measured at that same
  boundary, so it does not see the rotation inside the segment. A lost
  carrier needs another check, for example on the data symbols, before
  this case can pass.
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
- Timing: the detector array meets 2,500 ps with ideal clocks before
  buffering, with 0.9 ps to spare and no failing endpoint
  (`make synth-bcjr`), after the engine's `P S H[i]` products were split
  into four tiles with a sample copy each, the upper parts of the level
  terms were moved a stage later, the lowest valid state was stored with the
  state metrics and the loader's `S H[i]` was moved a clock after the
  capture. One engine alone has 210 ps. Its worst path is now the loader's
  `S H[i]` product, which synthesis built for area down to that slack, so
  the margin is small. The array has grown to 4,044,218 cells, over the 4
  million at which the synthesis estimate leaves out the paths across a
  kept module's border. `make synth-bcjr` therefore fails its check, and its
  estimate (6 ps to spare) covers the paths inside each module only.
  The flat full-size run (`make synth`) estimates every path of the array
  and meets 2,500 ps with 42 ps to spare. With ideal clocks it misses by
  140 ps (TNS -62.2 ns), at 2,320 endpoints, none of them in the detector.
  Most lie in `orm_meq`'s FIR products (1,485) and `orm_tap` (731).
  `orm_meq` meets 2,500 ps by the estimate with 24 ps to spare
  (`make synth-unit UNIT=orm_meq`), with its FIR sums in six groups of four
  terms. With ideal clocks before buffering, every other unit of section 5
  but `orm_csr` still misses as a unit, by 51 ps (`orm_tgt`) to 197 ps
  (`orm_meq`).
- Layout of the reduced build does not finish. The reduced `orm_top` is
  2,245,006 cells (369,670 um2, met by the estimate with 16 ps), about 15
  times what the router lays out in five minutes. The netlist that was laid
  out is of the RTL before the last timing changes of the detector and the
  equalizer. The first run of `make pnr` was stopped by memory at 13.6 GiB in
  the timing repair after clock-tree synthesis. The last run placed by wire
  length alone, as the first did, and left out the optimizing pass of detailed
  placement, the timing repair after clock-tree synthesis, and the repairs
  and antenna repair after global routing (`syn/pnr/config.mk`). On 4
  threads, with the machine loaded about 20 deep, it finished global routing
  after 1 h 27 min, at a peak of 18.3 GiB. Detailed routing was stopped by
  hand after 11 minutes in its first pass, at 18.1 GiB, because it could not
  finish in the time left and the machine's free memory had fallen to about
  2 GB. After global routing, with propagated clocks and no timing repair,
  the setup slack is -587.7 ps at the slow corner (TNS -716.1 ns, worst in
  `orm_tap`) and +902.8 ps at the fast corner. The hold slack is -892.1 ps
  and -574.7 ps (TNS -1,234.2 ns and -861.5 ns), worst on paths from input
  ports, whose input delay of 50 ps does not cover the clock tree's
  insertion delay (944 ps to the worst register at the slow corner).
  Utilization is 41.5 % (384,429 um2 of cells in a core of 927,178 um2), and
  global routing left an overflow of 195 tracks. No DRC figure exists, and
  there is no routed netlist, so `make equiv-routed` and `make gls-routed`
  have not run on the reduced build. The verification document (section Netlist checks)
  gives the figures and time of each stage. A complete flat run needs the
  timing repairs back in, a machine with well over 23 GB to itself, and a
  detailed routing time that was not measured. The alternative is a
  hierarchical layout in which the detector engine (12 copies in the
  reduced build) is laid out once and placed as a hard macro.
- Equivalence of the reduced build: `make equiv` on the whole reduced
  `orm_top` gave no answer within its 1,500 s budget, which fails.
  `make equiv-units` proves it in 47 pieces, each unit with its submodules
  as boxes and each submodule on its own, down to the stages of the
  detector engine. 45 pieces are proved, `orm_top`'s own logic and the
  whole detector array among them. `orm_tap_pass` gave no answer in 1,200 s
  (8,730 compare points open) with its submodules boxed, and
  `orm_tap_track` in 1,200 s (13,214 open) with its RAM and error
  submodules boxed, so `make equiv-units` fails. The pieces prove
  a netlist synthesized module by module. The flat netlist that `make pnr`
  lays out is proved by no check. `orm_frm_corr` rests on a proof of 393 s,
  while a later run of the same reference and netlist on a more loaded
  machine ran out of its 1,200 s.
- Layout, equivalence and netlist runs of single units: only `orm_llr` and
  `orm_cfo` have been laid out, proved and run from X at full size. The
  netlist runs use typical-corner cell models without timing. The macros are
  compared at their pins only. The fast-corner hold slack of `orm_llr` is
  2.0 ps after the flow's repair, and those paths were not examined.
  `orm_bcjr_engine` has no testbench of its own, so `make gls` refuses it.
- Mutants: m22 (`orm_cpr_smooth` flag set by reset) is recorded as
  equivalent on a SymbiYosys invariant and a cone check of each copy, after
  no equivalence job of both copies closed. The last step, from these facts
  to equal outputs, is a written induction in the verification document and
  is not checked by a tool. m12 and m27 are
  waived, with the reasons in the verification document. In the run of
  `.ci/run` on this release every row of `make mutants-ci` gave its
  recorded result (m28's equivalence job took 156 s, against the 1,800 s
  that CI gives each mutant, after it once ran past 900 s on a loaded
  machine).
- Whole-chain tests of the operating point: every test of `make test`
  (157 tests, 312 runs) passed in the run of `.ci/run` on this release.
  A commit that changes only `train_h` or `train_three_tap` starts a
  retrain in fixed target mode as well, although fixed-mode acquisition and
  tracking use neither field, so it costs over a superframe of invalid
  segments for nothing. `top_run_long_*`, `top_pilot_low_85_reduced` and
  `top_pilot_los_reduced` pass in both simulators (`make test-long`,
  section 5). Every segment of both 22-superframe runs was valid with no
  slip, retrain or loss of frame, and the buried signal ended the frame
  34.7 segments after it began, with 73.5 % of the valid checks failing. In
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
  22-superframe clean runs `top_run_long_*`, run in `make test-long`.
- Coverage was measured at the reduced build only, in two parts
  (`make coverage`, details in the verification document). The unit tests of
  every other unit, the common tests and 17 of the 26 whole-chain tests of
  `make test` ran on the RTL before the last changes to `orm_tap`,
  `orm_meq` and `orm_bcjr`, whose own unit tests then ran on this release's
  RTL. Every measured unit meets 90 %. Not measured: the whole-chain tests
  `top_step`, `top_run_85`, `top_run_90`, `top_tready`, `top_clean_2tap`,
  `top_gap`, `top_flywheel`, `top_bubbles` and `top_lof` (reduced), and
  every full-size test, for want of time with two jobs on a loaded machine.
  On this release's detector RTL the cover property `cp_metric_wrap` is
  reached by `bcjr_reduced_stress` alone of the detector's reduced tests.
- CI measures coverage of the reduced unit tests and the common tests only
  (`make coverage-ci`). `orm_top`, `orm_bcjr` and what the whole-chain tests
  add to the other units are measured by `make coverage` outside CI.
- Verilator 5.052 never counts a line that is a `return` ending a `case`
  item of a function, so such lines show as missed even when they run. The
  34 lines of the operand selection of `orm_tgt_solve` are written that way
  and are not excluded, so their own coverage is not known. `orm_tgt` meets
  90 % without them.
- Formal proofs in CI: `make formal-ci` runs 2 of the 32 window jobs of the
  add-compare-select; the other 30 run only in `make formal`. On the final
  RTL the dispatch proof exceeded `FORMAL_TIMEOUT` (1,800 s) on a loaded
  machine, after passing in 1,506 s on sources that differ only in unused
  package declarations, so CI gives each proof 3,600 s.
- CI time on two cores is an estimate. On 8 cores `.ci/run` took 26
  minutes and 181 CPU-minutes (section 5), which gives about 95 minutes on
  two cores, inside the 120-minute limit but not far inside it. The
  whole-chain tests' model generation and Verilator builds take most of it.
- `top_epoch_reduced` runs in the simulator only, and has no full-size twin.
- Equalizer adaptation: the reset values follow floating-point studies of
  the acquisition and tracking curves that are not part of the repository,
  and `make convergence` was run on them afterwards at both builds
  (section 5). The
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
  once. The tracking target of an epoch is driven on the clock before its
  preamble and held until after the coarse estimate, so `tap_fixed_*` and
  `tap_refix_*` don't check the clock at which fixed-mode acquisition reads
  it, and their fixed taps all have a leading tap of at least 0.25.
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
