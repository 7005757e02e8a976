Physical design
===============

We synthesize the blocks at the ASAP7 slow corner and lay out those
that fit the layout flow under the stock OpenROAD-flow-scripts. Both steps
read the one SDC in ``syn/tmw_noc.sdc`` (clocks, port delays, resets and
clock crossings are described in the build note, section Synthesis, and the
timing exceptions below in Settings). The
program behind each step and its options are listed in ``tools/README.rst``.

Flow
----

``make synth TOP=<top>`` synthesizes ``rtl/<top>.f`` with the RVT libraries
at the SS corner and reports the worst path of each clock. Its slack is
timed with ideal clocks and wires estimated by fan-out.

``make pnr`` takes each block named in ``PNR_TOPS`` through four steps, with
all outputs in ``build/pnr/<block>/``:

#. Synthesis as in ``make synth``, with the block's parameters, which also
   writes the inner stages that guide the equivalence check.
#. Floorplan, placement, clock tree, timing repair, global and detailed
   routing, fill and GDS merge under OpenROAD-flow-scripts, from
   ``syn/config.mk``, with the synthesized netlist given as
   ``SYNTH_NETLIST_FILES``.
#. A report hook at the end of the flow (``syn/final_checks.tcl``) that
   counts unrouted nets, takes the violations of the detailed router's last
   report, runs a DRC check of the final layout with fill, and times setup
   and hold at both corners on the extracted wires and the propagated clock
   tree. The figures go to ``reports/asap7/<module>/base/6_signoff.rpt``
   together with the worst paths of each clock and corner.
#. An equivalence check of the routed netlist (``6_final.v``) against the
   RTL with the same parameters. The reference keeps the register-file
   macros as black boxes, so they are compared at their pins.

A block passes when no net is unrouted, both DRC counts are zero, setup and
hold slack are not negative at either corner, and the equivalence check
exits with status 0. ``summary.txt`` holds the figures and the run times of
the three steps.

Blocks
------

Every block is laid out from the same ``syn/config.mk`` and the same SDC.

==================  ==============  =================================  ==========
Block               Module          Parameters                         Clocks
==================  ==============  =================================  ==========
``tmw_router``      ``tmw_router``  defaults (tile 0)                  ``clk_i``
``tmw_mesh_2x2``    ``tmw_mesh``    ``MeshCols=2 MeshRows=2``          ``clk_i``
``tmw_tile``        ``tmw_tile``    defaults                           ``clk_i``,
                                                                       ``ep_clk_i``
==================  ==============  =================================  ==========

The full 4x4 top is far past the size that the flow lays out in reasonable
time (4.3 million cells in synthesis), so we lay it out unit by unit: the
router and the tile whole, and the mesh at the reduced size of 2x2 routers.

The mesh takes its size from the parameters ``MeshCols`` and ``MeshRows``,
which default to ``Cfg.mesh_x`` and ``Cfg.mesh_y`` (the package's 4x4), and
passes the size to its routers in their configuration. The routers keep the
package's tile numbers (y * 4 + x), so the 2x2 mesh holds the routers of tiles
0, 1, 4 and 5, and its local port y * 2 + x belongs to router (x, y). Link
inputs at the edge of the smaller mesh are tied off as at the edge of the
4x4.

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
``PLACE_DENSITY``             0.60                platform default
``TNS_END_PERCENT``           100                 repair every failing end point
``HOLD_SLACK_MARGIN``         10 ps               margin between estimated and extracted
                                                  wires, beyond the clock uncertainty
``SETUP_SLACK_MARGIN``        10 ps               the same for setup
``MACRO_PLACEMENT_TCL``       ``macro_place``     macros in two columns at the core edges,
                                                  pins towards the core, and an M5
                                                  blockage over each pin edge (see Tile
                                                  layout)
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

The table gives the worst slack of each block run with the SDC of commit
``e082aff`` (before) and of commit ``2c343a7`` (after), both on the RTL of
``e082aff``, measured by ``make synth TOP=<block> SYNTH_THREADS=2`` for the
router and the tile (tile 0).

==================  ===========  ======================================  ===========  ======================================
Block and clock     Before (ps)  Worst path before                       After (ps)   Worst path after
==================  ===========  ======================================  ===========  ======================================
router, ``clk``     90.7         ``g_input[3].u_input.front_q[21]`` to   64.6         ``g_input[1].u_input.front_q[10]`` to
                                 ``g_input[2].u_input.front_q[32]``                   ``g_input[2].u_input.front_q[43]``
tile, ``clk``       17.1         ``u_ini_ni.u_slots.done_q[24]`` to      20.2         ``u_ini_ni.u_slots.done_q[29]`` to
                                 ``u_ini_ni.u_slots.slot_q[2042]``                    ``u_ini_ni.u_slots.slot_q[1522]``
tile, ``ep_clk``    116.2        ``u_r_slice.main_data_q[67]`` to        -4.0 (miss)  ``u_aw_split.busy_q`` to
                                 ``r_final_q[7]`` of the target                       ``g_tgt_down.u_port_slice``
                                 downsizer                                            ``.aw_main_q[19]``
==================  ===========  ======================================  ===========  ======================================

Router tiles 4 and 14, which had the least margin on the same RTL (+10.1
and +18.3 ps on commit ``8650ce3``, Router synthesis), gave +84.3 and
+110.7 ps with the constraints of ``2c343a7`` (``make synth TOP=tmw_router
SYNTH_PARAMS="Tile=N" SYNTH_THREADS=2``), both on a stage 2 loop between
front registers of one input unit. The other thirteen tiles were not run
with these constraints. The worst paths after the change lie inside one
clock. Router tile 0 lost 26.1 ps, less than the 50 ps of setup
uncertainty. The endpoint clock of the tile lost 120.2 ps, on a path that
had 116.2 ps or more before, which is 70 ps more than the uncertainty
explains and within the spread between runs that Tile synthesis records.
The tile misses the endpoint clock by 4.0 ps on a path of the target
downsizer, from the busy
flag of its AW split (``g_tgt_down.u_downsize.u_aw_split.busy_q``, 25 loads
and then 89 behind an inverter) through the split arithmetic into the AW
register of the port slice, in 17 cells. It is converter logic and is left
to that unit. Tile 12 (``SYNTH_PARAMS="Tile=12"``) misses the fabric clock
by 58.3 ps with the new constraints, in the slot table of the initiator NI
from a slot's done flag (``u_ini_ni.u_slots.done_q[23]``) into a slot
register (``slot_q[1260]``) in 39 cells, and meets the endpoint clock by
17.6 ps, from ARSIZE of the 256-bit initiator port into the AR crossing
FIFO. On commit ``87d89df``, whose tile RTL is that of ``e082aff``, it had
52.3 and 20.3 ps (Tile synthesis). No crossing path is the worst of its
clock. Timed again on the
tile 0 netlist with the cell libraries alone (``report_checks``, not a make
target), the gray pointer paths have about 800 ps to spare against their
bound of 938 ps, and the reads of the FIFO storage 864 ps or more against
one destination period. Naming the storage in the constraints keeps
synthesis from joining equal storage bits, so tile 0 has 512 more
registers (46,417 against 45,905).

On the merge of these constraints with the converter and initiator NI
changes of commit ``6b0d5f1`` (commit ``6dab41e``), ``make synth
TOP=tmw_tile SYNTH_THREADS=2`` gave 50.5 ps at ``clk`` and 137.7 ps at
``ep_clk`` for tile 0, and 83.5 and 96.6 ps for tile 12, so both tiles meet
both clocks there. The worst paths are the reorder release (tile 0) and the
slot table (tile 12) at ``clk``, the R path of the target downsizer (tile 0)
and the R beat of the initiator crossing (tile 12) at ``ep_clk``. Timed
again on the tile 0 netlist as above, the gray pointer paths keep 797 ps or
more and the reads of the FIFO storage 876 ps or more. The crossing FIFO
itself is the same in both trees. The router RTL is unchanged by that merge.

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
registers its inputs needs. The tile does not drive these ports from
registers, so it spends the other 60% on its own logic:

* ``tgt64_req_o`` AR leaves a register slice of the downsizer. AW leaves
  the address and length arithmetic of the downsizer's split after the head
  register of the crossing FIFO, and its valid bit comes from the FIFO's
  empty compare and the split state.
* ``tgt64_req_o`` W data is a word select of the W FIFO's read multiplexer,
  which has no head register.
* ``tgt128_req_o`` is the crossing output itself (AW and AR from the head
  registers, W from the read multiplexer).
* ``tgt256_req_o`` AW, AR and W leave multiplexers between the upsizer's own
  registers and the crossing output.
* The ready bits towards the slave (``r_ready``, ``b_ready``) come from skid
  buffers and are registered.

A register slice on AW, AR and W at each target port would put the tile's
side of these paths at a clock to output delay, at the cost of one endpoint
cycle of latency on each channel. The 64-bit target ports have one on AR,
which keeps ``top_latency`` within its limits. Slices on all three channels
there took ``top_throughput`` below 0.5, and the 128- and 256-bit target
ports have pairs at the latency limit already (Clock and width conversion
note). The budgets therefore stay at 40%, so a slave that needs more of the
cycle is not covered by the tile's timing. The responses towards the masters
(``ini64_rsp_o`` and the like) were not checked in this way.

The table gives the worst slack of each block run before (SDC of commit
``dd185c5``) and after the change (commit ``aa08d6d``), on the RTL of commit
``dd185c5``, measured by ``make synth TOP=<block> SYNTH_THREADS=2``. The tile
figures after the change come from the synthesis step of ``make pnr
PNR_TOPS=tmw_tile`` on commit ``b52e6e1``, which has the same SDC and RTL.

==================  ===========  ======================================  ===========  ======================================
Block and clock     Before (ps)  Worst path before                       After (ps)   Worst path after
==================  ===========  ======================================  ===========  ======================================
target NI, ``clk``  -46.3        ``ej_i[116]`` to                        48.9         ``u_input.g_vc[0].rd_ptr_q[0]`` to
                                 ``u_input.g_vc[0].owed_q[0]``                        ``u_filter.update_seq_q[3]``
initiator NI,       -50.3        ``axi_req_i[62]`` to                    -68.6        ``u_reorder.u_release.rd_head_q[62]``
``clk``                          ``u_inject.out_q[145]``                              to ``rd_offset_q[0]``
tile, ``clk``       -274.1       ``local_out_i[112]`` to                 12.4         met
                                 ``u_tgt_ni.u_issue.ar_wr_q[1]``
tile, ``ep_clk``    -255.9       ``u_tgt_cdc.u_ar_fifo.dst_rptr_bin_q``  -274.3       the same path
                                 to ``tgt64_req_o``
==================  ===========  ======================================  ===========  ======================================

The paths that remain are NI and converter logic. The worst one of the
initiator NI after the change runs through 40 cells of the reorder release
(the read head fans out to 36 and then 31 loads). The endpoint path of the
tile runs from the read pointer of the AR crossing FIFO of the target port
through the FIFO's read multiplexer and the AR split of the 64-bit
downsizer straight to the AR channel of the target port (``tgt64_req_o[27]``
is ``ar.len[7]``), which has 40% of the endpoint period as output delay, with
no register between the crossing FIFO and the port. Separate synthesis runs differ by
a few percent in their worst path, so a change of some tens of picoseconds
between two runs is no trend.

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
macros.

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
  states no mask polarity; we take high as write, as in the fakeram
  generator's models.

This costs about twice the width in flops per RAM and adds the address
compare to the read enable path. The macros' clock to data delay is 218 ps
and their setup time 50 ps, at the one typical corner of their libraries.

The simulation models are our own, in ``rtl/macros/``: one module per macro
with the name and pins of its LEF and library (``rtl/macros/fakeregfile_*.sv``)
around one behavioural model (``tmw_regfile_model.sv``). It gives x in a cycle
without a read and for a read of the word being written, and asserts that
the latter never happens. The platform's own Verilog of the 128x64 and 64x64
macros has one address port, unlike their LEF and library, and is not used.
``rtl/macros/models.f`` lists the models, and every shipped list that holds
the wrapper includes it, so simulation, lint and the elaboration check read
them. Its first line, ``// simulation only``, makes synthesis skip it and take
the macros as cells of their libraries. ``syn/macros.mk`` names the macros;
synthesis reads their libraries after the cell libraries, and the layout
settings list their LEFs in ``ADDITIONAL_LEFS`` and libraries in
``ADDITIONAL_LIBS``. The equivalence step of ``make pnr`` keeps the macro
models as black boxes in its reference.

``dv/unit/ram`` checks the wrapper at ten sizes (flops, each macro size, depth
and width tiling, a depth that is no multiple of the macro's and an address
narrower than the macro's) against a behavioural model under random traffic
(tests ``ram_random_s1`` to ``ram_random_s3``).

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
manager, and the live ports must be dead by the end. We saw both checks fail
on a copy of the netlist in which one register of the fault manager lost its
reset. After the live phase every port of the router must also report its
VCs empty (``vcs_empty_o``), a check that failed on a copy of the netlist
with ``vcs_empty_o[0]`` tied low.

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
test list (``tile_reset``).

``make gate-netlists GATE_BLOCKS=tmw_tile_tile0 SYNTH_THREADS=2`` and
``make gate-run GATE_BLOCKS=tmw_tile_tile0 TESTS="gate_tile_reset
gate_top_tile_smoke"`` passed both tile runs on commit ``7185af0``. The
reset check took 4.2 s. The smoke test took 273 s and 2.8 GB, and completed
544 transactions, of which the scoreboard compared 256 reads. We saw each
check fail on a copy of the netlist: the reset check where the write count
of the initiator crossing (``u_ini_cdc.g_initiator.write_total_q[0]``) lost
its reset (``ini64_rsp_o`` handshake unknown from cycle 8), and the smoke
test where bit 6 of the read data at the initiator port of tile 0 was
inverted (the scoreboard saw 0x53 for 0x13). The reset check did not catch a
copy in which the flush flag of the same crossing (``flush_q``) lost its
set. An idle bench sees only a register whose unknown value lasts and
reaches an output, so it is no proof that every register is reset.

On the RTL of the merge commit ``c099318`` both reset checks fail
(``tile_reset`` and ``gate_tile_reset``, marked
``xfail=ini_inject_ctrl_unknown``). From the first cycle after reset the
initiator NI drives its local output (``u_ini_ni.u_inject.out_q``) with the valid
bit low and the other fields of the control word unknown, and the tile's
arbiter passes them on to ``local_in_o.ctrl``. The NI's own assertions ask
for a known word only beside a high valid bit, while the router keeps its
local control word at reset. The tile netlist of that commit was built by
``make gate-netlists GATE_BLOCKS=tmw_tile_tile0 SYNTH_THREADS=2``, and
``gate_top_tile_smoke`` passed on it in 112 s, with the same 544
transactions and 256 compared reads.

The tile netlist was built again on commit ``f899591``, which holds the
fix of the initiator NI (its local control word is cleared while valid is
low), by ``make gate-netlists GATE_BLOCKS=tmw_tile_tile0 SYNTH_THREADS=2``.
Its synthesis report gives the same figures as the synthesis step of the
tile layout (66.9 ps at ``clk``, -154.1 ps at ``ep_clk``). ``make gate-run
GATE_BLOCKS=tmw_tile_tile0 TESTS="gate_tile_reset"`` then passed the reset
check, 500 fabric cycles in 2.8 s, so the check no longer carries the
expected failure. On the same netlist ``make gate-run
GATE_BLOCKS=tmw_tile_tile0 TESTS="gate_top_tile_smoke"`` passed in 95.3 s,
with 544 transactions completed and 256 reads compared by the scoreboard.

``make gate JOBS=2 SYNTH_THREADS=4`` (run as ``make gate-netlists`` and
``make gate-run``) passed all 16 runs on the RTL of commit ``e69b62d``, with
the benches and targets of commit ``70cd701``. The router runs took 1 to 5 s
each, the mesh reset check 5.5 s, and the top-level smoke test 53.6 s, in
which 544 transactions completed and the scoreboard compared 256 reads. The
17 netlists took about 19 minutes to synthesize on a loaded machine.

The router and mesh runs were repeated on commit ``e0c5a58``, which holds
the router changes made since those runs, among them the poisoning of a head
that waited two age periods and the per-port dead flags. ``make gate-netlists``
with ``GATE_BLOCKS`` set to the sixteen router blocks and ``tmw_mesh`` and
``SYNTH_THREADS=2`` built the 17 netlists in about 23 minutes on a loaded
machine, and ``make gate-run`` with the same blocks, ``JOBS=2`` and the 16
router, mesh and top-level runs of ``dv/gate/tests.txt`` passed all 16. The
router runs took 1 to 12 s each, and ``gate_router_perf`` measured the same
zero-load figures as the RTL (4 cycles a hop, 3 from the local input to the
link, 1.000 flit per cycle on one VC). The mesh reset check took 10.0 s.
``gate_top_smoke``, with every router a netlist, took 169.4 s and completed
all 544 transactions (512 OKAY, 32 DECERR), and the scoreboard compared 256
reads. Tile 7's netlist misses the clock in its synthesis report (Router
synthesis), which a simulation without delays does not see.

``make -j4 gate SYNTH_THREADS=2 JOBS=2`` on the RTL of commit ``97f7bb9``
passed 13 of the 18 runs. ``gate_router_random_s1``,
``gate_router_random_s2``, ``gate_router_local_credits``,
``gate_router_perf`` and ``gate_top_smoke`` fail on unknown values that the
router netlist drives on its outputs from cycle 21 (cycle 130 in
``gate_router_perf``). They come from the class choice of the VC allocator
(``u_vc_alloc.choice_q``), which is loaded in every cycle from the front
fields of its input VC, also while that VC is empty. Those fields have no
reset, so the netlist loads an unknown choice at the first edge after reset,
and an early head carries it into the allocation state. The RTL does not
show this, because a comparison with an unknown value is false there, and in
the chip any choice is allowed. On netlists of a copy of the RTL in which
the choice holds while its front is not valid, the four router runs, the
mesh reset check and ``gate_top_smoke`` passed.

The same reset check runs on the RTL of the 2x2 mesh in the regular test list
(``mesh_2x2_reset``, passing on both simulators), where it shows that the
routers of the smaller mesh take its edges: no port dies after reset and the
domain registers hold the distances to the edges of the 2x2.

Not run at gate level: the full 4x4 top as one netlist (its synthesis takes
14 GB, and a top-level test would run on 4.3 million cells with the macro
models), the tile netlists of the other fifteen tiles, and any test with
delays from the layout.

Results
-------

Each figure below names the make target and the commit it was measured on
(``a44b53f`` where none is given). Times are in picoseconds and areas in
square micrometres.

Router synthesis
~~~~~~~~~~~~~~~~

Measured by ``make synth TOP=tmw_router SYNTH_THREADS=2`` on the RTL of
commit ``e0c5a58``. The synthesis step of ``make gate-netlists`` for
``tmw_router_tile0`` on the same commit gave the same figures.

=====================================  =========================================
Figure                                 Value
=====================================  =========================================
cells                                  100,915
registers                              26,234
cell area                              15,085.2
worst slack, ``clk`` (SS)              +94.7
slack by the layout estimate           4
run time                               about 50 s (2 threads, on a loaded
                                       machine)
=====================================  =========================================

The worst path is the stage 2 loop of the router note, from a VC front
register of the north input unit (``g_input[0].u_input.front_q[2]``) through
both allocators into a front register of the south input unit
(``g_input[2].u_input.front_q[5]``), with 43 cells.

The router differs by tile in its edge ports and route units, and ``make
gate-netlists`` builds it once for each of the sixteen tiles, each as ``make
synth TOP=tmw_router SYNTH_PARAMS="Tile=<t>"``. On commit ``e0c5a58`` fifteen
tiles meet and tile 7, at (3,1) on the east edge, misses by 54.2 ps on the
stage 2 loop, from a VC front register of its south input
(``g_input[2].u_input.front_q[12]``) into an output VC ownership register
(``u_vc_alloc.busy_q[15]``), with 47 cells.

====  ===========  ====  ===========  ====  ===========  ====  ===========
Tile  Slack (ps)   Tile  Slack (ps)   Tile  Slack (ps)   Tile  Slack (ps)
====  ===========  ====  ===========  ====  ===========  ====  ===========
0     +94.7        4     +60.7        8     +78.7        12    +37.0
1     +28.4        5     +36.4        9     +45.3        13    +74.8
2     +40.7        6     +66.7        10    +70.7        14    +89.2
3     +115.0       7     -54.2        11    +77.8        15    +68.4
====  ===========  ====  ===========  ====  ===========  ====  ===========

On commit ``f899591`` the router missed by 15.5 ps, and commit ``fe905c5``,
whose router differs only in assertions, gave the same figure. In a report of
its 60 worst end points every path started at the router-dead register of the
fault manager (``u_fault_mgr.router_dead_q``), which drove the dead flags of
all five ports, and through them the switch allocator's credit check and the
input and output units. Commit ``6803e54`` gives each port its own dead flop
in the fault manager (``port_dead_q``), loaded with the port's next dead
flag ORed with the router's next killed flag. The flags change in the same
cycle as before, so the fault handling of the router and fault manager notes
is unchanged, and no other logic changed. That change alone took the report
to +94.7 ps, and ``e0c5a58`` has the same RTL.

Synthesis sizes the logic until its own estimate of the layout meets the
clock and takes area back beyond that. The report's slack on the stage 2
loop therefore depends on which path that estimate finds worst, and moved by
up to 280 ps between the RTL variants we tried after ``6803e54``. None of
them adds a cycle, and we kept the first:

==================================================  ===========  ===========
Variant                                             Router       4x4 mesh
==================================================  ===========  ===========
``6803e54``, per-port dead flops                    +94.7        -33.0
                                                    (tile 4:
                                                    +60.7)
``fe6e526``, with two route units a direction on    +105.3       not run
the local input (one per algorithm) and the next    (tile 4)
front chosen by one select after the grant
``e6f7c00``, as ``fe6e526`` with the status empty   -188.4       -176.4
flags taken through a register
``d7a9131``, the RTL of ``fe6e526``                 +43.0        -128.3
``30bfee1``, ``6803e54`` with the two route units   -107.3       not run
==================================================  ===========  ===========

The figures of ``6803e54`` and ``fe6e526``, and the mesh figure of
``e6f7c00``, come from a copy of the synthesis script with more paths
reported, kept outside the repository. It runs the same synthesis with the
same settings and gave the same router and mesh figures as ``make
gate-netlists`` on the same RTL (commit ``e0c5a58``). The other figures come
from ``make gate-netlists``. In the mesh run of ``e6f7c00`` the local input's
route units per algorithm had removed the local input paths (their worst end
point went from -13.2 ps to +186.7 ps), but on their own they moved the
router's stage 2 loop to -107.3 ps. The status register took the last estimated path
off the status port, after which synthesis traded the margin of the stage 2
loop for area.

Two later commits shorten the stage 2 loop without a cycle and without a
change of the allocation (Allocators note, Allocation scheme). Commit
``9417b4b`` gives the arbiter an order of its requesters that comes from the
pointers and levels alone, so its grant is one AND-OR term behind the
requests instead of a search per level and a select of the top level. The
output stage takes the levels of the picks as one-hot vectors. Commit
``d7c6020`` forms the VC grants from the output winners on their own, so the
VC ownership and age flops no longer load the grant net into the input unit.
Before these commits the same run on this machine gave -54.2 ps for tile 7
on commit ``7b0b6ae``, as on ``e0c5a58``.

Measured by ``make synth TOP=tmw_router SYNTH_PARAMS="Tile=<t>"
SYNTH_THREADS=2``, one tile after the other:

====  ============  ============
Tile  ``9417b4b``   ``d7c6020``
====  ============  ============
0     +173.1        +146.9
1     +126.3        +80.1
2     +85.0         +128.9
3     +229.8        +56.2
4     -33.6         +199.7
5     +20.4         +44.4
6     +98.8         +84.8
7     +129.9        +162.4
8     +157.4        +142.5
9     +38.4         +106.5
10    +139.9        +248.3
11    +16.0         +182.9
12    +219.6        +166.6
13    +137.0        +92.4
14    -83.7         +104.5
15    +149.8        +83.8
====  ============  ============

On ``9417b4b`` tiles 4 and 14 missed on the loop into an output VC
ownership register (``u_vc_alloc.busy_q``). In both paths the input grant
left the switch allocator through a gate with 21 or 22 loads and an
inverter with 20 or 23. In the RTL that net drove the input unit, the input
arbiter's pointers and, through the VC grants, the ownership and age flops.
On ``d7c6020`` every tile meets. The worst of them, tile 5 at +44.4 ps, runs
from a bit of the local flit (``local_in_i``, with the input delay of 40%)
through the lookahead route of the local input unit into its control buffer.
The worst stage 2 path is that of tile 3 at +56.2 ps, from a dead flop
through both allocators into a front register of the south input
(``g_input[2].u_input.front_q``).

Tile 0 on ``d7c6020`` has 103,003 cells, 26,234 of them registers, and a
cell area of 15,143.2. In 31 of the 32 runs of both commits the estimate of
the layout names a path from a dead flop of the fault manager through the
switch allocator to ``status_o`` as its latest, and meets it by 1 to 38 ps.
The empty flag of an output unit waits on the output grant, and the status
output has 40% of the period as output delay. Synthesis sizes the logic
against that estimate, so the report's figure of the loop moves with it. On
``9417b4b`` the sixteen figures spread over 313 ps, although the tiles differ
only in their edge ports and route units, so a margin of some tens of
picoseconds on one tile is no assurance for the others.

Commit ``1420455`` merges the early switch to class 1 (Routing note, Early
switch). Its VC allocator chooses the class of an early head from a flop and
hands the switch allocator fronts whose output VC went through that choice.
The sixteen tiles were synthesized as above on a copy of the repository whose
``rtl`` folder is identical to that of ``1420455`` (``diff -r``), on the same
machine:

====  ============  ====  ============  ====  ============  ====  ============
Tile  Slack (ps)    Tile  Slack (ps)    Tile  Slack (ps)    Tile  Slack (ps)
====  ============  ====  ============  ====  ============  ====  ============
0     +0.6          4     +16.6         8     +208.5        12    -2.1
1     -54.4         5     -21.6         9     -75.5         13    +50.0
2     +105.4        6     +28.7         10    +124.6        14    +106.5
3     +154.0        7     +84.9         11    +121.2        15    +137.5
====  ============  ====  ============  ====  ============  ====  ============

Four tiles miss. In tiles 1, 5 and 9, and as the worst path of tiles 0, 2,
3, 4, 6, 13 and 14, the path runs from a bit of the local flit (the
algorithm bit ``local_in_i[171]``, in tile 6 a header bit), with the input
delay of 40%, through the lookahead route of the local input unit, which now
also decides the early flag, into its control buffer
(``g_input[4].u_input.u_ctrl_ram``). Tile 12 misses by
2.1 ps on the stage 2 loop, from a front register of the east input through
both allocators into a front register of the north input.

Commit ``7d8fb5a`` also forms the taken flag of the input arbiters, which
moves their pointers, from the output winners on its own, so the grant net
into the input unit drives only the input unit. The same runs on that
commit gave:

====  ============  ====  ============  ====  ============  ====  ============
Tile  Slack (ps)    Tile  Slack (ps)    Tile  Slack (ps)    Tile  Slack (ps)
====  ============  ====  ============  ====  ============  ====  ============
0     +153.3        4     -58.0         8     +8.9          12    +175.2
1     +21.8         5     -22.2         9     +38.3         13    +187.7
2     -12.4         6     +93.7         10    +125.4        14    +101.1
3     +155.9        7     +127.2        11    +97.8         15    +87.3
====  ============  ====  ============  ====  ============  ====  ============

Tiles 2, 4 and 5 miss, each on the local input path above, which is the
worst path of thirteen tiles. Tiles 3, 10 and 15 have a stage 2 path as
their worst, at +155.9, +125.4 and +87.3 ps. The report lists one path per
tile, so in the thirteen others the stage 2 loop has at least the tile's
figure, and for tiles 2, 4 and 5 it does not show whether the loop meets.
The mesh was not synthesized on this commit.

Commit ``02b40cc`` forms the lookahead route and the early flag of every
input unit for both algorithms, each route unit with its algorithm as a
constant, and the algorithm bit of the head selects last (Router note,
Output VC and class). On that commit tile 8 missed by 39.3 ps on the stage 2
loop, from a front register of its south input through both allocators into
another front register of the same input, and the other fifteen tiles met.
Commit ``33f7ff2`` lets the grant flag drive only the last select of each
front field (Router note, Buffers), and there all sixteen tiles met, tile 11
being the worst at +50.2 ps. Neither commit adds a cycle, and
``router_perf`` still measures four cycles a hop and three from the local
input. The runs below are on commit ``6218ea4``, which merges these changes
with the frozen class choice of the VC allocator (Allocators and QoS
regulator, Class choice):

====  ============  ====  ============  ====  ============  ====  ============
Tile  Slack (ps)    Tile  Slack (ps)    Tile  Slack (ps)    Tile  Slack (ps)
====  ============  ====  ============  ====  ============  ====  ============
0     +90.7         4     +10.1         8     +71.4         12    +142.1
1     +80.9         5     +65.2         9     +131.8        13    +126.2
2     +97.6         6     +133.5        10    +100.7        14    +18.3
3     +110.3        7     +155.8        11    +166.7        15    +156.7
====  ============  ====  ============  ====  ============  ====  ============

Every tile meets. The worst path of fifteen tiles is in stage 2, and tile 4
has the least margin, +10.1 ps, from a front register of its east input
through both allocators into a front register of the same input. Tile 14
follows at +18.3 ps on a loop of the same kind. In tile 9 the worst path is
the local input path, from a header bit of the local flit into the control
buffer, at +131.8 ps, and the algorithm bit sets the worst path of no tile.
The margins of tiles 4 and 14 are small against the spread of these runs,
so stage 2 stays the stage to watch in layout. The router RTL of commit
``a4279da`` is that of commit ``6218ea4``, and tile 7 gave +155.8 ps again
on it. With the SECDED units in a masked form for simulation speed (commit
``0e535e0``, Coverage note) the same sixteen runs gave between -6.3 ps
(tile 7, on a stage 2 loop) and +183.3 ps, although no worst path ran
through a SECDED unit, and the masked form was taken out. The SECDED units
of commit ``8650ce3`` keep the bit loops and read the codeword positions from
a table set at elaboration, for simulation speed (Coverage note). On that
commit tiles 0, 4, 7, 9 and 14 gave +90.7, +10.1, +155.8, +131.8 and
+18.3 ps and the 4x4 mesh +25.6 ps, the figures of the bit loops in the
table above. The other eleven tiles were not run on it.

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
The router and the 2x2 mesh meet the clock after layout (below), but the 4x4 mesh has not been laid out,
so we count its report figure as a miss until a layout or a pipelined path
shows otherwise.

On commit ``ff905e7``, which holds the last router changes, ``make synth
TOP=tmw_mesh SYNTH_THREADS=2`` gave 1,342,272 cells, 337,426 of them
registers, and a cell area of 196,497.7 in about 5 minutes. The report
misses the clock by 29.9 ps, and synthesis met it by 4 ps against its
estimate of the layout. The worst path in the report runs from the local
input of router (0,1) (``local_in_i[887]``, with the default input delay of
40%) into its control buffer (``g_input[4].u_input.u_ctrl_ram``), with 23
cells. We count it as a miss of the report, as above.

On commit ``e0c5a58``, with one dead flop per port (Router synthesis), the
synthesis step of ``make gate-netlists`` for ``tmw_mesh``, which is ``make
synth TOP=tmw_mesh SYNTH_THREADS=2``, gave the figures below.

=====================================  =========================================
Figure                                 Value
=====================================  =========================================
cells                                  1,338,945
registers                              337,474
cell area                              196,231.4
worst slack, ``clk`` (SS)              -33.0 (miss)
total negative slack                   -234.5
slack by the layout estimate           -8 (miss)
run time                               about 11 min (2 threads, on a loaded
                                       machine)
=====================================  =========================================

The report misses by 33.0 ps on the stage 2 loop of router (0,0), from a VC
front register of its north input (``g_input[0].u_input.front_q[12]``)
through both allocators into a front register of its east input
(``g_input[1].u_input.front_q[21]``), with 39 cells. The grant leaves the
switch allocator through a gate that drives 23 loads in 191 ps and an
inverter that drives 21 in 149 ps. The next end points are the output VC ownership registers of
the same router (``u_vc_alloc.busy_q``, -16.2 ps), and the local input paths
into the control buffers of routers (0,1), (1,0) and (0,0) (-13.2 ps and
better), which run from the algorithm bit of the local flit. That bit fans
out to 36 loads at the port and through an inverter to 39 more, because
synthesis leaves the input buffers to the layout. The two variants of the
table in Router synthesis that were run on the mesh took the local input
paths off the list but moved its stage 2 loop further (-128.3 ps and
-176.4 ps), so the mesh stays a miss of the report. The estimate's own worst path runs from a dead flop through the
switch allocator into the status port (``status_o``), whose empty flags wait
on the grant.

On this machine the same run on commit ``7b0b6ae`` gave the figure above
again (-33.0 ps, on the stage 2 loop of router (0,0), in 285 s and 2.9 GB).
With the allocator changes of Router synthesis it gave the figures below.

=====================================  ====================  ====================
Figure                                 ``9417b4b``           ``d7c6020``
=====================================  ====================  ====================
cells                                  1,331,642             1,331,424
registers                              337,474               337,474
cell area                              195,548.2             195,580.3
worst slack, ``clk`` (SS)              -8.7 (miss)           +2.5
total negative slack                   -67.0                 0.0
slack by the layout estimate           40                    26
run time                               573 s                 500 s
=====================================  ====================  ====================

On both commits the worst path is no longer in stage 2. It runs from a bit of
the local flit (``local_in_i``, with the input delay of 40%) through the
lookahead route of the local input unit into its control buffer
(``g_input[4].u_input.u_ctrl_ram``), in router (2,0) on ``9417b4b`` and in
router (2,2) on ``d7c6020``. The input bit drives 38 loads at the port and
an inverter 35 to 37 more, because synthesis leaves the input buffers to the
layout. On ``d7c6020`` the mesh meets the clock, by 2.5 ps on that path, so
the margin lies with the input unit's route of the local flit and not with
the allocators. The estimate's latest path is again a dead flop through the
switch allocator into ``status_o``.

On commit ``4af0344``, whose RTL is that of the merge of the early switch
(``1420455``), the same run gave 1,338,116 cells, 337,992 of them registers,
and a cell area of 196,570.1 in 1,063 s on a machine with a load of about
38. The report misses by 117.1 ps with a total negative slack of
-14,138 ps, and the estimate meets by 35 ps. The worst path runs from a bit
of the local flit of router (2,1) (``local_in_i[1245]``, with the input
delay of 40%) through the lookahead route and early flag of its local input
unit into the control buffer, with 23 cells after the input bit, which
drives 40 loads and an inverter 43 more. The report lists only the worst
path, so we do not know how much of the total negative slack lies on other
paths.

On commit ``7d8fb5a`` (pointers of the input arbiters off the input grant
net) the run gave 1,342,467 cells, 337,992 of them registers, and a cell area
of 197,154.1 in 378 s. The report misses by 127.0 ps with a total negative
slack of -20,341 ps, and the estimate meets by 40 ps. The worst path is again
the local input path, in router (2,0) (``local_in_i[529]``), with 25 cells
after the input bit. Both figures of the mesh after the early switch are
misses of the report, and the paths behind its total negative slack other
than the worst one are not known.

With the lookahead route of both algorithms (commit ``02b40cc``, Router
synthesis) the mesh met by 24.2 ps, on a stage 2 loop of router (1,0). With
the grant flag on the last select of the front fields as well (commit
``33f7ff2``) it missed by 67.6 ps with a total negative slack of -402 ps, on
a stage 2 loop of the west input of router (1,2). On the merge with the
frozen class choice of the VC allocator (commit ``6218ea4``), ``make synth
TOP=tmw_mesh SYNTH_THREADS=2`` gave the figures below.

=====================================  =========================================
Figure                                 Value
=====================================  =========================================
cells                                  1,349,258
registers                              338,266
cell area                              197,471.5
worst slack, ``clk`` (SS)              +25.6
total negative slack                   0.0
slack by the layout estimate           40
=====================================  =========================================

The worst path runs from a destination bit of the local flit of router
(2,0) (``local_in_i[480]``, with the input delay of 40%) through the
lookahead route of its local input unit into the control buffer
(``g_input[4].u_input.u_ctrl_ram``). The estimate's latest path is again a
dead flop through the switch allocator into ``status_o``. The figure of
``33f7ff2`` shows that the stage 2 loop of the mesh can still miss after a
small RTL change, so we count the mesh as met by the report only on this
commit.

Router layout
~~~~~~~~~~~~~

Measured by ``make pnr PNR_TOPS=tmw_router NUM_CORES=2 SYNTH_THREADS=2`` on
commit ``f899591``, with the layout settings and SDC of that commit. The
router was laid out whole at 98,255 cells. The die is 186.8 um by 186.8 um.

=====================================  =========================================
Figure                                 Value
=====================================  =========================================
cells after layout (no fill or taps)   115,594
cell area after layout                 16,436.2
unrouted nets                          0
detailed router DRC violations         0
final layout DRC violations            0
setup slack, WC                        169.8
hold slack, WC                         49.7
setup slack, BC                        863.4
hold slack, BC                         31.2
equivalence with the RTL               equal (exit 0)
run time, synthesis                    84 s
run time, layout                       1,515 s
run time, equivalence                  616 s
=====================================  =========================================

The worst setup path at WC runs from a VC front register of the local input
unit (``g_input[4].u_input.front_q[12]``) to the status output
(``status_o[2]``), and at BC from the router-dead register of the fault
manager to ``status_o[4]``. Both outputs have 40% of the period as output
delay. The path that misses in the synthesis report (router-dead register
into a front register) meets after timing repair with the propagated clock
tree. The worst hold paths are a local input into the flit buffer of the
local input unit at WC and a died register of the fault manager into the
event output register at BC.

The equivalence check compares the routed netlist with the RTL with free
registers. The flit and control RAMs of the input unit are 24 entries deep,
and a read past the end gives x in the RTL, so the check takes such an x as
any value. Its run time depends on the load of the machine: an earlier run
on commit ``a44b53f`` took 1,883 s.

A layout of the router with the constraints of commit ``2c343a7`` (crossing
bounds, timed reset release, clock uncertainty, output minimum delays of -5%
and a setup margin of 10 ps) ran as ``make pnr PNR_TOPS=tmw_router
NUM_CORES=3 SYNTH_THREADS=2`` on that commit, whose RTL is that of
``e082aff``. It is a trial of the constraints on the RTL before the release,
not the release sign-off. The die is 188.4 um by 188.4 um.

=====================================  =========================================
Figure                                 Value
=====================================  =========================================
synthesis worst slack (SS)             64.6
cells after layout (no fill or taps)   123,220
cell area after layout                 16,874.2
unrouted nets                          0
detailed router DRC violations         0
final layout DRC violations            0
setup slack, WC                        212.7
hold slack, WC                         42.3
setup slack, BC                        861.7
hold slack, BC                         10.6
equivalence with the RTL               equal (exit 0)
run time, layout                       553 s
run time, equivalence                  3,079 s (machine load about 20 to 30)
=====================================  =========================================

The worst setup path at both corners runs from a VC front register
(``g_input[1].u_input.front_q[21]``) to the status output (``status_o[3]``),
which has 40% of the period as output delay. The release of ``rst_ni`` has
1,124.9 ps of recovery slack at WC and 78.2 ps of removal slack at BC (into
``u_sw_alloc.age_q[84]``). The worst hold paths are a local input
into the flit buffer of the local input unit at WC (42.3 ps) and a word of
that buffer into its read register at BC (10.6 ps). The output hold checks
against the minimum delay of -5% have 37.2 ps or more at BC, on the link
flit code (``fwd_o``), and 182.4 ps at WC (``report_checks`` on the routed
design, not a make target). Hold repair added 10,347 buffers, against 7,640
in the layout of commit ``f899591``, which had neither the hold uncertainty
nor the output hold checks.

2x2 mesh layout
~~~~~~~~~~~~~~~

Measured by ``make pnr PNR_TOPS=tmw_mesh_2x2 NUM_CORES=2 SYNTH_THREADS=2`` on
commit ``f899591``, with the settings and SDC of that commit. The make run
was stopped from outside by a termination signal during the layout flow,
which went on and finished, so the equivalence check below ran by hand with
the same command and inputs as the equivalence step of ``make pnr``. The four
routers and their links were laid out whole. Synthesis gave 246,158 cells,
63,478 of them registers, met the clock by 167.6 ps in its report and by
32 ps against its estimate of the layout, in about 6 minutes. The die is
286.6 um by 286.6 um.

=====================================  =========================================
Figure                                 Value
=====================================  =========================================
cells after layout (no fill or taps)   283,001
cell area after layout                 39,056.6
unrouted nets                          0
detailed router DRC violations         0
final layout DRC violations            0
setup slack, WC                        183.3
hold slack, WC                         45.9
setup slack, BC                        855.5
hold slack, BC                         16.1
equivalence with the RTL               equal (exit 0)
run time, equivalence                  1,178 s
=====================================  =========================================

The worst setup path at WC runs from a VC front register of router (1,1)
(``g_input[2].u_input.front_q``) to its status output (``status_o[98]``), and
at BC from a front register of the local input of router (0,0) to
``status_o[1]``. Both outputs have 40% of the period as output delay. The
worst hold paths at both corners are links between two routers, from the
flit code register of an output unit into the received flit code of the
neighbour's input unit.

Tile layout
~~~~~~~~~~~

Measured by ``make pnr PNR_TOPS=tmw_tile SYNTH_THREADS=4 NUM_CORES=4`` on
commit ``bc8da2a`` with the layout settings of commit ``0eaa001`` and the SDC
before commit ``ec8b78e``. That SDC timed the AXI ports of the NIs on the
fabric clock, so the setup figure at WC below is that of a port path on the
wrong clock. The tile was laid out whole with its 11 macros. Synthesis gave
212,507 cells, 41,360 of them registers. The die is 279 um by 279 um.

=====================================  =========================================
Figure                                 Value
=====================================  =========================================
cells after layout (no fill or taps)   237,218
cell area after layout                 36,103.6
unrouted nets                          0
detailed router DRC violations         0
final layout DRC violations            0
setup slack, WC                        -67.8 (miss, see above)
hold slack, WC                         62.3
setup slack, BC                        730.1
hold slack, BC                         9.3
equivalence with the RTL               equal (exit 0), 11 macros compared
                                       at their pins
run time, synthesis                    192 s
run time, layout                       1,296 s
run time, equivalence                  574 s
=====================================  =========================================

The worst setup path at WC runs from the storage of the AW clock crossing
(``u_tgt_cdc.u_aw_fifo.storage``, written on ``clk``) to the 64-bit target
port (``tgt64_req_o[177]``), which that SDC put on ``clk`` with 40% of the
period as output delay. The report gives the worst path of each clock only,
so we do not know whether register paths of ``clk`` missed behind it. The
worst ``ep_clk`` path met with 202.0 ps to spare at WC (the AR crossing read
pointer into the AR split of the downsizer). The worst hold path at BC is the
write data register of the retention RAM into its first macro (9.3 ps).

A first run with a macro halo of 2 um left 1,096 violations after detailed
routing, all at macro pin columns that faced a neighbouring macro across a
2 um channel. The macros keep all pins on M4 along one edge, between power
stripes of M4 that start 48 nm inside the edge. With the halo of 10 um the
tile above routed clean.

A second run with the SDC of commit ``ec8b78e``, on commit ``2957433``
(``make pnr PNR_TOPS=tmw_tile SYNTH_THREADS=4 NUM_CORES=4``), did not close:
the detailed router stopped after its fifth pass with 688 violations, nearly
all on M4 at the pin columns of two macros that face the back of another
macro across a channel of about 10 um. Extraction then refused the layout for 82 shorts,
so that run has no timing or equivalence figures. A third run on commit
``a757686`` with ``MACRO_PLACE_HALO = 20 5`` (a copy of the settings, not
committed) left 1,082 violations, again on M4 at macro pin columns, this
time also at pins that faced open rows, and ended with unrouted nets. The
halo is therefore not the cure.

The cause lies in the macro and the grid around it. A ``fakeregfile_128x64``
keeps all 210 signal pins on M4 along its west edge, 24 nm deep, one every
three M4 tracks, and blocks M1 to M4 over the rest of its outline. Its own
M4 supply stripes start 48 nm inside the edge, between the pins. A pin can
therefore only be left westward on M4, and then taken up to M5 or down to
M3 within a few microns. The placer had put the pin edges where this ground
was taken:

* The platform grid runs M5 straps (a VSS and a VDD strap, 0.312 um in all)
  every 5.4 um across the whole die, macros included, and connects them to
  the M4 supply stripes of each macro they cross. Where a strap pair lies
  over a pin column it blocks the M5 via of every pin below it, and its own
  vias down to M4 sit beside the pins. Which columns this hits depends on
  where the placer puts each macro.
* Rows were cut only 2 um from a macro, so at 2 um from the pin edge began
  M1 and M2 rails with stacked vias up to every M5 strap, whose M3 and M4
  landings block the escape tracks, and standard cells whose own pins need
  the same tracks.
* A pin edge facing another macro has to take all its wires up and down a
  channel that holds nothing else, and a wider halo only moved the problem
  to pins that faced the rows.

The layout settings now take each cause away. ``syn/macro_place.tcl`` places
the macros by hand in two columns at the left and right core edges, the
macros of one NI in one column, with the pin edge towards the core (MY on
the left, R0 on the right), so no pin edge faces a macro or the die edge.
Each macro's origin lies on the M4 pitch, so every pin sits on an M4 track,
and a column moves away from the core edge until its pin edge is 1.5 um or
more from the nearest M5 strap pair. Rows stop 5 um from a macro
(``MACRO_ROWS_HALO_X``), so the strip in front of the pins holds no cells,
rails or rail vias. ``syn/io_exclude.tcl`` keeps the pins of the block off
the die edge behind a column, where M4 and the layers below it are blocked.
The routing layers stay at the platform's M2 to M7.

The first layout with these settings (commit ``b52e6e1``) showed one more
cause. After the fourth pass of its detailed router 2,275 violations were
left, 1,530 of them M4 spacing to fixed shapes at the pins of both columns
(684 left, 846 right) and most of the rest M5 shorts and spacing at the same
pins, and we stopped the run there. The router took each pin
straight up to M5. The M4 pad of that via is 46 nm wide, so it reaches 11 nm
into the macro and comes within 13 nm of the macro's supply stripe where one
lies in line with the pin (24 nm is the rule), and the M5 pads of one pin
column stack on one M5 track. ``syn/macro_place.tcl`` therefore also places
an M5 routing blockage over each pin edge, from 0.1 um inside the macro to
0.3 um past it, so every pin is left on M4 and taken up or down outside the
macro. This is the only blockage we add.

A detailed route of that run's global routes with the strips added (a
script outside the make targets, stopped after its fifth pass) cleared every
pin of the left column, and left about 500 M4 spacing faults at the pins of
the right column. The two columns are mirror images, and the only
difference lay in the tracks: the nearest M3 track was 9 nm outside the pin
edge on the left and 3 nm outside it on the right. An M4 wire that ends on
the track outside the pin overlaps the pin by 3 nm on the left and by 9 nm
on the right, which brings its corner within 0.04 um of the corner of a
supply stripe in line with the pin (the corner rule of M4). The script now
puts the pin edge of both columns on the same M3 phase (x modulo 0.144 um,
where the M3 and M5 tracks repeat together).

With these settings the tile routes clean. The first clean layout (``make
pnr PNR_TOPS=tmw_tile NUM_CORES=3 SYNTH_THREADS=2`` on commit ``e6e25fa``,
with the RTL before the converter retiming) missed setup at WC by 286.3 ps
on ``ep_clk``, on the path from the read pointer of the target crossing's AR
FIFO through the AR split of the 64-bit downsizer to ``tgt64_req_o[27]``.

The table gives the layout on commit ``f899591``, which holds the endpoint
clock retiming of the converters (head registers on the AW and AR FIFOs of
the target crossing, registered queue pushes in the downsizer and upsizer).
It was run by ``make pnr PNR_TOPS=tmw_tile NUM_CORES=2 SYNTH_THREADS=2``. The
make run was stopped from outside by a termination signal during the layout
flow, which went on and finished, so the equivalence check below ran by hand
with the same command and inputs as the equivalence step of ``make pnr``.
The die is 288.8 um by 288.8 um, with the 11 macros in the two columns
described above.

=======================================  =========================================
Figure                                   Value
=======================================  =========================================
synthesis cells                          231,359, of them 44,682 registers
synthesis worst slack (SS)               66.9 at ``clk``, -154.1 at ``ep_clk``
synthesis slack by the layout estimate   55
cells after layout (no fill or taps)     264,544, of them 9,411 hold buffers
cell area after layout                   39,290.5
unrouted nets                            0
detailed router DRC violations           0
final layout DRC violations              0
setup slack, WC                          73.5
hold slack, WC                           58.5
setup slack, BC                          586.2
hold slack, BC                           8.0
equivalence with the RTL                 equal (exit 0), 11 macros compared
                                         at their pins
run time, synthesis                      519 s
run time, layout                         5,151 s (sum of the flow's steps)
run time, equivalence                    1,741 s
=======================================  =========================================

Every path meets at both corners. The synthesis report missed ``ep_clk`` by
154.1 ps inside the 64-bit downsizer, from the R slice
(``g_tgt_down.u_downsize.u_r_slice.main_data_q[69]``) into the lane data of
its read queue (``u_read_queue.lane_data_q[210]``), a path of 19 cells whose
selects fan out to 61, 26 and 24 loads. Buffering and sizing in the layout
closed it. The AR output path that missed before now starts at the busy
flag of the AR split (``g_tgt_down.u_downsize.u_ar_split.busy_q``) and is
the worst ``ep_clk`` setup path at BC (586.2 ps). At WC it has 73.5 ps or
more, since the worst ``ep_clk`` path at WC is another one.

The worst setup path at WC runs from the AXI request input
(``ini64_req_i[73]``) into the write count of the initiator crossing
(``u_ini_cdc.g_initiator.w_owed_q[5]``). Of its 1,321 ps after the input
delay of 750 ps, 880 ps are 27 hold buffers and the logic is a chain of
six full adders. The worst ``clk`` setup path at WC has 453.8 ps
(``u_ini_ni.u_slots.slot_q[1027]`` into ``u_ini_ni.u_inject.credit_q[0]``).
The worst hold path at BC is again a word of the window RAM's write buffer
(``u_tgt_ni.u_filter.u_window.g_macros.pend_data_q[0]``) into its first
macro, against the 50 ps hold time of the macro library, which has one
typical corner only.

Hold buffers
~~~~~~~~~~~~

Hold repair added 6,353 buffers after the clock tree and 3,058 after global
routing in the tile, 7,640 in the router and 18,701 in the 2x2 mesh. We
did not sort them by path, but the worst WC path of the tile shows one
cause. The minimum input delay is 5% of the period against the ideal clock
edge at the port, while the capturing registers see the propagated clock
tree (269 ps at WC on ``ep_clk``, 185 to 207 ps at BC on ``clk`` in the worst
hold path). An input path with little logic therefore needs about the tree
latency in added delay at BC, and the same buffers cost two to three times
as much at WC. On the worst WC path above they take 880 ps of the 1,126 ps
that the input budget leaves.

Inside the tile and the top the driver of an input also sits behind a clock
tree of about the same latency, so the real minimum arrival is later than the SDC states.
We have left the minimum delays as they are, because a later minimum arrival
eases a hold check and must follow from the clock tree of the driving block
once the blocks are placed together. The effect is spare area and setup time
spent on hold buffers at the ports, not a miss. The output minimum delay of
-5% (Port budgets) has each driving block confirm that its outputs hold for
that share of the period.

Initiator NI synthesis
~~~~~~~~~~~~~~~~~~~~~~

Measured by ``make synth TOP=tmw_ini_ni`` on commit ``3d40fe9``.

=====================================  =========================================
Figure                                 Value
=====================================  =========================================
cells                                  88,844, of them 5 macros
registers                              12,789
cell area                              13,654.7, of it 1,375.9 in macros
worst slack, ``clk`` (SS)              -678.1 (miss)
slack by the layout estimate           -447 (miss)
run time                               30 s (8 threads, 0.7 GB)
=====================================  =========================================

The block misses the clock by 678 ps. The worst path runs from the AXI
request input (``axi_req_i[235]``) through the address arithmetic of the
burst split into ``u_split.aw_addr_q[0]``, with 46 cells and 2,203 ps of
logic after the input delay of 1,042 ps. The NI alone times its AXI ports on
the fabric clock. This is NI logic and is left as it stands here. The paths
of the RAMs meet the clock: the worst one into a macro (``axi_req_i[64]`` to
the read enable of the retention RAM) has 57 ps to spare, the worst one out
of a macro 2,126 ps (``report_checks`` on the written netlist, not a make
target).

Target NI synthesis
~~~~~~~~~~~~~~~~~~~

Measured by ``make synth TOP=tmw_tgt_ni`` on commit ``3d40fe9``.

=====================================  =========================================
Figure                                 Value
=====================================  =========================================
cells                                  57,275, of them 6 macros
registers                              13,127
cell area                              10,375.3, of it 1,651.1 in macros
worst slack, ``clk`` (SS)              -289.9 (miss)
slack by the layout estimate           20
run time                               8 s (8 threads, 0.4 GB)
=====================================  =========================================

The report misses the clock by 290 ps, while synthesis met it by 20 ps
against its estimate of the layout. The worst path runs from the ejection
input (``ej_i[175]``) into the job register of the AXI issue stage
(``u_issue.job_q[32]``), with 34 cells and 1,822 ps of logic after the input
delay. The worst path into a macro (``u_issue.r0_q`` to the read enable of
the read assembly RAM) has 227 ps to spare, the worst one out of a macro
(window RAM to ``u_table.write_q``) 613 ps.

Tile synthesis
~~~~~~~~~~~~~~

Measured by ``make synth TOP=tmw_tile SYNTH_THREADS=4`` on commit
``2957433`` with the SDC of commit ``ec8b78e``, which times the AXI ports of
the NIs on the endpoint clock. The tile holds both NIs, their AXI converters
and clock crossings, and 11 macros.

=====================================  =========================================
Figure                                 Value
=====================================  =========================================
cells                                  220,217, of them 11 macros
registers                              42,865
cell area                              34,910.4, of it 3,027.1 in macros
worst slack, ``clk`` (SS)              -169.2 (miss)
worst slack, ``ep_clk`` (SS)           -219.8 (miss)
slack by the layout estimate           -102 at ``clk``, -301 at ``ep_clk`` (miss)
run time                               6 min 5 s (4 threads, on a loaded machine)
=====================================  =========================================

Both clocks miss. The worst ``clk`` path runs from the local port of the
router (``local_out_i[110]``) into the AR stage of the target NI issue unit
(``u_tgt_ni.u_issue.ar_wr_q[1]``), with 32 cells, six of them a carry chain,
after the input delay of 1,042 ps. The worst ``ep_clk`` path runs inside the
downsizer of the target port, from its read slice
(``g_tgt_down.u_downsize.u_r_slice.main_data_q[67]``) into the lane data of
its read queue (``u_read_queue.lane_data_q[253]``), with 32 cells and a
select that fans out to 63 loads. Both are NI and converter paths, left to
their units here.

On commit ``ff905e7``, which merges the fabric clock restructuring of both
NIs (commit ``52ba664``) onto the commit of the tile layout, ``make synth
TOP=tmw_tile SYNTH_THREADS=2`` gave the figures below in about 2 minutes.

=====================================  =========================================
Figure                                 Value
=====================================  =========================================
cells                                  234,727
registers                              44,790
cell area                              36,902.4
worst slack, ``clk`` (SS)              93.5
worst slack, ``ep_clk`` (SS)           -91.0 (miss)
slack by the layout estimate           47
=====================================  =========================================

The worst ``ep_clk`` path now runs in the upsizer of the initiator port,
from its R slice (``g_ini_up.u_upsize.u_r_slice.main_data_q[131]``) into
the lane data of its read queue (``u_read_queue.lane_data_q[606]``), with 28
cells. It has the same form as the downsizer path that the layout on commit
``f899591`` closed by buffering, but the tile has not been laid out on this
commit. The worst ``clk`` path runs from the slot table of the initiator NI
(``u_ini_ni.u_slots.slot_q[1884]``) into the reorder release
(``u_ini_ni.u_reorder.u_release.wr_worst_q[6]``).

On commit ``8aa7ce2``, which adds the endpoint clock restructuring of the
converters (ID queue heads that hold their next entry, staged pushes, the
upsizer's lane lookup ahead of its R slice, shorter split arithmetic),
``make synth TOP=tmw_tile SYNTH_THREADS=2`` gave the figures below for tile
0 (64-bit initiator and target ports) and, with ``SYNTH_PARAMS="Tile=12"``,
for tile 12 (256-bit initiator, 64-bit target).

=====================================  ====================  ====================
Figure                                 tile 0                tile 12
=====================================  ====================  ====================
cells                                  236,289               254,890
registers                              45,162                49,795
cell area                              37,173.8              39,871.1
worst slack, ``clk`` (SS)              46.6                  85.3
worst slack, ``ep_clk`` (SS)           -74.4 (miss)          -107.7 (miss)
=====================================  ====================  ====================

In tile 0 the worst ``ep_clk`` path still runs from the target downsizer's
R slice (``g_tgt_down.u_downsize.u_r_slice.main_data_q[67]``) into the lane
data of its read queue (``u_read_queue.lane_data_q[196]``). In tile 12 it
runs from the W data of the 256-bit initiator port (``ini256_req_i[381]``)
into the write piece store of its downsizer
(``g_ini_down.u_downsize.u_wpiece.storage[0][23]``), after the input budget
of the port. The worst ``clk`` paths are in the initiator NI's slot table
(tile 0) and from the target NI's request buffer into its filter (tile 12).
Neither commit was laid out, and the full top was not synthesized again.

On commit ``fe905c5`` tile 0 still missed, by -134.8 ps at ``ep_clk``
(+12.2 ps at ``clk``), now from the target downsizer's B slice
(``u_b_slice.main_data_q[2]``, the lane bits) through the pop of its write
queue into ``u_write_queue.lane_head_q[0]``. Bit 381 of ``ini256_req_i`` in
the tile 12 path above is bit 2 of AWSIZE, so that path ran from the write
address through the splitter into the write piece FIFO, not from W data.

Commit ``5e1275b`` pops both ID queues of the downsizer one cycle after the
last response of a burst, from registers, and takes the AW of the 256-bit
initiator port from a copy registered a cycle after the offer (Clock and
width conversion note, section Downsizer). ``make synth TOP=tmw_tile
SYNTH_THREADS=2`` on that commit gave the figures below, for tile 12 with
``SYNTH_PARAMS="Tile=12"``. Both clocks meet in both tiles.

=====================================  ====================  ====================
Figure                                 tile 0                tile 12
=====================================  ====================  ====================
cells                                  236,948               254,634
registers                              45,178                49,882
cell area                              37,278.9              39,962.6
worst slack, ``clk`` (SS)              54.5                  64.1
worst slack, ``ep_clk`` (SS)           47.4                  39.1
slack by the layout estimate           46                    35
=====================================  ====================  ====================

The worst ``ep_clk`` path of tile 0 runs from the staged push of the target
downsizer's read queue (``u_read_queue.g_push_register.push_id_q[6]``)
through the lane match into ``lane_head_q[10]``, and its worst ``clk`` path
lies in the initiator NI's slot table. In tile 12 the worst ``ep_clk`` path
runs from ARSIZE of the 256-bit initiator port (``ini256_req_i[17]``), after
the input budget of the port, through the AR splitter into the AR crossing
FIFO (``u_ini_cdc.u_ar_fifo.storage[3][20]``). The worst ``clk`` path of
tile 12 runs in the target NI's issue unit, from ``u_issue.r0_q[132]`` to
``u_issue.beat_q[558]``. The layout estimate of synthesis names the AR
splitter's state to ``tgt64_req_o`` as the latest path of tile 0, through
AR of the target port, which had no register on this commit. Neither tile
was laid out on this commit.

Commit ``ae57148`` adds a register slice on AR of the 64-bit target port.
The same runs then gave the figures below. Both clocks meet in both tiles.

=====================================  ====================  ====================
Figure                                 tile 0                tile 12
=====================================  ====================  ====================
cells                                  237,288               255,352
registers                              45,245                50,025
cell area                              37,233.8              39,995.9
worst slack, ``clk`` (SS)              99.7                  42.7
worst slack, ``ep_clk`` (SS)           117.7                 77.7
slack by the layout estimate           3                     46
=====================================  ====================  ====================

The worst ``ep_clk`` path of tile 0 still runs from the staged push of the
read queue of the target downsizer into its lane data
(``u_read_queue.lane_data_q[80]``), and that of tile 12 from ARSIZE of the
256-bit initiator port into the AR crossing FIFO. The worst ``clk`` paths run
from the target NI's input unit into its filter (``u_filter.update_seq_q[3]``,
tile 0) and in the initiator NI's slot table (tile 12). The layout estimate
of tile 0 leaves 3 ps, on a path from the read pointer of the target
crossing's W FIFO to the W data of ``tgt64_req_o``. The estimate of tile 12
names a path from the R slice of the initiator downsizer to
``ini256_rsp_o``. Neither tile was laid out on this commit, and the full top
was not synthesized.

Commit ``7acb937`` sends AW, W and AR of every target port from register
slices (Clock and width conversion note, section Target port slices), so the
W data of ``tgt64_req_o`` no longer leaves the W FIFO's read multiplexer and AR
no longer leaves the downsizer's own slice. The same two runs gave the
figures below.

=====================================  ====================  ====================
Figure                                 tile 0                tile 12
=====================================  ====================  ====================
cells                                  236,760               255,103
registers                              45,606                50,318
cell area                              37,339.3              39,990.2
worst slack, ``clk`` (SS)              34.0                  -21.2 (miss)
worst slack, ``ep_clk`` (SS)           82.5                  44.0
slack by the layout estimate           2                     1
=====================================  ====================  ====================

The miss of tile 12 runs on the fabric side of the target crossing, from the
head of the write address queue (``u_tgt_cdc.g_target.u_pending.read_q``)
through the beat address arithmetic of the W runs into the write enables of
the W FIFO (``u_tgt_cdc.u_w_fifo.storage[3][17]``). The last 680 ps of the
path drive a write enable with 142 loads. Commit ``d2e630c`` writes the free
entry at the write pointer of every crossing FIFO on each edge with room, so
the enables start from the pointer and the full compare, and only the
pointer itself waits for the valid of the source. On that commit the runs
gave:

=====================================  ====================  ====================
Figure                                 tile 0                tile 12
=====================================  ====================  ====================
cells                                  237,953               254,546
registers                              45,606                50,309
cell area                              37,495.3              39,944.2
worst slack, ``clk`` (SS)              32.4                  -6.5 (miss)
worst slack, ``ep_clk`` (SS)           111.6                 73.8
slack by the layout estimate           25                    11
=====================================  ====================  ====================

Tile 12 still misses the fabric clock, now by 6.5 ps inside the issue unit of
the target NI, from ``u_tgt_ni.u_issue.r0_q[137]`` to
``u_tgt_ni.u_issue.beat_q[486]`` (the same pair of registers as the worst
``clk`` path of commit ``5e1275b``, which met by 64.1 ps). The total negative
slack is 32.1 ps. The crossing path above no longer is the worst one. The
worst ``clk`` path of tile 0 lies in the initiator NI's slot table, and the
worst ``ep_clk`` paths are those of commit ``ae57148`` (the read queue of
the target downsizer in tile 0, ARSIZE of the 256-bit initiator port into the
AR crossing FIFO in tile 12). Each run took 4 to 8 minutes with
``SYNTH_THREADS=2`` on a loaded machine. Neither tile was laid out on these
commits.

Commit ``fb8a998`` merges the initiator NI's early re-send path, the answer
allowance and the other changes of the main line of that time into the
branch, and ``make synth TOP=tmw_tile SYNTH_THREADS=2 SYNTH_PARAMS="Tile=12"``
then missed both clocks of tile 12 (254,323 cells, 50,394 registers, cell
area 40,047.9, total negative slack 46.3 ps):

* ``clk`` by 29.7 ps, inside the initiator NI's slot table, from
  ``u_ini_ni.u_slots.slot_q[584]`` to ``u_ini_ni.u_slots.dst_sel_hot_q[1]``.
* ``ep_clk`` by 14.7 ps, from the R slice of the initiator downsizer
  (``g_ini_down.u_downsize.u_r_slice.main_data_q[132]``, the lane bits)
  through the lane select of the wide read data to ``ini256_rsp_o[179]``,
  the path that the layout estimate of commit ``ae57148`` named. The last
  600 ps of it drive a select with 130 loads.

The downsizer's read path was not changed between commit ``d2e630c``, where
it met, and this one. Tile 0 met both clocks on this commit, with 3.9 ps at
``clk`` (from the initiator NI's slot table into its reorder release) and
58.2 ps at ``ep_clk`` (the read queue of the target downsizer).

Commit ``a263744`` changes the logic behind these paths and behind the ones
that took their place while it was reworked:

* the re-send scheduler of the slot table picks its destination from a mask
  of the tiles after the last one served, with one OR tree per tile, where
  the search from a moving start had synthesized into a chain through all
  sixteen tiles,
* the slot table keeps the done flag of every slot in a register for the
  reorder release, and checks its write and re-send candidates against the
  table through one-hot copies of their slots,
* the initiator downsizer works out the groups of a wide R beat that take
  the narrow beat for every lane, from the lane's head copy
  (``lane_data_o`` of the ID queue), and the slice's lane selects the
  result, so the lane select no longer runs through the size and address
  decode into the select of every data bit of ``ini256_rsp_o``,
* the burst splitter and the AR copy of the downsizer load their registers
  without the valid of the port on the enables,
* the target NI's filter forms both differences to ``expected`` by a
  parallel prefix and selects the update of ``expected`` from registered
  candidates (Target network interface note, Timing).

The same commit also offers an AR to the target crossing in the cycle the
filter issues it (Target network interface note, AXI master side), which
adds the filter's decision to the crossing's write pointer inside the tile.
``make synth TOP=tmw_tile SYNTH_THREADS=2`` then gave the figures below, for
tile 12 with ``SYNTH_PARAMS="Tile=12"``. Both clocks meet in both tiles, and
the total negative slack is zero.

=====================================  ====================  ====================
Figure                                 tile 0                tile 12
=====================================  ====================  ====================
cells                                  237,104               254,433
registers                              45,811                50,587
cell area                              37,497.9              40,060.4
worst slack, ``clk`` (SS)              88.2                  85.8
worst slack, ``ep_clk`` (SS)           49.7                  121.8
slack by the layout estimate           29                    7
=====================================  ====================  ====================

The worst ``clk`` path of tile 0 runs from the reorder unit's offer
(``u_ini_ni.u_reorder.offer_q[108]``) into the slot table, and that of tile
12 from the reorder release's head pointers into its read offset
(``u_release.rd_offset_q[5]``). The worst ``ep_clk`` paths lie in the read
queue of the target downsizer in both tiles, from its staged push into a
head copy (tile 0) and from its free entries into the pool (tile 12). While
this was reworked, runs of nearly equal RTL moved the worst ``clk`` slack of
tile 12 by more than 150 ps, each time on a path out of the target NI's
stage F or the slot table that the list above then shortened, so these
figures have less margin than they show. Neither tile was laid out on this
commit, and the full top was not synthesized.

On the same commit ``make synth TOP=tmw_ini_ni`` gave 47.6 ps (worst path
from ``inj_ready_i`` into the write queue count of the slot table) and
``make synth TOP=tmw_tgt_ni`` gave 120.0 ps (worst path into ARVALID of
``axi_req_o``, which now follows the filter's decision, against the output
budget of 40% that the block constraints give it). The layout estimate of
the target NI block misses its clock by 1 ps on a path of the same kind.
Inside the tile that output ends at the crossing's write pointer a few gates
later, not at a port.

The AR offered in the cycle of its issue was taken out again on commit
``f84d0f2`` (Clock and width conversion note, Target port slices), and the
rest of the list above stays. On that commit the same runs gave the figures
below. Tile 0 misses the endpoint clock and tile 12 the fabric clock, on
paths that the change does not touch: the read queue of the target
downsizer (from its staged push into a lane's head copy) and the slot table
of the initiator NI. ``make synth TOP=tmw_tgt_ni`` gave 206.6 ps (from
``slave_reset_i`` into the read table) and ``make synth TOP=tmw_ini_ni``
47.6 ps.

=====================================  ====================  ====================
Figure                                 tile 0                tile 12
=====================================  ====================  ====================
worst slack, ``clk`` (SS)              96.2                  -54.0
worst slack, ``ep_clk`` (SS)           -48.5                 64.4
=====================================  ====================  ====================

The same two runs on commit ``c2b293d``, whose tile RTL is that of
``f84d0f2``, gave these figures again to the tenth of a picosecond, and so
did the worst paths. A run repeats its result on the same RTL, and the spread
between runs comes from changes of the RTL, also far from the worst path.

The worst ``ep_clk`` path of tile 0 ran from the staged ID of the push
(``u_read_queue.g_push_register.push_id_q``) through the compare with the
IDs of the eight lanes, the lane select and its compare with the lane of the
pop into the head copies (``lane_data_q``), in 22 cells. Commit ``d6b0f3f``
matches the lane of a staged push a cycle ahead and keeps it one-hot in a
register (Clock and width conversion note, Per-ID queues). Every lane then
takes its update from the one-hot lanes of push and pop, so the compare is
no longer in front of the head copies and no lane number is compared there.
The function and the cycle count are those of the queue before, and
``top_throughput`` gave the figures of commit ``c9d6c19`` on all eight seeds.
``make synth TOP=tmw_tile SYNTH_THREADS=2`` on that commit gave:

=====================================  ====================  ====================
Figure                                 tile 0                tile 12
=====================================  ====================  ====================
cells                                  235,881               254,216
registers                              45,827                50,619
cell area                              37,434.9              40,058.7
worst slack, ``clk`` (SS)              81.3                  71.5
worst slack, ``ep_clk`` (SS)           7.7                   49.1
total negative slack                   0                     0
=====================================  ====================  ====================

We read every path with less than 20 ps of slack from the netlists of both
runs, timed again as written, which gave each run's own worst slacks within
0.4 ps. Tile 12 has none. In tile 0 the only ones are six W endpoints of the 64-bit target port slice
(``g_tgt_down.u_port_slice.u_w_slice.main_data_q``, 7.7 ps). They run from
the read pointer of the target crossing's W FIFO through its read
multiplexer, the adder of the beat offset within a run and the lane decode of
the strobes (``tmw_axi_cdc``), and end in the downsizer's select of the narrow
strobes and the slice. The worst path into the read queue of the target
downsizer has 166.7 ps of slack in tile 0 (-48.5 ps before) and 177.8 ps in
tile 12 (64.4 ps before, into its pool). Tile 12 meets the fabric clock by
71.5 ps in the initiator NI's slot table, which the change does not touch and
which missed by 54.0 ps on commit ``c2b293d``. This is the spread between
nearly equal RTL, and that path keeps its depth.

Commit ``01e089f`` also takes the pool entry of a staged push from a
register, chosen at the edge before (same note). The search over the 48
entries had been built as a chain, and in a trial of the merged tree below
without this change it ran into the pool of the initiator downsizer's read
queue of tile 12 with 30.3 ps to spare. Commit ``3734e40`` merges the port
slices that cut requests at a fabric reset (Clock and width conversion note)
into these changes, and ``make synth TOP=tmw_tile SYNTH_THREADS=2`` on it gave
the figures below, with the endpoints under 20 ps of slack listed by the run
itself. There are none in either tile.

=====================================  ====================  ====================
Figure                                 tile 0                tile 12
=====================================  ====================  ====================
cells                                  237,753               257,078
registers                              45,905                50,703
cell area                              37,591.9              40,246.7
worst slack, ``clk`` (SS)              67.7                  39.6
worst slack, ``ep_clk`` (SS)           81.9                  53.5
total negative slack                   0                     0
slack by the layout estimate           0                     1
=====================================  ====================  ====================

The worst ``clk`` paths of both tiles lie in the initiator NI's slot table
(from the reorder unit's offer in tile 0), and the worst ``ep_clk`` paths in
both tiles are the W strobe paths of the target crossing described above. The
read queues of the downsizers have 186 ps or more, timed again from the
netlists. The trial of the merged
tree without the entry register missed the fabric clock of tile 12 by
160.0 ps, on the fabric side of the target crossing (from
``u_tgt_cdc.g_target.u_pending.read_q`` through the beat arithmetic of the W
runs into ``run_beats_q``), which neither change touches. Figures that swing
this far between nearly equal RTL leave these tiles with less margin than
they show. Neither tile was laid out on this RTL.

On the release's tile RTL, the merge of these changes with the slot table of
the initiator NI (Initiator NI note, Slot life of a read) and the
confirmation cap parameter (commit ``87d89df``, whose tile RTL is that of
``8650ce3``), the same targets gave the figures below.

=====================================  ====================  ====================
Figure                                 tile 0                tile 12
=====================================  ====================  ====================
cells                                  235,381               254,094
registers                              45,905                50,634
cell area                              37,335.1              39,995.9
worst slack, ``clk`` (SS)              17.1                  52.3
worst slack, ``ep_clk`` (SS)           116.2                 20.3
total negative slack                   0                     0
slack by the layout estimate           1                     2
=====================================  ====================  ====================

Both tiles meet both clocks. The worst ``clk`` path of both is again in the
slot table, in tile 0 from a slot's done flag through the reorder release
into a slot register. The worst ``ep_clk`` path of tile 12 runs from the
256-bit initiator port through the downsizer into the AR FIFO of the
initiator crossing, and that of tile 0 ends in the R path of the target
downsizer. Tile 0's fabric clock has 50 ps less than in the run of
``3734e40``, which lacked the slot table change, so its margin is small
against the spread of these runs.

With the release constraints (section Clock uncertainty) the tiles of
commit ``7d86924`` missed. Tile 0 had +7.8 ps on ``clk`` and -3.0 ps on
``ep_clk``, tile 4 +178.5 and -69.3 ps, and tile 12 -3.6 and -152.4 ps.
The endpoint misses lay in the lanes of open IDs at the target crossing,
which ``tmw_open_ids`` now holds, and tile 12's fabric miss ran from the AW
register of the initiator NI's burst split into the piece registers of the
slot table. These structures keep those paths and the ones next to them
short:

* the write piece on offer is split a cycle ahead into a register
  (Initiator NI note, Write path),
* the oldest live pointer, the QoS counts and the release picks select
  between flops or by one-hot masks, each read list keeps its head's
  release data, and the read release keeps the link of its stream's slot
  (Initiator NI note, Release),
* the target NI compares the ID of an R beat with its table a cycle ahead
  (Target network interface note, Timing),
* the downsizer's splitter works out the first piece from the port apart,
  the container test needs no adder, the upsizer tests packing for every
  size at once, and the ID queues take their entries, lanes and head copies
  from registers (Clock and width conversion note).

``make synth TOP=tmw_tile SYNTH_THREADS=2``, with ``SYNTH_PARAMS="Tile=4"``
and ``"Tile=12"`` for the other two, gave the figures below on commit
``bae9de1``, which holds these changes and the module of open IDs.

=====================================  ============  ============  ============
Figure                                 tile 0        tile 4        tile 12
=====================================  ============  ============  ============
cells                                  257,729       242,074       273,416
registers                              49,624        46,600        53,850
cell area                              40,871.6      38,709.2      43,372.5
worst slack, ``clk`` (SS)              104.6         103.4         190.9
worst slack, ``ep_clk`` (SS)           104.6         110.9         133.3
total negative slack                   0             0             0
slack by the layout estimate           24            17            6
=====================================  ============  ============  ============

Every clock meets. The worst ``clk`` paths run from the write release into
the span gate of a destination (tile 0), from a destination's oldest open
pointer into the injector's output register (tile 4), and inside the slot
table (tile 12). The worst ``ep_clk`` paths of tiles 0 and 4 run from the
initiator port (AWVALID in tile 0, BREADY in tile 4), after the input budget
of the port, into the write counts of the initiator crossing, and that of
tile 12 from the lane of the
target downsizer's R slice into its per-ID state. The layout estimate of
tile 12 names the path from the initiator downsizer's R slice to
``ini256_rsp_o``, which has no output slice (Clock and width conversion
note, Verification). On commit ``9c4734d``, without the link register of
the read release, the same runs gave 164.6, 146.3 and 29.6 ps on ``clk``
and 99.5, 24.4 and 32.3 ps on ``ep_clk``. Between runs of nearly equal RTL
single figures move by more than 150 ps on paths that no change touches, so
these margins are smaller than they look. None of these tiles was laid out.

4x4 top synthesis
~~~~~~~~~~~~~~~~~

Measured by ``make synth TOP=tmw_noc SYNTH_THREADS=4`` on commit
``3d40fe9``: the full 4x4 mesh with its 16 tiles and 176 macros. This run
used the SDC before commit ``ec8b78e``, which gave the AXI ports of the NIs
to the fabric clock, so paths between those ports and the endpoint logic
were cut as crossings and are not in the figures. Three
earlier runs on the same commit were killed for want of memory while the
machine ran other jobs; the run that finished peaked at 14.2 GB.

=====================================  =========================================
Figure                                 Value
=====================================  =========================================
cells                                  4,334,927, of them 176 macros
registers                              926,699
cell area                              682,417.5, of it 48,433.1 in macros
worst slack, ``clk`` (SS)              -580.6 (miss)
worst slack, ``ep_clk_<t>`` (SS)       -342.5 to -40.9, every one a miss
slack by the layout estimate           -352 at ``clk``; -163 to -40 at eight
                                       endpoint clocks, met at the others
run time                               17 min 16 s (4 threads, 14.2 GB)
=====================================  =========================================

======================  ===========  =============================================
Clock                   Worst slack  Worst path ends in
======================  ===========  =============================================
``clk``                 -580.6       initiator NI slot table of tile 0
``ep_clk_0``            -163.7       target downsizer, from the AW crossing
``ep_clk_1``            -273.7       initiator read table of the AXI crossing
``ep_clk_2``            -87.2        initiator read table of the AXI crossing
``ep_clk_3``            -183.6       initiator read table of the AXI crossing
``ep_clk_4``            -88.3        target upsizer read queue
``ep_clk_5``            -90.5        initiator read table of the AXI crossing
``ep_clk_6``            -40.9        initiator read table of the AXI crossing
``ep_clk_7``            -158.9       initiator read table of the AXI crossing
``ep_clk_8``            -189.2       initiator read table of the AXI crossing
``ep_clk_9``            -92.1        initiator read table of the AXI crossing
``ep_clk_10``           -160.9       initiator read table of the AXI crossing
``ep_clk_11``           -169.7       target upsizer read queue
``ep_clk_12``           -254.9       initiator downsizer AW split
``ep_clk_13``           -83.8        initiator read table of the AXI crossing
``ep_clk_14``           -93.4        initiator read table of the AXI crossing
``ep_clk_15``           -342.5       target downsizer AW split, from the AW
                                     crossing
======================  ===========  =============================================

The worst ``clk`` path runs in the initiator NI of tile 0 from the
destination select of the slot table
(``g_tile[0].u_tile.u_ini_ni.u_slots.dst_sel_q[1]``) into its resend
candidate (``u_slots.rs_cand_o[21]``), with 60 cells and an arrival of
3,147 ps; its first gates fan out to 35 and 34 loads. The worst endpoint
path is that of the tile alone (``u_tgt_cdc.u_aw_fifo.dst_rptr_bin_q[0]`` to
``g_tgt_down.u_downsize.u_aw_split.addr_q[11]`` in tile 15, 2,176 ps in the
1,876 ps period). None of the worst paths passes a macro. These are NI and
converter paths, left as they stand here. The top has not been laid out.

Two later runs of ``make synth TOP=tmw_noc SYNTH_THREADS=2`` on the RTL of
commit ``dd185c5`` gave no figure. The first was killed by the kernel for
want of memory after 51 minutes, at 5.2 GB and still in word-level
optimisation, while the machine ran other jobs. The second was stopped after
43 minutes, again in word-level optimisation, to leave the machine to the
tile layout. The port budgets of commit ``aa08d6d`` change no port of the
top, so they do not bear on its figures.

Not run
-------

* Layout of the 4x4 mesh and of the full 4x4 top. The mesh is laid out at
  the reduced size of 2x2 and the tile whole.
* A tile layout on the RTL of commit ``52ba664``, which brings the fabric
  clock restructuring of both NIs. It reached the design too late for a
  layout (see Tile synthesis).
* A figure of the full 4x4 top synthesis today (see 4x4 top synthesis).
* Gate-level simulation with delays from the layout, and the tile netlists of
  tiles 1 to 15.
