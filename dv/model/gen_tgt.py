#!/usr/bin/env python3
# =============================================================================
# gen_tgt.py : stimulus and expected files of the orm_tgt testbench
# =============================================================================
"""Writes the files that tb_orm_tgt reads, one value a token, decimal.

meta.txt    SYM_PER_CLK, stimulus lines, configurations, target sets
configs.txt one configuration a line: tgt_ls_mode, tgt_three_tap,
            tgt_h[d][k] for d 0..3 and k 0..2, tgt_nvar[d], bm_gain,
            train_three_tap, train_h[k]
sets.txt    one set a line: three_tap, h[d][k]
stim.txt    one line a clock: valid, the tag (19 values as in the orm_llr
            testbench), the configuration on i_cfg
expect.txt  one line a clock: for bank 0 and then bank 1, the set shown
            and its four scales

The first line's configuration is the one applied during reset.  The
process exits with status 1 when a corner of the scale is not reached.
"""

import argparse
import pathlib
import sys

import numpy as np

from ormoc import frame
from ormoc import tgt

EPOCHS    = 4
GAP_MAX   = 3
IDLE_TAIL = 24

NVAR_CORNERS = (0, 1, 2, 3, 0x00FF, 0x0100, 0x0101, 0x0400, 0x7FFF, 0x8000, 0x8001, 0xFFFF)
GAIN_CORNERS = (0, 1, 16, 255)


# =============================================================================
# Configurations
# =============================================================================

def random_taps(rng):
    return tuple(int(v) for v in rng.integers(-512, 512, tgt.TGT_TAPS))


def random_config(rng, number):
    """Configurations that walk the nvar and gain corners first, then random
    values spread over every exponent."""
    nvar = []
    for d in range(tgt.NUM_DIM):
        index = (number - 1) * tgt.NUM_DIM + d
        if 0 <= index < len(NVAR_CORNERS):
            nvar.append(NVAR_CORNERS[index])
        else:
            nvar.append(int(rng.integers(1, 1 << int(rng.integers(1, 17)))))
    gain = (GAIN_CORNERS[number - 1] if 1 <= number <= len(GAIN_CORNERS)
            else int(rng.integers(0, 256)))
    ls_mode = int(number % 7 == 5)
    return tgt.TgtConfig(ls_mode=ls_mode, three_tap=int(rng.integers(0, 2)),
                         h=tuple(random_taps(rng) for _ in range(tgt.NUM_DIM)),
                         nvar=tuple(nvar), bm_gain=gain,
                         train_three_tap=1, train_h=random_taps(rng))


# =============================================================================
# Beats
# =============================================================================

def beat_tags(sym_per_clk, kind, seg, epoch):
    count = frame.PRE_SYM // sym_per_clk if kind == "pre" else frame.SEG_SYM // sym_per_clk
    return [(int(kind == "pre"), int(beat == 0), int(beat == count - 1), beat, seg, epoch)
            for beat in range(count)]


def build(rng, sym_per_clk):
    """Lines of (valid, tag fields, configuration index).

    Streams are short: a preamble and a few segments, as after a loss of
    frame and a new lock.  One stream runs across segment 127 into the next
    preamble, and two start with a segment of a new epoch, which loads a set
    without a preamble.  The configuration changes a few lines before each
    superframe start, on the start itself, and inside epochs.
    """
    lines = []
    configs = [random_config(rng, 0)]
    epoch = 0

    def config_now():
        return len(configs) - 1

    def emit(tags, gaps=True):
        for tag in tags:
            if gaps and rng.random() < 0.08:
                for _ in range(int(rng.integers(1, GAP_MAX + 1))):
                    junk = (int(rng.integers(0, 2)), int(rng.integers(0, 2)), 0,
                            int(rng.integers(0, 8)), int(rng.integers(0, 128)),
                            int(rng.integers(0, EPOCHS)))
                    lines.append([0, junk, config_now()])
            lines.append([1, tag, config_now()])

    def new_config():
        configs.append(random_config(rng, len(configs)))

    plan = ["short"] * 10 + ["segment_start"] + ["short"] * 6 + ["long"] + ["short"] * 6 \
        + ["segment_start"] + ["short"] * 8
    for step in plan:
        epoch = (epoch + 1) % EPOCHS
        lead = int(rng.integers(0, 12))
        new_config()
        if lead:
            # the new set must appear only at the load, not when i_cfg changes
            for _ in range(lead):
                lines.append([0, (0, 0, 0, 0, 0, 0), config_now()])
        if step == "segment_start":
            seg = int(rng.integers(1, 120))
            for k in range(2):
                emit(beat_tags(sym_per_clk, "seg", seg + k, epoch))
            continue
        emit(beat_tags(sym_per_clk, "pre", 0, epoch))
        count = frame.SEG_PER_SF if step == "long" else int(rng.integers(1, 4))
        for seg in range(count):
            if seg == count // 2 and step != "long":
                new_config()      # inside the epoch: must not load
            emit(beat_tags(sym_per_clk, "seg", seg, epoch))
        if step == "long":
            epoch = (epoch + 1) % EPOCHS
            new_config()
            emit(beat_tags(sym_per_clk, "pre", 0, epoch))
            emit(beat_tags(sym_per_clk, "seg", 0, epoch))
    for _ in range(IDLE_TAIL):
        lines.append([0, (0, 0, 0, 0, 0, 0), config_now()])
    return lines, configs


# =============================================================================
# Files
# =============================================================================

def tag_fields(tag):
    pre, first, last, beat, seg, epoch = tag
    return [pre, first, last, beat, seg, epoch, 1, 1, 1] + [0] * 10


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--case", choices=("fixed",), default="fixed")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--reduced", action="store_true")
    args = parser.parse_args()
    sym_per_clk = 2 if args.reduced else 8
    rng = np.random.default_rng([args.seed, sym_per_clk])

    lines, configs = build(rng, sym_per_clk)
    valid = [line[0] for line in lines]
    pre = [line[1][0] for line in lines]
    first = [line[1][1] for line in lines]
    epoch = [line[1][5] for line in lines]
    per_line = [configs[line[2]] for line in lines]
    shown = tgt.link_f(per_line, configs[lines[0][2]], valid, pre, first, epoch)

    sets = {}
    expect = []
    for taps, scales in shown:
        row = []
        for bank in range(2):
            key = (taps[bank].three_tap, taps[bank].h)
            row.append(sets.setdefault(key, len(sets)))
            row += list(scales[bank])
        expect.append(" ".join(str(v) for v in row))

    # corners of the scale reached by a load
    load_lines = tgt.loads(valid, pre, first, epoch)
    loaded = [tgt.target_set(per_line[line]) for line in load_lines]
    values = [v for s in loaded for v in s.scale]
    missing = []
    if tgt.SCALE_MAX not in values:
        missing.append("saturated scale")
    if 0 not in values:
        missing.append("zero scale")
    if not any(per_line[line].ls_mode for line in load_lines):
        missing.append("least-squares mode")
    if {s.three_tap for s in loaded} != {0, 1}:
        missing.append("both state counts")
    if len({per_line[line].nvar[d] for line in load_lines for d in range(tgt.NUM_DIM)}) < 40:
        missing.append("noise variances")

    args.out.mkdir(parents=True, exist_ok=True)
    rows = []
    for c in configs:
        rows.append(" ".join(str(v) for v in [c.ls_mode, c.three_tap, *[h for row in c.h for h in row],
                                              *c.nvar, c.bm_gain, c.train_three_tap,
                                              *c.train_h]))
    (args.out / "configs.txt").write_text("\n".join(rows) + "\n")
    rows = [" ".join(str(v) for v in [three_tap, *[h for row in h_rows for h in row]])
            for (three_tap, h_rows) in sets]
    (args.out / "sets.txt").write_text("\n".join(rows) + "\n")
    rows = [" ".join(str(v) for v in [line[0]] + tag_fields(line[1]) + [line[2]])
            for line in lines]
    (args.out / "stim.txt").write_text("\n".join(rows) + "\n")
    (args.out / "expect.txt").write_text("\n".join(expect) + "\n")
    (args.out / "meta.txt").write_text(f"{sym_per_clk} {len(lines)} {len(configs)} {len(sets)}\n")
    print(f"gen_tgt: SYM_PER_CLK={sym_per_clk}, {len(lines)} lines, {len(load_lines)} loads, "
          f"{len(configs)} configurations")
    if missing:
        print(f"gen_tgt: not covered: {', '.join(missing)}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
