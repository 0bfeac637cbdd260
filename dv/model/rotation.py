#!/usr/bin/env python3
# =============================================================================
# rotation.py : polarization rotation speed that the taps track
# =============================================================================
"""Sweep of the polarization rotation speed on the orm_tap model at the reset values."""

import argparse
import concurrent.futures
import json
import pathlib
import sys
import time

import gen_tap
from ormoc import cfo
from ormoc import chain
from ormoc import tap

# =============================================================================
# Constants
# =============================================================================

# The stream is that of the first tap_track stream. The drift starts at the
# acquired swap and turns the retardance at a third of the angle's rate. At
# 7.5e4 and 1e5 rad/s the pilot MSE starts to climb only after one to three
# superframes of tracking, so a run of four superframes is too short to tell.
RATES        = (0.0, 2.5e4, 5e4, 7.5e4, 1e5, 1.5e5, 2e5, 3e5)   # rad/s
SIZES        = ("reduced", "full")
SPC          = {"reduced": 2, "full": 8}
SUPERFRAMES  = 8
END_SEGMENTS = 40
OFFSET_HZ    = 60e6
STREAM_SEED  = 41


# =============================================================================
# Reset values
# =============================================================================

def reset_cfg():
    """Every field of the tap model from the register reset values."""
    return chain.tap_cfg(chain.reset_cfg())


def run_point(size, rate, superframes, seed):
    """Outcome of one stream at one drift rate."""
    g = cfo.Geometry(SPC[size])
    cfg = reset_cfg()
    swap = gen_tap.last_slot(g, cfg["acq_max_pass"])
    # The channel draws its noise and rotation from the stream's own seed.
    spec = gen_tap.StreamSpec(OFFSET_HZ, superframes, END_SEGMENTS, [cfg] * superframes,
                              STREAM_SEED + 100 * (seed - 1), drift=rate, drift_from=swap)

    # build_tracking takes its streams from case_specs, so this process's copy
    # is pointed at the sweep's own stream.
    gen_tap.case_specs = lambda name, geometry: [spec]
    started = time.time()
    point = {"size": size, "rate": rate, "seed": seed}
    try:
        _, result, *_ = gen_tap.build_tracking("track", g, seed, False)
    except Exception as error:          # noqa: BLE001, a point without result fails
        point.update(outcome="error", reason=f"{type(error).__name__}: {error}",
                     seconds=round(time.time() - started, 1))
        return point

    threshold = cfg["div_mse_thr"]
    updates = [u for u in result.updates if u.outcome == tap.OUT_UPDATE]
    first = min((u.clock for u in updates), default=None)
    tracked = [r.mse for r in result.reports
               if r.good and first is not None and r.clock >= first]
    last = tracked[-cfo.SEG_PER_SF:]
    above = sum(1 for mse in tracked if mse > threshold)
    first_above = next((n for n, mse in enumerate(tracked) if mse > threshold), None)

    reasons = []
    if not result.events or result.events[0] != "done":
        reasons.append(f"no acquisition (events {result.events})")
    if "diverge" in result.events:
        reasons.append("divergence")
    if "fail" in result.events:
        reasons.append("failed acquisition check")
    if result.retrain_starts:
        reasons.append(f"{len(result.retrain_starts)} retrains")
    if not tracked:
        reasons.append("no tracked report")
    elif above:
        reasons.append(f"{above} pilot MSEs above {threshold}")
    point.update(outcome="lost" if reasons else "held", reason=", ".join(reasons),
                 events=result.events, updates=len(updates), reports=len(tracked),
                 mse_max=max(tracked, default=None), above=above,
                 first_above=None if first_above is None else first_above / cfo.SEG_PER_SF,
                 mse_last_mean=round(sum(last) / len(last), 1) if last else None,
                 seconds=round(time.time() - started, 1), trace=tracked)
    return point


# =============================================================================
# Summary and pass criterion
# =============================================================================

def judge(points, sizes):
    """Largest rate held and smallest lost per build, and the errors that fail
    the sweep.  The requirements give no rotation speed, so no speed is
    judged.  The sweep fails when a point gives no result, when a static
    rotation is lost (the operating point tracks any fixed rotation), when a
    held rate lies above a lost one, or when no swept rate is lost, so that
    the bound is not bracketed."""
    summary = {}
    errors = []
    for size in sizes:
        mine = sorted((p for p in points if p["size"] == size), key=lambda p: p["rate"])
        broken = [p for p in mine if p["outcome"] == "error"]
        held = [p["rate"] for p in mine if p["outcome"] == "held"]
        lost = [p["rate"] for p in mine if p["outcome"] == "lost"]
        largest = max(held, default=None)
        smallest = min(lost, default=None)
        summary[size] = {"held": largest, "lost": smallest}
        for p in broken:
            errors.append(f"{size} at {p['rate']:.3g} rad/s gave no result: {p['reason']}")
        static = [p for p in mine if p["rate"] == 0.0]
        if not static:
            errors.append(f"{size}: the sweep has no static rotation")
        elif static[0]["outcome"] != "held":
            errors.append(f"{size}: a static rotation is lost ({static[0]['reason']})")
        if smallest is None:
            errors.append(f"{size}: no swept rate is lost, the bound lies above the sweep")
        elif largest is not None and largest > smallest:
            errors.append(f"{size}: {largest:.3g} rad/s holds above the lost "
                          f"{smallest:.3g} rad/s")
    return summary, errors


def rate_text(rate):
    return "none" if rate is None else f"{rate:.3g}"


def report(points, summary, errors, args):
    lines = [f"Reset values, {args.superframes} superframes, offset {OFFSET_HZ / 1e6:.0f} MHz, "
             f"Es/N0 {gen_tap.gen_cfo.ES_N0_DB:.1f} dB, seed {args.seed}",
             "",
             f"{'Build':<8} {'Rate (rad/s)':>12} {'Outcome':<8} {'MSE max':>8} "
             f"{'MSE last SF':>11} {'First above':>11} {'Time (s)':>8}  Reason"]
    for p in sorted(points, key=lambda p: (SIZES.index(p["size"]), p["rate"])):
        first = p.get("first_above")
        lines.append(f"{p['size']:<8} {p['rate']:>12.3g} {p['outcome']:<8} "
                     f"{str(p.get('mse_max')):>8} {str(p.get('mse_last_mean')):>11} "
                     f"{'-' if first is None else f'{first:.2f}':>11} "
                     f"{p['seconds']:>8.1f}  {p['reason']}")
    lines.append("")
    lines.append(f"{'Build':<8} {'Largest held':>12} {'Smallest lost':>13}")
    for size, item in summary.items():
        lines.append(f"{size:<8} {rate_text(item['held']):>12} {rate_text(item['lost']):>13}")
    lines.append("")
    lines += [f"rotation: {message}" for message in errors]
    lines.append("rotation: FAIL" if errors else "rotation: PASS")
    return "\n".join(lines) + "\n"


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--rates", type=float, nargs="+", default=list(RATES))
    parser.add_argument("--sizes", nargs="+", choices=SIZES, default=list(SIZES))
    parser.add_argument("--superframes", type=int, default=SUPERFRAMES)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    args.out.mkdir(parents=True, exist_ok=True)
    work = [(size, rate) for size in args.sizes for rate in sorted(set(args.rates))]
    points = []
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_point, size, rate, args.superframes, args.seed)
                   for size, rate in work]
        for future in concurrent.futures.as_completed(futures):
            point = future.result()
            points.append(point)
            print(f"rotation: {point['size']} {point['rate']:.3g} rad/s {point['outcome']} "
                  f"{point['reason']} ({point['seconds']} s)", flush=True)

    summary, errors = judge(points, args.sizes)
    text = report(points, summary, errors, args)
    (args.out / "points.json").write_text(json.dumps(points, indent=1) + "\n")
    (args.out / "rotation.txt").write_text(text)
    print(text, end="")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
