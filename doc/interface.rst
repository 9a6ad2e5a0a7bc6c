Interface
=========

Rotuma-OFA is a memory-to-memory engine. You program a job in its APB
registers and push it into a queue. The engine reads two or three luma frames
through its AXI4 manager port, computes dense Horn-Schunck flow on a pyramid of
up to four levels, writes the flow and a confidence plane back to memory and
leaves a completion record, which can raise the interrupt. One clock and one
reset serve the whole block.

The engine serves two cameras through two contexts. Each context has its own
register page, queues, interrupt and job state, and the engine changes from
one context to the other only between passes (section Two camera contexts).

This chapter is the reference for everything seen at the ports and in the
registers. Bit-exact arithmetic is given in the Datapath arithmetic chapter,
and the internal streams in the Microarchitecture chapter. Where this chapter
and another one differ on a port- or register-visible rule, this chapter
decides. Register offsets, field positions, codes and reset values are also
available to software in ``include/rtm_regs.h``.

Running a job
-------------

A typical frame is handled in these steps:

1. Write the descriptor registers (buffer addresses, tag and flags) and any job
   configuration register that changes.
2. Write ``CMD.PUSH``. The push copies every descriptor and job configuration
   register into the descriptor queue, so you can rewrite them at once for the
   next job.
3. The engine takes the oldest descriptor when your context is ready and the
   scheduler gives it the engine (section Scheduling), and runs the job.
4. At the end the engine appends a completion record to the completion queue
   and sets ``IRQ_RAW.DONE``, ``ERROR`` or ``ABORTED``.
5. Read the record from the ``CQ_*`` registers and write ``CMD.POP`` to remove
   it.

The jobs of a context run one at a time in submission order, so they can share
one work buffer. Each context needs a work buffer of its own (section Two
camera contexts). The registers keep their values after a push.

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``STAGES``
     - 32
     - Jacobi stages in the chain, so one solver pass runs ``STAGES``
       iterations
   * - ``LINE_W``
     - 960
     - level-1 line length of every unit. The input can be at most
       ``2 * LINE_W`` pixels wide
   * - ``CHAINS``
     - 2
     - solver chains, 1 or 2. Two chains divide each iterating pass between
       them (section Column division)
   * - ``CHAIN_W``
     - 512
     - line length of one chain, at most ``LINE_W``. Levels wider than the
       stripe line are solved in column stripes
   * - ``SPAD_EN``
     - 1
     - scratchpad for the gradients and flow of levels 3 and 4
   * - ``SPAD_KIB``
     - 512
     - size of the scratchpad in KiB, a power of two of at most 512
   * - ``POST_EN``
     - 1
     - median filter and confidence plane
   * - ``TRI_EN``
     - 1
     - three-frame mode

The build used by ``make pnr`` has two chains of 8 stages, 128-pixel chains
and 240-pixel lines (``CHAIN_W = 128``, ``PAIR_W = LINE_W = 240``), so it takes
inputs up to 480 x 270. You can read the parameters of a build from the
BUILD registers.

With two chains the pair takes levels up to
``PAIR_W = 2 * floor8(CHAIN_W - STAGES)`` columns wide, where floor8 rounds
down to a multiple of 8. That is 960 in the default build. The stripe line of
a build is ``PAIR_W`` with two chains and ``CHAIN_W`` with one. A build
stripes when ``LINE_W`` is greater than its stripe line and its stripe core
(the stripe line minus ``2 * STAGES``) is a positive multiple of 8, with
``STAGES`` a multiple of 8. A two-chain build whose stripe core does not meet
this rule does not stripe, and it takes levels up to ``PAIR_W`` wide only.
Elaboration refuses a build in which:

* ``CHAINS`` is neither 1 nor 2,
* two chains have a ``PAIR_W`` below 16 or a ``CHAIN_W`` below
  ``STAGES + 8``,
* one chain is shorter than ``LINE_W`` and its stripe core or ``STAGES`` is
  not a positive multiple of 8.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock of the whole block, APB and AXI included
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1
     - APB4 completer control
   * - ``s_apb_paddr``
     - in
     - 12
     - byte address
   * - ``s_apb_pwdata``
     - in
     - 32
     - write data
   * - ``s_apb_pstrb``
     - in
     - 4
     - write byte strobes
   * - ``s_apb_pprot``
     - in
     - 3
     - ignored
   * - ``s_apb_prdata``
     - out
     - 32
     - read data
   * - ``s_apb_pready``
     - out
     - 1
     - high in every access phase, low during reset
   * - ``s_apb_pslverr``
     - out
     - 1
     - error response
   * - ``m_axi_aw*``
     - out/in
     -
     - write address channel: ``awid`` 5, ``awaddr`` 32, ``awlen`` 8,
       ``awsize`` 3, ``awburst`` 2, ``awlock`` 1, ``awcache`` 4, ``awprot``
       3, ``awqos`` 4, ``awvalid``, ``awready``
   * - ``m_axi_w*``
     - out/in
     -
     - write data channel: ``wdata`` 256, ``wstrb`` 32, ``wlast``,
       ``wvalid``, ``wready``
   * - ``m_axi_b*``
     - in/out
     -
     - write response channel: ``bid`` 5, ``bresp`` 2, ``bvalid``,
       ``bready``
   * - ``m_axi_ar*``
     - out/in
     -
     - read address channel, the same fields as the write address channel
   * - ``m_axi_r*``
     - in/out
     -
     - read data channel: ``rid`` 5, ``rdata`` 256, ``rresp`` 2, ``rlast``,
       ``rvalid``, ``rready``
   * - ``irq``
     - out
     - 2
     - level interrupts, ``irq[c]`` high while any enabled interrupt bit of
       context c is set

APB port
--------

The port is an APB4 completer with zero wait states. ``PREADY`` is high in every
access phase out of reset. Registers are 32 bits wide and decoded on the full
12-bit address, so an address with ``PADDR[1:0]`` not zero is unmapped.

* An access to an unmapped address returns ``PSLVERR``. A read returns 0 and a
  write is ignored.
* A write to a read-only register is ignored without error. A read of ``CMD``
  or ``GCMD`` returns 0.
* ``PSTRB`` selects the byte lanes written in RW and W1C registers. ``CMD``
  acts only when ``PSTRB[0]`` is set.
* Reserved bits read as 0, and writes to them are ignored.
* ``PPROT`` is ignored.
* A push to a full descriptor queue returns ``PSLVERR`` (see Descriptor
  queue).
* A write of 3 to ``SCHED.MODE`` returns ``PSLVERR`` (see Global registers).

AXI manager port
----------------

Every buffer in memory is reached through the AXI4 manager port. Eleven DMA
channels share it. The AXI ID of a burst carries the channel number in bits
3:0 and the context of the running pass in bit 4, so the interconnect can
apply rules per camera.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``AxID``
     - ``{context, channel}``: 0 to 5 for reads and 6 to 10 for writes of
       context 0, 16 to 21 and 22 to 26 for context 1
   * - ``AxBURST``
     - INCR (1)
   * - ``AxSIZE``
     - 5 (32 bytes a beat)
   * - ``AxLEN``
     - 0 to 15. A burst never crosses a 4 KiB boundary
   * - ``AxADDR``
     - 32-byte aligned
   * - ``AxLOCK``, ``AxQOS``
     - 0
   * - ``ARCACHE``, ``ARPROT``, ``AWCACHE``, ``AWPROT``
     - from ``AXI_ATTR`` of the job of the running pass
   * - ``WSTRB``
     - all ones, except on the last beat of a row, where only the bytes of
       the row are set, and on beats owed after an error or abort, where it
       is zero
   * - ``WLAST``
     - on the last beat of every burst

A channel transfers rows of ``row_bytes`` bytes at ``base + y * stride``. Each
row starts a new burst and is split into bursts of up to 16 beats. Bytes
between the end of a row and the next stride are never written.

Up to 16 read bursts are outstanding at a time. A read channel issues a burst
only when it has room for all of its data, so ``RREADY`` is high at all times
out of reset. R beats of different IDs can interleave in any order. A write
channel issues AW only when the whole burst is buffered, and the W beats follow
AW order without gaps caused by missing data. Up to 16 write bursts are
outstanding at a time, and B responses can return in any order between IDs.

The pass rates and nominal lengths in this specification assume the required
memory model. It serves reads and writes independently, each direction with
its own latency of 200 cycles and its own random stalls in 30% of the cycles,
so R delivers 0.70 beats a clock while writes are in flight. A split SOLVE
pass of a two-chain build needs about 22.5 bytes a clock of reads at level 1,
which is 0.70 of the peak of R. A memory that serves both directions
from one port of 32 bytes a clock would need 30 bytes a clock, 94% of its
peak, and would make that pass longer.

.. list-table::
   :header-rows: 1

   * - Channel (ID)
     - PYR
     - SOLVE0 and GRAD
     - SOLVE, FINAL, PROP, ZERO
     - SPILL and RESTORE
   * - RD0 (0)
     - level 0 of the new frame
     - unwarped frame
     -
     -
   * - RD1 (1)
     -
     - frame warped at x + U
     -
     -
   * - RD2 (2)
     -
     - frame warped at x - U (three-frame mode)
     -
     -
   * - RD3 (3)
     -
     - F(l+1)
     - F(l+1)
     -
   * - RD4 (4)
     -
     -
     - du(l)
     - flow segment (RESTORE)
   * - RD5 (5)
     -
     -
     - G(l)
     - block segment (RESTORE)
   * - WR0 (6)
     - level 1
     - G(l)
     -
     - block segment (SPILL)
   * - WR1 (7)
     - level 2
     - du(l) (SOLVE0 only)
     - du(l), or F(l) at levels above 1. Core columns of chain 0 in a split
       SOLVE
     - flow segment (SPILL)
   * - WR2 (8)
     - level 3
     -
     - output flow (level 1)
     -
   * - WR3 (9)
     - level 4
     -
     - confidence (level 1)
     -
   * - WR4 (10)
     -
     -
     - du(l), core columns of chain 1 in a split SOLVE
     -

The IDs in the table are those of context 0. Add 16 for context 1. The reads
of a SPILL and the writes of a RESTORE go to the scratchpad and are not seen
on AXI (section Scratchpad image).

A SOLVE pass of a two-chain build can be split between the two chains at a
cut, a multiple of 8 columns counted from the first read column of the pass.
Each row of du is then written through two channels. WR1 writes the core
columns of chain 0, 4 bytes each, from the first core column of the row. WR4
writes the core columns of chain 1 from the first core column at or after the
cut. Both starts fall on a 32-byte beat, so no beat is written by both
channels. WR4 is idle in every other pass and in one-chain builds. Its
errors, strays and byte counts are handled as those of any other write
channel, and an error response on its B channel reports channel 10.

Only one pass runs at a time, so every outstanding burst belongs to the
context of the running pass. An R beat or B response whose ID has nothing
outstanding, including any that carries the other context's bit, is a stray
response (section Reset).

An R or B response of SLVERR (2) or DECERR (3) is an error. OKAY and EXOKAY
are not.

Register map
------------

The map below is the page of context 0. Context 1 sees the same registers at
the same offsets plus 0x200 (section Context pages). Context 0 behaves exactly
as a block with one context, so a driver written for one context runs
unchanged on either page. The one exception is the deadline check, which
reserves time for the copies of a scratchpad image (section Deadline).

.. list-table::
   :header-rows: 1

   * - Offset
     - Register
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x52544D41
     - "RTMA"
   * - 0x004
     - ``BUILD_STAGES``
     - RO
     - 0x02000220
     - ``STAGES``, ``CHAINS`` and ``CHAIN_W`` of the default build
   * - 0x008
     - ``BUILD_LINES``
     - RO
     - 0x078003C0
     - ``LINE_W`` and the largest input width
   * - 0x00C
     - ``BUILD_OPTIONS``
     - RO
     - 0x00000007
     - build options
   * - 0x010
     - ``CMD``
     - WO
     - 0
     - commands
   * - 0x014
     - ``STATUS``
     - RO
     - 0x00000004
     - engine and queue state
   * - 0x018
     - ``STICKY``
     - W1C
     - 0
     - sticky event bits
   * - 0x020
     - ``IRQ_RAW``
     - W1C
     - 0
     - interrupt events
   * - 0x024
     - ``IRQ_EN``
     - RW
     - 0
     - interrupt enables
   * - 0x028
     - ``IRQ_STATUS``
     - RO
     - 0
     - ``IRQ_RAW & IRQ_EN``
   * - 0x030
     - ``ERR_STATUS``
     - RO
     - 0
     - first error
   * - 0x034
     - ``ERR_ADDR``
     - RO
     - 0
     - burst address of the first AXI error
   * - 0x040
     - ``DESC_TAG``
     - RW
     - 0
     - tag returned in the completion record
   * - 0x044
     - ``DESC_FLAGS``
     - RW
     - 0
     - job flags
   * - 0x048
     - ``IN_BASE``
     - RW
     - 0
     - level 0 of the new frame
   * - 0x04C
     - ``IN_STRIDE``
     - RW
     - 0
     - row stride of level 0, bytes
   * - 0x050
     - ``PYR_BASE``
     - RW
     - 0
     - pyramid of the new frame, written by the job
   * - 0x054
     - ``PREV_BASE``
     - RW
     - 0
     - pyramid of the previous frame
   * - 0x058
     - ``PREV2_BASE``
     - RW
     - 0
     - pyramid of the frame before it (three-frame mode)
   * - 0x05C
     - ``WORK_BASE``
     - RW
     - 0
     - work buffer
   * - 0x060
     - ``FLOW_BASE``
     - RW
     - 0
     - output flow plane
   * - 0x064
     - ``FLOW_STRIDE``
     - RW
     - 0
     - row stride of the flow plane, bytes
   * - 0x068
     - ``CONF_BASE``
     - RW
     - 0
     - output confidence plane
   * - 0x06C
     - ``CONF_STRIDE``
     - RW
     - 0
     - row stride of the confidence plane, bytes
   * - 0x080
     - ``SIZE``
     - RW
     - 0x04380780
     - level-0 width and height
   * - 0x084
     - ``MODE``
     - RW
     - 0x00000004
     - levels and three-frame mode
   * - 0x088
     - ``CAPS``
     - RW
     - 0x10100804
     - pass caps per level
   * - 0x08C
     - ``THRESH``
     - RW
     - 0
     - early-stop threshold
   * - 0x090
     - ``BUDGET``
     - RW
     - 0
     - cycle budget
   * - 0x094
     - ``ALPHA2``
     - RW
     - 0x00000640
     - alpha squared
   * - 0x098
     - ``PYR_KERNEL``
     - RW
     - 0x0E3F0066
     - pyramid kernel
   * - 0x09C
     - ``PREFILTER``
     - RW
     - 0x0E652336
     - prefilter taps
   * - 0x0A0
     - ``DERIV``
     - RW
     - 0x00001CE3
     - derivative tap
   * - 0x0A4
     - ``CONF_MAP``
     - RW
     - 0x00000800
     - confidence gain
   * - 0x0A8
     - ``AXI_ATTR``
     - RW
     - 0x00000303
     - AXI cache and protection attributes
   * - 0x100
     - ``CQ_TAG``
     - RO
     - 0
     - head record, tag
   * - 0x104
     - ``CQ_STATUS``
     - RO
     - 0
     - head record, outcome and flags
   * - 0x108
     - ``CQ_PASSES``
     - RO
     - 0
     - head record, passes per level
   * - 0x10C
     - ``CQ_CYCLES``
     - RO
     - 0
     - head record, job cycles
   * - 0x110
     - ``CQ_RD_BYTES``
     - RO
     - 0
     - head record, AXI bytes read
   * - 0x114
     - ``CQ_WR_BYTES``
     - RO
     - 0
     - head record, AXI bytes written
   * - 0x118
     - ``CQ_CLAMPED``
     - RO
     - 0
     - head record, clamped warp samples
   * - 0x11C
     - ``CQ_PREEMPTS``
     - RO
     - 0
     - head record, preemptions
   * - 0x120
     - ``CQ_PREEMPT_CYCLES``
     - RO
     - 0
     - head record, cycles preempted
   * - 0x1C0
     - ``SCHED``
     - RW
     - 0
     - scheduling mode, global
   * - 0x1C4
     - ``GSTATUS``
     - RO
     - 0x00000001
     - state of both contexts, global
   * - 0x1C8
     - ``GCMD``
     - WO
     - 0
     - abort of both contexts, global

Every other address of page 0 is unmapped. The BUILD reset values are those
of the default build. Registers from 0x040 to 0x06C are the descriptor
registers, and registers from 0x080 to 0x0A8 are the job configuration
registers. The base and stride registers hold all 32 bits.

Context pages
~~~~~~~~~~~~~

Context c sees its page at ``c * 0x200``. ``RTM_CTX_REG(c, reg)`` in
``include/rtm_regs.h`` gives the address of a register in the page of
context c.

.. list-table::
   :header-rows: 1

   * - Page 0
     - Page 1
     - Registers
     - Scope
   * - 0x000 to 0x00C
     - 0x200 to 0x20C
     - ``ID``, ``BUILD_STAGES``, ``BUILD_LINES``, ``BUILD_OPTIONS``
     - global, the same value in both pages
   * - 0x010 to 0x120
     - 0x210 to 0x320
     - ``CMD`` to ``CQ_PREEMPT_CYCLES``
     - one set for each context
   * - 0x1C0 to 0x1C8
     - 0x3C0 to 0x3C8
     - ``SCHED``, ``GSTATUS``, ``GCMD``
     - global, one register seen from both pages

Each register of page 1 acts for context 1 exactly as the register at the
same offset of page 0 acts for context 0. An access through either page to a
global register reaches the one register, and writes to ``ID`` and the BUILD
registers are ignored in both pages. Every address that is neither in the
map above nor at a page 1 offset of it is unmapped.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``SCHED``
     - 1:0
     - ``MODE``
     - scheduling mode: 0 equal, 1 context 0 high, 2 context 1 high
   * - ``GSTATUS``
     - 0
     - ``DRAINED``
     - neither context has a job in progress, running or preempted, and no
       AXI transaction is outstanding
   * -
     - 1
     - ``RUNNING``
     - the engine holds a job, that is a pass of either context runs or a job
       is between two of its passes
   * -
     - 2
     - ``RUN_CTX``
     - the context that holds the engine, or that held it last (0 after
       reset)
   * -
     - 5:4
     - ``PREEMPTED``
     - bit 4 + c set when context c has a preempted job
   * -
     - 7:6
     - ``SAVED``
     - bit 6 + c set when the scratchpad image of context c is saved in its
       work buffer
   * -
     - 9:8
     - ``MODE``
     - the scheduling mode in effect
   * - ``GCMD``
     - 0
     - ``ABORT``
     - abort both contexts

A write of ``SCHED`` takes effect at the next pass boundary (section
Scheduling). A write counts at every boundary decided after its access phase,
so ``GSTATUS.MODE`` can lag ``SCHED.MODE`` by up to one pass. A
write with ``PSTRB[0]`` set and ``MODE`` equal to 3 is refused with
``PSLVERR`` and leaves ``SCHED`` unchanged. ``GCMD.ABORT`` acts exactly as
``CMD.ABORT`` written to both pages in the same cycle, and like ``CMD`` it acts
only when ``PSTRB[0]`` is set. Reserved bits of the three registers read as 0.

Control and status fields
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``BUILD_STAGES``
     - 7:0
     - ``STAGES``
     - stages in each chain
   * -
     - 15:8
     - ``CHAINS``
     - solver chains, 1 or 2
   * -
     - 31:16
     - ``CHAIN_W``
     - line length of one chain, pixels
   * - ``BUILD_LINES``
     - 15:0
     - ``LINE_W``
     - level-1 line length, pixels
   * -
     - 31:16
     - ``MAX_WIDTH``
     - largest level-0 width, ``2 * LINE_W``
   * - ``BUILD_OPTIONS``
     - 0
     - ``SPAD``
     - scratchpad built in
   * -
     - 1
     - ``POST``
     - median and confidence built in
   * -
     - 2
     - ``TRI``
     - three-frame mode built in
   * - ``CMD``
     - 0
     - ``PUSH``
     - append the descriptor and job configuration registers to the
       descriptor queue
   * -
     - 1
     - ``POP``
     - remove the head completion record
   * -
     - 2
     - ``ABORT``
     - abort the job of this context, running or preempted, and empty its
       descriptor queue
   * -
     - 3
     - ``ERR_CLEAR``
     - clear the error and leave the halt
   * - ``STATUS``
     - 0
     - ``BUSY``
     - a job of this context is in progress, from the cycle its descriptor is
       taken until its record enters the completion queue, also while it is
       preempted
   * -
     - 1
     - ``HALTED``
     - an error of this context is held, from the failing response or check
       until ``CMD.ERR_CLEAR``, and the engine takes no descriptor of this
       context
   * -
     - 2
     - ``DRAINED``
     - no AXI transaction of this context is outstanding and no W beat of
       it is owed. Set whenever the engine runs no pass of this context
   * -
     - 3
     - ``ABORTING``
     - an abort or error drain of this context is in progress
   * -
     - 7:4
     - ``DQ_COUNT``
     - descriptors waiting, 0 to 8 (the running job is not counted)
   * -
     - 11:8
     - ``CQ_COUNT``
     - completion records waiting, 0 to 8
   * -
     - 12
     - ``PREEMPTED``
     - this context has a preempted job
   * - ``STICKY``
     - 0
     - ``OVERFLOW``
     - a push was dropped because the descriptor queue was full
   * -
     - 1
     - ``STRAY``
     - a stray R beat or B response with this context in bit 4 of its ID
       was discarded
   * - ``IRQ_RAW``, ``IRQ_EN``, ``IRQ_STATUS``
     - 0
     - ``DONE``
     - a record with outcome done entered the completion queue
   * -
     - 1
     - ``ERROR``
     - a record with outcome error entered the completion queue
   * -
     - 2
     - ``ABORTED``
     - a record with outcome aborted entered the completion queue
   * -
     - 3
     - ``OVERFLOW``
     - a push was dropped
   * -
     - 4
     - ``STRAY``
     - a stray response of this context was discarded
   * - ``ERR_STATUS``
     - 7:0
     - ``CODE``
     - error code (table below)
   * -
     - 11:8
     - ``CHANNEL``
     - channel of an AXI error, bits 3:0 of its AXI ID
   * -
     - 13:12
     - ``RESP``
     - RRESP or BRESP of an AXI error
   * -
     - 31
     - ``VALID``
     - an error is held
   * - ``DESC_FLAGS``
     - 0
     - ``SEQ_START``
     - run the job as a sequence start
   * -
     - 1
     - ``PREV_VALID``
     - the previous pyramids are valid whatever the record says

``IRQ_STATUS`` is ``IRQ_RAW & IRQ_EN``. ``irq[c]`` is driven from a flop and
follows the OR of ``IRQ_STATUS`` of page c one cycle later. ``ERR_STATUS`` and
``ERR_ADDR`` hold the first error until ``CMD.ERR_CLEAR``. ``CHANNEL``,
``RESP`` and ``ERR_ADDR`` are zero for a descriptor error. ``ERR_CLEAR`` clears
``ERR_STATUS``, ``ERR_ADDR`` and ``HALTED`` together. Write it only once the
record of the failing job is in the completion queue (``STATUS.BUSY`` clear),
because an error response still arriving in the drain can be captured again.

Job configuration fields
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``SIZE``
     - 11:0
     - ``WIDTH``
     - level-0 width W0, pixels
   * -
     - 27:16
     - ``HEIGHT``
     - level-0 height H0, pixels
   * - ``MODE``
     - 2:0
     - ``LEVELS``
     - flow levels NL, 1 to 4
   * -
     - 4
     - ``TRI``
     - three-frame mode
   * - ``CAPS``
     - 7:0, 15:8, 23:16, 31:24
     - ``L1`` to ``L4``
     - pass cap of levels 1 to 4
   * - ``THRESH``
     - 15:0
     - ``VALUE``
     - early-stop threshold, 2^-16 pixel per pixel
   * - ``BUDGET``
     - 31:0
     - ``CYCLES``
     - cycle budget of the job, 0 disables the deadline
   * - ``ALPHA2``
     - 15:0
     - ``VALUE``
     - alpha squared, unsigned, in 10-bit intensity units
   * - ``PYR_KERNEL``
     - 8:0
     - ``K0``
     - centre tap of the five-tap pyramid kernel
   * -
     - 23:16
     - ``K1``
     - inner taps
   * -
     - 31:24
     - ``K2``
     - outer taps
   * - ``PREFILTER``
     - 15:0
     - ``P0``
     - centre tap of the three-tap prefilter, Q2.14
   * -
     - 31:16
     - ``P1``
     - outer taps, Q2.14
   * - ``DERIV``
     - 15:0
     - ``D1``
     - derivative tap, Q2.14
   * - ``CONF_MAP``
     - 15:0
     - ``GAIN``
     - confidence gain, Q8.8
   * - ``AXI_ATTR``
     - 3:0
     - ``ARCACHE``
     - ``ARCACHE`` of every read burst
   * -
     - 6:4
     - ``ARPROT``
     - ``ARPROT`` of every read burst
   * -
     - 11:8
     - ``AWCACHE``
     - ``AWCACHE`` of every write burst
   * -
     - 14:12
     - ``AWPROT``
     - ``AWPROT`` of every write burst

A pass is one trip through the chain, so a cap of P passes allows
``P * STAGES`` iterations. The cap in iterations is at most 512, which gives at
most ``512 / STAGES`` passes (16 in the default build). A cap of 0 replaces the
solve at that level by a ZERO pass, which only propagates the coarser flow. The
reset value of ``CAPS`` gives 128, 256, 512 and 512 iterations from level 1 to
level 4.

The other reset values are the defaults of the Datapath arithmetic chapter
(section Formats): alpha squared 1600, kernel 102, 63, 14, prefilter 9014 and
3685, derivative 7395 and gain 8.0. AXI reads and writes default to
``AxCACHE = 3`` and ``AxPROT = 0``.

Descriptor queue
~~~~~~~~~~~~~~~~

The descriptor queue holds eight entries. ``CMD.PUSH`` captures all descriptor
and job configuration registers into the tail entry in one cycle, so a register
written after the push affects only jobs pushed later. A push to a full queue
is dropped. The write then returns ``PSLVERR`` and sets ``STICKY.OVERFLOW`` and
``IRQ_RAW.OVERFLOW``, and the queue is unchanged. Fullness is judged on the
queue as it was before the push, even if the engine takes an entry in the same
cycle.

The engine takes the head entry when the scheduler gives the engine to a new
job of the context (section Scheduling). It does so only when the context has
no job in progress and no abort in progress, ``STATUS.HALTED`` is clear and
the completion queue has room for the record of the job. That cycle is the
job start.

Completion queue
~~~~~~~~~~~~~~~~

The completion queue holds eight records in completion order. The ``CQ_*``
registers show the head record, or zeros when the queue is empty.
``CMD.POP`` removes the head, and a pop of an empty queue is ignored. Because
the engine starts a job only when the queue has room, no record is ever lost.
If you never pop, the engine takes no further descriptor of the context after
eight records, and later pushes fill its descriptor queue.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``CQ_TAG``
     - 31:0
     -
     - ``DESC_TAG`` of the job
   * - ``CQ_STATUS``
     - 1:0
     - ``OUTCOME``
     - 0 done, 1 error, 2 aborted
   * -
     - 2
     - ``SEQ_START``
     - the job ran as a sequence start
   * -
     - 3
     - ``NO_FLOW``
     - no flow plane was written
   * -
     - 4
     - ``DEADLINE``
     - the budget ended the job early
   * -
     - 7:5
     - ``DL_LEVEL``
     - level of the pass the deadline refused
   * -
     - 11:8
     - ``EARLY``
     - bit l-1 set when level l stopped early
   * -
     - 23:16
     - ``DL_PASS``
     - passes already run at ``DL_LEVEL`` when the deadline hit
   * -
     - 31:24
     - ``ERR_CODE``
     - error code of an error outcome, 0 otherwise
   * - ``CQ_PASSES``
     - 7:0, 15:8, 23:16, 31:24
     - ``L1`` to ``L4``
     - passes run at levels 1 to 4
   * - ``CQ_CYCLES``
     - 31:0
     -
     - cycles from job start to the last write response of the job in which
       the engine worked for this context
   * - ``CQ_RD_BYTES``
     - 31:0
     -
     - AXI bytes read, 32 for every R beat accepted
   * - ``CQ_WR_BYTES``
     - 31:0
     -
     - AXI bytes written, counting bytes with ``WSTRB`` set
   * - ``CQ_CLAMPED``
     - 31:0
     -
     - warp samples clamped into the rows of the line cache
   * - ``CQ_PREEMPTS``
     - 31:0
     -
     - times the job was preempted
   * - ``CQ_PREEMPT_CYCLES``
     - 31:0
     -
     - cycles from job start to the record in which the engine did not work
       for this context

The passes counted per level are SOLVE0, SOLVE and FINAL. PYR, GRAD, PROP,
ZERO, SPILL and RESTORE passes are not counted. Bytes read include beats
discarded after an error or abort and exclude stray beats. The AXI bytes of
SPILL and RESTORE are counted, and scratchpad traffic is not. The clamped
count covers both warped frames of every pass that warps (SOLVE0 and GRAD), as
defined in the Datapath arithmetic chapter (section Warp).

Section Scheduling gives the cycles in which the engine works for a
context. ``CQ_CYCLES + CQ_PREEMPT_CYCLES`` is the time from job start to the
last write response, and it can differ by up to 4 cycles from the handshake
of that response, as T can (section Deadline). The one exception is a job
preempted at the boundary after its last pass (PYR, or GRAD at a striped
coarsest level) whose deadline check then ends it without flow. The
preemption comes before that check, so the job resumes only to end, and the
sum runs to the cycle in which it ends. A pass that writes only the
scratchpad ends with its last scratchpad write, and when such a pass is the
last of the job the sum runs to that end.
``CQ_CYCLES`` includes the SPILL and RESTORE passes of the job and the gaps
between its passes. For a job that was never preempted ``CQ_PREEMPTS`` and
``CQ_PREEMPT_CYCLES`` are 0.

Every field of a done record is defined as above. For an error or aborted
record only ``CQ_TAG``, ``OUTCOME`` and ``ERR_CODE`` are defined. The other
fields show the work done up to the end of the drain and serve only as
information.

Memory formats
--------------

Pixels are stored little-endian, pixel x of row y at
``base + y * stride + x * bytes_per_pixel``. The arithmetic of each format is
given in the Datapath arithmetic chapter.

.. list-table::
   :header-rows: 1

   * - Plane
     - Bytes per pixel
     - Layout
   * - Level-0 luma
     - 2
     - unsigned 10 bits in bits 9:0, bits 15:10 ignored
   * - Pyramid luma, levels 1 to 4
     - 2
     - unsigned Q10.6
   * - Flow (output flow, level flow F)
     - 4
     - u in bits 15:0, v in bits 31:16, signed Q9.6 pixels of that level
   * - Residual du
     - 4
     - u in bits 15:0, v in bits 31:16, signed Q4.11
   * - Gradient record G
     - 8
     - Ix in 15:0, Iy in 31:16, It in 47:32 (signed Q10.5), R in 63:48 with
       mantissa m in bits 10:0 and exponent E in bits 15:11 of R
   * - Confidence
     - 1
     - unsigned, 255 for an exact fit of the brightness-constancy equation

In two-frame mode the flow at pixel (x, y) of level 1 points from the previous
frame (``PREV_BASE``) to the new frame (``IN_BASE``). Level 1 has half the
input resolution in each direction, so the output of a 1920 x 1080 input is
960 x 540 vectors in units of level-1 pixels. In three-frame mode the flow
belongs to the middle frame (``PREV_BASE``) and points towards the new frame.

Memory layout
-------------

Level sizes are ``W(l) = (W(l-1) + 1) >> 1`` and ``H(l) = (H(l-1) + 1) >> 1``,
starting from W(0) = W0 and H(0) = H0. Strides are rounded up to 32 bytes.

.. code-block:: text

   luma_stride(w) = roundup(2 * w, 32)
   flow_stride(w) = roundup(4 * w, 32)
   grad_stride(w) = roundup(8 * w, 32)

A pyramid holds levels 1 to NL back to back, each with ``luma_stride(W(l))``.
The work buffer holds, for each level 1 to NL, a G plane, a du plane and a
second du plane, each with its stride.

.. code-block:: text

   pyramid_level_offset(1) = 0
   pyramid_level_offset(l + 1) = pyramid_level_offset(l) + luma_stride(W(l)) * H(l)
   pyramid_bytes(NL) = pyramid_level_offset(NL + 1)

   block(l) = H(l) * (grad_stride(W(l)) + 2 * flow_stride(W(l)))
   work_grad_offset(l) = block(1) + ... + block(l - 1)
   work_du_offset(l) = work_grad_offset(l) + H(l) * grad_stride(W(l))
   work_du2_offset(l) = work_du_offset(l) + H(l) * flow_stride(W(l))
   work_bytes(NL) = block(1) + ... + block(NL)

The helpers ``rtm_pyramid_bytes`` and ``rtm_work_bytes`` in
``include/rtm_regs.h`` compute these sizes. Allocate the buffers of a job as
follows.

.. list-table::
   :header-rows: 1

   * - Buffer
     - Base
     - Bytes to allocate
     - Access
   * - Level 0 of the new frame
     - ``IN_BASE``
     - ``IN_STRIDE * H0``
     - read
   * - Pyramid of the new frame
     - ``PYR_BASE``
     - ``pyramid_bytes(NL)``
     - written by PYR
   * - Previous pyramids
     - ``PREV_BASE``, ``PREV2_BASE``
     - ``pyramid_bytes(NL)`` each
     - read
   * - Work buffer
     - ``WORK_BASE``
     - ``work_bytes(NL)``
     - read and written
   * - Output flow
     - ``FLOW_BASE``
     - ``FLOW_STRIDE * H(1)``
     - written, ``4 * W(1)`` bytes a row
   * - Confidence
     - ``CONF_BASE``
     - ``CONF_STRIDE * H(1)``
     - written with the post option, ``W(1)`` bytes a row

A job writes only inside its pyramid at ``PYR_BASE``, its work buffer and the
rows of its output planes. The work buffer needs no initial contents, and its
contents between jobs are undefined. A level's flow F(l) is written over its du
plane, which is where the next finer level reads it. Keep two pyramid buffers
(three in three-frame mode) and rotate them, so that the ``PYR_BASE`` of one job
becomes the ``PREV_BASE`` of the next.

Each context needs its own work buffer and its own pyramid buffers. The two
contexts must never share one, because a preempted job of one context keeps
its planes in its work buffer while jobs of the other context run.

Worked example
~~~~~~~~~~~~~~

For a 1920 x 1080 input with four levels the buffers are as follows. The
figures here and in the next section were computed from the formulas above by
``scripts/check_regs.py``.

.. list-table::
   :header-rows: 1

   * - Level
     - Size
     - Pyramid offset
     - Work G offset
     - Work du offset
     - Work du2 offset
     - Work block
   * - 1
     - 960 x 540
     - 0
     - 0
     - 4,147,200
     - 6,220,800
     - 8,294,400
   * - 2
     - 480 x 270
     - 1,036,800
     - 8,294,400
     - 9,331,200
     - 9,849,600
     - 2,073,600
   * - 3
     - 240 x 135
     - 1,296,000
     - 10,368,000
     - 10,627,200
     - 10,756,800
     - 518,400
   * - 4
     - 120 x 68
     - 1,360,800
     - 10,886,400
     - 10,951,680
     - 10,984,320
     - 130,560

The pyramid takes 1,378,208 bytes and the work buffer 11,016,960 bytes. Level 4
rows of 120 luma pixels are padded from 240 to 256 bytes. The output flow plane
needs at least 2,073,600 bytes (``FLOW_STRIDE = 3840``) and the confidence
plane at least 518,400 bytes (``CONF_STRIDE = 960``).

Scratchpad
~~~~~~~~~~

In builds with the scratchpad, the G and du planes of levels 3 and 4 are placed
in the 512 KiB scratchpad instead of the work buffer. Level 4 G is at offset
0, followed by level 4 du, level 3 G and level 3 du, each plane with the same
stride as in memory.

.. code-block:: text

   spad_grad_offset(4) = 0
   spad_du_offset(4)   = H(4) * grad_stride(W(4))
   spad_grad_offset(3) = spad_du_offset(4) + H(4) * flow_stride(W(4))
   spad_du_offset(3)   = spad_grad_offset(3) + H(3) * grad_stride(W(3))
   spad_end            = spad_du_offset(3) + H(3) * flow_stride(W(3))

At 1920 x 1080 this takes 486,720 bytes (level 4 G at 0, du at 65,280, level
3 G at 97,920, du at 357,120). The work buffer regions of those planes are
then left untouched, except by the SPILL and RESTORE passes of the job itself
(section Scratchpad image), and you must still allocate the full work buffer.
The second du plane of a striped level 3 or 4 always stays in the
work buffer at ``work_du2_offset``, and never in the scratchpad. If the four
planes do not fit in the ``SPAD_KIB`` of the build (``spad_end`` greater than
``SPAD_KIB * 1024``), levels 3 and 4 stay in the work buffer. This only
changes the AXI traffic of the job. The offsets always leave room for level 4,
also in a job of fewer levels. The bytes of a
row between its last pixel and the stride hold zeros in the scratchpad.

Job behaviour
-------------

Passes
~~~~~~

A job is a list of passes that never overlap, and the passes of the two
contexts never overlap either. A pass streams one level once, and the next
pass starts only after every write response of the previous pass has
returned. Every job starts with a PYR pass that builds levels 1 to NL of
the new frame. Flow is then solved from the coarsest level NL down to level 1.
Reads and writes of each pass are listed below. F(l+1) is read from the du
plane of level l+1. At the coarsest level it is not read, and the propagated
flow U is zero.

.. list-table::
   :header-rows: 1

   * - Pass (code)
     - Reads
     - Writes
   * - PYR (0)
     - level 0 at ``IN_BASE``
     - levels 1 to NL at ``PYR_BASE``
   * - SOLVE0 (1)
     - level l of ``PREV_BASE`` (unwarped) and ``PYR_BASE`` (warped at
       x + U), of ``PREV2_BASE`` (warped at x - U) in three-frame mode, and
       F(l+1)
     - G(l) and du(l), after ``STAGES`` iterations from du = 0
   * - SOLVE (2)
     - du(l), G(l)
     - du(l) in place, after ``STAGES`` more iterations (the other du plane
       at a striped level)
   * - FINAL (3)
     - du(l), G(l), F(l+1)
     - at level 1 the output flow and confidence, otherwise F(l) over du(l)
   * - PROP (4)
     - du(l), F(l+1), and G(1) at level 1
     - as FINAL, without iterating
   * - ZERO (5)
     - F(l+1)
     - as FINAL with du = 0 and confidence 0
   * - GRAD (6)
     - as SOLVE0
     - G(l) only (striped levels)
   * - SPILL, RESTORE (7)
     - SPILL the scratchpad image, RESTORE its copy in the work buffer
     - SPILL the copy in the work buffer, RESTORE the scratchpad image

At level 1 the output flow is the 3x3 median of F with the post option and F
itself without it. Without the post option no confidence plane is written.
SPILL and RESTORE run only around a preemption, and section Scratchpad image
gives their planes.

With a cap of P passes, an unstriped level runs this list:

.. list-table::
   :header-rows: 1

   * - Cap
     - Passes
   * - 0
     - ZERO
   * - 1
     - SOLVE0, PROP
   * - P of 2 or more
     - SOLVE0, P - 2 SOLVE passes, FINAL

The last pass of a cap is fused into FINAL because it is known to be last in
advance, so a capped level never pays for an extra pass.

Early stop
~~~~~~~~~~

After every SOLVE0 and SOLVE pass, the engine tests the change sum of the last
stage of the chain against the rule of the Datapath arithmetic chapter
(section Change accumulator), ``sum * 32 < THRESH * W(l) * H(l)``. The test is
made after the first pass too, because SOLVE0 iterates, and after the last pass
of a level with a cap of 1 or a striped level, but never after FINAL. When the
test succeeds, the level's bit in ``CQ_STATUS.EARLY`` is set, no further solve
pass runs at that level, and a PROP pass writes F(l). A ``THRESH`` of 0 never
stops.

Sequence start
~~~~~~~~~~~~~~

Each context keeps a record of its last completed PYR pass, or of the last two
when the newer one belongs to a three-frame job. Each entry holds the pyramid
base, W0, H0 and the number of levels built. A PYR that completes in a
three-frame job moves the recent entry to the older place and records itself
as the recent one. A PYR that completes in a two-frame job leaves only itself
in the record. Reset clears both entries of both contexts, and an abort or
any error of a context clears both entries of that context.

A job runs as a sequence start when ``DESC_FLAGS.SEQ_START`` is set, or, unless
``DESC_FLAGS.PREV_VALID`` is set, when its previous pyramids do not match the
record. ``PREV_BASE`` must match the recent entry, and in three-frame mode
``PREV2_BASE`` must also match the older entry. An entry matches when its base is equal,
its W0 and H0 equal those of the job, and it has at least as many levels as
the job. A sequence
start runs PYR only and completes as done with ``SEQ_START`` and ``NO_FLOW``
set and no pass counted.

The first job after reset is therefore a sequence start, and so are the first
two in three-frame mode. Set ``PREV_VALID`` when you know that the previous
pyramids in memory are valid although the record does not show them, for
example after a reset of the block alone.

Column stripes
~~~~~~~~~~~~~~

A level wider than the stripe line (``CHAIN_W`` with one chain, ``PAIR_W``
with two) is solved in column stripes. With ``C`` the stripe line minus
``2 * STAGES``, stripe s owns the core columns from ``s * C`` to
``min((s + 1) * C, W) - 1`` and reads the columns from ``max(0, s * C - STAGES)``
to ``min(W, (s + 1) * C + STAGES) - 1``. Stripes run from left to right over
all rows, and only core columns are written. The core columns come out
bit-identical to an unstriped solve.

A striped level with a cap of P runs a GRAD pass, P SOLVE passes and a PROP
pass. GRAD writes G(l) without iterating and is not counted. The first SOLVE
pass starts from du = 0 without reading du. Because the halo of a stripe reads
columns that the stripe to its left has already written in the same pass, the
SOLVE passes alternate between two du planes. Odd passes write du(l) and even
passes write the second du plane, each reading the plane the previous pass
wrote. PROP reads the plane written last and writes F(l) over du(l). A cap of 0
gives a ZERO pass, as at an unstriped level. The default and ``make pnr``
builds never stripe.

Column division
~~~~~~~~~~~~~~~

In a two-chain build every SOLVE0, SOLVE and FINAL pass is divided between
the chains at a cut c. W is the read width of the pass (the level width, or
the stripe's read width), columns are counted from the pass's first read
column (``SX0``, 0 when not striped), and S is ``STAGES``. The cut is
``c = 8 * ceil(W / 16)``, so it falls on a 32-byte beat of flow.
Stripe starts are multiples of 8 of the level, so a stripe's cut is one too.

.. list-table::
   :header-rows: 1

   * - Chain
     - Columns fed
     - Core columns written
   * - 0
     - 0 to ``min(W, c + S) - 1``
     - ``CORE_LO`` to ``min(CORE_HI, c - 1)``
   * - 1
     - ``max(0, c - S)`` to W - 1
     - ``max(CORE_LO, c)`` to ``CORE_HI``

``CORE_LO`` and ``CORE_HI`` are those of the stripe, and 0 and W - 1 when the
level is not striped. The 2S columns around the cut go to both chains, and
each chain replicates the ends of its own range as borders. The core columns
come out bit-identical to one chain over the whole row. The early-stop sum
adds the core columns of both chains once.

A pass is divided only when W is greater than 8 and both chains keep at
least one core column. Levels of 8 columns or fewer, and a narrow last stripe
whose core lies left of its cut, run on chain 0 alone as in a one-chain
build. PROP, ZERO, GRAD and PYR are never divided. The pass configuration
carries the division in its split bit and cut field, and the cut field is 0
when the pass is not divided.

The record lanes of the solver and the write channels of a divided pass are:

.. list-table::
   :header-rows: 1

   * - Pass
     - Records
     - Writes
   * - SOLVE
     - chain 0's core records on the record lane, chain 1's core du on the
       second lane, each with its own row and frame ends
     - WR1 writes chain 0's core columns from level column
       ``SX0 + CORE_LO``, and WR4 writes chain 1's core columns from level
       column ``SX0 + max(CORE_LO, c)``
   * - SOLVE0, FINAL
     - both chains' core records joined on the record lane, each row's
       chain 0 part before its chain 1 part, in raster order
     - as with one chain

At a striped level the two du planes alternate as with one chain, and each
stripe's write is divided at its own cut. The pass ends when every channel,
WR4 included, has returned its last write response.

Deadline
~~~~~~~~

Each context has a cycle counter T of its own. It runs from job start in every
cycle in which the engine works for the context, and it stops while the job is
preempted (section Scheduling). For a job that is never preempted, T is the
time since job start. A ``BUDGET`` of 0 disables the deadline. PYR always
runs, and SPILL and RESTORE are launched without a check. Before launching any
other pass P, the engine checks

.. code-block:: text

   T + N(P) + R(after P) + S(P) <= BUDGET

N(P) is the larger of the nominal length of P and the measured length of the
last pass of the same kind at the same level in the current job. Measurements
are cleared at job start, and a measured length runs from launch to the last
write response. R(after P) is the nominal length of the write-out from the
state that P leaves.

S(P) reserves one SPILL and one RESTORE of every scratchpad image that a
preemption could find until the job ends. It is twice the nominal copy length
of the image that P leaves live, plus twice the nominal copy length of the
image that each pass of R(after P) leaves live (section Scratchpad image). The
check includes S(P) in every scheduling mode, because a write of ``SCHED``
can make a running job low. S(P) is 0 for a job without a scratchpad image,
and then the check is the same as in a block with one context.

A launch is not visible at the ports. It comes after the last write response
of the pass before it and no later than the first request of the pass. T and
a measured length can each differ by up to 4 cycles from the AXI handshakes
that bound them.

.. list-table::
   :header-rows: 1

   * - State
     - Write-out
   * - du(l) exists but F(l) does not (after SOLVE0 or SOLVE)
     - PROP at level l, then ZERO at each level from l - 1 to 1
   * - F(l) exists (after FINAL, PROP or ZERO at level l)
     - ZERO at each level from l - 1 to 1
   * - F(l+1) exists and level l has no du (before its first pass, or after
       GRAD)
     - ZERO at each level from l to 1
   * - No level has produced flow
     - nothing

When the check fails, the engine launches that write-out at once, without
further checks or early-stop tests. The job can still be preempted between
the passes of the write-out, and S(P) holds the time for that. The record
then has ``DEADLINE`` set, ``DL_LEVEL`` is the level of the refused pass, and
``DL_PASS`` is the number of passes counted at that level so far. A job cut
before any flow existed writes no flow plane and sets ``NO_FLOW``. Confidence
is 0 in every pixel written by a ZERO pass.

The sequencer uses these nominal lengths for a pass at a level of width W and
height H.

.. list-table::
   :header-rows: 1

   * - Pass
     - Nominal length, cycles
   * - SOLVE0
     - ``W * H + 64 * H + STAGES * (W + 21) + (min(H, 34) + 2) * ceil(W / 2) + 1024``,
       plus ``21 * STAGES`` when the level is divided between two chains
   * - FINAL, and SOLVE with one chain
     - ``W * H + 64 * H + STAGES * (W + 21) + 1024``
   * - SOLVE at a striped level with one chain
     - for each stripe of read width Ws,
       ``Ws * H + 64 * H + STAGES * (Ws + 21) + 1024``
   * - SOLVE with two chains
     - ``max(Wm * H + 64 * H, ceil(10 * Bd * H / 7)) + STAGES * (Wm + 21) + 1024``
   * - SOLVE at a striped level with two chains
     - for each stripe, the same sum with Wm and Bd taken for the stripe
   * - PROP, ZERO
     - ``W * H + 64 * H + 1024``
   * - GRAD
     - ``W * H + 64 * H + min(H, 34) * ceil(W / 2) + 1024``
   * - PYR
     - ``ceil(W0 * H0 / 4) + 64 * H0 + J + 1200``, never checked
   * - SPILL, RESTORE of an image of B beats
     - ``B + floor(B / 2) + 512``, 0 for an empty image, never checked

The general form is ``W * H + H * B + F``. The per-row term B is 64 cycles for
every pass, and a striped pass has it once for each stripe. The fill F
of an iterating pass is the chain lag of ``W + 1 + 20`` cycles a stage, with a
stage pipeline of 20 enables, plus 1,024 cycles for memory latency, the lead
of du behind its gradient and pipeline fill. PROP and ZERO have a fill of
1,024 cycles, and GRAD adds the fill of the warp line caches to it.

A pass that warps issues its first pixel only when the line cache holds every
row that the first output row can sample, rows 0 to ``min(H - 1, 33)`` (the
window ``bot`` of the datapath chapter, section Warp), and the cache loads two
pixels a clock. The fill of GRAD counts this wait, 2,000 cycles at a level of
200 x 20. After the wait its rows run at one pixel a clock. SOLVE0 warps too,
and its fill counts the same wait plus two rows at two pixels a clock for the
gradient unit's row delay. When SOLVE0 is divided, chain 1 starts its rows
behind chain 0, which costs up to 21 more cycles a stage.

Each stripe of a striped SOLVE is launched only after the last write response
of the stripe before it, so every stripe pays the memory latency and the fill
of a pass, and each stripe has the 1,024 cycles of fixed fill.

A divided SOLVE pass runs at up to two pixels a clock, so its length is set
by the wider of the two column ranges or by its reads. Wm is the wider range,
``max(min(W, c + S), W - max(0, c - S))``, or the read width W (or Ws) when
the pass or stripe is not divided. ``Bd = ceil(W / 8) + ceil(W / 4)`` is the
read beats of a row of du and G. The read term takes 0.70 read beats a clock,
the rate that the required memory model sustains with reads and writes served
independently.

The per-row term covers narrow levels. Every row of every plane is read as
bursts of its own, and with 16 read bursts in flight at 200 cycles of latency
a new burst can start only about every 12.5 cycles. A pass over a narrow
level is therefore limited by the bursts it reads a row and not by one pixel
a clock. The slowest is SOLVE0 below the coarsest level in three-frame mode,
which takes about 61 cycles a row on a level 7 pixels wide.

PYR runs from job start. Before its first read request the engine lays out
the job, walking all four levels whatever NL is, checks the descriptor and
sets up the pass. ``ARVALID`` of the first read request of PYR rises J cycles
after the clock edge at which the engine takes the descriptor.

.. code-block:: text

   J = 848 + j(1) + j(2) + j(3) + j(4)

Level l counts as striped when ``W(l) = ceil(W0 / 2^l)`` is greater than
the stripe line and the build has one chain or a stripe core that is a
positive multiple of 8 with STAGES a multiple of 8, also in a job whose
descriptor is then refused. It then has ``n(l) = ceil(W(l) / C)`` stripes
(section Column stripes), and j(l) is ``n(l) + 69`` with one chain and
``143 * n(l) + 1`` with two. Otherwise j(l) is 0 with one chain and 143 with
two. J is therefore 848 in every accepted job of a one-chain build that does
not stripe and 1,420 in every accepted job of the default build. With two chains of
28 columns and 8 stages it is 2,852 at W0 = 240 and 4,855 at W0 = 480. The
fill ``J + 1200`` of PYR covers this start, the read latency, and the write
responses of the last rows of every level. On a narrow picture its level-0
rows take about 13 cycles each whatever the width. A level-0 row 1,920 pixels
wide takes about 518 cycles, 38 more than at four pixels a clock.

The Verification chapter (section Pass times and the deadline) gives the
runs that time every pass kind against this table.

Every launched pass leaves room for its own write-out and for the copies of
the images on the way, and the only unchecked pass apart from the copies is
PYR. A job therefore completes within ``BUDGET`` plus the longer of PYR and
the longest level-1 pass of engine time for its context, as counted in
``CQ_CYCLES``. Both are taken at their nominal lengths in the table above,
and the longest level-1 pass is the longest of every pass kind that level 1
can run, whatever the caps of the job. It is SOLVE0, 603,328 cycles at
1920 x 1080 in the default build. For a job that was never
preempted the bound is also the time from job start, and the time that a
preempted job waits is given in section Bound of a preempted job. The bound
assumes that memory sustains the pass and copy rates, which the required
memory model does with 200 cycles of latency and 30% random stalls. With
slower memory the measured lengths raise N(P), but the first pass of each kind
at a level can still overrun.

Two camera contexts
-------------------

The engine serves two independent streams of jobs, context 0 and context 1,
one for each camera. Each context has its own register page (section Context
pages) with descriptor, job configuration, ``CMD``, ``STATUS``, ``STICKY``,
interrupt, error and completion registers, its own descriptor and completion
queues of eight entries, its own interrupt ``irq[c]``, its own
previous-pyramid record and one job state in the engine. The datapath, the
scratchpad and the AXI port are shared, and one pass of one context runs at a
time. Both contexts are part of every build.

A preempted job keeps its level and pass position, its early-stop and stripe
state, its measured pass lengths, its deadline counter and its record fields
in its job state, and it resumes where it stopped. It does not start again.
Every pass is configured from the job state of its own context, so the result
of a job never depends on the other context.

Scheduling
~~~~~~~~~~

The engine changes context only at a pass boundary. A pass boundary is the
end of a pass, once every write response of the pass has returned, the end of
a job, once its record is pushed, or any cycle in which the engine holds no
job. The stripes of a striped SOLVE pass form one pass, so the engine never
changes context between them. At every boundary the engine takes the mode in
effect from ``SCHED.MODE``.

A context is ready when its ``STATUS.HALTED`` is clear and either it has a
preempted job, or its descriptor queue holds a descriptor and its completion
queue has room for one more record. The engine chooses only among ready
contexts. Each context has one job state, so its preempted job always resumes
before the engine takes a new descriptor of that context, in every mode, and
the records of a context stay in submission order.

.. list-table::
   :header-rows: 1

   * - ``SCHED.MODE``
     - At a job end, or while the engine holds no job
     - At a pass boundary within a job
   * - 0, equal (reset value)
     - the other context if it is ready, else the same context if it is
       ready
     - the job continues
   * - 1, context 0 high, or 2, context 1 high
     - the high context if it is ready, else the low context if it is
       ready, except in a batch (below)
     - a job of the low context is preempted when the high context is ready
       and the preemption is allowed. Otherwise the job continues

The other and the same context are those of ``GSTATUS.RUN_CTX``, the context
that held the engine last. A context that is given the engine has held it
even when it takes nothing, because it was aborted or its descriptor is gone.
With context h high and context l low, these rules apply:

* A job of l that is preempted first runs a SPILL pass if its scratchpad
  image is live (section Scratchpad image). It then gives up the engine, and
  h takes it.
* When h takes the engine from a preempted job of l, its batch is fixed at
  that moment. The batch is the jobs in the descriptor queue of h
  (``STATUS.DQ_COUNT``), after a preempted job of h if there is one, which
  runs first. h runs the batch job by job. When the batch is done, or h is
  not ready at the end of one of its jobs, the engine returns to the
  preempted job of l, with a RESTORE pass first if its image was spilled. A
  descriptor that h receives during the batch waits for the next preemption
  or for the end of the job of l.
* An abort of h ends its batch. Once the aborted job of h has pushed its
  record, or at once if h holds no job, the engine returns to the preempted
  job of l, and descriptors that h receives after the abort wait as above.
* After the engine returns to l, the job of l must launch at least one pass
  other than RESTORE before h can preempt it again. Only then is the
  preemption allowed.
* A job of h is never preempted.

A write of ``SCHED`` takes effect at the next boundary. When it makes the
context of the running job low, the job can be preempted at its next
boundary. When it makes a context with a preempted job high, that context
takes the engine at the next boundary at which the preemption is allowed,
with a batch fixed as above. In equal mode a preempted job is ready like any
other and resumes at a job end by the rule of the table.

A job starts in the cycle the engine takes its descriptor, which begins its
PYR pass. A job whose descriptor fails its check (section Descriptor
validation and errors) runs no pass. Its record is pushed ``J - 8`` cycles
after the clock edge at which the engine takes the descriptor, because the
check waits for the layout of the job (J as for PYR, section Deadline).
The engine works for a context
from the cycle it takes or resumes a job of that context until the job ends
or is preempted. A job is preempted when it gives up the engine, after its
SPILL ends, or at the boundary itself when it has no live image or needs no
SPILL (section Saved planes), and each preemption adds one to
``CQ_PREEMPTS``. If the high context is no longer ready when the SPILL ends,
the job keeps the engine, runs a RESTORE at once and counts no preemption. The cycles in which the engine works for the context count
in T and ``CQ_CYCLES`` of its job, and the other cycles between the start and
the record count in ``CQ_PREEMPT_CYCLES``.

Scratchpad image
~~~~~~~~~~~~~~~~

A job in a build with the scratchpad keeps the gradients and flow of levels 3
and 4 in the scratchpad (section Scratchpad), where a job of the other
context would overwrite them. Its scratchpad image is the part of those
planes that its remaining passes still need. Only a job whose levels 3 and 4
fit in the scratchpad (``spad_end`` at most ``SPAD_KIB * 1024``) has an
image, and its scratchpad levels are the levels 3 and 4 that are at most NL.

An image is made of segments of two kinds. Each segment is contiguous in the
scratchpad and in the work buffer, and is copied as rows of the same length
and stride in both places.

.. list-table::
   :header-rows: 1

   * - Segment
     - Contents
     - Scratchpad offset
     - Work buffer address
     - Rows
     - Bytes a row, and stride
   * - A(l), block
     - G and du planes of level l
     - ``spad_grad_offset(l)``
     - ``WORK_BASE + work_grad_offset(l)``
     - H(l)
     - ``grad_stride(W(l)) + flow_stride(W(l))``
   * - B(l), flow
     - du plane of level l, which holds F(l) once level l has ended
     - ``spad_du_offset(l)``
     - ``WORK_BASE + work_du_offset(l)``
     - H(l)
     - ``flow_stride(W(l))``

At a boundary of the job before its next pass, which is at level n, the live
image holds these segments:

* A(n), if n is a scratchpad level and level n has run its first pass and
  has not ended,
* B(n+1), if n+1 is at most NL and is a scratchpad level, because the passes
  of level n read F(n+1).

A boundary after the last pass of level n counts as a boundary before level
n - 1, so only B(n) is live there. The image is empty between PYR and the
first pass at level NL, and once level 2 has ended. For a job of four levels
the image at each boundary is:

.. list-table::
   :header-rows: 1

   * - Next pass of the job
     - Live image
   * - the first pass at level 4
     - empty
   * - a later pass at level 4
     - A(4)
   * - the first pass at level 3
     - B(4)
   * - a later pass at level 3
     - A(3) and B(4)
   * - a pass at level 2
     - B(3)
   * - a pass at level 1
     - empty

A SPILL pass copies each segment of the live image from the scratchpad to the
work buffer, segment A from RD5 into WR0 and segment B from RD4 into WR1, both
at once. A RESTORE pass copies the same segments back, from the work buffer
on RD5 and RD4 into the scratchpad through WR0 and WR1. On AXI a copy uses the
IDs of these channels with the context bit of the job and the ``AXI_ATTR`` of
the job, and it follows the rules of section AXI manager port. Rows are whole
beats, so every byte strobe is set. A copy touches nothing outside the work
buffer of its own job.

SPILL and RESTORE are passes of the preempted job, of kind 7. Each ends after
its last write response, and only an abort or an error of the job itself ends
one early. Their cycles count in T and ``CQ_CYCLES`` of the job, and their
AXI bytes count in ``CQ_RD_BYTES`` and ``CQ_WR_BYTES``. A SPILL writes the
bytes it copies on AXI and a RESTORE reads the bytes it copies. They are not
counted in ``CQ_PASSES``.

The image counts as saved, which ``GSTATUS.SAVED`` shows, from the last write
response of its SPILL, or from the boundary when no SPILL is needed (section
Saved planes), until its RESTORE ends. It is dropped when the job is
aborted or fails. An empty image needs no SPILL and no RESTORE.

The nominal length of a copy of an image of B beats is
``C = B + floor(B / 2) + 512`` cycles (512 is ``RTM_COPY_OVERHEAD``), and C is
0 for an empty image. It assumes the required memory model, as the nominal
pass lengths do. ``rtm_copy_cycles`` in ``include/rtm_regs.h`` computes C, and
``rtm_image_block_beats`` and ``rtm_image_flow_beats`` give the beats of a
segment. At 1920 x 1080 with four levels, ``scripts/check_regs.py`` gives
these images:

.. list-table::
   :header-rows: 1

   * - Image
     - Bytes
     - Beats
     - Nominal copy, cycles
   * - A(4)
     - 97,920
     - 3,060
     - 5,102
   * - B(4)
     - 32,640
     - 1,020
     - 2,042
   * - A(3) and B(4)
     - 421,440
     - 13,170
     - 20,267
   * - B(3)
     - 129,600
     - 4,050
     - 6,587

Saved planes
~~~~~~~~~~~~

G of a level and F(l+1) do not change while level l runs, and only du does,
so a second SPILL at the same level copies only what has changed. The image
is made of up to three planes: G(l) and du(l), which make up segment A(l),
and the du plane of level l+1, which makes up segment B(l+1). The job keeps a
saved flag for each of the three planes:

* A SPILL that ends with its last write response sets the flag of every plane
  of the live image. A SPILL that an abort or an error ends early sets none.
* A pass that writes a plane of the image in the scratchpad clears the flag
  of that plane when it is launched. SOLVE0 writes G(l) and du(l), GRAD
  writes G(l), and SOLVE, FINAL, PROP and ZERO write du(l), except that a
  SOLVE at a striped level that writes the second du plane in the work
  buffer writes no plane of the image. A RESTORE writes the scratchpad only
  from the saved copy, so it leaves every flag as it is.
* The end of a level, at the last write response of its last pass, clears
  every flag, and so do the end of the job, an abort and an error.

The flag of B(n+1) that a SPILL sets at the boundary before the first pass of
level n therefore holds until level n ends, because no pass of level n writes
that plane.

A SPILL copies only the planes of the live image whose flag is clear. When the
flag of G(l) is set and that of du(l) is clear, the copy of segment A(l)
starts at the du plane, which is H(l) rows of ``flow_stride(W(l))`` bytes at
``spad_du_offset(l)`` and at ``WORK_BASE + work_du_offset(l)``
(``rtm_image_du_beats`` gives its beats). If every plane of the live image is
flagged, the preemption launches no SPILL pass, and the image counts as saved
from the boundary. A RESTORE always copies the whole live image, because the
high context has used the scratchpad.

The deadline reservation of section Deadline and the start latency bound W_h
below always count a SPILL of the whole live image, so neither depends on the
flags.

For a default job at 1920 x 1080 with four levels the copies of each
preemption are as follows (``make check-regs`` prints them). A preemption
after a SPILL at the same level has at least one pass of the job between the
two, as section Scheduling requires.

.. list-table::
   :header-rows: 1

   * - Next pass of the job
     - Preemption
     - SPILL bytes
     - SPILL cycles
     - RESTORE bytes
     - RESTORE cycles
   * - a later pass at level 4
     - first at the level
     - 97,920
     - 5,102
     - 97,920
     - 5,102
   * - a later pass at level 4
     - after a SPILL at the level
     - 32,640
     - 2,042
     - 97,920
     - 5,102
   * - the first pass at level 3
     - any
     - 32,640
     - 2,042
     - 32,640
     - 2,042
   * - a later pass at level 3
     - first at the level
     - 421,440
     - 20,267
     - 421,440
     - 20,267
   * - a later pass at level 3
     - after a SPILL before the first pass at level 3 only
     - 388,800
     - 18,737
     - 421,440
     - 20,267
   * - a later pass at level 3
     - after a SPILL before a later pass at level 3
     - 129,600
     - 6,587
     - 421,440
     - 20,267
   * - a pass at level 2
     - first at the level
     - 129,600
     - 6,587
     - 129,600
     - 6,587
   * - a pass at level 2
     - after a SPILL at the level
     - no SPILL
     - 0
     - 129,600
     - 6,587

Start latency of the high context
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When the high context becomes ready while the engine works for a job of the
low context, the engine turns to the high context within W_h cycles. It then
takes the next descriptor of the high context, which starts that job, or
resumes its preempted job.

.. code-block:: text

   W_h = max over the passes p of the low job of
         ( C(before p) + N(p) + C(after p) ) + B_sw

C(before p) is the nominal copy length of the image live at the boundary
before p, and C(after p) that of the image that p leaves live. N(p) is as in
section Deadline, and the nominal length for PYR. B_sw is a fixed number of
cycles that the engine spends at the boundaries, given in the
Microarchitecture chapter (section Scheduler). The worst case is a high
context that becomes ready just as the low job begins a RESTORE. The low job
then completes the RESTORE, runs the one pass it must run, and spills its
image. The bound assumes that memory sustains the nominal rates, as the
deadline bound does, and it does not cover the drain after an abort or an
error of the low job.

For the default job at 1920 x 1080 the largest term is SOLVE0 at level 1,
603,328 cycles with an empty image, so W_h is 603,392 cycles, and PYR follows
at 590,140 cycles. The largest term with an image is that of SOLVE0 at
level 2, 6,587 + 173,248 + 6,587 = 186,422 cycles, and the largest at level 3
is that of SOLVE0 too, 2,042 + 55,408 + 20,267 = 77,717 cycles.

Bound of a preempted job
~~~~~~~~~~~~~~~~~~~~~~~~

The deadline bound of section Deadline holds in the engine time of the job's
own context. A job with a ``BUDGET`` completes within ``BUDGET`` plus the
longer of PYR and the longest level-1 pass as counted in ``CQ_CYCLES``,
however often it is preempted. Its time from job start to its last write response is
``CQ_CYCLES + CQ_PREEMPT_CYCLES``. Each preemption lets the high context run
at most one batch, which is at most the eight jobs of its descriptor queue
and a preempted job of its own. Between two preemptions the low job launches
at least one pass other than RESTORE, so it makes progress even while the
high context keeps pushing jobs, and it is preempted at most once for each of
its passes. The latency target of the requirements applies to jobs that were
not preempted (``CQ_PREEMPTS`` = 0).

Budget with two cameras
~~~~~~~~~~~~~~~~~~~~~~~

Two default jobs of the one-chain build take 9,844,390 cycles (4,922,195 each,
``make target-default-one-chain``), under half of the 20 M cycles of a frame
period at 30 fps and 600 MHz. The first preemption at level 3 of a default job
adds 40,534 cycles of nominal copy length to its engine time and 842,880 bytes
to its traffic, and a second one at level 3 adds 26,854 cycles and 551,040
bytes (section Saved planes). These copies, added to the traffic that ``make
target-default`` and ``make target-three-frame`` measured for the job alone,
give the traffic below. The sums were not measured by a run of their own.

.. list-table::
   :header-rows: 1

   * - Preemptions at level 3
     - Copies, bytes
     - Two-frame job, bytes
     - Three-frame job, bytes
   * - none
     - 0
     - 57,010,336
     - 58,388,544
   * - one
     - 842,880
     - 57,853,216
     - 59,231,424
   * - two
     - 1,393,920
     - 58,404,256
     - 59,782,464

Any other two preemptions copy less than two at level 3, because G of a level
is copied only by the first SPILL after the first pass of the level, and the
level-3 image is the largest. A default job preempted at most twice therefore
stays within the 60 MB target in both frame modes. A SPILL that is read back
at once, because the high context was no longer ready when it ended, counts
as a preemption in this sum.

Descriptor validation and errors
--------------------------------

At job start the engine checks the descriptor in the order of the table and
stops at the first failure. A failing job runs no pass, writes nothing and
completes with outcome error and the code in ``CQ_STATUS.ERR_CODE`` and
``ERR_STATUS``. W(l) and H(l) are the level sizes defined under Memory layout.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - The job fails when
   * - 0x01
     - ``SIZE``
     - W0 or H0 is 0, W0 is greater than ``2 * LINE_W``, W(1) is greater
       than ``PAIR_W`` in a two-chain build that does not stripe, or, when
       ``LEVELS`` is 1 to 4, W(l) or H(l) is below 4 for any level l from 1 to
       ``LEVELS``
   * - 0x02
     - ``LEVELS``
     - ``LEVELS`` is 0 or greater than 4
   * - 0x03
     - ``ALIGN``
     - one of ``IN_BASE``, ``PYR_BASE``, ``PREV_BASE``, ``WORK_BASE``,
       ``FLOW_BASE``, ``PREV2_BASE`` (with ``TRI``) or ``CONF_BASE`` (post
       option built) is not a multiple of 32, one of ``IN_STRIDE``,
       ``FLOW_STRIDE`` or ``CONF_STRIDE`` (post option built) is not a
       multiple of 32, ``IN_STRIDE < 2 * W0``, ``FLOW_STRIDE < 4 * W(1)``, or
       ``CONF_STRIDE < W(1)`` with the post option built
   * - 0x04
     - ``CAP``
     - any of the four cap fields, including those of unused levels, is
       greater than ``512 / STAGES``
   * - 0x05
     - ``MODE``
     - ``TRI`` is set in a build without three-frame mode
   * - 0x06
     - ``KERNEL``
     - ``K0 + 2 * K1 + 2 * K2`` is not 256, or ``P0 + 2 * P1`` is not 16384
   * - 0x07
     - ``ALPHA``
     - ``ALPHA2`` is 0
   * - 0x10
     - ``AXI_READ``
     - an R beat returned SLVERR or DECERR
   * - 0x11
     - ``AXI_WRITE``
     - a B response returned SLVERR or DECERR

On an AXI error ``ERR_STATUS`` also holds the channel and the response, and
``ERR_ADDR`` holds the start address of the failing burst. The engine then
stops queuing AR and AW requests. No request is queued at an address channel
more than 2 cycles after the clock edge at which the failing R beat or B
response is accepted, or at which an abort write completes its access phase
(section Abort). Requests already queued there, at most the one offered and
one behind it, are still issued, the second in the cycle after the handshake
of the first, however long the interconnect holds them off. The engine accepts
every outstanding R beat and B response, sends the W beats of every issued AW
(with ``WSTRB`` zero where the data is gone), clears the datapath and then
pushes the record. Every error, a descriptor error included, clears the
previous-pyramid record of its context and halts the context
(``STATUS.HALTED``) until ``CMD.ERR_CLEAR`` of its page. While
halted, the engine takes no descriptor of the context, but pushes are still
accepted.

An error belongs to the context of the running pass, and its ``ERR_STATUS``,
``ERR_ADDR``, record and interrupt are those of that context. An error in a
SPILL or RESTORE ends the preempted job that owns the copy and drops its
image. The other context keeps running, and its preempted job, if it has one,
resumes by the rules of section Scheduling.

The engine does not check that buffers lie below 4 GiB or that the buffers of
a job are disjoint. You must allocate them that way, because the result is
otherwise undefined.

Abort
-----

``CMD.ABORT`` acts on the context of its page alone. What it does to the job
of the context depends on where the job is:

* A job that holds the engine, in a pass (its SPILL or RESTORE included) or
  between passes, launches no further pass. ``STATUS.ABORTING`` is set while
  the DMA drains as it does after an AXI error, with the abort write in place
  of the failing response (section Descriptor validation and errors). The
  engine then clears the datapath and pushes a record with outcome aborted.
* A preempted job ends at once with a record with outcome aborted, and its
  scratchpad image is dropped. There is no drain and no AXI transfer, and the
  pass of the other context runs on.
* With no job in progress, no record is pushed.

In each case the abort empties the descriptor queue of the context, and the
dropped jobs get no record. It clears the previous-pyramid record of the
context. Descriptors pushed after the abort write are kept and run once the
abort is complete. An abort does not clear ``STATUS.HALTED``. An abort of one
context never cuts a pass of the other, because the DMA is stopped only for an
abort of the context of the running pass.

``GCMD.ABORT`` acts as ``CMD.ABORT`` written to both pages in the same cycle.
``GSTATUS.DRAINED`` is set once neither context has a job in progress and no
AXI transaction is outstanding.

Reset
-----

``rst_n`` is sampled on the rising edge of ``clk``, and one cycle low is enough.
While it is low, ``s_apb_pready``, ``m_axi_arvalid``, ``m_axi_awvalid``,
``m_axi_wvalid``, ``m_axi_rready``, ``m_axi_bready`` and both bits of ``irq``
are low, so no port accepts or offers a transfer. These outputs are low from
the first rising edge of ``clk`` that samples ``rst_n`` low, and the block is
out of reset, with ``m_axi_rready`` high, from the first edge that samples it
high. Reset returns every register
of both pages and the global registers to their reset values, empties the
queues of both contexts, clears their error state, halt, sticky bits and
previous-pyramid records, drops any scratchpad image, and stops every job,
running or preempted, without a completion record.
The contents of memory buffers are left as they are. You can start an APB
access in the first cycle after ``rst_n`` rises.

AXI has no way to cancel a transaction. While the engine has transactions
outstanding, the interconnect and the memory behind it must be reset together
with the block. To reset the block alone, both contexts must be quiet. Stop
pushing on both pages, write ``GCMD.ABORT`` and wait until
``GSTATUS.DRAINED`` is set. ``STATUS.DRAINED`` of one page is not enough,
because it says only that its own context has nothing outstanding while the
other context can still have bursts in flight. A driver that owns one context
must therefore never reset the block. It recovers with ``CMD.ABORT`` of its
page, waits until ``STATUS.BUSY`` is clear, and then writes
``CMD.ERR_CLEAR`` if ``STATUS.HALTED`` is set.

As a guard, the engine accepts and discards any R beat or B response whose ID
has nothing outstanding, whatever its RRESP or BRESP, and sets ``STICKY.STRAY`` and ``IRQ_RAW.STRAY`` of
the page that bit 4 of the ID names. A burst counts
as outstanding from the cycle after its AR or AW handshake, so a response in
the same cycle as the only handshake of its ID is a stray. A stray response
never reaches a data buffer or a counter. A stray response is never an
error.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - SOLVE and FINAL read du(l) and write du(l) or F(l) at the same
       addresses in one pass
     - Every word is read before it is overwritten, because a row leaves the
       chain only after the rows below it were read, and its write is issued
       only after that.
   * - PROP writes F(l) over the du(l) it reads
     - Safe, because each F word is computed from the du word at the same
       address, so its write follows the read.
   * - A pass reads what the previous pass wrote
     - Ordered, because a pass starts only after every read and every write
       response of the previous pass has completed.
   * - Stripes of one pass read halo columns that another stripe writes
     - The two du planes alternate between passes, so a stripe never reads a
       column written in the same pass.
   * - DMA channels meet on one scratchpad bank
     - Each bank serves its requests in the order it accepted them, and
       requests accepted in the same cycle in channel order. Each channel's
       accesses stay in order. The planes of one pass never overlap, so the
       order does not change data.
   * - R beats and B responses of several IDs
     - Any interleaving between IDs is accepted. Each ID is in order, as AXI
       requires.
   * - APB writes to descriptor or job configuration registers while a job
       runs
     - They affect only jobs pushed later.
   * - A push to a full descriptor queue
     - Dropped with ``PSLVERR``, ``STICKY.OVERFLOW`` and ``IRQ_RAW.OVERFLOW``.
       The queue is judged as it was before the push.
   * - ``CMD.ABORT`` while the running job completes
     - If the job's record has already entered the completion queue, the
       abort finds no job. It only empties the descriptor queue and clears
       the pyramid record, and the job keeps its record. Otherwise the job's
       record says aborted.
   * - ``CMD.ABORT`` in the cycle the engine takes a descriptor
     - The job either leaves the queue with the others and gets no record,
       or starts and completes as aborted. It never runs to completion.
   * - An AXI error during an abort drain
     - The record says aborted. ``ERR_STATUS`` still captures the first
       error, and the engine halts.
   * - ``CMD.ABORT`` during the drain that follows an AXI error
     - The record says error, and the context halts.
   * - ``CMD.ABORT`` while idle or halted
     - The descriptor queue is emptied and the pyramid record cleared. No
       record is pushed and ``HALTED`` is unchanged.
   * - A completion while software pops
     - The pop removes the head that software read. A record arriving in the
       same cycle is appended behind it and never lost, because the engine
       reserved room at job start. A pop of an empty queue in that cycle is
       ignored and the new record stays.
   * - Push and pop
     - Two commands never collide, because the APB port carries one access at
       a time. One ``CMD`` write can carry several bits. ``PUSH`` and ``POP``
       then act on their own queues. With ``ABORT`` in the same write,
       ``PUSH`` is ignored without error.
   * - An event and a write-1-to-clear of the same bit in one cycle
     - The bit stays set.
   * - Several errors in one job
     - Only the first is held in ``ERR_STATUS`` and ``ERR_ADDR``.
   * - ``CMD.ERR_CLEAR`` while no error is held
     - No effect.
   * - ``CMD.ERR_CLEAR`` during the drain that follows an error
     - Not allowed. The error can be captured again, and the engine may or
       may not halt after the record.
   * - A pass of one context after a pass of the other
     - Ordered like any two passes. A job of the high context reaches the
       scratchpad only after the SPILL of the low job has ended, so a live
       image is never overwritten before it is saved.
   * - ``CMD.ABORT`` of one context while the other context runs a pass
     - The pass and the AXI traffic of the other context are untouched. A
       preempted job of the aborted context ends at once with an aborted
       record, its queue is emptied, and its ``STATUS.DRAINED`` stays set.
       ``GSTATUS.DRAINED`` stays clear until the job of the other context
       ends and its traffic is done.
   * - ``CMD.ABORT`` of the high context during a SPILL or RESTORE of the low
       job
     - The copy runs to its end, because it belongs to the low job. The
       abort empties the queue of the high context and ends its preempted
       job if it has one. If the high context is no longer ready when the
       SPILL ends, the low job resumes at once with a RESTORE.
   * - ``CMD.ABORT`` of the low context during its own SPILL or RESTORE
     - The DMA drains, the image is dropped and the job ends as aborted.
       The high context then takes the engine if it is ready.
   * - ``CMD.ABORT`` in the cycle the engine preempts or resumes the job of
       that context
     - The job ends as aborted either way. If its SPILL or RESTORE has
       started, the DMA drains first, and otherwise no AXI transfer is made.
   * - A write of ``SCHED`` in the middle of a job
     - It takes effect at the next pass boundary, and ``GSTATUS.MODE`` shows
       the mode in effect. A preempted job stays preempted until the rules
       of the new mode resume it, and it still runs before any new
       descriptor of its context.
   * - A write of 3 to ``SCHED.MODE``
     - Refused with ``PSLVERR``, and ``SCHED`` is unchanged.
   * - A push to the page of the other context while a job runs
     - The descriptor enters the queue of that context and never changes the
       running pass. In equal mode it runs after the running job ends. With
       its context high, the running job is preempted at its next boundary
       if the preemption is allowed. With the running context high, it waits
       for the end of the running job, or of the batch.
   * - Both descriptor queues full
     - A push to either page is refused on that page alone, with ``PSLVERR``
       and the ``OVERFLOW`` bits of that page.
   * - The high context halted, or its completion queue full, while a low
       job runs
     - The high context is not ready, so the low job is not preempted and
       runs on. ``CMD.ERR_CLEAR`` or ``CMD.POP`` on the high page makes the
       context ready again, and it preempts the low job at its next
       boundary at which the preemption is allowed.
   * - An AXI error in a job of the high context while the low job is
       preempted
     - The high context halts and its job ends with an error. It is then not
       ready, so the low job resumes at the end of that job.
   * - A stray response with the other context's bit in its ID
     - Discarded. ``STICKY.STRAY`` and ``IRQ_RAW.STRAY`` of the page that the
       bit names are set, and the response reaches neither the running pass
       nor a counter of either job.
   * - ``CMD.ERR_CLEAR`` of one context during an error drain of the other
     - Only the error and the halt of its own context are cleared. The drain
       and the error of the other context go on.
