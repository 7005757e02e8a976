Router
======

``tmw_router`` has five ports (N, E, S, W and local) with four VCs each and a
three-stage pipeline. A flit is decoded and buffered in stage 1, wins VC and
switch allocation in stage 2, and crosses the crossbar into the output
register in stage 3. The link between two routers adds one cycle, so a hop
costs four cycles at zero load. Routing is one hop ahead: the input unit
computes, for every head it buffers, the output port that the next router
will use, and sends it in the outgoing control word.

The router is built from these units:

======================  =====================================================
Module                  Job
======================  =====================================================
``tmw_input_unit``      link decode, heartbeat check, VC buffers, lookahead
                        route (``tmw_route_unit``), tail synthesis, credits
``tmw_vc_alloc``        output VC ownership, class choice of early heads
``tmw_sw_alloc``        switch allocation and the registered crossbar select
``tmw_crossbar``        5x5 multiplexer, combinational
``tmw_output_unit``     credit counters, link encode, heartbeat, config
                        bypass, drain, domain mirror
``tmw_fault_mgr``       dead ports, domain registers, config flits
``tmw_mesh``            sixteen routers and the named link nets
======================  =====================================================

The allocators and the fault manager have notes of their own. This note
covers the datapath, the integration and the mesh.

Ports
-----

===========================  ===  ===============================================
Port                         Dir  Meaning
===========================  ===  ===============================================
``fwd_i[d]``, ``fwd_o[d]``   in,  forward bundle: control codeword (26 bits) and
                             out  flit codeword (169 bits)
``bwd_i[d]``, ``bwd_o[d]``   in,  credit codeword (8 bits) of the link whose
                             out  flits travel the other way
``mirror_i[d]``,             in,  domain registers of the sender (13-bit
``mirror_o[d]``              out  codeword)
``local_in_i``               in   flit from the tile, no code
``local_in_credit_o``        out  one pulse per freed local input slot, by VC
``local_out_o``              out  flit to the tile, registered
``local_out_credit_i``       in   one pulse per slot freed by the tile, by VC
``dr_o``                     out  the router's domain registers
``local_dead_o``             out  the router is killed, for both NIs of the tile
``vcs_empty_o[d]``           out  the input VCs of link port ``d`` are empty,
                                  registered, to the neighbour's facing port
``neighbor_vcs_empty_i[d]``  in   ``vcs_empty_o`` of the neighbour's facing port
``ctrl_i``                   in   thresholds, kill bits and the restore pulse
``status_o``                 out  dead ports, reasons, DRs, epoch, VCs empty
``events_o``                 out  event counts of one cycle for the error manager
===========================  ===  ===============================================

``Tile`` is a parameter. An edge port (distance 0 to the mesh edge) is built
like every other link port, and the mesh ties its inputs to zero, except
``neighbor_vcs_empty_i``, which is tied to one.

Pipeline
--------

One hop, counted from the cycle in which the upstream output register drives
the link:

=====  ========  ==========================================================
Cycle  Stage     Work
=====  ========  ==========================================================
0      link      the input register captures the control and flit
                 codewords at the end of the cycle
1      1         SECDED decode of both words, heartbeat check, buffer
                 write; for a head the lookahead route of the next router
                 and the output VC, both stored with the flit
2      2         VC and switch allocation on the registered VC fronts; the
                 winner's RAM read is issued, its credit word register and
                 the output credit counter are updated, and the crossbar
                 select is registered
3      3         RAM data out, crossbar, SECDED encode, output register
4      link      next hop
=====  ========  ==========================================================

The local input has no link register. The tile's flit enters stage 1 in the
cycle it is valid on ``local_in_i``, so the source router costs three cycles.
The local output is the stage 3 register itself. A flit valid on
``local_in_i`` in cycle t is valid on the next router's ``local_out_o`` in
cycle t + 3 + 4h, where h is the number of hops.

Credit loop
-----------

Counted from the cycle in which a flit wins switch allocation downstream:

=====  =====================================================================
Cycle  Step
=====  =====================================================================
0      downstream stage 2: the flit is popped and its credit word register
       is loaded at the end of the cycle
1      the credit word is on the link; the upstream output unit decodes it
       and increments its counter at the end of the cycle
2      upstream stage 2: the allocator sees the credit and a flit of that VC
       wins, the counter is decremented
3      upstream stage 3: crossbar, encode, output register
4      link: the downstream input register captures the flit
5      downstream stage 1: the flit is written into the freed slot
6      downstream stage 2: the flit can win allocation
=====  =====================================================================

A credit therefore comes round in six cycles, the VC depth, and one VC can
carry one flit every cycle. The smoke test checks this on two routers.

Buffers
-------

Each link port has one 24-entry flit RAM (160 bits) and one 24-entry control
RAM (the 19-bit outgoing control word), both ``tmw_ram_1r1w`` and below the
4,096-bit limit, so they map to flops. VC ``v`` owns entries ``6v`` to
``6v+5``. The local port has seven entries per VC, one more than the
credits it gives, for the tail that a kill adds (see Local port). It keeps
the payload and the check field of its flits in two RAMs of 28 entries, so
that both stay below the limit. Per VC the input unit keeps in flops:

* read and write pointers (modulo the entries of a VC) and a flit count,
* a count of credits owed upstream (see below),
* whether the last flit written left a packet open, and whether a packet is
  being swallowed,
* the route of the packet being written (output port, output VC, QoS), which
  its body flits copy,
* the front: head, tail, output port, output VC, early flag and QoS of the
  oldest entry, and its output port and message class once more as one bit
  per pair (``front_dest_o``),
* a flag that the count is not zero, which is the front's valid bit.

The same fields are kept for every entry. The next front is one of three
words: the entry behind the front (the VC is popped and holds more flits),
the flit being written (the VC is empty, or holds one flit and is popped),
or the front itself. The three words are registered as they are, and so is
the choice between them, which is made after the flops. The allocators thus
start from flops and one select. The grant and the accept decision only
load the two choice flops of each VC, so neither drives a select of every
front field. The allocators read the one-hot port and message class instead
of decoding ``out_port`` and ``out_vc``.

The switch allocator gives the grant both as a flag with the VC index
(``grant_i``, ``grant_vc_i``) and as one bit per VC (``vc_grant_i``). The
bits drive the per-VC state (front choice, count, pointers), the flag the
credit word and the owed credits. The RAM read address in stage 2 is the
read pointer of the VC that the input's switch arbiter picked, and the data
is there in stage 3. The read registers load in every cycle in which the
port holds a flit, so the late grant drives no read enable. Their word is
used only in the cycle after a grant.

The local port writes the control RAM and the entry fields one cycle late,
from registers, because the tile's flit arrives late in the cycle. Until
that write, a read of the entry takes the registered word. The entry behind
a front is compared with the pending write directly. For the control word
of a pop the same compare is registered for the granted VC, which the
grant's VC index picks from flops, and in stage 3 the registered word
replaces the RAM's. The flit RAM of the local port is written in the cycle
of the flit, whenever a flit is offered and its VC has room, so its write
enables wait for none of the arrival checks. A flit that the checks refuse
leaves its word in a free entry, which no read uses. None of this adds a
cycle. The link ports write all three in the cycle of the flit.

The write side selects its word (received flit or synthesized tail) and VC
with the dead flag, which is a register. A dead port takes no flit and a
live one synthesizes no tail, so whenever there is a write the two selects
agree with the accept decision, and only the write enable waits for that
decision. This keeps the local input, which arrives late in the cycle, off
the wide data multiplexers.

The outgoing control word of a head carries the output VC, the algorithm and
the lookahead result (output port, route state and unreachable flag). Body
and tail flits carry type, VC, poison and the algorithm, and their routing
fields are zero, which the output unit asserts (``a_body_routing_zero``).

Output VC and class
~~~~~~~~~~~~~~~~~~~

A head's output VC is ``{message class, class_after(class, in_port,
out_port)}``, except on an early hop. A head that arrives with the
unreachable flag set leaves by the local port and keeps the flag, so the NI
sees the verdict. A head whose own output port is local needs no lookahead.

Beside each route unit the input unit evaluates the early-hop rule of the
routing note ("Early switch") for the same neighbour, from the same mirrored
registers. The head's output port picks the flag like the route result. A
request on an early hop takes class 1 when the parity of its source and
destination tile numbers is 1, which the input unit reads from the header,
so the packets of one pair keep their order. A response whose class after
this hop would still be 0 stores the flag as ``early``, and the VC front
shows it. The VC allocator then gives the head either output VC of its
message class (allocator note, "Class choice"), and returns the class of
every front on ``out_class_o``. The input unit stores
the class of the granted front in a register and writes it into the VC field
of the outgoing control word in stage 3. The buffer itself keeps the class
the packet had without the early switch, so body and tail flits, which take
the class their head took, need no write into the RAM.

A head that leaves in class 1 whatever the allocator does (it arrived in
class 1, or it turns from N or S into W here) and whose lookahead names E
leaves instead with the unreachable flag and port L, so the next router
ejects it. No path of the routing function makes this case. It keeps a
header outside every path from moving east in class 1.

The input unit asserts that a front of a class-1 VC is never early and asks
for a class-1 output VC (``a_class_one_kept``), that a granted class-1 front
leaves in class 1 (``a_class_one_leaves_in_class_one``), and that a head that
may leave in class 1 never carries E as its lookahead
(``a_early_never_east``).

Each input unit holds two route units per direction a head can leave by (not
its own input port, not toward the mesh edge), one for each algorithm, each
with that neighbour's coordinates and its algorithm as constants and the
neighbour's mirrored domain registers. The early flag is formed the same way,
and so are the class of the head and the east check above, for every
direction. For each algorithm the head's output port then picks one set of
class and routing fields, and the algorithm bit of the head picks between
the two. The route function is the longest logic of stage 1, and this keeps
the port selection and the algorithm off its inputs. On the local port both
arrive late with the tile's flit, and they only steer the last selects.

Slot ages
~~~~~~~~~

The routers hold their share of the copy wait bound of the protocol note
("Widths and lifetime"). A counter of ``TimeoutW`` bits, reset with the
fabric, gives one age pulse every ``2**TimeoutW`` cycles (2,048 with the
default widths). The pulse leaves a register, because it enables the age
flops of all five input units.

Every slot of every VC keeps a two-bit age that counts the pulses and stops
at 3. A free slot is cleared in every cycle, and the slot at a VC's write
pointer is free unless the VC is full, so a flit always starts from zero
and the late write enable of the local input drives none of these flops. A
pulse in the cycle of the write is lost, which only shortens the count.

A head (head or head-tail) whose age is 2 or more when it wins switch
allocation leaves with its poison bit set. The old flag of each VC front
is taken from the age of the slot at its read pointer and the front's head
bit, all flops, so the grant only picks one of four bits into a register
next to the RAM read registers. In stage 3 that bit is ORed into the poison
bit of the word read from the control RAM. Body and tail flits are never
poisoned by age (``a_age_poisons_heads_only``), and the age of a slot that
holds a flit moves only on a pulse (``a_age_moves_on_pulse``).

The NI at the destination drops a copy with a poisoned head without using
its header. The protocol note gives the reasons and the bound that follows.

Link words and liveness
-----------------------

Every link word is a SECDED codeword with inverted check bits. The
control word and the credit word carry a heartbeat bit that toggles in every
cycle, idle or not. The output register resets to the idle control word with
heartbeat 0, and the credit register to the idle credit word with heartbeat
0, so both ends are in step from the first cycle after reset.

A receiver takes the first decodable word after reset, and after a revival,
as its heartbeat reference. Until then an uncorrectable word is ignored and
only the fault manager's timeout runs. From the reference on:

===================================  ========  ============================  ==================
Condition                            Word      Action                        Flags
===================================  ========  ============================  ==================
single error                         any       corrected, used               ``corrected``
double error in a body or tail       flit      kept, marked poison           ``uncorrectable``
double error in a head               flit      packet swallowed to its       ``uncorrectable``,
                                               tail, credits returned        ``head_swallowed``
double error in a config flit        flit      dropped                       ``uncorrectable``
double error                         control   not taken, fatal              ``fatal``
heartbeat did not toggle             control   not taken, fatal              ``hb_missed``,
                                                                             ``fatal``
flit into a VC whose flits and owed  control   not taken, fatal              ``fatal``
credits reach 6
body or tail without an open         control   not taken, fatal              ``fatal``
packet, head inside one, undefined
flit type, output port above L
double error                         credit    not taken, fatal              ``credit_fatal``
heartbeat did not toggle             credit    not taken, fatal              ``hb_missed``,
                                                                             ``credit_fatal``
credit with the counter at 6         credit    not taken, fatal              ``credit_fatal``
double error                         mirror    last good value kept          ``uncorrectable``
===================================  ========  ============================  ==================

The protocol checks of the fifth row go beyond the architecture note. A flit
that breaks packet order leaves the VC bookkeeping as unknown as an overrun,
so we treat it the same way. After a fatal error the input unit takes nothing
more from the link until the fault manager has declared the port dead.

A mirror word with a double error is counted only while the credit word of
the same port is in step and good. A neighbour whose port dies zeroes its
credit and mirror words together, and the lost credit word already reports
that. Only flits count toward the fault manager's uncorrectable threshold.

The router ORs the input unit's and the output unit's fatal flags into the
fault manager's ``fatal_i``. ``word_ok_i`` is a good forward word with a
toggled heartbeat, ``credit_ok_i`` the same for the credit word.

The neighbour's mirrored domain registers reset to 3 in every direction. A
fault-free route never needs more hops in one direction than the mesh has,
so with these values the route function gives the fault-free result, and a
head buffered before the first mirror word has arrived is routed as after
reset.

Unknown bits
~~~~~~~~~~~~

In simulation every bit of a word that the router takes must be known. An
unknown bit anywhere in a codeword makes its SECDED verdict unknown, and
from there the swallow decision, the VC counts and the allocator requests,
so the first assertion to fire would be far from the cause. The input unit
therefore stops the run where such a word enters, with a message that names
the router and the input:

* ``a_local_valid_known`` and ``a_local_flit_known``: the valid bit of
  ``local_in_i`` in every cycle, and the whole flit (control fields, payload
  and check field) when it is valid. Bytes that a tile leaves unwritten are
  harmless stale data in silicon, but they must be given a value before the
  flit enters the fabric.
* ``a_ctrl_word_known``: the control codeword of a link port in every cycle.
* ``a_flit_word_known``: the flit codeword of a link port whenever the word
  is taken.

These checks are assertions only and have no hardware behind them.

Swallowed flits and owed credits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A swallowed flit is never written, but its credit is still due. The credit
word carries one credit a cycle, so such credits are counted per VC and sent
in a cycle with no grant on that port. When a grant and an owed credit meet,
they take turns, and the credit that loses becomes owed. The owed count takes
part in the overrun check. Without errors nothing is ever owed and every
credit leaves in the cycle its flit wins switch allocation.

Dead ports
----------

A port is dead when the fault manager says so or the router is killed. The
local port is dead only when the router is killed. The fault manager keeps
one flop per port for this (``port_dead_o``), loaded with the port's next
dead flag ORed with the next killed flag, so it changes in the same cycle as
``dead_o`` and ``router_dead_o``. The port units and the allocators read only
this copy, and the killed flag drives the status and the tile. On a dead
port:

* the output unit loads zeros into its control, flit and mirror registers,
  so ``fwd_o``, ``mirror_o`` and (from the input unit) ``bwd_o`` are all
  zero from the next cycle;
* flits granted toward the port are discarded in stage 3 and counted
  (``drained``), whatever the packet: heads routed there before the domain
  registers changed and the rest of a packet whose head already left;
* every output VC of a link port that holds an open packet while the port is
  dead is marked cut. The rest of a cut packet is discarded up to its tail,
  also after a revival. Such a flit takes a credit at its grant and gets it
  back when it is discarded, and it is counted as ``drained``;
* to the allocators a dead link port has a credit on every VC, and its
  counters are held at 6, so they restart full at a revival. The local
  output counts on (see Local port);
* the input unit takes nothing more from the link. Every VC whose last
  written flit left a packet open gets a tail flit (``FlitTail``, poison set,
  zero payload) as soon as it has a free slot, one VC a cycle. On a link a
  synthesized tail returns no credit, because the port revives with empty
  VCs. On the local port it returns its credit (see Local port);
* the heartbeat references are dropped, and after a revival the first good
  word is taken as the new reference.

Restore
-------

A port is empty when its input unit holds no flit, owes no credit and has no
open or swallowed packet. The router registers this flag for every link port
and sends it to the neighbour (``vcs_empty_o``). The fault manager revives a
dead port only when its ``vcs_empty_i[d]`` is high, which is the AND of the
port's own registered flag and the registered flag of the neighbour's facing
port (``neighbor_vcs_empty_i[d]``). Both ends of a link therefore compare the
same pair of registers and revive in the same cycle. A port that revives
while the far end stays dead sees no heartbeat and is declared dead again
after the timeout, which this rule avoids.

The output VCs take no part in the rule. A dead port takes nothing from its
link and its output drives no flit, so once both input sides of a dead link
are empty they stay empty until the restore, however long the register
block takes to send the pulse. Heads that were routed to the dead output
before the domain registers changed can still reach it at any time, and
their packets are discarded as cut packets, before and after the revival.
The credit counters restart full, which is exact because the far end's
input VCs are empty and no credit is on the link.

The fault manager takes the restore pulse one cycle after ``ctrl_i`` carries
it, in the same cycle in every router. In that cycle the switch allocator
sees no credit and no dead flag on any link output, so no flit is granted to
a link output. A flit granted to a dead output in the restore cycle would
otherwise reach the output after the revival as a new packet that took no
credit. A flit granted in the cycle before the restore reaches the output
while the port is still dead.

Config bypass
-------------

Config flits use no VC and no credit. The input unit hands a config flit with
a good flit code to the fault manager (``cfg_o``) in stage 1. The fault
manager's pending flag for an output removes data requests toward it in the
switch allocator, so in the next cycle the crossbar slot of that output is
empty. The output unit sends the config flit whenever ``cfg_i`` is valid and
the crossbar has no flit for it, and acknowledges it in the same cycle
(``cfg_sent_o``). An assertion checks that a granted flit never meets a
config flit that was pending in the cycle of its grant.

Local port
----------

The local port connects the tile's two NIs without a link register and
without a code. Its words are ``flit_bus_t`` with the control fields of a
link word.

* ``local_in_i`` takes at most one flit a cycle, on any VC, in packet order
  per VC. A head carries the output port of this router, computed by the NI
  with this router's domain registers, and ``RouteStateInit``. Config flits
  are not allowed.
* ``local_in_credit_o[v]`` pulses in the cycle after a local input flit of VC
  ``v`` wins switch allocation. The tile starts with 6 credits per VC.
* ``local_out_o`` is the stage 3 register. A head carries the unreachable
  flag when the packet is ejected with that verdict.
* ``local_out_credit_i[v]`` returns one credit of local output VC ``v``, and
  several VCs can return a credit in the same cycle. The router starts with 6
  credits per VC.

When the router is killed, ``local_dead_o`` is high, the local output drives
no flit and drops what is granted to it, and the local input takes nothing.
The restore waits only for the link ports, so the router can revive while
its local VCs still hold flits of the tile, and the NIs can still hold flits
of the local output. Both directions of the local port therefore count
credits through a kill and a revival. In every cycle a sender's counter
equals the free places of the receiving VC, less the flits and credits on
their way:

* The local input returns a credit for every flit it pops, also while the
  router is dead. A kill closes an open packet of the tile with a
  synthesized tail in its first cycles, long before a revival, because every
  local VC has a spare entry that only such a tail takes. The tail returns
  its credit like every other flit. At the kill the NI gives up the place of
  that tail, and takes back the credit of the flit it had on offer. An NI
  that has no credit left then owes the place and keeps the next credit
  that comes back.
* The local output takes a credit for every grant, also while the router is
  dead, and a flit that it drops gives its credit back. The allocators are
  not told that the local output is dead, so no flit is granted to it
  without a credit. The NIs return a credit for every flit that reaches
  them, also for one that they throw away.

After the revival the router sends what it still holds: whole packets routed
before the kill, and the rest of a packet cut at the local output, whose
flits arrive outside a packet and are dropped by the NI.

Status and events
-----------------

``status_o.vcs_empty[d]`` of a link port is the input unit flag, which
``vcs_empty_o`` carries one cycle later. ``status_o.vcs_empty`` of the local
port is the AND of its input and output unit flags.

========================  =====  =============================================
Event                     Range  Counts
========================  =====  =============================================
``corrected[d]``          0-4    corrected control, flit, credit and mirror
                                 words on port ``d``
``uncorrectable[d]``      0-2    flit and mirror words with a double error
                                 (flits are also fed to the fault manager's
                                 threshold)
``hb_missed[d]``          0-2    control and credit words without a toggle
``head_swallowed[d]``     0-1    a head with a double error, its packet
                                 swallowed
``port_died[d]``          0-1    from the fault manager
``drained[p]``            0-1    a flit discarded toward dead port ``p``, or
                                 of a packet cut by its death
``unreachable``           0-1    a head with the unreachable verdict left on
                                 the local port
========================  =====  =============================================

The three word events are counts (``CorrectedW`` and ``WordEventW`` bits in
``tmw_pkg``), because one port takes four words in every cycle and each can
be corrected or lost on its own. Every event is reported in the cycle after
its cause, so nothing waits and nothing is lost however long a port keeps
failing. Events leave from a register because the credit and mirror words
are decoded straight from the link.

Mesh
----

``tmw_mesh`` places router ``y*4 + x`` at ``(x, y)`` and joins neighbours.
Every link bundle is a plain unpacked array in ``tmw_mesh``, so a testbench
can force and release it by hierarchical name (for example
``u_mesh.fwd_east[0][1]``, the forward bundle from (1,0) to (2,0)). A link is
named by the direction its flits travel and indexed ``[y][x]`` by its west or
south end.

======================  ==========  =======================  =======================
Net                     Dimensions  Driver                   Receiver
======================  ==========  =======================  =======================
``fwd_east[y][x]``      ``[4][3]``  (x,y) ``fwd_o[E]``       (x+1,y) ``fwd_i[W]``
``mirror_east[y][x]``   ``[4][3]``  (x,y) ``mirror_o[E]``    (x+1,y) ``mirror_i[W]``
``bwd_east[y][x]``      ``[4][3]``  (x+1,y) ``bwd_o[W]``     (x,y) ``bwd_i[E]``
``fwd_west[y][x]``      ``[4][3]``  (x+1,y) ``fwd_o[W]``     (x,y) ``fwd_i[E]``
``mirror_west[y][x]``   ``[4][3]``  (x+1,y) ``mirror_o[W]``  (x,y) ``mirror_i[E]``
``bwd_west[y][x]``      ``[4][3]``  (x,y) ``bwd_o[E]``       (x+1,y) ``bwd_i[W]``
``fwd_north[y][x]``     ``[3][4]``  (x,y) ``fwd_o[N]``       (x,y+1) ``fwd_i[S]``
``mirror_north[y][x]``  ``[3][4]``  (x,y) ``mirror_o[N]``    (x,y+1) ``mirror_i[S]``
``bwd_north[y][x]``     ``[3][4]``  (x,y+1) ``bwd_o[S]``     (x,y) ``bwd_i[N]``
``fwd_south[y][x]``     ``[3][4]``  (x,y+1) ``fwd_o[S]``     (x,y) ``fwd_i[N]``
``mirror_south[y][x]``  ``[3][4]``  (x,y+1) ``mirror_o[S]``  (x,y) ``mirror_i[N]``
``bwd_south[y][x]``     ``[3][4]``  (x,y) ``bwd_o[N]``       (x,y+1) ``bwd_i[S]``
======================  ==========  =======================  =======================

``bwd_east`` carries the credits of ``fwd_east`` back to its sender, and so
on for the other directions. The control codeword is ``fwd_*.ctrl`` and the
flit codeword ``fwd_*.flit``. Forcing a forward or credit bundle to all zero
gives an uncorrectable word, which its receiver declares fatal at once. The
receiver's router then stops driving that link, so the far end follows after
its heartbeat timeout. Forcing a bundle to a constant valid codeword stops
the heartbeat, which is fatal at the second word. Edge ports have no net,
their inputs are tied to zero inside the mesh.

The empty flags of the link ports travel on single-bit nets named in the same
way: ``empty_east[y][x]`` from ``vcs_empty_o[E]`` of (x,y) to
``neighbor_vcs_empty_i[W]`` of (x+1,y), ``empty_west[y][x]`` back, and
``empty_north`` and ``empty_south`` likewise. Unlike the link bundles they
carry no SECDED code.

Timing
------

With the release constraints (``syn/tmw_noc.sdc``: 2604 ps clock, 50 ps
setup uncertainty, port delays of 40% of the period, timed release of
``rst_ni``) synthesis reports, on commit ``cd22a7b``:

===========================================================  ===========  ==============================================
Make target                                                  Worst slack  Worst path
===========================================================  ===========  ==============================================
``make synth TOP=tmw_mesh SYNTH_THREADS=2``                  +124.6 ps    router (2,2), west input, flit input register
                                                                          through SECDED decode and lookahead route into
                                                                          the control RAM (stage 1)
``make synth TOP=tmw_router SYNTH_PARAMS="Tile=5"``          +230.1 ps    front choice of the local input through both
                                                                          allocators to an empty flag of ``status_o``
``make synth TOP=tmw_router SYNTH_PARAMS="Tile=0"``          +197.8 ps    front choice of the north input through both
                                                                          allocators to an empty flag of ``status_o``
===========================================================  ===========  ==============================================

The worst stage 2 path of the mesh run has +134.8 ps, from the front choice
of the north input of router (1,2) through both allocators into a credit
counter of an output unit. These figures come from synthesis alone, before placement
and routing, and they move by 50 to 150 ps between runs of nearly equal RTL
on paths that no change touched.

Stage 2 is a loop. It runs from the VC fronts through both allocators to
the grant, and from the grant into the input units (front choice, count,
pointers, owed credits, credit word), the VC allocator's ownership flops,
the age counters, the arbiter pointers and the output units' credit
counters. Its parts are kept short as follows.

* The fronts come from flops through one select, and their port and
  message class come one-hot (see Buffers), so neither a read-pointer mux
  nor a port decode with a wide fan-out starts the loop.
* The VC allocator and the credit lookup of the switch allocator form their
  answer for both classes of the output VC, and the class, which passes two
  selects of its own, picks last.
* The grants back to the inputs come from the input arbiters' picks and
  blocking terms that follow from flops (allocator note, "Grants"), not
  from the output arbiters.
* The grant loads two choice flops for each VC of the input unit, not a
  select of every front field.
* Every OR over input VCs, ports or levels in the allocators and the
  arbiter (ownership set, clear and ready, the credit lookup, the ports of
  the picks, the output VC of a grant, the arbiter's order, grant index and
  pointer masks) is a reduction of a vector, which synthesis builds as a
  tree. An OR accumulated in a loop came out as a chain of one gate per
  term, ten cells behind the grant into an ownership flop.
* The output unit forms the next credit count with and without the credit
  of a grant before the grant comes, and the grant only picks one of them,
  so no adder follows it.

The local input has 40% of the period as input delay in the router and mesh
runs, and its stage 1 path is kept short as follows.

* One route unit per direction and algorithm runs in parallel. The class
  rule and the east check of the early switch are formed for each
  direction too (see Output VC and class), so the output port and the
  algorithm bit of the flit select last.
* The control word and the entry fields are written one cycle late, and the
  flit RAM enables wait for no arrival check (see Buffers).
* The word and VC selects of the buffer write take the dead flag instead of
  the accept decision (see Buffers).

The dead flags of the five ports come from one flop per port in the fault
manager (see Dead ports). With one router-dead register driving all five
ports, every one of the worst paths of the router started there.

Verification
------------

``tb_router_smoke`` (``dv/unit/router_smoke``, in ``make test``) is the
designer's smoke test. Peer models on every link encode and decode every
word, check the heartbeat of the router's control and credit words and its
mirror, count credits and return them after a random delay. It runs in three
parts.

* Port pairs: one router at (1,1) gets four packets of one to five flits on
  every pair of input and output ports (21 pairs, U-turns left out) on
  random VCs. The scoreboard checks payload, flit type, poison, output VC
  (class switch included, and either class on an early hop of a fault-free
  mesh) and the lookahead port of every head against a dimension-order
  route written in the testbench.
* Errors, on the same router: a packet with a single-bit error in every
  control and flit word arrives intact with one correction counted per
  word, a double error in a body flit arrives poisoned, and a head with a
  double error is swallowed with its packet while two other VCs of that port
  keep the credit word busy. Every credit must come back and the swallowed
  VC must carry a later packet. Then the west link freezes on the codeword of
  a body flit in mid-packet. The test checks that the port dies with reason
  ``DeadFatal``, that one missed heartbeat is counted, that the packet leaves
  with a poisoned synthesized tail, that the east port sends a config flit
  with count 1 and that a later packet toward west is drained flit by flit.
* Stream: two routers, (1,1) and (2,1), carry 40 packets of five flits on
  request VC 0 from the west tile to the east tile. The test checks a
  zero-load latency of 3 + 4 cycles for the first flit and then one flit in
  every cycle, which needs the six-cycle credit loop.

Not covered by the smoke test: a credit-word error, a VC overrun or a
protocol error on the link, a restore and revival, a killed router, the
local port's dead handling, and contention for a config bypass slot. The
full router testbench and the mesh tests cover the specification as a whole.

On commit ``cd22a7b``, ``tmw_input_unit`` was proved equal to that of commit
``97f7bb9`` by a SymbiYosys miter kept outside the repository, for the north
and local ports of tile 5, the east and local ports of tile 0, the west port
of tile 15 and the south port of tile 10. With both copies on the same
inputs from reset and only valid fronts granted, k-induction of depth 4
proved the same outputs, VC state and fronts in every cycle, the same
crossbar word in every cycle after a grant, and the same word in every
valid entry of the flit RAM, the control RAM and the entry fields, where
the pending word of the local port counts as written. A bounded run of the
local port failed at step 4 on a copy that ignores the pending control
word.

Known limits
------------

* While credits are owed after a swallowed packet, the credit of a granted
  flit can be deferred, which slows that port below one flit a cycle until
  the owed credits are paid.
* The timing figures come from synthesis alone (see Timing). Layout has not
  been run on this RTL.
* The RAM read registers load in every cycle in which the port holds a
  flit, which costs switching power on a busy port.
