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
make lint test elab
```

The following table lists the targets.

| Target                   | Action                                                           |
|--------------------------|------------------------------------------------------------------|
| `make lint`              | Verilator `-Wall` and slang on both builds                       |
| `make test`              | Every registered test in the simulator and in Verilator          |
| `make elab`              | Elaboration with no latch, loop, undriven or multiply driven net |
| `make synth`             | Full-size synthesis and timing at the slow corner, 400 MHz       |
| `make synth-unit UNIT=m` | Synthesis and timing of module `m` at full size, with `PARAMS`   |
| `make pnr`               | Layout of the reduced build (not set up yet, fails)              |
| `make list-tests`        | Registered tests                                                 |
| `make check-tools`       | Presence and versions of the tools                               |

The following variables change a run.

| Variable               | Default                       | Meaning                                          |
|------------------------|-------------------------------|--------------------------------------------------|
| `BUILD`                | `build`                       | Output folder, absolute or relative to the root  |
| `TESTS`                | all                           | Tests to run, for example `TESTS="a b"`          |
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

| Variable     | Meaning                                                                  |
|--------------|--------------------------------------------------------------------------|
| `TESTS += t` | Registers test `t`                                                       |
| `t_TOP`      | Top module of the testbench                                              |
| `t_FILES`    | File list (`.f`) of design and testbench, relative to the root           |
| `t_DEFINES`  | Macros, for example `ORM_REDUCED`, or empty                              |
| `t_GEN`      | Shell command that writes stimulus and expected files into `$(TEST_DIR)` |
| `t_ARGS`     | Plusargs, for example `+dir=$(TEST_DIR)`                                 |
| `t_TIMEOUT`  | Optional, seconds instead of `TEST_TIMEOUT`                              |
| `t_SEED`     | Optional, seed instead of `SEED`                                         |
| `t_SIMS`     | Optional, the simulators that run it (`sim`, `verilator` or both)        |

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
layout at the ASAP7 slow corner with a 2,500 ps clock.

| Figure                                                   | Result                                   | Measured by                                   |
|----------------------------------------------------------|------------------------------------------|-----------------------------------------------|
| Latency, input sample to LLR, full size, `N` = 4         | 304 clocks (limit 400)                   | `make test TESTS=top_clean_full`              |
| Latency, reduced build, `N` = 4 (reported only)          | 578 clocks                               | `make test TESTS=top_clean_reduced`           |
| Detector latency, last input beat to first output beat  | 109 clocks, both builds                  | `make test TESTS=bcjr_full`                   |
| Full-size synthesis                                      | 4,832,060 cells, 839,247 registers       | `make synth`                                  |
| Full-size timing                                         | misses by 39 ps (detector branch metric) | `make synth`                                  |
| One detector engine, add-compare-select loop             | met, 861 ps slack                        | `make synth-unit UNIT=orm_bcjr_engine`        |
| One detector engine, worst path                          | misses by 13 ps (branch metric)          | `make synth-unit UNIT=orm_bcjr_engine`        |
| `orm_meq` at full size                                   | 525,784 cells, met, 13 ps slack          | `make synth-unit UNIT=orm_meq`                |
| `orm_frm` at full size                                   | 99,981 cells, met, 42 ps slack           | `make synth-unit UNIT=orm_frm`                |
| `orm_cpr` at full size                                   | 127,955 cells, met, 101 ps slack         | `make synth-unit UNIT=orm_cpr`                |
| Line and branch coverage, 16 unit tests, reduced build   | 97.4 % lines, 95.4 % branches            | `make coverage`                               |
| Formal proofs (five properties)                          | all proved                               | `make formal`                                 |
| Mutants (30 deliberate test bugs)                        | 20 killed, 7 survived, 3 not run         | `make mutants`                                |

The continuous-integration checks (`make lint test elab`) run 96 tests in
185 runs: every unit test in the simulator and in Verilator at both builds,
and the whole-chain tests at both builds, where the full-size whole-chain
tests run in the simulator only. On a clean clone with 8 cores, `.ci/run`
passed all 185 runs in 9 minutes 53 seconds. The verification document
(`doc/verification.rst`) gives the formal, coverage and mutant results in
detail.

## 6. Known issues

Each line below is a missed target, a feature not yet built or a check that
does not run yet, with its reason.

- Timing: the detector's branch-metric pipeline misses 400 MHz by 13 ps in
  one engine and by 39 ps in the full-size design, by the layout estimate of
  `make synth`. Five restructurings landed between 7 and 96 ps short; the
  add-compare-select loop meets with 861 ps to spare.
- `make synth` of the full size needs about 15 GB of memory and was stopped
  for lack of memory while it wrote its reports, after the estimate above.
- `make pnr` is not set up: no layout, no equivalence check of a routed
  netlist and no run of the synthesized netlist from an unknown state.
- Not built: equalizer tracking (pilot-aided LMS with leakage) and divergence
  detection in `orm_tap`, the least-squares target fit in `orm_tgt`, and the
  per-superframe snapshots, SNR estimates and interrupt thresholds of
  `orm_mon`. `CTRL.retrain` has no effect yet, because `orm_tap` takes no
  retrain request.
- Not measured: the accuracy target (hard-decision BER within 0.3 dB of the
  floating-point max-log-MAP at a BER of 2e-2 over 400,000 bits) and the
  recovery targets (pi/2 phase step, 1,000 blanked symbols).
- Not yet tested at the top level: a slip just before a pilot run, an offset
  at the 400 MHz edge, a preamble corrupted by noise bursts in flywheel,
  blanking, loss of frame and the pilot-check loss of frame. The unit tests
  cover the pi/2 step, the unmatched preamble and loss of frame in their
  units.
- The whole-chain 2-tap and commit tests set `lof_pilot_run` to 0, because
  the model's pilot checks fail in long runs of those cases with the reset
  value of `pilot_err_thr`.
- The reset target (1, 0.5, 0.25) suits the faster-than-Nyquist channel
  poorly: a least-squares equalizer leaves a residual variance of about 0.4
  even at 30 dB Es/N0 (acceleration 0.85).
- The empty chain is detected by an idle timer in `orm_top` (no beat on any
  link for 1,024 clocks while the framer hunts), not by each unit reporting
  what it holds.
- The full-size whole-chain tests run in the simulator only, because their
  Verilator model takes over 20 minutes to build. Verilator runs the same
  testbench at the reduced build.
- The reduced build's latency, 578 clocks, is above the architecture's
  estimate of about 470 clocks (the 400-clock limit applies to the full size).
- Formal proofs, coverage and mutant runs are not part of continuous
  integration yet. Seven mutants survive (m01, m06, m11, m12, m22, m23 and
  m28) and need new tests or equivalence proofs. Coverage has no data from
  the whole-chain testbench yet.
