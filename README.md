# Rotuma-OFA

Rotuma-OFA is a dense optical flow accelerator IP. It computes a Horn-Schunck
motion field at half the input resolution (960 x 540 from 1920 x 1080 10-bit
luma) over a pyramid of up to four levels. The solver is a chain of 32 Jacobi
stages that streams one pixel per clock, so each pass through memory runs 32
iterations. Software drives the block through APB4 registers and a queue of
eight job descriptors, and the block moves its data over one AXI4 256-bit
manager port.

```
            APB4                                   AXI4 256-bit
             |                                          |
        +---------+   descriptors   +---------+   +-----------+    +----------+
        | rtm_csr |---------------->| rtm_seq |-->|  rtm_dma  |<-->| rtm_spad |
        |  queues |<----------------| passes, |   | 2D walkers|    | 512 KiB  |
        +---------+   completions   | stripes |   +-----------+    | 4 banks  |
             |                      +---------+     |    ^         +----------+
            irq                          | pcfg     v    |
                    RD0 --> rtm_pyr --------------------+  |
                    RD0,RD1,RD2 --> rtm_warp --> rtm_grad   |
                    RD3 (coarse flow)  |  U        | G     |
                                       |           v       |
                    RD4 du, RD5 G ---> | ----> rtm_iter    |
                                       |     (32 stages)   |
                                       v           |       |
                                    rtm_prop <-----+       |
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
- A chain of 32 Jacobi stages with a shared gradient delay buffer, border
  replication and an early-stop accumulator.
- Column stripes for levels wider than the chain's line (`CHAIN_W`), with a
  halo of one column a stage, two du planes in ping-pong and core columns
  equal, bit for bit, to an unstriped solve.
- A 512 KiB scratchpad of four interleaved single-port banks with round-robin
  arbitration, which holds the gradients and flow of levels 3 and 4 so that
  their passes move no AXI traffic.
- 3x3 median, confidence plane and output packing.
- Eight-entry descriptor and completion queues, sticky error status,
  interrupts, abort and drain.
- AXI4 DMA with 16 read bursts in flight, per-channel IDs, error responses
  and a guard against stray responses.

The specification is in `doc/`: the interface (`doc/interface.rst`), the
datapath arithmetic (`doc/datapath.rst`), the microarchitecture
(`doc/microarchitecture.rst`) and the review of the plan
(`doc/design_review.rst`). Software sees the registers through
`include/rtm_regs.h`.

## Build options

| Parameter | Default | Meaning |
|---|---|---|
| `STAGES` | 32 | Jacobi stages in the chain |
| `LINE_W` | 960 | level-1 line length of every unit |
| `CHAIN_W` | 960 | line length of the chain, wider levels are solved in column stripes |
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
the same command with the tool checks that CI needs. `make help` lists the
other targets, among them `make target-default` (the full-size default job),
`make accuracy-full`, `make wordlength`, `make synth` and the gate-level
checks (`make gls-netlist`, then `make gls`). The verification
chapter (`doc/verification.rst`) describes the tests, the formal proofs and
the mutant table.

## Measured results

Every figure below names the make target that measured it. The memory model
of the target runs gives 200 cycles of read and write latency and 30 % random
stalls on every channel.

| Result | Target | Figure | Measured by |
|---|---|---|---|
| Fixed-point against double-precision model, mean angular error, 8 full-size sequences (translations up to 24 pixels at level 1, zoom, rotation) | within 0.5 degree | largest difference +0.112 degree | `make accuracy-full` |
| The same on 256 x 192 sequences | within 0.5 degree | largest difference +0.154 degree | `make accuracy` (in CI) |
| Default two-frame job, job start to last write response | 6.0 M cycles | 4,921,816 cycles (met) | `make target-default` |
| AXI traffic of the default job, engine counters and memory model | 60 MB | 57,010,336 bytes (met) | `make target-default` |
| Default three-frame job | 6.0 M cycles, 60 MB | 4,921,520 cycles, 58,388,544 bytes (met) | `make target-three-frame` |
| Simulation speed of the top-level build, which carries line and branch coverage | | 4,921,522 cycles of the three-frame job in 548 s of CPU time, about 9,000 cycles a CPU-second | `make target-three-frame` |
| Deadline bound at full size, job refused before SOLVE0 of level 1 | budget plus the longest level-1 pass (585,248 cycles) | 3,144,030 cycles with a budget of 3,201,824 (met) | `make target-deadline` |
| The same with memory slower than the required model (400 cycles, 50 % stalls), characterization | | 3,153,266 cycles, refused at level 2 after three of its passes, within the budget | `make target-deadline-slow` |
| Every pass against its nominal length, 7 x 7 to 101 x 75 and tall or wide pictures, one to four levels, both modes, required memory model | every pass within its nominal length | all passes within, least room 456 cycles (SOLVE0, 19 x 20) | `make test-top` (`no_spad/pass_lengths`, `striped/pass_lengths`) |
| Deadline checks decided by the testbench from pass times measured at the AXI port | the engine refuses exactly where the rule demands | agreed at every check of the random and deadline jobs (for example 110, 171 and 116 checks in `random_1` to `random_3`) | `make test-top` |
| Full-size job with level 3 striped (8 stages, `CHAIN_W=200`) and the scratchpad in use, caps 1/2/8/8 | | 3,239,669 cycles, 35,781,856 bytes, no AXI request to the level 3 and 4 G and du planes | `make target-stripe-spad` |
| Solver chain rate, no stalls | 1 pixel a clock | 1.000 | `make test-iter` |
| Warp rate after the initial cache fill | 1 pixel a clock | 1.000 | `make test-warp` |
| Pyramid input rate | 4 pixels a clock | 4 | `make test-pyr` |
| DMA rate, no memory stalls (R, W, RD0 through its register slice) | 1 beat a clock | 1.000, 1.000, 1.000 | `make test-dma` |
| DMA rate on the scratchpad, ready always high (R, W) | 1 beat a clock | 1.000, 1.000 | `make test-dma` |
| Scratchpad rate, channels on different banks | 1 beat a clock a channel | 1.000 | `make test-spad` |
| Scratchpad fairness, all ten channels on one bank | | every request granted within 10 cycles (proved unbounded for the arbiter) | `make test-spad`, `make formal` |
| Mutants | every mutant killed, proved equivalent or waived (at most two) | 40 rows: 36 killed by the target of their row, M41 proved equivalent by eqy at `LINE_W=8`, M11 and M24 proved equivalent by a SymbiYosys miter of the solver chain, M21 waived | `make mutants` (in CI) |
| Formal proofs and covers | every task passes | 36 of 36 tasks passed, unbounded or to the depth that the verification chapter gives for each | `make formal` (in CI) |
| Line and branch coverage of the RTL under `rtl/`, merged over the unit tests and the top-level runs of every shipped build | 90 % of lines and of branches | lines 100.0 % (714 of 714), branches 99.8 % (930 of 932), with the exclusions of `dv/coverage/exclusions.txt` | `make coverage` (in CI) |
| Cover points of the test plan, merged over the shipped builds | every bin | 97 of 97 bins hit (two bins of a refused push into a queue that is not full left the plan, because a push is refused only when the queue is full) | `make coverage` (in CI) |
| `make ci` on a clean clone (`.ci/run`) | half an hour | 34 min 21 s of wall time on 8 cores shared with a layout run, 146 CPU-minutes (test-top 58, mutants 47, formal 21), 19 of 19 targets passed | `.ci/run` |
| Whole top, worst setup and hold slack, ASAP7 slow corner, 1667 ps, before placement | 0 ps or more | +46.0 ps setup, +32.6 ps hold (met), table below, with the earlier port constraints. The same netlists timed again with the current `constraints.sdc`: +46.0 ps setup, +2.6 ps hold (met, at an input of `rtm_dma`) | `make synth`, `make synth-sta SYNTH_UNIT=top` |
| Layout of `rtm_seq` alone at the layout size, ASAP7, 1667 ps, slow (WC) and fast (BC) corners, second attempt | every net routed, no router DRC violation, no negative slack at either corner | 25,895 cells, 8,358.0 um2 of core at 42.2 %, WC setup +136.1 ps and hold +38.4 ps, BC setup +734.7 ps and hold +25.6 ps, 0 DRC violations, 0 unrouted nets, 1 h 24 min of flow time, 8.2 GB (passed) | `make pnr PNR_TOP=rtm_seq`, `make pnr-report` |
| Layout of `rtm_csr`, third attempt | the same | 21,595 cells and 13 macros, 9,883.1 um2 at 42.8 %, WC setup +270.7 ps and hold +37.9 ps, BC setup +595.5 ps and hold +7.3 ps, 0 DRC violations, 0 unrouted nets, 1 h 31 min of flow time, 7.6 GB (passed) | `make pnr PNR_TOP=rtm_csr`, `make pnr-report` |
| Layout of `rtm_pyr` at its reduced layout size (`LEVELS=2`), first attempt | the same | 29,466 cells and 3 macros, 11,810.2 um2 at 41.2 %, WC setup +292.7 ps and hold +42.6 ps, BC setup +827.1 ps and hold +7.6 ps, 0 DRC violations, 0 unrouted nets, 1 h 40 min of flow time, 9.2 GB (passed) | `make pnr PNR_TOP=rtm_pyr`, `make pnr-report` |
| Layout of the solver stage `rtm_iter_stage` as a hard block (up to M5, 30 % utilization), second attempt, with the registered gradient record | the same | 28,395 cells and 2 macros at 30.9 %, WC setup +212.2 ps and hold +38.0 ps, BC setup +804.4 ps and hold -23.4 ps (total -515.6 ps, at the address pins of the line macros), 0 DRC violations, 0 unrouted nets, 1 h 6 min of flow time, 9.9 GB (failed, BC hold) | `make pnr PNR_TOP=rtm_iter`, `make pnr-report` |
| Layout of `rtm_prop`, first attempt, made with the earlier port constraints (minimum delays from the ideal clock edge) | the same | 1,987 cells, 531.7 um2 at 47.9 %, 0 DRC violations, 0 unrouted nets (passed). Timed again with the current `constraints.sdc` on its extracted parasitics: WC setup +513.0 ps, WC hold +89.2 ps, BC setup +679.8 ps, BC hold +28.0 ps (passed) | `make pnr PNR_TOP=rtm_prop`, `make pnr-sta PNR_TOP=rtm_prop` |
| Layout of `rtm_post`, first attempt, made with the earlier port constraints | the same | 31,145 cells and 2 macros, 10,504.6 um2 at 43.7 %, 0 DRC violations, 0 unrouted nets (passed). Timed again with the current `constraints.sdc`: WC setup +122.6 ps, WC hold +75.2 ps, BC setup +727.0 ps, BC hold +9.8 ps (passed) | `make pnr PNR_TOP=rtm_post`, `make pnr-sta PNR_TOP=rtm_post` |
| `rtm_iter` with the eight stage blocks, second attempt, stopped in detailed routing (not a layout result) | | After global routing: 131,331 um2 of design area at 45 %, worst WC setup slack +144.3 ps, no setup or hold violation (the flow's global-route report). Detailed routing: 2,774 violations after the first iteration, 15.3 GB. | `make pnr PNR_TOP=rtm_iter` |
| `rtm_spad` and `rtm_grad`, second attempts, stopped after global routing for lack of machine time (not a layout result) | | `rtm_spad`: WC setup +97.5 ps (reset to `s_wr_ready`), BC hold +5.0 ps at the macro data pins. `rtm_grad`: WC setup +37.1 ps (18 end points under 100 ps, the coefficient register `p0_reg` into the multipliers), BC hold +12.3 ps. Both with global-route parasitics. | `make pnr-sta PNR_STA_ODB=5_1_grt.odb` |
| Layout-build netlist started from X in Icarus, control outputs after 16 cycles of reset | every control output known | known in each of the 258 cycles after reset, AXI ready low in the first 100, 264 checks (passed, 143 s of wall time), on the netlist of the current RTL | `make gls` (`gls-xstart`) |
| Layout-build netlist in the top-level testbench, cells simulated through their liberty functions (`gls_one_job`, one 64 x 48 flow job) | every AXI write beat and the completion record equal to the model | 1 job, 456 of 456 AXI write beats matched, 4,356 cycles of the job in 4 s of simulation, on the netlist of the current RTL (passed). The eight unit libraries took 1,092 s with a warm C++ compile cache in an earlier build. | `make gls-test` |
| The same netlist with the test `spad_fit` (jobs whose levels 3 and 4 fit in the scratchpad, and jobs one row taller) | every AXI write beat equal to the model | 5 jobs, 89,596 AXI write beats compared without a mismatch, 291 s of simulation, on the netlist of the current RTL (passed) | `make gls-test GLS_TEST=spad_fit` |
| Netlist synthesis of the layout build (8 stages, 240-pixel lines, `SPAD_KIB=32`) | | 599,538 cells in the linked hierarchy from the current RTL, in 198 s of wall time with the synthesis cache of the earlier netlist (600,385 cells and macros, 85,480 flops before the stage change; a complete synthesis took 1,260 s on a loaded 8-core machine) | `make gls-netlist` |

The whole design was synthesized hierarchically (each unit and the solver
stage mapped once, then linked and timed as one top, as `syn/README.md`
describes). Cells, flops and macros per unit at full size (`make synth`,
default build):

| Unit | Standard cells | Flops | Macros | Worst setup slack (ps) | Worst hold slack (ps) |
|---|---|---|---|---|---|
| csr | 18,150 | 3,588 | 13 fakeregfile_32x46 | +645.4 | +52.3 |
| seq | 24,476 | 3,767 | none | +164.4 | +73.8 |
| dma | 68,321 | 12,418 | 40 fakeregfile_64x64 | +231.0 | +32.6 |
| spad | 51,464 | 2,722 | 64 fakeram7_256x256 | +711.8 | +100.2 |
| pyr | 51,215 | 6,480 | 15 fakeregfile_128x64 | +286.9 | +69.1 |
| warp | 73,441 | 5,509 | 260 fakeregfile_128x64 | +240.6 | +73.8 |
| grad | 45,273 | 3,870 | 16 fakeregfile_128x64 | +48.2 | +98.9 |
| iter (32 stages) | 927,529 | 110,009 | 512 fakeregfile_128x64 | +105.2 | +94.7 |
| prop | 1,455 | 290 | none | +941.0 | +104.2 |
| post | 27,120 | 3,949 | 8 fakeregfile_128x64 | +46.0 | +94.7 |
| glue and ports | 4,001 | 545 | none | +913.2 (outputs +369.7) | +113.4 (outputs +67.8) |
| whole top | 1,292,445 | 153,147 | 928 (811 fakeregfile_128x64, 40 fakeregfile_64x64, 13 fakeregfile_32x46, 64 fakeram7_256x256) | +46.0 | +32.6 |

A unit's slack is that of the paths that end in it, so a path between units
counts against the unit where it ends. These are estimates before placement,
with ideal clocks and no wires, and each kept module was buffered alone before
the linked top was repaired again. The timing run took about 14 minutes on a
shared 8-core machine, with every module but the changed ones taken from the
synthesis cache. A complete mapping of every module took about 25 minutes in
an earlier run.

These figures were measured before the solver stage took its gradient record
into a register of its own (191 more flops a stage, so about 6,100 more in the
32 stages), and the whole top has not been timed again since. The netlists of
the changed modules were mapped again, but the timing run was stopped for lack
of memory next to the layout runs.

The pyramid now holds the four rows of a column in one RAM word, so it has
51,215 cells and 6,480 flops instead of 170,490 and 28,990, and its kernel
products are split over two register stages. The read channel 0 of the DMA
takes its ready through a register slice. The two paths that led the slack
list before, the kernel coefficient into the level-1 vertical filter (+83.4
ps) and the pyramid's row-width logic into the credits of read channel 0
(+89.3 ps), now have +286.9 ps and +231.0 ps at their worst. The list is now
led by the confidence of the post stage (+46.0 ps, 39 cells deep) and the
reciprocal of the gradient unit (+48.2 ps, 37 cells deep), which did not
change. Their slack was +173.5 ps and +94.5 ps in the previous full run,
although their RTL is the same, so these estimates move by tens of
picoseconds between runs.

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

## Known issues

Each line is a failing test, a missed target, a feature not built yet or a
weakness found in review.

| Issue | Reason and state |
|---|---|
| `make pnr` | Every unit has had at least one layout attempt, but not every unit passes, and six attempts did not finish. Passed: `rtm_seq` (second attempt), `rtm_csr` (third), `rtm_pyr` at `LEVELS=2` (first), and `rtm_prop` and `rtm_post`, whose first attempts were made with the earlier port constraints and pass when timed with the current ones (`make pnr-sta`). The solver stage misses BC hold after two attempts: -1.6 ps in the first (earlier port constraints, gradient record from the shared delay buffer) and -23.4 ps in the second (hard-block build up to M5, registered gradient record), at the address and data pins of its line macros, whose hold slack fell by up to 29 ps between global and detailed routing. The stage's `config.mk` now repairs its hold to 40 ps above zero, and a third attempt with that setting was stopped before detailed routing for lack of memory. `rtm_iter` (its own logic with the eight stage blocks of the second attempt, placed by `iter_macros.tcl` in a 660 x 450 um die) passed global routing in its second attempt with WC setup at +144.3 ps and no setup or hold violation in the flow's report, but its detailed routing ended the first iteration with 2,774 violations, held 15.3 GB and was stopped at 3,601 violations early in the second iteration, for lack of time (its first attempt stopped in the flow's synthesis on the stage parameters). `rtm_spad` and `rtm_grad` stopped after global routing in their second attempts for lack of machine time, with no negative slack at that point (see Measured results); the first attempt of `rtm_spad` failed in clock tree synthesis at the hold-buffer limit under the earlier port constraints, and the first attempt of `rtm_grad` was stopped by a machine restart in detailed routing. `rtm_warp` (at `LINE_W=32`, 43,215 cells before the flow) was stopped by the out-of-memory killer at 13.0 GB in detailed routing while two other layouts ran, and `rtm_dma` (read and write channel blocks and the parent) reached global routing of the read channel block only. No figure of the layout exists for the whole top. |
| Timing margin | The worst setup paths of the whole top before placement are in the confidence of the post stage (+46.0 ps, 39 cells deep) and the reciprocal of the gradient unit (+48.2 ps, 37 cells deep), `make synth`. They pass, but without wires, and may fail after layout. |
| Gate-level top-level test | `gls-test` passes, but it simulates a translation of the netlist in which every cell is replaced by the logic function of its liberty entry, because Verilator 5.052 did not finish a build with the cells as instances of their platform Verilog models (stopped at 8.2 GB after 61 minutes). The platform Verilog models are therefore used by `gls-xstart` only. The translated netlist is two-state and starts from random values, so X inside the cells is not seen, and no timing is taken from the netlist. A build of the whole translated netlist took more than 6 GB, so seven units and the solver stage are built as Verilator libraries and joined through their wrappers, which Verilator settles by iteration (`UNOPTFLAT`). Only `gls_one_job` (seed 1, and seed 2 on the netlist before the stage change) and `spad_fit` have run on the netlist, and `make gls` runs `gls_one_job` alone. |
| Coverage points not hit | Two branches of `rtl/seq` stay unhit: the saturation arms of the 32-bit cycle counters (`rtm_seq_report.v`, `rtm_seq_timer.v`), which a test reaches only after 2^32 cycles. They are not excluded. The channel-0 bin of the error cover point is also hit by descriptor errors, which report channel 0. |
| CI time on two cores | `.ci/run` used 146 CPU-minutes in its last run, on a machine shared with a layout run, so a 2-core machine needs well over an hour, inside the 120-minute limit but over the half-hour aim. Most of it is the top-level builds and runs with coverage, the C++ compile of the mutants' testbenches and the DMA proofs. |
| Sequencer window proof | `seq:windows` proves the channel commands of `rtm_seq_pass` and the stripe windows of `rtm_seq_window` against the memory layout formulas, with the layout given by those formulas. `rtm_seq_layout` itself is checked against the same formulas only in simulation (`rtm_seq_window_sva`, bound in `test-seq` and the top-level runs). |
| Stage hand-off proof | `iter_chain` is bounded (64 to 80 steps, one whole frame at 4 x 2, 4 x 3 and 8 x 2 pixels) and drives the common enable high after reset, because a BMC with free stalls took about 7 minutes to reach 48 steps, short of the 57 that a whole 4 x 2 frame needs, and PDR did not converge in 10 minutes. The stages write their registers only while the enable is high, which was read in `rtm_iter_stage.v` and not proved, and the single-stage proofs (`iter_stage`) keep free stalls. |
| Mutant M21 | It is still waived. The miter of M11 and M24 covers `rtm_iter` only, and no miter of `rtm_grad` was written. |
| Counterexamples of abc engines | When `abc bmc3` or `abc pdr` fails on a harness read with `read_slang` (`iter_chain`), `yosys-witness` stops with an internal assertion while it converts the trace. The run still ends as a failure, but without a trace, so you rerun the task with `smtbmc` to see one. |
| DMA proofs | The DMA proofs take 11 CPU-minutes together (`make formal`), over the 10-minute aim. The bounded ones (`dma:route` and `dma:drain` at 16 steps, `dma:ready` and the limits at 20) use rows of up to 64 bytes, and `dma:window` (unbounded) rows of up to 128 bytes and two rows, so no proof reaches a 16-beat burst or a third row. Commands go to read and write channels 0 and 1 only. The route proof allows extra beats after an abort, which only the simulation checker rejects. In simulation the scratchpad write bound is the port's 512 KiB, not `SPAD_KIB`. |
| Deadline margin branch | The testbench accepts either outcome at a deadline check whose rule sum lies within the 4 cycles by which T can differ from the port. No check of any run has fallen inside that margin yet, so that branch of the check has never been exercised. |
| Clamped jobs in random runs | Each default random run must have a job with clamped warp samples. Where the random mix has none, up to four lift jobs are added at the end of the run until one clamps, so the check depends on these added jobs for some seeds (`random_2` needed one). |
| Checks of the read channel 0 slice | The bound checker of the DMA counts the beats held in the slice of read channel 0 from a FIFO pop output of the read channel that only the checker uses, and it names channel 0 itself. The rate of the slice is checked against 0.9 beats a clock (`MIN_RATE` of `test-dma`), although it measures 1.000. No formal property covers the slice on its own. |
| Pyramid column bypass | The same-column bypass of the packed pyramid rows is used only by levels one transfer wide, so it is exercised by the small unit cases (`small_8x8`, `tiny_5x3`) and by the mutant M49 run, not by the larger cases. A mutant that moves a digit between the low and high kernel parts of `rtm_pyr_mul.v` would be equivalent at the level and could not be proved so by eqy on that module alone. |
| Gate-level X-start check | `gls-xstart` checks the control outputs after reset only, not during it, and it ignores timing. |
| Full-size runs outside CI | `make target-default` and the other full-size runs take 4 to 17 minutes each, so they stay outside `make ci`. |
