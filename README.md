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
Python 3 with NumPy, g++ and GNU make. The test command is:

```
make ci
```

It runs `make lint`, `make elab`, every unit test, the model self-test, the
register header check, `make test-top`, `make coefficients`, `make accuracy`,
`make formal` and `make mutants`, and ends with a summary line. `.ci/run` is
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
| Default two-frame job, job start to last write response | 6.0 M cycles | 4,932,944 cycles (met) | `make target-default` |
| AXI traffic of the default job, engine counters and memory model | 60 MB | 57,010,336 bytes (met) | `make target-default` |
| Default three-frame job | 6.0 M cycles, 60 MB | 4,933,251 cycles, 58,388,544 bytes (met) | `make target-three-frame` |
| Deadline bound at full size, job cut at level 2 | budget plus the longest level-1 pass (550,688 cycles) | 2,673,637 cycles with a budget of 2,785,568 (met) | `make target-deadline` |
| The same with memory slower than the required model (400 cycles, 50 % stalls), characterization | | 2,645,678 cycles, within the budget | `make target-deadline-slow` |
| Full-size job with level 3 striped (8 stages, `CHAIN_W=200`) and the scratchpad in use, caps 1/2/8/8 | | 3,251,316 cycles, 35,781,856 bytes, no AXI request to the level 3 and 4 G and du planes | `make target-stripe-spad` |
| Simulation speed of the default top-level build | | 4,932,946 cycles in 543 s of CPU time (about 9,100 cycles a CPU-second, 1,010 s of wall time on a loaded 8-core machine) | `make target-default` |
| Solver chain rate, no stalls | 1 pixel a clock | 1.000 | `make test-iter` |
| Warp rate after the initial cache fill | 1 pixel a clock | 1.000 | `make test-warp` |
| Pyramid input rate | 4 pixels a clock | 4 | `make test-pyr` |
| DMA rate, no memory stalls (R, W) | 1 beat a clock | 1.000, 0.994 | `make test-dma` |
| DMA rate on the scratchpad, ready always high (R, W) | 1 beat a clock | 1.000, 1.000 | `make test-dma` |
| Scratchpad rate, channels on different banks | 1 beat a clock a channel | 1.000 | `make test-spad` |
| Scratchpad fairness, all ten channels on one bank | | every request granted within 10 cycles (proved unbounded for the arbiter) | `make test-spad`, `make formal` |
| Mutants | every mutant killed, proved equivalent or waived (at most two) | 37 rows: 33 killed by the target of their row, M41 proved equivalent by eqy at `LINE_W=8`, M11 and M21 waived, M24 a known survivor | `make mutants` |
| Cover points of the random runs | every bin of the test plan | 70 of 99 bins hit (seeds 1 and 3 on the build without the scratchpad) | `make coverage-random` |
| `make ci` on a clean clone (`.ci/run`) | half an hour | 20 min 33 s of wall time on 8 cores, 157 CPU-minutes (mutants 70, formal 31, test-top 28), 18 of 18 targets passed | `.ci/run` |
| Whole top, worst setup and hold slack, ASAP7 slow corner, 1667 ps, before placement | 0 ps or more | +83.4 ps setup, +32.6 ps hold (met), table below | `make synth` |
| Layout-build netlist started from X in Icarus, control outputs after 16 cycles of reset | every control output known | known in each of the 258 cycles after reset, AXI ready low in the first 100, 264 checks (passed, 306 s of wall time) | `make gls` (`gls-xstart`) |
| Netlist synthesis of the layout build (8 stages, 240-pixel lines, `SPAD_KIB=32`) | | 695,000 cells, 107,533 flops, 1,260 s of wall time on a loaded 8-core machine | `make gls-netlist` |

The whole design was synthesized hierarchically (each unit and the solver
stage mapped once, then linked and timed as one top, as `syn/README.md`
describes). Cells, flops and macros per unit at full size (`make synth`,
default build):

| Unit | Standard cells | Flops | Macros | Worst setup slack (ps) | Worst hold slack (ps) |
|---|---|---|---|---|---|
| csr | 18,150 | 3,588 | 13 fakeregfile_32x46 | +645.4 | +52.3 |
| seq | 24,315 | 3,767 | none | +355.8 | +73.8 |
| dma | 66,606 | 11,900 | 40 fakeregfile_64x64 | +89.3 | +32.6 |
| spad | 51,464 | 2,722 | 64 fakeram7_256x256 | +709.7 | +100.2 |
| pyr | 170,490 | 28,990 | 12 fakeregfile_128x64 | +83.4 | +94.7 |
| warp | 73,445 | 5,509 | 260 fakeregfile_128x64 | +227.5 | +73.8 |
| grad | 44,823 | 3,870 | 16 fakeregfile_128x64 | +94.5 | +99.4 |
| iter (32 stages) | 926,761 | 110,009 | 512 fakeregfile_128x64 | +95.0 | +94.7 |
| prop | 1,455 | 290 | none | +941.0 | +104.2 |
| post | 27,257 | 3,949 | 8 fakeregfile_128x64 | +173.5 | +94.7 |
| glue and ports | 4,001 | 545 | none | +913.2 (outputs +369.7) | +113.4 (outputs +67.8) |
| whole top | 1,408,767 | 175,139 | 925 (808 fakeregfile_128x64, 40 fakeregfile_64x64, 13 fakeregfile_32x46, 64 fakeram7_256x256) | +83.4 | +32.6 |

A unit's slack is that of the paths that end in it, so a path between units
counts against the unit where it ends. These are estimates before placement,
with ideal clocks and no wires, and each kept module was buffered alone before
the linked top was repaired again. The mapping took about 25 minutes and the
timing about 30 minutes on a shared 8-core machine.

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
| PYR longer than its nominal length on tiny pictures | With 200 cycles of memory latency, the PYR pass of a 7 x 7 picture takes about 1,250 cycles against its nominal `ceil(W0 * H0 / 4) + 1024` = 1,037 of the interface specification (section Deadline). A job whose budget equals its nominal length can then end with `DEADLINE`. The bound itself holds, because T is measured, but the random check that a budget at the nominal job length is never cut fails in `no_post/random_small_2`, which is listed in `TOP_KNOWN_FAIL` of `dv/tests/top/random.mk`. |
| `make pnr` | Configured (`syn/config.mk`, 8 stages, 240-pixel lines, `SPAD_KIB=32`) but not run. No layout figures exist, and the hold and slew figures of the whole top are estimates before placement. |
| Timing margin | The worst setup paths of the whole top are inside the pyramid (+83.4 ps, 43 cells deep, from the kernel coefficient into the level-1 vertical filter) and from the pyramid's row-width logic into the credits of DMA read channel 0 (+89.3 ps, 43 cells deep). They pass before placement, but without wires, and may fail after layout. Registering the ready of RD0 at the DMA side, and the kernel products once per job, would remove them. |
| Gate-level top-level test | `make gls` runs `gls-xstart`, which passes, but `gls-test` has not yet run on the layout-build netlist. With module inlining on, Verilator 5.052 had not finished its inlining pass after 15 minutes of wall time on the 695,000-cell netlist, and two of these builds were stopped by the out-of-memory killer of the shared machine at 5.8 GB. With inlining off (`-fno-inline`, as `dv/gls/gls.mk` now builds), the build was still in Verilator, at 8.2 GB, after 57 minutes of CPU time (61 minutes of wall time) and was stopped. The test itself (`gls_one_job`, one 64 x 48 flow job, 456 AXI write beats) passes on the RTL with the stages and line lengths of the layout build. |
| Coverage target | Line and branch coverage of the RTL is not measured. `make coverage-random` measures the cover points of the test plan, 70 of 99 bins: refusals of SOLVE after the first pass, FINAL and PROP, the ALIGN descriptor error and AXI errors on channels 1, 2, 5, 7, 8 and 9 were not hit, and the MODE error cannot occur on the coverage build. |
| CI time on two cores | `.ci/run` used 157 CPU-minutes (20 min 33 s of wall time on 8 cores). On a 2-core machine that is about 80 minutes, inside the 120-minute limit but over the half-hour aim. Most of it is the C++ compile of the mutants' testbenches, the DMA proofs (`dma:stray` 870 s, `dma:write` 640 s) and the top-level builds. |
| Mutant M24 survives | It removes the reset term of the pass-configuration registers of the solver chain (`rtl/iter/rtm_iter.v`), which are loaded at every pass start before they are used, so no test can observe it. It is not waived, because M11 and M21 hold the two waivers. No equivalence proof has finished: eqy cuts both designs at every matched register, so each partition starts from free state and cannot use the reset that hides the change, and a SymbiYosys miter of the unit at `STAGES=1` did not converge with abc pdr in 15 minutes. It is listed in `MUTANT_KNOWN_SURVIVORS`. |
| Deadline stop point | The scoreboard replays the engine's own stop point (`DL_LEVEL`, `DL_PASS`) in the model. The random runs check that every launched pass fitted and that the refused one did not, with bounds that assume one pixel a clock, so a refusal one pass early or late within those bounds goes unnoticed. |
| Scratchpad size in the model | The model places levels 3 and 4 in a 512 KiB scratchpad. A build with a smaller `SPAD_KIB` (the layout build) is tested by `test-seq` and `test-spad` only, not at the top level. |
| DMA proofs | The formal harness of the DMA ties the scratchpad port off, so the scratchpad path is covered by simulation only (`test-dma`, `test-top`). |
| Clamp count in random runs | `CQ_CLAMPED` stayed 0 in every random job. `flow_off_image` checks a nonzero count against the model. |
| File length | `rtl/seq/rtm_seq.v` (794 lines) and `rtl/dma/rtm_dma.v` (685 lines) are longer than the house limit of about 600 lines. |
| Full-size runs outside CI | `make target-default` and the other full-size runs take 4 to 17 minutes each, so they stay outside `make ci`. |
