#!/usr/bin/env python3
# =============================================================================
# gen_cfo.py : stimulus and expected outputs of the orm_cfo testbench
# =============================================================================
"""Writes the files that tb_orm_cfo reads, one value a token.

meta.txt           SYM_PER_CLK, clocks, output beats, coarse reports, stream
                   ends, o_freq checks, estimates applied
stim.txt           one line a clock from the first clock after reset:
                   i_valid, i_tag (tag word), i_sync_state, i_coarse_req,
                   i_drift_valid, i_drift, i_drift_id, i_drift_good, cfo_kp,
                   cfo_ki, o_freq check flag, then the X and Y samples 0 to
                   2 * SYM_PER_CLK - 1, real part then imaginary part
expect_beats.txt   one line an output beat: tag word, X and Y samples
expect_coarse.txt  one line a report: DF, epoch, output beats before it
expect_ends.txt    output beats before each o_stream_end
expect_freq.txt    o_freq at each clock whose check flag is set

The model has no clocks, so the expected files of a case do not depend on
--gaps, which only adds random bubbles to stim.txt.
"""

import argparse
import pathlib
import sys
from dataclasses import dataclass, field

import numpy as np

from ormoc import cfo
from ormoc import channel
from ormoc import csr

CASES = ("coarse", "fine", "edge")

LEAD_CLOCKS    = 24
STREAM_GAP     = 40
DRAIN_CLOCKS   = 60
GAP_PROBABILITY = 0.15
GAP_MAX        = 3
HUNT_EARLY     = 3
DRIFT_AFTER    = 2
DRIFT_MAX      = 3000
ES_N0_DB       = 24.0
MHZ            = 1e6
OFFSET_TOLERANCE = 10 * MHZ
WEAK_GAIN      = 1.0

# Offsets at the edge, at the lowest operating Es/N0 of each acceleration,
# with the reset loop gains and the drift that an exact carrier unit measures
EDGE_STREAMS   = ((400 * MHZ, 0.85, 15.64), (-400 * MHZ, 0.9, 14.09))
EDGE_LINEWIDTH = 100e3
EDGE_TOLERANCE = 5 * MHZ
SETTLE_LIMIT   = 0.1 * MHZ
LOOP_ROUNDS    = 200
DRIFT_TURN     = 1 << 16  # drift units in a turn


# =============================================================================
# Clock placement
# =============================================================================

@dataclass
class Timeline:
    """Clock lines of a run: each line is a dict of the fields the bench
    drives, and beat_clock[stream][beat] is the line of each valid beat."""

    rng: np.random.Generator
    gaps: bool
    lines: list = field(default_factory=list)
    beat_clock: list = field(default_factory=list)

    def idle(self, count, **fields):
        for _ in range(count):
            self.lines.append(dict(fields))

    def stream(self, count, **fields):
        clocks = []
        for _ in range(count):
            if self.gaps and self.rng.random() < GAP_PROBABILITY:
                self.idle(int(self.rng.integers(1, GAP_MAX + 1)), **dict(fields, valid=0))
            clocks.append(len(self.lines))
            self.lines.append(dict(fields, valid=1))
        self.beat_clock.append(np.array(clocks))
        return clocks


def stream_ids(beats):
    """Segment ID and absolute segment number of every beat, -1 on preamble beats."""
    tags = beats.tags
    absolute = np.full(len(beats), -1)
    segment = -1
    for b in range(len(beats)):
        if tags[b, 1] and not tags[b, 0]:
            segment += 1
        if not tags[b, 0]:
            absolute[b] = segment
    return beats.ids(), absolute


def segment_starts(beats):
    tags = beats.tags
    return np.flatnonzero((tags[:, 1] == 1) & (tags[:, 0] == 0))


# =============================================================================
# Cases
# =============================================================================

@dataclass
class Stream:
    offset_hz: float
    superframes: int
    end_segments: int
    matched: list
    states: list
    seed: int
    gain: float = channel.DEFAULT_GAIN
    tau: float = 0.85
    es_n0_db: float = ES_N0_DB
    linewidth: float = 0.0


def case_streams(name, g):
    reduced = g.sym_per_clk == 2
    if name == "coarse":
        segments = 16 if reduced else 24
        offsets = (0.0, 200 * MHZ, 200 * MHZ, -200 * MHZ, 400 * MHZ, -400 * MHZ)
        ends = [segments, 2, segments, segments, segments, segments]
        streams = [Stream(offset, 1, end, [1], [cfo.SYNC_VERIFY], 11 + number)
                   for number, (offset, end) in enumerate(zip(offsets, ends))]

        # a weak signal, whose correlations need no shift before the angle
        streams.append(Stream(100 * MHZ, 1, segments, [1], [cfo.SYNC_VERIFY], 17, WEAK_GAIN))
        return streams
    if name == "edge":
        return [Stream(offset, 2, 8, [1, 1], [cfo.SYNC_VERIFY, cfo.SYNC_LOCK], 31 + number,
                       tau=tau, es_n0_db=es_n0_db, linewidth=EDGE_LINEWIDTH)
                for number, (offset, tau, es_n0_db) in enumerate(EDGE_STREAMS)]
    superframes = 3 if reduced else 4
    matched = [1, 1, 0, 1][:superframes]
    states = [cfo.SYNC_VERIFY, cfo.SYNC_VERIFY, cfo.SYNC_FLYWHEEL, cfo.SYNC_LOCK][:superframes]
    return [Stream(-120 * MHZ, superframes, 20, matched, states, 21),
            Stream(310 * MHZ, 1, 30, [1], [cfo.SYNC_VERIFY], 22)]


def channel_beats(g, stream, count):
    symbols = count * g.sym_per_clk
    beats, _ = channel.generate(stream.seed, symbols, sym_per_clk=g.sym_per_clk,
                                tau=stream.tau, freq_offset=stream.offset_hz,
                                linewidth=stream.linewidth, rotation="random",
                                phase="random", es_n0_db=stream.es_n0_db, gain=stream.gain)
    valid = beats[beats["valid"]]
    return valid["x"].astype(np.int64)[:count], valid["y"].astype(np.int64)[:count]


@dataclass
class Case:
    geometry: cfo.Geometry
    streams: list
    cfg: list
    requests: list
    drifts: list
    states: list            # sync state of every beat, per stream


def build_case(name, g, seed):
    rng = np.random.default_rng(seed * 7919 + CASES.index(name))
    epoch = 1
    streams = []
    cfg = []
    requests = []
    drifts = []
    states = []
    for number, spec in enumerate(case_streams(name, g)):
        tags, pilots, hist = cfo.stream_tags(g, rng, spec.superframes, epoch, spec.matched,
                                             spec.end_segments)
        emit = np.repeat([int(s in (cfo.SYNC_LOCK, cfo.SYNC_FLYWHEEL)) for s in spec.states],
                         g.sf_beats)[:len(tags)]
        tags[:, cfo.TAG_FIELDS.index("emit")] = emit
        epoch = (epoch + spec.superframes) % 4
        x, y = channel_beats(g, spec, len(tags))
        beats = cfo.Beats(tags, pilots, hist, x, y)
        streams.append(beats)
        states.append(np.repeat(spec.states, g.sf_beats)[:len(tags)])

        # cfo_kp and cfo_ki, new values at every superframe
        values = rng.integers(0, 256, size=(spec.superframes, 2))
        values[0] = (0x10, 0x02) if number == 0 else values[0]
        if name == "edge":
            reset = csr.reset_config()
            values[:] = (reset["cfo_kp"], reset["cfo_ki"])
        cfg.append(np.repeat(values, g.sf_beats, axis=0)[:len(tags)])

        # drifts of every segment, one in ten from an invalid segment
        _, absolute = stream_ids(beats)
        for k in range(absolute.max() + 1 if name == "fine" else 0):
            delta = int(rng.integers(-DRIFT_MAX, DRIFT_MAX + 1))
            if rng.random() < 0.05:
                delta = int(rng.choice([-32768, 32767]))
            drifts.append(cfo.Drift(number, k, delta, int(rng.random() < 0.9)))

        # a coarse request in the middle of segment 40 of each superframe but the last
        if name == "fine":
            starts = segment_starts(beats)
            for index in range(spec.superframes - 1):
                requests.append((number, int(starts[index * cfo.SEG_PER_SF + 40]
                                             + g.seg_beats // 2)))
    case = Case(g, streams, cfg, requests, drifts, states)
    if name == "edge":
        case.drifts = loop_drifts(case)
    return case


def offset_units(hertz):
    return hertz / (2.0 * channel.SYMBOL_RATE) * 2.0**cfo.NCO_W


def residuals(case, result):
    """Offset left after the NCO at the first beat of every segment, in Hz,
    per stream."""
    out = []
    for number, (beats, spec) in enumerate(zip(case.streams, case_streams("edge",
                                                                          case.geometry))):
        freq = result.freq_by_beat[number][segment_starts(beats)]
        out.append((offset_units(spec.offset_hz) - freq) / 2.0**cfo.NCO_W
                   * 2.0 * channel.SYMBOL_RATE)
    return out


def loop_drifts(case):
    """Drifts of every segment as an exact carrier unit would measure them:
    the phase that the offset left by the NCO adds over the segment.  The
    loop is run until the drifts stop changing."""
    g = case.geometry
    drifts = []
    for _ in range(LOOP_ROUNDS):
        result = cfo.run(g, case.streams, case.cfg, case.requests, drifts)
        new = []
        for number, left in enumerate(residuals(case, result)):
            phase = np.rint(offset_units(left) * g.samples * g.seg_beats * DRIFT_TURN
                            / 2.0**cfo.NCO_W)
            for k, value in enumerate(np.clip(phase, -32768, 32767).astype(int)):
                new.append(cfo.Drift(number, k, int(value), 1))
        if new == drifts:
            return drifts
        drifts = new
    raise RuntimeError("the fine loop did not settle in the model")


def settling(case, result):
    """Segments after the coarse estimate applies until the offset stays
    inside SETTLE_LIMIT, per stream, or None when it never does."""
    out = []
    for left in residuals(case, result):
        outside = np.flatnonzero(np.abs(left) > SETTLE_LIMIT)
        after = int(outside[-1]) + 1 - cfo.CFO_APPLY_SEG if len(outside) else 0
        out.append(None if len(outside) and outside[-1] == len(left) - 1 else after)
    return out


# =============================================================================
# Placement and files
# =============================================================================

def place(case, gaps, seed):
    g = case.geometry
    rng = np.random.default_rng(seed + 17)
    line = Timeline(rng, gaps)
    idle = dict(valid=0, sync=cfo.SYNC_HUNT)
    line.idle(LEAD_CLOCKS, **idle)
    for number, beats in enumerate(case.streams):
        clocks = line.stream(len(beats), sync=int(case.states[number][0]))
        for b, clock in enumerate(clocks):
            line.lines[clock]["beat"] = (number, b)
            line.lines[clock]["sync"] = int(case.states[number][b])

        # the framer may enter hunt before the last segment is out
        last_start = segment_starts(beats)[-1]
        if len(beats) - last_start > HUNT_EARLY:
            for b in range(len(beats) - HUNT_EARLY, len(beats)):
                line.lines[clocks[b]]["sync"] = cfo.SYNC_HUNT
        for clock in range(clocks[0] + 1, clocks[-1]):
            if not line.lines[clock]["valid"]:
                line.lines[clock]["sync"] = line.lines[clock - 1]["sync"]
        line.idle(STREAM_GAP, **idle)
    line.idle(DRAIN_CLOCKS, **idle)

    # the committed cfg changes one clock before a preamble enters
    cfg_now = tuple(int(v) for v in case.cfg[0][0])
    for number, beats in enumerate(case.streams):
        clocks = line.beat_clock[number]
        first_pre = np.flatnonzero((beats.tags[:, 0] == 1) & (beats.tags[:, 1] == 1))
        for b in first_pre:
            line.lines[clocks[b] - 1]["cfg_change"] = tuple(int(v) for v in case.cfg[number][b])
    for entry in line.lines:
        cfg_now = entry.get("cfg_change", cfg_now)
        entry["cfg"] = cfg_now
    for number, beats in enumerate(case.streams):
        for b in np.flatnonzero((beats.tags[:, 0] == 1) & (beats.tags[:, 1] == 1)):
            if tuple(int(v) for v in case.cfg[number][b]) != line.lines[line.beat_clock[number][b]]["cfg"]:
                raise AssertionError("a preamble sees another cfg than the model's")

    # coarse requests and drifts
    for number, b in case.requests:
        line.lines[line.beat_clock[number][b]]["coarse_req"] = 1
    stream_id_table = [stream_ids(beats)[0] for beats in case.streams]
    stream_starts = [segment_starts(beats) for beats in case.streams]
    for item in case.drifts:
        ids = stream_id_table[item.stream]
        starts = stream_starts[item.stream]
        later = item.segment + DRIFT_AFTER
        if later >= len(starts):
            continue
        first_beat = starts[item.segment]
        clock = line.beat_clock[item.stream][starts[later]]
        if "drift" in line.lines[clock]:
            raise AssertionError("two drifts on one clock")
        line.lines[clock]["drift"] = (item.delta, int(ids[first_beat]), item.good)

    # o_freq checks at the last beat of every segment and in every stream gap
    for number, beats in enumerate(case.streams):
        clocks = line.beat_clock[number]
        lasts = np.flatnonzero((beats.tags[:, 2] == 1) & (beats.tags[:, 0] == 0))
        for b in lasts:
            line.lines[clocks[b]]["check"] = ("beat", number, b)
        line.lines[clocks[-1] + STREAM_GAP - 2]["check"] = ("end", number)
    return line


def delivered_drifts(case):
    """Drifts that reach the unit: the placement leaves out the segments
    too near the end of their stream, whose drifts are dropped anyway."""
    kept = []
    for item in case.drifts:
        starts = segment_starts(case.streams[item.stream])
        if item.segment + DRIFT_AFTER < len(starts):
            kept.append(item)
    return kept


def expected(case):
    return cfo.run(case.geometry, case.streams, case.cfg, case.requests, delivered_drifts(case))


def expected_text(case, result):
    g = case.geometry
    beats_text = []
    out_count = 0
    ends = []
    pre_last_out = {}
    for number, beats in enumerate(result.streams):
        words = beats.words(g)
        for b in range(len(beats)):
            values = [words[b]]
            values += [str(int(v)) for v in beats.x[b].ravel()]
            values += [str(int(v)) for v in beats.y[b].ravel()]
            beats_text.append(" ".join(values))
            pre_last_out[(number, b)] = out_count
            out_count += 1
        ends.append(out_count)
    coarse_text = [f"{df} {epoch} {pre_last_out[(number, b)] + 1}"
                   for df, epoch, number, b in result.coarse]
    return {"expect_beats.txt": beats_text, "expect_coarse.txt": coarse_text,
            "expect_ends.txt": [str(v) for v in ends]}


def write_files(out, case, line, result):
    g = case.geometry
    out.mkdir(parents=True, exist_ok=True)
    texts = expected_text(case, result)
    freq_checks = []
    words = [beats.words(g) for beats in case.streams]
    with open(out / "stim.txt", "w") as handle:
        for entry in line.lines:
            kp, ki = entry["cfg"]
            delta, drift_id, good = entry.get("drift", (0, 0, 0))
            check = entry.get("check")
            values = [entry["valid"]]
            if "beat" in entry:
                number, b = entry["beat"]
                values.append(words[number][b])
            else:
                values.append("0")
            values += [entry["sync"], entry.get("coarse_req", 0), int("drift" in entry), delta,
                       drift_id, good, kp, ki, int(check is not None)]
            if check is not None:
                if check[0] == "beat":
                    freq_checks.append(int(result.freq_by_beat[check[1]][check[2]]))
                else:
                    freq_checks.append(result.freq_at_end[check[1]])
            if "beat" in entry:
                number, b = entry["beat"]
                values += [int(v) for v in case.streams[number].x[b].ravel()]
                values += [int(v) for v in case.streams[number].y[b].ravel()]
            else:
                values += [0] * (4 * g.samples)
            handle.write(" ".join(str(v) for v in values) + "\n")
    texts["expect_freq.txt"] = [str(v) for v in freq_checks]
    for name, rows in texts.items():
        (out / name).write_text("".join(row + "\n" for row in rows))
    counts = [g.sym_per_clk, len(line.lines), len(texts["expect_beats.txt"]),
              len(texts["expect_coarse.txt"]), len(texts["expect_ends.txt"]),
              len(freq_checks), len(result.applied)]
    (out / "meta.txt").write_text(" ".join(str(v) for v in counts) + "\n")
    return texts


def coarse_correlations(case):
    g = case.geometry
    found = []
    for beats in case.streams:
        _, info = cfo.coarse_frequency(beats.x[:g.pre_beats], beats.y[:g.pre_beats],
                                       g.sym_per_clk)
        found += list(info["corr"].values())
    return found


def offset_errors(case, name):
    """The estimate of every first preamble lies near the channel's offset."""
    g = case.geometry
    errors = []
    for beats, spec in zip(case.streams, case_streams(name, g)):
        new, _ = cfo.coarse_frequency(beats.x[:g.pre_beats], beats.y[:g.pre_beats],
                                      g.sym_per_clk)
        hertz = new / 2.0**cfo.NCO_W * 2.0 * channel.SYMBOL_RATE
        tolerance = EDGE_TOLERANCE if name == "edge" else OFFSET_TOLERANCE
        if abs(hertz - spec.offset_hz) > tolerance:
            errors.append(f"estimate {hertz / MHZ:.1f} MHz for {spec.offset_hz / MHZ:.1f} MHz")
    return errors


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--case", required=True, choices=CASES)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--reduced", action="store_true")
    parser.add_argument("--gaps", action="store_true", help="random input bubbles")
    args = parser.parse_args()

    g = cfo.Geometry(2 if args.reduced else 8)
    case = build_case(args.case, g, args.seed)
    result = expected(case)
    line = place(case, args.gaps, args.seed)
    texts = write_files(args.out, case, line, result)

    errors = offset_errors(case, args.case)
    if args.case == "edge":
        for number, segments in enumerate(settling(case, result)):
            if segments is None or segments > cfo.SEG_PER_SF:
                errors.append(f"stream {number}: offset not within {SETTLE_LIMIT / MHZ} MHz "
                              f"one superframe after the coarse estimate ({segments} segments)")
    if args.case == "coarse" and len(result.coarse) != len(case.streams):
        errors.append(f"{len(result.coarse)} estimates for {len(case.streams)} streams")
    unshifted = [cfo.scale_to_16(*corr) == corr for corr in coarse_correlations(case)]
    if args.case == "coarse" and not any(unshifted):
        errors.append("no estimate takes its angle without a shift")
    if args.case == "coarse" and len(result.applied) != len(case.streams) - 1:
        errors.append("the short stream did not drop its estimate")
    if args.case == "fine" and not result.drifts_applied:
        errors.append("no drift applied")
    for message in errors:
        print(f"gen_cfo: {message}")
    print(f"gen_cfo: {args.case} SYM_PER_CLK={g.sym_per_clk}, {len(line.lines)} clocks, "
          f"{len(texts['expect_beats.txt'])} beats, {len(result.coarse)} estimates, "
          f"{len(result.applied)} applied, {len(result.drifts_applied)} drifts applied")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
