Coverage
========

``make coverage`` measures line and branch coverage of the RTL and the cover
points of the test plan with Verilator. Every image of the test list except
the 4x4 mesh of routers is built for coverage, its tests run as in ``make
test``, and the data of all tests is merged. The requirement holds for each
design unit, which is a file of ``rtl/`` and its one module: 90% of its
lines and 90% of its branches, with its points merged over all instances and
all tests, and every cover point of the test plan hit. The target fails on
any miss that is not listed as expected.

What is measured
----------------

Verilator counts a line point for every block of statements and a branch
point for every arm of an ``if``, ``case`` or ``?:``. The coverage build
keeps the modules apart (``-fno-inline``) and gives every instance its own
counters (``--coverage-per-instance``). ``dv/cover/check.py`` reads the
merged data of the run and counts each source point of a unit once, as
covered when any instance in any test covered it. This is the figure that
is checked. Beside it, the table in ``build/coverage/units.txt`` gives the
figure per instance, in which every instance of the unit in every
testbench counts its own points, and ``build/coverage/uncovered.txt``
lists each source point that no instance covered.

A file of ``rtl/`` with no point in the data is a miss as well, so that a
unit which no test instantiates cannot drop out of the measure unseen.
Eleven files have no point and are listed as expected misses with their
reasons: the seven packages, in whose functions Verilator places no point,
``tmw_noc``, ``tmw_mesh`` and ``tmw_rst_sync``, which hold only instances
and continuous assignments, and the clock gate wrapper ``tmw_clk_gate``,
which synthesis inserts and no RTL unit instantiates.

The tests of the 4x4 mesh of routers (``dv/mesh/tb_mesh.f``) are left out,
because that image takes 15 to 27 minutes to build without coverage, and
every router of the mesh also runs in the whole-fabric tests. The early
flag test of the input unit (``tb_route_early``, 64 input units, one for
each port of each tile) is left out too. On Verilator it took 1,807 s to
build and 1,594 s to run on a machine loaded with other work. The input
unit is measured through the router and whole-fabric tests instead, and we
have not checked whether the early flag test reaches points they miss. Of
the whole-fabric tests, the run takes the selection ``COVERAGE_TOP_TESTS``,
which has one or more tests for every row of the test plan:
``top_smoke``, ``top_excl``, ``top_kill_router``, ``top_reset_first``,
``top_restore``, ``top_fault_link_mid``, ``top_lifetime``,
``top_crit_corrupt``, ``top_fault_double_00``, ``top_fault_single_00``,
``top_resp_skip``, ``top_copy_window``, ``top_copy_behind`` and
``top_row_faults``.

Exclusions
----------

Exclusions are kept in ``dv/cover/exclusions.vlt`` and made by Verilator's
``coverage_off`` on a line range, each with its reason in a comment above
it. Every rule also carries a comment ``// match: <text>`` with text that
the first line of its range must hold. ``check.py`` stops when a rule no
longer matches, because a range that an edit of the RTL moved would
silently exclude other code. ``check.py`` applies the ranges to the data
again, so data written before a rule was added is measured as a new build
would measure it.

=========================  =========  ==============================================
File                       Lines      Reason
=========================  =========  ==============================================
``rtl/tmw_crc32.sv``       19-36      ``serial_step``, ``step_matrix``, constant
``rtl/tmw_ram_1r1w.sv``    28-70      macro size and area, constant
``rtl/tmw_regs.sv``        51-63      ``ni_reset``, constant
``rtl/tmw_route_unit.sv``  47-53      ``prefer_up``, constant
``rtl/tmw_mesh.sv``        37-42      ``sized_cfg``, constant
``rtl/tmw_ini_split.sv``   90-97      ``windows_overlap``, constant
``rtl/tmw_regs.sv``        153, 321   default arms of the two-bit NI register index
``rtl/tmw_id_queue.sv``    139        ``HeadByLane`` is set in no direct-mapped queue
``rtl/tmw_route_unit.sv``  217        assertion guard on unknown inputs
=========================  =========  ==============================================

The constant functions run during elaboration to set a localparam and never
in simulation. Verilator simulates two states, so the guard of the route
unit's assertions is never false.

Expected misses
---------------

A miss that is a known issue is listed in ``dv/cover/expected_misses.txt``
with its reason, and ``check.py`` reports it as an expected miss instead of
failing. This mirrors the xfail marker of the test list (see Build and test
flow, Coverage, for the format and the rules). An entry names the make
target whose run it applies to, so ``make coverage`` and ``make
coverage-ci`` keep their own entries. A line or branch entry names the unit
and carries its last measured figure, and a run fails when the figure falls
below it. A listed item that is met fails the run too, so the list can only
shrink.

Results
-------

The run below was made at commit d1c070c with the build and run commands
of ``make coverage`` and random start values (``+verilator+rand+reset+2``).
The whole-fabric image was built first, beside the small unit images, and
the tests then ran in several runners of ``dv/run_tests.py`` at once into
one folder, two or three whole-fabric tests and one or two unit tests at a
time, and the data was merged and checked by ``make coverage-check``. The
check applied the exclusions of commit 03d3672, which moved the two decode
defaults of ``tmw_regs`` by one line after the NI allowance field was added;
no point of the old lines had been left out of the data. The run was
stopped at the deadline of this release, 106 minutes after the builds
began, so not every whole-fabric test of the selection ran (see below).

Tests
~~~~~

All 178 unit, router and formal tests ran. 167 passed, and the 11 tests of
the register block (``regs_*``) failed on every simulator, because the
reference of the register testbench does not yet hold the answer allowance
field of the NI control register and so expects a different reset value. A
failed test writes no coverage data, so the register block and the error
manager were measured from the whole fabric alone.

The whole-fabric tests, each with seed 1:

========================  =======  ==============  ============  ==========
Test                      Result   Fabric cycles   CPU (s)       Wall (s)
========================  =======  ==============  ============  ==========
``top_smoke``             pass     843             156           173
``top_excl``              pass     1,769           328           847
``top_kill_router``       pass     940             159           330
``top_reset_first``       pass     2,400           465           1,160
``top_restore``           pass     2,111           389           877
``top_fault_link_mid``    pass     666             131           360
``top_lifetime``          pass     2,098           387           919
``top_fault_single_00``   pass     1,892           351           783
``top_resp_skip``         pass     1,523           287           551
``top_copy_window``       pass     897             170           440
``top_copy_behind``       pass     1,603           301           799
``top_row_faults``        pass     1,001           185           477
``top_fault_frozen``      pass     872             155           343
========================  =======  ==============  ============  ==========

``top_fault_frozen`` is not in the selection. It ran because
``top_fault_link_mid`` passed without hitting ``cp_link_killed_mid_packet``,
and it did not hit the point either. Two tests of the selection,
``top_crit_corrupt`` and ``top_fault_double_00``, were still running when
the run was stopped, and their points are missing from the figures.

Figures
~~~~~~~

=====================================  ========================  ========================
Figure                                 Lines                     Branches
=====================================  ========================  ========================
whole fabric and units, merged         98.8% (844/854)           98.8% (1,391/1,408)
whole fabric and units, per instance   80.0% (43,414/54,270)     79.1% (78,257/98,872)
units only (``coverage-ci``), merged   99.7% (750/752)           99.3% (1,339/1,348)
units only, per instance               82.7% (8,130/9,827)       78.9% (13,246/16,794)
=====================================  ========================  ========================

Per unit, with each source point counted once:

============================  ====================  ====================  ======================  ======================
Unit                          Lines, merged         Branches, merged      Lines, per instance     Branches, per instance
============================  ====================  ====================  ======================  ======================
``tmw_arbiter.sv``            100.0% (23/23)        100.0% (16/16)        97.1% (5804/5980)       83.7% (3480/4160)
``tmw_axi_burst_split.sv``    100.0% (11/11)        100.0% (30/30)        93.2% (246/264)         75.6% (544/720)
``tmw_axi_cdc.sv``            100.0% (22/22)        100.0% (66/66)        99.3% (404/407)         96.6% (1182/1224)
``tmw_axi_downsize.sv``       100.0% (25/25)        100.0% (64/64)        93.8% (259/276)         84.7% (640/756)
``tmw_axi_upsize.sv``         100.0% (16/16)        100.0% (48/48)        94.3% (166/176)         83.3% (440/528)
``tmw_cdc_fifo.sv``           100.0% (18/18)        100.0% (24/24)        99.6% (2754/2766)       99.3% (4458/4488)
``tmw_cdc_side_down.sv``      100.0% (4/4)          100.0% (2/2)          99.3% (294/296)         100.0% (148/148)
``tmw_crc32.sv``              100.0% (2/2)          none                  100.0% (1204/1204)      none
``tmw_crossbar.sv``           100.0% (3/3)          100.0% (2/2)          100.0% (72/72)          100.0% (48/48)
``tmw_err_mgr.sv``            96.1% (49/51)         77.5% (31/40)         96.1% (49/51)           77.5% (31/40)
``tmw_fault_mgr.sv``          100.0% (19/19)        100.0% (18/18)        86.4% (673/779)         75.1% (554/738)
``tmw_id_queue.sv``           100.0% (20/20)        100.0% (42/42)        94.2% (921/978)         89.5% (1729/1932)
``tmw_ini_dest.sv``           100.0% (30/30)        100.0% (32/32)        90.0% (486/540)         90.3% (520/576)
``tmw_ini_inject.sv``         100.0% (65/65)        98.2% (110/112)       91.7% (1073/1170)       87.2% (1758/2016)
``tmw_ini_ni.sv``             100.0% (11/11)        100.0% (16/16)        99.5% (197/198)         93.8% (270/288)
``tmw_ini_slots.sv``          100.0% (73/73)        100.0% (116/116)      88.4% (1161/1314)       81.5% (1702/2088)
``tmw_ini_split.sv``          100.0% (20/20)        100.0% (44/44)        97.2% (350/360)         97.9% (775/792)
``tmw_ini_wdata.sv``          100.0% (9/9)          100.0% (24/24)        99.4% (161/162)         94.4% (408/432)
``tmw_input_unit.sv``         100.0% (59/59)        98.6% (73/74)         90.0% (6091/6768)       85.2% (7034/8256)
``tmw_output_unit.sv``        100.0% (28/28)        100.0% (36/36)        92.8% (2642/2847)       78.5% (2485/3166)
``tmw_qos_reg.sv``            100.0% (4/4)          100.0% (16/16)        97.4% (74/76)           98.7% (300/304)
``tmw_ram_1r1w.sv``           100.0% (9/9)          100.0% (12/12)        96.0% (976/1017)        91.1% (1502/1648)
``tmw_regs.sv``               84.3% (43/51)         95.0% (19/20)         84.3% (43/51)           95.0% (19/20)
``tmw_reorder.sv``            100.0% (10/10)        94.7% (36/38)         98.9% (188/190)         91.4% (660/722)
``tmw_reorder_release.sv``    100.0% (30/30)        100.0% (92/92)        99.0% (594/600)         95.3% (1754/1840)
``tmw_reorder_stage.sv``      100.0% (14/14)        97.4% (37/38)         97.7% (520/532)         91.2% (1317/1444)
``tmw_route_unit.sv``         100.0% (16/16)        100.0% (50/50)        39.9% (5764/14464)      66.4% (29992/45200)
``tmw_router.sv``             100.0% (11/11)        100.0% (4/4)          100.0% (264/264)        100.0% (96/96)
``tmw_secded_dec.sv``         100.0% (5/5)          100.0% (4/4)          100.0% (2150/2150)      82.5% (1419/1720)
``tmw_secded_enc.sv``         100.0% (3/3)          100.0% (2/2)          100.0% (1299/1299)      100.0% (866/866)
``tmw_skid_buffer.sv``        100.0% (3/3)          100.0% (10/10)        100.0% (156/156)        91.7% (477/520)
``tmw_sw_alloc.sv``           100.0% (23/23)        100.0% (18/18)        100.0% (598/598)        93.2% (436/468)
``tmw_sync.sv``               100.0% (1/1)          100.0% (2/2)          100.0% (2786/2786)      100.0% (5572/5572)
``tmw_sync_fifo.sv``          100.0% (7/7)          100.0% (10/10)        90.4% (272/301)         95.8% (412/430)
``tmw_tgt_filter.sv``         100.0% (50/50)        100.0% (72/72)        67.7% (711/1050)        93.7% (1416/1512)
``tmw_tgt_input.sv``          100.0% (26/26)        96.4% (27/28)         89.9% (444/494)         87.4% (465/532)
``tmw_tgt_issue.sv``          100.0% (24/24)        100.0% (56/56)        95.6% (436/456)         95.8% (1019/1064)
``tmw_tgt_ni.sv``             100.0% (6/6)          100.0% (10/10)        82.5% (94/114)          73.2% (139/190)
``tmw_tgt_resp.sv``           100.0% (13/13)        100.0% (56/56)        90.7% (224/247)         93.4% (994/1064)
``tmw_tgt_table.sv``          100.0% (23/23)        100.0% (52/52)        99.5% (435/437)         93.8% (927/988)
``tmw_tile.sv``               100.0% (4/4)          100.0% (4/4)          98.5% (67/68)           97.1% (66/68)
``tmw_vc_alloc.sv``           100.0% (12/12)        100.0% (8/8)          100.0% (312/312)        97.6% (203/208)
all units                     98.8% (844/854)       98.8% (1391/1408)     80.0% (43414/54270)     79.1% (78257/98872)
============================  ====================  ====================  ======================  ======================

The figures per instance stay under 90% for many units, most of all
``tmw_route_unit`` (39% of lines), because the sixteen routers and their
eighty input ports each count their own points and a test reaches only
some of the route cases in every instance.

Two units are under the limit, and both because the register testbench
failed: ``tmw_regs`` with 84.3% of its lines (43/51) and ``tmw_err_mgr``
with 77.5% of its branches (31/40). Their misses are register accesses that
only the register tests make (the version and instance words, the vertical
link kills, the fault thresholds, the counter and enable writes of the
error manager). They are not listed as expected misses, because the run
fails on the register tests anyway, and in the merged data of the earlier
partial runs (commits 2b265d4 and b3bcf74), with the register tests
passing, every source point of both units was covered but the two decode
defaults that are now excluded. Every other unit with
points meets 90% of its lines and of its branches.

Cover points
~~~~~~~~~~~~

22 of the 23 cover points were hit:

============================  ==================================================
Cover point                   Tests that hit it
============================  ==================================================
``cp_config_bypass``          ``top_restore``, ``top_row_faults``
``cp_copy_behind_window``     ``top_copy_behind``
``cp_copy_expired``           ``top_lifetime``
``cp_copy_window_reused``     ``top_copy_window``
``cp_fault_in_row``           ``top_kill_router``, ``top_restore`` and others
``cp_fault_in_column``        ``top_kill_router`` and others
``cp_detour_to_edge_column``  ``top_kill_router``, ``top_restore`` and others
``cp_class_switch_xy``        ``top_kill_router`` and others
``cp_class_switch_yx``        ``top_kill_router``, ``top_excl`` and others
``cp_unreachable_head``       ``top_kill_router``, ``top_restore``
``cp_vc_full``                ``top_restore``, ``top_row_faults`` and others
``cp_resp_okay``              every whole-fabric test
``cp_resp_exokay``            ``top_excl``
``cp_resp_slverr``            ``top_kill_router``, ``top_reset_first`` and others
``cp_resp_decerr``            ``top_kill_router``, ``top_fault_link_mid``
``cp_unreachable_router``     ``top_kill_router``, ``top_restore``
``cp_unreachable_initiator``  ``top_kill_router``, ``top_restore``
``cp_second_copy_dropped``    ``top_kill_router``, ``top_restore`` and others
``cp_two_faults_one_row``     ``top_row_faults``
``cp_restore_under_traffic``  ``top_restore``, ``top_copy_window``, ``top_copy_behind``
``cp_fabric_reset_alone``     ``top_reset_first``
``cp_endpoint_reset_alone``   ``top_reset_first``
============================  ==================================================

``cp_link_killed_mid_packet`` was hit neither by ``top_fault_link_mid`` nor
by ``top_fault_frozen``, although both pass on Verilator. The point is a
two-cycle sequence, and a small testbench showed that Verilator 5.052
counts such a cover property, so the stimulus itself differs from the
simulator's. The cause was not found. The point is listed as an expected
miss of ``make coverage``.

Uncovered points
~~~~~~~~~~~~~~~~

Counted once per source point, 27 points are uncovered
(``build/coverage/uncovered.txt``): 20 in ``tmw_regs`` and ``tmw_err_mgr``
(see above) and these 7, each in a unit that meets the limit:

==================================  ==========================================
Point                               Arm not taken
==================================  ==========================================
``tmw_ini_inject`` 137 and 138      ``!ok[AlgXy]`` and ``!ok[AlgYx]`` in
                                    ``preferred_alg``
``tmw_input_unit`` 553              ``owed_any && grant_credit`` true
``tmw_reorder`` 233                 ``offer_q.flits == '0`` true
``tmw_reorder`` 236                 ``data_left_q != '0`` false
``tmw_reorder_stage`` 169           ``!overlong`` false, an overlong packet
``tmw_tgt_input`` 263               ``store`` false
==================================  ==========================================

These were not analysed further. None is excluded, because no tied-off
port or fixed parameter was shown to make it unreachable, and no new test
was written for them. The two tests of the selection that did not run
(``top_crit_corrupt``, ``top_fault_double_00``) may reach some of them.


The whole-fabric image
----------------------

Verilator writes one C++ class for every distinct set of parameters. The
units that take the ``Tile`` parameter (among them ``tmw_ini_inject``,
``tmw_tgt_filter``, ``tmw_tgt_resp`` and ``tmw_fault_mgr``) give sixteen
classes each, and ``tmw_input_unit``, which also takes its port, gives
eighty. We keep the modules apart (``-fno-inline``), which cut the C++ from
990 MB inlined, and put it into 24 output groups (``COVERAGE_GROUPS``), so
that a g++ job stays within about 2.3 GB. The model is compiled at ``-O0``, every
instance keeps its own counters, and only line and user coverage are on.

Build time
~~~~~~~~~~

The image of the run below was built at commit d1c070c on the shared
8-core machine at a load of 22 to 35, with the options of the Makefile
(``COVERAGE_CC_JOBS=3``), except that the verilation ran on one thread:

=====================================  ========================================
Step                                   Figure
=====================================  ========================================
verilation, one thread                 1,277 s wall, 796 s CPU, 3.19 GB
verilation, three threads (ea96a46)    1,123 s wall, 819 s CPU, 3.12 GB
C++ written                            405.8 MB in 1,481 files, 80 modules
compile, three jobs at ``-O0``         1,311 s wall, 957 s CPU, 2.3 GB a job
whole build                            2,591 s wall (43 minutes), 1,753 s CPU
=====================================  ========================================

Verilation is nearly serial. The three-thread figure comes from an
earlier build of nearly the same sources (the protocol test change of
d1c070c aside), which took as much CPU time as one thread, so the thread
count of the verilation does not matter. The compile is the larger
part of the CPU time, and on the loaded machine each of its three jobs got
about a quarter of a core.

Earlier measurements on the tile image (``tile_reset``) showed that
``--x-assign fast``, ``-fno-dfg``, ``-O3`` and inlined modules each change
the verilation time or the size of the C++ by less than a fifth. clang 14
at ``-O0`` needed half the memory of g++ 12 and about 10% less CPU time on
the tile C++, but CI does not install clang. These were not measured again
on the whole fabric.

Run time
~~~~~~~~

The coverage model runs the whole fabric at 5 to 6 fabric cycles per CPU
second: ``top_kill_router`` ran 940 cycles in 159 s of CPU time and
``top_restore`` 2,111 cycles in 389 s, each in about 200 MB. On the loaded
machine a test got about half a core, so the wall times of the table under
Results are about twice the CPU times.

A profile of ``top_restore`` on this image (``perf record`` for 60 s of the
run) puts 68% of the run time into the SECDED units, 35% in
``tmw_secded_dec`` and 33% in ``tmw_secded_enc``, whose 54 and 32 lines
become 17 MB of C++ that evaluates every bit of every flit and credit word
on every link at ``-O0``. The scheduler and the testbench take 10%, the
Verilator runtime 6%, and every other unit 1% or less.

We therefore compiled only the four output groups that hold the SECDED
classes at ``-O1`` (and without the precompiled header, which holds the
``-O0`` options), in a copy of the image, and ran ``top_kill_router`` on
it:

==================================  ============================  ===================
Image                               Compile of the four groups    ``top_kill_router``
==================================  ============================  ===================
Makefile options, ``-O0``           not timed apart               159 s CPU
SECDED groups at ``-O1``            227 s CPU (653 s wall)        118 s CPU
==================================  ============================  ===================

The test ran the same 940 cycles and passed on both. The run took 26% less
CPU time. At that rate the extra compile pays back within the first few
whole-fabric tests of a run. The Makefile does not use it yet: the groups that hold
a unit change with every verilation, so the build would have to find them
in the generated C++, and this was not built or checked as a make rule.


Options not tried
~~~~~~~~~~~~~~~~~

The following were not built on the whole fabric, because each build takes
about 45 minutes on the shared machine:

* Hierarchical verilation (``--hierarchical`` with ``hier_block`` on the
  router and the tile). No two tiles or routers have the same parameters,
  so every block would still be verilated once per tile, and the total work
  would not shrink. Its gain would lie in builds run side by side, which the
  three compile jobs of this machine do not allow.
* ``--threads``. The model has sixteen nearly equal tiles and could split
  well, but a threaded run takes more cores than a test job is given here.
* Merged counting without ``--coverage-per-instance``. It would lose the
  figures per instance, which the run prints beside the merged ones.
* Less testbench work per cycle. The profile above puts under a tenth of the
  run time into the testbench and the scheduler, so it is not the lever.

Failures on Verilator only
--------------------------

The simulator and the coverage build read the same testbench files, and
some constructs that the simulator takes stop Verilator 5.052. The
whole-fabric image did not build at commit 7b0b6ae for three of them, which
are now written in forms that both accept:

* A comment line of ``tb_top_lib.svh`` began with the word Verilator, which
  Verilator reads as a directive (``BADVLTPRAGMA``).
* A stress test took ``size()`` of a fixed-size array. It now uses
  ``$size``.
* A protocol test called ``push_front`` on an element of the scoreboard's
  associative array of queues through the scoreboard handle. Verilator
  gives such an element read-only, and g++ stopped on the generated C++.
  The test now changes the queue in a copy and writes it back. A small
  testbench reproduced the error and passed with the new form.

Earlier fixes of the same kind stay in place: the credit hold forces its
credit word from a procedural block, ``wait_ep`` waits on the whole clock
vector and picks the rising edge of its tile, the reset checks of the master
and slave models start at the second clock edge of the first reset, and the
whole-fabric testbench keeps the assertions off until every clock has had
an edge in reset. Verilator resets a register on the edge of its
asynchronous reset and not on its level, so a register behind a reset
synchronizer whose output starts low keeps its random start value up to the
first clock edge.

Other tests still wait on an endpoint clock picked by a variable index
(``ep_reset_pulse``, ``square_master``), which Verilator got wrong where
several such waits ran at once. None of them runs more than one such wait
at a time in the coverage selection.

A test that stops on an error writes no coverage data, because Verilator
writes the counters at ``$finish``. The points that such a test reached are
missing from the run.

The CI stage
------------

The whole fabric cannot be part of a CI stage of about half an hour, since
its image alone takes about 45 minutes to build. ``make coverage-ci``
therefore runs every test of the list except the 4x4 mesh and the whole
fabric, in 32 images. It builds three images at a time with one compile
job each (``COVERAGE_CI_BUILD_JOBS``) and runs ``COVERAGE_CI_JOBS`` tests
at once. It checks the same limit for every unit that its testbenches
hold, and it lists the units that only the whole fabric holds, the units
under the limit without the whole fabric and all 23 cover points as
expected misses of ``coverage-ci``.

In a run of ``.ci/run`` from a fresh clone at commit ``bc1b8e8``, before the
measure per unit, the stage took 1,429 s, and 178 of 178 tests passed. At
commit d1c070c it was not run on its own. Its images and tests are the unit
part of the run above, whose figures are given there (``units only``), and
``make coverage-check`` on that part gave the expected misses of
``coverage-ci``. The stage fails at that commit on the 11 register tests,
and so on ``tmw_regs`` and ``tmw_err_mgr``, which have no data without
them.

