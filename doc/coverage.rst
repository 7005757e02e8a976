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
``top_row_faults``, ``top_reset_fabric`` and ``top_reset_ep_s2``, with
the two tests of the confirmation cap build. The other 77 tests of the
whole-fabric testbench are not run for coverage, so the measure holds over
the unit tests and this selection, not over every test of the list.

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

``make coverage`` has not yet finished as one run. The run of commit
f1f5515 (``make coverage JOBS=3``, RTL of commit c2b293d, random start
values with ``+verilator+rand+reset+2``) ran the unit part to its end, and
then stopped the whole-fabric build at the build limit of 3,600 s, with the
verilation done after 2,713 s and 18 of 50 objects compiled. It took 3,664 s
wall and failed on the sixteen whole-fabric tests, whose image was missing,
and on the two tests of the confirmation cap build, which did not build on
Verilator at that commit (see Failures on Verilator only).

The figures below are therefore measured in parts, all on the RTL of
commit c2b293d. The compile of that whole-fabric image was completed with
the same ``make`` command in its build folder, and ``dv/run_tests.py`` ran
the sixteen whole-fabric tests of ``COVERAGE_TOP_TESTS`` on it with the run
command of ``make coverage``, three at a time. ``make coverage-check``
merged their data with the data of the unit part of the run and checked it
with the exclusions and expected misses of commit 7cbdeaf. The check passed,
with the eleven files without points as its only expected misses.

A second run, of the merged commit 9d8871c, built every image but lost its
runner after the builds, so it too was completed by hand. Its figures,
given at the end of this section, are the latest, and those of the tables
below are the figures of commit c2b293d.

Tests
~~~~~

All 188 unit, router and formal tests of the selection ran in the run of
commit f1f5515: 186 passed, and ``ini_throughput`` and
``alloc_flicker_frozen`` failed as expected (xfail). The whole-fabric tests,
each with seed 1, all passed:

=========================  =======  ==============  ============  ==========
Test                       Result   Fabric cycles   CPU (s)       Wall (s)
=========================  =======  ==============  ============  ==========
``top_smoke``              pass     714             114.6         141.6
``top_excl``               pass     1,787           259.1         270.7
``top_kill_router``        pass     904             131.6         136.1
``top_reset_first``        pass     2,421           370.8         407.3
``top_restore``            pass     2,092           281.4         284.9
``top_fault_link_mid``     pass     2,203           343.6         383.7
``top_lifetime``           pass     2,096           307.1         313.3
``top_crit_corrupt``       pass     750             104.9         111.1
``top_fault_double_00``    pass     1,810           284.9         290.6
``top_fault_single_00``    pass     1,756           276.0         283.1
``top_resp_skip``          pass     1,516           222.7         224.0
``top_copy_window``        pass     894             140.1         141.7
``top_copy_behind``        pass     1,600           231.5         233.6
``top_row_faults``         pass     1,001           137.3         139.4
``top_reset_fabric``       pass     788             108.8         115.7
``top_reset_ep_s2``        pass     806             96.0          97.0
=========================  =======  ==============  ============  ==========

The sixteen tests ran 23,138 fabric cycles in 3,411 s of CPU time, about
6.8 cycles per CPU second. ``top_reset_first`` and ``top_reset_fabric``
carried the xfail marker of the test list on that commit and passed.

Figures
~~~~~~~

=====================================  ========================  ==========================
Figure                                 Lines                     Branches
=====================================  ========================  ==========================
whole fabric and units, merged         100.0% (915/915)          99.5% (1,449/1,456)
whole fabric and units, per instance   79.8% (48,443/60,685)     75.1% (86,606/115,354)
units only, merged                     99.8% (913/915)           99.4% (1,447/1,456)
units only, per instance               80.5% (12,912/16,045)     71.5% (19,368/27,074)
=====================================  ========================  ==========================

The rows of the units alone are those of the run of commit f1f5515, in
which ``tmw_tile`` stayed at 75.0% of lines and 50.0% of branches. Per unit,
with each source point counted once, over the whole fabric and the units:

==============================  ======================  ======================  ========================  ========================
Unit                            Lines, merged           Branches, merged        Lines, per instance       Branches, per instance
==============================  ======================  ======================  ========================  ========================
``tmw_arbiter.sv``              100.0% (23/23)          100.0% (12/12)          97.0% (6,022/6,210)       84.0% (2,723/3,240)
``tmw_axi_burst_split.sv``      100.0% (10/10)          100.0% (34/34)          98.3% (236/240)           86.3% (704/816)
``tmw_axi_cdc.sv``              100.0% (22/22)          100.0% (66/66)          99.3% (404/407)           97.0% (1,187/1,224)
``tmw_axi_downsize.sv``         100.0% (28/28)          100.0% (66/66)          96.5% (307/318)           90.8% (708/780)
``tmw_axi_req_slice.sv``        100.0% (1/1)            none                    100.0% (17/17)            none
``tmw_axi_upsize.sv``           100.0% (16/16)          100.0% (48/48)          94.3% (166/176)           83.9% (443/528)
``tmw_cdc_fifo.sv``             100.0% (18/18)          100.0% (24/24)          99.6% (2,754/2,766)       99.6% (4,468/4,488)
``tmw_cdc_side_down.sv``        100.0% (4/4)            100.0% (2/2)            99.3% (294/296)           100.0% (148/148)
``tmw_crc32.sv``                100.0% (2/2)            none                    100.0% (1,204/1,204)      none
``tmw_crossbar.sv``             100.0% (3/3)            100.0% (2/2)            100.0% (72/72)            100.0% (48/48)
``tmw_err_mgr.sv``              100.0% (54/54)          100.0% (42/42)          95.7% (155/162)           84.9% (107/126)
``tmw_fault_mgr.sv``            100.0% (19/19)          100.0% (18/18)          88.6% (690/779)           77.2% (570/738)
``tmw_id_queue.sv``             100.0% (20/20)          100.0% (42/42)          95.6% (935/978)           90.4% (1,747/1,932)
``tmw_ini_dest.sv``             100.0% (30/30)          100.0% (32/32)          90.9% (491/540)           91.3% (526/576)
``tmw_ini_inject.sv``           100.0% (65/65)          98.2% (110/112)         94.5% (1,106/1,170)       89.0% (1,795/2,016)
``tmw_ini_ni.sv``               100.0% (12/12)          100.0% (20/20)          85.6% (185/216)           99.2% (357/360)
``tmw_ini_slots.sv``            100.0% (92/92)          100.0% (130/130)        93.3% (1,545/1,656)       84.9% (1,987/2,340)
``tmw_ini_split.sv``            100.0% (20/20)          100.0% (44/44)          99.2% (357/360)           98.6% (781/792)
``tmw_ini_wdata.sv``            100.0% (9/9)            100.0% (24/24)          99.4% (161/162)           96.1% (415/432)
``tmw_input_unit.sv``           100.0% (60/60)          97.7% (86/88)           93.1% (6,415/6,888)       86.4% (8,580/9,936)
``tmw_output_unit.sv``          100.0% (28/28)          100.0% (36/36)          93.8% (2,670/2,847)       81.0% (2,564/3,166)
``tmw_qos_reg.sv``              100.0% (4/4)            100.0% (16/16)          97.4% (74/76)             98.7% (300/304)
``tmw_ram_1r1w.sv``             100.0% (9/9)            100.0% (12/12)          96.2% (978/1,017)         91.1% (1,502/1,648)
``tmw_regs.sv``                 100.0% (57/57)          100.0% (20/20)          90.4% (103/114)           97.5% (39/40)
``tmw_reorder.sv``              100.0% (10/10)          94.7% (36/38)           98.9% (188/190)           91.8% (663/722)
``tmw_reorder_release.sv``      100.0% (30/30)          100.0% (92/92)          99.0% (594/600)           97.3% (1,791/1,840)
``tmw_reorder_stage.sv``        100.0% (14/14)          97.4% (37/38)           99.2% (528/532)           95.3% (1,376/1,444)
``tmw_route_unit.sv``           100.0% (16/16)          100.0% (50/50)          45.3% (8,633/19,072)      60.0% (35,741/59,600)
``tmw_router.sv``               100.0% (11/11)          100.0% (4/4)            100.0% (264/264)          100.0% (96/96)
``tmw_secded_dec.sv``           100.0% (5/5)            100.0% (4/4)            100.0% (2,150/2,150)      84.7% (1,457/1,720)
``tmw_secded_enc.sv``           100.0% (3/3)            100.0% (2/2)            100.0% (1,299/1,299)      100.0% (866/866)
``tmw_skid_buffer.sv``          100.0% (3/3)            100.0% (10/10)          100.0% (291/291)          93.4% (906/970)
``tmw_sw_alloc.sv``             100.0% (27/27)          100.0% (16/16)          100.0% (729/729)          92.6% (400/432)
``tmw_sync.sv``                 100.0% (1/1)            100.0% (2/2)            100.0% (2,786/2,786)      100.0% (5,572/5,572)
``tmw_sync_fifo.sv``            100.0% (7/7)            100.0% (10/10)          90.4% (272/301)           95.8% (412/430)
``tmw_tgt_filter.sv``           100.0% (55/55)          100.0% (74/74)          71.8% (829/1,155)         94.5% (1,469/1,554)
``tmw_tgt_input.sv``            100.0% (26/26)          100.0% (26/26)          90.3% (446/494)           90.5% (447/494)
``tmw_tgt_issue.sv``            100.0% (24/24)          100.0% (56/56)          96.5% (440/456)           96.1% (1,023/1,064)
``tmw_tgt_ni.sv``               100.0% (7/7)            100.0% (14/14)          88.0% (117/133)           80.5% (214/266)
``tmw_tgt_resp.sv``             100.0% (13/13)          100.0% (56/56)          90.7% (224/247)           94.2% (1,002/1,064)
``tmw_tgt_table.sv``            100.0% (23/23)          100.0% (52/52)          99.5% (435/437)           93.9% (928/988)
``tmw_tile.sv``                 100.0% (4/4)            100.0% (4/4)            98.5% (67/68)             97.1% (66/68)
``tmw_vc_alloc.sv``             100.0% (30/30)          100.0% (18/18)          100.0% (810/810)          98.4% (478/486)
==============================  ======================  ======================  ========================  ========================

Every unit with points meets 90% of its lines and of its branches merged
over its instances and the tests. The figures per instance stay under 90%
for many units, most of all ``tmw_route_unit`` (45.3% of lines), because
the sixteen routers and their eighty input ports each count their own
points and a test reaches only some of the route cases in every instance.

Cover points
~~~~~~~~~~~~

All 23 cover points were hit. The count is the sum over the tests, and the
tests are those whose own data hit the point:

===============================  ======  ====================================================
Cover point                      Hits    Tests that hit it
===============================  ======  ====================================================
``cp_config_bypass``             6       ``top_fault_link_mid``, ``top_restore``,
                                         ``top_row_faults``
``cp_copy_behind_window``        1       ``top_copy_behind``
``cp_copy_expired``              2       ``top_lifetime``
``cp_copy_window_reused``        1       ``top_copy_window``
``cp_fault_in_row``              507     ``top_fault_double_00``, ``top_fault_link_mid``,
                                         ``top_fault_single_00``, ``top_kill_router``,
                                         ``top_resp_skip``, ``top_restore``
``cp_fault_in_column``           189     ``top_fault_double_00``, ``top_kill_router``
``cp_detour_to_edge_column``     370     ``top_fault_double_00``, ``top_fault_link_mid``,
                                         ``top_fault_single_00``, ``top_kill_router``,
                                         ``top_resp_skip``, ``top_restore``
``cp_class_switch_xy``           3,275   every whole-fabric test except ``top_crit_corrupt``,
                                         ``top_fault_link_mid`` and ``top_row_faults``
``cp_class_switch_yx``           689     eleven tests, among them ``top_smoke`` and
                                         ``top_fault_link_mid``
``cp_unreachable_head``          74      ``top_fault_double_00``, ``top_kill_router``
``cp_vc_full``                   20,142  eleven tests, among them ``top_smoke`` and
                                         ``top_restore``
``cp_link_killed_mid_packet``    2       ``top_fault_link_mid``, ``top_restore``
``cp_resp_okay``                 7,006   every whole-fabric test
``cp_resp_exokay``               24      ``top_excl``
``cp_resp_slverr``               262     ``top_fault_double_00``, ``top_fault_link_mid``,
                                         ``top_kill_router``, ``top_reset_ep_s2``,
                                         ``top_reset_fabric``, ``top_reset_first``
``cp_resp_decerr``               90      ``top_fault_link_mid``, ``top_kill_router``,
                                         ``top_reset_ep_s2``, ``top_reset_fabric``,
                                         ``top_smoke``
``cp_unreachable_router``        67      ``top_fault_double_00``, ``top_kill_router``
``cp_unreachable_initiator``     67      ``top_fault_double_00``, ``top_kill_router``
``cp_second_copy_dropped``       480     eight tests, among them ``top_crit_corrupt`` and
                                         ``top_restore``
``cp_two_faults_one_row``        1       ``top_row_faults``
``cp_restore_under_traffic``     4       ``top_copy_behind``, ``top_copy_window``,
                                         ``top_resp_skip``, ``top_restore``
``cp_fabric_reset_alone``        3       ``top_reset_fabric``, ``top_reset_first``
``cp_endpoint_reset_alone``      3       ``top_reset_ep_s2``, ``top_reset_first``
===============================  ======  ====================================================

``cp_link_killed_mid_packet`` was hit by ``top_fault_link_mid`` at the
west input of router (2,0), where the simulator hits it as well, so it has
left the expected misses. ``build/coverage/check.txt`` lists every test of
each point.

Uncovered points
~~~~~~~~~~~~~~~~

Counted once per source point, 7 branch points are uncovered
(``build/coverage/uncovered.txt``), each in a unit that meets the limit.
They are the same points as in the run of commit a0bffc4.

Four of them are reached, but Verilator 5.052 does not count them. Each is
the arm of an ``if`` whose only statement is a ``return`` inside a
function, and the calls of the function less the count of the other arm
showed each arm taken hundreds of thousands of times at commit a0bffc4:

===============================  ==============================
Point                            Arm
===============================  ==============================
``tmw_ini_inject`` 137           ``!ok[AlgXy]``, return YX
``tmw_ini_inject`` 138           ``!ok[AlgYx]``, return XY
``tmw_input_unit`` 72            not N, S or W, return 0
``tmw_input_unit`` 73            ``alg == AlgXy``, return
===============================  ==============================

These are not excluded, because they are reachable. A form of the two
functions with one result variable and a single ``return`` would let
Verilator count them.

The other three sit in the response path of the initiator NI. By our
reading of the code each needs a malformed response packet, which no test
of that commit drives:

==================================  ==========================================
Point                               Arm not taken
==================================  ==========================================
``tmw_reorder`` 246                 ``offer_q.flits == '0`` true, a packet
                                    that is neither a single flit nor holds a
                                    data flit
``tmw_reorder`` 249                 ``data_left_q != '0`` false, more data
                                    flits popped than counted
``tmw_reorder_stage`` 191           ``!overlong`` false, a response of more
                                    than four data flits
==================================  ==========================================

The reorder stage marks a packet of more than four data flits bad because
only a fault that the link codes miss can make one. The arms can be
reached at the unit, so they are not excluded. The reorder testbench of
the merged commit drives malformed response copies (``reorder_malformed``),
which may reach them, and the complete run will show it.

The run of the merged commit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make coverage JOBS=3`` of commit 9d8871c built both whole-fabric images
side by side, beside the unit images, and ran the unit tests: 185 passed,
and ``ini_throughput``, ``alloc_flicker_frozen`` and ``reorder_lost_tail``
failed as expected. The two whole-fabric images took 2,753 s and 2,709 s,
each verilated in about 2,030 s, at a load of 10 to 22. The runner of the
run was stopped after the builds had started, so no whole-fabric test ran
in it and the run did not merge its data. ``dv/run_tests.py`` then ran the
eighteen whole-fabric tests of the selection, the sixteen of
``COVERAGE_TOP_TESTS`` and the two tests of the confirmation cap build, on
those images with the run command of ``make coverage``, three at a time
beside a CI run. All eighteen passed with seed 1:

=================================  ===============  ==========
Test                               Fabric cycles    Wall (s)
=================================  ===============  ==========
``top_smoke``                      714              199.9
``top_excl``                       1,787            428.8
``top_kill_router``                904              188.1
``top_reset_first``                2,524            371.3
``top_restore``                    2,097            261.0
``top_fault_link_mid``             2,203            470.2
``top_lifetime``                   2,123            283.1
``top_crit_corrupt``               750              211.6
``top_fault_double_00``            1,810            345.8
``top_fault_single_00``            1,756            356.6
``top_resp_skip``                  1,516            195.1
``top_copy_window``                894              107.6
``top_copy_behind``                1,600            185.1
``top_row_faults``                 1,001            117.9
``top_reset_fabric``               764              169.1
``top_reset_ep_s2``                821              110.3
``top_protocol_confirm_cap_sync``  2,044            223.3
``top_protocol_late_sync``         1,531            163.9
=================================  ===============  ==========

``make coverage-check`` on that folder merged the data of the unit tests
and of these eighteen tests and passed, with the eleven files without
points as its only expected misses. Every unit meets 90% of its lines and
branches merged, all 23 cover points are hit, and the figures are:

=====================================  ========================  ==========================
Figure                                 Lines                     Branches
=====================================  ========================  ==========================
merged over instances and tests        100.0% (945/945)          99.7% (1,521/1,526)
per instance                           80.6% (44,883/55,656)     76.7% (82,459/107,546)
=====================================  ========================  ==========================

The five branch points left are the four ``return`` arms of
``tmw_ini_inject`` (lines 137 and 138) and ``tmw_input_unit`` (lines 72
and 73), and the arm of ``tmw_reorder`` line 246 (Uncovered points). The
units new in this run meet the limit merged: ``tmw_axi_req_slice`` with
100.0% / 100.0% (82.7% / 86.0% per instance), ``tmw_ini_slots`` and
``tmw_id_queue`` with 100.0% / 100.0%. The SECDED position table of commit
8650ce3 came after this run.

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
its C++ was 22.5 MB. The table is now in ``rtl/`` (commit ``8650ce3``),
with the loops and comparisons of the bit-by-bit form unchanged, and the
function that fills it is excluded like the other constant functions.
Router synthesis of five tiles and of the 4x4 mesh on that commit gave the
figures of the bit loops, where the earlier masked form of the same logic had moved router
and mesh synthesis (Physical design note, Router synthesis). The coverage
run of the Results section above was built before this change.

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

The confirmation cap build of the whole-fabric testbench set the cap of the
initiator NI of tile 0 with a ``defparam`` into a generate block, which
Verilator 5.052 refuses (defparam with arrayed instance), so its two tests,
``top_protocol_confirm_cap_sync`` and ``top_protocol_late_sync``, did not
build in the run of commit f1f5515. The cap now reaches tile 0 through a
parameter of the fabric (commit 9d8871c), and both tests pass on
Verilator on that commit (The run of the merged commit).

``top_reset_first``, which failed on Verilator at commit a0bffc4 with a
write at target 7 five cycles after a fabric reset, passed on the RTL of
commit c2b293d with seed 1 (Tests). We did not trace which change took the
write back inside the four cycles that the scoreboard allows.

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
measure per unit, the stage took 1,429 s, and 178 of 178 tests passed, and in
the CI run of commit c9d6c19 it took 1,078 s. ``make coverage-ci`` of commit
9d8871c, run at a lower priority beside the whole-fabric run above on a
machine at a load of 10 to 17, took 1,347 s: 192 tests passed and
``ini_throughput``, ``alloc_flicker_frozen`` and ``reorder_lost_tail``
failed as expected, with 36 expected misses and none unexpected. Merged per
unit it gave 99.8% of lines (943/945) and 99.5% of branches (1,519/1,526),
and per instance 81.1% and 72.6%. The malformed response tests of the
reorder testbench now take the arms of ``tmw_reorder`` 249 and
``tmw_reorder_stage`` 191, and ``tmw_reorder`` 246 stays uncovered.
