#!/usr/bin/env python3
# =============================================================================
# gen_top_epoch.py : input beats up to the first preamble for tb_orm_top_epoch
# =============================================================================
"""Writes the clean channel of the whole-chain tests from its start to a few
segments past the first preamble, which the framer detects.

meta.txt  SYM_PER_CLK, stimulus lines
stim.txt  one beat a line, decimal: valid, then for X and then Y, sample 0
          to 2 * SYM_PER_CLK - 1, re then im
"""

import argparse
import pathlib
import sys

import numpy as np

import gen_top
from ormoc import channel
from ormoc import frame

# The framer emits the first preamble beat once FRM_DEPTH more beats have
# entered, and four segments cover that at both sizes.
SEGMENTS_PAST = 4


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--reduced", action="store_true")
    args = parser.parse_args()

    case = gen_top.Case("clean", args.reduced)
    case.superframes = (frame.PRE_SYM + SEGMENTS_PAST * frame.SEG_SYM) / frame.SF_SYM
    beats, _ = gen_top.make_beats(case, args.seed)
    rows = channel.beat_rows(beats)

    args.out.mkdir(parents=True, exist_ok=True)
    np.savetxt(args.out / "stim.txt", rows, fmt="%d", delimiter=" ")
    (args.out / "meta.txt").write_text(f"{case.spc} {len(rows)}\n")
    print(f"gen_top_epoch: SYM_PER_CLK={case.spc}, {len(rows)} lines, first preamble at line "
          f"{gen_top.sf_line(case, 0)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
