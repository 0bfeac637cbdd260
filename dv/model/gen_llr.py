#!/usr/bin/env python3
# =============================================================================
# gen_llr.py : stimulus and expected packets of the orm_llr testbench
# =============================================================================
"""Writes the files that tb_orm_llr reads, one value a token.

meta.txt    SYM_PER_CLK, stimulus lines, emitted segments, and 1 when no
            segment may be dropped
stim.txt    one line a clock, decimal but for the tag word: valid, the tag
            word, i_eng_drop, the committed llr_scale, i_axis_tready,
            then i_symm[dim][m][level] for dim 0 to 3
expect.txt  for every segment with emit set, in input order, a line with
            its first beat's stimulus line, whether an engine drop marks it
            and its TUSER without the dropped bit (decimal), then one line a
            output beat: TDATA and TKEEP in hex and TLAST

In the traffic case the process exits with status 1 when an LLR value, a
clip, a rounding tie or an extreme scale is not covered.
"""

import argparse
import pathlib
import sys

import numpy as np

from ormoc import frame
from ormoc import llr
from ormoc import tag

BUILDS     = {"full": 8, "reduced": 2}
NUM_DIM    = 4
PAM_LEVELS = 4
SYMM_MAX   = (1 << 10) - 1
SCALE_MAX  = (1 << llr.LLR_SCALE_W) - 1
EPOCHS     = 4
GAP_MAX    = 3

# first segment index, segments, first epoch; a commit at every superframe
# start except the first, so one boundary keeps its epoch
CASES = {
    ("traffic", "full"):    (126, 268, 3),
    ("traffic", "reduced"): (126, 268, 1),
    ("ready", "full"):      (122, 140, 0),
    ("ready", "reduced"):   (126, 40, 2),
    ("stall", "full"):      (100, 60, 1),
    ("stall", "reduced"):   (120, 30, 3),
}

# The first scale keeps K below one, so every LLR value is reached; the
# commits then bring the scale to both ends of its range.
NO_COMMIT     = 1
FIRST_SCALE   = (8, 65)
COMMIT_SCALES = (0, SCALE_MAX)


# =============================================================================
# Symbol metrics
# =============================================================================

def symbol_metrics(rng, count):
    """Metrics (segments, 4, 96, 4) that reach every LLR corner: detector-like
    rows with one zero level, raw random rows, rows of 0 and 1023 only, and
    small rows where K L lands on rounding ties."""
    shape = (count, NUM_DIM, frame.SEG_SYM, PAM_LEVELS)
    style = rng.integers(0, 4, shape[:3])
    detector = rng.integers(0, SYMM_MAX + 1, shape)
    detector = np.where(rng.random(shape) < 0.2, SYMM_MAX, detector)
    best = rng.integers(0, PAM_LEVELS, shape[:3])
    np.put_along_axis(detector, best[..., None], 0, axis=3)
    raw = rng.integers(0, SYMM_MAX + 1, shape)
    rails = np.where(rng.integers(0, 2, shape) == 1, SYMM_MAX, 0)
    small = rng.integers(0, 4, shape)
    choices = np.stack([detector, raw, rails, small])
    return np.take_along_axis(choices, style[None, ..., None], axis=0)[0]


def coverage(llrs, differences, scales):
    """Missing corners: LLR values, both clips, and rounding ties."""
    missing = [value for value in range(-llr.LLR_MAX, llr.LLR_MAX + 1)
               if not np.any(llrs == value)]
    scaled = scales[..., None] * differences
    corners = {
        "positive clip": np.any(scaled + 32 >= 64 * (llr.LLR_MAX + 1)),
        "negative clip": np.any(scaled + 32 < -64 * llr.LLR_MAX),
        "positive tie": np.any((scaled > 0) & (scaled % 64 == 32)),
        "negative tie": np.any((scaled < 0) & (scaled % 64 == 32)),
        "scale zero": np.any(scales == 0),
        "scale full": np.any(scales == SCALE_MAX),
    }
    return [str(value) for value in missing] + [name for name, hit in corners.items() if not hit]


# =============================================================================
# Stream
# =============================================================================

def build(args, rng):
    sym_per_clk = BUILDS[args.build]
    seg_beats = frame.SEG_SYM // sym_per_clk
    pre_beats = frame.PRE_SYM // sym_per_clk
    first_segment, count, epoch = CASES[(args.case, args.build)]
    gaps = 0.0 if args.case == "traffic" else 0.05
    metrics = symbol_metrics(rng, count)

    lines = []
    segments = []
    commit_lines = []
    committed = int(rng.integers(*FIRST_SCALE))
    superframe = 0
    segment = first_segment

    def bubbles():
        if rng.random() < gaps:
            for _ in range(int(rng.integers(1, GAP_MAX + 1))):
                tag = list(rng.integers(0, 2, 3)) + [int(rng.integers(0, seg_beats)),
                                                     int(rng.integers(0, frame.SEG_PER_SF)),
                                                     int(rng.integers(0, EPOCHS))]
                tag += list(rng.integers(0, 2, 3)) + list(rng.integers(0, 4, 10))
                values = rng.integers(0, SYMM_MAX + 1, NUM_DIM * sym_per_clk * PAM_LEVELS)
                lines.append({"valid": 0, "tag": tag, "symm": list(values)})

    for number in range(count):
        if segment == frame.SEG_PER_SF:
            superframe += 1
            segment = 0
            if superframe != NO_COMMIT:
                epoch = (epoch + 1) % EPOCHS
                commit_lines.append(len(lines))
            for beat in range(pre_beats):
                bubbles()
                tag = [1, int(beat == 0), int(beat == pre_beats - 1), beat, 0, epoch, 1, 1, 1]
                tag += [0] * 10
                lines.append({"valid": 1, "tag": tag,
                              "symm": list(rng.integers(0, SYMM_MAX + 1,
                                                        NUM_DIM * sym_per_clk * PAM_LEVELS))})
        emit = int(rng.random() < 0.9)
        good = int(rng.random() < 0.8)
        pilots = list(rng.integers(0, 4, 6))
        hist = list(rng.integers(0, 4, 4))
        for beat in range(seg_beats):
            bubbles()
            if beat == 0:
                segments.append({"line": len(lines), "seg": segment, "good": good,
                                 "emit": emit, "number": number})
            tag = [0, int(beat == 0), int(beat == seg_beats - 1), beat, segment, epoch, 1, good,
                   emit] + pilots + hist
            steps = slice(beat * sym_per_clk, (beat + 1) * sym_per_clk)
            lines.append({"valid": 1, "tag": tag,
                          "symm": list(metrics[number, :, steps].ravel())})
        segment += 1

    # commits reach the committed set well before the new epoch's first beat
    committed_at = np.full(len(lines), committed, dtype=np.int64)
    for number, line in enumerate(commit_lines):
        value = (COMMIT_SCALES[number] if number < len(COMMIT_SCALES)
                 else int(rng.integers(0, SCALE_MAX + 1)))
        change = max(1, line - int(rng.integers(20, 400)))
        committed_at[change:] = value

    # engine drops, one of them on a first beat
    pulses = sorted(set(int(line) for line in rng.integers(0, len(lines), 4))
                    | {segments[len(segments) // 2]["line"]})

    # ready
    ready = np.ones(len(lines), dtype=np.int64)
    if args.case == "ready":
        # runs of high and low so the FIFO both fills and empties
        level = 1
        line = 0
        while line < len(lines):
            length = int(rng.integers(1, 40 if level else 24))
            ready[line:line + length] = level
            line += length
            level = 1 - level
    elif args.case == "stall":
        start = segments[len(segments) // 4]["line"]
        length = (llr.FIFO_SEGMENTS + 4) * seg_beats
        ready[start:start + length] = 0
        ready[start + 3 * length:start + 4 * length] = 0
    return sym_per_clk, lines, segments, metrics, committed_at, pulses, ready


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build", choices=sorted(BUILDS), default="full")
    parser.add_argument("--case", choices=("traffic", "ready", "stall"), default="traffic")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    sym_per_clk, lines, segments, metrics, committed, pulses, ready = build(args, rng)
    valid = np.array([line["valid"] for line in lines])
    epochs = np.array([line["tag"][5] for line in lines])
    scales = llr.beat_scales(valid, epochs, committed)

    # LLRs of every segment with the scale of its first beat
    emitted = [segment for segment in segments if segment["emit"]]
    marks = llr.engine_drop_marks([segment["line"] for segment in emitted], pulses)
    segment_scales = np.array([scales[segment["line"]] for segment in segments])
    differences = llr.metric_differences(metrics)
    llrs = np.stack([llr.bit_llrs(metrics[number], segment_scales[number])
                     for number in range(len(segments))])
    missing = coverage(llrs, differences, segment_scales[:, None, None])
    if args.case != "traffic":
        missing = []

    expect = []
    for segment, mark in zip(emitted, marks):
        number = segment["number"]
        expect.append(f"{segment['line']} {int(mark)} "
                      f"{llr.tuser(segment['seg'], segment['good'], False)}")
        symbols = llr.symbol_llrs(metrics[number], segment_scales[number])
        for tdata, tkeep, tlast in llr.segment_beats(symbols, sym_per_clk):
            expect.append(f"{tdata:x} {tkeep:x} {int(tlast)}")

    stim = []
    pulse_set = set(pulses)
    for number, line in enumerate(lines):
        fields = line["tag"]
        word = tag.word(sym_per_clk, fields[:9], fields[9:15], fields[15:])
        values = [int(number in pulse_set), committed[number], ready[number]] + line["symm"]
        stim.append(" ".join([str(int(line["valid"])), word] + [str(int(v)) for v in values]))

    args.out.mkdir(parents=True, exist_ok=True)
    no_drop = int(args.case == "traffic")
    (args.out / "meta.txt").write_text(f"{sym_per_clk} {len(lines)} {len(emitted)} {no_drop}\n")
    (args.out / "stim.txt").write_text("\n".join(stim) + "\n")
    (args.out / "expect.txt").write_text("\n".join(expect) + "\n")
    print(f"gen_llr: {args.case} {args.build}, {len(segments)} segments, {len(emitted)} "
          f"emitted, {len(lines)} lines, {len(pulses)} engine drops")
    if missing:
        print(f"gen_llr: corners not covered: {', '.join(missing)}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
