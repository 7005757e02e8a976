Routing
=======

Every packet follows one of two deterministic algorithms, Extended-XY or
Extended-YX, chosen per packet by the network interface that injects it. Both
steer around dead links and dead routers with the help of the domain
registers, take at most one detour, and either deliver the packet or end it
with the unreachable verdict at a router that has no legal output. The
algorithms are those of "A New Low Cost Fault Tolerant Solution for Mesh based
NoCs" (section II, parts A and B), restated here on our coordinates and with
the routing class rule of the architecture note, section "Routing".

This note fixes the routing function exactly, so that the route unit and the
routing reference model can be written from it independently.

Coordinates and ports
---------------------

Tile index is ``y*4 + x``. Column ``x`` runs from 0 (west) to 3 (east) and
row ``y`` from 0 (south) to 3 (north).

.. list-table::
   :header-rows: 1

   * - port
     - code
     - neighbour
   * - N
     - 0
     - ``(x, y+1)``
   * - E
     - 1
     - ``(x+1, y)``
   * - S
     - 2
     - ``(x, y-1)``
   * - W
     - 3
     - ``(x-1, y)``
   * - L
     - 4
     - the two network interfaces of the tile

The input port of a packet at a router is the side it arrived from, so a
packet travelling north arrives on port S. At the source the input port is L.

Domain registers
----------------

Every router holds one domain register ``DR[d]`` for each direction ``d`` in
N, E, S and W. It holds the number of hops that can be taken from the router
in direction ``d`` before a dead link or a dead router. A dead router makes
every link to it dead. After reset ``DR[d]`` is the distance to the mesh edge,
so a router on the edge has 0 toward the edge. The register of a router that
faces a dead link or a dead neighbour directly is 0. In the 4x4 mesh a
register is 2 bits wide.

The mesh size comes from ``Cfg.mesh_x`` and ``Cfg.mesh_y``, which may be
smaller than the package's 4x4 (the 2x2 mesh of the layout run). Routers keep
the package's tile numbers and coordinates, and the edge distances, the reset
values of the registers and the preferred detour side below follow the
configured size.

A dead link is dead in both directions.

Route state
-----------

The route state travels in the header and changes at every hop. Its encoding
belongs to the route unit (``route_state_t``, 7 bits), and ``RouteStateInit``
is the state at the source. It must carry:

- the phase: *approach*, *detour* or *final*,
- in the detour phase, the number of lines still to pass (0 to 3),
- in the detour phase, the detour side.

The detour side equals the direction from the destination column to the
router's own column (Extended-XY) or from the destination row to the router's
own row (Extended-YX), so it can be derived instead of carried.

The routing class is not part of the route state. It travels as the low bit
of the VC number.

Routing function
----------------

We state both algorithms once, in terms of a primary axis P and a secondary
axis Q. Extended-XY has P = X and Q = Y. Extended-YX has P = Y and Q = X. The
*destination line* is the column (Extended-XY) or row (Extended-YX) of the
destination, that is, the set of routers whose P coordinate equals the
destination's.

At a router ``(x, y)`` with destination ``(dx, dy)``, let

- ``pdir`` be the direction along P toward the destination and ``premain`` the
  distance along P,
- ``qdir`` be the direction along Q toward the destination and ``qremain`` the
  distance along Q,
- ``side`` be the detour side (a direction along P),
- ``back`` be the direction opposite to ``side``.

The step below gives the output port, the state that the packet carries to the
next router, and the unreachable verdict. The first rule that applies is used.

.. list-table::
   :header-rows: 1

   * - phase
     - condition
     - output
     - next state
   * - any
     - the router is the destination
     - L
     - don't care
   * - approach
     - ``premain > 0`` and ``DR[pdir] >= premain``
     - ``pdir``
     - approach
   * - approach
     - ``premain > 0`` and ``DR[pdir] < premain``
     - unreachable
     -
   * - approach
     - ``premain = 0`` and ``DR[qdir] >= qremain``
     - ``qdir``
     - final
   * - approach
     - ``premain = 0``, detour side chosen (below) and ``DR[side] >= 1``
     - ``side``
     - detour, lines to pass ``DR[qdir] + 1``
   * - approach
     - ``premain = 0`` otherwise
     - unreachable
     -
   * - detour
     - lines to pass ``n > 0`` and ``DR[qdir] >= n``
     - ``qdir``
     - detour, lines to pass ``n - 1``
   * - detour
     - lines to pass 0, ``DR[back] >= 1``
     - ``back``
     - final
   * - detour
     - lines to pass 0, ``DR[back] = 0``, ``qremain > 0`` and ``DR[qdir] >= 1``
     - ``qdir``
     - detour, lines to pass 0
   * - detour
     - otherwise
     - unreachable
     -
   * - final
     - ``qremain > 0`` and ``DR[qdir] >= qremain``
     - ``qdir``
     - final
   * - final
     - otherwise
     - unreachable
     -

When the verdict is unreachable the output port is L and the next state is
don't care.

Approach
~~~~~~~~

The approach phase covers phase 1 of the paper (straight along P to the
destination line) and the turn into Q. The source checks for a clear line
against its own registers (``DR[pdir] >= premain``). Every later router on the
approach repeats the check with the distance that is left, so that a fault
announced while the packet is in flight stops it as early as its registers
allow. At the destination line the packet turns into Q only if the line is
clear all the way (``DR[qdir] >= qremain``), and it then enters the final
phase.

Detour
~~~~~~

When the destination line is blocked, the packet leaves it by one hop along
P, travels along Q on the neighbouring line, and turns back as soon as it has
passed the blocked stretch. The detour side is chosen as follows:

- If the packet arrived along P, the side is the direction it was travelling
  (one more column, or one more row, in the same direction). It can't be the
  other side, because that would be a U-turn.
- If the source lies on the destination line (input port L), the preferred
  side is the one farther from the mesh edge: in the 4x4 mesh columns 0 and 1
  (rows 0 and 1) prefer E (N), and columns 2 and 3 (rows 2 and 3) prefer W
  (S). On a tie, which only an odd mesh size has, E (N) is preferred. If
  ``DR`` toward the preferred side is 0, the other side is taken.

The number of lines to pass is the destination line's register at the detour
point plus one (``DR[qdir] + 1``, taken at the router where the packet leaves
the destination line). The register tells how far the destination line is
clear, so the fault lies between that distance and the next line. The packet
must move that many lines along Q before it may turn back, and the first
router of the detour line checks that they are all clear at once
(``DR[qdir] >= n``).

Once no lines are left to pass, the row search (column search in
Extended-YX) starts. The packet turns back at the first router whose hop
toward the destination line is alive (``DR[back] >= 1``). If that hop is dead
the packet moves on along Q, and at the destination's own row (column) it must
turn back or it is unreachable. A dead router on the destination line just
past the blocked stretch is caught by this check, because the detour line's
register toward it is 0.

Final
~~~~~

After the turn back the packet is on the destination line and moves along Q
to the destination if the line is clear all the way, as in the approach
phase. A second detour is never taken, so a blocked final leg is unreachable.

Unreachable verdict
~~~~~~~~~~~~~~~~~~~

A router returns unreachable in these cases, all of which appear in the table
above:

- the line along P is not clear at the source or at any later router of the
  approach,
- the destination line is blocked and the detour hop is dead or leaves the
  mesh (the destination line lies on the edge in the direction of travel, or
  both sides are dead for a source on the destination line),
- the detour line is not clear for the lines to pass,
- the row search meets a dead hop along Q, or reaches the destination's row
  (column) with the hop back dead,
- the final leg is blocked,
- the packet leaves the router before in class 1 and its output port here
  would be E (section "East move in class 1").

No rule ever sends a packet out of its input port, and no path passes the
destination's row (column) on the detour line.

The output for a route state that no path produces (for example the detour
phase on the destination line, or a corrupted state) is free, within these
rules that hold for every input whose registers do not exceed the distance to
the mesh edge:

- with the unreachable verdict the output port is L,
- L without the verdict is returned only at the destination,
- any other output port differs from the input port and has a register of at
  least 1.

Routing class
-------------

Every packet starts in class 0. The class of the channel that leaves a router
is the class on arrival, set to 1 when the input port is N or S and the output
port is W, that is, when the packet turns from north or south into west. On an
early hop (below) a packet still in class 0 may also take class 1. A packet
never returns to class 0. The routing function above does not depend on the
class.

Class 0 therefore contains every turn except the two into west (the west-first
turn model), and every path uses west in class 0 only before its first turn.
In class 1 the paths use only the turns north to west, south to west, west to
north and west to south, and class 1 never moves east:

- Extended-XY reaches class 1 on an east-side detour, where it turns back
  west and then moves along Y, or on an early hop.
- Extended-YX reaches class 1 when it turns west at the destination row, or
  turns west into the detour row, and then moves only west and along Y, or on
  an early hop.

Both classes are acyclic on their own and the switch goes one way, so the
channel dependency graph has no cycle under any fault map. The routing class
rule of the paper (switch at the turn back) is not used, because with both
algorithms in one pair of classes four packets around a 2x2 square close a
cycle even without faults.

Early switch
~~~~~~~~~~~~

With no fault, Extended-XY never turns from a column into west, so without
more class 1 would carry nothing and each message class would have one VC per
port. A packet may therefore move to class 1 before it has to, on a hop after
which every move left to it is west, north or south, whatever the registers
that it cannot see yet hold. We call such a hop an early hop.

The hop is from router ``r`` to its neighbour ``n``. Let ``(dx, dy)`` be the
destination and ``DRn`` the domain registers of ``n``. The hop is early when
both of the following hold:

- The hop does not move east. In terms of the route unit's inputs, the input
  port at ``n`` is N, E or S. A packet that leaves ``r`` on its local port
  takes no hop.
- For Extended-YX, ``n`` lies at or east of the destination column
  (``n.x >= dx``). For Extended-XY, one of these holds:

  - ``n`` is in the destination column (``n.x = dx``) and ``DRn`` toward the
    destination covers the remaining rows, that is
    ``DRn[qdir] >= |dy - n.y|``, where ``qdir`` is N when ``dy > n.y`` and S
    when ``dy < n.y``. At ``n.y = dy`` (``n`` is the destination) this holds
    with no register read.
  - ``n`` is in the destination row east of the destination
    (``n.y = dy`` and ``n.x > dx``) and the hops west to the destination are
    clear, that is ``DRn[W] >= n.x - dx``.

The rule reads neither the route state nor the class, and it holds for a hop
into a router that returns the unreachable verdict as for any other. Router
``r`` decides it, in the same stage and from the same inputs as the lookahead
route for ``n``: the coordinates of ``n``, the registers of ``n`` as mirrored
on the link from ``n`` (never the registers of ``r``), the side of ``n`` that
faces ``r``, and the destination and algorithm in the header. The input unit
of ``r`` computes it as the early flag beside the route unit's output port
for ``n`` and keeps it with the head. The source router decides the first hop
in the same way from its local input, so the network interface takes no part
in it.

On an early hop a class-0 packet may move to class 1. A packet that arrives
in class 1, or turns from N or S into W at ``r``, takes class 1 as before,
and on any other hop the class on arrival is kept. Which class an early hop
gives depends on the message class:

- A response takes the output VC of either class of its message class,
  whichever the allocator of ``r`` finds free. Which one it takes depends on
  the load.
- A request takes class 1 exactly when the parity of its source and
  destination tile numbers (the exclusive OR of their eight bits) is 1, and
  class 0 otherwise. All requests of one source and destination therefore
  take the same VCs and arrive in the order they were sent. The target
  answers a request that overtook an earlier one of its source with a NACK
  (reason early) and the initiator sends it again (protocol note), so a free
  choice would turn every overtaking into a resend.

The rule is stricter for Extended-XY because an Extended-XY detour that
leaves the destination column westward turns back east, and the registers of
that column are seen only from inside it. For example, with link (1,1)-(1,2)
dead, an Extended-XY packet from (3,0) to (1,3) that took class 1 on its
first hop would find column 1 short at (1,0), detour west, and need to move
east at (0,2). Under the rule its first hop into the destination column, to
(1,0), is not early (``DRn[N] = 1`` is less than the three rows left), and
its only early hop is the last one, from (1,2) to (1,3).

A packet takes the same path in either class, because after an early hop the
route can only be:

- Extended-YX at or east of the destination column: along Y, then west, with
  a detour along Y and a turn back along Y. Its X moves are all west.
- Extended-XY with the column covered: the route unit at ``r`` has already
  put the turn into the column (or the final leg) into the header for ``n``,
  and the final phase moves only along Y and never detours.
- Extended-XY in the destination row: the approach, or the turn back of an
  east-side detour, moves west to the destination and never detours.

This holds also when the registers change after the hop. A fault that the
packet meets later gives the unreachable verdict at the same router in
either class, so which class a packet took never decides whether it is
delivered, and the delivered fractions below are those without the early
switch.

East move in class 1
~~~~~~~~~~~~~~~~~~~~

Router ``r`` also checks the lookahead against the class. When the packet
leaves ``r`` in class 1 whatever the allocator chooses (it arrived in class
1, it turns from N or S into W at ``r``, or it is a request that switches on
this hop) and the route unit gives E as the output port of ``n``, the header gets the unreachable verdict instead, and
``n`` ejects the packet on its local port. The end-to-end protocol recovers
the transaction as it recovers any packet cut by a fault (a NACK with reason
unreachable for a request, the source's timeout for a response). On every
path of this note the check never fires, because no class-1 route asks for
east, so the routing model needs no rule for it. It keeps a header outside
every path, for example one that a faulty upstream router sent in class 1,
from moving east in class 1. An early hop never has E as the output port of
``n``, so neither the allocator's choice nor a request's switch can make
this case.

Deadlock freedom
~~~~~~~~~~~~~~~~

A channel is a directed link with a routing class and a message class. The
two message classes use VCs of their own, so each is argued alone.

- Class 0 never turns into west, because every turn from N or S into W puts
  the packet in class 1, and the early switch only moves packets out of
  class 0. Class 0 is the west-first turn model and has no cycle.
- Class 1 never moves east. Its channels move west, north and south, and no
  route makes a U-turn, so a cycle would need a hop north after a hop south
  in one column (a U-turn) or a return east after a hop west. Class 1 has no
  cycle.
- A packet switches at most once, from class 0 to class 1, and never back,
  so every dependency between the classes goes from class 0 to class 1.

The channel dependency graph of both classes together therefore has no
cycle, with or without faults and whichever class the allocators choose on
early hops. The local ports are sources and sinks of the graph, and config
flits use no VC.

The routing model takes both classes on every early hop of a class-0 packet,
whatever its message class: the channel dependency graph contains the
channels of every such choice, and every path keeps its output ports and
verdicts. No packet returns from class 1 to class 0, and class 1 never moves
east.

Lookahead
---------

The output port is computed one hop ahead. The network interface that injects
a packet computes the source router's output port with the source router's
own registers, input port L and ``RouteStateInit``. When the packet is at
router ``r`` and leaves it toward router ``n``, the route unit of ``r``
computes the output port that ``n`` will use from:

- ``n``'s coordinates,
- ``n``'s domain registers, as mirrored on the link from ``n``,
- the input port at ``n`` (the side of ``n`` that faces ``r``),
- the destination and algorithm in the header,
- the route state in the header, which is the state on arrival at ``n``.

The result (output port, unreachable flag and next state) replaces the routing
fields of the header. The early flag of the hop from ``r`` to ``n`` is
computed from the same inputs and stays in ``r``, where the allocator uses it.
A router whose header says unreachable ejects the packet on its local port.

Worked examples
---------------

Paths list the routers visited, as ``(x, y)``. Classes give the routing class
of each link in order when the allocators never take the early switch. Early
marks each link that is an early hop (y) or not (n). Every row of this table
is checked against the routing reference model by the CDG test.

.. list-table::
   :header-rows: 1

   * - alg
     - source
     - destination
     - faults
     - path
     - classes
     - early
     - outcome
   * - XY
     - (0,0)
     - (2,3)
     - none
     - (0,0) (1,0) (2,0) (2,1) (2,2) (2,3)
     - 0 0 0 0 0
     - n n y y y
     - delivered
   * - YX
     - (2,0)
     - (0,2)
     - none
     - (2,0) (2,1) (2,2) (1,2) (0,2)
     - 0 0 1 1
     - y y y y
     - delivered
   * - XY
     - (0,0)
     - (2,3)
     - router (2,2)
     - (0,0) (1,0) (2,0) (3,0) (3,1) (3,2) (3,3) (2,3)
     - 0 0 0 0 0 0 1
     - n n n n n y y
     - delivered
   * - XY
     - (0,0)
     - (2,3)
     - link (2,1)-(2,2)
     - (0,0) (1,0) (2,0) (3,0) (3,1) (3,2) (2,2) (2,3)
     - 0 0 0 0 0 1 1
     - n n n n n y y
     - delivered
   * - XY
     - (3,0)
     - (1,3)
     - link (1,1)-(1,2)
     - (3,0) (2,0) (1,0) (0,0) (0,1) (0,2) (1,2) (1,3)
     - 0 0 0 0 0 0 0
     - n n n n n n y
     - delivered
   * - XY
     - (1,0)
     - (1,3)
     - link (1,1)-(1,2)
     - (1,0) (2,0) (2,1) (2,2) (1,2) (1,3)
     - 0 0 0 1 1
     - n n n y y
     - delivered
   * - XY
     - (1,0)
     - (1,3)
     - links (1,1)-(1,2) and (1,0)-(2,0)
     - (1,0) (0,0) (0,1) (0,2) (1,2) (1,3)
     - 0 0 0 0 0
     - n n n n y
     - delivered
   * - XY
     - (0,1)
     - (3,1)
     - router (2,1)
     - (0,1)
     - none
     - none
     - unreachable at (0,1)
   * - YX
     - (0,1)
     - (3,1)
     - router (2,1)
     - (0,1) (0,2) (1,2) (2,2) (3,2) (3,1)
     - 0 0 0 0 0
     - n n n n y
     - delivered
   * - YX
     - (3,0)
     - (0,2)
     - link (0,2)-(1,2)
     - (3,0) (3,1) (3,2) (3,3) (2,3) (1,3) (0,3) (0,2)
     - 0 0 0 1 1 1 1
     - y y y y y y y
     - delivered
   * - XY
     - (0,0)
     - (3,3)
     - link (3,1)-(3,2)
     - (0,0) (1,0) (2,0) (3,0)
     - 0 0 0
     - n n n
     - unreachable at (3,0)

The fifth row is the case of section "Early switch": its only early hop is
the last. In the tenth row Extended-YX may switch on its first hop, because
every router of its path lies at or east of column 0.

The third row shows the row search: the packet may turn back after two rows,
at (3,2), but the hop west is dead because router (2,2) is dead, so it moves
on and turns back at the destination row. In the fourth row only the link is
dead, so it turns back at (3,2). In the last row the detour would leave the
mesh, and Extended-YX (north first, then east along row 3) delivers that pair.

Choices
-------

The architecture leaves the following open. Where it allowed more than one
reading, we took the one that delivers more pairs while both classes stay
acyclic.

- Every router of a straight leg (approach, detour line, final leg) checks
  the whole distance it still has to cover, not only the next hop. In a fixed
  fault map this gives the same path, and under a change in flight the
  verdict comes as early as the registers allow.
- A source on the destination line falls back to the other side when the
  preferred side's register is 0. Both sides keep the classes acyclic, and
  the fallback delivers pairs that the preferred side alone would not.
- The earliest turn-back line is the first line past the clear stretch
  (lines to pass = register + 1, counted from the detour point). A dead link
  there is passed at once, and a dead router there is caught by the
  register toward it.
- The detour line must be clear for all lines to pass, checked at its first
  router.
- The row search never passes the destination's row (column).
- One detour per packet. After the turn back a blocked leg is unreachable.
- The detour is taken only where the packet reaches the destination line
  from the approach along P, or at the source. A packet already moving along
  Q on the destination line that finds it blocked (possible only when the
  registers change in flight) is unreachable.
- The unreachable output port is L.

Verification
------------

The routing reference model is a SystemVerilog package written from this note
alone. Two testbenches use it, and both are listed for ``make test``:

- The CDG test (``tb_route_cdg``) walks both algorithms for every live source and destination
  pair over the fault-free map, the 40 single fault maps (16 dead routers and
  24 dead links) and the 780 double fault maps. It checks that no path uses a
  dead link or router or makes a U-turn, that no packet returns from class 1
  to class 0, that class 1 never moves east, and that the channel dependency
  graph of each map has no cycle. A channel is a directed link with a routing
  class and a message class. It also checks the worked examples above, the
  reset registers, that every fault-free path is the minimal dimension-order
  path, and the four packets around every 2x2 square in both directions.
  The same four paths must close a cycle once they are all put in one class,
  which shows that the cycle search itself works.
- The comparison test (``tb_route_cmp``) drives the route unit hop by hop
  along the model's path for every source, destination and algorithm over
  the same maps, with the route state that the route unit itself produced at
  the hop before, and compares the output port and the unreachable verdict.
  It then drives 200,000 random inputs, route state included, and checks the
  rules that hold for every input.
- With ``+change`` (``tb_route_cmp_change``) the comparison test changes the
  map in flight instead. For the fault-free map and every single fault map, a
  further fault appears (or is cleared) after each hop of every path in turn,
  and the routers from that hop on use the registers of the new map. This sweep is the one that checks
  the whole-distance rule of every straight leg, which a fixed map can't tell
  apart from a next-hop check.

Delivered fractions
~~~~~~~~~~~~~~~~~~~

The CDG test prints the fraction of live pairs (both routers alive, source
and destination different) that each algorithm delivers. The figures below
are those of the routing model, from ``tb_route_cdg`` run by ``make test``.
The worst map column gives the lowest fraction delivered by either algorithm
over the maps of that row.

.. list-table::
   :header-rows: 1

   * - maps
     - count
     - live pairs
     - XY
     - YX
     - either
     - worst map, either
   * - fault-free
     - 1
     - 240
     - 1.0000
     - 1.0000
     - 1.0000
     - 1.000
   * - single fault
     - 40
     - 9120
     - 0.9167
     - 0.9167
     - 1.0000
     - 1.000
   * - two faults
     - 780
     - 168720
     - 0.8332
     - 0.8332
     - 0.9727
     - 0.857

Every live pair of every single fault map is delivered by at least one of the
two algorithms.
