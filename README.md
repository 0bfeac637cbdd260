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
| `make accuracy-floor`    | BER floor of pilot-only carrier phase (floating point)           |
| `make model-test`        | Self-tests of the Python model (outside CI, under a minute)      |
| `make regs`              | C register header `sw/orm_regs.h` from its register table        |
| `make regs-check`        | Header and register package against the register table          |
| `make synth`             | Full-size synthesis and timing at the slow corner, 400 MHz       |
| `make synth-bcjr`        | Synthesis and timing of the detector array, engine kept          |
| `make synth-unit UNIT=m` | Synthesis and timing of module `m` at full size, with `PARAMS`   |
| `make pnr UNIT=m`        | Layout of module `m` at full size, timed at both corners         |
| `make eqcheck UNIT=m`    | Synthesized netlist of `m` against the RTL                       |
| `make eqcheck-routed UNIT=m` | Routed netlist of `m` (from `make pnr`) against the RTL      |
| `make gls UNIT=m`        | The unit's full-size test on its synthesized netlist, from X     |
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
| `GLS_TEST`             | first full-size unit test     | Test that `make gls` runs on the netlist         |
| `PNR_TIMEOUT`          | `7200`                        | Seconds for the layout flow                      |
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
| Accuracy, gap to floating-point max-log-MAP at 2e-2    | 4.98 dB at 0.85, 2.67 dB at 0.9 (limit 0.3)                                | `make accuracy`                                        |
| Accuracy, detector alone, same input and taps          | -0.02 dB at 0.85, 0.00 dB at 0.9                                           | `make accuracy`                                        |
| Floor of pilot-only phase, same reference and point    | 0.85 dB at 0.85, 0.49 dB at 0.9                                            | `make accuracy-floor`                                  |
| Full-size synthesis, flat                              | 5,361,281 cells, 917,650 registers, 906,320 um2, 15.0 GB, 15 min           | `make synth`                                           |
| Full-size timing, every path by the estimate           | met, 40 ps slack, TNS 0                                                    | `make synth`                                           |
| Full-size timing, ideal clocks before buffering        | WNS -255 ps (detector setup loader product), TNS -294 ns                   | `make synth`                                           |
| Detector array `orm_bcjr`, engine kept, whole timed    | 3,917,852 cells, 688,623 um2, met, 4 ps slack, TNS 0                       | `make synth-bcjr`                                      |
| Detector array, ideal clocks before buffering          | WNS -319 ps (setup loader product), TNS -402 ns                            | `make synth-bcjr`                                      |
| One detector engine                                    | 394,256 cells, met, 50 ps slack                                            | `make synth-unit UNIT=orm_bcjr_engine`                 |
| `orm_tap` at full size                                 | 393,843 cells, met, 5 ps slack                                             | `make synth-unit UNIT=orm_tap`                         |
| `orm_tgt` at full size                                 | 36,274 cells, met, 33 ps slack                                             | `make synth-unit UNIT=orm_tgt`                         |
| `orm_mon`, `orm_csr` at full size                      | met, 4 ps and 522 ps slack                                                 | `make synth-unit UNIT=orm_mon`, `UNIT=orm_csr`         |
| `orm_meq` at full size                                 | 525,784 cells, met, 13 ps slack                                            | `make synth-unit UNIT=orm_meq`                         |
| `orm_frm` at full size                                 | 98,363 cells, met, 71 ps slack; ideal clocks WNS -63 ps                    | `make synth-unit UNIT=orm_frm`                         |
| `orm_cfo` at full size                                 | 90,565 cells, met, 64 ps slack; ideal clocks WNS -77 ps                    | `make synth-unit UNIT=orm_cfo`                         |
| `orm_llr` layout, full size, 2,500 ps                  | setup +869.6 ps slow, +1,484.9 ps fast; hold +58.0 ps, +2.0 ps; 0 DRC; 47.6 % utilization, die 15,667 um2 | `make pnr UNIT=orm_llr`        |
| `orm_cfo` layout, full size, 2,500 ps                  | setup +368.3 ps slow, +1,312.6 ps fast; hold +44.3 ps, +12.7 ps; 0 DRC; 43.5 % utilization, die 32,654 um2 | `make pnr UNIT=orm_cfo`        |
| `orm_llr`, `orm_cfo` equivalence                       | synthesized and routed netlists proved equal to the RTL                    | `make eqcheck`, `make eqcheck-routed` with `UNIT=`     |
| `orm_llr`, `orm_cfo` netlist runs from X               | `llr_full`, `llr_full_ready`, `llr_full_stall`, `cfo_coarse_full`, `cfo_fine_full`, `cfo_coarse_gaps_full` pass | `make gls UNIT=orm_llr` (and `GLS_TEST=`) |
| `orm_cpr` at full size (before its energy outputs)     | 127,955 cells, met, 101 ps slack                                           | `make synth-unit UNIT=orm_cpr`                         |
| Line and branch coverage, 17 tests, reduced build      | 93.1 % lines, 92.6 % branches                                              | `make coverage`                                        |
| Formal proofs                                          | all proved; dispatch, queue and registers rerun                            | `make formal`                                          |
| Mutants (30 deliberate test bugs)                      | 24 killed, 3 equivalent, 2 waived, 1 not proved                            | `make mutants`                                         |

The full size, the detector array and engine, `orm_frm`, `orm_cfo`,
`orm_llr` and the coverage were measured on the RTL of this release. The
other unit timing figures come from earlier RTL of those units, which has not
changed since, except `orm_cpr`, measured before its energy outputs were
added. Of the formal proofs, the dispatch, ping-pong queue, register commit
and framer sync proofs were run on the final RTL. The verification document
(`doc/verification.rst`) gives the formal, coverage, mutant and accuracy
results in detail.

Continuous integration (`make lint test elab mutants-ci`) runs every unit test
in the simulator and in Verilator at both builds, 25 whole-chain tests (the
full-size one in the simulator only) and every mutant recorded as killed or
equivalent. The other 25 whole-chain tests run in `make test-long`, because
the whole-chain model takes up to four minutes of CPU time a test to write
its expected files (58 s for the generation command of
`make test TESTS=top_clean_reduced`, 159 s before the model was made faster,
with the same output).

On a clean clone with an empty HOME and 8 cores, `.ci/run` passed in
24 minutes, using 121 CPU-minutes, while `make test-long` ran beside it with
three jobs. The 122 tests gave 242 passing runs, `make elab` reported no
warning, and `make mutants-ci` gave 24 killed, 3 equivalent and 3 left out.
The run kept 7 GB of the build folder. A machine with two cores should take
about 65 minutes, which is an estimate from the CPU time; no run on two cores
has been made. `make test-long` passed its 25 tests (31 runs, the full-size
ones in the simulator only) in 18 minutes on the same tree.

## 6. Known issues

Each line below is a missed target, a failing test, a feature not yet built
or a check that does not run yet, with its reason.

- Accuracy target missed: the RTL crosses BER 2e-2 at 20.62 dB (0.85) and
  16.76 dB (0.9), the floating-point reference at 15.64 dB and 14.09 dB, a
  gap of 4.98 dB and 2.67 dB against the 0.3 dB limit. The sweep ran with
  the least-squares targets and faster loop settings than the reset values.
  The loss lies ahead of the detector: the floating-point detector on the
  chain's own detector input crosses within 0.02 dB of the RTL, and no unit
  departs from the specification. With the reset loop settings the equalizer stays well
  above a least-squares equalizer on the same samples, because the
  acquisition keeps the first LMS pass under `acq_mse_thr`, the tracking step
  of 2^-20 settles over several superframes and the leak holds the gain
  below one. Carrier recovery with `cpr_span` 4 adds a loss of its own at
  100 kHz. A faster tracking step, a weaker leak, a span of 0 or 1 and
  larger fine-loop gains recover much of this in the model, but the reset
  values are not changed yet. The measurement's reference removes the true
  carrier phase of every sample, and even exact phases at the pilots,
  interpolated across each segment, cost 0.85 dB at 0.85 and 0.49 dB at 0.9
  at 2e-2 with 100 kHz (`make accuracy-floor`), so no pilot-only recovery can
  meet the limit against that reference.
- Pilot checks and slips with the reset settings: a check reads one known
  position of each polarization with the 3-tap target, so it is noisy, and
  with the equalizer's error above a `pilot_err_thr` of 1.0 fails often. The
  coarse estimate is biased by the faster-than-Nyquist ISI of the preamble,
  the reset fine-loop gains leave the resulting phase ramp for superframes,
  and the smoothing, whose residuals are taken modulo a quarter turn against
  one reference boundary, then piles two steps into one segment next to a
  boundary without a raw phase or across a span of 4. Above 45 degrees such
  a step is taken as a quadrant slip, which is the slip seen on a clean
  channel.
- `top_latepilot_reduced` runs with a matched training target, faster loops
  and `pilot_err_thr` 2.0, because with the reset settings valid segments
  fail the check of `lof_pilot_run` 1.
- `top_commit_*` run with `lof_pilot_run` at 0: their committed targets, near
  (1, 0.5, 0.25), can't be reached at acceleration 0.9, so about half the
  checks fail (up to 15 in a row at the reduced build and 20 at full size,
  against the reset value of 16).
- Timing: full-size synthesis and the detector array meet 2,500 ps by the
  estimate, which times every path, but the array's margin is only 4 ps
  (`make synth-bcjr`). Before buffering, the ideal-clock reports miss by
  255 ps (full size) and 319 ps (array), both in the products of the
  detector's setup loader, whose scale bits each drive over a hundred
  multiplier inputs. The estimate counts the buffers that layout will add
  there. Unit margins by the estimate are small everywhere (`orm_mon` 4 ps,
  `orm_tap` 5 ps) because synthesis aims at the whole period and trades any
  spare time for area. Aiming at 0.9 of the period gave `orm_frm` 271 ps
  and `orm_mon` 251 ps on the same RTL in a trial that is not part of the
  flow. Two restructurings of `orm_mon` (3 ps and 8 ps) were not kept.
- Layout, equivalence and netlist runs work one unit at a time at full size.
  Only `orm_llr` and `orm_cfo` have been laid out, proved and run from X.
  The other units, the detector engine (394,000 cells), the reduced build and
  the whole design have not been through `make pnr` or `make eqcheck`, and no
  top-level test has run on a netlist. The netlist runs use typical-corner
  cell models without timing. The macros are compared at their pins only.
  The fast-corner hold slack of `orm_llr` is 2.0 ps after the flow's repair,
  and those paths were not examined. `orm_bcjr_engine` has no testbench of
  its own, so `make gls` refuses it.
- Mutants: m22 (`orm_cpr_smooth` flag set by reset) is equivalent by
  argument, but neither its equivalence job (nine weight-product partitions
  time out) nor an induction proof of a miter closes, so it is recorded as not
  proved. m12 and m27 are waived, with the reasons in the verification
  document.
- Continuous integration runs 25 of the 50 whole-chain tests. The rest,
  including every full-size whole-chain test but `top_clean_full`, run in
  `make test-long`. The CI time on two cores is an estimate; no run on two
  cores has been made.
- Coverage and formal proofs are not part of continuous integration.
  Coverage (`make coverage`) is below 90 % in the RAM wrappers (one branch is
  built at a given size), in `orm_tgt` (63.6 % of lines, because no test of
  the coverage set runs the least-squares fit) and in one branch of
  `orm_top` (the idle count of an empty chain). The coverage set has one
  test a unit, so the tap retrain and touched-unit paths, loss of frame in
  `orm_frm_sync` and the output skid register under back pressure count as
  missed although other tests run them. Full size was not measured.
- `top_epoch_reduced` runs in the simulator only, and has no full-size twin.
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
  within `IDLE_END` clocks and in tag order, is taken as the same stream
  (the framer's `offsets` unit case gives 9 framer streams that the carrier
  model joins into one). The framer now marks the stream end
  (`o_stream_end`), but `orm_top` leaves it unconnected: `orm_meq` must pass
  it on to `orm_cpr`, whose stream rule, model and RTL must change together.
- Reset loop settings: the model at 0.85 and 17 dB improves from BER 0.073
  to 0.042 with `mu_trk_log2` 10, `leak_log2` 15, `cpr_span` 0, `cfo_kp`
  0x40 and `cfo_ki` 0x80, which the accuracy tests use. The reset values are
  not changed, because every whole-chain test would change with them. No
  single `acq_mse_thr` suits both 18 dB and 30 dB, so the acquisition's
  stopping rule needs a change of the specification.
- The preamble-corner function is defined locally in `orm_tgt_acc`, and its
  known-symbol loop is written again in `orm_cpr_corr` (a variant in
  `orm_cpr_nrg`). A shared package function needs a bit-vector index: the
  integer-indexed `orm_pre_corner` made the solver's range assertions fail in
  the simulator when it was tried.
- The empty-chain assertion of `orm_top` is exercised only after reset,
  because no test hunts with beats still in flight.
- The full-size whole-chain tests run in the simulator only, because their
  Verilator model takes over 20 minutes to build.
- The reset target (1, 0.5, 0.25) suits the faster-than-Nyquist channel
  poorly. The accuracy measurement uses the least-squares target of each
  acceleration instead, (1, 0.60, -0.27) at 0.85 and (1, 0.41, -0.37) at 0.9,
  fitted jointly with an 11-tap equalizer. The earlier 0.85 target
  (1, 1.18, 0.23) cost the reference about 1.3 dB.
