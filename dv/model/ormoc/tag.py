# =============================================================================
# tag.py : position tag of a beat as one hex word
# =============================================================================
"""The position tag that travels with every beat, packed as orm_tag_t.

Every stimulus and expected file writes a tag as the packed struct in one
hex word, most significant field first, and every testbench reads it back
with one task of its shared package.
"""

import math

import numpy as np

from . import frame

# =============================================================================
# Layout
# =============================================================================

FIELDS    = ("pre", "first", "last", "beat", "seg", "epoch", "matched", "good", "emit")
SEG_IDX_W = 7
EPOCH_W   = 2
CORNER_W  = 2
NUM_POL   = 2
HIST_SYM  = 2


def beat_width(sym_per_clk):
    return max(1, math.ceil(math.log2(frame.SEG_SYM // sym_per_clk)))


def width(sym_per_clk):
    return (6 + beat_width(sym_per_clk) + SEG_IDX_W + EPOCH_W
            + NUM_POL * (frame.PILOT_SYM + HIST_SYM) * CORNER_W)


# =============================================================================
# Packing
# =============================================================================

def _push(value, item, bits, name):
    item = int(item)
    if not 0 <= item < (1 << bits):
        raise ValueError(f"tag field {name} = {item} does not fit {bits} bits")
    return (value << bits) | item


def pack(sym_per_clk, fields, pilots, hist):
    """orm_tag_t as an int.  fields are the nine flags and counts in FIELDS
    order, pilots[pol][k] and hist[pol][k] corner codes (q_neg * 2 + i_neg),
    nested or flat, polarization X first, pilot k = 0 is symbol 93, hist
    k = 1 is symbol -1."""
    pilots = np.reshape(pilots, (NUM_POL, frame.PILOT_SYM)).tolist()
    hist = np.reshape(hist, (NUM_POL, HIST_SYM)).tolist()
    fields = [int(item) for item in fields]
    if len(fields) != len(FIELDS):
        raise ValueError(f"a tag has {len(FIELDS)} fields, got {len(fields)}")
    widths = (1, 1, 1, beat_width(sym_per_clk), SEG_IDX_W, EPOCH_W, 1, 1, 1)
    value = 0
    for name, bits, item in zip(FIELDS, widths, fields):
        value = _push(value, item, bits, name)

    # packed arrays, highest index first
    for pol in reversed(range(NUM_POL)):
        for k in reversed(range(frame.PILOT_SYM)):
            value = _push(value, pilots[pol][k], CORNER_W, "pilots")
    for pol in reversed(range(NUM_POL)):
        for k in reversed(range(HIST_SYM)):
            value = _push(value, hist[pol][k], CORNER_W, "hist")
    return value


def word(sym_per_clk, fields, pilots, hist):
    """The tag as it is written to every stimulus and expected file."""
    return f"{pack(sym_per_clk, fields, pilots, hist):x}"
