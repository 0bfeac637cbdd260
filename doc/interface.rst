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
While a unit is in reset, input beats are ignored, ``o_axis_tvalid``,
``o_pready``, ``o_pslverr`` and ``o_irq`` are low, and no APB access
completes. After power-up the outputs are unknown until the reset has reached
the units, so ``i_rst_n`` must be held low for at least ``RESET_CLOCKS + 1``
clocks. A reset asserted in mid-traffic discards every beat in the chain and
every segment in the output FIFO, and restores every register to its reset
value. The block has one clock domain, so there is no partial reset.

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
ignore writes. Registers are either live, acting at once, or shadowed. A
shadowed register is written by software at any time and takes effect only
when the shadow set is committed (section 6).

5.1 Register summary
--------------------

The following table lists every register.

======== =================== ====== ======== ===================================================
Offset   Name                Access Kind     Description
======== =================== ====== ======== ===================================================
0x000    ``ID``              RO     live     Block identifier ``0x4F524D01``
0x004    ``BUILD``           RO     live     [7:0] ``SYM_PER_CLK``, [15:8] ``ENGINES_PER_DIM``
0x008    ``CTRL``            RW     live     [0] ``enable``, [1] ``retrain`` (write 1 to request,
                                             reads 0), [2] ``clear`` (write 1 to clear every
                                             counter, reads 0)
0x00C    ``COMMIT``          RW     live     [0] ``request``: write 1 to request a commit, reads 1
                                             until it is taken; [5:4] ``epoch`` (RO) of the last
                                             superframe start
0x010    ``STATUS``          RO     live     [1:0] sync state (0 hunt, 1 verify, 2 lock,
                                             3 flywheel), [2] loss of signal, [3] blanking,
                                             [4] taps acquired, [5] retrain under way
0x014    ``IRQ_STATUS``      W1C    live     Interrupt causes, section 5.3
0x018    ``IRQ_MASK``        RW     live     Interrupt enables, same bits as ``IRQ_STATUS``
0x020    ``POWER``           RO     live     [15:0] mean power X, [31:16] mean power Y
0x040    ``IN_CFG``          RW     shadow   [3:0] ``pwr_window_log2``, [15:8] ``blank_run``
0x044    ``LOS_THR``         RW     shadow   [15:0] ``los_thr``, [31:16] ``los_hyst``
0x048    ``BLANK_THR``       RW     shadow   [15:0] ``blank_thr``
0x04C    ``FRM_CFG``         RW     shadow   [7:0] ``corr_thr``, [12:8] ``prbs_len``,
                                             [23:16] ``lof_pilot_run``
0x050    ``PRBS_TAPS``       RW     shadow   [30:0] ``prbs_taps``
0x054    ``PRBS_SEED_X``     RW     shadow   [30:0] ``prbs_seed_x``
0x058    ``PRBS_SEED_Y``     RW     shadow   [30:0] ``prbs_seed_y``
0x05C    ``CFO_CFG``         RW     shadow   [7:0] ``cfo_kp``, [15:8] ``cfo_ki``
0x060    ``LMS_CFG``         RW     shadow   [3:0] ``mu_acq_log2``, [7:4] ``mu_trk_log2``,
                                             [11:8] ``leak_log2``, [15:12] ``acq_max_pass``,
                                             [23:16] ``div_run``
0x064    ``MSE_THR``         RW     shadow   [15:0] ``acq_mse_thr``, [31:16] ``div_mse_thr``
0x068    ``TRAIN_CFG``       RW     shadow   [0] ``train_three_tap``
0x06C    ``TRAIN_H01``       RW     shadow   [9:0] ``train_h[0]``, [25:16] ``train_h[1]``
0x070    ``TRAIN_H2``        RW     shadow   [9:0] ``train_h[2]``
0x074    ``CPR_CFG``         RW     shadow   [2:0] ``cpr_span``, [29:16] ``cpr_outlier_thr``
0x078    ``CPR_WEIGHT0``     RW     shadow   ``cpr_weight[0]`` to ``[3]``, a byte each, [0] lowest
0x07C    ``CPR_WEIGHT1``     RW     shadow   [7:0] ``cpr_weight[4]``
0x080    ``CPR_THR``         RW     shadow   [15:0] ``cpr_energy_thr``, [31:16] ``pilot_err_thr``
0x084    ``TGT_CFG``         RW     shadow   [0] ``tgt_ls_mode``, [1] ``tgt_three_tap``,
                                             [15:8] ``bm_gain``
0x088    ``TGT_H01_d``       RW     shadow   Dimension ``d`` at ``0x088 + 8d``: [9:0] ``tgt_h[d][0]``,
                                             [25:16] ``tgt_h[d][1]``
0x08C    ``TGT_H2_d``        RW     shadow   Dimension ``d`` at ``0x08C + 8d``: [9:0] ``tgt_h[d][2]``,
                                             [31:16] ``tgt_nvar[d]``
0x0A8    ``LLR_CFG``         RW     shadow   [7:0] ``llr_scale``
0x100    ``CNT_RELOCK``      RO     live     Locks acquired
0x104    ``CNT_LOF``         RO     live     Losses of frame
0x108    ``CNT_MISSED``      RO     live     Missed preambles
0x10C    ``CNT_DROP``        RO     live     Segments dropped at the output FIFO
0x110    ``CNT_LOS``         RO     live     Entries into loss of signal
0x114    ``CNT_BLANK``       RO     live     Blanking events
0x118    ``CNT_RETRAIN``     RO     live     Retrains started
0x11C    ``CNT_ACQ_FAIL``    RO     live     Acquisitions that ended without convergence
0x120    ``CNT_SLIP``        RO     live     Quadrant slips
0x124    ``CNT_ENG_DROP``    RO     live     Segments dropped because an engine was not free
0x128    ``CNT_PILOT_FAIL``  RO     live     Failed pilot checks
======== =================== ====== ======== ===================================================

While ``CTRL.enable`` is clear, every input beat is treated as a bubble.

Dimensions ``d`` are 0 for X I, 1 for X Q, 2 for Y I and 3 for Y Q. Counters
are 32 bits, saturate at their maximum and are cleared by ``CTRL.clear``. A
counter event on the same clock as a clear is lost, and the counter reads zero
afterwards.

5.2 Reset values
----------------

The following table gives the reset value of every shadowed field. The
committed set is loaded with the same values by reset. Live registers reset to
zero, except ``CTRL.enable``, which resets to 1.

==================== ============ ====================================================
Field                Reset        Format
==================== ============ ====================================================
``pwr_window_log2``  6            Window of 2^n beats
``blank_run``        16           Beats
``los_thr``          0x0100       Power, section Framing
``los_hyst``         0x0100       Power
``blank_thr``        0x0080       Power
``corr_thr``         0x40         Section Framing
``prbs_len``         15           Stages
``prbs_taps``        0x6000       Tap mask, bit i is stage i
``prbs_seed_x``      0x2A5B       Nonzero
``prbs_seed_y``      0x1C3D       Nonzero
``lof_pilot_run``    16           Segments
``cfo_kp``           0x10         Section Equalization
``cfo_ki``           0x02         Section Equalization
``mu_acq_log2``      10           Step size 2^-(n+8)
``mu_trk_log2``      12           Step size 2^-(n+8)
``leak_log2``        12           Leakage 2^-n
``acq_max_pass``     8            Passes
``div_run``          16           Segments
``acq_mse_thr``      0x0200       Section Equalization
``div_mse_thr``      0x0800       Section Equalization
``train_three_tap``  1          
``train_h``          128, 64, 32  Signed, 7 fraction bits (1, 0.5, 0.25)
``cpr_span``         4            0 to 4
``cpr_outlier_thr``  0x1000       Turns, 16 fraction bits (22.5 degrees)
``cpr_weight``       16 each      Unsigned
``cpr_energy_thr``   0x0100       Section Carrier recovery
``pilot_err_thr``    0x0400       Section Carrier recovery
``tgt_ls_mode``      0            Fixed mode
``tgt_three_tap``    1          
``tgt_h``            128, 64, 32  Each dimension, as ``train_h``
``tgt_nvar``         0x0400       Unsigned, 12 fraction bits (0.25)
``bm_gain``          16           Metric units per nat
``llr_scale``        0x40         Unsigned, 6 fraction bits (1.0)
==================== ============ ====================================================

5.3 Interrupts
--------------

``o_irq`` is high while any bit of ``IRQ_STATUS`` is set whose ``IRQ_MASK``
bit is set. A cause sets its status bit on the clock of the event. Writing 1
to a status bit clears it. An event on the same clock as the clear of its bit
leaves the bit set. The following table lists the causes.

===== ==================== ==================================================
Bit   Cause                Event
===== ==================== ==================================================
0     ``lof``              Loss of frame
1     ``lock``             Lock acquired
2     ``los``              Loss of signal entered
3     ``blank``            Blanking started
4     ``drop``             Segment dropped at the output FIFO
5     ``retrain``          Retrain started
6     ``slip``             Quadrant slip
7     ``eng_drop``         Segment dropped, engine not free
8     ``commit``           Shadow set committed
9     ``acq_fail``         Acquisition ended without convergence
===== ==================== ==================================================

6 Commit and epoch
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
  only finished LLRs, which a commit does not change.

At most one commit is taken per superframe. The 2-bit epoch in the position
tag counts superframes, advancing at every superframe start, so two
superframes in flight always carry different epochs and every unit that can
hold both selects its settings by the beat's epoch.

The following table gives the outcome where two requests meet.

=============================================== ==================================================
Case                                            Outcome
=============================================== ==================================================
Commit written on the clock of a superframe     Pending from the next clock, taken at the next
start                                           superframe start
Commit pending on the clock the framer leaves   Taken on that clock, because the chain was empty on
hunt                                            the previous clock; it applies to the first tagged
                                                superframe
Commit pending on the clock of a loss of frame  Taken when the chain is empty again or at the next
                                                superframe start, whichever comes first
Two commit writes before one is taken           One commit; the shadow set at the time it is taken
                                                is copied
Shadow write on the clock a commit is taken     The commit copies the old value; the new value
                                                waits for the next commit
``CTRL.clear`` and a counter event together     Counter reads zero afterwards
``IRQ_STATUS`` clear and its event together     Bit stays set
=============================================== ==================================================
