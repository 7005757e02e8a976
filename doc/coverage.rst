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

The whole-fabric build
----------------------

The Verilator build of the whole fabric did not finish in 50 minutes before
this work. We found three causes and took the following measures:

* The credit hold of the testbench forces the check bits of a link from a
  continuous assignment that reads the forced link array. Verilator 5.052
  stops on it ("Cannot detect changes on expression of complex type
  VlForceVec") after about five minutes of verilation. The coverage build
  reads a copy of ``tb_top_links.svh`` in which that assignment is an always
  block on both clock edges and the hold settings (see the Makefile).
* Verilator writes one copy of the logic for every instance. With modules
  inlined, the whole fabric became one C++ class of 990 MB in 417 files with
  131,739 coverage points, and with ``-j 3`` Verilator joined the files into
  three units of about 330 MB each. Keeping modules apart cut the C++ to
  about 520 MB. With three units of about 110 MB, each g++ grew past 2 GB in
  its first minute, so ``--output-groups 24`` now gives units of about
  20 MB, which stay under 1.2 GB each.
* At ``-O1`` one unit took 6 to 8 minutes with three jobs on the loaded
  machine, and at ``-O0`` one or two minutes. The model is therefore
  compiled at ``-O0``.
* The token bucket case of the testbench waits on ``ep_clk[src]`` inside a
  fork, with ``src`` local to its task. Verilator evaluates that event at
  every step, also before the task runs, and every test stopped at time 0
  with a null pointer. The coverage build reads a copy in which the wait is a
  call of ``wait_ep``.

Hierarchical verilation does not help here, since every router and tile has
its own ``Tile`` parameter and so no two blocks are alike. A smaller mesh is
not possible at the top either: the register block and the port arrays of
``tmw_noc`` are sized by the mesh of ``tmw_pkg`` and refuse another size.

Build times of the whole-fabric image, measured on the 8-core machine while
it ran other work at a load of 6 (first row) to 39 (the others):

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - build
     - verilation
     - C++ compile
   * - runner options, inlined, line coverage
     - 5.5 min
     - none, stopped on the credit hold
   * - the same with the copied credit hold
     - 14 min
     - stopped, three units of 330 MB
   * - not inlined, per instance, three units
     - 17 min
     - stopped, each g++ past 2 GB
   * - not inlined, per instance, 24 units, ``-O1``
     - 11 min
     - 4 of 48 units in 12 min
   * - the same at ``-O0``
     - 11 min
     - 21 min
   * - the same again, after the fix of the bucket case
     - 20 min
     - 13 min

The verilator process itself needs about 7 minutes of CPU time, so on an
idle machine we expect the image in about 15 minutes with three jobs.

Results
-------

No full run of ``make coverage`` with the whole-fabric tests has been made
yet. The figures below come from two sources, merged and filtered through
the exclusions afterwards:

* one run of the unit, router and formal testbench tests (152 passing) with
  the earlier build options (modules inlined, ``-Os``). The image of
  ``mesh_2x2_reset`` ran past the build limit of 1,800 s on the loaded
  machine and is missing,
* ``top_smoke``, ``top_excl``, ``top_kill_router`` and ``top_reset_first``
  on the whole-fabric image of the last build above, three at a time. All
  four passed on Verilator, in 157 s, 715 s, 669 s and 800 s of wall time on
  the loaded machine (``top_smoke`` is 856 fabric cycles), in under 200 MB
  each. That image predates the testbench's reset change, so they ran with
  every register starting at zero (``+verilator+rand+reset+0``) instead of
  the runner's random values.

===========================================  ===================  ===================
Figure                                       Lines                Branches
===========================================  ===================  ===================
unit tests, per instance, no exclusion       86.6% (3487/4026)    92.5% (4842/5236)
unit tests, per instance, with exclusions    94.8% (3487/3679)    94.0% (4842/5152)
the same and ``top_smoke``                   76.4% (32332/42343)  76.7% (61899/80686)
the same and the four top-level tests        77.2% (32701/42343)  77.4% (62480/80686)
===========================================  ===================  ===================

With the whole fabric in, most points are in its sixteen tiles and routers,
each counted per instance, so four short tests leave the design far below
the requirement, which is not shown met. The four tests hit 15 of the 23
cover points. These 8 are not hit yet, and the other top tests of
``COVERAGE_TOP_TESTS`` are aimed at them (see the test plan in the
verification note): ``cp_config_bypass``, ``cp_copy_behind_window``,
``cp_copy_expired``, ``cp_copy_window_reused``, ``cp_class_switch_xy``,
``cp_link_killed_mid_packet``, ``cp_two_faults_one_row`` and
``cp_restore_under_traffic``.

Gaps
----

Most misses per instance lie in the router units that the router and corner
testbenches hold in many forms: ``tmw_input_unit`` (77 line and 136 branch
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
