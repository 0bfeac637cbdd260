#!/usr/bin/env python3
# =============================================================================
# measure_accuracy.py : BER gap of the chain to floating-point max-log-MAP
# =============================================================================
"""Measures the hard-decision BER gap of the chain at BER 2e-2.

gen   writes the top-level testbench files of one Es/N0 point
run   sweeps Es/N0 at each acceleration, runs the simulator at the two
      points that bracket BER 2e-2 and prints the gap against the limit
"""

import argparse
import concurrent.futures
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

# Least-squares targets of the two accelerations, 7 fraction bits. The reset
# target (1, 0.5, 0.25) leaves the floating-point detector above 2e-2 at any
# Es/N0 at acceleration 0.85, so it can't be measured there.
TARGETS = {0.85: (128, 151, 30), 0.9: (128, 91, -33)}

# Es/N0 sweep in dB
SWEEP = {0.85: (16.0, 18.0),
         0.9:  (14.0, 16.0)}


# =============================================================================
# One point
# =============================================================================

def point_case(tau, es_n0_db, reduced, superframes):
    case = gen_top.Case("clean", reduced)
    case.channel.update(tau=tau, es_n0_db=es_n0_db)
    taps = TARGETS[tau]
    case.cfg = gen_top.with_changes(case.cfg, train_h=taps, tgt_h=(taps,) * chain.NUM_DIM)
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
    """Testbench files of one point; returns the model's packets and the truth."""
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
    return case, beats, truth, result.packets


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
    derotate = np.exp(-1j * truth.sample_phase)
    samples = np.stack([channel.beat_samples(beats, name) / truth.gain * derotate
                        for name in channel.BEAT_FIELDS])
    symbols = np.stack([truth.x, truth.y])
    equalized, noise_var = detect_float.genie_equalize(samples, symbols, taps, meq.FIR_TAPS)
    llrs = np.full((len(truth.x), frame.BITS_PER_SYM), np.nan)
    for dim in range(chain.NUM_DIM):
        part = equalized[dim // 2]
        observed = part.real if dim % 2 == 0 else part.imag
        index, values = detect_float.segment_detect(observed, truth.levels(dim), truth.position,
                                                    taps, noise_var[dim], exact=False)
        llrs[index, 2 * dim:2 * dim + 2] = values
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


def model_point(tau, es_n0_db, reduced, superframes, seed, out):
    """Model and reference BER of one point, with its testbench files. A
    point already measured with the same settings is read back."""
    saved = pathlib.Path(out) / "point.json"
    settings = [tau, es_n0_db, reduced, superframes, seed]
    if saved.exists():
        point = json.loads(saved.read_text())
        if point.get("settings") == settings:
            return point
    started = time.time()
    case, beats, truth, packets = generate(out, tau, es_n0_db, reduced, superframes, seed)
    start_of = data_start(truth)
    summary = [(p.seg, p.good, start_of[(p.first_input, p.seg)]) for p in packets]
    reference = reference_llrs(case, beats, truth)
    chain_errors, bits = count_errors(
        summary, lambda n: packet_llrs([b[0] for b in packets[n].beats], case.spc), truth,
        MIN_BITS)
    reference_errors, _ = count_errors(
        summary, lambda n: reference[summary[n][2]:summary[n][2] + frame.DATA_SYM], truth,
        MIN_BITS)
    point = {"tau": tau, "es_n0": es_n0_db, "bits": bits, "model_errors": chain_errors,
             "reference_errors": reference_errors, "seconds": time.time() - started,
             "out": str(out), "packets": [[int(v) for v in row] for row in summary],
             "settings": settings}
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
    jobs = []
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        for tau in args.tau:
            for es_n0_db in SWEEP[tau]:
                folder = out / f"tau{tau:g}_es{es_n0_db:g}"
                jobs.append(pool.submit(model_point, tau, es_n0_db, args.reduced, superframes,
                                        args.seed, folder))
        points = [job.result() for job in jobs]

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
             f"{'tau':>5} {'Es/N0':>6} {'bits':>8} {'reference':>10} {'model':>10} {'RTL':>10}"]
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
    args = parser.parse_args()

    if args.command == "gen":
        point = model_point(args.tau, args.es_n0, args.reduced, args.superframes, args.seed,
                            args.out)
        valid = sum(good for _, good, _ in point["packets"])
        print(f"measure_accuracy: tau {args.tau:g}, Es/N0 {args.es_n0:g} dB, "
              f"{len(point['packets'])} packets ({valid} valid), BER over {point['bits']} bits: "
              f"chain {point['model_errors'] / point['bits']:.4g}, floating-point reference "
              f"{point['reference_errors'] / point['bits']:.4g}")
        return 0
    return sweep(args)


if __name__ == "__main__":
    sys.exit(main())
