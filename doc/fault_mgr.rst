Fault manager
=============

Every router has one fault manager (``tmw_fault_mgr``). It decides when a link
port is dead, keeps the router's four domain registers, and originates and
forwards the config flits that carry domain register updates along rows and
columns. It holds no buffer and no queue. Its outputs are registered, and a
decision taken from this cycle's inputs is seen at the outputs in the next
cycle.

The domain registers mean what the routing note ("Routing", section "Domain
registers") says: ``DR[d]`` is the number of hops that can be taken from the
router in direction ``d`` before a dead link or router. The reset value is the
distance to the mesh edge.

Ports
-----

The module takes the configuration struct ``Cfg`` and its tile index ``Tile``
as parameters. Both must match the mesh of ``tmw_pkg``, which an elaboration
check enforces.

========================  ===  ==========================================================
Port                      Dir  Meaning
========================  ===  ==========================================================
``cfg_i[d]``              in   config flit received on port ``d``, valid for one cycle
``word_ok_i[d]``          in   a forward word with a toggled heartbeat was accepted
``credit_ok_i[d]``        in   a credit word with a toggled heartbeat was accepted
``uncorrectable_i[d]``    in   one pulse per flit with a double error
``fatal_i[d]``            in   double error in a control or credit word, missed heartbeat,
                               VC overrun or excess credit
``vcs_empty_i[d]``        in   the input VCs at both ends of the link hold no flit (used
                               at a restore)
``ctrl_i``                in   thresholds, kill bits and the restore pulse
``dead_o[d]``             out  port ``d`` is dead
``router_dead_o``         out  this router is killed
``port_dead_o[p]``        out  port ``p`` is dead or the router is killed, one flop per port,
                               local port last, read by the port units and allocators
``dr_o``                  out  the four domain registers, also sent on the domain mirror
``cfg_o[d]``              out  pending config flit toward port ``d``
``cfg_sent_i[d]``         in   the pending flit on ``cfg_o[d]`` was taken this cycle
``reason_o[d]``           out  latched reason of a dead port, ``DeadNone`` when alive
``epoch_o``               out  current config epoch
``port_died_o[d]``        out  one-cycle pulse in the first cycle ``dead_o[d]`` is high
========================  ===  ==========================================================

Only the four link directions are handled here. The local port has no fault
manager state of its own, and the router passes ``router_dead_o`` to the two
network interfaces of its tile.

State
-----

===================  ==============  =============================================
Register             Width           Reset
===================  ==============  =============================================
dead flag            1 per port      0
reason               3 per port      ``DeadNone``
domain register      2 per port      distance to the mesh edge
pending flag         1 per port      0
pending count        3 per port      0
uncorrectable count  8 per port      0, saturates at 255
word miss count      8 per port      0, saturates at 255
credit miss count    8 per port      0, saturates at 255
epoch                1               0
router dead          1               0
died pulse           1 per port      0
===================  ==============  =============================================

Edge ports (distance 0 to the edge) have no link. Their flags and counters are
tied to zero and they ignore every input, so an edge port is never declared
dead, never sends a config flit and keeps a domain register of 0.

Detection
---------

A live port is declared dead in the cycle any of the following holds. The
reason latched is the first that applies in this order:

#. ``DeadKill``: ``ctrl_i.kill_router`` or ``ctrl_i.kill_port[d]``.
#. ``DeadNeighbor``: ``ctrl_i.neighbor_killed[d]``.
#. ``DeadFatal``: ``fatal_i[d]``.
#. ``DeadTimeout``: ``ctrl_i.hb_timeout`` consecutive cycles without
   ``word_ok_i[d]``, or as many without ``credit_ok_i[d]``. Each direction of
   the link has its own miss counter, which an accepted word clears.
#. ``DeadUe``: the ``ctrl_i.ue_threshold``-th pulse of ``uncorrectable_i[d]``.
   The count is not cleared by good flits, only by a restore.

A threshold or timeout of zero turns that detector off. The kill bits are
levels held by the register block, so a killed port is dead for as long as
its kill is set. A killed router declares every link port dead and raises
``router_dead_o``.

A dead port stays dead until a restore, whatever its inputs do. Its counters
are held at zero and its config inputs are ignored.

Domain registers and config flits
---------------------------------

When port ``d`` dies, ``DR[d]`` becomes 0 and a config flit with count 1 is
made pending toward the opposite port. When a config flit arrives on a live
port ``d`` with the current epoch and a count below ``DR[d]``, ``DR[d]`` takes
the count and a flit with count ``DR[d] + 1`` is made pending toward the
opposite port. A count equal to or above ``DR[d]`` changes nothing and is not
forwarded, which is how the flit of a farther fault dies out when a nearer
fault is already known. A domain register therefore only falls between two
restores.

Each output holds one pending flit, not a queue. A new value replaces the
pending one, and because the counts a port forwards can only fall, the newest
value is also the smallest. The pending flag is cleared by ``cfg_sent_i`` in
the cycle the flit is taken, unless a new value arrives in that same cycle.
Nothing is made pending toward a dead port, an edge port or from a killed
router, and a pending flit is dropped when the port it waits for dies.

Timing of a config hop
~~~~~~~~~~~~~~~~~~~~~~

The config flit of one hop takes four cycles from the sender's domain
register to the receiver's. In the table, cycle 0 is the cycle in which the
sender sees the fault or accepts the flit that lowers its register.

=====  ==============================================================
Cycle  Step
=====  ==============================================================
0      sender: ``DR[d]`` and the pending flag are written at the end
       of the cycle
1      sender: ``cfg_o`` valid, the switch allocator gives it the
       bypass slot and ``cfg_sent_i`` is high
2      sender: crossbar, SECDED encode and output register
3      link
4      receiver: decode in stage 1, ``cfg_i`` valid, receiver's
       ``DR`` written at the end of the cycle
=====  ==============================================================

Inside the fault manager a flit costs one register, the pending flag between
``cfg_i`` and ``cfg_o`` (cycle 0 to 1). The bound therefore holds only if the
switch allocator grants the bypass slot in the first cycle ``cfg_o`` is
valid, and ``cfg_sent_i`` must be high in that same cycle. An acknowledge one
cycle late leaves the flag set for one more cycle, so the flit would be sent
twice. A second copy is harmless, because a count that does not lower a
register is dropped, but it takes a bypass slot.

Restore and latched faults
--------------------------

A restore is a one-cycle pulse on ``ctrl_i.restore``, seen by every router in
the same cycle. In that cycle each fault manager:

#. flips its epoch,
#. drops every pending config flit and every config flit that arrives in that
   cycle, because it belongs to the epoch that ends,
#. clears its uncorrectable and miss counters,
#. revives each dead port whose kill bits are all low and whose
   ``vcs_empty_i`` is high, and sets its reason to ``DeadNone``,
#. sets every domain register back to the edge distance, except those of
   ports still dead, which stay 0,
#. announces every port still dead again, with a count 1 flit in the new
   epoch toward its opposite port,
#. clears ``router_dead_o`` if ``ctrl_i.kill_router`` is low.

The restore is the only way to clear a latched fault. Software clears a port
by lowering its kill bits (if any) and writing a restore. A port that was
declared dead by a detector and is not killed revives at the next restore
if the VCs at both ends of its link are empty. If the link is still broken,
the port is declared dead again by the same detector. To keep a broken link
out of service across restores, software kills it. A port that is not
killed but whose link still holds flits at the restore stays dead, keeps its
reason and is announced again, and the next restore tries again. The
register block holds the pulse until the links it revives have drained
(Registers note, Restore), so this happens only to a port that died after
the register block last read the router status.

No ``port_died_o`` pulse is given for a port announced again at a restore,
because it did not change state. A port that dies in the restore cycle
itself is declared dead and announced in the new epoch.

Integration notes
-----------------

* Both ends of a link must revive at the same restore. The router drives
  ``vcs_empty_i[d]`` from the registered input VC flags of its own port and
  of the neighbour's facing port, and grants no flit to a link output in the
  restore cycle, so both fault managers see the same value (Router note,
  Restore). With only one end revived, that end sees no heartbeat from the
  other, times out after ``hb_timeout`` cycles and is declared dead again
  with ``DeadTimeout``.
* After a revival the heartbeat of the far end takes a few cycles (output
  register and link) to arrive. ``hb_timeout`` must be larger than that,
  which every useful setting is.
* The register block must space restores by at least the longest config
  flight (four cycles a hop over the longest line of the mesh), so that no
  flit of the epoch before last is still on a link.
* ``fatal_i``, ``word_ok_i``, ``credit_ok_i`` and ``cfg_i`` are taken in the
  cycle they are valid. They come from the SECDED decode in stage 1, and the
  logic behind them is a few two- and three-bit compares.

Verification
------------

``tb_fault_mgr`` (in ``dv/unit/fault_mgr``, run by ``make test``) is a
directed test with two parts.

* One fault manager at tile (1,1), where every port has a link, with its
  inputs driven directly: merge by minimum (a larger, an equal and a smaller
  count, then the farther flit dying out), a pending flit overwritten before
  its grant, a flit on a dead port, old-epoch flits, a flit in the restore
  cycle, a restore with a port that is not empty and then empty, a kill that
  survives a restore, a pending flit dropped when its port dies, a killed
  router across two restores, a death in the restore cycle, the reason
  priority, the uncorrectable threshold and its restart at a restore, both
  heartbeat timeouts to the exact cycle, and the zero settings that turn the
  detectors off.
* A 4x4 mesh of sixteen fault managers joined by a link model. The model
  takes a pending flit in the cycle it is valid and hands it to the
  neighbour three cycles later, which is the bypass path of the table above.
  Words flow while the sending port is alive. The test kills links and
  routers, raises fatal and uncorrectable errors, stops word and credit
  traffic, kills two links of one row in the same cycle, kills a nearer link
  while the flit of a farther one is in flight, restores with old flits in
  flight, and checks edge ports. After each step every domain register is
  compared with the distance to the nearest dead link, computed by the
  testbench from its own fault map, together with the dead flags, reasons,
  died pulses and the absence of pending flits.

The mesh part also checks that every register reaches its final value
within four cycles a hop of the first dead port. With the link model above,
the worst hop, printed in the log of ``make test``, is 4 cycles. This is a figure of the
fault manager and the modelled bypass path, not of a whole router, and the
requirement of four cycles a hop has to be measured again at the mesh level.

The test runs on the simulator and on Verilator (``make test SIM=verilator``).
The module also carries concurrent assertions: a domain register rises only
at a restore and never above the edge distance, a dead port has a register
of 0, an edge port is never dead and never sends, a pending flit waits only
toward a live port of a live router with a count within range, the reason
matches the dead flag, a died pulse marks exactly the rising edge of
``dead_o``, a port comes back only at a restore, ``cfg_sent_i`` comes only
with a pending flit, and the restore is a single-cycle pulse.
