Carrier phase and target
========================

``orm_cpr`` removes the carrier phase that remains after the equalizer. Every
aligned beat, preamble included, is written into a ring and read out a fixed
number of beats later. While a beat waits, the phases of the boundaries around
it are estimated from the known pilots and the preamble, smoothed over
neighbouring boundaries, and interpolated across the segment. Each symbol is
then rotated by its own phase. ``orm_tgt`` holds the target sets that
``orm_cpr`` and ``orm_bcjr`` use, with the noise variance and the branch-metric
scale of each real dimension.

Units, boundaries and streams
-----------------------------

A unit is a preamble or a segment. Boundary ``k`` of a superframe lies at the
end of segment ``k``. Boundary 127 also takes in the preamble that follows
segment 127, so a superframe has 128 boundaries and the preamble lies inside
boundary 127. A preamble that starts a stream forms that boundary alone.
Segment ``k`` runs from boundary ``k - 1`` to boundary ``k``, and segment 0
starts at boundary 127 of the previous superframe. The preamble is rotated by
the phase of its own boundary.

A stream is a run of units that follow each other in tag order. Each beat
either continues the stream of the beat before it or starts a new stream. A
beat continues the stream when it is the next beat of the same unit, or the
first beat of the next unit (segment ``k + 1`` after segment ``k``, the
preamble after segment 127, segment 0 after the preamble), and the stream has
not ended. Any other beat that is the first beat of a unit starts a new
stream, and so does such a beat as the first beat after reset. Any other beat
that is not the first beat of a unit starts no stream (see orphans below).

A stream ends in one of two ways. The framer marks every stream it stops, and
the mark reaches ``orm_cpr`` on link D as ``i_stream_end``, after the last
beat of the stream and before the first beat of the next. A stream also ends
when link D has been idle for more than ``IDLE_END`` clocks, which covers an
input that stops while the framer is still locked. A mark that arrives after
the stream has already ended by the idle rule has no effect. So a new
detection always starts a new stream, even when it follows the stopped stream
within a few clocks and in tag order, and the units held in the ring are
completed with their own pilots and flushed. The framer starts every stream
with a preamble and ends it after a segment, and an assertion checks that
every stream starts on the first beat of a unit. Boundaries of another stream
take no part in smoothing.

A drain empties the ring after a stream has ended. When the mark enters on
link D in clock ``m``, the stream ends in clock ``m + 1``. When the last real
beat enters on link D in clock ``c`` and link D is idle in clocks ``c + 1`` to
``c + IDLE_END + 1``, the stream ends in clock ``c + IDLE_END + 2``. From the
clock after the end ``orm_cpr`` writes one virtual beat a clock, up to the
virtual beat that reads the last real beat. Without a mark, a gap of
``IDLE_END`` idle clocks or fewer changes only latency. Virtual beats continue
the tag order of the stream (a virtual preamble follows segment 127), carry
no data, contribute nothing to any boundary and are never output. Each
virtual unit closes a virtual boundary, which has no raw phase and belongs to
no stream. Every virtual beat carries the epoch of the last real beat, the
virtual preamble included, and loads neither a settings bank nor a target
set, because only real beats load.

The first real beat that enters after the stream has ended starts a new stream
when it is the first beat of a unit, even when its tag continues the tag
order. A real beat that enters during the drain is written in the next clock
in place of a virtual beat and stops the drain. The beats of the ended stream
that are still in the ring are then read by the writes that follow, real or
virtual.

When a stream ends inside a unit, the virtual beats complete that unit and its
boundary takes the known positions of its real beats only. Link D can resume
inside that unit before the drain has completed it. This happens when a gap
inside a unit lasts more than ``IDLE_END`` clocks and at most ``IDLE_END``
plus the number of beats of the unit still to come. The resumed beats are
orphans and stop the drain, and the unit is cut short. Its boundary closes
without any contribution from the unit, not even from the known positions of
its real beats, and no later beat can change it. The input is legal, and
``orm_cpr_corr`` marks it with the cover point ``cp_cut_real``. Beyond the
cost of any long gap, a cut preamble takes the known positions of its real
beats out of its boundary (boundary 127 when it follows segment 127). A cut
segment loses nothing more, because its pilots lie in its last beat, which is
an orphan or never arrives.

A real beat that would start a stream but is not the first beat of a unit is
an orphan, and so is every real beat after it up to the next first beat of a
unit. Orphans arise when link D resumes inside a unit after a stream has ended
by the idle rule (a gap of more than ``IDLE_END`` clocks inside a unit), or
after a reset of ``orm_cpr`` alone. An orphan is written into the ring and
leaves on link E in order like any real beat, with ``tag.good`` clear and
every symbol rotated by ``T(n) = 0``. It contributes to no boundary and loads
no settings bank. A segment whose last beat is an orphan is reported with the
slip flag clear, no valid pilot check, no phase test, and
``T(94) = T(95) = 0``. The first real beat of the next unit starts a new
stream. While the latest beat written is an orphan, no stream is open, so
neither a mark nor the idle rule starts a drain, and orphans wait in the ring
until link D resumes. A long gap inside a unit therefore costs the units held
in the ring, which are flushed, and the rest of the unit in which it fell.

Ring and delay
--------------

Beats are numbered in write order, real and virtual together. A real beat is
written in the clock after it enters on link D, and a virtual beat in its own
clock. Beat ``w`` is read in the clock in which beat ``w + DELAY`` is written,
so the delay is counted in beats and an input bubble changes only latency. A
beat leaves on link E 21 clocks after the write that reads it. Without bubbles
that is ``DELAY + 22`` clocks after it entered on link D (140 clocks at the
full size, 344 in the reduced build). Output beats keep the input order, and
every segment has the same delay. The delay is set by the worst case, the
first beat of segment 123, which needs boundary 127 and therefore the
preamble after segment 127.

Orphans that stop a drain are written after virtual beats of the same unit,
so the boundaries that follow come later in write order than the units still
in the ring need them. When an orphan stops a drain, the open unit is
therefore closed at once and the boundaries of the ended stream are smoothed
without waiting for later boundaries, which take no part in their smoothing
anyway.

The following table gives the ring constants.

============== ============================================ ========= =========
Constant       Value                                        Full size Reduced
============== ============================================ ========= =========
``SPAN_MAX``   Largest smoothing span                       4         4
``RING_WORDS`` 10 segments                                  120       480
``EST_MARGIN`` Beats reserved for the estimator pipeline    50        50
``DELAY``      ``(SPAN_MAX + 1) * SEG_BEATS + PRE_BEATS +`` 118       322
               ``EST_MARGIN``
``IDLE_END``   Idle clocks that start a drain               256       256
============== ============================================ ========= =========

A ring word holds one beat of both polarizations, its tag and two flags (real
beat, stream start). Assertions check that no word is overwritten before it is
read and that every unit's boundary phases are ready when its first beat is
read.

A reset empties the ring, the estimator and the phase queue. Beats held at
the reset are lost, every output is low while ``i_rst_n`` is low, and the
first beat after the reset starts a new stream.

The units of a stream whose first beat is read after the stream has ended are
flushed. Their beats leave with ``tag.good`` clear. With the delay above these
are the units whose first beat is one of the last ``DELAY`` beats of the
stream.

Configuration banks
-------------------

``orm_cpr`` keeps two banks of ``cpr_span``, ``cpr_weight``,
``cpr_mid_weight``, ``cpr_outlier_thr``, ``cpr_energy_thr``, ``pilot_err_thr``
and ``pilot_phase_thr``, indexed by ``tag.epoch[0]``. Bank ``tag.epoch[0]`` is
loaded from the committed set on a beat that starts a stream, on the first
beat of a preamble, and on a beat whose epoch differs from the previous
beat's. Both banks are loaded during reset. A boundary uses the bank of the
first beat that contributed to it (the segment's first beat, or the preamble's
first beat when the boundary holds a preamble and no segment). A segment's
pilot check uses the segment's bank.

Reference values
----------------

The reference of a known position is the target output for its known symbols.
For polarization ``p`` and position ``n`` the reference has one component per
real dimension, ``d = 2p`` (I) and ``d = 2p + 1`` (Q)::

    R[d][n] = H[d][0] c(a[n]) + H[d][1] c(a[n-1]) + H[d][2] c(a[n-2])

where ``c`` is the dimension's component (+3 or -3) of a corner and ``H`` the
target taps of the beat's own epoch, ``i_tgt_bank[tag.epoch[0]]``. The ``H[2]``
term is left out for the 2-tap target. ``R`` is exact, in the target format's
7 fraction bits.

``orm_cpr`` reads the set of a beat's epoch from link F in the following
clocks:

* the state count, which selects the beat's known positions, in the clock in
  which the beat is written into the ring;
* the taps of a unit, two clocks after the unit's first beat is written;
* the state count and taps again for a segment's pilot check, in the clock in
  which the segment's last beat leaves on link E.

With the load timing of ``orm_tgt`` (section Target sets), a loading beat
already uses the set it loads. The set of an epoch must stay on link F until
the last segment of that epoch has left on link E.

The known positions of a segment are the positions whose target inputs are
all pilots (``tag.pilots``): position 95 for the 3-tap target, positions 94
and 95 for the 2-tap target. The known positions of a preamble are positions 2 to 63 for the
3-tap target and 1 to 63 for the 2-tap target, with symbols from the preamble
table. A preamble whose ``tag.matched`` is clear has no known positions.

With the 3-tap target a segment also has a middle pilot, position 94, whose
target inputs are pilots 93 and 94 and data symbol 92. Its reference leaves
out the unknown term, which is one data symbol times the smallest tap::

    RM[d] = H[d][0] c(a[94]) + H[d][1] c(a[93])

The 2-tap target has no middle pilot, and neither has a preamble.

Raw boundary phase
------------------

Each boundary gathers, over its known positions and both polarizations, the
correlation and the known target energy::

    CR = sum( Y_I R_I + Y_Q R_Q )
    CI = sum( Y_Q R_I - Y_I R_Q )
    E  = sum( R_I^2 + R_Q^2 )

with ``Y`` the equalized symbol in the symbol format. ``CR`` and ``CI`` carry
13 fraction bits and ``E`` 14. Boundary 127 gathers the known positions of
segment 127 and of the preamble after it, each with the taps of its own epoch.

A boundary holds a middle pilot when the last beat of the segment that ends at
it is a real beat whose target has three taps (the state count read as it is
written into the ring). That middle pilot gives ``MR`` and ``MI`` by the same
sums with ``RM`` in place of ``R``, over both polarizations, and a boundary
without a middle pilot has ``MR = MI = 0``. The boundary correlation weights
it by ``w = cpr_mid_weight`` of the boundary's bank (unsigned, 4 fraction
bits)::

    BR = 16 CR + w MR
    BI = 16 CI + w MI

with 17 fraction bits. ``E`` leaves the middle pilot out, so it does not count
toward the energy threshold.

A boundary has a raw phase when ``E`` is not zero and
``E >= cpr_energy_thr * 2^10`` (the threshold has 4 fraction bits). A boundary
without a raw phase is missing.

A boundary with a raw phase has two angles, each taken from a pair ``(x, y)``
by the same steps:

* the check phase ``C[k]``, from ``(CR, CI)``;
* the raw phase ``P[k]``, from ``(BR, BI)`` when ``w`` is not 0 and the
  boundary has a middle pilot, and otherwise equal to ``C[k]``.

The pair is first brought into 16 bits by one shift for both. With ``b(v)``
the least ``m >= 0`` for which ``-2^m <= v < 2^m``, the shift is
``s = max(0, max(b(x), b(y)) - 15)`` and the vectoring input is
``(floor(x / 2^s), floor(y / 2^s))``. The shift truncates, because the angle
does not depend on the scale. The vectoring CORDIC of the common blocks
section (``IN_W`` = 16, ``STEPS`` = 14, ``GUARD`` = 4, input phase 0) turns
this input into the angle in the phase format. The raw phase serves the
smoothing, the interpolation and the slip test, and the check phase serves
the pilot check alone.

Smoothing
---------

Smoothing works modulo a quarter turn (``Q = 2^14`` phase units), so a
quadrant step is never smeared. For boundary ``k`` with span ``N`` and weights
``W[0]`` to ``W[4]`` from its bank, the window is boundaries ``k - N`` to
``k + N`` of the same stream. A span above 4 counts as 4.

The reference boundary ``r`` is ``k`` itself when ``k`` has a raw phase.
Otherwise it is the first boundary with a raw phase in the order ``k - 1``,
``k + 1``, ``k - 2``, ``k + 2`` up to ``k - N``, ``k + N``. When there is no
such boundary, the smoothed phase of ``k`` is that of the previous boundary of
the stream, or 0 for the first boundary of a stream.

Every boundary ``j`` of the window that has a raw phase gives the residual::

    e[j] = ((P[j] - P[r] + 2^13) mod 2^14) - 2^13        (-8192 to 8191)

and is left out when ``|e[j]| > cpr_outlier_thr``. With ``A`` the sum of
``W[|j - k|] e[j]`` and ``B`` the sum of ``W[|j - k|]`` over the boundaries
kept, the mean residual is 0 when ``B`` is 0 and otherwise::

    M = floor((2 A + B) / (2 B))

which is ``A / B`` rounded half up, computed exactly by a pipelined long
division (``orm_cpr_div``). The smoothed phase is
``T[k] = (P[r] + M) mod 2^16``. It lies within an eighth of a turn of
``P[r]``, so it keeps the quadrant of the reference boundary's own pilots.

Interpolation and rotation
--------------------------

The pilots are absolute, so the boundary phases are unwrapped over the full
turn and every segment is interpolated linearly on that track. The residuals
modulo a quarter turn serve the smoothing only. A quadrant slip is declared
only where the step to boundary ``k`` lies near a quarter turn off the track
predicted from the boundaries before it and boundary ``k + 1`` confirms it.

The track drift ``d`` (signed, 16 bits, phase units per segment) is the
predicted phase advance of one segment. It is 0 at the start of every stream
and follows the fine steps of the segments as given at the end of this
section.

Segment ``k`` whose previous boundary ``k - 1`` is in its stream takes the
step, its offsets from the track and their quadrants::

    D  = ((T[k] - T[k-1] + 2^15) mod 2^16) - 2^15                (-32768 to 32767)
    o1 = (T[k] - T[k-1] - d + 2^13) mod 2^16
    o2 = (P[k+1] - T[k-1] - 2 d + 2^13) mod 2^16
    q1 = floor(o1 / 2^14)                                       (0 to 3)
    q2 = floor(o2 / 2^14)                                       (0 to 3)

The offset ``o1`` lies near a quarter turn when ``o1 mod 2^14`` lies between
``2^12`` and ``3 * 2^12 - 1``, that is within 22.5 degrees of a whole number
of quarter turns off the track. The offset ``o2`` lies near a quarter turn
when ``o2 mod 2^14`` lies between ``2^11`` and ``7 * 2^11 - 1`` (33.75
degrees), because ``P[k+1]`` is a raw phase two segments of phase noise away
from ``T[k-1]``. ``o2`` exists only when the next boundary is a real boundary
of the same stream with a raw phase ``P[k+1]``. The segment is a slip
candidate when ``q1`` is not 0 and ``o1`` lies near a quarter turn. A
candidate slips when its first beat entered on link D with ``tag.good`` set,
``o2`` exists and lies near a quarter turn, and ``q2 = q1``. The clean step
between neighbouring boundaries has a spread of about 12 degrees, and the next
boundary confirms a Wiener excursion of 45 to 67 degrees as readily as a true
step, so the window around each quarter turn is what keeps such an excursion
from being taken as a slip. A slipping segment takes the quadrant change
``G = q1`` and the fine step::

    F = ((D - G 2^14 + 2^15) mod 2^16) - 2^15

Any other segment takes ``G = 0`` and ``F = D``. Symbol ``n`` (0 to 95) of the
segment takes the phase::

    T(n) = (T[k-1] + floor((F V[n] + 2^11) / 2^12) + [n >= 48] G 2^14) mod 2^16
    V[n] = floor((n + 1) 4096 / 96 + 1/2)

so ``T(95) = T[k]``. A segment without a slip follows the straight line from
``T[k-1]`` to ``T[k]``. In a slipping segment the first half keeps the
quadrant of boundary ``k - 1`` and the second half takes that of boundary
``k``. A segment that starts its stream takes ``T(n) = T[k]`` for every
symbol, with ``G = 0``. Every preamble symbol takes the smoothed phase of the
preamble's own boundary.

After each segment whose first beat entered with ``tag.good`` set, that is
no slip candidate, and that has its previous boundary in its stream and raw
phases at both of its boundaries, the track drift becomes::

    d = d + floor((F - d) / 4)

Any other segment leaves ``d`` unchanged. A slip candidate therefore never
moves the track, whether it slips or not, and neither does a boundary without
a raw phase, whose smoothed phase is taken from its neighbours, or a segment
decoded before the equalizer has acquired, whose pilots carry noise. Segment 0
and flushed segments do update the track.

Each symbol of both polarizations is rotated by ``-T(n)``, which is
``(2^16 - T(n)) mod 2^16``, with the rotating CORDIC of the common blocks
section (``IN_W`` = ``OUT_W`` = 12, ``OUT_FRAC`` = 0, ``STEPS`` = 14,
``GUARD`` = 4, gain compensated). Its output is the rotated symbol in the
symbol format.

Drift and segment report
------------------------

The drift of segment ``k`` is its fine step ``F``, in phase units per segment,
positive when the phase grows. It is sent for a segment that is not segment 0,
does not start its stream, is not flushed, is no slip candidate and has raw
phases at both of its boundaries, and for no other unit. An unconfirmed
quarter-turn step is therefore kept out of the fine loop as well. It is sent
as soon as the segment's first beat is read, three clocks after the beat that
lies ``DELAY`` beats after that first beat enters on link D. It carries the
segment index, the epoch and the segment's ``tag.good``.

``orm_cpr`` also reports once for every real segment, in order, ``RPT_LAT`` = 4
clocks after the segment's last beat leaves on link E. The report holds:

* the slip flag, set when ``G`` is not 0 for a segment that does not start its
  stream;
* the pilot check and the pilot MSE, computed from the rotated symbols at the
  segment's known positions, and the track error of the phase test;
* the phases ``T(94)`` and ``T(95)``, with which ``orm_tap`` rotates its pilot
  errors back.

The pilot error of a known position and polarization is ``Z = 2 Y' - R`` per
real dimension, with ``Y'`` the rotated symbol, in 7 fraction bits. The pilot
MSE is the mean of ``Z_I^2 + Z_Q^2`` over the known positions and both
polarizations, in 16 bits with 10 fraction bits::

    MSE = min(65535, floor((sum + 2^(c-1)) / 2^c))       c = 5 (3 taps), 6 (2 taps)

The pilot check has an amplitude test and a phase test, and fails when either
of them fails. The amplitude test fails when ``MSE > pilot_err_thr`` (same
format). The phase test compares the check phase of the segment's own boundary
with the track predicted from the boundaries before it. For segment ``k``
whose previous boundary ``k - 1`` is in its stream, the track error is::

    U = ((C[k] - T[k-1] - d - G 2^14 + 2^15) mod 2^16) - 2^15     (-32768 to 32767)

with ``d`` the track drift of the segment's ``o1`` (before its own update) and
``G`` its quadrant change. The phase test fails when ``|U| > pilot_phase_thr``
(turns, 16 fraction bits). A segment has a phase test when its own boundary
``k`` has a raw phase and its previous boundary ``k - 1`` is in its stream,
whether or not the check is valid, and ``U`` is reported as 0 without one. A
segment that starts its stream has no phase test. A confirmed slip therefore
passes the phase test, and a quarter-turn step that the next boundary does not
confirm fails it. Boundary 127 holds the matched preamble, so the check of
segment 127 sets the preamble against the track of the segments before it, and
the check of segment 0 sets its pilots against the track through the preamble.
The middle pilot is left out of the check phase, because its unknown term
alone can turn it by about 27 degrees on a clean channel.

The check is valid only when the segment leaves with ``tag.good`` set and its
own boundary ``k`` has a raw phase, so the framer counts it directly. A
segment whose known target energy lies below the boundary threshold gives no
check, because its MSE can't tell a lost signal from a clean one.

Lost carrier
------------

A lost carrier is a carrier whose phase the loops can't follow: its boundary
phases leave the track predicted from the boundaries before them, so that
``|U|`` exceeds ``pilot_phase_thr`` at most boundaries. Phase noise far above
the specified linewidth, or a frequency that keeps moving faster than the
fine loop follows, is such a carrier. When every boundary has an independent
phase, the phase test fails about five checks in six at the reset threshold
(0x1555, 30 degrees). A random step that the next boundary happens to
confirm is taken as a slip and passes, so about three checks in four fail in
all, and the framer's run of failed checks ends the frame (framing
specification, section Sync states).

Note that the boundaries sample the phase once a segment, so the track and
the fine loop see a residual frequency only modulo the symbol rate divided
by 96 (33.3 MHz at 3.2 GBd). After a frequency step beyond half of that, the
drift drives the fine loop toward the nearest multiple of it (600 MHz is
exactly 18 of them). The boundary phases then stand still and the phase test
passes, while the symbols between the pilot runs turn by a large angle. Only the checks around
the step and at the preamble fail. A residual left that way is not a lost
carrier in the sense of the check, and it is left to the amplitude test and
to the equalizer's divergence check.

Formats
-------

The following table gives the formats of the unit's own registers. Rounding
is round half up and saturation is to the format's range unless the table
says otherwise.

=================== ===== ======== ======== =====================================
Register            Width Fraction Sign     Note
=================== ===== ======== ======== =====================================
Reference ``R``     14    7        signed   Exact
Middle ``RM``       14    7        signed   Exact, unknown term left out
``CR``, ``CI``      34    13       signed   Exact sums
``MR``, ``MI``      27    13       signed   Exact sums
Weight ``w``        8     4        unsigned ``cpr_mid_weight``
``BR``, ``BI``      39    17       signed   Exact
Energy ``E``        34    14       unsigned Exact sum
Vectoring input     16    0        signed   Shifted, truncated, scale free
Raw phase ``P``     16    16       unsigned Turns
Check phase ``C``   16    16       unsigned Turns
Residual ``e``      14    16       signed   Wrapped, no rounding
Weighted sum ``A``  26    16       signed   Exact
Weight sum ``B``    12    0        unsigned Exact
Mean ``M``          14    16       signed   ``A / B`` rounded half up
Smoothed ``T``      16    16       unsigned Turns, wraps
Step ``D``          16    16       signed   Unwrapped over a turn
Fine step ``F``     16    16       signed   Also the drift
Track drift ``d``   16    16       signed   Phase units per segment
Weight ``V[n]``     13    12       unsigned Constant, 43 to 4096
Symbol phase        16    16       unsigned Turns, wraps
Pilot error ``Z``   15    7        signed   Exact
Pilot MSE           16    10       unsigned Saturated
Track error ``U``   16    16       signed   Wrapped, no rounding
Phase threshold     14    16       unsigned ``pilot_phase_thr``, turns
=================== ===== ======== ======== =====================================

``orm_cpr`` ports
-----------------

The following table lists the ports of ``orm_cpr``. The drift outputs are
valid in the clock in which ``o_drift_valid`` is high, and the report outputs
in the clock in which ``o_rpt_valid`` is high.

==================== ===== ======================== ==================================================
Port                 Dir   Type                     Meaning
==================== ===== ======================== ==================================================
``i_clk``            in    1                        Clock
``i_rst_n``          in    1                        Synchronous reset, active low
``i_cfg``            in    ``orm_cfg_t``            Committed configuration
``i_valid``          in    1                        Beat valid (link D)
``i_tag``            in    ``orm_tag_t``            Position tag
``i_x``, ``i_y``     in    ``orm_sym_vec_t``        Equalized symbols
``i_stream_end``     in    1                        End mark of the framer's stream (link D)
``i_tgt_bank``       in    ``orm_tgt_set_t [1:0]``  Target sets by ``epoch[0]`` (link F)
``o_valid``          out   1                        Beat valid (link E)
``o_tag``            out   ``orm_tag_t``            Tag, ``good`` cleared for flushed units
``o_x``, ``o_y``     out   ``orm_sym_vec_t``        Rotated symbols
``o_phase``          out   ``orm_phase_vec_t``      Phase ``T(n)`` with which each symbol was rotated
``o_rpt_valid``      out   1                        Segment report
``o_rpt_seg``        out   7                        Segment index
``o_rpt_epoch``      out   2                        Segment epoch
``o_rpt_good``       out   1                        The segment left with ``tag.good`` set
``o_drift_valid``    out   1                        Drift of a segment
``o_drift``          out   16, signed               Fine step ``F`` in phase units per segment
``o_drift_seg``      out   7                        Its segment index
``o_drift_epoch``    out   2                        Its epoch
``o_drift_good``     out   1                        Its ``tag.good``
``o_slip``           out   1                        Quadrant change ``G`` across the segment
``o_pilot_valid``    out   1                        Pilot check valid
``o_pilot_fail``     out   1                        Pilot check failed
``o_pilot_mse``      out   16                       Pilot MSE
``o_rpt_phase``      out   2 x 16                   ``T(94)`` (index 0) and ``T(95)`` (index 1)
``o_pilot_err``      out   3                        Pilot symbols in error (section Monitor)
``o_track_valid``    out   1                        The segment has a phase test
``o_track_err``      out   16, signed               Track error ``U``, 0 without a phase test
``o_err_energy``     out   2 x 36                   Segment ``EZ`` of X (index 0) and Y
``o_ref_energy``     out   2 x 36                   Segment ``ER`` of X (index 0) and Y
``o_pre_valid``      out   1                        Preamble report, ``PRE_LAT`` after its last beat
``o_pre_err_energy`` out   2 x 36                   Preamble ``EZ`` of X (index 0) and Y
``o_pre_ref_energy`` out   2 x 36                   Preamble ``ER`` of X (index 0) and Y
==================== ===== ======================== ==================================================

The rotated preamble and pilot samples for ``orm_tap`` and ``orm_tgt`` are the
link E beats with ``tag.pre`` set and the segments' last beats. ``o_phase``
carries, for every symbol of every beat on link E (preamble, orphan and
flushed beats included), the phase ``T(n)`` in the phase format by which the
symbol was rotated back, so element ``m`` belongs to ``o_x[m]`` and
``o_y[m]`` and holds 0 for an orphan.

Target sets
-----------

``orm_tgt`` drives ``o_tgt_bank``, two target sets indexed by epoch bit. Each
set holds, for each real dimension ``d``, the taps ``H[0]`` to ``H[2]`` in the
target format (``H[2] = 0`` for the 2-tap target) and the branch-metric scale,
and one state count for all four dimensions. A set comes from one of three
sources:

* fixed, in fixed mode (``tgt_ls_mode`` clear): the taps ``tgt_h[d]``, the
  state count from ``tgt_three_tap`` and the noise variance ``tgt_nvar[d]``;
* training, in least-squares mode until a fitted set is available: the taps
  ``train_h`` for every dimension, the state count from ``train_three_tap``
  and the noise variance ``tgt_nvar[d]``;
* fitted, in least-squares mode: the taps, state count and noise variance of
  a least-squares fit (section Least-squares fit).

The third tap of a fixed or training set is 0 when its state count is 4. In
every mode the scale is computed from the set's noise variance ``nvar`` as::

    S = bm_gain / (2 nvar)

with no divide, through the reciprocal of the common blocks section (``IN_W``
= 16, ``MANT_W`` = 16, ``TABLE_BITS`` = 8, one Newton step). With its
mantissa ``U`` (15 fraction bits) and exponent ``x``, so that ``U / 2^u``
approximates ``1 / nvar`` for ``u = 15 + x``::

    S = min(65535, floor((bm_gain * 2^21 * U + 2^(u-1)) / 2^u))

A zero ``nvar`` gives ``S = 65535``.

Loading a set
-------------

``orm_tgt`` watches the beats entering ``orm_cpr`` (link D). Set
``tag.epoch[0]`` is loaded on the first beat of a preamble and on a beat whose
epoch differs from the previous beat's. When the loading beat enters in clock
``t``, the new taps and state count show on link F from clock ``t + 1`` and
the new scales from clock ``t + TGT_LAT``, with ``TGT_LAT`` = 8. The mode, the
fixed and training fields and ``bm_gain`` are those of the committed set of
clock ``t``. A load writes only the set of the epoch bit of the beat.
Consecutive superframes differ in that bit, so a set is not rewritten while
beats of its epoch are in flight. Because the committed set changes only at a
superframe start, a change of mode, of the state count or of the fixed taps
under traffic reaches whole superframes, and every segment is detected with
the one set of its epoch.

While ``i_rst_n`` is low both sets take the taps and state count of the
committed set (the training target in least-squares mode), and their scales
are computed after the reset. From the first clock in which ``i_rst_n`` is
high, each clock without a loading beat computes the scale of the lower set
still pending, from the committed set of that clock. A loading beat computes
the scale of its own set, which is then no longer pending. Each scale shows on
link F ``TGT_LAT`` clocks after the clock that computes it.

In least-squares mode the set of epoch ``e`` is the fit of superframe ``e -
2`` when that superframe was solved before the load. Otherwise the set in
force is kept, and after an acquisition of the equalizer taps the training
target is used. Each load of epoch ``e`` in least-squares mode takes the first
matching row of the following table, where ``L`` is the fitted set held for
loads (empty after reset).

======================================================= ==========================
Condition at the load of epoch ``e``                    Set loaded, effect on ``L``
======================================================= ==========================
An acquisition since the previous load                  training, ``L`` emptied
Superframe ``e - 2`` was solved before the load         fitted, ``L`` = that fit
``L`` holds a fit                                       ``L``, unchanged
``L`` is empty                                          training
======================================================= ==========================

A load in fixed mode empties ``L``. An acquisition is a rising edge of
``i_acq_good``, the quality state of ``orm_meq``, which rises when the
acquired swap of ``orm_tap`` is carried out at the first beat of a segment
entering ``orm_meq``. That segment is never earlier than segment 3 of its
superframe, so the edge always falls between the load of that superframe's
epoch and the next load. A rising edge in the clock of a load counts for the
next load.

Each solved fit is held by its epoch bit until the next load of that bit,
which reads it and then discards it. When the last beat of segment 127 of
superframe ``j`` leaves on link E in clock ``t``, its fit is solved in clock
``t + 329`` at either build and counts for a load whose beat enters in clock
``t + 330`` or later. The load of epoch ``j + 2`` therefore takes the fit only
when the fit was solved before the clock of that load. A fit solved in the
clock of that load or later is discarded, and no later load takes it. This
happens when a stream stops early in superframe ``j + 1`` and the next stream
starts at once. Only a fit that closed after the load of its own epoch can be
loaded, and a fit that was dropped, unsolvable or solved too late leaves
nothing behind. Assertions check that a load takes every fit solved before its
clock and none solved later.

A superframe touched by blanking or loss of signal is unsolvable (section
Least-squares fit), counts one event and leaves the set in force unchanged.
``orm_tap`` then acquires again, and the segments of the acquired superframe
``k`` before the acquired swap leave with ``good`` clear, so its fit is
unsolvable as well. Superframes ``k + 1`` and ``k + 2`` are detected with the
training target and ``k + 3`` with the fit of ``k + 1``. The same holds for
the first acquisition of a stream and for a retrain. When least-squares mode
follows two or more superframes of fixed mode, its first two superframes are
detected with the training target.

Tracking target
---------------

``orm_tgt`` also drives ``o_trk_bank``, the tracking target of each set,
toward which ``orm_tap`` trains the equalizer (equalizer specification,
sections Tracking and, in fixed mode, Acquisition). It is the set's taps made monic, dimension by dimension,
so that the equalizer and a target fitted to its output can't trade gain.
For the taps ``H[0]`` to ``H[2]`` of dimension ``d`` of a set, when
``H[0] >= 32`` (0.25) the reciprocal of the common blocks section (``IN_W``
= 9, ``MANT_W`` = 16, ``TABLE_BITS`` = 8, one Newton step) gives the
mantissa ``V`` and exponent ``v`` of ``1 / H[0]``, and::

    C[0] = 128
    C[j] = sat_10(floor((H[j] V + 2^(7 + v)) / 2^(8 + v)))      j = 1, 2

in the target format. When ``H[0] < 32`` the tracking taps are the set's own
taps, ``C[j] = H[j]``. The tracking target carries the set's state count, so
``C[2] = 0`` for the 2-tap target. Link F's ``o_trk_bank[b]`` in clock ``t``
is computed from ``o_tgt_bank[b]`` of clock ``t - TRK_TGT_LAT``, with
``TRK_TGT_LAT`` = 7, so it follows every load without a pending rule. It is
undefined in the first ``TRK_TGT_LAT`` clocks after reset, when no segment
report can reach ``orm_tap``.

Least-squares fit
-----------------

The fit of superframe ``j`` runs when the load of epoch ``j`` was in
least-squares mode, and uses the state count ``tgt_three_tap`` of that load.
It reads the rotated beats of link E (``i_rot_*``), at the known positions of
section Reference values: preamble positions 2 to 63 for the 3-tap target and
1 to 63 for the 2-tap target, and segment positions 95 (3-tap) or 94 and 95
(2-tap), with the known symbols of the preamble table and ``tag.pilots``.
Symbol ``n`` of a unit lies in element ``n mod SYM_PER_CLK`` of beat
``n / SYM_PER_CLK``.

For each real dimension ``d`` (X I, X Q, Y I, Y Q from ``i_rot_x[].re``,
``i_rot_x[].im``, ``i_rot_y[].re``, ``i_rot_y[].im``) and known position ``n``,
the sample ``y`` is the integer of the symbol format and the signs are
``s_i = +1`` when the dimension's component of ``a[n - i]`` is +3 and ``-1``
when it is -3, for ``i`` = 0 to 2. For the 2-tap target ``s_2 = 0``. The fit
accumulates, exactly and for each dimension::

    N    = count of positions              (the same for all dimensions)
    G01  = sum(s_0 s_1)     G02 = sum(s_0 s_2)     G12 = sum(s_1 s_2)
    B_i  = sum(y s_i)                              (i = 0 to 2)
    Q    = sum(y^2)

A preamble beat contributes when its ``tag.matched`` and ``tag.good`` are set,
and a segment's positions when its ``tag.good`` is set. The first beat of a
preamble on link E opens the fit of its epoch with zero accumulators and drops
any fit still open. A unit of the fit's epoch whose first beat has
``tag.good`` clear marks the fit blanked. The last beat of segment 127 of the
open fit's epoch closes the fit, and the superframe is solved as below. A fit
that is dropped before it closes is neither solved nor counted.

Solver
------

Each dimension is solved alone, with ``n = N``, ``a = G01``, ``b = G02`` and
``c = G12`` (``b = c = 0`` for the 2-tap target). The normal equations are
``G h = B`` with ``G = [[n, a, b], [a, n, c], [b, c, n]]``. Every step below
is exact integer arithmetic unless it says otherwise.

1. Adjugate. ``M00 = n^2 - c^2``, ``M11 = n^2 - b^2``, ``M22 = n^2 - a^2``,
   ``M01 = b c - a n``, ``M02 = a c - b n``, ``M12 = a b - c n``, with
   ``Mji = Mij``.
2. Leading minors. ``D2 = M22`` and ``D3 = n M00 + a M01 + b M02``.
3. Pivot test. The dimension fails when ``4 D2 < n^2`` or ``4 D3 < n D2``,
   that is when a pivot of the elimination falls below a quarter of ``n``.
4. Numerators. ``K_i = M_i0 B_0 + M_i1 B_1 + M_i2 B_2`` for ``i`` = 0 to 2.
5. Reciprocal of ``D = 3 D3`` by the reciprocal of the common blocks section
   (``IN_W`` = 27, ``MANT_W`` = 16, ``TABLE_BITS`` = 8, one Newton step),
   giving the mantissa ``W`` and exponent ``w``.
6. Taps, round half up::

       h_i = floor((K_i W + 2^(13 + w)) / 2^(14 + w))

   This is ``2 K_i / (3 D3)``: the fitted gain per unit of ``s`` is
   ``K_i / D3`` in the 6 fraction bits of ``y``, and a corner component is 3.
   The dimension fails when any ``h_i`` lies outside -512 to 511, the target
   format's range.
7. Target energy. The dimension fails when ``h_0^2 + h_1^2 + h_2^2 < 4096``
   (0.25), which is the case for pilots that carry only noise.
8. Residual, with 14 fraction bits, which is the sum over the positions of
   ``(2 y - 3 sum_i h_i s_i)^2``::

       R = 4 Q - 12 (h_0 B_0 + h_1 B_1 + h_2 B_2)
           + 9 (n (h_0^2 + h_1^2 + h_2^2) + 2 (a h_0 h_1 + b h_0 h_2 + c h_1 h_2))

9. Noise variance, ``R / (4 N)`` in the NVAR format. With the reciprocal of
   ``N`` (``IN_W`` = 10, ``MANT_W`` = 16, ``TABLE_BITS`` = 8, one Newton step),
   mantissa ``V`` and exponent ``z``::

       nvar = floor((R V + 2^(16 + z)) / 2^(17 + z))

   The dimension fails when ``nvar > 65535``.

The superframe is solved when its preamble's first beat on link E had
``tag.matched`` set, the fit is not blanked, ``N >= LS_MIN_POS`` = 96 and no
dimension failed. Its fit
is then the taps ``h_i`` and the noise variance of every dimension, with the
state count of the fit. Otherwise the superframe is unsolvable: ``o_ev_fail``
pulses once and no part of its fit is used. The causes are a blanked or
unmatched superframe, too few positions, a pivot below the threshold, a tap
out of range, noise-only pilots and a noise variance out of range. A fitted
set therefore never holds a saturated tap or noise variance.

Every fit is solved a fixed number of clocks after the clock in which the
last beat of segment 127 leaves on link E, as section Loading a set gives, and
an assertion checks that no fit takes more than ``LS_SOLVE_MAX`` = 600 clocks.
The solver handles one closed fit at a time, and the next fit accumulates
meanwhile.

A solved fit agrees with the exact least-squares solution of its own sums.
With ``G`` and ``B`` taken as real numbers, the reference taps are ``h_f = 2
G^-1 B / 3`` in LSBs of the target format (``h_f[2] = 0`` for the 2-tap
target). The reference noise variance ``nvar_f`` is ``R / (4 N)`` in LSBs of
the NVAR format, with ``R`` from step 8 evaluated with ``h_f`` in place of
``h_i``. Every fitted tap lies within one LSB of ``h_f``, and the noise
variance within ``8 + nvar_f / 100`` LSB of ``nvar_f``.

The following table gives the formats of the fit. Every quantity is exact
unless the table says otherwise.

=================== ===== ======== ======== =====================================
Register            Width Fraction Sign     Note
=================== ===== ======== ======== =====================================
``N``               9     0        unsigned At most 190 (3 taps), 319 (2 taps)
``Gij``             10    0        signed   ``G01``, ``G02``, ``G12``
``B_i``             21    6        signed
``Q``               31    12       unsigned
``M``               18    0        signed
``D2``              17    0        unsigned
``D3``              25    0        unsigned
``K_i``             39    6        signed
``h_i``             10    7        signed   Range tested before use
``R``               36    14       unsigned
``nvar``            16    12       unsigned Range tested before use
=================== ===== ======== ======== =====================================

``orm_tgt`` ports
-----------------

The following table lists the ports of ``orm_tgt``.

==================== ===== ======================== ==================================================
Port                 Dir   Type                     Meaning
==================== ===== ======================== ==================================================
``i_clk``            in    1                        Clock
``i_rst_n``          in    1                        Synchronous reset, active low
``i_cfg``            in    ``orm_cfg_t``            Committed configuration
``i_valid``          in    1                        Beat entering ``orm_cpr`` (link D)
``i_tag``            in    ``orm_tag_t``            Its tag
``i_rot_valid``      in    1                        Rotated beat (link E), for the fit
``i_rot_tag``        in    ``orm_tag_t``            Its tag
``i_rot_x``          in    ``orm_sym_vec_t``        Rotated symbols, polarization X
``i_rot_y``          in    ``orm_sym_vec_t``        Rotated symbols, polarization Y
``i_acq_good``       in    1                        Quality state of ``orm_meq``, level
``o_tgt_bank``       out   ``orm_tgt_set_t [1:0]``  Target sets by ``epoch[0]`` (link F)
``o_trk_bank``       out   ``orm_trk_tgt_t [1:0]``  Tracking targets by ``epoch[0]``
``o_ev_fail``        out   1                        Pulse, a superframe's fit is unsolvable
==================== ===== ======================== ==================================================
