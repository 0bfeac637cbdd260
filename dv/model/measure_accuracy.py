#!/usr/bin/env python3
# =============================================================================
# measure_accuracy.py : BER gap of the chain to floating-point max-log-MAP
# =============================================================================
"""Measures the hard-decision BER gap of the chain at BER 2e-2.

gen     writes the top-level testbench files of one Es/N0 point
run     sweeps Es/N0 at each acceleration, runs the simulator at the two
        points that bracket BER 2e-2 and prints the gap against the limit
target  prints the least-squares target of each acceleration
"""

import argparse
import concurrent.futures
import hashlib
import json
import os
import pathlib
import subprocess
import sys
import time

import numpy as np

import gen_top
from ormoc import chain
from ormoc import channel
from ormoc import detect_float
from ormoc import frame
from ormoc import meq

# =============================================================================
# Constants
# =============================================================================

TARGET_BER = 2e-2
GAP_LIMIT  = 0.3        # dB
MIN_BITS   = 400_000
LOCK_AT    = 2.0        # superframe position of the first emitted superframe
TAIL       = 0.3        # superframes of the run that the model's cut may leave out

# Least-squares targets of the two accelerations, 7 fraction bits, as the
# target subcommand prints them. Each is fitted at its design Es/N0, near the
# reference's crossing. The reset target (1, 0.5, 0.25) leaves the
# floating-point detector above 2e-2 at any Es/N0 at acceleration 0.85.
TARGETS   = {0.85: (128, 77, -35), 0.9: (128, 52, -47)}
DESIGN_DB = {0.85: 16.0,           0.9: 14.0}
FIT_TAPS  = 11          # equalizer taps of the fit, as orm_meq
FIT_SF    = 1.5         # superframes of the fit
FIT_SEED  = 1

# Registers of the accuracy points besides the target. The reset tracking
# step, leak, carrier smoothing span and fine-loop gains leave the chain far
# from its own best on this channel (BER 0.073 against 0.042 at 0.85, 17 dB).
POINT_CFG = {"mu_trk_log2": 10, "leak_log2": 15, "cpr_span": 0, "cfo_kp": 64, "cfo_ki": 128}

# Es/N0 sweep in dB. The points of an acceleration run from the lowest up
# and stop above the first point where both detectors are below 2e-2.
SWEEP = {0.85: tuple(np.arange(15.0, 24.0)),
         0.9:  tuple(np.arange(13.0, 22.0))}


# =============================================================================
# Least-squares target
# =============================================================================

def regressors(samples, count, taps):
    """T/2 regressor rows of both polarizations for every symbol, shape
    (count, 2 taps), centred as the reference equalizer centres them."""
    padded = np.pad(samples, ((0, 0), (taps, taps)))
    rows = 2 * np.arange(count) + taps // 2 + taps
    return np.concatenate([padded[pol][rows[:, None] - np.arange(taps)] for pol in range(2)],
                          axis=1)


def fit_target(samples, symbols, taps=FIT_TAPS, memory=2):
    """Monic target (1, h1, ...) and 2x2 equalizer that together minimize the
    mean square error of the equalized samples against the target output.
    Returns the real taps and the error variance per real dimension."""
    count = symbols.shape[1]
    regressor = regressors(samples, count, taps)
    width = regressor.shape[1]
    blocks = []
    wanted = []
    for pol in range(2):
        past = np.stack([np.pad(symbols[pol], (k, 0))[:count] for k in range(1, memory + 1)],
                        axis=1)
        for part in (np.real, np.imag):
            # real and imaginary weights of this output polarization
            if part is np.real:
                own = np.concatenate([regressor.real, -regressor.imag], axis=1)
            else:
                own = np.concatenate([regressor.imag, regressor.real], axis=1)
            weights = np.zeros((count, 4 * width))
            weights[:, 2 * width * pol:2 * width * (pol + 1)] = own
            blocks.append(np.concatenate([weights, -part(past)], axis=1))
            wanted.append(part(symbols[pol]))
    matrix = np.concatenate(blocks)
    target = np.concatenate(wanted)
    solution, *_ = np.linalg.lstsq(matrix, target, rcond=None)
    error = matrix @ solution - target
    return np.concatenate([[1.0], solution[-memory:]]), float(np.var(error))


def genie_inputs(beats, truth):
    """Samples turned back by the true carrier phase and the symbols sent."""
    derotate = np.exp(-1j * truth.sample_phase)
    samples = np.stack([channel.beat_samples(beats, name) / truth.gain * derotate
                        for name in channel.BEAT_FIELDS])
    return samples, np.stack([truth.x, truth.y])


def least_squares_target(tau, es_n0_db=None, seed=FIT_SEED):
    """Least-squares target of an acceleration in the TGT format, with the
    real taps and error variance of the fit."""
    es_n0_db = DESIGN_DB[tau] if es_n0_db is None else es_n0_db
    case = point_case(tau, es_n0_db, True, FIT_SF)
    beats, truth = gen_top.make_beats(case, seed)
    taps, noise_var = fit_target(*genie_inputs(beats, truth))
    return tuple(int(v) for v in np.rint(taps * 128)), taps, noise_var


# =============================================================================
# One point
# =============================================================================

def point_case(tau, es_n0_db, reduced, superframes):
    case = gen_top.Case("clean", reduced)
    case.channel.update(tau=tau, es_n0_db=es_n0_db)
    taps = TARGETS[tau]
    case.cfg = gen_top.with_changes(case.cfg, train_h=taps, tgt_h=(taps,) * chain.NUM_DIM,
                                    **POINT_CFG)
    case.superframes = superframes
    return case


def superframes_for(bits):
    segments = -(-bits // (frame.DATA_SYM * frame.BITS_PER_SYM))
    return LOCK_AT + segments / frame.SEG_PER_SF + TAIL


def packet_llrs(beats, spc):
    """LLRs of one packet's data symbols, shape (93, 8), from its TDATA."""
    per_beat = frame.BITS_PER_SYM * spc
    values = []
    for tdata in beats:
        fields = [(tdata >> (6 * k)) & 0x3F for k in range(per_beat)]
        values += [value - 64 if value >= 32 else value for value in fields]
    return np.array(values[:frame.DATA_SYM * frame.BITS_PER_SYM]).reshape(frame.DATA_SYM, -1)


def generate(out, tau, es_n0_db, reduced, superframes, seed):
    """Testbench files of one point; returns the model's result and the truth."""
    case = point_case(tau, es_n0_db, reduced, superframes)
    beats, truth = gen_top.make_beats(case, seed)
    apb, _ = gen_top.accesses(case)
    result = gen_top.run_model(case, beats, [])
    if not result.packets:
        raise RuntimeError("the model emits no packet")
    tready = {"seed": seed, "random": (0, 0), "hold": (0, 0)}
    gen_top.write_files(pathlib.Path(out), case, beats, apb, [result.packets, []],
                        len(result.packets), None, tready)
    gen_top.write_monitor(pathlib.Path(out), [result])
    return case, beats, truth, result


def data_start(truth):
    """Stream symbol of data symbol 0 by (input line, segment)."""
    starts = np.flatnonzero((truth.kind == frame.KIND_DATA) & (truth.index == 0))
    return {(int(truth.beat[m]), int(truth.segment[m])): m for m in starts}


def reference_llrs(case, beats, truth):
    """Floating-point max-log-MAP LLRs of every stream symbol, shape (N, 8).

    The received samples are those of the testbench, divided by the gain and
    turned back by the true carrier phase. A least-squares 2x2 equalizer of
    the chain's length, trained on every symbol sent, shapes them to the
    target, and each segment is detected alone from its known neighbours.
    """
    taps = np.array(TARGETS[case.channel["tau"]]) / 128.0
    samples, symbols = genie_inputs(beats, truth)
    equalized, noise_var = detect_float.genie_equalize(samples, symbols, taps, meq.FIR_TAPS)
    llrs = np.full((len(truth.x), frame.BITS_PER_SYM), np.nan)
    for dim in range(chain.NUM_DIM):
        part = equalized[dim // 2]
        observed = part.real if dim % 2 == 0 else part.imag
        index, values = detect_float.segment_detect(observed, truth.levels(dim), truth.position,
                                                    taps, noise_var[dim], exact=False)
        llrs[index, 2 * dim:2 * dim + 2] = values
    return llrs


def detector_llrs(case, samples, summary, truth):
    """Floating-point max-log-MAP LLRs of the chain's own detector input,
    shape (packets, 93, 8), with the true target taps.

    The noise variance of each dimension is the mean square error of the
    valid packets' data symbols against the true target output.
    """
    taps = np.array(TARGETS[case.channel["tau"]]) / 128.0
    count = len(summary)
    if count == 0:
        return np.zeros((0, frame.DATA_SYM, frame.BITS_PER_SYM))
    starts = np.array([m for _, _, m in summary])
    good = np.array([bool(g) for _, g, _ in summary])
    window = starts[:, None] + np.arange(frame.SEG_SYM)
    observed = np.asarray(samples, dtype=np.float64).transpose(1, 0, 2) / 64.0
    llrs = np.empty((count, frame.DATA_SYM, frame.BITS_PER_SYM))
    for dim in range(chain.NUM_DIM):
        levels = truth.levels(dim)
        expected = sum(taps[k] * levels[window - k] for k in range(len(taps)))
        error = (observed[dim] - expected)[good if good.any() else slice(None)]
        # a noiseless input still needs a finite metric scale
        noise_var = max(np.mean(error[:, :frame.DATA_SYM] ** 2), 1e-9)
        known = np.zeros(window.shape, dtype=np.int64)
        known[:, frame.DATA_SYM:] = levels[window[:, frame.DATA_SYM:]]
        history = levels[starts[:, None] - 1 - np.arange(len(taps) - 1)]
        values = detect_float.max_log_map(observed[dim], taps, noise_var, start=history,
                                          known=known)
        llrs[:, :, 2 * dim:2 * dim + 2] = values[:, :frame.DATA_SYM]
    return llrs


def count_errors(packets, llr_of, truth, limit):
    """Bit errors and bits over the valid packets, in order, up to limit bits.
    packets holds (segment, good, first data symbol) and llr_of gives the
    (93, 8) LLRs of a packet by its index."""
    errors = bits = 0
    for number, (_, good, m) in enumerate(packets):
        if not good or bits >= limit:
            continue
        sent = truth.bits[m:m + frame.DATA_SYM]
        errors += int(np.count_nonzero((llr_of(number) < 0) != sent))
        bits += sent.size
    return errors, bits


def model_digest():
    """Digest of the model's sources, so that a saved point of an older model
    is measured again."""
    here = pathlib.Path(__file__).resolve().parent
    digest = hashlib.sha256()
    for path in sorted([*here.glob("*.py"), *(here / "ormoc").glob("*.py")]):
        digest.update(path.read_bytes())
    return digest.hexdigest()[:16]


def model_point(tau, es_n0_db, reduced, superframes, seed, out):
    """Model and reference BER of one point, with its testbench files. A
    point already measured with the same settings and model is read back."""
    saved = pathlib.Path(out) / "point.json"
    settings = [tau, es_n0_db, reduced, superframes, seed, list(TARGETS[tau]), model_digest()]
    if saved.exists():
        point = json.loads(saved.read_text())
        if point.get("settings") == settings:
            return point
    started = time.time()
    case, beats, truth, result = generate(out, tau, es_n0_db, reduced, superframes, seed)
    packets = result.packets
    start_of = data_start(truth)
    summary = [(p.seg, p.good, start_of[(p.first_input, p.seg)]) for p in packets]
    reference = reference_llrs(case, beats, truth)
    detector = detector_llrs(case, result.model.packet_samples, summary, truth)
    chain_errors, bits = count_errors(
        summary, lambda n: packet_llrs([b[0] for b in packets[n].beats], case.spc), truth,
        MIN_BITS)
    reference_errors, _ = count_errors(
        summary, lambda n: reference[summary[n][2]:summary[n][2] + frame.DATA_SYM], truth,
        MIN_BITS)
    detector_errors, _ = count_errors(summary, lambda n: detector[n], truth, MIN_BITS)
    point = {"tau": tau, "es_n0": es_n0_db, "bits": bits, "model_errors": chain_errors,
             "reference_errors": reference_errors, "detector_errors": detector_errors,
             "seconds": time.time() - started, "out": str(out),
             "packets": [[int(v) for v in row] for row in summary], "settings": settings}
    saved.write_text(json.dumps(point))
    return point


# =============================================================================
# Simulation
# =============================================================================

def read_dump(path):
    """Packets of the output dump: (TUSER, [TDATA of each beat])."""
    packets = []
    beats = []
    with open(path) as handle:
        for line in handle:
            _, tdata, _, tlast, tuser = line.split()
            beats.append(int(tdata, 16))
            if int(tlast):
                packets.append((int(tuser, 16), beats))
                beats = []
    return packets


def simulate(point, command, settings):
    """Runs the testbench on a point's files and counts the errors of the
    LLRs that the RTL sent."""
    out = pathlib.Path(point["out"])
    environment = dict(os.environ, TEST_DIR=str(out))
    dump = out / "dump.txt"
    started = time.time()
    with open(out / "sim.log", "w") as log:
        status = subprocess.run(["bash", "-c", f"{command} +dump={dump}"], env=environment,
                                stdout=log, stderr=subprocess.STDOUT, check=False).returncode
    text = (out / "sim.log").read_text(errors="replace")
    passed = status == 0 and any(line.startswith("PASS ") for line in text.splitlines())
    point["sim_seconds"] = time.time() - started
    point["sim_pass"] = passed
    if not dump.exists():
        point["rtl_errors"] = None
        return point

    # the RTL's packets follow the model's, which give the symbols sent
    case = point_case(point["tau"], point["es_n0"], settings["reduced"],
                      settings["superframes"])
    _, truth = gen_top.make_beats(case, settings["seed"])
    packets = point["packets"]
    rtl = read_dump(dump)
    point["rtl_errors"] = None
    if len(rtl) < len(packets):
        return point
    for (seg, good, _), (tuser, _) in zip(packets, rtl):
        if (tuser >> 1) & 0x7F != seg or bool(tuser >> 8 & 1) == bool(good):
            return point
    errors, bits = count_errors(packets, lambda n: packet_llrs(rtl[n][1], case.spc), truth,
                                MIN_BITS)
    point["rtl_errors"] = errors
    point["rtl_bits"] = bits
    return point


# =============================================================================
# Sweep
# =============================================================================

def crossing(points, key):
    """Es/N0 at BER 2e-2 from the given error counts, or None."""
    es = [p["es_n0"] for p in points]
    ber = [p[key] / p["bits"] for p in points]
    try:
        return detect_float.snr_at_ber(es, ber, TARGET_BER)
    except ValueError:
        return None


def bracket(points, key):
    """The two neighbouring points whose BER lies on either side of 2e-2."""
    ordered = sorted(points, key=lambda p: p["es_n0"])
    for low, high in zip(ordered, ordered[1:]):
        if low[key] / low["bits"] >= TARGET_BER > high[key] / high["bits"]:
            return [low, high]
    return None


def sweep(args):
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    superframes = superframes_for(MIN_BITS)

    # model points, lowest first, interleaved over the accelerations
    grids = {tau: list(args.es_n0 or SWEEP[tau]) for tau in args.tau}
    order = [(tau, grid[k]) for k in range(max(map(len, grids.values())))
             for tau, grid in grids.items() if k < len(grid)]
    points = []
    running = {}

    def settled(tau, es_n0_db):
        return any(p["tau"] == tau and p["es_n0"] < es_n0_db
                   and p["model_errors"] < TARGET_BER * p["bits"]
                   and p["reference_errors"] < TARGET_BER * p["bits"] for p in points)

    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        while order or running:
            while order and len(running) < args.jobs:
                tau, es_n0_db = order.pop(0)
                if settled(tau, es_n0_db):
                    continue
                folder = out / f"tau{tau:g}_es{es_n0_db:g}"
                job = pool.submit(model_point, tau, float(es_n0_db), args.reduced, superframes,
                                  args.seed, folder)
                running[job] = (tau, es_n0_db)
            if not running:
                break
            done, _ = concurrent.futures.wait(running,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for job in done:
                running.pop(job)
                point = job.result()
                points.append(point)
                print(f"measure_accuracy: tau {point['tau']:g}, {point['es_n0']:g} dB: chain "
                      f"{point['model_errors'] / point['bits']:.4g}, reference "
                      f"{point['reference_errors'] / point['bits']:.4g}", flush=True)

    # the simulator at the points that bracket the model's crossing
    settings = {"reduced": args.reduced, "superframes": superframes, "seed": args.seed}
    chosen = []
    for tau in args.tau:
        mine = [p for p in points if p["tau"] == tau]
        # without a crossing, the highest point shows the RTL's floor
        pair = bracket(mine, "model_errors") or [max(mine, key=lambda p: p["es_n0"])]
        chosen += pair
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        list(pool.map(lambda p: simulate(p, args.run, settings), chosen))

    # report
    lines = [f"Accuracy at BER {TARGET_BER:g}, {'reduced' if args.reduced else 'full-size'} "
             f"build, {MIN_BITS:,} bits a point, seed {args.seed}",
             f"{'tau':>5} {'Es/N0':>6} {'bits':>8} {'reference':>10} {'detector':>10} "
             f"{'model':>10} {'RTL':>10}"]
    failed = False
    for tau in args.tau:
        mine = sorted((p for p in points if p["tau"] == tau), key=lambda p: p["es_n0"])
        for p in mine:
            rtl = ""
            if "sim_pass" in p:
                rtl = (f"{p['rtl_errors'] / p['rtl_bits']:.4g}" if p.get("rtl_errors") is not None
                       else "no data")
                rtl += "" if p["sim_pass"] else " (sim failed)"
            lines.append(f"{tau:>5g} {p['es_n0']:>6.1f} {p['bits']:>8} "
                         f"{p['reference_errors'] / p['bits']:>10.4g} "
                         f"{p['detector_errors'] / p['bits']:>10.4g} "
                         f"{p['model_errors'] / p['bits']:>10.4g} {rtl:>10}")
        if any(p["bits"] < MIN_BITS for p in mine):
            lines.append(f"tau {tau:g}: fewer than {MIN_BITS:,} valid bits at a point")
            failed = True
        reference = crossing(mine, "reference_errors")
        ran = [p for p in mine if p.get("rtl_errors") is not None and p.get("sim_pass")]
        for p in ran:
            p["bits"] = p["rtl_bits"]
        measured = crossing(ran, "rtl_errors") if len(ran) == 2 else None
        model = crossing(mine, "model_errors")
        detector = crossing(mine, "detector_errors")
        found = ", ".join(f"{name} {'none' if value is None else f'{value:.2f} dB'}"
                          for name, value in (("reference", reference), ("detector", detector),
                                              ("model", model)))
        lines.append(f"tau {tau:g}: crossings of the model points: {found}")
        if measured is not None and detector is not None:
            lines.append(f"tau {tau:g}: detector alone, RTL {measured:.2f} dB against the "
                         f"floating-point detector on the same input {detector:.2f} dB, gap "
                         f"{measured - detector:.2f} dB")
        highest = ran[-1] if ran else None
        if reference is not None and measured is None and highest is not None \
                and highest["rtl_errors"] / highest["bits"] >= TARGET_BER:
            gap = highest["es_n0"] - reference
            lines.append(f"tau {tau:g}: reference {reference:.2f} dB, RTL above {TARGET_BER:g} "
                         f"at {highest['es_n0']:.1f} dB, gap above {gap:.2f} dB, limit "
                         f"{GAP_LIMIT} dB: FAIL")
            failed = True
            continue
        if reference is None or measured is None:
            lines.append(f"tau {tau:g}: crossing not bracketed (reference "
                         f"{reference if reference is None else round(reference, 2)} dB, chain "
                         f"{measured if measured is None else round(measured, 2)} dB, model "
                         f"{model if model is None else round(model, 2)} dB)")
            failed = True
            continue
        gap = measured - reference
        verdict = "pass" if gap <= GAP_LIMIT else "FAIL"
        lines.append(f"tau {tau:g}: reference {reference:.2f} dB, RTL {measured:.2f} dB, "
                     f"gap {gap:.2f} dB, limit {GAP_LIMIT} dB: {verdict}")
        failed |= gap > GAP_LIMIT
    text = "\n".join(lines)
    print(text)
    (out / "accuracy.txt").write_text(text + "\n")
    return 1 if failed else 0


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    commands = parser.add_subparsers(dest="command", required=True)
    one = commands.add_parser("gen", help="testbench files of one point")
    one.add_argument("--out", required=True)
    one.add_argument("--tau", type=float, choices=sorted(TARGETS), default=0.85)
    one.add_argument("--es-n0", type=float, required=True)
    one.add_argument("--superframes", type=float, default=3.4)
    one.add_argument("--reduced", action="store_true")
    one.add_argument("--seed", type=int, default=1)
    run = commands.add_parser("run", help="the whole measurement")
    run.add_argument("--out", required=True)
    run.add_argument("--run", required=True, help="simulator command, TEST_DIR set per point")
    run.add_argument("--tau", type=float, nargs="+", choices=sorted(TARGETS),
                     default=sorted(TARGETS))
    run.add_argument("--reduced", action="store_true")
    run.add_argument("--seed", type=int, default=1)
    run.add_argument("--jobs", type=int, default=3)
    run.add_argument("--es-n0", type=float, nargs="+",
                     help="Es/N0 points in dB instead of the sweep of each acceleration")
    fit = commands.add_parser("target", help="least-squares target of each acceleration")
    fit.add_argument("--tau", type=float, nargs="+", choices=sorted(TARGETS),
                     default=sorted(TARGETS))
    args = parser.parse_args()

    if args.command == "target":
        for tau in args.tau:
            fixed, taps, noise_var = least_squares_target(tau)
            real = ", ".join(f"{v:.4f}" for v in taps)
            print(f"tau {tau:g} at {DESIGN_DB[tau]:g} dB: taps {real}, TGT format {fixed}, "
                  f"error variance {noise_var:.4f} a real dimension")
        return 0

    if args.command == "gen":
        point = model_point(args.tau, args.es_n0, args.reduced, args.superframes, args.seed,
                            args.out)
        valid = sum(good for _, good, _ in point["packets"])
        print(f"measure_accuracy: tau {args.tau:g}, Es/N0 {args.es_n0:g} dB, "
              f"{len(point['packets'])} packets ({valid} valid), BER over {point['bits']} bits: "
              f"chain {point['model_errors'] / point['bits']:.4g}, floating-point reference "
              f"{point['reference_errors'] / point['bits']:.4g}, floating-point detector on "
              f"the chain's input {point['detector_errors'] / point['bits']:.4g}")
        return 0
    return sweep(args)


if __name__ == "__main__":
    sys.exit(main())
