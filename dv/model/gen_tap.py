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
                   mu_trk_log2, leak_log2, div_mse_thr, div_run, level check
                   flag, then the X and Y samples 0 to 2 * SYM_PER_CLK - 1,
                   real part then imaginary part
side.txt           one line an input of orm_meq, orm_cpr or orm_csr, in clock
                   order: clock, kind, then by kind
                   1 regressor: segment ID, 13 X then 13 Y samples, re, im
                   2 link E beat: tag word, X then Y symbols, re, im
                   3 report: segment, epoch, good, pilot MSE, T(94), T(95)
                   4 CTRL.retrain pulse
expect_swaps.txt   one line a swap that orm_meq carries out: segment ID,
                   quality, o_mse at the request (-1 when not checked), then
                   the standby set h[p][q][k] for p, q and k in that order,
                   real part then imaginary part
expect_events.txt  1 for o_ev_acq_done, 2 for o_ev_acq_fail and 3 for
                   o_ev_diverge, in order
expect_levels.txt  o_retrain, whether o_swap_req must be low, and
                   o_pilot_hold, at each clock whose check flag is set (-1 for
                   a level not checked there)

The bench stands in for orm_meq: it acknowledges a request on the clock
after the first beat of the named segment enters.  Link C comes from the
orm_cfo model of channel beats, and each coarse estimate reaches the unit
COARSE_DELAY clocks after the last beat of its preamble.  In the tracking
cases the generator stands in for orm_cpr: the report of a segment comes
RPT_CLOCKS after its first beat, with a carrier phase estimated from the
equalizer output of the active set, and the rotated symbols and pilot MSE
that follow from it.
"""

import argparse
import pathlib
import sys
from dataclasses import dataclass, field

import numpy as np

import gen_cfo
from ormoc import cfo
from ormoc import channel
from ormoc import cpr
from ormoc import meq
from ormoc import tag
from ormoc import tap

CASES = ("acq", "fail", "track", "diverge", "retrain", "blank", "stop")
TRACKING_CASES = ("track", "diverge", "retrain", "blank")

LEAD_CLOCKS   = 16
STREAM_GAP    = 40
END_DELAY     = 2
LEVEL_CHECK   = 12
DRAIN_CLOCKS  = 60
COARSE_DELAY  = 19
STALE_DELAY   = 12
STOP_CLOCKS   = 96
MHZ           = 1e6
RGR_DELAY     = 1
ROT_LEAD      = 4
LOOP_ROUNDS   = 20
DRIFT_RATE    = 1.0e5     # rad/s
MSE_SHIFT     = {1: 5, 0: 6}  # pilot MSE, by train_three_tap

SIDE_RGR     = 1
SIDE_ROT     = 2
SIDE_REPORT  = 3
SIDE_RETRAIN = 4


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


def last_slot(g, passes):
    return tap.ACQ_FIRST_SLOT[g.sym_per_clk] + (passes - 1) * tap.ACQ_SLOT_STEP[g.sym_per_clk]


def case_specs(name, g):
    default = dict(tap.DEFAULT_CFG)
    if name == "acq":
        cut = dict(default, acq_mse_thr=0)
        two_tap = dict(default, train_three_tap=0, train_h0=120, train_h1=70, train_h2=-300,
                       acq_mse_thr=0x0300)
        negative = dict(default, train_h0=128, train_h1=91, train_h2=-33)
        return [StreamSpec(250 * MHZ, 1, last_slot(g, 8) + 3, [default], 31),
                StreamSpec(-180 * MHZ, 1, last_slot(g, 2) + 1, [cut], 32),
                StreamSpec(0.0, 1, last_slot(g, 8) + 2, [two_tap], 33),
                StreamSpec(90 * MHZ, 1, last_slot(g, 8) + 2, [negative], 39)]
    if name == "fail":
        limit = dict(default, acq_mse_thr=0, acq_max_pass=3, mu_acq_log2=6)
        single = dict(default, acq_mse_thr=0xFFFF, acq_max_pass=0, mu_acq_log2=11)
        return [StreamSpec(120 * MHZ, 2, last_slot(g, 1) + 3, [limit, single], 34, stale=[1])]
    if name == "stop":
        return stop_specs(g, default)
    return tracking_specs(name, g, default)


def stop_specs(g, default):
    """Segment 0 of each stream is touched, its first beat arriving one more
    clock after the coarse estimate than in the stream before, so that the
    touched units stop the first pass at every clock of it.  A last stream
    acquires as usual."""
    specs = [StreamSpec(-70 * MHZ, 1, 3, [default], 50 + step, touched=[(0, 0, 1)],
                        hold=COARSE_DELAY + step)
             for step in range(STOP_CLOCKS)]
    return specs + [StreamSpec(250 * MHZ, 1, last_slot(g, 8) + 3, [default], 31)]


def tracking_specs(name, g, default):
    """Streams of the tracking cases.  Each acquires on its first preamble."""
    half = cfo.SEG_PER_SF // 2
    if name == "track":
        # a drift that held taps do not survive; the leak and step change by superframe
        faster = dict(default, mu_trk_log2=10, leak_log2=8)
        no_leak = dict(default, mu_trk_log2=11, leak_log2=0)
        two_tap = dict(default, train_three_tap=0, train_h0=120, train_h1=70,
                       acq_mse_thr=0x0300, mu_trk_log2=11)
        return [StreamSpec(60 * MHZ, 3, 40, [default, faster, no_leak], 41, drift=DRIFT_RATE),
                StreamSpec(-90 * MHZ, 2, 20, [two_tap, two_tap], 42, drift=-DRIFT_RATE)]
    if name == "diverge":
        # a rotation jump that tracking can't follow, a short run, then the count off
        short = dict(default, div_run=6, div_mse_thr=0x0400)
        off = dict(short, div_run=0)
        return [StreamSpec(100 * MHZ, 3, 30, [short, short, short], 43, jump=(0, half)),
                StreamSpec(-60 * MHZ, 2, 40, [off, off], 44, jump=(0, half))]
    if name == "retrain":
        # pulses in TRACK are taken, pulses while acquiring are ignored
        return [StreamSpec(80 * MHZ, 3, 30, [default] * 3, 45,
                           retrain_at=[(0, half), (1, 1), (1, 100)])]
    # touched segments in tracking, during an acquisition and two in a row
    return [StreamSpec(-150 * MHZ, 3, 90, [default] * 3, 46,
                       touched=[(0, 100, 3), (1, 5, 1), (1, 90, 1), (1, 91, 1)])]


@dataclass
class Case:
    geometry: cfo.Geometry
    streams: list                  # link C Beats
    cfg: list                      # per stream, dict of arrays by beat
    coarse: list                   # tap.Coarse, the stale ones included
    stale: set
    holds: dict = field(default_factory=dict)  # stream: (beat, idle clocks before it)


def build_case(name, g, seed):
    rng = np.random.default_rng(seed * 7907 + CASES.index(name))
    epoch = 1
    raw_streams = []
    requests = []
    cfg = []
    holds = {}
    for number, spec in enumerate(case_specs(name, g)):
        matched = [1] * spec.superframes
        tags, pilots, hist = cfo.stream_tags(g, rng, spec.superframes, epoch, matched,
                                             spec.end_segments, good_probability=1.0)
        for superframe, segment, units in spec.touched:
            first = superframe * g.sf_beats + g.pre_beats + segment * g.seg_beats
            tags[first:first + units * g.seg_beats, 7] = 0
            if spec.hold:
                holds[number] = (first, spec.hold)
        epoch = (epoch + spec.superframes) % 4
        source = gen_cfo.Stream(spec.offset_hz, spec.superframes, spec.end_segments, matched,
                                [cfo.SYNC_VERIFY], seed * 100 + spec.seed)
        x, y = gen_cfo.channel_beats(g, source, len(tags))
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
    for number, spec in enumerate(case_specs(name, g)):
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


# =============================================================================
# Tracking cases
# =============================================================================

def tracking_stream(g, spec, tags, pilots, hist):
    """Channel beats of a tracking stream, with its pilots in the tags."""
    count = len(tags)
    events = []
    if spec.drift:
        events.append(channel.RotationDrift(0, spec.drift, spec.drift / 3))
    if spec.jump is not None:
        index = spec.jump[0] * g.sf_beats + g.pre_beats + spec.jump[1] * g.seg_beats
        events.append(channel.Change(index * g.sym_per_clk, "random"))
    beats, truth = channel.generate(spec.seed, count * g.sym_per_clk, sym_per_clk=g.sym_per_clk,
                                    freq_offset=spec.offset_hz, rotation="random",
                                    phase="random", es_n0_db=gen_cfo.ES_N0_DB, events=events)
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
    return x, y


def report_provider(tap_model, report, start):
    """orm_cpr stand-in: phase from the active set's output at the known
    positions, then the rotated symbols and the pilot MSE that follow."""
    g = tap_model.g
    beats = tap_model.beats
    cfg = tap_model.cfg_at(tap_model.number, start)
    flat_x = np.asarray(beats.x, dtype=np.int64).reshape(-1, 2)
    flat_y = np.asarray(beats.y, dtype=np.int64).reshape(-1, 2)
    rgr_x = tap.regressor_window(flat_x, start * g.samples)
    rgr_y = tap.regressor_window(flat_y, start * g.samples)
    taps = tap_model.active_at(report.seg_id)
    levels = tap.pilot_levels(beats.pilots[start])
    plain = tap.rotated_pilots(taps, rgr_x, rgr_y, (0, 0))
    total = 0j
    for m in tap.known_positions(cfg):
        target = tap.pilot_target(cfg, levels, m)
        for p in range(2):
            out = complex(*plain[p, m - 94])
            total += out * complex(target[p, 0], -target[p, 1])
    phase = int(round(np.angle(total) / (2 * np.pi) * cpr.TURN)) % cpr.TURN
    rotated = tap.rotated_pilots(taps, rgr_x, rgr_y, (phase, phase))
    power = 0
    for m in tap.known_positions(cfg):
        target = tap.pilot_target(cfg, levels, m)
        power += int(np.sum((2 * rotated[:, m - 94] - target) ** 2))
    shift = MSE_SHIFT[cfg["train_three_tap"]]
    report.mse = min(0xFFFF, (power + (1 << (shift - 1))) >> shift)
    report.good = int(beats.tags[start, 7] == 1 and tap_model.quality_at(report.seg_id) == 1)
    report.phases = (phase, phase)
    report.rotated = rotated


def build_tracking(name, g, seed, gaps):
    """Streams, timeline and model outcome of a tracking case.  orm_tap asks
    orm_cfo for new estimates, so the two models run until they agree."""
    rng = np.random.default_rng(seed * 7907 + CASES.index(name))
    specs = case_specs(name, g)
    epoch = 1
    raw_streams = []
    cfg = []
    for spec in specs:
        matched = [1] * spec.superframes
        tags, pilots, hist = cfo.stream_tags(g, rng, spec.superframes, epoch, matched,
                                             spec.end_segments, good_probability=1.0)
        epoch = (epoch + spec.superframes) % 4
        x, y = tracking_stream(g, spec, tags, pilots, hist)
        raw_streams.append(cfo.Beats(tags, pilots, hist, x, y))
        table = {key: np.array([sf[key] for sf in spec.cfg]) for key in tap.CFG_FIELDS}
        cfg.append({key: np.repeat(values, g.sf_beats)[:len(tags)]
                    for key, values in table.items()})

    # clocks of the beats
    line = gen_cfo.Timeline(np.random.default_rng(seed + 31), gaps)
    line.idle(LEAD_CLOCKS, valid=0)
    ends = []
    for number, beats in enumerate(raw_streams):
        clocks = line.stream(len(beats))
        for b, clock in enumerate(clocks):
            line.lines[clock]["beat"] = (number, b)
        line.idle(END_DELAY, valid=0)
        line.lines[-1]["stream_end"] = 1
        ends.append(len(line.lines) - 1)
        line.idle(STREAM_GAP, valid=0)
    line.idle(DRAIN_CLOCKS, valid=0)

    # reports of the segments that end before their stream, and the pulses
    latency = tap.RPT_CLOCKS[g.sym_per_clk]
    retrains = []
    report_clocks = []
    for number, (spec, beats) in enumerate(zip(specs, raw_streams)):
        clocks = line.beat_clock[number]
        starts = gen_cfo.segment_starts(beats)
        ids = beats.ids()
        for start in starts:
            clock = int(clocks[start]) + latency
            if clock + ROT_LEAD < ends[number] and start + g.seg_beats <= len(beats):
                report_clocks.append((number, int(ids[start]), clock))
        for superframe, segment in spec.retrain_at:
            start = starts[superframe * cfo.SEG_PER_SF + segment]
            retrains.append(tap.RetrainRequest(number, int(clocks[start]) + latency
                                               + g.seg_beats // 2))

    kp_ki = [np.tile([0x10, 0x02], (len(beats), 1)) for beats in raw_streams]
    requests = []
    for _ in range(LOOP_ROUNDS):
        derotated = cfo.run(g, raw_streams, kp_ki, requests)
        coarse = [tap.Coarse(stream, b, df, item_epoch)
                  for df, item_epoch, stream, b in derotated.coarse]
        reports = [tap.Report(number, seg_id, None, None, None, clock)
                   for number, seg_id, clock in report_clocks]
        result = tap.run(g, derotated.streams, cfg, coarse, reports, retrains,
                         line.beat_clock, report_provider)
        if sorted(result.coarse_req) == requests:
            break
        requests = sorted(result.coarse_req)
    else:
        raise RuntimeError("orm_cfo and orm_tap do not agree")
    if result.stray_coarse:
        raise RuntimeError("a coarse estimate reaches orm_tap outside WAIT")
    case = Case(g, derotated.streams, cfg, coarse, set())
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
    for report in result.reports:
        beats = case.streams[report.stream]
        start = [b for b in np.flatnonzero((beats.tags[:, 1] == 1) & (beats.tags[:, 0] == 0))
                 if beats.ids()[b] == report.seg_id and line.beat_clock[report.stream][b]
                 < report.clock][-1]
        last = start + g.seg_beats - 1
        fields = beats.tags[last].copy()
        fields[7] = report.good
        word = tag.word(g.sym_per_clk, fields, beats.pilots[last], beats.hist[last])
        symbols = np.zeros((2, g.sym_per_clk, 2), dtype=np.int64)
        symbols[:, -2:] = report.rotated
        side.append((report.clock - ROT_LEAD, SIDE_ROT,
                     [word] + [int(v) for v in symbols.ravel()]))
        side.append((report.clock, SIDE_REPORT,
                     [report.seg_id % cfo.SEG_PER_SF, report.seg_id // cfo.SEG_PER_SF % 4,
                      report.good, report.mse, report.phases[0], report.phases[1]]))
    for request in retrains:
        side.append((request.clock, SIDE_RETRAIN, []))
    side.sort(key=lambda item: (item[0], item[1]))
    if side and side[-1][0] >= len(line.lines):
        raise AssertionError("a side input lies past the last clock")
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
            values += [entry["cfg"][key] for key in tap.CFG_FIELDS]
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


def complex_passes(case, coarse, cfg, count):
    """MSE of the first passes from complex arithmetic, for comparison."""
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
    train = [cfg["train_h0"], cfg["train_h1"]] + ([cfg["train_h2"]] if cfg["train_three_tap"] else [])
    m = np.arange(tap.SYM_FIRST, tap.SYM_LAST + 1)
    target = sum(gain * corners[:, m - j] for j, gain in enumerate(train))
    h = meq.initial_taps().astype(np.float64)
    h = h[..., 0] + 1j * h[..., 1]
    shift = cfg["mu_acq_log2"] + tap.MU_BASE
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
                    step = (np.floor((grad.real + 2 ** (shift - 1)) / 2 ** shift)
                            + 1j * np.floor((grad.imag + 2 ** (shift - 1)) / 2 ** shift))
                    value = h[p, q, k] + step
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
        reached = len(outcomes[0]) + 2 + len(outcomes[2]) + len(outcomes[3])
        if outcomes[0][-1] != "a" or outcomes[2][-1] != "a" or outcomes[3][-1] != "a":
            errors.append("an acquisition of the case does not converge")
        if outcomes[1][:2] != ["c", "c"] or len(result.swaps) != reached:
            errors.append("the cut acquisition does not end after two swaps")
        if result.events != ["done"] * 3 or result.coarse_req:
            errors.append(f"events {result.events}, the case is written for three acquisitions")
    elif args.case == "stop":
        touched = [s for s in result.swaps if s.outcome == tap.OUT_TOUCHED]
        if len(result.acquisitions) != STOP_CLOCKS + 1 or len(touched) != STOP_CLOCKS:
            errors.append("a touched unit does not stop each acquisition but the last")
        if result.events != ["done"] or len(result.coarse_req) != STOP_CLOCKS:
            errors.append(f"events {result.events}, the case is written for one acquisition")
        mse = mse[-1:]
    else:
        if outcomes != [["c", "c", "f"], ["a"]]:
            errors.append(f"outcomes {outcomes}, the case is written for ccf then a")
        if result.events != ["fail", "done"] or len(result.coarse_req) != 2:
            errors.append("the case is written for a failure, a stale estimate and a success")
        extremes = [int(np.max(np.abs(swap.taps))) for swap in result.swaps]
        if (1 << (meq.TAP_W - 1)) not in extremes or (1 << tap.MSE_W) - 1 not in mse[0]:
            errors.append("the failing passes no longer saturate the taps and the MSE")
    for message in errors:
        print(f"gen_tap: {message}")
    print(f"gen_tap: {args.case} SYM_PER_CLK={g.sym_per_clk}, {len(line.lines)} clocks, "
          f"{len(result.swaps)} swaps, events {result.events}, "
          f"{len(result.coarse_req)} coarse requests, MSE {mse}")
    return 1 if errors else 0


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
    if len(updates) < 40:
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
        ended = result.events.count("done") + result.events.count("fail")
        stopped = len(result.acquisitions) > ended
        if len(touched) < 3 or not result.retrain_starts or not stopped:
            errors.append("the touched units do not stop tracking and an acquisition")
    if args.case != "track" and result.events[-1] != "done":
        errors.append("the last acquisition does not converge")
    for message in errors:
        print(f"gen_tap: {message}")
    mse = [r.mse for r in result.reports if r.good]
    print(f"gen_tap: {args.case} SYM_PER_CLK={g.sym_per_clk}, {len(line.lines)} clocks, "
          f"{len(result.swaps)} swaps ({len(updates)} updates), events {result.events}, "
          f"{len(result.retrain_starts)} retrains, {len(result.coarse_req)} coarse requests, "
          f"pilot MSE first {mse[:3]} last {mse[-3:]}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
