#!/usr/bin/env python3
# =============================================================================
# top_links.py : first diverging link of a top-level run
# =============================================================================
"""Compares the link dumps of tb_orm_top (+dump_links) with the model.

Each dump line holds the stimulus line, the tag and the samples of one beat
in hex, the samples packed as {x, y} of the link's vector types.  Beats are
compared in order from reset, so a case with a reset in mid-traffic is
compared up to the reset only.
"""

import argparse
import pathlib
import sys

import numpy as np

import gen_top
from ormoc import cfo
from ormoc import tag

LINKS = (("link_b", "orm_frm", 8), ("link_c", "orm_cfo", 10), ("link_d", "orm_meq", 12),
         ("link_e", "orm_cpr", 12))


def pack_samples(samples, width):
    mask = (1 << width) - 1
    value = 0
    for k, (re, im) in enumerate(np.asarray(samples).reshape(-1, 2)):
        value |= ((int(re) & mask) << (2 * width * k + width)) | ((int(im) & mask) << (2 * width * k))
    return value


def pack_beat(x, y, width):
    count = np.asarray(y).reshape(-1, 2).shape[0]
    return (pack_samples(x, width) << (2 * width * count)) | pack_samples(y, width)


def stream_rows(geometry, streams, width):
    rows = []
    for beats in streams:
        for b in range(len(beats)):
            packed = tag.pack(geometry.sym_per_clk, beats.tags[b], beats.pilots[b],
                              beats.hist[b])
            rows.append((packed, pack_beat(beats.x[b], beats.y[b], width)))
    return rows


def model_links(case, seed):
    beats, _ = gen_top.make_beats(case, seed, seed + 1000 if case.bubbles else None)
    _, commit_lines = gen_top.accesses(case)
    stop = gen_top.sf_line(case, case.reset_at) if case.reset_at is not None else None
    model = gen_top.run_model(case, beats, commit_lines, 0, stop).model
    g = model.g
    cut = [cfo.Beats(b.tags[:n], b.pilots[:n], b.hist[:n], b.x[:n], b.y[:n])
           for b, n in zip(model.link_b, model.cut)]
    link_e = []
    for _, fields, x, y in model.cpr_out.beats:
        packed = tag.pack(g.sym_per_clk, fields[:9], np.array(fields[9:15]).reshape(2, 3),
                          np.array(fields[15:19]).reshape(2, 2))
        link_e.append((packed, pack_beat(x, y, 12)))
    return {"link_b": stream_rows(g, cut, 8),
            "link_c": stream_rows(g, model.cfo_out.streams, 10),
            "link_d": stream_rows(g, model.meq_out.streams, 12),
            "link_e": link_e}


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--dir", required=True, type=pathlib.Path)
    parser.add_argument("--case", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--reduced", action="store_true")
    args = parser.parse_args()

    case = gen_top.Case(args.case, args.reduced)
    expected = model_links(case, args.seed)
    diverged = False
    for name, unit, _ in LINKS:
        seen = [line.split() for line in open(args.dir / f"{name}.txt")]
        rows = expected[name]
        count = min(len(seen), len(rows))
        first = next((n for n in range(count)
                      if (int(seen[n][1], 16), int(seen[n][2], 16)) != rows[n]), None)
        print(f"{name} ({unit} output): {len(rows)} beats in the model, {len(seen)} seen, "
              f"{'first difference at beat ' + str(first) if first is not None else 'equal'}")
        if first is not None and not diverged:
            diverged = True
            packed, data = rows[first]
            print(f"  stimulus line {seen[first][0]}")
            print(f"  tag  expected {packed:x} seen {seen[first][1]}")
            print(f"  data expected {data:x}")
            print(f"       seen     {seen[first][2]}")
    return 1 if diverged else 0


if __name__ == "__main__":
    sys.exit(main())
