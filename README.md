# Rotuma-OFA

Rotuma-OFA is a dense optical flow accelerator IP. It computes a Horn-Schunck
motion field at half the input resolution (960 x 540 from 1920 x 1080 10-bit
luma) over a pyramid of up to four levels. The solver is two chains of 32
Jacobi stages, each solving about half of every row's columns, so each pass
through memory runs 32 iterations and a pass that only iterates streams close
to two pixels a clock. Software drives the block through APB4 registers and a queue of
eight job descriptors, and the block moves its data over one AXI4 256-bit
manager port. Two camera contexts, each with its own register page, queues
and interrupt, share the engine with preemption at pass boundaries.

```
            APB4                                   AXI4 256-bit
             |                                          |
        +---------+   descriptors   +---------+   +-----------+    +----------+
        | rtm_csr |---------------->| rtm_seq |-->|  rtm_dma  |<-->| rtm_spad |
        |  queues |<----------------| passes, |   | 2D walkers|    | 512 KiB  |
        +---------+   completions   | stripes |   +-----------+    | 4 banks  |
             |                      +---------+     |    ^         +----------+
          irq[1:0]                       | pcfg     v    |
                    RD0 --> rtm_pyr --------------------+  |
                    RD0,RD1,RD2 --> rtm_warp --> rtm_grad   |
                    RD3 (coarse flow)  |  U        | G     |
                                       |           v       |
                    RD4 du, RD5 G ---> | ----> rtm_iter    |
                    (two pixels a      |  (divider, two    |
                     transfer)         |   chains of 32    |
                                       |   stages, joiner) |
                                       |     |        |    |
                                       v     |        +----+ WR4 (second
                                    rtm_prop <-+            |  chain's du)
                                       |                   |
                                    rtm_post --------------+ WR0..WR3
                                    (median, confidence, packing)
```

## Features

- Four-level pyramid built at four input pixels a clock, with a programmable
  five-tap kernel.
- Bilinear flow upsampling and warping with 68-row line caches per warped
  frame, and a count of samples clamped into the cached rows.
- Two-frame and three-frame gradient modes with programmable three-tap
  prefilter and derivative coefficients, and the reciprocal
  1/(alpha^2 + Ix^2 + Iy^2) by seed table and one Newton step.
- Two chains of 32 Jacobi stages, each with its own line buffers, gradient
  delay buffer and border replication, and an early-stop accumulator over
  both. A divider feeds each chain its columns of every row with a halo of
  one column a stage around the cut, a joiner restores raster order where the
  output goes on to the propagation and output units, and the second chain
  writes its columns of a SOLVE pass through a write channel of its own
  (WR4). The results are bit-identical to one chain, and a one-chain build
  (`CHAINS=1`) remains available.
- Column stripes for levels wider than the chains take, with a
  halo of one column a stage, two du planes in ping-pong and core columns
  equal, bit for bit, to an unstriped solve.
- A 512 KiB scratchpad of four interleaved single-port banks with two
  registered request slots a channel and service in handshake order, which holds the gradients and flow of levels 3 and 4 so that
  their passes move no AXI traffic.
- 3x3 median, confidence plane and output packing.
- Eight-entry descriptor and completion queues, sticky error status,
  interrupts, abort and drain.
- AXI4 DMA with 16 read bursts in flight, per-channel IDs, error responses
  and a guard against stray responses.
- Two camera contexts. Each has its own register page (context 1 at +0x200),
  descriptor and completion queues, interrupt output, error status and
  previous-pyramid record, and the AXI IDs carry the context in their top
  bit. The scheduling mode (equal, context 0 high or context 1 high) takes
  effect at the next pass boundary. A high context preempts a low job at a
  pass boundary and runs the batch it had queued, and the low job then runs
  at least one pass before the next preemption. A preempted job's live
  scratchpad data is copied to its own work buffer (SPILL) and back
  (RESTORE) by a copy path inside the DMA, and a SPILL copies only the
  planes written since the last SPILL at the same level. Each context has its own deadline
  counter in engine time, with the copies reserved in every check, and the
  completion record gives the preemptions and the cycles preempted. A global
  abort and a global drained bit cover both contexts.

The specification is in `doc/`: the interface (`doc/interface.rst`), the
datapath arithmetic (`doc/datapath.rst`), the microarchitecture
(`doc/microarchitecture.rst`) and the review of the plan
(`doc/design_review.rst`). Software sees the registers through
`include/rtm_regs.h`.

## Build options

| Parameter | Default | Meaning |
|---|---|---|
| `CHAINS` | 2 | solver chains, 1 or 2 |
| `STAGES` | 32 | Jacobi stages in each chain |
| `LINE_W` | 960 | level-1 line length of every unit |
| `CHAIN_W` | 512 | line length of one chain. Two chains take levels up to `2 * floor8(CHAIN_W - STAGES)` columns (960 by default), and wider levels are solved in column stripes |
| `SPAD_EN` | 1 | scratchpad for levels 3 and 4 |
| `SPAD_KIB` | 512 | scratchpad size (32 in the layout build) |
| `POST_EN` | 1 | median and confidence |
| `TRI_EN` | 1 | three-frame mode |

## Running the tests

You need Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, eqy,
Python 3 with NumPy, g++ and GNU make. Where ccache is installed, the C++
compiles of the Verilator builds are cached in `build/ccache`, which makes a
rebuild of a changed testbench or mutant several times faster. The test
command is:

```
make ci
```

It runs `make lint`, `make elab`, every unit test, the model self-test, the
register header check, `make test-top`, `make coefficients`, `make accuracy`,
`make formal`, `make mutants` and `make coverage`, and ends with a summary
line. The unit and top-level tests are built with Verilator's line and branch
coverage, and `make coverage` merges their data at the end. `.ci/run` is
the same command with the tool checks that CI needs. It sets `CI=true`, which
makes the build keep less on disk: every Verilator build deletes its
generated sources and objects once its executable is linked, the top-level
builds bypass the compile cache, and the mutant builds read the cache without
adding to it. `make formal` deletes the model folder of every task that
passed, in CI and outside it, and a failed task keeps its whole folder.
`make formal` runs the proof and cover tasks of CI, and `make formal-long`
runs the longest ones outside CI (the counts are in Measured results below,
and the tasks are listed in the Formal proofs section of the verification
chapter). `make help` lists the
other targets, among them `make target-default` (the full-size default job
on the two-chain default build) and `make target-default-one-chain` (the same
job on one chain),
`make accuracy-full`, `make wordlength`, `make synth` and the gate-level
checks (`make gls-netlist`, then `make gls`). The verification
chapter (`doc/verification.rst`) describes the tests, the formal proofs and
the mutant table.

`.ci/run` runs `make -jN VL_JOBS=1 MUTANT_JOBS=N FORMAL_JOBS=N ci`, where N
is the number of cores that `nproc` reports. Every build, simulation, proof
task and mutant run then waits for one of the N job slots of make, so the
run keeps about N processes busy and each long target takes cores as they
come free. No share of the cores is set aside for a target. Each part takes
its slots from the same job server:

| Part | Job slots |
|---|---|
| Verilator build | Verilator finds the job server in `MAKEFLAGS` and passes no `-j` to the make of its C++ files, so each compile takes a slot. `VL_JOBS` sets only the threads of Verilator itself |
| Unit and top-level simulation | one slot each |
| `make formal` | each task is a make job of its own, started in the order of the task list. SymbiYosys takes a further slot for each engine past its first |
| `make mutants` | each baseline, mutant and equivalence proof waits for a slot before it starts, and the make of a mutant copy takes further slots for its compiles |

Without `-j`, or with `-j1`, make runs no job server. `VL_JOBS` is then also
the number of compile jobs of each Verilator build, `FORMAL_JOBS` the number
of proof tasks at once and `MUTANT_JOBS` the number of mutant runs at once.
The mutant script reaches the job server through the fifo that GNU make 4.4
uses by default. Under an older make, which passes a pipe instead, its
workers run `MUTANT_JOBS` at once beside the job slots.

## Measured results

Every figure below names the make target that measured it. The memory model
of the target runs gives 200 cycles of read and write latency and 30 % random
stalls on every channel. The deadline runs (`make target-deadline`,
`target-deadline-slow`) were made with the present nominal lengths. The other
full-size runs (`make target-*`) were made with the earlier ones: a chain fill
of 16 enables a stage, no cache term for SOLVE0, one fixed fill for a striped
SOLVE and a PYR fill of 2,048. Every change since has made the nominal
lengths longer, so the passes of those runs lie within the present ones with
more room than the table gives. Every full-size run was made before the
solver's chain control flops and output slices.

| Result | Target | Figure | Measured by |
|---|---|---|---|
| Fixed-point against double-precision model, mean angular error, 8 full-size sequences (translations up to 24 pixels at level 1, zoom, rotation) | within 0.5 degree | largest difference +0.112 degree | `make accuracy-full` |
| The same on 256 x 192 sequences | within 0.5 degree | largest difference +0.154 degree | `make accuracy` (in CI) |
| Default two-frame job on two chains, job start to last write response, AXI traffic, every pass against its nominal length and the rate of the level-1 and level-2 SOLVE passes | 6.0 M cycles, 60 MB, every pass within its nominal length | 3,652,773 cycles and 57,010,336 bytes (met, against 4,922,195 cycles and the same bytes on one chain; the plan estimated about 3.6 M). The 12 passes timed at the port within their nominal lengths, least room 16,752 cycles (SOLVE0 at level 1); the passes of levels 3 and 4 run in the scratchpad and SOLVE0 at level 2, which follows them, is not timed. Level-1 SOLVE 296,725 to 297,046 cycles at 1.745 to 1.747 pixels a clock against the plan's estimate of about 1.87, level-2 SOLVE 1.553 to 1.554 against about 1.76 | `make target-default` |
| Default two-frame job on one chain, job start to last write response | 6.0 M cycles | 4,922,195 cycles (met) | `make target-default-one-chain` |
| AXI traffic of the default job on one chain, engine counters and memory model | 60 MB | 57,010,336 bytes (met) | `make target-default-one-chain` |
| The same job on one chain, passes seen at the port against their nominal lengths, and the rate of the SOLVE passes from launch to last write response | every pass within its nominal length | all within (SOLVE0 of level 2, which follows a pass in the scratchpad, is not checked), least room 7,063 cycles (FINAL at level 1); SOLVE at level 1 0.900 pixels a clock, at level 2 0.847 to 0.848 | `make target-default-one-chain` |
| Default three-frame job | 6.0 M cycles, 60 MB | 4,921,705 cycles, 58,388,544 bytes (met), measured when the default build had one chain, not run on two chains | `make target-three-frame` |
| Simulation speed of the top-level build, which carries line and branch coverage | | 4,921,707 cycles of the three-frame job in 268 s of CPU time, about 18,000 cycles a CPU-second (548 s in an earlier run on a more heavily loaded machine), both measured when the default build had one chain | `make target-three-frame` |
| Deadline bound at full size, job refused before SOLVE0 of level 1 | budget plus the longer of PYR and the longest level-1 pass (603,328 cycles, SOLVE0) | 2,473,409 cycles with a budget of 2,791,820, 318,411 cycles under the budget (met, 74 checks passed) | `make target-deadline` |
| The same with memory slower than the required model (400 cycles, 50 % stalls), characterization | | 2,644,333 cycles with the same budget, refused at level 2 after three of its passes, within the budget (63 checks passed) | `make target-deadline-slow` |
| Every pass against its nominal length with the required memory model: 7 x 7 to 600 x 100 and tall or wide pictures, one to four levels, both modes, on the two-chain build without the scratchpad; the sizes whose SOLVE0 or striped SOLVE ran past the earlier nominal lengths (239 and 240 x 5, 120 x 4 in 8 stripes, 239 x 5 in 10 and 15 stripes) on builds of 8 stages; and budgets 400 cycles either side of the rule at those sizes | every pass within its nominal length, and the engine refuses exactly where the rule demands | all passes within. Least room: 613 cycles (PYR) and 730 (SOLVE0) in the build without the scratchpad, 554 (FINAL) in `spad32` (one chain of 8 stages, 240 columns), 572 (PROP) in the one-chain striped build, 1,193 (SOLVE0) in the two-chain striped build and 563 (GRAD) in `narrow_stripes` (two chains of 8 stages and 28 columns). The figures of the three two-chain builds were measured again after the solver's output slices were added, which moved the least room by 4 cycles or less (734, 1,198 and 562 cycles on the RTL before them). SOLVE0 at 300 x 50 takes at most 31,706 cycles against 35,568 (31,707 before the slices) | `make test-top` (`no_spad/pass_lengths`, `spad32/pass_lengths`, `striped/pass_lengths`, `chain_striped/pass_lengths`, `narrow_stripes/pass_lengths`) |
| Deadline checks decided by the testbench from pass times measured at the AXI port | the engine refuses exactly where the rule demands | agreed at every check of the random and deadline jobs (for example 110, 171 and 116 checks in `random_1` to `random_3`, measured when the default build had one chain) | `make test-top` |
| Full-size job with level 3 striped (8 stages, `CHAIN_W=200`) and the scratchpad in use, caps 1/2/8/8 | | 3,239,669 cycles, 35,781,856 bytes, no AXI request to the level 3 and 4 G and du planes | `make target-stripe-spad` |
| Two default jobs at full size, one per context, context 1 high, its job pushed during the first level-3 pass of the context-0 job | high job within 6.0 M cycles of its start and its wait within the start-latency bound W_h; low job within 6.0 M engine cycles and 60 MB | high job 4,924,614 cycles, waited 64,458 cycles from its push (W_h 589,632 by the nominal lengths of that run; 603,392 by the present ones); low job 4,987,268 engine cycles, 4,924,620 cycles preempted (9,911,890 wall), one preemption with a SPILL and RESTORE of its 421,440-byte level-3 image, 57,853,216 bytes (met). 1,120 s of wall time on a machine shared with `.ci/run`. Measured when the default build had one chain, not run on two chains | `make target-two-camera` |
| Two-context tests at the top level (preemption at every kind of pass boundary against the job run alone, random jobs on both contexts in every mode, halted and full high context, high context pushing without pause, aborts, aborts swept over the cycles after a low pass end, global abort and reset, deadline sweeps, three-frame traffic) | every test passes | every test passes in the default build (among them `ctx_abort_batch`, a new high job after an abort of its batch), and `ctx_preempt_boundaries` in the striped build and `ctx_random_1` and `ctx_high_flood` in the build without the scratchpad | `make test-top` |
| Saved planes of the scratchpad image (second SPILL at one level, preemption with no SPILL, SPILL at the end of a level, abort between preemptions, every boundary of a striped level 3 in the scratchpad), every copy against the rule burst by burst and the byte counters exact | every test passes | every test passes (`ctx_traffic_level3`, `ctx_traffic_tri_level3`, `ctx_saved_level2`, `ctx_saved_new_level`, `ctx_saved_level_start`, `ctx_saved_abort`, and `ctx_saved_striped` on the striped build with 13 preemptions in two runs, 11.6 s of CPU time) | `make test-top` |
| Default job preempted twice at level 3: the model's traffic of the job alone plus the copies that the saved-plane rule gives | 60 MB | 58,404,256 bytes two-frame, 59,782,464 bytes three-frame (met) | `make test-top` (`ctx_traffic_level3`, `ctx_traffic_tri_level3`) |
| Start latency of the high context at 128 x 96, low job preempted at every boundary, steady and required memory | every wait within W_h | 56 waits, the longest 7,859 cycles to the take against W_h of 11,900 | `make test-top` (`ctx_bsw`) |
| Boundary steps of a preemption at 128 x 96, the largest sample of each step (a) to (d) added, timed to the launches and ends of passes tapped inside the top level | B_sw of 64 cycles | 4 + 14 + 17 + 9 = 44 cycles (met), from 36, 28 and 51 samples of (b), (c) and (d) | `make test-top` (`ctx_bsw`) |
| DMA copy path of SPILL and RESTORE, no memory stalls | 1 beat a clock | 1.000 scratchpad to memory, memory to scratchpad, and both segments at once | `make test-dma` |
| Solver chain rate, no stalls | 1 pixel a clock | 1.000 | `make test-iter` |
| Solver pair rate, no stalls, steady rows (8 stages, `CHAIN_W = 60`) | W / max(e0, W - b1) pixels a clock in a split SOLVE pass, 1 in the fused final pass | 1.7143 at W = 96 and 1.5893 at W = 89 (both exactly the ratio), 1.0000 in the fused final pass and on chain 0 alone | `make test-iter-pair` |
| RD4 and RD5 read together as in a split SOLVE pass, 200 cycles of latency and 30 % R stalls, two-chain read FIFOs (80 and 128 beats) | 0.70 beats a clock | 0.694 beats a clock, 0.993 of the beats the memory offered (0.396 with the one-chain FIFOs of 64 beats) | `make test-dma` (`split_solve_rate`) |
| Warp rate after the initial cache fill | 1 pixel a clock | 1.000 | `make test-warp` |
| Pyramid input rate | 4 pixels a clock | 4 | `make test-pyr` |
| DMA rate, no memory stalls (R, W, and the streams of RD0 to RD3 through their register slices) | 1 beat a clock | 1.000, 1.000, and 2,048 beats in 2,048 cycles on each stream | `make test-dma` |
| Latency of the register slices, first R beat to first stream beat, no memory stalls | | RD0 to RD3 5 cycles, RD4 (no slice) 4 cycles, and one more cycle on the luma stream behind the warp unit's output FIFO | `make test-dma`, `make test-warp` |
| DMA unit test on the layout build of `rtm_dma` (channels at their defaults, slices beside them) | | 41 of 41 cases passed. `split_solve_rate` does not check its rate there, because the channel blocks keep their 64-beat FIFOs (0.393 beats a clock) | `make test-dma DMA_UNIT_BLOCK=1` |
| DMA rate on the scratchpad, ready always high (R, W) | 1 beat a clock | 1.000, 1.000 | `make test-dma` |
| Scratchpad rate, channels on different banks | 1 beat a clock a channel | 1.000 | `make test-spad` |
| Scratchpad order and fairness, eleven channels | | each bank serves in handshake order, every waiting channel accepted within 21 cycles and every read answered within 24 of its handshake, as the bound checker asserts; proved unbounded for four channels on two banks | `make test-spad`, `make formal` |
| Scratchpad read latency | | 4 to 24 cycles after the handshake (the bound of the interface chapter, 22 before the fifth write channel) | `make test-spad` |
| Mutants | every mutant killed, proved equivalent or waived (at most two) | 67 rows (M73 to M84 drawn on the lines of the second chain, M75 and M79 retired because they do not build): 61 killed by the target of their row, M41, M55 and M76 proved equivalent by eqy, M11 and M24 by a SymbiYosys miter of the solver chain, M21 by a SymbiYosys miter of the gradient unit, none waived. M80 and M82, which make a FIFO of the pair shallower, are killed only by a 32-stage pair build (`s32w512`) that only their rows run | `make mutants` (in CI) |
| Formal proofs and covers | every task passes | 97 tasks in `make formal`, which all passed in the last `.ci/run`, and 28 in `make formal-long`. Of these `iter_pair:stages_final`, `stages_solve`, `iter_chain:w10h3` and `iter_pair:final_w10` to `final_w16` passed in their own runs, and `iter_stage:w6h3`, `iter_stage:w5h4` and `iter_chain:w8h2` in an earlier `.ci/run`, when they were part of `make formal`, all before the solver's chain control flops and output slices, and not run since. The scheduler tasks of `make formal-long` were not run again. Among them the solver pair's progress (bounded, see the known issues), the feed of each solver chain's first stage (unbounded), the two-pixel unpacker (unbounded), WR4 in the DMA harnesses, 15 tasks of the context scheduler, and 24 tasks on copies with a deliberate test bug that the proof must reject | `make formal` (in CI), `make formal-long` |
| Line and branch coverage of the RTL under `rtl/`, merged over the unit tests and the top-level runs of every shipped build | 90 % of lines and of branches | lines 99.6 %, branches 99.1 %, with the exclusions of `dv/coverage/exclusions.txt`, on the data of the last `.ci/run` (the unhit points are the elaboration-time depth functions of `rtm_iter` and two arms of the sequencer's nominal-length steps) | `make coverage` (in CI) |
| Cover points of the test plan, merged over the shipped builds | every bin | 142 of 142 bins hit, among them the division of a level between the chains (chain 0 alone, even and uneven cut, striped), joined passes, fused final passes whose chains lag by part of a row and WR4 bursts by level (two bins of a refused push into a queue that is not full left the plan, because a push is refused only when the queue is full) | `make coverage` (in CI) |
| `make ci` on a clean clone with an empty HOME and a cold compile cache (`.ci/run`) | half an hour | Eight cores, on a machine that ran nothing else of weight: 20 of 20 targets passed in 31 min 19 s, 243 CPU-minutes in all (`test-top` 84, `formal` 71, `mutants` 46, `test-dma` 10, `test-seq` 8). Two cores (`taskset -c 6,7`, so `nproc` gives 2): 20 of 20 targets passed in 119 min 18 s, 237 CPU-minutes in all (`test-top` 83, `formal` 70, `mutants` 43, `test-dma` 10, `test-seq` 9), while the other six cores ran a full-size synthesis, the gate-level checks and for 30 minutes a `make formal`. Missed on both, and on two cores at the 120-minute limit of CI | `.ci/run` |
| `make ci` with `CI=true` on a clean copy with a cold compile cache, 4 jobs (`make -j4 VL_JOBS=4 MUTANT_JOBS=4 FORMAL_JOBS=4 ci`) | half an hour | 20 of 20 targets passed in 68 min 13 s on a machine shared with other builds (load average 9 to 17), 219 CPU-minutes in all: `test-top` 72 (41 in the 91 simulations and 31 in the nine builds it had then, against 99 and ten now), `formal` 58, `mutants` 45, the unit tests 41 (`test-seq` 17), the rest 2. It left 1.8 GB under `build/` (compile cache 0.63 GB, the proof folders of the equivalent mutants 0.59 GB, `top` 0.13 GB, `formal` 0.11 GB) | `make ci` |
| Whole top, worst setup and hold slack, ASAP7 slow corner, 1667 ps, before placement, `rst_n` timed like every other input | 0 ps or more | +144.1 ps setup, +2.6 ps hold (met), on the present two-chain RTL at full size, table below, and the worst reset path +468.1 ps setup and +2.6 ps hold | `make synth` |
| Layout-build netlist started from X in Icarus, control outputs after 16 cycles of reset | every control output known | known in each of the 200 idle cycles after reset, AXI ready low in the first 100, and in the eight APB reads after them, 276 checks (passed, 291 s of wall time on a machine shared with a full-size synthesis and a CI run) | `make gls` (`gls-xstart`) |
| Layout-build netlist in the top-level testbench, cells simulated through their liberty functions (`gls_one_job`, one 64 x 48 flow job) | every AXI write beat and the completion record equal to the model | 1 job, 456 of 456 AXI write beats matched, record equal, 25 checks (passed). The job took 5,040 cycles and 11 s of simulation. The whole check took 1,434 s of wall time on the shared machine with the translation (215 s), the eight unit libraries (923 s, `VL_JOBS=4`) and the testbench build (280 s), and no process of `make gls` used more than 8.5 GiB | `make gls` (`gls-test`) |
| The same netlist with the test `spad_fit` (jobs whose levels 3 and 4 fit in the scratchpad, and jobs one row taller) | every AXI write beat equal to the model | 5 jobs, 89,596 AXI write beats compared without a mismatch, 155 checks (passed), 665 s of simulation on the shared machine with the testbench built by `make gls` | `make gls-test GLS_TEST=spad_fit` |
| Netlist synthesis of the layout build (two chains of 8 stages and 128 columns, 240-pixel lines, `SPAD_KIB=32`) | | 977,675 cells in the linked hierarchy, every module mapped without a module cache, two at a time (`GLS_SYNTH_JOBS=2`), in 862 s of wall time on the shared machine, at most 3.0 GiB in one process | `make gls-netlist` |

The whole design was synthesized hierarchically (each unit and the solver
stage mapped once, then linked and timed as one top, as `syn/README.md`
describes). Cells, flops, macros and area per unit at full size, on the
default two-chain build (`make synth`):

| Unit | Standard cells | Flops | Macros | Area (um2) | Worst setup slack (ps) | Worst hold slack (ps) |
|---|---|---|---|---|---|---|
| csr (two register pages) | 42,402 | 8,213 | 26 fakeregfile_32x46 | 8,081.0 | +778.2 | +2.6 |
| seq (two job states and the scheduler) | 66,662 | 10,363 | none | 9,289.7 | +166.0 | +21.2 |
| dma (with the copy path) | 85,848 | 15,937 | 8 fakeregfile_128x64, 36 fakeregfile_64x64 | 22,707.1 | +311.2 | +2.6 |
| spad | 67,640 | 6,027 | 64 fakeram7_256x256 | 183,865.4 | +699.1 (reset) | +21.2 |
| pyr | 51,465 | 6,484 | 15 fakeregfile_128x64 | 11,200.4 | +273.6 | +37.9 |
| warp | 74,043 | 5,611 | 260 fakeregfile_128x64 | 79,764.0 | +144.1 | +22.3 |
| grad | 51,316 | 6,133 | 16 fakeregfile_128x64 | 11,451.6 | +337.4 | +33.7 |
| iter (two chains of 32 stages) | 1,814,501 | 233,364 | 596 fakeregfile_128x64 | 409,766.3 | +214.2 | +2.6 |
| prop | 1,453 | 290 | none | 216.4 | +1,025.4 | +51.1 |
| post | 27,257 | 3,949 | 8 fakeregfile_128x64 | 5,910.1 | +173.5 | +42.4 |
| glue and ports | 5,487 | 1,063 | none | 792.8 | +649.8 (outputs +442.5) | +33.7 (outputs +47.3) |
| whole top | 2,288,074 | 297,434 | 1,029 (903 fakeregfile_128x64, 36 fakeregfile_64x64, 26 fakeregfile_32x46, 64 fakeram7_256x256) | 743,045.0 | +144.1 | +2.6 |

A unit's slack is that of the paths that end in it, so a path between units
counts against the unit where it ends. The area is the Liberty area of the
cells and macros as synthesized, before the buffering of the timing run.
Every worst hold path of a unit starts at `rst_n`, and that of `rtm_dma`
also at `m_axi_bid`. These are estimates before placement, with ideal clocks
and no wires, and they move between runs of the same RTL. The RTL of
`rtm_pyr` has not changed since the previous full-size run was recorded,
which gave it +383.4 ps where this one gives +273.6 ps. The run mapped every
module afresh, without the module cache, three at a time. It took 44 minutes
on six cores of an 8-core machine that also ran a gate-level check and a CI
run: 9 minutes of elaboration and mapping, 4 minutes to link and buffer the
modules, 17 minutes for the repair of the linked top and 6 minutes for the
bus report. The timing run peaked at 9.9 GiB of memory.

The worst setup path of the top, +144.1 ps, lies in the bilinear sampler of
`rtm_warp` (33 cells). The worst of `rtm_seq`, +166.0 ps, runs 34 cells from
the level register of a job into the base address that its pass unit
selects for a channel command. The memory layout of `rtm_seq` reads
registered copies of the level it walks, so no step selects an operand by
the level index ahead of an add, and none of the 20 worst paths of
`rtm_seq` ends in it. The same RTL gives +85.4 ps with `rtm_seq` alone
(`make synth SYNTH_TOP=rtm_seq`). `rst_n` is timed like every other input,
with a quarter period outside the block. It reaches the units without a
cell before placement, as the layouts of the units assume, and its worst
paths are +468.1 ps of setup (20 cells into the issue logic of RD1 in
`rtm_dma`) and +2.6 ps of hold (into the APB ready of `rtm_csr`, the R
ready of `rtm_dma` and the chain reset flop of `rtm_iter`, beside the path
from `m_axi_bid` with the same slack).

`make synth` also reports the worst setup path through every input bus of
every unit of the top (the "Unit boundaries" table of its summary), with the
cells of the path before and after the boundary. The launching cells of a
path that leaves a unit and comes back through another count on its
launching side. The full-size run timed 147 of the 168 buses. The other 21
have no constrained path: the APB protection bits and 18 row and frame flags
that the receiving unit does not read, and the row and frame flags of
`rtm_post`, whose 4 loads each see no constrained path. 59 buses have more
than 8 cells on one side, and these four on both:

| Bus | Worst slack (ps) | From | To | Cells before, after |
|---|---|---|---|---|
| `u_dma` `m_rd_ready` | +311.2 | take counter of the divider in `rtm_iter` | row counter of RD5 | 19, 14 |
| `u_iter` `s_grad_two` | +446.9 | pass configuration register of `rtm_seq` | take counter of the divider | 14, 17 |
| `u_iter` `s_du_two` | +607.3 | pass configuration register of `rtm_seq` | take counter of the divider | 10, 16 |
| `u_csr` `s_cmpl_valid` | +985.3 | job state of `rtm_seq` | completion queue of `rtm_csr` | 9, 9 |

All four meet timing in the linked top, but each side is deeper than the
quarter period that the layout of a single unit assumes outside its ports.
The output slices of `rtm_iter` took two buses off this list. `m_rec_ready`
of `rtm_iter` now ends in the count of its record slice (12 cells before
the boundary and 4 after it, +1,059.3 ps), and `s_rec_valid` of `rtm_prop`
starts there (3 and 9 cells, +1,163.4 ps). The request and ready of the
scratchpad, flagged on both sides in the one-chain run, are flagged on one
side only. The requests run at most 9 cells in `rtm_spad` (`s_rd_valid`
from `rst_n`, +811.6 ps), and the worst paths through the ready start at
`rst_n` and run 16 cells in `rtm_dma` (`m_spad_rd_ready` +576.4 ps,
`m_spad_wr_ready` +595.5 ps). The warp unit's luma data passes 1 cell
before the gradient unit (+669.7 ps).

The divider, the pair FIFOs and the joiner of `rtm_iter` were also timed
with `rtm_iter` alone, where every port has a quarter period outside the
unit (`make -f syn/syn.mk synth SYNTH_TOP=rtm_iter SYNTH_PARAMS="CHAINS=2
STAGES=4 LINE_W=960 CHAIN_W=512"`, in which the pair FIFOs and chain 0's
output FIFO are RAM macros as at full size, and again with `LINE_W=64
CHAIN_W=40`). These two runs were made on the RTL before the chain control
flops and output slices of `rtm_iter` and have not been repeated. Every path
that ends in a register of the solver outside its stages has at least +636.1
ps (+568.5 ps at 40 columns). The worst of them is the divider's, from the
transfer flag `s_grad_two` through the column compare into the row counter,
16 cells deep (18 at 40 columns). The ready `s_du_ready`, from the column
register through the compare and the room of both pair FIFOs, has +544.4 ps
over 15 cells (+493.5 ps over 17). No register stage was added to the
divider.

The accuracy table of the full-size run:

| Sequence | Double model (deg) | Fixed-point model (deg) | Difference |
|---|---|---|---|
| translation (1, 0.5) px at level 0 | 1.936 | 2.048 | +0.112 |
| translation (6, -4) | 0.480 | 0.528 | +0.048 |
| translation (-16, 6) | 0.277 | 0.297 | +0.020 |
| translation (32, -12) | 0.779 | 0.780 | +0.001 |
| translation (48, 0), 24 px at level 1 | 8.043 | 8.046 | +0.003 |
| translation (-34, 34), 24 px at level 1 | 1.911 | 1.912 | +0.001 |
| zoom 3 % | 0.963 | 0.990 | +0.026 |
| rotation 2 degrees | 0.542 | 0.566 | +0.024 |

The word lengths were fixed by the study in the datapath chapter
(`make wordlength`), and `make coefficients` derives the default filter
coefficients and checks the register reset values against them.

## Layout

`make pnr` lays the design out unit by unit at the layout size (two solver
chains of 8 stages and 128 columns, 240-pixel lines, `SPAD_KIB=32`), on ASAP7
at 1667 ps with the slow (WC) and fast (BC) corners, and `make pnr-report`
reads the results. A run passes when every net is routed, the router reports
no DRC violation and no slack is negative at either corner. `syn/README.md`
describes the flow, the hard blocks and the reduced sizes. Slack is in ps.
The first fifteen rows were laid out at the present layout size. The rows below
them were laid out with one chain of 240 columns (`CHAINS=1`,
`CHAIN_W=240`), the layout size before the second chain, and were not
updated from the clean-checkout `make pnr` of the known issues.

| Run | Attempt | Cells, macros | Core area, utilization | WC setup, hold | BC setup, hold | DRC, unrouted | Flow time, memory | Result |
|---|---|---|---|---|---|---|---|---|
| `rtm_spad` | sixth, in a clean-checkout `make pnr` of the previous commit on 8 cores, 5 ps hold margin | 37,264, 4 | 41.4 % | +306.6, +24.4 | +694.5, -2.9 (total -24.5) | 0, 0 | 51 min on 8 cores | failed hold |
| `rtm_iter` (two chain blocks) | third, chain controls and record outputs registered in the RTL, chain clocks tapped by `block_clock.tcl` | 75,581, 6 | 741,630 um2, 81.3 % of cells and macros | -149.4 (total -1,578.8), +1.1 | +160.0, -28.0 (total -1,320.3) | 0 (seven detailed routing iterations: 11,467, 1,200, 572, 12, 6, 6 and 0 violations), 0 | 2 h 40 min on 5 cores, 20.3 GB, beside the DMA parent on 2 cores and unit test builds | failed timing |
| `rtm_iter_chain`, hard block of `rtm_iter` (eight stage blocks) | third, same RTL, for the `rtm_iter` run above | 41,713, 26 (8 stage blocks, 18 RAMs) | 292,397.0 um2, 41.6 % of cells and macros | +94.5, +25.5 | +594.7, +1.6 | 0, 0 | 2 h 30 min on 5 cores beside other runs | passed |
| `rtm_iter_stage` at 128 columns, hard block of `rtm_iter_chain` | third with two chains, same RTL, for the `rtm_iter` run above | 28,508, 1 | 13,260.7 um2, 31.1 % | +324.0, +76.7 | +840.9, +20.2 | 0, 0 | 50 min on 4 cores beside the DMA channel blocks | passed |
| `rtm_iter` (two chain blocks) | second, chain clocks tapped by an earlier form of the clock step, same RTL as the first | 72,749, 6 | 741,630 um2, 81.3 % of cells and macros | -468.1 (total -5,667.1), -0.8 | -108.2 (total -2,191.1), -41.5 (total -2,537.6) | 0, 0 | 1 h 36 min on 5 cores, 21.8 GB, alone | failed timing |
| `rtm_dma` (eleven channel blocks, slices of RD0 to RD3) | third, blocks placed by `dma_macros.tcl`, run to global routing only | 22,934 before the flow, 11 | 130,883.8 um2, 59.8 % of cells and blocks | +21.5 after global routing | hold -9.4 after global routing (one port path) | no overflow after 3 extra global routing iterations (1 min 52 s) | 53 min from the floorplan to the end of global routing on 3 cores, 2.1 GB | not finished |
| `rtm_dma` (eleven channel blocks, slices of RD0 to RD3) | second, blocks placed by the flow's macro placer, run to global routing only | 22,934 before the flow, 11 | 191,673.2 um2, 40 % of cells and blocks | -367.4 after clock tree synthesis (518 endpoints) | | total overflow 5,466 after 5 extra global routing iterations and 2,654 after 10 | stopped by hand 23 min into global routing, 58 min after the start, on 3 cores at 2.6 GB | not finished |
| `rtm_iter` (two chain blocks) | first, alone | 78,893, 6 | 741,630 um2, 81.3 % of cells and macros | -607.5 (total -46,914), not read | -469.8, -128.4 (total -3,264) | 0 (seven detailed routing iterations: 11,144, 1,208, 485, 10, 2, 2 and 0 violations), not read | 1 h 35 min on 5 cores, 21.0 GB | failed timing |
| `rtm_iter_chain`, hard block of `rtm_iter` (eight stage blocks) | second, alone, for the `rtm_iter` run above | 41,713, 26 (8 stage blocks, 18 RAMs) | 292,397.0 um2, 41.6 % of cells and macros | +94.5, +25.5 | +594.7, +1.6 | 0, 0 | 1 h 23 min on 5 cores, 18.2 GB (six detailed routing iterations: 2,979, 204, 78, 5, 5 and 0 violations) | passed |
| `rtm_iter_stage` at 128 columns, hard block of `rtm_iter_chain` | second with two chains, same RTL, for the `rtm_iter` run above | 28,508, 1 | 13,260.7 um2, 31.1 % | +324.0, +76.7 | +840.9, +20.2 | 0, 0 | 25 min on 5 cores | passed |
| `rtm_iter_chain`, hard block of `rtm_iter` (eight stage blocks) | first | 41,713 after global routing (9,189 after synthesis), 26 (8 stage blocks, 18 RAMs) | 292,397.0 um2, 41.6 % of cells and macros | +5.5, +4.9 after global routing | | no overflow after global routing, 1,439 violations at 70 % of the first detailed routing iteration | stopped by hand 1 h 12 min after the start at 14.9 GB on 4 cores, to leave the machine to the final CI run of the round, because a layout of that size must run alone | not finished |
| `rtm_iter_stage` at 128 columns, hard block of `rtm_iter_chain` | first with two chains | 28,508, 1 | 13,260.7 um2, 31.1 % | +324.0, +76.7 | +840.9, +20.2 | 0, 0 | 50 min of flow steps on 4 cores, 9.9 GB (five detailed routing iterations: 4,700, 228, 106, 1 and 0 violations) | passed |
| `rtm_pyr` (`LEVELS=2`), with the row count of a 4095-row picture | second | 28,986, 3 | 11,681.5 um2, 41.3 % | +264.1, +38.4 | +796.3, +3.6 | 0, 0 | 41 min on 4 cores, 9.4 GB, beside unit and top-level test builds | passed |
| `rtm_seq`, two contexts | second, alone | 69,976, 0 | 23,544.1 um2, 41.5 % | +90.9, +30.6 | +646.5, +21.4 | 0, 0 | 1 h 9 min on 6 cores, 21.3 GB (eight detailed routing iterations: 16,557, 2,028, 1,188, 53, 3, 2, 2 and 0 violations) | passed |
| `rtm_csr`, two contexts | sixth, alone | 50,050, 26 | 21,375.9 um2, 43.5 % | +181.0, +36.0 | +562.0, +5.3 | 0, 0 | 47 min on 6 cores, 16.8 GB (five detailed routing iterations: 12,489, 1,804, 1,131, 17 and 0 violations) | passed |
| `rtm_csr`, two contexts | fifth, alone | | | | | no overflow after global routing, 11,483, 1,524 and 932 violations after the first three detailed routing iterations, 702 at 30 % of the fourth | stopped at the end of the round after 1 h 40 min on 2 cores, with about 15 GB of the machine in use | not finished |
| `rtm_csr`, two contexts | fourth | 46,335 after placement, 26 | 21,454.9 um2, 40 % | +122.1 after global routing | | no overflow after global routing, 11,483 and 1,524 violations after the first two detailed routing iterations | stopped by hand at 20 % of the third detailed routing iteration, 1 h 15 min after the start on 3 cores at 15.6 GB, because the machine's memory was needed by the final CI run | not finished |
| `rtm_spad` | fifth, with the request slots, macros at the core sides, alone | 33,296 after placement, 4 | 38,265.2 um2, 40.1 % | +291.1 after global routing | | no overflow after global routing, 10,685 violations after the first detailed routing iteration | stopped by the out-of-memory killer at 19.8 GB in the second detailed routing iteration, 52 min after the start on 6 cores | not finished |
| `rtm_warp` (`LINE_W=32`) | second, with the registered output | 46,665, 16 | 26,182.8 um2, 41.3 % | +85.6, +35.2 | +713.1, +23.5 | 0, 0 | 1 h 12 min on 6 cores, 16.0 GB (five detailed routing iterations: 8,279, 654, 238, 2 and 0 violations) | passed |
| `rtm_iter`, eight stage blocks | third, with the stage block of this round | 45,514, 32 (8 stage blocks, 24 RAMs) | 292,397.0 um2, 44.9 % | +324.8, +30.2 | +772.0, +10.9 | 0, 0 | 1 h 55 min on 4 cores, 15.2 GB (six detailed routing iterations: 4,195, 279, 86, 11, 11 and 0 violations) | passed |
| `rtm_iter_stage`, hard block of `rtm_iter` | fourth, laid out again for the `rtm_iter` run above, same RTL | 28,741, 2 | 14,190.5 um2, 31.1 % | +213.7, +64.5 | +804.6, +10.9 | 0, 0 | 44 min on 8 cores, 10.7 GB | passed |
| `rtm_iter_stage`, hard block of `rtm_iter` | third | 28,741, 2 | 14,190.5 um2, 31.1 % | +213.7, +64.5 | +804.6, +10.9 | 0, 0 | 1 h 51 min on 4 cores, 9.9 GB | passed |
| `rtm_seq`, two contexts | first | 55,784 after synthesis, 0 | 18,931.5 um2, 40 % | +4.2 after global routing | | no overflow after global routing | stopped by hand in its first detailed routing iteration, after 1 h 57 min on 3 cores and 12.2 GB, to leave the machine to the final checks of this round | not finished |
| `rtm_seq` | second | 25,895, 0 | 8,358.0 um2, 42.2 % | +136.1, +38.4 | +734.7, +25.6 | 0, 0 | 1 h 24 min, 8.2 GB | passed |
| `rtm_csr` | third | 21,595, 13 | 9,883.1 um2, 42.8 % | +270.7, +37.9 | +595.5, +7.3 | 0, 0 | 1 h 31 min, 7.6 GB | passed |
| `rtm_pyr` (`LEVELS=2`) | first | 29,466, 3 | 11,810.2 um2, 41.2 % | +292.7, +42.6 | +827.1, +7.6 | 0, 0 | 1 h 40 min, 9.2 GB | passed |
| `rtm_prop` | first | 1,987, 0 | 531.7 um2, 47.9 % | +513.0, +89.2 | +679.8, +28.0 | 0, 0 | 13 min | passed |
| `rtm_post` | first | 31,145, 2 | 10,504.6 um2, 43.7 % | +122.6, +75.2 | +727.0, +9.8 | 0, 0 | 54 min | passed |
| `rtm_grad`, with the deeper pipeline | fourth | 52,451, 4 | 20,346.4 um2, 41.0 % | +349.6, +72.2 | +835.1, +27.2 | 0, 0 | 2 h 33 min on 5 cores, 15.5 GB | passed |
| `rtm_dma_rd_chan`, hard block of `rtm_dma` | third, macros at the core sides | 9,344, 4 | 6,365.6 um2, 32.7 % | +438.5, +40.2 | +694.8, +5.7 | 0, 0 | 1 h 4 min on 2 cores, 4.4 GB | passed |
| `rtm_dma_wr_chan`, hard block of `rtm_dma` | third, macros at the core sides | 7,718, 4 | 5,573.4 um2, 33.3 % | +409.9, +50.5 | +758.7, +1.1 | 0, 0 | 53 min on 2 cores, 3.6 GB | passed |
| `rtm_spad` | fourth, continued from global routing into detailed routing | | | | | 8,709, 1,546 and 1,201 violations after the first three routing iterations, 894 at 30 % of the fourth | stopped by the out-of-memory killer at 15.2 GB after 1 h 47 min on 4 cores, with test builds beside it | not finished |
| `rtm_spad` | fourth, macros at the core sides, run to global routing only | 20,269 after global routing, 4 | 33,639.6 um2, 41.3 % (cells 12.1 %) | +34.6, +5.1 after global routing | | no overflow after one congestion iteration | 14 min on 2 cores to global routing, 1.1 GB | not finished |
| `rtm_spad` | third | 14,703 before the flow, 4 | 33,639.6 um2, 41.3 % (cells 12.1 %) | +54.7, +29.3 after global routing | | 8,829 after the first routing iteration, 7,024 at 40 % of the second | stopped in detailed routing after about 2 h on 4 cores, 12.4 GB | not finished |
| `rtm_grad` | third, with the deeper pipeline | 51,386 before the flow, 16 | 20,346.4 um2, 40.8 % | +319.7, +5.8 after global routing | +819.2, -0.0 (one macro data pin) estimated from placement | 8,997 after the first routing iteration, 6,575 at 40 % of the second | stopped in detailed routing for lack of time, after 1 h 24 min on 4 cores | not finished |
| `rtm_dma_rd_chan` and `rtm_dma_wr_chan`, hard blocks of `rtm_dma` | second | 7,300 and 5,444 before the flow, 4 each | 31.4 % each | | | | global routing failed: the router stopped with GRT-0183 (heap underflow in its 3D maze routing) on the read block, and with overflow on 571 edges of M2 to M5 on the write block | failed |
| `rtm_dma` (ten channel blocks, slices of RD0 to RD3) | first with the passing blocks | | | | | | still in global routing when the round ended, after 1 h on 3 cores | not finished |
| `rtm_iter` (eight stage blocks) | second | | 131,331 um2 of cells and blocks, 45 % | +144.3 after global routing | | 2,774 after the first routing iteration | stopped in detailed routing at 15.3 GB | not finished |
| `rtm_warp` (`LINE_W=32`) | first | 43,215 before the flow, 16 | | | | | stopped by the out-of-memory killer at 13.0 GB in detailed routing | not finished |

The first detailed routing of the stage block at 128 columns was stopped by
the out-of-memory killer at 9.9 GB, when other builds had filled the machine,
and the run went on from its global routing. Its flow time leaves out the 16
minutes of the stopped step. The chain block, whose estimate after global
routing had left +5.5 ps of setup slack at WC, passed routed with +94.5 ps.
The first layout of `rtm_iter` with two chain blocks failed timing because
the parent's clock tree reached the chain clock pins at 671 and 1,097 ps,
while its own flip-flops were clocked at about 1,087 ps and the chain's
registers sit a further 552 to 825 ps inside the block. The second attempt
tapped the chain clocks early and left only the paths that crossed
`rtm_iter` without a register: `clear` through the restart gate into chain
1 (-468.1 ps), the chain outputs through the joiner to `m_rec_data`
(-157.8 ps) and `rst_n` into chain 0. The third attempt has the registers of
the microarchitecture chapter (chain controls and output slices of
`rtm_iter`) and the present `block_clock.tcl`, which brought chain 1's pin
to 396 ps against a target of 397 ps. Chain 0 is far from the clock port and
its pin was reached at 539 ps, so its registers are clocked about 140 ps
after their target. The remaining failures are the paths from the chains'
`acc_sum` through a long wire and the 33-bit lower add of the change sum
(`total_lo_reg`, `total_hi_reg`) in one clock (-149.4 ps at WC, chain 1 to
the adder), and hold at the data inputs of chain 0 at BC (-28.0 ps), which the hold
repair after global routing had left above its 5 ps margin. Registering each chain's `acc_sum` before the add and tapping chain
0 from a buffer nearer the root of the tree are the next repairs; neither
has been made.

The runs of `rtm_iter` and its stage block up to their second attempt with
two chains, `rtm_warp` and the fifth attempt of `rtm_spad` were made one at
a time, each with no other layout on the machine, and read with
`make pnr-report`. The detailed router's memory
grows with its threads: `rtm_warp` peaked at 16.0 GB on 6 cores, and
`rtm_spad` reached 19.8 GB on 6 cores in its second routing iteration,
against 15.2 GB on 4 cores in its fourth attempt. `rtm_csr` with two contexts needed 15.6 GB on 3 cores, twice the 7.6 GB of its one-context layout, and ran beside the CI runs of the round until it was stopped. `rtm_seq` with two contexts peaked at 21.3 GB on 6 cores, alone on a machine of 24 GB. `rtm_iter` with two chain blocks peaked at 21.8 GB on 5 cores and its chain block at 18.2 GB, alone on the same machine. Most of the violations of
`rtm_spad` lie at the pins of its four RAM macros, which hold a 256-bit beat
each, and its detailed routing has not converged in any attempt (best: 894
violations at 30 % of the fourth iteration of the fourth attempt).

The fourth attempt of `rtm_grad` repaired hold to 40 ps above zero, as the
solver stage does, and its detailed routing ended with no violation after five
iterations (9,010, 645, 227, 6 and 0 violations). The third attempts of the
DMA channel blocks and the later attempts of `rtm_spad` placed their RAM
macros with `edge_macros.tcl` and kept their ports on the top and bottom
sides, as `syn/README.md` describes. The channel blocks were laid out on 2
cores each, several runs at a time. The first attempt of the parent
`rtm_dma` with the passing blocks was still in global routing when its round
ended. The
global-routing figures of the third `rtm_grad` attempt are those of the
flow's report at WC and of `make pnr-sta PNR_STA_ODB=5_1_grt.odb` at BC. The
slack of `rtm_prop` and `rtm_post` was measured with `make pnr-sta` on their
extracted parasitics, because they were laid out with the earlier port
constraints (minimum delays from the ideal clock edge). No figure of the
layout exists for the whole top.

The second attempt of `rtm_dma` repeated the first with the flow's macro
placer, which stood the eleven channel blocks along the edges of a 442 um die
with their pin edges 20 um from each other or 12 um from the die edge. Every
pin of a channel block is on its top or bottom edge, so the wires of up to
900 pins had to leave each of these gaps sideways, and global routing
overflowed there. Its extra iterations grew from under a minute to 3.7
minutes each, and the total overflow fell only from 5,466 after 5 of them to
2,654 after 10. The ports `rst_n`, `cmd_base` and `cmd_stride`, which reach
all eleven blocks, had been placed near the lower left corner, so the setup
estimate after clock tree synthesis was already -367.4 ps, on the paths
from `rst_n`, `cmd_stride` and `cmd_base` into the blocks and on the issue
request and grant between the blocks and their arbiters. The third attempt
places the blocks with `dma_macros.tcl` in a 360 x 372 um die, as
`syn/README.md` describes, and was run with the flow's `grt` target. Its
worst setup path after global routing runs from `cmd_stride` into RD2, the
read block farthest from the command ports. Between the two attempts, a run
of the same block placement without the command port region and with rows
beside the blocks also routed globally without overflow, but the hold repair
after global routing stalled in its incremental routing for more than 40
minutes and was stopped.

A run of the third attempt's placement with hold repaired to 5 ps, as in
the other units, ended its global routing step with five hold paths down to
-10.0 ps and nine pins of the read data fan-out up to 7 % over the slew
limit, so `rtm_dma` repairs hold to 20 ps and slew to 10 % below the limit.
The global routing step of the third attempt still leaves one hold path at
-9.4 ps at BC, from `s_wr_data` through its input buffer into WR4. The hold
repair of the step ends with every path at +20 ps or more, and the placement
and routing update after it most likely moves the clock of WR4, which hangs
with three other blocks on one leaf net of 95 ps of wire and 300 ps of slew
at BC. Detailed routing has not been run, so the routed figures of
`rtm_dma` are not known.

## Known issues

Each line is a failing test, a missed target, a feature not built yet or a
weakness found in review.

| Issue | Reason and state |
|---|---|
| `make pnr` | Fails. Passed on the present RTL and configuration, each in its last run (layout table): the stage block `rtm_iter_stage`, the chain block `rtm_iter_chain`, `rtm_pyr` at `LEVELS=2`, `rtm_seq` and `rtm_csr` with two contexts, `rtm_warp`, `rtm_prop`, `rtm_post`, `rtm_grad` and the `rtm_dma` channel blocks. A clean-checkout `make pnr` of the previous commit on 8 cores passed these too, and the DMA channel blocks laid out again gave the same figures. Not passed: `rtm_iter` with two chain blocks (three attempts, best the third, WC setup -149.4 ps and BC hold -28.0 ps with 0 DRC, Layout above); `rtm_spad`, which routed with 0 DRC in that clean-checkout run but ended at -2.9 ps of BC hold and now repairs hold to 40 ps, a setting that has not been laid out; and the parent `rtm_dma`, whose blocks `dma_macros.tcl` now places (global routing without overflow, +21.5 ps of setup and one hold path at -9.4 ps in the estimate), which has not been routed in detail. |
| Release | No version is stated, because `make pnr` has not passed for every unit. |
| Timing margin | The worst setup slack of the whole top before placement is +144.1 ps in `rtm_warp` (`u_sample_ip`, 33 cells), then +166.0 ps in `rtm_seq`, +173.5 ps in `rtm_post` and +214.2 ps in the solver stage, and the worst hold +2.6 ps from the AXI port `m_axi_bid` into `rtm_dma` and from `rst_n` into `rtm_dma`, `rtm_csr` and the chain reset flop of `rtm_iter`, all without wires (`make synth` at full size on the two-chain default). |
| Gate-level checks outside CI | `make gls-netlist`, `make gls` and `spad_fit` passed on the present RTL (results above), but they are not part of `make ci` and must be run again by hand after a change of the RTL. Each check fails when a `.v` or `.vh` file under `rtl/` is newer than the netlist, which compares file times only. |
| Synthesis of `rtm_seq` between runs | At the reduced size the worst path of `rtm_seq` (44 cells, into the multiplier of the memory layout) came out at -86.6 ps and -56.3 ps in two runs and at +75.6 ps in another, because a change of the names that Yosys gives changes the cache key of a module and ABC maps it again with a different result. The memory layout now reads registered copies of the level it walks. On the present RTL `rtm_seq` gives +85.4 ps alone at full size (`make synth SYNTH_TOP=rtm_seq`, 44 cells from the level register of the job into the deadline adder) and its layout with two contexts +90.9 ps at WC (layout table). In the full-size top the same RTL gives +166.0 ps (`make synth`, 34 cells from the level register of a job into the base address of a channel command). |
| Gate-level top-level test | It simulates a two-state translation of the netlist with each cell replaced by its liberty function, because Verilator 5.052 did not finish a build with the platform cell models, so X inside the cells and timing are not seen, and only `gls_one_job` and `spad_fit` have run on it, each with seed 1. |
| Gate-level X-start check | `gls-xstart` checks the control outputs after reset only, not during it, and ignores timing. |
| CI time on two cores | On two cores `.ci/run` needs about as many minutes as it has CPU-minutes over two, which put its last two-core run at the 120-minute limit of CI, and the quieter eight-core run after it used 243 CPU-minutes (Measured results). The CPU time is spent in the top-level builds and simulations, the proof tasks (the DMA tasks most of all) and the mutant runs, and none of it has been cut since. |
| Sequencer window proof | `seq:windows` takes the memory layout as the formulas give it, and `rtm_seq_layout` is checked against those formulas only in simulation. |
| Stage hand-off proof | `iter_chain:stall` proves the hand-off with the enable free in every clock, unbounded, but only for frames of 4 x 2 pixels and with a one-bit mark on the handed value in place of free 32-bit values, so the other bits rest on the centre path carrying every bit alike. Frames of 4 x 3 and 8 x 2 pixels are proved with the enable held high only, to a bounded depth, and that they hold under stalls follows from `iter_hold` by argument. |
| Stall hold proof | `iter_hold` runs at `LINE_W=4` and two stages on the behavioural RAM arrays, so the macro tiling is not covered, and the FIFOs, take counters and accumulator pipeline are checked at their ports only. |
| DMA proof time | The DMA proofs took 18.5 CPU-minutes together in the last `make formal` run of the DMA tasks, at a load average of 13 to 16, and 14 CPU-minutes at 9 to 11 in the run before, over the aim of 10. No faster engine was found for `dma:copy_restore`, `dma:copy_cover` or `dma:limit_context_cover` (see the Formal proofs section of the verification chapter), and the other DMA tasks were not tried again. |
| DMA read limit | The 16-burst read limit is proved unbounded (`dma:limit_prove`) with memory that answers only outstanding bursts, so under stray responses it is proved only to 20 steps at a limit of two bursts (`dma:read`), and `dma:limit_cover` reaches the limit only with memory that holds R back. |
| DMA walks | The formal walks cover RD5 and WR3 at full memory rate, and three rows of 16-beat writes (about 55 steps) are checked only by `rtm_dma_burst_sva` in `test-dma`, which the top-level tests do not bind. |
| DMA route after abort | The route proof allows extra beats after an abort, which only the simulation checker rejects, and in simulation the scratchpad bound is the port's 512 KiB, not `SPAD_KIB`. |
| Counterexamples of abc engines | `yosys-witness` stops with an internal assertion on an abc trace of a harness read with `read_slang` (`iter_chain`), so such a failure comes without a trace and must be rerun with `smtbmc`. |
| Deadline margin branch | The testbench accepts either outcome when a rule sum lies within the 4 cycles by which T can differ from the port, and no check has fallen there yet. |
| Solver pair proofs | The progress proofs of the divider, both chains and the joiner (`iter_pair:*`) run at one small size (2 stages, `CHAIN_W = 10`). Under free stalls on every stream they are bounded to 140 steps, which does not reach the end of a pass (`iter_pair:final` and `iter_pair:solve`, in `make formal-long`); whole passes are checked only with fixed stall patterns. `abc pdr` did not converge on them in 15 minutes, and no k-induction invariants have been written for them. The feed of each chain's first stage is proved unbounded under free stalls (`iter_pair:chain_feed` on one chain with its stages cut out, `iter_pair:start_final` and `start_solve` for the pair's side), but the hand-off between stages rests on the one-chain proofs at their own sizes (4 x 2 under stalls, up to 10 x 3 with the enable held high), and the place of the du entering each first stage is checked bounded, in one full-rate pass. Striped, SOLVE0 and unsplit passes are not in the pair proofs. |
| Solver clear and reset cases | The clear, reset and back-to-back cases of `make test-iter-pair` (`make test-iter-restart`) hold the unit to rules that the testbench reads from the microarchitecture chapter: no record and no `acc_valid` from the edge after a clear or reset until the next `pass_start`, and no `acc_valid` after a `pass_start` before the pass has taken its last pixel. They never raise `clear` and `pass_start` in the same clock, offer no input between a cut and the next `pass_start`, and start a pass after an iterating one only once `acc_valid` has risen. A deliberate test bug in a copy of `rtm_iter` that stops `clear` from restarting chain 1 alone failed one case a build at the default seed, because the next `pass_start` restarts the chain anyway. In both failing cases the next pass started two or more clocks after the clear. |
| Solver widths 1 to 3 | The unit test of the pair runs widths 4 to 9 and wider, because the bound checker of `rtm_iter` asserts levels of at least 4 x 4, which the descriptor check guarantees. |
| Solver input ready | In a two-chain build every output of `rtm_iter` but two comes from a flop. `s_du_ready` and `s_grad_ready` are still formed from `s_grad_valid` and `s_du_valid`, because the divider takes du and its gradient in one transfer, so each is a path from an input port of `rtm_iter` to an output port without a register. It passes through the divider only, not through a chain, and no input slice was added. |
| Solver hold clock after a pass | A pass start that follows a finished pass, where the chains still show the sum and `busy` of that pass in their hold clock, is checked in simulation only (`a_acc_started`, `a_acc_held`, `a_hold_no_pop` and `a_hold_not_iter` of `rtm_iter_sva` in `make test-iter-pair` and `make test-top`). The pair proofs run one pass from reset, so they reach the hold clock of the chains' reset only. |
| Two-chain synthesis and layout | `make synth` has been run on the two-chain default at full size (table above), and it meets timing. The divider, the pair FIFOs and the joiner meet 600 MHz before placement, with +446.9 ps through `s_grad_two` in the top and +544.4 ps at `s_du_ready` with `rtm_iter` alone (before its chain control flops and output slices), but the divider's ready to the read FIFOs runs 19 cells in `rtm_iter` and 14 in `rtm_dma` (+311.2 ps in the top), more than the quarter period that the layout of one unit assumes at its ports. The layout build (`make pnr`) now has two chains of 128 columns. Its stage block and its chain block of eight stages have passed. `rtm_iter` with two chain blocks, the divider and the joiner routed without a violation in three attempts but failed timing (layout table), and `rtm_dma` with its two-chain changes has not been laid out to the end. `rtm_seq` with two chains and two contexts has been laid out flat (69,976 cells, layout table). One chain block serves both chains, so chain 1's layout carries the 124-record output FIFO of chain 0 where its RTL has 4 records. In the layout build of `rtm_dma` the channel blocks keep their default read FIFOs of 64 beats, where the two-chain RTL gives RD4 and RD5 80 and 128. The simulation builds named after the layout size (`spad32`, the sequencer's `pnr` build) still use the one-chain line length. |
| WR4 check | The testbench checks that every WR4 byte lies in a core column of the second chain, and the memory comparison checks every byte against the model. That WR1 writes only the first chain's core columns in a split SOLVE is not checked at the port, because a write of the same value by the wrong channel leaves memory unchanged. |
| Clamped jobs in random runs | Up to four lift jobs are added to a random run until one clamps, so the clamp check relies on them for some seeds (`random_2` needed one). |
| Read stream slices | The bound checker counts the beats of the slices of RD0 to RD3 from a FIFO pop output that only the checker uses. `dma:route` checks the slices of RD0 and RD1 only, because its harness has two read channels, and only to 16 steps. The layout build, where the slices sit beside the channel blocks, is simulated only by `make test-dma DMA_UNIT_BLOCK=1`, outside `make ci`. |
| Pyramid column bypass | Only levels one transfer wide use it, so only the small unit cases (`small_8x8`, `tiny_5x3`) and the run of mutant M49 exercise it. |
| Sampled checker words | The order, chain, path and FIFO checkers compare against a net marked `public_flat_rd`, which keeps Verilator from sampling whole arrays each step, and nothing checks that this cost stays low if the marker is lost. |
| Stage stall hold checker | `rtm_iter_stage_hold_sva` is bound in `test-iter` only, because it samples the whole state of every stage each clock, so the top-level runs do not check a stage's stall hold. |
| Gradient unit miter | The proof of M21 runs at `LINE_W=4` on the behavioural RAM arrays, and its register lists, stage depths and case table follow the present gradient pipeline, so they must be edited with every change of it. |
| Gradient coefficient copies | The copies of the filter coefficients next to each multiplier are exact only because no pixel is in flight at a pass start, which the unit cases `back_to_back` and `back_to_back_stall` test and no proof covers. |
| Boundary cycles inside the top level | `ctx_bsw` times B_sw on wires that the testbench taps inside the top level (`pass_start`, `ch_cmd_valid`, `ch_busy`, `dma_copy`, `seq_run_ctx`, `seq_preempted`, and the ports of `u_seq` in the netlist build, which has not been built with these taps). A RESTORE and the passes at levels 3 and 4 write only the scratchpad, so their steps run from the fall of `ch_busy`, and the cycles from their last scratchpad write to that fall are not seen (at the AXI port the last busy cycle comes 1 cycle after the last B). The largest steps add up to 4 + 14 + 17 + 9 = 44 cycles against B_sw of 64, and the AXI handshakes alone still give 70. |
| Saved flags after an abort | A design that kept the saved flags over an abort would move the same bytes at the port, because the end of every level clears them too, so `ctx_saved_abort` checks only that the new job copies what the rule gives. The sequencer unit test and `rtm_seq_saved_sva` check the clearing itself. |
| Saved planes at a striped level | `ctx_saved_striped` of `make test-top` (striped build) preempts a job whose level 3 is striped and held in the scratchpad at every boundary of that level, also after the SOLVE passes that write the second du plane. It covers one size (344 x 56, level 3 in two stripes) in two-frame mode. A striped level 4 in the scratchpad and three-frame mode at a striped level are preempted by no top-level test. |
| Scheduler abort race at the top level | An abort of the high context in the cycle after a low job's boundary, or in the cycle after that, makes the low job give up the engine with an empty batch and count one preemption while the high context runs nothing, as the interface chapter allows. The abort input of the scheduler does not close the window, because the job counts the preemption as it gives up the engine, one cycle before the offer to the high context. `x_abort_boundary` and `x_abort_batch` of `make test-seq` and `ctx_abort_race` of `make test-top` reach it (2 of 17 tries at seeds 1 and 2, 2 preemptions of 3 cycles, both record fields equal to the counts of the testbench). The testbench accepts such a preemption only after an abort of the other context at most 64 cycles before it or during it, and reaches it only for a job without a scratchpad image and with steady memory. |
| Scratchpad order proof size | The request order of the scratchpad and its bounds are proved for four channels on two banks. At ten channels the k-induction gave no answer in 60 minutes, and at six its induction step gave none in 15, so the bounds at the eleven channels of the two-chain design are checked by the simulation assertions only. The harness reads the request slots inside the unit. |
| Read stream boundaries | At the reduced size of `make synth` the ready of RD0 to RD3 passes 3 cells in `rtm_dma` and the warp unit's luma data 1 cell before the gradient unit, but the consumers' own ready logic is still 18 to 23 cells deep in `rtm_pyr` and `rtm_warp`, the slice's output multiplexer adds 7 cells before the data ports of RD0 to RD3, and the gradient unit's ready passes 10 cells in `rtm_warp`. RD4 and RD5 have no slice. At full size (`make synth`) the worst path through the ready of the read streams is that of RD5, from the take counter of the divider (19 cells) into the row counter of RD5 (14 cells), +311.2 ps, and the worst paths through the solver's inputs `s_grad_valid` and `s_du_valid` return through its ready into the FIFO count of RD4 and the row counter of RD5, 23 cells after the boundary each (+659.3 and +714.1 ps). |
| Random two-context runs | `ctx_random_1` and `ctx_random_2` draw their jobs, modes and pushes from the seed, and each must reach a minimum count of preemptions, copies and mode writes while a job is preempted (a context pushes 14 jobs and up to 24 more while a goal is open), which the testbench counts on the tapped pass launches (preemptions) and at the port (copies). Before that minimum was added, seed 1 saw no preemption at all. |
| Cycles preempted | The testbench checks `CQ_PREEMPTS` and `CQ_PREEMPT_CYCLES` exactly (`make test-top`), counting the cycles after the take in which `seq_run_ctx` is not the job's context or `seq_preempted` is set. These are signals of the design tapped inside the top level, so a switch made some cycles early or late between two passes is caught only where a pass launch, a take or an AXI request falls on the wrong side of it. |
| RESTORE data | The data that a RESTORE writes back into the scratchpad is not compared directly. It is checked through the flow of the later passes, which must equal the model bit for bit, and through the AR bursts of each RESTORE, which must cover the whole live image once. |
| Copy path proofs | The copy path of SPILL and RESTORE is proved bounded only, on short copies (one row a segment, at most 2 beats in a SPILL and 4 in a RESTORE, FIFOs of 16 beats, 2 bursts outstanding), and the order tasks `dma:copy_spill` and `dma:copy_restore` run without abort or error response. Longer copies, a full write FIFO that holds the reads back, and the data of a copy after an abort are checked in simulation only (`make test-dma` and the bound checkers of the top-level runs). The drain check `dma:copy_drain` uses a harness bound of 24 cycles under a fair memory, not the nominal copy length. The read limit with an ID context that changes between passes is checked bounded, at a limit of 2 bursts to 18 steps (`dma:limit_context`), and at the 16 bursts of the product it is proved with one context only (`dma:limit_prove`). |
| Scheduler choice in equal mode | The pick in equal mode is proved only where `a_batch_abort` (`sched:batch` of `make formal`) needs it, after an abort of the context that was given the engine, and is otherwise checked in simulation (`x_equal` and the third part of `x_abort_batch` in `make test-seq`, and the random two-context runs). After reset the preference register and `run_ctx` both hold context 0, so if both contexts became ready for the first pick after reset, the engine would go to context 0 and not to the other context of `GSTATUS.RUN_CTX`. One APB port cannot make both ready in that cycle, because the first push is picked at once. |
| Scheduler proof model | The scheduler proofs (`sched:*` of `make formal`) run the scheduler with both real job states, but memory is one busy flag, a queue is a counter, caps are at most 3 a level and jobs have 1 to 4 levels. `a_preempted_first` holds by construction, `a_restore_first` asks for a RESTORE only once the other context has run a pass, and `a_return_bound` checks only the return to the next pass within the 64 cycles of B_sw. |
| Full-size runs outside CI | `make target-default` and the other full-size runs take 4 to 19 minutes each, so they stay outside `make ci`. Of them only the deadline runs have been made with the present nominal lengths, and none since the solver's chain control flops and output slices. |
| Nominal length of a striped SOLVE | Every stripe has 1,024 cycles of fixed fill, where the measured extra of a stripe over its pixel, row and chain terms is about 50 to 70 cycles at 4 and 5 rows (`make test-seq`, and `narrow_stripes/pass_lengths` of `make test-top`). The bound holds, but at levels of many stripes the deadline check refuses passes well before the budget would run out. |
| Preemption after a striped GRAD | A job preempted at the boundary after GRAD at a striped coarsest level and then ended without flow is reached by `x_deadline_end` of `make test-seq` (striped unit build, level 1 coarsest, and a striped level 3 in the scratchpad) and by `ctx_deadline_after_grad` and `ctx_deadline_after_grad_spad` of `make test-top` (striped build, coarsest levels 1 to 4, levels 3 and 4 in the scratchpad, where A(l) is spilled before the other context runs and restored before the record). The model places a preemption by the AXI writes before it, and a GRAD in the scratchpad writes none, so it would match a preemption after such a GRAD without a SPILL to the boundary after PYR, where the image is empty, and at the top level only the checks of `ctx_deadline_after_grad_spad` itself would fail such a job. If a SPILL at that boundary is read back at once because the other context is no longer ready, the job is not preempted, so the general rule of the interface chapter applies and the count ends at the last write response of the SPILL, which the sequencer keeps because a RESTORE notes no count. The sequencer testbench would hold such a job to the end of the RESTORE and the scoreboard accepts any end from GRAD's to the record. No test reaches that case, nor the preemption after GRAD in three-frame mode or on a build whose stripes are divided between two chains. |
| Checkers after a one-clock reset | Every past-value property of the bound checkers is disabled at the first edge after reset, and `a_switch_boundary` of `rtm_seq_sva`, which looks two edges back, also at the second. `a_reset_streams` (`rtm_dma_path_sva`, and its copy in `dma:ready`) checks the read and write streams of the DMA only from the second reset edge, because the microarchitecture chapter does not say what they show in the first cycle after a reset of one clock, so a one-clock reset (`reset_one_cycle_1` and `_2` on the pair-limit build, `reset_one_clock` of `make test-dma`) never exercises it. |
