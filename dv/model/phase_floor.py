#!/usr/bin/env python3
# =============================================================================
# phase_floor.py : BER cost of pilot-only carrier phase
# =============================================================================
"""Compares the floating-point reference of the accuracy measurement with the
same detector when the carrier phase is known only at the pilots.

Both runs use the least-squares 2x2 equalizer trained on every symbol and the
max-log-MAP detector of each segment.  The reference turns every sample back
by the true carrier phase.  The pilot-only run takes the true phase at the
last pilot of every segment and the last preamble symbol, and interpolates it
linearly in between, after the ramp of the frequency offset is taken out.  No
recovery that reads only those positions can do better, so the gap between
the two crossings is a floor for the chain.
"""

import argparse
import sys

import numpy as np

import gen_top
import measure_accuracy
from ormoc import channel
from ormoc import detect_float
from ormoc import frame
from ormoc import meq

# =============================================================================
# Constants
# =============================================================================

SUPERFRAMES = 4.0
SWEEP       = {0.85: tuple(np.arange(14.0, 19.0)),
               0.9:  tuple(np.arange(11.0, 17.0))}


# =============================================================================
# Phases
# =============================================================================

def offset_ramp(truth):
    """Carrier phase of every sample from the frequency offset alone."""
    period = 1.0 / (2.0 * channel.SYMBOL_RATE)
    step = 2.0 * np.pi * np.repeat(truth.freq_offset, 2) * period
    return np.concatenate(([0.0], np.cumsum(step[:-1])))


def pilot_phase(truth):
    """True phase at symbol 95 of every segment and symbol 63 of every
    preamble, interpolated linearly across the samples in between."""
    known = np.flatnonzero(((truth.kind != frame.KIND_DATA) & (truth.index == frame.SEG_SYM - 1))
                           | ((truth.segment < 0) & (truth.index == frame.PRE_SYM - 1)))
    ramp = offset_ramp(truth)
    walk = np.unwrap((truth.sample_phase - ramp)[2 * known])
    samples = np.arange(len(truth.sample_phase))
    return np.interp(samples, 2 * known, walk) + ramp


# =============================================================================
# One point
# =============================================================================

def bit_error_rate(beats, truth, phase, taps):
    samples = np.stack([channel.beat_samples(beats, name) / truth.gain * np.exp(-1j * phase)
                        for name in channel.BEAT_FIELDS])
    equalized, noise_var = detect_float.genie_equalize(samples, np.stack([truth.x, truth.y]),
                                                       taps, meq.FIR_TAPS)
    errors = bits = 0
    for dim in range(4):
        part = equalized[dim // 2]
        observed = part.real if dim % 2 == 0 else part.imag
        index, llrs = detect_float.segment_detect(observed, truth.levels(dim), truth.position,
                                                  taps, noise_var[dim], exact=False)
        sent = truth.bits[index][:, 2 * dim:2 * dim + 2]
        errors += int(np.count_nonzero((llrs < 0) != sent))
        bits += sent.size
    return errors / bits


def point(tau, es_n0_db, seed):
    case = measure_accuracy.point_case(tau, es_n0_db, True, SUPERFRAMES)
    beats, truth = gen_top.make_beats(case, seed)
    taps = np.array(measure_accuracy.TARGETS[tau]) / 128.0
    return (bit_error_rate(beats, truth, truth.sample_phase, taps),
            bit_error_rate(beats, truth, pilot_phase(truth), taps))


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--tau", type=float, nargs="+", choices=sorted(SWEEP),
                        default=sorted(SWEEP))
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    status = 0
    print(f"{'tau':>5} {'Es/N0':>6} {'true phase':>11} {'pilot only':>11}")
    for tau in args.tau:
        rates = [point(tau, es_n0_db, args.seed) for es_n0_db in SWEEP[tau]]
        for es_n0_db, (true_ber, pilot_ber) in zip(SWEEP[tau], rates):
            print(f"{tau:>5g} {es_n0_db:>6.1f} {true_ber:>11.4g} {pilot_ber:>11.4g}")
        try:
            reference = detect_float.snr_at_ber(SWEEP[tau], [r[0] for r in rates])
            pilots = detect_float.snr_at_ber(SWEEP[tau], [r[1] for r in rates])
        except ValueError as error:
            print(f"tau {tau:g}: {error}")
            status = 1
            continue
        print(f"tau {tau:g}: true phase {reference:.2f} dB, pilot only {pilots:.2f} dB, "
              f"floor {pilots - reference:.2f} dB at BER {measure_accuracy.TARGET_BER:g}")
    return status


if __name__ == "__main__":
    sys.exit(main())
