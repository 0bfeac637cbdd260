Framing
=======

``orm_in`` registers the input beats, measures the mean power of each
polarization for loss of signal and detects blanking. ``orm_frm`` finds the
preamble by a differential correlation summed over both polarizations, runs
the sync state machine, shifts the stream by whole symbols so that every
preamble and segment starts on a beat boundary, and tags every beat it emits.
Both units count in valid beats. A bubble passes down the chain and changes
only latency, never a result.

Beat power
----------

The power of one polarization in input beat ``i`` is the mean of
``re^2 + im^2`` over the beat's ``2 * SYM_PER_CLK`` samples::

    p[i] = floor((sum_s (re_s^2 + im_s^2) + SMP_PER_CLK / 2) / SMP_PER_CLK)

``p`` is unsigned, 16 bits wide, and never exceeds 32768, so it needs no
saturation. Beats are counted from 0, the first valid beat after reset.

Loss of signal
--------------

The mean power is taken over windows of ``2^n`` consecutive valid beats, with
``n = pwr_window_log2``. Windows follow each other with no gap from beat 0.
The value of ``n`` is read at the first beat of each window and holds for the
whole window. With ``A`` the sum of ``p`` over the window (31 bits), the mean
is::

    mean = A                                   (n = 0)
    mean = floor((A + 2^(n-1)) / 2^n)          (n > 0)

``o_pwr_x`` and ``o_pwr_y`` hold the means of the most recent complete window
and read 0 until the first window ends.

Loss of signal is a level, clear after reset, updated once at the end of every
window. It is entered when the mean of either polarization is below
``los_thr``. It is left when the means of both polarizations are above
``los_thr + los_hyst``, a sum taken in 17 bits. Otherwise it keeps its value.
The level is carried by every beat. Beat ``i`` carries the value after every
window that ends at or before beat ``i``, so the last beat of a window already
carries the window's result.

A window that enters loss of signal also flags the beats before its last one,
up to ``LOOK_BACK`` beats in all (section Timing). Its last
``min(2^n, LOOK_BACK)`` beats therefore carry loss of signal, and a window of
up to ``LOOK_BACK`` beats is flagged whole. In a longer window, the first
``2^n - LOOK_BACK`` beats keep the level of the windows before it, which is
clear. The entry never flags a beat of an earlier window, and a window that
leaves loss of signal changes only its own last beat.

Blanking
--------

Beat ``i`` is dark when ``p_x[i] < blank_thr`` and ``p_y[i] < blank_thr``.
The run ``R[i]`` counts the dark beats up to and including beat ``i``. It is 0
after reset and on a beat that is not dark, and it saturates at
``BLANK_RUN_MAX`` (section Timing). Bubbles neither count nor break a run.
With ``blank_run`` read for beat ``k`` as given in section Configuration, beat
``k`` completes its run when ``blank_run`` is not 0 and::

    R[k] >= min(blank_run, BLANK_RUN_MAX)

Beat ``k`` is then blanked together with the ``R[k] - 1`` dark beats before it.
Every beat of a run that reaches this length is therefore blanked, the beats
before the one that completes the run included, and a shorter run blanks
nothing. Values of ``blank_run`` above ``BLANK_RUN_MAX`` act as
``BLANK_RUN_MAX``, and the register still reads back the value written.
``blank_run = 0`` turns blanking detection off.

``o_los`` and ``o_blank`` give the flags of the beat on ``o_valid`` and keep
them through bubbles. A beat's flags can be set by the ``HOLD_BEATS`` valid
beats after it, so ``orm_in`` holds every beat until they have been seen
(section Timing) and the flags are final when the beat leaves. The entry
events are carried with the beat. ``o_los_event`` is asserted with the first
beat that carries loss of signal after a beat that did not, and
``o_blank_event`` with the first blanked beat after a beat that was not.

Correlation
-----------

The framer works on the symbol-rate samples, sample ``2m`` of symbol ``m`` of
each beat. Symbols are numbered ``n = SYM_PER_CLK * i + m`` over the valid
beats. For symbol ``n`` with samples ``r_X[n]`` and ``r_Y[n]``, the differential
product and the power, exact and then rounded, are::

    zr[n] = sum_p ( re_p[n] re_p[n-1] + im_p[n] im_p[n-1] )
    zi[n] = sum_p ( im_p[n] re_p[n-1] - re_p[n] im_p[n-1] )
    e[n]  = sum_p ( re_p[n]^2 + im_p[n]^2 )

    ZR[n] = floor((zr[n] + 32) / 64)
    ZI[n] = floor((zi[n] + 32) / 64)
    E[n]  = floor((e[n] + 32) / 64)

Symbol ``n - 1`` of the first symbol of a beat is the last symbol of the
previous valid beat.

The reference is the sum of the two preambles' differentials, divided by 18.
With ``u_q[k] = +1`` when the I bit of symbol ``k`` of polarization ``q`` in
the preamble table is clear and -1 when it is set, and ``v_q[k]`` the same for
the Q bit, for ``k`` = 1 to 63::

    DR[k] = sum_q ( u_q[k] u_q[k-1] + v_q[k] v_q[k-1] ) / 2
    DI[k] = sum_q ( v_q[k] u_q[k-1] - u_q[k] v_q[k-1] ) / 2

Both are integers from -2 to 2, and ``|DR[k]| + |DI[k]|`` is at most 2. A
preamble starting at symbol ``n0`` (its symbol 0 is symbol ``n0`` of the
stream) has the correlation, the window power and the metric::

    CR(n0) = sum_{k=1..63} ( ZR[n0+k] DR[k] + ZI[n0+k] DI[k] )
    CI(n0) = sum_{k=1..63} ( ZI[n0+k] DR[k] - ZR[n0+k] DI[k] )
    Q(n0)  = sum_{k=0..63} E[n0+k]
    M(n0)  = CR(n0)^2 + CI(n0)^2

A polarization rotation leaves ``M`` unchanged, and a frequency offset only
turns ``(CR, CI)``. For the noise-free preamble ``M / Q^2`` is about
248 / 256. The candidate ``n0`` passes when::

    M(n0) * 256 > corr_thr * Q(n0)^2

The comparison is strict, so a silent input never passes.

The following table gives the formats. All values are exact after the
rounding shown above, and none saturates.

================ ===== ======== ======== ==============================
Value            Width Fraction Sign     Range
================ ===== ======== ======== ==============================
``zr``           18    0        signed   -65024 to 65536
``zi``           18    0        signed   -65280 to 65280
``e``            17    0        unsigned 0 to 65536
``ZR``, ``ZI``   12    0        signed   -1020 to 1024
``E``            11    0        unsigned 0 to 1024
``CR``, ``CI``   18    0        signed   -129024 to 129024
``Q``            17    0        unsigned 0 to 65536
``M``            35    0        unsigned 0 to 33294385152
``corr_thr``     8     8        unsigned Threshold on ``M / Q^2``
================ ===== ======== ======== ==============================

Detection in hunt
-----------------

Candidates are taken in stream order. The candidates of input beat ``j`` are
the preamble starts ``n0 = SYM_PER_CLK * j + a`` for offsets ``a`` from 0 to
``SYM_PER_CLK - 1``. Candidate ``n0`` is a peak when it passes, and::

    M(n0) > M(n0 - 1)   and   M(n0) >= M(n0 + 1)

so the first candidate of a run of equal metrics wins. In hunt the framer
detects the first peak in stream order among the beats it examines. After
reset it examines every beat from beat 1, and after a stop it examines every
beat from the one given in section Stream stops. The detected candidate sets
the alignment offset ``a`` and starts the position count.

Sync states
-----------

The preamble of every superframe after the detected one is expected
``SF_SYM`` symbols after the previous one, at the same offset, and only that
candidate is tested. An expected preamble matches when it passes. Peaks
elsewhere are ignored outside hunt. The framer keeps a verify count ``v``, a
miss count ``c`` and a pilot fail run ``f``.

The following table gives every transition. A row applies at a detection in
hunt, at an expected preamble, or at the unit where a pilot check takes
effect.

================ ============================= ========== ======================================
State            Event                         Next       Action
================ ============================= ========== ======================================
hunt             Peak detected                 verify     ``v = 0``; the stream starts with
                                                          this preamble, matched
verify           Match, ``v = 0``              verify     ``v = 1``; preamble matched
verify           Match, ``v = 1``              lock       ``c = 0``, ``f = 0``; preamble
                                                          matched; ``o_ev_relock``
verify           Miss                          hunt       The stream stops before this
                                                          preamble
lock             Match                         lock       ``c = 0``; preamble matched
lock             Miss                          flywheel   ``c = 1``; preamble unmatched;
                                                          ``o_ev_missed``
flywheel         Match                         lock       ``c = 0``; preamble matched
flywheel         Miss, ``c < 2``               flywheel   ``c = c + 1``; preamble unmatched;
                                                          ``o_ev_missed``
flywheel         Miss, ``c = 2``               hunt       The stream stops before this
                                                          preamble; ``o_ev_missed``,
                                                          ``o_ev_lof``
lock, flywheel   Pilot check passed            same       ``f = 0``
lock, flywheel   Pilot check failed,           same       ``f = f + 1``
                 ``f + 1 < lof_pilot_run`` or
                 ``lof_pilot_run = 0``
lock, flywheel   Pilot check failed,           hunt       The stream stops before the unit
                 ``f + 1 >= lof_pilot_run``,              where the check takes effect;
                 ``lof_pilot_run`` not 0                  ``o_ev_lof``
================ ============================= ========== ======================================

The reports (``i_pilot_valid``) come from ``orm_cpr``, one for each segment
that left it with ``tag.good`` set and with enough known target energy for a
raw boundary phase, so segments touched by blanking, loss of signal or a
retrain never count. Each report carries its segment index and epoch
(``i_pilot_seg``, ``i_pilot_epoch``). A check takes effect at a place in the
stream fixed by its segment, so that input bubbles can't move it. The units of
the stream (preambles and segments) are numbered modulo 516, segment ``k`` of
epoch ``e`` as ``129 e + k`` and the preamble of epoch ``e`` as ``129 e - 1``.
The check of segment ``k`` of epoch ``e`` takes effect with the last beat of
unit ``129 e + k + PCHK_UNITS - 1``, on the clock two before that beat leaves
``orm_frm``, so a check that ends the frame withholds unit
``129 e + k + PCHK_UNITS`` and everything after it, and a check that takes
effect before an expected preamble counts in the state that the preamble
finds.

A check counts only when the framer is in lock or flywheel where it takes
effect. A report of a segment of the verifying superframe therefore counts
when its unit lies after the preamble that locked, because that segment was
equalized with acquired taps. The freeze applies by segment and not by the
time of the report. ``f`` is cleared whenever the framer enters hunt, and a
check whose unit is never reached because the stream stopped has no effect.
``PCHK_UNITS`` is one unit more than the least count with which every report
of ``orm_cpr`` comes in time when the input has no bubbles, which is when
reports come latest. Bubbles only widen the margin. A report on clock ``t`` can take effect
at a beat that leaves ``orm_frm`` on clock ``t + 4`` or later, and an
assertion checks in lock and flywheel that every report comes in time.
``PCHK_DEPTH`` is at least ``PCHK_UNITS``, so a report may come as early as
the clock after its segment's last beat leaves ``orm_frm``. Reports must come
in the order of their segments, as ``orm_cpr`` sends them. In lock and
flywheel an assertion checks each report against the reports still waiting,
because two superframes or more can pass between a report that has taken
effect and the next one.

When a check ends the frame just before an expected preamble, the preamble
is withheld and not tested, so ``o_ev_missed`` does not pulse and
``o_ev_lof`` pulses once. A report is dropped when the framer is in hunt on
the clock after the report.

The run counts consecutive failed checks, so a loss that fails every valid
check is declared at the ``lof_pilot_run``-th valid check after it. A loss
that lets a fraction ``p`` of the checks fail, such as a wrong alignment whose
pilots agree with the reference by chance, needs on average
``(1 - p^L) / ((1 - p) p^L)`` valid checks, with ``L = lof_pilot_run``. The
reset threshold ``pilot_err_thr`` is set so that a clean channel at the lowest
operating Es/N0 almost never fails a check, which makes a run of ``L`` on a
clean channel practically impossible.

Alignment
---------

Every emitted beat is made of whole symbols. With alignment offset ``a``, the
output beat that starts at input beat ``j`` holds symbols ``a`` to
``SYM_PER_CLK - 1`` of input beat ``j`` followed by symbols 0 to ``a - 1`` of
input beat ``j + 1``, both samples of each symbol, in order. Output beat
``q`` of a stream that was detected at input beat ``j0`` starts at input beat
``j0 + q``. A stream has a preamble of ``PRE_BEATS`` beats, then 128 segments
of ``SEG_BEATS`` beats each, then the next preamble, and so on until it stops.

Position tag
------------

The following table defines each tag field of an emitted beat. The superframe
state is the state that the sync table gives at the superframe's preamble.

=========== ===================================================================
Field       Value
=========== ===================================================================
``pre``     Set on the ``PRE_BEATS`` beats of a preamble
``first``   Set on beat 0 of a preamble or segment
``last``    Set on the last beat of a preamble or segment
``beat``    Beat index within the preamble or segment
``seg``     Segment index, 0 on preamble beats
``epoch``   Count of superframes emitted since reset, modulo 4; the first
            superframe after reset has epoch 1
``matched`` The superframe's preamble matched; the same on every beat of the
            superframe
``good``    Set on every beat of a preamble or segment none of whose
            beats is flagged
``emit``    Set when the superframe state is lock or flywheel
``pilots``  The segment's pilots; 0 on preamble beats
``hist``    Pilots 94 (index 0) and 95 (index 1) of the previous segment, or
            preamble symbols 62 and 63 for segment 0; 0 on preamble beats
=========== ===================================================================

An output beat is flagged when input beat ``j`` carries loss of signal or
blanking, or when ``a`` is not 0 and input beat ``j + 1`` carries either. A
preamble or segment is touched by blanking or loss of signal when any of its
beats is flagged, and then ``good`` is clear on all of its beats. The flags
that ``orm_frm`` receives are final, because ``orm_in`` holds each beat until
every later beat that can flag it has been seen. The framer holds enough beats
to see the flags of the whole preamble or segment before its first beat
leaves, so a dark run or an entry window that reaches back into a unit clears
that unit's ``good``.

Darkness is decided for whole input beats, by the mean power of all the
samples of a beat. A dark run that starts partway through the last input beat
of a segment (beat ``j + 1`` of the segment's last output beat when ``a`` is
not 0, beat ``j`` otherwise) leaves no dark beat in that segment when the
samples before it keep that beat's power at or above ``blank_thr``. The
segment then leaves with ``good`` set although its last samples are dark. In
the same way, a run that ends partway through the first input beat of a
segment can leave that segment valid although its first samples are dark.
The dark beats of the run lie in the next or the previous unit, whose
``good`` is clear.

Pilot PRBS
----------

Each polarization has its own LFSR of ``L`` stages, with ``L = prbs_len`` and
values below 2 taken as 2, the tap mask ``prbs_taps`` and the seeds
``prbs_seed_x`` and ``prbs_seed_y``, all masked to ``L`` bits. One step
outputs ``r[L-1]``, forms the feedback as the XOR of the bits of
``r & prbs_taps`` and sets ``r = ((r << 1) | feedback)`` masked to ``L``
bits. The LFSR is loaded with its seed at every preamble. Segment ``k`` then
takes output bits ``6k`` to ``6k + 5``. Pilot ``t`` (symbol ``93 + t``) takes
bit ``6k + 2t`` as ``i_neg`` and bit ``6k + 2t + 1`` as ``q_neg``, and a set
bit means -3. The LFSR fields are those of the set in force on the clock after
``o_sf_start`` of the superframe.

Stream stops
------------

A stream stops only at a boundary, so no partial preamble or segment ever
leaves ``orm_frm``. A stop decided at an expected preamble (a miss in verify,
or the third miss in a row) withholds that preamble and everything after it.
A stop decided by the pilot fail run withholds the unit where the failing
check takes effect and everything after it. In both cases the first withheld
beat is
the first beat of a preamble or segment, and the hunt resumes with the input
beat after the one where that withheld beat starts. Nothing is emitted again
until the next detection.

Timing
------

``orm_in`` holds ``HOLD_BEATS = LOOK_BACK - 1`` valid beats. Input beat ``i``
leaves its outputs 6 clocks after input beat ``i + HOLD_BEATS`` is presented,
with bubbles in place, so at least 21 clocks after it arrived. Beats leave only
as later beats enter, and ``orm_in`` holds the last ``HOLD_BEATS`` beats when
the input stops. The means on ``o_pwr_x`` and ``o_pwr_y`` are not held, and
they change on clock ``t + 5`` when the last beat of a window is presented on
clock ``t``.

The correlator, the sync state machine and the alignment of ``orm_frm``
advance one step for each valid input beat, and every decision about input
beat ``j`` is taken when it is ``FRM_DEPTH`` beats old. Output beat ``q`` of a
stream detected at input beat ``j0`` therefore leaves two clocks after input
beat ``j0 + q + FRM_DEPTH`` is presented to ``orm_frm``. Beats leave only as
later beats enter, and ``orm_frm`` holds the last ``FRM_DEPTH`` beats when the
input stops.

The following table gives the constants.

================= ========================================= ========= =========
Constant          Value                                     Full size Reduced
================= ========================================= ========= =========
``BLANK_RUN_MAX`` Longest run that ``blank_run`` sets       16        16
``LOOK_BACK``     Beats that an entry window flags, at most 16        16
``HOLD_BEATS``    Valid beats held by ``orm_in``            15        15
``FRM_DEPTH``     ``max(PRE_BEATS + 7, SEG_BEATS + 1)``     15        49
``PCHK_UNITS``    Units from a segment to its pilot check   16        10
``PCHK_DEPTH``    Reports waiting for their units           16        16
``CORR_W``        Width of ``CR`` and ``CI``                18        18
``PWR_W``         Width of the power and the means          16        16
================= ========================================= ========= =========

The first term of ``FRM_DEPTH`` comes from the correlator and the second from
the quality flag. With an unbroken input, the first symbol of a segment spends
21 clocks in ``orm_in`` and ``FRM_DEPTH + 2`` clocks in ``orm_frm``.

``o_sf_start`` is high on the clock before the first beat of every emitted
preamble leaves, in verify, lock and flywheel alike. ``o_corr_valid`` is high
with the first beat of every matched preamble, and ``o_corr_re`` and
``o_corr_im`` then hold ``CR(n0)`` and ``CI(n0)`` of that preamble. Their
angle is the phase advance of one symbol. ``o_sync_state`` gives the
superframe state of the beat that leaves. It changes with the first beat of a
preamble, and it becomes hunt on the clock on which the first withheld beat
would have left.

``o_stream_end`` marks every stop. It is high for one clock, on the clock on
which ``o_sync_state`` becomes hunt, and ``o_valid`` is low on that clock. The
mark therefore follows the last beat of the stopped stream and comes at least
one clock before the first beat of the next stream, whose ``o_sf_start`` can
fall on the same clock as the mark. A stream that is still running when the
input stops is not marked.

The events are one-clock pulses. ``o_ev_relock`` and ``o_ev_missed`` are
high on the clock of the ``o_sf_start`` of the preamble they concern. For the
third miss, which is withheld, ``o_ev_missed`` and ``o_ev_lof`` are high on
the clock on which that ``o_sf_start`` would have been. A loss of frame by
the pilot fail run is signalled on the clock before the last beat of the
stopped stream leaves.

Configuration
-------------

``orm_in`` has no segments, so it reads its fields at fixed clocks after a
beat is presented at its input ports, and a commit taken on clock ``c`` is
seen from clock ``c + 1``. The following table gives the clock on which each
field is read, with ``t`` the clock on which the beat is presented, and the
first beats that such a commit reaches.

============================ ======================= ======================================
Field                        Read on                 A commit on ``c`` applies to
============================ ======================= ======================================
``blank_thr``, ``blank_run`` ``t + 3``               The dark test and blanking decision of
                                                     the beats presented from ``c - 2``
``pwr_window_log2``          ``t + 3``, at the first The windows whose first beat is
                             beat of a window        presented from ``c - 2``
``los_thr``, ``los_hyst``    ``t + 5``, at the last  The loss-of-signal decision of the
                             beat of a window        windows whose last beat is presented
                                                     from ``c - 4``
============================ ======================= ======================================

Input bubbles can therefore move the first beat that a commit reaches in
``orm_in``.

``orm_frm`` uses ``corr_thr`` and ``lof_pilot_run`` as committed, and reads
the LFSR fields once per superframe as given above. A commit taken at a
superframe start applies to that superframe's pilots and to the expected
preamble of the next superframe. A commit while the chain is empty applies to
every later decision.

``orm_in`` ports
----------------

The following table lists the ports of ``orm_in``. Every output is driven
from a register.

=================== ===== ================ =============================================
Port                Dir   Type             Meaning
=================== ===== ================ =============================================
``i_clk``           in    1                Clock
``i_rst_n``         in    1                Synchronous reset, active low
``i_cfg``           in    ``orm_cfg_t``    Committed configuration
``i_rx_valid``      in    1                Input beat valid
``i_rx_x``          in    ``orm_rx_vec_t`` Polarization X samples
``i_rx_y``          in    ``orm_rx_vec_t`` Polarization Y samples
``o_valid``         out   1                Beat valid (link A)
``o_x``             out   ``orm_rx_vec_t`` Polarization X samples
``o_y``             out   ``orm_rx_vec_t`` Polarization Y samples
``o_los``           out   1                Loss of signal, as carried by the beat
``o_blank``         out   1                Blanking, as carried by the beat
``o_los_event``     out   1                Loss of signal entered, with the beat
``o_blank_event``   out   1                Blanking started, with the beat
``o_pwr_x``         out   16               Mean power X of the last window
``o_pwr_y``         out   16               Mean power Y of the last window
=================== ===== ================ =============================================

``orm_frm`` ports
-----------------

The following table lists the ports of ``orm_frm``. Every output is driven
from a register.

=================== ===== ===================== ============================================
Port                Dir   Type                  Meaning
=================== ===== ===================== ============================================
``i_clk``           in    1                     Clock
``i_rst_n``         in    1                     Synchronous reset, active low
``i_cfg``           in    ``orm_cfg_t``         Committed configuration
``i_valid``         in    1                     Beat valid (link A)
``i_x``             in    ``orm_rx_vec_t``      Polarization X samples
``i_y``             in    ``orm_rx_vec_t``      Polarization Y samples
``i_los``           in    1                     The beat carries loss of signal
``i_blank``         in    1                     The beat is blanked
``i_pilot_valid``   in    1                     Pilot check report of one segment
``i_pilot_fail``    in    1                     The reported check failed
``i_pilot_seg``     in    7                     Segment index of the report
``i_pilot_epoch``   in    2                     Epoch of the report
``o_valid``         out   1                     Beat valid (link B)
``o_tag``           out   ``orm_tag_t``         Position tag
``o_x``             out   ``orm_rx_vec_t``      Aligned samples X
``o_y``             out   ``orm_rx_vec_t``      Aligned samples Y
``o_sf_start``      out   1                     Superframe start, a clock ahead
``o_sync_state``    out   ``orm_sync_state_e``  Superframe state of the output
``o_corr_valid``    out   1                     Correlation of a matched preamble
``o_corr_re``       out   18, signed            ``CR`` of that preamble
``o_corr_im``       out   18, signed            ``CI`` of that preamble
``o_ev_relock``     out   1                     Lock acquired
``o_ev_missed``     out   1                     Expected preamble missed in lock or flywheel
``o_ev_lof``        out   1                     Loss of frame
``o_stream_end``    out   1                     The stream stopped
=================== ===== ===================== ============================================
