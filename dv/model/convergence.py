#!/usr/bin/env python3
# =============================================================================
# convergence.py : chain BER and pilot MSE by superframe after lock
# =============================================================================
"""Convergence curve of the chain model against the genie reference."""

import argparse
import concurrent.futures
import json
import pathlib
import sys
import time

import numpy as np

import gen_top
import measure_accuracy
from ormoc import chain
from ormoc import frame
from ormoc import tap

# =============================================================================
# Constants
# =============================================================================

LOCK_AT     = 2.0       # superframe position of the first emitted superframe
TAIL        = 0.3       # superframes past the last one reported
SUPERFRAMES = 16
SETTLE_TOL  = 0.15      # relative pilot MSE band of steady state
STEADY_LAST = 8         # superframes averaged for the steady state
ABOVE_DB    = 6.0

# Es/N0 of each acceleration at which the genie reference crosses BER 2e-2,
# from the reference column of make accuracy (the default run at 0.1 dB).
GENIE_DB = {0.85: 15.6, 0.9: 14.1}

# MSE of the pilot report, 10 fraction bits, summed over I and Q
MSE_ONE = 1024.0


# =============================================================================
# Register overrides
# =============================================================================

def parse_value(name, text):
    """Register value from the command line, tuples as comma lists."""
    reset = chain.RESET_CFG[name]
    parts = [int(part, 0) for part in text.split(",")]
    if not isinstance(reset, tuple):
        if len(parts) != 1:
            raise ValueError(f"{name} takes one value")
        return parts[0]
    if isinstance(reset[0], tuple):
        # one triple for every dimension, or all four in a row
        if len(parts) == len(reset[0]):
            return (tuple(parts),) * len(reset)
        if len(parts) == len(reset) * len(reset[0]):
            width = len(reset[0])
            return tuple(tuple(parts[k:k + width]) for k in range(0, len(parts), width))
        raise ValueError(f"{name} takes {len(reset[0])} or {len(reset) * len(reset[0])} values")
    if len(parts) == 1 and len(reset) > 1 and name == "tgt_nvar":
        return tuple(parts) * len(reset)
    if len(parts) != len(reset):
        raise ValueError(f"{name} takes {len(reset)} values")
    return tuple(parts)


def overrides(items):
    changes = {}
    for item in items:
        name, _, text = item.partition("=")
        if name not in chain.RESET_CFG or not text:
            raise ValueError(f"--set {item}: not a register field or no value")
        changes[name] = parse_value(name, text)
    return changes


# =============================================================================
# One curve
# =============================================================================

def report_superframes(model):
    """Superframe number and pilot MSE of every orm_cpr segment report."""
    units = [unit for unit in model.cpr_out.units if not unit.pre]
    rows = []
    for unit, report in zip(units, model.cpr_out.reports):
        where = model.line_units[unit.lines[0]]
        if where is None:
            continue
        stream, beat = where
        rows.append((int(model.b_superframe[stream][beat]), int(report[5]), int(report[2])))
    return rows


def curve(tau, es_n0_db, changes, reduced, superframes, seed):
    started = time.time()
    case = gen_top.Case("clean", reduced)
    case.channel.update(tau=tau, es_n0_db=es_n0_db)
    case.cfg = gen_top.with_changes(case.cfg, **changes)
    case.superframes = LOCK_AT + superframes + TAIL
    beats, truth = gen_top.make_beats(case, seed)
    result = gen_top.run_model(case, beats, [])
    if not result.packets:
        raise RuntimeError(f"tau {tau:g}, {es_n0_db:g} dB: the model emits no packet")
    model = result.model
    reference = measure_accuracy.reference_llrs(case, beats, truth)
    start_of = measure_accuracy.data_start(truth)
    first = result.packets[0].superframe

    rows = {}
    for packet in result.packets:
        number = packet.superframe - first + 1
        if number > superframes:
            continue
        m = start_of[(packet.first_input, packet.seg)]
        sent = truth.bits[m:m + frame.DATA_SYM]
        llrs = measure_accuracy.packet_llrs([beat[0] for beat in packet.beats], case.spc)
        row = rows.setdefault(number, {"segments": 0, "valid": 0, "bits": 0, "chain": 0,
                                       "genie": 0, "mse": [], "valid_mse": []})
        row["segments"] += 1
        row["valid"] += int(packet.good)
        row["bits"] += sent.size
        row["chain"] += int(np.count_nonzero((llrs < 0) != sent))
        row["genie"] += int(np.count_nonzero((reference[m:m + frame.DATA_SYM] < 0) != sent))
    for number, mse, good in report_superframes(model):
        row = rows.get(number - first + 1)
        if row is not None:
            row["mse"].append(mse / MSE_ONE / 2.0)
            if good:
                row["valid_mse"].append(mse / MSE_ONE / 2.0)

    # target in force for the last segment detected
    last = [unit for unit in model.cpr_out.units if not unit.pre][-1]
    table = []
    for number in sorted(rows):
        row = rows[number]
        table.append({"superframe": number, "segments": row["segments"], "valid": row["valid"],
                      "bits": row["bits"], "chain_ber": row["chain"] / row["bits"],
                      "genie_ber": row["genie"] / row["bits"],
                      "pilot_mse": float(np.mean(row["mse"])) if row["mse"] else None})
    return {"tau": tau, "es_n0": es_n0_db, "seed": seed, "reduced": reduced,
            "changes": {k: v for k, v in changes.items()}, "rows": table,
            "target": [list(map(int, h)) for h in last.targets.h],
            "retrains": sum(1 for u in model.tap_out.updates if u.outcome == tap.OUT_RETRAIN),
            "seconds": time.time() - started}


def steady(rows):
    """Steady-state pilot MSE and BERs, and the first superframe after which
    every later superframe's pilot MSE stays within the band around it."""
    mse = np.array([np.nan if r["pilot_mse"] is None else r["pilot_mse"] for r in rows])
    tail = rows[-STEADY_LAST:]
    level = float(np.nanmean(mse[-STEADY_LAST:]))
    bits = sum(r["bits"] for r in tail)
    chain_ber = sum(r["chain_ber"] * r["bits"] for r in tail) / bits
    genie_ber = sum(r["genie_ber"] * r["bits"] for r in tail) / bits
    inside = np.abs(mse - level) <= SETTLE_TOL * level
    settled = None
    for k in range(len(rows)):
        if inside[k:].all():
            settled = rows[k]["superframe"] - 1
            break
    return level, chain_ber, genie_ber, settled


def print_curve(result, out=sys.stdout):
    rows = result["rows"]
    print(f"tau {result['tau']:g}, Es/N0 {result['es_n0']:.1f} dB, "
          f"{'reduced' if result['reduced'] else 'full-size'} build, seed {result['seed']}, "
          f"{result['seconds']:.0f} s", file=out)
    print(f"{'SF':>3} {'valid':>6} {'chain BER':>10} {'genie BER':>10} {'pilot MSE':>10}",
          file=out)
    for row in rows:
        mse = "none" if row["pilot_mse"] is None else f"{row['pilot_mse']:.4f}"
        print(f"{row['superframe']:>3} {row['valid']:>3}/{row['segments']:<3}"
              f"{row['chain_ber']:>10.4g} {row['genie_ber']:>10.4g} {mse:>10}", file=out)
    level, chain_ber, genie_ber, settled = steady(rows)
    print(f"last {min(STEADY_LAST, len(rows))} superframes: chain BER {chain_ber:.4g}, genie BER "
          f"{genie_ber:.4g}, pilot MSE {level:.4f}; pilot MSE within "
          f"{SETTLE_TOL:.0%} from {settled} superframes after lock; target at the end "
          f"{result['target'][0]}; retrains {result['retrains']}", file=out)


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tau", type=float, nargs="+", choices=sorted(GENIE_DB),
                        default=sorted(GENIE_DB))
    parser.add_argument("--es-n0", type=float, nargs="+",
                        help="Es/N0 points in dB instead of the genie's crossing and 6 dB above")
    parser.add_argument("--superframes", type=int, default=SUPERFRAMES)
    parser.add_argument("--set", action="append", default=[], metavar="FIELD=VALUE",
                        help="register field other than its reset value, tuples as 1,2,3")
    parser.add_argument("--full", action="store_true", help="full-size build")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--out", help="folder for curves.json and curves.txt")
    args = parser.parse_args()
    try:
        changes = overrides(args.set)
    except ValueError as error:
        parser.error(str(error))

    # the lowest points of both accelerations first
    offsets = args.es_n0 or (0.0, ABOVE_DB)
    points = [(tau, es if args.es_n0 else GENIE_DB[tau] + es) for es in offsets
              for tau in args.tau]
    print(f"convergence: {len(points)} curves, {args.superframes} superframes after lock, "
          f"registers at reset" + (f" but {', '.join(args.set)}" if args.set else ""),
          flush=True)
    results = []
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(curve, tau, es, changes, not args.full, args.superframes, args.seed)
                for tau, es in points]
        for job in concurrent.futures.as_completed(jobs):
            results.append(job.result())
            print_curve(results[-1])
            print(flush=True)
    results.sort(key=lambda r: (r["tau"], r["es_n0"]))

    print("summary (last superframes):")
    print(f"{'tau':>5} {'Es/N0':>6} {'chain BER':>10} {'genie BER':>10} {'pilot MSE':>10} "
          f"{'settled':>8}")
    for result in results:
        level, chain_ber, genie_ber, settled = steady(result["rows"])
        print(f"{result['tau']:>5g} {result['es_n0']:>6.1f} {chain_ber:>10.4g} "
              f"{genie_ber:>10.4g} {level:>10.4f} {str(settled):>8}")
    if args.out:
        out = pathlib.Path(args.out)
        out.mkdir(parents=True, exist_ok=True)
        (out / "curves.json").write_text(json.dumps(results, indent=1))
        with open(out / "curves.txt", "w") as handle:
            for result in results:
                print_curve(result, handle)
                print(file=handle)
    short = [r for r in results if len(r["rows"]) < args.superframes]
    for result in short:
        print(f"tau {result['tau']:g}, {result['es_n0']:g} dB: only {len(result['rows'])} "
              f"superframes emitted")
    return 1 if short else 0


if __name__ == "__main__":
    sys.exit(main())
