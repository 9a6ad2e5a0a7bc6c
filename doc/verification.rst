Verification
============

Every expected value comes from the bit-exact fixed-point model in
``dv/model``, written from the specification, or from a testbench's own model
of a unit's function. The model is held to the double-precision model in
``dv/pymodel`` by the accuracy runs. ``make ci`` runs everything below except
the full-size target runs, ``make formal-long``, the gate-level checks and
``make test-dma DMA_UNIT_BLOCK=1``.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Target
     - What it runs
   * - ``lint``
     - Verilator ``-Wall`` and slang on the default, no-scratchpad, no-post,
       no-three-frame, one-chain, layout (``SPAD_KIB=32``), striped two-chain
       (8 stages, ``CHAIN_W=60``) and striped (one chain of 8 stages,
       ``CHAIN_W=40``) builds
   * - ``elab``
     - Yosys ``read_slang`` on the default build, failing on latches,
       combinational loops, undriven and multiply driven nets
   * - ``model-test``
     - the model against exact, brute-force and double-precision results,
       including the reciprocal over all 32,768 normalized denominators
   * - ``check-regs``
     - the C register header against the shared definitions
   * - ``test-<unit>``
     - one testbench for each of csr, seq, dma, spad, pyr, warp, grad, iter
       and post (prop is tested with post), constrained random on fixed
       seeds, with backpressure and assertions on. ``<UNIT>_BUILDS`` picks
       build variants, ``<UNIT>_CASES=a,b`` runs the named cases only and
       ``<UNIT>_TIMEOUT`` sets the wall-clock limit of a build's run in
       seconds
   * - ``test-iter-pair``
     - ``rtm_iter`` with two chains, on two small builds (below)
   * - ``test-iter-restart``
     - the clear, reset and back-to-back cases of ``test-iter-pair`` alone
   * - ``test-top``
     - the class-based top-level testbench: one simulation a test, the
       scoreboard comparing every AXI write and every completion field with
       the model through DPI-C, on the default (two chains), one-chain,
       no-three-frame, no-scratchpad, no-post, striped, pair-limit, striped
       two-chain, narrow-stripe and ``spad32`` (one chain of 240 columns,
       ``SPAD_KIB=32``) builds (below)
   * - ``coefficients``, ``accuracy``
     - the default coefficients against their derivation, and the
       fixed-point model against the double model on 256 x 192 sequences
   * - ``formal``
     - SymbiYosys proofs, listed below
   * - ``mutants``
     - the mutant table, each mutant on its own copy of the tree

Every simulation starts from random state (``+verilator+rand+reset+2`` with
``--x-assign unique --x-initial unique``), has a cycle watchdog and ends with
a line ``N passed, N failed``. A top-level test that fails for a listed known
issue is named in ``TOP_KNOWN_FAIL`` of the Makefile and in the README. It
still runs and is reported, but it does not fail the target.

Every unit test target runs its builds through ``scripts/unit_run.sh``, which
prints the counts of each build and their total. A build passes only when
its log ends with a summary of no failures, the simulation exits with zero
and the log holds no ``%Error``, ``%Fatal`` or ``Assertion failed``. A
summary that reports failures gives the counts. Any other end (a crash, an
assertion, or a stop by the wall-clock limit) is reported as ``did not finish
cleanly`` with the last lines of the log and counts as one failed case. A stop
by the limit is also named as ``stopped by the wall-clock limit``. A build
whose summary counts no check at all (0 passed, 0 failed) fails as well.

Two solver chains
-----------------

``make test-iter-pair`` runs ``rtm_iter`` alone with ``CHAINS`` = 2 in the
builds below. The testbench drives ``pcfg`` as the sequencer does. It splits
an iterating pass wider than 8 columns at a cut of W/2 rounded up to a
multiple of 8, and only when both chains' cores hold a column. A level wider
than the pair limit is solved in stripes of at most that read width, and each
stripe is divided at its own cut. The model solves the whole level once, so
every expected record and change sum comes from the undivided, unstriped
solve and never from the design.

.. list-table::
   :header-rows: 1

   * - Build
     - ``STAGES``
     - ``CHAIN_W``
     - Pair limit
     - Reason
   * - ``s4w20``
     - 4
     - 20
     - 32
     - ``CHAIN_W - STAGES`` is a multiple of 8
   * - ``s8w60``
     - 8
     - 60
     - 96
     - ``CHAIN_W - STAGES`` is not a multiple of 8
   * - ``s32w512`` (named only)
     - 32
     - 512
     - 960
     - the chain size of the default build, where N_1 is 303

du and G are driven as transfers of one or two pixels, with pairs that never
cross a row end and du and G paired alike. G of SOLVE0 and GRAD comes one
pixel a transfer, as from the gradient unit. Every input and output stream
has its own random gaps, drawn from the case and from ``ITER_PAIR_SEED``.
The testbench checks which records leave on which lane, in which order and
with which ``eol`` and ``eof``:

.. list-table::
   :header-rows: 1

   * - Pass
     - ``m_rec``
     - ``m_rec1``
   * - split SOLVE
     - chain 0's core columns of each row, du and G
     - chain 1's core columns of each row, du
   * - split SOLVE0 and FINAL
     - every core column in raster order
     - silent
   * - not split (8 columns or fewer, PROP, GRAD)
     - every core column in raster order, from chain 0
     - silent

Each lane's ``eol`` marks the last column of its own part of the row and
``eof`` its last record. Whenever ``acc_valid`` is high in an iterating pass,
``acc_sum`` must equal the model's change sum over the core columns, and it
must rise within 64 cycles of the last record. A pass that does not iterate
must keep it low. A record must stay on its lane until it is taken, a pass
must take every pixel exactly once, and a stream the pass does not read must
never see ready.

The cases cover widths 4 to 9 (9 is the first split width), odd widths, the
pair limit and the widths just under it, column ranges of unequal width, and
widths where the column skew delta_c of the microarchitecture chapter
(section FIFO depths, the remainder of S (1 + 20) + 12 by W_c) is not zero on
either chain. The testbench prints the division and both deltas of every
split pass, and the case ``delta_coverage`` fails unless one ran with unequal
ranges and both deltas not zero. The fused passes also run at the width where
chain 0's pair FIFO must hold the most pixels for the joiner, N_0 in that
section (219 at width 17 in ``s4w20`` and 147 at width 17 in ``s8w60``), over
enough rows for chain 1 to trail by whole rows, with and without stalls. The
cases ending in ``_worst_join1`` run the fused passes likewise at the width
where chain 1's pair FIFO must hold the most, N_1 (31 at width 96 in
``s8w60`` and 303 at width 960 in ``s32w512``, none in ``s4w20``, where it
is never positive). The cases
``final_tall_<W>`` run a FINAL pass of ``STAGES + 2 S (1 + 20) / W + 12``
rows at full rate at every width W that the pair splits.
Stalls are put on each stream alone and on all four. ``clear_mid_split``
clears a split SOLVE pass in mid-flight, and ``clear_held_final`` and
``clear_held_solve`` clear a split FINAL or SOLVE pass once the record lanes,
taking 5 % of the clocks, have let both chains' output FIFOs fill, so that
each chain still shows records in the clock after the clear. In each of them
the unit must show no record, no ready and no change sum in the clocks after
the clear, and the next case, ``after_clear``, must then run normally. The
striped levels
include a last stripe of one column and stripes whose cut leaves one chain
without core columns, which then run unsplit. ``ITER_PAIR_RANDOM`` sets the
number of drawn passes (6 by default), with one drawn striped level for every
six. ``ITER_PAIR_BUILDS=s5w47`` adds a build with 5 stages, in which pairs
that start at the row start straddle both ends of the column ranges.
``ITER_PAIR_BUILDS=s32w512`` builds the chain size of the default build,
and mutants M80 and M82 run its ``final_worst_join1`` case.

Four cases measure the rate with no stalls over frames of 8,000 to 16,000
pixels. With Wm the wider of the two column ranges, the wider chain's records
of the middle half of the rows of a split SOLVE pass must leave within 2
cycles of Wm cycles a row, which is W / Wm pixels a clock. The records of the
fused FINAL pass and of chain 0 alone must leave one a clock by the same
measure. A case of the same name ending in ``_fill`` bounds the whole pass,
from the first input transfer to the last record, by ``Wm * H + D(Wm) +
32`` cycles for a SOLVE pass and ``W * H + D(Wm) + Wm + 32`` for the FINAL
pass. ``D(w) = STAGES * (w + 1 + 20) + 13`` is the lag of a chain's records
behind its input for a range of w columns (microarchitecture chapter,
section FIFO depths), so that only 32 cycles of the unit's own registers come
on top of the rows and the lag. Chain 1 of a split SOLVE pass starts at
column b1, which the divider reaches b1 / 2 transfers after the first,
because the rate cases send pairs, so the bound is at least
``b1 / 2 + W1 * H + D(W1) + 32``. That term decides only when the ranges
are nearly equal and wide, as in ``rate_solve_limit`` of the build
``s32w512`` (224 cycles at 960 columns).

No case is narrower or lower than 4, the smallest level that the descriptor
check takes, because the unit's bound checker refuses such a pass. A case
that fails for a listed known issue is named in ``ITER_PAIR_KNOWN_FAIL``. It
still runs and is reported as ``KNOWN FAIL``, but it does not fail the
target. The list is empty.
``ITER_PAIR_CASES=a,b`` runs the named cases only, and a name that ends in
``*`` selects every case whose name starts with the rest of it.

Clear, reset and back-to-back passes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A further group of cases cuts a pass with ``clear`` or with ``rst_n`` and
then starts the next pass, in the clock after the cut or a few clocks later.
The cut pass is a split SOLVE pass, a fused FINAL or SOLVE0 pass, or a PROP
or GRAD bypass pass, and the cut comes at one of the points below. An edge
is counted from the edge that samples ``pass_start``.

.. list-table::
   :header-rows: 1

   * - Cases
     - Cut
   * - ``clear_start_<n>``
     - clear at edge 1 to 6, before and just after the chains start
   * - ``clear_<kind>_<n>``
     - clear at a drawn edge, anywhere in the pass for n = 0 and 1, in its
       rows otherwise
   * - ``clear_held_<kind>_<n>``
     - clear while a record waits on ``m_rec`` or ``m_rec1`` with its ready
       low
   * - ``clear_last_<kind>_<n>``
     - clear with the last record of each lane still to come
   * - ``clear_done_<kind>_<n>``
     - clear at the edge after the last record, before or as ``acc_valid``
       rises (iterating kinds only)
   * - ``reset_one_<kind>_<n>``, ``reset_long_<kind>_<n>``
     - ``rst_n`` low for one edge, or for 2 to 9 edges, at a drawn edge in
       the rows
   * - ``reset_start_solve``, ``reset_start_final``
     - ``rst_n`` low for one or three edges, within five edges of
       ``pass_start``
   * - ``reset_held_final``, ``reset_held_solve``
     - ``rst_n`` low for one or four edges while a record waits

The pass after the cut is of any kind. Its ``pass_start`` is sampled 1 to 8
edges after the last edge that sampled ``clear`` or ``rst_n`` low, at the
next edge in about two cases of five. Each case draws its sizes, data, input
gaps and ready pattern from its own seed and ``ITER_PAIR_SEED``. The ready of
a lane is drawn every clock, held for runs of about eight clocks, or toggled
every clock with the two lanes in opposite phase, and it keeps its pattern
through the cut. The input streams stop at the cut.

The cases ``pressure_<n>`` each run ten drawn passes back to back, reported
as ``pressure_<n>_<i>``, with the same ready patterns. Every pass starts as
early as the unit allows: ``pass_start`` is sampled at the edge after the
last record of a PROP or GRAD pass, and in an iterating pass two edges after
the last record or after the edge at which ``acc_valid`` rises, whichever
comes later.

Every case of the testbench, not only this group, is held to three further
rules. The clock in which ``pass_start`` is high still belongs to the pass
before it.

* From the edge after one that samples ``clear`` or ``rst_n`` low, and up to
  the edge that samples the next ``pass_start``, ``m_rec_valid``,
  ``m_rec1_valid`` and ``acc_valid`` must be low.
* After the edge that samples ``pass_start``, ``acc_valid`` must stay low
  until the pass has taken its last du and G pixel, because the change sum
  cannot be final before then. When it is high it must carry the model's
  change sum, and it must not fall before the next ``pass_start``, clear or
  reset.
* ``acc_valid`` must rise exactly once in an iterating pass and never in a
  bypass pass.

The records that a cut pass hands over up to the cut are checked against its
own model. Every record after the cut belongs to the next pass, which must
leave exactly the model's records on each lane in order with their ``eol``
and ``eof``. These rules are the testbench's reading of the Pass
configuration section of the microarchitecture chapter (``clear`` returns
every unit to idle) and of ``rtm_iter`` in its section Unit behaviour by
pass kind (every ``pass_start`` clears the change sum).

``make test-iter-restart`` runs this group alone, on the builds of
``ITER_PAIR_BUILDS``, and ``make test-iter-pair`` runs it with the other
cases. At the default seed the group takes 2.5 s of CPU time in both builds
together (0.7 s in ``s4w20`` and 1.8 s in ``s8w60``) and reports 148 cases a
build.

Each of the deliberate test bugs below was applied to one line of
``rtm_iter`` in a copy of the tree, which was then run with
``make test-iter-restart ITER_PAIR_SVA=`` at the default seed. The empty
``ITER_PAIR_SVA`` leaves out the unit's bound checkers, so that only the
testbench decides. The product holds none of these changes. The runs were
made before ``clear_held_final`` and ``clear_held_solve`` were added, when
the group had 146 cases a build.

.. list-table::
   :header-rows: 1

   * - Deliberate test bug in the copy of ``rtm_iter``
     - Cases failed (``s4w20``, ``s8w60``, of 146 each)
     - First failure
   * - ``clear`` no longer restarts the chains
       (``restart = pass_start``)
     - 47, 46, all of them clear cases
     - ``acc_valid`` high after a clear, then one record too many on
       ``m_rec`` in the next pass, the first ones not the model's
   * - ``clear`` no longer restarts chain 1 (its ``restart`` input tied to
       ``pass_start``)
     - 1, 1 (``clear_final_5``, ``clear_solve0_2``)
     - in ``s4w20`` one extra record at the start of chain 1's part of the
       first row of the next fused pass
   * - chain 1 ignores ``rst_n`` (tied high)
     - 7, 7, mostly reset cases
     - records on ``m_rec1`` after the reset that are not the model's
   * - ``acc_valid`` also high in the clock after ``pass_start`` of an
       iterating or bypass pass
     - 146, 146
     - ``acc_valid`` before the pass has taken any input
   * - the joiner pops chain 1 on ``m_rec1_ready`` instead of
       ``m_rec_ready``
     - 80, 84, among them every ``pressure_<n>``
     - an output record changed before it was taken, then records out of
       order
   * - ``m_rec_eol`` of a fused pass taken as ``join_sel_reg | c1_m_eol``
       (the fault of mutant M77)
     - 84, 84, among them every ``pressure_<n>``
     - ``eol`` on every record of chain 0's part of a row

Top-level tests
---------------

The directed tests cover the register map, the queues, descriptor
validation, sequence starts and the pyramid record, settings rewritten
between pushes, aborts, AXI errors, stray responses and resets in mid-pass,
the deadline sweep and early stop. Resets of one clock, from power-up and in
mid-traffic, run on the pair-limit build (``reset_one_cycle_<n>``). Every
other test holds the power-up reset for 11 clocks. The corner cases of the
requirements each have a test of their own: zero-gradient regions
(``zero_gradient``), flow
pointing off the image with the clamp count (``flow_off_image``), the
240 x 135 level (``level_135_rows``), and early stop on the first pass, abort
and reset mid-pass in three-frame mode (``tri_*``). ``pyr_4095_rows`` runs
noise pictures of 4,094 and 4,095 rows, the tallest that ``SIZE.HEIGHT``
holds, 7 pixels wide with one level and 13 pixels wide with two, with a cap
of 1 and the required memory model. Besides the scoreboard's comparison, it
filters the last row of every level from the level above by the kernel of
the datapath chapter (section Pyramid), with the bottom row replicated, and
holds both the model's pyramid and the engine's to it. It also checks the
level sizes, the buffer sizes and the rows that the model's PYR reads and
writes against the layout formulas, so that neither the model nor the
testbench wraps at 12 bits. It runs on the ``pair_limit`` and ``one_chain``
builds. ``deadline_no_flow_cycles`` runs jobs of one and two levels from
7 x 7 to 32 x 32 with caps of 2 and a ``BUDGET`` of 1 on the ``pair_limit``
build. The deadline check refuses the first pass at the coarsest level, so
each job runs PYR alone and ends with ``DEADLINE`` and ``NO_FLOW``, and its
``CQ_CYCLES`` must match the time from the take to the last write response
of PYR within the tolerance of the interface chapter (section Completion
queue). The striped build runs
two to four levels with narrow last stripes, caps of zero, early stop, a
deadline at a striped level, abort and reset in the middle of a stripe, and
compares its flow with an unstriped model run byte for byte
(``stripe_vs_unstriped``). ``spad_regions`` checks that the default build
never touches the work-buffer planes of levels 3 and 4 over AXI, and that the
completion record counts AXI bytes only.

The random runs (``random_<seed>`` on the default build and
``random_small_<seed>`` on the others) draw jobs from ``rtm_job_random``:
picture size from 7 x 7 to 190 x 142, one to four levels, two- or
three-frame mode, caps, threshold, budget, coefficients, flags, buffer bases
and strides, and a share of invalid descriptors. Around the jobs they draw
memory latency, stalls and read interleave, fill and overflow the queue, read
status while jobs run, and inject aborts, AXI errors on a random channel,
stray responses and resets at random cycles. ``RANDOM_SEEDS`` and
``RANDOM_OTHER_SEEDS`` set the seeds. On the default build a quarter of the
jobs move the picture by 40 level-1 rows a frame, past the warp cache window,
on the two largest sizes with three or four levels. Each of these runs must
have at least one job with a nonzero clamped count, which is compared with
the model like every record field.

Pass times and the deadline
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scoreboard times every pass of a done job at the AXI port. It splits the
requests and responses of the job into the passes of the model by the AXI
beats that the model gives each pass, so that each pass has a first request,
a last read beat and a last write response. A launch lies between the end of
the pass before it and the first request of the pass. A pass with no AXI
traffic, in the scratchpad, is bounded by its neighbours and by one pixel a
clock. The scoreboard checks that no pass requests before the last response
of the pass before it.

At every deadline check of a job with a budget, the scoreboard applies the
rule of the interface specification (section Deadline) to these bounds,
widened by the 4 cycles that the specification allows T to differ from the
port. A check
whose sum exceeds the budget at its lower bound must refuse, and one whose
sum fits at its upper bound must launch. The engine must launch every pass
up to the one it refuses, and refuse at a check that does not have to
launch. A check between the two bounds accepts either outcome. It is printed
as ``within the margin`` and counted in the summary of the random runs. The
model then runs the job refused at the check where the engine refused, and
every write is compared. With two contexts the rule gains the copy
reservation S(P), which is not zero for any job with a scratchpad image, so
the scoreboard must add it in every test on a build with the scratchpad, and
T becomes the engine time of the job's context. The check runs in every test, among them the random
runs, ``four_levels``, ``deadline_reset``, ``stripe_deadline``,
``pass_lengths`` and ``target_deadline``.

With the required memory model the scoreboard also holds every job with a
budget to the bound of the same section. ``CQ_CYCLES`` must not exceed the
budget plus the longer of PYR and the longest level-1 pass, both taken at
their nominal lengths, so PYR includes its start term J. The tests
``four_levels``, ``stripe_deadline``, ``ctx_deadline``, ``ctx_high_flood``
and ``target_deadline`` check the same bound themselves, taken from the same
function of the testbench's plan.

``pass_lengths`` times every pass of jobs on the smallest legal sizes, odd
sizes near them and narrow tall sizes (7 x 7 to 101 x 75, 13 x 200 and
61 x 120, one to four levels, two- and three-frame mode, caps that give every
pass kind). It also times PYR alone on pictures twice ``LINE_W`` wide (1,920
pixels on the build without the scratchpad), 7 and 120 rows tall, and on a
picture 7 pixels wide and 256 rows tall. The memory model
is the required one (200 cycles of latency and 30 % stalls). Each pass must
end, and the next pass launch, within its nominal length, and the test prints
the least room left for every pass kind. It runs on the build without the
scratchpad, where every pass is seen at the port, and on the striped build
with striped sizes of one and two levels (81 x 7 to 163 x 25, and 81 x 100).
The build without the scratchpad also runs 600 x 100 with one level and a
cap of 3, a divided SOLVE0 at 300 x 50.

Some sizes are timed where their passes have the least room, on builds of 8
stages. The widest inputs of 240-pixel lines (477 to 480 x 9 and 10) give a
level 1 of 239 or 240 x 5, whose SOLVE0 waits for every row of the level in
the warp cache. They run on ``spad32`` (one chain over the whole line).
The same level runs on the striped build in 10 stripes of 24 core columns.
On ``narrow_stripes``, whose stripes have 16 core columns, SOLVE runs at
120 x 4 in 8 stripes and at 239 x 5 and 240 x 7 in 15 (480 x 14, 477 x 9 and
479 x 14). Some of these jobs run again under budgets placed 400 cycles
below and above the need of the deadline rule before the first SOLVE0 and
the first SOLVE of each level. The need is taken from the launch times of
the run without a budget, and the scoreboard decides every check from the
times of the run itself. The test needs at least one refusal at such a
check and one launch.

PYR is timed in every run of ``pass_lengths``. Its first read comes after
the start steps of the job, which grow with the chains and the stripes
(4,856 cycles after job start in ``narrow_stripes/pass_lengths`` of
``make test-top``), and its nominal length counts them as the interface
chapter (section Deadline) gives.

The one-chain build of the earlier layout size (8 stages, one chain of 240
columns, ``SPAD_KIB = 32``) has a top-level variant, ``spad32``. Its test
``spad_fit`` runs jobs whose levels 3 and 4 fit in the scratchpad and jobs one
row taller that fall back to the work buffer, and checks the AXI requests to
those planes and every write.

The full-size runs stay outside ``make ci``: ``target-default``,
``target-default-one-chain``, ``target-three-frame``, ``target-deadline``,
``target-deadline-slow``, ``target-stripe-spad`` and ``target-two-camera``
(section Two contexts). Their figures are in the README.

Two solver chains
~~~~~~~~~~~~~~~~~

The default build has two chains of 512 pixels (``CHAINS = 2``), and so have
the builds without three-frame mode, without the scratchpad and without the
post option. Every test of those builds therefore runs on two chains. The
testbench takes ``CHAINS`` from its build parameters and checks it, with
``STAGES`` and ``CHAIN_W``, against ``BUILD_STAGES`` at the end of every
test. The model runs the same passes with the same results as on one chain.
Only two things depend on the pair, both through its width
``PAIR_W = 2 * floor8(CHAIN_W - STAGES)``: a level wider than ``PAIR_W`` is
striped with stripes of ``PAIR_W`` read columns, and a build whose pair
leaves no core columns for a stripe (``PAIR_W <= 2 * STAGES``) refuses a job
whose level 1 is wider than ``PAIR_W`` with the size error.

The testbench divides every level as the sequencer does. The cut is W/2
rounded up to a multiple of 8 columns, counted from the first read column of
the level or stripe, and a level or stripe is split when it is wider than 8
columns and both chains own core columns. The AXI memory accepts writes with
ID 10 (WR4, the context in bit 4) in a two-chain build and fails them in a
one-chain build. A monitor checks every WR4 byte, which must lie in the du
plane or the second du plane of a level of the running job, in a core
column that the second chain owns. The scoreboard compares every written
byte with the model as in any other build, so the flow of two chains must be
bit-identical to that of one. The pass times use the nominal length of a
pure SOLVE pass on two chains from the interface specification (section
Deadline), and as the least length of such a pass the rows times the wider
of the two column ranges, summed over the stripes.

.. list-table::
   :header-rows: 1

   * - Build
     - Parameters
     - Tests
   * - default
     - ``CHAINS = 2``, ``STAGES = 32``, ``CHAIN_W = 512``
     - every test of the default build, ``pair_final_lag``,
       ``pair_reset_abort``, ``pair_deadline`` and
       ``pair_preempt_boundaries``
   * - ``one_chain``
     - ``CHAINS = 1``, ``CHAIN_W = 960``, the earlier default
     - ``random_<seed>``, the corner-case tests (``zero_gradient``,
       ``flow_off_image``, ``level_135_rows``, ``tri_*``,
       ``spad_regions``), ``pyr_4095_rows`` and ``target-default-one-chain``
   * - ``pair_limit``
     - ``STAGES = 8``, ``LINE_W = 32``, ``CHAIN_W = 20``: a pair of 16
       columns that cannot stripe
     - ``pair_limit``, ``reset_one_cycle_1``, ``reset_one_cycle_2``,
       ``pyr_4095_rows`` and ``deadline_no_flow_cycles``
   * - ``chain_striped``
     - ``STAGES = 8``, ``CHAIN_W = 60``: ``CHAIN_W - STAGES`` is not a
       multiple of 8, the pair takes 96 columns and a stripe has 80 core
       columns
     - ``chain_stripe_vs_unstriped``, ``chain_stripe_levels`` and
       ``pass_lengths``
   * - ``narrow_stripes``
     - ``STAGES = 8``, ``LINE_W = 240``, ``CHAIN_W = 28``,
       ``SPAD_KIB = 32``: a pair of 32 columns and stripes of 16 core
       columns, the most stripes of any build
     - ``pass_lengths``

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``pair_final_lag``
     - joined SOLVE0 and FINAL passes, with and without a split SOLVE
       between them, at level-1 widths of 100, 165, 300 and 500 columns and
       48 to 50 rows. At each width the two column ranges differ and a
       chain lags its input by part of a row (delta = 17 STAGES mod W_c not
       zero), the case of design review R23
   * - ``pair_reset_abort``
     - abort and reset of the block while both chains work, once in a split
       SOLVE (after its first WR4 burst) and once in the joined FINAL of
       level 1 (after its first WR2 burst), each followed by a job that must
       run to its caps
   * - ``pair_deadline``
     - a job of 1,920 x 96 pixels with caps of 4 at two levels, so that
       level 1 is read at full width, with the required memory model: once
       without a budget and then at budgets of one to five sixths of its
       nominal length. The scoreboard applies the deadline rule at every
       check and the deadline bound on the job, and the test needs refusals
       at both levels (design review R25)
   * - ``pair_preempt_boundaries``
     - ``ctx_preempt_boundaries`` on 200 x 96 pictures, whose level 1 of 100
       columns is split into ranges of 88 and 76 columns: a low job
       preempted at every kind of pass boundary against the same job run
       alone, in two- and three-frame mode
   * - ``pass_lengths``
     - on the build without the scratchpad, which has two chains, the
       sweep also runs 200 x 96, 330 x 96 and 600 x 100 pictures, whose
       split levels have ranges of unequal width, and 600 x 100 with one
       level, whose divided SOLVE0 at 300 x 50 runs under budgets at the
       need of the deadline rule too. On the striped two-chain
       build it runs 400 x 40 and 328 x 40 pictures of one and two levels,
       and a 600 x 100 picture of one level, whose GRAD pass at 300 x 50
       waits for 34 cache rows of the warp unit before its first pixel
   * - ``pair_limit``
     - level-1 widths of 16 columns (32 x 40 and 31 x 40, two and three
       levels) run to their caps, and 17 columns (33 x 40) and the widest
       input (64 x 40) are refused with the size error (design review R24)
   * - ``reset_one_cycle_<n>``
     - resets of one clock. The power-up reset starts from random register
       contents, drawn in each run from a Verilator seed of its own
       (``TOP_SEED`` followed by n). Four more resets cut a job with reads in flight, early
       in the job and in a split SOLVE, of context 0 and of context 1. In the
       first cycle after each reset ``STATUS`` must show an idle, drained
       context with empty queues, and a 32 x 40 job of three levels must then
       run to its caps against the model. The bound checkers are on
       throughout
   * - ``chain_stripe_vs_unstriped``
     - the flow and confidence of the striped two-chain build against the
       model of an unstriped one-chain build, byte for byte: 400 x 40 with
       every stripe split, 328 x 40, whose last stripe of each striped level
       is too narrow to split and runs on chain 0 alone, and early stop on
       the first pass (design review R24)
   * - ``chain_stripe_levels``
     - striped levels run to their caps: a cap of zero at a striped level,
       three-frame mode, and the largest cap
   * - ``target_default``
     - at full size, besides latency and traffic, every pass seen at the
       port against its nominal length, and the rate of every SOLVE pass at
       levels 1 and 2 in pixels a clock, given as a range because the launch
       is known only to a window (design review R26)

``ctx_preempt_boundaries`` runs on the default build too, so on two chains,
but at 128 x 96 both chains take the whole of every level. A WR4 error
response is one of the channels of ``cover_axi_errors``.

Two contexts
~~~~~~~~~~~~

Each of these tests runs against the model, which runs every job alone, so a job that was preempted must give the
same flow, confidence and record fields as the same job without preemption,
except for the fields that preemption changes by definition. Those are
``CQ_CYCLES``, ``CQ_PREEMPTS`` and ``CQ_PREEMPT_CYCLES``, which the testbench
counts itself as described below, and ``CQ_RD_BYTES`` and ``CQ_WR_BYTES``.
``CQ_RD_BYTES`` must equal the bytes of the job alone plus the whole live image of every RESTORE,
and ``CQ_WR_BYTES`` those of the job alone plus the planes that each SPILL
copies under the saved flags of the interface chapter (section Saved planes).
The review findings are those of the Design review chapter.

The context monitor of the testbench counts the preemptions of every job
and its preempted cycles from the wires tapped inside the top level (section
Boundary cycles) and from ``seq_preempted``, the status that ``rtm_seq``
gives ``rtm_csr`` for ``STATUS.PREEMPTED``. The engine works for a job in a
cycle in which ``seq_run_ctx`` is the job's context and the job is not
preempted (Microarchitecture chapter, section Per-context counters). Every
other cycle after the take counts as preempted, and each unbroken run of
such cycles is one preemption. For every done record, ``CQ_PREEMPTS`` and
``CQ_PREEMPT_CYCLES`` must equal these counts exactly. ``CQ_PREEMPTS`` of an
aborted or error record must equal the count as well. For every done record
``CQ_CYCLES`` plus ``CQ_PREEMPT_CYCLES`` must match the time from the take
to the job's last write response at the port, which the memory model counts
without stray responses, within the tolerance of the interface chapter
(section Completion queue). A job preempted at the boundary after
its last pass, PYR or GRAD at a striped coarsest level, and then ended
without flow by its deadline check is held to the cycle of its record
instead, as that section gives it. The
testbench takes the pass list from the model, decides that the level is
striped from the descriptor and the build, and applies this only when the
last preemption began after that pass had ended. When the last pass of
another done job writes only to the scratchpad, which can happen only when
the deadline ends a job without flow after GRAD at a striped coarsest level,
its end is not seen at the port, and the sum is only bounded by the earliest
end that the port allows and by the record. The deadline checks take the
preempted cycles of these counts, so T has no more uncertainty with two
contexts than with one. The counts follow ``seq_run_ctx`` and
``seq_preempted`` cycle by cycle, so a switch that the design makes some
cycles early or late between two passes is seen only where it lets a pass,
a take or a request fall on the wrong side of it.

The monitor checks each preemption against the passes on the taps and the
requests at the AXI port:

* A job is preempted only between passes, and only after it has run a
  datapath pass since its take or its last resume.
* While a job is preempted, ``STATUS.PREEMPTED`` must be set in at least one
  cycle, and the job launches no pass and makes no request.
* While a job holds the engine, the other context takes no descriptor and
  makes no request. A batch of the other context at the port is therefore
  always a preemption on the taps. Responses are not counted, so a stray
  response that carries the other context's bit is no preemption.
* A preemption in which the other context takes, launches and requests
  nothing is accepted only if an abort of that context was written during
  the preemption or at most 64 cycles (B_sw) before it. Each one is
  reported.

The two-context tests that check the batches of a low job at the port
compare them with these counts. Every batch must be one preemption on the
taps, and the other preemptions must be ones in which the other context ran
nothing. Their bounds on ``CQ_PREEMPT_CYCLES`` from the takes and records of
the batches remain as a second check.

The copies are predicted twice, from the specification and never from the
design. The model's job check takes the beats that the job wrote into its
image area before each preemption as one SPILL and matches them to a pass
boundary. It follows the saved flag of each plane through the scratchpad
writes of the model's passes, and the beats must be exactly the planes of the
live image whose flag is clear there, with the scratchpad bytes of the model.
The two-context tests follow the flags again, from the pass kinds that the
interface chapter lists, at the boundaries that the model matched. There,
the AW bursts of each SPILL and the AR bursts of each RESTORE must cover
exactly the expected planes, each byte once and on the channels of its
segment, and the bytes of both predictions must agree. The directed tests of
the saved planes also check that the preemptions fell at the boundaries they
aimed at, and compare the two byte counters with the job alone plus the
copies. At the boundary after a job's last pass, both predictions take the
live image of the pass that the job had planned next. For a job that its
deadline check then ended with nothing to write, that is the refused pass at
``DL_LEVEL``, so a GRAD at a striped coarsest level in the scratchpad leaves
A(l) live there. Because the model places a preemption by the AXI writes
before it, it cannot tell a preemption after PYR from one after a GRAD that
writes only the scratchpad. ``ctx_deadline_after_grad_spad`` therefore checks
that the model matched its SPILL to the boundary after GRAD.

.. list-table::
   :header-rows: 1

   * - Test
     - What it runs and checks
     - Review
   * - ``ctx_preempt_boundaries``
     - a low job preempted at every kind of pass boundary: after PYR,
       SOLVE0, SOLVE, FINAL, PROP and ZERO, at a striped level, while its
       scratchpad image is live and while it is empty, in both frame modes.
       Flow, confidence and record fields against the same job run alone
     - R20
   * - ``ctx_random_1``, ``ctx_random_2``
     - random jobs on both contexts in all three modes, with mode changes at
       random pass boundaries and both queues filling. Every completion of
       each context in submission order against the model, every write
       inside the buffers of its own job (the work buffer regions of SPILL
       included), the context bit of every AXI ID, and the interrupt of each
       context. The test steers the mode and its jobs until it has seen at
       least 6 preemptions on the taps, one of each context, 2 with a SPILL
       and RESTORE at the port (on builds with the scratchpad), and a write
       of equal mode and a swap of the high context while a job was preempted, and it
       fails a seed that does not reach them
     - R18
   * - ``ctx_high_halted``
     - the high context halted by an AXI error, and the high context with a
       full completion queue, while a low job runs. The low job is not
       preempted and completes against the model
     - R17
   * - ``ctx_high_flood``
     - the high context pushing jobs without pause during a low job. The
       low job runs a pass other than RESTORE between batches, and its
       engine-time bound and record fields match the testbench's own count
     - R19
   * - ``ctx_abort``
     - aborts of the running context, of a preempted context, and of the
       high context at random points of a RESTORE. The job of the other
       context completes against the model, and the flow of the low job
       matches it bit for bit
     - R16, R20
   * - ``ctx_abort_spill``
     - the high context aborted during the SPILL that its push started. The
       SPILL runs to its end, the low job keeps the engine and reads its
       image back at once with a RESTORE, counts no preemption, and its flow
       and byte counters (image bytes included) match the model
     - R20
   * - ``ctx_abort_batch``
     - a low job preempted after SOLVE0 at level 2 with a batch of three
       (context 0 low) or two (context 1 low) jobs of the high context. The
       first batch job is aborted while it runs and a new job is pushed at
       once. The low job must resume with its RESTORE and make a request of a
       pass before the new job is taken, and it must then be preempted a
       second time for it. Every job against the model, the dropped batch
       jobs never taken, and the interrupts of both contexts. See section
       Batch and aborts of the high context
     - R19
   * - ``ctx_abort_race``
     - a low job of two levels, with no scratchpad image, is given a high
       job during each of its passes, and the high context is aborted 0 to
       16 cycles after the pass ends, with steady memory. Each try is sorted
       from the taps into an abort before the decision, a preemption in
       which the high context ran nothing, or a high job taken and aborted,
       and the test must reach the second kind at least once. Every low job
       against the model, with its preemption fields against the taps
     - R19
   * - ``ctx_global_abort``
     - ``GCMD.ABORT`` with one context running and the other preempted,
       ``GSTATUS.DRAINED`` against the testbench's own count of outstanding
       bursts, and a reset in mid-traffic of the other context
     - R16
   * - ``ctx_deadline``
     - the budget sweep for each context with preemptions at the tightest
       boundaries and a mode change mid-job. The high job's bound is checked
       in wall time and the low job's in engine time, both against the
       testbench's own cycle count, and the start latency of the high job
       against W_h at a small size
     - R21
   * - ``ctx_deadline_no_flow``
     - a low job whose first deadline check refuses, preempted at the
       boundary after PYR before that check, which then ends without flow.
       Its record fields and the sum of its cycle fields against the
       testbench's count
     - R21
   * - ``ctx_deadline_after_grad``
     - on the striped build, two low jobs whose coarsest level is striped
       and outside the scratchpad (one level of 101 x 75 on context 0 and
       two levels of 194 x 40 on context 1), each with caps of 2 and a
       budget of the nominal PYR and GRAD and the copies that the check
       before GRAD reserves. A job of the other context is pushed once GRAD
       reads the coarsest level, so the low job is preempted at the
       boundary after GRAD, and the check before its first SOLVE then ends
       it without flow. The record must show ``DEADLINE`` and ``NO_FLOW``
       at the coarsest level with no pass counted and one preemption, the
       model must match that preemption to the boundary after GRAD with the
       image that the pass plan gives there, and the sum of the cycle fields
       must be within 4 cycles of the time from the take to the record and
       past the last write response. A job that does not end this way fails
       the test
     - R21
   * - ``ctx_deadline_after_grad_spad``
     - the same with the coarsest level striped and held in the scratchpad:
       three levels of 330 x 96 on context 0 (level 3 of 42 x 12) and four
       levels of 1000 x 100 on context 1 (level 4 of 63 x 7). The planned
       pass after GRAD is the first SOLVE at that level, so A(l) is live at
       the boundary. The low job must spill A(l) before the batch of the
       other context and restore it after the batch, both whole at the port
       and in the model's match, and the RESTORE must end before the record,
       to which the sum of the cycle fields runs
     - R21
   * - ``ctx_traffic_tri``
     - a low job in three-frame mode preempted after SOLVE0 at level 4 and
       again after the next pass, whose SPILL copies du(4) alone. Its
       copies applied to the default three-frame job at 1920 x 1080 must
       stay within 60 MB
     - R22
   * - ``ctx_traffic_tri_level3``
     - the same with both preemptions at level 3, where the second SPILL
       copies du(3) alone and both RESTOREs read A(3) and B(4)
     - R22
   * - ``ctx_traffic_level3``
     - the same in two-frame mode, against the default two-frame job
     - R22
   * - ``ctx_saved_level2``
     - a low job preempted after SOLVE0 at level 2, which spills F(3), and
       again after the next level-2 pass, where F(3) is saved and no SPILL
       runs. Both RESTOREs read F(3). ``GSTATUS`` read back to back must show
       the low job preempted and saved while the other context runs its job,
       and neither while the low job runs the pass between
     -
   * - ``ctx_saved_new_level``
     - a low job preempted after SOLVE0 at level 4 and after SOLVE0 at
       level 3. The second SPILL copies A(3) and B(4) whole, because the
       end of level 4 clears the flags that the first SPILL set
     -
   * - ``ctx_saved_level_start``
     - a low job preempted at the end of level 4, where its SPILL copies
       B(4), and after SOLVE0 at level 3, where B(4) is still saved and the
       SPILL copies A(3) alone. The first push aims at FINAL at level 4 from
       the pass times of the job run alone on memory without stalls, and
       moves by halves for up to five runs until the preemption falls there
     -
   * - ``ctx_saved_abort``
     - a low job preempted after SOLVE0 at level 3 and aborted at a random
       point from the start of its RESTORE on. A new job of the same context
       on the same buffers is then preempted twice at level 3, and its first
       SPILL copies the whole image and its second du(3) alone
     -
   * - ``ctx_saved_striped``
     - on the striped build, a low job of 344 x 56 whose level 3, 43 pixels
       wide, runs in two stripes with its image in the scratchpad. A first
       run with four SOLVE passes at level 3 is preempted at every boundary
       from SOLVE0 at level 4 to GRAD at level 2, and its SPILLs copy A(4),
       B(4), A(3) without the saved B(4), du(3), nothing, du(3), nothing,
       B(3) and nothing. A second run with five SOLVE passes is preempted
       after GRAD, after the second and fourth SOLVE, which write the second
       du plane, and after the fifth, and each SPILL after the first copies
       du(3) alone. The high jobs run on the next frame pair and overwrite
       every scratchpad plane of the low job
     -
   * - ``ctx_bsw``
     - the boundary cycles B_sw, timed to the launches and ends of passes
       tapped inside the top level, with a low job preempted at every
       boundary it reaches and each high job pushed during the RESTORE
       before it, in two runs with no preemption at the end of level 3, and
       the wait of every high job against W_h (section Boundary cycles)
     - R22
   * - ``target-two-camera``
     - full size, outside ``make ci``: a default low job, with a default high
       job pushed while level 3 of the low job is in the scratchpad. It
       reports the wait of the high job against W_h, the cycles of the high
       job from its start against 6.0 M, and the engine cycles, wall cycles
       and traffic of the low job against 6.0 M and 60 MB
     - R19, R22

Each of the ``ctx_saved_*`` and ``ctx_traffic_*`` tests and every other
directed two-context test checks the flow of the low job against the model
bit for bit, and the byte counters exactly. The traffic tests add the
copies that the rule gives at the same two boundaries of the default job to
the model's byte counts of that job alone, so their 60 MB check does not
depend on the design. In ``make test-top`` this gives 58,404,256 bytes for
two preemptions at level 3 in two-frame mode, 59,782,464 bytes in
three-frame mode and 58,714,944 bytes for two preemptions at level 4 in
three-frame mode. The abort in ``ctx_saved_abort`` clears the saved
flags, but so does the end of every level, and a new job writes every plane
of its image before the plane becomes live (except du(l) after GRAD at a
striped level). A design that keeps the flags over an abort therefore shows
the same traffic at the port in the default build, and the test checks only
that the new job copies what the rule gives. ``ctx_saved_striped`` keeps
an image at a striped level, where the SOLVE passes that write the second du
plane clear no flag. It fails unless the port shows a SPILL at level 3 that
leaves out a saved plane and a SOLVE that writes the second du plane between
two preemptions. It runs on the striped build only.
``ctx_preempt_boundaries`` also runs on the striped build, ``ctx_random_1``
and ``ctx_high_flood`` on the build without the scratchpad.

The sequencer unit test (``make test-seq``) checks the commands and bytes of
every SPILL and RESTORE of its two-context cases against its own model of
the live image and the saved flags, which it keeps from the passes, copies
and context switches it sees. Its case ``x_repeat`` preempts a low job of four
levels at every boundary, on the striped build also with a striped level 3
in the scratchpad, and it must see SPILLs of a du plane alone, SPILLs that
leave out a saved flow plane and preemptions without a SPILL. The bound
checker ``rtm_seq_saved_sva`` checks in every simulation that a flag is set
only by the end of a SPILL, that du(l) is saved only together with G(l), that
every flag is clear after a level change and outside a job, that a SPILL
runs only for a plane that is not saved and copies every such plane and no
other, that a RESTORE copies the whole live image, and that a job gives up
the engine without a SPILL only with its live image saved.
Its case ``x_deadline_end`` preempts a low job at the boundary after PYR
and, on the striped build, at the boundary after GRAD at a striped coarsest
level, and the deadline check then ends the job without flow. On the striped
build it does so twice after GRAD: with level 1 coarsest, where no image is
live, and with three levels whose level 3 is striped and held in the
scratchpad. There the planned pass after GRAD is the first SOLVE at level 3,
so the job must spill A(3) before the other context runs and restore it
before its record. The testbench takes the live image at the boundary after
a job's last pass from that planned pass, at ``DL_LEVEL`` of the record, and
fails a job that gives up the engine there with planes that are not saved or
that ends without the RESTORE of a spilled image. The record must show
``DEADLINE`` and ``NO_FLOW`` at the coarsest level with no pass counted and
one preemption, and the sum of its cycle fields must be within 4 cycles of
the time from the take to its record. The two-chain striped build takes
levels up to 96 pixels, so its level 3 is never striped and it runs the first
two variants only.

Boundary cycles
~~~~~~~~~~~~~~~

The start latency bound W_h of the interface chapter (section Start latency
of the high context) adds B_sw to the passes and copies that a high job waits
for. The Microarchitecture chapter (section Scheduler) gives B_sw as 64 cycles
for four steps of the sequencer, (a) to (d) in the table below. ``ctx_bsw``
times these steps to the launch and end of each pass, so its figures are the
steps themselves rather than upper bounds, with the limit for scratchpad
writes given below. Besides the ports, the testbench taps wires inside
the top level: the descriptor handshake between ``rtm_csr`` and ``rtm_seq``
for the take, ``pass_start``, ``ch_cmd_valid``, ``ch_busy``, ``dma_copy``
and ``seq_run_ctx`` for the passes, and ``seq_preempted`` for the
preemptions. In the netlist build it reads the same signals at the ports of
``u_seq``.

The launch and the end of a pass are taken from the Microarchitecture
chapter. A pass is launched in the first cycle of its ``pass_start`` pulse
(section Pass configuration) or of its first channel command (section DMA
programming), whichever comes first. It is done when no channel is busy
(section DMA programming), and the test logs its end at the last cycle in
which a channel was busy. A pass without a ``pass_start`` pulse is a copy,
because a SPILL or RESTORE starts no datapath unit (section Copy path). The
test checks that every other pass has exactly one pulse, that ``dma_copy`` is
high at the first command of every copy, and that the low job launches as
many datapath passes as the pass list of the model holds.

.. list-table::
   :header-rows: 1

   * - Step
     - Timed from
     - Timed to
   * - (a) push, pop or error clear that makes the context ready
     - the APB access of the command, on an idle engine
     - the take
   * - (b) RESTORE to the next low pass
     - the end of the RESTORE
     - the launch of the next low pass
   * - (c) low pass to SPILL
     - the last B of the low pass at the AXI port, or the end of a pass that
       writes the scratchpad
     - the launch of the SPILL
   * - (d) SPILL, or a low pass without one, to the take
     - the last B of the SPILL, or of the low pass as in (c)
     - the take

Where the chapter counts from a last write response that crosses the AXI
port, the B handshake at the port is used. A RESTORE and the passes at levels
3 and 4 write only the scratchpad, whose writes have no response at the port,
so they are timed from their end. The cycles between the last scratchpad
write and the fall of ``ch_busy`` are not visible to the test. At the AXI
port the last busy cycle of a pass came exactly 1 cycle after its last B in
every sample. Step (a) also holds the choice of the idle scheduler and the
take.

The test first times (a) on an idle engine: three pushes on each context, a
pop that gives a full completion queue room for a queued job, and an error
clear after a SLVERR on RD0 halted the context. A low job of 128 x 96 with
four levels and caps 2/3/3/3 then runs with a budget of four times its
nominal length, so that every deadline check is made. The high context pushes
a PYR-only job of 32 x 32 during the PYR of the low job, and the next one as
soon as the low job makes its first request after a batch, which is the first
read of its RESTORE when it has an image. Each high job then waits for the
rest of the RESTORE, one low pass and its SPILL, which is the worst case that
the interface chapter names for W_h. The low job runs on context 0 in
two-frame mode and on context 1 in three-frame mode with steady memory (20
cycles, no stalls), and on context 0 with the required memory model.

Two further runs hold the push over the end of level 3: context 1 in
three-frame mode with the required memory model, and context 0 in two-frame
mode with steady memory. Once the low job has read its level-3 pyramid, the
next high job is pushed only after its first read of the level-2 pyramid,
which SOLVE0 at level 2 makes. The job is then preempted after SOLVE0 at
level 3 and next after SOLVE0 at level 2, where its SPILL copies B(3). A
SPILL at level 2 copies B(3) only while its saved flag is clear (interface
chapter, section Saved planes), so only these runs have a SPILL after a pass
that ends at the AXI port, and each of them must time at least one.

The check adds the largest sample of each step and compares the sum with
B_sw. A step without a sample fails the test. The test also checks the wait
of every high job against W_h, computed from the pass list of the model with
nominal lengths. The wait runs from the later of the push and the last record
of the high context, both to the take, where the interface chapter ends it,
and to the first request of the high job.

The informative column gives the bounds that the AXI handshakes alone give,
which the test still reports. There (b) runs
from the last R beat of the RESTORE to the first request of the next pass,
and (c) from the last B to the first AW of the SPILL less
``RTM_SPAD_RD_LAT + n - 1`` cycles of start-up for a burst of n beats
(sections Scratchpad port and Copy path). They count the cycles from a launch
to the first request in the boundary, and they can be taken only where both
passes have AXI traffic.

.. list-table::
   :header-rows: 1

   * - Step
     - Largest
     - Where
     - AXI handshakes alone
   * - (a)
     - 4 cycles
     - a push (a pop 2, an error clear 3)
     - the same
   * - (b)
     - 14 cycles
     - every RESTORE, before SOLVE0 at levels 3 and 2 and before SOLVE and
       FINAL at levels 4 to 2 (36 samples)
     - 31 cycles before SOLVE and FINAL at level 2, 27 before SOLVE0 at
       levels 3 and 2
   * - (c)
     - 17 cycles
     - SOLVE0 at level 2 from its last B, and SOLVE0 and SOLVE at levels 4
       and 3 from their end (13 after FINAL at levels 4 and 3, 28 samples)
     - 26 cycles after SOLVE0 at level 2, first AW 31 cycles after the last B
   * - (d)
     - 9 cycles
     - SOLVE0 and SOLVE at level 2 with no SPILL, and SOLVE0 at level 1 (6
       after a SPILL, PYR or FINAL at level 2, 51 samples)
     - the same
   * - Sum
     - 44 cycles
     - against B_sw of 64
     - 70 cycles
   * - (b), (c) and (d) in one preemption
     - 37 cycles
     - RESTORE before SOLVE at level 4 (14), its SPILL (17) and the take
       (6), 41 cycles with (a)
     -
   * - Wait of a high job
     - 7,859 cycles to the take
     - against W_h of 11,900 (PYR of the low job), 56 waits, at least 2,620
       cycles of room to the first request, both in the held run with the
       required memory model
     -

These figures come from ``make build/top/default/ctx_bsw.run``, the run of
``ctx_bsw`` in ``make test-top``, which you can start alone once the default
testbench is built. Each boundary gave the same step in every run that timed
it, and the high job made its first request 1,421 cycles after its take in
every case. With ``TOP_SEED=2`` the steps were the same, and the stalls of
the required memory model gave a longest wait of 7,825 cycles and at least
2,654 cycles of room. The sum is within B_sw, so ``ctx_bsw`` passes.

In every datapath pass the ``pass_start`` pulse came 2 to 6 cycles before
the first channel command, so it marks the launch. Timed to the first
command instead, (b) would grow by at most 6 cycles and the sum would stay
within 50 cycles.

Coverage
--------

``make coverage`` reports line and branch coverage of the RTL under
``rtl/`` and the cover points of the top-level test plan. The unit and
top-level test builds are the coverage builds: they are compiled with
``--coverage-line``, and the top-level builds also with ``--coverage-user``
and the covergroups. Every full run of ``make test`` and ``make test-top``
writes its own data file, which includes the runs of every shipped build
(default, one chain, no three-frame mode, no scratchpad, no post option,
striped, pair limit, striped two-chain, narrow stripes and ``spad32``)
and the top-level runs that fail for a listed known issue. A run of selected
cases (``<UNIT>_CASES``) and the mutant runs write no data. The mutant
copies are built with the same coverage options as the unit tests, so that
their compiles can come from the compile cache (see Mutants).
``scripts/coverage.py`` merges the files with ``verilator_coverage``, sums
every point over instances and builds, and leaves out the testbenches, the
bound checkers and the models. It prints the figures of each unit and of the
whole RTL, lists every point that no run reached, and lists every cover bin
that was not hit. It fails when a data file is missing, when line or branch
coverage of the whole RTL is below 90 %, when a bin of the test plan is not
hit, or when an exclusion is wrong.

Exclusions are in ``dv/coverage/exclusions.txt``, one point a line with its
reason. An exclusion may only name code that no shipped build can reach at
run time. The target fails when an excluded point is hit or when an entry
matches no point.

The cover points of the test plan are the pass kind by level, the outcome
with the record flags, the error code with its source (a descriptor check or
an AXI response), the channel of every AXI error, the deadline refusal by
pass kind and level, the queue fill with refused pushes, and early stop by
level. A descriptor error reports channel 0 in ``ERR_STATUS``, so it is
counted in the descriptor bin of the source and never in a channel bin. The
random runs hit most bins, ``validate`` hits the ALIGN error on the default
build and the MODE error on the build without three-frame mode, and the
directed tests below hit the rest.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - What it hits
   * - ``cover_axi_errors``
     - default
     - an error response on every AXI channel (RD0 to RD5, WR0 to WR4), each
       checked through the held error, the halt, the interrupt and the clear.
       The WR4 job has caps of 3, so that a split SOLVE runs
   * - ``cover_deadline_final``
     - no scratchpad
     - refusal of SOLVE0, SOLVE and FINAL at every level (caps of 3)
   * - ``cover_deadline_prop``
     - no scratchpad
     - refusal of SOLVE0 and PROP at every level (caps of 1)
   * - ``cover_deadline_zero``
     - no scratchpad
     - refusal of ZERO at the coarsest level of a four-level, a
       three-level and a two-level job, and at level 1 of a three-level
       64 x 48 job (caps of 0)

The deadline tests search the budget by bisection until each pass of the
list is the refused one, with 800 cycles of latency on every burst. A
refusal after the first pass of a level needs a pass that runs over its
nominal length, which slow memory gives on the build without the
scratchpad. A ZERO pass below the coarsest level is refused only in that
case too. The search for ZERO at level 1 therefore runs with 2,000 cycles of
latency, at which ZERO at level 2 (nominal length 1,984 cycles) waits one
latency for its reads of F(3) and another for its writes. Every job of the
search is checked against the model like any other: the flow it writes, the
record, and the deadline fields of ``CQ_STATUS`` against the deadline rule
applied at the port.

Two branches of the scheduler need an abort that lands in one cycle after a
pass boundary. The sequencer unit test reaches them with its case
``x_abort_boundary`` in every build of ``make test-seq``. A low job of two
levels, which never has a scratchpad image, is taken, and the high context is
given a descriptor during its PYR. The testbench then empties the high queue
and pulses its abort in the cycle after the boundary at which the scheduler
decided to preempt, as ``CMD.ABORT`` does when its write completes in the
boundary cycle. The low job gives up the engine with an empty batch, the abort
clears the batch count, and the grant to the high context returns
to the choice because the high context no longer takes the engine. The case
runs with each context as the high one. It checks that the high context takes
no job, that the engine goes to it and back once, that the record of the low
job counts one preemption, because the job gave up the engine at the boundary
(interface chapter, section Scheduling), with the preempted cycles that the
testbench counts, and that its passes follow the rules of a job run alone. At
the top level ``ctx_abort_race`` reaches the same window by sweeping the abort
over the cycles after each low pass end. At seeds 1 and 2, 2 of its 17 tries
land there (abort writes starting 0 and 2 cycles after the pass end), and the
low job counts 2 preemptions of 3 cycles each, which the context monitor
accepts after the abort (``make test-top``).

The case ``x_abort_batch`` of ``make test-seq`` aborts the high context
during its batch, in every build and with each context as the high one. In
its first part a low job of three or four levels runs three passes, and the
high context is given three descriptors. While the first job of that batch
is in a pass, the testbench empties the high queue, pulses the abort of the
high context and pushes two new descriptors in the next cycle. In its second
part a low job of two levels gives up the engine at its first boundary, the
abort lands in that cycle as in ``x_abort_boundary``, and one new descriptor
is pushed two cycles later, the earliest that the next APB write could push
it. The testbench's model of the batch takes the jobs queued at each
preemption, cut short by an abort of the high context, and its rule that a
low pass is followed by a preemption makes an exception for an abort of the
high context after the pass end. The case checks that the high context takes
no descriptor after the abort until the engine has returned to the low job,
that the new descriptors then run in the next preemption of the low job as
its whole batch, that an aborted job has a record with outcome aborted, and
that the low job completes with the preemptions and preempted cycles that
the testbench counts. A scheduler that keeps the count over an abort, as the
RTL did before this rule, fails the first part with both new descriptors run
in the first batch.

The third part repeats the second with equal mode at the next pick. A short
low job runs first, so that its end leaves the high context preferred. While
the second low job runs, the high context is made high and given a
descriptor. The testbench aborts it in the cycle of the give-up, and in the
cycle of the next pick it sets equal mode and pushes a new descriptor to the
high context. It checks that ``run_ctx`` shows the high context after the
offer. The testbench's own model of the table then picks the other context
of that ``run_ctx`` among the two ready contexts, which is the low context,
and the case checks that the low job resumes after the abort and that the new
high job is taken only after the record of the low job, since a job continues
in equal mode. The scheduler of the earlier RTL, which kept its preference
register when the offer was not taken, was run in a copy of the tree
(``make test-seq SEQ_BUILDS=default SEQ_CASES=x_abort_batch``).
``a_batch_abort`` of the bound checker fired in this part with
context 0 high. With the earlier checker, which dropped the note in equal
mode, ``a_batch_bound`` fired instead, because the high context started a job
in a batch of zero. With assertions switched off (``+verilator+noassert``),
the testbench's own checks failed in both runs of the part: the high context
took the new job 3 cycles after the abort, before the low job resumed, and
ran one job in a batch of zero. The deliberate-bug task ``sched:bug_prefer``
plants the old preference on a copy, and the proof rejects it.

The figures of the last ``make coverage`` run are given with the measured
results in the README, after the exclusions below. A line point is a
statement block as Verilator counts it.

.. list-table::
   :header-rows: 1

   * - Excluded
     - Reason
   * - 33 lines (62 points) of ``rtm_ram_1p`` and ``rtm_ram_1r1w``
     - constant functions of the RAM macro choice, run only at elaboration
   * - the default arms of the state cases of ``rtm_seq_job``,
       ``rtm_seq_layout`` and ``rtm_seq_sched``
     - the state registers are reset to idle and only loaded with named
       states
   * - queue bins of a refused push with an empty or a partly full queue
     - a push is refused only when the queue is full

Four cover points are planned for two contexts. The first three have their
bins for both contexts as the low context, and the SPILL bins are counted
over both:

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
   * - mode
     - each mode in effect at a job start, and each of the six changes of
       mode taking effect within a job
   * - preempted pass kind
     - the kind of the last pass before a preemption: PYR, SOLVE0, SOLVE,
       FINAL, PROP, ZERO, GRAD and a striped SOLVE. A RESTORE there is an
       illegal bin
   * - scratchpad state
     - the image at a preemption: empty in a build without the scratchpad,
       empty in a job that does not fit, empty in a fitting job, A(4), B(4),
       A(3) and B(4), and B(3), and a RESTORE of each image that was saved
   * - SPILL of a live image
     - the SPILL at a preemption copies the whole image, part of it, or
       nothing because every plane is saved. ``ctx_traffic_*`` and
       ``ctx_saved_level_start`` hit the part and ``ctx_saved_level2`` the
       SPILL of nothing

Two cover points are planned for two chains. Their covergroups exist only in
two-chain builds, so the one-chain builds add no unhit bins.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
   * - division of an iterating pass's level
     - chain 0 alone (8 columns or fewer, or a core of one chain empty),
       a cut at exactly W/2, a cut above W/2, a striped level with every
       stripe split, and a striped level with a stripe on chain 0 alone.
       SOLVE0 and FINAL at a split level (the joiner), and a FINAL whose
       chains take ranges of unequal width and lag by part of a row
   * - WR4 at the port
     - level 1, level 2, levels 3 and 4 (in memory, so in the build without
       the scratchpad), and a striped level

Code that no shipped build elaborates (a generate branch of an unused
parameter value) has no point in any data file and is not counted.

Formal proofs
-------------

Properties are written as immediate assertions for Yosys and again as
concurrent checkers that the simulations bind (``rtl/sva.f``). Verilator
copies every signal that a concurrent assertion samples at each time step, so
a checker that compares with one word of its model queue reads that word
through a net of its own, marked ``public_flat_rd`` to keep Verilator from
folding it into the property and copying the whole queue.

At the first edge after a reset of one clock ``rst_n`` is already high, and a
past sample is the state from before the reset edge, which is the power-up
contents or the traffic that the reset cut. A checker property that compares
with a past value at the top of an implication (``$past``, ``$stable``) is
therefore disabled while ``running_reg``, the level of ``rst_n`` at the
previous edge, is low. ``a_switch_boundary`` indexes the owner two edges
back and also skips the second edge. A ``$past`` or ``$stable`` in the
consequent of ``|=>`` refers to the cycle of the antecedent, and an attempt
that starts at a reset edge is disabled, so those properties need no such
guard. The quiet AXI port after reset (``a_reset_quiet`` of ``rtm_dma_sva``)
and the absence of scratchpad responses (``a_no_resp_in_reset`` of
``rtm_spad_sva``) are checked at every edge that follows an edge sampling
``rst_n`` low (``resetting_reg``), whatever the level of ``rst_n`` at the edge
checked, so a reset of one clock exercises them too. The DMA streams are
checked only from the second cycle of reset (``a_reset_streams`` of
``rtm_dma_path_sva``), because the microarchitecture chapter does not give
their state in the first cycle after a reset of one clock. ``running_reg``
and ``resetting_reg`` start cleared, so the first edge of a simulation is
taken neither as a clock of operation nor as following a reset edge. The
checker registers that keep design state for the next clock are cleared or
gated by ``rst_n``.

The checkers bound inside a solver chain (``rtm_iter_tail_sva``,
``rtm_iter_chain_sva``, ``rtm_iter_hold_sva``, ``rtm_iter_stage_sva``,
``rtm_iter_stage_order_sva``, ``rtm_iter_stage_hold_sva`` and the
``rtm_fifo_sva`` of its FIFOs) check nothing before the first edge that
samples their own ``rst_n`` low (``reset_seen_reg``, which starts cleared).
A chain of a two-chain build takes its reset, clear and restart from flops of
``rtm_iter``, which power up at either level, so at the first edge of a
simulation its pins can show it out of reset while its state is still the
power-up contents. ``rtm_fifo_sva`` is bound to every FIFO of the design, and
for a FIFO whose reset comes from a port the first edge is disabled by its
``rst_n`` anyway.

``make formal`` runs every task of the table below except those of
``FORMAL_LONG_RUNS``, which ``make formal-long`` runs outside ``make ci`` so
that CI fits its time on two cores. Nine of them take 5 to 25 minutes each under load (``sched:image``,
``sched:restore``, ``sched:cover_image``, ``iter_chain:stall``,
``iter_chain:stall_cover``, ``iter_chain:bug_shift``,
``dma:copy_switch_cover``, ``iter_pair:final`` and ``iter_pair:solve``). The other four, ``sched:batch``,
``sched:return``, ``sched:cover`` and ``sched:bug_restore``, take 1 to 27
minutes, and ``sched:return``, which proves in 44 s when run alone, did not
finish within the 30-minute limit in one CI run. The last twelve,
``iter_pair:cover``, ``iter_pair:route_final``, ``iter_pair:route_solve``,
``iter_pair:final_w10`` to ``final_w16``, ``iter_pair:stages_final``,
``iter_pair:stages_solve`` and ``iter_chain:w10h3``, take about a minute each
and run there only to keep the CPU time of CI on two cores within its limit.
So do ``iter_stage:w6h3``, ``iter_stage:w5h4`` and ``iter_chain:w8h2``, the
larger sizes of the control proofs, whose properties ``make formal`` proves at
4 x 2 and 4 x 3 pixels. Run ``make formal-long`` after every change of the
scheduler, the solver stage or chains or the DMA copy path.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Depth
   * - ``fifo:flop``, ``fifo:ram``
     - nothing lost, duplicated or reordered, count, full and empty
     - unbounded (PDR)
   * - ``slice:prove``, ``slice:cover``
     - the read stream slice of the DMA loses, duplicates and reorders no
       beat, shows valid and ready from its occupancy, holds the beat on
       offer and is never full after a cycle with ready high. The ready of
       the consumer reaches only its valid, its ready and its read pointer.
     - unbounded (PDR), cover at 8 steps
   * - ``pack:prove``
     - unpack then pack is the identity on rows of 1 to 12 pixels
     - unbounded (PDR), 8-bit pixels
   * - ``pack:bmc_wide``
     - the same at 64-bit pixels
     - bounded, 16 steps
   * - ``pack:two_prove``, ``two_prove8``, ``two_wide``, ``two_cover``
     - the two-pixel unpack (``TWO`` = 1) sends each beat two lanes at a
       time in order, a lone pixel at the end of an odd row with the upper
       half zero, ``eol`` and ``eof`` on the transfer of the row's and the
       frame's last pixel, holds its output under backpressure, and is
       ready for the next beat in the cycle the last pair of a beat leaves
     - unbounded (PDR) at 4 and 8 pixels a beat, bounded 16 steps at 64-bit
       pixels, rows of 1 to 11 pixels, covers at 24 steps
   * - ``iter_stage:w4h2`` to ``w6h3``, ``centre``
     - rows leave a stage in order, once each, after the row below entered
     - unbounded, at four fixed sizes (``w5h4`` and ``w6h3`` in
       ``make formal-long``)
   * - ``dma:window``
     - every AW burst of a write channel lies inside the window of its
       command (base, row bytes, rows, stride), and every scratchpad write
       lies inside it and below ``SPAD_KIB``
     - unbounded (k-induction, 4 steps), rows of up to 128 bytes,
       ``SPAD_KIB=32``
   * - ``dma:window_wr4``, ``dma:write_wr4``
     - the properties of ``dma:window`` and ``dma:write`` with WR3 and WR4
       as the write channels under proof in place of WR0 and WR1
     - unbounded (k-induction, 4 steps) and bounded, 20 steps
   * - ``dma:route``
     - every read beat reaches the stream of its ID, in arrival order, none
       is lost without an abort or an error response, and stray beats reach
       no stream. The register slices of RD0 and RD1 fill their second entry
       only after a cycle with ready low, and a channel is busy while its
       stream shows a beat.
     - bounded, 16 steps, read channels only
   * - ``dma:drain``
     - after an abort, ``drained`` follows at most 4 cycles after memory
       and the scratchpad have answered every request
     - bounded, 16 steps
   * - ``dma:ready``
     - RREADY and BREADY high out of reset, no W before its AW, no valid or
       ready at the AXI port and no channel busy in the cycle after every
       edge that samples ``rst_n`` low, no valid or ready on the streams from
       the second cycle of reset, and no scratchpad request while ``rst_n`` is
       low
     - bounded, 20 steps
   * - ``dma:read``, ``read_legal``, ``write``, ``write_legal``
     - outstanding burst limits, with stray responses and without
     - bounded, 20 steps, read or write channels only
   * - ``dma:cover``
     - full read and write limits, a stray beat, a scratchpad read and
       write, a whole read job on its stream, and ``drained`` after an abort
       with reads and writes in flight
     - reached within 16 steps
   * - ``dma:limit_prove``
     - at most 16 read bursts outstanding at the AXI port, counted by the
       harness from the AR handshakes and the R last beats, and no ARVALID
       while 16 are outstanding unless an R last is taken in the same cycle
     - unbounded (k-induction, smtbmc yices, 2 steps), six read channels,
       FIFOs of 64 beats, rows of up to 512 bytes
   * - ``dma:walk_rd``, ``walk_wr``, ``walk_wr_long``
     - every AR of RD5 and every AW of WR3 is the next burst of the walk of
       its command, with the address and length that the harness computes
       from the command fields, inside one 4 KiB page, and every W beat of
       WR3 carries the byte strobes of its place in the row
     - bounded, 16, 14 and 21 steps
   * - ``dma:walk_wr4``, ``walk_wr4_cover``
     - the walk of ``dma:walk_wr`` on WR4, with ID 10 and bit 4 from
       ``id_context``
     - bounded, 14 steps, cover reached within 14 steps
   * - ``dma:ids``
     - every AR and AW of a command carries its channel number as ID, for
       each of the eleven channels
     - unbounded (PDR)
   * - ``dma:limit_cover``, ``walk_cover``, ``walk_wr_cover``,
       ``walk_wr_long_cover``, ``ids_cover``
     - 16 reads outstanding and the next AR after an R last, a 16-beat burst
       in the last row and the last burst of a command of the most rows that
       each walk task allows, and a burst of each of the eleven IDs
     - reached within 24, 16, 14, 21 and 10 steps
   * - ``dma:copy_spill``, ``dma:copy_restore``
     - with ``copy`` driven by the harness, every beat that enters RD5
       (RD4) during a copy is written on WR0 (WR1) in arrival order,
       exactly once, no other beat is written there, and no beat is left
       between the channels once the copy has ended. Stray responses of
       either context reach neither channel. See Copy path.
     - bounded, 20 steps (SPILL, segments of 2 beats) and 18 steps
       (RESTORE, segments of 4 beats), no abort and no error response
   * - ``dma:copy_hidden``
     - while ``copy`` is set, the datapath sees no valid on RD4 and RD5 and
       no ready on WR0 and WR1
     - bounded, 16 steps, with datapath passes between copies, aborts and
       error responses
   * - ``dma:copy_axi``
     - with ``copy`` set or not: at most 2 read and 2 write bursts
       outstanding, no W before its AW, bit 4 of every AR and AW ID equal
       to ``id_context``, and while ``copy`` is set AR only for RD4 and RD5
       and AW only for WR0 and WR1
     - bounded, 16 steps, the harness of ``dma:copy_hidden``
   * - ``dma:copy_drain``, ``dma:copy_cover``, ``dma:copy_switch_cover``
     - under a fair memory, a copy ends within 24 cycles of its last
       command. The covers reach the end of a SPILL and of a RESTORE of both
       segments, both segments writing in one cycle, and a copy after a
       change of context.
     - bounded, 32 steps, covers reached at steps 19 and 22
   * - ``dma:limit_context``, ``limit_context_cover``
     - the outstanding read limit, ARVALID held at the limit and the
       context bit of every AR, with ``id_context`` changing between passes
     - bounded, 18 steps at a limit of 2 bursts, cover reached within 16
       steps
   * - ``dma:bug_copy_order``, ``bug_copy_hidden``, ``bug_copy_axi``,
       ``bug_copy_drain``, ``bug_limit_context``
     - each copy path task and the changing-context limit task rejects a
       copy of the DMA with a deliberate test bug (see Copy path)
     - bounded, expected to fail
   * - ``spad:prove``, ``spad:cover``
     - each bank serves exactly its oldest request that heads its channel,
       by handshake cycle and then channel, at most one a cycle, every
       request within 2 x channels - 1 cycles of its handshake, and a waiting
       channel is refused at most 2 x channels - 2 cycles in a row. The
       harness counts the age of each request itself. Both bounds are
       reached.
     - unbounded (k-induction, smtbmc bitwuzla, 3 steps), four channels on
       two banks (bounds 7 and 6), cover at 12 steps
   * - ``spad:prove_full``, ``spad:cover_full``
     - the same at the eleven channels and four banks of the design (bounds
       21 and 20)
     - not run by ``make formal``. In trials on a shared machine the
       induction step gave no answer in 60 minutes and the cover none at
       step 21 in 38 minutes, both with ten channels. The bounds of eleven
       channels are checked by the
       assertions ``a_served`` and ``a_fair`` of the scratchpad checker in
       every simulation.
   * - ``spad:resp``, ``spad:resp_cover``
     - every served read returns exactly once, to the channel that asked,
       3 cycles after its grant, no response comes without a request, and
       a channel has at most ``RTM_SPAD_RD_OUT`` reads in flight
     - unbounded (PDR), ``SPAD_KIB=32``, cover at 8 steps
   * - ``csr:queues``, ``csr:fields``, ``csr:queues_ctx1``,
       ``csr:fields_ctx1``, ``csr:cover``
     - descriptors leave in push order, each once, a push into a full queue is
       refused with ``PSLVERR`` and the overflow bits and leaves the queue
       unchanged, records are shown and popped in completion order, and a pop
       of an empty queue changes nothing. One arbitrary entry of each queue
       is followed (its tag, or its AXI attributes and clamp
       count in ``csr:fields``). The APB master follows the protocol (an
       access phase after a setup phase or a wait state, with the address
       held), and the read decode is proved to see the address of the
       transfer. The ``_ctx1`` tasks follow page 1 and the others page 0,
       and every task checks the global registers as read from both pages.
     - unbounded (k-induction, smtbmc yices, 4 steps), cover at 40 steps
   * - ``seq:windows``, ``seq:windows_nopost``, ``seq:cover``
     - every channel command of a pass lies in the buffer of its plane, with
       the plane's stride and no more than its rows (for segment A of a copy,
       the whole block or its du plane alone), for every pass kind and
       level of jobs up to 40 x 12 pixels, with and without the scratchpad
       and the post option, and for every stripe window of a build with 2
       stages and 8-pixel lines. The proof covers ``rtm_seq_pass`` and
       ``rtm_seq_window`` and takes the layout from the memory layout
       formulas, so ``rtm_seq_layout`` is checked against the same formulas
       in simulation only.
     - unbounded (k-induction, 14 steps), cover at 16 steps
   * - ``iter_chain:w4h2``, ``w4h3``, ``w8h2``, ``w8h3``, ``w10h3``,
       ``iter_chain:cover``
     - in two chained stages, the first hands the second whole rows, each
       once, and the second emits its rows in order, each once, after the
       first has handed over the row below. The second stage centres each
       pixel on the value the first handed over for it in the same pass, and
       both have emitted the frame within two stage lags of flush enables.
       The first stage's updated value is cut to a free value, because the
       hand-off must hold for any value and the cut removes the multipliers.
     - bounded, 64, 72 and 80 steps at 4 x 2, 4 x 3 and 8 x 2 pixels, and
       90 and 100 steps at 8 x 3 and 10 x 3 pixels with ``LINE_W=10``, the
       chain ranges of the 14 x 3 ``iter_pair`` tasks (43 s and 61 s of CPU
       time; ``w8h2`` and ``w10h3`` in ``make formal-long``). Cover at 90
       steps (a whole 4 x 2 frame leaves the second stage at step 57)
   * - ``iter_chain:stall``, ``iter_chain:stall_cover``
     - the same with the enable of both stages free in every clock, so the
       chain can stall at any time. The value handed over is marked, a one
       for the followed pixel and a zero otherwise, and the second stage must
       show the one at the followed place and a zero at every other pixel it
       emits (see Stage hand-off).
     - unbounded (PDR), 4 x 2 pixels, ``LINE_W=8``, 380 s and 543 s of CPU
       time in two runs at a load average of 11 to 13. Cover at 80 steps (a
       whole frame leaves the second stage after 16 stall clocks at step 76)
   * - ``iter_hold:stage``
     - in a clock with the stage's registered enable (``en_reg``) low and
       neither reset nor restart, every other register, every line word and
       every output keeps its value, and the line buffer is neither written
       nor read. ``en_reg`` follows ``en_next``.
     - unbounded (k-induction, smtbmc bitwuzla, 2 steps), ``LINE_W=4``,
       ``DIM_W=4``, 6 s
   * - ``iter_hold:chain``
     - the same for both stages of a chain, and in a clock with the chain
       enable (``advance_reg``) low outside a bypass pass and without reset,
       clear or pass start, the pass configuration, the head and tail
       counters, the head pipeline and every register and word of the
       gradient delay buffer keep their values. The delay buffer is neither
       written nor read, no pixel leaves the input FIFO, no record enters the
       output FIFO and none enters the accumulator. ``advance_reg`` follows
       ``advance_next``, like the enable of every stage.
     - unbounded (k-induction, smtbmc bitwuzla, 2 steps), ``STAGES=2``,
       ``CHAIN_W=4``, 24 s
   * - ``iter_pair:final``, ``iter_pair:solve``
     - a two-chain unit in a split FINAL or SOLVE pass of 14 x 3 pixels,
       every stream stalling at most one clock in a row, never goes 81
       clocks without a transfer before its last record (see Solver pair)
     - bounded, 140 steps, which does not reach the end of the pass.
       785 s and 1,384 s at a load average of about 8 on 8 cores, in
       ``make formal-long``
   * - ``iter_pair:final_tall``, ``solve_tall``, ``final_skew``,
       ``solve_skew``
     - the same and the end of the pass within ``PASS_MAX`` clocks, at
       fixed rates: 14 x 8 pixels with ``m_rec`` taking every second clock
       (FINAL ends at step 313, SOLVE at 217), and the 9 x 19 passes
       of the widest skew, FINAL at full rate and SOLVE with ``m_rec``
       taking every second clock (ends at steps 277 and 391)
     - bounded, 322, 227, 287 and 402 steps (the whole pass), one fixed
       environment each, ``abc bmc3``, 4 to 7 s each
   * - ``iter_pair:final_w10`` to ``final_w16``
     - the same and the row flags, in FINAL passes of 19 rows at full rate
       at widths of 10, 11, 12, 13, 15 and 16 columns
     - bounded, 19 x W + 122 steps (the whole pass), one fixed environment
       each, ``abc bmc3``, 7 to 9 s each, in ``make formal-long``
   * - ``iter_pair:route_final``, ``route_solve``
     - row flags of both lanes, the gradient of every record's own place on
       ``m_rec``, each chain fed its own columns, and the end of the pass,
       at full rate with a mix of one and two pixels a transfer
     - bounded, 147 steps (the whole pass), 45 s each, in ``make formal-long``
   * - ``iter_pair:cover``
     - the joiner waiting on chain 1 while chain 0's output FIFO fills, a
       halo pixel written into both chains, and a pass ending after stalls
     - covers reached at steps 9 (both halo covers), 102 (joiner) and 132
       (end after stalls), 99 s, in ``make formal-long``
   * - ``iter_pair:hold``, ``iter_pair:bug_hold``
     - no record and no change sum leave between the reset and a pass
       started four clocks later, and a copy of ``rtm_iter`` whose joiner
       takes chain 0's record in its hold clock is rejected (see Solver pair)
     - bounded, 14 steps, smtbmc yices, 12 s, and expected to fail,
       ``a_quiet_before_start`` at step 2, 12 s
   * - ``iter_pair:bug_depth``
     - the progress check rejects a copy of ``rtm_iter`` with pair queues
       too shallow for the skew (see Solver pair)
     - bounded, expected to fail, ``a_no_deadlock`` at step 188, ``abc
       bmc3``, 9 s
   * - ``iter_pair:chain_feed``
     - one chain, its stages cut out, feeds its first stage as the
       harnesses of ``iter_stage`` and ``iter_chain`` do, for any input
       stalls, record ready and range of 1 to ``CHAIN_W`` columns (see
       Solver pair)
     - unbounded (k-induction, smtbmc yices, 3 steps), ``STAGES=2``,
       ``CHAIN_W=10``, 9 to 40 s on a loaded machine
   * - ``iter_pair:start_final``, ``start_solve``
     - in a split FINAL or SOLVE pass of 14 x 3 pixels with free stalls,
       both chains are driven as ``iter_pair:chain_feed`` assumes: each is
       started before its first enable on a range that fits, its range then
       holds, and its enable is low in the clock of its own restart
     - unbounded (PDR), 16 s and 11 s
   * - ``iter_pair:stages_final``, ``stages_solve``
     - the feed and the stream of every stage checked directly on both
       chains, with the place codes: each first stage takes the du of its
       own frame column and centres its output on it, and every stage
       emits whole rows, each once, after the pixel below and to the right
     - bounded, 147 steps (a whole 14 x 3 pass at full rate with a mix of
       one and two pixels a transfer), 84 s and 74 s, in
       ``make formal-long``
   * - ``iter_pair:bug_lead``, ``iter_pair:bug_feed``
     - the feed checks reject a copy of ``rtm_iter_chain`` whose first
       stage takes du one lead register early, and one whose head sets the
       row flag only at the frame end (in the chain harness without the
       induction assertions)
     - bounded, expected to fail, ``a_in_place`` at step 25 (22 s) and
       ``a_row_length`` at step 17 (1 s)
   * - ``equiv.sby`` tasks ``m24``, ``m11`` (``make mutants``),
       ``iter_cover``
     - the solver chain with mutant M24 or M11 gives the same outputs as the
       original from one reset on (see Mutants)
     - unbounded (k-induction, 1 step), ``STAGES=1``, ``CHAIN_W=8``, cover at
       24 steps run by hand
   * - ``equiv.sby`` tasks ``m21_1`` to ``m21_10`` (``make mutants``),
       ``grad_cover``
     - the gradient unit with mutant M21 gives the same outputs as the
       original from one reset on, for any inputs (see Mutants)
     - unbounded (k-induction, 1 step, in ten cases), ``LINE_W=4``, cover at
       50 steps run by hand
   * - ``equiv:grad_bug``
     - the gradient unit miter rejects a copy with a deliberate test bug (see
       Mutants)
     - bounded, 3 steps, expected to fail
   * - ``sched:switch``
     - the engine changes context only at a pass boundary with nothing
       outstanding, and a preempted job resumes before its context takes a
       new descriptor (see Context scheduler)
     - unbounded (PDR)
   * - ``sched:image``, ``sched:restore``
     - no pass of one context starts while a live scratchpad image of the
       other is not saved, and a job runs a RESTORE before any other pass
       once the other context has run a pass over its live image
     - unbounded (PDR)
   * - ``sched:batch``, ``sched:return``
     - the batch of the high context is bounded by its queued jobs and its
       preempted job and ends at an abort of the high context, the low job
       launches a pass between two preemptions, and a returning job launches
       its next pass within 64 cycles outside its RESTORE
     - unbounded (PDR)
   * - ``sched:cover``, ``sched:cover_image``
     - every kind of preemption and return, a batch of two, and the abort
       cases at the copy decision, at the grant and during a batch
     - reached within 40 and 56 steps
   * - ``sched:bug_boundary``, ``bug_take``, ``bug_spill``, ``bug_restore``,
       ``bug_count``, ``bug_allow``, ``bug_close``
     - each scheduler proof rejects a copy with a deliberate test bug (see
       Context scheduler)
     - unbounded (PDR), expected to fail

Each task keeps the fastest engine of those tried on the same harness,
properties and depth that gives the same verdict, compared one task at a
time on an otherwise quiet machine of 8 cores. The times in the table above
are the process times of SymbiYosys as printed by ``make formal
FORMAL_JOBS=1`` with ``FORMAL_RUNS`` set to the task. On the fixed
environment of the ``iter_pair`` rate tasks ``abc bmc3`` needs no SAT call,
and ``iter_pair:bug_depth`` on the same flow still fails at step 188, which
shows that the property is checked. ``abc pdr`` cannot run on
``spad:prove``, because the model keeps undefined bits. Every other engine
tried on the following tasks was slower or gave no answer within 60 to
120 s:

.. list-table::
   :header-rows: 1

   * - Task
     - Engine kept, CPU time alone
     - Slower or without an answer
   * - ``dma:copy_restore``
     - ``abc scorr; bmc3``, 167 s
     - ``bmc3`` with Glucose, CaDiCaL or Satoko, without ``scorr``, with
       ``dc2`` after ``scorr``, with ``scorr -F 2``
   * - ``dma:copy_cover``, ``dma:limit_context_cover``
     - smtbmc yices 74 s, smtbmc boolector 63 s
     - the two other SMT solvers
   * - ``seq:windows``
     - smtbmc bitwuzla, 52 s
     - yices, boolector
   * - ``pack:bmc_wide``
     - ``abc bmc3``, 44 to 49 s
     - ``scorr`` ahead of it (same time), smtbmc with each solver
   * - ``iter_chain:w8h3``
     - ``abc bmc3``, 36 s
     - ``scorr`` ahead of it, smtbmc yices
   * - ``spad:prove``, ``csr:*``
     - smtbmc bitwuzla 6 s, smtbmc yices 6 to 14 s
     - boolector, and the other SMT solver (up to 109 s)

The DMA harness (``formal/dma/rtm_dma_fv.sv``) instantiates the DMA with
the scratchpad and drives both of its ports. Commands go to read channels 0
and 1 and write channels 0 and 1, in either target, with two rows at most,
``copy`` held low, FIFOs of 16 beats (the least the channel credit counters
allow) and two bursts outstanding in each direction. The read tasks and ``dma:route`` give
commands to the read channels only, and the write tasks to the write
channels only. Memory answers in order within an ID and in any order across
IDs, with any delay, error responses and stray IDs. The scratchpad accepts
with any delay and answers the reads of a channel in order, at any delay,
with at most ``RTM_SPAD_RD_OUT`` in flight. Read beats carry their channel
and arrival number in byte 0, so the streams can be checked without a data
model. The window and route properties are also bound
as concurrent checkers in every simulation (``rtm_dma_path_sva``). In
simulation, the scratchpad bound is the port's 512 KiB, because the DMA does
not know ``SPAD_KIB``.

The bounded tasks of this harness run with rows of up to 64 bytes, so a
burst has at most 2 beats and a job at most 4 beats. A read FIFO never holds
more than one job, because a channel takes its next command only after its
stream has taken the last beat of the one before. The cover ``c_full_job``
delivers the last beat of a whole job on read channel 0, whose stream leaves
through a register slice as that of channel 1 does, at step 11. Every
bounded depth therefore covers the longest burst of the harness and a full
FIFO.

The burst harness (``formal/dma/rtm_dma_burst_fv.sv``) checks the DMA at
its ports. It counts bursts and walks commands in its own registers, from
the command fields and the AXI handshakes. Only the helper invariants of the
limit proof read signals inside the DMA. The scratchpad is never addressed.

In ``dma:limit_prove``, commands go to any of the six read channels, with
the default limit of 16 read bursts and the default FIFOs of 64 beats. Rows
have up to 512 bytes and start on 512-byte boundaries, so every burst of a
command is one whole row. Memory takes AR at any time and returns R for any
ID with a burst outstanding, in any order across IDs, with RLAST on the last
beat of the oldest burst of the ID, any response code and any delay, and an
abort can come at any time. A channel gets a new command only when it is
idle and memory owes it nothing, and no command follows an abort or an error
response.

The limit alone is not inductive, because the induction step may start the
DMA's own burst counters at any value. The task therefore asserts the
invariants below beside the limit, and each of them is proved with it, none
assumed.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Invariant
   * - ``a_dma_out_limit``
     - the DMA's count of read bursts (``rd_out_reg`` of ``rtm_dma_resp``) is
       at most 16
   * - ``a_dma_out``
     - that count equals the harness count at the port, plus the bursts in
       the AR skid buffer, plus one while the registered R beat is a last
       beat
   * - ``a_id_out``
     - the DMA's count of each ID (``rd_cnt_reg``) equals the harness count
       of the ID, plus one while the registered R beat is the last beat of a
       burst of that ID
   * - ``a_id_out_sum``
     - the harness counts of the six IDs add up to its total
   * - ``a_ar_out_id``, ``a_ar_skid_id``
     - a burst in the AR skid buffer carries the ID of a read channel
   * - ``a_r_held``
     - the registered R beat matches an outstanding burst, so the DMA never
       takes it for a stray

The DMA counts a burst from its arbitration and an R last one cycle after
the port, from its registered R beat, which is why the skid buffer and the
registered beat appear in the sums. With these invariants the induction
closes at 2 steps, in 9 s of CPU time in ``make formal``. Without them, a
run by hand of the same task at 8 steps failed its induction step on
``a_ar_held`` after 453 s. The credit counters of the channels need no
invariant, because the DMA holds AR on its own burst count alone. The
invariants name no signal of a read channel, so the task does not depend on
which channels have a register slice. Like those of ``dma:window``, they are
formal only, and the simulations check the limit itself with
``rtm_dma_resp_sva`` and ``rtm_dma_burst_sva``.

On a copy of the DMA whose AR arbitration admits a 17th burst (``<=``
instead of ``<`` against ``MAX_RD_OUT``), the induction step of
``dma:limit_prove`` failed on ``a_dma_out_limit``, in a run by hand. Its base
case covers only 2 steps from reset, so such a failure comes without a trace
from reset. The bounded task ``dma:limit`` stays in the file for that trace.
It runs the same harness at bit level with ``abc bmc3`` to 24 steps, on read
channels 0 and 5 with FIFOs of 16 beats and rows of up to 64 bytes. Two
channels are needed there, because one channel alone is held at 16 bursts by
its own FIFO. ``make formal`` runs ``dma:limit_prove`` in its place.

The cover task ``dma:limit_cover`` runs the same harness with
``LIMIT_REACH=1``, which steers memory toward the scenario of the covers.
Memory takes every AR at once, returns no R before 16 reads are outstanding
and then answers OKAY only, and commands have rows of one beat and at most
16 rows. The bursts are still issued and held back by the DMA, so
``c_rd_full`` (16 outstanding reads at step 20) and ``c_ar_after_full``
(the next AR after an R last at step 23) show the limit reached and released
through the design, and 24 steps hold the full limit and the next burst.
Both covers are reached at the same steps as with unrestricted memory.
The assertions of the limit are
proved by ``dma:limit_prove`` with unrestricted memory.

The walk tasks give one command to RD5 or WR3 (ID 9), with any 32-byte
aligned base and stride and a window that ends inside 4 GiB. The harness
walks the command as the interface specification defines it: row y starts at
``base + y * stride``, and each burst is 16 beats long or shorter where the
row ends or the next 4 KiB page begins. Every AR or AW must be the next
burst of that walk, and on WR3 every W beat must set all byte strobes except
above the row's end on its last beat. Memory takes every AR, AW and W at
once, the stream of WR3 offers a beat in every cycle that the command still
owes one, and no response returns. The read FIFO of ``dma:walk_rd`` holds 64
beats (the default), so a command of three rows of 15 to 17 beats (480 to
544 bytes) issues every burst without an answer, and no write walk has more
than the 16 bursts that may wait for a response.

.. list-table::
   :header-rows: 1

   * - Task
     - Commands
     - Depth and reason
   * - ``dma:walk_rd``
     - RD5, 1 to 3 rows of 480 to 544 bytes
     - 16 steps. The last burst of a three-row command and a 16-beat burst
       in its third row are reached at step 6, so a command given in the
       first 10 steps is walked to its end.
   * - ``dma:walk_wr``
     - WR3, 1 to 3 rows of 1 to 64 bytes
     - 14 steps. The last burst of a three-row command is reached at step
       6.
   * - ``dma:walk_wr_long``
     - WR3, one row of 480 to 512 bytes
     - 21 steps. An AW waits until its whole burst is in the FIFO, so the
       16-beat burst of a 512-byte row leaves at step 19, after
       16 stream beats.

A write walk of three rows of 16 beats needs 48 stream beats, about 55
steps. The BMC of WR3 with such rows needed 30 s or more for each step after
the first AW and had spent 109 s by step 22, so three long write rows are
left to simulation. The walks also run with memory at full rate only. With
free AR and AW ready the BMC about doubled its time with each step from step
8 on and spent 176 s on step 10 alone, before any third row. PDR did not
finish the read walk within 10 minutes of wall time on the loaded machine.
Before the helper invariants were added, PDR did not finish the limit
either, on an earlier form of the harness or with ``scorr`` ahead of it, and
the second run had reached frame 17 when it was stopped after 10 minutes.

In ``dma:ids``, one command goes to any of the eleven channels, with up to two
rows of 64 bytes and no response from memory, and every AR and AW must carry
the command's channel number as its ID. The cover task reaches a burst of
each ID within 10 steps.

The burst checker (``rtm_dma_burst_sva``) repeats these properties for all
eleven channels in ``make test-dma``, where memory stalls at random and
answers with errors and stray IDs. It walks every command that a channel
accepts and compares each AR and AW with the next burst, checks the page
rule and the ID ranges of AR and AW, requires a channel to have issued its
whole walk before ``ch_busy`` falls (unless an abort or an error response
came since the last ``clear``), checks the byte strobes of every W beat
before an abort or an error response, and holds ARVALID low while 16 reads
are outstanding. It is not bound in the top-level tests.

The burst proofs still leave these gaps:

* The memory of the limit proof answers only bursts that are outstanding,
  so the limit under stray responses is proved only by ``dma:read``, at a
  limit of two bursts and to 20 steps, and checked in simulation. That
  memory also ends a burst after as many beats as a row has, which the walk
  tasks and the simulation checker confirm but the limit proof does not.
* The formal walks cover RD5 and WR3 at full memory rate, and the write walk
  reaches three rows only when they are short. Stalls, the other channels
  and three rows of 16-beat writes are checked in simulation only.
* A formal walk ends without responses, so ``ch_busy`` after the last
  response and the scratchpad addresses of a walk are not covered by these
  tasks.
* ``dma:ids`` takes one command a run, so two channels at once are checked
  by the simulation checker only.
* ``dma:limit_cover`` reaches the limit with memory that returns nothing
  before 16 reads are out, so no formal cover shows the limit reached while
  R beats are returning.

The DMA checker (``rtm_dma_sva``) counts the beats held in each register
slice of RD0 to RD3. It checks that a slice holds at most two beats,
shows valid exactly when it holds one, takes no beat while full, and is never
full in the cycle after a cycle with ready high, so that a consumer that
keeps ready high gets one beat a clock. The case ``throughput`` of
``make test-dma`` runs each of these channels alone on memory without stalls
and requires 2,048 stream beats in 2,048 cycles. Its first stream beat must
follow its first R beat exactly one cycle later than on RD4, which has no
slice.

Every instance of ``rtm_dma_slice`` also carries a checker of its own
(``rtm_dma_slice_sva``), which keeps a model queue of two beats. It checks
the occupancy against valid and ready, that the beat on offer holds until it
is taken, that every beat leaves once and in push order, and that ready is
high in the cycle after a cycle with the consumer ready. The same properties
are proved on the slice alone (``slice:prove``) with a harness that follows
two arbitrary beats, as the FIFO proof does. Before that proof, the script
of the task elaborates the slice by itself and fails unless the consumer
ready reaches, through logic without a register, exactly three flops, which
must be the valid, the ready and the read pointer. ``slice:cover`` reaches a
full slice, a beat taken from a full slice, both followed beats leaving, and
three cycles in a row with a beat in and a beat out.

Two tasks run on a copy of the slice with a deliberate test bug that the
task plants with ``sed``, as for the stage hold proof below. The product is
never changed.

.. list-table::
   :header-rows: 1

   * - Task
     - Deliberate test bug in the copy of ``rtm_dma_slice``
     - Expected result
   * - ``slice:bug_ready``
     - ready stays high when the second entry is written
     - ``a_depth`` fails with a counterexample
   * - ``slice:bug_entry``
     - the free entry is also written on a pop, which loses no beat but puts
       the consumer ready on the enable of the entry
     - the flop list check stops the run and names ``entry0_reg``

``make test-dma DMA_UNIT_BLOCK=1`` runs the same cases on the layout build
of ``rtm_dma``, with the channels built from their source at their defaults
and the slices of RD0 to RD3 placed in ``rtm_dma``, as the hard blocks of
the layout have them. It is not part of ``make ci``.

The testbench builds ``rtm_dma`` with ``CHAINS`` = 2. WR4 takes part in every
random case like the other channels, and six cases aim at it. ``b_error_wr4``,
``b_error_wr4_row_end`` and ``b_error_wr4_then_wr0`` answer a WR4 burst with
SLVERR or DECERR and require ``err_channel`` 10 and the burst's address.
``abort_wr4_busy`` aborts a split SOLVE pattern (RD4, RD5, WR1 and WR4) while
WR4 has bursts outstanding. ``stray_b_on_aw_wr4`` sends a stray B of ID 10 in
the cycle of the AW handshake of WR4's only burst, and
``wr4_both_contexts`` requires AW IDs 10 and 26 in the two contexts, with
stray B responses of the other context's ID 10 while WR4 has bursts
outstanding. ``split_solve_rate`` takes du and G in the pixel order of a
SOLVE pass at 200 cycles of latency and 30% R stalls, and requires the DMA to
fill at least 98% of the cycles in which the memory could send an R beat.
Under the layout build, whose FIFOs are 64 beats, that case prints its rate
without checking it.

The DMA tasks were timed with ``make formal`` on the DMA tasks alone, two
at a time (``FORMAL_JOBS=2``), on a machine of 8 cores whose load average
was 13 to 16 during the run. The times are the process times that
SymbiYosys reports in each task's log, so they include the children of the
task, not the wall-clock seconds that the summary of ``make formal`` prints.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - CPU time
   * - ``dma:cover``
     - smtbmc boolector
     - 176 s
   * - ``dma:route``
     - abc scorr, bmc3
     - 133 s
   * - ``dma:write``
     - abc scorr, bmc3
     - 103 s
   * - ``dma:limit_cover``
     - smtbmc boolector
     - 97 s
   * - ``dma:walk_wr_long``
     - abc scorr, bmc3
     - 78 s
   * - ``dma:window``
     - smtbmc bitwuzla
     - 74 s
   * - ``dma:read``
     - abc scorr, bmc3
     - 70 s
   * - ``dma:walk_wr_long_cover``
     - smtbmc boolector
     - 63 s
   * - ``dma:write_legal``
     - abc bmc3
     - 47 s
   * - ``dma:read_legal``
     - abc scorr, bmc3
     - 47 s
   * - ``dma:walk_rd``
     - abc scorr, bmc3
     - 44 s
   * - ``dma:drain``
     - abc bmc3
     - 42 s
   * - ``dma:ready``
     - abc bmc3
     - 40 s
   * - ``dma:walk_wr``
     - abc bmc3
     - 38 s
   * - ``dma:ids_cover``
     - smtbmc yices
     - 14 s
   * - ``dma:ids``
     - abc pdr
     - 14 s
   * - ``dma:walk_wr_cover``
     - smtbmc boolector
     - 11 s
   * - ``dma:limit_prove``
     - smtbmc yices
     - 9 s
   * - ``dma:walk_cover``
     - smtbmc boolector
     - 8 s

The DMA proofs together take 1,108 s (18.5 CPU-minutes), which is over the
aim of 10 CPU-minutes. The largest tasks are ``dma:cover``, ``dma:route``
and ``dma:write``. The run before, with ``dma:limit`` (49 s) in place of
``dma:limit_prove``, took 853 s at a load average of 9 to 11. No other
task ran faster in the present run, and the three largest took 43 % to
60 % longer, so most of the difference is the load of the machine. A run
of the bounded tasks after RD1 and RD2 got their slices, at a load average
of 14 to 17, took 1,312 s (``dma:cover`` 185 s, ``dma:route`` 124 s,
``dma:write`` 102 s), with the tasks without read commands slowed as much
as the others, so the effect of the slices cannot be told apart from the
load.

The larger bounded tasks run ABC's ``scorr`` ahead of ``bmc3``. It merges
the registers that are equivalent in every state reachable from reset. With
it, ``dma:route`` reached step 14 after 19 s of BMC instead of 43 s and
``dma:write`` step 19 after 36 s instead of 66 s, although the machine was
less loaded for the runs with ``scorr``. On ``dma:ready`` and ``dma:drain``
it cost more than it saved in two runs at a load of 6 to 13 (52 s and 42 s
with it, 37 s and 33 s without), and on ``dma:write_legal`` and
``dma:walk_wr`` it made no difference, so these four run plain ``bmc3``. The
tasks that are built at bit level (``memory_map`` and ``techmap`` in the
script) write their counterexample with Yosys ``sim`` (``vcd_sim on``). The
replay through smtbmc cannot find the harness arrays that ``memory_map`` has
already split, so a failing task would otherwise end in an error without a
trace or the name of the failed assertion. A copy of the burst harness with
the limit assertion cut to 15 reads failed ``dma:limit`` at step 20 with a
trace in this flow.

The solvers were compared task by task on the same machine. Yices took
longer than boolector to reach the same steps of ``dma:cover`` and
``dma:limit_cover``, and both runs were stopped. On ``dma:window`` bitwuzla
took 52 s and yices 95 s at the same load, and boolector had not closed the
induction step after three minutes. Yices halved the time of
``dma:ids_cover`` and matched boolector on ``dma:walk_wr_long_cover``.
Bitwuzla on ``dma:cover`` had not reached all eight covers within 200 s of
wall time and was stopped. A run of ``dma:ready`` and ``dma:drain`` as one
task at 20 steps took 125 s, more than the two apart, so tasks are not
merged.

Copy path
~~~~~~~~~

The copy tasks build the DMA harness with ``RTM_FV_COPY``, which lets the
harness drive ``copy`` and adds the checker ``formal/dma/rtm_dma_copy_fv.sv``.
Commands go to RD4, RD5, WR0 and WR1 only, and the checker holds the harness
to the rules that the sequencer follows (section Copy path of the
microarchitecture chapter):

* ``copy`` changes only after a cycle in which the four channels were idle
  and took no command, or while the DMA is halted.
* While ``copy`` is set, a command comes only after a cycle with ``copy``
  set, and each of the four channels gets at most one command until ``copy``
  falls.
* The read and the write command of a segment have the same rows and row
  bytes, the row bytes are a multiple of 32 and the stride equals them. Every
  command of a copy reads the scratchpad and writes memory (SPILL) or the
  reverse (RESTORE).
* ``copy`` falls only when each segment has both of its commands or none,
  unless the DMA is halted, and no command follows the clear of an abort
  while ``copy`` stays set.

Between copies the same channels may run datapath passes, and the datapath
then offers a write channel only the beats that its command still owes.
``id_context`` changes only between passes, as in the other DMA tasks, and
memory and the scratchpad answer as there, with stray responses of both
contexts. A read beat carries its channel and arrival number in byte 0 as in
``dma:route``, and a datapath beat carries 8'hff. When ``copy`` rises or the
DMA is cleared, the checker records the arrival number of the next beat of
each segment. It counts the beats that have entered the read channel and
have not been written, and checks every beat that leaves the write channel on
W or as a scratchpad write. The data checks are off from an abort or an error
response until the clear after it.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_copy_order``
     - a beat written by WR0 (WR1) carries the tag of RD5 (RD4) and the next
       arrival number of the segment
   * - ``a_copy_created``
     - a beat is written only while a beat that entered the read channel has
       not been written
   * - ``a_copy_one_port``
     - a beat leaves on W or as a scratchpad write, never both
   * - ``a_copy_drained``
     - once every segment of the copy has both commands and the four
       channels are idle, every beat that entered has been written
   * - ``a_copy_rd_hidden``, ``a_copy_wr_hidden``
     - in a cycle with ``copy`` set in the cycle before, or with ``copy`` set
       and the DMA not halted, ``m_rd_valid`` of RD4 and RD5 and
       ``s_wr_ready`` of WR0 and WR1 are low
   * - ``a_copy_rd_limit``, ``a_copy_wr_limit``
     - the harness counts of outstanding read and write bursts stay within
       the limit of 2
   * - ``a_copy_w_after_aw``
     - W is valid only while an accepted AW waits for its data
   * - ``a_copy_ar_context``, ``a_copy_aw_context``
     - bit 4 of every AR and AW ID equals ``id_context``
   * - ``a_copy_ar_id``, ``a_copy_aw_id``
     - in a cycle with ``copy`` set in the cycle before, AR carries the ID of
       RD4 or RD5 and AW that of WR0 or WR1
   * - ``a_copy_progress``
     - under a fair memory, a copy whose commands have all been given ends
       within 24 cycles

Stray responses are routed by the DMA from their full ID, so a stray beat of
either context that reached a copy segment would carry the stray tag and
fail ``a_copy_order``. No separate assertion is needed for it.

Under the fair memory of ``dma:copy_drain`` and the cover tasks, memory
and the scratchpad take every request at once, answer every owed burst
without delay, stray or error, and nothing aborts. The bound of 24 cycles is
the harness's own. The check is meant to catch a copy that stops, and the
nominal copy length of the interface specification cannot be reached at
these depths. A run with segments of up to four beats found a SPILL of two
4-beat segments, each split at a 4 KiB page, that ended 24 cycles after its
last command, so the drain task keeps segments of up to two beats.

.. list-table::
   :header-rows: 1

   * - Task
     - Harness
     - Depth and reason
   * - ``dma:copy_spill``
     - SPILLs only, one row of up to 64 bytes a segment, no datapath pass,
       no abort, no error response
     - 20 steps. Under the fair memory a SPILL of two 2-beat segments has
       ended (``c_spill_done``) at step 19, the last step of the task.
   * - ``dma:copy_restore``
     - RESTOREs only, one row of up to 128 bytes a segment, otherwise as
       ``dma:copy_spill``
     - 18 steps. A RESTORE of a 4-beat and a 3-beat segment has ended
       (``c_restore_done``) at step 17. A RESTORE of two 4-beat segments
       ends at step 18, one step beyond the task, so every write of it is
       checked but not its end. Four beats let a beat be lost behind a full
       copy slice while the write command is late and a later beat show it.
   * - ``dma:copy_hidden``, ``dma:copy_axi``
     - both directions, rows of up to 64 bytes, datapath passes between
       copies, aborts, error responses and clears
     - 16 steps. The deliberate test bugs of these tasks fail at steps 7
       and 10.
   * - ``dma:copy_drain``
     - fair memory, rows of up to 64 bytes
     - 32 steps. The four commands of a copy come at steps 2 to 5 at the
       earliest, and a copy whose last command comes by step 6 reaches the
       bound of 24 cycles within the task.
   * - ``dma:copy_cover``
     - fair memory, rows of up to 128 bytes
     - ``c_copy_both`` at step 11, ``c_restore_done`` at step 17 and
       ``c_spill_done`` at step 19
   * - ``dma:copy_switch_cover``
     - fair memory, rows of up to 64 bytes
     - ``c_copy_switched`` (an AW of a copy after a copy of the other
       context) at step 22. With rows of up to 128 bytes this cover
       had not been reached after 7 minutes, so it has a task of its own.

No copy task is unbounded. ``abc pdr`` on ``dma:copy_hidden``, in an earlier
form of the harness, was stopped after 9 minutes of wall time with one of its
two assertions proved. As one
task for both directions, the order check reached step 17 in 178 s of BMC,
and with aborts and error responses step 15 took 75 s alone, so the order
tasks are split by direction and run without aborts.

``dma:limit_context`` runs the limit harness with ``CONTEXT_FREE=1``, so
that ``id_context`` changes between passes under the rule of the other DMA
tasks (after a cycle with the DMA drained, no channel busy and no command).
The auxiliary assertion ``a_context`` compares the DMA's registered context
with the ``id_context`` of the cycle before, which is the same as before in
the tasks with one context. A new assertion ``a_ar_context`` checks bit 4 of
every AR ID at the port, in ``dma:limit_prove`` as well. k-induction at 2
steps failed on ``a_ar_out_id``, because the induction step may start with a
burst of the old context in the AR skid buffer. An added invariant, that an
idle read channel has no burst left in its walker, was not inductive alone,
and ``abc pdr`` was still working in frame 11 after 5 minutes. The task
therefore runs bounded, at a limit of 2 bursts (``MAX_RD_OUT=2``) so that a
pass of each context fits. ``c_full_switched`` of
``dma:limit_context_cover`` reaches the full limit in a pass after a change
of context at step 14, and the BMC runs to 18 steps.

Each new property group has a task on a copy of the RTL with a deliberate
test bug, which the task plants with ``sed`` as the scheduler tasks do. The
product is never changed.

.. list-table::
   :header-rows: 1

   * - Task
     - Deliberate test bug in the copy
     - Expected result
   * - ``dma:bug_copy_order``
     - ``rtm_dma``: the read channel of a copy pops a beat while the copy
       slice is full, in the harness of ``dma:copy_restore``
     - ``a_copy_order`` fails at step 13
   * - ``dma:bug_copy_hidden``
     - ``rtm_dma``: the datapath sees the beats of RD4 and RD5 during a copy
     - ``a_copy_rd_hidden`` fails at step 7
   * - ``dma:bug_copy_axi``
     - ``rtm_dma``: the AW bursts of a copy carry the other context
     - ``a_copy_aw_context`` fails at step 10
   * - ``dma:bug_copy_drain``
     - ``rtm_dma_wr_chan``: an AW waits for one beat more than its burst
     - ``a_copy_progress`` fails at step 28
   * - ``dma:bug_limit_context``
     - ``rtm_dma``: the registered ID context never returns to 0
     - ``a_ar_context`` fails at step 5

These proofs still leave gaps:

* Every copy task is bounded, and copies are short: one row a segment, at
  most 2 beats in a SPILL and 4 in a RESTORE, FIFOs of 16 beats and 2 bursts
  outstanding. A full write FIFO that holds the reads back through the read
  FIFO is not reached, so that case and longer copies are checked in
  simulation only (``make test-dma`` and the bound checker ``rtm_dma_sva``).
* The order tasks run without abort and error response, so the data of a
  copy after the clear of an abort are checked in simulation only.
* The drain check uses the harness's bound, not the nominal copy length.
* Which planes a copy moves and where is the sequencer's rule, proved by
  ``seq:windows`` and not by these tasks.
* The limit with a changing context is checked at 2 bursts to 18 steps.
  At the 16 bursts of the product it is proved with one context only
  (``dma:limit_prove``).

The new tasks were timed with ``make formal``, one or two at a time, on the
same 8-core machine at a load average of 8 to 12 from other work. The times
are the process times that SymbiYosys reports.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - CPU time
   * - ``dma:copy_switch_cover``
     - smtbmc yices
     - 242 s
   * - ``dma:copy_restore``
     - abc scorr, bmc3
     - 238 s
   * - ``dma:copy_spill``
     - abc scorr, bmc3
     - 183 s
   * - ``dma:copy_cover``
     - smtbmc yices
     - 93 s
   * - ``dma:copy_axi``
     - abc scorr, bmc3
     - 75 s
   * - ``dma:limit_context_cover``
     - smtbmc boolector
     - 65 s
   * - ``dma:copy_hidden``
     - abc bmc3
     - 61 s
   * - ``dma:copy_drain``
     - abc bmc3
     - 60 s
   * - ``dma:limit_context``
     - abc scorr, bmc3
     - 52 s
   * - ``dma:bug_copy_order``
     - abc bmc3
     - 30 s
   * - ``dma:bug_copy_axi``
     - abc bmc3
     - 25 s
   * - ``dma:bug_copy_hidden``
     - abc bmc3
     - 23 s
   * - ``dma:bug_copy_drain``
     - abc bmc3
     - 23 s
   * - ``dma:bug_limit_context``
     - abc bmc3
     - 16 s

The 14 tasks together take 1,186 s (19.8 CPU-minutes), and each stays within
5 CPU-minutes. ``dma:copy_switch_cover`` and ``dma:copy_restore`` come
closest, at about 4 minutes each.

With the fifth write channel every DMA task of ``make formal`` was run again,
two at a time, at a load average of 13 to 16. All passed, and the copy tasks
stayed close to the process times above (``dma:copy_restore`` 252 s against
238 s, ``dma:copy_spill`` 189 s against 183 s). The WR4 tasks took 82 s (``dma:write_wr4``), 41 s
(``dma:window_wr4``), 37 s (``dma:walk_wr4``) and 6 s
(``dma:walk_wr4_cover``), and the two-pixel unpack tasks of ``pack`` 10 s
together.

Context scheduler
~~~~~~~~~~~~~~~~~

The scheduler harness (``formal/sched/rtm_seq_sched_fv.sv``) connects
``rtm_seq_sched`` to two instances of ``rtm_seq_job``, one job state per
context, because the job state decides whether a preemption runs a SPILL and
whether a returning job runs a RESTORE. The rest of the sequencer is left
out, and its steps are free inputs within these assumptions:

* Software writes any mode but 3 in any cycle, pushes into a descriptor
  queue of eight entries per context, aborts either context in any cycle and
  clears an error only while its context has no job. A descriptor is offered
  only while its queue holds one, and the completion queue always takes a
  record, as ``csr:queues`` proves.
* A job has one to four levels, caps of 0 to 3 passes a level, a budget or
  none, and any scratchpad fit and striped levels. The layout, the
  descriptor check, the command issue, the early-stop test, the stripes and
  the deadline check take any time and give any result.
* A launched pass keeps the AXI port busy until memory ends it in any later
  cycle, and an error response comes only while a pass is outstanding.

The checker of the harness follows each context from the steps at the ports
of its job state: which job holds the engine, which job is preempted, which
pass is open and what is outstanding. It derives the scratchpad image from
the interface specification (sections Scratchpad image and Saved planes),
not from the image signals of the job state. At a boundary before a pass at
level n, A(n) is live once level n has launched a pass, and B(n+1) is live
while level n+1 is a scratchpad level of a job that fits. Each of the three
planes has a saved flag, set for the live planes by a SPILL that ends with
its last write response and cleared by every pass that writes the plane,
by the last pass of a level (FINAL, PROP or ZERO, whose end clears every
flag, with no boundary between its launch and its end) and by the end,
abort or error of the job. The
image counts as saved while every live plane is flagged, so a preemption
without a SPILL is accepted when the saved-plane rule allows it.

.. list-table::
   :header-rows: 1

   * - Task
     - Assertions
     - Property
   * - ``sched:switch``
     - ``a_hold_owner``, ``a_hold_one``, ``a_launch_holder``,
       ``a_offer_free``, ``a_yield_boundary``, ``a_switch_quiet``
     - At most one job holds the engine, and it is the job of ``run_ctx``.
       Only the holder launches a pass, and only with nothing outstanding.
       The engine is offered to a context only while the other context
       does not hold it and no pass is open or outstanding. A job gives up the
       engine only in the cycle after a pass boundary (``at_bound``), so
       never between the stripes of a pass or before PYR, and ``run_ctx``
       changes only with no pass open and nothing outstanding.
   * - ``sched:switch``
     - ``a_preempted_first``
     - A context takes no descriptor while its preempted job has not
       resumed.
   * - ``sched:switch``
     - ``a_copy_idle``
     - While ``copy`` of a job is high without a launched copy, nothing is
       outstanding.
   * - ``sched:image``
     - ``a_image_saved``
     - No pass of one context is launched while the other context has a
       job with a live image that is not saved.
   * - ``sched:restore``
     - ``a_restore_first``
     - Once the other context has launched a pass while a job had a live
       image, that job launches no pass but a RESTORE until a RESTORE has
       ended with its last write response.
   * - ``sched:batch``
     - ``a_batch_bound``
     - While a preempted job waits, the other context starts or resumes at
       most as many jobs as it had queued, plus its own preempted job, when
       the preempted job gave up the engine. With a queue of eight entries
       this is at most 9 jobs.
   * - ``sched:batch``
     - ``a_batch_abort``
     - While a preempted job waits and the other context has been aborted
       since the cycle in which the job gave up the engine, the other
       context starts and resumes no job, in every mode.
   * - ``sched:batch``
     - ``a_pass_between``
     - A job launches a pass other than a copy between its take or its
       return and its next preemption.
   * - ``sched:return``
     - ``a_return_bound``
     - From the grant that returns the engine to a preempted job, the job
       launches its next pass other than a copy, or ends, within 64 cycles
       (B_sw of the Microarchitecture chapter, section Scheduler), not
       counting the cycles in which its RESTORE runs.

Every task is unbounded, by PDR (``abc pdr``). The tasks split the
assertions, because PDR closes the groups faster apart than together. A run
by hand of all of them in one task took 10 minutes. Each task checks the
number of assertions that it keeps, so a renamed assertion cannot drop out
of the proof. The batch bound of
``a_batch_bound`` is the count at the preemption, and it is 1 when that
count is 0 because an abort of the other context emptied its queue in the
clock of the preemption decision (see the batch cases below). The bound of
``a_return_bound`` is the fixed boundary term of the start latency bound. It
covers only the steps from the return to the next pass, so it is a weaker
check than the whole term. In runs by hand, ``sched:return`` also passed with
a bound of 14 cycles and failed at 13, so these steps take at most 14 cycles.

The cover tasks run the same harness with ``SHORT_STEPS=1``, in which every
job step and every pass take one clock. The covers follow context 0 as the
preempted context, and the harness is the same for both contexts.

.. list-table::
   :header-rows: 1

   * - Cover
     - Case
     - Step
   * - ``c_preempt_empty``
     - a preemption with an empty image, no SPILL
     - 18
   * - ``c_batch_guard``
     - a descriptor taken in a batch fixed at zero jobs
     - 19
   * - ``c_return``
     - a returning job launches its next pass
     - 26
   * - ``c_batch_abort``
     - the high context aborted in its first batch job of two and given a
       new descriptor, and the low job resumes while that descriptor waits
     - 27
   * - ``c_copy_drain``
     - ``copy`` high without a launched copy while the job drains
     - 29
   * - ``c_batch_two``
     - a batch of two queued jobs, run in full
     - 35
   * - ``c_batch_own``
     - a batch that resumes a preempted job of the high context
     - 35
   * - ``c_preempt_live_b``
     - a preemption with B(n+1) live and A(n) not
     - 37
   * - ``c_grant_abort``
     - a preempted job aborted in the clock of its grant ends with the batch
       count cleared
     - 38
   * - ``c_spill_keep``
     - the high context no longer ready at the end of the SPILL, so the job
       keeps the engine and runs its RESTORE at once
     - 39
   * - ``c_preempt_live_a``
     - a preemption with A(n) and B(n+1) live (``sched:cover_image``)
     - 47
   * - ``c_restore_then_pass``
     - a returning job runs its RESTORE and then its next pass
       (``sched:cover_image``)
     - 54

The bug tasks plant one deliberate test bug each in a copy of
``rtm_seq_sched.v`` or ``rtm_seq_job.v``, made by a ``sed`` script in
``sched.sby`` that also marks the changed line as a test bug. The task checks
that the copy differs from the RTL, and ``run_formal.sh`` counts it as
passed only when the proof fails with a trace. The planted bugs never reach
the RTL.

.. list-table::
   :header-rows: 1

   * - Task
     - Deliberate test bug
     - Failed assertion
   * - ``sched:bug_boundary``
     - the scheduler preempts without ``at_bound``
     - ``a_yield_boundary``
   * - ``sched:bug_take``
     - the job state takes a descriptor while it is preempted
     - ``a_preempted_first``
   * - ``sched:bug_spill``
     - the SPILL decision looks at segment B only
     - ``a_image_saved``
   * - ``sched:bug_restore``
     - a returning job runs its RESTORE only when segment A is live
     - ``a_restore_first``
   * - ``sched:bug_count``
     - the batch count goes up at each job end
     - ``a_batch_bound``
   * - ``sched:bug_allow``
     - a preemption leaves the allowed flag set
     - ``a_pass_between``
   * - ``sched:bug_close``
     - an abort leaves the batch count
     - ``a_batch_abort``
   * - ``sched:bug_prefer``
     - an offer that is not taken leaves the preference register
     - ``a_batch_abort``

In the last run of the 15 tasks, on a shared machine at a load average of
9 to 15, the five proofs took 8 s (``sched:switch``) to 746 s
(``sched:restore``), with ``sched:image`` at 325 s, run alone after the
others. The two cover tasks took 342 s and 329 s, and the bug tasks 7 s to
375 s. The 14 tasks other than ``sched:image`` ran with two jobs in 2,392 s
of task time (``make formal`` with the sched tasks in ``FORMAL_RUNS``).

No bug task is planted for ``a_return_bound``. Each context has one job
state, so ``a_preempted_first`` holds by the structure of ``rtm_seq_job``,
and its bug task plants the fault there. The SPILL and RESTORE decisions are
also taken in the job state, so their bugs are planted there too.

The same properties are written as concurrent assertions in
``rtm_seq_sched_sva``, which is bound in ``rtm_seq`` and runs in
``make test-seq`` and in every top-level test. It derives the image from the
pass setup of each context, and reads the scratchpad fit, the pass end and
the count of each job state by hierarchical names. In runs by hand of the
default build of ``make test-seq``, the copy of ``bug_spill`` failed
``a_image_saved`` of the checker and the copy of ``bug_allow`` failed
``a_pass_between``, so the checker sees these faults in simulation too.

Copy flag during a drain
^^^^^^^^^^^^^^^^^^^^^^^^

An abort in the clock of the SPILL or RESTORE decision sets ``copy`` of the
job, and the job then drains with ``dma_copy`` high and no copy launched,
until the clear. ``c_copy_drain`` reaches this case. Because the decision is
taken at a pass boundary, no channel is busy, and ``a_copy_idle`` proves that
nothing is outstanding while the flag is up without a copy. No pass is
launched in the drain, so the flag changes no stream and no transfer, and
the case does not break the interface specification.

Batch and aborts of the high context
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The scheduler keeps a count of the batch and does not know which
descriptors belong to it. An abort of either context clears the count, so
an abort of the high context during its batch ends the batch, and
descriptors that software pushes after the abort wait until the preempted
low job has resumed (interface chapter, section Scheduling).
``a_batch_abort`` proves this from the cycle in which the low job gives up
the engine until it resumes, and ``bug_close``, whose copy of the scheduler
keeps the count over an abort, fails it. ``c_batch_abort`` reaches the case
that the rule was written for:

#. Context 1 is high, and the low job of context 0 gives up the engine
   with two descriptors queued in context 1, so the batch count is 2.
#. Context 1 takes its first batch job. ``CMD.ABORT`` of context 1 empties
   its queue before that job ends, which drops the second job of the batch,
   and clears the count.
#. Software pushes a new descriptor to context 1.
#. The aborted job ends, and the job of context 0 resumes while the new
   descriptor of context 1 waits.

``a_batch_abort`` is checked in every mode. In equal mode the rule follows
from the table of section Scheduling, because the context that was given the
engine and took nothing counts as the one that held it last, so the other
context, whose job is preempted, comes first. ``bug_prefer`` fails on this
case. In its trace the low job gives up the engine, the high context is
aborted in the same cycle, and in the cycle of the next pick the mode is
equal and the high context has a descriptor again. Its copy of the scheduler
keeps the preference register over an offer that is not taken, as the RTL
did before, so it gives the engine to the aborted context. Through the APB
port this needs the write of the abort, of ``SCHED`` and of the push within
three cycles, which one APB port cannot do, because each write takes two
cycles. The third part of ``x_abort_batch`` in ``make test-seq`` drives the
same cycles at the ports of ``rtm_seq``.

``ctx_abort_batch`` of ``make test-top`` checks this case at the ports.
Before the abort closed the batch, the new job was taken 3 cycles after the
aborted record of the first batch job, where the interface specification
expects the RESTORE of the low job, and the low job was preempted once
instead of twice.

A preempted job that is aborted in the clock of its grant ends with the
batch count cleared, if the other context has a preempted job
(``c_grant_abort``). In the case the cover reaches, the modes were swapped
and the aborted job is the preempted job of the high context.
``a_batch_bound`` holds in every case.

An abort of the high context in the clock of the preemption decision
empties its queue before the low job gives up the engine. The low job still
gives up the engine, counts a preemption, and the scheduler fixes a batch of
one job, since it loads one for an empty batch. A descriptor pushed after the
abort can then run before the low job resumes (``c_batch_guard``). This
matches a batch fixed when the high context takes the engine, which is a
few cycles later. An abort in the cycle in which the low job gives up the
engine clears the count instead, and ``a_batch_abort`` covers it.

Stage hand-off
~~~~~~~~~~~~~~

Rows are handed between the stages of the chain on a common enable. The
chain registers ``advance_next`` into ``advance_reg``, and every stage
registers the same signal into its own ``en_reg``, with the same reset.
``iter_chain`` proves the hand-off between two stages for a whole frame in
two ways. The tasks ``w4h2``, ``w4h3`` and ``w8h2`` hold the enable high
after reset and compare free 32-bit values, to a bounded depth.
``iter_chain:stall`` lets the enable of both stages go low in any clock and
proves the same properties unbounded for frames of 4 x 2 pixels.

A bounded run with free stalls and free values did not reach the depth of
a whole frame within the CPU time of a CI task in trials with smtbmc
(bitwuzla and yices) and with abc ``bmc3``. PDR closes the stall task when
the value handed over is marked, as in the stage proof ``iter_stage:centre``.
The first stage's output is cut to a value that is one for the followed
pixel and zero in every other clock, and the second stage must emit the one
exactly at the followed place and a zero at every other pixel of the pass. The centre is only moved between
registers and the line buffer and never computed on, so a mark of one bit
checks the path that every bit of the value takes. The tasks with the
enable held high still compare all 32 bits. ``iter_chain:stall_cover``
shows under the same assumptions a whole frame leaving the second stage
after 16 stall clocks, so the proof is not vacuous.

``iter_hold`` adds a one-step property at the register level: in a stall
clock no register of a stage or of the chain between the stages changes, no
RAM word is written and no stage output moves. The enable of every stage and
that of the chain follow ``advance_next`` alike, so they are low in the same
clocks. For the frame sizes that ``iter_chain:stall`` does not cover, a run
with stalls therefore passes the stages through the same states as the run
with its stall clocks deleted, which the bounded tasks check. That step is
an argument drawn from the two proofs, not a proof of its own.

The proofs still leave these gaps:

* ``iter_chain`` covers two stages. The tasks with the enable held high are
  bounded and cover frames of 4 x 2, 4 x 3 and 8 x 2 pixels. The stall task
  covers frames of 4 x 2 pixels, with the marked value in place of free
  32-bit values.
* ``iter_hold`` runs at ``LINE_W=4`` and with two stages at ``CHAIN_W=4``.
  The RAMs are the behavioural arrays of ``rtm_ram_1r1w``, so the macro
  tiling of the full-size build is not covered. Its words hold only if the
  macros hold them while their enables are low.
* A stall is defined outside reset, restart (a clear or pass start) and
  bypass passes. The input side of the chain (the take counters and the
  write side of the input FIFO), the read side of the output FIFO and the
  accumulator, which drains the records it took before the stall, run on.
  They are checked at their ports only, and the FIFO has its own proof.

The register lists of the property are in
``formal/iter_hold/rtm_iter_hold_regs.svh``, and the checkers sample the
listed registers one clock back (the registers named ``*_last_reg``). After
elaboration, the script of ``iter_hold.sby`` collects every flop of the design
with Yosys ``select`` and fails, naming the flop, when a flop is neither
sampled by a checker nor named in the script as free to move in a stall. The
free flops are the enables themselves and the parts of the chain listed
above. A register added later without a place in a list therefore fails the
proof. The simulation checkers use the same lists. ``rtm_iter_hold_sva`` is
bound through ``rtl/iter/sva.f`` in ``test-iter`` and the top-level builds,
while ``rtm_iter_stage_hold_sva`` is bound in ``test-iter`` only, because it
samples the whole state of a stage each clock and would slow the 32-stage
top-level runs. They check the read and write enables of the RAMs but not
their words.

The two tasks below run on a copy of the stage with a deliberate test bug
that the tasks plant with ``sed``. The product is never changed. Such a task
passes only when the proof rejects the copy in the expected way, with a
counterexample trace or with the flop list check naming the register. A
proof that passes, a time-out or any other error fails the task.

.. list-table::
   :header-rows: 1

   * - Task
     - Deliberate test bug in the copy of ``rtm_iter_stage``
     - Expected result
   * - ``iter_hold:bug_s_reg``
     - ``s_reg`` loads on every clock, its enable condition replaced by
       ``1'b1``
     - ``a_held`` fails with a counterexample at step 1
   * - ``iter_hold:bug_new_reg``
     - a register ``next_data_reg``, on the enable but in no list, is placed
       before ``out_data_reg``
     - the flop list check stops the run and names ``next_data_reg``

Two more tasks plant a deliberate test bug in a copy of the stage for the
stall task. They run the harness, parameters and properties of
``iter_chain:stall`` on the copy, but with smtbmc to a bounded depth,
because a counterexample of ``abc pdr`` on this harness cannot be written as
a trace (the known issue Counterexamples of abc engines). Both bugs change
the stage only in clocks with the enable low.

.. list-table::
   :header-rows: 1

   * - Task
     - Deliberate test bug in the copy of ``rtm_iter_stage``
     - Expected result
   * - ``iter_chain:bug_count``
     - the column and row counters advance while the enable is low, their
       condition ``en_reg && take`` replaced by ``take``
     - ``a_hand_row_length`` fails with a counterexample at step 31
   * - ``iter_chain:bug_shift``
     - the centre pipeline shifts while the enable is low, its shift loop
       moved to a clock block of its own without the enable
     - ``a_centre_only`` fails with a counterexample at step 54


Solver pair
~~~~~~~~~~~

``iter_pair`` checks the divider, both chains and the joiner of a two-chain
build together, at ``STAGES=2`` and ``CHAIN_W=10``. This build takes levels
of up to 16 columns. Chain 0's pair queue holds 118 pixels, the depth that
the widest skew of the build needs (a level of 9 columns), chain 1's holds
6, half a chain line, and chain 0's output FIFO holds 12 records, one core
row and the four of the one-chain unit. The harness
``formal/iter_pair/rtm_iter_pair_fv.sv`` resets ``rtm_iter``, starts one split
pass, offers du and gradients in raster order and takes the records. The
pass starts in the clock after the reset (``START=1``). The chains take
their reset a clock after ``rtm_iter``, from flops that are free at step 0,
so their state is free until their reset edge at step 1. The stage checkers
and the feed checker follow each chain's own reset and restart pins. Before the checks are run, the script splits the wide
cells so that the du and gradient datapath, which no check reads, drops out.

Most tasks run a pass of 14 x H pixels cut at column 8. Chain 0 is then fed
columns 0 to 9 and chain 1 columns 6 to 13, so the two ranges are 10 and 8
columns wide. A stage emits a pixel W_c + 21 inputs after it (the lag of the
gradient delay buffer), so delta = 2 x 21 mod W_c is 2 in both ranges. A
FINAL pass is joined on ``m_rec``, and a SOLVE pass sends chain 1's core on
``m_rec1``. Each input stream carries two pixels a transfer where the row
allows, or a fixed mix of one and two (the pattern repeats two pairs and one
single pixel, so pairs start at odd and even columns).

The properties are:

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_no_deadlock``
     - until the last record of the pass has left, no 81 clocks in a row pass
       without a transfer on any of the four streams
   * - ``a_pass_end``, ``a_inputs_taken``
     - every record of each lane has left ``PASS_MAX`` clocks after the pass
       start, and no lane ends before every input was taken
   * - ``a_rec_eol``, ``a_rec_eof``, ``a_rec1_eol``, ``a_rec1_eof``,
       ``a_rec_once``, ``a_rec1_once``
     - each lane marks its last core column of a row and its last record,
       and sends nothing after it
   * - ``a_rec_place``
     - every record on ``m_rec`` carries the gradient of its own place
   * - ``a_quiet_before_start``, ``a_acc_after_records``
     - from the reset to the pass start no record and no change sum leave,
       and ``acc_valid`` rises only after the first record has left. The
       stall tasks ``final`` and ``solve`` check the records only
       (``ACC=0``), because with the change sum they ran past 30 minutes
   * - ``a_feed0_du``, ``a_feed0_grad``, ``a_feed1_du``, ``a_feed1_grad``
     - each chain takes the du and gradient of its own frame column as its
       head reaches each place of its range (checker
       ``rtm_iter_pair_feed``)
   * - ``a_en_restart``, ``a_start_first``, ``a_start_range``,
       ``a_size_held``, ``a_size_range``
     - each chain's enable is low in a restart clock, the chain is started
       before its first enable after a restart, on a range of 1 to
       ``CHAIN_W`` columns and at least one row, and the range holds from
       the first enable on (checker ``rtm_iter_feed_check``, bound to both
       chains by ``rtm_iter_pair_stages``)
   * - ``a_in_cleared``, ``a_in_held``, ``a_in_gapless``, ``a_in_once``
     - the first stage's input is empty after a reset or restart, changes
       only in the clock after an enable, and offers the frame on
       consecutive enables once it has started and nothing after it
   * - ``a_row_length``, ``a_frame_length``, ``a_once``,
       ``a_after_below``, ``a_last_row``
     - at the input of the first stage and the output of every stage, the
       row flags mark the last column and the last row, nothing passes
       after the frame, and a stage emits a pixel only after it has taken
       the pixel below and to the right of it, and its last row only after
       the whole frame
   * - ``a_in_place``, ``a_centre_place``
     - the first stage takes the du of its own frame column at each place,
       and centres its output for that place on it

The place tasks name every du and gradient by its column and row in the low
byte, and the checks compare that byte only. The environments are of three
kinds. In the stall tasks every stream may stay idle in any clock, for at
most one clock in a row (``STALL_MAX=1``). Both inputs offer on the same
clocks, because the divider takes du and its gradient in one transfer. In
the rate tasks every stream offers at a fixed rate, so the run has no free
choice and a tall frame can be followed to its end. They and
``iter_pair:bug_depth`` run ``abc bmc3``, which took 4 to 10 s on each of
them where smtbmc with yices took 28 to 51 s. The place tasks run at full
rate.

A stall task does not reach the end of a pass. A 14 x 3 FINAL pass without
stalls ends at step 131, and a stall can lengthen it by a clock for every
transfer, so the 140 steps of the stall tasks check the first part of the
pass only. A check of the whole pass with free stalls, made at the last step
only (smtbmc ``skip``), gave no answer within 3 minutes at step 183 (14 x 2
pixels) or step 203 (14 x 3 pixels). ``abc pdr`` did not converge in
trials on a loaded machine: 15 minutes of wall time on the FINAL stall task
(212 s of CPU time, frame 58), 11 minutes on the SOLVE stall task (frame
137), and 15 minutes on the stage checks of both chains under free stalls.
A k-induction of the progress check would need invariants that tie the
divider's position to every queue count, stage and counter of both chains,
and none has been written. The progress check therefore stays bounded at
140 steps. The tall passes, in which chain 1's first core row comes out
only after the divider has fed rows to chain 0 that the joiner cannot take
yet, are checked at fixed rates only.

The feed of each chain's first stage is proved in two parts, so that it
holds under free stalls for the whole pass. ``iter_pair:chain_feed`` takes
one chain alone with its stages cut out, so that its tail is free in every
clock, and proves by k-induction that the first stage is fed as the
harnesses of ``iter_stage`` and ``iter_chain`` feed it, for any input
stalls, any record ready, any range of 1 to ``CHAIN_W`` columns and any
height. The harness drives the chain as the solver does: a clear comes with
a restart, a start comes before the first enable after a restart, and a
start carries a range that fits. Assertions on the lead registers, each
slot beside the head position of its pixel, make the induction close in
three steps. ``iter_pair:start_final`` and ``start_solve`` prove, unbounded,
that both chains of the pair are driven that way in the stall environment.
``iter_pair:stages_final`` and ``stages_solve`` check the whole feed and the
stream of every stage directly on both chains of the pair, with the place
codes, through a whole 14 x 3 pass at full rate. ``iter_pair:bug_lead``
moves the first stage's du one lead register early in a copy of the chain,
and ``a_in_place`` fails. ``iter_pair:bug_feed`` sets the row flag of the
head only at the frame end in a copy, and ``a_row_length`` fails in the
chain harness without the induction assertions.

``iter_pair:hold`` starts a 14 x 3 FINAL pass four clocks after the reset,
so that the hold clock of the chains' own reset, in which they still show
their power-up state, falls while the unit is idle, and runs 14 steps with
free stalls. ``iter_pair:bug_hold`` lets the joiner take chain 0's record in
its hold clock in a copy of ``rtm_iter``, planted with ``sed``, and
``a_quiet_before_start`` fails at step 2 on a record of chain 0's power-up
state. A pass start that follows a finished pass, where the chains still
show the previous sum and records in their hold clock, is not reached by
the pair tasks, which run one pass. The simulation checks it
(``a_acc_started``, ``a_acc_held`` and ``a_hold_no_pop`` of
``rtm_iter_sva``, and the clear cases of ``make test-iter-pair``).

``iter_pair:final_skew`` runs the widest skew of the build, a 9-column FINAL
pass of 19 rows at full rate. Chain 0 takes all 9 columns and chain 1 columns
6 to 8, whose core is column 8 alone. Chain 1's first record then needs its
input up to row 18, and chain 0's queue must hold what the divider writes
for chain 0 in the meantime, which sets its depth of 118. The pass ends at
step 277. ``iter_pair:solve_skew`` runs the same level as a SOLVE pass
with ``m_rec`` taking every second clock, so that chain 0 falls behind chain
1 (the pass ends at step 391). The tasks ``final_w10`` to ``final_w16`` run a FINAL pass of 19 rows at
full rate at every other width the build takes (10 to 16 columns but 14),
each with its row flags, so that the queue depths are checked at every
skew of the build. ``iter_pair:bug_depth`` runs the FINAL
pass on a copy of ``rtm_iter`` whose chain 0 queue is sized to half a chain
line (6 pixels) without the skew, planted with ``sed``. The divider then
stops once chain 0's queue is full, chain 1 starves, and ``a_no_deadlock``
fails with a counterexample at step 188. In a trial the same copy passed the
14 x 8 FINAL pass of ``final_tall``, because at 14 columns the queues have
room to spare.

``iter_pair:cover`` shows, in a 14 x 3 FINAL pass with free stalls, the
joiner waiting on chain 1 while chain 0 pushes a record into an output FIFO
that already holds more than the four records of the one-chain unit
(``c_join_wait_fill``), the divider writing a halo pixel into both chains,
alone and as both pixels of a pair (``c_halo_one``, ``c_halo_two``), and the
pass ending after stalls on the inputs and the record stream
(``c_pass_end_stalled``). The covers are in ``rtm_iter_pair_cover``, bound to
``rtm_iter``.

The task times in the table are those that ``formal/run_formal.sh``, the
runner of ``make formal`` and ``make formal-long``, printed for the
``iter_pair`` tasks run alone, two at a time, on a shared machine. The times
of the tasks on ``abc bmc3`` were printed by ``make formal`` with one task at
a time on a quiet machine.

The checks leave these gaps:

* The du values that the stages compute are not compared. That stage k of
  each chain holds k iterations is proved in parts that meet at the first
  stage's input: the feed of each chain is proved unbounded
  (``chain_feed`` with ``start_final`` and ``start_solve``), the du that
  enters each first stage is its own column's in the place tasks (bounded,
  one 14 x 3 pass at full rate), and the hand-off from stage to stage rests
  on ``iter_stage`` and ``iter_chain``. Those run at their own sizes, up to
  6 x 3 and 5 x 4 pixels unbounded with free stalls for one stage against
  its input (``iter_stage``), 4 x 2 unbounded with stalls for the hand-off
  between two stages (``iter_chain:stall``) and up to 10 x 3 bounded with
  the enable held high (``iter_chain``, the 10 x 3 and 8 x 3 ranges of the
  14 x 3 pair tasks at ``LINE_W=10``), with 4-bit position counters where
  the pair has 12-bit ones. The records on
  ``m_rec1`` carry no gradient, so only their row flags and count are
  checked.
* The build is one small size. The tall and skew tasks each follow one
  fixed environment, so they are single runs, not proofs over all stalls.
  No task checks a striped level, a SOLVE0 pass or a pass that is not
  split.


Gate-level check
----------------

The gate-level checks run on the synthesized netlist of the layout build
(two chains of 8 stages and 128 columns, 240-pixel lines, ``SPAD_KIB=32``). ``make gls-netlist`` writes it
with the hierarchical synthesis of ``syn/README.md`` and reuses the module
cache of ``make synth``. The macros are simulated with the models in
``syn/models`` in both checks. ``make gls`` runs the two checks on an
existing netlist.

.. list-table::
   :header-rows: 1

   * - Target
     - What it runs
   * - ``gls-xstart``
     - Icarus Verilog on the netlist as written, with the standard cells
       simulated by the ASAP7 Verilog models of the layout flow, read where
       the flow installs them. Every flop and macro output starts at X and
       the netlist holds no initial value. After 16 cycles of reset
       and while the inputs are idle, APB ``PREADY`` and ``PSLVERR``, every
       AXI valid and ready and the interrupt must be 0 or 1 in each of 200
       cycles, then during four register reads (whose data must be known,
       the ID register equal to its value) and in 50 further cycles. The AXI
       ready inputs are held low in the first 100 cycles, so that no
       handshake can clear an unknown valid. The testbench also checks that
       AXI outputs are unknown before the first clock edge, and that an
       instance of every macro model returns X from an unwritten word.
   * - ``gls-test``
     - the class-based top-level testbench in Verilator on the translated
       netlist described below, ``gls_one_job`` by default (``GLS_TEST``):
       one 64 x 48 flow job of one level and one pass on a preloaded
       previous pyramid, with the scoreboard comparing every AXI write beat
       and the completion record with the model. The bound checkers of the
       RTL are left out, and the sequencer's queue ports are tapped at its
       instance. Another test of the layout build can be named, for
       example ``GLS_TEST=spad_fit``.

Verilator did not finish a build of the netlist with every cell as an
instance of its platform Verilog model, so ``gls-test`` simulates a
translation of it. ``dv/gls/gls_translate.tcl`` reads the slow-corner
liberty files of the synthesis in Yosys, which builds the logic of each cell
from its ``function`` and ``ff`` entries, and flattens every cell into the
netlist module that holds it. The flip-flops become plain registers without
an initial value. The netlist modules, the macro instances and the instance
names stay, while the inner nets get short names, and one file is written
for each module under ``build/gls/sim/modules``. The translation fails when:

* the cell or macro count of a module differs from the statistics of the
  synthesis,
* a flop, macro or unit instance is lost by the translation,
* a standard cell is left after the flattening, or the netlist holds a
  clock gate, whose liberty entry has no function that Yosys reads,
* a translated file holds an initial value.

A build of the whole translated netlist took more than 6 GB in Verilator,
so the units ``rtm_dma``, ``rtm_grad``, ``rtm_iter``, ``rtm_post``,
``rtm_pyr``, ``rtm_spad`` and ``rtm_warp`` and the solver stage are each
built alone as a library (``--lib-create``, the stage inside the solver
chain). The testbench build reads the top, the registers, the sequencer and
the propagation unit from the translated files, and links the libraries
through their wrappers. A wrapper evaluates its outputs from all of its
inputs, so Verilator sees loops between the units, which it settles by
iteration (its ``UNOPTFLAT`` warning is turned off for these builds). The
build fails if it reads a module file under ``rtl/``, where only the header
``rtm_defs.vh`` is expected.

Verilator has two states, so ``gls-test`` starts from random values
(``+verilator+rand+reset+2``) like the RTL runs, in the libraries as well.
The testbench takes the build parameters of the netlist, ``SPAD_KIB`` among
them, for its model. Neither check takes timing from the netlist. The
translation takes the liberty function of each cell as its behaviour, so
``gls-test`` does not check the platform Verilog models, and it sees no X
inside the cells. Both checks stay outside ``make ci``, because in their last
runs ``make gls-netlist`` took 14 minutes without a module cache and the
first ``gls-test`` took 24 minutes with its builds (README known issues).

Mutants
-------

``dv/mutants/table.csv`` holds the drawn one-line faults. They are deliberate
test bugs: each one is applied to a copy of the tree and never to the product.
A row gives the file and line, the old and new text, the operator and the
target that must catch the fault. The target is a make target followed by
make variables, so that a row can name the smallest build and the cases that
kill its mutant, for example ``test-csr CSR_BUILDS=default
CSR_CASES=interrupts``. The unit testbenches take ``<UNIT>_BUILDS`` to pick
build variants and ``<UNIT>_CASES=a,b`` to run the named cases only. In the
csr and pyr testbenches, a named case that does not exist, or a selection that
makes no check, fails the run.

``make mutants`` runs the table. Every distinct target string first runs on
the unmutated tree in its build folder, so that the baselines reuse the
unit test builds, and the strings of one unit run one after another, because
they write the same logs in that folder. In ``make ci`` the mutants start after the unit tests and ``elab`` for
this reason. Each mutant then runs its own target on its own copy, which is removed
afterwards, so every mutant builds its unit testbench once, in the variant its
target names. Where ccache is installed, the copies share the compile cache
of the tree, whose base folder is the top of the tree, so a mutant's build
compiles only the files that its line changes and takes every other object
from the unit test build of the same variant. The unit builds compile each
file that Verilator writes on its own (``--output-groups 0``), because
Verilator would otherwise join the files into one per build job, and a
mutant would compile half of its model again on two cores. The sequencer and
register file testbenches mark every function that reads no module variable
``no_inline_task``, because Verilator would otherwise copy each function into
every call site, which makes the C++ of a build three to ten times larger.
The copies read the cache without adding to it, because no later build needs
their objects.
The baselines and the mutants
share ``MUTANT_JOBS`` workers, and under ``make -j`` each run also waits for
a job slot of the build. A mutant counts as killed only when its
target reports a failed check or an assertion. A build error or a time-out
is not a kill. Nor is a run that a unit test wrapper reports as ended without
its summary while no check failed and no assertion fired, because the
wrapper's own wall-clock limit ends a hung simulation that way.

A wall-clock stop is never a kill, while the cycle watchdog of a testbench
is a failed check. A top-level run stopped by ``TOP_TIMEOUT`` says so in its
log and in the output of its target (``stopped by the wall-clock limit``),
and so does every unit test build that its ``<UNIT>_TIMEOUT`` stops. The
runner then judges only the runs and builds that finished, and leaves out the
log tails of known failures. A row whose
only failures are such stops is reported as ``timeout`` with the note ``not
killed, time-out`` and fails, as does a row stopped by ``MUTANT_TIMEOUT``.
A baseline that such a stop fails is reported as a wall-clock time-out.

When a row's recorded line no longer holds its old text, the runner uses the
only line of the same file that does, and reports the move. ``make
mutants-relocate`` writes the new line numbers into the table. When no line or
more than one line holds the text, the row's line is gone. The row then leaves
the table and is listed with its reason in ``dv/mutants/retired.csv``, whose
numbers are never reused. The old and new texts of a row never change.

``scripts/mutants.py draw`` picks lines with ``shuf`` from the committed
random source, half of them in control logic, and takes each fault from its
fixed list of operators. You add rows for one unit with ``make mutants-draw
MUTANT_COUNT=3 MUTANT_DRAW_UNITS=spad``. A draw only adds rows. With
``MUTANT_SINCE=<rev>`` the draw takes only lines that ``git diff`` shows as
added or changed since that revision. Every line of the register file, the
sequencer and the DMA counts as control logic.

The rows M53 to M62 were drawn with ``make mutants-draw MUTANT_COUNT=10
MUTANT_DRAW_UNITS="csr seq dma" MUTANT_SINCE=a70f1fb``, from the 137 unique
candidate lines that the two contexts added to these units, so all ten are in
control logic.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - What catches it
   * - M53
     - a new job starts with one preemption counted
     - ``x_equal``: the record of every job gives one preemption where the
       testbench counts none
   * - M54
     - a preempted job leaves its waiting state while the engine is not
       offered to it
     - ``x_preempt``: ``a_launch_owner``, a pass of the context that does not
       own the engine
   * - M55
     - the global read decode gives 1 for an offset that is no global register
     - proved equivalent by eqy (below)
   * - M56
     - each preemption counts twice
     - ``x_preempt``: preemptions against the testbench's count of switches
   * - M57
     - the preempted flag is inverted
     - ``flow``: the idle context 1 shows a preempted job, and
       ``a_preempted_first``
   * - M58, M62
     - SPILL and RESTORE swap the scratchpad and work buffer sides of the block
       and flow segments
     - ``x_flood``: ``a_window``, a command outside the buffer of its plane
   * - M59
     - the high context's batch is one job whatever it had queued
     - ``x_preempt``: the high context ran one job of a batch of two or three
   * - M60
     - the batch counts up instead of down
     - ``x_flood``: the high context ran 30 jobs of a batch of 2
   * - M61
     - a stray response of context 0 is reported only when an R and a B stray
       arrive together
     - ``test-dma`` ``stray_responses``: no ``stray_pulse[0]`` for the seven
       stray cycles of context 0

The rows M63 to M66 were drawn with ``make mutants-draw MUTANT_COUNT=4
MUTANT_DRAW_UNITS=seq MUTANT_SINCE=9f48401`` from the 15 unique candidate
lines that the saved planes of the scratchpad image added to the sequencer.
All four are in control logic, because every sequencer line counts as such.
Each names the case ``x_repeat`` of the default build, and ``make mutants
MUTANT_IDS="M63 M64 M65 M66"`` killed all four.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - What catches it
   * - M63
     - a preemption needs a SPILL only when both segments have a plane that
       is not saved
     - ``a_yield_flags``, a preemption without a SPILL while a live plane is
       not saved, which the testbench's own model of the flags also rejects
   * - M64
     - the flag of G(l) is never set
     - ``a_du_with_grad``
   * - M65
     - segment A is planned from its du plane on in every copy
     - ``a_restore_whole``, a RESTORE of du(l) alone
   * - M66
     - the SPILL decision at the boundary is inverted
     - ``a_spill_needed``, a SPILL with every live plane saved

The rows M67 and M68 were drawn with ``make mutants-draw MUTANT_COUNT=2
MUTANT_DRAW_UNITS=dma MUTANT_SINCE=9f48401`` from the six candidate lines of
the read stream slice. M67 swaps the two entries at the output of the slice,
and ``test-dma`` catches it by the data comparison of the testbench and
``a_route_data`` of the path checker. M68 resets the slice only while reset
and ``clear`` are both high, so the slice leaves reset with random occupancy,
and the testbench sees beats on RD0 to RD3 that no transfer delivered.
``make mutants MUTANT_UNITS="dma warp"`` killed all eleven rows of the two
units, M67 and M68 included, in about 21 minutes of wall time.
Their rows name the case ``random_light`` alone, which is cheaper than every
other case of the testbench, and a run of both rows on it showed
``a_route_data`` catching M67 and ``a_reset_streams`` catching M68.

The rows M69 and M70 were drawn with ``make mutants-draw MUTANT_COUNT=2
MUTANT_DRAW_UNITS=spad MUTANT_SINCE=9f48401`` from the 20 unique candidate
lines that the request slots and the request order added to the scratchpad.
``make mutants MUTANT_UNITS=spad`` killed both, and M45 after its move.
The rows name the ``kib32`` build alone, where ``a_in_flight`` catches M69
and ``a_one_grant`` catches M70.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - What catches it
   * - M69
     - a loaded request never shows as valid in its slot
     - ``all_ports``: a port ready with two requests waiting in the
       testbench's own slots
   * - M70
     - the grant loop runs one channel too far and overwrites the bank grants
       of read channel 0 on banks 1 to 3
     - ``fill``: a response without a request, and ``a_one_grant``

The rows M71 and M72 were drawn with ``make mutants-draw MUTANT_COUNT=2
MUTANT_DRAW_UNITS=seq MUTANT_SINCE=609c9eb`` from the two candidate lines
that the batch clear at an abort added to the scheduler. Each names the case
``x_abort_batch`` of the default build, and ``make mutants MUTANT_IDS="M71
M72"`` killed both.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - What catches it
   * - M71
     - the count is cleared only when both contexts are aborted in the same
       cycle
     - ``a_batch_abort``, a high job taken after the abort of the high
       context during its batch
   * - M72
     - an abort leaves a batch of one
     - ``a_batch_abort``, in the part of the case that aborts the high
       context as the low job gives up the engine and pushes two cycles later

No row is drawn on the line that sets the preference of the scheduler when
an offer is not taken, because no operator of the fixed list changes that
line and the job-end branch of the same file holds the same text. The fault
that gives the preference to the offered context instead of the other one
is planted on a copy by the deliberate-bug task ``sched:bug_prefer`` of
``make formal``, which the proof of ``a_batch_abort`` rejects.

The rows M73 to M84 were drawn on the lines that the second solver chain
added, with ``make mutants-draw MUTANT_COUNT=10 MUTANT_DRAW_UNITS="iter dma
seq" MUTANT_SINCE=f292682`` from 108 control and 58 datapath candidate
lines. The draw gave no row in dma. Its changed lines only declare
parameters and wires, which the draw skips, so a second draw for dma alone
found no candidate line. M75 and M79 do not build and were retired (below),
and ``make mutants-draw MUTANT_COUNT=2 MUTANT_DRAW_UNITS="iter seq"
MUTANT_SINCE=f292682`` added M83 and M84. Of the ten rows left, M73, M74,
M76, M77 and M83 are in control logic. ``make mutants MUTANT_IDS="M73 M74
M76 M77 M78 M81 M83 M84"`` killed seven rows with the cases named in their
targets and proved M76 equivalent, and ``make mutants MUTANT_IDS="M80
M82"`` killed the other two. When the two-chain solver was given its
output slices, M77 moved with its fault to the line that now forms the
joiner's row flag ahead of the slice (``join_eol``), and M78, M80 and M84
moved with their unchanged lines. ``make mutants MUTANT_IDS="M77 M78 M80
M82 M84"`` then killed all five rows of ``rtm_iter.v`` with their targets,
each with the failure that the table below gives.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - What catches it
   * - M73
     - the descriptor check refuses every level of nonzero width
     - ``reset_start`` of the ``two`` build: the job ends with no pass
   * - M74, M83
     - the nominal length of a two-chain SOLVE window takes a height or a
       beat count 4,096 too large
     - ``deadline`` of the ``two`` build: the nominal length of each SOLVE
       level against the testbench's own pair term
   * - M76
     - the far range of the column division is clamped only above the
       level width, not at it
     - proved equivalent by eqy (below)
   * - M77
     - the joiner marks every record of chain 1 as a row end, and gives
       chain 1's ``eol`` while it passes chain 0's records
     - ``test-iter-pair`` ``width_9_final_single``: ``a_row_length`` of
       the record stream checker
   * - M78
     - an iterating SOLVE0 pass, and a pass that does not iterate, read du
     - ``solve0_width_9``, which fails with three errors of the
       testbench's stream checks
   * - M80
     - chain 0's output FIFO keeps the four records of the one-chain unit
     - ``final_worst_join1`` of the ``s32w512`` build (below)
   * - M81
     - the pair FIFO writes the data of the first and second pixel to the
       wrong bank
     - ``width_4``: records against the model
   * - M82
     - chain 1's need N_1 counts the chain lag down instead of up, which
       sizes its pair FIFO to half a line
     - ``final_worst_join1`` of the ``s32w512`` build (below)
   * - M84
     - chain 1's core starts at the lower of the core start and the cut
     - ``width_9``: ``a_row_length`` on ``m_rec1``

M76 changes ``far_range >= width`` to ``>`` in ``rtm_seq_cut``. The two
differ only when the far range equals the width, that is when the cut equals
the halo ``S``. The term before the OR, ``cut <= S``, is then true, so the
result is the same for every ``STAGES``, and eqy proves the row at the
default of 32 in 7 s.

M80 and M82 change FIFO depths only, so a pass shows them only where the
depth they remove is needed. In ``s8w60`` M80 leaves chain 0 an output FIFO
of 4 records instead of 52, and M82 sizes chain 1's pair FIFO to 30 pixels
instead of 48, one below N_1. Both passed every case of that build, the
``_worst_join1`` cases and the ``final_tall_<W>`` sweep included, and M80
also passed the ``iter_pair`` tasks ``final_skew``, ``solve_skew``,
``final_tall`` and ``solve_tall`` in a trial run, so the derived depths hold
a margin that these small passes do not use. At the default chain size, M82
leaves 256 pixels where N_1 is 303 and M80 leaves 4 records where a core row
is 480. The 960 x 46 FINAL pass of ``final_worst_join1`` in ``s32w512``
then fails with both, and so does ``solve0_worst_join1``, while both
``_worst_skew`` cases still pass.

The rows M49 to M52 were picked by hand, because a draw of the pyr unit did
not reach the packed columns of a pyramid level or the split kernel products.
They change the bypass of a column read that meets its own write-back, the
row-0 fill, the flush of an odd height and the negation term of the high
product part. The last fault shows only under a kernel whose recoding has a
negative digit in the high part. Neither the default kernel nor the impulse
kernel has one, and a random kernel has one only by chance, so the pyr
testbench runs ``kernel_negative_digits`` with the kernel 160, 40, 8. ``make mutants MUTANT_UNITS=pyr`` kills all eight pyr rows
in 8 min 12 s of wall time.
M12 and M47 name the 240-pixel build alone (``PYR_BUILDS=line240``), so that
their mutants build one testbench instead of two. A run of both rows on it
killed M12 in the case ``after_reset`` and M47 in ``default_64x48``.

A mutant that stops the sequencer or a DMA channel makes a case wait out the
job timeout of each job (200,000 cycles in the sequencer testbench) or the
case watchdog (400,000 cycles in the DMA testbench), which takes longer than
the build, so such rows name a short case that fails early. A row on the solver chain or stage names a case of the ``s8w60`` pair build,
because the ``test-iter`` build holds the chain at five sizes and a mutant
takes about three times the CPU time there. ``make mutants MUTANT_IDS=<row>``
killed each row below with the target it names.

.. list-table::
   :header-rows: 1

   * - Row
     - Target
     - What catches it
   * - M06
     - ``test-dma DMA_CASES=copy_rate``
     - ``a_valid`` of the copy path, at cycle 165
   * - M10
     - ``test-seq SEQ_BUILDS=default SEQ_CASES=reset_start``
     - the single job after a reset gets no record before the job timeout
   * - M42
     - ``test-seq SEQ_BUILDS=default SEQ_CASES=reset_start``
     - the pass sequence and cycle count of the job against the testbench's
       own
   * - M15, M22
     - ``test-iter-pair ITER_PAIR_BUILDS=s8w60 ITER_PAIR_CASES=width_9``
     - records against the model
   * - M73
     - ``test-seq SEQ_BUILDS=two SEQ_CASES=reset_start``
     - see the table above

A row whose target is ``eqy`` is not simulated. The runner writes the
mutated copy of its file and proves it equivalent to the original with eqy,
at the parameters the row gives (``eqy LINE_W=8`` elaborates the row's
module with ``LINE_W`` set to 8). ``NOMATCH=a,b`` leaves the nets ``a`` and
``b`` of the row's module unmatched in both designs, so that they are no cut
points and the proof keeps the logic between them. A row whose target is
``sby TASK=<task>`` is proved instead with that task of
``formal/equiv/equiv.sby``, or with
every task that carries ``<task>`` as a tag, one after the other. Each is a
SymbiYosys miter of the original unit and the mutated copy, which is renamed so
that both can be elaborated together. A proof that fails or does not finish
counts as a survivor, and a proof that runs out of time is stopped together
with the solvers it started.

eqy cannot prove a mutant that drops a reset term, because it cuts both designs
at every matched register and so loses the reset that hides the change. The
miter of ``rtm_iter`` (``rtm_iter_equiv_fv``) therefore starts both copies
from one state in reset, drives them with the same inputs at ``STAGES=1`` and
``CHAIN_W=8`` and proves by k-induction of depth 1 that every output stays
equal. Its invariant ties every register and RAM word of the two copies,
except the registers the mutants touch, which are tied from the first
``pass_start`` after reset on. Before that pass start, the chain must be at
rest (mode idle, no advance, every stage disabled), and the gradient delay
buffer's read address must stay inside its words. The RAMs are mapped to
flops, so that the solver sees every word of both copies. ``equiv:iter_cover``
shows a pass start, and a record leaving, after a reset that followed a pass.

Rows that left the table are listed in ``dv/mutants/retired.csv``:

- M29 (warp sampler) and M37 (flow upsampler) do not build, because Verilator
  treats the width warning of their mutants as an error.
- M20 and M27 (solver stage) lost their lines when the stage products were
  split for timing.
- M16, M17, M18 and M28 changed case labels of the generated reciprocal seed
  table and fail the lint checks of the unit build. Generated tables are left
  out of the draw.
- M26 (post) lost its line when post began to write G alone.
- M40 (pyramid level) lost its line when the four row buffers of a level
  became one buffer of packed columns.
- M33 (warp sampler) and M46 (scratchpad bank) make the loop of a procedural
  block endless. Yosys elaboration stops at its unroll limit, so neither
  mutant builds for synthesis, and a Verilator simulation of either hangs at
  time zero before the cycle watchdog can act.
- M02 (sequencer job) lost its line when the sequencer was rewritten for two
  contexts and formatted with Verible, which took the alignment space out of
  its assignment.
- M44 (scratchpad bank) and M48 (bank arbiter) lost their lines when the
  round-robin arbiters of the banks made way for the request slots and the
  request order of the scratchpad.
- M75 (solver unit) makes the check of ``CHAINS`` fire for every value, so
  no build elaborates.
- M79 (solver unit) widens the zero padding of the take column step. The
  sum keeps the same low bits, but Verilator treats the width warning as an
  error, and eqy did not finish on the two-chain unit, which it split into
  65,148 partitions, so the run was stopped after 10 minutes.

The rows M10, M11, M30 and M35 hold texts that stand on several lines of
their file, so ``make mutants-relocate`` cannot follow them, and their line
numbers must be set by hand when their files change. The draw takes only
lines whose text is unique in their file.

Before the rows M63 to M66 were added, ``make mutants MUTANT_JOBS=2`` over
the whole table of 49 rows passed: 44
mutants were killed by the targets of their rows, M11, M21, M24, M41 and M55
were proved equivalent, and none was waived. The run took 30 min 41 s of
wall time and 49 CPU-minutes on a shared machine of 8 cores, with the unit
test builds in the compile cache. The eqy proof of M55 took 698 s of it.

M11 and M24 drop the reset of the head counters and of the pass
configuration registers of the solver chain, and the miter proves both
equivalent (``sby TASK=m11``, ``sby TASK=m24``). M21 raises the reset value
of a pass setting of the gradient unit, and the gradient unit miter proves it
equivalent (``sby TASK=m21``, below). No row is waived. M41 raises the
saturation bound of the solver stage from greater-than to greater-or-equal,
which gives the same value at the bound, and eqy proves it equivalent at
``LINE_W=8``. The mutants that are not killed, proved or waived are listed in
``MUTANT_KNOWN_SURVIVORS`` of the Makefile and in the README known issues.

M55 sets the value of the global read decode of the register file to 1 for an
offset that is no global register. That value is read only when the decode
hits, so no APB read can show it. With every net matched, eqy cut the design
at ``global_hit`` and ``global_value``, proved ``global_hit`` equal and then
failed on bit 0 of ``global_value``, whose gold and gate values differ. The
row therefore names ``NOMATCH=global_hit,global_value``, and eqy proves
``rd_value``, ``hit`` and ``s_apb_prdata`` equal from the read offset itself.
To show that this setting can fail, the same configuration was run by hand
once on a copy with a deliberate test bug that sets the read value of GCMD
to 1, which software can read. eqy rejected it at the partition of
``rd_value``.

Gradient unit miter
~~~~~~~~~~~~~~~~~~~

M21 raises the reset value of ``p1_reg`` in ``rtm_grad`` from 0 to 1. The
register is read only by the coefficient copies of the five multipliers of
p1. The unit takes no pixel before the first ``pass_start`` after a reset or
a clear, because ``s_luma_ready`` needs ``in_open_reg``, which only a SOLVE0
or GRAD pass start sets, two cycles later. Every pass start loads ``p1_reg``
from ``pcfg``, whatever its kind. Until then the multipliers form
products from the reset value, but only in slots that hold no pixel, and no
such slot enters the output FIFO. No input sequence makes the reset value
visible, whether it keeps the pass boundary rule of the microarchitecture
specification (section Pass configuration) or not. No unit case can
therefore kill M21, and it is proved equivalent instead.

The miter ``rtm_grad_equiv_fv`` drives the original unit and the mutated copy
at ``LINE_W=4`` with the same inputs, and starts both from one state in reset.
It makes no other assumption, so the proof holds for every input sequence,
including those that break the pass boundary rule. From the second cycle on
it compares ``s_luma_ready``, ``m_grad_valid``, ``m_grad_data``,
``m_grad_eol`` and ``m_grad_eof`` in every cycle, the data also while valid
is low. The invariant of the k-induction of depth 1 has four parts:

* Every control register, the line buffer words and read registers, the
  window columns ``prev1_reg`` and ``prev2_reg`` and the output FIFO are equal
  in the two copies.
* The pass settings (``tri_reg``, ``p0_reg``, ``p1_reg``, ``d1_reg``,
  ``alpha2_reg``, ``width_reg`` and ``height_reg``) are equal from the first
  pass start after a reset or clear on. Before it the unit is at rest: no
  valid bit is set, the input is closed, the vertical scan is idle and the
  FIFO is empty.
* A datapath stage at depth d behind the pass settings is equal once d
  cycles have passed since that pass start, counted from 0 in the cycle after
  it. The temporal filter holds depths 1 to 6,
  the vertical filter 7 to 14, the horizontal filter 15 to 21 and the
  reciprocal 22 to 41.
* A pixel reaches each stage at least one cycle after the stage became
  equal, and the last stage of the reciprocal no earlier than 41 cycles after
  the pass start. No stage stalls while the values formed from the old
  settings move out, so every stage is equal from 41 cycles on.

The harness marks the equal depths with one flag register each, which
together form a thermometer code. Only the pass settings are loose, so the
harness also fits other mutants that change the reset value of a pass
setting, but only M21 has been run on it.

One induction step over all states, with each stage tied while it held a
pixel, did not finish within 15 minutes with bitwuzla, nor within 7 minutes
with yices or boolector. The solver proves two copies of a multiplier equal
only when it can substitute the operands of one copy by those of the other,
and it cannot substitute an equality that holds under a condition. The step
is therefore split into ten cases, one sby task each, by the flags of the
state that the step leaves. A case assumes every flag outside its range
constant, and no range holds the step into the partial products of a
multiplier. The assumption is placed on a register that holds the flags of
the cycle before, so it restricts the state that the step leaves and not the
state that it reaches. Every state of the invariant has a thermometer code,
which falls in exactly one case, so the ten tasks together prove the step
from every state.

.. list-table::
   :header-rows: 1

   * - Task
     - Cycles since the pass start, in the state that the step leaves
   * - ``m21_1``
     - none, the unit is at rest
   * - ``m21_2``
     - 0
   * - ``m21_3`` to ``m21_9``
     - 1 to 8, 9 to 15, 16 to 20, 21 to 27, 28 to 31, 32 to 36 and 37 to 40
   * - ``m21_10``
     - 41 or more

``sby TASK=m21`` in the table runs every task tagged ``m21``, and the mutant
counts as proved only when each of them passes. In ``make mutants
MUTANT_UNITS=grad MUTANT_JOBS=2`` the ten tasks took 186 s of process time
together, as SymbiYosys reports it in their logs, and 249 s of wall time one
after the other, on a machine of 8 cores with a load average of 11 to 13.
Each task elaborates the two copies again, which takes most of its time.

These runs show that the miter can fail and that it is not vacuous. Only the
first is part of ``make formal``, and the other three were run by hand once.

.. list-table::
   :header-rows: 1

   * - Run
     - Copy of ``rtm_grad``
     - Result
   * - ``equiv:grad_bug``, bounded, 3 steps
     - deliberate test bug: ``in_open_reg`` resets to 1
     - ``a_luma_ready`` fails at step 1 with a counterexample trace, as the
       task expects
   * - bounded, 24 steps, all assertions
     - mutant M30, which ``test-grad`` kills
     - the tie of horizontal stage 2 fails at step 18
   * - bounded, 50 steps, output assertions only
     - mutant M30
     - ``a_grad_data`` fails at step 47. The first record of the mutant
       entered the FIFO in a reset cycle, so its data differ while valid is
       low.
   * - ``equiv:grad_cover``, 50 steps
     - mutant M21
     - ``c_loose`` (the settings of the copies differ) is reached at step 1
       and ``c_record`` (a record leaves after that) at step 47

The proof runs at ``LINE_W=4`` on the behavioural RAM arrays, so the macro
tiling of the full-size build is not covered. The register lists, the stage
depths and the case table of the harness follow the present pipeline and must
be updated with it.
