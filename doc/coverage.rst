Coverage
========

``make coverage`` measures line and branch coverage of the RTL with
Verilator. Every image of the test list is built with ``--coverage-line``,
every test runs as in ``make test``, and the data of all tests is merged.
Points outside ``rtl/`` are dropped. The requirement is 90% of the RTL's
lines and branches, with every exclusion given a reason.

What is measured
----------------

Verilator counts a line point for every block of statements and a branch
point for every arm of an ``if`` or ``?:``. Its own summary
(``build/coverage/summary.txt``) counts a point once for every parameter set
and every place in the hierarchy where the module appears, so a line of a
unit that several testbenches instantiate in different forms is counted
several times and is covered only where that form ran. The target also
prints the figures of each RTL file (``build/coverage/units.txt``), which
count each source point once and take it as covered when any instance in any
test covered it. We use the second form for the requirement, since it asks
about lines of the RTL.

The tests of two file lists are left out, because their images do not build
on Verilator in reasonable time:

* ``dv/top/tb_top.f`` (every ``top_*`` test): the Verilator build of the
  whole fabric did not finish in 50 minutes,
* ``dv/mesh/tb_mesh.f`` (every ``mesh_*`` test except the 2x2 reset check):
  the 4x4 mesh of routers takes 15 to 27 minutes to build without coverage
  and has run past the runner's build limit of 1,800 s.

So ``tmw_noc``, ``tmw_tile`` and ``tmw_mesh`` at 4x4 are not measured, and
the units inside them are measured only in their unit and router tests.
No exclusion is made in the RTL, and cover points of a test plan are not
measured.

Results
-------

One run of ``make coverage`` on the committed tree, 152 tests, all passing:

==========================================  ===================  ===================
Figure                                      Lines                Branches
==========================================  ===================  ===================
each source point once (``units.txt``)      96.6% (768/795)      98.7% (1214/1230)
Verilator's summary, per instance           85.3% (4652/5451)    87.6% (6021/6876)
==========================================  ===================  ===================

Counted by source point, the measured RTL meets the 90% of lines and of
branches. Counted as Verilator does, it does not. In both counts the
whole-fabric and 4x4 mesh tests are missing, so the requirement is not shown
met for the design as a whole.

By unit, each source point counted once:

=======================  ===============  =================
Unit                     Lines            Branches
=======================  ===============  =================
``tmw_arbiter``          100.0% (22/22)   100.0% (16/16)
``tmw_axi_burst_split``  100.0% (7/7)     100.0% (32/32)
``tmw_axi_cdc``          100.0% (29/29)   100.0% (66/66)
``tmw_axi_downsize``     100.0% (16/16)   100.0% (42/42)
``tmw_axi_upsize``       100.0% (6/6)     100.0% (8/8)
``tmw_cdc_fifo``         100.0% (14/14)   100.0% (24/24)
``tmw_crc32``            28.6% (2/7)      none
``tmw_crossbar``         100.0% (3/3)     100.0% (2/2)
``tmw_err_mgr``          100.0% (46/46)   100.0% (40/40)
``tmw_fault_mgr``        100.0% (19/19)   100.0% (18/18)
``tmw_id_queue``         100.0% (14/14)   100.0% (26/26)
``tmw_ini_dest``         100.0% (29/29)   100.0% (28/28)
``tmw_ini_inject``       100.0% (52/52)   100.0% (72/72)
``tmw_ini_ni``           100.0% (8/8)     100.0% (14/14)
``tmw_ini_slots``        98.4% (63/64)    95.2% (99/104)
``tmw_ini_split``        100.0% (18/18)   100.0% (38/38)
``tmw_ini_wdata``        100.0% (9/9)     100.0% (24/24)
``tmw_input_unit``       100.0% (52/52)   100.0% (68/68)
``tmw_mesh``             0.0% (0/1)       none
``tmw_output_unit``      100.0% (28/28)   100.0% (36/36)
``tmw_qos_reg``          100.0% (4/4)     100.0% (16/16)
``tmw_ram_1r1w``         40.9% (9/22)     75.0% (12/16)
``tmw_regs``             92.6% (50/54)    100.0% (18/18)
``tmw_reorder``          100.0% (10/10)   94.7% (36/38)
``tmw_reorder_release``  100.0% (26/26)   100.0% (88/88)
``tmw_reorder_stage``    100.0% (14/14)   97.4% (37/38)
``tmw_route_unit``       88.9% (16/18)    98.1% (51/52)
``tmw_router``           100.0% (18/18)   83.3% (5/6)
``tmw_secded_dec``       100.0% (5/5)     100.0% (4/4)
``tmw_secded_enc``       100.0% (3/3)     100.0% (2/2)
``tmw_skid_buffer``      100.0% (3/3)     100.0% (10/10)
``tmw_sw_alloc``         100.0% (23/23)   100.0% (18/18)
``tmw_sync``             100.0% (1/1)     100.0% (2/2)
``tmw_sync_fifo``        100.0% (7/7)     100.0% (10/10)
``tmw_tgt_filter``       100.0% (49/49)   100.0% (56/56)
``tmw_tgt_input``        100.0% (25/25)   96.7% (29/30)
``tmw_tgt_issue``        100.0% (21/21)   100.0% (54/54)
``tmw_tgt_ni``           100.0% (7/7)     91.7% (11/12)
``tmw_tgt_resp``         92.3% (12/13)    100.0% (56/56)
``tmw_tgt_table``        100.0% (16/16)   100.0% (38/38)
``tmw_vc_alloc``         100.0% (12/12)   100.0% (8/8)
all measured files       96.6% (768/795)  98.7% (1214/1230)
=======================  ===============  =================

``tmw_noc``, ``tmw_tile`` and ``tmw_clk_gate`` run in no measured test.
The packages and ``tmw_rst_sync`` hold no coverage point.

Gaps
----

Of the 27 line points and 16 branch points that no test covered, 23 line
points and 4 branch points are in constant functions that are evaluated
during elaboration and never run in simulation:

* ``tmw_crc32``: the serial step and the step matrix (5 lines),
* ``tmw_ram_1r1w``: the choice of the RAM macro (13 lines, 4 branches),
* ``tmw_regs``: the reset value of the NI settings (2 lines),
* ``tmw_route_unit``: the preferred detour direction (2 lines),
* ``tmw_mesh``: the configuration sized to the mesh (1 line).

These are candidates for an exclusion with that reason, which the build note
says is made in the RTL. None is made yet, and the figures above include
them. The gaps in logic that runs are:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Unit
     - Not covered
   * - ``tmw_ini_slots``
     - the no-route event of a slot, which idles the copies the router
       refused and fails the slot when no copy is left (1 line, 5 branches)
   * - ``tmw_regs``
     - the default arms of the NI register read and write decode (2 lines)
   * - ``tmw_tgt_resp``
     - the skip of a response (1 line)
   * - ``tmw_reorder``
     - an offer with no data flits taken into the data phase, and a data
       phase that ends with no row left to write (2 branches)
   * - ``tmw_reorder_stage``
     - the overlong packet arm (1 branch)
   * - ``tmw_route_unit``
     - the arm taken when a route input is unknown (1 branch)
   * - ``tmw_router``
     - the saturation of a backlog counter (1 branch)
   * - ``tmw_tgt_input``
     - a head that arrives and is not stored (1 branch)
   * - ``tmw_tgt_ni``
     - the saturation of a pending count (1 branch)

The no-route event of the initiator slots is the gap that matters most: it
is recovery logic that only a refused route reaches, and no unit test
drives it.
