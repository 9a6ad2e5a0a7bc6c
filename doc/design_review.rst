Design review
=============

The architecture plan was reviewed before design work by reviewers who had no
part in it. They worked concrete cases through the plan, recomputed its
budgets and reported only faults they could demonstrate. Cases R1 to R11 come
from the review of the plan, R12 to R15 from a second review of the fixed
plan, R16 to R22 from the review of the plan for two camera contexts, and R23
to R26 from the review of the plan for the second solver chain. The plan was
fixed after each review. R27 to R31 were found while the second chain was
built, and R32 in a later review of the nominal lengths. The table gives them
in the same form.

The budgets held on recomputation: about 4.8 M cycles for the default job
against 6.0 M, 57.0 MB of AXI traffic (58.4 MB in three-frame mode) against
60 MB, at most 0.41 beats a clock against 0.7 available under 30% stalls,
about 6 read bursts in flight against 16, and 486,720 of 524,288 scratchpad
bytes.

The test or run column names the make target that runs the covering test.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 17 8

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
     - Status
   * - R1
     - Settings were copied when a job started, not when it was pushed. With
       a 960 x 540 job queued, software programs 1920 x 1080 for the next job
       and pushes it. The queued job then runs at the new size and writes past
       its buffers.
     - High
     - A push captures every descriptor and job configuration register into
       the queue entry.
     - ``test-csr`` (push capture), ``test-top`` ``rewrite_between_pushes``
       (settings rewritten between pushes while a job runs, every write checked
       against its own job's buffers)
     - passing
   * - R2
     - Early stop summed the data-term correction, which stays near 0.04
       pixel per pixel on a noisy 120 x 68 level even after 1,024 iterations.
       No threshold separates converged from unconverged levels.
     - High
     - The sum is the change of du and dv since the previous iteration at the
       same pixel, taken at the last stage.
     - ``test-iter`` (change sum against the model), ``test-seq`` (threshold
       boundary), ``test-top`` ``early_stop_first_pass`` and ``four_levels``
     - passing
   * - R3
     - With a budget of 100,000 cycles the plan skipped PYR and ran four ZERO
       passes, 688,560 cycles against the 649,664 allowed.
     - High
     - PYR always runs. Before any flow exists the write-out is empty and the
       record says so. A job completes within its budget plus the longer of
       PYR and the longest level-1 pass.
     - ``test-seq`` (deadline scenarios), ``test-top`` ``four_levels`` (budget
       sweep at 128 x 96 checking job cycles against that bound and the
       written flow against the model), ``stripe_deadline``,
       ``target-deadline`` (one full-size point)
     - passing
   * - R4
     - A PYR pass that was skipped or cut short left the next queued job
       reading a pyramid that was never built, with no flag.
     - High
     - The engine records the last completed pyramids, reset, abort and
       errors clear the record, and a job that does not match runs as a
       flagged sequence start. ``DESC_FLAGS.PREV_VALID`` overrides the record.
     - ``test-seq``, ``test-top`` ``seq_start`` (first job after reset, abort
       and AXI error during PYR, mismatched base, flags, reset),
       ``three_frame``
     - passing
   * - R5
     - At a striped level SOLVE0 iterated nothing but counted as a pass. Its
       zero change triggered early stop, and a cap of P gave P - 1 passes.
     - High
     - A striped level writes G in a GRAD pass that is not counted and runs P
       SOLVE passes, the first from du = 0. Early stop is tested only after a
       pass that iterated.
     - ``test-seq`` (stripe plan, caps, early stop), ``test-iter`` (stripe
       core columns against the unstriped model), ``test-top`` on the striped
       build: ``stripe_levels``, ``stripe_early_stop``, ``stripe_vs_unstriped``
       (flow and confidence against an unstriped model run, byte for byte)
     - passing
   * - R6
     - After a reset of the block alone with reads in flight, late R beats
       and B responses arrived, underflowed counters or entered FIFOs as data.
     - Medium
     - The interconnect must be reset with the block, or software aborts and
       waits for ``STATUS.DRAINED`` first. The DMA discards responses for IDs
       with nothing outstanding and sets ``STICKY.STRAY``.
     - ``test-dma`` (stray responses, also in the cycle of the handshake, reset
       in mid-traffic), ``formal`` (``dma:route``, bounded), ``test-top``
       ``reset_mid_pass``, ``abort``, ``stray``
     - passing
   * - R7
     - ``make pnr`` and ``make synth`` could not run. Only the chain shrank in
       the pnr build, which left about 7 Mbit of arrays as cells, and no macro
       mapping was chosen.
     - High
     - The pnr build uses 240-pixel lines in every unit and a scaled
       scratchpad. Every array over 4,096 bits goes through the RAM wrappers
       to ASAP7 macros listed in the flow configuration.
     - ``synth`` of the whole top at full size with cell and macro counts per
       unit, ``pnr``
     - whole top synthesized and timed before placement with positive slack,
       ``make pnr`` not passed
   * - R8
     - The full-size target runs, about 17 M simulated cycles, had no time
       budget against the CI aim.
     - Medium
     - Previous pyramids are preloaded, one default job measures latency and
       traffic, the model runs in C++ through DPI-C, and the bound is swept at
       a small size with one full-size point.
     - ``target-three-frame`` (simulation speed reported in the README)
     - measured
   * - R9
     - Without the scratchpad a job moves about 67.6 MB, over the 60 MB
       target.
     - Low
     - The traffic target applies to builds with the scratchpad. The figure
       without it is not reported.
     - ``target-default`` (traffic counters), ``test-top`` ``spad_regions``
       (default and no-scratchpad builds)
     - not measured without the scratchpad
   * - R10
     - The gradient delay buffer was listed at 973 words while the stage lag
       at a pipeline depth of 16 is 977, so every stage would read another
       pixel's gradients.
     - Low
     - The depth is derived from the chain line length plus 1 plus the stage
       pipeline depth.
     - ``test-iter`` (full line length and small widths, stage k against k
       iterations)
     - passing
   * - R11
     - With memory slower than nominal, passes launched on their nominal
       lengths overran the budget by more than one pass.
     - Medium
     - N(P) is the larger of the nominal length and the last measured length
       of the same kind at the same level, and the interface states the
       memory rate the bound assumes.
     - ``test-top`` ``four_levels`` (required memory model),
       ``target-deadline-slow`` (400 cycles of latency and 50% stalls,
       reported as characterization)
     - sweep passing, slower-memory run within its budget
   * - R12
     - The previous-pyramid record held only a base. A job at the same base
       with more levels or another size used levels that were never built.
     - High
     - Each record entry holds the base, W0, H0 and the levels built, and a
       match needs the same size and at least the job's levels.
     - ``test-seq``, ``test-top`` ``pyramid_record`` (same base with more
       levels, another width or height)
     - passing
   * - R13
     - A pass length measured in an earlier job, for example under a memory
       stall, stayed in N(P) and could refuse level 1 in every later job.
     - High
     - Measurements are cleared at job start.
     - ``test-seq``, ``test-top`` ``deadline_reset`` (a slow large job followed
       by a small one)
     - passing
   * - R14
     - A 66-row warp line cache had no free row to load the next row without
       overwriting a row still inside the window of plus or minus 32 rows.
     - High
     - The cache has 68 rows and loads only rows outside the current window.
     - ``test-warp`` (vertical flow beyond 32 rows, u = -200 and v = -32 while
       the next row loads)
     - passing
   * - R15
     - Striping level 3 with a short chain line needs a second du plane,
       which overflows the scratchpad.
     - Medium
     - The second du plane of a striped level always lives in the work buffer
       in external memory.
     - ``test-top`` ``stripe_spad`` (striped build with the scratchpad),
       ``target-stripe-spad`` (full size, level 3 striped, no AXI request to
       the level 3 and 4 G or du planes)
     - passing
   * - R16
     - Context 1 runs a level-1 pass with reads and AW bursts outstanding.
       The driver of context 0 aborts its preempted job, sees its own
       drained bit at once and resets the block, which cuts the bursts of
       context 1 and loses its job.
     - High
     - A global drained bit (no job in either context, nothing outstanding)
       and a global abort. A reset of the block needs both contexts quiet,
       and a driver of one context recovers with its own abort and error
       clear only.
     - ``test-top`` ``ctx_abort`` (abort of one context while the other runs,
       the other job completing correctly), ``ctx_global_abort`` (global
       abort, global drained bit, and a reset in mid-traffic of the other
       context)
     - passing
   * - R17
     - Context 1 is high and halted on DECERR with jobs queued, or its
       completion queue is full. Context 0 is spilled at its next pass
       boundary and never resumes, because the high context counts as
       pending.
     - High
     - A context is ready only if it is not halted and has a preempted job,
       or a descriptor and room in its completion queue. Both modes choose
       among ready contexts only.
     - ``test-top`` ``ctx_high_halted`` (high context halted by an AXI error,
       and high context with a full completion queue, while the low job
       completes)
     - passing
   * - R18
     - The job of context 0 is preempted and spilled, and software switches
       to equal mode. The next job of context 0 is taken while the preempted
       one still holds the only job state of context 0, so a job is lost or
       completions leave submission order.
     - High
     - A preempted job resumes before any new descriptor of its context in
       every mode, and a write of the mode takes effect at the next pass
       boundary.
     - ``test-top`` ``ctx_random_1`` and ``ctx_random_2`` (mode changes at
       random pass boundaries with both queues busy, every completion of each
       context checked in order against the model)
     - passing
   * - R19
     - The low job has no bound at all. A high context that keeps pushing
       jobs holds the engine for tens of millions of cycles, and the stopped
       deadline counter never flags the frame.
     - High
     - At each preemption the high context runs only the jobs queued when it
       took the engine, and then the low job runs at least one pass before
       the next preemption. The bound of the low job holds in its own engine
       time, the completion record reports preemptions and cycles preempted,
       and the latency target is stated for jobs that were not preempted.
     - ``test-top`` ``ctx_high_flood`` (high context pushing jobs without
       pause during a low job, which progresses between batches, with its
       engine-time bound and record fields against the testbench's own
       count), ``target-two-camera`` (full size), ``test-seq``
       ``x_abort_batch`` and ``formal`` ``sched:batch`` (``a_batch_abort``)
       for descriptors pushed after an abort of the high context during its
       batch
     - passing
   * - R20
     - An abort of the high context during the SPILL of the low job stops
       the copy halfway. The low job later restores a half-written image and
       writes wrong flow with a good status.
     - High
     - SPILL and RESTORE belong to the low job, and only its own abort or
       error ends them early. The image counts as saved only after the last
       write response of the SPILL.
     - ``test-top`` ``ctx_abort`` (abort of the high context at random
       points of a RESTORE, the flow of the low job equal to the model bit
       for bit), ``ctx_abort_spill`` (abort of the high context during the
       SPILL), ``ctx_preempt_boundaries`` (preemption at every kind of
       boundary against the job run alone)
     - passing
   * - R21
     - The deadline reservation left out the SPILL and a second preemption
       during the write-out, so a low job could end about 21,000 to 30,000
       cycles past its budget. A job that became low through a mode write
       reserved nothing.
     - Medium
     - In every mode the check reserves a SPILL and a RESTORE of the image
       that P and each write-out pass leave live.
     - ``test-top`` ``ctx_deadline`` (budget sweep of each context with
       preemptions at the tightest boundaries and a mode change mid-job, the
       high job checked in wall time and the low job in engine time),
       ``ctx_deadline_no_flow``
     - passing
   * - R22
     - A high job pushed during a RESTORE preempts again before any low pass
       ran and spills the same image again. Two such cycles push a
       three-frame job over 60 MB.
     - Low
     - The low job runs at least one pass other than RESTORE before the next
       preemption. A SPILL copies only the planes written since the last
       SPILL of the level (Interface chapter, section Saved planes), which
       gives a default three-frame job preempted twice at level 3 59,782,464
       bytes. Two SPILLs of the whole level-3 image would give 60,074,304.
     - ``test-top`` ``ctx_traffic_tri`` (traffic of a low job preempted
       twice in three-frame mode, against 60 MB), ``ctx_traffic_tri_level3``
       and ``ctx_traffic_level3`` (both preemptions at level 3, three-frame
       and two-frame), the ``ctx_saved_*`` tests, ``target-two-camera``
       (traffic of a default low job preempted once)
     - passing
   * - R23
     - The joiner deadlocks in the fused final pass at level 1. With
       512-column ranges and a stage pipeline of 16, a chain's output runs 33
       rows and 32 columns behind its input, so chain 1 finishes row y only
       after the divider has passed row y + 34 up to column 479, while chain 0
       has already emitted 416 records of row y + 1 that the joiner cannot
       take. With half-line input FIFOs and a small output FIFO, chain 0
       stalls, the divider blocks and chain 1 starves.
     - High
     - Chain 0's output FIFO holds a whole core row of records, and every
       FIFO depth of the pair is derived from the lag of each chain over
       every level width (microarchitecture chapter, section Solver chains).
     - ``formal`` ``iter_pair:*`` (progress of the divider, both chains and
       the joiner at a size where the lag is not a whole number of rows and
       the ranges differ, and ``iter_pair:bug_depth`` on a copy with a queue
       one row too shallow), ``test-iter-pair`` (the width with the largest
       joiner backlog), ``test-top`` ``pair_final_lag`` (fused final passes at
       level-1 widths 100, 165, 300 and 500), ``target-default`` (full size)
     - passing
   * - R24
     - The pair's width limit 2 CHAIN_W - 2S is wrong when CHAIN_W - S is not
       a multiple of 8. With CHAIN_W = 108, S = 8 and W = 200, the cut is at
       104 and chain 0 is fed 112 columns into 108-column buffers. At striped
       levels a core taken as [0, c0) of the stripe writes the stripe's left
       halo over the neighbour's core and counts it twice in the early-stop
       sum.
     - Medium
     - The limit is 2 floor8(CHAIN_W - S), checked at elaboration and in the
       descriptor check. The cut is a multiple of 8 columns of the level, and
       a chain's core is the stripe's core inside its own range.
     - ``test-top`` ``chain_stripe_vs_unstriped`` and ``chain_stripe_levels``
       (build ``chain_striped``, ``CHAIN_W = 60`` and ``STAGES = 8``, bit for
       bit against the unstriped model with early stop), ``pair_limit``
       (level 1 at the limit of 16 columns and one past it), ``test-seq``
       (builds ``two`` and ``two_striped``), ``test-iter-pair`` (build
       ``s8w60``)
     - passing
   * - R25
     - Real passes run past the nominal length. The level-1 pure SOLVE is
       read-bound (0.703 beats a clock needed, 0.70 available) and the chain
       fill still follows the last input, so it takes about 295,100 cycles
       against a nominal 293,408. The same maximum applied to SOLVE0 or the
       fused final pass gives 293,000 against about 535,000.
     - Medium
     - A split SOLVE pass takes the larger of rows times the wider range and
       its read beats at 0.7 beats a clock, plus the chain fill and 1,024
       cycles. The one-pixel passes keep their formula. The interface chapter
       states that the required memory model serves R and W independently.
     - ``test-top`` ``pair_deadline`` (budget sweep at 1920 x 96 with the
       required memory model), ``pass_lengths`` (builds ``no_spad`` and
       ``chain_striped``), ``test-seq`` (every nominal length of the deadline
       checks against the testbench's formula), ``target-default`` (every
       pass at full size against its nominal length)
     - passing
   * - R26
     - The budget text gave 24 bytes a clock as 0.7 of the read channel's
       peak, and the one-chain total as 4.9 M against the plan's 4.77 M.
     - Low
     - 22.5 bytes a clock, 0.70 of the peak, read-bound at about 1.87 pixels
       a clock at level 1.
     - ``target-default`` (rate of the level-1 and level-2 SOLVE passes)
     - see the README's measured results
   * - R27
     - The plan writes chain 1's core columns through WR4 in SOLVE0 too, but
       SOLVE0 also writes G through WR0, which takes whole rows in raster
       order, so chain 1's G would have no channel.
     - Low
     - SOLVE0 joins the chains like the fused final pass. It runs at one
       pixel a clock from the warp and gradient units either way, so WR4
       carries chain 1's core du in split SOLVE passes only.
     - ``test-iter-pair`` (lanes of every pass kind), ``test-top`` (every
       job of the default build, the model's G and du planes bit for bit)
     - passing
   * - R28
     - Half-line input FIFOs deadlock the fused final pass at 960 columns in
       the reverse direction of R23. Chain 1 must hold 303 pixels while the
       joiner waits for chain 0's row, and its half-line FIFO and its own
       input FIFO hold 261.
     - High
     - The depth of each chain's input FIFO is the larger of half a chain
       line and the backlog of that wait, computed at elaboration over every
       width the pair takes (320 pixels for chain 1 in the default build).
     - ``formal`` ``iter_pair:final_skew`` and ``iter_pair:final_tall``,
       ``test-iter-pair``, ``target-default`` (fused final pass at 960
       columns)
     - passing
   * - R29
     - A GRAD pass at a striped level 200 columns wide takes up to 6,738
       cycles from launch to the next launch against a nominal 6,304 with the
       required memory model, in the one-chain and the two-chain build alike,
       so the deadline bound can be exceeded by that margin at such levels.
       The earlier striped builds ran only narrower striped levels.
     - Medium
     - The warp unit issues the first pixel of a pass only once its line
       cache holds every row that the first output row can sample, and the
       cache loads two pixels a clock, so GRAD waits before its first output,
       which its formula did not count. The rows after that run at one pixel
       a clock. The GRAD nominal length counts that wait (interface chapter,
       section Deadline), and the sequencer and both testbenches follow it.
     - ``test-top`` ``pass_lengths`` (builds ``chain_striped`` and
       ``striped``), ``test-seq`` (every nominal length of the deadline
       checks against the testbench's formula)
     - passing
   * - R30
     - A split SOLVE0 pass at a level of 300 x 50 takes about 31,700 cycles
       from launch to the next launch against its nominal length of 29,496
       with the required memory model, and one chain of 8 stages overruns
       SOLVE0 at 240 x 5 by up to 34 cycles. SOLVE0 warps, so it waits for
       the warp line cache as GRAD does, but its nominal length had no term
       for that wait. A chain lag of 32 stages hides the wait on one chain,
       and 8 stages or two chains do not.
     - Medium
     - SOLVE0 has a nominal length of its own, which counts the cache wait,
       two rows of the gradient unit's row delay and, when the level is
       divided, the later start of chain 1 (interface chapter, section
       Deadline). The sequencer and the testbench formulas follow it.
     - ``test-top`` ``pass_lengths`` (build ``no_spad`` and the 8-stage
       builds), ``test-seq``
     - passing
   * - R31
     - The chain fill of the nominal lengths counted ``W + 1 + 16`` cycles a
       stage, while a stage emits a pixel 20 enables after the pixel below
       and to the right of it arrives (microarchitecture chapter, section
       FIFO depths). At 32 stages the fill term of every iterating pass was
       128 cycles shorter than the lag of the stages, which only the 1,024
       cycles of fixed fill covered. In ``test-iter-pair`` five whole-pass
       bounds taken from the old term were missed by 4 to 38 cycles.
     - Low
     - The fill is ``W + 1 + 20`` cycles a stage in the interface chapter,
       the sequencer's nominal lengths and the testbench formulas. The unit
       test bounds a whole pass by the rows and the lag of the wider chain,
       with the lead of du behind its gradient, or of chain 1 from the
       clock the divider reaches its first column, plus 32 cycles.
     - ``test-iter-pair`` (the ``_fill`` cases), ``test-seq`` (every nominal
       length of the deadline checks against the testbench's formula),
       ``test-top`` ``pass_lengths`` (every build that runs it)
     - passing
   * - R32
     - A striped SOLVE over few rows runs past its nominal length: two chains
       of 8 stages with 16 core columns a stripe take 7,109 cycles at 120 x 4
       (8 stripes) against 6,624, and one chain with 24 core columns takes
       11,088 at 239 x 5 (10 stripes) against 10,883. Each stripe is launched
       only after the last write response of the stripe before it, so every
       stripe pays the memory latency and the steps between stripes, while
       the 1,024 cycles of fixed fill were counted once for the pass.
     - Medium
     - Every stripe of a striped SOLVE has a fixed fill of its own in the
       nominal length (interface chapter, section Deadline), and the
       sequencer and the testbench formulas follow it.
     - ``test-top`` ``pass_lengths`` (the 8-stage striped builds),
       ``test-seq``
     - passing
