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
``make ci``                  ``lint``, ``elab``, ``test`` and the CI mutants      yes
``make lint``                Verilator ``-Wall`` and slang on each shipped build  yes
``make elab``                elaboration check of each shipped build              yes
``make test``                the test list on the simulator                       yes
``make test SIM=verilator``  the same list on Verilator                           no
``make coverage``            the test list on Verilator with line coverage        no
``make synth TOP=<top>``     synthesis at the ASAP7 slow corner                   no
``make model``               the protocol models in ``dv/model``                  no
``make mutants``             the mutant table against its catching tests          yes
``make pnr``                 layout of the router, the 2x2 mesh and the tile      no
``make gate``                gate-level runs of the router and mesh netlists      no
``make formal``              the proofs of ``dv/formal`` with SymbiYosys          no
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

``make coverage`` builds every image with ``--coverage-line`` and runs the
list without the tests of the file lists in ``COVERAGE_SKIP`` (the whole
fabric and the 4x4 mesh, whose Verilator builds are too slow). Verilator
counts branches (both arms of every ``if`` and each ``case`` item) as part of
its line coverage. The data of all tests is merged, every point outside
``rtl/`` is dropped, and ``verilator_coverage`` reports the line and branch
figures into ``build/coverage/summary.txt`` with an annotated copy of the
sources in ``build/coverage/annotated``, and the figures of each RTL file into
``build/coverage/units.txt``. The note Coverage gives the measured figures.
Toggle coverage is off. An exclusion is made in the RTL with a Verilator
``coverage_off`` comment and a reason beside it.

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
Every data port gets an input or output delay with separate minimum and
maximum values, as a share of the period of its clock.

=====================  =====
Delay                  Share
=====================  =====
input, maximum         0.40
input, minimum         0.05
output, maximum        0.40
output, minimum        0.05
=====================  =====

The endpoint reset ``ep_rst_ni`` and the AXI ports, whose names follow
``(ini|tgt)(64|128|256)_(req|rsp)_[io]``, belong to the endpoint domain, and
all others to the fabric clock. The tile has one endpoint clock. In the top,
``ep_rst_ni[t]`` takes the clock of tile ``t``, and a bit of an AXI port array
takes the clock of the tile of its entry (bit index divided by the entry
width), from a table of the default configuration's tiles in the SDC. Paths
from the reset ports are false paths because every reset is released through
a reset synchronizer.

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
passes when it ends in PASS within ``FORMAL_TIMEOUT`` seconds (1800). A first
line ``# xfail: <tag>`` marks a known failure, which must still end in FAIL.
The proofs, their sizes, depths and results are in the note Formal proofs.

Continuous integration
----------------------

``.ci/run`` installs ``python3``, ``make`` and the core utilities from Debian
when they are missing, checks that the simulator, synthesis, Verilator and
slang are on the path, and then runs ``make ci``. It needs no home folder and
no input. A run of ``.ci/run`` from a fresh clone with an empty home folder, on an
8-core machine with little other load, took 11 min 39 s for 211 tests and 29
mutant rows, with three tests at a time.
