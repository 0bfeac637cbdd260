# Ormoc-MLSE

Ormoc-MLSE is the per-subcarrier back end of a faster-than-Nyquist coherent
optical receiver. It equalizes dual-polarization 16QAM with a 2x2 MIMO FIR to
a partial-response target, recovers the carrier from pilots, detects each real
dimension with an exact 16-state max-log-MAP (BCJR) array and streams 6-bit
LLRs to the FEC over AXI4-Stream. It runs on one 400 MHz clock on ASAP7.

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
make lint test elab mutants-ci
```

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
| `make coverage`          | Verilator line and branch coverage of one test a unit            |
| `make accuracy`          | BER gap to the floating-point detector (outside CI, about 1 h)   |
| `make regs`              | C register header `sw/orm_regs.h` from its register table        |
| `make regs-check`        | Header and register package against the register table          |
| `make synth`             | Full-size synthesis and timing at the slow corner, 400 MHz       |
| `make synth-unit UNIT=m` | Synthesis and timing of module `m` at full size, with `PARAMS`   |
| `make pnr`               | Layout of the reduced build (not set up yet, fails)              |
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
runs, so it may be used with `:=`. `make test` first runs the generation
commands and builds the Verilator models, then runs every testbench in the
simulator and in Verilator, all in parallel. Tests with the same top, file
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
| Accuracy, gap to floating-point max-log-MAP at 2e-2    | above 0.90 dB at 0.85, above 1.80 dB at 0.9 (limit 0.3)                    | `make accuracy`                                        |
| Full-size synthesis, engine kept as one module         | 5,283,281 cells, 902,739 registers, 896,912 um2, 5.7 GB, 20 min            | `make synth`                                           |
| Full-size timing                                       | met by 4 ps within each module; paths across the engine's border not timed | `make synth`                                           |
| Full-size timing, ideal clocks before buffering        | WNS -363 ps (`orm_frm` correlator), TNS -3,442 ns                          | `make synth`                                           |
| One detector engine                                    | 392,592 cells, met, 79 ps slack                                            | `make synth-unit UNIT=orm_bcjr_engine`                 |
| `orm_tap` at full size                                 | 393,843 cells, met, 5 ps slack                                             | `make synth-unit UNIT=orm_tap`                         |
| `orm_tgt` at full size                                 | 36,274 cells, met, 33 ps slack                                             | `make synth-unit UNIT=orm_tgt`                         |
| `orm_mon`, `orm_csr` at full size                      | met, 4 ps and 522 ps slack                                                 | `make synth-unit UNIT=orm_mon`, `UNIT=orm_csr`         |
| `orm_meq` at full size                                 | 525,784 cells, met, 13 ps slack                                            | `make synth-unit UNIT=orm_meq`                         |
| `orm_frm` at full size                                 | 99,981 cells, met, 42 ps slack                                             | `make synth-unit UNIT=orm_frm`                         |
| `orm_cpr` at full size (before its energy outputs)     | 127,955 cells, met, 101 ps slack                                           | `make synth-unit UNIT=orm_cpr`                         |
| Line and branch coverage, 16 unit tests, reduced build | 97.4 % lines, 95.4 % branches (earlier RTL)                                | `make coverage`                                        |
| Formal proofs                                          | all proved; dispatch, queue and registers rerun                            | `make formal`                                          |
| Mutants (30 deliberate test bugs)                      | 22 killed, 3 equivalent, 2 waived, 3 survived                              | `make mutants`                                         |

The timing figures of `orm_mon`, `orm_csr`, `orm_tap` and `orm_tgt` were
measured on their final RTL, the others before this round of changes, except
the engine and the full size. Coverage was not measured again, and of the
formal proofs only the dispatch, ping-pong queue and register commit proofs
were run again on the final RTL. The verification document
(`doc/verification.rst`) gives the formal, coverage, mutant and accuracy
results in detail.

Continuous integration (`make lint test elab mutants-ci`) runs every unit test
in the simulator and in Verilator at both builds, 17 whole-chain tests (the
full-size one in the simulator only) and every mutant recorded as killed or
equivalent. The other 33 whole-chain tests run in `make test-long`, because
the whole-chain model takes two to seven minutes a test to write its
expected files. On a clean clone with 8 cores
and other jobs loading the machine, lint and the 111 tests (221 runs) took
30 minutes and 123 CPU-minutes. Every run passed but the four full-size
detector runs in Verilator, whose model build passed the 900 s limit under
that load. `.ci/run` now allows 3,600 s, and those four runs then passed in
2 minutes. `make elab` reported no warning, and `make mutants-ci` took
4 minutes (22 killed, 3 equivalent, 5 left out). The 33 long tests were run
once, with every other test, on the tree as it stood before the last two
fixes (the sign of the training taps in `orm_tap` and the loss-of-frame
stream rule in `orm_cpr`). All passed but `top_latepilot_reduced`, a known
failure. They were not run again after those fixes.

## 6. Known issues

Each line below is a missed target, a failing test, a feature not yet built
or a check that does not run yet, with its reason.

- Accuracy target missed: the chain's hard-decision BER stays near 0.1 at
  every measured point (0.0963 at 18 dB for acceleration 0.85), while the
  floating-point max-log-MAP crosses 2e-2 at 17.10 dB (0.85) and 14.19 dB
  (0.9). The gap is above 0.90 dB and 1.80 dB against the 0.3 dB limit. The
  sweep was cut to two points an acceleration, so these are lower bounds.
  Valid segments also fail their pilot checks through whole runs (pilot MSE
  1.0 to 3.4 against `pilot_err_thr` 1.0), and a clean channel shows two
  quadrant slips in the model and the RTL alike. The cause is not found.
- `top_latepilot_reduced` fails: because of the pilot-check failures above,
  `lof_pilot_run` at its smallest value drops frame whatever the late
  reports do, so the generator refuses the case.
- `top_commit_*` run with `lof_pilot_run` at 0: the model sees up to 20
  failed pilot checks in a row (full size) against the reset value of 16.
- Timing: full-size synthesis meets 2,500 ps by the estimate only within
  each module, and does not time paths across the kept engine's border. A
  run of `orm_bcjr` alone with its ten engines kept (no make target) missed
  by 85 ps on branch-metric stage 3. Before buffering, the ideal-clock
  report of the whole design has WNS -363 ps in the `orm_frm` correlator.
  Margins are thin in `orm_mon` (4 ps), `orm_tap` (5 ps) and `orm_cpr`'s
  energy sums (8 ps). The branch-metric path has now had six
  restructurings, so it is listed here with its best figure.
- `make pnr` is not set up: no layout, no equivalence check of a routed
  netlist and no run of the synthesized netlist from an unknown state.
- Mutants: m06 (`orm_tap_pass` valid flag set by reset) and m09 (`orm_top`
  epoch register loaded on any first beat) survive, and m22 (`orm_cpr_smooth`
  flag set by reset) is equivalent by argument but its proof does not close.
  m12 and m27 are waived, with the reasons in the verification document.
- Continuous integration runs 17 of the 50 whole-chain tests. The rest,
  including every full-size whole-chain test but `top_clean_full`, run in
  `make test-long`.
- Coverage and formal proofs are not part of continuous integration, and
  coverage was not measured again on the final RTL.
- Tracking: with the reset values (`mu_trk_log2` and `leak_log2` both 12)
  the leak is strong against the step and shrinks the taps by roughly 20 %.
  An input gap longer than the carrier unit's drain threshold can fill the
  queue of 8 reports, which an assertion flags. No test tracks for more than
  512 segments, and CTRL.retrain and divergence are tested at the reduced
  build only.
- Target fit: its thresholds (96 positions, pivot of a quarter, energy 0.25)
  are constants, not registers. After a re-acquisition the training target
  starts one superframe later than the new taps. No real stream reaches the
  pivot test, which only the unit test exercises.
- Monitor: pilot errors are counted only on fully known symbols (symbol 95
  with the 3-tap target, 94 and 95 with the 2-tap target). A superframe cut
  before segment 127 is not closed, and its counts go into the next close.
  The SNR is accurate to about 0.1 dB.
- Carrier unit: a new detection that follows a stream stopped in verify,
  within `IDLE_END` clocks and in tag order, would be taken as the same
  stream. No test covers it; carrying the framer's stream end to `orm_cpr`
  would close it.
- The empty-chain assertion of `orm_top` is exercised only after reset,
  because no test hunts with beats still in flight.
- The full-size whole-chain tests run in the simulator only, because their
  Verilator model takes over 20 minutes to build.
- The shared file and comparison tasks of `dv/tb_common/orm_tb_common_pkg.sv`
  are used by the input unit's testbench only. The other testbenches still
  repeat them, and the generators keep their own tag formats.
- The reset target (1, 0.5, 0.25) suits the faster-than-Nyquist channel
  poorly. The accuracy measurement uses the least-squares target of each
  acceleration instead.
