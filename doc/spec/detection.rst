Detection and bit LLRs
======================

This section defines what ``orm_bcjr`` and ``orm_llr`` compute. The engine's
schedule, RAMs and modulo arithmetic are implementation; the values below are
what every engine must produce, bit for bit.

Inputs of one segment and dimension
-----------------------------------

Each segment is detected separately in each real dimension (X I, X Q, Y I,
Y Q, indices 0 to 3). For one segment and dimension the detector takes:

* the 96 rotated samples ``Y[n]``, ``n`` = 0 to 95, as integers of the symbol
  format (``SYM_W`` = 12 bits, ``SYM_FRAC`` = 6 fraction bits);
* the two known symbols before the segment, ``a[-2]`` and ``a[-1]`` (tag field
  ``hist``: the last two pilots of the previous segment, or the last two
  preamble symbols for segment 0);
* the three pilots ``a[93]``, ``a[94]``, ``a[95]`` (tag field ``pilots``);
* the target set of the segment's epoch: taps ``H[0]``, ``H[1]``, ``H[2]`` as
  integers of the target format (10 bits, 7 fraction bits), the scale ``S``
  (unsigned 16 bits, 10 fraction bits) of the dimension, and the state count
  (16 states for the 3-tap target, 4 for the 2-tap target, where ``H[2]`` is
  not used).

A corner component maps to the level -3 when its bit is set and +3 when clear.
The dimension's component of a corner is its I bit for X I and Y I and its Q
bit for X Q and Y Q. Levels are indexed ``L(-3) = 0``, ``L(-1) = 1``,
``L(+1) = 2`` and ``L(+3) = 3``.

Trellis
-------

With the 3-tap target the state before step ``n`` is ``s[n] = (a[n-1],
a[n-2])`` with index ``4 L(a[n-1]) + L(a[n-2])``. Step ``n`` with symbol
``a[n]`` leads to ``s[n+1] = (a[n], a[n-1])``. With the 2-tap target the state
is ``s[n] = a[n-1]`` with index ``L(a[n-1])``. The start state ``s[0]`` follows
from ``hist`` and the end state ``s[96]`` from the pilots. At the pilot steps
93, 94 and 95 only the branch with ``a[n]`` equal to the pilot is allowed.

A state is forward-valid at time ``n`` when it can be reached from ``s[0]`` by
allowed branches, and backward-valid when ``s[96]`` can be reached from it by
allowed branches. Only valid states and allowed branches take part in any
minimum below.

Branch metric
-------------

For step ``n`` and a branch with symbols ``a[n]``, ``a[n-1]``, ``a[n-2]`` the
target output and the distance, both with 7 fraction bits, are::

    YH = H[0] a[n] + H[1] a[n-1] + H[2] a[n-2]      (H[2] term only for 3 taps)
    D  = 2 Y[n] - YH

and the branch metric is the rounded, saturated square::

    G = min(511, floor((S * D * D + 2^23) / 2^24))

``G`` is never negative and fits ``BM_W`` = 9 bits.

Recursions and symbol metrics
-----------------------------

The forward metrics are ``A[0][s[0]] = 0`` and ``A[n+1][t]`` = the minimum over
forward-valid ``s`` and allowed ``a`` with ``s -> t`` of ``A[n][s] + G``. The
backward metrics are ``B[96][s[96]] = 0`` and ``B[n][s]`` = the minimum over
allowed ``a`` with ``s -> t`` and ``t`` backward-valid at ``n+1`` of
``B[n+1][t] + G``. For every step ``n`` = 0 to 95 and level index ``l``::

    M[n][l] = min over s, a = level l, s -> t, of  A[n][s] + G + B[n+1][t]

where ``s`` is forward-valid at ``n`` and ``t`` backward-valid at ``n+1``.
A level with no such branch (a level other than the pilot at a pilot step)
has no metric. With ``m`` the smallest metric of the step, the four symbol
metrics written out are::

    SM[n][l] = min(1023, M[n][l] - m)        (1023 for a level with no metric)

``SM`` is unsigned and ``SYMM_W`` = 10 bits wide. The values above are exact
integers. The hardware reaches them with 12-bit modulo state metrics that are
never normalized: the forward and backward metrics of each step are
re-referenced to the lowest-numbered valid state of that step (the 12-bit
modulo difference read as signed) before they are added, which is exact
because every spread of valid candidate sums stays below ``2^11``. The model
may use unbounded integers.

Hard decisions
--------------

The hard decision of symbol ``n`` is the level index ``l`` of its smallest
symbol metric ``SM[n][l]``. The metrics are costs, so the smallest is the most
likely level. When several levels share the smallest metric, the lowest level
index is taken. At a pilot step the decision is the pilot. ``orm_bcjr`` gives
the decisions of a beat in the same clock as its symbol metrics and tag, so
``orm_tap`` can take them ahead of the output FIFO. The following table gives
the port.

============ ==== ================================== =======================================
Port         Dir  Type                               Meaning
============ ==== ================================== =======================================
``o_dec``    out  ``orm_dec_vec_t [NUM_DIM-1:0]``    Decision ``[dim][m]`` of symbol ``m`` of
                                                     the beat, valid with ``o_valid``
============ ==== ================================== =======================================

Bit LLRs
--------

The two Gray bits of a real symbol are ``b0`` (set for +1 and +3) and ``b1``
(set for -1 and +1), so -3, -1, +1 and +3 carry 00, 01, 11 and 10. An LLR is
positive when bit 0 is the more likely value::

    L0 = min(SM[2], SM[3]) - min(SM[0], SM[1])
    L1 = min(SM[1], SM[2]) - min(SM[0], SM[3])
    LLR = max(-31, min(31, floor((K * L + 32) / 64)))

where ``K`` is the LLR scale (unsigned 8 bits, 6 fraction bits) of the
segment's epoch. The LLR is a 6-bit two's complement value and never -32.

Output order
------------

Output beat ``j`` of a segment carries the LLRs of symbols ``8j`` to
``8j + 7`` at the full size (``2j`` and ``2j + 1`` in the reduced build). LLR
``k = 8 m + i`` of a beat, for symbol ``m`` of the beat, is placed in
``TDATA[6k+5:6k]``, with ``i`` in the order X I b0, X I b1, X Q b0, X Q b1,
Y I b0, Y I b1, Y Q b0, Y Q b1. Pilots are removed: the last beat holds the
segment's symbols 88 to 92 at the full size and symbol 92 in the reduced
build, and ``TKEEP`` marks its valid bytes (30 of 48 and 6 of 12). Every other
beat has every ``TKEEP`` bit set. Bits of ``TDATA`` outside the valid bytes are
zero.
