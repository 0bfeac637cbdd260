#!/usr/bin/env python3
# =============================================================================
# dd_study.py : decision-directed carrier phase refinement, floating point
# =============================================================================
"""Gain of a decision-directed phase refinement ahead of the detector."""

import argparse
import concurrent.futures
import json
import pathlib
import sys

import numpy as np

import gen_top
import measure_accuracy
from ormoc import chain
from ormoc import detect_float
from ormoc import frame
from ormoc import meq

# =============================================================================
# Constants
# =============================================================================

SUPERFRAMES = 4.0
SWEEP       = {0.85: tuple(np.arange(14.0, 20.0)),
               0.9:  tuple(np.arange(12.0, 18.0))}
WINDOWS     = (9, 17, 33, 49, 97)   # symbols of the phase average
WINDOW      = 33
PASSES      = 1
HISTORY     = 2                     # symbols before a segment in the level rows


# =============================================================================
# Refinement
# =============================================================================

def decisions(llrs):
    """PAM4 levels of the hard decisions of (b0, b1) LLRs."""
    b0 = llrs[..., 0] < 0
    b1 = llrs[..., 1] < 0
    return np.where(b0, 1, -1) * np.where(b1, 1, 3)


def detect(observed, levels, taps, noise_var):
    """Max-log-MAP LLRs of every segment and dimension, shape (P, 4, 96, 2).

    observed   (P, 4, 96) detector input in level units
    levels     (P, 4, 98) levels sent, two symbols of history first; only the
               history and the pilots are read
    taps       (4, memory + 1) taps of each dimension
    noise_var  (4,) noise variance of each dimension
    """
    memory = taps.shape[1] - 1
    llrs = np.empty(observed.shape + (2,))
    for dim in range(chain.NUM_DIM):
        known = np.zeros(observed.shape[::2], dtype=np.int64)
        known[:, frame.DATA_SYM:] = levels[:, dim, HISTORY + frame.DATA_SYM:]
        history = levels[:, dim, HISTORY - 1 - np.arange(memory)]
        llrs[:, dim] = detect_float.max_log_map(observed[:, dim], taps[dim], noise_var[dim],
                                                start=history, known=known)
    return llrs


def phase_track(observed, tentative, levels, taps, window):
    """Carrier phase of every symbol from tentative decisions: the angle of
    the received symbol times the conjugate of the target output of the
    decisions, both polarizations summed, averaged over a centred window
    that stays inside the segment."""
    memory = taps.shape[1] - 1
    decided = np.concatenate([levels[:, :, :HISTORY], tentative], axis=2).astype(np.float64)
    decided[:, :, HISTORY + frame.DATA_SYM:] = levels[:, :, HISTORY + frame.DATA_SYM:]
    expected = sum(taps[:, k][None, :, None]
                   * decided[:, :, HISTORY - k:HISTORY - k + frame.SEG_SYM]
                   for k in range(memory + 1))
    received = observed[:, 0::2] + 1j * observed[:, 1::2]
    reference = expected[:, 0::2] + 1j * expected[:, 1::2]
    product = np.sum(received * np.conj(reference), axis=1)
    total = np.cumsum(np.pad(product, ((0, 0), (1, 0))), axis=1)
    centre = np.arange(frame.SEG_SYM)
    low = np.clip(centre - window // 2, 0, frame.SEG_SYM)
    high = np.clip(centre + window // 2 + 1, 0, frame.SEG_SYM)
    return np.angle(total[:, high] - total[:, low])


def rotate(observed, phase):
    """Detector input turned back by the given phase of every symbol."""
    turned = (observed[:, 0::2] + 1j * observed[:, 1::2]) * np.exp(-1j * phase)[:, None]
    result = np.empty_like(observed)
    result[:, 0::2] = turned.real
    result[:, 1::2] = turned.imag
    return result


def refine(observed, levels, taps, noise_var, window=WINDOW, passes=PASSES):
    """LLRs before and after the refinement, and the rotated input."""
    first = detect(observed, levels, taps, noise_var)
    current = observed
    llrs = first
    for _ in range(passes):
        phase = phase_track(current, decisions(llrs), levels, taps, window)
        current = rotate(current, phase)
        llrs = detect(current, levels, taps, noise_var)
    return first, llrs, current


def errors(llrs, bits):
    """Bit errors of the data symbols, LLRs (P, 4, 96, 2), bits (P, 93, 8)."""
    hard = (llrs[:, :, :frame.DATA_SYM] < 0).transpose(0, 2, 1, 3).reshape(bits.shape)
    return int(np.count_nonzero(hard != bits))


# =============================================================================
# Genie front end with pilot-only phase
# =============================================================================

def genie_segments(tau, es_n0_db, seed):
    """Segments of the pilot-only genie front end: equalized samples,
    levels, bits, taps and noise variance, and the true-phase reference's
    bit errors over the same bits."""
    case = measure_accuracy.point_case(tau, es_n0_db, True, SUPERFRAMES)
    beats, truth = gen_top.make_beats(case, seed)
    taps = np.array(measure_accuracy.TARGETS[tau]) / 128.0
    kind, _, index = frame.layout()
    position = truth.position
    starts = np.flatnonzero((kind[position] != frame.KIND_PREAMBLE) & (index[position] == 0))
    starts = starts[(starts >= HISTORY) & (starts + frame.SEG_SYM <= len(position))]
    window = starts[:, None] + np.arange(frame.SEG_SYM)
    history = starts[:, None] + np.arange(-HISTORY, frame.SEG_SYM)
    levels = np.stack([truth.levels(dim)[history] for dim in range(chain.NUM_DIM)], axis=1)
    bits = truth.bits[window[:, :frame.DATA_SYM]]

    rows = {}
    for name, phase in (("reference", None), ("pilot", measure_accuracy.pilot_phase(truth))):
        samples, symbols = measure_accuracy.genie_inputs(beats, truth, phase)
        equalized, noise_var = detect_float.genie_equalize(samples, symbols, taps,
                                                           meq.FIR_TAPS)
        parts = np.stack([equalized[0].real, equalized[0].imag,
                          equalized[1].real, equalized[1].imag])
        rows[name] = (parts[:, window].transpose(1, 0, 2), noise_var)
    return rows, levels, bits, np.tile(taps, (chain.NUM_DIM, 1))


def genie_point(tau, es_n0_db, seed, windows):
    rows, levels, bits, taps = genie_segments(tau, es_n0_db, seed)
    observed, noise_var = rows["reference"]
    reference = errors(detect(observed, levels, taps, noise_var), bits)
    observed, noise_var = rows["pilot"]
    result = {"tau": tau, "es_n0": es_n0_db, "bits": bits.size, "reference": reference}
    first = detect(observed, levels, taps, noise_var)
    result["pilot"] = errors(first, bits)
    for window in windows:
        phase = phase_track(observed, decisions(first), levels, taps, window)
        result[f"dd{window}"] = errors(detect(rotate(observed, phase), levels, taps, noise_var),
                                       bits)
    return result


# =============================================================================
# Chain detector input
# =============================================================================

def chain_point(folder, window):
    """Floating-point detector on the chain's own detector input of a saved
    accuracy point, before and after the refinement, over the bits of its
    accuracy column. Taps and noise variance are fitted again after the
    rotation."""
    point = json.loads((folder / "point.json").read_text())
    saved = np.load(folder / "detector_input.npz")
    # the bits of the accuracy column: the first valid packets after lock
    per_packet = saved["bits"][0].size
    keep = np.flatnonzero(saved["good"] == 1)[:-(-measure_accuracy.MIN_BITS // per_packet)]
    observed = saved["samples"][keep].astype(np.float64) / 64.0
    levels = saved["levels"][keep].astype(np.int64)
    bits = saved["bits"][keep]
    memory = 2 if chain.reset_cfg()["tgt_three_tap"] else 1

    def fitted(samples):
        taps = []
        noise_var = []
        for dim in range(chain.NUM_DIM):
            regressor = np.stack([levels[:, dim, HISTORY - k:HISTORY - k + frame.SEG_SYM].ravel()
                                  for k in range(memory + 1)], axis=1).astype(np.float64)
            wanted = samples[:, dim].ravel()
            h, *_ = np.linalg.lstsq(regressor, wanted, rcond=None)
            taps.append(h)
            noise_var.append(max(float(np.mean((wanted - regressor @ h) ** 2)), 1e-9))
        return np.array(taps), np.array(noise_var)

    taps, noise_var = fitted(observed)
    first, refined, rotated = refine(observed, levels, taps, noise_var, window)
    taps_after, noise_after = fitted(rotated)
    again = detect(rotated, levels, taps_after, noise_after)
    return {"tau": point["tau"], "es_n0": point["es_n0"], "bits": bits.size,
            "detector": errors(first, bits), "dd": errors(again, bits),
            "dd_same_taps": errors(refined, bits)}


# =============================================================================
# Report
# =============================================================================

def crossing(points, key):
    try:
        return detect_float.snr_at_ber([p["es_n0"] for p in points],
                                       [p[key] / p["bits"] for p in points])
    except ValueError:
        return None


def show(value):
    return "none" if value is None else f"{value:.2f} dB"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tau", type=float, nargs="+", choices=sorted(SWEEP),
                        default=sorted(SWEEP))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--window", type=int, nargs="+", default=list(WINDOWS),
                        help="symbols of the phase average")
    parser.add_argument("--points", help="folder of saved accuracy points (make "
                        "accuracy-terms) whose detector input is refined as well")
    parser.add_argument("--out", help="file for the report")
    args = parser.parse_args()

    lines = []
    status = 0
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(genie_point, tau, es, args.seed, args.window)
                for tau in args.tau for es in SWEEP[tau]]
        results = [job.result() for job in jobs]
        saved = []
        if args.points:
            folders = sorted(path.parent for path in
                             pathlib.Path(args.points).glob("tau*_es*/detector_input.npz"))
            saved = list(pool.map(chain_point, folders, [WINDOW] * len(folders)))

    keys = ["reference", "pilot"] + [f"dd{w}" for w in args.window]
    lines.append("Genie front end, BER by column (pilot: true phase at the pilot runs, "
                 "interpolated; ddW: pilot-only phase refined from tentative decisions, "
                 "average over W symbols)")
    lines.append(f"{'tau':>5} {'Es/N0':>6} " + " ".join(f"{k:>9}" for k in keys))
    for tau in args.tau:
        mine = [r for r in results if r["tau"] == tau]
        for r in mine:
            lines.append(f"{tau:>5g} {r['es_n0']:>6.1f} "
                         + " ".join(f"{r[k] / r['bits']:>9.4g}" for k in keys))
        found = {k: crossing(mine, k) for k in keys}
        reference, pilot = found["reference"], found["pilot"]
        lines.append(f"tau {tau:g}: crossings " + ", ".join(f"{k} {show(v)}"
                                                              for k, v in found.items()))
        if reference is None or pilot is None:
            lines.append(f"tau {tau:g}: the reference or pilot-only crossing is not bracketed")
            status = 1
            continue
        best = min((k for k in keys[2:] if found[k] is not None), key=lambda k: found[k],
                   default=None)
        if best is None:
            lines.append(f"tau {tau:g}: no refined crossing is bracketed")
            status = 1
            continue
        floor = pilot - reference
        gain = pilot - found[best]
        lines.append(f"tau {tau:g}: pilot-only floor {floor:.2f} dB; best refinement {best} "
                     f"gains {gain:.2f} dB, {gain / floor:.0%} of the floor, and leaves "
                     f"{found[best] - reference:.2f} dB")

    if saved:
        lines.append("")
        lines.append(f"Chain detector input, window {WINDOW} symbols, taps fitted before and "
                     "after the rotation")
        lines.append(f"{'tau':>5} {'Es/N0':>6} {'bits':>8} {'detector':>9} {'refined':>9} "
                     f"{'same taps':>9}")
        for tau in args.tau:
            mine = sorted((r for r in saved if r["tau"] == tau), key=lambda r: r["es_n0"])
            for r in mine:
                lines.append(f"{tau:>5g} {r['es_n0']:>6.1f} {r['bits']:>8} "
                             f"{r['detector'] / r['bits']:>9.4g} {r['dd'] / r['bits']:>9.4g} "
                             f"{r['dd_same_taps'] / r['bits']:>9.4g}")
            before, after = crossing(mine, "detector"), crossing(mine, "dd")
            text = f"tau {tau:g}: detector {show(before)}, refined {show(after)}"
            if before is not None and after is not None:
                text += f", gain {before - after:.2f} dB"
            lines.append(text)
    text = "\n".join(lines)
    print(text)
    if args.out:
        pathlib.Path(args.out).parent.mkdir(parents=True, exist_ok=True)
        pathlib.Path(args.out).write_text(text + "\n")
    return status


if __name__ == "__main__":
    sys.exit(main())
