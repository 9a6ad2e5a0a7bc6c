Verification
============

Every expected value comes from the bit-exact fixed-point model in
``dv/model``, written from the specification, or from a testbench's own model
of a unit's function. The model is held to the double-precision model in
``dv/pymodel`` by the accuracy runs. ``make ci`` runs everything below except
the full-size target run.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Target
     - What it runs
   * - ``lint``
     - Verilator ``-Wall`` and slang on the default, no-scratchpad, no-post,
       no-three-frame, layout (``SPAD_KIB=32``) and striped (8 stages,
       ``CHAIN_W=40``) builds
   * - ``elab``
     - Yosys ``read_slang`` on the same builds, failing on latches,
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
       build variants and ``<UNIT>_CASES=a,b`` runs the named cases only
   * - ``test-top``
     - the class-based top-level testbench: one simulation a test, the
       scoreboard comparing every AXI write and every completion field with
       the model through DPI-C, on the default, no-three-frame,
       no-scratchpad, no-post and striped builds (below)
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

Top-level tests
---------------

The directed tests cover the register map, the queues, descriptor
validation, sequence starts and the pyramid record, settings rewritten
between pushes, aborts, AXI errors, stray responses and resets in mid-pass,
the deadline sweep and early stop. The corner cases of the requirements each
have a test of their own: zero-gradient regions (``zero_gradient``), flow
pointing off the image with the clamp count (``flow_off_image``), the
240 x 135 level (``level_135_rows``), and early stop on the first pass, abort
and reset mid-pass in three-frame mode (``tri_*``). The striped build runs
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
``RANDOM_OTHER_SEEDS`` set the seeds. Every job with a budget is checked
against the deadline rule, recomputed in the testbench from the record and
the nominal lengths. ``make coverage-random`` builds the testbench with the
cover points of the test plan (pass kind by level, outcome, error by channel,
deadline refusal by pass kind, queue full, early stop by level) and lists the
bins hit.

The full-size runs stay outside ``make ci``: ``target-default``,
``target-three-frame``, ``target-deadline``, ``target-deadline-slow`` and
``target-stripe-spad``. Their figures are in the README.

Formal proofs
-------------

Properties are written as immediate assertions for Yosys and again as
concurrent checkers that the simulations bind (``rtl/sva.f``).

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Depth
   * - ``fifo:flop``, ``fifo:ram``
     - nothing lost, duplicated or reordered, count, full and empty
     - unbounded (PDR)
   * - ``pack:prove``
     - unpack then pack is the identity on rows of 1 to 12 pixels
     - unbounded (PDR), 8-bit pixels
   * - ``pack:bmc_wide``
     - the same at 64-bit pixels
     - bounded, 16 steps
   * - ``iter_stage:w4h2`` to ``w6h3``, ``centre``
     - rows leave a stage in order, once each, after the row below entered
     - unbounded, at four fixed sizes
   * - ``dma:ready``, ``read_legal``, ``write_legal``, ``read``, ``write``,
       ``stray``
     - RREADY and BREADY high out of reset, burst limits, no W before its
       AW, stray responses kept out of FIFOs and counters
     - bounded, 14 steps, at reduced FIFO depths and limits, with the
       scratchpad port tied off
   * - ``spad:prove``, ``spad:cover``
     - a bank arbiter grants one requester at a time and every requester
       within 10 cycles, and the longest wait is reached
     - unbounded (PDR), cover at 16 steps

Gate-level check
----------------

The gate-level checks run on the synthesized netlist of the layout build
(8 stages, 240-pixel lines, ``SPAD_KIB=32``). ``make gls-netlist`` writes it
with the hierarchical synthesis of ``syn/README.md`` and reuses the module
cache of ``make synth``. The macros are simulated with the models in
``syn/models`` and the standard cells with the ASAP7 Verilog models of the
layout flow, read where the flow installs them. ``make gls`` then runs two
checks on an existing netlist.

.. list-table::
   :header-rows: 1

   * - Target
     - What it runs
   * - ``gls-xstart``
     - Icarus Verilog from unknown state: every flop and macro output starts
       at X and the netlist holds no initial value. After 16 cycles of reset
       and while the inputs are idle, APB ``PREADY`` and ``PSLVERR``, every
       AXI valid and ready and the interrupt must be 0 or 1 in each of 200
       cycles, then during four register reads (whose data must be known,
       the ID register equal to its value) and in 50 further cycles. The AXI
       ready inputs are held low in the first 100 cycles, so that no
       handshake can clear an unknown valid. The testbench also checks that
       AXI outputs are unknown before the first clock edge, and that an
       instance of every macro model returns X from an unwritten word.
   * - ``gls-test``
     - the class-based top-level testbench in Verilator on the netlist,
       ``gls_one_job`` by default (``GLS_TEST``): one 64 x 48 flow job of
       one level and one pass on a preloaded previous pyramid, with the
       scoreboard comparing every AXI write beat and the completion record
       with the model. The bound
       checkers of the RTL are left out, and the sequencer's queue ports are
       tapped at its instance.

Verilator has two states, so ``gls-test`` starts from random values
(``+verilator+rand+reset+2``) like the RTL runs. The testbench model places
levels 3 and 4 as in a 512 KiB scratchpad, so only single-level jobs can be
checked on the layout build. The checks take no timing from the netlist.
Both stay outside ``make ci``, because the netlist takes about 20 minutes to
synthesize and its testbench build is long (README known issues).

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
unit test builds, and strings that differ only in their case lists share one
build. In ``make ci`` the mutants start after the unit tests and ``elab`` for
this reason. Each mutant then runs its own target on its own copy, which is removed
afterwards, so every mutant builds its unit testbench once, in the variant its
target names. The baselines and the mutants share ``MUTANT_JOBS`` workers. A
mutant counts as killed only when its target reports a failed check or an
assertion. A build error or a time-out is not a kill.

When a row's recorded line no longer holds its old text, the runner uses the
only line of the same file that does, and reports the move. ``make
mutants-relocate`` writes the new line numbers into the table. When no line or
more than one line holds the text, the row's line is gone. The row then leaves
the table and is listed with its reason in ``dv/mutants/retired.csv``, whose
numbers are never reused. The old and new texts of a row never change.

``scripts/mutants.py draw`` picks lines with ``shuf`` from the committed
random source, half of them in control logic, and takes each fault from its
fixed list of operators. You add rows for one unit with ``make mutants-draw
MUTANT_COUNT=3 MUTANT_DRAW_UNITS=spad``. A draw only adds rows.

A row whose target is ``eqy`` is not simulated. The runner writes the
mutated copy of its file and proves it equivalent to the original with eqy,
at the parameters the row gives (``eqy LINE_W=8`` elaborates the row's
module with ``LINE_W`` set to 8). A proof that fails or does not finish counts
as a survivor.

Rows that left the table are listed in ``dv/mutants/retired.csv``:

- M29 (warp sampler) and M37 (flow upsampler) do not build, because Verilator
  treats the width warning of their mutants as an error.
- M20 and M27 (solver stage) lost their lines when the stage products were
  split for timing.
- M16, M17, M18 and M28 changed case labels of the generated reciprocal seed
  table and fail the lint checks of the unit build. Generated tables have
  since been left out of the draw.
- M26 (post) lost its line when post began to write G alone.
- M33 (warp sampler) and M46 (scratchpad bank) make the loop of a procedural
  block endless. Yosys elaboration stops at its unroll limit, so neither
  mutant builds for synthesis, and a Verilator simulation of either hangs at
  time zero before the cycle watchdog can act.

The rows M10, M11, M30 and M35 hold texts that stand on several lines of
their file. Their lines moved when the solver, the gradient unit and the
sequencer were extended, and the sequencer's record logic moved to
``rtm_seq_report.v`` with M34 and M35. Their new line numbers were set by
hand from the edits that moved them. The draw now takes only lines whose
text is unique in their file.

M11 and M21 are waived, because their registers are reloaded at every pass
start before use. M41 raises the saturation bound of the solver stage from greater-than to
greater-or-equal, which gives the same value at the bound, and eqy proves it
equivalent at ``LINE_W=8``. The mutants that are not killed, proved or waived are listed in ``MUTANT_KNOWN_SURVIVORS`` of
the Makefile and in the README known issues.
