# Synthesis and layout on ASAP7

The design is synthesized with Yosys and timed with the OpenSTA engine of OpenROAD on the ASAP7 slow corner (SS, 0.63 V, 100 C) at the 600 MHz core clock (1667 ps). The same RAM wrappers, constraints and macro set feed the OpenROAD flow for the layout build. You need Yosys with `read_slang`, OpenROAD and OpenROAD-flow-scripts, with `FLOW_HOME` pointing at its `flow` directory.

## RAM macros

Every array over 4,096 bits goes through `rtm_ram_1p` or `rtm_ram_1r1w`. When `RTM_ASAP7_MACROS` is defined, which only synthesis does, the wrapper tiles the array onto the platform macros. Without the define, and for arrays of 4,096 bits or less, the wrapper keeps its behavioural array, which synthesis turns into flops.

| Wrapper | Macros | Arrangement |
|---|---|---|
| `rtm_ram_1r1w` | `fakeregfile_128x64`, `fakeregfile_64x64`, `fakeregfile_32x46` | Words narrower than half a macro word are folded, so that 2, 4 or more words share one macro word. The write mask selects the word, and the low address bits select it again on the read side. |
| `rtm_ram_1p` | `fakeram7_256x256`, `fakeram7_2048x39`, `fakeram7_128x64`, `fakeram7_256x32` | Tiled in width and depth. These macros have no write mask, so words are never folded. |

For each array the wrapper picks the macro with the least total macro area (Liberty area), and on a tie the one with fewer instances. Macros are placed side by side to cover the width and stacked to cover the depth. The upper address bits enable one row of macros, and they are registered on a read to select that row's output, so the read latency stays one cycle. The macros hold their output between reads, and so does the wrapper. The register file macros have separate read and write ports on the same clock, so the 1R1W wrapper keeps its behaviour exactly, including read-before-write on a colliding address.

The ASAP7 macros come with LEF and Liberty views only. The models in `syn/models/` describe each macro used, one module per macro, for simulation of the mapped wrappers and for a gate-level run of the netlist. They assume that a read on a written address returns the old word and that the output holds while the macro is not read.

## Running

Run the targets from the repository root with `make -f syn/syn.mk`, or with plain `make` once the root makefile includes `syn/syn.mk`. Outputs go under `$(BUILD)`.

| Target | What it does |
|---|---|
| `synth` | Synthesizes `SYNTH_TOP` (default `rtm_top`) with `SYNTH_PARAMS` (default 32 stages and 960-pixel lines), times it and prints the summary. |
| `synth-netlist` | Synthesizes `SYNTH_TOP` with `SYNTH_PARAMS` into the linked netlist `netlist.v`, without the timing run. The gate-level checks use it. |
| `synth-units` | The same for every unit in `SYNTH_UNITS` that has a file list, one after the other. |
| `synth-sta` | Times the netlist of `SYNTH_UNIT` again, for example after a change of the constraints. |
| `synth-ram-check` | Simulates the mapped wrappers with the macro models against a reference array, for the array shapes of the design and one shape per macro. |

A unit is synthesized alone with, for example, `make -f syn/syn.mk synth SYNTH_TOP=rtm_iter`. Its parameters are taken from `SYNTH_PARAMS`, and a parameter the unit does not declare is ignored. The layout targets are described under Layout below.

The technology mapping uses the ABC script of the layout flow (`SYNTH_ABC=speed`), and `SYNTH_ABC=fast` selects the shorter built-in ABC script instead. The summary names the script used. Run the targets under `nice` on a shared machine.

## Hierarchical synthesis

A flat mapping of the whole design does not finish in reasonable time, because ABC would see all 32 solver stages at once. The design is therefore synthesized in three steps, and the hierarchy is kept at the modules listed in `SYNTH_KEEP` (every unit and `rtm_iter_stage` by default):

1. `synth_elab.tcl` elaborates the top with slang, which builds one module per instance. `merge_modules.py` then merges the instances of one source module whose elaborated contents are equal, so every module and parameter set is left exactly once. The 32 solver stages become one `rtm_iter_stage`. A kept module that is elaborated with different parameters is numbered (`rtm_unit_0`, `rtm_unit_1`). Every other module is flattened into its kept parent, and the coarse steps and the memory check run on the whole design.
2. `synth_map.tcl` maps each kept module on its own, with the other kept modules as black boxes, into `modules/<module>.v`. `SYNTH_JOBS` modules (3 by default) are mapped at a time, the largest first.
   A module whose sources, elaborated contents, scripts and settings are unchanged since an earlier run is not mapped again. Its netlist is taken from `SYNTH_CACHE` (`$(BUILD)/synth/cache` by default), and the run says so. Delete that folder to map every module again.
3. `synth_link.tcl` reads the module netlists back, links the top, counts the cells of each module and of the whole hierarchy, checks the netlist and writes it as one file.

The timing run reads every module netlist, links the top and applies `constraints.sdc`, so the ports of the top carry the input and output delays, and the paths between units are timed through the unit boundaries like any other path. The unit ports themselves have no constraint. The cells of a kept module are counted once per instance.

On a shared 8-core machine, with `SYNTH_JOBS=3` under `nice`, the default top took about 3 minutes to elaborate, 25 minutes to map (`rtm_pyr` alone about 22 minutes) and 25 minutes to time, of which the repair of the linked top took about 18 minutes. The timing run needs about 6 GB of memory at full size.

No logic is optimized across a kept boundary. A constant on a unit input or an unused unit output therefore keeps its logic, which the flat layout flow would remove, so the cell counts of the top are slightly high.

Paths of a top with kept instances are grouped by the unit that holds their end point (`csr`, `iter` and so on), with `top` for the registers of the top itself and `outputs` for its output ports. A unit synthesized alone without kept instances keeps the groups by kind (`reg_to_reg`, `in_to_reg`, `reg_to_out`, `in_to_out`).

The reports of each top are written to `$(BUILD)/synth/<unit>/`:

| File | Contents |
|---|---|
| `settings.txt` | Top, parameters, ABC script and kept modules |
| `modules.txt`, `instances.txt` | Kept modules, and the kept instances of the top with their module |
| `memories.txt` | Arrays left to Yosys, all of 4,096 bits or less |
| `modules/<module>.v`, `modules/<module>.log` | The netlist and the mapping log of each kept module |
| `modules/<module>.buffered.v` | The netlist of a module without kept instances after buffering, used by the timing run only |
| `stat.txt`, `stat.json` | Cells by type, macros and area of each module and of the whole hierarchy |
| `check.txt` | Netlist check of the linked hierarchy |
| `netlist.v` | The linked hierarchy in one file, every kept module once, without the cell and macro modules |
| `setup_paths.txt` | The 20 worst setup paths of each path group, in full |
| `hold_paths.txt`, `drv.txt` | The worst hold path of each path group, and slew, capacitance and fanout violations |
| `timing.txt` | Worst setup slack, total negative slack and worst hold slack |

The summary lists, per unit, the standard cell and flop counts, the macros by type, the area, the worst setup and hold slack, the worst path of each group and the 20 worst setup paths with start point, end point, path group and logic depth. For a top with kept instances it adds a table of the cells, macros and worst setup and hold slack of each unit. Logic depth counts the cells between the launching and the capturing element. A unit counts as failed if its synthesis or timing could not run or if its setup slack is negative, and the summary ends with the passed and failed count.

## Timing constraints

`constraints.sdc` holds the clock and the port delays used by both flows. Every port except `clk` has an input or output delay of a quarter of the period as its maximum. The minimum input delay is 50 ps, and the minimum output delay is -20 ps, which models a 20 ps hold requirement outside the block.

Yosys leaves nets with hundreds of loads unbuffered, which the layout flow repairs. The timing run therefore buffers the netlist first with `repair_design -pre_placement` of OpenROAD, and the cell counts and area in the summary are those before this buffering. Every kept module without kept instances is buffered alone (`sta_module.tcl`, `SYNTH_JOBS` at a time, into `modules/<module>.buffered.v`), so the solver stage is buffered once rather than 32 times. The linked top is then repaired again, which buffers the nets of the modules with kept instances (`rtm_top` and `rtm_iter`) and the nets between units. The reset is left out of the timing (a false path from `rst_n` in `sta.tcl`), because its tree is built only after placement, and the layout flow times it. Wires are not modelled, so the slack is optimistic against the layout.

## Layout

`make pnr` takes the design through the OpenROAD flow of `FLOW_HOME` to a routed layout, one block at a time, and then prints the layout report (`make pnr-report`). The whole top is well past 40,000 cells at any size, so it is laid out unit by unit. Every run reads the same `config.mk` and `constraints.sdc` at the layout size: 8 solver stages, 240-pixel lines in every unit and a 32 KiB scratchpad (`SPAD_KIB=32`), with the scratchpad, post stage and three-frame mode built in. The unit is chosen with `DESIGN_NAME=rtm_<unit>`, and a parameter that the unit does not declare is ignored.

| Run | Top | Organisation |
|---|---|---|
| Solver stage | `rtm_iter_stage` | Whole, then written out as an abstract (LEF and one Liberty model per corner) |
| Solver | `rtm_iter` | Its own logic (head, shared gradient delay, accumulator) with the eight stages placed as hard blocks (`BLOCKS`) |
| Other units | `rtm_prop`, `rtm_csr`, `rtm_seq`, `rtm_post`, `rtm_spad`, `rtm_grad`, `rtm_warp`, `rtm_dma`, `rtm_pyr` | Whole, each alone |

The stage block has its own `rtm_iter_stage/config.mk`, which includes `config.mk` and changes only the design name, as the flow's `BLOCKS` option expects. `rtm_iter` passes `CHAIN_W` to the stage's `LINE_W`, and both are 240 in `VERILOG_TOP_PARAMS`, so the block is built with the line width of its instances. The flow writes the block's timing model once per corner (`rtm_iter_stage_WC.lib`, `rtm_iter_stage_BC.lib`), and `make pnr` writes it once more without corners as `rtm_iter_stage_typ.lib`, the name that the flow's synthesis of `rtm_iter` reads. The timing of `rtm_iter` reads the model of each corner. The stage blocks occupy every routing layer, so `rtm_iter` keeps a 10 um halo around its macros for the routing channels, and `pdn_blocks.tcl` connects the power grid to the blocks on M5 and M6 and to the RAM macros on M4 and M5.

The configuration uses the slang front end, the macro define, an empty adder map, 40 % core utilization, a placement density of 0.55 and a 2 um halo around the RAM macros. The slow (WC) and fast (BC) corners are both timed, and the RAM macros, which have a single timing view, are added to both.

| Target | What it does |
|---|---|
| `pnr` | Lays out every top above in that order, or only `PNR_TOP`, then runs `pnr-report`. `PNR_CORES` sets the number of cores. |
| `pnr-one` | Lays out `PNR_ONE`, with the stage block first for `rtm_iter` |
| `pnr-report` | Prints the figures of every run, or of `PNR_TOP`, found in the flow folders of `PNR_REPORT_DIRS` (`$(BUILD)/pnr` by default), then one summary line per run |
| `pnr-check` | Runs the flow up to synthesis for `PNR_TOP`, the whole top by default |
| `pnr-macros` | Counts the macros of every unit and of the top at the layout size |
| `pnr-lec` | Proves the final netlist of every laid-out top, or of `PNR_TOP`, equivalent to its RTL, in every flow folder of `PNR_LEC_DIRS` that holds the run |

After the final step of each run, `pnr_corners.tcl` loads the routed layout with its extracted parasitics and writes `6_corners.rpt` into the run's report folder: the worst slack and total negative slack of setup and hold at each corner, the number of signal nets without a routed wire, and the worst paths of each corner. `pnr_report.py` reads that file, the flow's metrics of the final step (`6_report.json`), the router's violation report (`5_route_drc.rpt`, checked against the router's own count in `5_2_route.json`) and the step logs. It prints, per run, the standard cells, macros, core area and utilization, the slack figures of both corners, the router DRC violations, the unrouted nets, the flow time and the peak memory. A run passes when every net is routed, the router reports no violation and no slack is negative at either corner. A missing report, a missing figure or a line it cannot parse fails the run.

The flow writes everything below `$(BUILD)/pnr`. A run needs about 18 GB of memory for 60,000 cells, so run one layout at a time on a shared machine, under `nice` and with `PNR_CORES` below the number of cores.

## Equivalence of the layout

`make pnr-lec` checks that the final netlist of a run (`6_final.v`) still implements the RTL after synthesis, buffering, resizing, clock tree synthesis and hold repair. The flow folders are given in `PNR_LEC_DIRS` (`$(BUILD)/pnr` by default), and the top in `PNR_TOP` (for example `rtm_prop`, or `rtm_iter_stage` for the solver block). A top is checked in every folder of the list that holds its run, and a top without a run fails. The target needs the finished layout runs, so it is not part of CI. `rtm_iter` is not checked, because its netlist holds the eight stages as hard blocks, and the check has no black-box view of the stage. The stage block itself is checked as `rtm_iter_stage`.

```
make -f syn/syn.mk pnr-lec PNR_TOP=rtm_post PNR_LEC_DIRS="/path/to/flow/a /path/to/flow/b"
```

The two sides are built as follows (`syn/pnr_lec.py`, outputs in `$(BUILD)/pnr-lec/<n>.<run>/`):

| Side | Source | Processing |
|---|---|---|
| Gold | The common files of `rtl/rtm.f` and the file list that holds the top, at `PNR_PARAMS`, with `SYNTHESIS` and `RTM_ASAP7_MACROS` defined | `read_slang` as in the flow, then `proc`, `flatten`, `opt`, `fsm`, `wreduce`, `alumacc`, `share`, `memory_map`, `opt_dff -sat`, and enables and synchronous resets turned into logic (`dffunmap`) |
| Gate | `6_final.v` | The ASAP7 RVT cells read from their Liberty files with their logic (the tie cells as constants), the flops and macros as black boxes. Tap, filler and decap cells, which have no logic, are removed and counted. A flop other than `DFFHQx*` and `DFFHQNx*`, or any other cell without a logic model, fails the check. |

Every flop of the gate is paired with the gold flop whose name, or the name of a wire the flop drives, equals the instance name without its `$_DFF...` suffix. The registers left over on either side, such as the flops that the flow's memory mapping creates without a name, are paired by simulation. Both sides are simulated for 2,000 cycles from the all-zero state, 512 runs at a time, with `rst_n` low for the first two cycles. Every other input bit is random, and in each run it is 1 with a probability of 1/2, 1/256 or 255/256, so that rare events such as the end of a long line occur too. Two left-over registers with the same values in every cycle form a pair. A left-over register whose data input equals that of a paired register of its own side (evaluated for random register values, the same value for registers that followed the same values in the simulation), or failing that with the same values as a paired register, is taken as a copy of that register. Among several candidates the nearest bit of the same register is taken, as for a sign copy. A copy shares its partner's output, and its data input is compared with the partner's data input on the other side. A left-over register that holds one value (all zeros or all ones) after reset in every run is taken as that constant, and its data input is compared with the constant. Simulation only proposes the pairs, and the proof below checks them.

Each pair becomes one input (the register's output) and two outputs (its data and clock inputs) on both sides, and each RAM macro is cut the same way by instance name. ABC `cec` then proves every output of both sides equal for all values of the inputs. This is the induction step of the sequential proof with the invariant that every register pair (and every copy) holds the same value, so the netlist matches the RTL from any state in which the pairs agree, for example after reset. The clock outputs check that the clock tree only buffers `clk`.

The check fails on a missing file, a cell without a logic model, a net without a driver, a register or macro without a partner, a port that differs, a difference found by ABC or a proof that ABC leaves undecided. A failing output is named after its gold register. The pairs, with the way each was found, are written to `registers.txt`, and the points without a partner to `unmatched.txt`.

The gold side assumes the following:

- `fsm` re-encodes the state registers of the RTL in the same way as the flow's synthesis, because the re-encoded bits are paired by name. The encoding itself is not checked against the RTL.
- The arithmetic goes through the same Yosys passes as in the flow's synthesis (`wreduce`, `alumacc`, `share`), so that a multiplier has the same partial products on both sides. Without them, ABC had not finished the 16-bit multipliers of `rtm_post` after 25 minutes of wall time. These passes are not checked against the RTL.
- An `x` of the RTL is taken as 0.
- The macros behave alike on both sides, which holds because both instantiate the same macro.
- The flow may merge equal registers or drop constant and unused ones, and the gold side does the same with `opt` and `opt_dff -sat`. A register without a reset whose data input can only hold one value is replaced by that value, which differs from the RTL only before the register's first load.

## Limits

- The macros have a single Liberty view, so the slow-corner timing of their pins is the typical timing. The fast corner uses the same view.
- The synthesis timing is a pre-placement estimate with ideal clocks and no wires.
- The whole design needs the file list of every unit. A missing list makes `synth` fail, and `pnr` fails for that unit.
- The port delays of `constraints.sdc` are taken from the ideal clock edge, while the registers of a laid-out block are clocked after the insertion delay of its own clock tree. Every path from an input port to a register therefore starts with a hold violation of about that delay (-232 ps in the solver stage, -211 ps in `rtm_csr` and -186 ps in `rtm_seq` at the slow corner after clock tree synthesis), which the flow repairs with delay buffers after clock tree synthesis. In `rtm_seq`, whose descriptor and completion inputs reach almost a thousand registers, the repair stops at the flow's buffer limit with the hold slack still at -91 ps. The same buffers lengthen the setup paths from the inputs. A minimum input delay that includes the insertion delay of the clock at the launching registers outside the block (for example with `-reference_pin` on a register clock pin) would model the full chip better, and no run has used it yet.
