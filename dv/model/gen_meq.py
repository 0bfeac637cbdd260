#!/usr/bin/env python3
# =============================================================================
# gen_meq.py : stimulus and expected outputs of the orm_meq testbench
# =============================================================================
"""Writes the files that tb_orm_meq reads, one value a token.

meta.txt          SYM_PER_CLK, clocks, output beats, swap commands, i_stream_end
                  pulses, o_acq_good checks, regressor windows
stim.txt          one line a clock from the first clock after reset: i_valid,
                  i_tag (tag word), i_stream_end, swap command number (0 for none,
                  else 1 + its line in swaps.txt), o_acq_good check flag, then
                  the X and Y samples 0 to 2 * SYM_PER_CLK - 1, real part then
                  imaginary part
swaps.txt         one line a command: write flag, segment ID, quality, then
                  the standby set h[p][q][k] for p, q and k in that order, real
                  part then imaginary part
expect_beats.txt  one line an output beat: 1 on the last beat of a stream,
                  the tag word, then the X and Y symbols, real part then
                  imaginary part
expect_acks.txt   one line a swap: input beats taken before its segment's
                  first beat
expect_good.txt   o_acq_good at each clock whose check flag is set
expect_rgr.txt    one line a segment: its ID, then input samples 183 to 195 of
                  the segment for X and then Y (zero past the stream's end),
                  real part then imaginary part

A command writes the standby set on its clock (when the write flag is set)
and raises i_swap_req from the next clock until the clock after o_swap_ack.
"""

import argparse
import pathlib
import sys
from dataclasses import dataclass

import numpy as np

import gen_cfo
from ormoc import cfo
from ormoc import fixed
from ormoc import meq
from ormoc import tap

CASES = ("fir",)

LEAD_CLOCKS  = 16
STREAM_GAP   = 30
END_DELAY    = 2
GOOD_CHECK   = 12
DRAIN_CLOCKS = 40
DROT_MAX     = (1 << (cfo.DROT_W - 1)) - 1


# =============================================================================
# Streams and tap sets
# =============================================================================

def random_taps(rng, bits):
    """A tap set with every part uniform in [-2^bits, 2^bits), saturated to the format."""
    taps = rng.integers(-(1 << bits), 1 << bits, size=(2, 2, meq.FIR_TAPS, 2))
    return np.clip(taps, -(1 << (meq.TAP_W - 1)), (1 << (meq.TAP_W - 1)) - 1)


def random_stream(g, rng, epoch, segments):
    tags, pilots, hist = cfo.stream_tags(g, rng, 1, epoch, [1], segments)
    shape = (len(tags), g.samples, 2)
    x = rng.integers(-DROT_MAX - 1, DROT_MAX + 1, size=shape)
    y = rng.integers(-DROT_MAX - 1, DROT_MAX + 1, size=shape)
    return cfo.Beats(tags, pilots, hist, x, y)


def channel_stream(g, rng, epoch, segments, seed):
    """Link C beats from the channel through the orm_cfo model."""
    tags, pilots, hist = cfo.stream_tags(g, rng, 1, epoch, [1], segments)
    spec = gen_cfo.Stream(150 * gen_cfo.MHZ, 1, segments, [1], [cfo.SYNC_VERIFY], seed)
    x, y = gen_cfo.channel_beats(g, spec, len(tags))
    raw = cfo.Beats(tags, pilots, hist, x, y)
    kp_ki = np.tile([0x10, 0x02], (len(tags), 1))
    return cfo.run(g, [raw], [kp_ki]).streams[0]


@dataclass
class Case:
    geometry: cfo.Geometry
    streams: list
    swaps: list


def build_case(name, g, seed):
    rng = np.random.default_rng(seed * 104729 + CASES.index(name))
    reduced = g.sym_per_clk == 2
    segments = 12 if reduced else 20
    streams = [random_stream(g, rng, 1, segments),
               channel_stream(g, rng, 2, segments, seed + 40),
               random_stream(g, rng, 3, 1)]
    first_segment = [gen_cfo.segment_starts(beats) for beats in streams]

    half = g.seg_beats // 2
    swaps = []

    def request(stream, segment, good, taps, lead=half):
        beats = streams[stream]
        b = first_segment[stream][segment]
        seg_id = cfo.segment_id(beats.tags[b, 5], beats.tags[b, 4])
        swaps.append(meq.Swap(stream, int(b) - lead, seg_id, good, taps))

    # stream 0: a request made before the preamble, a full-scale set, a
    # quality-only swap and small sets
    request(0, 0, 1, random_taps(rng, 9), lead=first_segment[0][0])
    request(0, 2, 1, random_taps(rng, 15))
    request(0, 3, 0, None)
    request(0, 5, 1, random_taps(rng, 11))
    request(0, 6, 1, meq.initial_taps())
    request(0, segments - 3, 1, random_taps(rng, 10))

    # stream 1 starts with the last active set and quality 0
    request(1, 2, 0, random_taps(rng, 11))
    request(1, 4, 1, None)
    request(1, 7, 1, random_taps(rng, 12))
    return Case(g, streams, swaps)


# =============================================================================
# Placement and files
# =============================================================================

def place(case, gaps, seed):
    line = gen_cfo.Timeline(np.random.default_rng(seed + 29), gaps)
    line.idle(LEAD_CLOCKS, valid=0)
    ends = []
    for number, beats in enumerate(case.streams):
        clocks = line.stream(len(beats))
        for b, clock in enumerate(clocks):
            line.lines[clock]["beat"] = (number, b)
        line.idle(END_DELAY, valid=0)
        line.lines[-1]["stream_end"] = 1
        ends.append(len(line.lines) - 1)
        line.idle(STREAM_GAP, valid=0)
    line.idle(DRAIN_CLOCKS, valid=0)

    # a command before the first beat of a stream goes into the gap before it
    for number, swap in enumerate(case.swaps):
        if swap.beat > 0:
            clock = line.beat_clock[swap.stream][swap.beat]
        else:
            clock = line.beat_clock[swap.stream][0] - 4
        line.lines[clock]["command"] = number + 1
    return line, ends


def write_files(out, case, line, ends, result):
    g = case.geometry
    out.mkdir(parents=True, exist_ok=True)
    words = [beats.words(g) for beats in case.streams]
    good_checks = []

    # quality at the last beat of every segment and in every stream gap
    for number, beats in enumerate(case.streams):
        clocks = line.beat_clock[number]
        for b in np.flatnonzero((beats.tags[:, 2] == 1) & (beats.tags[:, 0] == 0)):
            line.lines[clocks[b]]["check"] = int(result.quality[number][b])
        line.lines[ends[number] + GOOD_CHECK]["check"] = 0

    with open(out / "stim.txt", "w") as handle:
        for entry in line.lines:
            values = [entry["valid"]]
            beat = entry.get("beat")
            values.append(words[beat[0]][beat[1]] if beat else "0")
            check = entry.get("check")
            values += [entry.get("stream_end", 0), entry.get("command", 0),
                       int(check is not None)]
            if check is not None:
                good_checks.append(check)
            if beat:
                values += [int(v) for v in case.streams[beat[0]].x[beat[1]].ravel()]
                values += [int(v) for v in case.streams[beat[0]].y[beat[1]].ravel()]
            else:
                values += [0] * (4 * g.samples)
            handle.write(" ".join(str(v) for v in values) + "\n")

    swaps_text = []
    for swap in case.swaps:
        taps = swap.taps if swap.taps is not None else np.zeros((2, 2, meq.FIR_TAPS, 2))
        values = [int(swap.taps is not None), swap.seg_id, swap.good]
        values += [int(v) for v in np.asarray(taps).ravel()]
        swaps_text.append(" ".join(str(v) for v in values))

    beats_text = []
    offset = 0
    stream_offset = []
    for beats in result.streams:
        stream_offset.append(offset)
        words_out = beats.words(g)
        for b in range(len(beats)):
            values = [str(int(b == len(beats) - 1)), words_out[b]]
            values += [str(int(v)) for v in beats.x[b].ravel()]
            values += [str(int(v)) for v in beats.y[b].ravel()]
            beats_text.append(" ".join(values))
        offset += len(beats)
    acks_text = [str(stream_offset[s] + b) for s, b, _ in result.acks]

    # regressor window of every segment, from the input samples
    rgr_text = []
    for beats in case.streams:
        flat_x = np.asarray(beats.x, dtype=np.int64).reshape(-1, 2)
        flat_y = np.asarray(beats.y, dtype=np.int64).reshape(-1, 2)
        ids = beats.ids()
        for b in np.flatnonzero((beats.tags[:, 1] == 1) & (beats.tags[:, 0] == 0)):
            values = [int(ids[b])]
            for flat in (flat_x, flat_y):
                values += [int(v) for v in tap.regressor_window(flat, b * g.samples).ravel()]
            rgr_text.append(" ".join(str(v) for v in values))

    texts = {"swaps.txt": swaps_text, "expect_beats.txt": beats_text,
             "expect_acks.txt": acks_text, "expect_good.txt": [str(v) for v in good_checks],
             "expect_rgr.txt": rgr_text}
    for name, rows in texts.items():
        (out / name).write_text("".join(row + "\n" for row in rows))
    counts = [g.sym_per_clk, len(line.lines), len(beats_text), len(swaps_text), len(ends),
              len(good_checks), len(rgr_text)]
    (out / "meta.txt").write_text(" ".join(str(v) for v in counts) + "\n")
    return texts


def convolution_errors(case, result):
    """The model's symbols against a plain convolution of each stream."""
    g = case.geometry
    errors = 0
    for number, beats in enumerate(case.streams):
        pols = [np.asarray(v, dtype=np.float64).reshape(-1, 2) for v in (beats.x, beats.y)]
        pols = [v[:, 0] + 1j * v[:, 1] for v in pols]
        centres = (g.samples * np.arange(len(beats))[:, None]
                   + 2 * np.arange(g.sym_per_clk)[None, :]).ravel()
        active = np.repeat(result.active_index[number], g.sym_per_clk)
        seen = [result.streams[number].x.reshape(-1, 2), result.streams[number].y.reshape(-1, 2)]
        for taps in np.unique(active):
            pick = active == taps
            h = np.asarray(result.tap_sets[taps], dtype=np.float64)
            h = h[..., 0] + 1j * h[..., 1]
            for p in range(2):
                total = sum(np.convolve(pols[q], h[p, q])[centres[pick] + meq.FIR_CENTRE]
                            for q in range(2))
                want = np.stack([total.real, total.imag], axis=-1).astype(np.int64)
                want = fixed.round_sat(want, meq.FIR_SHIFT, meq.SYM_W)
                errors += int(np.sum(want != seen[p][pick]))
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
    result = meq.run(g, case.streams, case.swaps)
    line, ends = place(case, args.gaps, args.seed)
    texts = write_files(args.out, case, line, ends, result)

    errors = []
    wrong = convolution_errors(case, result)
    if wrong:
        errors.append(f"{wrong} symbol parts differ from a plain convolution")
    if any(late for _, _, late in result.acks):
        errors.append("a swap request of the case is late")
    symbols = np.concatenate([np.abs(beats.x).ravel() for beats in result.streams])
    saturated = int(np.sum(symbols >= (1 << (meq.SYM_W - 1)) - 1))
    if saturated == 0:
        errors.append("no output reaches saturation")
    for message in errors:
        print(f"gen_meq: {message}")
    print(f"gen_meq: {args.case} SYM_PER_CLK={g.sym_per_clk}, {len(line.lines)} clocks, "
          f"{len(texts['expect_beats.txt'])} beats, {len(result.acks)} swaps, "
          f"{saturated} saturated symbol parts")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
