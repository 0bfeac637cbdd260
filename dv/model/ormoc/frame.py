# =============================================================================
# frame.py : superframe layout, pilots, preamble and Gray bits
# =============================================================================
"""Superframe content of both polarizations.

A superframe is the 64-symbol preamble followed by 128 segments of 96
symbols, the last three of each segment being pilots.  Symbol values are
complex 16QAM points with levels -3, -1, +1 and +3 per real dimension.
"""

from dataclasses import dataclass
from functools import lru_cache

import numpy as np

# =============================================================================
# Geometry
# =============================================================================

PRE_SYM    = 64
SEG_SYM    = 96
PILOT_SYM  = 3
DATA_SYM   = SEG_SYM - PILOT_SYM
SEG_PER_SF = 128
SF_SYM     = PRE_SYM + SEG_PER_SF * SEG_SYM

KIND_PREAMBLE = 0
KIND_DATA     = 1
KIND_PILOT    = 2

LEVELS = np.array([-3, -1, 1, 3])
OUTER  = 3

BITS_PER_SYM = 8

# Preamble LFSR x^9 + x^5 + 1 and the seeds recorded in the preamble table
PRE_LFSR_LEN  = 9
PRE_LFSR_TAPS = (1 << 8) | (1 << 4)
PRE_SEED_X    = 0x07F
PRE_SEED_Y    = 0x1D5

# Pilot PRBS defaults
PRBS_LEN    = 15
PRBS_TAPS   = 0x6000
PRBS_SEED_X = 0x2A5B
PRBS_SEED_Y = 0x1C3D


# =============================================================================
# LFSR and corners
# =============================================================================

@lru_cache(maxsize=64)
def _lfsr_bits_cached(length, taps, seed, count):
    mask = (1 << length) - 1
    taps &= mask
    state = seed & mask
    out = np.empty(count, dtype=np.uint8)
    for step in range(count):
        out[step] = (state >> (length - 1)) & 1
        feedback = bin(state & taps).count("1") & 1
        state = ((state << 1) | feedback) & mask
    out.flags.writeable = False
    return out


def lfsr_bits(length, taps, seed, count):
    """Output bits of the Fibonacci LFSR: out = r[L-1], r = (r << 1) | parity(r & taps)."""
    if not 2 <= length <= 31:
        raise ValueError(f"LFSR length {length} outside 2..31")
    if seed & ((1 << length) - 1) == 0:
        raise ValueError("LFSR seed must be nonzero")
    return _lfsr_bits_cached(length, taps, seed, count).copy()


def corners(bits):
    """Pairs of bits (I first) to outer corners, 0 -> +3 and 1 -> -3."""
    bits = np.asarray(bits).reshape(-1, 2)
    level = OUTER - 2 * OUTER * bits.astype(np.int64)
    return (level[:, 0] + 1j * level[:, 1]).astype(np.complex128)


def preamble(seed):
    """64 QPSK corners from the preamble LFSR started at seed."""
    return corners(lfsr_bits(PRE_LFSR_LEN, PRE_LFSR_TAPS, seed, 2 * PRE_SYM))


def pilots(length, taps, seed):
    """Pilot symbols of one superframe and polarization, shape (128, 3)."""
    bits = lfsr_bits(length, taps, seed, 2 * PILOT_SYM * SEG_PER_SF)
    return corners(bits).reshape(SEG_PER_SF, PILOT_SYM)


# =============================================================================
# Layout
# =============================================================================

def layout():
    """Kind, segment index (-1 in the preamble) and index within the segment
    or preamble for every position of a superframe."""
    position = np.arange(SF_SYM)
    body = position - PRE_SYM
    in_body = body >= 0
    segment = np.where(in_body, body // SEG_SYM, -1)
    index = np.where(in_body, body % SEG_SYM, position)
    kind = np.full(SF_SYM, KIND_PREAMBLE)
    kind[in_body] = KIND_DATA
    kind[in_body & (index >= DATA_SYM)] = KIND_PILOT
    return kind, segment, index


@dataclass(frozen=True)
class FrameConfig:
    """Pilot PRBS registers and preamble seeds of one superframe format."""

    prbs_len: int = PRBS_LEN
    prbs_taps: int = PRBS_TAPS
    prbs_seed_x: int = PRBS_SEED_X
    prbs_seed_y: int = PRBS_SEED_Y
    pre_seed_x: int = PRE_SEED_X
    pre_seed_y: int = PRE_SEED_Y

    def known(self):
        """Known symbols of a superframe per polarization, zero at data."""
        return _known_template(self)


@lru_cache(maxsize=16)
def _known_template(config):
    kind, _, _ = layout()
    templates = []
    for pre_seed, prbs_seed in ((config.pre_seed_x, config.prbs_seed_x),
                                (config.pre_seed_y, config.prbs_seed_y)):
        template = np.zeros(SF_SYM, dtype=np.complex128)
        template[:PRE_SYM] = preamble(pre_seed)
        template[kind == KIND_PILOT] = pilots(config.prbs_len, config.prbs_taps,
                                              prbs_seed).ravel()
        template.flags.writeable = False
        templates.append(template)
    return tuple(templates)


# =============================================================================
# Symbol streams
# =============================================================================

@dataclass
class SymbolStream:
    """A window of consecutive symbols over repeated superframes."""

    x: np.ndarray           # complex levels, polarization X
    y: np.ndarray           # complex levels, polarization Y
    superframe: np.ndarray  # (first_position + n) // 12352
    position: np.ndarray    # (first_position + n) % 12352
    kind: np.ndarray        # KIND_PREAMBLE, KIND_DATA or KIND_PILOT
    segment: np.ndarray     # segment index, -1 in the preamble
    index: np.ndarray       # index within the segment or preamble


def stream_symbols(rng, first_position, count, config=FrameConfig(),
                   data_levels=LEVELS):
    """Symbols from superframe position first_position on, count of them.

    Data symbols are drawn from data_levels per real dimension, independently
    on X and Y.  Superframe 0 covers positions 0 to 12351, so a negative
    first_position starts inside superframe -1.
    """
    absolute = first_position + np.arange(count)
    superframe = absolute // SF_SYM
    position = absolute % SF_SYM
    kind_table, segment_table, index_table = layout()
    kind = kind_table[position]

    data_levels = np.asarray(data_levels)
    draw = data_levels[rng.integers(0, len(data_levels), size=(4, count))]
    x = (draw[0] + 1j * draw[1]).astype(np.complex128)
    y = (draw[2] + 1j * draw[3]).astype(np.complex128)

    known_x, known_y = config.known()
    fixed = kind != KIND_DATA
    x[fixed] = known_x[position[fixed]]
    y[fixed] = known_y[position[fixed]]
    return SymbolStream(x=x, y=y, superframe=superframe, position=position, kind=kind,
                        segment=segment_table[position], index=index_table[position])


# =============================================================================
# Gray bits
# =============================================================================

def level_bits(level):
    """Gray bits (b0, b1) of PAM4 levels, last axis of size 2.

    -3 -> 00, -1 -> 01, +1 -> 11, +3 -> 10: b0 is set for positive levels and
    b1 for inner levels.
    """
    level = np.asarray(level)
    b0 = level > 0
    b1 = np.abs(level) < 2
    return np.stack([b0, b1], axis=-1).astype(np.uint8)


def bits_level(b0, b1):
    """PAM4 level of Gray bits."""
    b0 = np.asarray(b0, dtype=np.int64)
    b1 = np.asarray(b1, dtype=np.int64)
    magnitude = np.where(b1 == 1, 1, 3)
    return np.where(b0 == 1, magnitude, -magnitude)


def symbol_bits(x, y):
    """Eight bits per dual-polarization symbol, shape (N, 8), in the order
    X I b0, X I b1, X Q b0, X Q b1, Y I b0, Y I b1, Y Q b0, Y Q b1."""
    x = np.asarray(x)
    y = np.asarray(y)
    parts = [level_bits(np.rint(component).astype(np.int64))
             for component in (x.real, x.imag, y.real, y.imag)]
    return np.concatenate(parts, axis=-1)
