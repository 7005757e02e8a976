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

The lifetime equals the per-slot timeout register ``ni_timeout`` (at most
``2**TimeoutW - 1`` cycles). A target drops a request or sync that has
expired when it reaches the filter, and an initiator drops an expired
response, NACK or sync acknowledge. The sequence width must satisfy

``2**(SeqW-1) >= 32 + I``

where ``I`` is the number of sequence numbers one source can draw to one
destination during one lifetime (at most one per cycle, so ``I`` is at most
the lifetime). With ``TimeoutW = 11`` and ``SeqW = 13`` this holds with room
to spare (4096 against 2079). An elaboration assertion in the initiator NI
checks it. A model run with one sequence bit less than the rule asks for
finds a copy that executes as another sequence number.

Ages are taken modulo ``2**TickW``. A copy whose real age passes
``2**TickW`` would look young again. The target NI bounds the wait of a copy
at its own input by checking the age of the copy at the head of its filter
in every cycle, also while the filter is stalled, and dropping it once
expired. The models assume that no copy stays in the fabric longer than
``2**TickW`` minus the lifetime (see "Open items").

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
- While a piece to D is held by the cap and no sync to D is outstanding, the
  source sends a sync: opcode sync, ``seq`` = the oldest open sequence number
  to D (the next one when none is open), a fresh ``send_tick``, one copy on
  the destination's current algorithm. It needs no slot. A sync that is not
  acknowledged within the lifetime may be sent again.
- The target applies a sync's base exactly like the base of a request (move
  expected up, invalidate the skipped window entries), executes nothing and
  answers with a sync acknowledge that echoes ``seq`` and ``send_tick``.
- A piece held by the cap for longer than two timeouts ends with SLVERR and
  an error record, without a sequence number, so that a master never waits
  for an unreachable target.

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
- An early copy is sent again on its own algorithm with its attempt bit
  unchanged (a new ``send_tick`` and the current ``base_offset``) once its
  sequence number is the oldest open one to its destination.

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
- A repeat carries ``attempt = 1`` and goes on the destination's current
  algorithm (both for a critical piece), in sequence order. It is not a
  failure and does not count as the slot's resend. A re-executed repeat can
  trigger repeats of reads younger than itself.
- The copies that a repeat leaves behind may still execute at the target.
  This is harmless for a read at an idempotent target, and the only place
  where a live copy can outlast its slot.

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

An expired copy is dropped first and applies nothing. Otherwise the target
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
sync, or a slave completion (B, or the last beat of an assembled read
piece). A completion has priority, because it frees an outstanding entry.
The filter has two stages.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - stage
     - work
   * - F
     - lifetime and CRC verdict, read ``expected`` (flops), apply the base,
       classify. Next and good: issue to the endpoint request queue, allocate
       an outstanding entry and write ``expected``. A moved base clears the
       written bits of the skipped entries. Start the window RAM read at
       ``{src, seq mod 32}`` (a completion reads the entry of its own
       outstanding entry).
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
- One issue to the endpoint request queue is made per cycle. A re-execution
  issued by W wins, and F holds its operation for that cycle.
- F holds its operation while the queue is full, while no outstanding entry
  is free, or while W holds. W holds while the queue it needs (endpoint
  request queue or response queue) is full. A held F operation repeats its
  checks, including the lifetime, and its RAM read in every cycle. A held W
  operation keeps the entry it took in its first cycle, which stays correct
  because nothing writes the RAM while W holds.
- A completion writes its entry as done only when the entry is written,
  pending and holds the completion's own outstanding index. Otherwise the
  entry has been reused by a newer execution or skipped by a base, and only
  the response is sent (the initiator drops it). Matching on the sequence
  number instead is wrong: a job held at the slave for a whole sequence lap
  would then complete a newer execution's entry (found by the models).

Model checking
--------------

Status: results of the current rules are being collected; this section is
updated with the final sizes, run times and results.

Open items
----------

- Copies that wait upstream of a stalled target for longer than
  ``2**TickW`` minus the lifetime would alias their tick. Nothing in the
  architecture bounds that wait yet.
- The package needs the sync and sync acknowledge opcodes and one header bit
  for the copy algorithm of a NACK.
