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
from ormoc import detect_float

# =============================================================================
# Constants
# =============================================================================

SUPERFRAMES = 4.0
SWEEP       = {0.85: tuple(np.arange(14.0, 19.0)),
               0.9:  tuple(np.arange(11.0, 17.0))}


# =============================================================================
# One point
# =============================================================================

def point(tau, es_n0_db, seed):
    """BER of the reference with the true phase and with the pilot-only
    phase, over every whole segment of the run."""
    case = measure_accuracy.point_case(tau, es_n0_db, True, SUPERFRAMES)
    beats, truth = gen_top.make_beats(case, seed)
    rates = []
    for phase in (None, measure_accuracy.pilot_phase(truth)):
        llrs = measure_accuracy.reference_llrs(case, beats, truth, phase)
        detected = ~np.isnan(llrs[:, 0])
        rates.append(detect_float.bit_errors(llrs[detected], truth.bits[detected])
                     / truth.bits[detected].size)
    return tuple(rates)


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
