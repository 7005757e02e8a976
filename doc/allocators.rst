Allocators and QoS regulator
============================

The second router stage holds two modules side by side. ``tmw_vc_alloc`` keeps
the ownership of the output VCs. ``tmw_sw_alloc`` arbitrates the crossbar over
the five ports, raises waiting VCs to the top QoS level, keeps data off an
output that has a config flit to send, and registers the crossbar select for
stage 3. Both arbitration stages use one arbiter, ``tmw_arbiter``. Each
initiator NI also has a ``tmw_qos_reg`` that maps AxQOS to a fabric level and
decides when a new packet may enter the fabric.

Allocation scheme
-----------------

The input unit fixes the output VC of every packet (``out_vc`` of the front),
except that a head on an early hop may take either routing class of its
message class (section Class choice). The choice is settled before the
cycle starts, so in every cycle VC allocation only has to tell whether one
output VC is free. We therefore use a combined scheme instead of speculative
switch allocation. A head requests the switch only when its output VC is free,
and the switch grant of a head is also its VC grant, in the same cycle.

The combined scheme gives the same outcomes as a VC allocator followed by a
switch allocator that only takes the VC winners. Two heads that want the same
output VC also want the same output port, and the output stage grants at most
one flit per output per cycle, so at most one of them takes the VC. A
speculative scheme would sometimes spend a switch slot on a head that then
loses VC allocation. The combined scheme never does.

An input VC requests the switch when all of these hold:

* its front is valid,
* the VC side is settled: a head needs a free output VC, and a body or tail
  flit needs the output VC that its packet already owns,
* its output VC has a credit, or its output port is dead,
* its output port has no pending config flit.

Allocation is separable and input first. Each input port picks one of its
requesting VCs. Each output port then picks one of the inputs whose pick
targets it. An input's arbiter pointer moves past its pick when the pick is
granted at the output, and onto the pick when it loses. A pick that loses is
therefore first in the next cycle and is offered again for as long as it
requests, and a VC that was idle when the pick passed it falls behind it.

Both stages arbitrate by level first and round robin within a level. An
arbiter keeps one pointer per level, which marks the requesters after the
last winner of that level. The pointers and the levels put the requesters in
order: a higher level goes first, and within a level the marked requesters go
before the others, each group by index. A requester wins when it requests and
no requester ahead of it does. In the input stage the order comes from flops
alone (pointers, age flags and the levels of the fronts), so the grant is one
AND-OR term behind the requests. The output stage orders by the level of each
input's pick, a one-hot vector that the input stage forms from its requests
without waiting for its round robin, and its grant is formed from flops and
the picks (section Grants). The round robin of one level is not disturbed by
grants at other levels.

Ownership is two sets of flops: one bit per output VC (owned) and one bit per
input VC (its packet owns an output VC). A granted head sets both and a
granted tail clears both. A head-tail flit needs a free output VC but leaves
no state behind. A tail frees its VC at the end of its cycle, so a new head
can take the VC in the next cycle.

Dead outputs always count as having a credit. Heads toward a dead output still
need a free output VC, so a packet drained at a dead port stays whole and its
tail releases the VC as usual.

A pending config flit (``cfg_pending_i[o]``) removes every request toward
output ``o`` before the input stage, so the input ports pick other VCs in that
cycle. The output gets no data grant, ``xbar_sel_valid_o[o]`` is low in the
next cycle, and the output unit sends the config flit in that slot.

``xbar_sel_valid_o`` and ``xbar_sel_o`` are flops that hold ``out_grant_o``
and the index of the winning input port, for the crossbar in stage 3.

Grants
------

The switch allocator forms the grants back to the inputs without waiting
for the output arbiters. A picked input VC wins its output unless another
input picked a VC for the same output that goes first there, at a higher
level or ahead of it at the same level in the order of the output's
pointer. Whether one input VC would block another follows from flops alone:
the output port of each front, which the input units give one-hot
(``dest_i``), the levels (QoS field and age flag) and the pointers of the
output arbiters. After the picks each VC grant is therefore one AND-OR
term, and the level of each pick and the output arbitration are off the
stage 2 loop. The output arbiters still run on the picks. Their grant moves
their pointers and sets the crossbar select, and it equals the grant to the
inputs (``a_grant_as_arbiters``).

The VC allocator and the credit lookup read ``dest_i`` as well, which holds
the message class beside the port. Both form their answer for the two
classes of the message class, and the class of the front, which passes two
selects of its own (section Class choice), picks last.

On commit ``cd22a7b`` the pair of ``tmw_vc_alloc`` and ``tmw_sw_alloc`` was
proved equal to the pair of commit ``97f7bb9`` by a SymbiYosys miter kept
outside the repository. With both pairs on the same inputs from reset and
``dest_i`` decoded from the fronts, k-induction of depth 4 proved the same
outputs and the same ownership, class, age and pointer flops in every
cycle. The miter failed at its second step on a copy whose credit lookup
swapped the two classes.

Every OR over input VCs, ports or levels in both allocators and the arbiter
is written as a reduction of a vector, and the output unit picks its next
credit count by the grant between two sums formed before it (Router note,
Timing). The router of commit ``2355b5e``, which has these forms, was proved
equal to netlists of the router of commit ``07f7c99``, which accumulated
those ORs in loops, by the equivalence checker of the layout flow, run
outside the make targets: for tiles 0, 5 and 15 and for the 2x2 mesh the new
RTL against the old netlist, and for the three routers the old RTL against
the new netlist, each with exit 0. The registers of both RTL versions are
the same, by a comparison of their register lists. A copy with one line of
the VC allocator's ready term inverted, and one whose arbiter counted a
requester's own level as above it, failed the check with exit 1.

Class choice
------------

A head whose ``early`` flag is set (routing note, "Early switch") may take
the output VC of either class of its message class. The input units set the
flag on responses only. Requests take a fixed class on an early hop, so that
the packets of one source and destination keep their order. ``tmw_vc_alloc`` takes
the fronts of the input units, puts the chosen class into bit 0 of
``out_vc``, and passes them on as ``front_o`` to the switch allocator and to
its own ownership logic. ``out_class_o`` gives the class of every front to
its input unit, which puts the class of the granted flit into its outgoing
control word.

===============  ==============================================================
Front            Class it takes
===============  ==============================================================
early head       ``choice_q`` of its input VC
other head       bit 0 of its ``out_vc``
body, tail       ``held_class_q`` of its input VC, the class its head took
===============  ==============================================================

``choice_q`` is one flop per input VC. In every cycle in which the VC holds a
flit it is loaded from the output VCs of the front's port and message class:
class 1 when that VC is free and has a credit, else class 0 when that one
is, else it keeps its value. It resets to class 1. An empty VC keeps its
choice, because the front fields are not reset and would load an unknown
class in the first cycles after reset. The class that a front shows therefore comes
from flops through one select, and the switch allocator's request path is
as long as without the choice. The cost is that the choice follows the VC
state of the previous cycle. A head whose chosen VC was taken or ran out of
credit in that cycle requests nothing in this one and moves to the other
class in the next, and a new front starts with the choice made for the
front before it. Class 1 goes first because class 0 also carries every
packet that may not switch.

The choice is frozen while an early head waits. ``refused_q``, one flop per
input VC, is set when an early head is at the front and not granted, and
while it is set ``choice_q`` keeps its value. An early head is therefore
offered at most two classes: the one it finds in its first cycle, which was
chosen for the front before it, and the one chosen from its own two output
VCs during that first cycle. From its second cycle until its grant it waits
for that one VC, as a head without the early flag waits for its own. A
choice that kept following the VC state would stay one cycle behind two VCs
that swap state in every cycle, and the head would wait without a bound
(section Bound in cycles). ``refused_q`` is loaded from the fronts and the
grants and only feeds the load of ``choice_q``, so the request path is
unchanged.

===========  ==========================================================
Early head   Class it is offered
===========  ==========================================================
cycle 1      ``choice_q`` as the front before it left it
cycle 2      class 1 if usable in cycle 1, else class 0 if usable, else
             the class of cycle 1
cycle 3 on   the class of cycle 2
===========  ==========================================================

Usable means free and with a credit. The price of the freeze is that a head
which loses its VC to another packet in its second cycle or later waits for
that packet's tail, even when the other class is free.

``held_class_q`` is loaded when a head that opens a packet is granted, and
the body and tail flits use it, so a packet never spreads over two VCs. A
head that arrives in class 1 or turns into west has ``out_vc`` class 1 and no
``early`` flag, so no packet returns to class 0 (``a_early_from_zero``,
``a_class_not_lowered``).

The class choice adds these properties to the harness of the proofs
(``dv/formal/alloc``):

* a head without the early flag keeps its output VC (``a_head_class``),
* an early head in its second cycle is offered a usable VC when its two
  output VCs kept their state from its first cycle (``a_choice_usable``),
* an early head refused in its first two cycles is offered the class of its
  second cycle until it is granted (``a_choice_kept``),
* the class that a packet's body flits use is the one its head took
  (``a_held_class``).

``alloc_safety`` proves them with the others. On a copy of the RTL that
freezes the choice from the head's first cycle, so that the head keeps the
class it found, it failed on ``a_choice_usable`` at step 3. A copy that
prefers class 0 passed, because that choice is usable as well.
``tmw_vc_alloc`` also checks the freeze in simulation (``a_choice_frozen``).

Wires between the two modules
-----------------------------

Both buses are indexed ``[input port][input VC]``.

===============  ==================  ==========================================
Signal           Direction           Meaning
===============  ==================  ==========================================
``vc_ready``     VC to switch        the VC side of the front is settled, from
                                     the fronts and the ownership flops only
``vc_grant``     switch to VC        one-hot per input port, the front popped
                                     in this cycle (``in_grant_o`` and
                                     ``in_grant_vc_o`` decoded)
===============  ==================  ==========================================

Input unit contract
-------------------

The allocators rely on these rules of the fronts, and assertions in
``tmw_vc_alloc`` check them:

* a valid front stays valid and unchanged until it is granted,
* a body or tail flit is at the front only in a VC whose packet owns its
  output VC, and a head only in a VC whose packet does not,
* ``out_port`` is one of the five ports,
* ``early`` is set only on a head whose ``out_vc`` is class 0 and whose
  ``out_port`` is N, S or W.

The message class of a body or tail flit's ``out_vc`` must be that of its
head, and its class bit is not read.

Age escalation
--------------

Every input VC has an 8-bit saturating age counter. It counts the cycles in
which the front is valid and not granted, whether the front is a head or a
body flit, and it clears when the VC is granted or empty. The level of a front
is its ``qos`` field, raised to level 3 when the front has waited more than
``age_threshold_i`` cycles. This is the fix of DR-9 in the design review.

The comparison with the threshold is made on the count of the previous cycle
and registered, which keeps it off the arbitration path. A new threshold
therefore takes effect one cycle after it is written. With the counter
saturating at 255, a threshold of 255 raises a front after 256 cycles.

A raised front competes at the top level in round robin. A packet whose body
flits lose every cycle to a top-level stream thus advances by one flit every
``age_threshold_i + 1`` cycles plus its wait in the top-level round robin.

Bound in cycles
---------------

A front that is eligible in every cycle (valid, VC side settled, credit or
dead output, no config flit pending at its output) is granted within

    T + 1 + NumPorts × NumVcs = T + 21 cycles

of the first of them, where T is ``age_threshold_i``, held constant during
the wait. It thus goes at most T + 20 cycles without a grant: 20 with a
threshold of 0, 84 at the reset value of 64 and 275 at 255. The bound holds
whatever the other fronts, credits, dead outputs and config flits do. We
derive it in four steps.

#. Raise. The age counter counts every cycle of the wait, so the front is at
   the top level after at most T + 1 cycles, and stays there until it is
   granted. A front sent at level 3 skips this step. While the front
   requests at the top level, its input and its output arbitrate at the top
   level only.
#. Output. A pick that its input offers to an output in consecutive cycles
   loses at most NumPorts − 1 = 4 of them. Every loss goes to an input ahead
   of it in the output's round robin, and the output's pointer then moves
   past that input.
#. Input. At most NumVcs − 1 = 3 VCs are ahead of the front in its input's
   top-level round robin. In every cycle the input's pick is either the VC
   at its pointer, or one further on. A pick further on moves the pointer
   past at least one VC ahead of the front, whether it wins or loses. The VC
   at the pointer stays there while it requests and loses, which by step 2
   happens at most 4 times in a row, and it then wins or stops requesting,
   and the pointer moves on. Each VC ahead of the front costs at most
   NumPorts = 5 cycles.
#. The front. Once nothing is ahead of it, the front is picked in every
   cycle and loses at most 4 times (step 2).

At the top level the front therefore waits at most
(NumVcs − 1) × NumPorts + NumPorts − 1 = 19 cycles and is granted in the
20th. Together with the T + 1 cycles of step 1 this gives the bound above.

The rule of step 3 is what makes the bound exist. With a pointer that stays
in place when its pick loses, VCs ahead of the front whose credits come and
go can be picked in turn and lose at their own outputs to inputs whose
requests also come and go, so the pointer never moves and the front waits
without a bound in cycles. ``alloc_progress`` in its earlier form found such
a trace. Moving the pointer onto a losing pick changes the saturation
throughput of the mesh only within its spread over seeds (section
Verification).

``alloc_progress`` proves the bound for T = 0 by induction,
with the steps above as invariants, and ``alloc_progress_reach`` shows that a wait of
T + 20 cycles without a grant is reached, so the bound is exact for T = 0.
The allocator test checks the 19 cycles at the top level on every front in
random traffic. A front whose own credit comes and goes is not eligible in
every cycle and has no bound from the allocator.

An early head counts as eligible in its first two cycles with the class
the allocator offers it, and from its third cycle with the VC it waits for
(section Class choice), whatever class the allocator offers it then. The
proof harness keeps that class itself, from the offer of the second cycle,
and ``alloc_progress`` proves the bound of T + 21 cycles for every front
with this definition. The class change between the first and second cycle
does not touch the bound, because the output port stays the same and the
switch allocator sees requests toward it, not VCs. ``a_choice_kept`` and a
tie of ``refused_q`` to the harness's own copy close the induction.

Without the freeze the bound does not hold. We checked this on a copy of
the RTL with the hold of ``choice_q`` removed, which is the rule before the
freeze, outside the repository:

* ``alloc_progress`` did not pass. Its base case of 4 steps held and the
  induction failed on ``a_choice_kept``, so the proof ended undecided.
* A bounded check of 8 steps of the same harness failed on
  ``a_choice_kept`` at step 4, from reset.
* ``alloc_flicker_steady`` (section Verification) failed on ``a_progress``.
  The early head stayed eligible with its class 0 VC and was not granted in
  394 cycles, because the offer moved to class 1 whenever class 1 had had a
  credit in the cycle before.

A bounded check of ``a_progress`` alone on the copy did not reach a wait of
the bound's length (it was stopped at step 8 of 28 after 5 minutes).

An early head whose VC keeps losing and regaining its credit is not eligible
in every cycle and has no bound from the allocator, as for any other head.
Before the freeze, two VCs that swapped state in every cycle kept the offer
on the unusable one, so such a head was never offered a usable VC even with
no other traffic. With the freeze it waits for one VC and is granted in the
first cycle that VC is usable and its switch request wins (``alloc_swap``,
section Verification).

QoS regulator
-------------

``level_o`` is ``qos_map[axqos_i]``, without a register.

The token bucket is kept in units of 1/256 flit, with 8 integer bits and 8
fraction bits. In every cycle:

#. ``bucket_rate`` is added,
#. the sum is capped at the depth,
#. an injection (``inject_i``) spends ``req_flits_i`` whole flits.

The refill of a cycle in which the bucket is full is lost, so a burst from a
full bucket carries the depth plus the refill that arrives during the burst.
The depth used is ``bucket_depth``, but never less than 5 flits, because a
smaller bucket would hold a 5-flit packet back forever. The bucket starts full
out of reset, at the reset depth of the configuration (``Cfg``), so the first
packets after a reset see no extra latency.

``allow_o`` is set when a request is present (``req_valid_i``), the bucket
holds at least ``req_flits_i`` whole flits, and the outstanding count of the
request's kind is below its limit (``rd_limit`` or ``wr_limit``).
``inject_i`` adds one outstanding packet of the kind given by ``req_write_i``,
and ``complete_i`` removes one of the kind given by ``complete_write_i``. A
packet that completes frees its place from the next cycle. Resends must not
assert ``inject_i``, since they are neither gated nor charged.

A bucket rate of 0 stops every new packet of the initiator once the bucket is
empty, and a limit of 0 stops every new packet of that kind. The regulator
holds such packets without an error, so software must not program these
values on an initiator in use.

Verification
------------

Both tests run in ``make test`` and also build and pass on Verilator.

``tb_alloc`` drives both allocators as the router connects them. It models the
input VC buffers (random packets of 1 to 5 flits on every port and VC, random
output ports, output VCs and levels), the credit counters with a return after
6 cycles or more, dead outputs and config flits. In three phases of four a
random share of the heads that the contract allows are early. It holds its
own reference of the allocation (eligibility, ages, per-level round robin of
both stages, and the class choice from the VC state of the previous cycle,
frozen while an early head waits) and checks every cycle that:

* each input and each output has at most one grant, and the grants agree
  with each other and with the reference exactly,
* every granted flit had a credit or a dead output,
* a head takes only a free output VC and a body or tail flit only the VC its
  packet owns, and tails release,
* no data grant goes to an output with a pending config flit,
* ``xbar_sel_o`` and ``xbar_sel_valid_o`` are the previous cycle's grant,
* a front that is eligible at the top level goes at most 19 cycles without
  a grant (section Bound in cycles),
* a final drain empties every VC and frees every output VC,
* early heads were granted in both classes.

The swap case (``alloc_swap``) sends 40 early packets of 1 to 5 flits, one
at a time, from inputs N, E, S and L toward W, N and S. While a packet is in
the allocators, the two output VCs of its message class take turns to have
credits, one in every cycle, and every second packet starts in a cycle in
which class 1 has none. The reference allocation is checked in every cycle
as in the random test, and each head must be granted within T + 21 cycles
of its first cycle at the front. The case runs at thresholds 0 and 8. In
both runs 20 of the 40 heads are refused in their first cycle, and the
longest wait without a grant is 2 cycles. On a copy of the RTL and of the reference without
the freeze, the first such head was not granted in 300 cycles and the test
failed.

``tb_alloc_flicker`` drives the proof harness (``fv_alloc``, with its
concurrent properties) at threshold 0 with one directed case. Inputs N and
E send endless packets at the top level on output W, VCs 2 and 3, so W
grants them in turn. VC 1 of W has a credit in every second cycle. An early
head from S asks for W in message class 0.

* ``alloc_flicker_steady``: the head arrives in a cycle in which VC 1 has no
  credit, so it waits for VC 0, which stays usable. It is granted in cycle 3
  of its wait (bound 21).
* ``alloc_flicker_frozen`` (expected failure,
  ``early-frozen-on-flicker``): the head arrives in a cycle in which VC 1
  has a credit and waits for VC 1. It requests in every second cycle only,
  loses W each time to one of the streams, and is not granted in 395
  cycles, although VC 0 is usable throughout. The rule before the freeze
  failed this case in the same way (section Limits).

The DR-9 case (``alloc_dr9``) lets a 5-flit QoS-0 packet from input E take
output W, VC 0, and then offers a saturating QoS-3 stream from the same input
to the same output and a second one from input N. The bound allows
``threshold + 1 + 4`` cycles per body flit.

.. list-table::
   :header-rows: 1

   * - Test (``make test``)
     - Figure
   * - ``alloc_dr9``, threshold 64
     - tail 272 cycles after the head (bound 276)
   * - ``alloc_dr9``, threshold 16
     - tail 80 cycles after the head (bound 84)
   * - ``alloc_dr9``, threshold 0
     - tail 16 cycles after the head (bound 20)
   * - ``alloc_random``, seeds 1 to 3
     - 249,100 to 249,800 grants each, 8,800 to 10,700 early heads granted
       in both classes, longest wait of an eligible top-level front 10 to
       11 cycles (limit 19), on commit ``17fad62``
   * - ``alloc_swap``, thresholds 0 and 8
     - longest wait of a head 2 cycles (bounds 21 and 29)
   * - ``alloc_flicker_steady``
     - head granted in cycle 3 of its wait (bound 21)
   * - ``alloc_flicker_frozen``
     - head not granted in 395 cycles (expected failure)

The pointer rule of step 3 was checked against the mesh throughput test
(``mesh_throughput``, saturation with every source backlogged, requirement
at least 0.500 flits per node per cycle). Seed 1 is the one in
``dv/tests.txt``. The other seeds were run with the same test on a test list
of their own.

========  =====================  ===================
Seed      Pointer kept on loss   Pointer onto loser
========  =====================  ===================
1         0.507                  0.500
2         0.494                  0.507
3         0.506                  0.507
4         0.498                  0.510
5         0.497                  0.512
6         0.501                  0.492
7         0.510                  0.510
8         0.516                  0.499
mean      0.504                  0.505
========  =====================  ===================

The figure moves by about 0.01 from seed to seed with either rule, and the
means are the same. With either rule some seeds fell below 0.500, because
without the early switch each message class had one VC per port (section
Throughput with the early switch).

The whole fabric with its NIs (``top_throughput``, uniform random reads and
writes) accepted 0.504 and 0.509 flits per node per cycle on seeds 1 and 2
with the new rule, against 0.514 and 0.517 with the old one, so there the
new rule costs about 0.01 on both seeds. Seed 2 was run on a test list of
its own.

The arbiter took its order form in commit ``9417b4b``, the VC grants their
own AND-OR term in commit ``d7c6020``, and the taken flag of the input
arbiters one of its own in commit ``7d8fb5a``. On the RTL of each of the
three commits, ``tmw_sw_alloc`` was proved equal to that of commit ``7b0b6ae``
(with the arbiter that searches each level and selects the top one) by a
SymbiYosys miter kept outside the repository. With both copies on the same
inputs from reset, k-induction of depth 2 proved the same outputs, pointers
and age counters in every cycle. The miter failed at its second step on a
copy of the new arbiter that ordered the requesters of a group by falling
index.

Throughput with the early switch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the early switch (routing note) both tests run on eight seeds, each a
row of ``dv/tests.txt`` (``mesh_throughput``, ``mesh_throughput_s2`` to
``mesh_throughput_s8``, and the same for ``top_throughput``). The figures
below are from ``make test`` on commit ``42a24f9``, in accepted flits per
node per cycle, against the requirement of at least 0.500.

========  ===========================  ==================
Seed      ``mesh_throughput``          ``top_throughput``
          (backlogged)
========  ===========================  ==================
1         0.530                        0.527
2         0.531                        0.535
3         0.535                        0.542
4         0.532                        0.523
5         0.536                        0.533
6         0.540                        0.507
7         0.529                        0.516
8         0.530                        0.524
========  ===========================  ==================

Every seed now meets the requirement, with a margin of 0.029 or more in the
mesh and 0.007 or more at the top level. On the same commit ``top_latency``
met 10 + 4 cycles per hop at every hop count, ``top_read_stream`` gave one
read every 5.00 cycles, and ``router_perf`` gave the same zero-load hops (4,
3 and 4 cycles) and one flit a cycle on one VC as before. A free class choice for requests as well gave 0.525 to 0.556 in the
mesh on commit ``3b0d303``, but 0.474 to 0.500 at the top level on the same
commit, because requests of one source and destination overtook each other
and the target answered them with a NACK (reason early). A counter added to
a copy of the target's filter, outside the repository, showed these NACKs
on seed 1. The fixed class of a request (routing note, "Early switch")
removed that loss.

The freeze of the class choice (section Class choice) was measured with the
same tests, with ``make test`` on commit ``5c4ddda`` before it and on commit
``db445da`` with it.

========  ==========  ==========  ==========  ==========
Seed      mesh,       mesh,       top,        top,
          before      frozen      before      frozen
========  ==========  ==========  ==========  ==========
1         0.530       0.541       0.546       0.523
2         0.531       0.536       0.537       0.546
3         0.535       0.528       0.520       0.549
4         0.532       0.525       0.525       0.527
5         0.536       0.535       0.524       0.518
6         0.540       0.528       0.525       0.502
7         0.529       0.523       0.517       0.521
8         0.530       0.533       0.541       0.540
mean      0.533       0.531       0.529       0.528
========  ==========  ==========  ==========  ==========

The means move by 0.002 in the mesh and 0.001 at the top level, within the
spread over seeds, and every seed still meets the requirement. The margin
of the worst seed at the top level fell from 0.017 to 0.002 (seed 6).

``tb_qos`` checks the level map for all 16 AxQOS values under eight tables,
the full bucket out of reset, the rate over a window of 25,600 cycles, bursts
after an idle period against a closed form of the bucket rule, the minimum
depth, and the read and write limits separately. A random run of 200,000
cycles compares ``allow_o`` with a model of the bucket and the counters every
cycle. The measured rates (``qos_reg`` in ``make test``) are:

============================  ===========================
Programmed flits/256 cycles   Measured flits/256 cycles
============================  ===========================
1                             0.98
7                             6.98
64                            64.02
100                           100.02
128                           128.00
200                           200.00
255                           255.00
============================  ===========================

The test allows the rate to be off by the 5 flits that a bucket can hold at
either end of the window.

Limits
------

* The bound in cycles is proved for a threshold of 0 only. Other thresholds
  change step 1 alone, which rests on the derivation. ``alloc_dr9`` measures
  raised packets at thresholds 16 and 64 against its own bound. A threshold
  written during a wait can lower a raised front again and is not covered.
* From its third cycle an early head has the bound of a head without the
  early flag, for the VC of the class it was offered in its second cycle.
  It does not move to the other class when that VC is taken by another
  packet or loses its credit, and it then waits even if the other class is
  usable. ``a_choice_usable`` covers the second cycle only.
* A head whose VC is usable only in every second cycle can be passed over
  for good by two streams at its output, which win the cycles in which it
  requests. ``alloc_flicker_frozen`` shows this for an early head frozen on
  such a VC while its other class stays usable. The rule before the freeze
  starved the same head, and a head without the early flag on such a VC is
  in the same position. In the router a free VC loses credits only to flits
  sent on it, so such a pattern needs head-tail flits of other inputs on
  that VC.
* The allocator test draws output VCs at random and does not restrict them
  to the message class of the input VC, so it covers more pairs than the
  router produces but no class-specific case.
