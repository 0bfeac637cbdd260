#!/usr/bin/env python3
# =============================================================================
# gen_top_phase.py : partial-response line at a fixed carrier phase
# =============================================================================
"""Writes the files of tb_orm_top (see gen_top.py) for a clean line whose
response is the reset training target, at one carrier phase and the reset
values, optionally behind a fixed polarization rotation with retardance.
The process exits with status 1 when the first superframe emitted with valid
segments has a BER of BER_LIMIT or more from the LLR signs.
"""

import argparse
import pathlib
import sys
import time

import numpy as np

import gen_top
from ormoc import channel
from ormoc import fixed
from ormoc import frame
from ormoc import tap

# =============================================================================
# Constants
# =============================================================================

SNR_DB       = 30.0
LEVEL_DB     = -10.0     # rms of a real component, below the 8-bit limit
LINE_TAPS    = tuple(h / 128.0 for h in tap.RESET_H)
SUPERFRAMES  = 4.3
BER_LIMIT    = 1e-3
SEGMENT_BITS = frame.DATA_SYM * frame.BITS_PER_SYM


# =============================================================================
# Stimulus
# =============================================================================

def line_beats(case, seed, degrees, jones=None):
    """Beats and truth of a Nyquist line (acceleration 1) filtered by the
    training target at the symbol spacing, with white noise at SNR_DB per
    sample and no offset or phase noise, scaled to LEVEL_DB.  jones is a
    fixed polarization rotation, None for none."""
    symbols = int(gen_top.LEAD_SYMBOLS + case.superframes * frame.SF_SYM)
    _, truth = channel.generate(seed, symbols, sym_per_clk=case.spc, tau=1.0,
                                rotation=jones, phase=np.deg2rad(degrees),
                                frame_offset=frame.SF_SYM - gen_top.LEAD_SYMBOLS)
    clean = np.stack([truth.samples_x, truth.samples_y])

    # target taps at two samples a symbol, newest first
    line = np.zeros_like(clean)
    for k, h in enumerate(LINE_TAPS):
        line[:, 2 * k:] += h * clean[:, :clean.shape[1] - 2 * k]

    # noise from its own stream of the seed
    rng = np.random.default_rng([seed, 0x5A])
    power = np.mean(np.abs(line) ** 2)
    sigma = np.sqrt(power / 10.0 ** (SNR_DB / 10.0) / 2.0)
    line += sigma * (rng.normal(size=line.shape) + 1j * rng.normal(size=line.shape))

    # The acquisition's outcome depends on the input level, so the line is
    # scaled by its own rms rather than by the channel's fixed gain. 10 dB
    # below the limit leaves the peaks of the filtered 16QAM unclipped.
    components = np.stack([line.real, line.imag], axis=-1)
    limit = (1 << (channel.RX_W - 1)) - 1
    gain = limit * 10.0 ** (LEVEL_DB / 20.0) / np.sqrt(np.mean(components ** 2))
    quantized = fixed.saturate(fixed.round_float(gain * components), channel.RX_W)
    beats_count = quantized.shape[1] // (2 * case.spc)
    beats = np.zeros(beats_count, dtype=channel.beat_dtype(case.spc))
    beats["valid"] = True
    for number, name in enumerate(channel.BEAT_FIELDS):
        beats[name] = quantized[number].reshape(beats_count, 2 * case.spc, 2)
    return beats, truth


# =============================================================================
# Checks
# =============================================================================

def first_valid_errors(result, truth, spc):
    """Superframe, bit errors and bits of the first superframe emitted with
    valid segments."""
    errors = gen_top.segment_errors(result.packets, truth, spc)
    if not errors:
        return None, 0, 0
    first = min(superframe for superframe, _ in errors)
    wrong = [count for (superframe, _), count in errors.items() if superframe == first]
    return first, sum(wrong), len(wrong) * SEGMENT_BITS


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--phase", type=float, required=True, help="carrier phase in degrees")
    parser.add_argument("--retardance", type=float, default=0.0,
                        help="retardance d of the polarization rotation in degrees")
    parser.add_argument("--rotation", type=float, default=0.0,
                        help="rotation angle t in degrees")
    parser.add_argument("--azimuth", type=float, default=0.0,
                        help="azimuth f of the rotation in degrees")
    parser.add_argument("--reduced", action="store_true")
    args = parser.parse_args()

    started = time.time()
    case = gen_top.Case("clean", args.reduced)
    case.superframes = SUPERFRAMES

    # no rotation at all leaves the line of the carrier phase cases unchanged
    jones = None
    if args.retardance or args.rotation or args.azimuth:
        jones = channel.retarded_rotation(*np.deg2rad([args.retardance, args.rotation,
                                                       args.azimuth]))
    beats, truth = line_beats(case, args.seed, args.phase, jones)
    apb, _ = gen_top.accesses(case)
    result = gen_top.run_model(case, beats, [])
    packets = result.packets

    superframe, wrong, bits = first_valid_errors(result, truth, case.spc)
    errors = []
    if superframe is None:
        errors.append("no valid segment")
    if len(result.frm.streams) != 1:
        errors.append("the framer does not hold lock")
    good = [p for p in packets if p.good]
    if good and not all(p.good for p in packets[packets.index(good[0]):]):
        errors.append("a segment after acquisition is invalid")
    if superframe is not None:
        ber = wrong / bits
        later = [p for p in good if p.superframe > superframe]
        if jones is not None:
            print(f"gen_top_phase: retardance {args.retardance:g}, rotation {args.rotation:g}, "
                  f"azimuth {args.azimuth:g} degrees")
        print(f"gen_top_phase: phase {args.phase:g} degrees, first superframe with valid "
              f"segments {superframe}, {wrong} bit errors of {bits} (BER {ber:.2e}), "
              f"{len(later)} valid segments after it")
        if ber >= BER_LIMIT:
            errors.append(f"BER {ber:.2e} of the first valid superframe, limit {BER_LIMIT:g}")
        if not later:
            errors.append("no valid segment after the first valid superframe")
    for message in errors:
        print(f"gen_top_phase: {message}")

    gen_top.write_files(args.out, case, beats, apb, [packets, []], len(packets), None,
                        {"seed": args.seed, "random": (0, 0), "hold": (0, 0)})
    gen_top.write_monitor(args.out, [result])
    print(f"gen_top_phase: SYM_PER_CLK={case.spc}, {len(beats)} lines, {len(packets)} packets "
          f"({len(good)} valid), {time.time() - started:.1f} s")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
