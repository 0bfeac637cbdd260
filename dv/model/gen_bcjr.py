#!/usr/bin/env python3
# =============================================================================
# gen_bcjr.py : stimulus and expected beats of the orm_bcjr testbench
# =============================================================================
"""Writes the files that tb_orm_bcjr reads, one value a token, decimal but
for the tag word.

meta.txt    SYM_PER_CLK, stimulus lines, bank writes, output beats,
            segments, truth checks (bit 0: only the sent level has a zero
            symbol metric, bit 1: the decision is the sent level)
stim.txt    one line a clock: valid, the tag word, then i_sym[pol][m] re and
            im for pol 0 and 1
banks.txt   one line a bank write, applied before the stimulus line it
            names: line, bank, three_tap, then h[0] h[1] h[2] scale for
            dimensions 0 to 3
expect.txt  one line an output beat: segment count, beat, the tag word as in
            stim.txt, o_symm[dim][m][level] for dim 0 to 3, then
            o_dec[dim][m] for dim 0 to 3
truth.txt   one line an output beat: the level index sent, [dim][m]

The process exits with status 1 when a check of the model fails.
"""

import argparse
import pathlib
import sys
from dataclasses import dataclass

import numpy as np

from ormoc import bcjr
from ormoc import detect_float
from ormoc import fixed
from ormoc import frame
from ormoc import llr
from ormoc import tag

# =============================================================================
# Builds and cases
# =============================================================================

BUILDS = {
    "full":    {"sym_per_clk": 8, "engines_per_dim": 10},
    "reduced": {"sym_per_clk": 2, "engines_per_dim": 3},
}

# first segment index, segment count and first epoch of each case
CASES = {
    ("traffic", "full"):    (0, 300, 2),
    ("traffic", "reduced"): (110, 160, 3),
    ("r1", "full"):         (100, 60, 1),
    ("r1", "reduced"):      (116, 24, 0),
    ("stress", "full"):     (64, 160, 3),
    ("stress", "reduced"):  (116, 40, 1),
    ("dec", "full"):        (100, 60, 1),
    ("dec", "reduced"):     (116, 40, 0),
}

EPOCHS        = 4
TAG_TOKENS    = 1
GAP_MAX       = 4
TRAFFIC_SIGMA = (0.2, 0.45)
TRAFFIC_GAIN  = (4.0, 16.0)
R1_TAPS       = (1.0, 0.5, 0.25)
DEC_TAPS_2    = (1.0, 0.5, 0.0)
DEC_SCALE     = (2.0, 32.0)
LLR_SCALE     = 64

# The largest error of the rounded branch metrics over two paths of 96 steps.
# A float LLR beyond it must have the sign of the integer one.
FLOAT_MARGIN = 96.0


# =============================================================================
# Plan
# =============================================================================

@dataclass
class Piece:
    epoch: int
    first: int
    count: int


def plan(first_segment, count, first_epoch):
    pieces = []
    superframe = 0
    segment = first_segment
    while count > 0:
        take = min(count, frame.SEG_PER_SF - segment)
        pieces.append(Piece((first_epoch + superframe) % EPOCHS, segment, take))
        count -= take
        superframe += 1
        segment = 0
    return pieces


# =============================================================================
# Target sets
# =============================================================================

def traffic_targets(rng, pieces):
    three_tap = bool(rng.integers(0, 2))
    targets = []
    sigmas = []
    for _ in pieces:
        sigma = rng.uniform(*TRAFFIC_SIGMA, bcjr.NUM_DIM)
        gain = rng.uniform(*TRAFFIC_GAIN)
        targets.append(bcjr.random_target(rng, three_tap, sigma, gain))
        sigmas.append(sigma)
        three_tap = not three_tap
    return targets, np.array(sigmas)


def r1_targets(rng, pieces):
    targets = []
    for _ in pieces:
        taps = bcjr.quantize_taps(np.tile(R1_TAPS, (bcjr.NUM_DIM, 1)))
        scale = rng.integers(1 << bcjr.SCALE_FRAC, 1 << bcjr.SCALE_W, bcjr.NUM_DIM)
        targets.append(bcjr.TargetSet(True, taps, scale))
    return targets, None


def dec_targets(rng, pieces):
    """The R1 target and its 2-tap cut in turn, at a random scale per
    dimension."""
    targets = []
    three_tap = True
    for _ in pieces:
        taps = R1_TAPS if three_tap else DEC_TAPS_2
        taps = bcjr.quantize_taps(np.tile(taps, (bcjr.NUM_DIM, 1)))
        scale = rng.uniform(*DEC_SCALE, bcjr.NUM_DIM)
        scale = fixed.quantize(scale, bcjr.SCALE_FRAC, bcjr.SCALE_W, signed=False)
        targets.append(bcjr.TargetSet(three_tap, taps, scale))
        three_tap = not three_tap
    return targets, None


def stress_targets(rng, pieces):
    """Rail taps and a full scale in dimension 0, random full-range taps in
    1, the R1 target at a random scale in 2 and a tiny scale in 3, where
    nearly every branch metric is zero and ties are everywhere."""
    low, high = fixed.limits(bcjr.TGT_W)
    scale_top = (1 << bcjr.SCALE_W) - 1
    targets = []
    three_tap = True
    for _ in pieces:
        rail = rng.choice([low, high], size=3)
        taps = np.stack([rail,
                         rng.integers(low, high + 1, 3),
                         bcjr.quantize_taps(np.array(R1_TAPS)),
                         rng.integers(low, high + 1, 3)])
        scale = np.array([scale_top, scale_top, rng.integers(1, scale_top + 1),
                          rng.integers(1, 4)])
        targets.append(bcjr.TargetSet(three_tap, taps, scale))
        three_tap = not three_tap
    return targets, None


def garbage_target(rng):
    low, high = fixed.limits(bcjr.TGT_W)
    return bcjr.TargetSet(bool(rng.integers(0, 2)),
                          rng.integers(low, high + 1, (bcjr.NUM_DIM, 3)),
                          rng.integers(0, 1 << bcjr.SCALE_W, bcjr.NUM_DIM))


# =============================================================================
# Segments
# =============================================================================

def segment_samples(rng, case, levels, targets, sigmas):
    """Samples of every segment; targets and sigmas hold the target set and
    the noise of each segment."""
    count = len(levels)
    taps = np.stack([target.real_taps() for target in targets])
    if case in ("r1", "dec"):
        return bcjr.channel(levels, taps, np.zeros((count, bcjr.NUM_DIM)), rng)
    if case == "traffic":
        return bcjr.channel(levels, taps, sigmas, rng)

    # stress: per segment and dimension one of rail, uniform, heavy noise or clean
    low, high = fixed.limits(bcjr.SYM_W)
    style = rng.integers(0, 4, (count, bcjr.NUM_DIM))
    rail = np.where(rng.integers(0, 2, (count, bcjr.NUM_DIM, bcjr.SEG_SYM)) == 1, high, low)
    uniform = rng.integers(low, high + 1, (count, bcjr.NUM_DIM, bcjr.SEG_SYM))
    noisy = bcjr.channel(levels, taps, np.full((count, bcjr.NUM_DIM), 2.0), rng)
    clean = bcjr.channel(levels, taps, np.zeros((count, bcjr.NUM_DIM)), rng)
    choices = np.stack([rail, uniform, noisy, clean])
    return np.take_along_axis(choices, style[None, :, :, None], axis=0)[0]


# =============================================================================
# Stream
# =============================================================================

def tag_tokens(sym_per_clk, pre, first, last, beat, segment, epoch, matched, good, emit, pilots,
               hist):
    return [tag.word(sym_per_clk, [pre, first, last, beat, segment, epoch, matched, good, emit],
                     pilots, hist)]


def build_stream(rng, build, pieces, segments, gap_probability):
    """Stimulus lines, the line of every segment's first beat, and the lines
    where each piece's segments start and end."""
    sym_per_clk = build["sym_per_clk"]
    seg_beats = bcjr.SEG_SYM // sym_per_clk
    pre_beats = frame.PRE_SYM // sym_per_clk
    sym_low, sym_high = fixed.limits(bcjr.SYM_W)
    lines = []
    segment_lines = []

    def bubbles():
        if rng.random() < gap_probability:
            for _ in range(int(rng.integers(1, GAP_MAX + 1))):
                garbage = tag_tokens(sym_per_clk, *rng.integers(0, 2, 3),
                                     rng.integers(0, seg_beats),
                                     rng.integers(0, frame.SEG_PER_SF), rng.integers(0, EPOCHS),
                                     *rng.integers(0, 2, 3),
                                     rng.integers(0, 4, (bcjr.NUM_POL, bcjr.PILOT_SYM)),
                                     rng.integers(0, 4, (bcjr.NUM_POL, 2)))
                samples = rng.integers(sym_low, sym_high + 1, 4 * sym_per_clk)
                lines.append([0] + garbage + list(samples))

    index = 0
    for piece in pieces:
        matched = int(rng.random() < 0.9)
        if piece.first == 0:
            for beat in range(pre_beats):
                bubbles()
                tokens = tag_tokens(sym_per_clk, 1, int(beat == 0), int(beat == pre_beats - 1),
                                    beat, 0, piece.epoch, matched, 1, 1,
                                    np.zeros((bcjr.NUM_POL, bcjr.PILOT_SYM), np.int64),
                                    np.zeros((bcjr.NUM_POL, 2), np.int64))
                samples = rng.integers(-4 * 64, 4 * 64, 4 * sym_per_clk)
                lines.append([1] + tokens + list(samples))
        for segment in range(piece.first, piece.first + piece.count):
            good = int(rng.random() < 0.8)
            emit = int(rng.random() < 0.9)
            for beat in range(seg_beats):
                bubbles()
                if beat == 0:
                    segment_lines.append(len(lines))
                tokens = tag_tokens(sym_per_clk, 0, int(beat == 0), int(beat == seg_beats - 1),
                                    beat, segment, piece.epoch, matched, good, emit,
                                    segments.pilots[index], segments.hist[index])
                steps = slice(beat * sym_per_clk, (beat + 1) * sym_per_clk)
                # [pol][m][re, im] from dimensions (X I, X Q, Y I, Y Q)
                samples = segments.samples[index, :, steps].reshape(
                    bcjr.NUM_POL, 2, sym_per_clk).transpose(0, 2, 1)
                lines.append([1] + tokens + list(samples.ravel()))
            index += 1
    return lines, segment_lines


def bank_writes(rng, build, pieces, targets, segment_lines):
    """Writes of i_tgt_bank that follow the target unit's rule.

    A bank is rewritten only while no segment of an epoch with its LSB is in
    flight: from 2 * ENGINES_PER_DIM segments into the piece before its epoch
    until the first segment of that epoch.  Garbage goes in first, so a
    detector that reads the bank late or uses the wrong one fails.
    """
    guard = 2 * build["engines_per_dim"]
    writes = [(0, pieces[0].epoch % 2, targets[0]),
              (0, 1 - pieces[0].epoch % 2, garbage_target(rng))]
    first = 0
    for number, piece in enumerate(pieces[:-1]):
        if piece.count <= guard:
            raise ValueError("a piece must be longer than the bank guard")
        start = segment_lines[first + guard]
        stop = segment_lines[first + piece.count]
        bank = pieces[number + 1].epoch % 2
        times = np.sort(rng.integers(start, stop, 3))
        writes.append((int(times[0]), bank, garbage_target(rng)))
        writes.append((int(times[1]), bank, garbage_target(rng)))
        writes.append((int(times[2]), bank, targets[number + 1]))
        first += piece.count
    return sorted(writes, key=lambda write: write[0])


# =============================================================================
# Model checks
# =============================================================================

def check_modulo(inputs, result):
    spread = int(max(result.candidate_spread.max(), result.state_spread.max()))
    print(f"gen_bcjr: widest candidate spread {int(result.candidate_spread.max())}, "
          f"state spread {int(result.state_spread.max())}")
    if spread >= bcjr.MODULO_SPREAD:
        return f"spread {spread} reaches 2^11"
    if not np.array_equal(bcjr.modulo_metrics(*inputs), result.symbol_metrics):
        return "12-bit modulo metrics differ from the exact ones"
    return None


def check_float(inputs, result):
    """Sign consistency with the floating-point max-log-MAP (R3).

    Items that share taps are detected together.
    """
    samples, hist, pilots, taps, scale, three_tap = inputs
    differences = llr.metric_differences(result.symbol_metrics)[:, :bcjr.DATA_SYM]
    memory = np.where(three_tap, 2, 1)
    mismatches = 0
    worst = 0.0
    groups = {}
    for item in np.flatnonzero(scale > 0):
        key = (int(memory[item]),) + tuple(taps[item, :memory[item] + 1])
        groups.setdefault(key, []).append(item)
    for key, chosen in groups.items():
        chosen = np.array(chosen)
        group_memory = key[0]
        start = bcjr.LEVELS[np.stack([hist[chosen, 1], hist[chosen, 0]], axis=1)]
        known = np.zeros((len(chosen), bcjr.SEG_SYM), dtype=np.int64)
        known[:, bcjr.DATA_SYM:] = bcjr.LEVELS[pilots[chosen]]
        noise_var = 2.0 ** bcjr.SCALE_FRAC / (2.0 * scale[chosen])
        reference = detect_float.max_log_map(
            samples[chosen] / 2.0 ** bcjr.SYM_FRAC,
            np.array(key[1:]) / 2.0 ** bcjr.TGT_FRAC, noise_var,
            start=start[:, :group_memory], known=known)[:, :bcjr.DATA_SYM]
        wrong = np.sign(reference) != np.sign(differences[chosen])
        mismatches += int(np.count_nonzero(wrong))
        if np.any(wrong):
            worst = max(worst, float(np.max(np.abs(reference[wrong]))))
    print(f"gen_bcjr: float max-log-MAP sign mismatches {mismatches} of "
          f"{differences.size}, largest float LLR among them {worst:.2f}")
    if worst > FLOAT_MARGIN:
        return f"sign mismatch at a float LLR of {worst:.2f}"
    return None


def check_r1(levels, result):
    """No symbol error and every LLR sign right on noise-free segments."""
    sent = levels[:, :, 2:].reshape(-1, bcjr.SEG_SYM)
    metrics = result.symbol_metrics
    chosen = np.argmin(metrics, axis=2)
    errors = int(np.count_nonzero(chosen != sent))
    bits = frame.level_bits(bcjr.LEVELS[sent])
    llrs = llr.bit_llrs(metrics, LLR_SCALE)
    wrong = int(np.count_nonzero((llrs > 0) != (bits == 0)) + np.count_nonzero(llrs == 0))
    print(f"gen_bcjr: R1 symbol errors {errors}, LLR sign errors {wrong}")
    if errors or wrong:
        return "R1 noise-free segments not detected exactly"
    return None


def check_dec(levels, result):
    """Every decision of a noise-free segment is the symbol sent (R22)."""
    sent = levels[:, :, 2:].reshape(-1, bcjr.SEG_SYM)
    chosen = bcjr.decisions(result.symbol_metrics)
    errors = int(np.count_nonzero(chosen[:, :bcjr.DATA_SYM] != sent[:, :bcjr.DATA_SYM]))
    margin = int(np.min(np.sort(result.symbol_metrics[:, :bcjr.DATA_SYM], axis=2)[:, :, 1]))
    print(f"gen_bcjr: decision errors {errors} of {sent[:, :bcjr.DATA_SYM].size} data symbols, "
          f"smallest second metric {margin}")
    if errors or not np.array_equal(chosen, sent):
        return "noise-free decisions differ from the symbols sent"

    # a tie would leave the result to the tie rule
    if margin == 0:
        return "a noise-free data symbol has two zero metrics"
    return None


# =============================================================================
# Files
# =============================================================================

def write_lines(path, rows):
    with open(path, "w", encoding="ascii") as handle:
        for row in rows:
            handle.write(" ".join(value if isinstance(value, str) else str(int(value))
                                  for value in row) + "\n")


def expected_rows(build, lines, segment_lines, metrics, decided):
    sym_per_clk = build["sym_per_clk"]
    seg_beats = bcjr.SEG_SYM // sym_per_clk
    rows = []
    for number, line in enumerate(segment_lines):
        beat = 0
        while beat < seg_beats:
            if lines[line][0] == 1:
                tokens = lines[line][1:1 + TAG_TOKENS]
                steps = slice(beat * sym_per_clk, (beat + 1) * sym_per_clk)
                rows.append([number, beat] + tokens + list(metrics[number, :, steps].ravel())
                            + list(decided[number, :, steps].ravel()))
                beat += 1
            line += 1
    return rows


def truth_rows(build, levels):
    sym_per_clk = build["sym_per_clk"]
    rows = []
    for segment in levels[:, :, 2:]:
        for beat in range(bcjr.SEG_SYM // sym_per_clk):
            rows.append(list(segment[:, beat * sym_per_clk:(beat + 1) * sym_per_clk].ravel()))
    return rows


def bank_rows(writes):
    rows = []
    for line, bank, target in writes:
        fields = np.concatenate([target.taps, target.scale[:, None]], axis=1)
        rows.append([line, bank, int(target.three_tap)] + list(fields.ravel()))
    return rows


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build", choices=sorted(BUILDS), default="full")
    parser.add_argument("--case", choices=("traffic", "r1", "stress", "dec"), default="traffic")
    parser.add_argument("--gaps", type=float, default=0.0,
                        help="probability of a bubble run before a beat")
    parser.add_argument("--segments", type=int, help="override the segment count")
    parser.add_argument("--no-float", action="store_true",
                        help="skip the floating-point comparison")
    args = parser.parse_args()

    build = BUILDS[args.build]
    first_segment, count, first_epoch = CASES[(args.case, args.build)]
    count = args.segments or count
    pieces = plan(first_segment, count, first_epoch)

    # data, bank contents and bubbles draw from separate streams, so the
    # same seed gives the same segments with or without bubbles
    data_seed, gap_seed, bank_seed = np.random.SeedSequence(args.seed).spawn(3)
    rng = np.random.default_rng(data_seed)
    make_targets = {"traffic": traffic_targets, "r1": r1_targets,
                    "stress": stress_targets, "dec": dec_targets}[args.case]
    targets, sigmas = make_targets(rng, pieces)
    piece_of_segment = np.repeat(np.arange(len(pieces)), [piece.count for piece in pieces])
    segment_targets = [targets[number] for number in piece_of_segment]
    segment_sigmas = None if sigmas is None else sigmas[piece_of_segment]

    first_hist = (bcjr.preamble_hist() if first_segment == 0
                  else rng.choice([bcjr.LEVEL_M3, bcjr.LEVEL_P3], (bcjr.NUM_DIM, 2)))
    data_levels = [bcjr.LEVEL_M3, bcjr.LEVEL_P3] if args.case == "r1" else range(4)
    levels = bcjr.random_levels(rng, count, first_hist, data_levels)
    samples = segment_samples(rng, args.case, levels, segment_targets, segment_sigmas)
    segments = bcjr.make_segments(levels, samples)

    inputs = bcjr.items(segments, segment_targets)
    result = bcjr.detect(*inputs)
    metrics = result.symbol_metrics.reshape(count, bcjr.NUM_DIM, bcjr.SEG_SYM,
                                            bcjr.PAM_LEVELS)
    decided = bcjr.decisions(metrics)

    # model checks
    wrapped_items = result.forward_peak > (1 << bcjr.SM_W) - 1
    wrapped = int(np.count_nonzero(np.any(wrapped_items.reshape(count, bcjr.NUM_DIM), axis=1)))
    print(f"gen_bcjr: {args.case} {args.build}, {count} segments, seed {args.seed}")
    print(f"gen_bcjr: segments whose forward metric passes 4095: {wrapped} "
          f"(largest {int(result.forward_peak.max())})")
    failures = [check_modulo(inputs, result)]
    if args.case == "stress" and wrapped == 0:
        failures.append("no forward metric wraps in the adversarial case")
    if args.case == "r1":
        failures.append(check_r1(levels, result))
    if args.case in ("r1", "dec"):
        failures.append(check_dec(levels, result))
    if args.case in ("traffic", "r1") and not args.no_float:
        failures.append(check_float(inputs, result))

    # stream and files
    gap_rng = np.random.default_rng(gap_seed)
    lines, segment_lines = build_stream(gap_rng, build, pieces, segments, args.gaps)
    writes = bank_writes(np.random.default_rng(bank_seed), build, pieces, targets,
                         segment_lines)
    expected = expected_rows(build, lines, segment_lines, metrics, decided)

    args.out.mkdir(parents=True, exist_ok=True)
    check_truth = {"r1": 3, "dec": 2}.get(args.case, 0)
    write_lines(args.out / "meta.txt", [[build["sym_per_clk"], len(lines), len(writes),
                                         len(expected), count, check_truth]])
    write_lines(args.out / "stim.txt", lines)
    write_lines(args.out / "banks.txt", bank_rows(writes))
    write_lines(args.out / "expect.txt", expected)
    write_lines(args.out / "truth.txt", truth_rows(build, levels))
    print(f"gen_bcjr: {len(lines)} input lines, {len(writes)} bank writes, "
          f"{len(expected)} output beats in {args.out}")

    failures = [failure for failure in failures if failure]
    for failure in failures:
        print(f"gen_bcjr: model check failed: {failure}", file=sys.stderr)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
