Coverage
========

``make coverage`` measures line and branch coverage of the RTL and the cover
points of the test plan with Verilator. Every image of the test list is built
for coverage, every test runs as in ``make test``, and the data of all tests
is merged. Points outside ``rtl/`` are left out of the line and branch
figures. The requirement is 90% of the lines and of the branches of the
whole design, counted per instance as Verilator counts them, with every
exclusion given a reason, and the target fails below it.

What is measured
----------------

Verilator counts a line point for every block of statements and a branch
point for every arm of an ``if``, ``case`` or ``?:``. The coverage build
keeps the modules apart (``-fno-inline``) and gives every instance its own
counters (``--coverage-per-instance``), so the summary in
``build/coverage/summary.txt`` counts a point once for every instance in
every testbench. A unit that a unit testbench and the whole fabric both hold
is counted in each. ``build/coverage/units.txt`` gives a second view, in
which each source point of a file counts once and is covered when any
instance in any test covered it. The requirement is checked on the summary.

The tests of the 4x4 mesh of routers (``dv/mesh/tb_mesh.f``) are left out,
because that image takes 15 to 27 minutes to build without coverage, and
every router of the mesh also runs in the whole-fabric tests. Every other
test of the list runs, the whole-fabric tests (``top_*``) included.

Exclusions
----------

Exclusions are kept in ``dv/cover/exclusions.vlt`` and made by Verilator's
``coverage_off`` on a line range, each with its reason in a comment above
it. They cover constant functions only, which run during elaboration to set
a localparam and never in simulation:

=========================  ======  ===========================================
File                       Lines   Function
=========================  ======  ===========================================
``rtl/tmw_crc32.sv``       19-36   ``serial_step``, ``step_matrix``
``rtl/tmw_ram_1r1w.sv``    28-70   the size and area of each macro kind
``rtl/tmw_regs.sv``        51-62   ``ni_reset``
``rtl/tmw_route_unit.sv``  47-53   ``prefer_up``
``rtl/tmw_mesh.sv``        37-42   ``sized_cfg``
=========================  ======  ===========================================

A change of these files must keep the ranges on the functions. Default arms
and saturations that no test reaches are left as misses and listed under
Gaps, because some of them can be reached through the ports.

Expected misses
---------------

A miss that is a known issue is listed in ``dv/cover/expected_misses.txt``
with its reason, and ``check.py`` reports it as an expected miss instead of
failing. This mirrors the xfail marker of the test list (see Build and test
flow, Coverage, for the format and the rules). An entry names the make
target whose run it applies to, so ``make coverage`` and ``make
coverage-ci`` keep their own entries. A line or branch entry carries the
last measured figure, and a run fails when its figure falls below it. A
listed item that is met fails the run too, so the list can only shrink.

The whole-fabric build
----------------------

The simulator and the coverage build read the same testbench files. Two
constructs of the top-level testbench were written in forms that Verilator
5.052 accepts:

* The credit hold forces a changed credit word from a procedural block,
  from the falling edge to just past the next rising edge, and reads the
  link array only at clock edges. An earlier form computed the forced check
  bits in a continuous assignment that read the forced link array, and
  Verilator stopped on it ("Cannot detect changes on expression of complex
  type VlForceVec"). The present form builds into the whole-fabric image,
  but no test that holds credits has run on Verilator. A small testbench with the same force, release and
  reads on an array of nets gave the same values on Verilator as on Icarus.
* The token bucket case waits with ``wait_ep`` instead of an event control
  on ``ep_clk[src]`` inside a fork. Verilator evaluated that event at every
  step, also before the task ran, and stopped at time 0 on a null pointer.

``top_smoke``, ``top_qos``, ``top_lifetime`` and
``top_protocol_repeat_overtakes`` pass on the simulator with both changes.

Verilator writes one C++ class for every distinct set of parameters. The
units that take the ``Tile`` parameter (among them ``tmw_ini_inject``,
``tmw_tgt_filter``, ``tmw_tgt_resp`` and ``tmw_fault_mgr``) give sixteen
classes each, and ``tmw_input_unit``, which also takes its port, gives
eighty. These classes hold 125 MB of the C++. Other units have one class,
but some of them are large on their own, such as ``tmw_ini_slots`` (40 MB)
and ``tmw_route_unit`` (23 MB). Hierarchical verilation does not help,
since no two tiles or routers are alike, and a smaller mesh is not possible
at the top, because the register block and the port arrays of ``tmw_noc``
are sized by the mesh of ``tmw_pkg``.

We keep the modules apart (``-fno-inline``), which cut the C++ from 990 MB
inlined, and put it into 24 output groups (``COVERAGE_GROUPS``). With three
groups each g++ grew past 2 GB, and with 24 one compile job stays near
1.2 GB. The model is compiled at ``-O0``. Every instance keeps its own
counters (``--coverage-per-instance``), and only line and user coverage are
on.

Measurements
~~~~~~~~~~~~

All times below were taken on the shared 8-core machine at a load of 18 to
30, so wall times are long and vary. CPU times are the better guide.

Verilation of the whole fabric with the options of the Makefile:

=====================================  =====================================
Item                                   Figure
=====================================  =====================================
wall time                              564 s and 768 s (two runs)
CPU time on three threads              462 s and 543 s
peak memory                            2.86 GB
C++ written                            368 MB in 1454 files, 80 modules
fast (evaluation) code                 245 MB
slow (constructors, coverage points)   134 MB
=====================================  =====================================

The largest module classes, counting every parameter set:

==========================  =======  =========
Module                      Classes  C++ (MB)
==========================  =======  =========
``tmw_ini_inject``          16       54.2
``tmw_input_unit``          80       41.2
``tmw_ini_slots``           1        39.6
``tb_top`` and its root     1        38.6
``tmw_route_unit``          1        22.9
``tmw_sw_alloc``            1        15.7
``tmw_secded_dec``          4        13.1
``tmw_vc_alloc``            1        12.2
``tmw_tgt_table``           1        10.2
``tmw_arbiter``             2        10.0
==========================  =======  =========

Verilator options, compared on the tile image (``tile_reset``, one thread),
which holds one of each tile unit:

=============================  ================  =========
Verilation                     CPU time (s)      C++ (MB)
=============================  ================  =========
Makefile options               26.2              15
``--x-assign fast``            30.0              15
``-fno-dfg``                   26.3              14
``-O3``                        27.6              18
modules inlined                29.0              17
=============================  ================  =========

None of them changes the verilation time or the size of the C++ by more than
a fifth, so we kept the Makefile options. Compiling the same tile C++ with
one job:

=============================================  ============  ===========
Compile                                        CPU time (s)  Peak memory
=============================================  ============  ===========
g++ 12, ``-O0``                                71.6          546 MB
g++ 12, ``-O1`` for the fast code              101.1         522 MB
clang 14, ``-O0``                              63.5          253 MB
=============================================  ============  ===========

The router image (``router_random_s1``), built and run with each option set:

=============================  ================  ==================
Router image                   Build, wall (s)   Run, CPU time (s)
=============================  ================  ==================
coverage, ``-O0``              252               19.8
coverage, fast code ``-O1``    524               9.3
coverage, fast code ``-O2``    862               8.9
no coverage, ``-O0``           130               15.6
=============================  ================  ==================

Each run stopped at the same assertion at 20.5 us (see Results), so the runs
did the same work. ``-O1`` halves the run time but doubles the build, and
``-O2`` gains nothing over ``-O1``. The coverage counters themselves cost
about a quarter of the run time at ``-O0``. For the whole fabric, whose
compile is the larger part of a run of ten tests, we kept ``-O0``.

In the ``make coverage`` run at commit 2b265d4 the whole-fabric image took
2,254 s: 768 s of verilation (543 s of CPU time) and 1,486 s of compile with
three jobs, at a load of about 22. Earlier builds with the same options
took 32 and 33 minutes at a load of 39, so the build is no shorter than
before, and it still does not fit in CI.

The model runs ``top_smoke`` (846 fabric cycles) in 186 s of CPU time, which
is 4.6 fabric cycles a CPU second, in 200 MB.

None of the Verilator options we tried cuts the build by much. The two
levers that remain lie outside the coverage target:

* Taking the tile number into the tile and router units as a constant input
  instead of the ``Tile`` parameter would let the sixteen tiles share one
  class of each unit and save about 115 MB, a third of the C++. This is an
  RTL change and was not tried.
* clang needs half the memory of g++ and about 10% less CPU time at
  ``-O0``, so four or five compile jobs would fit where three do now. CI
  does not install clang today.

Results
-------

We made one ``make coverage`` run with ``JOBS=2`` at commit 2b265d4. It
built the whole-fabric image first, in 2,254 s, and every one of the ten
whole-fabric tests then stopped at 1 ns on a check of the testbench (see
Failures on Verilator only). We stopped the run while it built the unit
images and took the unit figures from ``make coverage-ci`` at commit
b3bcf74, which builds and runs exactly the same unit tests. The
whole-fabric tests were run again on the image of the ``make coverage`` run,
by hand and two or three at a time, with every register starting at one
(``+verilator+rand+reset+1``) instead of at random values. Their data were
merged with the unit data and filtered through the exclusions as the
recipe does.

===============================================  ===================  ====================
Figure                                           Lines                Branches
===============================================  ===================  ====================
unit tests (``make coverage-ci``), per instance  82.6% (11764/14234)  76.8% (17401/22646)
unit tests, each source point once               99.2% (840/847)      99.1% (1394/1406)
units and whole fabric, per instance             79.5% (43395/54575)  78.7% (79637/101228)
units and whole fabric, each source point once   99.3% (841/847)      99.3% (1396/1406)
===============================================  ===================  ====================

Per instance, both figures stay below the requirement of 90%, because most
points lie in the sixteen tiles and routers of the whole fabric and ten
tests do not reach enough of them in every instance. Counted once per
source point, nearly every line and branch is covered.

The whole-fabric tests on the image of the ``make coverage`` run, two or
three at a time on the loaded machine:

=======================  =======  ==========
Test                     Result   Wall (s)
=======================  =======  ==========
``top_smoke``            pass     325
``top_excl``             pass     1,000
``top_kill_router``      pass     407
``top_reset_first``      pass     1,351
``top_restore``          fail     722
``top_fault_link_mid``   pass     487
``top_lifetime``         pass     1,238
``top_crit_corrupt``     pass     617
``top_fault_double_00``  pass     698
``top_fault_single_00``  pass     1,325
=======================  =======  ==========

The data of the passing tests hit 18 of the 23 cover points. These 5 are not
hit: ``cp_config_bypass``, ``cp_copy_behind_window``,
``cp_copy_window_reused``, ``cp_link_killed_mid_packet`` and
``cp_restore_under_traffic``. Note that ``top_lifetime`` and
``top_fault_link_mid`` passed without hitting ``cp_copy_behind_window`` and
``cp_link_killed_mid_packet``, the points they are aimed at. The random
masters ran only a small part of their traffic on Verilator (see Failures on
Verilator only), which may explain it.

Failures on Verilator only
~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests passed on the simulator and failed on Verilator.

* Every whole-fabric test with random start values stopped at the first edge
  of an endpoint clock (1 ns) with "response valid while the endpoint is in
  reset" from ``tb_axi_master``. Verilator resets a register on the edge of
  its asynchronous reset, not on its level. A reset synchronizer whose
  output starts at zero sees no falling edge, so the registers behind it
  keep their random values until the first clock edge, at which the master
  sampled a random response valid. With every register starting at one the
  reset edge is seen everywhere and the tests get past this point.
* Every test of the router testbenches that runs to the first age pulse
  (``router_random_*``, ``router_perf``, ``router_local_credits``,
  ``router_age`` and the same in ``tb_router_corner``) stopped on
  ``a_age_moves_on_pulse`` of ``tmw_input_unit``. A trace of
  ``router_random_s1`` shows that the slot ages by one while it is free and
  is cleared on the edge at which it is written, as the RTL intends.
  Verilator then takes ``held``, a continuous assignment of the flops, with
  its value after that edge, but takes the age for ``$stable`` with its
  value before it, and so reports a change that did not happen in the
  sampled values.
* ``top_restore`` failed with "restore: no packet crossed the restored link"
  when started with every register at one.
* ``tb_route_sweep`` stopped at time 0 with "map 1 (router (0,0)) is drawn
  twice". The map is declared with its initializer inside the loop of the
  testbench's initial block, where it is a static variable, so Verilator
  initializes it once and every pass of the loop sees map 0. With the
  declaration and the assignment split (in a copy of the testbench), the
  test passes on Verilator.

The assertion now works out ``held`` inside the property from ``count_q``
and ``read_ptr_q``, and the route sweep testbench assigns its map after the
declaration, so the router tests and ``tb_route_sweep`` pass on Verilator.

The reset checks of the master and slave models now start at the second
clock edge of the first reset, and a later reset is checked from its first
edge as before. On the image of that change, ``top_smoke`` and
``top_restore`` with random start values got past the master's check and
stopped at the first fabric clock edge on ``a_write_in_range`` of the
flit RAM of an input of router (1,0), for the same reason: the write enable
and address behind a reset synchronizer still held random values. The
whole-fabric testbench therefore turns every assertion off at time 0 and on
again after the second fabric edge of the first reset, by which every clock
has had an edge in reset.

With both changes the whole-fabric image was built again by ``make coverage
TESTS="top_smoke top_restore" JOBS=2 COVERAGE_CC_JOBS=2``, in 2,713 s on the
loaded machine, and both tests ran with random start values (seed 1):

=================  ======  ========  ===================================================
Test               Result  Wall (s)  End
=================  ======  ========  ===================================================
``top_smoke``      pass    221       846 fabric cycles in 187 s of CPU time, 205 MB
``top_restore``    fail    421       "restore: no packet crossed the restored link"
=================  ======  ========  ===================================================

``top_restore`` revived the link with the first restore (cycle 1,091), the
domain registers and the dead ports read as the model gives them, and then
no head crossed (1,1)-(2,1) in the 800 cycles the test waits. Run again
with every register at one and the error limit raised, it ran to its end
with 109 transactions in 2,078 cycles, all OKAY, where the simulator runs
1,328 in 2,092 cycles. The cause lies in the testbench. The random masters
are forked once per tile and wait on ``@(posedge ep_clk[tile])``, and a small
testbench with four such processes showed on Verilator that three of them
never woke again and the fourth woke on the edges of every clock, while the
simulator woke each on its own clock. ``wait_ep`` now waits on the whole
clock vector and picks the rising edge of its tile, which gave the
simulator's counts on Verilator in the small testbench, and the random
masters wait with it. This change passed ``top_smoke``, ``top_restore``,
``top_reset_first`` and ``top_copy_window`` on the simulator, but the
whole-fabric image was not built again with it, so ``top_restore`` has not
been shown to pass on Verilator. Other tests still wait on an endpoint clock
picked by a variable index (seven places in ``tb_tests_traffic.svh``,
``tb_tests_reset.svh``, ``tb_tests_review.svh`` and
``tb_tests_protocol.svh``), which Verilator may get wrong in the same way
where several such waits run at once.

The coverage data of this run hold ``top_smoke`` alone, so its figures
(76.7% of lines and 78.3% of branches per instance, 4 of the 23 cover
points) are not those of the coverage target, and the list of expected
misses was not changed.

The CI stage
------------

The whole fabric cannot be part of a CI stage of about half an hour. Its
image alone took 2,254 s to build, and its ten tests take 5 to 12 minutes
each on the coverage model. ``make coverage-ci`` therefore runs every test
of the list except the 4x4 mesh and the whole fabric: 172 tests in 32
images. It builds three images at a time with one compile job each
(``COVERAGE_CI_BUILD_JOBS``) and runs ``COVERAGE_CI_JOBS`` tests at once.

We measured it once end to end at commit b3bcf74, on the loaded machine,
with one test at a time (``COVERAGE_CI_JOBS=1``) to keep within the jobs we
had:

=========================================  ==========
Item                                       Figure
=========================================  ==========
wall time of ``make coverage-ci``          2,496 s
image builds, summed                       4,725 s
slowest image build (``tb_width``)         389 s
tests, summed                              2,316 s
slowest test (``ini_confirm_cap``)         210 s
tests passed                               160 of 172
=========================================  ==========

The builds end after about 27 minutes with three at a time, and with three
tests at once the tests keep pace with them. In ``make ci`` the stage runs
beside ``test`` with five jobs and ``formal`` with three. In a run of
``.ci/run`` from a fresh clone at commit ``bc1b8e8``, on the 8-core machine
with other work running, it took 1,429 s, and 178 of 178 tests passed, with
83.3% of lines (11909/14305) and 77.3% of branches (17233/22302) per
instance.

The stage checks the line and branch limit on the unit testbenches only.
Every cover point of the test plan sits in the whole fabric, so all 23 are
listed as expected misses of ``coverage-ci``, and the cover points are
checked only by ``make coverage``.

Gaps
----

The figures in this paragraph and the table below come from the earlier
partial runs and were not counted again. Most misses per instance lay in
the router units that the router and corner testbenches hold in many forms: ``tmw_input_unit`` (77 line and 136 branch
points), ``tmw_fault_mgr`` (45 and 73), ``tmw_output_unit`` (12 and 50) and
``tmw_route_unit`` (38 and 17). The gaps in logic that runs, counted per
source point:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - unit
     - not covered
   * - ``tmw_ini_slots``
     - the no-route event of a slot, which idles the copies the router
       refused and fails the slot when no copy is left
   * - ``tmw_regs``
     - the default arms of the NI register read and write decode
   * - ``tmw_tgt_resp``
     - the skip of a response

In the merged data above, with each source point counted once, lines are
missed in ``tmw_ini_split`` (3), ``tmw_regs`` (2) and ``tmw_tgt_resp`` (1),
and branches in ``tmw_id_queue`` (1), ``tmw_ini_slots`` (1),
``tmw_ini_split`` (2), ``tmw_input_unit`` (1), ``tmw_reorder`` (2),
``tmw_reorder_stage`` (1), ``tmw_route_unit`` (1) and ``tmw_tgt_input`` (1).
