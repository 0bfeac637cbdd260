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
expect.txt  one line a clock: o_valid, the tag word, o_sf_start,
            o_sync_state, o_corr_valid, o_corr_re, o_corr_im, o_ev_relock,
            o_ev_missed, o_ev_lof, o_stream_end, then the output samples as
            in stim.txt

The input comes from the channel generator.  Every case is also run by the
model without its random bubbles, and the generator stops with an error
unless both runs give the same output beats and events, and unless the case
reaches the sync states it is written for.
"""

import argparse
import pathlib
import sys
from dataclasses import dataclass, field

import numpy as np

from ormoc import channel
from ormoc import frame
from ormoc import frm
from ormoc import tag

BUILDS = {"full": 8, "reduced": 2}
CASES  = ("lock", "steady", "lof", "lof_pilot", "pilot", "pilot_edge", "offsets")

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


def layout(case, rng):
    """Valid pattern and configuration by clock: random bubbles, the quiet
    gaps with their changes in the middle, and a drain of bubbles."""
    valid = []
    cfg_lines = {name: [] for name in frm.CFG_FIELDS}
    current = dict(case.base_cfg)

    def line(bit):
        valid.append(bit)
        for name in frm.CFG_FIELDS:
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


def simulate(case, gaps_seed):
    """Model run of the case on one layout, reports placed on its timeline.
    A case whose reports end streams places them over several rounds, each
    on the timeline that the reports of the round before gave."""
    rng = np.random.default_rng(gaps_seed)
    valid, cfg = layout(case, rng)
    flagged = case.los | case.blank
    reports = []
    result = frm.run(case.geometry, valid, case.x, case.y, flagged, reports, cfg, case.commits)
    for _ in range(case.rounds):
        if case.reports:
            reports = case.reports(result, np.random.default_rng(gaps_seed + 1))
        result = frm.run(case.geometry, valid, case.x, case.y, flagged, reports, cfg,
                         case.commits)
    return valid, reports, result


def scenario_errors(case, result):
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
    for number, beat in case.stops.items():
        if number < len(result.streams) and result.streams[number].stop_beat != beat:
            errors.append(f"stream {number} stops at output beat "
                          f"{result.streams[number].stop_beat}, expected {beat}")
    return errors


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
              "offsets": 0}[name] % spc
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

    raise ValueError(name)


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
            if valid[line]:
                values += [int(case.los[beat]), int(case.blank[beat])]
            else:
                values += [0, 0]
            values += [int(line in report_at), *report_at.get(line, (0, 0, 0))]
            values += [int(result.cfg[name][line]) for name in frm.CFG_FIELDS]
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
    errors = scenario_errors(case, result)

    # the same beats without the random bubbles give the same results
    plain_case = Case(**{**case.__dict__, "gaps": 0.0})
    _, _, plain = simulate(plain_case, gaps_seed)
    if plain.beat_records() != result.beat_records():
        errors.append("output beats differ from the run without bubbles")
    if plain.event_list() != result.event_list():
        errors.append("events differ from the run without bubbles")

    summary = []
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
