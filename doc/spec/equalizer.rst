Frequency correction, equalizer and tap acquisition
===================================================

``orm_cfo`` removes the carrier frequency offset from the aligned beats with
one numerically controlled oscillator (NCO). ``orm_meq`` filters the
derotated T/2 samples with a 2x2 butterfly FIR and writes ``SYM_PER_CLK``
symbols per polarization a clock. ``orm_tap`` acquires the FIR taps from a
captured preamble and hands them to ``orm_meq`` at fixed segments. The
values below are what the three units produce, bit for bit. Clocks and
pipeline depths are implementation and appear only in the latency figures.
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
``orm_cfo`` detects the end at its input and passes it down link C with the
beats as ``o_stream_end``. Bubbles (beats with valid low) carry no data and
change nothing below except latency.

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
matched preamble (``tag.matched`` on its last beat). The request is set at
reset, at the end of a stream, and by ``i_coarse_req`` from ``orm_tap``. It is
cleared by the estimate. A preamble that is unmatched, or arrives with no
request pending, gives no estimate. The estimate of the preamble of epoch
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
described below.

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
tag.

Acquisition
-----------

``orm_tap`` captures the preamble beats of link C (derotated, DROT format)
while it waits for an estimate. When ``orm_cfo`` reports a coarse estimate for
the preamble of epoch ``e`` and the capture holds all of that preamble,
``orm_tap`` runs LMS passes over the capture. Before the passes read it, the
capture sample ``i`` = 0 to 127 of each polarization (sample ``i mod (2
SYM_PER_CLK)`` of preamble beat ``i / (2 SYM_PER_CLK)``) is rotated by
``-(DF * i mod 2^32)`` with the NCO table and rounding above. This gives
``x_q[i]``, the preamble as the new frequency would have derotated it.

The training target of symbol ``m`` on polarization ``p`` uses the preamble
corners ``s_p[m]`` with components +3 or -3 and the taps ``g`` of
``train_h`` (TGT format, ``g[0]`` multiplies the newest symbol; ``g[2]`` only
when ``train_three_tap`` is set). For ``m`` = 3 to 61, with the working taps
``h`` and the equalizer arithmetic above::

    y_p[m] = sat_12(floor((sum_q sum_k h[p][q][k] x_q[2m + 5 - k] + 2^8) / 2^9))
    d_p[m] = sum over j of g[j] * s_p[m - j]              (7 fraction bits)
    e_p[m] = d_p[m] - 2 y_p[m]                             (7 fraction bits)
    G[p][q][k] = sum over m = 3 .. 61 of e_p[m] * conj(x_q[2m + 5 - k])
    S = sum over p and m = 3 .. 61 of e.re^2 + e.im^2
    MSE = min(65535, floor((S + 2^12) / 2^13))

``MSE`` is the preamble error power per symbol, 16 bits unsigned with 8
fraction bits (``S`` is divided by 128 rather than by the 118 symbols). The
LMS update of every tap, for the real and imaginary parts apart, is::

    h' = sat_16(h + floor((G + 2^(M-1)) / 2^M)),   M = mu_acq_log2 + 2

which is a step size of ``2^-(mu_acq_log2 + 8)`` on the gradient in real
units.

Pass ``n`` = 1, 2, ... computes ``MSE_n`` and ``G`` with the working taps
``h_(n-1)``, where ``h_0`` is the initial set. ``P_max`` is ``acq_max_pass``,
or 1 when that field is 0. The outcome of pass ``n`` applies at segment
``S_n = ACQ_FIRST_SLOT + (n - 1) * ACQ_SLOT_STEP`` of superframe ``e`` (ID
``128 e + S_n``). The following table gives the two constants.

==================  =========  =======
Constant            Full size  Reduced
==================  =========  =======
``ACQ_FIRST_SLOT``  11         3
``ACQ_SLOT_STEP``   8          2
==================  =========  =======

Every pass ends in one swap request for its segment. The following table
gives the standby set written and the quality value of each outcome.

=============================================  ===============  =======  ==================
Outcome of pass ``n``                          Standby set      Quality  Next
=============================================  ===============  =======  ==================
``MSE_n < acq_mse_thr``                        ``h_(n-1)``      1        acquired
``MSE_n >= acq_mse_thr`` and ``n < P_max``     ``h_n``          0        pass ``n + 1``
``MSE_n >= acq_mse_thr`` and ``n = P_max``     initial set      0        failed
=============================================  ===============  =======  ==================

Segments before ``S_n`` of an acquisition therefore leave ``orm_meq`` marked
invalid. An acquisition that is cut by the end of its stream stops there, and
its later segments get no swap. A failed acquisition counts one event, raises
the retrain level and requests a new coarse estimate, so ``orm_cfo`` and
``orm_tap`` start again from the next matched preamble. Every acquisition
starts from the initial set. ``orm_tap`` uses the configuration bank of epoch
``e``.

The slots leave every pass time to finish before its segment reaches
``orm_meq`` in a stream without bubbles (see the latency figures below).
Bubbles only add clocks between segments, so a pass can't become late.

Acquisition states
------------------

``orm_tap`` has three states. The following table gives every transition.
Reset and the end of a stream take every state to ``WAIT`` and drop any
pending request.

=========  =========================================================  =========
State      Event                                                      Next
=========  =========================================================  =========
``WAIT``   coarse estimate for a preamble held whole in the capture   ``RUN``
``WAIT``   coarse estimate without a whole capture of its preamble    ``WAIT``
``RUN``    last swap of an acquired outcome acknowledged              ``TRACK``
``RUN``    swap of a failed outcome acknowledged                      ``WAIT``
``TRACK``  divergence (tracking, not yet built)                       ``WAIT``
=========  =========================================================  =========

In ``WAIT`` every preamble beat is written into the capture at its beat index,
so the capture holds the latest preamble. The capture is whole when all
``PRE_BEATS`` beats of one preamble arrived in order. A coarse estimate that
finds no whole capture of its own preamble (same epoch) requests a new one.
The capture is a 1R1W RAM of ``PRE_BEATS`` words of both polarizations'
samples (8 x 640 bits at full size).

Tracking
--------

Tracking by pilot-aided leaky LMS against the training target is not yet
built, and ``orm_tap`` stays in ``TRACK`` once it has acquired. The following
table gives the inputs that it will take. All of them exist on the producing
units already, except the regressor export of ``orm_meq``.

===============================  =======  ==================================================
Signal                           From     Use
===============================  =======  ==================================================
link E beats with ``tag.last``   orm_cpr  rotated symbols 94 and 95 of each segment
``o_rpt_valid``, ``o_rpt_seg``   orm_cpr  segment report, in segment order
``o_rpt_epoch``, ``o_rpt_good``  orm_cpr  segment ``ID`` and quality
``o_rpt_phase``                  orm_cpr  phases of symbols 94 and 95, to rotate errors back
``o_pilot_mse``                  orm_cpr  pilot MSE for the divergence count
regressor window                 orm_meq  samples of symbols 94 and 95 at a last beat
===============================  =======  ==================================================

The regressors of a segment wait in a ring until its report arrives. An
update from segment ``k`` will be written through the same swap request and
apply at segment ``k + D``. A divergence will raise the retrain level,
request a coarse estimate as a failed acquisition does, and mark segments
invalid through a swap request with quality 0.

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
``OMEGA``            20     19 turns  yes      cannot overflow
``DF``               32     32 turns  yes      wraps
equalizer output     12     6         yes      saturates
tap                  16     14        yes      saturates
``d``, ``e``         16     7         yes      cannot overflow
``G``                32     8         yes      cannot overflow
``S``                38     14        no       cannot overflow
``MSE``              16     8         no       saturates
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
``o_acq_good``         out  1                     quality state, level
=====================  ===  ====================  ==============================================

``i_swap_req`` stays high until the clock after ``o_swap_ack``. The following
table gives the ports of ``orm_tap``.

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
``o_sb_wr``            out  1                     to ``orm_meq``
``o_sb_taps``          out  ``orm_tap_set_t``     to ``orm_meq``
``o_swap_req``         out  1                     to ``orm_meq``
``o_swap_id``          out  9                     to ``orm_meq``
``o_swap_good``        out  1                     to ``orm_meq``
``o_coarse_req``       out  1                     pulse to ``orm_cfo``
``o_retrain``          out  1                     level, retrain under way
``o_ev_acq_done``      out  1                     pulse, acquisition complete
``o_ev_acq_fail``      out  1                     pulse, acquisition failed
``o_mse``              out  16                    ``MSE`` of the latest pass
=====================  ===  ====================  ==============================================

``o_retrain`` is set by a failed acquisition and cleared by an acquired one
or the end of a stream. ``orm_tap`` loads ``mu_acq_log2``, ``acq_max_pass``,
``acq_mse_thr``, ``train_h`` and ``train_three_tap`` into bank ``epoch[0]``
when the first beat of a new epoch reaches it on link C. Between streams the
chain is empty, and both banks follow the committed set.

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

One LMS pass takes 78 clocks from its start to its result, and a coarse
estimate is reported 26 clocks after the last preamble beat enters
``orm_cfo``.
