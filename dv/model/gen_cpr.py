#!/usr/bin/env python3
# =============================================================================
# gen_cpr.py : stimulus and expected files of the orm_cpr testbench
# =============================================================================
"""Writes the files that tb_orm_cpr reads, one value a token, decimal unless
said otherwise.

meta.txt         SYM_PER_CLK, DELAY, stimulus lines, output beats, drifts,
                 reports, settings sets, target sets, the line on which a
                 reset is asserted (-1 for none), the lines it is held and
                 preamble reports
settings.txt     one set a line: cpr_span, cpr_weight[0..4], cpr_outlier_thr,
                 cpr_energy_thr, pilot_err_thr, cpr_mid_weight, pilot_phase_thr
targets.txt      one target set a line: three_tap, h[d][k] for d 0..3 and
                 k 0..2, scale[d]
stim.txt         one line a clock: valid in bit 0 and the end mark in bit 1,
                 the tag word, settings set, target set of bank 0 and of
                 bank 1, then re and im of i_x[m] and of i_y[m], m from 0
expect_beats.txt one line an output beat: 0 and the stimulus line whose write
                 reads it, or 1, the drain and the nominal line of that
                 virtual write; then the tag word and o_x, o_y as in stim.txt
expect_phase.txt one line an output beat, in the order of expect_beats.txt:
                 o_phase[m], the phase by which symbol m was rotated, m from 0
expect_drift.txt one line a drift: the stimulus line whose write reads the
                 segment's first beat, segment, epoch, good, drift
expect_rpt.txt   one line a report: segment, epoch, good, slip, pilot fail,
                 pilot check valid, pilot MSE, phase of symbol 94, phase of symbol 95, pilot
                 symbols in error, then EZ of X and Y and ER of X and Y in hex, then
                 o_track_valid and o_track_err
expect_pre.txt   one line a preamble report: EZ of X and Y and ER of X and Y
                 in hex

The symbols are built directly at the equalizer output: the target's output
for the transmitted symbols, turned by a phase process, with noise, quantized
to the symbol format.  The process exits with status 1 when the case misses
the condition it exists for.
"""

import argparse
import math
import pathlib
import sys
from dataclasses import dataclass, field, replace

import numpy as np

from ormoc import cpr
from ormoc import csr
from ormoc import fixed
from ormoc import frame
from ormoc.tag import word as tag_word

EPOCHS    = 4
GAP_MAX   = 3
CFG_LEAD  = (4, 24)     # beats from a settings change to the preamble it is for

TAPS_A = ((128, 64, 32), (120, 70, 30), (136, 56, 24), (112, 80, 40))
TAPS_B = ((128, 96, 0), (128, 80, 0), (112, 96, 0), (140, 64, 0))
TAPS_C = ((96, 128, 48), (104, 120, 40), (88, 128, 56), (100, 110, 50))
TAPS_LOW = ((64, 128, 64),) * 4
TAPS_RESET = ((128, 64, 32),) * 4

# Clean channel at the lowest operating Es/N0: 100 kHz linewidth at 3.2 GBd,
# a residual offset of 0.5 MHz, and a noise that gives the pilot MSE of the
# whole chain there (median about 1.0 at both accelerations)
CLEAN_WALK   = (2 * math.pi * 100e3 / 3.2e9) ** 0.5
CLEAN_OFFSET = 0.5e6 * frame.SEG_SYM / 3.2e9
CLEAN_NOISE  = 0.75
# Losses that the pilot check must see: pilots of another PRBS in the tags
# (a wrong alignment) and a signal that is gone. Each must reach a run of
# lof_pilot_run failed checks within LOSS_BOUND times lof_pilot_run segments,
# the lost signal exactly at its lof_pilot_run-th valid check. The wrong
# pilots fail about 93 % of the checks, for which a run takes 31 segments on
# average and LOSS_BOUND times lof_pilot_run is near the 90 % point.
FOREIGN_SEEDS = (0x1234, 0x0F0F)
LOSS_AT       = ((20, 84), (90, 120))
LOSS_BOUND    = 4

# A lost carrier: phase noise of 50 MHz linewidth from segment LOST_AT on,
# which moves the phase by about 175 degrees rms a segment. At least
# LOST_RATE of the valid checks after it must fail, and the phase test must
# be what fails them. Independent boundary phases pass the phase test one
# time in six, and a random step that the next boundary confirms as a slip
# passes as well, so about three checks in four fail.
LOST_AT    = 20
LOST_WALK  = (2 * math.pi * 50e6 / 3.2e9) ** 0.5
LOST_RATE  = 0.6

# Segment in which the input pauses or the unit is reset, so that the rest
# of that segment arrives as orphans
ORPHAN_AT = 20

# Segments in which the input resumes during the drain, before the virtual
# beats have completed the unit: at once, and one beat before the unit's end.
# In FILL_AT it resumes just after the drain has completed the unit.
CUT_AT   = (20, 60)
FILL_AT  = 100
CUT_LAST = 12

# Virtual beats beyond a quarter of the preamble that the drain writes into
# the cut preamble of the cutpre case
CUT_PRE_VIRTUAL = 3

# Segments of the cutlong case, each paused after its first beat: cut short
# by orphans, completed by the drain just before them, and followed by a cut
# virtual segment
CUT_LONG_AT = (40, 70, 100)

# Quarter-turn steps: one inside a segment and one just before a pilot run
PISTEP_AT     = ((20, 30, 1), (60, frame.DATA_SYM - 1, -1))
CONFINE_LIMIT = 30.0      # degrees of phase error allowed outside the stepped segment


@dataclass
class Phase:
    offset: float = 0.004       # turns per segment
    walk: float = 0.0015        # rad per symbol, Wiener process
    noise: float = 0.08         # per real dimension, symbol units
    steps: tuple = ()           # (stream, symbol of the stream, quarter turns)
    pilot_kicks: int = 0        # segments whose pilots get an outlier phase
    mute: tuple = ()            # (stream, first symbol, end symbol) without signal
    lost: tuple = ()            # (stream, first symbol, rad per symbol) of extra phase noise


@dataclass
class Case:
    streams: list               # per stream: list of units, see unit_list()
    gaps: list                  # idle lines after each stream, the last drains the ring
    settings: list              # per superframe of the case
    targets: list               # per superframe
    unmatched: set = field(default_factory=set)   # superframes with a failed preamble
    bubbles: float = 0.05
    phase: Phase = field(default_factory=Phase)
    good_rate: float = 0.9
    reset: tuple = None         # (stream, beats of it written before the reset)
    marks: list = None          # per stream, idle line of its gap with the end mark, or None
    foreign: set = field(default_factory=set)   # (superframe, segment) tagged with other pilots
    pauses: dict = field(default_factory=dict)   # (stream, beats written): idle lines
    reset_resume: bool = False  # the stream goes on after the reset, inside its unit
    exact_pauses: bool = False  # no bubble lengthens a pause or a gap between streams
    stops: dict = field(default_factory=dict)    # stream: beats written before the input stops
    verify: set = field(default_factory=set)   # superframes tagged in verify, emit clear


def unit_list(superframe, segments_first, extra_segments=0):
    """A stream from the preamble of `superframe`: its first segments and,
    when extra_segments > 0, the next preamble and that many segments."""
    units = [("pre", superframe, 0)]
    units += [("seg", superframe, k) for k in range(segments_first)]
    if extra_segments:
        units.append(("pre", superframe + 1, 0))
        units += [("seg", superframe + 1, k) for k in range(extra_segments)]
    return units


def weights(*values):
    return tuple(values)


def target(three_tap, taps):
    h = tuple(tuple(row[k] if (k < 2 or three_tap) else 0 for k in range(3)) for row in taps)
    return cpr.TargetSet(three_tap=int(three_tap), h=h)


def make_case(name, sym_per_clk, rng):
    full = frame.SEG_PER_SF
    long_gap = cpr.long_gap_min(sym_per_clk) + 40
    tail = cpr.long_gap_min(sym_per_clk) + 60
    default = cpr.Settings()
    if name == "n0":
        # the second superframe is tagged as in verify, and its preamble
        # still continues the stream
        settings = [replace(default, span=0)] * 2
        return Case([unit_list(1, full, 10)], [tail], settings,
                    [target(1, TAPS_A), target(1, TAPS_C)], verify={2})
    if name == "n2":
        settings = [cpr.Settings(span=2, weight=weights(40, 24, 8, 200, 200), outlier_thr=0x0C00,
                                 energy_thr=0x0080, pilot_err_thr=0x0300, mid_weight=5,
                                 phase_thr=0x0C00)] * 2
        return Case([unit_list(2, full, 10)], [tail], settings,
                    [target(0, TAPS_B), target(0, TAPS_B)],
                    phase=Phase(offset=-0.006, walk=0.002, noise=0.1))
    if name == "n4":
        settings = [cpr.Settings(span=4, weight=weights(64, 48, 32, 0, 16), outlier_thr=0x0500,
                                 energy_thr=0x0100, pilot_err_thr=0x0020, mid_weight=16,
                                 phase_thr=0x0300),
                    cpr.Settings(span=7, weight=weights(255, 255, 255, 255, 255),
                                 outlier_thr=0x3FFF, energy_thr=0x0040, pilot_err_thr=0xFFFF,
                                 mid_weight=255, phase_thr=0x3FFF)]
        return Case([unit_list(3, full, 10)], [tail], settings,
                    [target(1, TAPS_A), target(1, TAPS_A)], bubbles=0.0,
                    phase=Phase(offset=0.009, walk=0.003, noise=0.12, pilot_kicks=10))
    if name == "target":
        settings = [cpr.Settings(span=4, weight=weights(32, 16, 8, 4, 2), mid_weight=3),
                    cpr.Settings(span=2, weight=weights(10, 20, 30, 0, 0), outlier_thr=0x0900,
                                 energy_thr=0x0060, pilot_err_thr=0x0100, mid_weight=200,
                                 phase_thr=0x0800),
                    cpr.Settings(span=3, weight=weights(1, 1, 1, 1, 1), outlier_thr=0x0200,
                                 energy_thr=0x0200, pilot_err_thr=0x0800, mid_weight=1,
                                 phase_thr=0x2000)]
        units = unit_list(1, full, full) + [("pre", 3, 0)] + [("seg", 3, k) for k in range(6)]
        return Case([units], [tail], settings,
                    [target(1, TAPS_A), target(0, TAPS_B), target(1, TAPS_C)],
                    phase=Phase(offset=0.005, walk=0.002, noise=0.1))
    if name == "unmatched":
        settings = [replace(default, span=0), default, default]
        units_a = unit_list(1, 12)
        units_b = unit_list(2, full, 8)
        return Case([units_a, units_b], [long_gap, tail], settings,
                    [target(1, TAPS_A), target(1, TAPS_C), target(0, TAPS_B)],
                    unmatched={0, 1, 2})
    if name == "step":
        steps = ((0, 64 + 10 * 96, 1),            # at a segment boundary
                 (0, 64 + 17 * 96 + 40, -1),      # inside a segment
                 (0, 64 + 25 * 96 + 95, 1),       # just before the last pilot
                 (0, 64 + 33 * 96 + 94, 2),       # half a turn before symbol 94
                 (0, 64 + 41 * 96 + 48, 1))
        settings = [cpr.Settings(span=4, weight=weights(16, 16, 16, 16, 16), outlier_thr=0x0C00,
                                 pilot_err_thr=0x0100)]
        return Case([unit_list(1, 50)], [tail], settings, [target(1, TAPS_A)],
                    phase=Phase(offset=0.002, walk=0.001, noise=0.06, steps=steps))
    if name == "lowenergy":
        settings = [cpr.Settings(span=2, weight=weights(16, 8, 4, 0, 0), energy_thr=0)] * 2
        return Case([unit_list(1, full, 6)], [tail], settings,
                    [target(1, TAPS_LOW), target(1, TAPS_LOW)])
    if name == "reset":
        settings = [cpr.Settings(span=2, weight=weights(20, 10, 5, 2, 0)),
                    replace(default, span=3)]
        keep = (1 + 33) * cpr.seg_beats(sym_per_clk) + cpr.seg_beats(sym_per_clk) // 2 + 1
        return Case([unit_list(1, 40), unit_list(2, 24)], [0, tail], settings,
                    [target(1, TAPS_A), target(0, TAPS_B)], reset=(0, keep))
    if name == "resume":
        units_b = [("seg", 1, k) for k in range(30, full)] + [("pre", 2, 0)]
        units_b += [("seg", 2, k) for k in range(5)]
        return Case([unit_list(1, 30), units_b], [long_gap, tail], [default, default],
                    [target(1, TAPS_C), target(1, TAPS_A)])
    if name == "streams":
        settings = [cpr.Settings(span=3, weight=weights(20, 10, 5, 2, 0)), default,
                    replace(default, span=1), replace(default, span=2)]
        units_a = unit_list(1, 30)
        units_b = unit_list(2, 40)
        units_c = unit_list(3, full, 8)
        return Case([units_a, units_b, units_c], [20, long_gap, tail], settings,
                    [target(1, TAPS_A), target(0, TAPS_B), target(1, TAPS_C), target(1, TAPS_A)])
    if name == "marks":
        # A mark ends the first stream, and the next detection follows in tag
        # order three lines later. The second mark is followed at once by a
        # beat that continues the tag order. The last stream ends by the idle
        # rule, and its late mark changes nothing.
        units_a = unit_list(1, full)
        units_b = unit_list(2, 30)
        units_c = [("seg", 2, k) for k in range(30, 60)]
        settings = [default, replace(default, span=2)]
        return Case([units_a, units_b, units_c], [4, 1, tail], settings,
                    [target(1, TAPS_A), target(1, TAPS_C)],
                    marks=[1, 0, cpr.IDLE_END + 40], verify={1})
    if name == "clean":
        phase = Phase(offset=CLEAN_OFFSET, walk=CLEAN_WALK, noise=CLEAN_NOISE)
        return Case([unit_list(1, full, full) + [("pre", 3, 0)]
                     + [("seg", 3, k) for k in range(40)]], [tail], [reset_settings()] * 3,
                    [target(1, TAPS_RESET)] * 3, phase=phase, good_rate=1.0)
    if name == "loss":
        (foreign_start, foreign_end), (mute_start, mute_end) = LOSS_AT
        mute = ((0, frame.PRE_SYM + mute_start * frame.SEG_SYM,
                 frame.PRE_SYM + mute_end * frame.SEG_SYM),)
        phase = Phase(offset=CLEAN_OFFSET, walk=CLEAN_WALK, noise=CLEAN_NOISE, mute=mute)
        return Case([unit_list(1, 124)], [tail], [reset_settings()], [target(1, TAPS_RESET)],
                    phase=phase, good_rate=1.0,
                    foreign={(1, k) for k in range(foreign_start, foreign_end)})
    if name == "carrier":
        lost = ((0, frame.PRE_SYM + LOST_AT * frame.SEG_SYM, LOST_WALK),)
        phase = Phase(offset=CLEAN_OFFSET, walk=CLEAN_WALK, noise=CLEAN_NOISE, lost=lost)
        return Case([unit_list(1, full, 20)], [tail], [reset_settings()] * 2,
                    [target(1, TAPS_RESET)] * 2, phase=phase, good_rate=1.0)
    if name == "pistep":
        steps = tuple((0, frame.PRE_SYM + seg * frame.SEG_SYM + symbol, quarters)
                      for seg, symbol, quarters in PISTEP_AT)
        phase = Phase(offset=CLEAN_OFFSET, walk=CLEAN_WALK, noise=0.3, steps=steps)
        return Case([unit_list(1, 90)], [tail], [default], [target(1, TAPS_RESET)],
                    phase=phase, good_rate=1.0)
    if name == "orphanpre":
        # The pause falls inside the preamble after segment 127, so boundary
        # 127 takes the known positions of the preamble's real beats only.
        inside = (cpr.pre_beats(sym_per_clk) + full * cpr.seg_beats(sym_per_clk)
                  + cpr.pre_beats(sym_per_clk) // 2)
        return Case([unit_list(1, full, 12)], [tail], [default, replace(default, span=2)],
                    [target(1, TAPS_A), target(1, TAPS_C)], pauses={(0, inside): long_gap})
    if name == "cut":
        # Each pause ends during its drain, so the unit it falls in is still
        # open when the next unit starts a stream. The drain writes no
        # virtual beat, all but the last one, and two inside the preamble.
        # The pause in FILL_AT lets the drain complete its unit. The first
        # stream then stops inside its last segment, and the next preamble
        # starts a stream during that drain, with no orphan between.
        seg = cpr.seg_beats(sym_per_clk)
        pre = cpr.pre_beats(sym_per_clk)
        rest = seg - seg // 3
        first, second, fill = (pre + at * seg + seg // 3 for at in CUT_AT + (FILL_AT,))
        inside_pre = pre + full * seg + pre // 2
        pauses = {(0, first): cpr.IDLE_END + 1,
                  (0, second): cpr.IDLE_END + rest,
                  (0, fill): cpr.IDLE_END + rest + 1,
                  (0, inside_pre): cpr.IDLE_END + 3}
        stop = pre + full * seg + pre + CUT_LAST * seg - seg // 2
        return Case([unit_list(1, full, CUT_LAST), unit_list(3, 20)], [cpr.IDLE_END + 3, tail],
                    [reset_settings()] * 3, [target(1, TAPS_A), target(1, TAPS_C),
                                             target(0, TAPS_B)],
                    pauses=pauses, exact_pauses=True, stops={0: stop})
    if name == "cutpre":
        # The input pauses a quarter into the preamble after segment 127 and
        # resumes during the drain, after more virtual beats than the real
        # beats before the pause. The orphans then repeat every position the
        # drain has written, and the units still in the ring need boundary
        # 127 and the next stream's boundaries in time.
        pre = cpr.pre_beats(sym_per_clk)
        inside_pre = pre + full * cpr.seg_beats(sym_per_clk) + pre // 4
        virtual = pre // 4 + CUT_PRE_VIRTUAL
        return Case([unit_list(1, full, 20)], [tail], [reset_settings()] * 2,
                    [target(1, TAPS_A), target(1, TAPS_C)],
                    pauses={(0, inside_pre): cpr.IDLE_END + 1 + virtual}, exact_pauses=True)
    if name == "cutlong":
        # Each pause ends with the drain far into its segment or beyond it, so
        # the orphans repeat many positions that the drain has written.
        seg = cpr.seg_beats(sym_per_clk)
        pre = cpr.pre_beats(sym_per_clk)
        virtual = (seg - 2, seg - 1, 2 * seg - 3)
        pauses = {(0, pre + at * seg + 1): cpr.IDLE_END + 1 + count
                  for at, count in zip(CUT_LONG_AT, virtual)}
        return Case([unit_list(1, full, 8)], [tail], [reset_settings()] * 2,
                    [target(1, TAPS_A), target(1, TAPS_C)], pauses=pauses, exact_pauses=True)
    if name in ("orphan", "orphanreset"):
        # The input stops inside segment 20 for longer than a drain, or the
        # unit alone is reset there, and resumes where it stopped.
        inside = (cpr.pre_beats(sym_per_clk) + ORPHAN_AT * cpr.seg_beats(sym_per_clk)
                  + cpr.seg_beats(sym_per_clk) // 3)
        case = Case([unit_list(1, 40)], [tail], [default, replace(default, span=2)],
                    [target(1, TAPS_A)])
        if name == "orphan":
            case.pauses = {(0, inside): long_gap}
        else:
            case.reset = (0, inside)
            case.reset_resume = True
        return case
    raise ValueError(name)


def reset_settings():
    return cpr.settings_of(csr.reset_config())


CASES = ("n0", "n2", "n4", "target", "unmatched", "step", "lowenergy", "streams", "resume",
         "reset", "marks", "clean", "pistep", "loss", "carrier", "orphan", "orphanreset",
         "orphanpre", "cut", "cutpre", "cutlong")

# Lines with the reset asserted in the reset case
RESET_HOLD = 8


# =============================================================================
# Frame content
# =============================================================================

def unit_symbols(units, config, rng):
    """Symbols of a stream, per polarization, and the per-unit slices."""
    first_kind, first_sf, first_seg = units[0]
    start = first_sf * frame.SF_SYM + (0 if first_kind == "pre"
                                       else frame.PRE_SYM + first_seg * frame.SEG_SYM)
    count = sum(frame.PRE_SYM if kind == "pre" else frame.SEG_SYM for kind, _, _ in units)
    stream = frame.stream_symbols(rng, start - 2, count + 2, config)
    return stream


def unit_tags(units, case, config, rng, sym_per_clk, sf_base):
    """Tags of every beat of a stream."""
    pre_codes = cpr.PRE_CODES
    def codes(seeds):
        return [np.array([[cpr.corner_code(s) for s in row] for row in
                          frame.pilots(config.prbs_len, config.prbs_taps, seed)])
                for seed in seeds]

    own_codes = codes((config.prbs_seed_x, config.prbs_seed_y))
    foreign_codes = codes(FOREIGN_SEEDS)
    tags = []
    for kind, superframe, seg in units:
        epoch = superframe % EPOCHS
        foreign = (superframe, seg) in case.foreign
        pilot_codes = foreign_codes if foreign else own_codes
        if kind == "pre":
            count = cpr.pre_beats(sym_per_clk)
            matched = int((superframe - sf_base) not in case.unmatched)
            pilots = ((0, 0, 0), (0, 0, 0))
            hist = ((0, 0), (0, 0))
            good = 1
        else:
            count = cpr.seg_beats(sym_per_clk)
            matched = 1
            pilots = tuple(tuple(int(c) for c in pilot_codes[pol][seg]) for pol in range(2))
            if seg == 0:
                hist = tuple((int(pre_codes[pol][62]), int(pre_codes[pol][63]))
                             for pol in range(2))
            else:
                hist = tuple((int(pilot_codes[pol][seg - 1][1]), int(pilot_codes[pol][seg - 1][2]))
                             for pol in range(2))
            good = int(rng.random() < case.good_rate)
        beats = []
        for beat in range(count):
            beats.append(cpr.Tag(pre=int(kind == "pre"), first=int(beat == 0),
                                 last=int(beat == count - 1), beat=beat, seg=seg, epoch=epoch,
                                 matched=matched, good=good,
                                 emit=int(superframe not in case.verify), pilots=pilots,
                                 hist=hist))
        tags.append(beats)
    return tags


def received(stream, units, targets_of, phase, stream_number, rng, kicks):
    """Equalizer output of a stream, quantized, shape (2, count, 2)."""
    x = stream.x
    y = stream.y
    count = len(x) - 2
    unit_of_symbol = np.concatenate([np.full(frame.PRE_SYM if kind == "pre" else frame.SEG_SYM,
                                             number) for number, (kind, _, _) in enumerate(units)])
    out = np.zeros((2, count, 2), dtype=np.int64)

    # phase process
    n = np.arange(count)
    theta = (rng.uniform(0, 2 * math.pi) + 2 * math.pi * phase.offset * n / frame.SEG_SYM
             + np.cumsum(rng.normal(0.0, phase.walk, count)))
    for stream_index, symbol, quarters in phase.steps:
        if stream_index == stream_number:
            theta[symbol:] += quarters * math.pi / 2
    for stream_index, first, walk in phase.lost:
        if stream_index == stream_number:
            theta[first:] += np.cumsum(rng.normal(0.0, walk, count - first))
    kick = np.zeros(count)
    for symbol in kicks:
        kick[symbol:symbol + 3] = rng.choice((-1, 1)) * math.radians(rng.uniform(25, 40))
    present = np.ones(count)
    for stream_index, first, end in phase.mute:
        if stream_index == stream_number:
            present[first:end] = 0.0

    for pol, symbols in enumerate((x, y)):
        components = (symbols.real, symbols.imag)
        out_pol = []
        for comp in range(2):
            a = components[comp]
            value = np.zeros(count)
            for index in range(count):
                tgt = targets_of[unit_of_symbol[index]]
                taps = tgt.h[2 * pol + comp]
                used = 3 if tgt.three_tap else 2
                value[index] = sum(taps[k] * a[index + 2 - k] for k in range(used)) / 128.0
            out_pol.append(value)
        signal = present * (out_pol[0] + 1j * out_pol[1]) * np.exp(1j * (theta + kick))
        signal = signal + rng.normal(0.0, phase.noise, count) + 1j * rng.normal(0.0, phase.noise,
                                                                                  count)
        out[pol, :, 0] = fixed.quantize(signal.real, cpr.SYM_FRAC, cpr.SYM_W)
        out[pol, :, 1] = fixed.quantize(signal.imag, cpr.SYM_FRAC, cpr.SYM_W)
    return out, theta


# =============================================================================
# Lines
# =============================================================================

def build_lines(case, sym_per_clk, rng, bubbles, config, content):
    """Stimulus lines.  content holds the tags and symbols per stream, drawn
    once, so the runs with and without bubbles see the same beats."""
    beats = []          # (stream, unit, beat) or None for an idle line
    gap_rng = np.random.default_rng(content["gap_seed"])
    reset_line = None
    for number, (units, gap) in enumerate(zip(case.streams, case.gaps)):
        tags = content["tags"][number]
        written = 0
        for unit_index in range(len(units)):
            for beat in range(len(tags[unit_index])):
                if written == case.stops.get(number):
                    break
                if case.reset and case.reset[0] == number and written == case.reset[1]:
                    if not case.reset_resume:
                        break
                    reset_line = len(beats)
                    beats.extend([None] * RESET_HOLD)
                pause = case.pauses.get((number, written), 0)
                beats.extend([None] * pause)
                after_mark = bool(case.marks) and number > 0 and written == 0
                if bubbles and not after_mark and gap_rng.random() < case.bubbles:
                    bubble = int(gap_rng.integers(1, GAP_MAX + 1))
                    if not (case.exact_pauses and (pause or number > 0 and written == 0)):
                        beats.extend([None] * bubble)
                beats.append((number, unit_index, beat))
                written += 1
        if case.reset and case.reset[0] == number and not case.reset_resume:
            reset_line = len(beats)
            beats.extend([None] * RESET_HOLD)
        idle = [None] * gap
        if case.marks and case.marks[number] is not None:
            idle[case.marks[number]] = "end"
        beats.extend(idle)

    # settings switch a few beats before each superframe's first preamble beat
    sf_base = content["sf_base"]
    real = [entry for entry in beats if entry not in (None, "end")]
    sf_of_real = [case.streams[s][u][1] - sf_base for s, u, _ in real]
    switch = {}
    lead_rng = np.random.default_rng(content["gap_seed"] + 1)
    for index, (s, u, beat) in enumerate(real):
        kind = case.streams[s][u][0]
        if kind == "pre" and beat == 0 and index > 0:
            lead = int(lead_rng.integers(*CFG_LEAD))
            switch[max(1, index - lead)] = sf_of_real[index]

    lines = []
    targets = list(content["initial_banks"])
    settings = case.settings[sf_of_real[0]]
    pending = []        # (line, bank, set)
    real_index = 0
    junk_tag = cpr.Tag(0, 0, 0, 0, 0, 0, 0, 0, 0, ((0, 0, 0), (0, 0, 0)), ((0, 0), (0, 0)))
    for entry in beats:
        number = len(lines)
        for item in [p for p in pending if p[0] == number]:
            targets[item[1]] = item[2]
        if entry in (None, "end"):
            junk = rng.integers(-2048, 2048, (2, sym_per_clk, 2))
            tag = replace(junk_tag, beat=int(rng.integers(0, cpr.seg_beats(sym_per_clk))),
                          seg=int(rng.integers(0, 128)), epoch=int(rng.integers(0, 4)),
                          pre=int(rng.integers(0, 2)), first=int(rng.integers(0, 2)))
            lines.append(cpr.Line(valid=0, tag=tag, x=junk[0], y=junk[1], settings=settings,
                                  targets=tuple(targets), end=int(entry == "end")))
            continue
        if real_index in switch:
            settings = case.settings[switch[real_index]]
        s, u, beat = entry
        tag = content["tags"][s][u][beat]
        if tag.pre and tag.first and real_index > 0:
            superframe = case.streams[s][u][1] - sf_base
            pending.append((number + cpr.TGT_SETTLE, tag.epoch & 1, case.targets[superframe]))
        offset = content["offsets"][s][u] + beat * sym_per_clk
        symbols = content["symbols"][s][:, offset:offset + sym_per_clk]
        lines.append(cpr.Line(valid=1, tag=tag, x=symbols[0], y=symbols[1], settings=settings,
                              targets=tuple(targets)))
        real_index += 1
    return lines, reset_line


def draw_content(case, sym_per_clk, rng, config):
    sf_base = case.streams[0][0][1]
    content = {"tags": [], "symbols": [], "offsets": [], "sf_base": sf_base,
               "gap_seed": int(rng.integers(0, 1 << 30)), "theta": []}
    first_sf = case.streams[0][0][1] - sf_base
    banks = [case.targets[first_sf], case.targets[first_sf]]
    banks[(case.streams[0][0][1] % EPOCHS) & 1] = case.targets[first_sf]
    content["initial_banks"] = tuple(banks)
    for number, units in enumerate(case.streams):
        tags = unit_tags(units, case, config, rng, sym_per_clk, sf_base)
        stream = unit_symbols(units, config, rng)
        targets_of = [case.targets[superframe - sf_base] for _, superframe, _ in units]
        offsets = np.cumsum([0] + [frame.PRE_SYM if kind == "pre" else frame.SEG_SYM
                                   for kind, _, _ in units[:-1]])
        kicks = []
        if case.phase.pilot_kicks:
            segments = [number_ for number_, (kind, _, _) in enumerate(units) if kind == "seg"]
            chosen = rng.choice(segments, size=case.phase.pilot_kicks, replace=False)
            kicks = [int(offsets[c]) + frame.DATA_SYM for c in chosen]
        symbols, theta = received(stream, units, targets_of, case.phase, number, rng, kicks)
        content["theta"].append(theta)
        content["tags"].append(tags)
        content["symbols"].append(symbols)
        content["offsets"].append(offsets)
    return content


# =============================================================================
# Low-energy search
# =============================================================================

def low_energy_config(case, rng):
    """PRBS seeds and an energy threshold that give a run of missing
    boundaries longer than the window, and isolated missing ones."""
    taps = case.targets[0]
    span = case.settings[0].span
    for _ in range(400):
        seeds = [int(s) for s in rng.integers(1, 1 << frame.PRBS_LEN, 2)]
        config = frame.FrameConfig(prbs_seed_x=seeds[0], prbs_seed_y=seeds[1])
        energy = []
        for seg in range(frame.SEG_PER_SF):
            codes = [[cpr.corner_code(s) for s in frame.pilots(config.prbs_len, config.prbs_taps,
                                                               seed)[seg]] for seed in seeds]
            tag = cpr.Tag(0, 1, 0, 0, seg, 0, 1, 1, 1, tuple(map(tuple, codes)), ((0, 0), (0, 0)))
            refs = cpr.references(taps, False, tag, [frame.SEG_SYM - 1])
            energy.append(int(np.sum(refs * refs)))
        energy = np.array(energy)
        for threshold in sorted(set(energy.tolist())):
            missing = energy < threshold
            runs = run_lengths(missing)
            if 0.25 < missing.mean() < 0.6 and max(runs, default=0) > 2 * span + 1 \
                    and runs.count(1) >= 3:
                thr = -(-threshold // (1 << cpr.ENERGY_SHIFT))
                if np.array_equal(energy < thr << cpr.ENERGY_SHIFT, missing):
                    return config, thr
    raise RuntimeError("no PRBS seed gives a low-energy run")


def run_lengths(flags):
    runs = []
    length = 0
    for flag in list(flags) + [False]:
        if flag:
            length += 1
        elif length:
            runs.append(length)
            length = 0
    return runs


# =============================================================================
# Coverage
# =============================================================================

def coverage(name, result):
    """Conditions that the case must reach."""
    missing = []
    units = [u for u in result.units if not u.pre]
    boundaries = [b for stream in result.boundaries for b in stream]
    slips = [u for u in units if u.quadrant not in (None, 0)]
    if name not in ("step", "orphan", "orphanreset", "orphanpre", "cut") \
            and len(result.drifts) < 20:
        missing.append("drifts")
    if not any(u.seg == 0 for u in units) and name != "step":
        missing.append("segment 0")
    if name == "n4":
        outliers = 0
        for stream in result.boundaries:
            for k, b in enumerate(stream):
                if not b.raw:
                    continue
                span = min(b.settings.span, cpr.SPAN_MAX)
                for j in range(max(0, k - span), min(len(stream), k + span + 1)):
                    if stream[j].raw and abs(cpr.wrap_quarter(stream[j].phase - b.phase)) \
                            > b.settings.outlier_thr:
                        outliers += 1
        if outliers == 0:
            missing.append("outlier")
    if name == "step":
        if not slips:
            missing.append("slip")
        if not any(r[3] for r in result.reports):
            missing.append("slip report")
    if name == "lowenergy":
        if sum(not b.raw for b in boundaries) < 10:
            missing.append("missing boundaries")
        no_reference = 0
        for stream in result.boundaries:
            for k, b in enumerate(stream):
                span = min(b.settings.span, cpr.SPAN_MAX)
                if not any(stream[j].raw for j in range(max(0, k - span),
                                                        min(len(stream), k + span + 1))):
                    no_reference += 1
        if no_reference == 0:
            missing.append("boundary without reference")
    if name == "unmatched":
        if not any(u.pre and not u.tag.matched for u in result.units):
            missing.append("unmatched preamble")
        if not any(not stream[0].raw for stream in result.boundaries):
            missing.append("stream start without raw phase")
    if name == "target":
        taps = {u.targets.three_tap for u in result.units}
        if taps != {0, 1}:
            missing.append("2-tap and 3-tap epochs")
    if name == "resume":
        starts = [stream[0].units[0] for stream in result.boundaries]
        if not any(not unit.pre for unit in starts):
            missing.append("stream that starts with a segment")
    if name == "orphanpre":
        partial = [u for u in result.units if u.partial]
        if not partial or not partial[0].pre or not partial[0].stream_boundaries[-1].raw:
            missing.append("partial preamble with a raw boundary phase")
        if not result.orphan_beats or result.orphan_reports:
            missing.append("orphan preamble beats and no orphan report")
        if not any(stream[0].units[0].seg == 0 and not stream[0].units[0].pre
                   for stream in result.boundaries):
            missing.append("stream that starts at segment 0")
    if name == "cut":
        cut = [u for u in result.units if u.cut]
        resumed = {u.seg for u in cut if not u.pre}
        if resumed != {*CUT_AT, CUT_LAST - 1}:
            missing.append(f"segments cut short: {sorted(resumed)}, not "
                           f"{[*CUT_AT, CUT_LAST - 1]}")
        if not any(u.pre and u.tag.matched for u in cut):
            missing.append("matched preamble cut short")
        if not any(u.partial and not u.cut and u.seg == FILL_AT for u in result.units):
            missing.append(f"segment {FILL_AT} completed by its drain")
        if not result.orphan_beats or not result.orphan_reports:
            missing.append("orphan beats and reports")
        starts = [(stream[0].units[0].pre, stream[0].units[0].seg)
                  for stream in result.boundaries[1:]]
        wanted = [(0, CUT_AT[0] + 1), (0, CUT_AT[1] + 1), (0, FILL_AT + 1), (0, 0), (1, 0)]
        if starts != wanted:
            missing.append(f"streams that start after the cut units at {starts}, not {wanted}")
    if name == "cutpre":
        cut = [u for u in result.units if u.cut]
        if len(cut) != 1 or not cut[0].pre or not cut[0].tag.matched:
            missing.append("one matched preamble cut short")
        if not result.orphan_beats:
            missing.append("orphan beats")
        if not any(u.flushed and not u.pre and u.seg == frame.SEG_PER_SF - 5
                   for u in result.units):
            missing.append(f"segment {frame.SEG_PER_SF - 5} flushed")
        starts = [(stream[0].units[0].pre, stream[0].units[0].seg)
                  for stream in result.boundaries[1:]]
        if starts != [(0, 0)]:
            missing.append(f"stream that starts after the cut preamble at {starts}, not [(0, 0)]")
    if name == "cutlong":
        cut = sorted(u.seg for u in result.units if u.cut)
        if cut != [CUT_LONG_AT[0]]:
            missing.append(f"segments cut short: {cut}, not {[CUT_LONG_AT[0]]}")
        filled = sorted(u.seg for u in result.units if u.partial and not u.cut)
        if filled != list(CUT_LONG_AT[1:]):
            missing.append(f"segments completed by their drain: {filled}, not "
                           f"{list(CUT_LONG_AT[1:])}")
        starts = [stream[0].units[0].seg for stream in result.boundaries[1:]]
        if starts != [at + 1 for at in CUT_LONG_AT]:
            missing.append(f"streams that start at segments {starts}")
    if name in ("orphan", "orphanreset"):
        orphans = [fields for _, fields, _, _ in result.beats if not fields[7]]
        if not any(r[0] == ORPHAN_AT and not r[2] and r[6] == r[7] == 0 for r in result.reports):
            missing.append("report of a segment that ends in orphans")
        if not any(stream[0].units[0].seg == ORPHAN_AT + 1 for stream in result.boundaries):
            missing.append("stream that starts after the orphans")
        if not orphans:
            missing.append("orphan beats")
    if name == "reset":
        cut = [u for u in result.units if u.epoch == 1 and not u.pre]
        if not cut or max(u.seg for u in cut) < 30:
            missing.append("segments held at the reset")
    if name == "streams":
        if not any(u.flushed for u in result.units):
            missing.append("flushed unit")
        if result.drains < 2:
            missing.append("drain between streams")
    if name == "n4" and {r[4] for r in result.reports if r[2]} != {0, 1}:
        missing.append("pilot pass and fail")
    if name in ("n4", "target"):
        weighted = [b for b in boundaries if b.raw and b.middle and b.settings.mid_weight]
        if not any(b.phase != b.check for b in weighted):
            missing.append("raw phase moved by the middle pilot")
    if name in ("n4", "carrier"):
        outcomes = {int(abs(track) > unit.settings.phase_thr)
                    for r, (tested, track), unit in zip(result.reports, result.track_errors,
                                                        result.report_units)
                    if tested and unit is not None and r[5] <= unit.settings.pilot_err_thr}
        if outcomes != {0, 1}:
            missing.append("phase test pass and fail")
    return missing


def longest_fail_run(reports, pilot_valid):
    """Longest run of failed pilot checks among the valid reports."""
    run = longest = 0
    for report, checked in zip(reports, pilot_valid):
        if checked:
            run = run + 1 if report[4] else 0
            longest = max(longest, run)
    return longest


def loss_properties(result):
    """Before the losses no run of failed checks reaches lof_pilot_run, and
    each loss reaches it within LOSS_BOUND times that many segments."""
    failed = []
    limit = csr.reset_config()["lof_pilot_run"]
    checks = {r[0]: (r[4], valid) for r, valid in zip(result.reports, result.pilot_valid)}

    def first_trip(first, end):
        run = 0
        for seg in range(first, end):
            fail, valid = checks.get(seg, (0, 0))
            if valid:
                run = run + 1 if fail else 0
            if run >= limit:
                return seg
        return None

    clean_trip = first_trip(0, LOSS_AT[0][0])
    if clean_trip is not None:
        failed.append(f"lof_pilot_run reached at segment {clean_trip} before the losses")
    for first, end in LOSS_AT:
        trip = first_trip(first, end)
        if trip is None or trip >= first + LOSS_BOUND * limit:
            failed.append(f"loss from segment {first} reached lof_pilot_run at {trip}")

    # a lost signal fails every valid check, so it trips at the
    # lof_pilot_run-th valid check
    first, end = LOSS_AT[1]
    valid = [seg for seg in range(first, end) if checks.get(seg, (0, 0))[1]]
    if len(valid) < limit or first_trip(first, end) != valid[limit - 1]:
        failed.append(f"lost signal from segment {first} not declared at its "
                      f"{limit}th valid check")
    return failed


def carrier_properties(result):
    """Before the lost carrier no run reaches lof_pilot_run, and after it at
    least LOST_RATE of the valid checks fail, the phase test failing that
    many on its own."""
    failed = []
    limit = csr.reset_config()["lof_pilot_run"]
    before = [(r, valid) for r, valid in zip(result.reports, result.pilot_valid)
              if r[0] < LOST_AT and r[1] == 1]
    if longest_fail_run([r for r, _ in before], [v for _, v in before]) >= limit:
        failed.append("lof_pilot_run reached before the lost carrier")
    after = [(r, track) for r, valid, track, unit in zip(result.reports, result.pilot_valid,
                                                         result.track_errors, result.report_units)
             if valid and (r[1] != 1 or r[0] >= LOST_AT)]
    if not after:
        return failed + ["no valid check after the lost carrier"]
    rate = sum(r[4] for r, _ in after) / len(after)
    threshold = reset_settings().phase_thr
    phase_rate = sum(abs(track) > threshold for _, (_, track) in after) / len(after)
    print(f"gen_cpr: carrier {len(after)} valid checks after the loss, {rate:.1%} failed, "
          f"{phase_rate:.1%} by the phase test")
    if rate < LOST_RATE or phase_rate < LOST_RATE:
        failed.append(f"{rate:.1%} of the checks fail after the lost carrier, "
                      f"{phase_rate:.1%} by the phase test")
    return failed


def phase_errors(case, content, result):
    """Largest error in degrees between each segment's symbol phases and
    the phase of its channel, by (stream, unit index)."""
    errors = {}
    units = iter(result.units)
    for number, members in enumerate(case.streams):
        theta = content["theta"][number]
        for index, (kind, _, _) in enumerate(members):
            unit = next(units)
            if kind == "pre":
                continue
            start = content["offsets"][number][index]
            truth = theta[start:start + frame.SEG_SYM]
            error = np.angle(np.exp(1j * (2 * math.pi * unit.phases / cpr.TURN - truth)))
            errors[(number, index)] = float(np.degrees(np.max(np.abs(error))))
    return errors


def properties(name, case, content, lines, result):
    """Conditions on the model's own outcome that a case exists to show."""
    failed = []
    slips = [(n, r[0], r[1]) for n, r in enumerate(result.reports) if r[3]]
    if name == "n0" and len(result.boundaries) != 1:
        failed.append("a preamble with emit clear started a stream")
    if name == "marks":
        marked = [n for n, line in enumerate(lines) if line.end]
        if len(result.boundaries) != 3:
            failed.append(f"{len(result.boundaries)} streams, not 3")
        if not any(n + 1 < len(lines) and lines[n + 1].valid for n in marked):
            failed.append("beat on the line after a mark")
        first_real = next(n for n, line in enumerate(lines) if line.valid)
        last_real = max(n for n, line in enumerate(lines) if line.valid)
        if not any(n > last_real + cpr.IDLE_END + 1 for n in marked):
            failed.append("mark after an idle end")
        if first_real > marked[0]:
            failed.append("mark after the first stream")
        if sum(u.flushed for u in result.units) < 3:
            failed.append("flushed units in every stream")
    if name == "clean":
        if slips:
            failed.append(f"slips on a clean channel at {slips}")
        run = longest_fail_run(result.reports, result.pilot_valid)
        if run >= csr.reset_config()["lof_pilot_run"]:
            failed.append(f"{run} failed pilot checks in a row")
    if name == "loss":
        failed += loss_properties(result)
    if name == "carrier":
        failed += carrier_properties(result)
    if name == "pistep":
        wanted = [seg for seg, _, _ in PISTEP_AT]
        if [seg for _, seg, _ in slips] != wanted:
            failed.append(f"slips at segments {[seg for _, seg, _ in slips]}, not {wanted}")
        errors = phase_errors(case, content, result)
        stepped = {1 + seg for seg in wanted}
        damaged = sorted(index - 1 for (_, index), error in errors.items()
                         if error > CONFINE_LIMIT and index not in stepped)
        if damaged:
            failed.append(f"phase error above {CONFINE_LIMIT} degrees in segments {damaged}")
    return failed


# =============================================================================
# Files
# =============================================================================

def symbol_text(x, y):
    return " ".join(str(int(v)) for v in np.concatenate([np.ravel(x), np.ravel(y)]))


def write_files(out, sym_per_clk, lines, result, reset_line):
    settings_ids = {}
    target_ids = {}
    for line in lines:
        settings_ids.setdefault(line.settings, len(settings_ids))
        for tgt in line.targets:
            target_ids.setdefault(tgt, len(target_ids))
    out.mkdir(parents=True, exist_ok=True)

    rows = []
    for s in settings_ids:
        rows.append(" ".join(str(v) for v in [s.span, *s.weight, s.outlier_thr, s.energy_thr,
                                              s.pilot_err_thr, s.mid_weight, s.phase_thr]))
    (out / "settings.txt").write_text("\n".join(rows) + "\n")
    rows = []
    for t in target_ids:
        rows.append(" ".join(str(v) for v in [t.three_tap, *[h for row in t.h for h in row],
                                              *t.scale]))
    (out / "targets.txt").write_text("\n".join(rows) + "\n")

    rows = []
    for line in lines:
        fields = line.tag.fields()
        word = tag_word(sym_per_clk, fields[:9], fields[9:15], fields[15:])
        values = [line.valid | line.end << 1, word,
                  settings_ids[line.settings], target_ids[line.targets[0]],
                  target_ids[line.targets[1]]]
        rows.append(" ".join(str(v) for v in values) + " " + symbol_text(line.x, line.y))
    (out / "stim.txt").write_text("\n".join(rows) + "\n")

    rows = []
    for trigger, fields, x, y in result.beats:
        head = [0, 0, trigger[1]] if trigger[0] == "R" else [1, trigger[1], trigger[2]]
        head.append(tag_word(sym_per_clk, fields[:9], fields[9:15], fields[15:]))
        rows.append(" ".join(str(v) for v in head) + " " + symbol_text(x, y))
    (out / "expect_beats.txt").write_text("\n".join(rows) + "\n")
    (out / "expect_phase.txt").write_text(
        "".join(" ".join(str(int(v)) for v in phases) + "\n" for phases in result.beat_phases))
    (out / "expect_drift.txt").write_text(
        "".join(" ".join(str(v) for v in drift) + "\n" for drift in result.drifts))
    segments = [report for _, report, _ in result.monitor if report.seg_valid]
    preambles = [report for _, report, _ in result.monitor if report.pre_valid]
    if len(segments) != len(result.reports):
        raise AssertionError("segment reports and their energies differ in number")
    rows = []
    for report, checked, energy, (tested, track) in zip(result.reports, result.pilot_valid,
                                                         segments, result.track_errors):
        energies = " ".join(f"{v:x}" for v in energy.seg_err + energy.seg_ref)
        fields = list(report[:5]) + [checked] + list(report[5:])
        rows.append(" ".join(str(v) for v in fields)
                    + f" {energy.pilot_err} {energies} {tested} {track}\n")
    (out / "expect_rpt.txt").write_text("".join(rows))
    (out / "expect_pre.txt").write_text(
        "".join(" ".join(f"{v:x}" for v in report.pre_err + report.pre_ref) + "\n"
                for report in preambles))
    meta = [sym_per_clk, cpr.delay(sym_per_clk), len(lines), len(result.beats),
            len(result.drifts), len(result.reports), len(settings_ids), len(target_ids),
            -1 if reset_line is None else reset_line, RESET_HOLD, len(preambles)]
    (out / "meta.txt").write_text(" ".join(str(v) for v in meta) + "\n")


def strip_timing(result):
    beats = [(tag, x.tolist(), y.tolist(), phases.tolist())
             for (_, tag, x, y), phases in zip(result.beats, result.beat_phases)]
    drifts = [drift[1:] for drift in result.drifts]
    monitor = [report for _, report, _ in result.monitor]
    return beats, drifts, result.reports, result.pilot_valid, result.track_errors, monitor


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--case", choices=CASES, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--reduced", action="store_true")
    parser.add_argument("--plain", action="store_true", help="no input bubbles")
    args = parser.parse_args()
    sym_per_clk = 2 if args.reduced else 8
    rng = np.random.default_rng([args.seed, CASES.index(args.case), sym_per_clk])

    cpr.rotate_check(rng)
    case = make_case(args.case, sym_per_clk, rng)
    config = frame.FrameConfig()
    if args.case == "lowenergy":
        config, threshold = low_energy_config(case, rng)
        case.settings = [replace(s, energy_thr=threshold) for s in case.settings]

    content = draw_content(case, sym_per_clk, rng, config)
    lines, reset_line = build_lines(case, sym_per_clk, rng, not args.plain, config, content)
    exact = case.exact_pauses
    if reset_line is None:
        result = cpr.run(lines, sym_per_clk, exact_drain=exact)
    else:
        result = cpr.run_with_reset(lines, sym_per_clk, reset_line)

    # Bubbles change latency only.  A reset cuts the output at a clock, so
    # the reset case is not compared.
    if reset_line is None:
        plain_lines, _ = build_lines(case, sym_per_clk, rng, False, config, content)
        plain = cpr.run(plain_lines, sym_per_clk, exact_drain=exact)
        if strip_timing(plain) != strip_timing(result):
            print("gen_cpr: the model gives other results without bubbles", file=sys.stderr)
            return 1

    write_files(args.out, sym_per_clk, lines, result, reset_line)
    missing = coverage(args.case, result)
    failed = properties(args.case, case, content, lines, result)
    flushed = sum(u.flushed for u in result.units)
    slips = sum(r[3] for r in result.reports)
    print(f"gen_cpr: {args.case} SYM_PER_CLK={sym_per_clk}, {len(lines)} lines, "
          f"{len(result.beats)} beats, {len(result.reports)} segments, {len(result.drifts)} "
          f"drifts, {slips} slips, {flushed} flushed units, {result.drains} drains")
    if missing:
        print(f"gen_cpr: not covered: {', '.join(missing)}", file=sys.stderr)
    if failed:
        print(f"gen_cpr: property failed: {'; '.join(failed)}", file=sys.stderr)
    return 1 if missing or failed else 0


if __name__ == "__main__":
    sys.exit(main())
