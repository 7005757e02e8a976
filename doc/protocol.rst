End-to-end protocol
===================

Every request piece travels from the initiator NI to the target NI as one or
two copies of a packet. At the target a copy either executes once, is
recognised as a duplicate, or is answered with a NACK. The initiator NI holds
one slot per piece and ends it with exactly one result: the first good
response, or SLVERR after its second failed attempt. The target NI keeps, per
source, the next sequence number it expects and a window of the 32 sequence
numbers below it, so that a resend or a second copy is answered without
executing a write twice. Packet lifetime, the span rule, the confirmed
sequence number and the window together make sure that no copy that is still
alive can be mistaken for another sequence number.

This note fixes the rules that the initiator NI (``tmw_ini_ni``), the reorder
unit (``tmw_reorder``) and the target NI (``tmw_tgt_ni``) implement, and the
target NI filter pipeline. The rules were model-checked with rumur before the
RTL was written (section "Model checking"), and every rule that the models
changed is marked there.

Terms
-----

- A *copy* is one packet on one routing algorithm (XY for Extended-XY, YX for
  Extended-YX). A critical piece has two copies per send, one on each
  algorithm.
- A *send* puts one or two copies into the fabric. The first send, an early
  re-send, a resend and a repeat are sends.
- A *failure* is a timeout, or a NACK (lost or unreachable) when no other copy
  of the slot is outstanding or waiting to be re-sent. A slot has two
  attempts.
- The *age* of a packet is ``(now - send_tick) mod 2**TickW``, where ``now``
  is the fabric tick counter that every NI keeps. A packet has *expired* when
  its age is at least the lifetime.
- A request copy is *late* when its age is at least the lifetime less the
  answer allowance and it has not expired.
- A sequence number is *open* from its first send until its slot has a final
  result (a response accepted, or SLVERR after the second failure), and again
  while it is being repeated.
- A sequence number is *live* from its first send until its slot is released
  to the master.
- The *confirmed* sequence number of a destination is a value that the
  target's expected number is known to have reached.

Header fields
-------------

The protocol uses these fields of ``head_t`` in ``tmw_pkg``. All are covered
by the CRC except the copy's own algorithm, which rides in the control word
with the other routing fields.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - field
     - width
     - use
   * - ``src``, ``dst``
     - 4, 4
     - source and destination tile. A response or NACK swaps them.
   * - ``instance_id``
     - 2
     - fabric instance. A foreign instance is dropped and logged.
   * - ``opcode``
     - 3
     - read, write, read response, write response, NACK, sync, sync
       acknowledge
   * - ``status``
     - 2
     - AXI response of a response, reason of a NACK (``NackLost``,
       ``NackUnreachable``, ``NackEarly``)
   * - ``tag``
     - 5
     - initiator slot, echoed in the response or NACK
   * - ``seq``
     - ``SeqW``
     - per source and destination sequence number, echoed. A sync carries its
       base here.
   * - ``base_offset``
     - 5
     - ``seq`` minus the oldest open sequence number to ``dst`` at the time of
       the send. Requests only.
   * - ``attempt``
     - 1
     - request: 0 on the first send and on early re-sends, 1 on a resend or a
       repeat. Read response: 1 when the data comes from a second execution
       of the read (re-executed flag). Zero in every other packet.
   * - ``critical``
     - 1
     - two copies, and the response on both algorithms
   * - ``send_tick``
     - ``TickW``
     - request and sync: tick of this send. Response, NACK and sync
       acknowledge: the ``send_tick`` of the packet answered (echo), never the
       tick at which the answer is injected.
   * - copy algorithm
     - 1
     - NACK: the algorithm of the request copy answered, so that the
       initiator knows which copy of a critical piece failed. Needs one spare
       header bit.

The default widths are ``SeqW = 13``, ``TickW = 16`` and a window of 32.

Widths and lifetime
-------------------

The lifetime is one figure for the whole fabric. It is the ``LIFETIME``
field of the register block (reset ``ni_timeout`` of ``Cfg.limits``, at most
``2**TimeoutW - 1`` cycles), which reaches every NI as ``ctrl_i.timeout``.
It is also the per-slot timeout of every initiator NI. A target drops a
request or sync that has expired when it reaches the filter, and an
initiator drops an expired response, NACK or sync acknowledge.

A target judges the copies of every source, so the figure must be the same
at every NI. With a lifetime per tile, a target programmed longer than a
source would execute that source's copies after the source had timed out
and resent them, and a write's resend could then execute after its slot
had already ended with SLVERR. The register block therefore holds one
``LIFETIME`` field and no per-tile timeout. A new value reaches every NI in
the same cycle and is taken into a register there, so all NIs switch within
one cycle of each other. Software changes it while no transaction is open,
because a copy in flight is judged by the value in force when it arrives.

The sequence width must satisfy

``2**(SeqW-1) >= 32 + I``

where ``I`` is the number of sequence numbers one source can draw to one
destination during one lifetime (at most one per cycle, so ``I`` is at most
the lifetime). With ``TimeoutW = 11`` and ``SeqW = 13`` this holds with room
to spare (4096 against 2079). An elaboration assertion in the initiator NI
checks it. The rule covers syncs as well as request copies. A model run
with one sequence bit less than the rule asks for finds a live sync whose
base looks ahead of expected after the window has moved past it.

Ages are taken modulo ``2**TickW``, so an age check is exact only while the
real age of the copy is below ``2**TickW``. A copy that is first checked
later can look young again and execute long after its slot gave up on it.
We therefore require that every copy enters the NI at its destination
within ``2**TickW - 2**(TimeoutW+1)`` cycles of its send (61,440 cycles with
the default widths). The wait is bounded in two places.

- Inside the target NI. Stage F checks the copy at the head of each request
  VC in every cycle it waits there, also while it waits for the slave, for
  an outstanding entry or for W, and drops it once expired. A held copy
  therefore leaves by the time it expires. Every copy behind it in the same
  buffer was sent before it arrived, so each copy reaches the head of F
  within one lifetime and a few cycles of entering the NI, and is checked
  there in every cycle until it leaves. With the rule above its real age is
  then below ``2**TickW - 2**TimeoutW`` at every check. The unit test
  ``tgt_age_wrap`` holds a read at the head of F for want of AR room while
  the slave takes no AR for a whole tick period and a hundred cycles more,
  and checks that the read leaves once expired and is never issued.
- Upstream, in the routers. A router holds a copy while its output VC has no
  credit or loses allocation, and a target whose slave stalls holds its
  input, so copies can wait behind it, including copies for other
  destinations that share a VC with them. Each router input VC slot
  therefore keeps a two-bit saturating count of the age pulses seen since
  its flit was written, with one pulse every ``2**TimeoutW`` cycles from a
  counter reset with the fabric. A head flit (head or head-tail) that leaves
  its slot with a count of two or more is sent on with its poison bit set.

  - A poisoned head has seen two pulses after its write, so it stayed at
    least ``2**TimeoutW + 2`` cycles in the slot. The lifetime is at most
    ``2**TimeoutW - 1``, so the copy had expired and no live copy is lost.
  - A clean head saw at most one pulse, so it stayed at most
    ``2 * 2**TimeoutW`` cycles in the slot, and one hop adds three cycles of
    pipeline and link. The longest route, eight hops with a detour, crosses
    nine routers, which bounds the time of a clean copy in the routers to
    36,891 cycles. That leaves 24,549 cycles of the 61,440 for the wait at
    the source before its router takes the copy and for the wait at the
    destination before its first age check.
  - A poisoned head makes the whole copy bad at either NI, and its header is
    not used. The target drops it without applying its base and without an
    answer, because its status is bad and not poisoned. The initiator drops
    and counts a response, NACK or sync acknowledge with any poisoned flit.
    This matters because the tick of such a copy may have wrapped, so its
    sequence number and base cannot be trusted. The NACK lost that the
    target sends for a clean head with a poisoned data flit never follows
    from this rule, because the rule poisons heads only.

  Only heads are counted. The age check reads the header, and the body
  flits of a copy share its fate at both NIs. The unit test ``router_age``
  holds heads in an input VC for less than one age period and for more than
  two, and checks that the first leave clean and the second poisoned.

The same rule protects the age check of response copies at the initiator.

Answer allowance
~~~~~~~~~~~~~~~~

A copy that executes must leave time for its response to reach the
initiator before the slot times out. Otherwise the response is dropped
there as expired, the slot resends, and the resend finds a recorded
sequence number: a write is answered from the cache, but a read at a
non-idempotent target is refused with SLVERR although no path is faulty. A
congested target produces exactly this when copies reach its filter near the
end of their lifetime.

The target therefore keeps back an answer allowance ``A`` from the lifetime
``L`` (field ``ALLOWANCE`` of the register block, reset
``answer_allowance`` of ``Cfg.limits``). The rule is:

- A copy whose sequence number is not yet recorded at the target, and
  whose age is at least ``L - A``, is dropped unexecuted and counted as a
  late drop (``late_drop``, no interrupt and no first-error record).
- It leaves nothing recorded: ``expected`` does not move, its base is not
  applied and no window entry is written, exactly as for an expired copy.
  The slot then times out at the initiator and its resend executes as a
  first copy, if it arrives younger than ``L - A``.
- The allowance is always below the lifetime (``0 <= A < L``). The
  register block refuses a write that would break this, so ``L - A`` is at
  least one tick. With ``A = 0`` the rule is the lifetime drop alone.

The age is checked in every cycle that a copy waits at the head of the
filter, as the lifetime is. A copy that waits there for the slave therefore
becomes late while it waits and is dropped then, rather than executing
without time to answer.

The rule applies where a copy would execute or record its sequence number,
and nowhere else. The table gives its effect on every class of copy.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - copy, when late
     - action
   * - next, good (first copy, early re-send or resend)
     - dropped as late. Nothing is recorded, so a later copy in time
       executes as a first copy.
   * - next, good, slave in reset
     - dropped as late. Its SLVERR is not recorded, so a resend after the
       reset can still execute.
   * - next, poisoned
     - NACK lost, as in time. Nothing executes, and the NACK ends the
       attempt no later than the timeout would.
   * - early
     - NACK early, as in time. Nothing executes, and the early re-send
       carries a new ``send_tick``.
   * - window, attempt 0 (second copy of a critical piece)
     - dropped as a duplicate, as in time, because its sequence number is
       recorded. When the first copy was late and dropped, the second copy
       is next and takes the first row.
   * - window, attempt 1, entry pending (parked resend)
     - parked, as in time. The sequence number is recorded, and the
       slave's answer goes out on both algorithms.
   * - window, attempt 1, entry done
     - answered from the cache, executed again or refused with SLVERR, as in
       time. The allowance never turns a recorded sequence number into a
       drop.
   * - window, entry not recorded; stale
     - dropped as in time (``late_drop`` for a read, ``stale_drop`` for a
       write or a stale copy as before)
   * - sync, or ejected as unreachable
     - acknowledged, or NACK unreachable, as in time. Neither executes.

A late resend is dropped like a late first copy. Its slot then fails a
second time and ends with SLVERR, which tells the master the truth: the
transaction has not executed.

The reset value of ``A`` is 256 ticks, a quarter of the default lifetime.
It must cover the time from the last age check in the filter to the
initiator's acceptance of the response, for the slowest slave that the
testbenches configure. The budget below is an estimate from the pipeline
depths and the slave settings, in fabric cycles (2.604 ns), and was not
measured:

.. list-table::
   :header-rows: 1
   :widths: 64 36

   * - part of the answer
     - cycles
   * - issue behind three reads in the AR queue, or one write job
     - 16
   * - target crossing, both ways (synchronizers of both clocks)
     - 10
   * - slowest tested slave (hot-target stress): up to 60 endpoint cycles
       of latency, AR ready 35 % and R valid 50 % of the cycles, eight
       64-bit beats of a 64-byte piece, at 533 MHz
     - 80
   * - read assembly, response queue and injection of five flits
     - 10
   * - way back over the longest route (eight hops with a detour)
     - 40
   * - subtotal
     - 156
   * - margin for load on the response VCs of the way back
     - 100

A slave slower than this needs a larger allowance. A larger allowance
leaves less of the lifetime for the request's own trip and wait, so the
lifetime may have to rise with it.

Copies held by congestion
^^^^^^^^^^^^^^^^^^^^^^^^^

The allowance budgets the answer, not the request's trip, and nothing
bounds that trip below the lifetime. A target that cannot keep up with its
load holds its input, the requests queued for it fill request VCs of the
routers around it, and a copy to another target that shares one of those
VCs waits behind them. Such a copy can reach an idle target late or
expired. It is dropped unexecuted, and its slot times out and resends on
the other algorithm. This is the timeout and resend that the requirements
ask for: an attempt lost to the load is resent once, and the slot ends in
SLVERR only when the resend fails as well.

``top_stress_ep_reset_critical`` shows this. Six masters send critical
traffic to tile 6, which cannot keep up with it. We traced the two reads
of tile 10 and the read of tile 11 to tile 0 that ended in SLVERR, with
probes in a copy of the testbench on the RTL of commit 5c4ddda
(``make test TESTS=top_stress_ep_reset_critical``):

- They left their sources on Extended-XY at cycles 362 to 385, before link
  (1,0)-(2,0) died (cycle 493) and before the endpoint reset of tile 6
  (cycle 528).
- They waited 726 to 800 cycles at routers (2,2) and (1,2) for their west
  outputs. The west VC of router (1,2) was blocked by the south VC of
  router (0,2), which in turn was blocked at router (0,1) by requests
  turning east toward tile 6.
- The target NI of tile 0 was idle at every 25-cycle sample but the one in
  which a read arrived, so the reads waited in the mesh and not at the
  target. Two of them reached it at ages 818 and 856 and were dropped as
  late. The third came at age 1,015, behind the dropped read of its own
  source, and was answered with NACK (early).
- The slots timed out, their resends on Extended-YX were refused as
  unreachable at the dead link, and the slots ended in SLVERR. A write from tile 11 to tile 1 ended
  in SLVERR with one of its five pieces never executed, which fits the same
  case but was not traced.

The same seed fails in the same way without the endpoint reset. In a run
that programs the allowance to zero at its start (which shifts the traffic
by a few cycles) the reads of tile 10 arrive at ages 1,045 and 1,062, past
the lifetime, and end in SLVERR as well. With the link alive the test
passes. Neither the allowance nor the endpoint reset caused these
errors. A smaller allowance only moves the age at which a held copy is
lost, and it brings back the case that the allowance removes, a read at a
non-idempotent target executed with no time left to answer. We therefore
keep the rule and its reset value of 256.

The master sees exactly one SLVERR, nothing executed and no data is
wrong, and the error needs a fault: the first attempt was lost to the
load at a slave and the resend to a dead link. The scoreboard judges this
case from what the testbench knows.

- No copy is sent before its request is taken, so an attempt can be held
  past the allowance only in a transaction that has been open for ``L - A``
  cycles. A test that overloads a target gives the scoreboard that limit
  (``hold_after``), computed from the lifetime and allowance in force.
- From that point the reference model lets one attempt of each piece fail
  before it executes without a fault, and judges the other attempt by the
  fault maps as before. A held transaction therefore gains SLVERR only
  where a map the transaction lived under takes its other path.
- ``top_stress_ep_reset_alive`` runs the same traffic with the link alive.
  It fails if no transaction passes the limit or if the rule adds SLVERR
  to any of them. Both tests also check four verdicts of the rule for a
  read from tile 10 to tile 0, which must allow SLVERR only when held with
  the link dead.

A resend can be held in the same way. When both attempts of a slot are
held past the allowance, the slot ends in SLVERR with nothing executed. We
consider this correct. The requirements resend once and then answer
SLVERR, the answer is the truth, and the cause is a load beyond the rate
of a slave. Before the allowance such a write or idempotent read executed
late and its resend was answered from the window. Applying the allowance
only to reads at a non-idempotent target would restore that, but the
architecture's target NI table drops every late copy that is not yet
recorded, so we leave it. The scoreboard does not allow two held attempts.
``top_stress_hot_target`` allows SLVERR after two timeouts in its own
check.

Sequence comparison
-------------------

All sequence arithmetic is modulo ``2**SeqW``. For a copy with sequence
number ``s`` at a source whose expected number is ``e`` the target computes
the signed difference ``d = s - e`` in ``SeqW`` bits.

.. list-table::
   :header-rows: 1

   * - ``d``
     - class
   * - 0
     - next
   * - 1 to ``2**(SeqW-1) - 1``
     - early
   * - -32 to -1
     - window
   * - ``-2**(SeqW-1)`` to -33
     - stale

Initiator NI
------------

Slot states
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - state
     - meaning
   * - free
     - no piece
   * - held
     - the piece is complete and waits at the injection point (span rule,
       confirmation cap, path switch, QoS gates). It has no sequence number.
   * - waiting
     - at least one copy is outstanding, a copy waits to be re-sent after an
       early NACK, or a resend or repeat waits to leave
   * - done
     - a final result is held (response data in the reorder SRAM, or SLVERR)
       and the slot waits to be released in AXI ID order

Each slot keeps per algorithm a copy state (idle, outstanding, early), the
tick of its latest send (the timer), its acceptance floor (the tick of its
first send, moved by a repeat), the number of failures (0 or 1), the header
attempt bit of its sends and the algorithm of its current attempt.

Sequence numbers, span and base
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- Sequence numbers are drawn per destination at the one injection point when
  a piece leaves the held state, so first sends to one destination leave in
  sequence order.
- Span rule: a new piece to destination D stays held while the new sequence
  number would be 32 or more ahead of the oldest live sequence number to D.
  A read whose data has returned stays live until it is released, because it
  may still be repeated and its repeat must find its window entry.
- ``base_offset`` is the distance to the oldest open sequence number to D.
  Finished and given-up sequence numbers are not open, so the target moves
  its expected number past them and they never block later ones.
- The per-destination oldest-live and oldest-open pointers may lag behind
  (for example advance one entry per cycle over a 32-bit mask per
  destination). A lag only holds new pieces longer or makes the base
  smaller, and both are safe.

Confirmed sequence number and sync
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The target learns that the source gave up on a sequence number only from the
base of a later packet. If no packet reaches the target while the source
gives up on more than ``2**(SeqW-1)`` sequence numbers, the target's expected
number falls half the sequence space behind and later copies are misread as
stale or as duplicates (found by the models). The source therefore bounds
how far it draws ahead of what the target has confirmed.

- Per destination the source keeps ``confirmed``, reset to 0. A response for
  ``s`` moves it up to ``s + 1``, a NACK lost for ``s`` up to ``s``, and a
  sync acknowledge for base ``b`` up to ``b``. Only packets that pass the CRC
  and lifetime checks count, and ``confirmed`` never moves down (compared
  relative to the next sequence number).
- A new piece to D stays held while ``next - confirmed >= CAP``, with
  ``CAP = 2**(SeqW-1) - 1``. In normal traffic this never binds.
- While a piece to D is held by the cap, the source sends a sync: opcode
  sync, ``seq`` = the oldest open sequence number to D (the next one when
  none is open), a fresh ``send_tick``, one copy on the destination's current
  algorithm. It needs no slot. At most one sync goes to D per lifetime,
  whether or not it was acknowledged (case ``confirm_cap_sync``).
- The target applies a sync's base exactly like the base of a request (move
  expected up, invalidate the skipped window entries), executes nothing and
  answers with a sync acknowledge that echoes ``seq`` and ``send_tick``.
- A piece held by the cap for longer than two timeouts ends with SLVERR and
  an error record, without a sequence number, so that a master never waits
  for an unreachable target. The limit runs for the candidate at the head of
  the read or the write queue, and a piece behind it starts its own limit
  when it becomes the candidate.

Path choice
~~~~~~~~~~~

- A non-critical piece takes the destination's current algorithm. The
  preferred algorithm is XY. YX is preferred when the source's own domain
  registers rule XY out or the destination's XY health bit is set. The
  health bit of an algorithm is set by an unreachable NACK on it or by a
  timeout of a non-critical copy on it, and is cleared by a restore.
- When the preferred algorithm differs from the current one, new pieces to D
  are held until no non-critical copy to D is outstanding or early on the
  current algorithm, and then the current algorithm changes.
- When the domain registers rule out both algorithms, a new piece is answered
  at once with SLVERR and an error record, without a sequence number.
- A critical piece (AxUSER bit 0, or force-critical) sends one copy on each
  algorithm that the domain registers allow.

Sending and failures
~~~~~~~~~~~~~~~~~~~~

- Every send stamps ``send_tick`` with the current tick, restarts the slot
  timer from it and sets the copies it puts out to outstanding.
- The slot times out when the age of its latest send reaches the timeout
  while a copy is outstanding. A timeout is a failure.
- A NACK (lost or unreachable) sets its copy idle. It is a failure when no
  copy of the slot is then outstanding or early. An unreachable NACK sets the
  health bit of that algorithm.
- A NACK with reason early sets its copy early. It is never a failure.
- After the first failure the slot sends a resend with ``attempt = 1``: a
  non-critical piece on the other algorithm, or on the same one when the
  source's domain registers rule the other out, and a critical piece on
  both. An early copy is forgotten, because the resend replaces it. Resends
  are not held by the span rule, the cap or the QoS gates, and resends and
  repeats to one destination leave in sequence order.
- After the second failure the slot is done with SLVERR.
- An early copy is sent again with its attempt bit unchanged (a new
  ``send_tick`` and the current ``base_offset``) once its sequence number is
  the oldest open one to its destination. A critical piece sends each early
  copy on its own algorithm. A non-critical piece sends it on the
  destination's preferred algorithm, like a repeat, because the path of the
  early copy may have broken while it waited. A refusal there would be a
  failure of the slot, and a slot that had failed once before would end with
  SLVERR although the other path is healthy. The early copy that the re-send
  replaces is forgotten. It has not executed, so the re-send is its only
  copy at the target.
- The destination's current algorithm binds first sends and syncs only. A
  resend takes the other algorithm of its slot's last send, and a repeat and
  a non-critical early re-send the preferred one (section "Resent reads and
  younger same-ID reads"), whatever the current algorithm is.

Accepting a response or NACK
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A response copy is accepted when all of these hold, and dropped and counted
otherwise:

- the CRC checks and the instance ID is ours,
- ``tag``, ``seq`` and ``src`` match a waiting slot,
- it has not expired,
- its ``send_tick`` is not older than the slot's acceptance floor.

The first accepted copy moves the slot to done, and the reorder unit writes
its data into the response SRAM only then, so two copies never mix. A NACK
is taken under the same rules and only when the copy it names is
outstanding. A NACK for a copy that is not outstanding is dropped and counted
(the models never produce one).

Resent reads and younger same-ID reads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A resent read can execute a second time at an idempotent target after
younger reads with the same AXI ID to the same target have executed. Its data
is then newer than theirs, and releasing them in ID order would let same-ID
read order go backwards. Therefore:

- When a read response with the re-executed flag is accepted, every younger
  read to the same destination with the same AXI ID that is waiting, or done
  with data, drops its data and outstanding copies, moves its acceptance
  floor past every earlier send (to the next cycle's tick) and is repeated.
  A younger read that is still waiting is included, because its data may
  come from an execution before the re-execution.
- A repeat carries ``attempt = 1`` and leaves in sequence order. It is not a
  failure and does not count as the slot's resend. A re-executed repeat can
  trigger repeats of reads younger than itself.
- A non-critical repeat goes on the destination's preferred algorithm
  (section "Path choice"), a critical one on every algorithm that the
  domain registers allow. The repeat does not wait for the destination's
  algorithm to change and does not hold the change back, so it also takes
  the preferred algorithm while a copy of another piece, or the copy it
  replaces, still holds the current one in place. A non-critical repeat
  therefore never takes an algorithm whose health bit is set while the other
  one is allowed and its health bit is clear. Its refusal there would be a
  failure of the slot, and a slot that had failed once before would end with
  SLVERR although a path exists.
- The copies that a repeat leaves behind may still execute at the target.
  This is harmless for a read at an idempotent target.
- A copy also outlasts its slot when the slot ends with SLVERR while the
  copy is still in the mesh, for example when the local router dies. Such a
  copy runs at most once at its target, or the window drops it there.
- A repeat on the preferred algorithm can overtake copies that are still on
  the current one. When such an older copy has not executed yet, the repeat
  arrives early and gets an early NACK, which is no failure. When it is the
  copy that the repeat replaces, the target drops it as a copy left behind,
  or executes it again and the initiator refuses its answer at the
  acceptance floor. Either way the master gets the re-executed data once.

Target NI
---------

Window table
~~~~~~~~~~~~

Per source the target NI holds ``expected`` (``SeqW`` bits, reset to 0, in
flops) and a window RAM of 32 entries indexed by ``seq mod 32``
(``tmw_ram_1r1w``, 512 entries for 16 sources). A per-source 32-bit written
mask in flops, reset to 0, marks the entries that hold an execution of the
current window. An entry belongs to a looked-up sequence number when its
written bit is set and its ``seq`` field is equal, and this is true exactly
when that sequence number has executed since it entered the window.

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - entry field
     - width
     - meaning
   * - ``seq``
     - ``SeqW``
     - full sequence number of the execution recorded
   * - ``state``
     - 1
     - pending (issued to the slave, no response yet) or done
   * - ``write``
     - 1
     - opcode of the execution
   * - ``info``
     - 5
     - pending: the outstanding-table index. Done, write: the cached AXI
       response (2 bits).

The outstanding table (flops, one entry per transaction issued to the slave)
holds the response context: source, tag, sequence number, AXI ID, the
algorithm of the executed copy, critical bit, echo tick, the re-executed
flag, and the parked fields (parked bit, and the tick of the parked resend).

Arriving request copy
~~~~~~~~~~~~~~~~~~~~~

An expired copy is dropped first and applies nothing, and so does a late
copy that would be next (section "Answer allowance"). Otherwise the target
applies the base: if ``seq - base_offset`` is early with respect to
``expected``, ``expected`` moves up to it and the written bits of the
skipped entries are cleared. Then:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - request copy
     - action
   * - CRC bad, foreign instance ID, or expired
     - dropped, counted, logged
   * - next, good, late
     - dropped and counted as late, nothing recorded
   * - next, good
     - executed, ``expected`` advances, entry written pending
   * - next, poisoned (head good, a data flit poisoned)
     - NACK lost, not executed
   * - early (poisoned or not)
     - NACK early, not executed
   * - window, entry not executed, write
     - dropped, counted, error record (no live write copy can reach it)
   * - window, entry not executed, read
     - dropped and counted (a copy left behind by a repeat)
   * - window, attempt 0
     - dropped and counted, no NACK (second copy of a critical piece, or a
       read copy that its repeat overtook)
   * - window, attempt 1, entry pending
     - parked in the outstanding entry: the slave's response will echo the
       resend's tick and go on both algorithms
   * - window, attempt 1, write, done
     - answered from the cache, echoing the resend's tick, not executed
   * - window, attempt 1, read, done, idempotent target
     - executed again, entry written pending, response flagged re-executed
   * - window, attempt 1, read, done, non-idempotent target
     - SLVERR response echoing the resend's tick, and an error record
   * - stale
     - dropped and counted

A poisoned copy whose sequence number has executed is handled as if it were
clean, because its data is not needed: it gets no NACK.

NACK reasons
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - reason
     - sent by
     - initiator action
   * - lost
     - the destination's target NI, for a poisoned copy of the next sequence
       number
     - copy idle, failure if no other copy is outstanding or early
   * - unreachable
     - the target NI of the router that ejected the copy
     - as lost, and sets the algorithm's health bit
   * - early
     - the destination's target NI, for an early copy
     - copy early, re-sent once it is the oldest open sequence number; no
       failure

Response path
~~~~~~~~~~~~~

- A non-critical response, a NACK and a sync acknowledge take the algorithm
  opposite to that of the request copy they answer, so that they return over
  the links the request used (through the request's corner). When the target
  router's own domain registers rule that algorithm out, they take the
  request's algorithm.
- The response of the execution of a critical piece, and the response to a
  parked resend, go on both algorithms.
- An answer to one arriving copy (a cache answer, the SLVERR of a
  non-idempotent read, a NACK) goes on one algorithm by the first rule, also
  for a critical piece, because each copy of a critical resend gets its own
  answer.
- The initiator takes the first good copy. Every later copy is dropped and
  counted.

Filter pipeline
~~~~~~~~~~~~~~~

The filter handles one operation per cycle: an arriving request copy or
sync from the head of the request queue, or a slave completion (B, or the
last beat of an assembled read piece) from the head of the completion
queue. The completion queue has one entry per outstanding entry, so the
slave never waits for it. The filter has two stages.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - stage
     - work
   * - F
     - select a completion if one is waiting and the response queue has
       room for it behind W, else the request at the head of its queue. For
       a request: lifetime, allowance and CRC verdict, read
       ``expected`` (flops), apply the base, classify. Next and good: issue
       to the endpoint request queue and write ``expected``. A moved base
       clears the written bits of the skipped entries. Reserve an
       outstanding entry for every copy that may execute. Start the window
       RAM read at ``{src, seq mod 32}`` (a completion reads the entry of
       its own outstanding entry).
   * - W
     - take the entry from the RAM or from the bypass register, decide a
       window-class copy (drop, park, cache answer, re-execute, SLVERR),
       write the entry of an execution or a completion, write the
       outstanding table, and queue any response or NACK.

Hazards and their rules:

- The RAM returns the contents before a write in the same cycle. The W
  stage's write (source, index, data) is kept one cycle in a bypass
  register, and W takes the bypass data instead of the RAM data when source
  and index match. Only the previous cycle's write needs the bypass, because
  W is the only writer.
- ``expected`` is written only by F and read only by F, so back-to-back
  copies of one sequence number see the new value without a bypass. The
  written mask is read by W and needs no bypass either.
- When F clears a written bit and W sets the same bit in one cycle, the clear
  wins, because F's operation is the younger one.
- One issue to the endpoint request queue is made per cycle. A
  re-execution issued by W wins, and a next-class copy in F waits for that
  cycle.
- F reserves an outstanding entry for a next-class good copy and for a
  window-class read resend (attempt 1) at an idempotent target, because W
  may re-execute it. W returns the reservation when it decides otherwise.
  A request that finds no free entry, a full endpoint request queue or the
  issue port taken stays at the head of the request queue, and a waiting
  completion goes ahead of it. A request that waits repeats its checks,
  including the lifetime, in every cycle.
- W holds only while the queue it needs (the endpoint request queue for a
  re-execution, the response queue for an answer or a completion) is full.
  Both drain without the filter, so W never waits on the filter itself. A
  held W operation keeps the entry it took in its first cycle, which stays
  correct because nothing writes the RAM while W holds. F does not select
  while W holds.
- Without the reservation W would wait for an outstanding entry while the
  completions that free one could not enter F, and the filter would stop
  (found by the models).
- A completion writes its entry as done only when the entry is written,
  pending and holds the completion's own outstanding index. Otherwise the
  entry has been reused by a newer execution or skipped by a base, and only
  the response is sent (the initiator drops it). Matching on the sequence
  number instead is wrong: a job held at the slave for a whole sequence lap
  would then complete a newer execution's entry (found by the models).

Model checking
--------------

The rules above were checked with two rumur models in ``dv/model``.
``make -C dv/model`` (or ``make model``) builds every variant, compiles the
generated C with ``-O2 -mcx16`` and runs it under a time limit
(``TIME_LIMIT``, 300 s by default). A variant fails when the verifier reports
an error, when it does not finish within the limit, or when its log lacks the
verifier's verdict. The make target fails if any variant fails.

Message model
~~~~~~~~~~~~~

``e2e_messages.m`` holds one initiator NI and one target NI and the packets
between them. The fabric is a bag of packets: any packet can be delivered
next, lost, or (for a write request) poisoned, and a request copy can be
ejected with the unreachable verdict, which returns an unreachable NACK.
Request copies carry their algorithm. Responses and NACKs carry no route,
because their loss is already free in the model. The initiator implements
the slot rules, span rule, base, confirmation cap and sync, path choice and
switch, timeouts, resends, early re-sends and repeats, with a non-critical
early re-send and a repeat on the preferred algorithm. The target implements
the window table, the answer allowance, the outstanding jobs at the slave
(completed in order per opcode, after any number of ticks), parking and the
response cache.

Time is a tick counter. Every packet and every slot timer ages at a tick,
the lifetime equals the timeout and is the same for both NIs, and a packet
that expires is removed at that tick, which stands for the drop by whichever
NI receives it. A request copy that would be next and has an age of at
least ``LIFE - ALLOW`` is dropped at the target and applies nothing. At most
``DRAWS_PER_TICK`` new sequence numbers are drawn per tick.

Sequence numbers are real ``SeqW``-bit values in every comparison the NIs
make. Each packet, slot, entry and job also carries a ghost sequence number
one bit wider, used only by the checks, so that an alias shows up as a ghost
mismatch. Because the protocol compares sequence numbers only by difference
and indexes the window modulo its depth, every rule ends by shifting all
sequence numbers by a multiple of the window so that the next sequence
number lies in 0 or 1.

Checks (each an ``assert``, ``error`` or ``invariant`` of the model, plus one
``liveness`` property per slot):

- a copy executes only as the ghost sequence number that the target expects
  (no write twice, execution in sequence order),
- a base or sync moves expected forward by the real distance only,
- a window entry, parked job or completion belongs to the sequence number
  that uses it,
- an accepted response or NACK belongs to the slot's own sequence number, and
  a write response carries the slave's status of that write's only execution
  (never a response before the write completed),
- the same-ID read data released to the master never goes backwards,
- no two slots own one sequence number, and live sequence numbers stay in the
  span,
- expected never passes an open sequence number that has not executed, and
  the confirmed number never passes expected,
- a message that a state does not expect is an error: a live write copy at a
  window entry that never executed, a first-attempt duplicate of a
  non-critical write, a NACK for a copy that is not outstanding,
- liveness: from every reachable state each slot can still become free, so
  no state is a deadlock or a trap from which a slot never completes. This
  is the "exists a path" form, not a proof that every loss-free run
  completes.

Pipeline model
~~~~~~~~~~~~~~

``filter_pipeline.m`` runs the filter of section "Filter pipeline" cycle by
cycle: the request and completion queue heads, the F and W stages, the
``expected`` flops, the window RAM with read-before-write timing, the written
mask, the bypass register, the outstanding jobs with reservations, and
nondeterministic ready signals of the endpoint request queue and the response
queue. It has only the stalls and the bypass stated above. Next to it runs
an atomic reference of the window rules (an ideal window per source and
sequence number). At each retirement the pipeline's action must equal the
reference's, and whenever W is empty the tables and jobs must equal the
reference's. Arriving copies are arbitrary within a band from three below
to one above expected, with every field that their class uses, and every
copy of one sequence number carries one opcode. A copy waiting at the head
of the request queue may expire in any cycle. rumur's deadlock detection
(a state in which no rule changes the state) is on in every variant, and a
liveness property, that the pipeline can always drain, is proved where it
finishes within the time limit (see the table).

Variants and results
~~~~~~~~~~~~~~~~~~~~

Every message variant uses a window and span of 2, ``SeqW = 3`` (8
values) and a cap of 3. The variants named ``msg_allow`` use a lifetime of
two ticks, an answer allowance of one and one draw per tick, so a copy can
be late without having expired. ``msg_reads_paths`` uses a lifetime of one
tick and one draw per tick, and every other message variant a lifetime of
one tick, no allowance and two draws per tick. All of them meet the width
rule of section "Widths and lifetime". The pipeline variants use a window of
2 and 8 sequence values.

The figures of ``msg_writes``, ``msg_critical``, ``msg_reads``,
``msg_reads_nonidem``, ``msg_narrow`` and the pipeline variants are from one
run of ``make -C dv/model`` on the shared 8-core build machine while other
jobs were running (load average between about 50 and 8), with the verifier
on every core. Those message variants were not run again after the answer
allowance and the early re-send rule were added, because neither can act in
them: their allowance is zero, and without path faults the preferred
algorithm is always Extended-XY. The figures of ``msg_paths``, run again
because its early re-sends now take the preferred algorithm, and of the
newer variants (``msg_allow_writes`` to ``msg_reads_paths_nonidem``) are
from single runs with ``RUMUR_FLAGS="--threads 2"`` while other jobs were
running (load averages between about 22 and 34 were seen during them). The times are only a guide. The number of states does not depend
on the machine.

.. list-table::
   :header-rows: 1
   :widths: 18 50 12 8 12

   * - variant
     - scope
     - states
     - time
     - result
   * - ``msg_writes``
     - two slots, non-critical writes, poison, slave SLVERR, 3 packets in
       flight, slave depth 2, no path faults
     - 2,633,130
     - 186 s
     - pass
   * - ``msg_critical``
     - one slot, critical writes, poison, slave SLVERR, 3 packets, slave
       depth 2
     - 606,262
     - 33 s
     - pass
   * - ``msg_paths``
     - two slots, non-critical writes, health bits, one algorithm ruled out,
       path switches, 2 packets, slave depth 1, no poison or slave errors
     - 717,047
     - 282 s
     - pass
   * - ``msg_reads``
     - two slots, non-critical same-ID reads, idempotent target, one write by
       another master, 2 packets, slave depth 1
     - 839,542
     - 32 s
     - pass
   * - ``msg_reads_nonidem``
     - as ``msg_reads`` with a non-idempotent target and slave depth 2
     - 1,030,952
     - 45 s
     - pass
   * - ``msg_narrow``
     - as ``msg_writes`` with ``SeqW = 2`` and a cap of 1, one bit below the
       width rule; must report an alias
     - 6,777
     - 0 s
     - pass (alias found after 18 steps: a live sync moved expected by a
       wrapped distance)
   * - ``msg_allow_writes``
     - two slots, non-critical writes, poison, slave SLVERR, lifetime 2,
       allowance 1, 2 packets, slave depth 1, no path faults
     - 581,286
     - 42 s
     - pass
   * - ``msg_allow_reads_nonidem``
     - two slots, non-critical same-ID reads, non-idempotent target,
       lifetime 2, allowance 1, 2 packets, slave depth 1, no write by another
       master, no path faults
     - 185,742
     - 34 s
     - pass
   * - ``msg_allow_probe``
     - as ``msg_allow_writes``, with every late drop an error; must report
       one
     - 15
     - 0 s
     - pass (late drop found after 3 steps: a write sent, one tick, then
       delivered)
   * - ``msg_reads_paths``
     - two slots, non-critical same-ID reads, idempotent target, health
       bits, one algorithm ruled out, path switches, early re-sends and
       repeats on the preferred algorithm, one draw per tick, no write by
       another master, 2 packets, slave depth 1
     - 1,365,487
     - 201 s
     - pass
   * - ``msg_reads_paths_nonidem``
     - as ``msg_reads_paths`` with a non-idempotent target and two draws
       per tick
     - 724,947
     - 269 s
     - pass
   * - ``pipe_writes``
     - one source, two jobs, writes, deadlock check only
     - 383,830
     - 54 s
     - pass
   * - ``pipe_reads``
     - one source, two jobs, reads, idempotent target, drain property
     - 37,415
     - 8 s
     - pass
   * - ``pipe_reads_nonidem``
     - as ``pipe_reads`` with a non-idempotent target
     - 41,521
     - 8 s
     - pass
   * - ``pipe_sources``
     - two sources, one job, reads, idempotent target, drain property
     - 35,462
     - 6 s
     - pass

The pipeline model with one source, two jobs, reads and writes together
explored more than 5 million states and ran past the time limit, and so did
the drain property of ``pipe_writes``. Both were cut down to the variants
above.

What the models leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

- One source and one destination in the message model, and one AXI ID per
  opcode. Several sources meet only in the pipeline model.
- Reads meet path faults in ``msg_reads_paths`` and
  ``msg_reads_paths_nonidem`` only, which have no answer allowance (a
  lifetime of one tick), and the allowance variants have no path faults
  and no critical pieces. With the allowance, the variant of reads at a
  non-idempotent target with path faults explored more than 2.4 million
  states without finishing in the time limit, so it was cut to the two
  variants.
  Neither path variant has the write by another master, so the check that
  same-ID read data never goes backwards has nothing to compare in them.
  With that write, ``msg_reads_paths_nonidem`` ran past the limit after more
  than 2.45 million states, and ``msg_reads_paths`` after more than 2.04
  million with one draw per tick. The read-order check with repeats is left to ``msg_reads``,
  without path faults, and to the directed same-ID reread tests.
  ``msg_reads_paths`` also draws one sequence number per tick rather than
  two, which still lets a younger read be live beside a resend or
  repeat.
- A repeat happens only at an idempotent target, so the repeat rule on the
  preferred algorithm is explored by ``msg_reads_paths`` alone, and the
  early re-send on the preferred algorithm by both path variants.
- No single variant mixes reads with writes, critical with non-critical
  pieces, or path faults with poison and slave errors, and the critical
  variant has one slot. Each combination that was cut is covered by the
  directed tests, not by the models.
- Bursts split into several pieces, QoS gates, restore (health bits never
  clear), and both algorithms ruled out at once (at most one is).
- The response path rule and the routes of responses and NACKs.
- A held piece that ends with SLVERR at the cap, and an immediate SLVERR for
  a destination without a path. The model simply holds such pieces.
- Tick aliasing: ages saturate, which is the assumption of "Widths and
  lifetime".
- Resets of either domain.
- The pipeline model has a window of 2 and 8 sequence values. No variant has
  two sources together with two jobs, or writes with two sources, and the
  write variant checks freedom from deadlock but not the drain property. It
  has no syncs (a sync goes through F like a request that applies its base
  and is answered in W) and does not model the contents of responses.

Choices made for the models
~~~~~~~~~~~~~~~~~~~~~~~~~~~

- Sizes are the smallest at which requests collide: two slots, a window and
  span of 2, a lifetime of one tick with two draws per tick, so ``I = 2`` and
  the width rule gives ``SeqW = 3`` exactly (``2**2 = 2 + 2``). The cap is
  ``2**(SeqW-1) - 1 = 3``.
- The acceptance floor is a generation bit that toggles when the floor moves.
  This equals the tick comparison because two sends of one slot never share
  a cycle.
- A slave job that lost its window entry and whose response has expired keeps
  only its opcode (it can only occupy the slave), so that its old sequence
  number does not multiply states.
- The target stops taking request copies while its slave queue is full.
- Another master may write the read address once per run, which is enough to
  make one backward step visible.
- Pieces are held by the span and the cap, not answered, so a held piece
  never gives up in the model.
- In the pipeline model any job issued to the slave may complete in any
  cycle, which stands for a completion queue with one entry per job.
- Fields that an arriving copy's class does not use are fixed at one value,
  an expired copy keeps only its source, and a job whose entry was
  overwritten or skipped keeps only the index part of its sequence number.
  None of these fields can change an action.

Rules settled by the models
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each counterexample below was found with an earlier version of the rules,
the rule was changed, and the case became a directed test in
``dv/tests/cases/protocol``.

.. list-table::
   :header-rows: 1
   :widths: 14 40 26 20

   * - found by
     - counterexample
     - rule now
     - directed test
   * - message model, writes
     - Every copy to the target is lost while the source gives up on more
       than half the sequence space. The target's expected number is then
       so far behind that the next base looks old, and a live copy reaches a
       window entry that never executed.
     - confirmation cap and sync
     - ``confirm_cap_sync``
   * - message model, writes
     - A write stays at the slave while its slot gives up and the window
       moves on. Its completion, matched by sequence number, marks the entry
       of an execution one sequence lap later as done with the old status.
     - a completion writes only an entry that holds its own outstanding
       index, and a base invalidates the skipped entries
     - ``completion_after_lap``
   * - message model, reads
     - A repeat overtakes the original copy of a younger read and executes.
       The original then arrives as a first-attempt duplicate, which the
       earlier rule allowed only for critical pieces.
     - attempt 0 in the window is dropped without NACK for any read
     - ``repeat_overtakes_original``
   * - message model, reads
     - A read is repeated, its repeat fails, and the slot ends with SLVERR
       while its earlier resend is still alive. A later base skips it, and
       the late copy reaches a window entry that never executed, which the
       earlier rule logged as an error.
     - dropped and counted for a read, an error only for a write
     - ``repeat_then_give_up``
   * - pipeline model
     - A read resend reaches W while every outstanding entry is busy. W
       holds, F holds behind it, and the completions that would free an entry
       cannot enter F, so the filter stops.
     - F reserves an entry, completions go ahead of a waiting request, and W
       holds only on the two queues
     - ``filter_reexec_no_entry``
   * - message model, one bit below the width rule
     - A sync waits in the fabric while the cap lifts and new writes move the
       target's expected number past its base. Its base then looks ahead by a
       wrapped distance.
     - no change: the width rule applies to syncs, and the case checks it
     - ``late_sync``

Design review cases
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 26 64

   * - case
     - variants
     - rules and checks that cover it
   * - DR-2
     - ``msg_writes``, ``msg_reads``
     - The issue rule holds a piece by the span rule. The invariant on the
       span and the check of the write status show that a resend of an old
       sequence number is answered from its own cache entry, and liveness
       shows that it completes.
   * - DR-3
     - every ``msg`` variant, ``msg_narrow``
     - Copies expire at the lifetime and the target drops them. The ghost
       checks on execution, window entries and accepted responses show that
       no live copy aliases at the width rule, and ``msg_narrow`` shows an
       alias with one bit less.
   * - DR-4
     - ``msg_writes``, ``msg_critical``
     - A slave job can stay pending across any number of ticks, so resends
       reach pending entries and are parked. The check that a write response
       carries the status of the write's only execution fails for any answer
       before completion. A NACK on one copy of a critical piece is no
       failure, and a poisoned copy of an executed sequence number gets no
       NACK.
   * - DR-5
     - ``msg_paths``
     - Health bits, a domain-register fault on one algorithm, path switches
       only when nothing is outstanding on the old algorithm, early NACKs
       with re-send once oldest open, and the resend on the other algorithm
       unless ruled out. Liveness shows that every slot completes.
   * - DR-6
     - every ``msg`` variant
     - The sequence number is drawn at the send, so first sends leave in
       sequence order. Reordering in the fabric still delivers later
       sequence numbers first. Such a copy gets an early NACK, which the
       initiator handles without a failure, and liveness holds.
   * - DR-19
     - ``msg_allow_writes``, ``msg_allow_reads_nonidem``,
       ``msg_allow_probe``
     - Both NIs use one lifetime, and a copy that would be next with an age
       of at least ``LIFE - ALLOW`` is dropped and applies nothing. The probe
       shows that such a drop is reached, and the ghost checks and liveness
       hold with it. That a per-tile value can no longer break the rule is
       a property of the register block, tested by ``regs_lifetime`` and
       ``top_regs_lifetime``, not of the model.

The team rule for a resent read that executes again after younger same-ID
reads is covered by ``msg_reads`` (the check on released read data). The
response path rule, the heartbeat, the local-port report and the fabric
reset are not part of these models.

Open items
----------

- ``top_protocol_repeat_then_give_up`` (tag ``repeat-waits-for-resend``)
  fails. The initiator NI holds a repeat until the copy it replaces is
  answered, refused or timed out, and a slot times out no earlier than
  its copy expires, so R1's repeat cannot leave while its held resend is
  still alive. Released within its lifetime, the resend runs as the next
  sequence number, and held longer it expires. The counterexample's state,
  a live read copy at a window entry that a base skipped after its slot
  gave up through a failed repeat, is therefore not reached in the whole
  fabric. The target rule for that copy is reached there by
  ``top_protocol_repeat_then_router_give_up``, where a dead local router
  ends the slot while its repeat waits, and in the target NI alone by
  ``tgt_repeat_give_up``.
- A late resend is dropped like a late first copy, so a congested target
  can drop both attempts of a slot, which then ends with SLVERR although
  nothing executed (section "Copies held by congestion"). The scoreboard
  allows one held attempt per piece only, in tests that set ``hold_after``.

- The response to an executed request echoes the request's tick, so its age
  at the initiator also counts the time the request spent at the slave. The
  routers bound only the trip of the response. How long a target can hold a
  response for a slow slave has not been examined against the bound of
  section "Widths and lifetime".
- The initiator NI stamps ``send_tick`` when it builds the header, before
  the local input of its router takes the packet. How long it can hold a
  stamped packet when that input gives no credit has not been examined
  against the bound.
- A link that stays alive but stops returning the credits of one VC is not
  a fault the routers detect. When the held copy sits in the source router's
  local input VC, the resend queues behind it and never leaves, and a slot
  without a send has no running timer, so the master waits as long as the
  VC stays blocked. A copy held one hop further times out and is resent on
  the other algorithm as specified. The fault model does not cover the first
  case yet.
