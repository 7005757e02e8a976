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
``top_resp_skip``, ``top_copy_window``, ``top_copy_behind``,
``top_row_faults``, ``top_reset_fabric`` and ``top_reset_ep_s2``. The
other 59 whole-fabric tests of the list are not run for coverage, so the
measure holds over the unit tests and this selection, not over every test
of the list.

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
``rtl/tmw_regs.sv``        181, 360   default arms of the two-bit NI register index
``rtl/tmw_tgt_input.sv``   263        ``store`` is always set with a head
``rtl/tmw_id_queue.sv``    140        ``HeadByLane`` is set in no direct-mapped queue
``rtl/tmw_route_unit.sv``  217        assertion guard on unknown inputs
=========================  =========  ==============================================

The constant functions run during elaboration to set a localparam and never
in simulation. In the target input, ``drop`` needs a flit that is not a
head, so ``store`` is always true inside the branch for an arriving head and
its false arm cannot be taken. Verilator simulates two states, so the guard
of the route unit's assertions is never false.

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

A test that fails on Verilator only stays in the run and is listed with the
kind ``test`` and its cause. The test runner then reports its failure as
expected, and a pass of a listed test fails the run. The two tests of the
confirmation cap build are listed so (see Failures on Verilator only). A
test that fails on the simulator as well carries its xfail marker in the
test list instead.

Results
-------

The run below was made at commit a0bffc4 with the build and run commands
of ``make coverage`` and random start values (``+verilator+rand+reset+2``),
in three parts on the same commit. ``make coverage JOBS=3
COVERAGE_CC_JOBS=3`` built the whole-fabric image and ran the whole-fabric
tests of the selection of that commit. It would then have built the 33 unit
images one at a time, which would have ended well after the deadline of
this release, so it was stopped there. The unit images and their tests came
from ``make coverage-ci`` of the same commit, run beside it. Because
``top_reset_first`` failed (below), ``top_reset_fabric``, ``top_reset_ep``
and ``top_reset_ep_s2`` then ran on the same whole-fabric image with
``dv/run_tests.py`` and the run command of ``make coverage``. ``make
coverage-check`` merged the data of all three parts and checked it with the
exclusions of commit 6063752. The two tests of the confirmation
cap build (``dv/top/tb_top_cap.f``) did not run, because that image does
not build on Verilator (see Failures on Verilator only).

Tests
~~~~~

All 185 unit, router and formal tests of ``make coverage-ci`` passed. The
whole-fabric tests, each with seed 1:

=========================  =======  ==============  ============  ==========
Test                       Result   Fabric cycles   CPU (s)       Wall (s)
=========================  =======  ==============  ============  ==========
``top_smoke``              pass     735             35.8          54.2
``top_excl``               pass     1,787           85.6          147.8
``top_kill_router``        pass     889             41.3          76.4
``top_reset_first``        fail     not reached     not printed   142.0
``top_restore``            pass     2,112           100.5         122.0
``top_fault_link_mid``     pass     2,203           110.2         187.9
``top_lifetime``           pass     2,136           101.0         125.6
``top_crit_corrupt``       pass     750             38.8          58.3
``top_fault_double_00``    pass     1,795           95.8          143.4
``top_fault_single_00``    pass     1,793           91.4          136.7
``top_resp_skip``          pass     1,516           67.2          80.6
``top_copy_window``        pass     894             40.7          49.3
``top_copy_behind``        pass     1,600           76.6          90.0
``top_row_faults``         pass     1,001           52.1          61.0
``top_reset_fabric``       pass     768             35.4          43.2
``top_reset_ep``           pass     778             41.5          47.8
``top_reset_ep_s2``        pass     900             45.8          48.0
=========================  =======  ==============  ============  ==========

``top_reset_first`` stopped at its third reset, the fabric reset with an
APB write at cycle 2204. The scoreboard reported write #2396 of tile 4 (ID
0, address 0x0700401f40, four beats of 16 bytes) at target 7 in cycle
2211, five cycles after the fabric reset of cycle 2206, where it allows at
most four. The same test passes on the simulator. A failed test writes no
coverage data, so its points are missing. Its reset cover points were
reached by ``top_reset_fabric``, ``top_reset_ep`` and ``top_reset_ep_s2``
instead, and the first and last of these are now in ``COVERAGE_TOP_TESTS``.

Figures
~~~~~~~

=====================================  ========================  ========================
Figure                                 Lines                     Branches
=====================================  ========================  ========================
whole fabric and units, merged         100.0% (890/890)          99.5% (1,425/1,432)
whole fabric and units, per instance   80.5% (43,364/53,887)     79.9% (78,343/98,084)
units only (``coverage-ci``), merged   99.8% (888/890)           99.4% (1,423/1,432)
units only, per instance               82.2% (11,111/13,519)     76.5% (16,147/21,116)
=====================================  ========================  ========================

Per unit, with each source point counted once:

==============================  ======================  ======================  ========================  ========================
Unit                            Lines, merged           Branches, merged        Lines, per instance       Branches, per instance
==============================  ======================  ======================  ========================  ========================
``tmw_arbiter.sv``              100.0% (23/23)          100.0% (12/12)          97.1% (5804/5980)         84.7% (2643/3120)
``tmw_axi_burst_split.sv``      100.0% (11/11)          100.0% (30/30)          98.5% (260/264)           87.2% (628/720)
``tmw_axi_cdc.sv``              100.0% (22/22)          100.0% (66/66)          98.8% (402/407)           95.8% (1173/1224)
``tmw_axi_downsize.sv``         100.0% (24/24)          100.0% (64/64)          95.9% (259/270)           91.0% (688/756)
``tmw_axi_req_slice.sv``        100.0% (1/1)            none                    100.0% (17/17)            none
``tmw_axi_upsize.sv``           100.0% (16/16)          100.0% (48/48)          94.3% (166/176)           83.9% (443/528)
``tmw_cdc_fifo.sv``             100.0% (18/18)          100.0% (24/24)          99.6% (2754/2766)         99.6% (4468/4488)
``tmw_cdc_side_down.sv``        100.0% (4/4)            100.0% (2/2)            99.3% (294/296)           100.0% (148/148)
``tmw_crc32.sv``                100.0% (2/2)            none                    100.0% (1204/1204)        none
``tmw_crossbar.sv``             100.0% (3/3)            100.0% (2/2)            100.0% (72/72)            100.0% (48/48)
``tmw_err_mgr.sv``              100.0% (54/54)          100.0% (42/42)          95.7% (155/162)           84.9% (107/126)
``tmw_fault_mgr.sv``            100.0% (19/19)          100.0% (18/18)          88.6% (690/779)           77.2% (570/738)
``tmw_id_queue.sv``             100.0% (20/20)          100.0% (42/42)          94.3% (922/978)           89.8% (1734/1932)
``tmw_ini_dest.sv``             100.0% (30/30)          100.0% (32/32)          90.9% (491/540)           91.7% (528/576)
``tmw_ini_inject.sv``           100.0% (65/65)          98.2% (110/112)         94.4% (1105/1170)         88.7% (1788/2016)
``tmw_ini_ni.sv``               100.0% (12/12)          100.0% (20/20)          85.6% (185/216)           99.2% (357/360)
``tmw_ini_slots.sv``            100.0% (79/79)          100.0% (124/124)        92.2% (1311/1422)         84.0% (1875/2232)
``tmw_ini_split.sv``            100.0% (20/20)          100.0% (44/44)          99.2% (357/360)           98.6% (781/792)
``tmw_ini_wdata.sv``            100.0% (9/9)            100.0% (24/24)          99.4% (161/162)           96.1% (415/432)
``tmw_input_unit.sv``           100.0% (62/62)          97.6% (80/82)           89.8% (6401/7128)         85.1% (7847/9216)
``tmw_output_unit.sv``          100.0% (28/28)          100.0% (36/36)          93.8% (2670/2847)         81.0% (2564/3166)
``tmw_qos_reg.sv``              100.0% (4/4)            100.0% (16/16)          97.4% (74/76)             98.7% (300/304)
``tmw_ram_1r1w.sv``             100.0% (9/9)            100.0% (12/12)          96.2% (978/1017)          91.1% (1502/1648)
``tmw_regs.sv``                 100.0% (57/57)          100.0% (20/20)          87.7% (100/114)           95.0% (38/40)
``tmw_reorder.sv``              100.0% (10/10)          94.7% (36/38)           98.9% (188/190)           91.6% (661/722)
``tmw_reorder_release.sv``      100.0% (30/30)          100.0% (92/92)          99.0% (594/600)           97.3% (1791/1840)
``tmw_reorder_stage.sv``        100.0% (14/14)          97.4% (37/38)           99.2% (528/532)           95.3% (1376/1444)
``tmw_route_unit.sv``           100.0% (16/16)          100.0% (50/50)          41.6% (6022/14464)        66.9% (30245/45200)
``tmw_router.sv``               100.0% (11/11)          100.0% (4/4)            100.0% (264/264)          100.0% (96/96)
``tmw_secded_dec.sv``           100.0% (2/2)            100.0% (2/2)            100.0% (860/860)          82.3% (708/860)
``tmw_secded_enc.sv``           100.0% (2/2)            none                    100.0% (866/866)          none
``tmw_skid_buffer.sv``          100.0% (3/3)            100.0% (10/10)          100.0% (291/291)          91.2% (885/970)
``tmw_sw_alloc.sv``             100.0% (27/27)          100.0% (16/16)          100.0% (702/702)          92.8% (386/416)
``tmw_sync.sv``                 100.0% (1/1)            100.0% (2/2)            100.0% (2786/2786)        100.0% (5572/5572)
``tmw_sync_fifo.sv``            100.0% (7/7)            100.0% (10/10)          90.4% (272/301)           95.8% (412/430)
``tmw_tgt_filter.sv``           100.0% (51/51)          100.0% (72/72)          68.1% (729/1071)          94.2% (1424/1512)
``tmw_tgt_input.sv``            100.0% (26/26)          100.0% (26/26)          90.1% (445/494)           90.5% (447/494)
``tmw_tgt_issue.sv``            100.0% (24/24)          100.0% (56/56)          96.5% (440/456)           96.1% (1023/1064)
``tmw_tgt_ni.sv``               100.0% (7/7)            100.0% (14/14)          88.0% (117/133)           80.5% (214/266)
``tmw_tgt_resp.sv``             100.0% (13/13)          100.0% (56/56)          90.7% (224/247)           94.2% (1002/1064)
``tmw_tgt_table.sv``            100.0% (23/23)          100.0% (52/52)          99.5% (435/437)           94.0% (929/988)
``tmw_tile.sv``                 100.0% (4/4)            100.0% (4/4)            98.5% (67/68)             97.1% (66/68)
``tmw_vc_alloc.sv``             100.0% (27/27)          100.0% (18/18)          100.0% (702/702)          98.5% (461/468)
all units                       100.0% (890/890)        99.5% (1425/1432)       80.5% (43364/53887)       79.9% (78343/98084)
==============================  ======================  ======================  ========================  ========================

Every unit with points meets 90% of its lines and of its branches merged
over its instances and the tests. The figures per instance stay under 90%
for many units, most of all ``tmw_route_unit`` (41.6% of lines), because
the sixteen routers and their eighty input ports each count their own
points and a test reaches only some of the route cases in every instance.

Cover points
~~~~~~~~~~~~

22 of the 23 cover points were hit:

============================  ==================================================
Cover point                   Tests that hit it
============================  ==================================================
``cp_config_bypass``          ``top_row_faults``
``cp_copy_behind_window``     ``top_copy_behind``
``cp_copy_expired``           ``top_lifetime``
``cp_copy_window_reused``     ``top_copy_window``
``cp_fault_in_row``           ``top_kill_router``, ``top_restore`` and others
``cp_fault_in_column``        ``top_kill_router``, ``top_fault_double_00``
``cp_detour_to_edge_column``  ``top_kill_router``, ``top_restore`` and others
``cp_class_switch_xy``        ``top_smoke``, ``top_excl`` and others
``cp_class_switch_yx``        ``top_smoke``, ``top_kill_router`` and others
``cp_unreachable_head``       ``top_kill_router``, ``top_fault_double_00``
``cp_vc_full``                ``top_smoke``, ``top_restore`` and others
``cp_resp_okay``              every whole-fabric test
``cp_resp_exokay``            ``top_excl``
``cp_resp_slverr``            ``top_kill_router``, ``top_fault_link_mid`` and others
``cp_resp_decerr``            ``top_smoke``, ``top_kill_router`` and others
``cp_unreachable_router``     ``top_kill_router``, ``top_fault_double_00``
``cp_unreachable_initiator``  ``top_kill_router``, ``top_fault_double_00``
``cp_second_copy_dropped``    ``top_crit_corrupt``, ``top_kill_router`` and others
``cp_two_faults_one_row``     ``top_row_faults``
``cp_restore_under_traffic``  ``top_restore``, ``top_copy_window`` and others
``cp_fabric_reset_alone``     ``top_reset_fabric``
``cp_endpoint_reset_alone``   ``top_reset_ep``, ``top_reset_ep_s2``
============================  ==================================================

``cp_link_killed_mid_packet`` was not hit, and the cause is now known. The
point needs a cycle in which a VC of the input holds an open packet while
the port is still alive, followed by the dead port. The receiver stores a
head in the cycle after it crosses the link and declares the port dead in
the cycle after the first dead word, so the link must die at least two
cycles after a head and before its tail. ``top_fault_link_mid`` killed the
link at a fixed cycle, 600 cycles after its start, which on the simulator
fell inside one of the last packets over the link. Verilator draws other
random streams, and we did not trace what crossed the link at that cycle
there. At commit a0bffc4 the test waited for a head instead and killed
the link in the next cycle, which was still too early, and the point was
missed again. The test now waits until a packet has been open on the link
for two cycles (commit b935861). On the simulator, with a print added to a
copy of the cover module, the point is then hit at the west input of router
(2,0). That commit has not been run on Verilator, so the point stays an
expected miss of ``make coverage`` until the next run.

Uncovered points
~~~~~~~~~~~~~~~~

Counted once per source point, 7 branch points are uncovered
(``build/coverage/uncovered.txt``), each in a unit that meets the limit.

Four of them are reached, but Verilator 5.052 does not count them. Each is
the arm of an ``if`` whose only statement is a ``return`` inside a
function. The calls of the function less the count of the other arm give
the times the arm was taken:

===============================  ==============================  ==================
Point                            Arm                             Times taken
===============================  ==============================  ==================
``tmw_ini_inject`` 137           ``!ok[AlgXy]``, return YX       711,405
``tmw_ini_inject`` 138           ``!ok[AlgYx]``, return XY       249,628
``tmw_input_unit`` 72            not N, S or W, return 0         1,563,829
``tmw_input_unit`` 73            ``alg == AlgXy``, return        4,055,896
===============================  ==============================  ==================

These are not excluded, because they are reachable. A form of the two
functions with one result variable and a single ``return`` would let
Verilator count them.

The other three sit in the response path of the initiator NI. By our
reading of the code each needs a malformed response packet, which no test
drives:

==================================  ==========================================
Point                               Arm not taken
==================================  ==========================================
``tmw_reorder`` 233                 ``offer_q.flits == '0`` true, a packet
                                    that is neither a single flit nor holds a
                                    data flit
``tmw_reorder`` 236                 ``data_left_q != '0`` false, more data
                                    flits popped than counted
``tmw_reorder_stage`` 169           ``!overlong`` false, a response of more
                                    than four data flits
==================================  ==========================================

The reorder stage marks a packet of more than four data flits bad because
only a fault that the link codes miss can make one. The arms can be
reached at the unit, so they are not excluded. A test of the reorder
testbench that pushes such packets would reach them, and was not written.

The whole-fabric image
----------------------

We keep the modules apart (``-fno-inline``), which cut the C++ from 990 MB
inlined, and put the C++ into 24 output groups (``COVERAGE_GROUPS``), so
that a g++ job stays within about 1.2 GB. The model is compiled at ``-O0``,
every instance keeps its own counters, and only line and user coverage are
on.

Verilator writes the code of every instance apart, as functions named after
the instance, and not once per class. The C++ therefore grows with the
number of instances and not with the number of parameter sets. In the 2x2
mesh (``dv/gate/tb_mesh_2x2_reset.f``) ``tmw_vc_alloc`` has one class and
four instances and takes 7.2 MB, four times its 1.7 MB in the router
testbench, and the C++ is the same 41.0 MB with and without
``--coverage-per-instance``. In the whole fabric ``tmw_ini_slots`` has one
class and sixteen instances and takes 53.5 MB.

C++ of the whole-fabric image at commit c2b293d by unit, from the file names
of the verilated model (488.8 MB in 1,994 files):

==========================  =========  =======
Unit                        C++ (MB)   Classes
==========================  =========  =======
``tmw_ini_inject``          56.8       16
``tmw_input_unit``          55.6       80
``tmw_ini_slots``           53.5       1
``tb_top``                  43.5       2
``tmw_vc_alloc``            28.4       1
root of the model           27.7       1
``tmw_route_unit``          25.5       1
``tmw_arbiter``             19.9       2
``tmw_secded_dec``          13.1       4
``tmw_sw_alloc``            11.3       1
``tmw_tgt_filter``          10.5       16
``tmw_tgt_table``           10.4       1
``tmw_ini_dest``            10.1       1
==========================  =========  =======

Passing ``Tile`` to the units as a port instead of a parameter would
therefore leave the C++ nearly as large, and we did not try it.

Build time
~~~~~~~~~~

The whole-fabric image of commit f1f5515 (RTL of commit c2b293d) was built
by ``make coverage JOBS=3`` on the shared 8-core machine at a load of 20 to
25, with the unit images built beside it:

=====================================  ========================================
Step                                   Figure
=====================================  ========================================
verilation                             2,713 s wall, about 1,600 s CPU, 3.6 GB
C++ written                            488.8 MB in 1,994 files
compile, three jobs at ``-O0``         18 of 50 objects in the 887 s left of
                                       the 3,600 s build limit, the other 32
                                       and the link in 433 s wall and 592 s
                                       CPU at a load of 10 to 13
=====================================  ========================================

The build limit of 3,600 s stopped that build, so the whole-fabric images
now have a limit of their own (``COVERAGE_HEAVY_BUILD_LIMIT``, 7,200 s).
Verilation takes about two thirds of the build. It is nearly serial: the
process got 55% to 100% of one core although it was given three jobs, and
its CPU time grew from 1,136 s at commit a0bffc4. The CPU time is read from
``ps`` near the end of the process, because the run does not time its
steps.

The unit part of the same run, 33 images and 188 tests, ran beside the
verilation and had ended before it (186 passed and 2 expected failures).

Options measured on smaller images
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each of these was built with the coverage options of the Makefile, one
verilation job and two compile jobs, while the machine was loaded with
other work, so wall times are only indicative and CPU times are given.

==================================  ===============  =======  ============  =====================================
Image and option                    Verilation CPU   C++      Compile CPU   Run CPU
==================================  ===============  =======  ============  =====================================
``tb_ini_ni``, as the Makefile      22.4 s           21.8 MB  132.4 s       6.3 s ``ini_random_s2``
``tb_ini_ni``, loops kept           18.1 s           13.9 MB  116.6 s       7.0 s ``ini_random_s2``
``tb_router``, as the Makefile      15.0 s           23.4 MB  118.9 s       38.9 s ``router_random_s1``
``tb_router``, unrolled to 256      23.0 s           33.4 MB  155.5 s       37.5 s ``router_random_s1``
==================================  ===============  =======  ============  =====================================

Loops kept as loops (``--unroll-count 1``) cut the C++ by a third and
the verilation by a fifth, and it slowed the tests by 12% to 21%. It left
every line and branch point and its count as before in both tests, and we
have not built the whole fabric with it. A higher count does not unroll the
SECDED loops (below) and only makes the C++ larger (``--unroll-count
256``).

A group of 10.5 MB of the whole-fabric C++ took 18.1 s of CPU time and
0.73 GB at ``-O0``. The ``-O1`` and ``-Os`` compiles of the same group did
not run, because the precompiled header of the model is built for ``-O0``
only, so their cost is not known. ccache is not installed on the machine
and was not tried. Because every group holds code of every tile, an RTL
change in any unit that the tiles hold changes most groups, and a cache
would help mainly when the same commit is built twice. ``--threads`` and
hierarchical verilation were not tried. The whole-fabric testbench reaches
into the fabric by hierarchical names (63 references, forces among them),
which a hierarchical block does not allow.

Run time
~~~~~~~~

A profile (``perf record``) of ``top_smoke`` on the whole-fabric image of
commit c2b293d, over its first 100 s including the start, put 29% of the
samples into ``tmw_secded_dec`` and 26% into ``tmw_secded_enc``. The next
were the scheduler of the model (about 10%), ``tmw_input_unit`` (1.6%) and
``tmw_fault_mgr`` (1.6%). The testbench itself took under 2%. On the router
testbench (``router_random_s1``) the eight 160-bit SECDED units took 84% of
the samples.

The encoder and decoder call ``data_position(i)`` of the SECDED package
inside their bit loops. The function searches up to position 1,024 for the
i-th position that is not a power of two, and Verilator does not fold it to
a constant because of the early exit in its loop. Each evaluation of a
160-bit encoder therefore runs the search 1,280 times. On a copy outside
``rtl/`` both units read the positions from a localparam table filled by
the same function at elaboration, with the loops and the comparisons
otherwise unchanged. The router image of that copy gave:

=========================  ====================  ====================
Test                       As in ``rtl/``, CPU   Position table, CPU
=========================  ====================  ====================
``router_random_s1``       38.9 s                4.3 s
``router_perf``            21.9 s                1.2 s
=========================  ====================  ====================

Both tests passed on the copy. Its verilation took 13.1 s of CPU time and
its C++ was 22.5 MB. This is an RTL change and is not part of this
repository. It was neither synthesized nor checked for equivalence, which
it needs before it can replace the bit loops, because an earlier masked
form of the same logic moved router and mesh synthesis.

Failures on Verilator only
--------------------------

The simulator and the coverage build read the same testbench files, and
some constructs that the simulator takes stop Verilator 5.052. These are
now written in forms that both accept:

* A comment line of ``tb_top_lib.svh`` began with the word Verilator, which
  Verilator reads as a directive (``BADVLTPRAGMA``).
* A stress test took ``size()`` of a fixed-size array. It now uses
  ``$size``.
* A protocol test called ``push_front`` on an element of the scoreboard's
  associative array of queues through the scoreboard handle. Verilator
  gives such an element read-only, and g++ stopped on the generated C++.
  The test now changes the queue in a copy and writes it back.
* The early switch test read the head of a westbound flit by casting the
  bundle to a flit and selecting its payload in one expression, which
  Verilator does not parse (a cast under a dotted name). It now reads the
  flit into a variable first.

Earlier fixes of the same kind stay in place: the credit hold forces its
credit word from a procedural block, ``wait_ep`` waits on the whole clock
vector and picks the rising edge of its tile, the reset checks of the master
and slave models start at the second clock edge of the first reset, and the
whole-fabric testbench keeps the assertions off until every clock has had
an edge in reset. Verilator resets a register on the edge of its
asynchronous reset and not on its level, so a register behind a reset
synchronizer whose output starts low keeps its random start value up to the
first clock edge.

The confirmation cap build of the whole-fabric testbench sets the cap of the
initiator NI of tile 0 with a ``defparam`` into a generate block, which
Verilator 5.052 refuses (defparam with an arrayed instance). Its two tests,
``top_protocol_confirm_cap_sync`` and ``top_protocol_late_sync``, therefore
do not build for coverage, and ``make coverage`` fails on them. The cap
can only reach that instance through a parameter of the fabric, which is a
change of the RTL.

``top_reset_first`` fails on Verilator, as given under Tests. Whether the
write that reached its target five cycles after the fabric reset is a fault
of the fabric or a limit of the scoreboard that is too tight for the target
port slices was not examined.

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
commit a0bffc4 it ran on its own as the unit part of the run above, with
two builds at a time and one test job beside the whole-fabric build: 185
of 185 tests passed in 1,632 s, with 36 expected misses and none
unexpected. ``make coverage-check`` on its data with the exclusions of
commit 6063752 gives the same.

