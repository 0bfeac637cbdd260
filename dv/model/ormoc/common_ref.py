# =============================================================================
# common_ref.py : bit-exact CORDIC and reciprocal reference
# =============================================================================
"""Reference functions for orm_cordic and orm_recip.

Both work on Python integers, so any width is exact.  Right shifts of
negative values floor, as an arithmetic shift does.
"""

import math

ATAN_FRAC = 32
KINV_FRAC = 16


def _round_shift(value, shift):
    """floor(value / 2^shift + 1/2)."""
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def _saturate(value, width):
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    return max(low, min(high, value))


def _signed(value, width):
    value &= (1 << width) - 1
    if value >> (width - 1):
        value -= 1 << width
    return value


# =============================================================================
# CORDIC
# =============================================================================

def cordic_atan32():
    """atan(2^-i) in turns with 32 fraction bits, i = 0 to 31, rounded."""
    return [math.floor(math.atan(2.0 ** -i) / (2.0 * math.pi) * 2.0**ATAN_FRAC + 0.5)
            for i in range(32)]


def cordic_kinv(iterations):
    """1/K of `iterations` steps with 16 fraction bits, rounded."""
    gain = 1.0
    for i in range(iterations):
        gain *= math.sqrt(1.0 + 2.0 ** (-2 * i))
    return math.floor(2.0**KINV_FRAC / gain + 0.5)


class CordicConfig:
    """Parameters of one orm_cordic instance."""

    def __init__(self, rotate=False, in_w=16, out_w=None, out_frac=0, phase_w=16,
                 iterations=14, guard=4, gain_comp=False):
        self.rotate = bool(rotate)
        self.in_w = in_w
        self.out_w = in_w + 2 if out_w is None else out_w
        self.out_frac = out_frac
        self.phase_w = phase_w
        self.iterations = iterations
        self.guard = guard
        self.gain_comp = bool(gain_comp)
        if not 0 <= out_frac <= guard:
            raise ValueError("out_frac must lie in 0..guard")
        if not 1 <= iterations <= 32:
            raise ValueError("iterations must lie in 1..32")
        if not 3 <= phase_w <= 27:
            raise ValueError("phase_w must lie in 3..27")
        self.z_w = phase_w + 4
        atan32 = cordic_atan32()
        shift = ATAN_FRAC - self.z_w
        self.atan = [_round_shift(a, shift) for a in atan32[:iterations]]
        self.kinv = cordic_kinv(iterations)

    @property
    def latency(self):
        return self.iterations + 2 + (1 if self.gain_comp else 0)


def cordic(cfg, x, y, phase):
    """One orm_cordic result (o_x, o_y, o_phase) for inputs x, y, phase."""
    z_mod = 1 << cfg.z_w
    quarter = 1 << (cfg.z_w - 2)
    big_x = x << cfg.guard
    big_y = y << cfg.guard

    # Pre-rotation by whole quarter turns
    if cfg.rotate:
        quadrant = ((phase + (1 << (cfg.phase_w - 3))) >> (cfg.phase_w - 2)) & 3
        xi, yi = [(big_x, big_y), (-big_y, big_x), (-big_x, -big_y), (big_y, -big_x)][quadrant]
        residual = _signed(phase - (quadrant << (cfg.phase_w - 2)), cfg.phase_w)
        z = residual << 4
    else:
        if x >= 0:
            xi, yi, quadrant = big_x, big_y, 0
        elif y >= 0:
            xi, yi, quadrant = big_y, -big_x, 1
        else:
            xi, yi, quadrant = -big_y, big_x, 3
        z = ((phase << 4) + quadrant * quarter) % z_mod

    # Micro-rotations
    for i in range(cfg.iterations):
        if cfg.rotate:
            clockwise = z < 0
        else:
            clockwise = yi >= 0
        if clockwise:
            xi, yi = xi + (yi >> i), yi - (xi >> i)
            z += cfg.atan[i]
        else:
            xi, yi = xi - (yi >> i), yi + (xi >> i)
            z -= cfg.atan[i]
        if not cfg.rotate:
            z %= z_mod

    # Output rounding
    if cfg.gain_comp:
        xi *= cfg.kinv
        yi *= cfg.kinv
        shift = cfg.guard + KINV_FRAC - cfg.out_frac
    else:
        shift = cfg.guard - cfg.out_frac
    out_x = _saturate(_round_shift(xi, shift), cfg.out_w)
    out_y = _saturate(_round_shift(yi, shift), cfg.out_w)
    out_phase = ((z % z_mod + 8) % z_mod) >> 4
    return out_x, out_y, out_phase


# =============================================================================
# Reciprocal
# =============================================================================

class RecipConfig:
    """Parameters of one orm_recip instance."""

    def __init__(self, in_w=32, mant_w=16, table_bits=8, iterations=1):
        self.in_w = in_w
        self.mant_w = mant_w
        self.table_bits = table_bits
        self.iterations = iterations
        self.frac = mant_w - 1
        self.work_frac = mant_w + 2
        self.seed_frac = table_bits + 3
        if in_w < 2 or mant_w < 2 or iterations < 1:
            raise ValueError("in_w and mant_w must be 2 or more, iterations 1 or more")
        if not 1 <= table_bits <= self.work_frac:
            raise ValueError("table_bits must lie in 1..mant_w + 2")
        self.seeds = recip_seeds(table_bits)

    @property
    def latency(self):
        return 2 + 3 * self.iterations


def recip_seeds(table_bits):
    """Seed table: 1 / (midpoint of each interval), table_bits + 3 fraction bits."""
    seeds = []
    for k in range(1 << table_bits):
        num = 1 << (2 * table_bits + 4)
        den = (1 << (table_bits + 1)) + 2 * k + 1
        seeds.append((2 * num + den) // (2 * den))
    return seeds


def recip(cfg, d):
    """One orm_recip result (o_mant, o_exp, o_zero) for input d."""
    if d == 0:
        return 0, 0, 1
    exponent = d.bit_length() - 1
    lead_zeros = cfg.in_w - 1 - exponent
    norm = d << lead_zeros
    wf = cfg.work_frac
    if cfg.in_w - 1 >= wf:
        m = norm >> (cfg.in_w - 1 - wf)
    else:
        m = norm << (wf - cfg.in_w + 1)

    index = (m >> (wf - cfg.table_bits)) - (1 << cfg.table_bits)
    r = cfg.seeds[index]
    r_frac = cfg.seed_frac

    for n in range(1, cfg.iterations + 1):
        p = m * r
        p_frac = wf + r_frac
        if p >> (p_frac + 1):
            raise AssertionError("Newton product out of range")
        t = ((1 << (wf + 1)) - 1) - (p >> (p_frac - wf))
        q = r * t
        if n < cfg.iterations:
            r = _round_shift(q, r_frac)
            r_frac = wf
        else:
            mant = _round_shift(q, r_frac + wf - cfg.frac)
            mant = min(mant, (1 << cfg.mant_w) - 1)
    return mant, exponent, 0
