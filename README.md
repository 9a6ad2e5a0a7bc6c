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

You need Verilator 5.052, slang, Yosys with read_slang, Python 3 with NumPy,
g++ and GNU make. The test command is:

```
make ci
```

It runs `make lint`, `make elab`, every unit test, the model self-test, the
register header check, `make test-top`, `make coefficients`, `make accuracy`,
`make formal` and `make mutants`, and ends with a summary line. `.ci/run` is
the same command with the tool checks that CI needs. `make help` lists the
other targets, among them `make target-default` (the full-size default job),
`make accuracy-full`, `make wordlength` and `make synth`. The verification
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
| Default two-frame job, job start to last write response | 6.0 M cycles | 4,986,622 cycles (met) | `make target-default` |
| AXI traffic of the default job | 60 MB | 67,555,936 bytes (missed, no scratchpad yet) | `make target-default` |
| Simulation speed of the default top-level build | | about 12,600 cycles a second (the default job in 397 s of wall time, on a shared 8-core machine) | `make target-default` |
| Solver chain rate, no stalls | 1 pixel a clock | 1.000 | `make test-iter` |
| Warp rate after the initial cache fill | 1 pixel a clock | 1.000 | `make test-warp` |
| Pyramid input rate | 4 pixels a clock | 4 | `make test-pyr` |
| DMA rate, no memory stalls (R, W) | 1 beat a clock | 1.000, 0.994 | `make test-dma` |
| Mutants killed by their unit tests | every mutant killed, proved equivalent or waived (at most two) | 24 of 30 killed by the target of their row, M33 stopped by `make elab`, M41 proved equivalent by eqy at `LINE_W=8`, M24 listed as a known issue. M06, M12, M21 (waived) and M24 have not been run against the current tree. | `make mutants` |
| Worst setup slack per unit, ASAP7 slow corner, 1667 ps, before placement | 0 ps or more | every unit timed has positive slack, table below | `make synth SYNTH_TOP=rtm_<unit>` |

A full-size run of one default job takes about 7 minutes of wall time, so the
full-size target runs stay outside `make ci`.

Worst setup slack of each unit synthesized alone at full size (`make synth
SYNTH_TOP=rtm_<unit>`), ASAP7 slow corner, 1667 ps clock, with the RAM
wrappers mapped to ASAP7 register-file macros. These are estimates before
placement, without wires.

| Unit | Worst setup slack (ps) | Note |
|---|---|---|
| csr | +397.6 | timed before reserved bits of AXI_ATTR were masked |
| seq | +411.2 | |
| dma | +437.4 | |
| pyr | +183.5 | |
| warp | +267.1 | |
| grad | +106.8 | |
| iter | +175.4 | 8 stages with the full 960-pixel line and the shorter ABC script (`SYNTH_ABC=fast`) |
| prop | +718.6 | |
| post | +137.6 | |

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

Each line is a failing test, a missed target or a feature not built yet.

| Issue | Reason and state |
|---|---|
| Scratchpad (`rtm_spad`) not built | `SPAD_EN` has no effect yet, and levels 3 and 4 use the work buffer over AXI. The top-level test `default/four_levels` fails for this reason alone (its unexpected writes all fall on the level 3 and 4 planes) and is listed as a known failure in `make test-top`. The same test passes on the build without the scratchpad. |
| Traffic target missed | 67,555,936 bytes against 60 MB (`make target-default`), because the scratchpad is not built. This is the no-scratchpad figure of the design review (R9). The model check of that run reports mismatches on the level 3 and 4 planes for the same reason. |
| Column stripes not built | The model solves striped levels, but the sequencer, the solver chain and the tests have no stripe support. No striped build is tested. |
| Timing of the 32-stage `rtm_iter` | The solver chain was timed after its pipelining fix only at 8 stages (+175.4 ps). The 32-stage unit has not been timed since, because its synthesis takes more than half an hour. Before the fix it failed by 764 ps. |
| `make synth` of the whole top | Not run: technology mapping of `rtm_iter` alone takes more than half an hour with the flow's ABC script, and the full-size top was elaborated (861 macros) but not mapped or timed. Every unit was synthesized and timed on its own (`make synth SYNTH_TOP=rtm_<unit>`). |
| `make pnr` | Configured (`syn/config.mk`) but not run. No layout figures exist. |
| Gate-level check | The synthesized netlist has not been simulated from X in Icarus. |
| Coverage target | `make coverage` does not exist yet, so line, branch and cover-point figures are not measured. |
| Deadline bound | Swept only at 128 x 96 inside `four_levels`, where it passes on the build without the scratchpad. The full-size point and the run with slower memory (design review R11) are not run. |
| Three-frame mode | Tested at 64 x 48 only (`test-top`, `three_frame`). No full-size three-frame run. |
| CI time | `make ci` is not yet timed to its end after the changes below, and it is longer than the ten-minute aim. Before them, `make ci` on a clean clone took 39 minutes on this 8-core machine and 297 CPU-minutes, most of it in `make mutants`, where every mutant rebuilt every variant of its unit testbench and ran the whole unit test. Each mutant row now names one build variant and the cases that kill it, the baselines reuse the unit test builds, and the register file and pyramid testbenches compile at `-O0`. 19 mutants with their 5 baseline builds took 43 CPU-minutes (`make mutants` on a subset of rows), and `test-csr` with `test-pyr` went from 376 to 260 CPU-seconds. Almost every unit run takes seconds, so the C++ compile of the testbenches dominates, and the other unit testbenches still compile at `-O1`. |
| Mutant M24 survives | It removes the reset term of the pass-configuration registers of the solver chain (`rtl/iter/rtm_iter.v`), which are loaded at every pass start before they are used, so no test can observe it. It is not waived. No equivalence proof has finished: eqy cuts both designs at every matched register, so each partition starts from free state and cannot use the reset that hides the change (at `STAGES=1` and `CHAIN_W=4` eqy made 3,519 partitions and reported some of them not equivalent), and a SymbiYosys miter of the whole unit at that size did not converge with abc pdr in 15 minutes. It is listed in `MUTANT_KNOWN_SURVIVORS` and reported by `make mutants` without failing it. |
| Mutant rows retired by the merges | After the merges of the sequencer, solver chain, gradient and post changes, the old text of M10, M11, M30 and M35 stands on several lines of its file, so the runner cannot tell which line is theirs, and the line of M26 is gone. They left the table for `dv/mutants/retired.csv`, and M39 to M43 were drawn in their place. M11 held one of the two waivers. M35 was to be killed by the new check of the error channel in `test-seq`, which was never run against it. |
| Full-size target run not in CI | `make target-default` runs outside `make ci` because it takes several minutes. |

