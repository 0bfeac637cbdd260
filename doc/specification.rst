==========================
Ormoc-MLSE specification
==========================

.. sectnum::
   :depth: 2

Design
======

Ormoc-MLSE takes dual-polarization 16QAM at 3.2 GBd, two samples a symbol,
equalizes it with a 2x2 butterfly FIR to a 2-tap or 3-tap partial-response
target, recovers the carrier from pilots, detects every real dimension with an
exact max-log-MAP detector and delivers 6-bit bit LLRs. This document defines
every algorithm exactly enough for a bit-exact transaction-level model, which
works segment by segment and has no clocks. The ports and registers are
defined in the interface document, Ormoc-MLSE interface and register map.

The units form one chain, in this order: ``orm_in`` (input, power, blanking),
``orm_frm`` (framer), ``orm_cfo`` (frequency offset and NCO), ``orm_meq``
(equalizer), ``orm_cpr`` (carrier phase), ``orm_bcjr`` (detector array) and
``orm_llr`` (bit LLRs and output FIFO). ``orm_tap`` adapts the equalizer,
``orm_tgt`` provides the target sets, ``orm_mon`` counts events and
``orm_csr`` holds the registers.

Shared definitions
==================

Build parameters
----------------

The following table gives the two builds. Both come from the same source, and
the reduced build is selected by the macro ``ORM_REDUCED``.

===================== =========== =========
Parameter             Full size   Reduced
===================== =========== =========
``SYM_PER_CLK``       8           2
``ENGINES_PER_DIM``   10          3
Samples a beat        16          4
Preamble beats        8           32
Segment beats         12          48
Output beats          12          47
===================== =========== =========

Frame
-----

A superframe is a 64-symbol preamble followed by 128 segments of 96 symbols.
The last three symbols of a segment (93, 94 and 95) are pilots. Symbols are
16QAM with the levels -3, -1, +1 and +3 in each real dimension. Pilots and
preamble symbols are outer corners (+-3 +-3j), stored as two bits (``i_neg``,
``q_neg``), where a set bit means -3.

The preamble of each polarization is a constant table in ``orm_pkg``, written
by the generator ``scripts/gen_preamble.py``. Its bits come from the LFSR
x^9 + x^5 + 1 (state ``r[8:0]``, output ``r[8]``, feedback ``r[8] ^ r[4]``
into bit 0), two bits a symbol with the I bit first, from the seeds 0x07f (X)
and 0x1d5 (Y). The generator chose these seeds by the search that its
docstring states.

The pilots of each polarization come from a Fibonacci LFSR whose length
(``prbs_len``), tap mask (``prbs_taps``) and seed (``prbs_seed_x``,
``prbs_seed_y``) are registers. With ``L`` stages and state ``r[L-1:0]``, one
step outputs ``r[L-1]``, forms the feedback as the XOR of the bits of
``r & prbs_taps`` and sets ``r`` to ``((r << 1) | feedback)`` masked to ``L``
bits. The LFSR is loaded with its seed at segment 0 of every superframe. Each
pilot of a segment, in the order 93, 94, 95, takes two steps, the first for the
I bit and the second for the Q bit.

Position tag
------------

Every aligned beat carries a position tag (``orm_tag_t``). The following table
lists its fields.

=========== ====== ===============================================================
Field       Bits   Meaning
=========== ====== ===============================================================
``pre``     1      Preamble beat
``first``   1      First beat of the preamble or segment
``last``    1      Last beat of the preamble or segment
``beat``    6      Beat index within the preamble or segment
``seg``     7      Segment index within the superframe (0 on preamble beats)
``epoch``   2      Superframe count modulo 4, advanced at every superframe start
``matched`` 1      The preamble passed its correlation test
``good``    1      Clear marks the segment invalid
``emit``    1      The framer was in lock or flywheel at the segment's first beat
``pilots``  12     The segment's pilots, per polarization, symbol 93 first
``hist``    8      The two known symbols before the segment, per polarization
=========== ====== ===============================================================

``hist`` holds the pilots 94 and 95 of the previous segment, or the preamble
symbols 62 and 63 for segment 0.

Fixed-point formats
-------------------

Every datapath register has a width, a number of fraction bits, a rounding
mode and a saturation mode. Products and sums inside a stage are exact. A
result is rounded once, by round half up (``floor(x / 2^s + 1/2)``), and
saturated to the two's complement or unsigned range of its format when it is
written. The following table gives the formats shared between units. Each
unit's section adds the formats of its own registers.

=================== ======= ======== ======== ======================================
Register            Width   Fraction Sign     Use
=================== ======= ======== ======== ======================================
Input sample        8       0        signed   I and Q at the input
Derotated sample    10      1        signed   NCO output, equalizer input
Equalizer tap       16      14       signed   Active and standby tap sets
Symbol              12      6        signed   Equalizer output, rotated symbols
Phase               16      16       unsigned Turns; wraps modulo one turn
Target tap          10      7        signed   Partial-response target
Noise variance      16      12       unsigned Per dimension
Branch-metric scale 16      10       unsigned Per dimension
Branch metric       9       0        unsigned Saturated
State metric        12      0        modulo   Never normalized
Symbol metric       10      0        unsigned Difference to the best level
LLR scale           8       6        unsigned ``llr_scale``
LLR                 6       0        signed   -31 to 31
=================== ======= ======== ======== ======================================

Configuration and update timing
-------------------------------

Every configuration change outside ``orm_in`` and every loop update takes
effect at a defined segment, never at a clock. An update derived from segment
``k`` applies from the first beat of segment ``k + D`` in the unit that uses
it, counted across the preamble, so an input bubble changes only latency. The
constants ``D`` are given in each unit's section. A committed configuration
applies from the first beat of the superframe at whose start it was taken
(interface document, section Commit and epoch). ``orm_in`` comes before the
framer and has no segments, so it reads its fields at fixed clocks after a
beat is presented (section Framing, Configuration).

A commit is also taken while the chain is empty. The chain counts as empty
once the framer hunts and no beat has crossed any link between the units for
``CHAIN_IDLE`` = 1,024 clocks, measured by an idle timer in ``orm_top`` that
restarts on every beat, on a superframe start and whenever the framer leaves
hunt. The idle timer starts expired at reset, so the chain counts as empty
from the first clock after the reset. No unit waits that long between the last
beat it takes and the next beat it sends (``orm_cpr`` drains after 257 idle
clocks, and the detector sends a segment 110 clocks after its last beat), so
an empty chain holds no beat. The assertion ``ap_chain_empty_drained`` of
``orm_top`` checks that no unit sends a beat on after the chain has counted as
empty until the framer sends a new one.

.. include:: spec/framing.rst

.. include:: spec/equalizer.rst

.. include:: spec/carrier.rst

.. include:: spec/detection.rst

.. include:: spec/bcjr_impl.rst

.. include:: spec/output.rst

.. include:: spec/common.rst

Accuracy
========

The accuracy of the chain is the distance in Es/N0, at a hard-decision BER of
2e-2, between the chain and a floating-point reference receiver. It must be
at most 0.3 dB at accelerations 0.85 and 0.9.

The chain's BER is taken from the signs of the LLRs that it sends on the
AXI4-Stream port (an LLR of 0 decides bit 0), over the data symbols of the
valid segments emitted after lock, in order, and over at least 400,000 bits
at every Es/N0 point. Every register holds its reset value, so the target,
noise variance and branch-metric scale are the chain's own. The channel has
root-raised-cosine shaping with rolloff 0.1, a 200 MHz frequency offset,
Wiener phase noise of 100 kHz combined linewidth, a random polarization
rotation, a random initial phase and AWGN.

The reference receives the same 8-bit samples, divided by the channel gain,
and turns every sample back by its true carrier phase. A least-squares 2x2
T/2 equalizer of 11 taps, the length of ``orm_meq``, is trained on every
symbol sent and shapes the samples to the true target of the acceleration.
Its residual variance in each real dimension is the noise variance of that
dimension. A floating-point max-log-MAP detector, given the true target taps,
detects every segment alone from the two known symbols before it to its
pilots, and the BER is counted over the same bits as the chain's.

The true target is the monic 3-tap target that, together with an 11-tap 2x2
equalizer, gives the least mean square error against the target output on
the channel with the true carrier phase, fitted at the design Es/N0 and
rounded to 7 fraction bits. The following table gives it.

============  ====================  ===============  ==========
Acceleration  Target                Target (format)  Design
============  ====================  ===============  ==========
0.85          1, 0.605, -0.273      128, 77, -35     16 dB
0.9           1, 0.409, -0.369      128, 52, -47     14 dB
============  ====================  ===============  ==========

The Es/N0 at which a receiver crosses 2e-2 is interpolated linearly in
log10(BER) between the two neighbouring points of a sweep whose BERs lie on
either side of 2e-2. The gap is the chain's crossing minus the reference's.
