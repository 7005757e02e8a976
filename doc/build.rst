Build and test flow
===================

Every check runs from the repository root through ``make``. Outputs go to
``build/``, one folder per target, and nothing there is committed. The
commands of the simulator and of synthesis are kept in ``tools/``, whose
README gives their versions and which tool runs each step.

Targets
-------

===========================  ===================================================  ===
Target                       What it does                                         CI
===========================  ===================================================  ===
``make ci``                  every stage marked yes in the last column            yes
``make lint``                Verilator ``-Wall`` and slang on each shipped build  yes
``make elab``                elaboration check of each shipped build              yes
``make test``                the test list on the simulator                       yes
``make test SIM=verilator``  the same list on Verilator                           no
``make coverage``            line, branch and cover point coverage on Verilator   no
``make coverage-ci``         the same without the whole fabric                    yes
``make synth TOP=<top>``     synthesis at the ASAP7 slow corner                   no
``make model``               the protocol models in ``dv/model``                  no
``make mutants``             the mutant table against its catching tests          yes
``make pnr``                 layout of the router, the 2x2 mesh and the tile      no
``make pnr-block``           the layout of the one block named by ``PNR_TOP``     no
``make gate``                gate-level runs of the router, mesh and tile         no
``make formal``              the proofs of ``dv/formal`` with SymbiYosys          yes
===========================  ===================================================  ===

``JOBS`` sets the number of parallel jobs (all cores by default) and
``TESTS="a b"`` runs only the named tests of the list.

Shipped builds
--------------

An ``rtl/*.f`` file list whose first line is ``// top: <module>`` is a
shipped build, and ``lint`` and ``elab`` run on each of them. Other lists are
parts that shipped builds include with ``-f``. Paths in every file list count
from the repository root, and a list may hold ``-f``, ``+incdir+`` and
``+define+`` besides source files.

* ``lint`` fails on any Verilator warning under ``-Wall`` and on any slang
  warning (``-Werror``). It also fails when no shipped build exists.
* ``lint`` also runs slang alone on both builds of the whole-fabric
  testbench, ``dv/top/tb_top.f`` and ``dv/top/tb_top_cap.f``
  (``TB_LINT_LISTS``), with ``-Werror`` and the simulator's time scale of
  ``1ns/1ps``. Each run took 50 to 160 s here and about 360 MB. The link
  faults of the testbench force elements and struct members of the mesh's
  link arrays. IEEE 1800 allows a force on a net and its constant selects
  but not on part of a variable, so slang refuses these forces, although
  the simulator and Verilator take them. That one check
  (``bad-procedural-force``) is turned off by ``pragma diagnostic`` lines
  around the forces in ``tb_top_links.svh``, ``tb_tests_fault.svh`` and
  ``tb_tests_protocol.svh``, and nowhere else.
* Verilator waivers are kept in ``rtl/lint_waivers.vlt`` and slang options in
  ``rtl/lint_waivers.slang``. Both are taken when present. Every waiver line
  carries its reason in a comment above it, and a waiver names the rule and
  the file, never a whole rule for the whole design.
* ``elab`` reads each shipped build for synthesis and fails on any latch,
  combinational loop, undriven net or net with several drivers, also in
  logic that reaches no output. The clock
  gate wrapper ``tmw_clk_gate`` is kept as a black box because it holds a
  latch by design.

Test list
---------

``dv/tests.txt`` holds one test a line::

  name  filelist  top  [+plusarg ...]  [xfail=<reason-tag>]  [timeout=<seconds>]

The file list names the whole testbench and its RTL. A ``#`` starts a
comment. Test names are unique and use letters, digits, ``_``, ``.`` and
``-``.

* Tests with the same file list and top share one compiled image. The image
  is built once and its tests then run as parallel jobs, each with its own
  plusargs and log in ``build/test/<simulator>/<image>/``.
* The seed is given as ``+seed=N`` with N above zero, and the testbench
  seeds its own generator from it (for example ``void'($urandom(seed))``).
  The runner gives the simulator no seed option, because the simulator keeps
  one compiled image for each seed. On Verilator the same N also seeds the
  random start values of every register.
* ``timeout=`` raises the wall-clock limit of one test above the default of
  900 s. The limit is a guard against a hung simulator. Every testbench still
  has a cycle watchdog of its own that fails the test.
* A test marked ``xfail=<tag>`` is run and reported but its failure does not
  fail the target. The tag names the known issue. If a marked test passes,
  the runner says so in a ``NOTE`` line, so the marker can be dropped.

A test passes only when all of these hold:

* the image was built and the run ended within its time limit,
* the simulator exited with status 0,
* the log holds a line ``PASS <top>`` (the top module of the test line) or
  ``PASS <name>`` (the test name), at the start of the line,
* the log holds no line with ``ERROR``, ``FATAL``, ``%Error``, ``%Fatal``,
  ``Assertion failed`` or the word ``FAIL``.

A missing file list or a failed build fails every test of that image. The
runner prints one line per test, then a line of xfail counts when the list
has marked tests, and closes with ``N passed, N failed``. It exits non-zero
when any unmarked test failed or when it ran no test at all.

Note that Verilator runs the rest of the current time step after
``$finish``, so a testbench must print its ``PASS`` line only on the passing
branch and never after a ``$finish`` that ends a failed run.

Coverage
--------

``make coverage`` builds every image of the test list on Verilator with
``--coverage-line`` and ``--coverage-user`` and runs its tests as ``make
test`` does. The tests of the file lists in ``COVERAGE_SKIP`` are left out,
by default those of the 4x4 mesh of routers (``dv/mesh/tb_mesh.f``), whose
build takes 15 to 27 minutes and whose routers all run in the whole-fabric
tests. Verilator counts branches (both arms of every ``if`` and ``?:`` and
each ``case`` item) as part of its line coverage. The data of all tests is
merged into ``build/coverage/all.dat``, and ``verilator_coverage`` writes
an annotated copy of the sources into ``build/coverage/annotated``.
Toggle coverage is off.

The two whole-fabric images (the file lists of ``COVERAGE_HEAVY``) are
built at once (``COVERAGE_HEAVY_BUILD_JOBS``) with two compile jobs each
(``COVERAGE_HEAVY_CC_JOBS``). Beside them, two other images at a time
(``COVERAGE_BUILD_JOBS``) build with one compile job each
(``COVERAGE_CC_JOBS``), and ``JOBS`` tests run as soon as their image is
ready. The defaults keep the run near 10 GB, because the verilation of the
whole fabric takes about 3.6 GB, each of its compile jobs about 1.2 GB and
a whole-fabric test about 0.25 GB. A whole-fabric build may take
``COVERAGE_HEAVY_BUILD_LIMIT`` seconds (7200) and any other build
``COVERAGE_BUILD_LIMIT`` seconds (3600). The build log prints the
verilation time and the whole build time. A test may run for
``COVERAGE_RUN_LIMIT`` seconds (3600) before it counts as hung.

``dv/cover/check.py`` measures every file of ``rtl/`` (a design unit) with
its points merged over all instances and all tests: a point counts once,
and it is covered when any instance in any test covered it. The figures of
every file, merged and per instance, go to ``build/coverage/units.txt``,
and the points that no instance covered to ``build/coverage/uncovered.txt``.
A miss is a file whose merged line or branch figure is under
``COVERAGE_LIMIT`` (90 %), or a cover point of the test plan (a label
``cp_*`` in ``dv/cover/tb_cover_*.sv``) that is missing from the data or was
never hit. The per-instance figures are printed but not checked. Known
misses are listed in ``dv/cover/expected_misses.txt``, in the same spirit
as the xfail marker of the test list. Each entry names the make target it
applies to, the item and its reason, and a line or branch entry names the
file and gives its last measured figure::

  coverage  line  rtl/tmw_regs.sv  88.5%  <reason>
  coverage  cp_restore_under_traffic  <reason>
  coverage  test  top_protocol_late_sync  <reason>

A ``test`` entry names a test that fails on Verilator only, and the test
runner reports its failure as expected (``XFAIL``). The test stays in the
run, so the entry must be removed as soon as the test passes. A test marked
``xfail`` in the test list needs no entry.

The target fails when a test fails, when the data cannot be read or holds
no point of ``rtl/``, when the list holds an entry it cannot read or a cover
point the plan does not have, on any miss that is not listed, on a figure
below its listed figure, and on any listed item that is met. The last two
rules let the list only shrink, so an entry must be removed as soon as its
item is met, and a listed figure is raised when a run improves on it.
``build/coverage/check.txt`` holds the table of figures, every cover point
with its count and the tests whose data hit it, and every expected miss with
its reason. ``make coverage-check`` repeats
the merge and the check on the data of an earlier run in ``COVERAGE_DIR``.

``make coverage-ci`` is the same run without the whole fabric, sized for CI.
It runs every test of the list except those of ``COVERAGE_SKIP`` and the
whole-fabric tests, builds three images at a time with one compile job each
and runs three tests at once (``COVERAGE_CI_JOBS``). Its results go to
``build/coverage-ci``, and its entries in the list of expected misses are
those of the target ``coverage-ci``.

Points are excluded in ``dv/cover/exclusions.vlt``, a Verilator
configuration file that every coverage build reads, with ``coverage_off
-file <file> -lines <range>``. Every exclusion carries its reason in a
comment above it. ``check.py`` applies the same ranges to the data again,
so that data written before a rule was added is measured as a new build
would measure it. The RTL holds no coverage pragmas.

The simulator and the coverage build read the same testbench files. The
note Coverage gives the build options, their build times and the measured
figures.

Synthesis
---------

``make synth TOP=<top>`` synthesizes ``rtl/<top>.f`` with the ASAP7 RVT
libraries at the slow corner (SS) from ``$FLOW_HOME/platforms/asap7``. The
netlist, the log and ``timing.rpt`` go to ``build/synth/<top>/``.
``timing.rpt`` gives the worst slack of each clock and of the whole design,
and the worst path of each clock. The target fails when the slack lines are
missing from the log.

The constraints are plain SDC in ``syn/tmw_noc.sdc``, and the same file
serves the router, the tile and the top. Times are in picoseconds.

==================  ===========  ===========================================
Clock               Period (ps)  Source
==================  ===========  ===========================================
``clk``             2604         ``clk_i``, 384 MHz fabric clock
``ep_clk``          1876         ``ep_clk_i`` of a tile, 533 MHz
``ep_clk_<t>``      1876         ``ep_clk_i[t]`` of the top, 533 MHz
==================  ===========  ===========================================

The fabric clock and every endpoint clock are asynchronous to each other.
The clock uncertainty, the bounds of the paths between clocks and the reset
exceptions are given in the Physical design note (sections Clock uncertainty
and Timing exceptions). Every data port gets an input or output delay with
separate minimum and maximum values, as a share of the period of its clock.

=====================  =====
Delay                  Share
=====================  =====
input, maximum         0.40
input, minimum         0.05
output, maximum        0.40
output, minimum        -0.05
=====================  =====

The endpoint reset ``ep_rst_ni`` and the AXI ports, whose names follow
``(ini|tgt)(64|128|256)_(req|rsp)_[io]``, belong to the endpoint domain, and
all others to the fabric clock. The tile has one endpoint clock. In the top,
``ep_rst_ni[t]`` takes the clock of tile ``t``, and a bit of an AXI port array
takes the clock of the tile of its entry (bit index divided by the entry
width), from a table of the default configuration's tiles in the SDC.
Inputs whose driver is known take a smaller maximum share (Physical design
note, Port budgets). The reset ports are timed as inputs, except where a
port feeds only its own reset synchronizer.

The synthesis report fails when synthesis warns that it could not apply a
line of the SDC.

Gate-level runs
---------------

``make gate`` synthesizes the blocks of ``GATE_BLOCKS`` as ``make synth``
does (``make gate-netlists``) and then runs ``dv/gate/tests.txt`` on their
netlists in the simulator (``make gate-run``). The two halves can also run
apart. The blocks, the stand-ins that put the netlists in place of the RTL
and the checks are described in the Physical design note (Gate-level
simulation).

Every block has a target of its own, ``gate-netlist-<block>``, so ``make -j
N`` synthesizes N blocks at once, each with ``SYNTH_THREADS`` threads. The
mesh and the tile come first in the list because they take longest. On the
shared machine we keep the run to eight cores::

  make -j4 gate SYNTH_THREADS=2 JOBS=2

Each block writes the output of its synthesis to
``build/gate/<block>/netlist.log`` and prints one line with its run time and
the worst slack of each clock from its timing report. Its old netlist is
removed before synthesis starts, so a failed synthesis leaves none behind,
and ``gate-run`` stops when a netlist is missing. A negative slack does not
stop the target, because the netlists are simulated without delays. The
tests then run ``JOBS`` at a time and pass by the rules of ``make test``.
Every simulator image holds all the netlists, up to 3 GB each, and a new run
builds it again, so ``gate-run`` keeps only the logs in
``build/gate/test/`` when the tests are done. ``make gate`` closes each half
with its wall time.

In two runs of that command on the RTL of commit ``97f7bb9`` the 18
netlists took 122 s and 461 s and the 18 tests 139 s and 143 s. The second
run met a load of about 13 on the shared machine, where the mesh alone took
460 s.

Mutants
-------

The mutants are deliberate test bugs, each applied to a copy of the RTL and
never to the design itself. ``scripts/mutants/draw.py`` draws them once, and
later draws only add rows. It draws lines of ``rtl/*.sv`` with ``shuf``
from a fixed random stream that it makes from a seed. It leaves out
packages, the RAM, synchronizer, reset synchronizer and clock gate wrappers,
declarations, loop headers, assertion code, reset tests and the reset branch
below them. Half of the lines come from control logic, which we define as a
line inside an ``always_ff`` or ``always_comb`` block that holds an ``if``
or ``case``, or a name containing ``state``, ``valid``, ``ready`` or
``grant``. Each line gets the first operator of the fixed list in
``scripts/mutants/operators.txt`` that applies to it, counted from a place
set by the row number, so the operators spread over the table. The rows go
into ``dv/mutants/table.rst`` with the catching test left blank.

``make mutants`` copies ``rtl/`` and ``dv/`` into ``build/mutants/<id>/``,
applies the mutant there, and runs its catching test on the simulator. The
test must first pass on the unchanged RTL. A mutant is killed when the test
fails by a check, an assertion or its cycle watchdog, which the log shows as
error text. A build error, a crash without error text or a wall-clock time
out is no kill. A catching test cell that begins with ``waived`` holds the
reason for a waiver, and the target fails while any other row is not
killed.

Formal proofs
-------------

``make formal`` runs every ``dv/formal/<unit>/<proof>.sby`` with SymbiYosys,
``FORMAL_JOBS`` (3) at a time, each into ``build/formal/<proof>/``. A proof
passes when it ends in PASS within ``FORMAL_TIMEOUT`` seconds (3600). A first
line ``# xfail: <tag>`` marks a known failure, which must still end in FAIL.
The proofs, their sizes, depths and results are in the note Formal proofs.

Continuous integration
----------------------

``.ci/run`` installs from Debian the programs it uses when they are missing
(``python3``, ``make``, ``g++`` and ``perl`` for Verilator's models,
``gawk``, ``grep``, ``sed`` and the core utilities), checks that the
simulator, synthesis, Verilator, slang, SymbiYosys and Yosys are on the
path, and then runs ``make ci``. It needs no home folder and no input.

``make ci`` runs ``lint`` and ``elab`` side by side, then three stages at
once: ``test`` followed by the CI mutants on the simulator, ``coverage``
(``make coverage-ci``) and ``formal``. Each stage writes
``build/ci/<stage>.log`` and an exit status file beside it, and the run
closes with one line per stage and the test runner's count. A stage that
fails, or that leaves no status, fails the run. ``CI_TEST_JOBS`` (5),
``CI_COVERAGE_JOBS`` (3) and ``CI_FORMAL_JOBS`` (3) set the parallel jobs
of the stages, each capped at ``JOBS``, so ``make ci JOBS=2`` runs every
stage with at most two jobs. A whole-fabric simulation stays near 2 GB with
one simulator thread, so five tests fit beside three proofs and the
coverage builds.

The full coverage run is not a CI stage. Its whole-fabric image took 3,261 s
to build on Verilator on a loaded machine and its tests run at about 20
fabric cycles per CPU second (Coverage note, The whole-fabric image), so it
runs on its own with ``make coverage``. The CI stage (``make coverage-ci``)
covers every test outside the whole fabric and lists the units that only the
whole fabric holds, its own misses and the whole-fabric cover points as
expected misses.

A run of ``.ci/run`` from a fresh clone with an empty home folder, with
``JOBS=4`` on a machine busy with other work, took about 39 minutes: ``lint``
279 s and ``elab`` 56 s side by side, then ``test`` 976 s and the mutants 94
s beside ``formal`` 1,973 s. The asynchronous FIFO and reorder proofs take
most of the formal stage.
