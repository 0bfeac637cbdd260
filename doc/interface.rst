=====================================
Ormoc-MLSE interface and register map
=====================================

1 Overview
==========

``orm_top`` is one subcarrier's receiver back end. It has one clock
(``i_clk``, 400 MHz), one synchronous active-low reset (``i_rst_n``), a sample
input with valid and no ready, an AXI4-Stream master for the bit LLRs, an APB4
slave for the registers and one level interrupt. Widths below are given for
the full-size build (``SYM_PER_CLK`` = 8) with the reduced build
(``SYM_PER_CLK`` = 2) in brackets where they differ.

2 Ports
=======

The following table lists the ports of ``orm_top``. Every input is sampled on
the rising edge of ``i_clk`` and every output is driven from a register.

=================== ===== ============= ==============================================
Port                Dir   Width         Description
=================== ===== ============= ==============================================
``i_clk``           in    1             Clock
``i_rst_n``         in    1             Synchronous reset, active low
``i_rx_valid``      in    1             Input beat valid
``i_rx_x``          in    256 (64)      Polarization X, 16 (4) complex samples
``i_rx_y``          in    256 (64)      Polarization Y, 16 (4) complex samples
``o_axis_tvalid``   out   1             AXI4-Stream valid
``i_axis_tready``   in    1             AXI4-Stream ready
``o_axis_tdata``    out   384 (96)      64 (16) LLRs of 6 bits
``o_axis_tkeep``    out   48 (12)       Valid bytes of ``o_axis_tdata``
``o_axis_tlast``    out   1             Last beat of a segment
``o_axis_tuser``    out   10            Segment flags, section 4
``i_psel``          in    1             APB select
``i_penable``       in    1             APB enable
``i_pwrite``        in    1             APB write
``i_paddr``         in    12            APB byte address
``i_pwdata``        in    32            APB write data
``i_pstrb``         in    4             APB write strobes
``i_pprot``         in    3             APB protection, ignored
``o_prdata``        out   32            APB read data
``o_pready``        out   1             APB ready
``o_pslverr``       out   1             APB error
``o_irq``           out   1             Interrupt, level, active high
=================== ===== ============= ==============================================

2.1 Sample input
----------------

One beat carries ``2 * SYM_PER_CLK`` samples per polarization at two samples a
symbol. Sample ``k`` of a polarization occupies bits ``[16k+15:16k]`` of its
port, with I in the upper byte and Q in the lower byte, both two's complement.
Samples ``2m`` and ``2m + 1`` belong to symbol ``m`` of the beat, and sample
``2m`` is the one nearest the symbol centre. A beat with ``i_rx_valid`` low is
a bubble. It carries no samples and changes only the latency, never which
segment any result belongs to. There is no ready, so a beat is never refused
outside reset.

2.2 LLR output
--------------

Every emitted segment is one AXI4-Stream packet of 12 (47) beats, carrying the
LLRs of its 93 data symbols in order. ``o_axis_tlast`` is set on the last beat
only. LLR ``k`` of a beat occupies ``o_axis_tdata[6k+5:6k]``, two's complement,
in the range -31 to 31. With ``m`` the symbol within the beat, ``k = 8m + i``
and ``i`` runs over X I b0, X I b1, X Q b0, X Q b1, Y I b0, Y I b1, Y Q b0 and
Y Q b1. The bit order and sign convention are given in the specification,
section Detection and bit LLRs. ``o_axis_tkeep`` has every bit set except on
the last beat, where the low 30 (6) bits are set, and the unused bytes of
``o_axis_tdata`` are zero.

The output follows AXI4-Stream. Once ``o_axis_tvalid`` is asserted, the
payload (``tdata``, ``tkeep``, ``tlast``, ``tuser``) is stable and
``o_axis_tvalid`` stays high until the beat is taken with ``i_axis_tready``
high. ``i_axis_tready`` may be held low for any time. The output FIFO holds
four segments. When a segment's first beat reaches the FIFO and there is no
room for the whole segment, the segment is dropped whole, counted
(``CNT_DROP``) and the next segment written into the FIFO carries ``dropped``.

2.3 APB
-------

The APB4 slave has no wait states. ``o_pready`` is high in every access phase
outside reset. A write honours ``i_pstrb`` byte by byte. ``i_pprot`` is
ignored. An address that is not word aligned is not in the register map. An
access to an address that is not in the register map completes
with ``o_pslverr`` high and has no effect, and a read of it returns zero. A
write to a read-only register or field is ignored without error. Read data is
valid in the access phase.

3 Reset
=======

``i_rst_n`` is sampled on the rising edge of ``i_clk`` and registered before
it reaches the units, so every unit enters reset ``RESET_CLOCKS`` = 2 clocks
after ``i_rst_n`` falls and leaves it ``RESET_CLOCKS`` clocks after it rises.
While a unit is in reset, input beats are ignored. With ``A`` the first clock
on which ``i_rst_n`` is low, the units enter reset on ``A + 2``, and on that
clock the outputs are still driven from the registers as they were before the
reset. An access whose access phase is ``A + 2`` therefore completes with the
values from before the reset, and a write in it has no effect. From ``A + 3``
until the units leave reset, ``o_axis_tvalid``, ``o_pready``, ``o_pslverr``
and ``o_irq`` are low and no APB access completes. After power-up the
outputs are unknown until the reset has reached the units, so ``i_rst_n``
must be held low for at least ``RESET_CLOCKS + 1`` clocks. A reset asserted in
mid-traffic discards every beat in the chain and every segment in the output
FIFO, and restores every register to its reset value. The block has one clock
domain, so there is no partial reset.

An APB access or an input beat on the first clock after ``i_rst_n`` rises is
held off. The APB access waits with ``o_pready`` low until the register unit
leaves reset and then completes normally, and the input beat is ignored.

4 TUSER
=======

The following table gives the ``o_axis_tuser`` layout. It is constant over the
beats of a packet.

======== ============== ========================================================
Bits     Name           Meaning
======== ============== ========================================================
0        ``sf_start``   The segment is segment 0 of a superframe
7:1      ``segment``    Segment index within the superframe, 0 to 127
8        ``invalid``    The segment was touched by blanking or loss of signal,
                        decoded while the loops acquired, or flushed after loss
                        of frame; it is decoded and emitted in order
9        ``dropped``    One or more segments were dropped since the previous
                        segment written into the output FIFO
======== ============== ========================================================

Segments reach the output only when the framer was in lock or flywheel at the
segment's first beat. Segments decoded while the framer verifies are not
emitted and are not counted as drops.

5 Registers
===========

Registers are 32 bits wide and word aligned. Bits not listed read as zero and
ignore writes. A live register acts at once. A shadowed register is written by
software at any time and takes effect only when the shadow set is committed
(section 7). A snapshot register holds the counts and SNR of one closed
superframe (section 6.3).

5.1 Access types
----------------

The following table defines the access types of the fields.

====== ==========================================================================
Type   Behaviour
====== ==========================================================================
RO     Read only. A write is ignored.
RW     Read and write.
W1C    Reads the status bit. Writing 1 clears it, writing 0 has no effect.
W1S    Writing 1 sets it, writing 0 has no effect. It is cleared by the hardware.
W1P    Writing 1 gives a one-clock pulse. Reads 0.
RL     Read only. A read also latches the snapshot for the other snapshot
       registers (section 6.3).
====== ==========================================================================

5.2 Register summary
--------------------

The following table lists every register. ``k`` is the counter index of
section 6.1 (0 to 13) and ``d`` the real dimension (0 X I, 1 X Q, 2 Y I,
3 Y Q).

============ =================== ======== ====================================================
Offset       Name                Kind     Description
============ =================== ======== ====================================================
0x000        ``ID``              live     Block identifier
0x004        ``BUILD``           live     Build parameters
0x008        ``CTRL``            live     Enable, retrain request, counter clear
0x00C        ``COMMIT``          live     Commit request and epoch
0x010        ``STATUS``          live     Sync state and loop status
0x014        ``IRQ_STATUS``      live     Interrupt status, section 6.4
0x018        ``IRQ_MASK``        live     Interrupt enables, same bits as ``IRQ_STATUS``
0x01C        ``VERSION``         live     Version of the block, 1.1
0x020        ``POWER``           live     Mean input power
0x040        ``IN_CFG``          shadow   Power window and blanking run
0x044        ``LOS_THR``         shadow   Loss-of-signal threshold and hysteresis
0x048        ``BLANK_THR``       shadow   Blanking threshold
0x04C        ``FRM_CFG``         shadow   Correlation threshold, PRBS length, pilot-check run
0x050        ``PRBS_TAPS``       shadow   Pilot PRBS taps
0x054        ``PRBS_SEED_X``     shadow   Pilot PRBS seed, polarization X
0x058        ``PRBS_SEED_Y``     shadow   Pilot PRBS seed, polarization Y
0x05C        ``CFO_CFG``         shadow   Fine frequency loop gains
0x060        ``LMS_CFG``         shadow   Equalizer step sizes, leakage, passes, divergence run
0x064        ``MSE_THR``         shadow   Acquisition and divergence MSE thresholds
0x068        ``TRAIN_CFG``       shadow   Training target length
0x06C        ``TRAIN_H01``       shadow   Training target taps 0 and 1
0x070        ``TRAIN_H2``        shadow   Training target tap 2
0x074        ``CPR_CFG``         shadow   Smoothing span and outlier threshold
0x078        ``CPR_WEIGHT0``     shadow   Smoothing weights 0 to 3
0x07C        ``CPR_WEIGHT1``     shadow   Smoothing weight 4
0x080        ``CPR_THR``         shadow   Energy and pilot-check thresholds
0x084        ``TGT_CFG``         shadow   Target mode, length and branch-metric gain
0x088 + 8d   ``TGT_H01_d``       shadow   Target taps 0 and 1 of dimension ``d``
0x08C + 8d   ``TGT_H2_d``        shadow   Target tap 2 and noise variance of dimension ``d``
0x0A8        ``LLR_CFG``         shadow   LLR scale
0x0AC        ``TRK_CFG``         shadow   Decision-directed tracking enable and step
0x0B0        ``PCHK_CFG``        shadow   Pilot-check phase limit and middle-pilot weight
0x0C0        ``SNR_FLOOR``       live     SNR floors of the two polarizations
0x100 + 4k   ``CNT_<name>``      live     Total of counter ``k`` since reset or clear
0x140 + 4k   ``SF_CNT_<name>``   snapshot Counter ``k`` of the last closed superframe
0x180        ``SF_SEQ``          snapshot Snapshot number and SNR valid flags
0x184        ``SF_SNR``          snapshot SNR of the two polarizations
0x1C0 + 4k   ``SF_THR_<name>``   live     Threshold of counter ``k`` per superframe
============ =================== ======== ====================================================

While ``CTRL.enable`` is clear, every input beat is treated as a bubble.

5.3 Fields
----------

The following table gives every field with its access type and reset value.
Shadowed fields reset to the same value in the shadow and the committed set.
Formats of the datapath fields are given in the specification section of the
unit that uses them.

=============== ======= ===================== ====== ============ ==================================================
Register        Bits    Field                 Access Reset        Meaning
=============== ======= ===================== ====== ============ ==================================================
``ID``          31:0    ``id``                RO     0x4F524D01   Block identifier
``BUILD``       7:0     ``sym_per_clk``       RO     8 (2)        ``SYM_PER_CLK``
``BUILD``       15:8    ``engines_per_dim``   RO     10 (3)       ``ENGINES_PER_DIM``
``CTRL``        0       ``enable``            RW     1            Input beats are taken
``CTRL``        1       ``retrain``           W1P    0            Request a retrain of the equalizer
``CTRL``        2       ``clear``             W1P    0            Clear every total counter ``CNT_*``
``COMMIT``      0       ``request``           W1S    0            Commit pending, cleared when taken
``COMMIT``      5:4     ``epoch``             RO     0            Epoch of the last superframe start
``STATUS``      1:0     ``sync``              RO     0            0 hunt, 1 verify, 2 lock, 3 flywheel
``STATUS``      2       ``los``               RO     0            Loss of signal
``STATUS``      3       ``blank``             RO     0            Blanking
``STATUS``      4       ``acquired``          RO     0            Quality state of ``orm_meq``, set by the
                                                                  acquired swap and cleared by a swap of
                                                                  quality 0 or the end of a stream
                                                                  (specification, section Tap sets and swap)
``STATUS``      5       ``retraining``        RO     0            Retrain under way
``IRQ_STATUS``  29:0    causes                W1C    0            Section 6.4, bit 15 reads 0
``IRQ_MASK``    29:0    enables               RW     0            Bit ``b`` enables cause ``b``
``VERSION``     7:0     ``minor``             RO     1            Minor version
``VERSION``     15:8    ``major``             RO     1            Major version
``POWER``       15:0    ``pwr_x``             RO     0            Mean power X
``POWER``       31:16   ``pwr_y``             RO     0            Mean power Y
``IN_CFG``      3:0     ``pwr_window_log2``   RW     6            Window of 2^n beats
``IN_CFG``      15:8    ``blank_run``         RW     16           Beats of a dark run that is blanked
                                                                  whole, values above 16 act as 16, and 0
                                                                  turns blanking off
``LOS_THR``     15:0    ``los_thr``           RW     0x0100       Power
``LOS_THR``     31:16   ``los_hyst``          RW     0x0100       Power
``BLANK_THR``   15:0    ``blank_thr``         RW     0x0080       Power
``FRM_CFG``     7:0     ``corr_thr``          RW     0x40         Correlation threshold
``FRM_CFG``     12:8    ``prbs_len``          RW     15           Stages
``FRM_CFG``     23:16   ``lof_pilot_run``     RW     16           Segments
``PRBS_TAPS``   30:0    ``prbs_taps``         RW     0x6000       Tap mask, bit i is stage i
``PRBS_SEED_X`` 30:0    ``prbs_seed_x``       RW     0x2A5B       Nonzero
``PRBS_SEED_Y`` 30:0    ``prbs_seed_y``       RW     0x1C3D       Nonzero
``CFO_CFG``     7:0     ``cfo_kp``            RW     0x40         Proportional gain
``CFO_CFG``     15:8    ``cfo_ki``            RW     0xC0         Integral gain
``LMS_CFG``     3:0     ``mu_acq_log2``       RW     8            Acquisition step 2^-n over the capture power
``LMS_CFG``     7:4     ``mu_trk_log2``       RW     9            Tracking step 2^-n over the capture power
``LMS_CFG``     11:8    ``leak_log2``         RW     15           Leakage 2^-n, 0 turns the leak off
``LMS_CFG``     15:12   ``acq_max_pass``      RW     15           Acquisition passes, 0 counts as 1
``LMS_CFG``     23:16   ``div_run``           RW     32           Segments, 0 turns divergence detection off
``MSE_THR``     15:0    ``acq_mse_thr``       RW     0x0C00       Mean pilot MSE of the acquisition check, 10 fraction bits
``MSE_THR``     31:16   ``div_mse_thr``       RW     0x0800       Pilot MSE above it diverges, 10 fraction bits
``TRAIN_CFG``   0       ``train_three_tap``   RW     1            Three-tap training target
``TRAIN_H01``   9:0     ``train_h[0]``        RW     128          Signed, 7 fraction bits (1.0)
``TRAIN_H01``   25:16   ``train_h[1]``        RW     72           Signed, 7 fraction bits (0.5625)
``TRAIN_H2``    9:0     ``train_h[2]``        RW     0x3D8        Signed, 7 fraction bits (-0.3125)
``CPR_CFG``     2:0     ``cpr_span``          RW     2            0 to 4
``CPR_CFG``     29:16   ``cpr_outlier_thr``   RW     0x1000       Turns, 16 fraction bits
``CPR_WEIGHT0`` 8n+7:8n ``cpr_weight[n]``     RW     255,41,8,0   Unsigned, ``n`` = 0 to 3 in that order
``CPR_WEIGHT1`` 7:0     ``cpr_weight[4]``     RW     0            Unsigned
``CPR_THR``     15:0    ``cpr_energy_thr``    RW     0x0100       Boundary energy threshold
``CPR_THR``     31:16   ``pilot_err_thr``     RW     0x1000       Pilot-check MSE threshold, 10 fraction bits (4.0)
``TGT_CFG``     0       ``tgt_ls_mode``       RW     1            Least-squares target when set
``TGT_CFG``     1       ``tgt_three_tap``     RW     1            Three-tap target
``TGT_CFG``     15:8    ``bm_gain``           RW     16           Metric units per nat
``TGT_H01_d``   9:0     ``tgt_h[d][0]``       RW     128          As ``train_h``
``TGT_H01_d``   25:16   ``tgt_h[d][1]``       RW     72           As ``train_h``
``TGT_H2_d``    9:0     ``tgt_h[d][2]``       RW     0x3D8        As ``train_h``
``TGT_H2_d``    31:16   ``tgt_nvar[d]``       RW     0x0400       Unsigned, 12 fraction bits (0.25)
``LLR_CFG``     7:0     ``llr_scale``         RW     0x40         Unsigned, 6 fraction bits (1.0)
``TRK_CFG``     0       ``dd_en``             RW     1            Decision-directed tracking terms when set
``TRK_CFG``     7:4     ``mu_dd_log2``        RW     10           Decision-directed step 2^-n over the capture power
``PCHK_CFG``    13:0    ``pilot_phase_thr``   RW     0x1555       Turns, 16 fraction bits (30 degrees)
``PCHK_CFG``    23:16   ``cpr_mid_weight``    RW     5            Middle-pilot weight, 4 fraction bits (0.3125), 0 leaves it out
``SNR_FLOOR``   15:0    ``snr_floor_x``       RW     0x8000       Signed dB, 4 fraction bits
``SNR_FLOOR``   31:16   ``snr_floor_y``       RW     0x8000       Signed dB, 4 fraction bits
``CNT_*``       31:0    ``count``             RO     0            Total, saturates at 2^32 - 1
``SF_CNT_*``    15:0    ``count``             RO     0            Count of the snapshot
``SF_SEQ``      15:0    ``seq``               RL     0            Snapshot number, wraps
``SF_SEQ``      16      ``snr_valid_x``       RL     0            ``SF_SNR.snr_x`` is valid
``SF_SEQ``      17      ``snr_valid_y``       RL     0            ``SF_SNR.snr_y`` is valid
``SF_SNR``      15:0    ``snr_x``             RO     0            Signed dB, 4 fraction bits
``SF_SNR``      31:16   ``snr_y``             RO     0            Signed dB, 4 fraction bits
``SF_THR_*``    15:0    ``thr``               RW     0xFFFF       Counts above it set the cause
=============== ======= ===================== ====== ============ ==================================================

Values in brackets are those of the reduced build. ``SNR_FLOOR`` and
``SF_THR_*`` are live because they act only on the monitor. With their reset
values no threshold or floor cause can be set.

6 Monitor and interrupts
========================

6.1 Counters
------------

Every event of the chain is counted twice: in a 32-bit total that saturates
and is cleared by ``CTRL.clear``, and in a 16-bit count of the current
superframe that saturates and is taken into the snapshot when the superframe
closes. Counter 13 adds the pilot symbols in error of each segment report
(specification, section Monitor) and the others add one per event pulse. The
following table gives the counters, their registers and their interrupt bits.

== ================ ============================== ====== ====== ====== ======= =========
k  Name             Counts                         CNT    SF_CNT SF_THR Event   Threshold
                                                                        IRQ bit IRQ bit
== ================ ============================== ====== ====== ====== ======= =========
0  ``RELOCK``       Locks acquired                 0x100  0x140  0x1C0  1       16
1  ``LOF``          Losses of frame                0x104  0x144  0x1C4  0       17
2  ``MISSED``       Missed preambles               0x108  0x148  0x1C8  none    18
3  ``DROP``         Segments dropped at the output 0x10C  0x14C  0x1CC  4       19
4  ``LOS``          Entries into loss of signal    0x110  0x150  0x1D0  2       20
5  ``BLANK``        Blanking events                0x114  0x154  0x1D4  3       21
6  ``RETRAIN``      Retrains started               0x118  0x158  0x1D8  5       22
7  ``ACQ_FAIL``     Acquisitions not converged     0x11C  0x15C  0x1DC  9       23
8  ``SLIP``         Quadrant slips                 0x120  0x160  0x1E0  6       24
9  ``ENG_DROP``     Segments dropped, no engine    0x124  0x164  0x1E4  7       25
10 ``PILOT_FAIL``   Failed pilot checks            0x128  0x168  0x1E8  none    26
11 ``DIVERGE``      Equalizer divergences          0x12C  0x16C  0x1EC  10      27
12 ``TGT_FAIL``     Unsolvable least-squares fits  0x130  0x170  0x1F0  11      28
13 ``PILOT_ERR``    Pilot symbols in error         0x134  0x174  0x1F4  none    29
== ================ ============================== ====== ====== ====== ======= =========

A total is incremented at the end of the clock of its event, unless it is at
its maximum. On a clock on which ``CTRL.clear`` is written every total is
loaded with zero and no event of that clock is counted in a total. The clear
does not touch the counts of the current superframe or the snapshot.

6.2 Superframe close
--------------------

A superframe closes on the clock ``c`` on which the carrier recovery reports
segment 127, whether or not that segment is valid. Every event and report of
clock ``c`` belongs to the superframe that closes, and counting for the next
superframe starts on clock ``c + 1``. A superframe that stops before its
segment 127 (loss of frame) is closed with its own counts when the first
report of the next superframe arrives, and that report and the events of its
clock count in the next superframe. A superframe that gets no report for
4096 clocks, for example when the signal is lost and the input stops, is
closed on the 4096th clock after its last report, and the events of that
clock count in it. Clock ``c``, the cut close, the idle close and the content
of a close are given in the specification, section Monitor.

6.3 Snapshot
------------

The snapshot is loaded at the end of clock ``c + SNAP_LAT`` (``SNAP_LAT`` = 3)
with the 14 counts, the two SNR values and their valid flags of the closed
superframe, and ``seq`` is incremented. ``seq`` is 0 after reset, so the first
snapshot has ``seq`` 1.

Software reads the snapshot through a latch, which makes every read sequence
consistent whatever the closes in between. A read of ``SF_SEQ`` copies the
whole snapshot into a read buffer, and ``SF_CNT_*`` and ``SF_SNR`` read that
buffer. The read data of ``SF_SEQ`` is the snapshot just copied. A read
sequence must therefore start with ``SF_SEQ``, and every later read of the
other snapshot registers returns the same superframe until ``SF_SEQ`` is read
again. The buffer is zero after reset, and a write to any snapshot register is
ignored.

6.4 Interrupts
--------------

``o_irq`` is high while any bit of ``IRQ_STATUS`` is set whose ``IRQ_MASK``
bit is set. A status bit is set at the end of every clock on which its cause
is high, stays set until software writes 1 to it, and is cleared at the end of
the clock on which that write completes. ``o_irq`` changes on the clock edge
on which the status or mask bits that drive it change. The following table
lists the causes.

===== ================ =============================================================
Bit   Cause            Set on
===== ================ =============================================================
0     ``lof``          Loss of frame (counter 1)
1     ``lock``         Lock acquired (counter 0)
2     ``los``          Loss of signal entered (counter 4)
3     ``blank``        Blanking started (counter 5)
4     ``drop``         Segment dropped at the output FIFO (counter 3)
5     ``retrain``      Retrain started (counter 6)
6     ``slip``         Quadrant slip (counter 8)
7     ``eng_drop``     Segment dropped, engine not free (counter 9)
8     ``commit``       Shadow set committed (section 7)
9     ``acq_fail``     Acquisition ended without convergence (counter 7)
10    ``diverge``      Equalizer divergence (counter 11)
11    ``tgt_fail``     Unsolvable least-squares superframe (counter 12)
12    ``snap``         Snapshot loaded
13    ``snr_x``        Snapshot with ``snr_valid_x`` set and ``snr_x < snr_floor_x``
14    ``snr_y``        Snapshot with ``snr_valid_y`` set and ``snr_y < snr_floor_y``
15    none             Reads 0
16+k  ``thr_k``        Snapshot with ``SF_CNT`` ``k`` greater than ``SF_THR`` ``k``
===== ================ =============================================================

Bits 12 to 29 are set on the clock on which the snapshot is loaded, so they
are seen together with the snapshot that set them. The floor and threshold
compares are signed and unsigned respectively, take the register values of
that clock and are made at every snapshot, so a count that stays above its
threshold sets its bit again at every close.

6.5 Access meeting a hardware update
------------------------------------

One APB access completes at most every other clock, so two software accesses
never meet. The following table gives the outcome where a software access and
a hardware update fall on one register in the same clock. A read returns the
register values of the clock before its access phase (specification, section
Register access), so a read never sees an update of its own access phase.

===================================================== ===================================================
Case                                                  Outcome
===================================================== ===================================================
``IRQ_STATUS`` write of 1 on the clock its cause is   The bit stays set
high
``IRQ_STATUS`` write of 1 on the clock of a snapshot  The threshold, floor and ``snap`` bits of that
                                                      snapshot stay set when their compares hold
``IRQ_MASK`` write on the clock a cause is high       ``o_irq`` follows the new mask and new status from
                                                      the next clock
``CTRL.clear`` on the clock of an event               The total reads zero afterwards, and the event is
                                                      still counted in the current superframe
``CTRL.clear`` on the clock of a close                Totals read zero afterwards, and the close and
                                                      snapshot are unaffected
``SF_SEQ`` read latching on the clock the snapshot    The buffer takes the old snapshot, and the read
is loaded                                             data is its ``seq``. The new snapshot is latched
                                                      by the next ``SF_SEQ`` read
``SF_CNT_*`` or ``SF_SNR`` read on the clock the      Returns the buffer, which does not change
snapshot is loaded
``SF_THR_*`` or ``SNR_FLOOR`` write on the clock the  The compare takes the old value, and the new value
snapshot is loaded                                    applies from the next snapshot
``CNT_*`` read on the clock of its event              Returns the value before the event
Commit written on the clock of a superframe start     Pending from the next clock, taken at the next
                                                      superframe start
Commit pending on the clock the framer leaves hunt    Taken on that clock, because the chain was empty on
                                                      the previous clock. It applies to the first
                                                      tagged superframe
Commit pending on the clock of a loss of frame        Taken when the chain is empty again or at the next
                                                      superframe start, whichever comes first
Two commit writes before one is taken                 One commit, copying the shadow set at the time it
                                                      is taken
Shadow write on the clock a commit is taken           The commit copies the old value, and the new value
                                                      waits for the next commit
Commit write on the clock a commit is taken           The commit is taken and ``COMMIT.request`` stays
                                                      set for a later commit
===================================================== ===================================================

The register latch of ``SF_SEQ`` loads on every clock on which the read data
of an ``SF_SEQ`` read is loaded (the setup phase and any clock the access phase
waits), so the buffer and the read data always show the same snapshot.

7 Commit and epoch
==================

Software writes any shadowed registers and then writes 1 to
``COMMIT.request``. The request becomes pending on the next clock. A pending
request is taken, copying the whole shadow set into the committed set in one
clock and clearing ``COMMIT.request``, on the first of these clocks:

* the clock on which the framer signals a superframe start in verify, lock or
  flywheel, so the new set applies to every beat of that superframe in every
  unit;
* any clock while the chain is empty, which means that on the previous clock
  the framer was hunting and no beat had crossed a link between the units for
  1,024 clocks. By then every unit has completed and passed on what it held
  (``orm_cpr`` drains itself after 257 idle clocks), and the output FIFO holds
  only finished LLRs, which a commit does not change. The idle timer starts
  expired at reset, so the chain is empty from the first clock on which an
  APB access can complete after the reset, and a commit written then is taken
  as soon as it is pending.

At most one commit is taken per superframe. The 2-bit epoch in the position
tag counts superframes, advancing at every superframe start, so two
superframes in flight always carry different epochs and every unit that can
hold both selects its settings by the beat's epoch. The outcome where a commit
meets another request is given in section 6.5.

8 Register header
=================

The C header ``sw/orm_regs.h`` gives every offset, field shift and mask, the
interrupt bits and the reset value of every writable register. It is generated
by ``scripts/gen_regs.py`` from the register table in that script, which
follows this section 5. ``make regs`` rewrites the header, and
``make regs-check`` fails when the committed header differs from the table or
when an offset of ``orm_csr_pkg`` differs from it.
