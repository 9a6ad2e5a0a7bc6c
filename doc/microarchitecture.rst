Microarchitecture
=================

Rotuma-OFA runs a job as a list of passes. In each pass the sequencer programs
the DMA channels, broadcasts the pass configuration to the datapath and waits
until every write response of the pass has returned. Units stream pixels in
raster order, and every stream carries end-of-row and end-of-frame flags.

Streams
-------

Every stream between units uses the same handshake. The producer drives
``valid``, ``data``, ``eol`` and ``eof``, and a transfer happens on a clock edge
where ``valid`` and ``ready`` are both high. Once ``valid`` is asserted, it and
the other producer signals stay stable until the transfer. ``eol`` marks the
last item of a row and ``eof`` the last item of the frame (``eof`` implies
``eol``). A beat stream carries 256-bit words, packed from the lowest lane
upwards, and a row always starts on a new beat. The last beat of a row has its
unused lanes zero.

Pass configuration
------------------

``pcfg`` (layout in ``rtm_defs.vh``) is driven by ``rtm_seq`` and is stable from
the ``pass_start`` pulse until the next one. Units latch what they need at
``pass_start`` and count rows and columns against ``width`` and ``height``.
A unit can assume that the last item of the previous pass has left its
outputs before ``pass_start``, that ``pcfg`` takes its new value in the cycle
of the pulse, and that no input of the new pass arrives before the cycle
after it.
``clear`` returns every unit to idle and empties its FIFOs. It is pulsed after
an abort or an error once the DMA has drained, and at the start of every job.
A change of context at a pass boundary needs no clear, because every unit is
idle between passes and takes its whole configuration from ``pcfg`` at the
next ``pass_start``.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - kind
     - pass kind (``RTM_PASS_*``)
   * - level
     - level of the pass, 0 for PYR
   * - width, height
     - size of that level (level 0 in PYR)
   * - nlevels
     - levels of the job (PYR builds levels 1 to nlevels)
   * - tri
     - three-frame mode
   * - coarsest
     - the level is the coarsest of the job, so U is zero and RD3 is idle
   * - output
     - the level is level 1, so the pass writes the output planes
   * - du_zero
     - the solver starts from du = 0 without reading RD4
   * - g_read
     - RD5 supplies G in a PROP pass (level 1 only), otherwise G is zero
   * - k0, k1, k2, p0, p1, d1, alpha2, gain
     - job coefficients
   * - striped
     - the pass is one stripe of a striped SOLVE pass
   * - sx0
     - first column of the stripe's read window in the level
   * - sw
     - core columns of the stripe, the columns that are written
   * - core_lo, core_hi
     - first and last core column, counted from ``sx0``

In a striped SOLVE pass ``width`` is the read width of the stripe, and every
stripe is a pass of its own on this bus, with its own ``pass_start``. The chain
treats the stripe as an image of ``width`` columns, so it replicates the
outer column at a halo edge as it does at an image edge. The error this makes
moves inwards by one column an iteration and stays inside the halo, which is
``STAGES`` columns wide, so the core columns are exact. ``rtm_iter`` emits the
core columns only, and its change sum covers them alone, so ``rtm_prop`` and
``rtm_post`` count ``sw`` columns a row. The stripe fields are zero in every
other pass.

Routing by pass
---------------

.. list-table::
   :header-rows: 1

   * - Pass
     - Reads
     - Units
     - Writes
   * - PYR
     - RD0 level 0 of the new frame
     - pyr, post forwards levels
     - WR0 to WR3: levels 1 to nlevels of the new pyramid
   * - SOLVE0
     - RD0 unwarped frame, RD1 warped frame, RD2 second warped frame (tri),
       RD3 F(l+1) (unless coarsest)
     - warp (upsampler and sampler), grad, iter (du_zero), prop passes du
     - WR0 G(l), WR1 du(l)
   * - SOLVE
     - RD4 du(l), RD5 G(l)
     - iter, prop passes du
     - WR1 du(l)
   * - FINAL
     - RD4 du(l), RD5 G(l), RD3 F(l+1) (unless coarsest)
     - iter, warp upsampler, prop adds, post
     - level > 1: WR1 F(l) over du(l). Level 1: WR2 output flow, WR3
       confidence (post option)
   * - PROP
     - RD4 du(l), RD5 G(1) at level 1 only, RD3 F(l+1) (unless coarsest)
     - iter bypass, warp upsampler, prop adds, post
     - as FINAL
   * - ZERO
     - RD3 F(l+1) (unless coarsest)
     - warp upsampler, prop with du = 0, post
     - as FINAL, confidence 0

In two-frame mode RD0 reads the previous pyramid and RD1 the new one. In
three-frame mode RD0 reads the middle frame (previous pyramid), RD1 the new
frame (warped at x + U) and RD2 the frame before the middle one (second
previous pyramid, warped at x - U).

``route_rd0_pyr`` steers RD0 to the pyramid in PYR and to the warp otherwise.
``route_g_mem`` selects G from RD5 instead of grad in every pass but SOLVE0.

A GRAD pass (striped levels only) runs the units as SOLVE0 does, at the full
level width, except that ``rtm_iter`` passes G through with du = 0 without
touching the chain, and ``rtm_post`` writes G alone on WR0.

The line caches of ``rtm_warp`` load two pixels a clock, and the first pixel
of a pass that warps issues once rows 0 to ``min(H - 1, 33)`` are loaded. Its
output therefore starts about ``min(H, 34) * ceil(W / 2)`` cycles after the
first beat of RD1, and then runs at one pixel a clock. The nominal lengths of
GRAD and SOLVE0 in the interface chapter (section Deadline) count this wait.

Unit behaviour by pass kind
---------------------------

rtm_pyr
  Active in PYR only. Four level-0 pixels a clock in, levels 1 to nlevels out
  as beat streams, level l on ``m_lvl[l-1]``.

rtm_warp
  SOLVE0: consumes RD0 (16 pixels a beat), RD1, RD2 (tri) and RD3 (unless
  coarsest), emits one luma tuple a clock on ``m_luma``. FINAL, PROP, ZERO:
  consumes RD3 (unless coarsest) and emits U a clock on ``m_up``. Other kinds:
  idle. ``clamped`` counts the clamped samples of the current pass.

rtm_grad
  SOLVE0 only: one gradient record a clock from the luma tuples.

rtm_iter
  SOLVE0: du from zero, G from ``s_grad``, iterate. SOLVE and FINAL: du from
  ``s_du``, G from ``s_grad``, iterate. PROP: bypass, du from ``s_du``, G from
  ``s_grad`` when g_read, otherwise G is zero. GRAD: bypass, du = 0, G from
  ``s_grad``. Output ``m_rec`` carries du and G. Every ``pass_start`` clears
  ``acc_sum``, which then sums the change of the pass, and ``acc_valid`` is
  high once it is final. PROP and GRAD leave ``acc_valid`` low. ZERO and PYR:
  idle.

rtm_prop
  SOLVE0, SOLVE: forwards du and G, F = du. FINAL, PROP: F = sat(U + rnd(du,
  5)) with U from ``s_up``. ZERO: consumes ``s_up`` alone, F = U, du = 0, G = 0.

rtm_post
  PYR: forwards ``s_lvl`` to the write channels. SOLVE0: WR0 gets G, WR1 gets
  du. SOLVE: WR1 gets du. FINAL, PROP, ZERO: level > 1, WR1 gets F. Level 1, WR2
  gets the median of F (F itself without the post option) and WR3 the
  confidence (zero in ZERO, not written without the post option).

Pyramid levels
--------------

Each level of ``rtm_pyr`` filters a row horizontally as it arrives and keeps
the even columns. The vertical filter then needs the four filtered rows above
the current one in every column. The level holds them in one RAM word per
column, with the oldest of the four rows in the lowest bits. A level-1 word
holds a pair of columns, because level 1 takes four level-0 pixels a clock.
Every level takes one transfer a clock.

Each transfer of a filtered row reads the word of its column, and in the next
cycle the word is written back shifted by one row, with the new row in the
highest bits. The five taps of the vertical filter are the four rows of the
word and the new row. Row 0 of a frame is written into all four rows, which
replicates the top border. After the last row a flush row reads every word
without writing and repeats the newest row of the word for the bottom border,
once for an even height and twice for an odd one.

A read in the same cycle as the write-back of the same word returns the old
word. This happens when a level is one transfer wide, and the level then takes
the new word from the taps of the transfer ahead instead of the RAM.

.. list-table::
   :header-rows: 1

   * - Level
     - Word
     - Words, default build (``LINE_W`` = 960)
     - Words, layout build (``LINE_W`` = 240)
   * - 1
     - 128 bits, two columns
     - 480
     - 120
   * - 2
     - 64 bits
     - 480
     - 120
   * - 3
     - 64 bits
     - 240
     - 60
   * - 4
     - 64 bits
     - 120
     - 30

The buffers go through ``rtm_ram_1r1w``. In the default build every one of
them is over 4,096 bits and maps to ``fakeregfile_128x64`` macros (8, 4, 2 and
1 for levels 1 to 4, 15 in all). In the layout build levels 1 and 2 map to 2
and 1 macros, and levels 3 and 4 stay as flops with one read multiplexer each.
``make synth SYNTH_TOP=rtm_pyr`` reports these 15 and 3 macros.

The kernel coefficients are recoded at the start of the pass into five radix-4
digits each, and every level keeps the digits in its own registers. A
multiplier adds the data, twice the data or nothing for each digit, negated
where the digit is negative, so the coefficients of the pass configuration
feed no arithmetic directly. The three low digits and the two high digits are
summed into separate parts, which are registered and added in the next stage
with the other products. Each part wraps at the accumulator width and only
their sum is the product. The filter keeps its number of stages, so the pass
lengths do not change.

Warp output
-----------

``rtm_warp`` joins each luma tuple in an output FIFO of 32 entries, whose
read side is a multiplexer over the entries. The tuple then passes through an
output register with a skid entry before it leaves on ``m_luma``, so the
valid and the tuple that ``rtm_grad`` sees come straight from flops. The
ready of ``rtm_grad`` reaches only this stage, and the FIFO sees its
registered ready, which is low only while the skid entry is full. A gradient
unit that keeps ready high gets one tuple a clock. The stage adds one cycle
of latency to the luma stream, which is part of the pipeline fill of the pass
like the stages of the gradient pipeline. ``clear`` and ``pass_start`` empty
it with the FIFO. The issue credit counts only the FIFO and the samples in
flight, because the stage takes a tuple only when it has room.

Gradient pipeline
-----------------

``rtm_grad`` is one pipeline under a single enable. Every stage advances
unless the last stage of the reciprocal holds a record that the two-entry
output FIFO cannot take, so the unit keeps one record a clock under
backpressure whatever its depth. The vertical filter emits row y - 1 while
row y enters, and a flush row after the last row. The horizontal filter emits
a column once its right neighbour has arrived, and the last column of a row
in the slot of the next row's first column.

.. list-table::
   :header-rows: 1

   * - Part
     - Stages
     - Steps
   * - temporal filter
     - 6
     - frame sums and differences, product (3), tap sum, mode select
   * - vertical filter
     - 8
     - line buffer read, column, operands, product (3), tap sum, rounding
   * - horizontal filter
     - 7
     - window, operands, product (3), tap sum, rounding
   * - reciprocal
     - 20
     - see below

Each coefficient product goes through ``rtm_grad_mul``, which registers its
own copy of the coefficient one stage ahead of the operand. The copies of
p0, p1 and d1 carry a keep attribute, because synthesis would otherwise merge
them into one register that drives all 13 filter multipliers. The multiplier
splits the operand into two unsigned 4-bit parts, a third unsigned part and
the signed top bits, registers the four partial products, adds them in pairs
in the next stage and the two pair sums in the third.

.. list-table::
   :header-rows: 1

   * - Reciprocal stage
     - Step
   * - 1
     - three partial products of Ix*Ix and of Iy*Iy
   * - 2
     - sum of the matching parts of the two squares
   * - 3
     - the low and middle parts added, and the high part plus ``alpha2 << 10``
   * - 4
     - D
   * - 5
     - k
   * - 6
     - x
   * - 7
     - y0 from the seed table
   * - 8 to 10
     - x*y0
   * - 11
     - e
   * - 12 to 14
     - y0*e
   * - 15
     - m0
   * - 16
     - m0 - 1 and m0 + 1
   * - 17 to 19
     - x*(2*m0 + 1) and x*(2*m0 - 1)
   * - 20
     - correction to M12, and R packed

The stages change none of the arithmetic of the datapath specification, and
the records are the same as with fewer stages, only later. The extra cycles
are part of the pipeline fill of a pass, and the nominal pass lengths of the
interface specification do not change.

Solver chains
-------------

``rtm_iter`` holds one or two ``rtm_iter_chain`` instances, set by the build
parameter ``CHAINS``. A chain is the whole one-chain solver of earlier builds:
a four-entry input FIFO, the lead registers, the gradient delay buffer,
``STAGES`` stages, the tail counters that keep the core columns, the enable
logic, an output FIFO and the change accumulator of its core. Each chain
registers its own enable from its own FIFO counts, so no path runs from one
chain's state to the other's enable. The layout build can place the chain as a
hard block. With ``RTM_ITER_CHAIN_BLOCK`` defined, ``rtm_iter`` instantiates it
without parameters, and you then lay out one block that serves as both chains
(its default output FIFO holds a whole core row).

.. list-table::
   :header-rows: 1

   * - Port of rtm_iter_chain
     - Direction
     - Meaning
   * - ``restart``
     - in
     - clear the counters, the enable, the stages and the sum
   * - ``start``, ``cfg_width``, ``cfg_height``, ``cfg_core_lo``, ``cfg_core_hi``
     - in
     - start a frame of ``cfg_width`` columns, core columns in the chain's own
       column numbers
   * - ``s_valid``, ``s_ready``, ``s_data[95:0]``
     - in
     - one pixel a transfer, G in bits 95:32 and du in bits 31:0
   * - ``m_valid``, ``m_ready``, ``m_data[95:0]``, ``m_eol``, ``m_eof``
     - out
     - core records, ``m_eol`` on the last core column of a row
   * - ``acc_sum[47:0]``, ``acc_valid``
     - out
     - change sum of the chain's core columns
   * - ``busy``
     - out
     - high from ``start`` until the last record has left the stages

In a one-chain build the chain starts with ``pass_start`` on the whole pass
width, the input FIFO takes one pixel a transfer, and PROP and GRAD records
pass through a four-entry bypass FIFO. Records leave one clock earlier in a
bypass pass than in earlier builds and otherwise at the same clocks.

In a two-chain build ``rtm_iter`` derives the column ranges of decision D2 in
three register stages after ``pass_start`` and starts the chains in the fourth
clock. Chain 0 is fed columns [0, e0) and chain 1 columns [b1, W), with
e0 = min(W, cut + S) and b1 = max(0, cut - S). A pass that is not split uses
chain 0 alone with e0 = W.

Divider
~~~~~~~

The divider takes one transfer of one or two pixels a clock from ``s_du`` and
``s_grad`` and counts its columns, so that a pair ends exactly on the row end.
It writes every pixel into the pair FIFO of each chain whose range holds the
column, so a pixel in [b1, e0) goes into both. The pair FIFO of a chain takes
two pixels a clock in two banks of one-pixel FIFOs, consecutive pixels
alternating between the banks, and hands them to the chain one a clock.
Because chain 0 takes a prefix of each row and chain 1 a suffix, only chain 1
can take the second pixel of a transfer alone.

The divider takes a transfer only when every FIFO that may receive a pixel of
it has room for all of them. It asks for room for two pixels wherever the
second column is in range, whether or not the transfer holds two, so that
``s_du_ready`` and ``s_grad_ready`` never depend on the two flags. In PROP and
GRAD the pixels go into chain 0's pair FIFO, whose output then feeds the
output slice of ``m_rec`` at one record a clock.

Joiner and lanes
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Pass
     - ``m_rec``
     - ``m_rec1``
   * - not split, iterating
     - chain 0
     - idle
   * - split SOLVE
     - chain 0's core records, flags of chain 0's core
     - chain 1's core du, flags of chain 1's core
   * - split SOLVE0 and FINAL
     - joiner: chain 0's core of a row, then chain 1's
     - idle
   * - PROP, GRAD
     - bypass, flags counted over the pass width
     - idle

The joiner starts each row on chain 0 and switches to chain 1 after the
record that carries chain 0's ``m_eol``. It switches back after chain 1's
``m_eol``, and ``m_rec_eol`` and ``m_rec_eof`` are those of chain 1, so the
records leave in raster order with the flags of one chain. The change sum of
a split pass is the sum of both chains' sums, added in two clocks (low word,
then high word and carry) after both chains have raised ``acc_valid``, which
gives exactly the one-chain sum because every core column belongs to one
chain.

In a two-chain build ``m_rec`` and ``m_rec1`` leave through output slices,
two-entry FIFOs (``rtm_fifo`` of depth 2) that hold ``valid``, ``data``,
``eol`` and ``eof`` in flops. The joiner and chain 1's lane see the room of
their slice, which depends on its count register only, so no chain
``m_ready`` follows ``m_rec_ready`` or ``m_rec1_ready``, and every record
output of the unit comes from a flop. A slice takes a record in every clock while its
consumer keeps ``ready`` high, so the output rate is unchanged, and every
record leaves one clock after the joiner offers it. A clear or a pass start
empties both slices in the same clock as the rest of the pass state. The
one-chain build has no slices.

The slices add one clock to the path of every record of a two-chain build.
They add nothing to the start of a chain, and a chain pops its output FIFO
at the same clocks as before while the consumer keeps ``ready`` high, so
``acc_valid`` rises at the same clock after ``pass_start``. A stalled
consumer fills the two slice entries first, which can only let a chain run
ahead. The last record of a pass reaches ``rtm_prop`` one clock later, so a
pass can take one clock more from launch to its last write response.

Chain control
~~~~~~~~~~~~~

In a two-chain build the layout places both chains as hard blocks, and a
chain pin is budgeted a quarter period outside the block like a port of
``rtm_iter``. No port of ``rtm_iter`` therefore reaches a chain pin through
the logic of ``rtm_iter``. The chains take their reset, clear and restart
from flops of ``rtm_iter``:

.. list-table::
   :header-rows: 1

   * - Register
     - Copy of
     - Drives the pins of both chains
   * - ``chain_rst_n_reg``
     - ``rst_n``
     - ``rst_n``
   * - ``chain_clear_reg``
     - ``clear``
     - ``clear``
   * - ``chain_restart_reg``
     - ``clear | pass_start``
     - ``restart``

A chain thus acts on a reset, a clear or a pass start one clock after the
rest of ``rtm_iter``. In that clock, the hold clock, its outputs still show
the state from before (``m_valid``, ``acc_valid`` and ``busy`` of the
previous pass, or the power-up contents before the first reset).
``rtm_iter`` treats the hold clock as follows:

* The joiner takes no record from a chain and lowers both chain ``m_ready``
  pins, so that no record of a cleared pass reaches ``m_rec`` or ``m_rec1``.
* The change sum ignores both chains' ``acc_valid``, so that ``acc_valid``
  does not pulse in the clocks after a pass start.
* No pixel is written into a chain, because its pair FIFO is empty then. A
  reset or clear empties it with the rest of the unit, a pass start finds it
  empty, and the divider takes nothing before the chains start.
* No mode waits on a chain's ``busy``, because ``rtm_iter`` is idle or in
  its set-up clocks then.

The chains start in the fourth clock after ``pass_start``, three clocks after
the restart that they see for the same pass, so a start never meets the
restart of its own pass. The one-chain build gives its chain the ports
themselves, and the chain starts with its restart in the clock of
``pass_start`` as before.

FIFO depths
~~~~~~~~~~~

A chain pops one pixel on every enable of a frame, and it emits the record of
pixel k of its range after it has popped pixel k + D_c, where
D_c = S (W_c + 1 + L) + A. W_c is the width of the chain's range (W_0 = e0,
W_1 = W - b1), L = 20 is the latency of a stage in enables and A = 13 the lead
of du behind its gradient record.
The output therefore runs S rows plus q_c rows and delta_c columns behind the
input, where q_c and delta_c are the quotient and remainder of
S (1 + L) + A - 1 by W_c. Since cut is W/2 rounded up to a multiple of 8,
W_0 >= W_1, and their difference is at most 15 columns.

Only a fused pass can deadlock, because the two lanes of a split SOLVE pass
drain independently. Chain 0's output FIFO holds Q_0 = floor8(CHAIN_W - S) + 4
records, at least a whole core row C_0 plus 4, and chain 1's holds Q_1 = 4.
F_0 and F_1 are the depths of the pair FIFOs. Two waits must not stop the
divider.

The joiner waits for the last core record of row y of chain 1 while chain 0
stops on a full output FIFO. Chain 0 can then run through row y + 1 and the
non-core columns at the start of row y + 2. Chain 1 needs its pixel in row
y + 1 + S + q_1 at column delta_1 of its range, and the divider must first
write every earlier pixel of chain 0. No deadlock occurs when F_0 >= N_0 for
every width, with

  N_0 = q_1 (W_0 - W_1) + min(W_0, b1 + delta_1 + 1) - delta_1 - 1 - W_0 - 4.

Every record that chain 0's output FIFO lacks of a whole core row adds one to
N_0, and the halo columns behind the row add S more, so a small output FIFO
would need an input FIFO of about a core row instead.

The joiner waits for the last core record of row y + 1 of chain 0 while chain 1
stops on a full output FIFO, having given the joiner row y. Chain 1 can take
its cut - b1 halo columns of row y + 1 and Q_1 core records. Chain 0 needs its
pixel in row y + 1 + S + k at level column c, where k and c are the quotient
and remainder of cut - 1 + S (1 + L) + A by W_0, and the divider must first
write every earlier pixel of chain 1. No deadlock occurs when F_1 >= N_1 for
every width, with

  N_1 = k W_1 + max(0, c + 1 - b1) - (cut - b1) - 4 - S (1 + L) - A.

N_1 is largest at the widest level, where chain 1 must hold most of the
columns of a row that chain 0 takes alone. A striped core only lowers both
figures. ``rtm_iter`` computes N_0 and N_1 at elaboration for every width
from 9 to ``PAIR_W`` and sizes the FIFOs as follows.

.. list-table::
   :header-rows: 1

   * - FIFO
     - Depth
     - Default build (S = 32, CHAIN_W = 512)
     - Layout size (S = 8, CHAIN_W = 128)
   * - chain 0 pair FIFO
     - larger of 2 ceil(CHAIN_W / 4) and N_0 + 16, even
     - 256 (N_0 = 82 at W = 81)
     - 164 (N_0 = 147 at W = 17)
   * - chain 1 pair FIFO
     - larger of 2 ceil(CHAIN_W / 4) and N_1 + 16, even
     - 320 (N_1 = 303 at W = 960)
     - 80 (N_1 = 63 at W = 240)
   * - chain 0 output
     - floor8(CHAIN_W - S) + 4
     - 484
     - 124
   * - chain 1 output, chain input
     - 4
     - 4
     - 4

The half-line depth is what a split SOLVE pass needs to run at
W / max(e0, W - b1) pixels a clock. While the divider passes the columns
of one chain only, the other chain lives on its FIFO, so each FIFO must hold
about the columns the other chain takes alone, W/2 - S or fewer. Every FIFO
over 4,096 bits (a pair FIFO deeper than 84 pixels, and chain 0's output FIFO)
sits behind ``rtm_ram_1r1w`` through the RAM form of ``rtm_fifo``.

The bound checker ``rtm_iter_sva`` checks the two flags, the split fields of
``pcfg``, the pixel count each chain receives per row, the room of every FIFO
write and the joiner's row order. It also checks the chain pins and the hold
clock of section Chain control, that a start follows its restart by three
clocks, that ``acc_valid`` rises only after a start and holds until the next
pass start, and that no record leaves between a clear and the next pass
start. ``make test-iter-pair`` measures the steady
rates. In its s8w60 build a split SOLVE pass 96 columns wide takes
1.714 pixels a clock (96 / 56), one 89 columns wide 1.589 (89 / 56), and a
fused FINAL pass 1.000.

Sequencer
---------

``rtm_seq_job`` runs the job state machine. It captures the descriptor fields
that steer the sequence (flags, levels, caps and budget), chooses the next
pass and keeps the fields of the completion record. The other sequencer
modules each serve one step of the job:

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``rtm_seq_layout``
     - level sizes, strides, buffer offsets and nominal pass lengths
   * - ``rtm_seq_check``
     - descriptor checks
   * - ``rtm_seq_record``
     - pyramid record of the previous jobs
   * - ``rtm_seq_stripe``
     - stripe windows of a striped SOLVE pass and the sum of their change
   * - ``rtm_seq_timer``, ``rtm_seq_deadline``
     - measured pass lengths and the deadline check
   * - ``rtm_seq_pass``
     - channel commands of a pass
   * - ``rtm_seq_saved``
     - saved flags of the image planes and the plan of each SPILL and RESTORE
   * - ``rtm_seq_ctrl``
     - ``pcfg``, ``pass_start``, the datapath clear and the DMA control pulses
   * - ``rtm_seq_report``
     - completion record, job cycle counter and sticky error

Two contexts
------------

``rtm_csr`` holds a register page, a descriptor queue and a completion queue
for each context, and ``rtm_seq`` holds a job state for each context and the
scheduler that chooses between them. The datapath units see one pass at a
time and know nothing of contexts. ``rtm_dma`` takes the context of the
running pass for the top bit of its AXI IDs and has a copy path for SPILL and
RESTORE. The ports between the units carry one lane for each context, context
c in lane c.

.. list-table::
   :header-rows: 1

   * - Port of ``rtm_csr``
     - Width
     - Meaning
   * - ``m_desc_valid``, ``m_desc_ready``
     - 2
     - descriptor offered and taken, per context
   * - ``m_desc_data``
     - 2 x 583
     - head descriptor of each queue
   * - ``m_desc_count``
     - 2 x 4
     - descriptor queue occupancy
   * - ``s_cmpl_valid``, ``s_cmpl_ready``, ``s_cmpl_data``
     - 2, 2, 2 x 288
     - completion records, per context
   * - ``abort_cmd``, ``err_clear_cmd``
     - 2
     - registered command pulses. ``GCMD.ABORT`` pulses both bits of
       ``abort_cmd`` in the same cycle
   * - ``sched_mode``
     - 2
     - value of ``SCHED.MODE``
   * - ``seq_busy``, ``seq_halted``, ``seq_aborting``, ``seq_preempted``,
       ``seq_saved``, ``seq_drained``
     - 2 each
     - per-context status from the sequencer
   * - ``seq_gdrained``, ``seq_running``, ``seq_run_ctx``, ``seq_mode``
     - 1, 1, 1, 2
     - global status from the sequencer
   * - ``err_valid``, ``err_code``, ``err_channel``, ``err_resp``,
       ``err_addr``
     - 2, 2 x 8, 2 x 4, 2 x 2, 2 x 32
     - error capture, per context
   * - ``stray_pulse``
     - 2
     - a stray response, by bit 4 of its ID
   * - ``irq``
     - 2
     - registered interrupt of each page

``rtm_seq`` has the mirror of these ports, and ``dma_copy`` and ``run_ctx``
towards ``rtm_dma``, whose inputs are ``copy`` and ``id_context``. The
drained bits are computed in the sequencer, and ``rtm_csr`` takes them as
``seq_drained`` and ``seq_gdrained``. ``rtm_top`` names the wires between the
two units ``desc_valid``, ``desc_ready``, ``desc_data``, ``cmpl_valid``,
``cmpl_ready`` and ``cmpl_data``, with a lane for each context, because the
testbench observes them by name.

Register pages
~~~~~~~~~~~~~~

``rtm_csr`` decodes the page from bit 9 of the address for the registers of
a context, and decodes the identification, build and global registers on
bits 8:0 alone, so that both pages reach them. Each page has its own copy of
the descriptor, job configuration, command, status, sticky, interrupt and
error registers and of both queues, and page 1 behaves for context 1 as page
0 does for context 0. A queue offers its head descriptor only while its
completion queue has room, so ``m_desc_valid[c]`` already holds that part of
the ready rule.
``GSTATUS`` is assembled from the status inputs of the sequencer.

Job states
~~~~~~~~~~

The sequencer keeps one complete job state for each context. It holds the
captured descriptor and job configuration, the level, pass kind and pass
count, the write-out and early-stop state, the stripe state, the measured
pass lengths, the deadline counter T, the record fields and counters, the
previous-pyramid record, the held error and the halt, and the image state
(live segments, saved, and the saved flags of its three planes). ``run_ctx``
selects the state that drives the pass logic, the layout, the deadline check
and the channel commands. A change of context changes ``run_ctx`` only, and
nothing is copied between the states.

Each state also carries three flags for the scheduler:
``preempted`` (the job gave up the engine and waits to resume), ``saved``
(its image is in its work buffer) and ``allowed`` (the job has launched a
pass other than RESTORE since it last resumed, so it may be preempted).

Scheduler
~~~~~~~~~

The scheduler acts only at a pass boundary. It has three states:

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
     - Leaves
   * - idle
     - the engine holds no job. Every cycle is a boundary
     - to run when a context is ready
   * - run
     - a job of ``run_ctx`` holds the engine and runs its passes as with one
       context
     - at the end of every pass and job, through the decision below
   * - copy
     - a SPILL or RESTORE pass of the job of ``run_ctx`` runs, with
       ``dma_copy`` high
     - at its last write response, or through the drain of an abort or error
       of that job

At each boundary the scheduler latches the mode from ``sched_mode``, which
``seq_mode`` then shows, and decides in this order:

1. After a SOLVE0 or SOLVE pass the early-stop test of the job is completed
   first, because the next ``pass_start`` of either context clears the change
   sum of ``rtm_iter``.
2. Within a job of the low context, when the high context is ready and the
   job is ``allowed``, the job is preempted. Its SPILL runs first if a plane
   of its live image is not saved. At the end of the SPILL, or at once for an
   empty image or one whose planes are all saved, the job sets ``preempted``
   (and ``saved`` for a live image) and adds one preemption.
   If the high context is no longer ready when the SPILL ends, the job keeps
   the engine, runs its RESTORE at once and adds no preemption.
3. Otherwise a job that has not ended launches its next pass (after its
   deadline check), and ``allowed`` is set when that pass is not a RESTORE.
4. At a job end, at a preemption or in idle, the scheduler picks the next
   context by the rule of the mode among the ready contexts. A context whose
   job is preempted resumes it, with a RESTORE first if it is ``saved`` and
   with ``allowed`` clear. Any other ready context takes its head descriptor,
   which starts a job.

In equal mode the pick tries the context of a preference register first.
The register is set to the context other than ``run_ctx`` at every job end
and at every offer that is not taken, because the offer leaves ``run_ctx`` on
the offered context. It holds context 0 after reset, before any offer.

A batch is open while the high context holds the engine and the low context
has a preempted job. The batch count is loaded with ``desc_count`` of the
high context, plus one for a preempted job of the high context, when the high
context takes the engine from a preempted low job, and it counts down at the
end of every job of the high context. At the end of a job of the high context
the scheduler returns to the low job when the count is zero or the high
context is not ready. A batch closes when the preempted low job resumes, or
ends through its own abort.

An abort of either context clears the batch count in the cycle of its
``abort_cmd`` pulse, after the load or count-down of that cycle. An abort of
the high context therefore ends its batch. The aborted job drains and pushes
its record as usual, and at the next pick the scheduler returns to the low
job, whether or not the high context has been given new descriptors since the
abort. When the high context holds no job at the abort, the return happens at
the next pick. The new descriptors wait for the next preemption, which the
low job allows once it has launched a pass other than RESTORE, or for the end
of the low job. An abort of the low context ends its preempted job, so the
batch has nothing left to wait on.

The load gives one instead of zero. Zero is left only by an abort of the
high context in the cycle of the decision to preempt, and a descriptor pushed
at once after that abort can then still run, as in a batch fixed when the
high context takes the engine. An abort in the cycle of the load clears the
count.

An abort of the high context can also fall in the cycle in which the low job
gives up the engine without a SPILL, or in the cycle after it in which the
engine is offered to the high context. The job has then counted its
preemption, because it counts one as it gives up the engine. The high context
takes nothing, and the engine returns to the low job at the next pick, with
its RESTORE first if its image is saved. This holds in equal mode as well,
because the offer that is not taken sets the preference to the low context.
The abort input of the scheduler cannot withdraw this preemption. Holding off
the give-up with it would cover only the first of the two cycles, because the
job has already given up the engine when the offer follows.

The fixed boundary term B_sw of the start latency bound in the interface
chapter is 64 cycles. It covers the steps of the sequencer that a preemption
crosses, which must take at most 64 cycles together:

* the push, pop or error clear that makes the high context ready reaching
  the scheduler,
* the steps from the last write response of a RESTORE to the launch of the
  next low pass (pass end, decision, deadline check),
* the steps from the last write response of the low pass to the launch of
  the SPILL (pass end, early-stop test, decision),
* the steps from the last write response of the SPILL to the take of the
  high descriptor, or from the low pass to the take when the job needs no
  SPILL.

Per-context counters
~~~~~~~~~~~~~~~~~~~~

Each job state counts its own job:

.. list-table::
   :header-rows: 1

   * - Counter
     - Counts
   * - T and the job cycle counter of the record
     - from the take of the job, every cycle in which ``run_ctx`` is the
       context and the engine holds its job. The record counter stops at the
       last write response of the job. A deadline check that ends the job
       with nothing to write comes some cycles later, so ``rtm_seq_report``
       notes the count at the end of every pass and SPILL and returns to
       that value, unless the job has been preempted since. A RESTORE writes
       no memory and comes only after a preemption, so it notes nothing
   * - cycles preempted
     - every cycle from the take to the record in which the job is in
       progress and the engine does not work for it
   * - preemptions
     - one at each preemption of the job
   * - bytes read and written, clamped samples
     - the pass counters of ``rtm_dma`` and ``rtm_warp``, added into the job
       state of ``run_ctx`` at the end of every pass (SPILL and RESTORE
       included) and after a drain, and cleared before the next pass
   * - passes per level, measured pass lengths
     - as with one context, in the job state

The drained bits are formed from these states. ``seq_drained[c]`` is set when
the engine runs no pass of context c or the DMA has drained.
``seq_gdrained`` is set when neither context has a job in progress and the
DMA has drained.

DMA programming
---------------

The sequencer writes one channel command a clock on the ``ch_cmd`` port. A
command to an idle channel starts it at once. A read channel reads ``rows``
rows of ``row_bytes`` bytes at ``base + y * stride`` and delivers
``ceil(row_bytes / 32)`` beats a row, with ``eol`` on the last beat of each row
and ``eof`` on the last beat. A write channel takes the same number of beats
and writes ``row_bytes`` bytes a row, with WSTRB clear above the row's end.
``ch_busy[c]`` is high from the command until the channel has delivered its
last beat (read) or received its last write response (write). A pass is done
when no channel is busy.

``abort`` stops every channel from issuing. Outstanding reads and writes
complete as the interface specification describes, and ``drained`` rises when
nothing is outstanding. ``clear`` then returns every channel to idle.
``count_clear`` zeroes ``rd_bytes`` and ``wr_bytes``.

Each channel is a module of its own (``rtm_dma_rd_chan``, ``rtm_dma_wr_chan``)
with its two address walkers, its beat FIFO and its scratchpad path. Two
instances of ``rtm_dma_addr`` arbitrate the bursts of the read and of the
write channels round-robin and register them onto AR and AW.
``rtm_dma_wdata`` sends the W beats in the order of the accepted AW bursts,
and ``rtm_dma_resp`` registers R and B, matches each response to an
outstanding burst of its ID and holds the first error.

The streams of RD0 to RD3 leave their channels through a register
slice (``rtm_dma_slice``). The slice has two entries, written in turn from the
FIFO, and its output is the entry that a registered read pointer selects.
The ready of the pyramid or the warp unit only advances the read pointer and
updates the two occupancy flops (the valid and the ready of the slice), so it
reaches none of the data flops. The FIFO and the credit count of the channel
see the registered ready of the slice, which is low only while both entries
are full. A consumer that keeps ready high gets one beat a clock without a
gap. Each slice adds one cycle of latency to its stream, and RD4 and RD5 have
none. ``ch_busy`` of a sliced channel stays high until the consumer has taken
the last beat, and ``clear`` empties the slice with the FIFO. The nominal pass
lengths of the interface specification are unchanged, because the extra
cycle is part of the pipeline fill of a pass.

In the layout build the read channels are hard blocks without a slice, and
``rtm_dma`` places the four slices beside their blocks. A block goes idle
as soon as its last beat enters the slice, so ``rtm_dma`` holds ``ch_busy``
high while the slice still shows a beat. The streams and ``ch_busy`` then
behave as in the other builds.

Read FIFO depths
~~~~~~~~~~~~~~~~

Every channel has a FIFO of 64 beats (``RD_FIFO_DEPTH``, ``WR_FIFO_DEPTH``).
With ``CHAINS`` = 2 the FIFOs of RD4 and RD5 are deeper, because a split SOLVE
pass reads du and G at close to two pixels a clock and is bound by the read
rate of the memory. A read channel issues a burst only when its FIFO has room
for the whole burst, so the beats in flight on a channel never exceed its
depth, and its FIFO must cover the read latency at the channel's share of the
rate.

The required memory model delivers 0.70 beats a clock on R at a latency of
200 cycles. du takes 4 bytes a pixel and G 8, so RD4 gets one third of the
beats and RD5 two thirds. The DMA adds about 8 cycles of its own to the loop
(the AR register, the registered R input, the FIFO write and the credit
return). Up to 15 beats of credit can wait for room for a whole burst of 16,
so one burst is added. The depth is ``r * (200 + 8) + 16`` beats for a
channel rate of r beats a clock, rounded up to a multiple of 16.

.. list-table::
   :header-rows: 1

   * - Channel
     - Rate (beats a clock)
     - Beats in flight
     - With one burst
     - Depth
   * - RD4 (du)
     - 0.233
     - 48.5
     - 64.5
     - 80
   * - RD5 (G)
     - 0.467
     - 97.1
     - 113.1
     - 128

The two channels then hold at most 13 bursts of 16 beats in flight, within
the limit of 16 read bursts, and no other read channel runs in a pure SOLVE
pass. Both FIFOs are larger than 4,096 bits (20,480 and 32,768), so
``rtm_fifo`` builds them on the RAM wrapper ``rtm_ram_1r1w``, as it does the
64-beat FIFOs. The layout build keeps its channel blocks at their default of
64 beats. The case ``split_solve_rate`` of ``make test-dma`` reads a du plane
and a G plane 512 pixels wide with that memory model and takes the beats in
the pixel order of a SOLVE pass. With the deeper FIFOs R carries 0.694 beats a
clock and 0.993 of the cycles in which the memory could send a beat. With the
64-beat FIFOs of the one-chain build (``make test-dma
DMA_UNIT_DEFINES=-GCHAINS=1 DMA_CASES=split_solve_rate``) it carries 0.396.

Two-pixel streams
~~~~~~~~~~~~~~~~~

In a two-chain build the du and G beats of RD4 and RD5 go through
``rtm_unpack`` with ``TWO`` = 1, which sends up to two pixels a transfer. A
row starts on a new beat and a beat holds an even number of pixels (8 of du,
4 of G), so the two pixels of a transfer always come from one beat. A row of
odd width ends with a transfer of one pixel. ``eol`` and ``eof`` mark the
transfer that holds the last pixel of the row and of the frame.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``m_pix_data``
     - 2 x ``PIX_W``
     - pixel 0 in the low half, pixel 1 in the high half, zero when
       ``m_pix_two`` is low
   * - ``m_pix_two``
     - 1
     - the transfer carries two pixels

The unit loads the next beat in the cycle in which the last pair of the
current beat leaves, so it sends two pixels a clock while the DMA delivers a
du beat every 4 cycles and a G beat every 2. With ``TWO`` = 0 the unit sends
one pixel a transfer as before and ``m_pix_two`` is tied low. The proofs
``pack:two_prove`` (4 pixels a beat), ``pack:two_prove8`` (8 pixels a beat)
and ``pack:two_wide`` (4 pixels of 64 bits) of ``make formal`` check every
transfer against a reference that walks the beat two lanes at a time, for
rows of 1 to 11 pixels.

Scratchpad port
---------------

Every DMA channel has a scratchpad path beside its AXI path, and the target
bit of its command selects one of them for the whole command. Read channel r
presents one beat request at a time (``spad_rd_valid[r]``, ``spad_rd_addr``)
and the scratchpad accepts it with ``spad_rd_ready[r]``. The data return on
``spad_rd_data`` with ``spad_rd_resp[r]`` in request order, after the
latency that section Scratchpad banks gives, and with no backpressure, so a
read channel issues a request only when its FIFO has room for every beat in
flight. A read channel has at most ``RTM_SPAD_RD_OUT`` = 5 reads in flight.
Write channel w presents
the beat with its address (``spad_wr_valid[w]``, ``spad_wr_addr``,
``spad_wr_data``), and the beat is written once ``spad_wr_ready[w]`` accepts
it. Addresses count 32-byte beats from the start of the scratchpad (the byte
offset of the command shifted right by 5). A write is always a whole beat, so
the scratchpad needs no byte mask, and the unused lanes of a row's last beat
carry the zeros of the stream. A request accepted after a write to the same
address returns the written data.

A write channel aimed at the scratchpad is done (``ch_busy`` low) once its
last beat is accepted. Scratchpad beats are not counted in ``rd_bytes`` and
``wr_bytes``. After ``abort`` a scratchpad channel stops issuing, and
``drained`` also waits for the scratchpad reads in flight. In builds without
the scratchpad its ports are tied off and the sequencer never aims a channel
at it.

Copy path
---------

SPILL and RESTORE run through a copy path inside ``rtm_dma``. While its
``copy`` input is high, the stream of RD5 feeds the FIFO of WR0 and the
stream of RD4 feeds the FIFO of WR1, at up to one beat a clock. The datapath then sees no valid on RD4 and RD5 and is never
ready on WR0 and WR1. RD4 and RD5 have no register slice, so the path takes
their FIFO outputs directly. The sequencer raises ``dma_copy`` before it
gives the commands of a copy and lowers it after the pass end. It starts no
datapath unit and leaves ``pcfg`` unchanged.

.. list-table::
   :header-rows: 1

   * - Segment
     - Read channel
     - Write channel
     - SPILL, read from
     - SPILL, write to
   * - A(n), block
     - RD5
     - WR0
     - scratchpad at ``spad_grad_offset(n)``
     - AXI at ``WORK_BASE + work_grad_offset(n)``
   * - B(n+1), flow
     - RD4
     - WR1
     - scratchpad at ``spad_du_offset(n+1)``
     - AXI at ``WORK_BASE + work_du_offset(n+1)``

A RESTORE gives the same commands with the targets swapped, reading AXI and
writing the scratchpad. Every command has H rows of the segment's row bytes
at a stride equal to them, and a segment that is not live gets no command.
A SPILL leaves out the planes whose saved flag is set. Segment A with a saved
G plane becomes its du plane alone, H(n) rows of ``flow_stride(W(n))`` at
``spad_du_offset(n)`` and ``WORK_BASE + work_du_offset(n)``, and a segment
whose planes are all saved gets no command.
The two segments run at once, and the copy ends, like any pass, when no
channel is busy. A write channel follows its usual rules, so an AW leaves
only when its whole burst is in the FIFO. A read channel issues a burst only
when its own FIFO has room, so a full write FIFO holds the reads back through
the read FIFO. An abort or an AXI error of the job stops the copy through the
usual drain.

``rtm_seq_saved`` keeps the three flags of a job, G(n), du(n) and the du
plane of level n+1. The last write response of a SPILL sets the flags of the
live planes, the launch of a pass clears the flags of the planes it writes,
and the pass end of FINAL, PROP or ZERO, which ends the level, clears all
three, as do the take of a job, its record, an abort and an AXI error. The
module registers whether the live image has a plane that is not saved, so
the decision at the boundary reads a flop, and it registers the plan of each
copy (segment A, whether A starts at du, segment B) in the step before the
launch, so the channel walk of ``rtm_seq_pass`` sees flops only. The plan
then adds a 2:1 multiplexer in front of the work-buffer address adder and the
row length of segment A.

The AXI IDs take ``id_context`` as bit 4 and the channel number as bits 3:0.
``rtm_dma_resp`` matches each R beat and B response against the bursts
outstanding for its full ID, so a response with the context bit of a context
that has no pass running matches nothing and is a stray. ``stray_pulse[c]``
reports the strays whose bit 4 is c.

Scratchpad banks
----------------

The scratchpad holds ``SPAD_KIB`` KiB in four banks of single-port RAM, each
one 256-bit beat wide. Bits 1:0 of the beat address select the bank and the
bits above select the row, so a channel streaming consecutive beats moves to
the next bank every clock. Up to four channels get one beat a clock each when
they stream at different bank phases.

Every channel has two request slots at the port of the scratchpad
(``rtm_spad_slots``). A request is accepted while a slot of its channel is
free, so ``spad_rd_ready`` and ``spad_wr_ready`` come from the slot registers
and never from a bank. A path that starts in the DMA therefore ends in the
slots, and a path from the slots or the banks ends in the DMA, and no path
crosses both unit boundaries. The ready of a cycle cannot wait for the grant
of that cycle, so a channel must be able to hand over a request while its
previous one is still in a slot. With two slots a channel whose bank serves
it at once moves one beat a clock.

Each bank serves one request a clock (``rtm_spad_order``). It serves the
oldest request waiting on it, if that request is also the oldest of its
channel. Requests are ordered by their handshake cycle, and requests
accepted in the same cycle by channel (read channels 0 to 5, then write
channels 0 to 4). A bank stays idle while its oldest request waits behind an
older request of the same channel on another bank. Every accepted request is
served within 21 cycles of its handshake, and a channel that holds valid is
accepted within 21 cycles (2 x 11 - 1 for the eleven channels).

A served request is registered, the RAM is accessed in the next cycle, and
the read data are registered on the way out, so the data return three
cycles after the grant. A request spends at least one cycle in its slot, so a
read returns from ``RTM_SPAD_RD_LAT`` = 4 to ``RTM_SPAD_RD_MAX_LAT`` = 24
cycles after its handshake. Because each bank serves its requests in
handshake order, a read returns the data of the last write to the same
address accepted before it, and never the data of a later write. A read and
a write to one address accepted in the same cycle are served in channel
order, so the read returns the old data, and of two writes to one address in
the same cycle the data of the higher write channel remain.

While ``rst_n`` is low, every ready is low and no bank serves a request.
Requests that still wait in a slot when ``rst_n`` falls are dropped, writes
included. A write served before reset is still written, and the RAM keeps
its contents. A read whose response would fall after the first cycle of
reset gets none. A request in the first cycle after reset is accepted.

.. list-table::
   :header-rows: 1

   * - Build
     - ``SPAD_KIB``
     - Rows per bank
     - ``fakeram7_256x256`` macros
   * - default
     - 512
     - 4096
     - 64
   * - layout
     - 32
     - 256
     - 4

Memory layout
-------------

Level sizes follow the datapath chapter. Strides are rounded up to 32 bytes.

.. code-block:: text

   luma_stride(w) = roundup(2 * w, 32)
   flow_stride(w) = roundup(4 * w, 32)
   grad_stride(w) = roundup(8 * w, 32)

   pyramid, levels 1 to n, back to back:
     pyramid_level_offset(1) = 0
     pyramid_level_offset(l + 1) = pyramid_level_offset(l) + luma_stride(W(l)) * H(l)
     pyramid_bytes(n) = pyramid_level_offset(n + 1)

   work buffer, levels 1 to n, each as G plane, du plane, second du plane:
     block(l) = H(l) * (grad_stride(W(l)) + 2 * flow_stride(W(l)))
     work_grad_offset(l) = sum of block(j) for j < l
     work_du_offset(l)   = work_grad_offset(l) + H(l) * grad_stride(W(l))
     work_du2_offset(l)  = work_du_offset(l) + H(l) * flow_stride(W(l))
     work_bytes(n) = sum of block(j) for j <= n

Output planes: the flow plane has W(1) x H(1) words at FLOW_BASE with
FLOW_STRIDE, the confidence plane W(1) x H(1) bytes at CONF_BASE with
CONF_STRIDE. In builds with the scratchpad, G and du of levels 3 and 4 live in
the scratchpad, and the work buffer space for them is used only by the SPILL
and RESTORE passes of the job.
