#!/usr/bin/env python3
# =============================================================================
# gen_common.py : stimulus and expected files for the CORDIC and reciprocal
# =============================================================================
"""Write the input and expected files of the common-block benches.

Each configuration gets NAME_in.txt and NAME_exp.txt in the output folder.
The first line of both files lists the configuration, which the bench
compares with its own parameters.  Expected values come from
ormoc.common_ref.
"""

import argparse
import math
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "model"))

from ormoc.common_ref import CordicConfig, RecipConfig, cordic, recip  # noqa: E402

CORDIC_CASES = {
    "vec16": dict(rotate=False, in_w=16, out_w=18, out_frac=0, phase_w=16, iterations=16,
                  guard=4, gain_comp=False),
    "rot16c": dict(rotate=True, in_w=16, out_w=17, out_frac=0, phase_w=16, iterations=16,
                   guard=4, gain_comp=True),
    "rot8": dict(rotate=True, in_w=8, out_w=10, out_frac=2, phase_w=12, iterations=10,
                 guard=3, gain_comp=False),
    "vec8c": dict(rotate=False, in_w=8, out_w=8, out_frac=0, phase_w=16, iterations=12,
                  guard=4, gain_comp=True),
}

RECIP_CASES = {
    "r32": dict(in_w=32, mant_w=16, table_bits=8, iterations=1),
    "r12": dict(in_w=12, mant_w=12, table_bits=5, iterations=2),
    "r10": dict(in_w=10, mant_w=16, table_bits=8, iterations=1),
    "r24": dict(in_w=24, mant_w=20, table_bits=6, iterations=2),
}

RANDOM_VECTORS = 4000


# =============================================================================
# CORDIC
# =============================================================================

def cordic_inputs(cfg, rng):
    low = -(1 << (cfg.in_w - 1))
    high = (1 << (cfg.in_w - 1)) - 1
    full = (1 << cfg.phase_w) - 1
    eighth = 1 << (cfg.phase_w - 3)
    edges = [low, low + 1, -1, 0, 1, high - 1, high]
    vectors = [(x, y, 0) for x in edges for y in edges]
    for k in range(8):
        for delta in (-1, 0, 1):
            phase = (k * eighth + delta) & full
            for x, y in ((high, 0), (low, low), (high, low), (0, high), (low, high)):
                vectors.append((x, y, phase))
    for phase in (0, 1, full, full - 1):
        vectors.append((high, high, phase))
    for _ in range(RANDOM_VECTORS):
        vectors.append((rng.randint(low, high), rng.randint(low, high), rng.randint(0, full)))
    return vectors


def cordic_header(name, params):
    keys = ("rotate", "in_w", "out_w", "out_frac", "phase_w", "iterations", "guard",
            "gain_comp")
    return name + " " + " ".join(str(int(params[k])) for k in keys)


def cordic_error(cfg, x, y, phase, result):
    """Largest error of a result in output LSBs against floating point."""
    out_x, out_y, out_phase = result
    gain = 1.0
    if not cfg.gain_comp:
        for i in range(cfg.iterations):
            gain *= math.sqrt(1.0 + 2.0 ** (-2 * i))
    scale = gain * 2.0**cfg.out_frac
    limit = (1 << (cfg.out_w - 1)) - 1
    if cfg.rotate:
        angle = 2.0 * math.pi * phase / 2.0**cfg.phase_w
        ref_x = (x * math.cos(angle) - y * math.sin(angle)) * scale
        ref_y = (x * math.sin(angle) + y * math.cos(angle)) * scale
        ref_x = max(-limit - 1, min(limit, ref_x))
        ref_y = max(-limit - 1, min(limit, ref_y))
        return max(abs(out_x - ref_x), abs(out_y - ref_y)), 0.0
    ref_mag = min(limit, math.hypot(x, y) * scale)
    mag_error = abs(out_x - ref_mag)
    if math.hypot(x, y) < 2 ** (cfg.in_w - 2):
        return mag_error, 0.0
    turns = math.atan2(y, x) / (2.0 * math.pi) * 2.0**cfg.phase_w + phase
    diff = (out_phase - turns) % 2.0**cfg.phase_w
    diff = min(diff, 2.0**cfg.phase_w - diff)
    return mag_error, diff


def write_cordic(out_dir, seed):
    for index, (name, params) in enumerate(CORDIC_CASES.items()):
        cfg = CordicConfig(**params)
        rng = random.Random(seed * 100 + index)
        vectors = cordic_inputs(cfg, rng)
        header = cordic_header(name, params)
        worst_value = 0.0
        worst_phase = 0.0
        with open(out_dir / f"cordic_{name}_in.txt", "w") as fin, \
                open(out_dir / f"cordic_{name}_exp.txt", "w") as fexp:
            fin.write(f"{header} {len(vectors)}\n")
            fexp.write(f"{header} {len(vectors)}\n")
            for x, y, phase in vectors:
                result = cordic(cfg, x, y, phase)
                fin.write(f"{x} {y} {phase}\n")
                fexp.write(f"{result[0]} {result[1]} {result[2]}\n")
                value_error, phase_error = cordic_error(cfg, x, y, phase, result)
                worst_value = max(worst_value, value_error)
                worst_phase = max(worst_phase, phase_error)
        print(f"cordic {name}: {len(vectors)} vectors, worst output error "
              f"{worst_value:.2f} LSB, worst phase error {worst_phase:.2f} LSB")


# =============================================================================
# Reciprocal
# =============================================================================

def recip_inputs(cfg, rng):
    top = (1 << cfg.in_w) - 1
    if cfg.in_w <= 12:
        return list(range(top + 1))
    values = [0, 1, 2, 3, top, top - 1]
    for k in range(1, cfg.in_w):
        values += [1 << k, (1 << k) - 1, (1 << k) + 1, (2 << k) - 1]
    for _ in range(RANDOM_VECTORS):
        length = rng.randint(1, cfg.in_w)
        values.append(rng.randint(1 << (length - 1), (1 << length) - 1))
    return [v & top for v in values]


def write_recip(out_dir, seed):
    for index, (name, params) in enumerate(RECIP_CASES.items()):
        cfg = RecipConfig(**params)
        rng = random.Random(seed * 100 + index)
        values = recip_inputs(cfg, rng)
        keys = ("in_w", "mant_w", "table_bits", "iterations")
        header = name + " " + " ".join(str(params[k]) for k in keys)
        worst = 0.0
        with open(out_dir / f"recip_{name}_in.txt", "w") as fin, \
                open(out_dir / f"recip_{name}_exp.txt", "w") as fexp:
            fin.write(f"{header} {len(values)}\n")
            fexp.write(f"{header} {len(values)}\n")
            for value in values:
                mant, exponent, zero = recip(cfg, value)
                fin.write(f"{value:x}\n")
                fexp.write(f"{mant:x} {exponent} {zero}\n")
                if value:
                    exact = 2.0 ** (cfg.frac + exponent) / value
                    worst = max(worst, abs(mant - exact))
        print(f"recip {name}: {len(values)} values, worst error {worst:.3f} LSB")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("block", choices=("cordic", "recip"))
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    if args.block == "cordic":
        write_cordic(args.out, args.seed)
    else:
        write_recip(args.out, args.seed)


if __name__ == "__main__":
    main()
