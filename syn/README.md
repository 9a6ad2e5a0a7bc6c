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

On six cores of a shared 8-core machine, with `SYNTH_JOBS` at its default of 3 and an empty module cache, `make synth` of the two-chain default top took 44 minutes: about 1 minute to elaborate, 7.5 minutes to map, 4 minutes to link and buffer the modules, 1.5 minutes to list the unit pins and 30 minutes to time, of which the repair of the linked top took 17 minutes. The timing run of the full-size top peaked at 9.9 GiB of memory, so start it only when that much is free. An earlier run beside a layout run was stopped by the out-of-memory killer. The figures are in the synthesis results of the top-level README.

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
| `reset_paths.txt` | The worst setup and the worst hold path from `rst_n` into each path group that it reaches |
| `timing.txt` | Worst setup slack, total negative slack and worst hold slack |
| `unit_pins.txt`, `unit_pins.log` | The leaf pins that each input bus of a unit drives inside the unit, for a top with kept instances |
| `boundary_paths.txt` | The worst setup path through each input bus of a unit, for a top with kept instances (Unit boundaries below) |

The summary lists, per unit, the standard cell and flop counts, the macros by type, the area, the worst setup and hold slack, the worst path of each group and the 20 worst setup paths with start point, end point, path group and logic depth. For a top with kept instances it adds a table of the cells, macros, area and worst setup and hold slack of each unit, and the table of unit boundaries described below. Logic depth counts the cells between the launching and the capturing element. A unit counts as failed if its synthesis or timing could not run or if its setup slack is negative, and the summary ends with the passed and failed count.

## Timing constraints

`constraints.sdc` holds the clock and the port delays used by both flows. Every port of a block is driven or taken by a register of a neighbouring unit on the same balanced clock tree, so its delays are taken from the clock edge at the clock pin of one flip-flop of the block (`-reference_pin`, the first flip-flop that `all_registers` returns). Before clock tree synthesis, and in the synthesis timing, that edge is the ideal clock edge. After it, the edge arrives with the block's own insertion delay, as it would at the neighbour's register, so the ports do not start with a hold violation of the whole insertion delay.

| Delay | Value | Model |
|---|---|---|
| Input, maximum | 416.75 ps | A quarter of the period outside the block |
| Input, minimum | 20 ps | Fastest clock-to-Q of a neighbouring register at the fast corner (about 40 ps) less a 20 ps skew budget between units |
| Output, maximum | 416.75 ps | A quarter of the period outside the block |
| Output, minimum | -30 ps | Hold time of the receiving register (up to 10 ps) plus the same 20 ps skew budget |

Yosys leaves nets with hundreds of loads unbuffered, which the layout flow repairs. The timing run therefore buffers the netlist first with `repair_design -pre_placement` of OpenROAD, and the cell counts and area in the summary are those before this buffering. Every kept module without kept instances is buffered alone (`sta_module.tcl`, `SYNTH_JOBS` at a time, into `modules/<module>.buffered.v`), so the solver stage is buffered once rather than 32 times. The linked top is then repaired again, which buffers the nets of the modules with kept instances (`rtm_top` and `rtm_iter`) and the nets between units. The reset is timed like every other input, with a quarter period outside the block, and its tree is part of this buffering. The top places no register or buffer between `rst_n` and the units, so each unit sees the reset at the same quarter period after the clock edge that its own layout assumes at its `rst_n`. Wires are not modelled, so the slack is optimistic against the layout.

## Unit boundaries

Every unit is laid out alone with a quarter period (416.75 ps) outside the block on each port, so a path between two units must fit that budget on both sides of the boundary. For a top with kept instances, the timing run therefore reports the worst setup path through every input bus of each kept instance of the top into `boundary_paths.txt`. Instances nested in a unit, such as the solver stages of `rtm_iter`, are not listed, and neither is the clock input.

The timing netlist is linked flat, and a flat netlist has no unit ports left. Before the timing run, `unit_pins.tcl` therefore links the same module netlists with their hierarchy (`link_design -hier`) and lists the leaf cell pins that each bit of an input bus drives inside its unit (`unit_pins.txt`). After the repair of the top, the timing run takes the worst path through the pins of each bus with `find_timing_paths -through`. The timing run itself is not linked with its hierarchy, because the repair of a hierarchical design in OpenROAD adds unit ports for the buffers it places between units and removes unused ones, and because OpenROAD marks that mode as under development.

Each line of the report holds these fields:

| Field | Contents |
|---|---|
| Instance | Kept instance of the top (`u_dma`) |
| Bus | Input port of the unit without its bit index (`m_rd_ready`) |
| Slack | Setup slack of the worst path through any bit of the bus, in ps |
| Start point, end point | As in `setup_paths.txt`, the register or macro instance, or the port of the top |
| Launch cells | Cells of the path before the first leaf pin of the bus, without the launching element |
| Capture cells | Cells of the path from that pin on, without the capturing element |
| Start instance | Kept instance that holds the start point, `top` for a register of the top itself, `port` for an input of the top |

A cell is counted once, by its output pin on the path. A buffer that the repair of the top places between two units lies before the pins of the capturing unit and is counted on the launching side. The capturing side holds every cell after the boundary, including those of a further unit that the path passes through. A bus with no constrained path through it is written as `unconstrained`, followed by the number of its leaf pins, so that an unused bus (no pin) can be told apart from one whose paths are all unconstrained. If a listed pin is missing from the repaired netlist, the timing run stops before it writes the report.

The summary lists the buses of every unit in one table sorted by slack, and it flags each bus whose launching or capturing side is more than 8 cells deep. The worst boundary paths of the reduced top below took about 35 ps a cell, so 8 cells together with the clock-to-output delay of the launching register (about 100 ps) already fill most of the quarter period. A flagged bus does not fail the top, but a missing boundary report or a line that cannot be parsed does.

At the reduced size of `SYNTH_PARAMS="STAGES=2 LINE_W=32 CHAIN_W=32 SPAD_EN=1 SPAD_KIB=32 POST_EN=1 TRI_EN=1"` (430,000 cells, 155 unit input buses), listing the pins took about 30 s and the report about 90 s of the 11 minutes of `make -f syn/syn.mk synth-sta SYNTH_UNIT=top`, and the timing run with the report stayed below 2.1 GB of memory. At full size (`make synth`, 2,288,074 cells, 168 buses) listing the pins took 87 s and the report 352 s on a shared machine.

## Layout

`make pnr` takes the design through the OpenROAD flow of `FLOW_HOME` to a routed layout, one block at a time, and then prints the layout report (`make pnr-report`). The whole top is well past 40,000 cells at any size, so it is laid out unit by unit. Every run reads the same `config.mk` and `constraints.sdc` at the layout size: two solver chains of 8 stages and 128 columns each (`CHAINS=2`, `CHAIN_W=128`), 240-pixel lines and a 32 KiB scratchpad (`SPAD_KIB=32`), with the scratchpad, post stage and three-frame mode built in. The pair of chains then takes 2 * floor8(128 - 8) = 240 columns, the whole line. The unit is chosen with `DESIGN_NAME=rtm_<unit>`, and a parameter that the unit does not declare is ignored.

| Run | Top | Organisation |
|---|---|---|
| Solver stage | `rtm_iter_stage` | Whole, with the 128-pixel line of its chain, then written out as an abstract (LEF and one Liberty model per corner) |
| Solver chain | `rtm_iter_chain` | Its own logic (input and output FIFOs, shared gradient delay, tail counters, accumulator) with the eight stages placed as hard blocks (`BLOCKS`), then written out as an abstract |
| Solver | `rtm_iter` | Its own logic (divider, pair FIFOs, joiner, bypass FIFO, sum of the two accumulators) with the two chains placed as hard blocks |
| DMA channels | `rtm_dma_rd_chan`, `rtm_dma_wr_chan` | Whole, then written out as abstracts like the solver stage |
| DMA | `rtm_dma` | Its own logic (address, write data and response paths, the output slices of RD0 to RD3) with the six read and five write channels placed as hard blocks |
| Warp | `rtm_warp` | Whole, with 32-pixel lines |
| Pyramid | `rtm_pyr` | Whole, with its first two levels (`LEVELS=2`) |
| Other units | `rtm_prop`, `rtm_csr`, `rtm_seq`, `rtm_post`, `rtm_spad`, `rtm_grad` | Whole, each alone |

A run of about 30,000 cells routes in an hour, and at the layout size three units are far above that before the flow: `rtm_warp` has 87,771 cells, `rtm_pyr` 83,689 and `rtm_dma` 68,741 (before RD1 and RD2 had their slices). Each is therefore laid out with a hard block of its repeated submodule or at a reduced size, set in its own section of `config.mk`. The cells below are those of the flow's synthesis (`make -f syn/syn.mk pnr-check PNR_TOP=rtm_<unit>`), macros not included.

| Unit | Choice | Reason | Cells, flops and macros of each run |
|---|---|---|---|
| `rtm_dma` | Read and write channel as hard blocks | The eleven channels hold most of the cells, in their address walkers and FIFO control, and none of it depends on a size parameter | Read channel block 7,045 cells, 1,176 flops and 4 `fakeregfile_64x64`. Write channel block 5,189 cells, 901 flops and 4 `fakeregfile_64x64`. Parent 14,009 cells, 2,920 flops and the 10 blocks, with the slices of RD0, RD1 and RD2 (the slice of RD3 and WR4, the fifth write channel, came later and are not in this count; 10,470 cells and 1,884 flops with the slice of RD0 alone). The present parent has 22,934 cells and 4,508 flops with the 11 blocks, in the flow synthesis of its layout run. |
| `rtm_warp` | 32-pixel lines (`LINE_W=32`) | At 240 pixels the four line banks of the upsampler (3,840 bits each) are flops and a large part of the unit. The two samplers and the output FIFO do not shrink with the line. | 43,215 cells, 6,491 flops and 16 `fakeregfile_128x64` |
| `rtm_pyr` | Two of the four levels (`LEVELS=2`) at 240-pixel lines | The 30 filter multipliers and the level logic do not shrink with the line, and a narrower line moves the column RAMs of the first two levels from macros into flops. The levels differ in width and lanes, so none can be a shared block. | 28,290 cells, 3,526 flops and 3 `fakeregfile_128x64` |

`rtm_warp` stays above 30,000 cells at any line width, because its two samplers hold about half of its cells at 32 pixels. The samplers could be one hard block only if they took the same parameters, and today they differ in `NEGATE` and `TAG_W`. The pyramid run omits levels three and four, which are built like level two with narrower lines.

Every hard block has its own folder beside `config.mk` (`rtm_iter_stage`, `rtm_iter_chain`, `rtm_dma_rd_chan`, `rtm_dma_wr_chan`), whose `config.mk` includes `config.mk` and changes only the design name and the nickname, as the flow's `BLOCKS` option expects. The flow looks for a block's results in the folder named by its parent's nickname and the block name, so the stage is named `rotuma_iter_rtm_iter_chain_rtm_iter_stage`, below the chain's `rotuma_iter_rtm_iter_chain`. The parent reads each block from its timing model rather than from its source, and it instantiates the block without parameter overrides, because the model has no parameters (`RTM_ITER_STAGE_BLOCK`, `RTM_ITER_CHAIN_BLOCK`, `RTM_DMA_CHAN_BLOCK`). The flow writes the block's timing model once per corner (`rtm_iter_stage_WC.lib`, `rtm_iter_stage_BC.lib`), and `make pnr` writes it once more without corners as `rtm_iter_stage_typ.lib`, the name that the flow's synthesis of the parent reads. The timing of the parent reads the model of each corner. The chain and the DMA channels follow the same steps.

The solver is laid out in three levels, one after the other:

| Level | Parameters | Routing layers | Supply pins | Placement of the macros |
|---|---|---|---|---|
| Stage | `LINE_W` 128, the `CHAIN_W` of its instances | M2 to M5 at 30 % utilization (`pdn_block.tcl`) | M5 | the flow's macro placer |
| Chain | `STAGES` 8, `CHAIN_W` 128, its defaults for the FIFOs | M2 to M6, over the stages on M6 only (`pdn_blocks.tcl`) | M6 | `chain_macros.tcl` in a 660 x 450 um die |
| Solver | `CHAINS` 2, `STAGES` 8, `CHAIN_W` 128 | M2 to M7, over the chains on M7 only (`pdn_blocks.tcl` with `RTM_BLOCK_GRID=M6`) | | `iter_macros.tcl` in a 780 x 960 um die |

Each level lands its own stripes on the grid of the blocks below it, M6 on the M5 grid of a stage and M7 on the M6 grid of a chain, and connects the RAM macros on M4 and M5. The macro placer of the flow finds no balanced partition of the eight equal stage blocks, so `chain_macros.tcl` places them as a loop of two rows of four (stage 4 above stage 3), with the two gradient delay macros of each stage beside it in the band between the rows and the two macros of the output FIFO at the left end of that band. The chain takes its ports on the left side only. `iter_macros.tcl` stacks the two chains at the right of the core, chain 0 below, and leaves a column of about 100 um at the left for the logic of `rtm_iter`, the four macros of pair FIFO 0 and the ports of `rtm_iter`, which also go on the left side only. Both scripts stop when a macro is left unplaced. The solver and the chain keep a 10 um halo around their macros for the routing channels.

The clock tree step of the flow treats the clock pin of a chain block as one more sink, so the chain's own registers, which its model places 552 to 825 ps after its clock pin at the slow corner, would be clocked about 700 ps after the registers of `rtm_iter`. In the first layout of `rtm_iter` with two chain blocks the parent's flip-flops were clocked at 1,042 to 1,134 ps and the chain pins at 671 and 1,097 ps, and every path out of a chain failed setup. `block_clock.tcl` runs at the end of the solver's clock tree step (`POST_CTS_TCL`, with the step's own timing repair moved into it by `SKIP_CTS_REPAIR_TIMING`). It takes the median clock arrival of the parent's flip-flops at the slow corner, subtracts the middle of the clock tree path of the chain's slow-corner model, and feeds each chain's clock pin from the net of the clock tree whose buffered wire is estimated to reach the pin closest below that target, with one buffer every 80 um. A pin reached early is padded with buffers up to the target, and a pin reached later than the target by more than 15 ps is tapped again from an earlier net, up to four times, with the wire delay learnt from the tap before. The step then legalizes the new buffers and runs the flow's setup and hold repair. It prints each tap and the arrival at each chain pin at both corners into the step's log (`4_1_cts.log`).

One chain block serves as both chains, so the layout of chain 1 has the output FIFO of chain 0, which holds a whole core row (124 records in two macros), where the RTL of chain 1 has 4 records in flops. In the RTL at these parameters `rtm_iter` holds 54 `fakeregfile_128x64` (26 in chain 0, 24 in chain 1 and 4 in pair FIFO 0), and its layout 56.

The DMA channels are built with their defaults, a 64-beat FIFO and the scratchpad path. With two chains `rtm_dma` gives RD4 and RD5 80-beat and 128-beat FIFOs, so its layout build, whose read channel block serves all six read channels, still has 64 beats on them. The read channel block has no output slice, so the layout build of `rtm_dma` places the slices of RD0 to RD3 beside their blocks and keeps `ch_busy` of each of these channels high while its slice holds a beat, which gives the streams and `ch_busy` the behaviour of the other builds. Every DMA channel block is routed up to M5 only at 30 % utilization, with its power grid brought out as M5 pins like the stage, and `rtm_dma` routes over them on M6 and M7.

The parent `rtm_dma` places its eleven channel blocks with `dma_macros.tcl` in a die of 360 x 372 um. Every pin of a channel block is on its top or bottom edge, so the blocks stand in three rows of four with 37 um channels between the rows and 6 um gaps between the columns, and no rows for standard cells are left in those gaps (`MACRO_ROWS_HALO_X` of 6.5 um). The read channels take the two left columns and the write channels the two right ones, with RD4 and RD5 beside WR1 and WR0, the two ends of the copy path. The middle slot of the third column is left free for the logic between the halves. Each block is turned so that its control pins, at the left of its bottom edge, face a channel and the inner column of its half, which keeps short the path from the issue request of a channel through its arbiter back to its grant. The ports go on the top and bottom edges, and on the sides only where a channel meets them. `dma_pins.tcl` keeps the command ports, `clear` and `rst_n` at the middle of the top edge, because each of them reaches all eleven blocks within the cycle and the setup times of the block inputs leave the parent about 420 to 450 ps for that wire. The flow's macro placer had put the blocks along the edges of a 442 um die, with their pin edges 20 um from each other or 12 um from the die edge, and global routing did not converge in those gaps (layout table of the top-level README).

The configuration uses the slang front end, the macro define, an empty adder map, 40 % core utilization, a placement density of 0.55 and a 2 um halo around the RAM macros. Hold is repaired to 5 ps above zero (`HOLD_SLACK_MARGIN`), because detailed routing moves the hold slack of a repaired path by a few picoseconds either way. The solver stage is repaired to 40 ps instead (its own `config.mk`), because in its second attempt the address and data pins of its line macros lost up to 29 ps of hold slack between global and detailed routing, where their clock pins were reached later than estimated. The third layout of the stage, made with that setting, holds +10.9 ps of hold slack at the fast corner after routing. The gradient unit is repaired to 40 ps as well, because its global routing left a macro data pin at -0.0 ps at the fast corner with the 5 ps setting. The scratchpad is repaired to 40 ps too, because with the 5 ps setting its routed layout ended at -2.9 ps of hold at the fast corner. `rtm_dma` is repaired to 20 ps, and its slew to 10 % below the limit (`SLEW_MARGIN`), because the clock pins of its blocks hang on long leaf nets and the update after the hold repair of its global routing step moved port paths into the blocks by up to 30 ps. In the DMA channel blocks and the scratchpad the macro placer had left RAM macros between the logic and the pins of other macros, and the blocks overflowed in global routing around them. `edge_macros.tcl` places their macros instead, half in a column at the left side of the core, mirrored so that their pins (all on one edge of every platform RAM) face the logic, and half at the right side, with a 6 um halo on the pin side. Their ports go on the top and bottom sides only (`PLACE_PINS_ARGS`), where no macro stands between a port and the logic. With that placement both channel blocks routed without overflow, and the scratchpad's global routing needed one congestion iteration instead of 30. The slow (WC) and fast (BC) corners are both timed, and the RAM macros, which have a single timing view, are added to both.

| Target | What it does |
|---|---|
| `pnr` | Lays out every top above, or only `PNR_TOP`, then runs `pnr-report`. `PNR_CORES` sets the number of cores, and `PNR_BLOCK_CORES` (default `PNR_CORES`) that of the hard blocks, so that a parent whose detailed routing needs more memory can run on fewer threads than its blocks. `rtm_iter` itself runs on at most `PNR_ITER_CORES` (5), because its detailed routing peaked at 21.8 GB on 5 cores. |
| `pnr-one` | Lays out `PNR_ONE`, its hard blocks first (`rtm_iter`, `rtm_dma`) |
| `pnr-report` | Prints the figures of every run, or of `PNR_TOP`, found in the flow folders of `PNR_REPORT_DIRS` (`$(BUILD)/pnr` by default), then one summary line per run |
| `pnr-check` | Runs the flow up to synthesis for `PNR_TOP`, the whole top by default, and synthesizes again each time. For `rtm_dma` it synthesizes the two channel blocks first, and the parent takes them as black boxes from their source, because their timing models exist only after their layout. The parent's check then ends with the Yosys netlist, because the black boxes read from source carry parameters, which the netlist reader of OpenROAD rejects. |
| `pnr-macros` | Counts the macros of every unit and of the top at the layout size |
| `pnr-sta` | Times the last step of every run in the flow folders of `PNR_STA_WORK`, or only of `PNR_TOP`, with the current `constraints.sdc` at both corners |

After the final step of each run, `pnr_corners.tcl` loads the routed layout with its extracted parasitics and writes `6_corners.rpt` into the run's report folder: the worst slack and total negative slack of setup and hold at each corner, the number of signal nets without a routed wire, and the worst paths of each corner. `pnr_report.py` reads that file, the flow's metrics of the final step (`6_report.json`), the router's violation report (`5_route_drc.rpt`, checked against the router's own count in `5_2_route.json`) and the step logs. It prints, per run, the standard cells, macros, core area and utilization, the slack figures of both corners, the router DRC violations, the unrouted nets, the flow time and the peak memory. A run passes when every net is routed, the router reports no violation and no slack is negative at either corner. A missing report, a missing figure or a line it cannot parse fails the run.

`make pnr-sta` loads a step of a run, by default the last one written (`PNR_STA_ODB` names another), with the libraries of both corners and the current `constraints.sdc`, so you can judge an older layout against changed constraints. A placed step without a clock tree (`3_place.odb`) is given one with the flow's own clock tree settings but without the timing repair, so its hold slack is the slack the repair would start from. The parasitics are read from the step's SPEF where there is one, and estimated from placement otherwise. The worst setup and hold slack of each corner is written per class of path, with its start and end point:

| Class | From | To |
|---|---|---|
| `in2reg`, `in2macro` | input ports | flip-flop data pins, macro data pins |
| `reg2reg`, `reg2macro` | flip-flop and macro clock pins | flip-flop data pins, macro data pins |
| `reg2out`, `in2out` | flip-flop and macro clock pins, input ports | output ports |

The report (`pnr_sta.rpt` in `$(BUILD)/pnr-sta/reports/asap7/<run>/base/`) adds the clock latency of each corner and the worst path of every class in full. The target fails when a flow folder is missing or the tool stops with an error. It does not judge the slack.

The flow writes everything below `$(BUILD)/pnr`. It does not notice a change of `config.mk`, so delete the folders of a run made with an earlier configuration before `make pnr` lays it out again. The detailed router's memory grows with the cells and with its threads: `rtm_seq` with two contexts (70,000 cells) peaked at 21.3 GB on 6 cores. Run one layout at a time, under `nice`, and lower `PNR_CORES` where memory is short.

## Limits

- The macros have a single Liberty view, so the slow-corner timing of their pins is the typical timing. The fast corner uses the same view.
- The synthesis timing is a pre-placement estimate with ideal clocks and no wires.
- The layouts of `rtm_warp` and `rtm_pyr` are made at the reduced sizes of Layout above, so no layout figure exists for these two units at the layout size.
- The whole design needs the file list of every unit. A missing list makes `synth` fail, and `pnr` fails for that unit.
- The first layout attempts took the port delays from the ideal clock edge, while the registers of a block are clocked after the insertion delay of its own tree (200 to 450 ps at the slow corner). Every input path then started with a hold violation of about that delay, and the hold repair stopped at the flow's buffer limit in `rtm_seq`, `rtm_spad` and `rtm_csr`. With the port delays taken from a register clock pin, the placed steps of these attempts have no hold violation at a port after clock tree synthesis and before repair (`make pnr-sta PNR_STA_ODB=3_place.odb`).
- The reference register of the port delays is the first flip-flop that OpenSTA lists. The other registers of the block are clocked earlier or later by up to the skew of its tree (16 to 90 ps at the slow corner in the attempts timed so far), which moves the slack of every port path by as much.
- The RAM macros load the clock tree with 25 fF on each clock pin and have a hold time of 50 ps at both corners. Their clock pins are reached up to 70 ps after the registers that feed them, so the paths from a register to a macro input need hold buffers at the fast corner. Before repair, the worst of these paths is at -55.2 ps (494 pins) in `rtm_csr`, -30.0 ps (88 pins) in the solver stage and -22.6 ps (275 pins) in `rtm_spad` (`make pnr-sta PNR_STA_ODB=3_place.odb`). Clustering the macro clock pins in pairs (`-macro_clustering_size 2`) made it worse in `rtm_csr` (-75.1 ps), and single clusters stopped OpenROAD with a segmentation fault, so the flow's hold repair is left to fix these paths.
- The port delays assume that the neighbouring units' registers see the clock within 20 ps of the reference flip-flop. The skew between units is not checked, because the whole top is not laid out.
