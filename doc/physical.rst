Physical design
===============

We synthesize the blocks at the ASAP7 slow corner and lay out those that fit
the layout flow under the stock OpenROAD-flow-scripts. Both steps read the
one SDC in ``syn/tmw_noc.sdc``. Its clocks and port delays are described in
the build note (section Synthesis), and its uncertainty and timing
exceptions below in Settings. The program behind each step and its options
are listed in ``tools/README.rst``.

Flow
----

``make synth TOP=<top>`` synthesizes ``rtl/<top>.f`` with the RVT libraries
at the SS corner and reports the worst path of each clock. Its slack is
timed with ideal clocks and wires estimated by fan-out. Synthesis also sizes
the logic against its own estimate of the layout (wires, clock tree and port
buffers) and prints the slack of that estimate in its log. The tables give
it as the slack by the layout estimate.

``make pnr-block PNR_TOP=<block>`` takes one block through four steps, with
all outputs in ``build/pnr/<block>/``, and ``make pnr`` runs it for each
block named in ``PNR_TOPS``:

#. Synthesis as in ``make synth``, with the block's parameters, which also
   writes the inner stages that guide the equivalence check.
#. Floorplan, placement, clock tree, timing repair, global and detailed
   routing, fill and GDS merge under OpenROAD-flow-scripts, from
   ``syn/config.mk``, with the synthesized netlist given as
   ``SYNTH_NETLIST_FILES``.
#. A report hook at the end of the flow (``syn/final_checks.tcl``) that
   counts unrouted nets, asks whether the design is routed, takes the
   violations of the detailed router's last report, runs a DRC check of the
   final layout with fill, and times setup and hold at both corners on the
   extracted wires and the propagated clock tree. It also counts the cells
   and their area without fill, taps and other physical-only cells. The
   figures go to ``reports/asap7/<module>/base/6_signoff.rpt`` together
   with the worst paths of each clock and corner.
#. An equivalence check of the routed netlist (``6_final.v``) against the
   RTL with the same parameters.

A block passes when no net is unrouted, the design is routed, both DRC
counts are zero, setup and hold slack are not negative at either corner,
and the equivalence check exits with status 0. A missing figure fails the
block. ``summary.txt`` holds the figures and the run times of the three
steps.

The equivalence check leaves the registers free, so they need not pair one
to one, and lets the RTL start in any state. An x of the RTL may take any
value. This matters in the router, whose flit and control buffers are 24
entries deep, so a read past the end gives x in the RTL. The reference
keeps the register-file macros as black boxes, which are compared at their
pins. The check looks for glitches on clocks and resets only as a rough
guard in the router and the mesh, and not at all in the tile. It is no
sign-off of the clock crossings, which the timing exceptions below and the
proofs of the asynchronous FIFO cover (Formal proofs note).

At the fast corner the library of the XOR2 and XNOR2 cells holds an
unconditional A to Y arc beside the two arcs conditioned on B. The
slow-corner cell, which the timer links against, has only the conditioned
arcs, so the timer passes the extra arc by and times the conditioned ones
at both corners.

Blocks
------

Every block is laid out from the same ``syn/config.mk`` and the same SDC.

==================  ==============  =================================  ==========
Block               Module          Parameters                         Clocks
==================  ==============  =================================  ==========
``tmw_router``      ``tmw_router``  defaults (tile 0)                  ``clk_i``
``tmw_mesh_2x2``    ``tmw_mesh``    ``MeshCols=2 MeshRows=2``          ``clk_i``
``tmw_tile``        ``tmw_tile``    defaults (tile 0)                  ``clk_i``,
                                                                       ``ep_clk_i``
==================  ==============  =================================  ==========

The full 4x4 top is far past the size that the flow lays out in reasonable
time (the 4x4 mesh of routers alone synthesizes to 1.4 million cells, see
Results), so we lay it out unit by unit: the router and the tile whole, and
the mesh at the reduced size of 2x2 routers.

The mesh takes its size from the parameters ``MeshCols`` and ``MeshRows``,
which default to ``Cfg.mesh_x`` and ``Cfg.mesh_y`` (the package's 4x4), and
passes the size to its routers in their configuration. The routers keep the
package's tile numbers (y * 4 + x), so the 2x2 mesh holds the routers of
tiles 0, 1, 4 and 5, and its local port y * 2 + x belongs to router (x, y).
Link inputs at the edge of the smaller mesh are tied off as at the edge of
the 4x4.

Settings
--------

The layout settings are flow variables in ``syn/config.mk``, and three
scripts of OpenROAD commands in ``syn/`` that the flow runs at its hooks.

============================  ==================  ==========================================
Variable                      Value               Reason
============================  ==================  ==========================================
``CORNERS``                   ``WC BC``           repair and sign-off at the slow (SS,
                                                  0.63 V, 100 C) and fast (FF, 0.77 V,
                                                  25 C) corner
``CORNER``                    ``WC``              the slow corner is the primary one
``WC_LIB_FILES``              WC cells, macros    macro libraries join both corners
``BC_LIB_FILES``              BC cells, macros
``CORE_UTILIZATION``          45                  room for clock tree and repair buffers
``CORE_ASPECT_RATIO``         1                   square die
``CORE_MARGIN``               2 um                space between the core and the die edge
``PLACE_DENSITY``             0.60                platform default
``TNS_END_PERCENT``           100                 repair every failing end point
``HOLD_SLACK_MARGIN``         10 ps               margin between estimated and extracted
                                                  wires, beyond the clock uncertainty
``SETUP_SLACK_MARGIN``        10 ps               the same for setup
``MACRO_PLACEMENT_TCL``       ``macro_place``     macros in two columns at the core edges,
                                                  pins towards the core, and an M5
                                                  blockage over each pin edge (see Macro
                                                  placement)
``MACRO_ROWS_HALO_X``         5 um                no rows, rails or rail vias in front of
                                                  the macro pins
``MACRO_ROWS_HALO_Y``         2 um                platform default
``MACRO_PLACE_HALO``          10 10               spacing of the macro placer, which has
                                                  no macro left to place
``PRE_IO_PLACEMENT_TCL``      ``io_exclude``      no pins on the edge behind a macro column
``GDS_ALLOW_EMPTY``           ``fake.*``          the macros have no GDS of their own
``POST_FINAL_REPORT_TCL``     ``final_checks``    sign-off figures
============================  ==================  ==========================================

The clocks are the stated ones, 2604 ps for the fabric and 1876 ps for
each endpoint clock. Every data port has separate minimum and maximum
delays.

Clock uncertainty
~~~~~~~~~~~~~~~~~

Every clock has an uncertainty of 50 ps for setup and 20 ps for hold, in
synthesis and in layout. The setup figure is 30 ps of period jitter of the
clock source and 20 ps for the on-chip variation that a sign-off at one
corner without derates leaves out. Jitter does not move the edge that a hold
check compares with, so hold keeps the 20 ps alone. After the clock tree is
built the layout times the real skew, and the uncertainty comes on top of
it. Synthesis times no hold, so the hold figure acts in the layout only.
Neither step adds the uncertainty to the bounds of the crossing paths below.

Timing exceptions
~~~~~~~~~~~~~~~~~

The fabric clock and the endpoint clocks are asynchronous. Every path
between two clocks ends in a synchronizer or in the destination side of a
crossing FIFO (``tmw_cdc_fifo``), and the SDC bounds it by a maximum delay on
the data path alone (``set_max_delay -ignore_clock_latency``), so no crossing
path is left untimed. Neither synthesis nor the layout takes ``set_bus_skew``
or ``set_max_delay -datapath_only``, so the skew of the gray pointers is
bounded through equal maximum delays on their bits. A path that several
lines name takes the most exact one. The SDC finds each crossing FIFO by its
pointer synchronizers (``g_ptr_sync``) and takes its source and destination
clocks from the clock pins of its storage and of its write pointer
synchronizer, so the names hold when a FIFO moves or its pointers gain a
register stage. It stops with an error when a design with more than one
clock holds no such FIFO.

=================================  ==================================  ==================  ==========================================
Exception                          Paths                               Value               Reason
=================================  ==================================  ==================  ==========================================
``set_max_delay``                  every path from one clock to        one period of the   these are the handshake and reset lines
                                   another                             capturing clock     into synchronizers, whose latency the
                                                                                           crossing counts in cycles of that clock
``set_false_path -hold``           every path from one clock to        none                no phase between the edges of two
                                   another                                                 asynchronous clocks is fixed, so a hold
                                                                                           check means nothing, and the
                                                                                           synchronizers take the metastability
``set_max_delay``                  from the storage of a crossing      one destination     an entry is offered only after its write
                                   FIFO (``<fifo>.storage``) to the    period (1876 ps     pointer has passed both synchronizer
                                   destination clock                   into ``ep_clk``,    flops of the destination, so the first
                                                                       2604 ps into        edge that can take it comes more than one
                                                                       ``clk``)            destination period after the write
                                                                                           (Clock and width conversion note,
                                                                                           Asynchronous FIFO)
``set_max_delay``                  into the first flop of each gray    half the shorter    a pointer changes one bit per source
                                   pointer synchronizer                period (938 ps      edge, so its bits must arrive within one
                                   (``<fifo>.g_ptr_sync[i]``           between ``clk``     source period of each other, and equal
                                   ``.u_wptr_sync.meta`` and           and ``ep_clk``)     bounds under half a period keep their
                                   ``.u_rptr_sync.meta``)                                  skew below that
``set_false_path``                 ``rst_ni`` into ``u_rst_sync``      none                the port feeds only its reset
                                   (top), ``ep_rst_ni`` into                               synchronizer, which releases the reset
                                   ``u_ep_rst_sync`` (tile, and each                       on its own clock
                                   tile of the top)
=================================  ==================================  ==================  ==========================================

In the router, the mesh and the tile no synchronizer sits behind
``rst_ni``, which reaches the asynchronous clears directly. Its release is
timed there as an input of the fabric clock with the port delays of every
input, so the recovery and removal checks of every register it clears are
in the figures. Paths from ``rst_ni`` of the tile to the reset synchronizers
of the endpoint side are crossing paths and take the first line of the
table. The setup and hold figures of synthesis and of the sign-off include
all these checks.

Naming the storage of the crossing FIFOs in the constraints keeps synthesis
from joining equal storage bits, so the tile keeps a few hundred registers
that it could otherwise share.

Port budgets
~~~~~~~~~~~~

A port's delay is the share of the period that the logic beyond it takes.
By default that is 40% for the maximum, because the far side of a port is
unknown to the block. Where the driver of an input is known, its maximum
delay is the share that this driver takes, so that a block run does not
spend its own time on a margin that the neighbour never uses.

The minimum delay is 5% of the period at every input and -5% at every
output. A block takes its inputs to hold for 5% of the period after the
edge, and that time covers its hold and the skew between its clock tree and
that of the driver. The output minimum of -5% makes the driving block check
that it gives the receiver this time. At the boundary between two blocks
(the tile and the router, or two routers) the two checks together cover the
hold of every path: the driver's that its output holds for 5% of the period,
and the receiver's that 5% is enough. The output check counts the clock tree
of the driving block in the arrival, as the receiver's input delay assumes.

=====================================  ======  ==========================================
Inputs                                 Share   Driver
=====================================  ======  ==========================================
tile ``local_out_i``,                  10%     router registers (``local_ctrl_q``,
``local_in_credit_i``, ``dr_i``,               ``local_flit_q``, ``local_credit_q``,
``local_dead_i``; NI ``ej_i``,                 ``dr_q``, ``router_dead_q``) and the wire
``inj_credit_i``, ``dr_i``,                    from the router to the tile
``local_dead_i``
initiator NI ``axi_req_i``,            15%     read multiplexer of a crossing FIFO of
target NI ``axi_rsp_i``                        eight entries, and its empty and full
                                               compares, after the pointer registers
every other input                      40%     unknown or long logic beyond the port
=====================================  ======  ==========================================

The minimum share stays at 5% for every input, since it also stands for the
clock tree of the driving block, which the ideal clock at the port leaves
out. The tile's outputs to the router keep 40%, because the router decodes
the local flit and adds the returned credits before its registers. Inside
the tile and the top these paths are timed from register to register, so
those runs check the budgets.

The AXI ports keep the default shares on both sides, because the master or
slave beyond them is not part of the design. An output budget of 40%
(750 ps of the endpoint period) leaves the slave time for a decode or a
multiplexer before its input registers, which is what an AXI slave that
registers its inputs needs. The tile spends the other 60% on its own logic:

* AW and AR of every target port and WVALID leave the register slices of the
  port (Clock and width conversion note, Target port slices), so the tile's
  side of these paths is a clock to output delay. The W payload adds a select
  of the two entries of its slice.
* B and R pass the slices, so ``b_ready`` and ``r_ready`` towards the slave
  come from the downsizer, upsizer or crossing behind the slice, through
  the gate of the slice's cut answers.
* The responses towards the masters (``ini64_rsp_o`` and the like) leave
  the initiator crossing and the converters without a slice. The worst
  endpoint path of the tile layout is one of them (Results, Layouts).

A master or slave that needs more than 40% of the endpoint period beyond
the port is not covered by the tile's timing.

Macro placement
~~~~~~~~~~~~~~~

A ``fakeregfile_128x64`` keeps all 210 signal pins on M4 along its west
edge, 24 nm deep and one every three M4 tracks, and blocks M1 to M4 over the
rest of its outline. Its own M4 supply stripes start 48 nm inside the edge,
between the pins. A pin can therefore only be left westward on M4 and then
taken up to M5 or down to M3 within a few microns, so the ground in front
of the pin edge must be free. The settings keep it free:

* ``syn/macro_place.tcl`` places the macros by hand in two columns at the
  left and right core edges, the macros of one NI in one column, with the
  pin edge towards the core (MY on the left, R0 on the right). No pin edge
  faces another macro or the die edge, because such a channel would have
  to carry every wire of the pin column and nothing else.
* Each macro's origin lies on the M4 pitch, so every pin sits on an M4
  track.
* The platform grid runs M5 straps (a VSS and a VDD strap, 0.312 um in all)
  every 5.4 um across the whole die, macros included, and connects them to
  the M4 supply stripes of each macro they cross. A strap pair over a pin
  column would block the M5 via of every pin below it, so a column moves
  away from the core edge until its pin edge is 1.5 um or more from the
  nearest pair.
* Rows stop 5 um from a macro (``MACRO_ROWS_HALO_X``), so the strip in
  front of the pins holds no cells, no M1 and M2 rails and no rail vias up
  to M5, whose M3 and M4 landings would block the escape tracks.
* An M5 routing blockage over each pin edge, from 0.1 um inside the macro
  to 0.3 um past it, makes the router leave every pin on M4 and take it up
  or down outside the macro. A via straight up from the pin has an M4 pad
  46 nm wide, which reaches 11 nm into the macro and comes within 13 nm of
  a supply stripe in line with the pin (the rule is 24 nm), and the M5 pads
  of one pin column would stack on one M5 track. This is the only blockage
  we add.
* The pin edges of both columns lie on the same M3 track phase (x modulo
  0.144 um, where the M3 and M5 tracks repeat together), with the nearest
  M3 track 9 nm outside the pin edge. An M4 wire that ends on that track
  overlaps the pin by 3 nm, and its corner stays 0.04 um from the corner of
  a supply stripe in line with the pin (the corner rule of M4). A track
  3 nm outside the edge gives an overlap of 9 nm, which breaks that rule.
* ``syn/io_exclude.tcl`` keeps the pins of the block off the die edge
  behind a column, where M4 and the layers below it are blocked.

The routing layers stay at the platform's M2 to M7.

RAM macros
----------

``tmw_ram_1r1w`` keeps arrays of up to 4,096 bits in flops and maps larger
ones onto the platform's one-read one-write register files. It tiles the
array by depth and width in the macro size of least total area (areas from
the macro libraries) and ties the unused data bits low.

==========================  =========  ======  ===============================
RAM                         Size       Bits    Mapping
==========================  =========  ======  ===============================
initiator NI, retention     128 x 144  18,432  3 ``fakeregfile_128x64``, 48
                                               bits tied low
initiator NI, reorder       128 x 128  16,384  2 ``fakeregfile_128x64``
target NI, read assembly    128 x 128  16,384  2 ``fakeregfile_128x64``
target NI, window           512 x 20   10,240  4 rows of ``fakeregfile_128x64``,
                                               44 bits tied low
router, flit buffer         24 x 160   3,840   flops
router, control buffer      24 x 19    456     flops
==========================  =========  ======  ===============================

By area the read assembly buffer takes two 128x64 macros (550 um2) rather
than four 64x64 (917 um2), and the window four 128x64 (1,101 um2) rather than
sixteen 32x46 (1,319 um2). The retention RAM keeps its strobes in the
macros. A tile therefore holds 11 macros, 5 in the initiator NI and 6 in the
target NI.

The wrapper keeps the behaviour of the flop array: the word comes one cycle
after ``read_i``, holds while ``read_i`` is low, and a read and a write of one
address in one cycle read the old word. The macro libraries define only the
word of a read, one edge after it, so the wrapper relies on nothing else:

* Each write waits one cycle in a write buffer before it reaches the macros.
  A read of the buffered address takes the buffered word and leaves the
  macros unread, so they never read and write one address in one cycle.
* A hold register takes the macro word in the cycle after the read, and the
  output switches to it while ``read_i`` stays low.
* Both clock pins take ``clk_i``, and ``wmask_in`` is tied high. The platform
  states no mask polarity. We take high as write, as in the fakeram
  generator's models.

This costs about twice the width in flops per RAM and adds the address
compare to the read enable path. The macros' clock to data delay is 218 ps,
their setup time 50 ps and their hold time 50 ps, at the one typical corner
of their libraries, which the layout uses at both corners.

The simulation models are our own, in ``rtl/macros/``: one module per macro
with the name and pins of its LEF and library (``rtl/macros/fakeregfile_*.sv``)
around one behavioural model (``tmw_regfile_model.sv``). It gives x in a cycle
without a read and for a read of the word being written, and asserts that
the latter never happens. The platform's own Verilog of the 128x64 and 64x64
macros has one address port, unlike their LEF and library, and is not used.
``rtl/macros/models.f`` lists the models, and every shipped list that holds
the wrapper includes it, so simulation, lint and the elaboration check read
them. Its first line, ``// simulation only``, makes synthesis skip it and take
the macros as cells of their libraries. ``syn/macros.mk`` names the macros.
Synthesis reads their libraries after the cell libraries, and the layout
settings list their LEFs in ``ADDITIONAL_LEFS`` and libraries in
``ADDITIONAL_LIBS``. The equivalence step of ``make pnr`` keeps the macro
models as black boxes in its reference.

``dv/unit/ram`` checks the wrapper at ten sizes (flops, each macro size, depth
and width tiling, a depth that is no multiple of the macro's and an address
narrower than the macro's) against a behavioural model under random traffic
(tests ``ram_random_s1`` to ``ram_random_s3``).

Hold buffers
------------

The minimum input delay of 5% is taken against the ideal clock edge at the
port, while the capturing registers see the propagated clock tree (about
290 ps at WC in the router). An input path with little logic therefore needs
about the tree latency in added delay, and hold repair adds it as buffers.
A buffer costs about twice as much delay at WC as at BC, and the buffers
stay on the setup path of the input, where they can take most of the time
that the input budget leaves (Results, Layouts).

Inside the tile and the top the driver of an input sits behind a clock tree
of about the same latency, so the real minimum arrival is later than the SDC
states. We leave the minimum delays as they are, because a later minimum
arrival eases a hold check and must follow from the clock tree of the
driving block once the blocks are placed together. The cost is area, and
setup time on the input paths, not a miss. The output minimum delay of -5%
(Port budgets) has each driving block confirm that its outputs hold for
that share of the period.

Gate-level simulation
---------------------

``make gate`` synthesizes each block of ``GATE_BLOCKS`` as ``make synth`` does
(``make gate-netlists``) and runs the tests of ``dv/gate/tests.txt`` on the
netlists in the simulator (``make gate-run``), with the cell models of the
platform and no delays. Every register starts unknown. The blocks are the
router, built once for each of the sixteen tiles, the 4x4 mesh and the tile
of tile 0. Each netlist module is renamed ``<block>_netlist``, and a stand-in
in ``dv/gate`` with the name, parameters and ports of the RTL module holds
it, so the RTL testbenches run on it unchanged. The router stand-in picks the
netlist of its tile. The tile stand-in holds the netlist at tile 0 and the
RTL of the tile at the other fifteen, under the name ``tmw_tile_rtl``, a
copy of ``rtl/tmw_tile.sv`` that ``make gate-run`` makes in
``build/gate/rtl/``. The stand-ins stop elaboration at a configuration that
the netlists were not built for. The register-file macros of the tile
netlist run on the project's own models in ``rtl/macros/``, which every list
that holds a tile reads.

=========================  ============================  ====================================
Run                        Design                        Check
=========================  ============================  ====================================
``gate_router_*``          router netlist of tile 0      thirteen tests of the router
                                                         testbench at tile 0 (random traffic,
                                                         credits, kills, faults, config
                                                         flits, time-outs)
``gate_router_reset``      router netlist of tile 0      control outputs known after reset
``gate_mesh_reset``        4x4 mesh netlist              control outputs known after reset,
                                                         no port dead, domain registers at
                                                         their edge distances
``gate_top_smoke``         RTL top, every router a       top-level smoke test
                           netlist
``gate_tile_reset``        tile netlist of tile 0        control outputs known after reset
                                                         and after a second endpoint reset
``gate_top_tile_smoke``    RTL top, the tile of tile 0   top-level smoke test
                           a netlist
=========================  ============================  ====================================

The reset checks hold the reset for 4 cycles from time 0 and then check in
every cycle that no control output holds an unknown value, for 400 cycles on
the router and 300 on the mesh. Control outputs are all outputs except the
flit fields of the link and local outputs, which carry data. The local flit
is checked whenever its control word is valid. On the router the live
neighbours send idle words with heartbeats for 200 cycles and then fall
silent, so the check also covers the heartbeat time-out and the fault
manager, and the live ports must be dead by the end. After the live phase
every port of the router must also report its VCs empty (``vcs_empty_o``).

The tile reset check holds both resets from time 0 and releases the fabric
reset after 4 cycles and the endpoint reset after 6 cycles of the endpoint
clock, which runs unrelated to the fabric clock. It then checks for 300
fabric cycles, asserts the endpoint reset again for 5 of its cycles, and
checks 200 more. The router, the endpoints and the control inputs are idle
at the reset values of the register block. Control outputs are the AXI
handshake bits, the local control word, the credits and the event flags,
each checked at every edge of its own clock. Payloads (AXI channels, the
local flit, the sequence number and address of an event) are checked beside
their valid bit. The same check runs on the RTL of the tile in the regular
test list (``tile_reset``), and that of the mesh on the RTL of the 2x2 mesh
(``mesh_2x2_reset``), where it shows that the routers of the smaller mesh
take its edges.

Each check was seen to fail on a copy of a netlist with a planted fault,
made on netlists before the release and not made again on its netlists:

* both router reset checks, where one register of the fault manager lost
  its reset, and the VC check, where ``vcs_empty_o[0]`` was tied low,
* the tile reset check, where the write count of the initiator crossing
  (``u_ini_cdc.g_initiator.write_total_q[0]``) lost its reset
  (``ini64_rsp_o`` handshake unknown from cycle 8),
* the smoke test on the tile netlist, where bit 6 of the read data at the
  initiator port of tile 0 was inverted (the scoreboard saw 0x53 for 0x13).

The tile reset check did not catch a copy in which the flush flag of the
same crossing (``flush_q``) lost its set. An idle bench sees only a register
whose unknown value lasts and reaches an output, so it is no proof that
every register is reset. A simulation without delays does not see a miss of
the clock either.

Results
-------

The layouts of the router and the 2x2 mesh, the syntheses of the routers,
the 4x4 mesh and the tiles, and the gate-level runs ran on commit
``2355b5e``. The tile layout ran on commit ``e40ed6e`` and the NI syntheses
on ``be3112a``, and the tile and both NIs have the same RTL on all three
commits: ``git diff --stat e40ed6e 2355b5e -- rtl/`` lists only
``tmw_arbiter.sv``, ``tmw_err_mgr.sv``, ``tmw_output_unit.sv``,
``tmw_regs.sv``, ``tmw_sw_alloc.sv`` and ``tmw_vc_alloc.sv``, none of which
``rtl/tmw_tile.f`` names. The SDC, the layout settings in ``syn/``,
``tools/`` and the synthesis and layout targets of the ``Makefile`` are the
same on these commits. The 4x4 top ran on ``2355b5e`` too. Commit ``a98db65``
changes only how the allocators write their vectors, and ``make synth`` of
the sixteen routers and of ``tmw_mesh`` gives netlists byte-identical to
those of ``2355b5e``. Times are in picoseconds and areas in square
micrometres.

Router synthesis
~~~~~~~~~~~~~~~~

The router differs by tile in its edge ports and route units. The netlists
of ``make gate-netlists``, run as part of ``make -j2 gate SYNTH_THREADS=2
JOBS=2``, are ``make synth TOP=tmw_router SYNTH_PARAMS="Tile=<t>"`` for each
tile, and their reports give the figures below. Each took 10 to 15 s. The
synthesis step of ``make pnr-block PNR_TOP=tmw_router`` gave the figures of
tile 0 again.

====  =========  =========  =========  ===========  ========  ========================================
Tile  Cells      Registers  Cell area  Worst slack  Layout    Worst path
                                       (``clk``)    estimate
====  =========  =========  =========  ===========  ========  ========================================
0     111,771    27,812     16,324.7   +208.5       17        input 3 control code to its flit buffer
1     112,404    27,861     16,440.0   +67.8        13        input 3 take register to ``status_o[5]``
2     112,467    27,861     16,427.0   +183.8       25        input 1 take register to ``status_o[5]``
3     111,584    27,810     16,348.9   +57.7        2         input 1 control code to its flit buffer
4     113,011    27,902     16,486.8   +181.5       13        input 4 take register to ``status_o[5]``
5     113,707    27,952     16,573.8   +117.8       7         input 2 take register to ``status_o[5]``
6     113,605    27,952     16,575.6   +247.1       6         input 4 take register to ``status_o[5]``
7     112,932    27,899     16,490.0   +116.7       10        input 0 take register to ``status_o[5]``
8     113,093    27,902     16,491.8   +86.5        15        input 1 take register to ``status_o[5]``
9     113,496    27,952     16,552.7   +213.5       9         local input flit to the write stage of
                                                              its control buffer
10    113,492    27,952     16,554.9   +161.2       3         input 4 take register to ``status_o[5]``
11    114,825    27,899     16,569.8   +153.6       1         input 2 flit code to its control buffer
12    113,538    27,810     16,420.3   +118.3       2         input 0 flit code to its control buffer
13    112,394    27,857     16,440.6   +51.7        7         input 3 take register to ``status_o[5]``
14    112,637    27,858     16,461.2   +151.9       6         input 0 take register to ``status_o[5]``
15    111,546    27,809     16,328.2   +172.9       7         input 1 flit code to its control buffer
====  =========  =========  =========  ===========  ========  ========================================

Every tile meets the clock, and the total negative slack is zero in each. A
take register is ``take_behind_q`` or ``take_written_q`` of the input unit,
and ``status_o[5]`` is the empty flag of the local port's VCs
(``vcs_empty[4]``), which has the output budget of 40%. The control and
flit codes are the received link words of an input
(``g_link_rx.ctrl_code_q`` and ``flit_code_q``), and in tile 9 the path
starts at the local input (``local_in_i[120]``, with the input delay of
40%) and ends in the write stage of the control buffer
(``g_input[4].u_input.g_write_late.pend_ctrl_q[2]``). The least margin,
tile 13, runs from a take register of the west input
(``g_input[3].u_input.take_behind_q[1]``) through 16 cells to
``status_o[5]``. In every tile the latest path of the layout estimate ends
in ``status_o[5]``, from a take register or (tile 6) the restore register
of the router (``restore_q``). The estimate meets by 1 to 25 ps, by 1 ps in
tile 11 (from ``g_input[1].u_input.take_behind_q[2]``). In the router
layout the worst setup path at WC runs from the credit input of the south
link into the credit count of output 2 and meets by 144.4 ps, and
``status_o[5]`` is the worst at BC (Layouts).

4x4 mesh synthesis
~~~~~~~~~~~~~~~~~~

The same ``make gate-netlists`` run synthesized the 4x4 mesh, the full
fabric of sixteen routers and their links without the tiles, as ``make synth
TOP=tmw_mesh``, in 155 s.

=====================================  =========================================
Figure                                 Value
=====================================  =========================================
cells                                  1,451,254
registers                              360,226
cell area                              212,313.3
worst slack, ``clk`` (SS)              +70.3
total negative slack                   0
slack by the layout estimate           30
=====================================  =========================================

The worst path runs in router (2,2) from the received flit code of the west
input (``g_input[3].u_input.g_link_rx.flit_code_q[148]``) through 32 cells
into the control buffer of that input. The estimate's latest path runs in
router (1,2) from a dead flop of the fault manager
(``u_fault_mgr.port_dead_q[3]``) into ``status_o[284]``, the empty flag of
that router's local VCs. The 4x4 mesh has not been laid out.

Layouts
~~~~~~~

``make pnr-block PNR_TOP=<block>`` gave the figures below, on commit
``2355b5e`` for the router and the 2x2 mesh and on commit ``e40ed6e`` for
the tile, whose RTL is the same on both (Results). Each block passed. The
synthesis figures are those of the block's first step.

=======================================  ==================  ==================  ====================
Figure                                   ``tmw_router``      ``tmw_mesh_2x2``    ``tmw_tile``
=======================================  ==================  ==================  ====================
commit                                   ``2355b5e``         ``2355b5e``         ``e40ed6e``
synthesis cells                          111,771             267,189             256,857, of them
                                                                                 11 macros
synthesis registers                      27,812              68,378              49,790
synthesis worst slack (SS)               +208.5              +139.7              +68.3 at ``clk``,
                                                                                 +165.2 at
                                                                                 ``ep_clk``
synthesis slack by the layout estimate   17                  2                   21
die (um)                                 194.465 x 194.465   298.990 x 298.990   305.769 x 305.769
cells after layout (no fill or taps)     135,864             324,010             293,913
cell area after layout                   18,511.9            43,939.7            44,118.2
hold buffers added                       15,111              40,241              13,368
unrouted nets                            0                   0                   0
design routed                            yes                 yes                 yes
detailed router DRC violations           0                   0                   0
final layout DRC violations              0                   0                   0
setup slack, WC                          +144.4              +217.5              +176.2
hold slack, WC                           +55.7               +34.6               +44.6
setup slack, BC                          +832.0              +866.5              +546.3
hold slack, BC                           +12.1               +8.6                +7.0
equivalence with the RTL                 equal (exit 0)      equal (exit 0)      equal (exit 0),
                                                                                 11 macros compared
                                                                                 at their pins
run time, synthesis (s)                  22                  76                  116
run time, layout (s)                     263                 387                 1,156
run time, equivalence (s)                122                 162                 364
=======================================  ==================  ==================  ====================

The router and the 2x2 mesh were laid out whole. The tile was laid out whole
with its 11 macros, the 6 of the target NI in the left column and the 5 of
the initiator NI in the right one. Hold repair added its buffers after the
clock tree and again after global routing (13,736 and 1,375 in the router,
36,925 and 3,316 in the mesh, 8,739 and 4,594 in the tile, which also took
35 in the floorplan step).

Router. The worst setup path at WC runs from the credit input of the south
link (``bwd_i[17]``, with the input delay of 40%) into the credit count of
output 2 (``g_output[2].u_output.count_q[8]``). Of its 1,626.6 ps after the
input delay, 801.1 ps are 25 hold buffers. At BC the worst setup path runs
from a take register of the west input
(``g_input[3].u_input.take_behind_q[3]``) to ``status_o[5]``, against the
output budget of 40%. The worst hold path at both corners runs in the south
input from a bit of its stored entry fields
(``g_input[2].u_input.entry_q[149]``) through two gates into the fields of
the entry behind the front (``behind_q[29]``), with 55.7 ps at WC and
12.1 ps at BC. The release of ``rst_ni`` has 837.2 ps of recovery slack at
WC (into the mirror code register of output 1,
``g_output[1].u_output.g_link.mirror_code_q[3]``) and 85.0 ps of removal
slack at BC (into an age counter of the switch allocator,
``u_sw_alloc.age_q[118]``).

2x2 mesh. The worst setup path at WC runs from the local input of router
(1,1) (``local_in_i[710]``, with the input delay of 40%) into the VC
register of its local input unit (``g_input[4].u_input.packet_vc_q[0]``).
Of its 1,593.1 ps after the input delay, 1,061.3 ps are 33 hold buffers. At
BC the worst setup path runs from a take register of the local input of
router (0,1) to ``status_o[67]``, the empty flag of that router's local
VCs. The worst hold paths at both corners are links between routers (0,0)
and (0,1), from the flit code register of an output through one inverter
into the received flit code of the facing input: at WC from the south
output of router (0,1) into the north input of router (0,0), at BC 8.6 ps
from the north output of router (0,0)
(``g_output[0].u_output.g_link.flit_code_q[133]``) into the south input of
router (0,1). The release of ``rst_ni`` has 626.3 ps of recovery slack at
WC (into the credit code register of the west input of router (1,0)) and
81.4 ps of removal slack at BC (into an ownership flop of the VC allocator
of router (0,0), ``u_vc_alloc.busy_q[5]``).

Tile. The worst setup path at WC is an endpoint path, from the response
input of the 64-bit target port (``tgt64_rsp_i[85]``, with the input delay
of 40%) into the spare entry of the B slice of the target downsizer
(``g_tgt_down.u_downsize.u_b_slice.spare_data_q[3]``). Of its 1,134.1 ps
after the input delay, 603.5 ps are 19 hold buffers. The worst ``clk``
setup path at WC has 451.0 ps, from the local port of the router
(``local_out_i[41]``, input delay of 10%) into the owed credit count of the
target NI's input unit (``u_tgt_ni.u_input.g_vc[1].owed_q[2]``). The setup
figure at BC is a crossing path, the release of ``rst_ni`` into the far
reset synchronizer of the initiator crossing
(``u_ini_cdc.u_slv_down.u_far_rst_sync``) on ``ep_clk``, which has 546.3 ps
against its bound of one endpoint period after the input delay of 1,041.6 ps
(276.9 ps at WC). The crossing paths under a data bound meet it by
736.5 ps or more at WC, the worst being a gray pointer bit of the initiator
crossing's AR FIFO into its first synchronizer flop against 938 ps. The
worst hold path at BC is 7.0 ps, from the write buffer of the retention RAM
(``u_ini_ni.u_retain_ram.g_macros.pend_valid_q``) through one inverter into
the write enable of a macro, against the macro's hold time of 50 ps. At BC
the worst ``ep_clk`` hold path is 9.3 ps, between the two flops of the
request synchronizer of the target crossing's AW FIFO.

The hold slack at BC is the smallest margin of every layout, 7.0 to
12.1 ps on paths of one or two gates, with the 20 ps of hold uncertainty
counted. In the mesh and the tile it lies below the 10 ps that hold repair
aims for on estimated wires. The macro's hold time comes from a library of
one typical corner.

Tile synthesis
~~~~~~~~~~~~~~

Tile 0 was synthesized on commit ``2355b5e`` as part of ``make -j2 gate
SYNTH_THREADS=2 JOBS=2`` (``make synth TOP=tmw_tile``, 62 s). Its seven
figures below equal those of the same synthesis on commit ``e40ed6e`` and
of the synthesis step of ``make pnr-block PNR_TOP=tmw_tile`` on that commit
(Layouts). The other columns come from ``make synth TOP=tmw_tile
SYNTH_PARAMS="Tile=N" SYNTH_THREADS=2`` on commit ``2355b5e``. Tile 0 has
64-bit initiator and target ports, tile 2 a 64-bit initiator and a 128-bit
target port, tile 4 a 128-bit initiator and a 256-bit target port, tile 12
a 256-bit initiator and a 64-bit target port, and tile 13 a 256-bit
initiator and a 128-bit target port.

=====================================  ============  ============  ============  ============  ============
Figure                                 tile 0        tile 2        tile 4        tile 12       tile 13
=====================================  ============  ============  ============  ============  ============
cells, of them 11 macros               256,857       237,129       242,549       273,099       252,912
registers                              49,790        44,767        46,766        54,015        48,981
cell area                              40,917.3      37,829.8      38,906.6      43,310.6      40,266.7
worst slack, ``clk`` (SS)              +68.3         +91.6         +103.4        +166.4        +163.3
worst slack, ``ep_clk`` (SS)           +165.2        +242.1        +214.4        +140.1        +247.3
total negative slack                   0             0             0             0             0
slack by the layout estimate           21            3             2             4             47
=====================================  ============  ============  ============  ============  ============

Every clock meets. The worst ``clk`` path lies in the initiator NI in tiles
0, 2, 4 and 13 and in the target NI in tile 12:

* from a write head of the reorder release
  (``u_ini_ni.u_reorder.u_release.wr_head_q``) into a span flag of the
  destination table (``u_ini_ni.u_dest.span_ok_q``) in tiles 0 and 4, the
  same path as in the lone NI, where it has 159.1 ps (NI synthesis), and
  into the slot table (``u_ini_ni.u_slots.slot_q[2037]``) in tile 13,
* from the slot table into the outstanding read count of the QoS unit
  (``u_ini_ni.u_qos.reads_down_q[2]``) in tile 2,
* from the read pointer of a VC of the target NI's input unit
  (``u_tgt_ni.u_input.g_vc[1].rd_hot_q[1]``) into the owed credit count of
  another (``g_vc[0].owed_q[1]``) in tile 12.

The worst ``ep_clk`` paths run from the R slice of the target downsizer
into ``r_final_q`` (tile 0), within the open IDs of the 256-bit target
port's slice (``g_tgt_up.u_port_slice.g_open[0].u_open_ids``, from
``issue_id_q[6]`` into ``lane_valid_q[26]``, tile 4), from
the write pointer synchronizer of the target crossing's W FIFO into that
FIFO's head register (tile 2) and into the W piece queue of the target
downsizer (tile 12), and from the request input of the 256-bit initiator
port (``ini256_req_i[18]``, with the input delay of 40%) into the AR FIFO
of the initiator crossing (tile 13). The latest path of the layout
estimate ends in the owed credit count of the target NI's input unit
(tiles 0 and 2), in the injector of the initiator NI (tile 12) and in the
response output of the initiator port, from the initiator crossing
(``ini128_rsp_o``, tile 4) and from the R slice of the initiator downsizer
(``ini256_rsp_o``, tile 13).

A tile inside the top is timed with heavier nets than alone. Synthesis
estimates the wire of every net from the cell area of the whole design, and
it builds each kept block again inside the top (4x4 top synthesis).

NI synthesis
~~~~~~~~~~~~

``make synth TOP=tmw_ini_ni SYNTH_THREADS=2`` and ``make synth
TOP=tmw_tgt_ni SYNTH_THREADS=2`` gave the figures below on commit
``be3112a``. Alone, each NI times its AXI side on the fabric clock with the
budgets of Port budgets.

=====================================  ====================  ====================
Figure                                 initiator NI          target NI
=====================================  ====================  ====================
cells                                  111,545, of them 5    65,714, of them 6
                                       macros                macros
registers                              15,456                14,657
cell area                              17,043.5, of it       11,734.1, of it
                                       1,375.9 in macros     1,651.1 in macros
worst slack, ``clk`` (SS)              +159.1                +58.0
total negative slack                   0                     0
slack by the layout estimate           8                     1
=====================================  ====================  ====================

The worst path of the initiator NI runs from a write head of the reorder
release (``u_reorder.u_release.wr_head_q[0]``) through 35 cells into a span
flag of the destination table (``u_dest.span_ok_q[3]``). The worst path of
the target NI runs from the work register of the filter
(``u_filter.w_q[125]``) through 34 cells into the owed credit count of a VC
of the input unit (``u_input.g_vc[1].owed_q[1]``), and its layout estimate
meets by 1 ps on a path into the same count. Neither worst path starts at a
port. Neither NI was laid out alone.

Gate-level runs
~~~~~~~~~~~~~~~

``make -j2 gate SYNTH_THREADS=2 JOBS=2`` on commit ``2355b5e`` built the 18
netlists in 216 s of wall time (the mesh 155 s, the tile 62 s and each
router 10 to 15 s) and ran the 18 runs of ``dv/gate/tests.txt`` in 90 s.
All 18 passed.

=========================  ========  ==========  ============================================
Run                        Result    Time (s)    Seen in the log
=========================  ========  ==========  ============================================
``gate_router_*``          13 of 13  0.4 to 2.1  ``gate_router_perf``: 4 cycles a hop, 3 from
(13 tests)                 pass                  the local input to the link, 4 from the link
                                                 to the local output, 1.000 flit per cycle
                                                 on one VC, as the testbench expects
``gate_router_reset``      pass      1.1         400 cycles checked
``gate_mesh_reset``        pass      3.9         300 cycles checked on the 4x4 mesh
``gate_tile_reset``        pass      1.4         500 fabric cycles checked
``gate_top_smoke``         pass      49.9        544 of 544 transactions completed (512
                                                 OKAY, 32 DECERR), 256 reads and 16,384
                                                 bytes compared, none unknown
``gate_top_tile_smoke``    pass      29.9        the same counts as ``gate_top_smoke``
=========================  ========  ==========  ============================================

4x4 top synthesis
~~~~~~~~~~~~~~~~~

Built flat, the full top needs more than the 24 GB of this machine. Two runs
of ``make synth TOP=tmw_noc`` on commit ``e0374dd`` were killed by the
kernel for want of memory while still in word-level optimisation, after
678 s at 16.6 GB (``SYNTH_THREADS=2``, beside other jobs) and after 346 s at
24.0 GB (``SYNTH_THREADS=4``).

We therefore synthesize the top with every tile and router built apart, as
``SYNTH_KEEP="tmw_tile tmw_router" make synth TOP=tmw_noc SYNTH_THREADS=2``.
In this mode synthesis gives no slack for paths that cross a kept border,
and the false path of each tile's ``ep_rst_ni`` into its reset synchronizer
finds no cell, so the report fails on that constraint line.

On commit ``2355b5e`` the run took 1,033 s of wall time and 9.6 GB of
memory beside other jobs. It misses the fabric clock and the endpoint
clocks of tiles 4, 7 and 11.

=====================================  =========================================
Figure                                 Value
=====================================  =========================================
cells                                  5,661,053
registers                              1,204,806
cell area                              893,590.4
worst slack, ``clk`` (SS)              -140.5
total negative slack                   -88,681.1
slack by the layout estimate           -62
=====================================  =========================================

The worst ``clk`` path lies in the initiator NI of tile 8, from the slot
table (``u_ini_ni.u_slots.slot_q[128]``) through 35 cells into a span flag
of the destination table (``u_ini_ni.u_dest.span_ok_q[6]``), the endpoint
of the worst path of tile 0 alone (Tile synthesis). The next, -125.4 ps,
runs in the initiator NI of tile 9 from the reorder unit's offer register
into the slot table. In the routers the worst path has -80.7 ps, in router
(2,1) from a take register of the west input into the credit word that
input sends back on its link (``g_input[3].u_input.g_link_tx.credit_code_q``),
and every path into a credit count of an output unit or an ownership flop
of the VC allocator has more than -75.4 ps. The router figures come from a
run of the same synthesis with a longer report (the 400 worst endpoints),
made outside the make targets; its timing section equals that of the make
run line for line. The endpoint clocks:

=============  ===========  ==================================================
Clock          Slack (ps)   Worst path
=============  ===========  ==================================================
``ep_clk_0``   +83.7        target downsizer ``r_final_q``
``ep_clk_1``   +208.7       open IDs of the target crossing
``ep_clk_2``   +157.0       open IDs of the target crossing
``ep_clk_3``   +137.2       target downsizer ``r_buffer_q``
``ep_clk_4``   -58.8        target upsizer ``r_end_q``
``ep_clk_5``   +156.8       output ``ini128_rsp_o``
``ep_clk_6``   +150.4       output ``ini128_rsp_o``
``ep_clk_7``   -2.6         target upsizer read queue ``lane_second_q``
``ep_clk_8``   +132.9       output ``ini128_rsp_o``
``ep_clk_9``   +190.6       output ``ini128_rsp_o``
``ep_clk_10``  +193.8       output ``ini128_rsp_o``
``ep_clk_11``  -42.3        target upsizer read queue ``lane_data_q``
``ep_clk_12``  +84.4        output ``ini256_rsp_o``
``ep_clk_13``  +45.7        output ``ini256_rsp_o``
``ep_clk_14``  +22.2        output ``ini256_rsp_o``
``ep_clk_15``  +85.6        target downsizer ``r_final_q``
=============  ===========  ==================================================

The three endpoint misses start at the R slice of the 256-bit target's
upsizer (``u_r_slice.main_data_q[260]``), in 15 to 18 cells. The address
bit that picks the narrow half of a wide beat drives about 130 loads there
and is shared with the next-address adder, which meets alone (+187 ps in
tile 8 alone, commit ``691198a``). Tiles 4, 7, 8 and 11 have such a port,
and which of them misses changes from run to run: each top run builds every
kept block again, and a tile's figures there move with the rest of the top
although its RTL is the same (the run records in ``tools/``).

Why the kept blocks time slower in the top than alone was found by static
timing of the netlist of commit ``921465e``, run apart from the make
targets (its netlist and scripts are not in the repository). Its ``clk``
path had -172.7 ps in router (2,1) (tile 6), from a take register of the
north input (``g_input[0].u_input.take_behind_q[1]``) into
``u_vc_alloc.busy_q[16]``.

* The top's report estimates the fan-out wire load from the area of the
  whole design, 885,561.6 um2 against 16,241 um2 for a router, so every net
  inside a kept block is charged about 30% more load than in the block's
  own synthesis. With 0.34 fF per sink the lone netlist of the tile 6
  router reproduces its own report within 0.6 ps, and with 0.444 fF the
  top's path in router (2,1) within 3.5 ps.
* On that path the lone netlist has +497.1 ps at 0.34 fF. The top's own
  build of the same router has +34.9 ps at 0.34 fF and -176.2 ps at
  0.444 fF.

The top's report thus loses about 210 ps on its wire figure alone, and the
rest of the difference to the lone netlist, 462.2 ps at 0.34 fF, comes from
the build of the kept module inside the top. With modules built apart,
synthesis works to one slack figure for them all and trades the spare time
of a module for area.

Static timing of the top module with timing models of the 32 kept blocks
(ideal clocks, fan-out wires and no long wires between the blocks, so an
optimistic figure) gave every path across the kept borders a positive
slack:

=========================================  ==========================
Paths                                      Worst slack (ps)
=========================================  ==========================
router to register block                   +537.4
router events to error manager             +2406
register block to router ``ctrl``          +1364
tile to router ``local_in``                +717.9
router to tile ``local_out``               +537
router ``local_dead`` and ``dr`` to tile   +427.8 (tile 9)
router to router ``fwd``, ``bwd``,         +2405, +1082, +1316, +2066
``mirror``, ``vcs_empty``
register block to tile                     +1346
tile events to register block              +1736
=========================================  ==========================

The lone router of tile 0 laid out with real wires meets (Layouts), and so
do the syntheses of the sixteen lone routers (Router synthesis). None of
this shows that the top meets. The 4x4 top misses timing, and the README
lists it among the known issues.

Not run
-------

* Layout of the 4x4 mesh and of the full 4x4 top. The mesh is laid out at
  the reduced size of 2x2 and the tile whole.
* Layout of the router of any tile but tile 0, and of the tile of any tile
  but tile 0. Tiles 2, 4, 12 and 13 were synthesized only.
* An equivalence check of the netlists of ``make gate``. Only the routed
  netlists of the three layouts were checked.
* Gate-level simulation with delays from the layout, of the tile netlists
  of tiles 1 to 15, and of the full 4x4 top as one netlist.
* Synthesis alone of tiles 1, 3, 5 to 11, 14 and 15.
