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
cycle, except in ``local_credits``.

Packets are made by walking the model's path from a random source to a
random destination until it enters the router on the wanted port, so every
head carries the output port, route state and verdict that the upstream
routers would have written. The scoreboard checks for every packet:

- it leaves by the port the lookahead named, on VC
  ``{message class, class_after(class, in port, out port)}``,
- its flits are unchanged, in order and never interleaved with another
  packet on one output VC, and packets of one input VC keep their order,
- the head leaves with the next router's output port and verdict from the
  model, evaluated with the mirrored registers, and with the route state of
  the route unit copy,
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
========================  ===================================================

Every fatal fault must kill the port within three cycles with the right
reason and one ``port_died`` pulse. The dead port must drive all-zero
forward, credit and mirror words, its register must read 0, a config flit
with count 1 must leave by the opposite port within four cycles of the
fault, and open packets of the dead input must end in a poisoned tail. The
other ports then carry a second round of traffic.

Mesh testbench
--------------

The network interface models inject packets with the source router's output
port and route state and sink every flit by its unique id. A packet made on a
settled map must come out exactly once and intact at the tile where the
model delivers or ejects it, with the verdict where the model gives one and
on the VC of its last link's class.

==============  =============================================================
Test            What it checks
==============  =============================================================
``all2all``     Every tile to every tile, both algorithms, twice.
``dr1``         Four flows around the square (1,1) (2,1) (2,2) (1,2) that
                close the DR-1 cycle, with four more sources behind them, 640
                five-flit packets at once. All must finish within the
                watchdog.
``kill_link``   A random link is killed on both ends under uniform load. Every
                router whose registers change must reach the model's values
                and hold them. Then every pair is sent on both algorithms.
``two_faults``  Two links of one row killed in the same cycle: registers
                converge to the minimum.
``restore``     Two links killed, one kill cleared and a restore: registers
                back to the edge distances but for the link still killed,
                epochs flipped everywhere, traffic over the revived link.
``reroute``     One or two random faults, routers included, then every pair
                on both algorithms against the model for the new map.
``freeze``      The forward bundle from (1,1) to (2,1) is forced to the word
                it carries under load (DR-8). (2,1) must declare its west
                port dead as fatal and (1,1) its east port, the registers
                follow as for a kill, and every pair is sent afterwards.
``short``       Six rounds of 100 packets per tile, uniform random, with
                every source backlogged: 35% one-flit and 30% two-flit
                packets, the rest three to five flits, both algorithms, on
                all four local VCs (XY packets also start on the class 1
                VCs, which XY never leaves in a mesh without faults). Every
                second round the sinks return credits up to four cycles
                late, so the buffers fill. No assertion may fire.
``throughput``  Uniform random 64-byte packets (five flits), first offered at
                0.5 flits per node per cycle, then with every source kept
                four packets deep. Accepted flits per node per cycle are
                measured over 4,000 cycles after 1,000 of warm-up, and the
                test fails if the backlogged figure is below 0.5. A probe
                prints how the valid VC fronts spent those cycles (won the
                switch, waited for a credit, waited for the output VC, lost
                the switch) and the output cycles left idle while a front
                could have used them. With ``+transactions`` each load unit
                is a 64-byte read or write instead, a one-flit and a
                five-flit packet in opposite directions.
==============  =============================================================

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
mesh, 64-byte packets, backlogged, accepted     0.507     at least 0.5
==============================================  ========  ==================

Throughput
~~~~~~~~~~

``mesh_throughput`` and ``mesh_throughput_rw`` (the same test with
``+transactions``) measured, in accepted flits per node per cycle, on seeds 1
and 3:

==========================================  ============  ============
Traffic                                     offered 0.5   backlogged
==========================================  ============  ============
64-byte packets                             0.507, 0.497  0.507, 0.506
64-byte reads and writes (1 + 5 flits)      0.498, 0.499  0.369, 0.423
the same, XY packets also on class 1 VCs    0.505, 0.508  0.400, 0.467
==========================================  ============  ============

With packets the mesh meets the requirement by about 1%. With the read and
write mix, which is what the fabric carries at the top level, it accepts the
offered 0.5 while its source queues grow slowly (about 130 packets after
5,000 cycles), and falls to 0.37 to 0.42 when every source is backlogged.
On seed 1, backlogged, the valid link fronts won the switch in 42% of their
cycles, waited for a credit in 24%, waited as heads for their output VC in
20% and lost the switch in 15%. Output cycles that a front could have used
but the separable allocator left idle were 10% of the granted ones. The loss
is therefore mostly flow control: each packet has exactly one VC per hop (its
message and routing class), so a stalled packet blocks every later packet of
its class toward that output, and the blocking spreads back once the sources
are backlogged. Letting XY packets start on the class 1 VCs
(``+class1_xy``, which only this testbench does) gains 3 to 4 points.

Simulators
----------

Every test of this note passes ``make test`` on the simulator, except
``mesh_throughput_rw`` (see Known issues). Every router test passed ``make
test SIM=verilator`` before the event and buffer changes of the router note.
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

- ``mesh_throughput_rw`` (tag ``mesh-throughput-mix``) fails: backlogged
  64-byte reads and writes reach 0.369 flits per node per cycle against 0.5
  (see Throughput).

``local_credits`` failed until the output unit took local credits on several
VCs in the same cycle.

Limits of these tests
---------------------

- The route state of a head is compared with a copy of the route unit, so a
  wrong state that still gives the model's port is caught only by the route
  unit comparison test.
- A restore while VCs still hold flits and the owed-credit slowdown after a
  swallow are not exercised.
- The mesh tests make faults with the kill bits, except ``freeze``, which
  forces one fixed link. Silent (all-zero) bundles are covered only at the
  router.
- Flits lost to a fault in the mesh are counted per packet, and the
  ``drained`` events only as a total.
- QoS levels are mixed, but only completion is checked, not the share each
  level gets.
