Frequency correction, equalizer and tap adaptation
==================================================

``orm_cfo`` removes the carrier frequency offset from the aligned beats with
one numerically controlled oscillator (NCO). ``orm_meq`` filters the
derotated T/2 samples with a 2x2 butterfly FIR and writes ``SYM_PER_CLK``
symbols per polarization a clock. ``orm_tap`` acquires the FIR taps from a
captured preamble, tracks them from the pilots of every segment and hands
them to ``orm_meq`` at fixed segments. The values below are what the three
units produce, bit for bit. Clocks and pipeline depths are implementation and
appear only in the latency figures.
In the formulas, ``sat_N(v)`` clamps ``v`` to the range of an ``N``-bit two's
complement register.

Segment numbering
-----------------

Every loop update names the segment from which it applies. A segment is
identified across superframes by its segment number::

    ID = (128 * tag.epoch + tag.seg) mod 512

so ``ID + D`` is the segment ``D`` positions later, counted across the
preamble. A segment ``A`` is before segment ``B`` when ``(B - A) mod 512``
lies between 1 and 255. An update that is ready before its segment is held.
An update that reaches its unit after the first beat of its segment has
entered is late, which is a design fault caught by an assertion.

A stream is the run of beats that ``orm_frm`` emits from a detection until it
stops. The framer may finish a segment after it has entered hunt, so the
stream ends on the first clock on which ``i_sync_state`` is ``SYNC_HUNT``, no
beat arrives, and the latest beat was the last beat of a preamble or segment.
This is the clock of the framer's own ``o_stream_end``, and an assertion in
``orm_top`` checks that the two agree. ``orm_cfo`` detects the end at its
input and passes it down link C with the beats as ``o_stream_end``, and
``orm_meq`` passes it on to ``orm_cpr`` on link D. Bubbles (beats with valid
low) carry no data and change nothing below except latency.

NCO and derotation
------------------

The NCO holds a phase ``THETA`` (unsigned, 32 bits, ``2^32`` is one turn) and
a frequency ``F`` (signed, 32 bits, turns per T/2 sample in units of
``2^-32``). It covers half a turn per sample either way, beyond the quarter
turn (1.6 GHz at 3.2 GBd) that a coarse estimate can give. For every
valid beat ``b`` with frequency ``F_b`` (the value in force after any update
that applies at this beat) and sample ``j`` = 0 to ``2 * SYM_PER_CLK - 1``::

    PHI[j]     = (THETA_b + j * F_b) mod 2^32
    IDX[j]     = ((PHI[j] + 2^21) >> 22) mod 1024
    THETA_b+1  = (THETA_b + 2 * SYM_PER_CLK * F_b) mod 2^32

``THETA`` and ``F`` are zero after reset. ``THETA`` advances only on valid
beats, and neither is cleared at the end of a stream.

The sine table holds ``Q[k] = floor(2048 sin(2 pi k / 1024) + 1/2)`` for
``k`` = 0 to 256 (12-bit unsigned, 11 fraction bits). For an index ``i`` with
quadrant ``i >> 8`` and remainder ``r = i mod 256``::

    SIN(i) = Q[r], Q[256 - r], -Q[r], -Q[256 - r]   for quadrant 0, 1, 2, 3
    COS(i) = SIN((i + 256) mod 1024)

Each input sample ``x`` (integer, ``RX_W`` bits) of either polarization is
derotated by ``exp(-j 2 pi PHI / 2^32)``::

    V.re = x.re * COS(IDX) + x.im * SIN(IDX)
    V.im = x.im * COS(IDX) - x.re * SIN(IDX)
    out  = sat_10(floor((V + 2^9) / 2^10))          per component

The output is in the DROT format (10 bits, 1 fraction bit). The tag passes
unchanged. The same rotation rotates the capture in ``orm_tap``, where ``x``
is already in the DROT format, so there ``out = sat_10(floor((V + 2^10) /
2^11))``.

Coarse frequency estimate
-------------------------

``orm_cfo`` forms its own lag-1 and lag-8 correlations from the raw preamble
beats on link B. The framer's correlation output is not used. For preamble
symbol ``n`` = 0 to 63 and polarization ``p``, ``r_p[n]`` is input sample
``2 (n mod SYM_PER_CLK)`` of preamble beat ``n / SYM_PER_CLK`` (the sample at
the symbol centre, integers). ``c_q[n]`` is the corner of preamble symbol
``n`` on polarization ``q`` with components +1 or -1 (-1 where the table bit
is set). For lag ``L`` = 1 and 8::

    W_L[n] = conj(c_X[n] conj(c_X[n-L]) + c_Y[n] conj(c_Y[n-L])) / 2
    C_L    = sum over n = L .. 63 of  W_L[n] * sum over p of r_p[n] conj(r_p[n-L])

``W_L[n]`` has integer components between -2 and 2, and ``C_L`` is exact
(26 bits signed). Because the sum runs over both polarizations, a
polarization rotation leaves ``C_L`` unchanged, and an offset of ``f`` Hz turns
it by ``2 pi f L T``.

Each ``C_L`` is scaled to 16 bits before its angle is taken. With ``B`` the
smallest integer of at least 0 for which both components lie in
``[-2^B, 2^B)``, the shift is ``s = max(0, B - 15)`` and the scaled value is
``C_L >> s`` (arithmetic shift, floor). The angle ``A_L`` (unsigned, 16 bits,
``2^16`` is one turn) is the phase output of ``orm_cordic`` in vectoring mode
for that input, with ``IN_W`` = 16, ``STEPS`` = 16, ``GUARD`` = 4 and a zero
input phase, as the common blocks section defines it. With ``sgn16`` the
16-bit two's complement reading::

    OMEGA = 8 sgn16(A_1) + sgn16((A_8 - 8 A_1) mod 2^16)     turns/symbol, 2^-19
    F_new = OMEGA * 2^12

The lag-8 angle sets the precision and the lag-1 angle removes its
eight-fold ambiguity, which holds while the lag-1 error stays below 1/16 of
a turn.

An estimate is taken only while a coarse request is pending, and only from a
matched preamble untouched by blanking or loss of signal (``tag.matched`` and
``tag.good`` on its last beat). The request is set at reset, at the end of a
stream, and by ``i_coarse_req`` from ``orm_tap``. It is cleared by the
estimate. A preamble that is unmatched or touched, or arrives with no request
pending, gives no estimate. The estimate of the preamble of epoch
``e`` applies from the first beat of segment ``CFO_APPLY_SEG`` = 4 of that
superframe (``ID = 128 e + 4``). From that beat ``F = F_new``, as the fine
loop below describes, and ``THETA`` continues without a step. When the
estimate is taken, ``orm_cfo`` reports to ``orm_tap`` the correction
``DF = (F_new - F_pre)`` (signed, 32 bits, modulo ``2^32``), where ``F_pre`` is
the frequency that derotated the preamble. The end of a stream drops an
estimate that has not yet applied.

Fine frequency loop
-------------------

``orm_cpr`` reports one phase drift ``DELTA`` per segment (signed, 16 bits,
turns per segment in units of ``2^-16``, positive when the phase of the
derotated signal grows), with the segment's ``ID`` and ``good`` flag. A drift
from segment ``k`` whose ``good`` flag is set applies from the first beat of
segment ``k + FINE_D``, where ``FINE_D`` is 14 at full size and 10 in the
reduced build. It is dropped instead when no coarse estimate of its stream
has applied at segment ``k`` or before it, when the stream ends before
segment ``k + FINE_D``, or when a coarse estimate applies at a segment after
``k`` and not after ``k + FINE_D``. When a drift applies, with ``KP`` and ``KI`` the
configuration fields ``cfo_kp`` and ``cfo_ki`` in force at that beat::

    I = sat_32(I + floor((KI * DELTA + 2^3) / 2^4))
    F = sat_32(I + floor((KP * DELTA + 2^1) / 2^2))

A coarse estimate sets ``I`` to ``F_new`` when it applies. ``F`` keeps its
value between updates. A full correction of a drift would add
``DELTA * 2^16 / 192`` to ``F``, so ``KI`` = 255 takes about 4.7 % of it a
segment and ``KP`` = 255 about 19 %. ``orm_cfo`` loads ``cfo_kp`` and
``cfo_ki`` from the committed set at the first beat of every preamble.

Up to 16 drifts wait for their segment. ``orm_cpr`` must deliver the drift of
segment ``k`` at least six clocks before the first beat of segment
``k + FINE_D`` enters ``orm_cfo``. A drift that arrives later is dropped, and
an assertion fires.

Butterfly equalizer
-------------------

Within a stream, ``x_q[t]`` is the derotated sample ``t`` of polarization ``q``,
counted over the valid beats of the stream, so sample ``j`` of the stream's
``b``-th beat is ``t = 2 SYM_PER_CLK b + j``. Samples before the first beat or
after the last beat of the stream are zero. Output symbol ``m`` of beat ``b``
on polarization ``p`` is centred on input sample ``2m`` of that beat::

    Y = sum over q = 0, 1 and k = 0 .. 10 of  h[p][q][k] * x_q[2 SYM_PER_CLK b + 2m + 5 - k]
    y = sat_12(floor((Y + 2^8) / 2^9))                 per component

``h`` is the active tap set of beat ``b`` (``TAP_W`` = 16 bits, 14 fraction
bits), tap 5 is the centre tap, and the products and the sum are exact. The
result is in the SYM format (12 bits, 6 fraction bits). Symbol ``m`` of the
last beat needs the first four samples of the next beat, so a beat leaves
``orm_meq`` once the next valid beat has entered. The last beat of a stream
leaves at the end of the stream, with zeros for the missing samples. Output
beat ``b`` carries the tag of input beat ``b``, with ``good`` changed as
described below. The end of the stream leaves on link D as ``o_stream_end``,
on the clock after the last beat of the stream, and ``o_valid`` is low on
that clock.

Tap sets and swap
-----------------

``orm_meq`` holds an active and a standby tap set. After reset both hold the
initial set: ``h[p][p][5] = 2^11`` (0.125) on both polarizations and every
other tap zero. ``orm_tap`` writes the whole standby set at once and never
writes it while a swap request is pending.

A swap request names a segment ``ID`` and a quality value. When the first
beat of that segment enters ``orm_meq``, the active set takes the standby set
(which keeps its value), the quality state takes the request's value, and
``orm_meq`` acknowledges. The new set filters every symbol of that beat and
of the beats after it. A request whose segment has already passed is late
and is carried out at the next segment's first beat. A request that only
changes the quality state is a swap with an unchanged standby set.

The quality state is 0 after reset and from the end of a stream. A segment
whose first beat sees a quality state of 0 leaves with ``good`` cleared on
every beat. Otherwise ``good`` passes unchanged. Preamble beats keep their
tag. A request that ``orm_tap`` withdraws before its segment arrives is not
carried out.

At the last beat of every segment, ``orm_meq`` exports the regressor window of
its pilot positions 94 and 95 to ``orm_tap``: the samples ``x_q[t]`` for
``t`` = 183 to 195 of both polarizations, with ``t`` counted from the first
sample of the segment. Samples 192 to 195 belong to the next beat of the
stream, and are zero when the stream ends after the segment. These are
exactly the samples that the filter used for symbols 94 and 95.

Acquisition
-----------

``orm_tap`` captures the preamble beats of link C (derotated, DROT format)
while it waits for an estimate. When ``orm_cfo`` reports a coarse estimate for
the preamble of epoch ``e`` and the capture holds all of that preamble,
``orm_tap`` runs a fixed number of LMS passes over the capture. Before the
passes read it, the capture sample ``i`` = 0 to 127 of each polarization
(sample ``i mod (2 SYM_PER_CLK)`` of preamble beat ``i / (2 SYM_PER_CLK)``)
is rotated by ``-(DF * i mod 2^32)`` with the NCO table and rounding above.
This gives ``x_q[i]``, the preamble as the new frequency would have
derotated it.

The step is normalized to the power of the rotated capture, summed over both
polarizations and clamped from below so that a weak or silent capture can't
give a large step::

    PW = sum over q and i = 0 .. 127 of x_q[i].re^2 + x_q[i].im^2
    PC = max(PW, 2^18)

The reciprocal of the common blocks section (``IN_W`` = 28, ``MANT_W`` = 16,
``TABLE_BITS`` = 8, one Newton step) turns ``PC`` into the mantissa ``W``
and the exponent ``w``, so that ``W / 2^(15 + w)`` approximates ``1 / PC``
and ``w`` is at least 18. Every pass computes ``PW`` from the samples it
reads, so every pass of an acquisition gives the same ``W`` and ``w``.

The training target of symbol ``m`` on polarization ``p`` uses the preamble
corners ``s_p[m]`` with components +3 or -3 and the acquisition target
``g[d][j]`` of each real dimension ``d`` (X I, X Q, Y I, Y Q) in the TGT
format, where ``g[d][0]`` multiplies the newest symbol. The acquisition
target depends on the mode of the bank of epoch ``e``:

* least-squares mode (``tgt_ls_mode`` set): ``g[d][j] = train_h[j]`` for
  every dimension, with ``g[d][2] = 0`` when ``train_three_tap`` is clear;
* fixed mode (``tgt_ls_mode`` clear): ``g[d][j] = C[d][j]``, the tracking
  target of epoch ``e`` (carrier specification, section Tracking target),
  which in fixed mode is ``tgt_h[d]`` made monic, with ``g[d][2] = 0`` when
  ``tgt_three_tap`` is clear.

The equalizer is then acquired to the target that tracking and the
acquisition check use in fixed mode. In least-squares mode the target set of
epoch ``e`` may still be a fit to the previous equalizer, so the acquisition
keeps to ``train_h``. For ``m`` = 3 to 61, with the working taps ``h`` and the
equalizer arithmetic above::

    y_p[m]    = sat_12(floor((sum_q sum_k h[p][q][k] x_q[2m + 5 - k] + 2^8) / 2^9))
    d_p[m].re = sum over j of g[2p][j]     * s_p[m - j].re     (7 fraction bits)
    d_p[m].im = sum over j of g[2p + 1][j] * s_p[m - j].im
    e_p[m]    = d_p[m] - 2 y_p[m]                              (7 fraction bits)
    G[p][q][k] = sum over m = 3 .. 61 of e_p[m] * conj(x_q[2m + 5 - k])
    S = sum over p and m = 3 .. 61 of e.re^2 + e.im^2
    MSE = min(65535, floor((S + 2^12) / 2^13))

``MSE`` is the preamble error power per symbol, 16 bits unsigned with 8
fraction bits (``S`` is divided by 128 rather than by the 118 symbols). It is
reported on ``o_mse`` and takes no part in any decision, because 22 complex
taps per output fitted to 59 symbols read a capture error well below their
true error. The LMS update of every tap, for the real and imaginary parts
apart, leaks the tap by ``2^-ACQ_LEAK`` and adds the normalized step::

    K  = floor((h + 2^(ACQ_LEAK - 1)) / 2^ACQ_LEAK)
    V  = floor((G * W + 2^(s - 1)) / 2^s),     s = mu_acq_log2 + w - 1
    h' = sat_16(h - K + V)

With ``p = PW / 256`` the mean power of a capture sample, the step is
``2^-mu_acq_log2 * G / p`` in real units, so the fitted taps don't depend on
the input level. ``G * W`` is exact (48 bits signed).

Pass ``n`` = 1, 2, ... computes ``G``, ``PW`` and ``MSE_n`` with the working
taps ``h_(n-1)``, where ``h_0`` is the turned set (subsection Initial phase),
and gives ``h_n``. The number of passes ``P`` is ``acq_max_pass``, or 1 when
that field is 0. The outcome of pass ``n`` applies at segment ``S_n =
ACQ_FIRST_SLOT + (n - 1) * ACQ_SLOT_STEP`` of superframe ``e`` (ID
``128 e + S_n``). The following table gives the constants.

==================  =========  =======
Constant            Full size  Reduced
==================  =========  =======
``ACQ_FIRST_SLOT``  12         4
``ACQ_SLOT_STEP``   8          2
``ACQ_LEAK``        6          6
==================  =========  =======

Every pass ends in one swap request for its segment, which writes ``h_n`` to
the standby set. Passes 1 to ``P - 1`` swap with quality 0. Pass ``P`` swaps
with quality 1, which is the acquired swap, and tracking starts from it.
Segments before ``S_P`` of an acquisition therefore leave ``orm_meq`` marked
invalid. Whether the acquisition succeeded is judged afterwards on the pilots
(section Acquisition check). With 15 passes the acquired swap falls at
segment 124 at full size and 32 in the reduced build. An acquisition that is
cut by the end of its stream stops there, and its later segments get no
swap. Every acquisition starts from the initial set turned to the phase of
its own capture, in fixed mode and in least-squares mode alike, whether it
follows reset, a touched unit, a retrain or a target change. ``orm_tap``
uses the configuration bank of epoch ``e``. In fixed mode it takes the
acquisition target from ``i_trk_bank[e[0]]`` in the clock of the coarse
estimate and keeps it for every pass. ``orm_tgt`` loads the set of epoch
``e`` when the first preamble beat leaves ``orm_meq``, which is at most 13
clocks after the last preamble beat enters ``orm_cfo``, so its tracking
target is in force at least 5 clocks before the estimate and is not
rewritten before the load of epoch ``e + 2``.

The slots leave the phase step and every pass time to finish before the
pass's segment reaches ``orm_meq`` in a stream without bubbles (see the
latency figures below). Bubbles only add clocks between segments, so a pass
can't become late.

Initial phase
~~~~~~~~~~~~~

The capture still carries the carrier phase, which the leak and the fixed
number of passes can't remove from a real initial set when it is large.
After the coarse estimate and before pass 1, the centre taps of each
polarization are therefore turned by the phase of that polarization's
correlation with its training values. With the rotated capture ``x_q[i]``
and the training values ``d_p[m]`` of the passes, the correlation of the
centre tap (``k`` = 5) of polarization ``p`` is::

    c_p = sum over m = 3 .. 61 of  d_p[m] * conj(x_p[2m])

The sum is exact (31 bits signed, 8 fraction bits). It equals ``G[p][p][5]``
of a pass in which every tap is zero.

Each ``c_p`` is scaled to 12 bits before its angle is taken. With ``B`` the
smallest integer of at least 0 for which both components of ``c_p`` lie in
``[-2^B, 2^B)``, the shift is ``s = max(0, B - 11)`` and the scaled value is
``c_p >> s`` (arithmetic shift, floor). The angle ``A_p`` (unsigned, 10
bits, ``2^10`` is one turn) is the phase output of ``orm_cordic`` in
vectoring mode for that input, with ``IN_W`` = 12, ``PHASE_W`` = 10,
``STEPS`` = 10, ``GUARD`` = 2, ``GAIN_COMP`` = 0 and a zero input phase. When
``c_p`` is zero, ``A_p`` is 0.

The turned set takes its centre taps from the NCO sine table above, and
every other tap is zero::

    h_0[p][p][5].re = COS(A_p)
    h_0[p][p][5].im = SIN(A_p)                 p = 0, 1

Its centre taps have the magnitude 0.125 of the initial set, and ``c_p`` = 0
gives polarization ``p`` the centre tap of the initial set. A capture
``x_p = exp(j phi_p) s_p`` gives ``c_p`` the angle ``-phi_p``, so the turned
set takes the phase of each polarization out of the equalizer output. The
two angles are taken apart because a polarization rotation with retardance
gives the two polarizations phases up to half a turn apart, and one angle
common to both would leave each of them half that difference.

Only acquisition uses the turned set. The initial set that a retrain, a
target change or a touched unit writes to the standby set stays the real
one, because every segment that it filters leaves ``orm_meq`` marked
invalid.

Adaptation states
-----------------

``orm_tap`` has four states. The following table gives every transition.
Reset and the end of a stream take every state to ``WAIT``, drop any pending
request and clear the regressor ring.

===========  ===========================================================  ===========
State        Event                                                        Next
===========  ===========================================================  ===========
``WAIT``     coarse estimate for a preamble held whole in the capture     ``RUN``
``WAIT``     coarse estimate without a whole capture of its preamble      ``WAIT``
``RUN``      acquired swap acknowledged                                   ``TRACK``
``RUN``      first beat of a new epoch whose target changed               ``WAIT``
``TRACK``    retrain outcome of a segment report                          ``RETRAIN``
``TRACK``    first beat of a new epoch whose target changed               ``WAIT``
``RETRAIN``  swap of the retrain outcome acknowledged                     ``WAIT``
``RETRAIN``  first beat of a new epoch whose target changed               ``WAIT``
any          unit with ``tag.good`` clear on link C                       ``WAIT``
===========  ===========================================================  ===========

In ``WAIT`` every preamble beat is written into the capture at its beat index,
so the capture holds the latest preamble. The capture is whole when all
``PRE_BEATS`` beats of one preamble arrived in order and no unit with
``tag.good`` clear has arrived since its first beat. A coarse estimate that
finds no whole capture of its own preamble (same epoch) requests a new one.
The capture is a 1R1W RAM of ``PRE_BEATS`` words of both polarizations'
samples (8 x 640 bits at full size).

Tracking
--------

From the acquired swap at segment ``T0 = S_P``, ``orm_tap`` tracks the taps
by leaky LMS, with one update per segment formed from two kinds of positions.
The pilot positions are known, and their errors use the pilots of the
segment. The data positions are chosen symbols of the segment, and their
errors use the detector's own hard decisions. The tracking period holds
``T0`` and every later segment of the stream, that is every segment whose
first beat enters ``orm_meq`` at or after the acquired swap, until
``orm_tap`` leaves ``TRACK``. Segment IDs wrap every 512 segments, so
membership follows the stream order and never an ID comparison. Every
segment ``k`` of the tracking period gives at most one outcome, an update or
a retrain outcome, and the outcome applies from segment ``k + D_DD``. The
tracked state is a set of accumulators ``A`` with 17 more fraction bits than
the taps, so small steps and the leak are not lost to rounding. The acquired
set starts it::

    A = h_P * 2^17                           (every tap, real and imaginary part)

The equalizer is trained toward the tracking target of the segment's own
epoch, which ``orm_tgt`` derives from the target set of that epoch by making
each dimension's taps monic (carrier specification, section Tracking
target). In least-squares mode the target set is fitted to the equalizer's
own output, so the equalizer and the target settle jointly, and the monic
form fixes the gain that the two would otherwise trade. In least-squares mode
the training target ``train_h`` serves acquisition, and tracking follows it
only while the target set of the epoch is the training set. In fixed mode
acquisition and tracking train toward the same monic fixed target. Both kinds
of positions of segment ``k`` use the tracking target ``c[d][j]`` of the
segment's epoch ``e`` (``i_trk_bank[e[0]]``) for the real dimensions ``d``
(X I, X Q, Y I, Y Q), with ``c[d][2] = 0`` for two taps.

The pilot positions ``P`` of a segment are the positions whose target output
depends on pilots only: ``P = {95}`` when the tracking target of the
segment's epoch has three taps and ``P = {94, 95}`` when it has two. An
update uses at most ``POS_MAX`` positions, pilot and data together. The data
positions ``D`` are the first ``POS_MAX - |P|`` symbols of the table
``DD_POS`` below, so all ``DD_M`` of them with the 3-tap target and all but
the last with the 2-tap target. The table is the same in every segment and
at both builds. Every data position lies between 3 and 92 and the positions
are at least 8 symbols apart, so the regressor window and the target window
of each of them lie inside its own segment. No pilot, no ``tag.hist`` symbol
and no sample of another unit enters a data position.

Every other tracking quantity of segment ``k`` (``mu_trk_log2``,
``leak_log2``, ``dd_en``, ``mu_dd_log2``, ``acq_mse_thr``, ``div_mse_thr``
and ``div_run``) comes from the configuration bank of the segment's own
epoch.

Pilot errors
------------

``orm_tap`` takes from link E the rotated symbols ``Y'_p[94]`` and
``Y'_p[95]`` of the segment's last beat (symbols ``SYM_PER_CLK - 2`` and
``SYM_PER_CLK - 1`` of that beat) and its pilots ``s_p[93]``, ``s_p[94]``
and ``s_p[95]`` from ``tag.pilots``, with components +3 or -3. The report of
the segment gives the phases ``T(94)`` and ``T(95)`` with which ``orm_cpr``
rotated those symbols. For ``m`` in ``P`` and polarization ``p``::

    d_p[m].re = sum over j of c[2p][j]     * s_p[m - j].re     (7 fraction bits)
    d_p[m].im = sum over j of c[2p + 1][j] * s_p[m - j].im
    e'_p[m]   = d_p[m] - 2 Y'_p[m]                               (7 fraction bits)

per real and imaginary component. The error is rotated back by the phase of
its symbol, ``exp(+j 2 pi T(m) / 2^16)``, with the NCO sine table above and
the index::

    IDX_m = ((T(m) + 2^5) >> 6) mod 1024
    V.re  = e'.re * COS(IDX_m) - e'.im * SIN(IDX_m)
    V.im  = e'.im * COS(IDX_m) + e'.re * SIN(IDX_m)
    e_p[m] = sat_16(floor((V + 2^10) / 2^11))                 per component

``e_p[m]`` is the error of the equalizer output ``y_p[m]`` against the target
turned by the carrier phase, in 7 fraction bits. Position 94 with the 3-tap
target is not in ``P`` and its error is 0.

Data errors
-----------

``orm_bcjr`` returns the hard decision of every symbol of a segment on
``i_dec`` (detection specification, section Hard decisions), with
``i_dec_valid`` and the segment's tag ``i_dec_tag``. The decision of symbol
``n`` of dimension ``d`` is a level index, and ``a_d[n]`` is its value -3,
-1, +1 or +3. Link E gives the rotated symbol ``Y'_p[m]`` of every data
position and, on ``i_rot_phase``, the phase ``T(m)`` with which ``orm_cpr``
rotated that symbol (16 bits, ``2^16`` is one turn, the convention of
``T(94)`` and ``T(95)``). For data position ``m`` and polarization ``p``::

    d_p[m].re = sum over j = 0 .. 2 of c[2p][j]     * a_(2p)[m - j]        (7 fraction bits)
    d_p[m].im = sum over j = 0 .. 2 of c[2p + 1][j] * a_(2p+1)[m - j]
    e'_p[m]   = d_p[m] - 2 Y'_p[m]

and ``e'_p[m]`` is rotated back by ``T(m)`` to ``e_p[m]`` exactly as a pilot
error, with the same index, products, rounding and ``sat_16``. Each position
uses its own phase, not the phase of a boundary. On a noiseless channel with
the taps and phase settled, every decision is the sent symbol and every data
error is 0.

The decisions of segment ``k`` are whole when ``orm_tap`` receives on the
decision input the beats 0 to ``SEG_BEATS - 1`` of segment ``k`` one after
another (bubbles between them are allowed), each with ``tag.good`` set. The
update of segment ``k`` takes data terms only when all of these hold:

* ``dd_en`` is set in the bank of the segment's epoch;
* the acquisition check of the tracking period has passed at an earlier
  report (section Acquisition check), so the first ``ACQ_CHECK`` counted
  reports never take data terms;
* the report of the segment has the slip flag clear;
* the decisions of the segment are whole.

A segment that has no decisions (dropped at dispatch by the detector) or
whose decisions are not whole gives a pilot-only update. ``orm_tap`` knows
that the decisions of a segment are missing when a decision beat of a later
segment arrives. A dispatch drop is a fault of the detector that its own
assertion reports, and the rule assumes that the next segment's first
decision beat arrives before the update is due. Invalid segments, untrusted segments and segments of another tracking
period give no update at all (section Tap update), so they give no data
terms either. Segments that ``orm_llr`` drops at its output FIFO keep their
data terms, because the decisions are taken ahead of the FIFO and the taps
never depend on ``TREADY``.

Tap update
----------

The regressor of position ``m`` is the equalizer input of that symbol,
``x_q[2m + 5 - k]``, with ``x`` as ``orm_meq`` filtered it. For pilot
positions it is taken from the window that ``orm_meq`` exports for the
segment, and for data positions ``orm_tap`` takes it from link C, which
carries the same samples. The gradients are exact, as in acquisition::

    GP[p][q][k] = sum over m in P      of e_p[m] * conj(x_q[2m + 5 - k])   (8 fraction bits)
    GD[p][q][k] = sum over m in D      of e_p[m] * conj(x_q[2m + 5 - k])   (8 fraction bits)

``GD`` is 0 for an update without data terms. The step is normalized by the
capture power of the acquisition that started the tracking period, ``W`` and
``w`` of its passes. Updates are counted from the start of the tracking
period, and the pilot step shift of the ``u``-th update (``u`` = 1, 2, ...)
follows a fixed schedule, larger at first so that the taps move quickly from
the acquired set to the tracking target::

    U = max(0, mu_trk_log2 - TRK_BOOST)       u <= TRK_FAST
    U = mu_trk_log2                           u >  TRK_FAST

The data step shift is ``mu_dd_log2`` and follows no schedule. With ``L =
leak_log2``, every accumulator, real and imaginary part apart, is updated
by::

    K  = floor((A + 2^(L-1)) / 2^L)           L > 0
    K  = 0                                    L = 0
    VP = sat_35(floor((GP * W + 2^(t-1)) / 2^t))    t = U + w - 18 > 0
    VP = sat_35(GP * W)                             t = 0
    VD = sat_35(floor((GD * W + 2^(r-1)) / 2^r))    r = mu_dd_log2 + w - 18 > 0
    VD = sat_35(GD * W)                             r = 0
    A' = sat_33(A - K + VP + VD)

which is a step of ``2^-U * GP / p + 2^-mu_dd_log2 * GD / p`` in real units,
and a leak of ``2^-L`` of every tap toward zero per update. ``L`` = 0 turns
the leak off. ``A - K + VP + VD`` is summed exactly before the saturation.
The tap written to ``orm_meq`` is::

    h = sat_16(floor((A' + 2^16) / 2^17))

Updates are applied to ``A`` in segment order. The set ``h(k)`` after the
update of segment ``k`` is written to the standby set and swapped in with
quality 1 at segment ``ID = k + D_DD``. The active set of a segment ``j`` of
the tracking period is therefore ``h(k)`` of the latest segment ``k`` that
gave an update with ``k + D_DD <= j``, or the acquired set when there is none.
The following table gives the constants.

================  =================================  =================================
Constant          Full size                          Reduced
================  =================================  =================================
``D_DD``          28                                 13
``RGR_SLOTS``     32                                 16
``RPT_QUEUE``     16                                 16
``SET_QUEUE``     32                                 16
``TRK_FAST``      256                                256
``TRK_BOOST``     2                                  2
``POS_MAX``       12                                 12
``DD_M``          11                                 11
``DD_POS``        4, 12, 21, 29, 38, 46, 55, 63,     4, 12, 21, 29, 38, 46, 55, 63,
                  71, 80, 88                         71, 80, 88
================  =================================  =================================

``D_DD`` is set by the decisions, which end about 280 clocks after the first
beat of a segment enters ``orm_meq`` at full size and about 555 clocks after
it in the reduced build (the carrier unit's delay, the detector's load and
run, and the collector). The gradient of a segment is formed once its
decisions have ended, on one array of 44 complex multipliers that takes one
position a clock, so the ``POS_MAX`` positions of a segment take exactly the
12 clocks of a full-size segment. The set is ready about 30 clocks after the
decisions have ended and is written once the swap of the set before it has
been acknowledged. The request then leaves at least 9 clocks before the
first beat of segment ``k + D_DD`` enters ``orm_meq`` at full size and 36 in
the reduced build, as measured by ``make test TESTS="tap_dd_full
tap_dd_reduced"``.
Input bubbles only add clocks between segments, and the carrier unit's delay
is counted in beats, so a stream without bubbles and without a preamble in
between is the worst case. An assertion checks that no update is late.

The pilot errors of a segment wait in a queue of ``RPT_QUEUE`` reports until
the gradient of the segment is formed, and the finished sets wait in a queue
of ``SET_QUEUE`` sets until the swap of the set before them has been
acknowledged. Every outcome of a segment ``D_DD`` or more before the latest
segment that has entered ``orm_meq`` has already been applied, so at most
``D_DD - 1`` sets wait, besides the one in the standby set. This holds across
an input gap of any length. When the carrier unit drains its ring in a gap
longer than ``IDLE_END`` (carrier specification, section Units, boundaries
and streams), the reports and the decisions of the drained segments arrive
early. Their sets wait in the queue and apply at the same segments as
without the gap, once those segments arrive, so a gap changes only latency
for ``orm_tap``. When the stream ends instead, the queued reports and sets
are dropped with the rest of the tracking state (section Adaptation states),
because the segments at which they would apply never arrive.

The regressors of a segment wait in two rings of ``RGR_SLOTS`` slots, 1R1W
RAMs behind the wrapper: the pilot window that ``orm_meq`` exports, and the
windows of the ``DD_M`` data positions taken from link C. The rotated
symbols and phases of the data positions wait in a third RAM from link E
until the decisions arrive, and the data errors in a fourth until the
gradient is formed. Segment ``ID`` uses slot ``ID mod RGR_SLOTS`` of each of
them, so a slot is rewritten only ``RGR_SLOTS`` segments later, after the
outcome of its segment has been formed. Assertions check that no slot of a
pending outcome is rewritten and that neither queue overflows.

A report gives no update, and leaves ``A`` and the schedule unchanged, in
each of these cases:

* the segment is invalid (``o_rpt_good`` clear);
* the segment is untrusted, because it was not equalized by the tracked set
  (it lies outside the tracking period, or its report arrives when
  ``orm_tap`` is not in ``TRACK``), or unmatched, because the ring holds no
  regressor of it from the tracking period.

Acquisition check
-----------------

A report is counted when it belongs to a segment of the tracking period,
arrives in ``TRACK`` and has ``o_rpt_good`` set. The pilot MSE of the first
``ACQ_CHECK`` = 8 counted reports is summed (19 bits). The eighth counted
report fails the check when::

    sum of the 8 pilot MSEs > 8 * acq_mse_thr

with ``acq_mse_thr`` in the pilot MSE format (10 fraction bits). A mean
taken over eight segments is stable enough for one threshold to suit every
operating Es/N0, because a failed acquisition leaves an error of the order
of the signal power while a noiseless channel only lowers the MSE of a good
one. A failed check pulses ``o_ev_acq_fail`` and turns that report into a
retrain outcome (section Divergence and retrain). The counted reports give
their updates and enter the divergence count as usual, and the segments from
``T0`` to the retrain leave ``orm_meq`` valid. A check that passes has no
effect on the taps, and every update of a later counted report may take
data terms (section Data errors).

Divergence and retrain
----------------------

The divergence count ``R`` (8 bits, saturating at 255) is cleared when
tracking starts. Every counted report increments ``R`` when its pilot MSE is
above ``div_mse_thr`` (same format, 10 fraction bits) and clears it otherwise.
Other reports leave ``R`` unchanged. Divergence is declared by a report that
increments ``R`` to ``div_run`` or above, unless ``div_run`` is 0, which
turns the detection off. It pulses ``o_ev_diverge``.

A failed acquisition check, a divergence, or a retrain request from
``CTRL.retrain`` turns the report of segment ``k`` into a retrain outcome in
place of its update. A check failure and a divergence on the same report
pulse both events. A request that arrives in ``TRACK`` is held until the
next report of a segment of the tracking period that arrives on a later
clock, and taken by it whatever its MSE and quality. A request in any other
state is ignored, because an acquisition is already under way. A retrain
outcome:

* raises the retrain level, which the monitor counts once per retrain;
* holds the pilot checks of segments ``k + 1`` to ``k + D_DD - 1``, which
  still leave ``orm_meq`` valid with the diverged taps;
* writes the initial set to the standby set and swaps it in with quality 0 at
  segment ``k + D_DD``, so that segment and every later one leave
  ``orm_meq`` marked invalid;
* after that swap is acknowledged, requests a coarse estimate and enters
  ``WAIT``.

Updates of segments before ``k`` still apply in segment order ahead of it,
and reports after ``k`` are ignored. ``orm_cfo`` then takes its estimate from the next matched preamble
after segment ``k + D_DD``, and ``orm_tap`` acquires on it.

The hold keeps the failed pilot checks of the diverged segments from dropping
frame lock. ``o_pilot_hold`` is high from the second clock after the report of
segment ``k`` to the clock of the report of segment ``k + D_DD - 1``, and
``orm_top`` passes no pilot check to ``orm_frm`` while it is high. The check
of segment ``k`` itself still counts, and the monitor still counts the held
failures as events. Only the end of a stream ends the hold early.

Target changes
--------------

A committed change of the training target or of the number of target taps
makes the tracked taps wrong for the new target, so it starts a retrain at
its epoch. The target of an epoch changed when its bank differs from the bank
of the previous epoch of the stream in any of these ways:

* in ``tgt_ls_mode`` or ``tgt_three_tap``;
* in ``train_h`` or ``train_three_tap`` while the new epoch's
  ``tgt_ls_mode`` is set;
* in ``tgt_h`` while the new epoch's ``tgt_ls_mode`` is clear.

In fixed mode the training target takes no part in acquisition or tracking,
so a commit that changes only ``train_h`` or ``train_three_tap`` starts no
retrain there. When the first beat of a new epoch whose target
changed enters ``orm_tap`` in ``RUN``, ``TRACK`` or ``RETRAIN`` (the first beat
of a stream is never a new epoch), and the beat is not touched (section
Blanking and loss of signal, which then applies instead), ``orm_tap``:

* enters ``WAIT``, stops a pass, and clears the ring, the divergence count,
  the acquisition check, a held retrain request and the queued updates;
* withdraws a pending swap request, which is then never carried out;
* writes the initial set to the standby set and requests a swap with quality
  0 for segment 0 of the new epoch (``ID = 128 e``), or for the next segment
  when that beat is a segment's;
* raises the retrain level;
* after that swap is acknowledged, requests a coarse estimate.

Every segment of the new epoch up to the next acquired swap therefore leaves
``orm_meq`` marked invalid, and no segment shaped to the old target is
decoded as valid with the new one. The coarse estimate is requested only
after segment 0 has entered, so ``orm_cfo`` takes it from the preamble of the
next epoch and ``orm_tap`` acquires there. In ``WAIT`` a change needs no
action, because the next acquisition uses the bank of its own epoch.

Blanking and loss of signal
---------------------------

``orm_frm`` clears ``tag.good`` on every unit touched by blanking or loss of
signal, and ``orm_tap`` watches this flag on link C. When the first beat of
a touched unit (preamble or segment) enters ``orm_tap``, in any state,
``orm_tap``:

* enters ``WAIT``, stops a pass, and clears the ring, the divergence count,
  a held retrain request, the queued updates and the capture;
* withdraws a pending swap request, which is then never carried out;
* writes the initial set to the standby set and requests a swap with quality
  0 for the next segment after the touched unit;
* requests a coarse estimate;
* raises the retrain level when it leaves ``RUN``, ``TRACK`` or ``RETRAIN``.

A blanking that spans several units repeats these steps at each of them, so
the swap is carried out at the first untouched segment. The touched units
keep the active set that they found. Because ``orm_cfo`` takes no estimate
from a touched preamble, the retrain takes both its offset and its taps from
the first matched preamble after the last touched unit, so a new rotation and
offset are acquired.

Every segment from the touched unit to the acquired swap therefore leaves
``orm_meq`` marked invalid. Its pilot report is kept out of the pilot-check
count of ``orm_frm`` and out of the divergence count, so reports that arrive
after the retrain never drop frame lock.

Formats
-------

The following table lists every datapath register of the three units.
Rounding is half up, as written in the formulas above.

===================  =====  ========  =======  ====================================
Register             Width  Fraction  Signed   Saturation and wrap
===================  =====  ========  =======  ====================================
``THETA``            32     32 turns  no       wraps
``F``, ``I``         32     32 turns  yes      saturates
``IDX``              10     10 turns  no       wraps
``Q``                12     11        no       table
derotated sample     10     1         yes      saturates
``C_L``              26     0         yes      cannot overflow
scaled ``C_L``       16     0         yes      by the shift
``A_L``              16     16 turns  no       wraps
correlation ``c``    31     8         yes      cannot overflow
scaled ``c``         12     0         yes      by the shift
angle ``A``          10     10 turns  no       wraps
``OMEGA``            20     19 turns  yes      cannot overflow
``DF``               32     32 turns  yes      wraps
equalizer output     12     6         yes      saturates
tap                  16     14        yes      saturates
``d``, ``e``         16     7         yes      cannot overflow
``G``                32     8         yes      cannot overflow
``S``                38     14        no       cannot overflow
``MSE``              16     8         no       saturates
``PW``               28     2         no       cannot overflow
``W``                16     15        no       reciprocal mantissa
``V`` (acquisition)  48     14        yes      cannot overflow
``d``, ``e'``        16     7         yes      cannot overflow
rotated error ``e``  16     7         yes      saturates
tracking ``GP``      32     8         yes      cannot overflow
tracking ``GD``      32     8         yes      cannot overflow
decision ``a``       3      0         yes      -3, -1, +1, +3
leak ``K``           33     31        yes      cannot overflow
``VP``, ``VD``       35     31        yes      saturates
accumulator ``A``    33     31        yes      saturates
count ``R``          8      0         no       saturates at 255
check sum            19     10        no       cannot overflow
update count ``u``   9      0         no       saturates at 511
tracking taps ``c``  10     7         yes      saturates
===================  =====  ========  =======  ====================================

Ports
-----

Every unit has ``i_clk``, ``i_rst_n`` and, where it uses configuration,
``i_cfg``. The following table gives the other ports of ``orm_cfo``.

=====================  ===  ====================  ==============================================
Port                   Dir  Type                  Meaning
=====================  ===  ====================  ==============================================
``i_valid``            in   1                     link B beat valid
``i_tag``              in   ``orm_tag_t``         link B tag
``i_x``, ``i_y``       in   ``orm_rx_vec_t``      link B samples
``i_sync_state``       in   ``orm_sync_state_e``  framer state, level
``i_coarse_req``       in   1                     pulse, request a coarse estimate
``i_drift_valid``      in   1                     pulse, one drift of a segment
``i_drift``            in   16 signed             drift in ``2^-16`` turns a segment
``i_drift_id``         in   9                     segment ``ID`` of the drift
``i_drift_good``       in   1                     the segment's ``good`` flag
``o_valid``            out  1                     link C beat valid
``o_tag``              out  ``orm_tag_t``         link C tag
``o_x``, ``o_y``       out  ``orm_drot_vec_t``    derotated samples
``o_stream_end``       out  1                     pulse, end of the stream, with the beats
``o_coarse_valid``     out  1                     pulse, coarse estimate taken
``o_coarse_df``        out  32 signed             ``DF`` of that estimate
``o_coarse_epoch``     out  2                     epoch of its preamble
``o_freq``             out  32 signed             ``F`` in force, for the monitor
``o_ev_coarse``        out  1                     pulse when a coarse estimate applies
=====================  ===  ====================  ==============================================

``o_coarse_valid`` is asserted after the last preamble beat has left on link
C. The following table gives the ports of ``orm_meq``.

=====================  ===  ====================  ==============================================
Port                   Dir  Type                  Meaning
=====================  ===  ====================  ==============================================
``i_valid``            in   1                     link C beat valid
``i_tag``              in   ``orm_tag_t``         link C tag
``i_x``, ``i_y``       in   ``orm_drot_vec_t``    link C samples
``i_stream_end``       in   1                     link C end of stream
``i_sb_wr``            in   1                     pulse, write the standby set
``i_sb_taps``          in   ``orm_tap_set_t``     standby set written
``i_swap_req``         in   1                     level, swap request pending
``i_swap_id``          in   9                     segment ``ID`` of the swap
``i_swap_good``        in   1                     quality state from that segment
``o_swap_ack``         out  1                     pulse, swap carried out
``o_valid``            out  1                     link D beat valid
``o_tag``              out  ``orm_tag_t``         link D tag
``o_x``, ``o_y``       out  ``orm_sym_vec_t``     equalized symbols
``o_stream_end``       out  1                     pulse, link D end of stream
``o_acq_good``         out  1                     quality state, level
``o_rgr_valid``        out  1                     pulse, regressor window of a segment
``o_rgr_id``           out  9                     segment ``ID`` of the window
``o_rgr_x``            out  ``orm_rgr_win_t``     samples 183 to 195, polarization X
``o_rgr_y``            out  ``orm_rgr_win_t``     samples 183 to 195, polarization Y
=====================  ===  ====================  ==============================================

``i_swap_req`` stays high until the clock after ``o_swap_ack``, unless
``orm_tap`` withdraws it at the end of a stream, at the first beat of a
touched unit or at the first beat of an epoch whose target changed (section
Target changes).
``orm_rgr_win_t`` holds 13 derotated samples, index ``r`` being sample
``183 + r``. The following table gives the ports of ``orm_tap``.

=====================  ===  ====================  ==============================================
Port                   Dir  Type                  Meaning
=====================  ===  ====================  ==============================================
``i_valid``            in   1                     link C beat valid
``i_tag``              in   ``orm_tag_t``         link C tag
``i_x``, ``i_y``       in   ``orm_drot_vec_t``    link C samples
``i_stream_end``       in   1                     link C end of stream
``i_coarse_valid``     in   1                     coarse estimate from ``orm_cfo``
``i_coarse_df``        in   32 signed             its ``DF``
``i_coarse_epoch``     in   2                     epoch of its preamble
``i_swap_ack``         in   1                     from ``orm_meq``
``i_rgr_valid``        in   1                     regressor window from ``orm_meq``
``i_rgr_id``           in   9                     its segment ``ID``
``i_rgr_x``            in   ``orm_rgr_win_t``     its samples, polarization X
``i_rgr_y``            in   ``orm_rgr_win_t``     its samples, polarization Y
``i_rot_valid``        in   1                     link E beat valid, from ``orm_cpr``
``i_rot_tag``          in   ``orm_tag_t``         link E tag
``i_rot_x``            in   ``orm_sym_vec_t``     link E rotated symbols, X
``i_rot_y``            in   ``orm_sym_vec_t``     link E rotated symbols, Y
``i_rpt_valid``        in   1                     segment report from ``orm_cpr``
``i_rpt_seg``          in   7                     its segment index
``i_rpt_epoch``        in   2                     its epoch
``i_rpt_good``         in   1                     the segment left ``orm_cpr`` valid
``i_rpt_phase``        in   2 x 16                ``T(94)`` (index 0) and ``T(95)``
``i_rpt_slip``         in   1                     the report's slip flag
``i_rot_phase``        in   ``orm_phase_vec_t``   link E phase ``T`` of every symbol
``i_dec_valid``        in   1                     decision beat valid, from ``orm_bcjr``
``i_dec_tag``          in   ``orm_tag_t``         its tag
``i_dec``              in   ``orm_dec_vec_t``     its decisions ``[dim][m]``, 4 dimensions
``i_pilot_mse``        in   16                    pilot MSE of the segment
``i_trk_bank``         in   ``orm_trk_tgt_t``     two tracking targets by ``epoch[0]``, from ``orm_tgt``
``i_retrain_req``      in   1                     pulse, ``CTRL.retrain`` written
``o_sb_wr``            out  1                     to ``orm_meq``
``o_sb_taps``          out  ``orm_tap_set_t``     to ``orm_meq``
``o_swap_req``         out  1                     to ``orm_meq``
``o_swap_id``          out  9                     to ``orm_meq``
``o_swap_good``        out  1                     to ``orm_meq``
``o_coarse_req``       out  1                     pulse to ``orm_cfo``
``o_retrain``          out  1                     level, retrain under way
``o_ev_acq_done``      out  1                     pulse, acquisition complete
``o_ev_acq_fail``      out  1                     pulse, acquisition failed
``o_ev_diverge``       out  1                     pulse, divergence declared
``o_pilot_hold``       out  1                     level, pilot checks kept from ``orm_frm``
``o_mse``              out  16                    ``MSE`` of the latest pass
=====================  ===  ====================  ==============================================

``o_retrain`` is set by a retrain outcome, by a target change that ends an
acquisition or tracking and by a touched unit that does so, and it is
cleared by the acquired swap or the end of a stream. ``o_ev_acq_done``
pulses when the acquired swap is acknowledged. The monitor counts one retrain at each rising
edge. ``orm_tap`` loads ``mu_acq_log2``, ``acq_max_pass``, ``acq_mse_thr``,
``mu_trk_log2``, ``leak_log2``, ``dd_en``, ``mu_dd_log2``, ``div_mse_thr``,
``div_run``, ``train_h``,
``train_three_tap``, ``tgt_ls_mode``, ``tgt_three_tap`` and ``tgt_h`` into
bank ``epoch[0]`` when the first beat of a new epoch reaches it on link C. Between streams the chain is empty, and both banks
follow the committed set.

Latency
-------

The following table gives the fixed latency of each unit in clocks, from a
beat on its input to the same beat on its output.

===========  ======  ==============================================
Unit         Clocks  Note
===========  ======  ==============================================
``orm_cfo``  7       from ``i_valid`` to ``o_valid``
``orm_meq``  6       from the next beat's ``i_valid`` to ``o_valid``
===========  ======  ==============================================

One LMS pass takes 79 clocks from its start to its result, and a coarse
estimate is reported 26 clocks after the last preamble beat enters
``orm_cfo``. The phase step ends 39 clocks after the coarse estimate at full
size and 53 in the reduced build, and pass 1 starts in the clock after it.
The request of pass 1 then leaves 6 clocks before the first beat of its
segment enters ``orm_meq`` at full size and 40 in the reduced build, as
measured by ``make test TESTS="tap_acq_full tap_acq_reduced"``.
