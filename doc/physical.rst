Physical design
===============

We synthesize the blocks at the ASAP7 slow corner and lay out those
that fit the layout flow under the stock OpenROAD-flow-scripts. Both steps
read the one SDC in ``syn/tmw_noc.sdc`` (clocks, port delays and the reset
false paths are described in the build note, section Synthesis). The
program behind each step and its options are listed in ``tools/README.rst``.

Flow
----

``make synth TOP=<top>`` synthesizes ``rtl/<top>.f`` with the RVT libraries
at the SS corner and reports the worst path of each clock. Its slack is
timed with ideal clocks and wires estimated by fan-out.

``make pnr`` takes each block named in ``PNR_TOPS`` through four steps, with
all outputs in ``build/pnr/<top>/``:

#. Synthesis as in ``make synth``, which also writes the inner stages that
   guide the equivalence check.
#. Floorplan, placement, clock tree, timing repair, global and detailed
   routing, fill and GDS merge under OpenROAD-flow-scripts, from
   ``syn/config.mk``, with the synthesized netlist given as
   ``SYNTH_NETLIST_FILES``.
#. A report hook at the end of the flow (``syn/final_checks.tcl``) that
   counts unrouted nets, takes the violations of the detailed router's last
   report, runs a DRC check of the final layout with fill, and times setup
   and hold at both corners on the extracted wires and the propagated clock
   tree. The figures go to ``reports/asap7/<top>/base/6_signoff.rpt``
   together with the worst paths of each clock and corner.
#. An equivalence check of the routed netlist (``6_final.v``) against the
   RTL.

A block passes when no net is unrouted, both DRC counts are zero, setup and
hold slack are not negative at either corner, and the equivalence check
exits with status 0. ``summary.txt`` holds the figures and the run times of
the three steps.

Settings
--------

The layout settings are flow variables in ``syn/config.mk``.

==========================  ================  ==========================================
Variable                    Value             Reason
==========================  ================  ==========================================
``CORNERS``                 ``WC BC``         repair and sign-off at the slow (SS,
                                              0.63 V, 100 C) and fast (FF, 0.77 V,
                                              25 C) corner
``CORNER``                  ``WC``            the slow corner is the primary one
``WC_LIB_FILES``            WC cells, macros  macro libraries join both corners
``BC_LIB_FILES``            BC cells, macros
``CORE_UTILIZATION``        45                room for clock tree and repair buffers
``PLACE_DENSITY``           0.60              platform default
``TNS_END_PERCENT``         100               repair every failing end point
``HOLD_SLACK_MARGIN``       10 ps             margin between estimated and extracted
                                              wires
``MACRO_PLACE_HALO``        2 2               spacing around register-file macros
``GDS_ALLOW_EMPTY``         ``fake.*``        the macros have no GDS of their own
``POST_FINAL_REPORT_TCL``   ``final_checks``  sign-off figures
==========================  ================  ==========================================

The clocks are the stated ones, 2604 ps for the fabric and 1876 ps for
each endpoint clock. Every data port has separate minimum and maximum
delays. There is no timing exception beyond the reset false paths.

Results
-------

The figures below were measured on commit ``a44b53f`` of the repository.
Times are in picoseconds and areas in square micrometres.

Router synthesis
~~~~~~~~~~~~~~~~

Measured by ``make synth TOP=tmw_router``.

=====================================  =========================================
Figure                                 Value
=====================================  =========================================
cells                                  101,010
registers                              25,906
cell area                              14,911.5
worst slack, ``clk`` (SS)              155.9
slack by the layout estimate           9
run time                               18 s
=====================================  =========================================

The worst path is the combinational path from the mirror input
(``mirror_i``) to the event outputs (``events_o``), with 365 ps of logic in
the 20% of the period that its input and output delays leave. Registers take about half of the cell area, most of them
in the input buffers, which are flops.

4x4 mesh synthesis
~~~~~~~~~~~~~~~~~~

Measured by ``make synth TOP=tmw_mesh SYNTH_THREADS=4``. The mesh is the
full 4x4 fabric of sixteen routers and their links, without the tiles.

=====================================  =========================================
Figure                                 Value
=====================================  =========================================
cells                                  1,311,522
registers                              333,111
cell area                              192,801.3
worst slack, ``clk`` (SS)              -130.7
slack by the layout estimate           14
run time                               5 min 6 s (4 threads, 3.1 GB)
=====================================  =========================================

The report misses the clock by 131 ps, while synthesis met it by 14 ps
against its own estimate of the layout. The report times ideal clocks with
wires estimated by fan-out, while the estimate models the wires, clock tree
and port buffers of a layout. The worst path in the report runs in router
(1,2) from the received control code of the south input unit
(``g_input[2].u_input.g_link_rx.ctrl_code_q``) through its SECDED decode,
the VC index and the sum that forms the write address (``write_addr``) into
the flit buffer (``g_input[2].u_input.u_flit_ram.mem``). It has 37 cells,
and about 530 ps of it is the write select, which fans out to 305, 161, 133
and 29 loads.
The router alone meets the clock at synthesis and after layout (below), but
the mesh has not been laid out, so we count its report figure as a miss
until a layout or a pipelined path shows otherwise.

Router layout
~~~~~~~~~~~~~

Measured by ``make pnr`` (``PNR_TOPS=tmw_router``, the default). The router
was laid out whole at 101,010 cells. The die is 186 um by 186 um.

=====================================  =========================================
Figure                                 Value
=====================================  =========================================
cells after layout (no fill or taps)   117,997
cell area after layout                 16,378.8
unrouted nets                          0
detailed router DRC violations         0
final layout DRC violations            0
setup slack, WC                        125.3
hold slack, WC                         45.5
setup slack, BC                        329.9
hold slack, BC                         32.6
equivalence with the RTL               equal (exit 0)
run time, synthesis                    31 s
run time, layout                       471 s
run time, equivalence                  1,883 s
=====================================  =========================================

The worst setup path at both corners is the combinational path from the
mirror input (``mirror_i``) to the event outputs (``events_o``), which has
20% of the period between its input and output delays. The worst hold paths
are a local input into the flit buffer at WC and a buffer read at BC.

The equivalence check compares the routed netlist with the RTL with free
registers. The flit and control RAMs of the input unit are 24 entries deep,
and a read past the end gives x in the RTL, so the check takes such an x as
any value. An earlier run of the check on the router of commit ``1214cf3``
took 191 s, so its run time depends on the load of the machine.

Not run
-------

* Tile and full top. ``make synth TOP=tmw_tile`` and ``make synth
  TOP=tmw_noc`` (the full 4x4 with its tiles) stop before building, on
  commit ``9cc4ba1``, so neither has timing figures and neither has been laid
  out. The RAM wrapper builds every array from flops, and synthesis refuses
  an array past 4,096 bits. The tiles hold arrays of 18,432 bits (the
  retention RAM of the initiator interface), 16,384 bits and 10,240 bits.
  The wrapper must map these to the platform's register-file macros, which
  the layout settings then list in ``ADDITIONAL_LEFS`` and
  ``ADDITIONAL_LIBS``. The top took 21 minutes to reach that stop. The 4x4
  mesh of routers was synthesized (above).
* 2x2 mesh layout. ``tmw_mesh`` supports only the 4x4 mesh of the package,
  so a 2x2 layout would need a second mesh, and we lay out the router alone.
* Gate-level simulation of the synthesized netlist and its start from
  unknown values have not been run.
