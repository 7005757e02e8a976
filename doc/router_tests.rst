Router and mesh tests
=====================

The router testbench (``dv/router``) places one ``tmw_router`` in the mesh
and plays its four neighbours and the two network interfaces of its tile. The
mesh testbench (``dv/mesh``) drives the sixteen local ports of ``tmw_mesh``.
Both compute every expected value from the routing reference model and from
a link code of their own, written from the code rule in the architecture
note ("Links and flits"). The route state encoding belongs to the route unit,
so the testbenches take route states from a copy of ``tmw_route_unit`` and
compare output ports and verdicts with the model.

Router testbench
----------------

Tile 5, (1,1), is built from ``tb_router.f`` and the corner tile 0, (0,0),
from ``tb_router_corner.f``. The scenario is chosen with ``+test=<name>``.

Every cycle the neighbour models drive a control and flit codeword, a credit
word and a mirror word on each link, with a heartbeat that toggles in every
word from a random phase. A sender uses a credit three cycles after it sees
it on ``bwd_o``, as an upstream router would, and keeps one packet at a time
per VC. A receiver checks every word of the router (clean code, toggling
heartbeats, mirror equal to ``dr_o``), never lets a VC hold more than six
flits and returns credits either at once (three cycles after the flit) or
after random delays and stalls. The local sink returns at most one credit a
cycle, except in ``local_credits``. At a kill of the router the local
sender gives up one credit of every VC whose packet the kill cuts, as the
NIs do (Router note, "Local port").

Packets are made by walking the model's path from a random source to a
random destination until it enters the router on the wanted port, so every
head carries the output port, route state and verdict that the upstream
routers would have written. A packet whose path took an early hop before the
router (routing note, "Early switch") is sent in class 1 as an upstream
router would have sent it: a request when the parity of its source and
destination is 1, a response in half the cases. The scoreboard checks for
every packet:

- it leaves by the port the lookahead named, on VC
  ``{message class, class_after(class, in port, out port)}``, except on an
  early hop, where a request leaves in class 1 exactly when its parity is 1
  and a response may leave on either VC of its message class (the early
  rule is written in the testbench, apart from the RTL),
- its flits are unchanged, in order and never interleaved with another
  packet on one output VC, and packets of one input VC keep their order,
- the head leaves with the next router's output port and verdict from the
  model, evaluated with the mirrored registers, and with the route state of
  the route unit copy, or with the unreachable verdict where it leaves in
  class 1 and the model would move east at the next router,
- a head that arrives with the verdict is ejected locally and keeps it,
- a head that stayed two age periods (``2**TimeoutW`` cycles each) or more
  in the router leaves poisoned, and one that stayed one period or less
  leaves clean. The testbench does not model the phase of the age pulses,
  so a head held between the two may leave either way. The time is counted
  from the cycle the router took the head to the cycle it left, and eight
  cycles of slack cover the link and pipeline.

At the end every packet must be complete, swallowed, cut by a dead input
and closed by a poisoned tail, or accounted for at a dead output (flits that
left plus ``drained`` events equal the flits taken toward it). All credits
must be back, every port must report its VCs empty, and the event counts
must equal what was injected.

========================  ===================================================
Test                      What it checks
========================  ===================================================
``random``                Six phases of traffic on all inputs and VCs with
                          mixed QoS and backpressure, and single-bit errors
                          on every word kind throughout. Between phases a
                          restore and config flits set the router's
                          registers to a random fault map, and the last
                          phase uses random mirrors and upstream registers
                          to reach detours and verdicts.
``perf``                  Zero-load latency of every input to every output,
                          then 150 five-flit packets on one VC with no
                          backpressure.
``single``                Single-bit errors in idle and flit control words,
                          head and body flits, credit words and mirror words
                          of every link: data intact, ``corrected`` counted.
``poison``                Three double errors on body flits: poisoned, slot
                          and position kept, port alive.
``ue_limit``              Four double errors reach the threshold: the port
                          dies with ``DeadUe``.
``swallow``               Double errors on two heads: the packets vanish,
                          credits come back, ``head_swallowed`` counted.
``ctrl_double``           Double error on an idle control word inside an
                          open packet (``ctrl_double_flit``: on a body flit).
``credit_double``         Double error on a credit word.
``freeze``                Forward bundle frozen at a valid body flit (DR-8).
``hb_ctrl``               One control word without a toggle, one
                          ``hb_missed`` counted.
``hb_credit``             The same on a credit word.
``credit_over``           A credit for a VC whose counter is full.
``overrun``               A flit into a VC that a blocked output has filled.
``kill``                  ``kill_port`` under traffic, a restore with the kill
                          held (announced again in the new epoch), then a
                          restore with the kill cleared and traffic through
                          the revived port. ``neighbor_kill`` does the same
                          with ``neighbor_killed``.
``kill_router``           Every output silent, ``local_dead_o`` high.
``kill_router_restore``   Four kills and restores of the router while the
                          tile sends packets to itself. Each kill finds a
                          packet of the tile half sent, in two of them with
                          its VC full, and the tile holds its local output
                          credits from the kill to up to 30 cycles past it.
                          The restore follows as soon as the link inputs are
                          empty, so the router revives with tile flits
                          buffered. The local output is checked by its flit
                          count (flits left plus ``drained`` equal the flits
                          taken toward it), the tile's counters never pass 6
                          and are full at the end, and the router never
                          overruns the tile.
``config``                Config flits with equal, higher and old-epoch
                          counts, or a lower count with a double error in
                          its flit code, change nothing. Lower counts update
                          ``dr_o`` and leave with one more by the opposite
                          port. Restores bring the edge distances back.
``mirror_double``         Mirror words with double errors for 300 cycles
                          under traffic: the router keeps the last good
                          registers, so every lookahead still matches the
                          model, and each such word is counted as
                          ``uncorrectable``.
``corrected_burst``       Twelve times, single-bit errors on two to four of
                          the control, flit, credit and mirror words of one
                          loaded port at once. Every corrected word must be
                          counted, and the test fails if no cycle carried
                          two of them.
``timeout``               A neighbour that never drives a good word after
                          reset is declared dead with ``DeadTimeout``.
``local_credits``         As ``random``, with both network interfaces
                          returning local output credits in the same cycle.
``age``                   Four rounds in which one output returns no
                          credit for a while, so the first six flits leave
                          and the next six wait in the input VC: 4,496
                          cycles with one-flit packets from a link, then
                          1,648 cycles (heads must leave clean, which also
                          shows that slot ages restart), 4,496 cycles with
                          two-flit packets from the local input, and 6,144
                          cycles toward the local output with three-flit
                          packets (heads poisoned, body and tail flits
                          clean). A round fails unless every head that
                          waited falls in the band it checks.
``early``                 Tile 5 only. Streams toward W and toward N from
                          every other input under backpressure, in which
                          responses on early hops must leave in both
                          classes.
                          Then DR-16 in our coordinates: with link
                          (2,1)-(2,2) dead, an Extended-XY packet from (3,0)
                          to (2,3) enters from S and leaves by N, and the
                          next router would turn back east. In class 0 it
                          leaves with port E, in class 1 with the
                          unreachable verdict. Last, port W is killed under
                          streams of class-1 packets from E, N and S, and
                          every packet must end delivered or accounted for
                          at the dead port.
``local_kill_exact``      Ten kills of the whole router, each 2 to 16 cycles
                          long, while the tile fills local VCs 0, 2 and 3
                          with one-flit and five-flit packets and, in most
                          rounds, the links carry packets too. Every third
                          kill lasts two cycles, comes once a local VC is
                          full and leaves the links idle, so the restore
                          follows at once. The tile keeps counting its
                          credits across the kill.
``local_kill_late``       As ``local_kill_exact``, with a tile that sees
                          ``local_dead_o`` one cycle late, as the NIs do
                          behind their offer register. It offers a flit in
                          the first dead cycle, gets that credit back and
                          sends nothing in the cycle of the revival.
``local_kill_offer``      As ``local_kill_exact``, with the tile offering
                          flits while ``local_dead_o`` is high.
``local_kill_hold``       The tile keeps the flits of its local output VCs
                          from before the kill until 20 to 60 cycles after
                          the revival, and the links send bursts toward it
                          once the router is back. While the router is dead
                          it frees each VC down to five flits, as the
                          initiator NI's staging buffer does, because the
                          local output needs a credit for every grant then
                          too. The local input is empty at every kill.
========================  ===================================================

Every fatal fault must kill the port within three cycles with the right
reason and one ``port_died`` pulse. The dead port must drive all-zero
forward, credit and mirror words, its register must read 0, a config flit
with count 1 must leave by the opposite port within four cycles of the
fault, and open packets of the dead input must end in a poisoned tail. The
other ports then carry a second round of traffic.

In the ``local_kill`` tests the testbench also plays the register block. It
clears the kill, writes ``START`` 1 to 4 cycles later and gives the restore
pulse once every link port shows its VCs empty. The tile takes a flit as
sent in every cycle in which ``local_dead_o`` is low and it holds a credit
of that VC. At the kill it gives up one place of every VC whose packet is
open, for the tail that the router makes, and owes it when the VC is full.
That tail returns a credit like a flit of the tile. A credit pulse in cycle c
stands for a grant in cycle c - 1, so the flit or tail must leave by an
output in cycle c + 1, or a ``drained`` event must come in that cycle. From
this the testbench knows in every cycle how many places of each local input
VC the tile's flits and the router's tails take, and checks that

- in the cycle of the revival the tile's count of every VC is six less that
  number (-1 when a tail took the spare entry of a full VC), and no credit
  takes it above six later,
- no flit offered while ``local_dead_o`` is high is taken, and no local
  output VC of the tile ever holds more than six flits,
- at the end every flit taken from the tile and every tail made for it
  returned one credit and left by an output or was drained, and every flit
  taken toward an output left by it or was drained there.

The scoreboard's framing checks apply as in the other tests, so a cut
packet must end in a poisoned tail and no packet may run into another.

Mesh testbench
--------------

The network interface models inject packets with the source router's output
port and route state and sink every flit by its unique id. A packet made on a
settled map must come out exactly once and intact at the tile where the
model delivers or ejects it, with the verdict where the model gives one and
on the VC of its last link's class. Where the path has an early hop on which
the packet is still in class 0 (Routing note, Early switch), class 1 is
accepted as well. The testbench decides the early hops itself from the rule
of the routing note and the model's path and registers, and prints how many
strict packets arrived in class 1 that way.

================  =============================================================
Test              What it checks
================  =============================================================
``all2all``       Every tile to every tile, both algorithms, twice.
``dr1``           Four flows around the square (1,1) (2,1) (2,2) (1,2) that
                  close the DR-1 cycle, with four more sources behind them, 640
                  five-flit packets at once. All must finish within the
                  watchdog.
``kill_link``     A random link is killed on both ends under uniform load. Every
                  router whose registers change must reach the model's values
                  and hold them. Then every pair is sent on both algorithms.
``two_faults``    Two links of one row killed in the same cycle: registers
                  converge to the minimum.
``restore``       Two links killed, one kill cleared and a restore: registers
                  back to the edge distances but for the link still killed,
                  epochs flipped everywhere, traffic over the revived link.
``restore_load``  Every source backlogged with 64-byte packets. Six links a
                  run, the first (1,2)-(2,2), are killed in turn, each cleared
                  5 to 30 cycles later and restored two cycles after that.
                  Both ends must take the same decision at that restore. Ends
                  still dead are restored again once the status shows both
                  empty, as the register block does. Afterwards both ends are
                  alive with reason 0, every register is at its edge distance
                  and the kill has counted exactly two port deaths. Packets
                  in flight at a kill, and packets made in the 16 cycles after
                  a kill or after a restore that leaves the link dead, may be
                  cut or drained.
``reroute``       One or two random faults, routers included, then every pair
                  on both algorithms against the model for the new map.
``freeze``        The forward bundle from (1,1) to (2,1) is forced to the word
                  it carries under load (DR-8). (2,1) must declare its west
                  port dead as fatal and (1,1) its east port, the registers
                  follow as for a kill, and every pair is sent afterwards.
``short``         Six rounds of 100 packets per tile, uniform random, with
                  every source backlogged: 35% one-flit and 30% two-flit
                  packets, the rest three to five flits, both algorithms, on
                  all four local VCs (XY packets also start on the class 1
                  VCs, which XY never leaves in a mesh without faults). Every
                  second round the sinks return credits up to four cycles
                  late, so the buffers fill. No assertion may fire.
``throughput``    Uniform random 64-byte packets (five flits), first offered at
                  0.5 flits per node per cycle, then with every source kept
                  four packets deep. Accepted flits per node per cycle are
                  measured over 4,000 cycles after 1,000 of warm-up, and the
                  test fails if the backlogged figure is below 0.5. A probe
                  prints how the valid VC fronts spent those cycles (won the
                  switch, waited for a credit, waited for the output VC, lost
                  the switch) and the output cycles left idle while a front
                  could have used them. With ``+transactions`` each load unit
                  is a 64-byte read or write instead: a request and the answer
                  that its target makes once the request has arrived (see
                  Throughput).
================  =============================================================

A packet in flight when a fault is made may end delivered, ejected with the
verdict, closed by a poisoned tail or drained, but only if its path crossed
the fault. No packet may arrive twice, and at the end every local VC must be
closed, every credit back and every router's VCs empty.

The announcement bound is checked per register. A register that falls to h
is fed by the router h hops away in that direction, whose own register that
way fell to 0 when it saw the fault, and it must hold its new value within
4h cycles of that router's. The fault manager note counts a hop the same
way. The time the routers beside the fault take to see it is printed
separately.

Figures
-------

All figures are printed by ``make test`` on the simulator.

==============================================  ========  ==================
Figure                                          Measured  Requirement
==============================================  ========  ==================
zero-load hop, link to link                     4         4
zero-load, local input to link                  3         3 (source router)
zero-load, link to local output                 4         4
one VC, accepted flits per cycle                1.000     1.0
config flit in to config flit out (router)      4         4
mesh announcement, cycles per hop (worst)       4.00      4
mesh, kill bit to the registers beside it       1
mesh, frozen link to the registers beside it    5
mesh, 64-byte packets, backlogged, worst of 8   0.525     at least 0.5
mesh, reads and writes, backlogged, worst of 8  0.571     at least 0.5
==============================================  ========  ==================

Throughput
~~~~~~~~~~

``mesh_throughput`` and ``mesh_throughput_rw`` (the same test with
``+transactions``, eight seeds as ``mesh_throughput_rw`` and
``mesh_throughput_rw_s2`` to ``_s8``) measure accepted flits per node per
cycle. With ``+transactions`` the testbench carries reads and writes as the
tiles do at the top level:

* A request leaves its initiator on XY, the algorithm that every destination
  has when no fault is known, on request VC 0. A read request has one flit
  and a write request five.
* The target makes the answer once the request's tail has arrived, on the
  algorithm opposite to the request's, on response VC 0: five flits for a
  read and one for a write.
* Each tile's local port sends one flit a cycle, in round robin between the
  initiator's and the target's packets, and each side sends its packets
  whole and in order.
* An initiator keeps at most the configured outstanding reads and writes
  open (32 of each). When backlogged it keeps four of its own requests
  queued, and the answers its target owes do not count towards them.

The test also prints the completed transactions times six flits, as
``top_throughput`` counts them. ``make test`` on commit ``241440b`` (the RTL
of commit ``9417b4b``) gave:

========  ============  ============  ===============================
Seed      offered 0.5   backlogged    backlogged, completed x 6
========  ============  ============  ===============================
1         0.499         0.542         0.538
2         0.501         0.547         0.541
3         0.512         0.527         0.529
4         0.502         0.549         0.546
5         0.508         0.526         0.528
6         0.503         0.530         0.530
7         0.492         0.535         0.533
8         0.501         0.544         0.541
========  ============  ============  ===============================

``mesh_throughput`` (64-byte packets, seed 1) accepted 0.506 at the offered
0.5 and 0.500 backlogged on the same commit, so the packet test met the
requirement without a margin.

With the early switch to class 1 (commit ``4af0344``, which holds the merge
of the early switch and the mesh testbench's acceptance of class 1 after an
early hop) the backlogged figures of seeds 1 to 8 were:

==========================================  =============================================
Traffic                                     backlogged, seeds 1 to 8
==========================================  =============================================
64-byte packets (``mesh_throughput``)       0.545, 0.525, 0.543, 0.541, 0.541, 0.556,
                                            0.551, 0.554
reads and writes (``mesh_throughput_rw``)   0.573, 0.571, 0.574, 0.578, 0.582, 0.587,
                                            0.579, 0.572
==========================================  =============================================

Before commit ``241440b`` the testbench made both packets of a transaction
at once, the answer queued at the target in the same cycle as the request at
the initiator, each on a random algorithm, and an initiator's queue depth
counted the answers its own target owed. Backlogged, seed 1 then reached
0.386. We measured the parts of the change on seed 1 with switches in a
working copy of the testbench that were not kept:

===============================================================  ==========
Testbench                                                        backlogged
===============================================================  ==========
answers made at once, random algorithms (before ``241440b``)     0.386
answers made at once, requests on XY, answers opposite           0.473
answers made on arrival, random algorithms                       0.412
answers made on arrival, requests on XY, answers opposite        0.494
as above, own requests only in the depth, outstanding limits     0.549
as above, with the local port arbiter (``241440b``)              0.542
===============================================================  ==========

The algorithms gave the largest part, the depth rule the second. In the run
before the change the local fronts waited for a credit in 39% of their
cycles. An initiator whose queue was full of the answers its target owed made
no request of its own, so its local port had packets on one VC only and
waited whenever that VC's packet stalled. With the fabric's own rules the
mesh accepts the read and write mix above the requirement on all eight
seeds. The local port arbiter changes the figure by less than the spread
between seeds.

Simulators
----------

Every test of this note passes ``make test`` on the simulator. Every router
test passed ``make test SIM=verilator`` before the event and buffer changes of the router note.
After them we reran ``random_s1``, ``perf``, ``swallow``, ``kill``,
``config``, ``local_credits``, ``hb_credit``, ``mirror_double``, both
``corrected_burst`` seeds, ``corner_random_s1``, ``tb_router_smoke``,
``tb_fault_mgr`` and ``tb_route_cmp`` there, and all passed. The mesh image is large
on Verilator: it took 15 to 27 minutes to build here, and one build on a
loaded machine ran past the runner's build limit of 1800 s. Built by hand
with the runner's options, it passed ``all2all``, ``dr1``, ``kill_link``,
``two_faults``, ``restore``, ``reroute`` and ``freeze`` on their first
seeds. A later build by hand (875 s) passed ``short``, ``throughput`` (0.509
backlogged, with Verilator's own random stream) and ``all2all`` on seed 1.

Known issues
------------

``local_credits`` failed until the output unit took local credits on several
VCs in the same cycle.

Limits of these tests
---------------------

- The route state of a head is compared with a copy of the route unit, so a
  wrong state that still gives the model's port is caught only by the route
  unit comparison test.
- The owed-credit slowdown after a swallow is not exercised.
- The mesh tests make faults with the kill bits, except ``freeze``, which
  forces one fixed link. Silent (all-zero) bundles are covered only at the
  router.
- Flits lost to a fault in the mesh are counted per packet, and the
  ``drained`` events only as a total.
- QoS levels are mixed, but only completion is checked, not the share each
  level gets.
- In the ``local_kill`` tests the neighbours hold nothing at a restore, so
  the pulse waits only for the router's own link ports.
- In ``local_kill_hold`` the tile holds at most five flits of a local output
  VC while the router is dead, so a router that grants one flit too many to
  a dead local output is not caught there. The tile holds all its flits from
  the revival on, where an extra credit overruns it.
