Common blocks
=============

The common blocks are shared by several units: a registered reset
distribution, a small FIFO, the two-block ping-pong queue that joins stages,
the two RAM wrappers, a pipelined CORDIC and a reciprocal. None of them reads
the project package, so each can be built and tested alone. Every block runs
on ``i_clk`` with the synchronous active-low reset ``i_rst_n``. Control state
is reset and storage is not.

Reset distribution
------------------

``orm_reset_pipe`` delays ``i_rst_n`` through a chain of flops and drives
``OUTPUTS`` separately registered copies, so that no reset net fans out to
the whole design. The following table lists its parameters and ports.

============== ========= ==============================================
Name           Width     Meaning
============== ========= ==============================================
``STAGES``     parameter Flops from ``i_rst_n`` to every output, 1 or more
``OUTPUTS``    parameter Number of output copies, 1 or more
``i_clk``      1         Clock
``i_rst_n``    1         Reset request, active low
``o_rst_n``    OUTPUTS   Delayed reset copies, active low
============== ========= ==============================================

Every output equals ``i_rst_n`` as sampled exactly ``STAGES`` clocks
earlier, for assertion and for release alike. A request held low for N
clocks therefore gives N clocks of reset at every output. The chain has no
reset of its own, so the outputs are undefined for the first ``STAGES``
clocks after power-up and the request must be held for longer than that.
The last stage is one flop per copy, and the copies carry the ``keep``
attribute so that synthesis does not merge them.

FIFO
----

``orm_fifo`` is a synchronous FIFO with flop storage and a valid-ready
handshake on both sides. The following table lists its parameters and ports.

================ ======================= ================================================
Name             Width                   Meaning
================ ======================= ================================================
``WIDTH``        parameter               Word width
``DEPTH``        parameter               Words held, 1 or more
``i_wr_valid``   1                       Word offered
``o_wr_ready``   1                       Word taken when both are high
``i_wr_data``    WIDTH                   Word written
``o_rd_valid``   1                       Head word present
``i_rd_ready``   1                       Head word taken when both are high
``o_rd_data``    WIDTH                   Head word, valid while ``o_rd_valid`` is high
``o_count``      clog2(DEPTH + 1)        Words held
================ ======================= ================================================

A word written on one clock is at the head on the next clock at the
earliest. ``o_wr_ready`` is low whenever ``DEPTH`` words are held, even on a
clock on which the head word is taken, so a FIFO of one word passes a word
every second clock and full rate needs ``DEPTH`` of 2 or more. The head word
stays on ``o_rd_data`` until it is taken.

While ``i_rst_n`` is low the FIFO is emptied, and ``o_wr_ready`` and
``o_rd_valid`` are low. ``o_wr_ready`` rises on the first clock after the
clock that samples ``i_rst_n`` high. Assertions check that the count never
exceeds ``DEPTH``, that no word is written into a full FIFO or read from an
empty one, that the flags agree with the count, and that the head word holds
while it waits.

Ping-pong queue
---------------

``orm_pp_queue`` holds two blocks of ``DEPTH`` words in flops. The writer
fills one block while the reader works on the other, and the reader sees the
whole block at once through two independent read ports. The following table
lists its parameters and ports.

===================== ================ ====================================================
Name                  Width            Meaning
===================== ================ ====================================================
``WIDTH``             parameter        Word width
``DEPTH``             parameter        Words in a block, 1 or more
``i_wr_valid``        1                Word written, must be low while ``o_wr_full`` is high
``i_wr_data``         WIDTH            Word written
``o_wr_full``         1                Both blocks complete and held
``o_rd_ready_block``  1                A complete block is held for the reader
``i_rd_addr_a``       clog2(DEPTH)     Read address of port a
``o_rd_data_a``       WIDTH            Word at ``i_rd_addr_a`` of the block read
``i_rd_addr_b``       clog2(DEPTH)     Read address of port b
``o_rd_data_b``       WIDTH            Word at ``i_rd_addr_b`` of the block read
``i_rd_release``      1                The reader is done with its block
===================== ================ ====================================================

The writer presents words in address order, one on every clock with
``i_wr_valid`` high, and the block is complete with its ``DEPTH``-th word.
The next word starts the other block. ``o_wr_full`` is high while two
complete blocks are held, and the writer must not present a word then. A
word presented while full is refused and an assertion fires.

The reader waits for ``o_rd_ready_block`` and then reads the oldest complete
block. The read ports are combinational: ``o_rd_data_a`` and ``o_rd_data_b``
show the addressed words in the same clock, so an engine can walk one port
forward and the other backward. The addresses must stay below ``DEPTH``
while ``o_rd_ready_block`` is high. An address at or past ``DEPTH`` reads
zero, and an assertion fires. A clock with ``i_rd_release`` high frees
the block, and the next complete block, if any, is read from the following
clock. A release with no block held is ignored and an assertion fires. A
block that completes on the clock of a release is counted with it, so the
writer never loses a clock there.

Blocks are read and released in the order in which they were completed, and
a held block is never written. Assertions check both with a sequence number
on every block, and also that no more than two blocks are held. While
``i_rst_n`` is low every block is freed, ``o_rd_ready_block`` is low and
``o_wr_full`` is high. ``o_wr_full`` falls on the first clock after the clock
that samples ``i_rst_n`` high.

RAM wrappers
------------

``orm_ram_sp`` is a single-port RAM and ``orm_ram_1r1w`` a RAM with one read
and one write port. Both have a read latency of one clock and the parameters
``WORDS`` (2 or more) and ``WIDTH``. The following table lists their ports.

============== ============ ============== ==========================================
Port           Width        Wrapper        Meaning
============== ============ ============== ==========================================
``i_en``       1            sp             Access on this clock
``i_we``       1            sp             The access is a write
``i_addr``     clog2(WORDS) sp             Address
``i_wr_data``  WIDTH        both           Word written
``o_rd_data``  WIDTH        both           Word read, one clock after the read
``i_rd_en``    1            1r1w           Read on this clock
``i_rd_addr``  clog2(WORDS) 1r1w           Read address
``i_wr_en``    1            1r1w           Write on this clock
``i_wr_addr``  clog2(WORDS) 1r1w           Write address
============== ============ ============== ==========================================

``o_rd_data`` holds the word read on the clock before, and is undefined on
any other clock. In ``orm_ram_1r1w`` a read of the address written on the
same clock returns the old word, and the new word is read from the next
clock on. Writes are ignored while ``i_rst_n`` is low, reads issued then
return undefined data, and the contents are kept through a reset. Addresses
must stay below ``WORDS``. Assertions check the addresses and that enables
are never unknown.

An array of 4,096 bits or fewer is built from flops. A larger array is tiled
from the PDK's macros: one-port ``fakeram7`` macros for ``orm_ram_sp`` and
``fakeregfile`` macros for ``orm_ram_1r1w``. Tiles are placed side by side
for width and stacked for depth. Bits of the last column beyond ``WIDTH``
are written as zero and not read, and the row of a read is registered to
select the data. The wrapper takes the macro that gives the least total
area, counting the 2 um placement halo on every side of each tile. The
following table lists the candidates, with sizes from the PDK's LEF files.

====================== ============ ================= =====================
Macro                  Words x bits Size (um)         Area with halo (um2)
====================== ============ ================= =====================
``fakeram7_64x256``    64 x 256     33.250 x 46.800   1892.30
``fakeram7_128x64``    128 x 64     16.720 x 21.600   530.43
``fakeram7_256x32``    256 x 32     8.360 x 42.000    568.56
``fakeregfile_32x46``  32 x 46      6.080 x 16.800    209.66
``fakeregfile_64x64``  64 x 64      8.360 x 28.000    395.52
``fakeregfile_128x64`` 128 x 64     8.360 x 33.600    464.74
====================== ============ ================= =====================

The macros have one clock edge, active-high enables, and a write mask in
which a set bit writes (``wmask_in``, tied high). The one-port macro's
output is not defined after a write, and the register file's library gives
no value for a read of the address written on the same edge. For that
reason ``orm_ram_1r1w`` holds every write in a register for one clock
before it reaches the macro, and a read of the held address takes the held
word. The macro then never reads and writes one address on the same edge.
The wrapper's behaviour at its ports is the same with flops and with macros.

The following table gives the mapping of the shapes in the design and in
the RAM test.

=========================== ========= ===============================
Use                         Shape     Tiles
=========================== ========= ===============================
BCJR metric store           48 x 192  3 x ``fakeram7_128x64``
CPR segment ring            120 x 384 6 x ``fakeregfile_128x64``
LLR output FIFO             48 x 384  6 x ``fakeregfile_64x64``
Preamble capture (6 kbit)   96 x 64   1 x ``fakeregfile_128x64``
Pilot regressor ring        40 x 704  11 x ``fakeregfile_64x64``
Reduced CPR ring            480 x 96  4 x 2 ``fakeregfile_128x64``
=========================== ========= ===============================

The macros are black boxes for synthesis. Simulation uses the project's own
models, which have the macros' names and ports.

CORDIC
------

``orm_cordic`` computes one result a clock with a fixed latency, in one of
two modes chosen by ``ROTATE``. Vectoring turns ``(x, y)`` into its
magnitude and phase. Rotation turns ``(x, y)`` by a phase. Phase is unsigned,
in turns, with ``2^PHASE_W`` for a full turn. The gain of the
micro-rotations is either kept or removed by a constant multiply, as
``GAIN_COMP`` selects. The following table lists the parameters.

============== ============ ===============================================
Parameter      Default      Meaning
============== ============ ===============================================
``ROTATE``     0            0 for vectoring, 1 for rotation
``IN_W``       16           Width of ``i_x`` and ``i_y``, signed
``OUT_W``      IN_W + 2     Width of ``o_x`` and ``o_y``, signed
``OUT_FRAC``   0            Fraction bits of the outputs, 0 to ``GUARD``
``PHASE_W``    16           Phase width, 3 to 27
``STEPS``      16           Micro-rotations, 1 to 32
``GUARD``      4            Guard bits below the input LSB
``GAIN_COMP``  0            1 multiplies the result by 1/K
============== ============ ===============================================

The following table lists the ports.

=========== ======= ======================================================
Port        Width   Meaning
=========== ======= ======================================================
``i_valid`` 1       Input present
``i_x``     IN_W    Real part
``i_y``     IN_W    Imaginary part
``i_phase`` PHASE_W Rotation: angle to rotate by. Vectoring: added to the result
``o_valid`` 1       Result present, ``LATENCY`` clocks after ``i_valid``
``o_x``     OUT_W   Rotation: real part. Vectoring: magnitude
``o_y``     OUT_W   Rotation: imaginary part. Vectoring: residual, near zero
``o_phase`` PHASE_W Vectoring: angle of the input plus ``i_phase``. Rotation: residual, near zero
=========== ======= ======================================================

``LATENCY`` is ``STEPS + 2 + GAIN_COMP``. Only ``o_valid`` is reset, and an
input taken before a reset gives no result.

The computation below is exact integer arithmetic. ``>>`` is an arithmetic
right shift, which rounds toward minus infinity, and nothing is rounded
except where stated. The data width is ``D = IN_W + 2 + GUARD`` bits,
signed, and the angle width is ``Z = PHASE_W + 4`` bits. The following table
lists the constants.

=============== ================================================================
Constant        Value
=============== ================================================================
``A32[i]``      floor(atan(2^-i) / (2 pi) * 2^32 + 1/2), for i = 0 to 31
``A[i]``        floor(A32[i] / 2^(32 - Z) + 1/2)
``K``           product of sqrt(1 + 2^-2i) for i = 0 to STEPS - 1
``KINV``        floor(2^16 / K + 1/2)
=============== ================================================================

No value of ``A32`` or ``KINV`` lies within 0.01 of a rounding boundary, so
double-precision arithmetic reproduces them. The tables are generated by
``scripts/gen_cordic_pkg.py`` into ``orm_cordic_pkg``, which holds ``A32``
and ``KINV`` for 0 to 32 steps.

Stage 1 scales both inputs to ``X = x * 2^GUARD`` and ``Y = y * 2^GUARD`` and
turns them by whole quarter turns.

* Vectoring: if ``x >= 0`` then ``(x0, y0, q) = (X, Y, 0)``. Otherwise, if
  ``y >= 0`` then ``(x0, y0, q) = (Y, -X, 1)``, else ``(x0, y0, q) = (-Y, X,
  3)``. The angle starts at ``z0 = (i_phase * 16 + q * 2^(Z-2)) mod 2^Z``.
* Rotation: ``q = floor((i_phase + 2^(PHASE_W-3)) / 2^(PHASE_W-2)) mod 4``,
  the nearest quarter turn. ``(x0, y0)`` is ``(X, Y)``, ``(-Y, X)``, ``(-X,
  -Y)`` or ``(Y, -X)`` for ``q`` = 0 to 3. The residual ``i_phase - q *
  2^(PHASE_W-2)``, taken modulo ``2^PHASE_W`` and read as signed, lies in
  [-2^(PHASE_W-3), 2^(PHASE_W-3)), and ``z0`` is that residual times 16.

Stages 2 to ``STEPS + 1`` perform step ``i`` = 0 to ``STEPS - 1``. The step
turns clockwise when ``y_i >= 0`` in vectoring, or when ``z_i < 0`` in
rotation, and counterclockwise otherwise.

* Clockwise: ``x' = x + (y >> i)``, ``y' = y - (x >> i)``, ``z' = z + A[i]``.
* Counterclockwise: ``x' = x - (y >> i)``, ``y' = y + (x >> i)``, ``z' = z -
  A[i]``.

In vectoring ``z`` is taken modulo ``2^Z``. In rotation it stays within
[-2^(Z-1), 2^(Z-1)) and is signed. ``x`` and ``y`` stay within ``D`` bits for
every input.

With ``GAIN_COMP`` set, one more stage forms the exact products ``u =
x_STEPS * KINV`` and ``v = y_STEPS * KINV`` and the shift is ``s = GUARD +
16 - OUT_FRAC``. Otherwise ``u = x_STEPS``, ``v = y_STEPS`` and ``s = GUARD -
OUT_FRAC``. The last stage rounds and saturates once:

* ``o_x`` is ``floor(u / 2^s + 1/2)`` saturated to ``OUT_W`` bits signed, and
  ``o_y`` likewise from ``v``;
* ``o_phase`` is ``floor(z / 16 + 1/2) mod 2^PHASE_W``, with ``z`` read
  modulo ``2^Z``.

Without ``GAIN_COMP`` the outputs carry the gain ``K``, about 1.6468 for 10
or more steps, and ``OUT_W = IN_W + 2`` holds every result. With
``GAIN_COMP`` and no fraction bits, ``IN_W + 1`` bits hold every result. For
a zero input, vectoring returns a magnitude of zero and an angle of no
meaning.

Reciprocal
----------

``orm_recip`` computes ``1/d`` of an unsigned integer ``d`` as a mantissa
and an exponent, one input a clock, from a seed table and Newton steps. No
divider is built. The following table lists the parameters.

================ ======== ===================================================
Parameter        Default  Meaning
================ ======== ===================================================
``IN_W``         32       Input width, 2 or more
``MANT_W``       16       Mantissa width, 2 or more
``TABLE_BITS``   8        Seed index bits, 1 to min(MANT_W - 1, 12)
``STEPS``        1        Newton steps, 1 or more
================ ======== ===================================================

The following table lists the ports.

=========== ============== ============================================
Port        Width          Meaning
=========== ============== ============================================
``i_valid`` 1              Input present
``i_value`` IN_W           ``d``, unsigned
``o_valid`` 1              Result present, ``LATENCY`` clocks after ``i_valid``
``o_mant``  MANT_W         Mantissa ``r``, unsigned with ``MANT_W - 1`` fraction bits
``o_exp``   clog2(IN_W)    Exponent ``e``
``o_zero``  1              ``d`` was zero
=========== ============== ============================================

The result stands for ``1/d = o_mant * 2^-(MANT_W - 1 + o_exp)``, with
``o_mant`` between 0.5 and 1.0. For ``d = 0``, ``o_zero`` is high and
``o_mant`` and ``o_exp`` are zero. ``LATENCY`` is ``2 + 3 * STEPS``. Only
``o_valid`` is reset, and an input taken before a reset gives no result.

The computation uses ``F = MANT_W - 1`` output fraction bits, ``W = MANT_W +
2`` working fraction bits and ``S = TABLE_BITS + 3`` seed fraction bits.
Each quantity below is an unsigned integer with the fraction bits stated.

1. Normalization. ``e`` is the position of the leading one of ``d``, and
   ``n = d * 2^(IN_W - 1 - e)`` has its top bit set. The working mantissa
   ``m``, with ``W`` fraction bits and a value in [1, 2), is ``floor(n /
   2^(IN_W - 1 - W))`` when ``IN_W - 1 >= W`` and ``n * 2^(W - IN_W + 1)``
   otherwise.
2. Seed. The index ``k`` is the ``TABLE_BITS`` bits of ``m`` below its
   leading one, and ``r0 = R[k]`` with ``S`` fraction bits, where ``R[k] =
   floor(2^(2 * TABLE_BITS + 4) / (2^(TABLE_BITS + 1) + 2k + 1) + 1/2)`` is
   the reciprocal of the interval's midpoint.
3. Newton step ``j`` = 1 to ``STEPS``, from ``r`` with ``f`` fraction bits
   (``f = S`` for the first step and ``W`` after it):

   * ``p = m * r``, exact, with ``W + f`` fraction bits. ``p`` is below 2.
   * ``t = (2^(W+1) - 1) - floor(p / 2^f)``, with ``W`` fraction bits. This is
     the bitwise complement of the top ``W + 1`` bits of ``p``, about ``2 -
     p``.
   * ``q = r * t``, exact, with ``f + W`` fraction bits.
   * Before the last step, ``r = floor(q / 2^f + 1/2)`` with ``W`` fraction
     bits. After the last step, ``o_mant = min(floor(q / 2^(f + 3) + 1/2),
     2^MANT_W - 1)``.

4. ``o_exp = e``.

Stage 1 normalizes, stage 2 reads the seed, and each Newton step takes
three stages: ``t``, then ``q``, then the rounding.

Accuracy
--------

The accuracy below was measured by the test generator against
double-precision arithmetic, over the test vectors of each configuration.
The reciprocal's default configuration was also run over every one of the
``2^18`` working mantissas, with a worst error of 0.746 LSB. The following
table lists the CORDIC results, with the phase error counted only for
inputs of at least a quarter of full scale.

============================================ ============ ============
Configuration                                Output (LSB) Phase (LSB)
============================================ ============ ============
Vectoring, 16 bits, 16 steps                 0.98         0.92
Rotation, 16 bits, 16 steps, gain removed    2.09
Rotation, 8 bits, 10 steps, 2 fraction bits  3.92
Vectoring, 8 bits, 12 steps, gain removed    0.72         32.66
============================================ ============ ============

The rotation with two fraction bits is within one LSB of its input.

The following table lists the reciprocal results in LSBs of ``o_mant``.

==================================================== ===========
Configuration                                        Worst (LSB)
==================================================== ===========
32-bit input, 16-bit mantissa, 8 index bits, 1 step  0.712
12-bit input, 12-bit mantissa, 5 index bits, 2 steps 0.607
10-bit input, 16-bit mantissa, 8 index bits, 1 step  0.712
24-bit input, 20-bit mantissa, 6 index bits, 2 steps 0.558
==================================================== ===========

Verification
------------

Each block has a directed testbench in ``dv/tb_common`` that runs every
configuration listed for it, with random choices drawn from fixed seeds by
the bench's own generator, so both simulators see the same stimulus. Each
bench stops at a cycle watchdog, checks that its corner cases were reached,
and runs in the simulator with assertions on and in Verilator from a random
start state. The CORDIC and reciprocal expected values come from
``dv/model/ormoc/common_ref.py``, written from this section, through
``dv/tb_common/gen_common.py``. The following table lists the tests.

===================== ==================================== ==================================================
Test                  Configurations                       Checks
===================== ==================================== ==================================================
``common_reset_pipe`` 1, 2 and 4 stages                    Every copy equals the input of exactly STAGES
                                                           clocks before, for pulses and long runs
``common_fifo``       Depth 1, 4 and 5                     Data and order against a queue, count and flags,
                                                           full and empty stalls, reset with words held, a
                                                           word offered on the first clock after reset
``common_pp_queue``   96 x 12, 5 x 8, 1 x 3                Contents and order of every block on both ports,
                                                           random stalls on both sides, writer stalled by a
                                                           full queue, a completion on the clock of a release,
                                                           four words refused while full (with that assertion
                                                           off), reset in mid-block
``common_ram``        sp 48x192, 200x40, 256x20, 64x250,   Every read against an array model, reads on the
                      32x64; 1r1w 120x384, 48x384, 40x704, clock of the write and on the clock after it,
                      480x96, 96x64, 32x140, 16x48         writes during reset ignored, macro chosen
``common_cordic``     The four configurations above        Every result bit for bit and its latency, a reset
                                                           with results in flight, an input on the first
                                                           clock after reset
``common_recip``      The four configurations above        Every result bit for bit and its latency, a reset
                                                           with results in flight, every input of the 10 and
                                                           12-bit configurations
===================== ==================================== ==================================================

No formal proof of the queue's ordering has been run for this block alone.
