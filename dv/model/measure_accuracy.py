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
MARGIN     = 0.5        # superframes for segments marked invalid after lock

# True target of each acceleration, 7 fraction bits, as the target
# subcommand prints it: the monic target that, with an 11-tap 2x2 equalizer,
# fits the channel best at its design Es/N0, near the reference's crossing.
# Only the reference uses it. The chain runs with its own target mode.
TARGETS   = {0.85: (128, 77, -35), 0.9: (128, 52, -47)}
DESIGN_DB = {0.85: 16.0,           0.9: 14.0}
FIT_TAPS  = 11          # equalizer taps of the fit, as orm_meq
FIT_SF    = 1.5         # superframes of the fit
FIT_SEED  = 1

# Es/N0 sweep in dB. The points of an acceleration run from the lowest up
# and stop above the first point where every column is below 2e-2.
SWEEP = {0.85: tuple(np.arange(15.0, 26.0)),
         0.9:  tuple(np.arange(13.0, 24.0))}

# Steady state: the bits from STEADY_FROM superframes after lock to the end
# of the run, and the first superframe after lock from which the chain's BER
# stays within SETTLE_TOL of its mean over the last STEADY_LAST superframes
STEADY_FROM = 2
SETTLE_TOL  = 0.1
STEADY_LAST = 3

# Columns of a point: the chain, the genie reference with the true phase, the
# same reference with the phase known only at the pilot runs, and the
# floating-point detector on the chain's own detector input
COLUMNS = (("reference", "reference_errors"), ("pilot only", "pilot_errors"),
           ("detector", "detector_errors"), ("model", "model_errors"))
CHAIN_KEYS = ("detector_errors", "model_errors")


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


def genie_inputs(beats, truth, phase=None):
    """Samples turned back by the given carrier phase, by default the true
    phase of every sample, and the symbols sent."""
    phase = truth.sample_phase if phase is None else phase
    derotate = np.exp(-1j * phase)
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
# Pilot-only phase
# =============================================================================

def offset_ramp(truth):
    """Carrier phase of every sample from the frequency offset alone."""
    period = 1.0 / (2.0 * channel.SYMBOL_RATE)
    step = 2.0 * np.pi * np.repeat(truth.freq_offset, 2) * period
    return np.concatenate(([0.0], np.cumsum(step[:-1])))


def pilot_phase(truth):
    """True phase at symbol 95 of every segment and symbol 63 of every
    preamble, interpolated linearly across the samples in between after the
    ramp of the frequency offset is taken out."""
    known = np.flatnonzero(((truth.kind != frame.KIND_DATA) & (truth.index == frame.SEG_SYM - 1))
                           | ((truth.segment < 0) & (truth.index == frame.PRE_SYM - 1)))
    ramp = offset_ramp(truth)
    walk = np.unwrap((truth.sample_phase - ramp)[2 * known])
    samples = np.arange(len(truth.sample_phase))
    return np.interp(samples, 2 * known, walk) + ramp


# =============================================================================
# One point
# =============================================================================

def point_case(tau, es_n0_db, reduced, superframes):
    """Clean channel at the accuracy point with every register at reset."""
    case = gen_top.Case("clean", reduced)
    case.channel.update(tau=tau, es_n0_db=es_n0_db, freq_offset=200e6, linewidth=100e3)
    case.cfg = chain.reset_cfg()
    case.superframes = superframes
    return case


def superframes_for(bits):
    segments = -(-bits // (frame.DATA_SYM * frame.BITS_PER_SYM))
    return LOCK_AT + segments / frame.SEG_PER_SF + MARGIN + TAIL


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


def reference_llrs(case, beats, truth, phase=None):
    """Floating-point max-log-MAP LLRs of every stream symbol, shape (N, 8).

    The received samples are those of the testbench, divided by the gain and
    turned back by the carrier phase (the true phase unless one is given). A
    least-squares 2x2 equalizer of the chain's length, trained on every
    symbol sent, shapes them to the true target, and each segment is detected
    alone from its known neighbours.
    """
    taps = np.array(TARGETS[case.channel["tau"]]) / 128.0
    samples, symbols = genie_inputs(beats, truth, phase)
    equalized, noise_var = detect_float.genie_equalize(samples, symbols, taps, meq.FIR_TAPS)
    llrs = np.full((len(truth.x), frame.BITS_PER_SYM), np.nan)
    for dim in range(chain.NUM_DIM):
        part = equalized[dim // 2]
        observed = part.real if dim % 2 == 0 else part.imag
        index, values = detect_float.segment_detect(observed, truth.levels(dim), truth.position,
                                                    taps, noise_var[dim], exact=False)
        llrs[index, 2 * dim:2 * dim + 2] = values
    return llrs


def detector_fit(observed, levels, window, memory):
    """Taps (gain included) and residual variance of the least-squares fit
    of one dimension's detector input to the symbols sent."""
    regressor = np.stack([levels[window - k].ravel() for k in range(memory + 1)], axis=1)
    wanted = observed.ravel()
    taps, *_ = np.linalg.lstsq(regressor.astype(np.float64), wanted, rcond=None)
    # a noiseless input still needs a finite metric scale
    noise_var = max(float(np.mean((wanted - regressor @ taps) ** 2)), 1e-9)
    return taps, noise_var


def detector_llrs(case, samples, summary, truth, fits=None):
    """Floating-point max-log-MAP LLRs of the chain's own detector input,
    shape (packets, 93, 8).

    The taps of each dimension, gain included, and its noise variance are
    the least-squares fit of the valid packets' samples (all packets when
    none is valid) to the symbols sent, with the chain's own tap count.
    summary rows start with (segment, good, first data symbol). The fitted
    taps and variances are appended to fits when it is a list.
    """
    memory = 2 if case.cfg["tgt_three_tap"] else 1
    count = len(summary)
    if count == 0:
        return np.zeros((0, frame.DATA_SYM, frame.BITS_PER_SYM))
    starts = np.array([row[2] for row in summary])
    good = np.array([bool(row[1]) for row in summary])
    window = starts[:, None] + np.arange(frame.SEG_SYM)
    observed = np.asarray(samples, dtype=np.float64).transpose(1, 0, 2) / 64.0
    used = good if good.any() else slice(None)
    llrs = np.empty((count, frame.DATA_SYM, frame.BITS_PER_SYM))
    for dim in range(chain.NUM_DIM):
        levels = truth.levels(dim)
        taps, noise_var = detector_fit(observed[dim][used], levels, window[used], memory)
        if fits is not None:
            fits.append((taps.tolist(), noise_var))
        known = np.zeros(window.shape, dtype=np.int64)
        known[:, frame.DATA_SYM:] = levels[window[:, frame.DATA_SYM:]]
        history = levels[starts[:, None] - 1 - np.arange(memory)]
        values = detect_float.max_log_map(observed[dim], taps, noise_var, start=history,
                                          known=known)
        llrs[:, :, 2 * dim:2 * dim + 2] = values[:, :frame.DATA_SYM]
    return llrs


def count_errors(packets, llr_of, truth, limit, skip=0):
    """Bit errors and bits over the valid packets, in order, up to limit bits,
    from superframe skip after lock on. packets rows hold (segment, good,
    first data symbol, superframe after lock) and llr_of gives the (93, 8)
    LLRs of a packet by its index."""
    errors = bits = 0
    for number, (_, good, m, superframe) in enumerate(packets):
        if not good or bits >= limit or superframe < skip:
            continue
        sent = truth.bits[m:m + frame.DATA_SYM]
        errors += int(np.count_nonzero((llr_of(number) < 0) != sent))
        bits += sent.size
    return errors, bits


def pilot_mse(model, first):
    """Mean pilot MSE of the segment reports of each superframe after lock,
    per real dimension in squared levels."""
    units = [unit for unit in model.cpr_out.units if not unit.pre]
    sums = {}
    for unit, report in zip(units, model.cpr_out.reports):
        where = model.line_units[unit.lines[0]]
        if where is None:
            continue
        stream, beat = where
        number = int(model.b_superframe[stream][beat]) - first
        if number >= 0:
            total, count = sums.get(number, (0.0, 0))
            # 10 fraction bits, I and Q summed
            sums[number] = (total + report[5] / 2048.0, count + 1)
    return [[number, total / count, count] for number, (total, count) in sorted(sums.items())]


def settled_at(values, last=STEADY_LAST, tolerance=SETTLE_TOL):
    """First superframe after lock from which every superframe's value lies
    within the band around the mean of the last ones, or None."""
    values = np.array(values, dtype=np.float64)
    if len(values) < last:
        return None
    level = np.mean(values[-last:])
    inside = np.abs(values - level) <= tolerance * level
    for k in range(len(values)):
        if inside[k:].all():
            return k
    return None


def save_detector_input(path, samples, summary, truth):
    """The chain's detector input of every emitted packet with the levels
    sent (two symbols of history first) and the data bits, for studies of
    the detector and the phase ahead of it."""
    starts = np.array([row[2] for row in summary])
    window = starts[:, None] + np.arange(-2, frame.SEG_SYM)
    levels = np.stack([truth.levels(dim)[window] for dim in range(chain.NUM_DIM)], axis=1)
    np.savez_compressed(path, samples=np.asarray(samples, dtype=np.int16),
                        levels=levels.astype(np.int8),
                        bits=truth.bits[starts[:, None] + np.arange(frame.DATA_SYM)],
                        good=np.array([row[1] for row in summary], dtype=np.uint8),
                        superframe=np.array([row[3] for row in summary], dtype=np.int16))


def model_digest():
    """Digest of the model's sources, so that a saved point of an older model
    is measured again."""
    here = pathlib.Path(__file__).resolve().parent
    digest = hashlib.sha256()
    sources = [here / "gen_top.py", pathlib.Path(__file__).resolve(),
               *(here / "ormoc").glob("*.py")]
    for path in sorted(sources):
        digest.update(path.read_bytes())
    return digest.hexdigest()[:16]


def columns(case, truth, summary, llrs_of, samples, limit, skip):
    """Bit errors of every column and the bits counted, from superframe
    skip after lock on, up to limit bits. The detector's taps are fitted on
    the packets counted."""
    counted = [row for row in summary if row[3] >= skip]
    fits = []
    detector = detector_llrs(case, samples[len(summary) - len(counted):], counted, truth, fits)
    result = {"detector_fit": fits}
    for _, key in COLUMNS:
        if key == "detector_errors":
            errors, _ = count_errors(counted, lambda n: detector[n], truth, limit, skip)
        else:
            errors, bits = count_errors(summary, llrs_of[key], truth, limit, skip)
            result["bits"] = bits
        result[key] = errors
    return result


def by_superframe(truth, summary, llrs_of):
    """Valid bits and the chain's and reference's errors of every superframe
    after lock."""
    rows = {}
    for number, (_, good, m, superframe) in enumerate(summary):
        if not good:
            continue
        sent = truth.bits[m:m + frame.DATA_SYM]
        row = rows.setdefault(superframe, [superframe, 0, 0, 0])
        row[1] += sent.size
        row[2] += int(np.count_nonzero((llrs_of["model_errors"](number) < 0) != sent))
        row[3] += int(np.count_nonzero((llrs_of["reference_errors"](number) < 0) != sent))
    return [rows[key] for key in sorted(rows)]


def model_point(tau, es_n0_db, reduced, superframes, seed, out):
    """BERs of every column at one point, from lock and in steady state,
    with its testbench files. A point already measured with the same
    settings and model is read back."""
    out = pathlib.Path(out)
    out.mkdir(parents=True, exist_ok=True)
    saved = out / "point.json"
    settings = [tau, es_n0_db, reduced, superframes, seed, STEADY_FROM, list(TARGETS[tau]),
                model_digest()]
    if saved.exists():
        point = json.loads(saved.read_text())
        if point.get("settings") == settings:
            return point
    started = time.time()
    case, beats, truth, result = generate(out, tau, es_n0_db, reduced, superframes, seed)
    packets = result.packets
    first = packets[0].superframe
    start_of = data_start(truth)
    summary = [(p.seg, p.good, start_of[(p.first_input, p.seg)], p.superframe - first)
               for p in packets]
    reference = reference_llrs(case, beats, truth)
    pilots = reference_llrs(case, beats, truth, pilot_phase(truth))
    chain_llrs = [packet_llrs([b[0] for b in p.beats], case.spc) for p in packets]
    llrs_of = {"model_errors": lambda n: chain_llrs[n],
               "reference_errors": lambda n: reference[summary[n][2]:summary[n][2]
                                                      + frame.DATA_SYM],
               "pilot_errors": lambda n: pilots[summary[n][2]:summary[n][2] + frame.DATA_SYM]}
    samples = result.model.packet_samples
    point = columns(case, truth, summary, llrs_of, samples, MIN_BITS, 0)
    steady = columns(case, truth, summary, llrs_of, samples, len(summary) * 1000, STEADY_FROM)
    rows = by_superframe(truth, summary, llrs_of)
    whole = [row for row in rows
             if row[1] >= frame.SEG_PER_SF // 2 * frame.DATA_SYM * frame.BITS_PER_SYM]
    save_detector_input(out / "detector_input.npz", samples, summary, truth)
    point.update({"tau": tau, "es_n0": es_n0_db, "steady": steady, "superframes": rows,
                  "settled": settled_at([row[2] / row[1] for row in whole]),
                  "pilot_mse": pilot_mse(result.model, first),
                  "valid": sum(p.good for p in packets), "emitted": len(packets),
                  "seconds": time.time() - started, "out": str(out),
                  "packets": [[int(v) for v in row] for row in summary],
                  "settings": settings})
    saved.write_text(json.dumps(point))
    return point


def reference_point(tau, es_n0_db, reduced, superframes, seed, skip, count):
    """Reference and pilot-only errors of one point without the chain, over
    the bits that the chain counts when every segment after lock is valid:
    the data of count segments from skip superframes after lock on."""
    case = point_case(tau, es_n0_db, reduced, superframes)
    beats, truth = gen_top.make_beats(case, seed)
    starts = np.flatnonzero((truth.kind == frame.KIND_DATA) & (truth.index == 0))
    starts = starts[starts >= gen_top.sf_symbol(LOCK_AT + skip)][:count]
    window = (starts[:, None] + np.arange(frame.DATA_SYM)).ravel()
    point = {"tau": tau, "es_n0": es_n0_db, "bits": truth.bits[window].size}
    for key, phase in (("reference_errors", None), ("pilot_errors", pilot_phase(truth))):
        llrs = reference_llrs(case, beats, truth, phase)
        point[key] = detect_float.bit_errors(llrs[window], truth.bits[window])
    return point


def reference_sweep(args, superframes, skip, count):
    """Reference points of every acceleration, from the lowest up to the
    first point where both are below 2e-2."""
    points = []
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        for tau in args.tau:
            grid = list(SWEEP[tau])
            while grid:
                batch, grid = grid[:args.jobs], grid[args.jobs:]
                jobs = [pool.submit(reference_point, tau, float(es), args.reduced, superframes,
                                    args.seed, skip, count) for es in batch]
                points += [job.result() for job in jobs]
                if any(p["tau"] == tau and p["reference_errors"] < TARGET_BER * p["bits"]
                       and p["pilot_errors"] < TARGET_BER * p["bits"] for p in points):
                    break
    for point in points:
        print(f"measure_accuracy: reference point, tau {point['tau']:g}, {point['es_n0']:g} dB: "
              f"reference {point['reference_errors'] / point['bits']:.4g}, pilot only "
              f"{point['pilot_errors'] / point['bits']:.4g}", flush=True)
    return points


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
    if dump.exists():
        dump.unlink()
    started = time.time()
    with open(out / "sim.log", "w") as log:
        status = subprocess.run(["bash", "-c", f"{command} +dump={dump}"], env=environment,
                                stdout=log, stderr=subprocess.STDOUT, check=False).returncode
    text = (out / "sim.log").read_text(errors="replace")
    passed = status == 0 and any(line.startswith("PASS ") for line in text.splitlines())
    point["sim_seconds"] = time.time() - started
    point["sim_pass"] = passed
    point["rtl_errors"] = None
    if not dump.exists():
        point["rtl_note"] = "no dump"
        return point

    # the RTL's packets follow the model's, which give the symbols sent
    case = point_case(point["tau"], point["es_n0"], settings["reduced"],
                      settings["superframes"])
    _, truth = gen_top.make_beats(case, settings["seed"])
    packets = point["packets"]
    rtl = read_dump(dump)
    if len(rtl) < len(packets):
        point["rtl_note"] = f"{len(rtl)} of {len(packets)} packets"
        return point
    for (seg, good, _, _), (tuser, _) in zip(packets, rtl):
        if (tuser >> 1) & 0x7F != seg or bool(tuser >> 8 & 1) == bool(good):
            point["rtl_note"] = "segment or invalid flag differs from the model"
            return point
    errors, bits = count_errors(packets, lambda n: packet_llrs(rtl[n][1], case.spc), truth,
                                MIN_BITS)
    point["rtl_errors"] = errors
    point["rtl_bits"] = bits
    return point


# =============================================================================
# Sweep
# =============================================================================

def crossing(points, key, bits="bits"):
    """Es/N0 at BER 2e-2 from the given error counts, or None."""
    es = [p["es_n0"] for p in points]
    ber = [p[key] / p[bits] for p in points]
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


def model_sweep(args, superframes, settings=None):
    """Model points of every acceleration, lowest first, in parallel. With a
    simulator command, an acceleration's bracketing points are simulated as
    soon as its last model point is in, beside the other's model points."""
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    grids = {tau: list(args.chain.get(tau) or args.es_n0 or SWEEP[tau]) for tau in args.tau}
    order = [(tau, grid[k]) for k in range(max(map(len, grids.values())))
             for tau, grid in grids.items() if k < len(grid)]
    points = []
    running = {}
    simulated = set()

    def settled(tau, es_n0_db):
        return any(p["tau"] == tau and p["es_n0"] < es_n0_db
                   and all(p[key] < TARGET_BER * p["bits"] for key in CHAIN_KEYS)
                   for p in points)

    def finished(tau):
        return (not any(t == tau and not settled(t, es) for t, es in order)
                and tau not in running.values())

    models = concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs)
    sims = concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs)
    with models, sims:
        while order or running:
            busy = len(running)
            while order and busy < args.jobs:
                tau, es_n0_db = order.pop(0)
                if settled(tau, es_n0_db):
                    continue
                folder = out / f"tau{tau:g}_es{es_n0_db:g}"
                job = models.submit(model_point, tau, float(es_n0_db), args.reduced,
                                    superframes, args.seed, folder)
                running[job] = tau
                busy += 1
            if not running:
                break
            done, _ = concurrent.futures.wait(running,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for job in done:
                tau = running.pop(job)
                if tau == "sim":
                    continue
                point = job.result()
                points.append(point)
                rates = ", ".join(f"{name} {point[key] / point['bits']:.4g}"
                                  for name, key in COLUMNS)
                print(f"measure_accuracy: tau {point['tau']:g}, {point['es_n0']:g} dB, "
                      f"{point['bits']} bits: {rates}", flush=True)
            if not args.run:
                continue
            for tau in args.tau:
                if tau in simulated or not finished(tau):
                    continue
                simulated.add(tau)
                mine = [p for p in points if p["tau"] == tau]
                # without a crossing, the highest point shows the RTL's floor
                pair = bracket(mine, "model_errors") or [max(mine, key=lambda p: p["es_n0"])]
                for point in pair:
                    print(f"measure_accuracy: simulating tau {tau:g}, {point['es_n0']:g} dB",
                          flush=True)
                    running[sims.submit(simulate, point, args.run, settings)] = "sim"
    return points


def sweep(args):
    out = pathlib.Path(args.out)
    superframes = superframes_for(MIN_BITS)
    settings = {"reduced": args.reduced, "superframes": superframes, "seed": args.seed}
    points = model_sweep(args, superframes, settings)
    if args.steady:
        points = [{**p, **p["steady"]} for p in points]
    per_segment = frame.DATA_SYM * frame.BITS_PER_SYM
    count = max(p["bits"] for p in points) // per_segment
    references = reference_sweep(args, superframes, STEADY_FROM if args.steady else 0, count)

    # report
    build = "reduced" if args.reduced else "full-size"
    counted = (f"valid bits from superframe {STEADY_FROM} after lock to the end" if args.steady
               else f"{MIN_BITS:,} bits a point from the first valid segment")
    lines = [f"Accuracy at BER {TARGET_BER:g}, {build} build, registers at reset, "
             f"{counted}, seed {args.seed}",
             f"{'tau':>5} {'Es/N0':>6} {'bits':>8} {'reference':>10} {'pilot only':>10} "
             f"{'detector':>10} {'model':>10} {'RTL':>10} {'settled':>8}"]
    failed = False
    for tau in args.tau:
        mine = sorted((p for p in points if p["tau"] == tau), key=lambda p: p["es_n0"])
        for p in mine:
            rtl = ""
            if "sim_pass" in p:
                rtl = (f"{p['rtl_errors'] / p['rtl_bits']:.4g}" if p.get("rtl_errors") is not None
                       else "no data")
                rtl += "" if p["sim_pass"] else " (sim failed)"
            rates = " ".join(f"{p[key] / p['bits']:>10.4g}" for _, key in COLUMNS)
            lines.append(f"{tau:>5g} {p['es_n0']:>6.1f} {p['bits']:>8} {rates} {rtl:>10} "
                         f"{str(p.get('settled')):>8}")
        short = [p for p in mine if p["bits"] < MIN_BITS and not args.steady]
        if short:
            where = ", ".join(f"{p['es_n0']:g} dB" for p in short)
            lines.append(f"tau {tau:g}: fewer than {MIN_BITS:,} valid bits at {where}")
            failed = True
        # the reference columns over a sweep of their own, on the same bits
        floats = sorted((p for p in references if p["tau"] == tau), key=lambda p: p["es_n0"])
        for p in floats:
            same = [q for q in mine if q["es_n0"] == p["es_n0"]]
            check = ""
            if same:
                equal = all(q[key] == p[key] for q in same
                            for key in ("reference_errors", "pilot_errors"))
                check = "same as the chain point" if equal else "DIFFERS from the chain point"
                failed |= not equal
            lines.append(f"{tau:>5g} {p['es_n0']:>6.1f} {p['bits']:>8} "
                         f"{p['reference_errors'] / p['bits']:>10.4g} "
                         f"{p['pilot_errors'] / p['bits']:>10.4g}   reference point {check}")
        found = {name: crossing(floats if key in ("reference_errors", "pilot_errors") else mine,
                                key) for name, key in COLUMNS}
        text = ", ".join(f"{name} {'none' if value is None else f'{value:.2f} dB'}"
                         for name, value in found.items())
        lines.append(f"tau {tau:g}: crossings: {text}")
        for name, value in found.items():
            if value is None:
                lines.append(f"tau {tau:g}: the {name} crossing is not bracketed")
                failed = True
        if found["model"] is not None:
            for name in ("reference", "pilot only", "detector"):
                if found[name] is not None:
                    lines.append(f"tau {tau:g}: model against {name}: "
                                 f"{found['model'] - found[name]:.2f} dB")
        if found["detector"] is not None and found["pilot only"] is not None:
            lines.append(f"tau {tau:g}: front end, detector input against pilot only: "
                         f"{found['detector'] - found['pilot only']:.2f} dB")
        settled = [p["settled"] for p in mine]
        lines.append(f"tau {tau:g}: superframes after lock from which the chain's BER "
                     f"stays within {SETTLE_TOL:.0%}, by point: "
                     + ", ".join(str(value) for value in settled))
        if not args.run:
            continue

        # the requirement, from the LLRs that the RTL sent
        ran = [p for p in mine if "sim_pass" in p]
        good = [p for p in ran if p.get("rtl_errors") is not None and p["sim_pass"]]
        for p in ran:
            if p not in good:
                lines.append(f"tau {tau:g}, {p['es_n0']:g} dB: simulation "
                             f"{'failed' if not p['sim_pass'] else 'gave no count'}"
                             f" ({p.get('rtl_note', 'see sim.log')})")
                failed = True
        for p in good:
            if p["rtl_bits"] < MIN_BITS:
                lines.append(f"tau {tau:g}, {p['es_n0']:g} dB: RTL counted {p['rtl_bits']} bits")
                failed = True
        measured = crossing(good, "rtl_errors", "rtl_bits") if len(good) == 2 else None
        reference = found["reference"]
        highest = good[-1] if good else None
        if reference is not None and measured is None and highest is not None \
                and highest["rtl_errors"] / highest["rtl_bits"] >= TARGET_BER:
            lines.append(f"tau {tau:g}: reference {reference:.2f} dB, RTL above {TARGET_BER:g} "
                         f"at {highest['es_n0']:.1f} dB, gap above "
                         f"{highest['es_n0'] - reference:.2f} dB, limit {GAP_LIMIT} dB: FAIL")
            failed = True
            continue
        if reference is None or measured is None:
            lines.append(f"tau {tau:g}: crossing not bracketed (reference "
                         f"{reference if reference is None else round(reference, 2)} dB, RTL "
                         f"{measured if measured is None else round(measured, 2)} dB): FAIL")
            failed = True
            continue
        for name in ("pilot only", "detector"):
            if found[name] is not None:
                lines.append(f"tau {tau:g}: RTL against {name}: "
                             f"{measured - found[name]:.2f} dB")
        gap = measured - reference
        verdict = "pass" if gap <= GAP_LIMIT else "FAIL"
        lines.append(f"tau {tau:g}: reference {reference:.2f} dB, RTL {measured:.2f} dB, "
                     f"gap {gap:.2f} dB, limit {GAP_LIMIT} dB: {verdict}")
        failed |= gap > GAP_LIMIT
    text = "\n".join(lines)
    print(text)
    name = "accuracy.txt" if args.run else "steady.txt" if args.steady else "terms.txt"
    (out / name).write_text(text + "\n")
    (out / "points.json").write_text(json.dumps(points))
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
    run.add_argument("--run", help="simulator command, TEST_DIR set per point; without it "
                     "only the model points are measured and no limit is judged")
    run.add_argument("--tau", type=float, nargs="+", choices=sorted(TARGETS),
                     default=sorted(TARGETS))
    run.add_argument("--reduced", action="store_true")
    run.add_argument("--seed", type=int, default=1)
    run.add_argument("--jobs", type=int, default=3)
    run.add_argument("--steady", action="store_true",
                     help=f"count from superframe {STEADY_FROM} after lock (steady state)")
    run.add_argument("--es-n0", type=float, nargs="+",
                     help="Es/N0 points in dB instead of the sweep of each acceleration")
    run.add_argument("--chain", nargs="+", default=[], metavar="TAU:DB,DB",
                     help="chain points of one acceleration, for example 0.85:18,19,20")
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
        valid = sum(row[1] for row in point["packets"])
        rates = ", ".join(f"{name} {point[key] / point['bits']:.4g}" for name, key in COLUMNS)
        print(f"measure_accuracy: tau {args.tau:g}, Es/N0 {args.es_n0:g} dB, registers at "
              f"reset, {len(point['packets'])} packets ({valid} valid), BER over "
              f"{point['bits']} bits: {rates}")
        return 0
    if args.command == "run":
        chain_points = {}
        for item in args.chain:
            tau, _, values = item.partition(":")
            if float(tau) not in TARGETS or not values:
                parser.error(f"--chain {item}: give an acceleration and its points")
            chain_points[float(tau)] = [float(value) for value in values.split(",")]
        args.chain = chain_points
    if args.run and args.steady:
        parser.error("the simulator is judged from the first valid segment only")
    return sweep(args)


if __name__ == "__main__":
    sys.exit(main())
