# =============================================================================
# llr.py : bit LLRs, output beats and TKEEP
# =============================================================================
"""Bit LLRs of orm_llr from the symbol metrics of orm_bcjr, their packing
into AXI4-Stream beats, the LLR scale banks, TUSER and the output FIFO's drop
rule.
"""

import numpy as np

from . import fixed
from . import frame

LLR_W          = 6
LLR_MAX        = 31
LLR_SCALE_W    = 8
LLR_SCALE_FRAC = 6
LLR_PER_SYM    = frame.BITS_PER_SYM


# =============================================================================
# LLRs
# =============================================================================

def metric_differences(symbol_metrics):
    """L0 and L1 of symbol metrics (..., 4), shape (..., 2)."""
    sm = np.asarray(symbol_metrics, dtype=np.int64)
    low = np.minimum(sm[..., 0], sm[..., 1])
    high = np.minimum(sm[..., 2], sm[..., 3])
    outer = np.minimum(sm[..., 0], sm[..., 3])
    inner = np.minimum(sm[..., 1], sm[..., 2])
    return np.stack([high - low, inner - outer], axis=-1)


def bit_llrs(symbol_metrics, llr_scale):
    """6-bit LLRs of b0 and b1, shape (..., 2); llr_scale is K, unsigned 8
    bits with 6 fraction bits, scalar or broadcast against the leading axes."""
    scale = np.asarray(llr_scale, dtype=np.int64)
    if np.any((scale < 0) | (scale >= 1 << LLR_SCALE_W)):
        raise ValueError("LLR scale outside its format")
    scaled = scale[..., None] * metric_differences(symbol_metrics)
    return np.clip(fixed.round_shift(scaled, LLR_SCALE_FRAC), -LLR_MAX, LLR_MAX)


def symbol_llrs(symbol_metrics, llr_scale):
    """The eight LLRs of every symbol in beat order, shape (96, 8), from the
    symbol metrics of one segment, shape (4, 96, 4) as [dim][step][level]."""
    llrs = bit_llrs(symbol_metrics, llr_scale)
    return np.asarray(llrs).transpose(1, 0, 2).reshape(-1, LLR_PER_SYM)


# =============================================================================
# Output beats
# =============================================================================

def beats_per_segment(sym_per_clk):
    return -(-frame.DATA_SYM // sym_per_clk)


def segment_beats(llrs, sym_per_clk):
    """TDATA, TKEEP and TLAST of every output beat of one segment.

    llrs  (96, 8) LLRs of the segment in beat order; pilots are removed here
    Returns a list of (tdata, tkeep, tlast) with tdata and tkeep as ints.
    """
    llrs = np.asarray(llrs, dtype=np.int64)
    data_w = LLR_W * LLR_PER_SYM * sym_per_clk
    keep_w = data_w // 8
    count = beats_per_segment(sym_per_clk)
    beats = []
    for beat in range(count):
        first = beat * sym_per_clk
        last = min(first + sym_per_clk, frame.DATA_SYM)
        tdata = 0
        for position, value in enumerate(llrs[first:last].ravel()):
            tdata |= (int(value) & ((1 << LLR_W) - 1)) << (LLR_W * position)
        valid_bytes = LLR_W * LLR_PER_SYM * (last - first) // 8
        tkeep = (1 << valid_bytes) - 1 if valid_bytes < keep_w else (1 << keep_w) - 1
        beats.append((tdata, tkeep, beat == count - 1))
    return beats


# =============================================================================
# Output FIFO
# =============================================================================

FIFO_SEGMENTS   = 4
TUSER_SEG_SHIFT = 1
TUSER_INVALID   = 8
TUSER_DROPPED   = 9


def fifo_beats(sym_per_clk):
    return FIFO_SEGMENTS * beats_per_segment(sym_per_clk)


def segment_fits(held, sym_per_clk):
    """Drop rule: a segment is written when the beats held at the start of
    the clock of its first write leave room for the whole segment."""
    return held <= fifo_beats(sym_per_clk) - beats_per_segment(sym_per_clk)


def tuser(segment, good, dropped):
    return ((int(segment == 0)) | (int(segment) << TUSER_SEG_SHIFT)
            | (int(not good) << TUSER_INVALID) | (int(bool(dropped)) << TUSER_DROPPED))


def beat_scales(valid, epochs, committed):
    """K used by every input line under the two-bank rule.

    A valid beat whose epoch differs from the previous valid beat's, or the
    first valid beat, loads bank epoch[0] from the committed scale of its
    line.  Lines without a valid beat get -1.
    """
    banks = [0, 0]
    previous = None
    scales = np.full(len(valid), -1, dtype=np.int64)
    for line, (is_valid, epoch, scale) in enumerate(zip(valid, epochs, committed)):
        if not is_valid:
            continue
        if previous is None or epoch != previous:
            banks[epoch & 1] = int(scale)
            previous = epoch
        scales[line] = banks[epoch & 1]
    return scales


def engine_drop_marks(first_lines, pulse_lines):
    """Whether an engine drop pulse marks each emitted segment: a pulse marks
    the first segment whose first beat is at the input on its clock or
    later, so segment i takes the pulses after segment i-1's first beat up to
    and including its own."""
    first_lines = np.asarray(first_lines)
    pulse_lines = np.sort(np.asarray(pulse_lines, dtype=np.int64))
    upper = np.searchsorted(pulse_lines, first_lines, side="right")
    lower = np.concatenate([[0], upper[:-1]])
    return upper > lower
