Build and test
==============

Every target runs from the repository root and writes only below ``build/``. We use
Verilator 5.052, slang, Yosys with its built-in ``read_slang``, SymbiYosys with yices,
GNU make and bash. CI runs ``.ci/run``, which checks that these tools are present,
installs missing Debian packages (make, g++, ccache, perl, python3, coreutils) and then
runs ``make ci``.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - What it runs
   * - ``make lint``
     - Verilator ``--lint-only -Wall`` and slang with warnings as errors on the shipped
       build
   * - ``make test``
     - every test in ``dv/tests/tests.list``, built with Verilator and run in parallel
   * - ``make test TESTS="a b"``
     - only the named tests
   * - ``make elab``
     - Yosys elaboration of the shipped build with the structural checks below
   * - ``make mutants``
     - every row of ``dv/mutants/mutants.tsv`` applied to a copy of the repository and
       run against its catching tests (see *Mutants*)
   * - ``make ci``
     - lint, elab, formal, the mutants and every test, the unit tests built with coverage,
       all in one job pool, then the coverage check (see *CI*)
   * - ``make extended``
     - the further seeds and longer runs of CI tests in ``dv/tests/extended.list``,
       outside CI
   * - ``make top-extended``
     - the top-level tests in ``dv/tests/top_extended.list``, whose feature a CI test
       already checks, outside CI
   * - ``make full-sky-long``
     - the full-sky acceptance run over 40 ms of signal, outside CI
   * - ``make loop-long``
     - use case 2, the CL loop through the documents' dynamics for 60 s at 28, 35 and 45
       dB-Hz, outside CI
   * - ``make multipath-long``
     - use case 3, the full multipath sweep, outside CI
   * - ``make acq-trials``
     - use case 4, 200 seeded C/A trials on the acquisition RTL with a count of hits and
       a list of misses, outside CI
   * - ``make loop-top-long``
     - the loop program at the top level pulling in from 100 Hz and half a chip over
       450 ms, outside CI
   * - ``make uc5-long``
     - use case 5 at the top level over 40 ms, outside CI
   * - ``make acq-top-long``
     - the aided CM search at the top level, outside CI
   * - ``make uc4-long``
     - use case 4, second part, at the top level: aided L5 to Q5 and aided L2C to CL
       through the loop program's handovers, outside CI
   * - ``make sym-top-long``
     - the symbol path on the loop program at the top level over about 130 ms: decoded
       records against the model and the sent bits, the wrong pair phase, C/A appearing
       on L2 and the signals' own rates, outside CI
   * - ``make acq-aided-trials``
     - aided CM at 33 dB-Hz and aided L5 at 48 dB-Hz, 50 seeded trials each on the
       acquisition RTL, every record compared with the model, outside CI
   * - ``make m05-proof``
     - proof by k-induction (SymbiYosys, yices) that mutant M05 changes no RAM port or
       output of ``ml_sched_buffer`` under the buffer's input rules, outside CI
   * - ``make formal``
     - SymbiYosys proofs of the scheduler's command order, reset hold and progress, of
       the CL entry's ownership, of the ring accounting and of the input FIFO's entries
       through a sample-domain reset, each also run against a deliberately broken copy
       that must fail, and the M05 proof (6 to 7 minutes beside other builds, in CI)
   * - ``make coverage``
     - the tests of ``make test`` built with Verilator line and user coverage, then the
       coverage check of CI over the tests not marked known (see *Coverage* in the
       verification note), also with ``TESTS="a b"``
   * - ``make synth``
     - OpenROAD flow synthesis of ``ml_baseband`` on ASAP7, with its flip-flop count
       and core-clock timing (ideal clocks, no wires), outside CI
   * - ``make place``
     - floorplan and placement of the whole block with the OpenROAD flow and the timing of the core
       clock and the reset recovery paths with placement parasitics, outside CI
   * - ``make pnr``
     - layout of every unit through routing and the sign-off table (see *Layout*),
       outside CI
   * - ``make gate``
     - reset and tracking simulations of the netlist from ``make synth`` (see
       *Gate-level checks*), outside CI
   * - ``make clean``
     - removes ``build/tests`` and ``build/elab``

File lists
----------

Paths in a file list are relative to the repository root.

- ``rtl/ml_baseband.f`` is the shipped RTL with ``+incdir+rtl/include``. Library
  modules come first, then the units, then the top.
- ``dv/sim/ml_macros.f`` holds our simulation models of the ASAP7 SRAM macros. Tests and
  lint add it to the RTL list.
- ``syn/ml_macro_stubs.v`` declares the same macros as black boxes for Yosys.

Tests
-----

A line of ``dv/tests/tests.list`` gives the test name, the testbench top, its file list,
any plusargs and, last, the word ``known`` for a test listed as a known issue. Lines
starting with ``#`` are comments. Tests that share a top and file list share one build.

Every test carries ``+seed=N``. The runner passes the same N to ``+verilator+seed``, so
``$urandom`` and the random initial value of every register are reproducible, and a
missing seed means N = 1. ``+ml_ram_seed=N`` changes the power-up contents of the RAMs.

A test passes only when it exits with status 0, prints ``TEST PASSED``, and its log
contains none of ``TEST FAILED``, ``%Error``, ``%Fatal`` or ``ASSERTION``. A failed
build, a crash and a time-out are failures. Known tests run and are reported on their
own line, but never fail the target. The last line of the output is ``N passed, N
failed`` over the other tests, and the target fails when one of them fails or when no
test ran. Logs are in ``build/tests/logs``.

The runner reads these environment variables:

- ``JOBS``, parallel runs, and compile jobs of one build (default: ``nproc``)
- ``BUILDS``, testbenches built at once (default 3)
- ``TEST_TIMEOUT``, seconds per run (default 1800)
- ``VERILATOR_FLAGS``, extra build options, for example ``--trace-fst``
- ``CHECKS``, make targets run as jobs of the same pool, whose logs are printed ahead of
  the results
- ``MUTANT_LIST``, the mutant copies written by ``scripts/mutants.py prepare``, with
  ``MUTANTS_ONLY=yes`` to run no clean test
- ``COVERAGE=yes``, builds with line and user coverage and the coverage check after the
  tests (see *Coverage*)
- ``COVERAGE_SKIP``, testbench tops built without coverage even with ``COVERAGE=yes``
  (default ``ml_tb_top``, empty to build every testbench with coverage)

Testbenches are built with ``--timing --assert``, ``--x-assign unique`` and
``--x-initial unique``, and are run with ``+verilator+rand+reset+2``. Registers without a
reset therefore start from random values.

Testbenches with the most tests are built first, and every test starts as soon as its
own build is done. Verilator only writes the C++ model. The runner then calls make on
it, with ``-O2`` for the per-cycle code and the Verilator runtime, and no optimisation
for the run-once code. A test program written as one long initial block becomes a single
coroutine that Verilator cannot split, and gcc needs more than 15 minutes for the
94,000 lines of the top-level one at ``-O2``. Every generated file holding a coroutine longer
than 20,000 lines is therefore compiled at ``-O0``. That file then builds in under a
minute, and in a profile of ``top_cl_phase`` it and the calls it does not inline take
under 3% of the run time.

When ccache is on ``PATH``, every compile goes through it, with the cache in
``ccache`` below the build root. A rebuild after a small RTL change then compiles only
the generated files that changed.

Coverage
--------

With ``COVERAGE=yes`` every testbench but those of ``COVERAGE_SKIP`` is built with
``--coverage-line --coverage-user`` and ``dv/coverage/scope.vlt``, which turns coverage
off for ``dv/``, so only ``rtl/`` carries line and branch points while the checkers'
cover properties still count. Each test writes its own data file to ``data`` below the
build root. Mutants run on the same builds, so ccache still serves their unchanged
objects, and their data is discarded.

The top-level testbench is left out by default. Its CI tests add two points of the
scheduler to those the unit tests reach, and coverage makes them run about 1.5 times as
long: ``corner_epoch_last_sample`` took 82.7 s of CPU time with coverage and 53.8 s
without, ``top_full_sky`` 239 s and 165 s, and the testbench build with one short test
828 s and 583 s (``make coverage`` and ``make test`` with ``JOBS=2 BUILDS=1``). Its
assertions run either way.

After the tests, ``scripts/coverage.sh`` merges the files of the tests that are not marked
known and were built with coverage, applies ``dv/coverage/exclusions.tsv`` and checks the
targets. It prints the line and branch figures per unit directory, every target missed
and one summary line, ahead of the test summary. The merged data, the report, the points never reached
(``misses.txt``), the hit count of every cover point and the sources annotated with
their counts are kept in ``coverage`` below the build root. A missing data file, a
malformed or stale exclusion row and a missed target fail the run.

Elaboration
-----------

Yosys reads the shipped build with ``read_slang`` and the macro stubs, then runs
``hierarchy -check`` and ``proc``. The target fails on any latch cell left after
``proc``, and, after ``flatten``, on any logic loop, undriven bit or conflicting driver
reported by ``check -assert``. The hierarchy is kept while reading, so the target first
lists the flop bits of every unit instance (the three bands of a unit together), and the
summary line gives the flop bits, the bits held in flop arrays and the number of SRAM
macros. Read-only arrays, such as the notch sine tables, count as flop arrays here but
become logic in synthesis.

RAM wrappers
------------

``ml_ram_sp`` and ``ml_ram_1r1w`` take ``WIDTH`` and ``DEPTH``. A shape that matches a
macro always uses it, in simulation and in synthesis. Any other shape of 4,096 bits or
less is built from flops inside the wrapper, and a larger one stops elaboration with a
missing module named ``ml_ram_sp_shape_not_supported`` or
``ml_ram_1r1w_shape_not_supported``.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - DEPTH x WIDTH
     - Macro
   * - ``ml_ram_sp``
     - 256 x 32, 256 x 34, 256 x 256, 128 x 64, 64 x 256, 2048 x 39
     - ``fakeram7_<DEPTH>x<WIDTH>``
   * - ``ml_ram_sp``
     - 256 x 128, 256 x 64, 512 x 8
     - ``fakeram_<DEPTH>x<WIDTH>``
   * - ``ml_ram_1r1w``
     - 128 x 64, 64 x 64, 32 x 46
     - ``fakeregfile_<DEPTH>x<WIDTH>``

Both wrappers behave as the macros do:

- read data appears in the cycle after the read and stays valid until the next
  edge
- there is no write mask, and ``ram_write`` of ``ml_ram_sp`` has no effect while
  ``ram_enable`` is low
- a read of the address being written returns the old contents, which on
  ``ml_ram_sp`` means a write cycle also returns the old word
- after a cycle without a read (``ram_enable`` or ``ram_read_enable`` low) the output is
  undefined, and the simulation drives random bits so that a design relying on a held
  output fails
- the contents at power-up are undefined, and the simulation fills them with random
  words

The register-file macros are connected by the pins of the platform LEF and Liberty,
which have separate read and write ports (``rclk``, ``raddr_in``, ``ren_in``,
``rdata_out``, ``wclk``, ``waddr_in``, ``wen_in``, ``wdata_in``, ``wmask_in``). Both
clocks are tied to the wrapper clock, both enables are taken as active high and the
write mask is held at all ones. The platform's behavioural Verilog of these cells has a
single address port and does not match its LEF, so we do not use it.

Synchronizers
-------------

``ml_sync`` has ``WIDTH``, ``STAGES`` (at least 2) and ``RESET_VALUE``. Every bit is
synchronized on its own, so a bus must be Gray coded or otherwise change one bit at a
time. ``ml_reset_sync`` asserts ``rst_sync_n`` as soon as ``rst_async_n`` falls and
releases it on the second rising clock edge after ``rst_async_n`` rises. It needs no
test-mode bypass.

Lint waivers
------------

Verilator waivers live only in ``rtl/lint_waivers.vlt``, each with the reason above it.
slang runs without waivers.

Mutants
-------

The mutants are deliberate test bugs. ``scripts/mutants.py draw UNIT...`` draws lines
with ``shuf`` across a unit's RTL, takes each line's fault from a fixed list of
operators, keeps about half of them in control logic, and appends the rows to
``dv/mutants/mutants.tsv``. Only lines whose text is unique in their file are drawn.
The table is committed before any run, and later draws only add rows. A row leaves the
table only when its fault does not build or its line is gone.

A row finds its line by the old text, which must match exactly one line of the file
once the comment and the surrounding blanks are removed. The line number is only a
hint, quoted when the text is not found. When the line alone is not unique, the old and
new text also carry the lines before it, joined by a literal ``\n`` (for example
``end else if (pps_past) begin\npps_enable <= 1'b0;``). A row whose old text is gone or
matches more than one place is a failure.

``scripts/mutants.py prepare`` copies the repository once for each row into
``build/mutants`` and applies the fault to the copy. The runner builds the copy's
testbench after every earlier build of the same testbench, so ccache supplies the
objects the fault does not touch. It then runs the row's tests one after another and
stops at the first one that fails. A row passes when a test fails, which includes an
assertion, a crash or the testbench's cycle watchdog. A build error, a wall-clock
time-out or a run in which every test passes is a failure. A surviving fault needs a new
test, or one of at most two waivers in ``dv/mutants/waivers.tsv``, each with its reason.
``make mutants`` runs the mutants alone. The M05 waiver is backed by ``make m05-proof``,
which also fails, as it should, when samples may arrive on consecutive cycles.

CI
--

``make ci`` prepares the mutant copies and then starts a single runner for all of the
work: lint, elab and formal as three jobs, the testbench builds, the tests and the
mutants. The three checks start with the first builds, and clean tests take a
free slot ahead of mutant runs. Every run has a wall-clock limit, so clean builds are
niced by 5 and mutant builds by 10, and the runs get the CPU first. Neither core idles
while the top-level testbench compiles. Once every run has ended, the runner merges the
coverage data and checks it (see *Coverage*). The output gives the lint, elab and formal
logs, the mutant verdicts, the test results and the coverage figures, and the test
summary is the last line. The target fails when a check, a mutant row, a test outside
the known list or the coverage check fails.

The CPU time of each part of ``make ci`` and the reasons a test runs in CI or in one of
the longer lists are given in the verification note (*CI list*).

Coverage slows the runs a little on the engine and more on acquisition. On the same
loaded machine ``engine_random1`` took 22 s of CPU time with coverage and 20 s without.
``acq_random1`` took 118 s and 122 s with coverage, against 76.8 s without it in the
earlier measurement below. The top-level tests take about 1.5 times as long with it (see
*Coverage*), which is why that testbench is built without it.

Each unit testbench is built once, with coverage, and the mutants use those builds too.
Separate builds without coverage for the mutants would add a full build of each of the
ten testbenches they use, because a mutant build takes its unchanged objects from the
clean build of the same flags through ccache.

We started ``.ci/run`` with coverage on a fresh clone with an empty ``HOME``, held to
two cores by ``taskset``, while the rest of the machine ran other builds and simulations
at a load average of 33 to 54 on its eight cores. Clean builds are niced, so under that
load they got well under their two cores. After 67 minutes lint, elab and formal had
passed, six of the testbenches were built and 22 tests had run, with the top-level
testbench still compiling. The run is not a measure of the flow on an idle two-core
machine.

Earlier flows on the same machine, before coverage: the one-pool flow ran lint, elab, 34
mutants and 155 tests on all eight cores in 23 minutes of wall time and 142 minutes of
CPU time, and with formal added and 167 tests in 31 minutes. We measured these steps on
their own:

.. list-table::
   :header-rows: 1

   * - Step
     - Before
     - After
   * - The top-level test coroutine file (94,000 lines)
     - unfinished after 25 minutes at ``-O2`` or ``-O1``
     - 46 s at ``-O0``
   * - Acquisition testbench rebuild for mutant M27, two cores
     - 251 s
     - 23 s, ccache hits for 58 of 59 objects
   * - Mutant with several catching tests
     - every test runs
     - stops at the first failure

At ``-O1`` instead of ``-O2`` the acquisition testbench took 100 s of CPU time to build
instead of 117 s, and ``acq_random1`` then ran in 77.3 s against 76.8 s. We kept
``-O2`` because the top-level testbench, whose tests dominate the run, was not
measured at ``-O1``.

Layout
------

The whole block is far past the 40,000 cells that route within the 24 GB of memory
these machines have, so ``make pnr`` lays it out unit by unit. Every unit is routed in
full, none at a reduced size. The units are the ``ml_`` modules of one band and the
shared units:

- ``ml_fe``, ``ml_sched``, ``ml_corr`` (with ``ml_cgen``) and ``ml_cgen_slew`` of band
  0 (L1). The three bands are the same RTL and differ only in the ``BAND`` parameter,
  which sets constants (the band code in the slew engine's records), so one band stands
  for all three and the other two are not run.
- ``ml_fe_input``, ``ml_loop``, ``ml_acq``, ``ml_fft``, ``ml_acq_spectrum``,
  ``ml_sym``, ``ml_time`` and ``ml_host``.

The acquisition unit is the exception to one run per unit. With the FFT it synthesizes
to 91,776 cells, and without it to about 52,000, so ``ml_fft`` and ``ml_acq_spectrum``
are laid out as units of their own and enter ``ml_acq`` as hardened blocks.

Each unit goes through the stock OpenROAD flow on ASAP7 up to the final report, from
``syn/config.mk`` and ``syn/constraints.sdc``, with ``UNIT`` naming the top module
(``UNIT=corr`` lays out ``ml_corr``). ``scripts/pnr_unit.sh`` runs one unit and then
``syn/report_route.tcl``, which times the final database with the extracted parasitics
and propagated clocks at the slow (WC) and the fast (BC) corner and counts the cells,
the area and the routed and unrouted signal nets. ``make pnr`` runs one unit at a time
with two cores (``PNR_JOBS`` and ``NUM_CORES`` change that) and ends with
``scripts/pnr_report.py``, whose table is written to
``build/pnr/summary.txt``. A unit passes when every signal net is routed, the detailed
router's DRC report is empty, no setup or hold slack is negative at either corner and no
input port is credited more hold time than every output port keeps, as the final
constraints written by the flow (``6_final.sdc``) give them.
A missing report, a line of the sign-off report that does not parse or a missing figure
fails the unit. ``PNR_UNITS`` selects units, for example
``make pnr PNR_UNITS="loop time"``.

The acquisition unit keeps the 30 % utilization and 0.5 placement density of the
whole-block floorplan, and most other units are placed at 40 % and 0.6. The FFT and the
symbol path have floorplans of their own (see *Macro floorplans*).

Macro floorplans
~~~~~~~~~~~~~~~~

In ``ml_fft`` (32 macros of 256x32) and ``ml_sym`` (two 2048x39, six 256x64 and nine
register files of 32x46) the SRAM macros take most of the area. The macro placer keeps
5 um around every macro and needs a core several times the area of the cells, so at
30 % utilization it put the FFT on a die of 232 by 232 um with the macros spread over
all of it, and the detailed router reached 14.1 GB within a tenth of its first pass.
Detailed routing memory grows with the die, so for these two units
``syn/macro_place.tcl`` places the macros before the macro placer runs, which then
finds nothing left to place:

- Every macro has its pins on its left edge, which faces a channel of standard cells.
  In the FFT the macros go in back-to-back pairs, the left one in R0 and the right one
  mirrored (MY), so both rows of pins face a channel (``MACRO_PAIRS = 1``). In the
  symbol path every macro stays in R0 in a column of its own (``MACRO_PAIRS = 0``),
  which was its second floorplan (see *What has been run*).
- Macros of one size are stacked without a gap into columns as tall as the core
  allows, the tallest size first and each size in the order of the instance names. In
  the FFT that puts the eight macros of one bank in one column.
- The columns are centred in the core height and the channels share the width the
  macros leave.

The core is then sized by ``CORE_UTILIZATION`` and ``CORE_ASPECT_RATIO`` so that one
column (four FFT macros, or one decision RAM of the symbol path) fits its height with
about 9 um of cell rows above and below it. The FFT is placed at 70 % and 1.55, which
gives a die of 123 by 190 um and channels of 10.9 um. The symbol path is placed at 60 %
and 1.5, which gives 125 by 186 um and channels of 7.1 um. Both keep a placement
density of 0.6.

Hardened blocks
~~~~~~~~~~~~~~~

``make pnr`` lays out ``ml_fft`` and ``ml_acq_spectrum`` before ``ml_acq``, and a
failed block leaves the acquisition unit out. For ``UNIT=acq``, ``syn/config.mk``:

- writes the abstract of each block with the flow's ``generate_abstract`` step from the
  block's final database in the same work folder, with its extracted parasitics and
  propagated clocks: a LEF abstract and Liberty timing models at WC and at BC. The step
  runs again whenever the block's layout is newer than its abstract.
- leaves the blocks' sources out of synthesis, so Yosys takes the blocks as the cells
  of their Liberty models. With the sources kept and the modules black-boxed, slang
  gives every black-box instance the module's localparams and genvars as parameters,
  which the Liberty cell lacks, and Yosys stops.
- reads the WC and BC models at their corners and adds the LEF abstracts and the blocks'
  GDS, so the macro placer places the two blocks with the unit's own SRAM macros.

A LEF abstract obstructs every layer the block uses. The blocks therefore route no higher
than M6, where the platform's grid brings their supply out as pins, and the acquisition
unit uses ``syn/pdn_hard_blocks.tcl``: the platform's grid with M7 stripes added, which
pass over the blocks and drop onto those pins. The flow's own ``BLOCKS`` setting is not
used, because it expects each block under the parent's name with a config of its own,
which would lay the FFT out a second time, and it reads a single typical Liberty model.

Paths inside a block are signed off on the block's own row. The acquisition unit's row
times the paths into and out of the blocks through their models, and its cell count
takes each block as one cell.

Constraints
~~~~~~~~~~~

``clk_core`` has a period of 1879.8 ps (531.96 MHz) and ``clk_sample`` 13 times that
(40.92 MHz). Their phase is unknown and every crossing passes a synchronizer. The clocks
are not grouped. Three crossings of the input FIFO (the Gray write pointer, the entries
and the flush source) are bounded on the data path alone, as the front-end note
describes under its input FIFO, every other path between the clocks is cut, and hold
between them is not checked. ``make pnr`` reports the worst slack of the bounded
crossings of ``ml_fe_input`` at both corners. The same file constrains the whole block, where
the core clock port is ``clk_core``, and a unit, where it is ``clk``.

Every port of a unit has a minimum and a maximum delay. The maximum splits the core
period between the two units that share the port, from the logic on each side:

.. list-table::
   :header-rows: 1

   * - Driving side
     - Receiving side
     - Share of the driving side
   * - register, or one enable or select in front of it
     - any
     - a quarter
   * - logic
     - register, or one enable or select in front of it
     - three quarters
   * - logic
     - logic
     - half

An input's maximum delay is the driving neighbour's share, and an output's is the
period less the unit's own share, so the two budgets of a port add up to exactly one
period. The delays of a unit port are taken from the clock at one of the unit's
registers (``-reference_pin``, the first clock pin by name), because a neighbour's
registers hang on the same balanced clock tree. With propagated clocks this credits the
tree's insertion delay at each corner, which would otherwise count against every port.

Both sides of every port, and the pins of the block, share one hold budget of 1 % of the
period (18.8 ps). An output has a minimum delay of -18.8 ps, so the driving unit must
keep it for that long after the edge, and an input has a minimum delay of +18.8 ps, so
the receiving unit is credited exactly that much. The smallest clock-to-output of a
fast-corner flop is about 32 ps, so a registered output meets its side with room for the
clock skew, and the receiving side buffers any shorter path to its registers. The
sign-off reader checks on the final constraints of every unit that no input is credited
more than the outputs keep.

``scripts/port_classes.py`` writes ``syn/unit_ports.tcl`` from the elaborated block: it
keeps the units as modules, flattens everything below them and weighs the logic
between every port bit and the nearest register or macro (1 for a gate or mux, 2 for a
compare or wide mux, 4 for an adder or comparator, 8 for a multiplier). A side weighing
more than 2 counts as logic. The file must be written again with ``python3 scripts/port_classes.py`` (Yosys on the
block, a few minutes) when a unit port changes. The FFT sits inside the acquisition
unit, so the acquisition unit's logic around its pins is weighed the same way, and a pin
wired straight to a port of the acquisition unit counts as registered.

A path from an input port of a unit straight to one of its output ports, with no
register between, gets the period less the delays of its two ports. The script lists
every such path with what it is left, and ``make lint`` runs it with ``--check``, which
fails when ``syn/unit_ports.tcl`` differs from what the block gives or when a path is
left less than a quarter of the period. A quarter is what a path gets when one of its
neighbours drives or takes its port from a register. A ready that comes from the
receiver's logic therefore never turns straight into a valid of the sender, and the
units hold their valid outputs in flops. Whether a listed path fits its quarter is
then a question for the layout's timing.

Ports that are pins of the block keep the block's budgets: 30 % of the core
period outside for the AXI ports, ``irq`` and ``pps``, and 40 % of the sample period
(minimum 5 %) for the RF inputs.

Apart from the clock crossings, the only exceptions are false paths from ``rst_core_n``,
``rst_sample_n`` and ``event_in``. The resets assert asynchronously and are released through synchronizers,
and ``event_in`` is asynchronous and passes a synchronizer. The synchronized core reset
of a unit (``rst_n``) is timed as a registered input, so recovery and removal are
checked at both corners.

What has been run
~~~~~~~~~~~~~~~~~

The last layout runs took each unit through the flow on the current RTL and constraints
(the shared hold budget of the ports, the bounded crossings of the input FIFO and the
10 ps hold margin of the repair), one detailed routing at a time with three threads,
beside simulations on one eight-core machine with 23 GB. The minutes are the flow's own
step times. ``ml_fe_input`` reports a worst slack of +811.2 ps (WC) and +882.4 ps (BC)
on its bounded crossings.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Peak memory (GB)
     - Result
   * - ``ml_fe_input``
     - 2,541
     - 347
     - +242.3 / +369.0
     - +23.5 / +18.4
     - 2.1
     - pass, 6 minutes
   * - ``ml_fe``
     - 14,288
     - 1,918
     - +29.9 / +315.8
     - +11.0 / +5.8
     - 4.7
     - pass, 19 minutes
   * - ``ml_sched``
     - 14,638
     - 4,074
     - +36.2 / +175.8
     - +11.4 / +2.6
     - 6.3
     - pass, 30 minutes
   * - ``ml_time``
     - 7,902
     - 5,682
     - +185.0 / +341.1
     - +26.0 / +10.3
     - 5.4
     - pass, 26 minutes
   * - ``ml_cgen_slew``
     - 17,649
     - 2,243
     - +138.3 / +374.9
     - +21.6 / +18.2
     - 5.8
     - pass, 30 minutes
   * - ``ml_loop``
     - 30,996
     - 15,641
     - +62.1 / +276.2
     - +20.9 / +6.4
     - 15.1
     - pass, 53 minutes

The units below have not been laid out again since the port hold budget was changed.
Their figures are from a layout in which inputs were credited 37.6 ps of hold that no
output was required to keep, so they are not a sign-off of the current constraints.
``ml_corr`` and ``ml_host`` are also from the RTL before L1C.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Peak memory (GB)
     - Result
   * - ``ml_corr``
     - 24,571
     - 3,350
     - +99.6 / +302.6
     - +8.6 / +16.9
     -
     - pass, 132 minutes
   * - ``ml_acq_spectrum``
     - 21,774
     - 5,358
     - +80.7 / +349.8
     - +29.2 / +22.0
     - 7.5
     - pass, 74 minutes
   * - ``ml_host``
     - 33,403
     - 7,433
     - +135.4 / +322.7
     - +31.1 / +2.6
     - 10.9
     - pass, 108 minutes

Every unit that finished has 0 DRC. On the floorplans of the macro placer ``ml_fft``
reached 14.1 GB within the first tenth of its first routing pass and was stopped, and
``ml_sym`` was killed by the kernel above 10 GB in two runs. Both were then run alone on
the floorplans of *Macro floorplans*, with two cores:

.. list-table::
   :header-rows: 1

   * - Unit and run
     - Floorplan
     - Global route
     - Detailed route
     - Result
   * - ``ml_fft``, first
     - 123 by 190 um, pairs of macros overlapping by 44 nm (a rounding fault of the
       script, since fixed)
     - no overflow
     - 8.0 GB at 40 % of the first pass
     - stopped for the overlap
   * - ``ml_fft``, second
     - 123 by 190 um, pairs abutting
     - no overflow, 29.6 % of the resources used, 51.5 % on M3
     - first pass in 31 minutes at 10.5 GB with 12,021 violations, second pass at
       70 % with 7,365 violations, 11.6 GB at most
     - killed by the kernel for memory after 59 minutes of routing, when other jobs
       filled the machine
   * - ``ml_sym``, first
     - 125 by 186 um, pairs of macros
     - no overflow, 9.7 % used
     - 10.0 GB at most, 30 pins of mirrored macros (the low decision RAM and four
       register files) unreachable
     - stopped by the router after 6.5 minutes
   * - ``ml_sym``, second
     - 125 by 186 um, single columns in R0
     - no overflow, 11.4 % used
     - 8.5 GB at most, 20 pins of the high decision RAM unreachable
     - stopped by the router after 7 minutes

Every unreachable pin of ``ml_sym`` is a pin on the access side of a macro whose access
point the router put on a boundary of its routing cells (x = 51.87 um in the first run,
7.98 um in the second, both multiples of the 3.99 um cell). The macros of the FFT and
the other macros of the symbol path, whose pins lie elsewhere in a cell, were reached.
The macro placer keeps macro pins on the routing grid, and ``syn/macro_place.tcl`` does
not yet, so the next run of ``ml_sym`` should move each column to put its pin edge in
the middle of a routing cell.

On the estimated parasitics of clock tree synthesis and global routing, the repair of
``ml_fft`` ended with no negative setup or hold slack (81 hold buffers after global
routing), so the smaller die costs no timing there. Its routing needs about 11.5 GB, so
it must run alone on a machine that keeps that much free for well over an hour.
``ml_acq`` waits for the FFT's layout as a hardened block, and ``ml_acq_spectrum`` was
not laid out again. Before the paths
straight through a unit were registered, every negative figure was such a path
(``ml_sched`` -168.0 ps, ``ml_loop`` -208.6 ps, ``ml_time`` -231.2 ps,
``ml_acq_spectrum`` -357.2 ps at WC). Those paths are gone from the RTL, and the port
check of ``make lint`` keeps them out.

Gate-level checks
-----------------

``make gate`` runs on the netlist that ``make synth`` leaves in
``build/syn/results/asap7/ml_baseband/base/1_2_yosys.v``, or on the one given as
``NETLIST`` (for example ``make gate NETLIST=build/gate/1_2_yosys.v``).

- Icarus Verilog reads the netlist with the platform's ASAP7 cell models
  (``verilog/stdcell/*RVT*.v`` and ``empty.v``) and our SRAM models in ``dv/sim``, which
  Icarus 13 runs as they are. ``dv/gate/ml_gate_reset_tb.v`` starts every register
  unknown. With ``+reset=core`` it pulses ``rst_core_n`` alone and checks that
  ``s_axil_awready``, ``s_axil_wready``, ``s_axil_bvalid``, ``s_axil_arready``,
  ``s_axil_rvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``, ``irq`` and
  ``pps`` are 0 or 1 on every core cycle from two cycles into the reset, and that all
  but ``pps`` are low while the reset lasts. With ``+reset=sample`` it then pulses
  ``rst_sample_n`` alone while the core runs and keeps checking. A run from unknown
  state with only ``rst_sample_n`` pulsed is not a check, because the core is never
  reset and its outputs stay unknown by design.
- Yosys writes one module for each instance of a kept module, named after its instance
  path. ``dv/gate/ml_gate_netlist.py`` merges the copies whose text is the same once
  their own children are merged and gives every module a plain name (``ml_fe_dc``, or
  ``ml_fe_hist_0`` and ``ml_fe_hist_1`` for two different copies). The netlist of the
  whole block goes from 264 modules to 98. The three copies of the FFT multiplier, of
  ``ml_fe_dc`` or of ``ml_sched_seq`` become one, but the band units themselves
  (``ml_fe``, ``ml_sched``, ``ml_corr``, ``ml_cgen_slew``) differ in their synthesized
  text from band to band and stay as three modules each. Both simulators start from
  the merged netlist.
- Verilator inlines every cell instance into its module before it optimizes, and that
  step grows faster than the cell count. With the cell models as modules the netlist of
  ``ml_fft`` alone (39,000 cells) spends 13 s of a 73 s conversion inlining, and the
  whole block had not finished after 35 minutes. For Verilator, ``scripts/gate.sh``
  therefore has Yosys replace every cell by the function that the platform's Liberty
  files give it (the FF corner, whose functions are those of every corner), keeping
  the modules of the netlist, and writes ``build/gate/netlist_logic.v``. The SRAM
  macros stay instances of our models. The simulation has no delays. The top-level
  testbench runs ``gate_full_sky`` from ``dv/gate/gate_tests.list`` on that netlist:
  72 channels over 1 ms, with every dump, loop status record, symbol record and
  measurement record and the acquisition record compared with the model, and the loop,
  symbol and command counters checked. The bound checkers of ``dv/sva`` look inside the
  units and are left out. The Verilator build has no time limit, and ``JOBS`` (2 by
  default) sets its compile jobs.
- The testbench reads buses inside the block only through the probe wires of
  ``dv/tb/ml_tb_top.sv`` (``probe_loop_cmd_*`` and ``probe_loop_job_*``). The netlist
  holds those buses only as single bits, so ``dv/gate/ml_gate_top.f`` defines
  ``ML_GATE_NETLIST``, which ties the wires low. On the netlist ``gate_full_sky``
  leaves out its loop update monitor, which counts the NCO updates on the loop's
  command ports against the model's and bounds the delay of each update to 8 blocks. A
  late or lost update still changes the following dumps, which carry the late flag and
  are compared with the model. ``top_loop_queue`` and the use case 4 tests watch the
  same buses, so they are not run on gates, and a gate build fails them at once.

We ran the gate checks on the netlist of the whole block from ``make synth``
(356,973 cells in 264 modules, 98 after merging) on the shared eight-core machine at
load averages of 13 to 19:

- Icarus compiled the reset testbench on the merged netlist in a few minutes, and
  both cases passed, the core reset in about 2.5 minutes and the sample reset in about
  4.
- With the cell models as modules, Verilator did not finish. An earlier build of the
  netlist as Yosys writes it was stopped after 35 minutes, and a ``--lint-only`` run
  after 12 minutes at 3.4 GB. A build of the merged netlist in which the units were
  kept apart from inlining (``no_inline_module``) ran for 22 minutes at 2.8 GB without
  output and was stopped. A profile showed it in a single loop that walks a list of
  nodes. Hierarchical Verilation (``--hierarchical``) stops at once, because Verilator
  does not build a hierarchical block with ``--timing``, which the testbench needs.
- With the cells replaced by their Liberty functions, Verilator converts the netlist of
  ``ml_fft`` in 130 s at a load of 19. A first build of the whole block was stopped
  after 15 minutes at 5.9 GB, when the free memory of the machine fell under 2 GB beside
  a detailed routing run. Run alone, Verilator converted the whole block and the
  testbench in about 14 minutes at 7.9 GB at most and wrote 289 MB of C++, and then
  stopped on its one warning, a loop of ``acq_loop_data`` through ``ml_acq``, which
  ``dv/gate/ml_gate_waivers.vlt`` now waives. The build has not been repeated with the
  waiver, and the C++ has not been compiled to the end.

On the netlist of the current RTL (383,003 cells in 267 modules, 111 after merging) we
ran the reset steps of ``scripts/gate.sh`` alone, up to its tracking test, and both
reset cases passed.

``gate_full_sky`` has therefore still not run on the netlist. Icarus cannot take its
place, because it does not parse the classes of the reference model in ``dv/model``
(``ml_engine_model.svh`` is the first file it rejects), so the top-level testbench runs
only in Verilator.

The gate build of the testbench can run on the RTL, with ``ML_GATE_NETLIST`` defined
and ``dv/sva`` left out (``dv/gate/ml_gate_rtl.f``), through ``make gate-rtl``. With the settings of
``gate_full_sky`` it passes in 69 s with 58,587 checks: 238 dumps, 72 loop status
records and 25 symbol records bit exact against the model, and the acquisition record
as the model. ``loop_queue`` fails at once in that build, as it should. The RTL build
still passes ``top_full_sky`` (58,649 checks, worst loop service 1.01 blocks against 8)
and ``top_loop_queue``.

Earlier, the reset testbench was run on the RTL in Icarus
and passes both cases. With the core reset left out it reports ``irq``, ``pps``
and ``m_axi_wvalid`` unknown and ``m_axi_bready`` high, so the check can fail.
