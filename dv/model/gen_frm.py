#!/usr/bin/env python3
# =============================================================================
# gen_frm.py : stimulus and expected outputs of the orm_frm testbench
# =============================================================================
"""Writes the files that tb_orm_frm reads, one value a token, decimal but for
the tag word.

meta.txt    SYM_PER_CLK, lines
stim.txt    one line a clock from the first clock after reset: i_valid,
            i_los, i_blank, i_pilot_valid, i_pilot_fail, i_pilot_seg,
            i_pilot_epoch, then the committed
            corr_thr, prbs_len, prbs_taps, prbs_seed_x, prbs_seed_y and
            lof_pilot_run, then for X and then Y the samples 0 to
            2 * SYM_PER_CLK - 1, real part then imaginary part
            With orm_in in front (cases blank_edge and los_edge) the line
            drives orm_in instead, i_los and i_blank are 0, and
            pwr_window_log2, los_thr, los_hyst, blank_thr and blank_run
            follow lof_pilot_run
expect.txt  one line a clock: o_valid, the tag word, o_sf_start,
            o_sync_state, o_corr_valid, o_corr_re, o_corr_im, o_ev_relock,
            o_ev_missed, o_ev_lof, o_stream_end, then the output samples as
            in stim.txt

The input comes from the channel generator.  Every case is also run by the
model without its random bubbles, and the generator stops with an error
unless both runs give the same output beats and events, and unless the case
reaches the sync states it is written for.  In the cases with orm_in in
front it also stops unless every unit's good is clear exactly when a
planted flag touches it, unless enough units are cleared only by a flag that
reaches back from a later beat, and unless every segment planted with dark
samples but no dark beat is good.
"""

import argparse
import pathlib
import sys
from dataclasses import dataclass, field

import numpy as np

from ormoc import channel
from ormoc import frame
from ormoc import frm
from ormoc import inp
from ormoc import tag

BUILDS = {"full": 8, "reduced": 2}
CASES  = ("lock", "steady", "lof", "lof_pilot", "pilot", "pilot_edge", "offsets", "blank_edge",
          "los_edge")
FRONT_CASES = ("blank_edge", "los_edge")

GAP_PROBABILITY  = 0.1
GAP_MAX          = 4
QUIET_GAP        = 16
DRAIN            = 40
LEAD_BEATS       = 40
BURST_ES_N0_DB   = -8.0
BURST_SYMBOLS    = 48
FLAG_RUNS_PER_SF = 6
FLAG_RUN_MAX     = 30
LOF_STREAMS      = 3
PILOT_STREAMS    = 3
IN_DEFAULT_CFG   = {"pwr_window_log2": 6, "los_thr": 0x100, "los_hyst": 0x100,
                    "blank_thr": 0x80, "blank_run": 16}
IN_FIELDS        = tuple(IN_DEFAULT_CFG)
FRONT_LEAD_BEATS = 42     # puts the unit edges of the detected stream at 2 mod 4
UNIT_SPACING     = 4      # units from the end of one planted event to the next
PRE_MARGIN       = 2      # segments kept clear around every preamble
LOOK_BACK        = 16
BACK_ONLY_MIN    = 10     # units that only a flag from a later beat clears

VERIFY   = frm.SYNC_VERIFY
LOCK     = frm.SYNC_LOCK
FLYWHEEL = frm.SYNC_FLYWHEEL


# =============================================================================
# Input beats
# =============================================================================

def channel_symbols(seed, count, sym_per_clk, first_preamble, **options):
    """Per-symbol sample pairs (symbols, 2, 2) of X and Y, with the first
    preamble at stream symbol first_preamble."""
    frame_offset = (frame.SF_SYM - first_preamble) % frame.SF_SYM
    beats, _ = channel.generate(seed, count, sym_per_clk=sym_per_clk, rotation="random",
                                phase="random", frame_offset=frame_offset, **options)
    valid = beats[beats["valid"]]
    return [valid[name].astype(np.int64).reshape(-1, 2, 2) for name in ("x", "y")]


def insert_symbols(symbols, at, count):
    """Repeats the count symbols before at, so every later symbol moves by
    count."""
    return [np.concatenate([pol[:at], pol[at - count:at], pol[at:]]) for pol in symbols]


def to_beats(symbols, sym_per_clk):
    usable = len(symbols[0]) // sym_per_clk * sym_per_clk
    return [pol[:usable].reshape(-1, 2 * sym_per_clk, 2) for pol in symbols]


def flag_runs(rng, beats, runs):
    flags = np.zeros(beats, dtype=bool)
    for _ in range(runs):
        start = int(rng.integers(0, beats))
        flags[start:start + int(rng.integers(1, FLAG_RUN_MAX))] = True
    return flags


# =============================================================================
# Case description
# =============================================================================

@dataclass
class Case:
    geometry: frm.Geometry
    x: np.ndarray
    y: np.ndarray
    los: np.ndarray
    blank: np.ndarray
    base_cfg: dict
    gaps: float
    quiet: dict = field(default_factory=dict)      # valid beat -> cfg changes
    commits: dict = field(default_factory=dict)    # superframe number -> cfg changes
    reports: object = None        # function(result, rng) -> [(clock, fail, segment, epoch)]
    rounds: int = 1                                # model runs that place the reports
    expect: list = field(default_factory=list)     # per stream: (states, stop reason)
    offsets: object = None                         # offsets the streams must show
    stops: dict = field(default_factory=dict)      # stream -> first withheld output beat
    front: bool = False                            # orm_in in front of the framer
    planter: object = None                         # its planted flags, with orm_in in front
    in_lines: dict = None                          # orm_in fields by clock


def layout(case, rng):
    """Valid pattern and configuration by clock: random bubbles, the quiet
    gaps with their changes in the middle, and a drain of bubbles."""
    valid = []
    fields = frm.CFG_FIELDS + (IN_FIELDS if case.front else ())
    cfg_lines = {name: [] for name in fields}
    current = {**IN_DEFAULT_CFG, **case.base_cfg}

    def line(bit):
        valid.append(bit)
        for name in fields:
            cfg_lines[name].append(current[name])

    for beat in range(len(case.x)):
        if beat in case.quiet:
            for _ in range(QUIET_GAP // 2):
                line(False)
            current.update(case.quiet[beat])
            for _ in range(QUIET_GAP - QUIET_GAP // 2):
                line(False)
        if case.gaps > 0 and rng.random() < case.gaps:
            for _ in range(int(rng.integers(1, GAP_MAX + 1))):
                line(False)
        line(True)
    for _ in range(DRAIN):
        line(False)
    return np.array(valid), {name: np.array(values) for name, values in cfg_lines.items()}


def front_end(case, valid, cfg):
    """orm_in in front: its flags from the model, and the valid pattern and
    beats that reach the framer.  Beat k leaves inp.IN_LATENCY clocks after
    beat k + inp.HOLD_BEATS is presented, and the last inp.HOLD_BEATS beats
    stay held."""
    clocks = np.flatnonzero(valid)
    in_cfg = {name: cfg[name][clocks] for name in IN_FIELDS}
    result = inp.run(case.x, case.y, in_cfg)
    framed = len(clocks) - inp.HOLD_BEATS
    frm_valid = np.zeros(len(valid), dtype=bool)
    frm_valid[clocks[inp.HOLD_BEATS:] + inp.IN_LATENCY] = True
    flagged = (result.los | result.blank)[:framed]
    return result, frm_valid, case.x[:framed], case.y[:framed], flagged


def simulate(case, gaps_seed):
    """Model run of the case on one layout, reports placed on its timeline.
    A case whose reports end streams places them over several rounds, each
    on the timeline that the reports of the round before gave."""
    rng = np.random.default_rng(gaps_seed)
    valid, cfg = layout(case, rng)
    frm_valid, x, y = valid, case.x, case.y
    flagged = case.los | case.blank
    if case.front:
        _, frm_valid, x, y, flagged = front_end(case, valid, cfg)
        case.in_lines = {name: cfg[name] for name in IN_FIELDS}
    reports = []
    result = frm.run(case.geometry, frm_valid, x, y, flagged, reports, cfg, case.commits)
    for _ in range(case.rounds):
        if case.reports:
            reports = case.reports(result, np.random.default_rng(gaps_seed + 1))
        result = frm.run(case.geometry, frm_valid, x, y, flagged, reports, cfg, case.commits)
    return valid, reports, result


def scenario_errors(case, result, summary):
    errors = []
    if len(result.streams) != len(case.expect):
        errors.append(f"{len(result.streams)} streams, {len(case.expect)} expected")
    for number, (stream, (states, reason)) in enumerate(zip(result.streams, case.expect)):
        seen = [superframe.state for superframe in stream.superframes]
        if seen[:len(states)] != states or (reason and len(seen) != len(states)):
            errors.append(f"stream {number}: states {seen}, expected {states}")
        if stream.stop_reason != reason:
            errors.append(f"stream {number}: stop '{stream.stop_reason}', expected '{reason}'")
    if case.offsets is not None:
        seen = [stream.offset for stream in result.streams]
        if seen != case.offsets:
            errors.append(f"offsets {seen}, expected {case.offsets}")
    ends = np.flatnonzero(result.stream_end)
    stopped = [stream for stream in result.streams if stream.stop_beat is not None]
    if len(ends) != len(stopped):
        errors.append(f"{len(ends)} stream ends for {len(stopped)} stopped streams")
    for number, stream in enumerate(result.streams[:-1]):
        last = max(clock for s, _, clock in result.beats if s == number)
        first = min(clock for s, _, clock in result.beats if s == number + 1)
        between = [clock for clock in ends if last < clock < first]
        if len(between) != 1:
            errors.append(f"stream {number}: {len(between)} stream ends before the next stream")
    if case.front and result.streams:
        planter = case.planter
        if result.streams[0].j0 != planter.j0:
            errors.append(f"stream detected at beat {result.streams[0].j0}, planted for "
                          f"{planter.j0}")
        good = {}
        for stream, q, clock in result.beats:
            if stream == 0 and result.tag[clock][1]:
                good[len(good)] = bool(result.tag[clock][7])
        touched = planter.unit_touch(planter.flags)
        touched_old = planter.unit_touch(planter.old_flags)
        wrong = [unit for unit in good if unit < len(touched) and good[unit] == touched[unit]]
        if wrong:
            errors.append(f"units {wrong[:8]} have good set against the planted flags")

        # units that only a flag reaching back from a later beat clears, which
        # the rule before the look-back left good
        back_only = [unit for unit in good if unit < len(touched_old) and not good[unit]
                     and not touched_old[unit]]
        if len(back_only) < BACK_ONLY_MIN:
            errors.append(f"only {len(back_only)} units are cleared by a flag from a later beat")

        summary.append(f"{len(back_only)} units cleared by a flag from a later beat")

        # dark samples but no dark beat leave a unit good
        if planter.partial:
            dark_good = [unit for unit in planter.partial
                         if good.get(unit) and dark_samples_in(result, 0, unit)]
            if len(dark_good) != len(planter.partial):
                errors.append(f"{len(dark_good)} of {len(planter.partial)} partly dark units "
                              f"are good with dark samples")
            summary.append(f"{len(dark_good)} units good with dark samples")
    for number, beat in case.stops.items():
        if number < len(result.streams) and result.streams[number].stop_beat != beat:
            errors.append(f"stream {number} stops at output beat "
                          f"{result.streams[number].stop_beat}, expected {beat}")
    return errors


def dark_samples_in(result, stream, unit):
    """Does an output beat of the unit hold a sample that is 0 in X and Y."""
    geometry = frm.Geometry(int(result.x.shape[1]) // 2)
    q0, q1 = frm.unit_beats(geometry, unit)
    clocks = [clock for number, q, clock in result.beats if number == stream and q0 <= q <= q1]
    zero = [np.all(result.x[clock] == 0, axis=-1) & np.all(result.y[clock] == 0, axis=-1)
            for clock in clocks]
    return bool(np.any(zero))


# =============================================================================
# Pilot reports
# =============================================================================

def segment_beats(result, geometry, stream, superframe, beat):
    """(segment, leave clock) of one beat of every segment of a superframe."""
    picks = []
    for number, q, clock in result.beats:
        if number != stream or q // geometry.sf_beats != superframe:
            continue
        fields = result.tag[clock]
        if not fields[0] and fields[3] == beat:
            picks.append((int(fields[4]), clock))
    return picks


def report_of(result, clock, segment, fail, early=1):
    """A report of the segment whose beat left on clock, placed as orm_cpr's
    would come: on the clock after the first beat of the unit before the one
    where it takes effect (early = 1), or that many units earlier.  It
    keeps clock + 1 when that comes later.  A segment whose check would
    take effect after its stream ends gives None, because orm_frm asserts
    that reports come in unit order."""
    geometry = frm.Geometry(int(result.x.shape[1]) // 2)
    stream, q = next((s, q) for s, q, c in result.beats if c == clock)
    unit = q // geometry.sf_beats * frm.SF_UNITS + 1 + segment
    target = unit + frm.PCHK_UNITS[geometry.sym_per_clk] - 1 - early
    leaves = {q: c for s, q, c in result.beats if s == stream}
    first = frm.unit_beats(geometry, target)[0] if target > unit else q
    if frm.unit_beats(geometry, target + early)[1] not in leaves:
        return None
    return (max(clock, leaves[first]) + 1, bool(fail), segment, int(result.tag[clock][5]))


def random_reports(geometry, fail_probability):
    """One report a segment, on the clock after its last beat leaves."""
    def place(result, rng):
        reports = []
        last = geometry.seg_beats - 1
        for number, stream in enumerate(result.streams):
            for index in range(len(stream.superframes)):
                for segment, clock in segment_beats(result, geometry, number, index, last):
                    fail = rng.random() < fail_probability
                    report = report_of(result, clock, segment, fail)
                    if report is not None:
                        reports.append(report)
        # some in hunt before the first detection
        first = result.streams[0].detect_clock if result.streams else result.lines
        for clock in set(rng.integers(0, max(first - 10, 1), 8).tolist()):
            reports.append((int(clock), True, int(rng.integers(0, frame.SEG_PER_SF)),
                            int(rng.integers(0, frm.EPOCHS))))
        return reports
    return place


def coincident_reports(geometry, others, last_fails):
    """The reports of others whose checks take effect before superframe 4 of
    the first stream, where lof_pilot_run becomes 1, then one whose check
    takes effect at the last beat of segment 127 before the third missed
    preamble.  When it fails, it ends the frame, so that preamble is
    withheld untested."""
    def place(result, rng):
        before = frm.unit_beats(geometry, 4 * frm.SF_UNITS - 1)[0]
        cut = next((c for s, q, c in result.beats if s == 0 and q == before), result.lines)
        reports = [report for report in others(result, rng) if report[0] <= cut]
        segment = frame.SEG_PER_SF - frm.PCHK_UNITS[geometry.sym_per_clk]
        picks = dict(segment_beats(result, geometry, 0, 4, geometry.seg_beats - 1))
        if segment in picks:
            reports.append(report_of(result, picks[segment], segment, last_fails))
        if None in reports:
            raise ValueError("the coincident check has no unit to take effect at")
        return reports
    return place


def pilot_lof_reports(geometry, stop_segment, edge, streams):
    """In each of the first streams, fail runs that stay below
    lof_pilot_run = 4 in lock, then four failures, the last of a segment
    whose check withholds stop_segment.  With edge set, that last report
    comes PCHK_LEAD clocks before the beat at which it takes effect leaves,
    the latest that orm_frm allows.  A stream lies where the case places it
    only once every stream before it has stopped on its pilots, so each
    round places the streams up to the first that has not."""
    pattern = [True, True, True, False, True, True, True, False, True, True, True, True]
    span = frm.PCHK_UNITS[geometry.sym_per_clk]

    def place(result, rng):
        reports = []
        middle = geometry.seg_beats // 2
        for number in range(min(streams, len(result.streams))):
            last_beats = dict(segment_beats(result, geometry, number, 2, geometry.seg_beats - 1))
            segment = stop_segment - span - len(pattern) + 1
            for fail in pattern:
                reports.append(report_of(result, last_beats[segment], segment, fail))
                segment += 1
            if edge:
                clock, fail, seg, epoch = reports.pop()
                latest = last_beats[stop_segment - 1] - frm.PCHK_LEAD
                reports.append((latest, fail, seg, epoch))

            # failures in verify are ignored
            for index in (0, 1):
                picks = segment_beats(result, geometry, number, index, middle)
                for segment, clock in picks[5:25]:
                    reports.append(report_of(result, clock, segment, True))
            if result.streams[number].stop_reason != "pilot":
                break
        if None in reports:
            raise ValueError("a check has no unit to take effect at")
        return reports
    return place


# =============================================================================
# Cases
# =============================================================================

def build_case(name, build, seed):
    spc = BUILDS[build]
    geometry = frm.Geometry(spc)
    rng = np.random.default_rng([seed, CASES.index(name), spc])
    offset = {"lock": 3, "steady": 3, "lof": 5, "lof_pilot": 5, "pilot": 6, "pilot_edge": 1,
              "offsets": 0, "blank_edge": 4, "los_edge": 2}[name] % spc
    first = LEAD_BEATS * spc + offset
    gaps = 0.0 if name == "steady" else GAP_PROBABILITY
    base = dict(frm.DEFAULT_CFG)
    sf = frame.SF_SYM

    def preamble(index):
        return first + index * sf

    if name in ("lock", "steady"):
        burst = preamble_burst(preamble(3))
        count = preamble(4) + 20 * frame.SEG_SYM
        symbols = channel_symbols(seed, count, spc, first, es_n0_db=20.0, events=[burst])
        x, y = to_beats(symbols, spc)
        case = Case(geometry, x, y, flag_runs(rng, len(x), 5 * FLAG_RUNS_PER_SF),
                    flag_runs(rng, len(x), 5 * FLAG_RUNS_PER_SF), base, gaps)
        case.quiet = {10: {"corr_thr": 0x50, "prbs_len": 9, "prbs_taps": 0x110,
                           "prbs_seed_x": 0x1AB, "prbs_seed_y": 0x0F1}}
        case.commits = {
            2: {"prbs_len": 31, "prbs_taps": 0x48000000, "prbs_seed_x": 0x7FFFFFFF,
                "prbs_seed_y": 0x12345678},
            3: {"lof_pilot_run": 0, "corr_thr": 0x60, "prbs_len": 1, "prbs_taps": 0x3,
                "prbs_seed_x": 0x2, "prbs_seed_y": 0x1},
            4: {"prbs_len": 7, "prbs_taps": 0x7FFFFFC0 | 0x60, "prbs_seed_x": 0x7FFFFF80,
                "prbs_seed_y": 0x55},
            5: {"prbs_len": 15, "prbs_taps": 0x6000, "prbs_seed_x": 0x2A5B,
                "prbs_seed_y": 0x1C3D},
        }
        case.reports = random_reports(geometry, 0.5)
        case.expect = [([VERIFY, VERIFY, LOCK, FLYWHEEL, LOCK], "")]
        return case

    if name in ("lof", "lof_pilot"):
        # Each stream moves by some symbols inside superframe 2 of its own, so
        # its third missed preamble ends it and the next stream starts there.
        # In lof_pilot a failed check at segment 127 ends the first frame
        # before the third missed preamble, which is then withheld untested.
        streams = LOF_STREAMS if name == "lof" else 1
        shift = 2 * spc + 3
        count = preamble(5 * streams) + 10 * frame.SEG_SYM
        symbols = channel_symbols(seed, count, spc, first, es_n0_db=18.0, freq_offset=400e6)
        for number in range(streams):
            symbols = insert_symbols(symbols, preamble(5 * number + 2) + number * shift
                                     + 60 * frame.SEG_SYM, shift)
        x, y = to_beats(symbols, spc)
        runs = (5 * streams + 1) * FLAG_RUNS_PER_SF
        case = Case(geometry, x, y, flag_runs(rng, len(x), runs), flag_runs(rng, len(x), runs),
                    base, gaps)
        case.commits = {3: {"lof_pilot_run": 0}, 5: {"lof_pilot_run": 1}}
        case.reports = coincident_reports(geometry, random_reports(geometry, 0.5),
                                          name == "lof_pilot")
        reason = "pilot" if name == "lof_pilot" else "missed"
        dropped = [VERIFY, VERIFY, LOCK, FLYWHEEL, FLYWHEEL]
        case.expect = ([(dropped, reason)] + [(dropped, "missed")] * (streams - 1)
                       + [([VERIFY], "")])
        case.stops = {number: 5 * geometry.sf_beats for number in range(streams)}
        case.offsets = [(offset + number * shift) % spc for number in range(streams + 1)]
        return case

    if name in ("pilot", "pilot_edge"):
        # In pilot each stream moves by some symbols early in its lock
        # superframe, and the next stream starts at the next preamble after
        # its pilot checks end it.
        late = name == "pilot"
        streams = PILOT_STREAMS if late else 1
        shift = 3 * spc + 1 if late else 0
        stop_segment = 40
        if late:
            count = preamble(3 * streams + 2) + 10 * frame.SEG_SYM
        else:
            count = preamble(3) + 30 * frame.SEG_SYM
        symbols = channel_symbols(seed, count, spc, first, es_n0_db=15.0, freq_offset=-400e6)
        if shift:
            for number in range(streams):
                symbols = insert_symbols(symbols, preamble(3 * number + 2) + number * shift
                                         + 3 * frame.SEG_SYM, shift)
        x, y = to_beats(symbols, spc)
        runs = 2 * streams * FLAG_RUNS_PER_SF
        case = Case(geometry, x, y, flag_runs(rng, len(x), runs), flag_runs(rng, len(x), runs),
                    base, gaps)
        case.commits = {3: {"lof_pilot_run": 4}}
        case.reports = pilot_lof_reports(geometry, stop_segment, not late, streams)
        case.rounds = streams
        case.expect = ([([VERIFY, VERIFY, LOCK], "pilot")] * streams
                       + [([VERIFY, VERIFY, LOCK] if late else [VERIFY], "")])
        case.offsets = [(offset + number * shift) % spc for number in range(streams + 1)]
        stop = 2 * geometry.sf_beats + geometry.pre_beats + stop_segment * geometry.seg_beats
        case.stops = {number: stop for number in range(streams)}
        return case

    if name == "offsets":
        # each stream is detected, then its expected preamble misses because
        # the stream moved by two beats and one symbol, so the offset steps
        streams = spc + 1
        shift = 2 * spc + 1
        count = preamble(streams - 1) + 20 * frame.SEG_SYM
        symbols = channel_symbols(seed, count + streams * shift, spc, first, es_n0_db=18.0,
                                  freq_offset=200e6)
        for index in range(1, streams):
            at = preamble(index - 1) + (index - 1) * shift + frame.SF_SYM // 2
            symbols = insert_symbols(symbols, at, shift)
        x, y = to_beats(symbols, spc)
        case = Case(geometry, x, y, flag_runs(rng, len(x), streams * FLAG_RUNS_PER_SF),
                    flag_runs(rng, len(x), streams * FLAG_RUNS_PER_SF), base, gaps)
        case.reports = random_reports(geometry, 0.5)
        case.expect = [([VERIFY], "verify")] * (streams - 1) + [([VERIFY], "")]
        case.offsets = [(offset + index * shift) % spc for index in range(streams)]
        return case

    if name in FRONT_CASES:
        # one stream in lock from superframe 2, whose segment edges the
        # planted dark stretches straddle, with blanking or loss of signal
        superframes = {"blank_edge": {8: 9, 2: 8}, "los_edge": {8: 5, 2: 5}}[name][spc]
        first = FRONT_LEAD_BEATS * spc + offset
        count = first + superframes * sf + 4 * frame.SEG_SYM
        symbols = channel_symbols(seed, count, spc, first, es_n0_db=20.0)
        x, y = to_beats(symbols, spc)
        clear = np.zeros(len(x), dtype=bool)
        case = Case(geometry, x, y, clear, clear.copy(), base, gaps, front=True)
        planter = Planter(case, first // spc, first % spc)
        if name == "blank_edge":
            plant_blank_edges(planter)
            plant_partial_beats(planter, rng, 3)
        else:
            planter.change(blank_run=0)
            plant_los_edges(planter, 5)
        case.planter = planter
        case.expect = [([VERIFY, VERIFY] + [LOCK] * (superframes - 2), "")]
        case.offsets = [first % spc]
        return case

    raise ValueError(name)


# =============================================================================
# Cases with orm_in in front
# =============================================================================

class Planter:
    """Places dark stretches of input beats at the unit edges of the stream
    detected at input beat j0, clear of every preamble."""

    def __init__(self, case, j0, offset):
        self.case = case
        self.geometry = case.geometry
        self.j0 = j0
        self.offset = offset
        self.tail = 1 if offset else 0
        self.flags = np.zeros(len(case.x), dtype=bool)
        self.old_flags = np.zeros(len(case.x), dtype=bool)
        self.partial = []      # units that hold dark samples but no dark beat
        self.window_log2 = {0: IN_DEFAULT_CFG["pwr_window_log2"]}
        geometry = self.geometry
        margin = PRE_MARGIN * geometry.seg_beats
        self.blocked = [(j0 + s * geometry.sf_beats - margin,
                         j0 + s * geometry.sf_beats + geometry.pre_beats + margin)
                        for s in range(len(case.x) // geometry.sf_beats + 2)]
        # lock from superframe 2 on
        self.cursor = j0 + 2 * geometry.sf_beats

    def clear(self, first, last):
        return last < len(self.case.x) and all(last < lo or first > hi
                                               for lo, hi in self.blocked)

    def unit_edges(self, first):
        """(unit, input beat of its start) from first on, segments only."""
        geometry = self.geometry
        unit = 0
        while True:
            q0, _ = frm.unit_beats(geometry, unit)
            edge = self.j0 + q0
            if edge >= len(self.case.x):
                return
            if edge >= first and unit % frm.SF_UNITS != 0:
                yield unit, edge
            unit += 1

    def edges(self, first):
        return (edge for _, edge in self.unit_edges(first))

    def change(self, **fields):
        beat = self.cursor
        self.case.quiet.setdefault(beat, {}).update(fields)
        if "pwr_window_log2" in fields:
            self.window_log2[beat] = fields["pwr_window_log2"]

    def windows(self):
        """(first beat, length) of every complete power window."""
        changes = sorted(self.window_log2.items())
        found = []
        start = 0
        while True:
            n = [value for beat, value in changes if beat <= start][-1]
            if start + (1 << n) > len(self.case.x):
                return found
            found.append((start, 1 << n))
            start += 1 << n

    def dark(self, first, length):
        self.case.x[first:first + length] = 0
        self.case.y[first:first + length] = 0

    def spaced(self, last):
        self.cursor = last + 1 + UNIT_SPACING * self.geometry.seg_beats

    def unit_touch(self, flags):
        """Per unit of the stream: is any of its input beats flagged."""
        geometry = self.geometry
        touched = []
        unit = 0
        while True:
            q0, q1 = frm.unit_beats(geometry, unit)
            if self.j0 + q1 + self.tail >= len(flags):
                return touched
            touched.append(bool(np.any(flags[self.j0 + q0:self.j0 + q1 + self.tail + 1])))
            unit += 1


def beat_power(case, beat):
    """Larger of the two polarizations' power of one input beat."""
    return max(int(inp.beat_power(pol[beat:beat + 1])[0]) for pol in (case.x, case.y))


def window_mean(x, y, first, length):
    """Smaller of the two polarizations' mean power over a span of beats."""
    return min(float(np.mean(inp.beat_power(pol[first:first + length]))) for pol in (x, y))


def plant_blank_edges(planter):
    """Dark runs of exactly min(blank_run, 16) beats and one beat shorter,
    starting 1 to 15 beats before a segment edge, at blank_run 16, above 16
    and below 16."""
    for blank_run in (16, 200, 5):
        planter.change(blank_run=blank_run)
        need = min(blank_run, LOOK_BACK)
        for ahead in range(1, LOOK_BACK):
            for length in (need, need - 1):
                edge = next(e for e in planter.edges(planter.cursor + ahead)
                            if planter.clear(e - ahead, e - ahead + length))
                first = edge - ahead
                planter.dark(first, length)
                if length >= need:
                    planter.flags[first:first + length] = True
                    planter.old_flags[first + need - 1:first + length] = True
                planter.spaced(first + length)
            planter.spaced(planter.cursor)


def plant_partial_beats(planter, rng, instances):
    """Dark stretches that start after the first sample of the last input
    beat of a segment, and others that end before the last sample of the
    first input beat of a segment.  That beat stays above blank_thr, so the
    segment holds dark samples but no dark beat, and its good stays set."""
    case = planter.case
    samples = planter.geometry.samples
    shared = 2 * planter.offset           # samples of the shared beat in the earlier unit
    length = LOOK_BACK + 2
    bright = IN_DEFAULT_CFG["blank_thr"]
    planter.change(blank_run=LOOK_BACK)
    for ends in (False, True):
        placed = 0
        for unit, edge in planter.unit_edges(planter.cursor + length + 2):
            if placed == instances:
                break
            if edge < planter.cursor + length + 2:
                continue
            if ends:
                # dark from length beats before the segment's first beat into it
                beat = edge
                cut = int(rng.integers(shared + 1, samples))
                dark_samples = slice(0, cut)
                first, last = beat - length, beat
                partial_unit = unit
            else:
                # dark from within the last beat of the segment before edge
                beat = edge - 1 + planter.tail
                cut = int(rng.integers(1, shared if shared else samples))
                dark_samples = slice(cut, samples)
                first, last = beat, beat + length
                partial_unit = unit - 1
            if not planter.clear(first - 1, last + 1):
                continue
            kept = [pol[beat].copy() for pol in (case.x, case.y)]
            for pol in (case.x, case.y):
                pol[beat, dark_samples] = 0
            if min(beat_power(case, index) for index in (first - 1, beat, last + 1)) < bright:
                case.x[beat], case.y[beat] = kept
                continue
            whole = range(first, beat) if ends else range(beat + 1, last + 1)
            planter.dark(whole[0], len(whole))
            planter.flags[whole[0]:whole[-1] + 1] = True
            planter.old_flags[whole[0] + LOOK_BACK - 1:whole[-1] + 1] = True
            planter.partial.append(partial_unit)
            placed += 1
            planter.spaced(last)
        if placed < instances:
            raise ValueError(f"only {placed} partly dark beats fit")
        planter.spaced(planter.cursor)


def plant_los_edges(planter, instances):
    """Windows of 4, 8, 16 and 64 beats that enter loss of signal, each with
    a segment edge inside its flagged part, after that part's first beat and
    before the window's last beat.  The next window leaves again."""
    case = planter.case
    leave = IN_DEFAULT_CFG["los_thr"] + IN_DEFAULT_CFG["los_hyst"]
    for window_log2 in (2, 3, 4, 6):
        planter.change(pwr_window_log2=window_log2)
        placed = 0
        for first, length in planter.windows():
            if placed == instances:
                break
            last = first + length - 1
            flagged = first + length - min(length, LOOK_BACK)
            if first < planter.cursor or length != 1 << window_log2:
                continue
            if not planter.clear(first - length, last + 2 * length):
                continue
            if next(planter.edges(flagged + 1), last) >= last:
                continue
            if min(window_mean(case.x, case.y, first - length, length),
                   window_mean(case.x, case.y, first + length, length)) <= 2 * leave:
                continue
            planter.dark(first, length)
            planter.flags[flagged:first + 2 * length - 1] = True
            planter.old_flags[last:first + 2 * length - 1] = True
            placed += 1
            planter.spaced(first + 2 * length)
        if placed < instances:
            raise ValueError(f"only {placed} windows of 2^{window_log2} beats fit")
        planter.spaced(planter.cursor)


def preamble_burst(start):
    """Noise over most of the preamble that starts at stream symbol start."""
    return channel.NoiseBurst(symbols=np.arange(start + 8, start + 8 + BURST_SYMBOLS),
                              es_n0_db=BURST_ES_N0_DB)


def add_hunt_changes(case, result):
    """Configuration changes in quiet gaps while the framer hunts after each
    stop, at a beat whose decision comes after the stop."""
    geometry = case.geometry
    values = [
        {"corr_thr": 0x38, "prbs_len": 11, "prbs_taps": 0x500, "prbs_seed_x": 0x7FF,
         "prbs_seed_y": 0x3},
        {"corr_thr": 0x80, "prbs_len": 20, "prbs_taps": 0x90000, "prbs_seed_x": 0xABCDE,
         "prbs_seed_y": 0x1},
        {"corr_thr": 0x40, "prbs_len": 0, "prbs_taps": 0x7FFFFFFF, "prbs_seed_x": 0x7FFFFFFE,
         "prbs_seed_y": 0x7FFFFFFF},
    ]
    for number, stream in enumerate(result.streams):
        if stream.stop_beat is not None:
            beat = stream.j0 + stream.stop_beat + geometry.depth + 1
            case.quiet[beat] = values[number % len(values)]


# =============================================================================
# Files
# =============================================================================

def write_files(out, case, valid, reports, result):
    geometry = case.geometry
    out.mkdir(parents=True, exist_ok=True)
    lines = len(valid)
    report_at = {clock: (fail, seg, epoch) for clock, fail, seg, epoch in reports}
    with open(out / "stim.txt", "w") as handle:
        beat = 0
        for line in range(lines):
            values = [int(valid[line])]
            if valid[line] and not case.front:
                values += [int(case.los[beat]), int(case.blank[beat])]
            else:
                values += [0, 0]
            values += [int(line in report_at), *report_at.get(line, (0, 0, 0))]
            values += [int(result.cfg[name][line]) for name in frm.CFG_FIELDS]
            if case.front:
                values += [int(case.in_lines[name][line]) for name in IN_FIELDS]
            if valid[line]:
                values += list(case.x[beat].ravel()) + list(case.y[beat].ravel())
                beat += 1
            else:
                values += [0] * (4 * geometry.samples)
            handle.write(" ".join(str(int(value)) for value in values) + "\n")

    with open(out / "expect.txt", "w") as handle:
        for line in range(lines):
            values = [int(result.valid[line]),
                      tag.word(geometry.sym_per_clk, result.tag[line], result.pilots[line],
                               result.hist[line])]
            values += [int(result.sf_start[line]), int(result.sync_state[line]),
                       int(result.corr_valid[line]), int(result.corr_re[line]),
                       int(result.corr_im[line]), int(result.ev_relock[line]),
                       int(result.ev_missed[line]), int(result.ev_lof[line]),
                       int(result.stream_end[line])]
            values += [int(v) for v in result.x[line].ravel()]
            values += [int(v) for v in result.y[line].ravel()]
            handle.write(" ".join(str(value) for value in values) + "\n")

    with open(out / "meta.txt", "w") as handle:
        handle.write(f"{geometry.sym_per_clk} {lines}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--case", required=True, choices=CASES)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build", choices=sorted(BUILDS), default="full")
    args = parser.parse_args()

    case = build_case(args.case, args.build, args.seed)
    gaps_seed = 1000 * args.seed + CASES.index(args.case)
    if args.case == "offsets":
        _, _, plain = simulate(case, gaps_seed)
        add_hunt_changes(case, plain)

    valid, reports, result = simulate(case, gaps_seed)
    summary = []
    errors = scenario_errors(case, result, summary)

    # the same beats without the random bubbles give the same results
    plain_case = Case(**{**case.__dict__, "gaps": 0.0})
    _, _, plain = simulate(plain_case, gaps_seed)
    if plain.beat_records() != result.beat_records():
        errors.append("output beats differ from the run without bubbles")
    if plain.event_list() != result.event_list():
        errors.append("events differ from the run without bubbles")

    ends = np.flatnonzero(result.stream_end)
    for number, stream in enumerate(result.streams):
        if number > 0 and number - 1 < len(ends):
            first = min(clock for s, _, clock in result.beats if s == number)
            summary.append(f"stream {number} starts {first - int(ends[number - 1])} clocks "
                           f"after the stream end")
        states = "".join("HVLF"[superframe.state] for superframe in stream.superframes)
        summary.append(f"stream {number} at beat {stream.j0} offset {stream.offset} {states}"
                       f"{' stop ' + stream.stop_reason if stream.stop_reason else ''}")
    print(f"gen_frm: {args.case} {args.build}, {len(case.x)} beats, {len(valid)} clocks, "
          f"{len(result.beats)} output beats, {len(reports)} reports")
    for text in summary:
        print(f"gen_frm: {text}")
    if errors:
        for text in errors:
            print(f"gen_frm: {text}", file=sys.stderr)
        sys.exit(1)
    write_files(args.out, case, valid, reports, result)


if __name__ == "__main__":
    main()
