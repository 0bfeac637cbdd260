Output, registers and event counters
====================================

``orm_llr`` turns the symbol metrics of ``orm_bcjr`` into bit LLRs, removes
the pilots, and writes every emitted segment as one packet into a four-segment
output FIFO that drives the AXI4-Stream port. ``orm_csr`` holds the registers,
the shadow and committed configuration sets and the interrupt logic.
``orm_mon`` counts every event of the chain and estimates the SNR of each
superframe. The LLR values and their order
within a beat are given in section Detection and bit LLRs. The ports, the
``TUSER`` layout and the register map are given in the interface document.

Output constants
----------------

The following table gives the constants of ``orm_llr``. ``LAST_KEEP`` is the
``TKEEP`` value of a segment's last beat.

================== ============================================== ========== =========
Constant           Value                                          Full size  Reduced
================== ============================================== ========== =========
``OUT_BEATS``      Output beats a segment, ceil(93 / SYM_PER_CLK) 12         47
``LAST_OUT_SYMS``  Data symbols in the last output beat           5          1
``LAST_KEEP``      ``2^(6 LAST_OUT_SYMS) - 1``                    0x3FFFFFFF 0x3F
``FIFO_BEATS``     ``4 OUT_BEATS``                                48         188
``LLR_LATENCY``    Clocks from a beat at ``i_valid`` to its write 4          4
================== ============================================== ========== =========

Beats taken
-----------

``orm_llr`` takes every beat with ``i_valid`` set. A beat with ``tag.pre`` set
is discarded. A segment is taken whole or not at all, and the decision is made
once, at its first beat (``tag.first``), in this order:

1. If ``tag.emit`` is clear, the segment is discarded. It is not counted and
   does not set the ``dropped`` flag.
2. If the FIFO has room for ``OUT_BEATS`` beats (next subsection), the segment
   is written.
3. Otherwise the segment is dropped whole. ``o_drop`` is pulsed once and the
   ``dropped`` flag is set.

Input beats ``0`` to ``OUT_BEATS - 1`` of a written segment become output
beats ``0`` to ``OUT_BEATS - 1``. In the reduced build input beat 47 holds only
pilots and is discarded. The pilot symbols of the last output beat and the
bytes above ``LAST_KEEP`` are zero. A beat that is not the first beat of a
segment and follows no written segment is discarded, and an assertion fires
when a segment's beats do not arrive in order with ``tag.beat`` counting from
0 to ``SEG_BEATS - 1``.

Configuration bank
------------------

``orm_llr`` keeps two banks of ``llr_scale``, indexed by ``tag.epoch[0]``. A
beat whose epoch differs from the epoch of the previous beat taken, or the
first beat taken after reset, loads bank ``tag.epoch[0]`` from the committed
set and uses the loaded value. Every other beat uses bank ``tag.epoch[0]``.
Beats that are discarded still take part in this rule. The scale ``K`` of a
segment is therefore the committed ``llr_scale`` at the time the segment's
superframe started, as the interface document, section Commit and epoch,
requires.

Output FIFO and drop rule
-------------------------

The FIFO holds ``FIFO_BEATS`` beats. A beat is held from the clock on which it
is written until the clock on which it is transferred (``o_axis_tvalid`` and
``i_axis_tready`` both high). ``H`` is the number of beats held at the start of
the clock on which a segment's first beat is written or dropped. A transfer on
that same clock is not subtracted. The segment is written when::

    H <= FIFO_BEATS - OUT_BEATS

so a written segment always fits, and a segment is never cut short. The first
beat of a segment reaches the FIFO ``LLR_LATENCY`` clocks after it was at the
input of ``orm_llr``.

The ``dropped`` flag is set by a drop at the FIFO and by ``i_eng_drop``. A
pulse of ``i_eng_drop`` is delayed by ``LLR_LATENCY`` clocks with the beats,
so it marks the first segment whose first beat reaches the input on the same
clock as the pulse or later. The flag is copied into ``TUSER`` bit 9 of the
next segment written and is then cleared. A drop and the admission of a
segment are never on the same clock, since each happens only at a first beat.

``TUSER`` is formed from the tag of the first beat of a written segment and
held for all of its beats. ``sf_start`` is set when ``tag.seg`` is 0 and
``invalid`` is the inverse of ``tag.good``. ``TLAST`` is set on output beat
``OUT_BEATS - 1``, which carries ``LAST_KEEP`` in ``TKEEP``. Every other beat
carries all ones in ``TKEEP``.

Which segments are dropped under back-pressure depends on the clocks on which
``i_axis_tready`` is high, which a transaction-level model does not have. A
test of back-pressure therefore checks that every packet is a whole segment
and bit exact, that the first packet after one or more missing segments, and
no other packet, carries ``dropped``, and that ``CNT_DROP`` equals the number
of segments missing from the stream (when no engine drop occurred).

Output timing
-------------

The FIFO is a 1R1W RAM with one clock of read latency, followed by a two-beat
output buffer whose first entry drives the AXI4-Stream port. A read is issued
whenever the RAM holds a beat and the output buffer will have room for it, so
a beat is presented on every clock while ``i_axis_tready`` stays high. With an
empty FIFO the first beat of a segment is presented on ``o_axis_tvalid``
``LLR_LATENCY + 3`` clocks after it was at the input (7 clocks). The output
carries the 1,536 beats of a full-size superframe in its 1,544 clocks, and the
reduced build's 6,016 output beats in its 6,176 clocks.

``o_axis_tvalid`` is low in reset and for the clock after it. Once high, it
stays high and the payload stays stable until the beat is transferred.

Internal formats
----------------

The following table gives the registers of the LLR pipeline. Both are exact,
so only the LLR, in the shared format table, is rounded and saturated.

=================== ===== ======== ======== =====================================
Register            Width Fraction Sign     Note
=================== ===== ======== ======== =====================================
Metric difference   11    0        signed   ``L0`` or ``L1``, exact
Scaled difference   19    6        signed   ``K L``, exact
=================== ===== ======== ======== =====================================

``orm_llr`` ports
-----------------

The following table lists the ports of ``orm_llr``.

==================== ===== ================================ ==========================================
Port                 Dir   Type                             Meaning
==================== ===== ================================ ==========================================
``i_clk``            in    1                                Clock
``i_rst_n``          in    1                                Synchronous reset, active low
``i_cfg``            in    ``orm_cfg_t``                    Committed configuration (``llr_scale``)
``i_valid``          in    1                                Beat valid (link G)
``i_tag``            in    ``orm_tag_t``                    Position tag
``i_symm``           in    ``orm_symm_vec_t [NUM_DIM-1:0]`` Symbol metrics by dimension, symbol, level
``i_eng_drop``       in    1                                Pulse, segment dropped in ``orm_bcjr``
``o_axis_tvalid``    out   1                                AXI4-Stream valid (link H)
``i_axis_tready``    in    1                                AXI4-Stream ready
``o_axis_tdata``     out   ``AXIS_DATA_W``                  LLRs
``o_axis_tkeep``     out   ``AXIS_KEEP_W``                  Valid bytes
``o_axis_tlast``     out   1                                Last beat of a segment
``o_axis_tuser``     out   10                               Segment flags
``o_drop``           out   1                                Pulse, segment dropped at the FIFO
==================== ===== ================================ ==========================================

Register access
---------------

``orm_csr`` decodes ``i_paddr`` as a byte address. An address is mapped when
its two low bits are zero and it is an offset of the register summary, so an
address that is not word aligned completes with ``o_pslverr`` high.
``o_prdata`` and ``o_pslverr`` are registers. They are loaded on every clock
on which ``i_psel`` is high and the access does not complete, which includes
the setup phase, and they are zero on every other clock. Read data therefore
shows the register values of the clock before the access phase, and the read
data of a write is zero.

``o_pready`` is a register that is low in reset and on the first clock after
the unit leaves reset, and high from then on. An access that is waiting
completes on the first clock on which it is high. A write takes effect at the
end of the clock on which it completes. A write with an ``i_pstrb`` bit clear
leaves that byte unchanged, and this includes the write-1 bits of ``CTRL``,
``COMMIT`` and ``IRQ_STATUS``. A write of 0 to ``COMMIT.request`` has no
effect.

``CTRL.clear`` drives ``o_cnt_clear`` on the clock on which the write
completes, so the counters read zero from the next access. ``CTRL.retrain``
drives ``o_retrain_req`` on the clock after the write completes. Both are
one-clock pulses.

Commit logic
------------

A write of 1 to ``COMMIT.request`` sets the pending flag at the end of its
clock. On every clock the chain-empty input is registered, so ``E`` below is
``i_chain_empty`` of the previous clock. A commit is taken on a clock when::

    pending and (i_sf_start or E)

On that clock the committed set is loaded from the shadow set as it stands
before any write of that clock, ``IRQ_STATUS.commit`` is set and the pending
flag is cleared, unless a write of 1 to ``COMMIT.request`` completes on the
same clock, which leaves the flag set for a later commit. The committed set
changes on no other clock outside reset.

The rule allows at most one commit per superframe because ``i_chain_empty``
must be low from the clock of ``i_sf_start`` until the superframe has left the
chain. An assertion checks that it is low on the clock of ``i_sf_start``.
``COMMIT.epoch`` shows ``i_epoch``.

Interrupts
----------

``IRQ_STATUS`` bit ``b`` is set at the end of every clock on which its cause
is high, and the causes and their rules are given in the interface document,
section Interrupts. ``o_irq`` is a register that is loaded from the next
values of ``IRQ_STATUS`` and ``IRQ_MASK``, so it changes on the same clock
edge as the bits that drive it. Every event cause comes from ``i_event``,
``commit`` is the commit taken above, and bits 12 to 29 come from
``orm_mon`` (``i_mon_irq``).

Monitor
-------

``orm_mon`` keeps two sets of counts: totals that run until they are cleared,
and counts of the current superframe, which are closed at every superframe
close and turned, with the SNR of each polarization, into a snapshot. The
counters, their registers, the close and the snapshot rules seen by software
are given in the interface document, section Monitor and interrupts.

Events
~~~~~~

``orm_mon`` and ``orm_csr`` take the same event vector ``i_event``, one bit
a counter, each a one-clock pulse. The following table gives the source of
each event. Bit ``e`` is counter ``e`` of the interface document.

===== ================ ==========================================================
Bit   Event            Source
===== ================ ==========================================================
0     ``relock``       ``orm_frm``, lock acquired
1     ``lof``          ``orm_frm``, loss of frame
2     ``missed``       ``orm_frm``, missed preamble
3     ``drop``         ``orm_llr``, ``o_drop``
4     ``los``          ``orm_in``, loss of signal entered
5     ``blank``        ``orm_in``, blanking started
6     ``retrain``      ``orm_tap``, retrain started
7     ``acq_fail``     ``orm_tap``, acquisition failed
8     ``slip``         ``orm_cpr``, ``o_rpt_valid`` and ``o_slip``
9     ``eng_drop``     ``orm_bcjr``, ``o_drop``
10    ``pilot_fail``   ``orm_cpr``, ``o_pilot_valid`` and ``o_pilot_fail``
11    ``diverge``      ``orm_tap``, ``o_ev_diverge``
12    ``tgt_fail``     ``orm_tgt``, ``o_ev_fail``
===== ================ ==========================================================

Counter 13 (pilot errors) has no event bit. It adds ``i_pilot_err`` of every
segment report with ``i_rpt_good`` set.

Pilot errors and error energy
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The pilot checks of ``orm_cpr`` already form, for every known position of a
segment and each polarization, the pilot error ``Z = 2 Y' - R`` of each real
dimension (section Carrier phase and target, Drift and segment report). A
known position is a pilot symbol whose decision is fully determined by known
symbols, so a segment has one known position a polarization (symbol 95) with
the 3-tap target and two (symbols 94 and 95) with the 2-tap target.

The decision of one real dimension slices ``2 Y'`` after removing the known
contribution of the older symbols, with the decision threshold between the
levels +3 and +1 (or -3 and -1) at ``2 H[0]``. With ``s`` = +1 when the known
component is +3 and ``s`` = -1 when it is -3, and ``H[0]`` the first tap of
that dimension in the segment's target set, the dimension is in error when::

    s Z <= -H[0]

A pilot symbol is in error when its I or its Q dimension is in error.
``o_pilot_err`` is the number of pilot symbols in error at the segment's known
positions over both polarizations (0 to 2 with the 3-tap target, 0 to 4 with
the 2-tap target).

The error energy and the known energy of polarization ``p`` are sums over the
same known positions::

    EZ[p] = sum( Z_I^2 + Z_Q^2 )
    ER[p] = sum( R_I^2 + R_Q^2 )

Both are exact, with 14 fraction bits. ``orm_cpr`` reports them for every
segment with the segment report.

A matched preamble adds its own sums. Its known positions are those of section
Carrier phase and target (2 to 63 for the 3-tap target, 1 to 63 for the 2-tap
target), with ``R`` formed from the preamble table and the target set of the
preamble's epoch, ``Y'`` the rotated preamble symbol and ``Z = 2 Y' - R`` as
for the pilots. ``orm_cpr`` reports ``EZ`` and ``ER`` of both polarizations
once for every real preamble whose last beat leaves link E with
``tag.matched`` and ``tag.good`` set, ``PRE_LAT`` = 4 clocks after that last
beat. Other preambles are not reported.

Superframe close
~~~~~~~~~~~~~~~~

A superframe closes on the clock ``c`` on which ``i_rpt_valid`` is high with
``i_rpt_seg`` = 127. A superframe that stops before its segment 127 is closed
by the next superframe's first report (section Cut superframe) or, when no
report follows, after ``SF_IDLE`` clocks (section Idle close). For the close
of segment 127 ``orm_mon`` accumulates, from the clock after the previous
close up to and including clock ``c``:

* the count of every event bit, one per pulse;
* ``i_pilot_err`` of every segment report with ``i_rpt_good`` set;
* ``EZ`` and ``ER`` of each polarization from every segment report with
  ``i_rpt_good`` set and from every preamble report.

The preamble report of a superframe's own preamble arrives before the report
of its segment 0, and the next preamble is reported at least ``PRE_BEATS``
clocks after the close, so a close gathers the preamble at the start of the
superframe and its 128 segments. A segment and a preamble end on different
beats, so ``orm_cpr`` never reports both on one clock, and an assertion checks
it. Counts saturate at 65535 and energy sums at ``2^40 - 1``. ``CTRL.clear``
does not touch them.

Cut superframe
~~~~~~~~~~~~~~

A superframe is open from the first segment report after the previous close
(or after reset) until it closes. A superframe that stops before its segment
127, as after a loss of frame, is cut, and it is closed with its own counts by
the first report of the superframe that follows, unless an idle close comes
first (section Idle close). That report is either a
preamble report or a segment report whose ``i_rpt_seg`` is not greater than
that of the last segment report. A cut close is taken on the clock ``c`` on
which ``orm_mon`` sees such a report while a superframe is open::

    i_pre_valid or (i_rpt_valid and i_rpt_seg <= last segment index)

It closes what was accumulated from the clock after the previous close up to
and including clock ``c - 1``. Every event and report of clock ``c`` is
counted in the next superframe, which starts with them. Apart from that, a cut
close is a close like any other, and gives its own SNR, compares and snapshot
three clocks later. A cut close is therefore at least a segment away from any
other close.

Events that fall between the last report of the cut superframe and the cut
close (the loss of frame, missed preambles, a new lock) are counted in the cut
superframe. A report of segment 127 closes an open superframe in the usual
way whatever its index before.

Idle close
~~~~~~~~~~

A superframe whose stream has stopped gets no later report, for example after
a loss of signal followed by an input that stops, or after a loss of frame
that no new detection follows. Such a superframe is closed when its reports
have stopped for ``SF_IDLE`` = 4096 clocks. With ``r`` the clock of the last
report (segment or preamble), the idle close is taken on clock::

    c = r + SF_IDLE,   when a superframe is open and no report falls on
                       clocks r + 1 to r + SF_IDLE

The idle close closes what was accumulated from the clock after the previous
close up to and including clock ``c``, the events of clock ``c`` included, as
the close of segment 127 does. The next superframe starts on clock ``c + 1``
with nothing counted, and the snapshot follows three clocks after ``c``. An
event after the idle close (a missed preamble, a loss of frame, a new lock)
counts in the next superframe. A report that follows an idle close finds no
superframe open. A preamble report then cuts nothing, and a segment report
opens a new superframe even when its index continues the closed one.

While the stream runs without bubbles, reports are at most a preamble and a
segment apart (80 clocks in the reduced build, 20 at full size). The bubbles
within a segment delay its report by their sum, whether they form one gap or
are spread through the segment. An idle close therefore follows a stopped
stream or an input gap of about ``SF_IDLE`` clocks or more, and also an input
slower than about one beat in ``SF_IDLE / SEG_BEATS`` clocks (85 in the
reduced build, 341 at full size). A superframe whose stream goes on after an
idle close is split into several snapshots, one more for each idle close
within it. The drain of ``orm_cpr`` after a gap of more than ``IDLE_END``
clocks reports the units held in its ring before the idle close, so they count
in the superframe that the gap stopped.

SNR estimate
~~~~~~~~~~~~

The SNR of polarization ``p`` is estimated as ``10 log10(ER / EZ)`` from the
sums of the closed superframe, with no divide. For a sum ``v >= 1`` the base-2
logarithm is taken from its leading one ``j`` (the largest ``j`` with
``2^j <= v``) and the six bits below it::

    m    = floor(v 2^6 / 2^j) - 64                    (0 to 63)
    L(v) = 256 j + LOG_TABLE[m]
    LOG_TABLE[m] = floor(256 log2(1 + m / 64) + 1/2)

so ``L`` is ``log2 v`` with 8 fraction bits, truncated to 7 mantissa bits. The
table is:

.. code-block:: text

     m  0- 7:    0    6   11   17   22   28   33   38
     m  8-15:   44   49   54   59   63   68   73   78
     m 16-23:   82   87   92   96  100  105  109  113
     m 24-31:  118  122  126  130  134  138  142  146
     m 32-39:  150  154  157  161  165  169  172  176
     m 40-47:  179  183  186  190  193  197  200  203
     m 48-55:  207  210  213  216  220  223  226  229
     m 56-63:  232  235  238  241  244  247  250  253

The SNR in dB with 4 fraction bits (a resolution of 1/16 dB) is then::

    D   = L(ER) - L(EZ)
    SNR = floor((D * 12330 + 2^15) / 2^16)

where 12330 is ``10 log10(2) 2^12`` rounded to the nearest integer. The
following cases come first:

* ``ER`` = 0: ``SNR`` = 0 and the valid flag is clear;
* ``ER`` > 0 and ``EZ`` = 0: ``SNR`` = 32767 and the valid flag is set.

Otherwise the valid flag is set. The truncated mantissa and the table limit
the error to 0.1 dB against ``10 log10(ER / EZ)``.

Snapshot and causes
~~~~~~~~~~~~~~~~~~~

The closed counts and sums are registered at the end of clock ``c``, the
difference ``D`` at the end of ``c + 1`` and the SNR at the end of ``c + 2``. On
clock ``c + 3`` the compares of the interface document, section Interrupts,
are made and ``o_snap_irq`` carries their result with the ``snap`` bit, and at
the end of that clock the snapshot is loaded and ``seq`` is incremented.
Closes are normally a superframe apart and never less than a segment,
far more than ``SNAP_LAT`` = 3 clocks. The one exception is a lone report of
segment 127, the first report after a long gap, which can close a superframe
one to three clocks after an idle close. The closed counts therefore travel
through the pipeline beside the SNR, so both snapshots are loaded in turn,
each with its own counts. An assertion checks that no other close falls
inside the pipeline.

The following table gives the formats of the monitor's registers.

======================= ===== ======== ======== ====================================
Register                Width Fraction Sign     Note
======================= ===== ======== ======== ====================================
Segment ``EZ``, ``ER``  36    14       unsigned Exact
Preamble ``EZ``, ``ER`` 36    14       unsigned Exact
Energy sums             40    14       unsigned Saturated
Logarithm ``L``         14    8        unsigned Octaves, truncated mantissa
Difference ``D``        15    8        signed   Exact
SNR                     16    4        signed   dB, rounded half up
Superframe count        16    0        unsigned Saturated
Total                   32    0        unsigned Saturated
======================= ===== ======== ======== ====================================

``orm_csr`` ports
-----------------

The following table lists the ports of ``orm_csr`` other than the APB ports,
which are those of the interface document.

==================== ===== ================================= ===========================================
Port                 Dir   Type                              Meaning
==================== ===== ================================= ===========================================
``i_clk``            in    1                                 Clock
``i_rst_n``          in    1                                 Synchronous reset, active low
``o_cfg``            out   ``orm_cfg_t``                     Committed configuration set
``o_ctrl_enable``    out   1                                 ``CTRL.enable``
``o_retrain_req``    out   1                                 Pulse, ``CTRL.retrain`` written
``o_cnt_clear``      out   1                                 Pulse, ``CTRL.clear`` written
``o_irq``            out   1                                 Interrupt
``o_mon_cfg``        out   ``orm_mon_cfg_t``                 ``SF_THR_*`` and ``SNR_FLOOR``
``i_sf_start``       in    1                                 Superframe start from ``orm_frm``
``i_chain_empty``    in    1                                 Framer hunting and no tagged beat held
``i_epoch``          in    2                                 Epoch of the last superframe start
``i_sync_state``     in    ``orm_sync_state_e``              Sync state
``i_los``            in    1                                 Loss of signal
``i_blank``          in    1                                 Blanking
``i_acquired``       in    1                                 Quality state of ``orm_meq``, level
``i_retraining``     in    1                                 Retrain under way
``i_pwr_x``          in    16                                Mean power X
``i_pwr_y``          in    16                                Mean power Y
``i_event``          in    ``orm_mon_event_t``               Event pulses
``i_count``          in    ``orm_mon_count_t``               Totals from ``orm_mon``
``i_snap``           in    ``orm_mon_snap_t``                Snapshot from ``orm_mon``
``i_mon_irq``        in    ``orm_mon_irq_t``                 Snapshot causes, ``IRQ_STATUS`` bits 12-29
==================== ===== ================================= ===========================================

``orm_mon`` ports
-----------------

The following table lists the ports of ``orm_mon``. The parameter ``WIDTH``
sets the width of the totals. It is 32 in the design, and a testbench can use
a narrow copy to reach saturation. The segment inputs are valid with
``i_rpt_valid`` and the preamble inputs with ``i_pre_valid``.

==================== ===== ================================= ===========================================
Port                 Dir   Type                              Meaning
==================== ===== ================================= ===========================================
``i_clk``            in    1                                 Clock
``i_rst_n``          in    1                                 Synchronous reset, active low
``i_event``          in    ``orm_mon_event_t``               Event pulses
``i_clear``          in    1                                 Clear every total (``o_cnt_clear``)
``i_cfg``            in    ``orm_mon_cfg_t``                 Thresholds and SNR floors
``i_rpt_valid``      in    1                                 Segment report of ``orm_cpr``
``i_rpt_seg``        in    7                                 Segment index
``i_rpt_good``       in    1                                 The segment left with ``tag.good`` set
``i_pilot_err``      in    3                                 Pilot symbols in error
``i_seg_err_energy`` in    2 x 36                            ``EZ`` of X (index 0) and Y
``i_seg_ref_energy`` in    2 x 36                            ``ER`` of X (index 0) and Y
``i_pre_valid``      in    1                                 Preamble report of ``orm_cpr``
``i_pre_err_energy`` in    2 x 36                            ``EZ`` of X (index 0) and Y
``i_pre_ref_energy`` in    2 x 36                            ``ER`` of X (index 0) and Y
``o_count``          out   ``NUM_CNT`` x ``WIDTH``           Totals (``orm_mon_count_t``)
``o_snap``           out   ``orm_mon_snap_t``                Snapshot
``o_snap_irq``       out   ``orm_mon_irq_t``                 Snapshot causes, valid on clock ``c + 3``
==================== ===== ================================= ===========================================
