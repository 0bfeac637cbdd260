Detector implementation
=======================

``orm_bcjr`` holds ``ENGINES_PER_DIM`` engines. An engine detects all four real
dimensions of one segment at once, with one tag store and one run counter
shared by four dimension slices. Each dimension has its own input queue
(``orm_pp_queue``, one block of 96 samples a segment), and the four queues are
written and read in step. The dispatcher gives whole segments to the engines in
round-robin order, so engine ``k`` of every dimension takes the same segment.
Each dimension slice holds a forward and a backward recursion, a metric RAM for
each, and an output buffer. The collector reads the output buffers in dispatch
order.

Sub-modules
-----------

The following table lists the modules of the unit.

======================= =========================================================
Module                  Contents
======================= =========================================================
``orm_bcjr``            Input register, instances, order and latency assertions
``orm_bcjr_dispatch``   Round-robin choice, whole-segment drop, drop count
``orm_bcjr_load``       Target capture and the per-segment branch constants
``orm_bcjr_engine``     Input queues, tag store, run counter, sample read
``orm_bcjr_dim``        Setup registers, both recursions, output buffer
``orm_bcjr_rec``        One recursion with its metric RAM
``orm_bcjr_bm``         Branch-metric pipeline
``orm_bcjr_acs``        Add-compare-select of 16 states
``orm_bcjr_combine``    Symbol metrics of one step
``orm_bcjr_collect``    In-order read-out of the output buffers
``orm_bcjr_pkg``        Unit formats and schedule constants
======================= =========================================================

Dispatch and setup
------------------

The input is registered once. At a segment's first beat the dispatcher takes
the next engine and checks that it is free. The pointer advances on every
segment, dropped or not. The same clock captures the target set
``i_tgt_bank[epoch[0]]``, the start state from ``hist`` and the end state and
pilot levels from ``pilots``, so a later bank write reaches only later
segments.

The branch metric is expanded as
``S D^2 = S P^2 - 2 P (S YH) + S YH^2`` with ``P = 2 Y``. The loader computes
``S H[i]`` in the clock after the capture, each tap from its own copy of
``S`` taken at the capture. The products reach the loader's output three
clocks after the capture, two clocks before the first group can be written.
It computes ``S YH^2 + 2^23`` for the 64 branches of each dimension, eight a
clock, over eight clocks. It starts at beat ``LOAD_BEAT`` (0 at full size, 36
reduced) and writes the engine's setup registers five to twelve clocks later.
The late start in the reduced build keeps the write clear of the same
engine's previous run. With the 2-tap target the loader clears ``H[2]``, and
the engine runs the 16-state trellis unchanged. The branch metric then
ignores ``a[n-2]``, so every symbol metric equals the 4-state value exactly.

The following table gives the loader's pipeline, with clocks counted from the
load start.

======= ========================================================================
Clock   Registers
======= ========================================================================
1       Group index and engine
2       ``YH`` of the group's eight branches
3       ``YH^2``
4       ``S YH^2`` as eight tile products, each a 4-bit slice of ``S`` times
        the lower 14 or upper 13 bits of ``YH^2``
5       The tiles and ``2^23`` summed, setup registers written
======= ========================================================================

Each of the eight branch lanes of a dimension multiplies by its own copy of
``S``, loaded from the captured set a clock after the capture. The sum of the
tiles equals ``S YH^2`` exactly.

An engine is free when its queues have a free block and its previous run has
passed count ``FREE_COUNT`` (98 at full size, 62 reduced), or it is idle with
no block waiting. A segment for an engine that is not free is dropped for all
four dimensions, ``o_drop`` pulses one clock and ``o_drop_count`` counts up to
65,535. At full rate this never happens.

Engine schedule
---------------

A run starts in the clock after its block is complete, and the run counter
counts from 0 to ``RUN_LAST`` = 105. The queue has combinational read ports.
The forward recursion reads step ``c`` and the backward recursion step
``95 - c`` at count ``c``. The branch metrics of a step reach the
add-compare-select seven clocks later, so pass ``p`` of both recursions runs at
count ``p + 7``. The following table gives the schedule of one run.

================ ==========================================================
Count            Action
================ ==========================================================
0 to 95          Sample reads, block released at 95
6                Recursion metrics set to the known start and end states
7 to 102         Passes 0 to 95, one trellis step a clock in each direction
7 to 53          Passes 0 to 46 write their state metrics to the RAM
54               Pass 47 keeps its state metrics in a flop
54 to 100        RAM reads for passes 49 to 95, two clocks ahead
55 to 102        Passes 48 to 95 combine both recursions
58 to 105        Symbol metrics written to the output buffer
105              Run ends, collector starts in the next clock
================ ==========================================================

The recursions end at count 102, within the 120 clocks (144 reduced) that
separate two segments of one engine at full rate. In the second half the
forward recursion writes steps 48 to 95 and the backward recursion steps 47
down to 0.

A metric RAM word holds the 16 state metrics, the 16 valid flags and a
one-hot mask of the lowest-numbered valid state of a step (224 bits). The
mask is registered beside the valid flags, from the same add-compare-select
output. Only 47 words are used, because the word of pass 47 is needed in the
clock where the single port would still write it. The choice between that
flop and the RAM output is decoded at count 54, a clock ahead of its use, and
held in 16 copies of one sixteenth of the word each.

The sample register of each recursion is held in 13 equal copies, one for
``P^2`` and one for each tile of the three ``P S H[i]``, so that every sample
bit drives a single multiplier.

Arithmetic
----------

The following table gives the branch-metric pipeline. The wide products are
split into tiles, which the next stage sums. The level terms are odd in the
level, so the subtracted terms of a branch are taken as added terms of the
mirrored levels. The branch sum wraps at 43 bits. The true sum is never
negative and stays below ``2^43``, so the wrapped sum is exact, and ``G`` is
511 when any bit from 33 up is set. From stage 4 on every sum is split at bit
24 of the branch sum (``BM_SHIFT``). The lower part is formed a clock ahead of
the upper part and hands it its carry, so no carry chain spans the whole word.
The constants ``S YH^2 + 2^23`` change only between runs, so stages 5 and 6
read them from the setup registers.

======= ========================================================================
Stage   Registers
======= ========================================================================
0       Sample ``Y`` of the step
1       ``P^2``, and ``P S H[i]`` as four tiles, each ``P`` times a slice
        of ``S H[i]``: bits 0 to 6, 7 to 13 and 14 to 20 unsigned, and bits
        21 to 25 signed
2       ``S P^2`` as eight tile products, each a 4-bit slice of ``S`` times
        the lower 13 or upper 12 bits of ``P^2``, and ``P S H[i]`` and
        ``-P S H[i]`` as sums of their tiles
3       ``S P^2`` as the sum of its tiles, the lower 23 bits of
        ``a P S H[i]`` for the four levels, the negative ones from
        ``-P S H[i]``, with the carry of ``3 P S H[i]`` and ``-3 P S H[i]``,
        and the upper 18 bits of ``P S H[i]`` and ``-P S H[i]``
4       The upper 18 bits of ``a P S H[i]`` for the four levels, the lower
        23 bits and carry of the 16 pairs ``a[n] P S H[0] + a[n-1] P S H[1]``,
        the lower 24 bits and carry of ``S P^2 + 2 a[n-2] P S H[2]`` for the
        four levels, and the upper bits of ``S P^2``
5       The upper 19 bits of the doubled pairs and of the four ``a[n-2]``
        sums, and the carry out of the lower 24 bits of every branch sum
6       ``G`` of the 64 branches
======= ========================================================================

The add-compare-select forms four candidates a state, compares them with six
12-bit modulo comparators and selects the smallest valid one in one level. On
equal values the higher candidate index wins, which keeps the order total and
leaves the value unchanged. Invalid states and disallowed branches are masked.
The pilot mask of a step is decoded a clock ahead.

The combination takes four clocks. The first stage re-references each side to
its lowest-numbered valid state, selected by the stored mask, and adds the 64
totals in 14 bits. An invalid
branch carries 8,191, which no valid total reaches. Two stages reduce each
level to its smallest total, two comparator levels a clock. The last stage
forms all ordered differences of the four levels, selects those to the
smallest level and saturates them to 1,023.

Collector and latency
---------------------

Runs have one fixed length, so done pulses arrive in dispatch order and at
least ``SEG_BEATS`` clocks apart. The collector reads ``SEG_BEATS`` beats from
the engine that signalled done, one beat of every dimension a clock, with the
tags that the engine stored at the input. The output is registered. Neither
``ENGINES_PER_DIM`` nor ``SEG_BEATS`` is a power of two, so every read indexed
by engine or beat returns zero past the last one, and assertions check that no
such read is used. The following table gives the latency in clocks.

=================================================== ======= =========
Interval                                            Full    Reduced
=================================================== ======= =========
Last input beat to first output beat                110     110
First input beat to first output beat, no bubbles   121     157
Block complete to end of recursions                 103     103
=================================================== ======= =========

Storage
-------

The following table gives the storage of one engine.

=============================== ======================= =======================
Item                            Full size               Reduced
=============================== ======================= =======================
Input queues, flops             4 x 2 x 12 x 96 bits    4 x 2 x 48 x 24 bits
Tag store, flops                2 x 12 x 39 bits        2 x 48 x 41 bits
Branch constants, flops         4 x 64 x 43 bits        4 x 64 x 43 bits
Output buffer, flops            4 x 96 x 40 bits        4 x 96 x 40 bits
Metric RAMs                     8 x 47 x 224 bits       8 x 47 x 224 bits
=============================== ======================= =======================

Assertions
----------

The following table lists the concurrent assertions and the cover property of
the unit. The queue and RAM wrappers carry their own.

===================================== ==============================================
Name (module)                         Property
===================================== ==============================================
``ap_engine_free`` (dispatch)         A segment's engine is free at its first beat
``ap_beat_order`` (dispatch)          Segment beats arrive in order
``ap_no_preamble_inside`` (dispatch)  No preamble beat arrives inside a segment
``ap_engine_range`` (dispatch)        The engine pointers never pass the last
                                      engine
``ap_leaves_in_order`` (top)          Every dispatched segment leaves its own
                                      engine 110 clocks after its last input beat
``ap_leaves_once`` (top)              No segment leaves that was not dispatched
``ap_output_back_to_back`` (top)      A segment's output beats are consecutive
``ap_outstanding_bound`` (top)        At most two segments an engine are in flight
``ap_capture_idle`` (load)            No capture while a group still reads the
                                      previous target set
``ap_start_idle`` (load)              No load starts while one is running
``ap_start_on_complete`` (engine)     A run starts the clock its block completes
``ap_setup_loaded`` (engine)          The loader has finished before the run starts
``ap_setup_idle`` (engine)            The loader never writes while a run uses it
``ap_write_free`` (engine)            No write reaches a full queue
``ap_queues_agree`` (engine)          The four dimension queues agree
``ap_tag_beat`` (engine)              The tag beat matches the queue position
``ap_read_after_done`` (engine)       The collector starts the clock after done
``ap_read_beat_range`` (engine, dim)  A read of the tags or the output buffer
                                      names a beat of the segment
``ap_read_before_write_*`` (dim)      An output-buffer beat is read before the
                                      next run writes it
``ap_read_pending`` (dim)             Every beat is read once, after it is written
``ap_done_after_read`` (dim)          A run ends only after the previous read-out
``ap_steps_apart`` (dim)              The two recursions never write one step
``ap_candidate_spread`` (rec)         The valid candidates of every ACS spread
                                      less than 2^11, measured on exact shadow
                                      metrics
``ap_modulo_exact`` (rec)             Every valid modulo metric equals the shadow
                                      metric modulo 2^12
``ap_state_reached`` (rec)            Every step has a valid state
``ap_lowest_state`` (combine)         The lowest-state mask of each side marks
                                      the lowest valid state
``ap_done_one_hot`` (collect)         At most one engine is done in a clock
``ap_read_range`` (collect)           The read-out names an engine and, while
                                      active, a beat of the segment
``ap_done_idle`` (collect)            No engine is done during another read-out
``cp_metric_wrap`` (rec)              Cover: a valid metric passes 4,095
===================================== ==============================================
