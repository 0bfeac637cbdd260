#!/usr/bin/env python3
# =============================================================================
# gen_tap.py : stimulus and expected outputs of the orm_tap testbench
# =============================================================================
"""Writes the files that tb_orm_tap reads, one value a token.

meta.txt           SYM_PER_CLK, clocks, swaps, events, coarse requests,
                   level checks, side inputs
stim.txt           one line a clock from the first clock after reset:
                   i_valid, i_tag (tag word), i_stream_end, i_coarse_valid,
                   i_coarse_df, i_coarse_epoch, the committed mu_acq_log2,
                   acq_max_pass, acq_mse_thr, train_three_tap, train_h[0..2],
                   mu_trk_log2, leak_log2, div_mse_thr, div_run, dd_en,
                   mu_dd_log2, level check flag, then the X and Y samples 0
                   to 2 * SYM_PER_CLK - 1, real part then imaginary part
side.txt           one line an input of orm_meq, orm_cpr or orm_csr, in clock
                   order: clock, kind, then by kind
                   1 regressor: segment ID, 13 X then 13 Y samples, re, im
                   2 link E beat: tag word, X then Y symbols, re, im, then
                     the phase T of each symbol
                   3 report: segment, epoch, good, pilot MSE, T(94), T(95),
                     slip
                   4 CTRL.retrain pulse
                   5 tracking target: bank, state count, c[d][j] for d 0..3
                     and j 0..2
                   6 committed target registers: tgt_ls_mode, tgt_three_tap,
                     tgt_h[d][j] for d 0..3 and j 0..2
                   7 decision beat of orm_bcjr: tag word, then dec[d][m] for
                     d 0..3 and m 0 to SYM_PER_CLK - 1, level indices
expect_swaps.txt   one line a swap that orm_meq carries out: segment ID,
                   quality, o_mse at the request (-1 when not checked), then
                   the standby set h[p][q][k] for p, q and k in that order,
                   real part then imaginary part
expect_events.txt  1 for o_ev_acq_done, 2 for o_ev_acq_fail and 3 for
                   o_ev_diverge, in order (fail before diverge on one clock)
expect_levels.txt  o_retrain, whether o_swap_req must be low, and
                   o_pilot_hold, at each clock whose check flag is set (-1 for
                   a level not checked there)

The bench stands in for orm_meq: it acknowledges a request on the clock
after the first beat of the named segment enters.  Link C comes from the
orm_cfo model of channel beats, and each coarse estimate reaches the unit
COARSE_DELAY clocks after the last beat of its preamble.  In the tracking
cases the generator stands in for orm_cpr and orm_bcjr: the report of a
segment comes RPT_CLOCKS after its first beat, with a carrier phase
estimated from the equalizer output of the active set, the link E beats of
the segment end ROT_LEAD clocks before it, and its decisions, which the
detector model takes from those beats, start BCJR_LAT clocks after the last
of them.
"""

import argparse
import pathlib
import sys
from dataclasses import dataclass, field

import numpy as np

import gen_cfo
from ormoc import bcjr
from ormoc import cfo
from ormoc import channel
from ormoc import common_ref
from ormoc import fixed
from ormoc import frame
from ormoc import cpr
from ormoc import meq
from ormoc import tag
from ormoc import tap
from ormoc import tgt

CASES = ("acq", "fail", "track", "diverge", "retrain", "blank", "stop", "low", "target",
         "gap", "monic", "fixed", "refix", "dd", "ddskip", "ddgap", "ddclean", "fixtrain",
         "phase", "retardance")
TRACKING_CASES = ("fail", "track", "diverge", "retrain", "blank", "low", "target", "gap",
                  "monic", "fixed", "refix", "dd", "ddskip", "ddgap", "ddclean", "fixtrain")

LEAD_CLOCKS   = 16
STREAM_GAP    = 40
END_DELAY     = 2
LEVEL_CHECK   = 12
DRAIN_CLOCKS  = 60
COARSE_DELAY  = 19
STALE_DELAY   = 12
STOP_CLOCKS   = 124            # the phase step and pass 1 at full size
# Phase case: a line whose response is the reset training target, without
# rotation or offset, simulated at PHASE_SIMULATED and run in the model alone at
# every eighth of a turn. Each phase has a stream of its own after reset, as
# the NCO state that one stream leaves would turn the next capture. Rounding
# moves the acquired MSE of a turned start by under 20 %.
PHASE_SIMULATED = 162.0        # degrees
PHASE_SWEEP    = tuple(range(0, 360, 45))
PHASE_SNR_DB   = 30.0
PHASE_LEVEL_DB = -10.0         # rms of a real component below the input limit
PHASE_SEED     = 61
PHASE_MSE_RATIO = 1.5          # acquired MSE at any phase over that at phase 0
# Retardance case: the same line behind a polarization rotation whose
# retardance leaves the two phases near half a turn apart, then with one
# polarization silent, each way round. Degrees throughout.
RET_JONES     = (172.0, 20.0, 60.0)  # retardance, rotation, azimuth
RET_PHASES    = (100.0, 240.0, 30.0)
RET_SEEDS     = (67, 68, 69)
RET_TOLERANCE = 16             # A_0 - A_1 against -d, 2^-10 turn
RET_LIVE_MIN  = 64             # live angle away from 0, 2^-10 turn
MHZ           = 1e6
RGR_DELAY     = 1
ROT_LEAD      = 4
BCJR_LAT      = 110             # last detector input beat to its first output beat
DEC_SCALE     = 8 << bcjr.SCALE_FRAC
DEC_ERRORS    = 0.02            # decision errors planted in the dd case
# The noiseless case runs until the taps settle and then checks two superframes.
CLEAN_SUPERFRAMES = 5
CLEAN_CHECKED     = 2
LOOP_ROUNDS   = 20
# The requirements give no rotation speed. At the reset step the model holds
# 1e5 rad/s at both sizes, and loses 2e5 rad/s at full size and 3e5 reduced.
DRIFT_RATE    = 1.0e5     # rad/s
MSE_SHIFT     = {1: 5, 0: 6}  # pilot MSE, by the tracking target's state count
GAP_CLOCKS    = 1500           # above the carrier unit's IDLE_END of 256
DRAIN_LEAD    = 256 + 12       # gap clocks before a drained report
GAP_WAITING   = 4              # updates waiting in the gap, above the 2 or 3 of steady state

# Tracking starts at segment 124 at full size and 32 in the reduced build
MIN_UPDATES   = {8: 12, 2: 40}

SIDE_RGR      = 1
SIDE_ROT      = 2
SIDE_REPORT   = 3
SIDE_RETRAIN  = 4
SIDE_TRK_BANK = 5
SIDE_TGT_CFG  = 6
SIDE_DEC      = 7

# Fixed target taps of the fixed-mode cases, X I, X Q, Y I and Y Q, none of
# them the training target
FIXED_THREE = ((128, 56, -32), (120, 60, -36), (112, 52, -30), (128, 48, -24))
FIXED_TWO   = ((128, 72, -40), (124, 80, 20), (116, 64, 0), (128, 88, -8))
FIXED_NEW   = ((116, 70, -24), (128, 76, -28), (124, 60, -40), (110, 58, -34))

# Es/N0 at which the floating-point reference crosses BER 2e-2 at 0.85
LOW_ES_N0_DB = 15.6

# Configuration fields on every stimulus line; the target registers go by side input
STIM_FIELDS = tap.CFG_FIELDS[:11] + ("dd_en", "mu_dd_log2")

# The bench starts with these target registers, so every case does.
TGT_START = {"tgt_ls_mode": 1, "tgt_three_tap": 1, **{name: 0 for name in tap.TGT_H}}


# =============================================================================
# Cases
# =============================================================================

@dataclass
class StreamSpec:
    offset_hz: float
    superframes: int
    end_segments: int
    cfg: list                       # one dict a superframe
    seed: int
    stale: list = field(default_factory=list)  # superframes with a stale estimate first
    drift: float = 0.0              # rad/s of a drifting rotation
    jump: tuple | None = None       # (superframe, segment) of a rotation jump
    touched: list = field(default_factory=list)  # (superframe, first segment, count)
    retrain_at: list = field(default_factory=list)  # (superframe, segment) of CTRL.retrain
    hold: int = 0                   # idle clocks before the first touched unit
    es_n0_db: float | None = gen_cfo.ES_N0_DB   # None for a noiseless channel
    gap: tuple | None = None        # (superframe, segment, idle clocks) before that segment
    fitted: dict = field(default_factory=dict)  # superframe: target set rows (4 x 3)
    drift_from: int = 0             # segment of superframe 0 at which the drift starts
    invalid: list = field(default_factory=list)   # (superframe, segment) left invalid by orm_cpr
    dropped: list = field(default_factory=list)   # (superframe, segment) without decisions
    slipped: list = field(default_factory=list)   # (superframe, segment) reported with a slip
    wrong: float = 0.0              # probability of a planted decision error
    tau: float = 0.85               # acceleration
    carrier_phase: float | None = None  # radians, None for a random phase and rotation
    jones: tuple | None = None      # retardance, rotation and azimuth in degrees
    silent: int | None = None       # polarization without signal or noise


def last_slot(g, passes):
    return tap.ACQ_FIRST_SLOT[g.sym_per_clk] + (passes - 1) * tap.ACQ_SLOT_STEP[g.sym_per_clk]


def case_specs(name, g):
    # A divergence run of 16, half the reset value, makes the no-divergence
    # checks of the tracking cases stricter.
    default = dict(tap.DEFAULT_CFG, **TGT_START, div_run=16)
    passes = default["acq_max_pass"]
    if name == "acq":
        # every pass count from 1 up, a large step that saturates, a cut stream
        two_tap = dict(default, train_three_tap=0, train_h0=120, train_h1=70, train_h2=-300,
                       acq_max_pass=0)
        negative = dict(default, train_h0=128, train_h1=91, train_h2=-33, acq_max_pass=6,
                        mu_acq_log2=3)
        large = dict(default, acq_max_pass=3, mu_acq_log2=0)
        return [StreamSpec(250 * MHZ, 1, last_slot(g, passes) + 3, [default], 31),
                StreamSpec(-180 * MHZ, 1, last_slot(g, 2) + 1, [default], 32, stale=[0]),
                StreamSpec(0.0, 1, last_slot(g, 1) + 2, [two_tap], 33),
                StreamSpec(90 * MHZ, 1, last_slot(g, 6) + 2, [negative], 39),
                StreamSpec(-40 * MHZ, 1, last_slot(g, 3) + 2, [large], 38)]
    if name == "stop":
        return stop_specs(g, default)
    if name == "phase":
        return [phase_spec(g, default, PHASE_SIMULATED)]
    if name == "retardance":
        return retardance_specs(g, default)
    return tracking_specs(name, g, default)


def phase_spec(g, default, degrees):
    return StreamSpec(0.0, 1, last_slot(g, default["acq_max_pass"]) + 3, [default], PHASE_SEED,
                      carrier_phase=np.radians(degrees))


def retardance_specs(g, default):
    """A stream behind the rotation RET_JONES, then one with Y silent and one
    with X silent."""
    specs = [phase_spec(g, default, degrees) for degrees in RET_PHASES]
    for spec, seed in zip(specs, RET_SEEDS):
        spec.seed = seed
    specs[0].jones = RET_JONES
    specs[1].silent = 1
    specs[2].silent = 0
    return specs


def stop_specs(g, default):
    """Segment 0 of each stream is touched, its first beat arriving one more
    clock after the coarse estimate than in the stream before, so that the
    touched units stop the phase step and the first pass at every clock of
    them.  A last stream acquires as usual."""
    specs = [StreamSpec(-70 * MHZ, 1, 3, [default], 50 + step, touched=[(0, 0, 1)],
                        hold=COARSE_DELAY + step)
             for step in range(STOP_CLOCKS)]
    return specs + [StreamSpec(250 * MHZ, 1, last_slot(g, default["acq_max_pass"]) + 3,
                               [default], 31)]


def tracking_specs(name, g, default):
    """Streams of the tracking cases.  Each acquires on its first preamble."""
    if name == "track":
        # a drift that held taps do not survive; the leak and step change by superframe
        # A step four times the reset one keeps the reset leak, which at 2^-10 would
        # shrink the taps against the normalized step. The leak then goes off at the
        # reset step.
        faster = dict(default, mu_trk_log2=7, leak_log2=15)
        no_leak = dict(default, mu_trk_log2=9, leak_log2=0)
        two_tap = dict(default, train_three_tap=0, train_h0=120, train_h1=70)
        # The drift starts at the acquired swap: the full-size swap comes 123
        # segments after the captured preamble, and a set acquired before such
        # a drift fails the pilot check.
        swap = last_slot(g, default["acq_max_pass"])
        return [StreamSpec(60 * MHZ, 3, 40, [default, faster, no_leak], 41, drift=DRIFT_RATE,
                           drift_from=swap),
                StreamSpec(-90 * MHZ, 2, 20, [two_tap, two_tap], 42, drift=-DRIFT_RATE,
                           drift_from=swap)]
    if name == "fail":
        # a step too small to acquire fails the check; the next preamble acquires
        weak = dict(default, mu_acq_log2=15, acq_max_pass=1)
        return [StreamSpec(120 * MHZ, 4, 40, [weak, default, default, default], 34)]
    if name == "diverge":
        # a rotation jump that tracking can't follow, a short run, then the count off
        short = dict(default, div_run=6, div_mse_thr=0x0400)
        off = dict(short, div_run=0)
        return [StreamSpec(100 * MHZ, 3, 30, [short, short, short], 43, jump=(1, 20)),
                StreamSpec(-60 * MHZ, 2, 40, [off, off], 44, jump=(1, 20))]
    if name == "retrain":
        # pulses in TRACK are taken, pulses while acquiring or waiting are ignored
        return [StreamSpec(80 * MHZ, 4, 30, [default] * 4, 45,
                           retrain_at=[(0, 1), (1, 30), (1, 60), (2, 125)])]
    if name == "low":
        # the lowest operating Es/N0 and a noiseless channel both pass the check
        return [StreamSpec(150 * MHZ, 2, 60, [default] * 2, 47, es_n0_db=LOW_ES_N0_DB),
                StreamSpec(-250 * MHZ, 2, 60, [default] * 2, 48, es_n0_db=None)]
    if name == "target":
        # training target, state count and fixed taps changed by commits, one of them
        # while a retrain waits for its swap: the pulse is taken by a report that
        # arrives before the change and whose swap falls after it
        new_h = dict(default, train_h1=80, train_h2=-30)
        fixed = dict(default, tgt_ls_mode=0,
                     **{f"tgt_h{d}{k}": v for d in range(tap.NUM_DIM)
                        for k, v in enumerate((128, 64, -40))})
        fixed_new = dict(fixed, tgt_h21=50)
        fixed_two = dict(fixed_new, tgt_three_tap=0)
        ls_same = dict(new_h, **{name: 7 for name in tap.TGT_H})
        return [StreamSpec(70 * MHZ, 4, 40, [default, default, new_h, ls_same], 49),
                StreamSpec(-30 * MHZ, 4, 40, [fixed, fixed, fixed_new, fixed_two], 50,
                           retrain_at=[(1, 112 if g.sym_per_clk == 8 else 118)])]
    if name == "gap":
        # an idle gap longer than the carrier unit's drain threshold in mid-tracking,
        # at a segment boundary
        return [StreamSpec(-110 * MHZ, 2, 60, [default] * 2, 51, gap=(1, 40, GAP_CLOCKS)),
                StreamSpec(45 * MHZ, 2, 60, [default] * 2, 52, gap=(1, 0, GAP_CLOCKS))]
    if name == "monic":
        # tracking toward fitted sets: monic per dimension, a 2-tap set, a weak H[0].
        # The 2-tap set and the weak leading taps make targets that the taps take
        # a while to follow, so divergence is off in their superframes.
        fit_a = ((100, 60, -30), (100, 58, -31), (110, 70, -20), (112, 69, -22))
        fit_b = ((90, 50, 0), (92, 52, 0), (80, 30, 0), (78, 31, 0))
        fit_c = ((20, 100, -30), (128, 60, -42), (255, 130, -80), (31, 0, 0))
        loose = dict(default, div_run=0)
        return [StreamSpec(20 * MHZ, 4, 40, [default, default, loose, loose], 53,
                           fitted={1: (1, fit_a), 2: (0, fit_b), 3: (1, fit_c)})]
    if name == "fixtrain":
        # fixed mode: commits of another training target, then of two training
        # taps, leave tracking alone
        three = dict(default, tgt_ls_mode=0,
                     **{f"tgt_h{d}{k}": FIXED_THREE[d][k] for d in range(tap.NUM_DIM)
                        for k in range(tap.TGT_TAPS)})
        train = dict(three, train_h1=90, train_h2=-20)
        two = dict(train, train_three_tap=0)
        return [StreamSpec(-60 * MHZ, 3, 60, [three, train, two], 66)]
    if name in ("fixed", "refix"):
        # fixed mode: acquisition trains toward tgt_h made monic, not train_h
        def fixed_cfg(rows, three):
            return dict(default, tgt_ls_mode=0, tgt_three_tap=three,
                        **{f"tgt_h{d}{k}": rows[d][k] for d in range(tap.NUM_DIM)
                           for k in range(tap.TGT_TAPS)})
        three = fixed_cfg(FIXED_THREE, 1)
        if name == "fixed":
            two = fixed_cfg(FIXED_TWO, 0)
            return [StreamSpec(-120 * MHZ, 2, 40, [three, three], 54),
                    StreamSpec(160 * MHZ, 2, 40, [two, two], 55)]
        # A commit of new fixed taps in tracking retrains toward them. The
        # reduced build tracks long enough in the first superframe, and its
        # stream is kept short because the generator's run time grows faster
        # than the stream.
        new = fixed_cfg(FIXED_NEW, 1)
        if g.sym_per_clk == 8:
            return [StreamSpec(40 * MHZ, 5, 40, [three, three, new, new, new], 56)]
        return [StreamSpec(40 * MHZ, 3, 60, [three, new, new], 56)]
    if name == "dd":
        # planted decision errors, the data terms off for a superframe, then a
        # smaller data step
        off = dict(default, dd_en=0)
        smaller = dict(default, mu_dd_log2=default["mu_dd_log2"] + 1)
        return [StreamSpec(70 * MHZ, 4, 40, [default, default, off, smaller], 61,
                           wrong=DEC_ERRORS)]
    if name == "ddskip":
        # invalid, dropped and slipped segments, two invalid and two slipped
        # in a row, then a retrain whose queued updates still apply.  A dropped
        # segment's update forms only with the next segment's decisions, so no
        # two dropped segments are adjacent.
        skipped = [(1, 10), (1, 50), (2, 3)]
        return [StreamSpec(-50 * MHZ, 4, 40, [default] * 4, 62,
                           invalid=[(1, 20), (1, 21), (2, 70)],
                           dropped=skipped, slipped=[(1, 30), (1, 31), (2, 60)],
                           retrain_at=[(2, 90)])]
    if name == "ddgap":
        # a long gap in mid-tracking with data terms, and one at a segment boundary
        return [StreamSpec(-110 * MHZ, 2, 60, [default] * 2, 63, gap=(1, 40, GAP_CLOCKS)),
                StreamSpec(45 * MHZ, 2, 60, [default] * 2, 64, gap=(1, 0, GAP_CLOCKS))]
    if name == "ddclean":
        # a noiseless channel at 0.9, where the taps settle within the run:
        # every decision is the symbol sent
        return [StreamSpec(-230 * MHZ, CLEAN_SUPERFRAMES, 60, [default] * CLEAN_SUPERFRAMES, 65,
                           es_n0_db=None, tau=0.9)]
    # touched segments in tracking, during an acquisition and two in a row
    return [StreamSpec(-150 * MHZ, 4, 127, [default] * 4, 46,
                       touched=[(1, 60, 3), (2, 5, 1), (2, 90, 1), (2, 91, 1)])]


@dataclass
class Case:
    geometry: cfo.Geometry
    streams: list                  # link C Beats
    cfg: list                      # per stream, dict of arrays by beat
    coarse: list                   # tap.Coarse, the stale ones included
    stale: set
    holds: dict = field(default_factory=dict)  # stream: (beat, idle clocks before it)


def build_case(name, g, seed, specs=None):
    rng = np.random.default_rng(seed * 7907 + CASES.index(name))
    epoch = 1
    raw_streams = []
    requests = []
    cfg = []
    holds = {}
    specs = case_specs(name, g) if specs is None else specs
    for number, spec in enumerate(specs):
        matched = [1] * spec.superframes
        tags, pilots, hist = cfo.stream_tags(g, rng, spec.superframes, epoch, matched,
                                             spec.end_segments, good_probability=1.0)
        for superframe, segment, units in spec.touched:
            first = superframe * g.sf_beats + g.pre_beats + segment * g.seg_beats
            tags[first:first + units * g.seg_beats, 7] = 0
            if spec.hold:
                holds[number] = (first, spec.hold)
        epoch = (epoch + spec.superframes) % 4
        if spec.carrier_phase is None:
            source = gen_cfo.Stream(spec.offset_hz, spec.superframes, spec.end_segments,
                                    matched, [cfo.SYNC_VERIFY], seed * 100 + spec.seed)
            x, y = gen_cfo.channel_beats(g, source, len(tags))
        else:
            x, y = phase_beats(g, spec, seed, len(tags))
        raw_streams.append(cfo.Beats(tags, pilots, hist, x, y))
        starts = gen_cfo.segment_starts(raw_streams[-1])
        for index in range(1, spec.superframes):
            requests.append((number, int(starts[(index - 1) * cfo.SEG_PER_SF + 100])))
        table = {key: np.array([sf[key] for sf in spec.cfg]) for key in tap.CFG_FIELDS}
        cfg.append({key: np.repeat(values, g.sf_beats)[:len(tags)]
                    for key, values in table.items()})

    kp_ki = [np.tile([0x10, 0x02], (len(beats), 1)) for beats in raw_streams]
    derotated = cfo.run(g, raw_streams, kp_ki, requests)
    coarse = []
    stale = set()
    for number, spec in enumerate(specs):
        for df, item_epoch, stream, b in derotated.coarse:
            if stream != number:
                continue
            index = b // g.sf_beats
            if index in spec.stale:
                stale_item = tap.Coarse(stream, b, df, (item_epoch - 1) % 4)
                coarse.append(stale_item)
                stale.add(len(coarse) - 1)
            coarse.append(tap.Coarse(stream, b, df, item_epoch))
    return Case(g, derotated.streams, cfg, coarse, stale, holds)


def phase_beats(g, spec, seed, count):
    """Beats of a Nyquist line filtered by the reset training target at the
    symbol spacing, at the spec's carrier phase, with white noise at
    PHASE_SNR_DB per sample and the spec's rotation, scaled to PHASE_LEVEL_DB.
    Streams of one seed carry the same symbols and noise."""
    rotation = None
    if spec.jones is not None:
        rotation = channel.retarded_rotation(*np.radians(spec.jones))
    _, truth = channel.generate(seed * 100 + spec.seed, count * g.sym_per_clk,
                                sym_per_clk=g.sym_per_clk, tau=1.0, rotation=rotation,
                                freq_offset=spec.offset_hz, phase=spec.carrier_phase)
    clean = np.stack([truth.samples_x, truth.samples_y])
    line = np.zeros_like(clean)
    for k, h in enumerate(tap.RESET_H):
        line[:, 2 * k:] += h / 128.0 * clean[:, :clean.shape[1] - 2 * k]

    rng = np.random.default_rng([seed, spec.seed])
    sigma = np.sqrt(np.mean(np.abs(line) ** 2) / 10.0 ** (PHASE_SNR_DB / 10.0) / 2.0)
    line += sigma * (rng.normal(size=line.shape) + 1j * rng.normal(size=line.shape))

    components = np.stack([line.real, line.imag], axis=-1)
    limit = (1 << (channel.RX_W - 1)) - 1
    gain = limit * 10.0 ** (PHASE_LEVEL_DB / 20.0) / np.sqrt(np.mean(components ** 2))
    quantized = fixed.saturate(fixed.round_float(gain * components), channel.RX_W)

    # silenced after scaling, so the live polarization keeps its level
    if spec.silent is not None:
        quantized[spec.silent] = 0
    x, y = (q.reshape(-1, g.samples, 2)[:count] for q in quantized)
    return x.astype(np.int64), y.astype(np.int64)


# =============================================================================
# Tracking cases
# =============================================================================

def tracking_stream(g, spec, tags, pilots, hist):
    """Channel beats of a tracking stream, with its pilots in the tags."""
    count = len(tags)
    events = []
    if spec.drift:
        start = (g.pre_beats + spec.drift_from * g.seg_beats) * g.sym_per_clk
        events.append(channel.RotationDrift(start, spec.drift, spec.drift / 3))
    if spec.jump is not None:
        index = spec.jump[0] * g.sf_beats + g.pre_beats + spec.jump[1] * g.seg_beats
        events.append(channel.Change(index * g.sym_per_clk, "random"))
    beats, truth = channel.generate(spec.seed, count * g.sym_per_clk, sym_per_clk=g.sym_per_clk,
                                    freq_offset=spec.offset_hz, rotation="random",
                                    phase="random", es_n0_db=spec.es_n0_db, events=events,
                                    tau=spec.tau)
    valid = beats[beats["valid"]]
    x = valid["x"].astype(np.int64)[:count]
    y = valid["y"].astype(np.int64)[:count]

    # the pilots that were sent, and the two before every segment
    for start in np.flatnonzero((tags[:, 1] == 1) & (tags[:, 0] == 0)):
        symbol = start * g.sym_per_clk
        codes = np.array([[cpr.corner_code(pol[symbol + n]) for n in (93, 94, 95)]
                          for pol in (truth.x, truth.y)])
        before = np.array([[cpr.corner_code(pol[symbol - n]) for n in (2, 1)]
                           for pol in (truth.x, truth.y)])
        pilots[start:start + g.seg_beats] = codes
        hist[start:start + g.seg_beats] = before

    # units touched by blanking
    for superframe, segment, units in spec.touched:
        first = superframe * g.sf_beats + g.pre_beats + segment * g.seg_beats
        tags[first:first + units * g.seg_beats, 7] = 0
    return x, y, truth


def report_provider(tap_model, report, start, truth=None):
    """orm_cpr stand-in: phase from the active set's output at the known
    positions, or at every position against the symbols sent when truth
    gives them, then the rotated symbols and the pilot MSE that follow.  The
    phase of the other symbols follows a line through the phase of the
    segment before, so each symbol has its own."""
    g = tap_model.g
    beats = tap_model.beats
    cfg = tap_model.cfg_at(tap_model.number, start)
    target = tap_model.track_target(report.seg_id // cfo.SEG_PER_SF % 4, report.clock, cfg)
    flat_x = np.asarray(beats.x, dtype=np.int64).reshape(-1, 2)
    flat_y = np.asarray(beats.y, dtype=np.int64).reshape(-1, 2)
    rgr_x = tap.regressor_window(flat_x, start * g.samples)
    rgr_y = tap.regressor_window(flat_y, start * g.samples)
    taps = tap_model.active_at(report.seg_id)
    levels = tap.pilot_levels(beats.pilots[start])
    plain = tap.rotated_pilots(taps, rgr_x, rgr_y, (0, 0))
    total = 0j
    for m in tap.known_positions(target):
        wanted = tap.pilot_target(target, levels, m)
        for p in range(2):
            out = complex(*plain[p, m - 94])
            total += out * complex(wanted[p, 0], -wanted[p, 1])
    index = np.arange(frame.SEG_SYM)
    first = start * g.samples
    centres = first + 2 * index
    out = meq.fir_output(taps, meq.windows(flat_x, centres), meq.windows(flat_y, centres))
    if truth is not None:
        symbol = start * g.sym_per_clk
        total = 0j
        for p, sent in enumerate((truth.x, truth.y)):
            wanted = sum(np.asarray(target.c[2 * p][j]) * sent[symbol - j:symbol - j + 96].real
                         + 1j * np.asarray(target.c[2 * p + 1][j])
                         * sent[symbol - j:symbol - j + 96].imag for j in range(3))
            total += np.sum((out[p, :, 0] + 1j * out[p, :, 1]) * np.conj(wanted))
    phase = int(round(np.angle(total) / (2 * np.pi) * cpr.TURN)) % cpr.TURN

    # phase of every symbol
    state = tap_model.__dict__.setdefault("stand_in", {})
    before = state.get((tap_model.number, start - g.seg_beats))
    slope = 0
    if before is not None:
        slope = int(round(fixed.to_signed(phase - before, cpr.PHASE_W) / frame.SEG_SYM))
    state[(tap_model.number, start)] = phase
    phases = (phase + (index - (frame.SEG_SYM - 1)) * slope) % cpr.TURN

    rotated = tap.rotated_pilots(taps, rgr_x, rgr_y, tuple(phases[-2:]))
    power = 0
    for m in tap.known_positions(target):
        wanted = tap.pilot_target(target, levels, m)
        power += int(np.sum((2 * rotated[:, m - 94] - wanted) ** 2))
    shift = MSE_SHIFT[target.three_tap]
    report.mse = min(0xFFFF, (power + (1 << (shift - 1))) >> shift)
    report.good = int(beats.tags[start, 7] == 1 and tap_model.quality_at(report.seg_id) == 1)
    report.phases = (int(phases[-2]), int(phases[-1]))
    report.rotated = rotated
    report.data_phases = tuple(int(phases[m]) for m in tap.DD_POS)

    # link E of the whole segment
    rot = (cpr.TURN - phases) % cpr.TURN
    re, im = cpr.rotate(out[:, :, 0], out[:, :, 1], np.stack([rot, rot]))
    report.link_e = np.stack([re, im], axis=-1)
    report.link_e_phases = phases
    if not np.array_equal(report.link_e[:, -2:], rotated):
        raise AssertionError("the stand-in's link E differs from the model's pilot symbols")


def stand_in_decisions(tap_model, report, start, target, wrong, rng):
    """orm_bcjr stand-in: the detector model on the stand-in's link E, the
    tracking target as its taps.  A planted error turns a data symbol to
    another level."""
    g = tap_model.g
    beats = tap_model.beats
    samples = report.link_e.transpose(0, 2, 1).reshape(bcjr.NUM_DIM, frame.SEG_SYM)
    hist = np.array([bcjr.corner_levels(beats.hist[start][d // 2], d)
                     for d in range(bcjr.NUM_DIM)])
    pilots = np.array([bcjr.corner_levels(beats.pilots[start][d // 2], d)
                       for d in range(bcjr.NUM_DIM)])
    taps = np.array(target.c, dtype=np.int64)
    scale = np.full(bcjr.NUM_DIM, DEC_SCALE)
    three = np.full(bcjr.NUM_DIM, bool(target.three_tap))
    result = bcjr.detect(samples, hist, pilots, taps, scale, three, spreads=False)
    levels = bcjr.decisions(result.symbol_metrics)
    if wrong:
        planted = rng.random((bcjr.NUM_DIM, bcjr.DATA_SYM)) < wrong
        shift = rng.integers(1, bcjr.PAM_LEVELS, (bcjr.NUM_DIM, bcjr.DATA_SYM))
        data = levels[:, :bcjr.DATA_SYM]
        levels[:, :bcjr.DATA_SYM] = np.where(planted, (data + shift) % bcjr.PAM_LEVELS, data)
    clock = report.clock - ROT_LEAD + BCJR_LAT + g.seg_beats - 1
    return tap.Decisions(report.stream, report.seg_id, clock, levels, clock - g.seg_beats + 1)


def unit_position(g, start):
    """(superframe, segment) of the segment whose first beat is start."""
    superframe = start // g.sf_beats
    return superframe, (start - superframe * g.sf_beats - g.pre_beats) // g.seg_beats


def epoch_targets(spec, cfg_list):
    """TrackTarget of every superframe of a stream: the fitted set when the
    case gives one, else the set its committed registers load, made monic."""
    result = []
    for index, cfg in enumerate(cfg_list):
        if index in spec.fitted:
            three, rows = spec.fitted[index]
            result.append(tap.TrackTarget(three, tuple(tgt.monic(row) for row in rows)))
        else:
            result.append(tap.cfg_track_target(cfg))
    return result


class TrackBanks:
    """i_trk_bank as the bench drives it: (clock, bank, target) in clock order."""

    def __init__(self):
        self.entries = []

    def add(self, clock, bank, target):
        self.entries.append((int(clock), int(bank), target))

    def __call__(self, stream, epoch, clock):
        found = None
        for when, bank, target in self.entries:
            if when < clock and bank == (epoch & 1):
                found = target
        if found is None:
            raise AssertionError("a report meets a tracking target that was never driven")
        return found


def build_tracking(name, g, seed, gaps):
    """Streams, timeline and model outcome of a tracking case.  orm_tap asks
    orm_cfo for new estimates, so the two models run until they agree."""
    rng = np.random.default_rng(seed * 7907 + CASES.index(name))
    specs = case_specs(name, g)
    epoch = 1
    raw_streams = []
    cfg = []
    targets = []
    truths = []
    for spec in specs:
        matched = [1] * spec.superframes
        tags, pilots, hist = cfo.stream_tags(g, rng, spec.superframes, epoch, matched,
                                             spec.end_segments, good_probability=1.0)
        targets.append(epoch_targets(spec, spec.cfg))
        epoch = (epoch + spec.superframes) % 4
        x, y, truth = tracking_stream(g, spec, tags, pilots, hist)
        raw_streams.append(cfo.Beats(tags, pilots, hist, x, y))
        truths.append(truth)
        table = {key: np.array([sf[key] for sf in spec.cfg]) for key in tap.CFG_FIELDS}
        cfg.append({key: np.repeat(values, g.sf_beats)[:len(tags)]
                    for key, values in table.items()})

    # clocks of the beats, with a long idle gap where a case asks for one
    line = gen_cfo.Timeline(np.random.default_rng(seed + 31), gaps)
    line.idle(LEAD_CLOCKS, valid=0)
    ends = []
    gap_at = {}
    for number, (spec, beats) in enumerate(zip(specs, raw_streams)):
        if spec.gap is not None:
            superframe, segment, idle = spec.gap
            beat = superframe * g.sf_beats + g.pre_beats + segment * g.seg_beats
            clocks = line.stream(beat)
            gap_at[number] = (len(line.lines), beat)
            line.idle(idle, valid=0)
            clocks += line.stream(len(beats) - beat)
            line.beat_clock[-2:] = [np.array(clocks)]
        else:
            clocks = line.stream(len(beats))
        for b, clock in enumerate(clocks):
            line.lines[clock]["beat"] = (number, b)
        line.idle(END_DELAY, valid=0)
        line.lines[-1]["stream_end"] = 1
        ends.append(len(line.lines) - 1)
        line.idle(STREAM_GAP, valid=0)
    line.idle(DRAIN_CLOCKS, valid=0)

    # tracking targets, driven on the clock before each preamble and at the start
    banks = TrackBanks()
    for number, beats in enumerate(raw_streams):
        clocks = line.beat_clock[number]
        pre_starts = np.flatnonzero((beats.tags[:, 0] == 1) & (beats.tags[:, 1] == 1))
        for index, b in enumerate(pre_starts):
            target = targets[number][index]
            clock = int(clocks[b]) - 1
            if number == 0 and index == 0:
                banks.add(0, (beats.tags[b, 5] + 1) & 1, target)
            banks.add(clock, beats.tags[b, 5] & 1, target)

    # reports of the segments that end before their stream, and the pulses
    latency = tap.RPT_CLOCKS[g.sym_per_clk]
    retrains = []
    report_clocks = []
    flushed = set()
    for number, (spec, beats) in enumerate(zip(specs, raw_streams)):
        clocks = line.beat_clock[number]
        starts = gen_cfo.segment_starts(beats)
        ids = beats.ids()
        gap_clock, gap_beat = gap_at.get(number, (None, None))
        drained = 0
        for start in starts:
            clock = int(clocks[start]) + latency
            if gap_beat is not None and start < gap_beat <= start + g.seg_beats:
                # held in orm_meq over the gap, so no report
                continue
            if gap_beat is not None and start < gap_beat and clock >= gap_clock:
                # drained by the carrier unit after IDLE_END idle clocks
                clock = gap_clock + DRAIN_LEAD + drained * g.seg_beats
                drained += 1
                if gap_beat - start <= cpr.delay(g.sym_per_clk):
                    flushed.add((number, int(ids[start])))
            if clock + ROT_LEAD < ends[number] and start + g.seg_beats <= len(beats):
                report_clocks.append((number, int(ids[start]), clock))
        for superframe, segment in spec.retrain_at:
            start = starts[superframe * cfo.SEG_PER_SF + segment]
            retrains.append(tap.RetrainRequest(number, int(clocks[start]) + latency
                                               + g.seg_beats // 2))

    def provider(tap_model, report, start):
        report_provider(tap_model, report, start, truths[report.stream])
        report.start = start
        spec = specs[report.stream]
        position = unit_position(g, start)
        if (report.stream, report.seg_id) in flushed or position in spec.invalid:
            report.good = 0
        report.slip = int(position in spec.slipped)
        if position in spec.dropped:
            return
        cfg_now = tap_model.cfg_at(tap_model.number, start)
        target = tap_model.track_target(report.seg_id // cfo.SEG_PER_SF % 4, report.clock,
                                        cfg_now)
        rng_dec = np.random.default_rng((seed, report.stream, start))
        item = stand_in_decisions(tap_model, report, start, target, spec.wrong, rng_dec)
        levels = item.levels
        if not report.good:
            item.levels = None
        # the decisions of a stream's last segments come after its end, and are not driven
        if item.clock >= ends[report.stream]:
            return
        tap_model.add_decisions(item)
        log.append((item, levels, report, start))

    kp_ki = [np.tile([0x10, 0x02], (len(beats), 1)) for beats in raw_streams]
    requests = []
    for _ in range(LOOP_ROUNDS):
        log = []
        derotated = cfo.run(g, raw_streams, kp_ki, requests)
        coarse = [tap.Coarse(stream, b, df, item_epoch)
                  for df, item_epoch, stream, b in derotated.coarse]
        reports = [tap.Report(number, seg_id, None, None, None, clock)
                   for number, seg_id, clock in report_clocks]
        result = tap.run(g, derotated.streams, cfg, coarse, reports, retrains,
                         line.beat_clock, provider, banks)
        if sorted(result.coarse_req) == requests:
            break
        requests = sorted(result.coarse_req)
    else:
        raise RuntimeError("orm_cfo and orm_tap do not agree")
    if result.stray_coarse:
        raise RuntimeError("a coarse estimate reaches orm_tap outside WAIT")
    case = Case(g, derotated.streams, cfg, coarse, set())
    case.decisions = log
    case.truths = truths
    case.specs = specs
    case.banks = banks
    case.flushed = flushed
    case.drained = sum(1 for number, seg_id in flushed)
    return case, result, line, ends, retrains


def place_tracking(case, line, result, retrains):
    """Coarse estimates, configuration and the side inputs on the timeline."""
    g = case.geometry
    for item in case.coarse:
        clock = line.beat_clock[item.stream][item.beat] + COARSE_DELAY
        line.lines[clock]["coarse"] = item
    cfg_now = {key: int(case.cfg[0][key][0]) for key in tap.CFG_FIELDS}
    for number, beats in enumerate(case.streams):
        clocks = line.beat_clock[number]
        for b in np.flatnonzero((beats.tags[:, 0] == 1) & (beats.tags[:, 1] == 1)):
            line.lines[clocks[b] - 1]["cfg_change"] = {
                key: int(case.cfg[number][key][b]) for key in tap.CFG_FIELDS}
    for entry in line.lines:
        cfg_now = entry.get("cfg_change", cfg_now)
        entry["cfg"] = cfg_now

    side = []
    for number, b, seg_id, window_x, window_y in result.rgr:
        clocks = line.beat_clock[number]
        clock = clocks[b + 1] if b + 1 < len(clocks) else clocks[b] + END_DELAY
        values = [seg_id] + [int(v) for v in window_x.ravel()] + [int(v) for v in window_y.ravel()]
        side.append((int(clock) + RGR_DELAY, SIDE_RGR, values))
    spc = g.sym_per_clk
    stream_ids = [beats.ids() for beats in case.streams]
    stream_starts = [np.flatnonzero((beats.tags[:, 1] == 1) & (beats.tags[:, 0] == 0))
                     for beats in case.streams]
    for report in result.reports:
        beats = case.streams[report.stream]
        ids = stream_ids[report.stream]
        start = [b for b in stream_starts[report.stream]
                 if ids[b] == report.seg_id and line.beat_clock[report.stream][b]
                 < report.clock][-1]
        for beat in range(g.seg_beats):
            fields = beats.tags[start + beat].copy()
            fields[7] = report.good
            word = tag.word(spc, fields, beats.pilots[start + beat], beats.hist[start + beat])
            steps = slice(beat * spc, (beat + 1) * spc)
            values = ([word] + [int(v) for v in report.link_e[:, steps].ravel()]
                      + [int(v) for v in report.link_e_phases[steps]])
            clock = report.clock - ROT_LEAD - (g.seg_beats - 1 - beat)
            side.append((clock, SIDE_ROT, values))
        side.append((report.clock, SIDE_REPORT,
                     [report.seg_id % cfo.SEG_PER_SF, report.seg_id // cfo.SEG_PER_SF % 4,
                      report.good, report.mse, report.phases[0], report.phases[1],
                      report.slip]))
    for item, levels, report, start in case.decisions:
        beats = case.streams[report.stream]
        for beat in range(g.seg_beats):
            fields = beats.tags[start + beat].copy()
            fields[7] = report.good
            word = tag.word(spc, fields, beats.pilots[start + beat], beats.hist[start + beat])
            steps = slice(beat * spc, (beat + 1) * spc)
            side.append((item.clock - (g.seg_beats - 1 - beat), SIDE_DEC,
                         [word] + [int(v) for v in levels[:, steps].ravel()]))
    for request in retrains:
        side.append((request.clock, SIDE_RETRAIN, []))
    for clock, bank, target in case.banks.entries:
        side.append((clock, SIDE_TRK_BANK, [bank, target.three_tap]
                     + [int(v) for row in target.c for v in row]))

    # committed target registers, which change with the other fields
    current = dict(TGT_START)
    for entry_clock, entry in enumerate(line.lines):
        change = entry.get("cfg_change")
        if change is None:
            continue
        wanted = {key: change[key] for key in TGT_START}
        if wanted != current:
            side.append((entry_clock, SIDE_TGT_CFG, [wanted["tgt_ls_mode"],
                                                     wanted["tgt_three_tap"]]
                         + [wanted[name] for name in tap.TGT_H]))
            current = wanted
    side.sort(key=lambda item: (item[0], item[1]))
    if side and side[-1][0] >= len(line.lines):
        raise AssertionError("a side input lies past the last clock")
    for kind in (SIDE_ROT, SIDE_DEC):
        clocks = [clock for clock, each, _ in side if each == kind]
        if len(clocks) != len(set(clocks)):
            raise AssertionError(f"two side inputs of kind {kind} on one clock")
    return side


# =============================================================================
# Placement and files
# =============================================================================

def place(case, gaps, seed):
    g = case.geometry
    line = gen_cfo.Timeline(np.random.default_rng(seed + 31), gaps)
    line.idle(LEAD_CLOCKS, valid=0)
    ends = []
    for number, beats in enumerate(case.streams):
        if number in case.holds:
            beat, idle = case.holds[number]
            clocks = line.stream(beat)
            line.idle(idle, valid=0)
            clocks += line.stream(len(beats) - beat)
            line.beat_clock[-2:] = [np.array(clocks)]
        else:
            clocks = line.stream(len(beats))
        for b, clock in enumerate(clocks):
            line.lines[clock]["beat"] = (number, b)
        line.idle(END_DELAY, valid=0)
        line.lines[-1]["stream_end"] = 1
        ends.append(len(line.lines) - 1)
        line.idle(STREAM_GAP, valid=0)
    line.idle(DRAIN_CLOCKS, valid=0)

    # a stale estimate comes first, the real one COARSE_DELAY clocks after the preamble
    for number, item in enumerate(case.coarse):
        delay = STALE_DELAY if number in case.stale else COARSE_DELAY
        clock = line.beat_clock[item.stream][item.beat] + delay
        if "coarse" in line.lines[clock]:
            raise AssertionError("two estimates on one clock")
        line.lines[clock]["coarse"] = item

    # the committed cfg changes one clock before a preamble enters
    cfg_now = {key: int(case.cfg[0][key][0]) for key in tap.CFG_FIELDS}
    for number, beats in enumerate(case.streams):
        clocks = line.beat_clock[number]
        for b in np.flatnonzero((beats.tags[:, 0] == 1) & (beats.tags[:, 1] == 1)):
            line.lines[clocks[b] - 1]["cfg_change"] = {
                key: int(case.cfg[number][key][b]) for key in tap.CFG_FIELDS}
    for entry in line.lines:
        cfg_now = entry.get("cfg_change", cfg_now)
        entry["cfg"] = cfg_now
    return line, ends


def level_checks(case, line, ends, result):
    """o_retrain where it is settled, o_swap_req low after every stream end."""
    g = case.geometry
    guard = 2 * tap.ACQ_SLOT_STEP[g.sym_per_clk] * g.seg_beats
    for number, beats in enumerate(case.streams):
        clocks = line.beat_clock[number]
        level = result.retrain[number]
        for b in np.flatnonzero((beats.tags[:, 2] == 1) & (beats.tags[:, 0] == 0)):
            window = level[max(0, b - guard):b + guard + 1]
            if np.all(window == level[b]):
                line.lines[clocks[b]]["check"] = (int(level[b]), 0, -1)
        line.lines[ends[number] + LEVEL_CHECK]["check"] = (0, 1, 0)

    # o_pilot_hold at the reports between the edges of each hold
    held = {}
    trk_d = tap.TRK_D[g.sym_per_clk]
    for number in range(len(case.streams)):
        reports = [r for r in result.reports if r.stream == number]
        for update in result.updates:
            if update.stream != number or update.outcome != tap.OUT_RETRAIN:
                continue
            index = next(n for n, r in enumerate(reports) if r.clock == update.clock)
            for offset in range(trk_d):
                if index + offset < len(reports):
                    held[(number, reports[index + offset].clock)] = 0 < offset < trk_d - 1
        for report in reports:
            state = held.get((number, report.clock))
            if state is False:
                continue
            entry = line.lines[report.clock]
            previous = entry.get("check", (-1, 0, -1))
            entry["check"] = (previous[0], previous[1], int(bool(state)))


def write_files(out, case, line, result, side=()):
    g = case.geometry
    out.mkdir(parents=True, exist_ok=True)
    words = [beats.words(g) for beats in case.streams]
    levels = []
    with open(out / "stim.txt", "w") as handle:
        for entry in line.lines:
            values = [entry["valid"]]
            beat = entry.get("beat")
            values.append(words[beat[0]][beat[1]] if beat else "0")
            item = entry.get("coarse")
            values += [entry.get("stream_end", 0), int(item is not None),
                       item.df if item else 0, item.epoch if item else 0]
            values += [entry["cfg"][key] for key in STIM_FIELDS]
            check = entry.get("check")
            values.append(int(check is not None))
            if check is not None:
                levels.append(f"{check[0]} {check[1]} {check[2]}")
            if beat:
                values += [int(v) for v in case.streams[beat[0]].x[beat[1]].ravel()]
                values += [int(v) for v in case.streams[beat[0]].y[beat[1]].ravel()]
            else:
                values += [0] * (4 * g.samples)
            handle.write(" ".join(str(v) for v in values) + "\n")

    swaps = []
    for swap in result.swaps:
        values = [swap.seg_id, swap.good, swap.mse] + [int(v) for v in swap.taps.ravel()]
        swaps.append(" ".join(str(v) for v in values))
    codes = {"done": "1", "fail": "2", "diverge": "3"}
    events = [codes[name] for name in result.events]
    side_rows = [" ".join(str(v) for v in [clock, kind] + values) for clock, kind, values in side]
    texts = {"expect_swaps.txt": swaps, "expect_events.txt": events,
             "expect_levels.txt": levels, "side.txt": side_rows}
    for name, rows in texts.items():
        (out / name).write_text("".join(row + "\n" for row in rows))
    counts = [g.sym_per_clk, len(line.lines), len(swaps), len(events), len(result.coarse_req),
              len(levels), len(side_rows)]
    (out / "meta.txt").write_text(" ".join(str(v) for v in counts) + "\n")
    return texts


PHASE_CORDIC = common_ref.CordicConfig(rotate=False, in_w=12, phase_w=10, iterations=10, guard=2)


def complex_turned_set(pols, target, m):
    """Initial set with the centre taps of each polarization turned by the
    angle of its own centre-tap correlation.  The sums are exact in double
    precision, as they stay below 2^31."""
    h = np.zeros((2, 2, meq.FIR_TAPS), dtype=np.complex128)
    for p in range(2):
        corr = np.sum(target[p] * np.conj(pols[p][2 * m]))
        c_re, c_im = int(corr.real), int(corr.imag)
        bits = max((v if v >= 0 else -v - 1).bit_length() for v in (c_re, c_im))
        shift = max(0, bits - (PHASE_CORDIC.in_w - 1))
        angle = 0
        if c_re or c_im:
            angle = common_ref.cordic(PHASE_CORDIC, c_re >> shift, c_im >> shift, 0)[2]
        turn = np.exp(2j * np.pi * angle / (1 << PHASE_CORDIC.phase_w)) * (1 << 11)
        h[p, p, meq.FIR_CENTRE] = (np.sign(turn.real) * np.floor(abs(turn.real) + 0.5)
                                   + 1j * np.sign(turn.imag) * np.floor(abs(turn.imag) + 0.5))
    return h


def complex_passes(case, coarse, cfg, count, rows=None):
    """MSE of the first passes from complex arithmetic, for comparison.  rows
    gives the target taps of the four real dimensions, None train_h."""
    g = case.geometry
    beats = case.streams[coarse.stream]
    start = coarse.beat - g.pre_beats + 1
    pols = []
    for name in ("x", "y"):
        capture = getattr(beats, name)[start:coarse.beat + 1].reshape(-1, 2)
        rotated = tap.rotate_capture(capture, coarse.df).astype(np.float64)
        pols.append(rotated[:, 0] + 1j * rotated[:, 1])
    levels = tap.preamble_levels()
    corners = levels[..., 0] + 1j * levels[..., 1]
    m = np.arange(tap.SYM_FIRST, tap.SYM_LAST + 1)
    if rows is None:
        train = [cfg["train_h0"], cfg["train_h1"]] + ([cfg["train_h2"]] if cfg["train_three_tap"]
                                                      else [])
        target = sum(gain * corners[:, m - j] for j, gain in enumerate(train))
    else:
        target = np.zeros((2, len(m)), dtype=np.complex128)
        for p in range(2):
            for j in range(tap.TGT_TAPS):
                target[p] += (rows[2 * p][j] * corners[p, m - j].real
                              + 1j * rows[2 * p + 1][j] * corners[p, m - j].imag)
    h = complex_turned_set(pols, target, m)
    power = int(sum(np.sum(np.abs(pol) ** 2) for pol in pols))
    mant, exponent, _ = common_ref.recip(tap.RECIP_CFG, max(power, 1 << 18))
    shift = cfg["mu_acq_log2"] + exponent - 1
    leak_shift = tap.ACQ_LEAK
    result = []
    for _ in range(count):
        error = np.zeros((2, len(m)), dtype=np.complex128)
        for p in range(2):
            total = sum(np.convolve(pols[q], h[p, q])[2 * m + meq.FIR_CENTRE] for q in range(2))
            out = np.clip(np.floor((total.real + 256) / 512), -2048, 2047) \
                + 1j * np.clip(np.floor((total.imag + 256) / 512), -2048, 2047)
            error[p] = target[p] - 2 * out
        power = np.sum(np.abs(error) ** 2)
        result.append(int(min(65535, np.floor((power + 4096) / 8192))))
        new = h.copy()
        for p in range(2):
            for q in range(2):
                for k in range(meq.FIR_TAPS):
                    grad = np.sum(error[p] * np.conj(pols[q][2 * m + meq.FIR_CENTRE - k]))
                    # exact integers up to 2^53, so the rounding below is exact
                    step = (np.floor((grad.real * mant + 2 ** (shift - 1)) / 2 ** shift)
                            + 1j * np.floor((grad.imag * mant + 2 ** (shift - 1)) / 2 ** shift))
                    leak = (np.floor((h[p, q, k].real + 2 ** (leak_shift - 1)) / 2 ** leak_shift)
                            + 1j * np.floor((h[p, q, k].imag + 2 ** (leak_shift - 1))
                                            / 2 ** leak_shift))
                    value = h[p, q, k] - leak + step
                    new[p, q, k] = (np.clip(value.real, -32768, 32767)
                                    + 1j * np.clip(value.imag, -32768, 32767))
        h = new
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--case", required=True, choices=CASES)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--reduced", action="store_true")
    parser.add_argument("--gaps", action="store_true", help="random input bubbles")
    args = parser.parse_args()

    g = cfo.Geometry(2 if args.reduced else 8)
    if args.case in TRACKING_CASES:
        return main_tracking(args, g)
    case = build_case(args.case, g, args.seed)
    result = tap.run(g, case.streams, case.cfg, case.coarse)
    line, ends = place(case, args.gaps, args.seed)
    level_checks(case, line, ends, result)
    write_files(args.out, case, line, result)

    outcomes = [[p.outcome[0] for p in passes] for passes in result.acquisitions]
    mse = [[p.mse for p in passes] for passes in result.acquisitions]
    errors = []
    first = next(item for number, item in enumerate(case.coarse) if number not in case.stale)
    cfg = {key: int(case.cfg[first.stream][key][first.beat]) for key in tap.CFG_FIELDS}
    if complex_passes(case, first, cfg, len(mse[0])) != mse[0]:
        errors.append("the first acquisition differs from complex arithmetic")
    if args.case == "acq":
        counts = [len(passes) for passes in result.acquisitions]
        wanted = [tap.DEFAULT_CFG["acq_max_pass"], tap.DEFAULT_CFG["acq_max_pass"], 1, 6, 3]
        if counts != wanted:
            errors.append(f"pass counts {counts}, the case is written for {wanted}")
        reached = counts[0] + 2 + counts[2] + counts[3] + counts[4]
        if len(result.swaps) != reached:
            errors.append("the cut acquisition does not end after two swaps")
        if result.events != ["done"] * 4 or len(result.coarse_req) != 1:
            errors.append(f"events {result.events}, the case is written for four acquisitions "
                          "and one stale estimate")
        extremes = [int(np.max(np.abs(swap.taps))) for swap in result.swaps]
        if max(extremes) < (1 << (meq.TAP_W - 1)) - 1:
            errors.append("no pass saturates a tap")
    elif args.case == "phase":
        errors += phase_checks(g, args.seed, result)
    elif args.case == "retardance":
        errors += retardance_checks(case, result)
    else:
        touched = [s for s in result.swaps if s.outcome == tap.OUT_TOUCHED]
        if len(result.acquisitions) != STOP_CLOCKS + 1 or len(touched) != STOP_CLOCKS:
            errors.append("a touched unit does not stop each acquisition but the last")
        if result.events != ["done"] or len(result.coarse_req) != STOP_CLOCKS:
            errors.append(f"events {result.events}, the case is written for one acquisition")
        mse = mse[-1:]
    for message in errors:
        print(f"gen_tap: {message}")
    print(f"gen_tap: {args.case} SYM_PER_CLK={g.sym_per_clk}, {len(line.lines)} clocks, "
          f"{len(result.swaps)} swaps, events {result.events}, "
          f"{len(result.coarse_req)} coarse requests, MSE {mse}")
    return 1 if errors else 0


def max_waiting(case, line, result):
    """Largest number of updates whose report has arrived and whose swap has
    not yet been carried out, over the clocks of the run."""
    arrivals = sorted(u.clock for u in result.updates if u.outcome == tap.OUT_UPDATE)
    carried = sorted(int(line.beat_clock[s.stream][s.beat]) for s in result.swaps
                     if s.outcome == tap.OUT_UPDATE)
    most = 0
    for clock in arrivals:
        waiting = sum(1 for c in arrivals if c <= clock) - sum(1 for c in carried if c <= clock)
        most = max(most, waiting)
    return most


def phase_checks(g, seed, result):
    """The acquisition must not depend on the carrier phase: the acquired
    preamble MSE at every phase is at most PHASE_MSE_RATIO times that at
    phase 0, in the simulated stream and in a stream of the model alone at
    each phase of PHASE_SWEEP."""
    if len(result.acquisitions) != 1 or result.events != ["done"]:
        return [f"events {result.events}, the case is written for one acquisition"]
    default = dict(tap.DEFAULT_CFG, **TGT_START, div_run=16)
    acquired = {}
    for degrees in PHASE_SWEEP:
        case = build_case("phase", g, seed, [phase_spec(g, default, degrees)])
        alone = tap.run(g, case.streams, case.cfg, case.coarse)
        acquired[degrees] = alone.acquisitions[0][-1].mse
    acquired[PHASE_SIMULATED] = result.acquisitions[0][-1].mse
    print(f"gen_tap: acquired MSE by carrier phase {acquired}")
    limit = PHASE_MSE_RATIO * acquired[0]
    return [f"acquired MSE {mse} at {degrees:g} degrees, above {limit:g}"
            for degrees, mse in acquired.items() if mse > limit]


def wrapped(angle):
    """Angle of 2^-10 turn units in [-512, 512)."""
    return (int(round(angle)) + 512) % 1024 - 512


def retardance_checks(case, result):
    """Each acquisition against complex arithmetic.  The rotated stream must
    give angles about the retardance apart, and a silent polarization a zero
    correlation and angle while the live one is turned well away from 0."""
    count = len(RET_PHASES)
    if len(result.acquisitions) != count or result.events != ["done"] * count:
        return [f"events {result.events}, the case is written for {count} acquisitions"]
    errors = []
    angles = []
    specs = case_specs("retardance", case.geometry)
    for item, passes in zip(case.coarse, result.acquisitions):
        cfg = {key: int(case.cfg[item.stream][key][item.beat]) for key in tap.CFG_FIELDS}
        if [p.mse for p in passes] != complex_passes(case, item, cfg, len(passes)):
            errors.append(f"the acquisition of stream {item.stream} differs from complex "
                          "arithmetic")
        beats = case.streams[item.stream]
        start = item.beat - case.geometry.pre_beats + 1
        capture = [tap.rotate_capture(getattr(beats, pol)[start:item.beat + 1].reshape(-1, 2),
                                      item.df) for pol in ("x", "y")]
        corr = tap.centre_correlation(*capture, tap.training_target(cfg))
        angles.append(passes[0].angles)
        print(f"gen_tap: stream {item.stream} correlations {corr}, angles {passes[0].angles}")
        silent = specs[item.stream].silent
        if silent is not None:
            live = passes[0].angles[1 - silent]
            if corr[silent] != (0, 0) or passes[0].angles[silent] != 0:
                errors.append(f"stream {item.stream}: the silent polarization {silent} "
                              "correlates")
            if abs(wrapped(live)) < RET_LIVE_MIN:
                errors.append(f"stream {item.stream}: live angle {live} is too close to 0")
    apart = wrapped(angles[0][0] - angles[0][1] + RET_JONES[0] / 360.0 * 1024.0)
    if abs(apart) > RET_TOLERANCE:
        errors.append(f"angles {angles[0]} of the rotated stream are not "
                      f"{RET_JONES[0]:g} degrees apart")
    return errors


def fixed_rows(cfg):
    """Acquisition taps of a fixed-mode bank from its registers: tgt_h of each
    dimension made monic, the third tap cleared for two taps."""
    three = int(cfg["tgt_three_tap"])
    return [tgt.monic(tuple(cfg[f"tgt_h{d}{k}"] if (k < tap.TGT_TAPS - 1 or three) else 0
                            for k in range(tap.TGT_TAPS)))
            for d in range(tap.NUM_DIM)]


def fixed_checks(name, case, result, updates):
    """Every acquisition of a fixed-mode case against complex arithmetic and
    the fixed target, and the outcome that the case is written for."""
    errors = []
    acquired = [s for s in result.swaps if s.outcome == tap.OUT_ACQUIRED]
    if len(case.coarse) != len(result.acquisitions) or not acquired:
        return [f"{len(case.coarse)} estimates for {len(result.acquisitions)} acquisitions"]
    differs = 0
    for item, passes in zip(case.coarse, result.acquisitions):
        cfg = {key: int(case.cfg[item.stream][key][item.beat]) for key in tap.CFG_FIELDS}
        rows = fixed_rows(cfg)
        if [p.mse for p in passes] != complex_passes(case, item, cfg, len(passes), rows):
            errors.append(f"the acquisition of stream {item.stream} at beat {item.beat} "
                          "differs from complex arithmetic toward the fixed target")
        beats = case.streams[item.stream]
        start = item.beat - case.geometry.pre_beats + 1
        capture = [getattr(beats, pol)[start:item.beat + 1].reshape(-1, 2) for pol in ("x", "y")]
        trained = tap.acquisition(capture[0], capture[1], item.df, cfg,
                                  case.geometry.sym_per_clk)
        differs += int(not np.array_equal(trained[-1].standby, passes[-1].standby))
    if differs != len(result.acquisitions):
        errors.append("an acquisition toward train_h gives the same acquired set")
    used = {u.target.key() for u in updates if u.target is not None}
    if name == "fixed":
        if result.events != ["done", "done"] or result.retrain_starts:
            errors.append(f"events {result.events}, both acquisitions must pass the check "
                          "and track")
        if not any(u.target.three_tap == 0 for u in updates) or len(used) != 2:
            errors.append("the updates do not meet both fixed targets")
    else:
        if (len(result.target_changes) != 1 or result.events != ["done", "done"]
                or len(result.acquisitions) != 2):
            errors.append(f"target changes {result.target_changes}, events {result.events}, "
                          "the case is written for one retrain toward the new taps")
        if len(used) != 2:
            errors.append("the updates do not meet the old and the new fixed target")
    late = [r.mse for r in result.reports if r.good][-8:]
    if max(late) > tap.DEFAULT_CFG["div_mse_thr"]:
        errors.append(f"pilot MSE {max(late)} at the end of the run")
    return errors


def data_term_checks(case, result, updates):
    """Which updates take data terms, from the rules of the specification
    applied to the case's own inputs: dd_en of the segment's epoch, the
    acquisition check passed at an earlier counted report, no slip and
    whole decisions of the segment."""
    whole = {}
    for item, _, report, start in case.decisions:
        whole[(report.stream, start)] = item.levels is not None
    reports = {(r.stream, r.seg_id, r.clock): r for r in result.reports}
    done_at = [(s.stream, s.beat) for s in result.swaps if s.outcome == tap.OUT_ACQUIRED]
    wrong = []
    for update in updates:
        report = reports[(update.stream, update.seg_id, update.clock)]
        period = max((beat for stream, beat in done_at
                      if stream == update.stream and beat <= update.beat), default=None)
        cfg = {name: int(case.cfg[update.stream][name][update.beat]) for name in tap.CFG_FIELDS}
        # counted reports of the period up to this one
        number = sum(1 for r in result.reports
                     if r.stream == update.stream and r.good and r.start >= period
                     and r.clock <= update.clock)
        expected = (bool(cfg["dd_en"]) and number > tap.ACQ_CHECK and not report.slip
                    and whole.get((update.stream, update.beat), False))
        if expected != update.data:
            wrong.append((update.stream, update.seg_id))
    if wrong:
        return [f"data terms differ from the rules at {len(wrong)} updates, first {wrong[0]}"]
    return []


def dd_checks(name, case, line, result, updates):
    """What each decision-directed case exists for."""
    g = case.geometry
    spec = case.specs[0]
    errors = []
    data = [u for u in updates if u.data]
    by_position = {unit_position(g, u.beat): u for u in updates if u.stream == 0}
    retrain_outcomes = [u for u in result.updates if u.outcome == tap.OUT_RETRAIN]
    if len(data) < len(updates) // 2:
        errors.append(f"only {len(data)} of {len(updates)} updates take data terms")
    if name == "dd":
        off = [u for u in updates if unit_position(g, u.beat)[0] == 2]
        if not off or any(u.data for u in off):
            errors.append("the superframe with dd_en clear takes data terms")
        if result.retrain_starts or len(result.events) != 1:
            errors.append(f"events {result.events}, the case is written for one acquisition")
    elif name == "ddskip":
        for position in spec.invalid:
            if position in by_position:
                errors.append(f"invalid segment {position} gives an update")
        for position in spec.dropped + spec.slipped:
            update = by_position.get(position)
            if update is None or update.data:
                errors.append(f"segment {position} must give a pilot-only update")
        if len(retrain_outcomes) != 1:
            errors.append(f"{len(retrain_outcomes)} retrain outcomes, the case is written for 1")
        else:
            outcome = retrain_outcomes[0]
            queued = [u for u in updates if u.beat < outcome.beat and u.formed > outcome.clock]
            if not queued:
                errors.append("no update waits for its decisions across the retrain outcome")
    elif name == "ddgap":
        waiting = max_waiting(case, line, result)
        if not case.flushed or waiting < GAP_WAITING:
            errors.append(f"{waiting} updates wait at most, the drained reports do not queue")
        if result.retrain_starts or len(result.events) != 2:
            errors.append("the gap disturbs tracking")
    elif name == "ddclean":
        # every decision that entered a data error once the taps settled is the symbol sent
        sent_errors = 0
        first = CLEAN_SUPERFRAMES - CLEAN_CHECKED
        for update in [u for u in data if unit_position(g, u.beat)[0] >= first]:
            truth = case.truths[update.stream]
            item = next(entry for entry in case.decisions
                        if entry[2].stream == update.stream and entry[3] == update.beat)
            symbol = update.beat * g.sym_per_clk
            for d in range(bcjr.NUM_DIM):
                values = (truth.x, truth.y)[d // 2][symbol:symbol + frame.SEG_SYM]
                component = values.real if d % 2 == 0 else values.imag
                sent = (np.rint(component).astype(np.int64) + 3) // 2
                for m in tap.data_positions(update.target):
                    if not np.array_equal(item[1][d, m - 2:m + 1], sent[m - 2:m + 1]):
                        sent_errors += 1
        print(f"gen_tap: {sent_errors} data positions with a decision error in the last "
              f"{CLEAN_CHECKED} superframes")
        if sent_errors:
            errors.append(f"{sent_errors} data positions with a decision error on a noiseless "
                          "channel")
        if result.retrain_starts or len(result.events) != 1:
            errors.append(f"events {result.events}, the case is written for one acquisition")
    return errors


def main_tracking(args, g):
    case, result, line, ends, retrains = build_tracking(args.case, g, args.seed, args.gaps)
    side = place_tracking(case, line, result, retrains)
    level_checks(case, line, ends, result)
    write_files(args.out, case, line, result, side)

    # what each case exists for
    updates = [u for u in result.updates if u.outcome == tap.OUT_UPDATE]
    retrain_outcomes = [u for u in result.updates if u.outcome == tap.OUT_RETRAIN]
    touched = [s for s in result.swaps if s.outcome == tap.OUT_TOUCHED]
    errors = []
    if len(updates) < MIN_UPDATES[g.sym_per_clk]:
        errors.append(f"only {len(updates)} tracking updates")
    if args.case == "track":
        if result.retrain_starts or "diverge" in result.events:
            errors.append("tracking does not hold the drifting rotation")
        late = [r.mse for r in result.reports if r.good][-20:]
        if max(late) > tap.DEFAULT_CFG["div_mse_thr"]:
            errors.append(f"pilot MSE {max(late)} at the end of the run")
    elif args.case == "diverge":
        if result.events.count("diverge") != 1 or len(retrain_outcomes) != 1:
            errors.append("the case is written for one divergence, in the first stream")
    elif args.case == "retrain":
        if len(retrain_outcomes) != 2:
            errors.append(f"{len(retrain_outcomes)} retrain outcomes, the case is written for 2")
    elif args.case == "blank":
        ended = result.events.count("done")
        stopped = len(result.acquisitions) > ended
        if len(touched) < 3 or not result.retrain_starts or not stopped:
            errors.append("the touched units do not stop tracking and an acquisition")
    elif args.case == "fail":
        if result.events[:3] != ["done", "fail", "done"] or "fail" in result.events[3:]:
            errors.append(f"events {result.events}, the case is written for a failed check "
                          "and then a passed one")
    elif args.case == "low":
        if result.events != ["done", "done"] or result.retrain_starts:
            errors.append(f"events {result.events}, both acquisitions must pass the check")
        high = [r.mse for r in result.reports if r.good and r.mse > tap.DEFAULT_CFG["div_mse_thr"]]
        if high:
            errors.append(f"{len(high)} pilot MSEs above the divergence threshold after "
                          f"acquisition, largest {max(high)}")
    elif args.case == "target":
        changes = [b for stream, b in result.target_changes]
        swaps = [s for s in result.swaps if s.outcome == tap.OUT_TARGET]
        starts = [s.seg_id % cfo.SEG_PER_SF for s in swaps]
        if len(result.target_changes) != 2 or starts != [0, 0]:
            errors.append(f"target changes {result.target_changes} with swaps at segments "
                          f"{starts}, the case is written for two at segment 0")
        pending = [u for u in retrain_outcomes if u.stream == 1]
        if len(pending) != 1:
            errors.append("the retrain request of the second stream is not under way at "
                          "the change")
    elif args.case == "gap":
        waiting = max_waiting(case, line, result)
        if not case.flushed or waiting < GAP_WAITING:
            errors.append(f"{waiting} updates wait at most, the drained reports do not queue")
        if result.retrain_starts or len(result.events) != 2:
            errors.append("the gap disturbs tracking")
    elif args.case in ("fixed", "refix"):
        errors += fixed_checks(args.case, case, result, updates)
    elif args.case == "fixtrain":
        later = [u for u in updates if unit_position(g, u.beat)[0] == 2]
        if result.target_changes or result.retrain_starts or result.events != ["done"]:
            errors.append(f"target changes {result.target_changes}, events {result.events}: "
                          "a training target commit in fixed mode retrains")
        if len(later) < 30:
            errors.append(f"{len(later)} updates after the second commit, tracking does not "
                          "go on")
    elif args.case.startswith("dd"):
        errors += dd_checks(args.case, case, line, result, updates)
    elif args.case == "monic":
        used = {u.target.key() for u in updates if u.target is not None}
        if len(used) < 4 or not any(u.target.three_tap == 0 for u in updates):
            errors.append("the updates do not meet every tracking target of the case")
        if result.retrain_starts:
            errors.append("tracking toward the fitted targets retrains")
    if args.case != "track" and args.case != "target" and result.events[-1] != "done":
        errors.append("the last acquisition does not converge")
    errors += data_term_checks(case, result, updates)
    for message in errors:
        print(f"gen_tap: {message}")
    mse = [r.mse for r in result.reports if r.good]
    data = [u for u in updates if u.data]
    power = (np.mean([np.mean(u.data_errors.astype(np.float64) ** 2) for u in data])
             / 2.0 ** 14 if data else 0.0)
    slack = [swap.slack for swap in result.swaps if swap.slack is not None]
    print(f"gen_tap: {len(data)} updates with data terms, data error power {power:.4f}, "
          f"least clocks from decisions to swap {min(slack) if slack else None}")
    print(f"gen_tap: {args.case} SYM_PER_CLK={g.sym_per_clk}, {len(line.lines)} clocks, "
          f"{len(result.swaps)} swaps ({len(updates)} updates), events {result.events}, "
          f"{len(result.retrain_starts)} retrains, {len(result.coarse_req)} coarse requests, "
          f"pilot MSE first {mse[:3]} last {mse[-3:]}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
