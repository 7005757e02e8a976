Formal proofs
=============

``make formal`` proves, at small sizes, what simulation misses most easily:
exclusive ownership, fairness and a bound in cycles in the allocators, order
and no loss across the asynchronous FIFO, the synchronous FIFO and the per-ID
queues, credit accounting of one output port through its death and revival,
the per-ID release order of the reorder unit, and the sequence window of the
target NI. SymbiYosys runs every ``dv/formal/<unit>/<proof>.sby``, three at a time
(``FORMAL_JOBS``), each into ``build/formal/<proof>/`` with its log in
``build/formal/<proof>.log``.

A proof passes only when it ends in PASS within 900 s (``FORMAL_TIMEOUT``).
FAIL, UNKNOWN (an induction that does not close), ERROR and a time-out fail
the target. A proof whose first line is ``# xfail: <tag>`` is a known
failure: it is run, it must end in FAIL, and the target reports it as
``XFAIL``. If it passes or does not finish, the target fails.

Harnesses
---------

Each unit has one harness ``dv/formal/<unit>/fv_<unit>.sv``. It instantiates
the RTL unchanged, models the environment, keeps a scoreboard of its own and
states every property twice:

* with ``FORMAL`` defined, as one-expression ``assert property`` or as
  immediate assertions (the only forms the proof front end takes), with the
  environment as ``assume``,
* otherwise, as concurrent SVA with ``disable iff``, ``|->``, ``|=>`` and
  repetition, with the environment rules as ``assume property``, which the
  simulator checks like assertions.

The RTL is read with ``SYNTHESIS`` defined, so the assertion sections of the
RTL itself stay out of the proofs. They run in the simulation tests. A
harness may read a flop or a net of the RTL by its hierarchical name, for an
invariant or an accounting sum.

The simulation side runs in a short random test per harness, listed in
``dv/tests.txt`` and run by ``make test``:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Stimulus
   * - ``fv_alloc_s1``, ``fv_alloc_s2``
     - one packet of 1 to 5 flits at a time on each of the 20 input VCs,
       random output port, output VC and level, credits at a rate that changes
       every 500 cycles, dead outputs and config flits, age threshold 0,
       20,000 cycles
   * - ``fv_cdc_fifo_s1``, ``fv_cdc_fifo_s2``
     - depth 4, both clocks toggled at random rates on a global step as in the
       proof, resets of either side lasting 1 to 20 edges of its clock, random
       valid, ready and hold, 400,000 steps with over 20,000 pops and 100
       resets, at least 5 of them at a pushing edge
   * - ``fv_cdc_fifo_direct_s1``, ``fv_cdc_fifo_direct_s2``
     - the same in the direct shape
   * - ``fv_credit_s1``, ``fv_credit_s2``
     - a link and the local port side by side, grants on credit, a receiver
       that drains at a rate that changes every 1,000 cycles, single-bit
       errors on 10% of the credit words of the link, a death of each port
       in every 3,000 cycles with credits out, the link's revival once the
       receiver is empty, some with packets still open on the output VCs,
       and the local port's revival after 1 to 20 cycles, at least half of
       them with flits in the receiver (at least 11 revivals each), a reset
       in mid-run, 40,000 cycles
   * - ``fv_sync_fifo_s1``, ``fv_sync_fifo_s2``
     - depths 3 and 4 side by side, push and pop rates that change every
       1,000 cycles, a clear in 0.2% of the cycles, a reset in mid-run,
       50,000 cycles
   * - ``fv_id_queue_s1``, ``fv_id_queue_s2``
     - four IDs on two shared lanes and on one lane per ID, 4 entries, random
       push ID and head ID, a reset in mid-run, 50,000 cycles
   * - ``fv_reorder_s1``, ``fv_reorder_s2``
     - all 32 slots and 16 IDs, a slot table model that gives reads the
       lowest free slot and writes the highest, pieces of 1 to 4 beats,
       random done, filling, sender and ready, flushes, a reset in mid-run,
       40,000 cycles
   * - ``fv_tgt_window_s1``, ``fv_tgt_window_s2``
     - tile 0 (idempotent) and tile 5 (non-idempotent) side by side, two
       sources sending the next sequence number, resends of the last 12 and
       a few early ones with a random base, 5% poisoned copies, random
       completions and queue drains, a reset every 3,000 cycles, sequence
       numbers up to 255, 60,000 cycles, with at least 100 parked, cached,
       re-executed and refused resends

All sixteen tests pass ``make test``. Each new harness was also run once on a
copy of the RTL with a planted fault (section Planted faults), and its
simulation test failed on the harness's assertions.

Results
-------

Times are wall-clock seconds of one ``make formal`` run with two proofs at a
time (``FORMAL_JOBS=2``), on a shared machine with a load of 31 to 37 on 8
cores, so they vary from run to run and are several times those of a quiet
machine. k-induction of depth k proves the property for every
reachable state: the base case checks the first k cycles from reset and the
step closes the induction. pdr is a full proof as well. A bounded proof
(bmc) checks the stated number of steps from reset only, and a cover proof
passes when it reaches its cover statement within its depth.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit
     - Size
     - Kind
     - Engine
     - Time (s)
     - Result
   * - ``alloc_safety``
     - VC and switch allocators
     - 5 ports, 4 VCs, 4 levels
     - k-induction, depth 4
     - smtbmc, bitwuzla
     - 141
     - PASS, full proof
   * - ``alloc_fairness``
     - VC and switch allocators
     - 5 ports, 4 VCs, 4 levels
     - k-induction, depth 4
     - smtbmc, bitwuzla
     - 172
     - PASS, full proof
   * - ``alloc_progress``
     - VC and switch allocators
     - 5 ports, 4 VCs, age threshold 0
     - k-induction, depth 4
     - smtbmc, bitwuzla
     - 175
     - PASS, full proof
   * - ``cdc_fifo_order``
     - asynchronous FIFO, staged
     - depth 2, 3-bit tags
     - pdr
     - abc pdr
     - 1507
     - PASS, full proof
   * - ``cdc_fifo_visible``
     - asynchronous FIFO, staged
     - depth 2
     - pdr
     - abc pdr
     - 2690
     - PASS, full proof
   * - ``cdc_fifo_order_direct``
     - asynchronous FIFO, direct
     - depth 2, 3-bit tags
     - pdr
     - abc pdr
     - 798
     - PASS, full proof
   * - ``cdc_fifo_visible_direct``
     - asynchronous FIFO, direct
     - depth 2
     - pdr
     - abc pdr
     - 306
     - PASS, full proof
   * - ``credit_link``
     - output unit, link port
     - 4 VCs of 6 flits, death and revival
     - k-induction, depth 8
     - smtbmc, yices
     - 21
     - PASS, full proof
   * - ``credit_local``
     - output unit, local port
     - 4 VCs of 6 flits, death and revival
     - k-induction, depth 8
     - smtbmc, yices
     - 2
     - PASS, full proof
   * - ``credit_link_revive``
     - output unit, link port
     - 4 VCs of 6 flits
     - cover, depth 12
     - smtbmc, yices
     - 19
     - PASS, cover reached
   * - ``credit_local_revive``
     - output unit, local port
     - 4 VCs of 6 flits
     - cover, depth 12
     - smtbmc, yices
     - 1
     - PASS, cover reached
   * - ``sync_fifo_depth3``
     - synchronous FIFO
     - depth 3
     - pdr
     - abc pdr
     - 2
     - PASS, full proof
   * - ``sync_fifo_depth4``
     - synchronous FIFO
     - depth 4
     - pdr
     - abc pdr
     - 5
     - PASS, full proof
   * - ``id_queue_shared``
     - per-ID queues
     - 4 IDs, 2 lanes, 3 entries
     - pdr
     - abc pdr
     - 404
     - PASS, full proof
   * - ``id_queue_direct``
     - per-ID queues
     - 2 IDs, a lane per ID, 3 entries
     - pdr
     - abc pdr
     - 48
     - PASS, full proof
   * - ``id_queue_staged``
     - per-ID queues, staged push
     - 4 IDs, 2 lanes, 3 entries
     - pdr
     - abc pdr
     - 124
     - PASS, full proof
   * - ``id_queue_direct_staged``
     - per-ID queues, a lane per ID, staged push
     - 2 IDs, a lane per ID, 3 entries
     - pdr
     - abc pdr
     - 18 (run alone)
     - PASS, full proof
   * - ``reorder_order``
     - reorder release
     - 32 slots, 16 IDs, slots 0 to 3 and IDs 0 and 1 used
     - bmc, depth 9
     - abc bmc3
     - 456
     - PASS, bounded
   * - ``tgt_window``
     - target NI filter, tile 0
     - full size, two sources, sequence numbers 0 to 7
     - bmc, depth 8
     - smtbmc, yices
     - 29
     - PASS, bounded
   * - ``tgt_window_refuse``
     - target NI filter, tile 5
     - full size, two sources, sequence numbers 0 to 7
     - bmc, depth 8
     - smtbmc, yices
     - 32
     - PASS, bounded

The four asynchronous FIFO rows come from a run of those four proofs alone
(``make formal`` with ``FORMAL_JOBS=2``) on commit ``a7a9afd``, with a load of
15 to 40 on the 8 cores. The other rows are from the run described above.

``alloc_progress_reach`` runs in ``make formal-long`` only (cover, depth 23,
smtbmc with bitwuzla). In one run of that target, on the same machine and
alone, it reached its cover statement at step 22 and passed in 223 s. It
writes no VCD, because the trace of 23 steps took longer to write than the
search, and keeps its witness as a Yosys witness file.

In the CI run of this release (``.ci/run`` at commit ``a24a895``), with the
test and coverage stages beside it, ``cdc_fifo_order`` passed in 1,618 s and
``cdc_fifo_visible`` was stopped at the limit of 1,800 s, so the limit is now
3,600 s. It only guards against a proof that hangs.

The run took 30 minutes and passed. An earlier run of the same proofs
(without ``tgt_window_refuse``) under a load of 38 to 48 took 50 minutes and
failed, because ``cdc_fifo_visible`` did not finish within its limit of
1,800 s. In the run before the new proofs, on a machine with a load of about
30, the proofs of that time passed in 8 minutes with three at a time. The
budget of about 10 minutes for CI, three proofs at a time, is therefore not
shown on this machine. The asynchronous FIFO proofs take more than half of the
solver time. The new and changed proofs (``alloc_progress``,
``tgt_window``, ``tgt_window_refuse`` and the four credit proofs) took 279 s
of it here, against 3,129 s for all the others.

What the bounded proofs cover
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The depth of a k-induction is the length of the induction, not a limit on
the behaviour proved. A bounded proof and a cover proof check every trace of
their depth from reset and nothing longer, so what they cover is what fits
in that many cycles.

* ``reorder_order`` (9 cycles). A read joins its ID's list a cycle after its
  append. Nine cycles hold a few appends, completions and releases of up to
  three slots of one ID, which is where the planted list faults fail (steps
  5 and 8). Longer histories, such as a slot reused after its release while
  other slots of both IDs are held, or R streams of several pieces, need
  more cycles and are checked by the simulation tests only.
* ``tgt_window`` and ``tgt_window_refuse`` (8 cycles). A first execution takes place in cycle 2 at the
  earliest, its completion reaches the window in cycle 5, and a resend of it
  decides in cycle 7. The depth holds one or two executions per source, the
  parking of a resend while its execution is pending, the cached answer or
  re-execution of a resend once it is done, duplicates of attempt 0, NACKs of
  early and poisoned copies, and a base that skips sequence numbers and a
  lookup of a skipped one. A second resend after a re-execution has
  completed, both outstanding entries busy while the filter holds for a free
  one, a response queue that stays full for several cycles with a completion
  waiting, and anything after 8 executions need more cycles. Sequence
  numbers of 8 and more, a window that wraps and a slave reset are left out
  by the environment. The simulation tests cover these up to sequence
  number 255.
* ``credit_link_revive`` and ``credit_local_revive`` (cover, 12 cycles)
  reach a death with credits out, the revival and new traffic in 9 cycles on
  the link and 7 on the local port, on the link a cut packet dropped after
  the revival in 6, and on the local port a revival with a flit still in
  the receiver in 6. A second
  death of the same port needs more and occurs in the simulation tests.
* ``alloc_progress_reach`` (cover, 23 cycles) needs 21 cycles to reach a
  wait of 20 cycles after reset, so it shows the bound exact only for a wait
  that starts just after reset. The bound itself is proved for every state
  by ``alloc_progress``.

Allocators
----------

``fv_alloc`` connects ``tmw_vc_alloc`` and ``tmw_sw_alloc`` as the router
does. The allocators are not parameterized, so the proofs are at full size: 5
ports, 4 VCs per port, 4 levels, 8-bit age counters. Fronts, credits, dead
outputs, config flits and the age threshold are free inputs, constrained only
by the input unit contract of the allocator note:

* reset in the first cycle only,
* a valid front stays valid and unchanged until it is granted,
* ``out_port`` is one of the five ports,
* a head is at the front only in an input VC with no open packet, and a body
  or tail flit only in one whose head was granted, with the output port and
  VC of that head. The harness keeps this packet state per input VC.

The scoreboard records the owner of every output VC from the grants alone: a
granted head (not head-tail) takes it for its input VC, a granted tail (not
head-tail) frees it.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Property
     - Statement
   * - ``a_exclusive``
     - a granted head finds its output VC free, and a granted body or tail
       flit finds it owned by its own input VC: two packets never interleave
       on one output VC
   * - ``a_grant_valid``
     - only a valid front is granted
   * - ``a_one_per_input``
     - at most one VC of an input is granted in a cycle, and ``in_grant_o``
       and ``in_grant_vc_o`` agree with it
   * - ``a_one_per_output``
     - at most one input is granted toward an output in a cycle, and
       ``out_grant_o`` and ``out_grant_vc_o`` agree with it
   * - ``a_credit``
     - a granted front had a credit for its output VC, or its output is dead
   * - ``a_cfg_bypass``, ``a_no_data_on_cfg``
     - no front is granted toward an output with a pending config flit, and
       ``out_grant_o`` is low there
   * - ``a_xbar_select``
     - the crossbar select of a cycle is the output grant and the winning
       input of the cycle before
   * - ``a_busy_owned``, ``a_held_open``, ``a_open_owns``, ``a_owner_open``
     - invariants that the induction needs, proved as well: the ownership
       flops of ``tmw_vc_alloc`` equal the scoreboard and the packet state,
       and those two agree with each other
   * - ``a_fair_input``
     - a front that waits at the top level (eligible, at level 3 and not
       granted, in consecutive cycles) lets at most three grants of its
       input go to other VCs
   * - ``a_fair_output``
     - a waiting front that its input offers to the output in consecutive
       cycles loses at most four of them, one to each other input
   * - ``a_fair_input_sum``, ``a_fair_output_sum``, ``a_in_prio_above``,
       ``a_out_prio_above``
     - invariants for the fairness induction: the grants counted so far plus
       the requesters ahead of the front in the top-level round robin never
       exceed the bound, and every arbiter pointer marks the requesters above
       its last winner
   * - ``a_progress``
     - a front that is eligible in every cycle is granted within the bound of
       the allocator note, T + 21 cycles for age threshold T (below)
   * - ``a_wait_raised``, ``a_age_wait``, ``a_top_budget``
     - invariants for the progress induction, one per step of the bound:
       a front that waited more than T cycles is raised and waits at the top
       level from then on, and its cycles at the top level are at most
       NumPorts for each VC still ahead of it at its input, plus the losses
       so far of the VC at the input's pointer

The fairness proof reads the top-level pointers of the arbiters and the
level and pick of each input VC inside ``tmw_sw_alloc``. It runs with the
ownership invariants of ``alloc_safety``, since a front that the harness
counts as eligible must also request in the design.

Progress
~~~~~~~~

``alloc_progress`` fixes the age threshold at 0 and otherwise runs under the
whole input unit contract: any flit types and levels, dead outputs and
config flits. It proves ``a_progress`` for all 20 input VCs by k-induction
of depth 4, with the fairness invariant of the outputs (``a_fair_output_sum``)
and the three invariants above, which follow the derivation in the allocator
note (section Bound in cycles). Without them the induction needs a depth
beyond the bound, and a run at depth 22 did not finish in 10 minutes.

``alloc_progress_reach`` is a cover proof of the same harness. It reaches a
wait of 20 cycles without a grant (the bound less one) for the last VC of
the local input, which comes last in both round robins after reset. The
bound of 21 cycles is therefore exact for a threshold of 0.

An early head counts as eligible from its third cycle at the front with the
VC of the class it was offered in its second, which the harness keeps
itself. ``a_choice_kept`` and ``a_refused_tracked`` tie the frozen choice of
the allocator to that copy.

Before the allocator change the progress proof was a known failure. With
the pointer of an input kept in place when its pick lost, a front eligible
in every cycle was passed over for more than 22 cycles, and for more than 30
in a longer run. The VCs ahead of it at its input had credits that came and
went, and each was picked and lost at its own output to inputs whose
requests also came and went, so the input's pointer never moved. The proof
now, run on a copy of the arbiter with the old pointer rule, fails
``a_top_budget`` at step 3.

Asynchronous FIFO
-----------------

``fv_cdc_fifo`` proves ``tmw_cdc_fifo`` at depth 2 (the smallest it takes)
with 3-bit tags, in both shapes of its write pointer (Conversion note,
section Publishing an entry): the staged shape of the B and R FIFOs by
default, and the direct shape of the request FIFOs with ``FV_DIRECT``. The
source pushes a running tag, so every entry names its place in the push
order.

Both clocks are free inputs sampled on a global clock (``gclk_i``): a clock
may rise, fall or stay in any step, so the proofs cover every ratio and phase
of the two clocks. The harness registers run on the global clock,
``formalff -clk2ff`` turns them into global-clock flops, and SymbiYosys's
``multiclock`` mode does the rest. Both sides start in reset (power-up). After
that the resets of both sides, valid, ready and hold are free: a reset may
come at any time and last any number of steps, also shorter than a clock
period.

The scoreboard keeps the tags pushed and not yet popped. Tags pushed before a
step in which the source was down or in reset may be lost, because a clear
may drop them, and the destination may still pop them while the source is
down (step 1 of a source reset in the conversion note). The source comes up
only at the end of a round, after both sides cleared, so from then on popping
one of those tags is a fault.

A reset that asserts in the same step as a rising edge of its clock stands
for a reset inside the setup and hold window of that edge. The storage and the
pointers have no reset, so they take the push of that edge, while every flop
with a reset is cleared in the same step. The harness calls the tag pushed at
such an edge cut. No push follows until the source is up again, so the cut tag
is the last one pushed. A write pointer whose bits settle partly old and
partly new is not modelled. In the staged shape it is never published, because
the request flag stays set until the round clears the pointer.

========================  ========================================================
Property                  Statement
========================  ========================================================
``a_no_phantom``          a popped tag was pushed and has not been popped or
                          dropped: no phantom, stale or duplicated entry, also
                          after a reset handshake
``a_in_order``            a pop skips tags only if each of them may be lost: order
                          is kept, and nothing is lost without a reset
``a_within_depth``        tags pushed since the source last went down are never
                          more than the depth
``a_lossy_within_depth``  nor are the tags that may be lost
``a_lossy_window``        scoreboard consistency
``a_no_cut_entry``        staged shape: a cut tag is never popped
``a_visible``             an entry pushed while both sides are up and out of
                          reset is offered by the second rising edge of the
                          destination clock after it is due, at its push in
                          the direct shape and at the next rising edge of the
                          source clock in the staged shape: a third edge in a
                          row before which a due entry was outstanding and none
                          offered fails
========================  ========================================================

In the direct shape a cut tag can be popped, so ``cdc_fifo_order_direct``
leaves out ``a_no_cut_entry``. The crossing keeps such a request from the
slave or the network interface (Conversion note, section Publishing an
entry).

The order and visibility proofs of the staged shape are ``cdc_fifo_order``
and ``cdc_fifo_visible``, and those of the direct shape
``cdc_fifo_order_direct`` and ``cdc_fifo_visible_direct``. All four are full
proofs (pdr) and the slowest of the set. On the FIFO as it was
before its reset handshake last changed, neither of the two proofs of that
time (both in the direct shape) finished within 900 s (the order proof had
reached frame 49, the visibility proof frame 44). With the present handshake
they took between 325 s and 771 s in three runs, hence the
time limit of 1,800 s. The planted faults below were run as bounded proofs of
80 global steps with the same harness, where the reset-round fault needs 51
steps. A clock changes at most once a step, so such a trace holds at most 40
rising edges of each clock.

Depth 4, the sizes of the crossing's FIFOs (8) and the wider tags run in the
simulation tests only.

Credit accounting
-----------------

``fv_credit`` proves the credit counters of ``tmw_output_unit``, which are not
a module of their own, in the whole output unit: a mesh link port
(``credit_link``) and the local port (``credit_local``), with the package
sizes (4 VCs of 6 flits). The harness plays the crossbar (the granted flit
arrives in the next cycle) and a receiver with one buffer of 6 slots per VC.
A flit takes a slot when the output unit sends it, and freed slots go back
through a register: on a link as one credit word a cycle, coded by
``tmw_secded_enc`` with a heartbeat that toggles every cycle, on the local
port as one pulse per VC, several VCs in one cycle.

The environment: reset in the first cycle only, a grant only with a credit
and never beside a pending config flit (the switch allocator's rules), data
flits of a VC granted in packet order, no config flit on the local port, a
slot freed only when the receiver holds a flit of that VC, and at most one
flipped bit in a credit word.

The port may die (``dead_i``) in any cycle, also with flits in the receiver,
credits on their way back and packets open on its VCs. A dead port sends
nothing, so a granted flit reaches the receiver only while the port is
alive. The receiver goes on freeing slots while the port is dead, as the far
end drains its buffers. A link port drops those credits and revives in the
cycle after one in which the receiver holds no flit and nothing is granted,
which is the rule of the fault manager and the router at a restore (input
VCs empty at both ends, no grant to a link output in the restore cycle).
Output VCs may still hold open packets. A credit still on its way back in
that cycle reaches the port while it is dead and is dropped. The local port
counts those credits, takes a credit for every grant also while it is dead,
and revives in any cycle, whatever the receiver holds (Router note, "Local
port").

The harness keeps its own model of cut packets. A packet open on a VC while
the port is dead is cut, and on a link the rest of it up to its tail is not
sent, also after a revival. The receiver model takes only the flits the
model sends, and the far end closes its open packets while the port is dead.

=======================  ===========================================================
Property                 Statement
=======================  ===========================================================
``a_count_range``        a credit counter never exceeds 6 and never goes below 0
                         (it would wrap to 7)
``a_rx_no_overflow``     the receiver never holds more than 6 flits of a VC
``a_conserved``          for every VC, counter + flit between grant and send +
                         flits in the receiver + credits on the way back = 6,
                         on a link while it is alive and on the local port in
                         every cycle: no credit is lost or made up, also after
                         a revival
``a_dead_full``          the counters of a link port that was dead in the cycle
                         before are full
``a_dead_credit``        a dead link port offers a credit on every VC, so the
                         switch allocator drains flits toward it
``a_dead_silent``        a port that was dead in the cycle before sends nothing:
                         the link words are zero, and the local port has no
                         valid flit
``a_words_taken``        on a live link, every credit word is taken and none trips
                         the fatal check, also with a single-bit error
``a_sent_as_modelled``   a port alive in the cycle before sends exactly the flits
                         that the model sends, one cycle later
``a_rx_order``           a link receiver sees every packet whole: a head on a
                         closed VC and every other flit on an open one, also
                         after a revival
=======================  ===========================================================

Four more assertions tie the output unit's open and cut flags, the packet
state of the grants and the receiver's open packets to the model. They hold
in every reachable state and make the induction close.

The cover proofs ``credit_link_revive`` and ``credit_local_revive`` reach a
port that died with a credit out and a flit in the receiver, revived, and
then holds a new flit in the receiver, the link in 9 cycles and the local
port in 7. ``credit_link_revive`` also reaches, in 6 cycles, a flit of a cut
packet dropped after the revival, and ``credit_local_revive``, in 6 cycles,
a revival with a flit still in the receiver.
The full proofs therefore do not pass only because a revival never happens.
With the rest of a cut packet sent after the revival instead of dropped, on a
copy of the output unit, ``credit_link`` fails ``a_sent_as_modelled`` and
``a_conserved`` in its base case at step 6.

Synchronous FIFO
----------------

``fv_sync_fifo`` proves ``tmw_sync_fifo`` at depth 3, where the pointers wrap
before their range ends, and at depth 4. The source pushes a running tag.
The environment pushes only when not full, pops only when not empty and does
neither in a clear. A clear drops every entry, so the scoreboard then takes
the next tag to be pushed as the oldest one.

=====================  ===========================================================
Property               Statement
=====================  ===========================================================
``a_head``             the head is the oldest tag pushed and not popped: order
                       is kept, and nothing is lost or duplicated
``a_count``            ``count_o`` is the number of tags held, never above the
                       depth
``a_flags``            ``empty_o`` and ``full_o`` follow that number
=====================  ===========================================================

ID queue
--------

``fv_id_queue`` proves ``tmw_id_queue`` in both of its forms: lanes shared by
the IDs through a match on the ID (``id_queue_shared``, 4 IDs on 2 lanes)
and one lane per ID (``id_queue_direct``, 2 IDs on 2 lanes), both with 3
entries in the pool. ``id_queue_staged`` proves the shared form with the
staged push (``PushRegister``), for which the harness counts an entry in its
ID from the edge after ``push_i``, and ``id_queue_direct_staged`` the form
with a lane per ID and the staged push, whose lane comes decoded from a
register. Each pushed entry carries its ID and its place in the
push order of that ID. The environment pushes only when not full and pops
only an ID whose head is valid, with the push and head IDs free.

=====================  ===========================================================
Property               Statement
=====================  ===========================================================
``a_head_valid``       the head of an ID is valid exactly when the ID has an
                       entry
``a_head_order``       the head of an ID is its oldest entry not popped: order
                       per ID, nothing lost or duplicated
``a_head_lane``        the head lane holds the ID asked for
``a_lanes``            every ID with entries is in exactly one lane, no lane is
                       valid without entries, and a lane per ID holds its own
                       ID
``a_total``            the entries held are never more than the pool
``a_full``             ``full_o`` is set exactly when the pool is used up or,
                       with shared lanes, every lane holds an ID, or one lane
                       is free and a push is staged
``a_empty``            ``empty_o`` is set exactly when nothing is held or
                       staged
=====================  ===========================================================

The pool of 4 entries and four IDs on shared lanes reached frame 10 of pdr
in 10 minutes without an answer, so the proofs use 3 entries.

The head taken by lane (``HeadByLane``) and the pop by lane a cycle later
(``PopByLane``), which the downsizers use, are covered by the converter tests
only.

Reorder release
---------------

``fv_reorder`` drives ``tmw_reorder_release``, the part of the reorder unit
that keeps a list of slots per AXI ID and puts finished slots back on the R
and B channels. Its sizes come from the package (32 slots, 16 IDs), so the
proof is at full size with a narrowed environment. The harness records for
every appended slot its ID, its place among the slots of that ID, its last
flag and its beat count.

The environment, as the slot table and the initiator NI behave:

* reset in the first cycle only,
* a read is appended only to the slot it is offered, and only a free slot is
  offered to a read or appended by a write,
* a write never takes the slot offered to a read in the same cycle, because
  the slot table keeps the last free slot for a waiting read,
* done, response, filling, data valid, sender, ready and flush are free.

The proof narrows this further: pieces of at most 2 beats, read data held at
zero (it has no part in the order), and slots 0 to 3 with IDs 0 and 1.

=====================  ===========================================================
Property               Statement
=====================  ===========================================================
``a_rd_release``       a released read slot is pending, it is the oldest
                       pending read slot of its ID, and all its beats were put
                       out: order per ID, nothing released twice or early
``a_wr_release``       a released write slot is pending and the oldest pending
                       write slot of its ID
``a_b_push``           a B response is queued exactly when a write slot with
                       the last flag of its burst is released, with that
                       slot's ID
``a_beat``             every R beat put out belongs to the pending slot being
                       streamed, carries its ID, stays within its beat count
                       and has the last flag only on the last beat of the last
                       piece
=====================  ===========================================================

The proof is bounded at 9 cycles. A read joins its ID's list a cycle after
its append, so the planted read-list fault first fails at step 8, and the
bound is 9 to catch it. A run at depth 10 had not finished cycle 9 after
eight minutes, and the solver time grows steeply with depth. 9 cycles hold a
few appends, completions and releases of up to three slots of one ID, which
is where the planted list faults fail (steps 5 and 8).

With the rule on a read's offered slot left out, the proof fails at step 4: a
write appended to the slot offered to a read in the same cycle has its release
data overwritten a cycle later by the delayed write of the read's data, and
its B response is lost. The slot table never does this, so the rule is part of
the environment, and the release unit now asserts it (``a_offer_apart``) in
simulation.

Target NI window
----------------

``fv_tgt_window`` drives ``tmw_tgt_filter`` of tile 0 (an idempotent target)
with the configuration of the package. The filter takes no size parameters,
so the proof runs at full size: 16 sources, a window of 32, 13-bit sequence
numbers, the window RAM of 512 entries with its register-file macro models,
and 32 outstanding entries. The environment is narrowed instead:

* reset in the first cycle only,
* two sources (tiles 2 and 9) and sequence numbers 0 to 7, with a base at or
  below the sequence number, so the window does not wrap,
* copies are good or poisoned read and write copies of attempt 0 or 1, never
  bad, expired, unreachable or syncs, and every copy of one sequence number
  carries the same operation, as the initiator sends it,
* each request VC holds its copy until the filter takes it, as a complete
  packet at its front, with no single-flit packet arriving at an empty
  buffer in the cycle of its choice (``single_valid_i`` low),
* an outstanding table of two entries, completed by the slave in any order
  with any response, and freed when the filter retires them,
* AR, write and response queues of two places each, emptied at random, so
  their room falls only by a push, which the re-execution in W relies on,
* no slave reset.

The harness keeps its own reference: ``expected`` per source, moved by the
base and by executions as the protocol's target NI table says, and the state
of every sequence number (not executed, pending in an outstanding entry, or
done with its response), from the executions and retirements the filter
reports. It reads the stage W register of the filter to know when an
operation decides.

=====================  ===========================================================
Property               Statement
=====================  ===========================================================
``a_exec_next``        the filter executes a copy in F exactly when the reference
                       classes it next and good, and it executes that copy:
                       sequence numbers execute in order
``a_exec_once``        a first execution finds its sequence number not executed
``a_work_kind``        a copy that is next, early or in the window brings the
                       work of its class to W in the next cycle (execution,
                       NACK or window lookup)
``a_resend_parked``    a window resend of a pending sequence number is parked in
                       its own outstanding entry, with no response
``a_resend_cached``    a window resend of a done write is answered with its
                       cached response, not executed
``a_resend_reexec``    a window resend of a done read is executed again
``a_resend_refused``   at a non-idempotent target, a window resend of a done
                       read gets SLVERR
``a_copy_silent``      a window copy of attempt 0, or of a sequence number that
                       never executed, gets no response, park or execution
=====================  ===========================================================

An executed sequence number that lost its window entry would be looked up
as never executed, so ``a_resend_parked``, ``a_resend_cached`` and
``a_resend_reexec`` also state that nothing inside the window is lost.

``tgt_window`` is a bounded proof of 8 cycles (bmc, yices). A first
execution takes place in cycle 2 at the earliest, its completion is done in
cycle 5, and a resend of it decides in cycle 7, so the bound holds every case
of the table once. A depth of 9 had not finished its last cycle after five
minutes. ``tgt_window_refuse`` is the same proof at tile 5, a
non-idempotent target, where ``a_resend_refused`` applies in place of
``a_resend_reexec``.

Mutant m21
----------

Mutant m21 of the mutant table sets the control word of a synthesized
poisoned tail in ``tmw_input_unit`` to all ones before its valid, type,
poison and VC fields are written, so the tail leaves with its routing fields
(``alg``, ``out_port``, ``unreachable``, ``route_state``) all ones instead of
zero. We checked it with three miters in SymbiYosys, run on copies of the
RTL in the build folder. Both copies of a miter start from the same all-zero
state, and a grant is given only to a valid front.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Miter
     - Compared
     - Result
   * - input unit against m21, local port, dead input free
     - every output; crossbar word and fronts only when valid
     - FAIL at step 5: a valid poisoned tail on the crossbar with
       ``out_port`` 7, ``unreachable`` 1 and ``route_state`` all ones
   * - input unit against m21, local port
     - every output, with the routing fields of a non-head flit masked
     - no difference within 16 cycles (bmc, abc bmc3, 1,420 s)
   * - two receiving input units (link port), whose link words differ only
       in the routing fields of non-head flits
     - every output, with the same mask
     - no difference within 10 cycles; the run (bmc, abc bmc3) was stopped
       at its limit of 40 minutes in cycle 11

So m21 is not equivalent at the input unit, nor at the router, whose link
words carry the changed fields. It changes only the routing fields of a
non-head flit, which a receiving input unit reads only for a head (it copies
``alg`` of every flit on, and drops the other three fields). The NI receivers
read ``alg`` and ``unreachable`` only with a head, which we read in their
code and did not prove. m21 is thus not proved equivalent, and the miters
above are bounded. The output unit now asserts that a non-head flit leaves
with its routing fields zero (``a_body_routing_zero``), and
``router_kill_router`` kills m21 through that assertion.

Planted faults
--------------

Every proof except the cover proofs was run once on a copy of the RTL with
a planted fault, in the build folder, and failed with a trace from reset.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Proof
     - Planted fault
     - Result
   * - ``alloc_safety``
     - ``tmw_vc_alloc``: a head is ready whatever ``busy_q`` says
     - FAIL, ``a_exclusive`` at step 3
   * - ``alloc_fairness``
     - ``tmw_arbiter``: the pointer never moves
     - FAIL, ``a_fair_input_sum`` at step 3; without the invariants, as bmc,
       ``a_fair_input`` at step 5
   * - ``alloc_progress``
     - ``tmw_arbiter``: the pointer stays in place when the pick loses (the
       rule before the change)
     - FAIL, ``a_top_budget`` at step 3
   * - ``alloc_progress``
     - ``tmw_vc_alloc``: the choice of an early head keeps following its VCs
       (the rule before the freeze)
     - not proved: the base case of 4 steps holds and the induction fails on
       ``a_choice_kept``; as bmc, ``a_choice_kept`` fails at step 4
   * - ``alloc_safety``
     - ``tmw_vc_alloc``: the choice frozen from the head's first cycle
     - FAIL, ``a_choice_usable`` at step 3
   * - ``cdc_fifo_order``
     - ``tmw_cdc_fifo``: the source clears its pointer only while it
       acknowledges, not in a round of its own
     - FAIL, ``a_no_phantom`` and ``a_in_order`` at step 51 (bmc)
   * - ``cdc_fifo_order``
     - ``tmw_cdc_fifo``: the source never sees the FIFO full
     - FAIL, ``a_in_order`` and ``a_within_depth`` at step 35 (bmc)
   * - ``cdc_fifo_visible``
     - ``tmw_cdc_fifo``: a single entry is never offered
     - FAIL, ``a_visible`` at step 37 (bmc)
   * - ``cdc_fifo_order``
     - ``tmw_cdc_fifo``: the pointer seen by the destination moves at the edge
       of the push, as in the direct shape
     - FAIL, ``a_no_cut_entry`` at step 68 (pdr)
   * - ``credit_link``
     - ``tmw_output_unit``: a credit that returns in the cycle of a grant of
       its VC is dropped
     - FAIL, ``a_conserved`` at step 6
   * - ``credit_link``
     - ``tmw_output_unit``: the counters keep counting while the port is dead
     - FAIL, ``a_dead_full`` at step 3
   * - ``credit_local``
     - ``tmw_output_unit``: the counters are held at zero while the port is
       dead
     - FAIL, ``a_dead_full`` at step 3
   * - ``credit_local``
     - ``tmw_output_unit``: a dead port still sends its flits
     - FAIL, ``a_dead_silent`` at step 4
   * - ``sync_fifo_depth3``
     - ``tmw_sync_fifo``: the read pointer stays when a push and a pop come
       together
     - FAIL, ``a_head`` at step 8
   * - ``sync_fifo_depth4``
     - ``tmw_sync_fifo``: a clear leaves the read pointer
     - FAIL, ``a_head`` at step 7
   * - ``id_queue_shared``
     - ``tmw_id_queue``: popping the last entry of an ID while the same ID
       pushes frees the lane
     - FAIL, ``a_lanes`` and ``a_empty`` at step 5
   * - ``id_queue_direct``
     - ``tmw_id_queue``: a pop moves the lane head to its tail
     - FAIL, ``a_empty``, ``a_head_valid`` and ``a_lanes`` at step 8
   * - ``id_queue_direct_staged``
     - ``tmw_id_queue``: the staged lane is decoded from the staged ID of the
       push before
     - FAIL, ``a_head_valid`` and ``a_lanes`` at step 4
   * - ``reorder_order``
     - ``tmw_reorder_release``: a pop moves the read list head to its tail
     - FAIL, ``a_rd_release`` at step 8
   * - ``reorder_order``
     - ``tmw_reorder_release``: a stream that continues takes the link of its
       next slot without the append that links it at the same edge
     - FAIL, ``a_beat`` and ``a_rd_release`` at step 7
   * - ``reorder_order``
     - ``tmw_reorder_release``: popping the only write slot of an ID drops
       an append of that ID in the same cycle
     - FAIL, ``a_wr_release`` at step 5
   * - ``tgt_window``
     - ``tmw_tgt_filter``: a window copy is classed as next
     - FAIL, ``a_exec_next`` at step 4
   * - ``tgt_window``
     - ``tmw_tgt_filter``: an execution leaves expected at its own sequence
       number
     - FAIL, ``a_exec_next`` and ``a_exec_once`` at step 4
   * - ``tgt_window``
     - ``tmw_tgt_filter``: no copy is classed as in the window
     - FAIL, ``a_work_kind`` at step 5
   * - ``tgt_window``
     - ``tmw_tgt_filter``: a park names the entry offered to F instead of
       the entry of the execution
     - FAIL, ``a_resend_parked`` at step 5
   * - ``tgt_window``
     - ``tmw_tgt_filter``: a cached write answer always says OKAY
     - FAIL, ``a_resend_cached`` at step 7
   * - ``tgt_window``
     - ``tmw_tgt_filter``: a done read is refused as at a non-idempotent
       target
     - FAIL, ``a_resend_reexec`` at step 7
   * - ``tgt_window``
     - ``tmw_tgt_filter``: a copy of attempt 0 is handled as a resend
     - FAIL, ``a_copy_silent`` at step 5
   * - ``tgt_window``
     - ``tmw_tgt_filter``: the clear of a base starts one entry early and
       erases the last execution
     - FAIL, ``a_resend_parked`` at step 6
   * - ``tgt_window_refuse``
     - ``tmw_tgt_filter``: a done read is executed again at the
       non-idempotent tile
     - FAIL, ``a_resend_refused`` at step 7

The simulation tests of the new harnesses failed on the same kind of fault:
``tb_fv_sync_fifo`` on ``a_head``, ``tb_fv_id_queue`` on ``a_lanes`` and
``tb_fv_reorder`` on ``a_rd_release``. ``fv_tgt_window_s1`` failed on each
of the target window faults above with the assertions named there, and
on ``a_resend_refused`` when tile 5 re-executes a done read.

Not covered
-----------

* The window of the target NI filter is proved bounded only, at sequence
  numbers 0 to 7 of two sources, with no slave reset, and without bad,
  expired or unreachable copies and syncs.
* The reorder release is proved bounded only. The asynchronous FIFO is
  proved at depth 2 only, and its synchronizers are plain flops here as in
  simulation, never metastable, so the one-cycle settle rule of its reset
  handshake is not proved.
* The reorder proof covers the release lists, the R beat stream and the B
  queue, not the staging and commit of response packets in ``tmw_reorder``.
* Double errors on a credit word are not part of the credit proof, and its
  revival rule is taken from the fault manager's note, not proved on the
  fault manager.
* The allocator proofs take the input unit contract as given. The input unit
  itself, the route unit, the crossbar and the router as a whole are not
  proved.
* The concurrent SVA of the RTL itself is not proved. It is checked in
  simulation only.
