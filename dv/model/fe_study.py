#!/usr/bin/env python3
# =============================================================================
# fe_study.py : front-end loss study, floating point
# =============================================================================
"""Equalizer tracking and boundary-phase settings of the front end.

Every front end is judged against the genie references of the accuracy
measurement on the same bits.
"""

import argparse
import concurrent.futures
import json
import math
import pathlib
import sys

import numpy as np

import fe_study_model as model
import measure_accuracy
from ormoc import detect_float
from ormoc import frame

# =============================================================================
# Constants
# =============================================================================

SEED           = 1
SUPERFRAMES    = 6.2       # from the first preamble
COUNT_FROM     = 4         # superframes after the first preamble, two after lock
COUNT_TO       = 6
SWEEP          = {0.85: (15.0, 16.0, 17.0, 18.0, 19.0, 20.0),
                  0.9:  (13.0, 14.0, 15.0, 16.0, 17.0)}
REFERENCE_ONLY = {0.85: 15.0, 0.9: 13.0}   # every front end lies above 2e-2 there
DESIGN_DB      = {0.85: 16.0, 0.9: 15.0}   # nearest sweep point to the pilot-only crossing
LATE_DB        = {0.85: 17.0, 0.9: 15.0}   # point of the late count
LATE_SF        = 12.2
LATE_FROM      = 10
TARGET_BER     = 2e-2

WIENER_VAR  = 2 * np.pi * model.LINEWIDTH * frame.SEG_SYM / model.SYMBOL_RATE
SYMBOL_POW  = 10.0      # mean energy of a 16QAM symbol in levels
WEIGHT_MAX  = 255
PRODUCTS    = 2 * 2 * model.FIR_TAPS    # complex products of one position
SEG_CLOCKS  = 12        # clocks of a segment at full size

# Settings chosen from this study for the register reset values
CHOICE = {"positions": (4, 12, 21, 29, 38, 46, 55, 63, 71, 80, 88), "mu_dd_log2": 10,
          "mid_weight": 5, "span": 2, "weights": (255, 41, 8, 0, 0)}

# Data steps tried for each number of positions
DD_STEPS = {4: (9, 10), 8: (9, 10), 11: (9, 10, 11), 24: (10, 11)}
NEAR_PILOTS = (0, 1, 2, 3, 4, 5, 87, 88, 89, 90, 91)


# =============================================================================
# Weights
# =============================================================================

def wiener_weights(span, ratio):
    """Smoothing weights of offsets 0 to 4 for a raw-phase error variance of
    ratio times the Wiener variance of a segment, largest set to 255. The
    weights minimize the boundary error under the constraint that they sum
    to one, as the normalized mean of the hardware does."""
    offsets = np.arange(-span, span + 1)
    walk = np.array([[min(abs(i), abs(j)) if i * j > 0 else 0 for j in offsets]
                     for i in offsets], dtype=np.float64)
    solved = np.linalg.solve(walk + ratio * np.eye(len(offsets)), np.ones(len(offsets)))
    half = solved[span:] / solved[span:].max()
    weights = [int(v) for v in np.rint(half * WEIGHT_MAX)]
    return tuple(weights + [0] * (model.SPAN_MAX + 1 - len(weights)))


def matched_mid(noise, tau):
    """Middle-pilot weight that matches its unknown part, one data symbol
    times the smallest target tap, to the noise of the last pilot."""
    smallest = measure_accuracy.TARGETS[tau][2] / 128.0
    return int(round(model.MID_ONE * noise / (noise + SYMBOL_POW * smallest ** 2)))


def design(tau, seed):
    """Raw-phase spread and equalizer noise at the design point."""
    point = model.make_point(tau, DESIGN_DB[tau], seed, SUPERFRAMES, COUNT_FROM, COUNT_TO)
    plain, noise = model.raw_phase_spread(point, 0)
    mid = matched_mid(noise, tau)
    with_mid, _ = model.raw_phase_spread(point, mid)
    chosen, _ = model.raw_phase_spread(point, CHOICE["mid_weight"])
    return {"tau": tau, "noise": noise, "spread": plain, "mid": mid, "spread_mid": with_mid,
            "spread_choice": chosen}


# =============================================================================
# Front ends
# =============================================================================

def spread(count):
    """Data positions of a count, the chosen set for its own count."""
    if count == len(CHOICE["positions"]):
        return CHOICE["positions"]
    return model.spread_positions(count)


def fronts(found):
    """Every front end of the study by name, in report order."""
    ratio = float(np.mean([row["spread_choice"] for row in found])) / WIENER_VAR
    mid = CHOICE["mid_weight"]
    chosen_phase = {key: CHOICE[key] for key in ("mid_weight", "span", "weights")}
    dd = {"positions": CHOICE["positions"], "mu_dd_log2": CHOICE["mu_dd_log2"]}
    table = {
        # loss split of the release front end
        "release": model.Front(),
        "release, genie equalizer": model.Front(equalizer="genie"),
        "release, true phase": model.Front(phase="true"),
        # boundary phase, genie equalizer
        "phase: middle 0, span 0": model.Front(equalizer="genie"),
    }
    for weight in sorted({3, mid, 8}):
        table[f"phase: middle {weight}, span 0"] = model.Front(equalizer="genie",
                                                               mid_weight=weight)
    table[f"phase: middle {mid}, span 2 flat"] = model.Front(equalizer="genie", mid_weight=mid,
                                                            span=2, weights=(16,) * 5)
    for span in range(1, model.SPAN_MAX + 1):
        weights = wiener_weights(span, ratio)
        table[f"phase: middle {mid}, span {span} {'/'.join(map(str, weights[:span + 1]))}"] = \
            model.Front(equalizer="genie", mid_weight=mid, span=span, weights=weights)
    for weight in (0, 3, 8):
        table[f"phase: middle {weight}, chosen span and weights"] = model.Front(
            equalizer="genie", mid_weight=weight, span=CHOICE["span"],
            weights=CHOICE["weights"])
    table["phase: chosen"] = model.Front(equalizer="genie", **chosen_phase)

    # decision-directed tracking with the chosen phase
    table["tracking: pilot only"] = model.Front(**chosen_phase)
    for count, steps in DD_STEPS.items():
        for step in steps:
            table[f"tracking: M {count}, mu_dd_log2 {step}"] = model.Front(
                positions=spread(count), mu_dd_log2=step, **chosen_phase)
    for delay in (22, model.D_DD_REDUCED):
        table[f"tracking: chosen, D_DD {delay}"] = model.Front(dd_delay=delay, **dd,
                                                              **chosen_phase)
    table["tracking: M 11 near the pilots, mu_dd_log2 10"] = model.Front(
        positions=NEAR_PILOTS, mu_dd_log2=10, **chosen_phase)
    for count, step in ((4, 9), (24, 11)):
        table[f"tracking: M {count}, mu_dd_log2 {step}, true phase"] = model.Front(
            phase="true", positions=spread(count), mu_dd_log2=step)

    # loop interaction of the chosen front end
    table["joint: taps tracked with true phase, chosen phase"] = model.Front(
        trained="true", **dd, **chosen_phase)
    table["joint: tracked, noiseless pilot phase"] = model.Front(phase="pilot-true", **dd)
    table["joint: genie equalizer, noiseless pilot phase"] = model.Front(
        equalizer="genie", phase="pilot-true")
    for kind in ("set", "row", "signal"):
        table[f"joint: phase-neutral update, {kind}"] = model.Front(neutral=kind, **dd,
                                                                    **chosen_phase)
    for kind in ("taps", "signal"):
        table[f"joint: swap rotation compensated, {kind}"] = model.Front(compensate=kind, **dd,
                                                                         **chosen_phase)
    for pilot, data in ((model.TRK_D, model.D_DD_FULL), (9, model.D_DD_REDUCED)):
        table[f"joint: pilot terms at {pilot}, data at {data}"] = model.Front(
            pilot_delay=pilot, dd_delay=data, **dd, **chosen_phase)
    table[f"joint: pilot terms at {model.TRK_D}, phase-neutral, set"] = model.Front(
        pilot_delay=model.TRK_D, neutral="set", **dd, **chosen_phase)
    table[f"joint: pilot terms at {model.TRK_D}, true phase"] = model.Front(
        pilot_delay=model.TRK_D, phase="true", **dd)
    table["joint: tracked from the genie taps"] = model.Front(start="genie", **dd, **chosen_phase)
    table["joint: tracked from the genie taps, true phase"] = model.Front(
        start="genie", phase="true", **dd)
    table["joint: data step boost 2, 256 updates"] = model.Front(dd_boost=(256, 2), **dd,
                                                                **chosen_phase)
    table["joint: data step boost 2, 256 updates, true phase"] = model.Front(
        dd_boost=(256, 2), phase="true", **dd)

    # loss split of the chosen front end
    table["chosen"] = model.Front(**dd, **chosen_phase)
    table["chosen, genie equalizer"] = table["phase: chosen"]
    table["chosen, true phase"] = model.Front(phase="true", **dd)
    return table, ratio


def late_fronts():
    """Front ends whose BER is counted again late in a longer run."""
    dd = {"positions": CHOICE["positions"], "mu_dd_log2": CHOICE["mu_dd_log2"]}
    return {"release, true phase": model.Front(phase="true"),
            "chosen, true phase": model.Front(phase="true", **dd),
            "tracking: M 4, mu_dd_log2 9, true phase": model.Front(
                phase="true", positions=spread(4), mu_dd_log2=9),
            "chosen": model.Front(mid_weight=CHOICE["mid_weight"], span=CHOICE["span"],
                                  weights=CHOICE["weights"], **dd)}


def run_point(tau, es_n0_db, seed, table, superframes=SUPERFRAMES, count_from=COUNT_FROM):
    """Errors of every front end at one Es/N0 point, on one channel."""
    point = model.make_point(tau, es_n0_db, seed, superframes, count_from,
                             count_from + COUNT_TO - COUNT_FROM)
    result = {"tau": tau, "es_n0": es_n0_db, "bits": point.bit_count,
              "reference": point.reference_errors, "pilot only": point.pilot_errors,
              "mse": {}}
    done = {}
    for name, front in table.items():
        if front not in done:
            done[front] = model.run(point, front)
        result[name], result["mse"][name] = done[front]
    result["from"] = count_from
    return result


# =============================================================================
# Report
# =============================================================================

def crossing(points, key):
    points = [p for p in points if key in p]
    try:
        return detect_float.snr_at_ber([p["es_n0"] for p in points],
                                       [p[key] / p["bits"] for p in points], TARGET_BER)
    except ValueError:
        return None


def show(value, width=7):
    return f"{'none':>{width}}" if value is None else f"{value:>{width}.2f}"


def report(results, found, ratio, names, taus, late):
    lines = []
    status = 0
    bits = sorted({r["bits"] for r in results})
    lines.append(f"Front-end study, floating point, seed {SEED}: bits of superframes {COUNT_FROM} "
                 f"to {COUNT_TO - 1} after the first preamble, {', '.join(map(str, bits))} "
                 f"bits a point, BER {TARGET_BER:g}")
    lines.append("")
    lines.append(f"Wiener variance {WIENER_VAR:.5f} rad^2 a segment "
                 f"({model.LINEWIDTH / 1e3:g} kHz, {model.SYMBOL_RATE / 1e9:g} GBd)")
    for row in found:
        lines.append(f"tau {row['tau']:g} at {DESIGN_DB[row['tau']]:g} dB: equalizer error "
                     f"{row['noise']:.4f} a complex symbol, raw phase error {row['spread']:.5f} "
                     f"rad^2, matched middle weight {row['mid']} ({row['spread_mid']:.5f} "
                     f"rad^2), chosen weight {CHOICE['mid_weight']} "
                     f"({row['spread_choice']:.5f} rad^2)")
    lines.append(f"ratio of raw phase error to Wiener variance, chosen middle weight: "
                 f"{ratio:.3f}")
    lines.append("")

    crossings = {}
    for tau in taus:
        mine = sorted((r for r in results if r["tau"] == tau), key=lambda r: r["es_n0"])
        crossings[tau] = {name: crossing(mine, name)
                          for name in ["reference", "pilot only"] + names}
    header = f"{'front end':<52}" + "".join(f" {'tau ' + format(t, 'g'):>7} {'loss':>6}"
                                          for t in taus)
    lines.append("Crossings in dB, loss against the pilot-only receiver in dB")
    lines.append(header)
    for name in ["reference", "pilot only"] + names:
        text = f"{name:<52}"
        for tau in taus:
            value = crossings[tau][name]
            pilot = crossings[tau]["pilot only"]
            loss = None if value is None or pilot is None else value - pilot
            text += f" {show(value)} {show(loss, 6)}"
        lines.append(text)
    lines.append("")

    lines.append("BER by Es/N0")
    for tau in taus:
        mine = sorted((r for r in results if r["tau"] == tau), key=lambda r: r["es_n0"])
        lines.append(f"tau {tau:g}: " + ", ".join(f"{r['es_n0']:g} dB" for r in mine))
        for name in ["reference", "pilot only"] + names:
            lines.append(f"  {name:<50}" + " ".join(
                f"{r[name] / r['bits']:>8.4g}" if name in r else f"{'':>8}" for r in mine))
    lines.append("")

    for tau in taus:
        found_tau = crossings[tau]
        for name in ("reference", "pilot only", "release", "release, genie equalizer",
                     "release, true phase", "chosen", "chosen, genie equalizer",
                     "chosen, true phase"):
            if found_tau[name] is None:
                lines.append(f"tau {tau:g}: the {name} crossing is not bracketed")
                status = 1
        reference = found_tau["reference"]
        pilot = found_tau["pilot only"]
        for front in ("release", "chosen"):
            total = found_tau[front]
            genie = found_tau[f"{front}, genie equalizer"]
            true = found_tau[f"{front}, true phase"]
            if None in (total, genie, true, pilot, reference):
                continue
            lines.append(f"tau {tau:g}: {front} front end against the reference "
                         f"{total - reference:.2f} dB: equalizer alone (true phase) "
                         f"{true - reference:.2f} dB, phase alone (genie equalizer) "
                         f"{genie - reference:.2f} dB, of which the pilot-only floor "
                         f"{pilot - reference:.2f} dB; against pilot only "
                         f"{total - pilot:.2f} dB")
    lines.append("")
    lines.append("Late count: BER of the same front ends counted from superframe "
                 f"{COUNT_FROM} and from superframe {LATE_FROM} of a {LATE_SF:g}-superframe run")
    for row in late:
        tau = row["tau"]
        early = next(r for r in results if r["tau"] == tau and r["es_n0"] == row["es_n0"])
        lines.append(f"tau {tau:g} at {row['es_n0']:g} dB: {'':<38} {'from ' + str(COUNT_FROM):>9} "
                     f"{'from ' + str(LATE_FROM):>9}  MSE early, late")
        for name in ["reference", "pilot only"] + [n for n in late_fronts()]:
            mse = (f"  {early['mse'][name]:.4f}, {row['mse'][name]:.4f}"
                   if name in row["mse"] else "")
            lines.append(f"  {name:<52} {early[name] / early['bits']:>9.4g} "
                         f"{row[name] / row['bits']:>9.4g}{mse}")
    lines.append("")
    count = len(CHOICE["positions"])
    multipliers = math.ceil((count + 1) * PRODUCTS / SEG_CLOCKS)
    lines.append(f"chosen: M {count} at {', '.join(map(str, CHOICE['positions']))}, "
                 f"mu_dd_log2 {CHOICE['mu_dd_log2']}, cpr_mid_weight {CHOICE['mid_weight']}, "
                 f"cpr_span {CHOICE['span']}, cpr_weight {CHOICE['weights']}; "
                 f"ceil(({count} + 1) x {PRODUCTS} / {SEG_CLOCKS}) = {multipliers} complex "
                 f"multipliers at full size")
    return "\n".join(lines), status


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--tau", type=float, nargs="+", choices=sorted(SWEEP),
                        default=sorted(SWEEP))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--out", required=True, help="folder of the report")
    args = parser.parse_args()

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        found = list(pool.map(design, args.tau, [SEED] * len(args.tau)))
        table, ratio = fronts(found)
        extra = late_fronts()
        late_jobs = [pool.submit(run_point, tau, LATE_DB[tau], SEED, extra, LATE_SF, LATE_FROM)
                     for tau in args.tau]
        jobs = [pool.submit(run_point, tau, es, SEED,
                            {} if es == REFERENCE_ONLY[tau] else table)
                for es_index in range(max(len(v) for v in SWEEP.values()))
                for tau in args.tau if es_index < len(SWEEP[tau])
                for es in [SWEEP[tau][es_index]]]
        results = []
        for job in concurrent.futures.as_completed(jobs):
            result = job.result()
            results.append(result)
            print(f"fe_study: tau {result['tau']:g}, {result['es_n0']:g} dB done", flush=True)
        late = [job.result() for job in late_jobs]

    (out / "points.json").write_text(json.dumps({"design": found, "points": results,
                                                 "late": late}))
    text, status = report(results, found, ratio, list(table), args.tau, late)
    print(text)
    (out / "fe_study.txt").write_text(text + "\n")
    return status


if __name__ == "__main__":
    sys.exit(main())
