Initiator network interface
===========================

The initiator NI (``tmw_ini_ni``) is the AXI4 slave port of a tile toward the
fabric. It takes the fabric-side 128-bit AXI port behind the clock crossing,
splits every burst into pieces of at most 64 bytes, gives each piece one of 32
slots, sends it as a packet through the local port of the tile's router, and
puts the answers back on the AXI port in ID order. It implements the
initiator side of the end-to-end protocol note: sequence numbers, span rule,
confirmation cap and syncs, path choice, critical copies, timeouts, resends,
NACKs and repeats. The reorder and merge unit (``tmw_reorder``) holds the
response side.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - module
     - job
   * - ``tmw_ini_split``
     - AR and AW: address decode, burst split, error bursts (DECERR, local
       router dead)
   * - ``tmw_ini_wdata``
     - W beats merged into flit rows, retention RAM writes, data CRC
   * - ``tmw_ini_slots``
     - slot table: life cycle, timers, failures, acceptance of responses and
       NACKs, repeat rule, write queue, re-send scheduler
   * - ``tmw_ini_dest``
     - per destination: next sequence number, oldest live and oldest open
       pointers, confirmed number and cap, syncs, current algorithm, path
       health
   * - ``tmw_ini_inject``
     - injection point: gates, path plan, header, CRC, flit sender, credits
   * - ``tmw_reorder``
     - input register, response staging, commit into the response RAM
   * - ``tmw_reorder_stage``
     - staging buffer and CRC check of one response VC
   * - ``tmw_reorder_release``
     - per-ID slot lists, R and B release
   * - ``tmw_ini_pkg``
     - types shared by these modules

Ports
-----

The ports are those of the tile interface, plus ``restore_i``.

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - port
     - dir
     - use
   * - ``clk_i``, ``rst_ni``
     - in
     - fabric clock and reset
   * - ``instance_id_i``
     - in
     - strap, put in every header and checked in every answer
   * - ``axi_req_i``, ``axi_rsp_o``
     - in, out
     - ``ini128`` AXI4 port behind the clock crossing
   * - ``ep_reset_i``
     - in
     - endpoint side in reset, synchronized
   * - ``inj_o``, ``inj_ready_i``
     - out, in
     - request flits to the router's local input, taken when valid and ready
   * - ``inj_credit_i``
     - in
     - credit pulses of ``VcReq0`` (bit 0). Bit 1 must stay low.
   * - ``ej_i``, ``ej_credit_o``
     - in, out
     - router's local output; flits on ``VcRsp0`` and ``VcRsp1`` are taken
   * - ``dr_i``
     - in
     - domain registers of the tile's router
   * - ``local_dead_i``
     - in
     - the tile's router is dead
   * - ``restore_i``
     - in
     - one-cycle pulse of a restore, clears the path health bits
   * - ``ctrl_i``
     - in
     - timeout (also the lifetime), force-critical, QoS map and limits.
       Taken a cycle late, like ``instance_id_i``.
   * - ``events_o``
     - out
     - event pulses and the SLVERR count for the error manager, two cycles
       after the event (see "Events")

The answer header carries the algorithm of the request copy answered in
``head_t.copy_alg``. The NI uses it in NACKs.

The one parameter beside ``Cfg`` and ``Tile`` is ``ConfirmCap``, the cap of
the protocol note (``2**(SeqW-1) - 1``). Only a test build lowers it, so that
``ini_late_sync`` and ``ini_sync_other`` reach the cap with a few pieces.

Slot life cycle
---------------

A slot belongs to one piece from its allocation until its release.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - state
     - meaning
   * - free
     - no piece
   * - fill
     - write piece allocated at AW time, its W data still arriving
   * - held
     - write piece complete, in the write queue, no sequence number yet
   * - wait
     - sent at least once and no final result yet, or marked for a repeat
   * - done
     - final result: an accepted response, SLVERR, or an error burst

A read takes its slot in the cycle it is sent, and a read that cannot go at
once waits in the AR register, not in a slot. An unmapped address, or any
request while the local router is dead, takes one slot for the whole
remaining burst and is done at once. For a write that slot stays in fill
until the burst's W beats have been taken, because B may not come earlier.

Every slot keeps per algorithm a copy state (idle, out, early), the tick of
its latest send, its acceptance floor, the failure count, the attempt bit of
its sends, the paths used since the floor, and an open bit. Open is set by
every send and cleared by a final result. A slot marked for a repeat while it
waits stays open. One marked after its result opens again with the repeat's
send, and the destination's open pointer then moves back to it.

Normal operation
----------------

Read path
~~~~~~~~~

AR is taken whenever its register is free, so ARREADY comes from flops. In
the cycle of the handshake the first piece is decoded and split, checked
against the gates and, when it may go, written into ``inj_o``: one fabric
cycle from the AR handshake to the head flit at the router
(``ini_latency``). Later pieces of a burst are split from the register, one a
cycle. The gates are a free slot, the span rule and the confirmation cap of
the destination, the path plan and the QoS regulator.

To fit the cycle, the routes of both algorithms to every destination and the
first-send plans are worked out from the router's registers ahead of any
request, so a read only selects them after the address decode. The router's
registers are taken one cycle late for this. The header CRC of a read is the
sum of three shares: the fields known at once, the length and lock of the
piece (worked out for both outcomes of the split and picked last), and dst,
seq and base (worked out for every destination from flops).

The address decode is one-hot, and every value of the read's destination is
selected from it by an AND-OR. The AR register keeps the decode of the burst
it holds, so the arriving AR is decoded without passing the register's
address select. The gates of each destination (span, cap and plan, for both
values of the critical bit) are combined ahead of the decode and selected
apart for the arriving AR and for the register, so the decode of the
arriving AR drives only these few gates on its way to the decision. Target
windows must not overlap, which elaboration checks, because the one-hot
decode then equals the encoded destination.

The decision to send the read is the latest signal of the cycle, so it is
kept away from wide loads:

- the span and cap gates are registers, each worked out for every outcome
  of the cycle's draw and pointer step,
- the next sequence number and its increment are both held in flops, and a
  draw selects between them,
- the read's slot fields are written into the free slot a read would take
  every cycle, and the decision gates only the fields that make the slot
  live,
- every candidate's head control words are finished before the pick, and
  the control word of a read's first copy for every destination and
  critical value,
- whenever the sender could start a packet, the output register and the
  sender's packet fields take the winner, or else the read whether it goes
  or not, so the decision reaches only the valid bit, the credit count and
  the state of a second copy or of data flits. A head loaded without a
  decision is never valid,
- a draw reaches the destination table as a one-hot vector, and the number
  after next is counted from ``next`` itself, so synthesis cannot fold the
  draw's select into an increment,
- the arriving AR and the burst in the AR register are split by two copies
  of the split logic, and the register selects between the results,
- the progress of a burst is registered every cycle both after and ahead of
  the piece on offer, and only a flop records whether the piece was taken,
- the slot table works out each slot's next state for both outcomes of the
  queued packet's send, and with and without a repeat mark, and the send and
  the mark pick last,
- a re-executed answer is found from each slot's own accept term rather than
  from the slot its tag selects, and the other slots' marking conditions are
  formed beside it, so the accept reaches the marks through one OR and an
  AND,
- an answer's age is taken in the reorder unit a cycle before the slot
  table checks it, and a piece held by the cap is found overdue a cycle
  ahead, so it gives up a cycle later,
- the head for a second critical copy is copied out of the output register
  a cycle later, and the read joins its ID list a cycle later,
- every event is registered before it is counted and reported (see
  "Events").

Write path
~~~~~~~~~~

AW is registered first, then split into pieces, one slot each. The piece on
offer is split a cycle ahead into a register, from the crossing's AW while the
AW register is empty and from the piece before whenever a piece is taken. The
slot table then loads a piece from flops, and the window decode is kept with
the burst. The QoS level and the critical flag are applied as the piece is
taken, from the control registers of that cycle. The row count of a write piece
needs no minimum of the beats owed and the room, because a piece that is not
the last of its burst runs to the window end. Each piece gives the W path a
work order. W beats are merged into flit rows with their
strobes (only lanes the beat may use count, and bytes without a strobe are
zero), each complete row is written into the retention RAM at
``{slot, row}`` and fed to the data CRC, which runs from a zero register. A
piece whose data is complete enters the write queue in AW order. At its send
the header's CRC register is carried past the data bytes (16 payload bytes
and 2 strobe bytes a flit) and the data CRC is added, which gives the CRC of
the whole packet although seq, base and tick are only known then.

Injection point
~~~~~~~~~~~~~~~

One decision a cycle: a re-send candidate first, then a sync, else the
fresh read or the held write in turn. The fresh candidate offered to the QoS
regulator is picked from what waits, before the read's gates are known, and
a kind at its outstanding limit is passed over, so a read held at its limit
never keeps a write back. The sequence number is drawn only there, after every
gate, so a read never overtakes a write that waits for its data (DR-6). A new
piece to destination D draws ``next[D]`` only while
``next[D] - oldest_live[D] < 32`` (DR-2). ``base_offset`` is
``seq - oldest_open[D]``. Both pointers step over clear entries one a cycle,
so they lag and only make the check stricter.

A non-critical piece goes on the destination's current algorithm. XY is
preferred, YX when the source's registers rule XY out or the XY health bit of
D is set. The current algorithm changes only when no non-critical copy to D
is out or early on it. It changes then whether or not a new piece is
waiting, so the syncs that follow take the new one. No re-send holds the
change back. A resend takes the other algorithm of its last send. A
non-critical repeat or early copy takes the preferred algorithm at once,
also while copies still hold the current one, so it never leaves on a path
whose health bit is set while the other path is allowed and healthy. A
critical piece (AxUSER bit 0, or force-critical) goes on every algorithm
the registers allow, the two copies with one header and one send tick. When
no algorithm is allowed the piece ends at once with SLVERR and no sequence
number.

Confirmation cap
~~~~~~~~~~~~~~~~

Every answer with a good CRC from a target, younger than the lifetime,
confirms a sequence number of its source: a response for ``s`` confirms
``s + 1``, a lost NACK ``s`` and a sync acknowledge its base. The answer is
registered with that value, and a cycle later the destination's confirmed
number moves up to it when it is nearer to the next number than the one
held. A new piece to D is held while ``next[D] - confirmed[D]`` is at least
the cap, next to the span rule. In normal traffic the cap never binds.

A new piece held by the cap asks for a sync of its destination. The request
is registered, a candidate is picked, and the sync leaves ahead of new
pieces: one head flit with opcode sync, ``seq`` the oldest open number to D
(read when the sync leaves, as a request's base would be), a fresh tick and
every other field zero, on D's algorithm or on the other one when the source
registers rule it out. It takes no slot. A destination gets at most one
sync per lifetime: the acknowledge only confirms the base, and when that does
not lift the cap the next sync waits until the last one has expired. Sync
acknowledges go to the confirmation only, never to the slot table.

The read and the write candidate each keep the tick at which the cap first
held them. One held for more than two timeouts ends with SLVERR without a
sequence number, by the same path as a piece without a route, and raises
the SLVERR event with the piece's address and a zero sequence number.

Sender
~~~~~~

The sender owns ``inj_o``. It keeps a credit counter of ``VcReq0`` (6 at
reset) and loads one flit a cycle: the head, then the data rows read from the
retention RAM one cycle ahead, then the second copy of a critical piece. The
counter keeps counting while the router is dead, as the Router note ("Local
port") describes. The flit on offer when the router dies gets its credit
back, and if a packet was open in the router, the place of the tail that
closes it is given up. With no credit left the place is owed
(``debt_q``), and the next credit that comes back pays it.

Response path
~~~~~~~~~~~~~

The local output is registered, then every response VC lands in its own
staging buffer of 11 flits (six credits plus a whole packet), which runs the
CRC as the flits arrive and keeps a verdict per packet. A credit goes back as
soon as the buffer keeps room for six more flits, so a packet waits for its
check while the next one streams in. A packet is taken into the commit engine
when its tail has arrived. Its head goes into the offer register and is
offered to the slot table in the next cycle, while its first data flit is
taken. The slot table accepts a copy when its CRC checks, its instance ID and
destination are ours, tag, seq and source match a waiting slot, it has not
expired, and its tick is not below the slot's floor. Only then are its rows
written into the response RAM at ``{slot, row}``, so two copies never mix in
one slot (DR-11), and the first accepted copy makes the slot done. Every
later copy is dropped and counted.

A killed router drives no flit on its local output, so a response packet
that was passing it loses its tail. The local dead flag is registered beside
the local output, and while it is high a staging buffer whose packet is still
open closes that packet at the flit last stored, in the first cycle without
an arriving flit, with a bad verdict. A head that arrives while its VC's
packet is open closes that packet in the same way and then starts its own.
Either way the closed packet is dropped and counted as a CRC drop, and the
packets after it are taken whole and on their own. The rest of a cut packet
that the router still holds arrives after the revival, outside a packet. The
staging buffer drops such flits as they arrive, without an event, and
returns their credits.

Release
~~~~~~~

Every slot joins the list of its AXI ID at allocation, reads a cycle later,
reads and writes in separate lists. The read release streams the beats of a done slot at the
head of an ID list from the response RAM, one beat a cycle, with RLAST on the
last beat of the burst's last piece. A burst keeps R while its next piece is
ready. When that piece is still out, another ID takes R at the piece
boundary, which AXI4 allows: holding R would deadlock, because the missing
piece may wait for a slot or for span room that only a finished read of
another ID frees. The write release frees one done slot a cycle, keeps the
worst response of the burst's pieces, and sends B with the last one. A read
and a write slot are never freed in the same cycle. Both releases pick the
next ID round robin from the one they picked last, by a lowest-one search
over the ready IDs above it and then over all of them. Whether a write is
due is the OR of the ready IDs, so the read's free does not wait for the
write's pick. Each read list keeps its head slot's release data in a
register, and the result and data flag of every head are selected from the
slot table beside the pick, so a new stream takes them through the one-hot
pick. The link of the stream's slot is kept in a register, so a stream that
continues with the next piece of its burst reads no link as it loads.

A read slot stops counting as live for the span rule in the cycle of its
release, because nothing can undo a release. The oldest live pointer then
steps while the slot turns free, so a read that waits for span room and a
slot is sent in the first cycle the slot is free. A write slot counts for one
more cycle, because the write release picks its slot too late in the cycle
for the pointer step. Each destination keeps its oldest live pointer plus one
in a register, as it does for its next sequence number, so the step only
selects between flops.

Slot life of a read
~~~~~~~~~~~~~~~~~~~

We counted the life of a 64-byte read's slot from the cycle of its send
decision in a run of the unit testbench with a fabric model of 80 cycles
each way and no service time, on commit 8ae9848, with a monitor on the NI's
internal signals. Every slot of the steady stream showed the same cycles.

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - step
     - cycle
     - cycles
     - where
   * - send decision, head into the output register
     - 0
     -
     - injection point
   * - head at the router
     - 1
     - 1
     - output register
   * - response head at the local output
     - 162
     - 161
     - fabric model
   * - response tail at the local output
     - 166
     - 4
     - five flits
   * - tail in the input register
     - 167
     - 1
     - reorder unit
   * - packet complete in its staging buffer, head into the offer register
     - 168
     - 1
     - reorder unit
   * - offer, acceptance, first row written, slot done
     - 169
     - 1
     - reorder unit, slot table
   * - last of the four rows written
     - 172
     - 3
     - reorder unit
   * - slot loaded by the read release
     - 173
     - 1
     - reorder release
   * - four R beats read from the response RAM, release with the last
     - 174 to 177
     - 4
     - reorder release
   * - slot free, next read sent on it
     - 178
     - 1
     - slot table

The slot lives 178 cycles, which gives one read every 5.56 cycles. Before
commit 8ae9848 the span rule opened a cycle after the slot was free, and
the slot lived 179 cycles. Of the 178 cycles the fabric model takes 161, and
the NI one before the router and 16 from the response head at the local
output to the free slot. Those 16 are set by the rules of the response path
and by the reorder unit:

- the four data flits must arrive and be checked before any row is written,
  and the rows go into the response RAM one a cycle after the check,
- the read release starts only when every row of the slot is in, although
  each beat could follow the write of its own row, which would save up to
  four cycles in the reorder unit,
- the slot turns free a cycle after the release of its last beat, because a
  read decision that took a slot in the cycle of its release would wait for
  the release logic of the reorder unit.

With a fabric of 80 cycles each way the 32 slots therefore turn over once
every 178 cycles, one read every 5.56 cycles. At the required round trip,
which ``ini_throughput`` models with 56 cycles each way (a lone read takes
131 cycles from the AR handshake to the last R beat), the same count gives
a slot life of 130 cycles, so the slots alone would allow one read about
every 4.06 cycles. This is worked out from the table, not measured. The
local output carries five flits per read and holds the stream to one read
every five cycles, which ``ini_throughput`` measures.

Recovery
--------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - event
     - action
   * - timeout
     - one slot a cycle is checked. Its age is compared in one cycle and the
       timeout taken in the next if the slot has not been sent since, so a
       timeout is seen up to 33 cycles after the lifetime. It is a failure
       and sets the health bit of the copy's algorithm for a non-critical
       piece.
   * - NACK lost or unreachable
     - taken when the copy it names is out. The copy goes idle, which is a
       failure when no other copy is out or early. Unreachable sets the health
       bit.
   * - NACK early
     - the copy goes early and is sent again, attempt bit unchanged, once
       its sequence number is the oldest open one. A critical piece sends it
       on its own algorithm, a non-critical one on the preferred algorithm,
       and an early copy left unsent is dropped
   * - first failure
     - resend with attempt 1 on the other algorithm (the same one when the
       registers rule the other out), a critical piece on both
   * - second failure
     - done with SLVERR
   * - re-send without a route
     - a resend, repeat or early copy whose destination the source's
       registers rule out on both algorithms idles the copies it would have
       sent. That is a failure when no copy of the slot is left out or early,
       so the piece ends with SLVERR on its second failure at the latest, and
       the SLVERR event reports its sequence number and address.
   * - re-executed read response
     - every younger read of the same ID to the same target that waits or is
       done with data is marked for a repeat (below)
   * - local router dead
     - every held or waiting slot is done with SLVERR, and every new request
       ends with SLVERR. A slot that holds its response already is released
       with it. The sender is stopped and counts its credits on (see
       "Sender"). A
       response packet cut at the local output is closed and dropped (see
       "Response path").
   * - endpoint reset
     - results are dropped, held and filling writes end, waiting slots run on
       and are freed when done. New requests wait until every slot is free.

Re-sends (resends, repeats, early copies) need no gate. A scheduler picks a
destination with work round robin, then its slot with the oldest sequence
number, so re-sends to one destination leave in sequence order. It has four
registered stages, and the candidate is checked against the table again when
it is loaded and when it is taken.

A repeat moves the acceptance floor to the current tick at once and to its
own send tick when sent. Two points go beyond the protocol note:

- A repeat of a read with a copy still out waits until that copy is
  answered, refused or timed out. Its repeat then never finds the earlier
  execution pending at the target, where it would be parked and answered with
  data older than the re-execution. The protocol note drops the copy instead
  and relies on same-ID completion order at the slave.
- A younger read whose every acceptable copy left after the re-executed copy,
  on the same single path, is not repeated again, because it ran after that
  copy. Without this, every re-executed repeat repeats all younger reads
  once more.

A repeat costs one more round trip for every younger same-ID read in flight
to that target, so a high loss rate with many same-ID reads in flight can
push answers past the timeout.

Events
------

The NI reports the events of the error manager on ``events_o`` from flops,
two cycles after the event. Every event is registered once where it is
raised, the slot table's in the slot table, and the count and the report
are formed from these flops. The SLVERR flag counts one event and
``slverr_more`` the others of the same cycle. Every slot that ends with
SLVERR counts, so a dead local router that ends every waiting slot at once
reports all of them, and a burst that ends at once in the same cycle adds
one. With the events the NI reports one sequence number and one address,
which the error manager keeps in its first-error record. They belong to the
event with the lowest code, as the record does.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - event
     - sequence number and address reported
   * - timeout, and SLVERR after a timeout
     - those of the expired slot
   * - SLVERR of slots
     - those of the lowest slot that ended with SLVERR in the cycle, and
       zero as the sequence number of a held write
   * - SLVERR of a read or write burst that ends at once (no route, held too
       long by the cap, or a dead local router)
     - zero, the address of the piece
   * - NACK, unreachable, drops
     - the sequence number of the answer, the address of its slot
   * - DECERR
     - the address of the burst, unless a drop or an unreachable answer is
       reported in the same cycle

A slot reported for SLVERR is done, or still filling for a write, in the
cycle after it ended, so its fields are read from the slot table then.

RAMs and buffers
----------------

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - store
     - size
     - kind
   * - retention RAM (write data and strobes)
     - 128 x 144 bits
     - ``tmw_ram_1r1w``, register-file macros
   * - response RAM
     - 128 x 128 bits
     - ``tmw_ram_1r1w``, register-file macros
   * - response staging
     - 2 x 11 x 130 bits
     - flops
   * - write data path, held first row of a WRAP write
     - 144 bits
     - flops
   * - slot table, attributes and data CRC
     - 32 slots
     - flops
   * - release information and ID lists
     - 32 slots, 2 x 16 lists
     - flops

A row is ``{slot, row}``, where ``row`` is the flit's row in the piece's
64-byte window (INCR and WRAP), or the beat (FIXED). A WRAP burst whose wrap
container fits one window is sent as one WRAP piece, and a larger one as INCR
pieces split at 64-byte boundaries. The data flits of a WRAP piece start at
the row of its address and go back to the container's first row after its
last, so the injection point and the reorder unit step their RAM rows inside
the container. A WRAP write that starts inside a row comes back to that row
with its last beats. The write data path holds the first part of that row
back from the RAM until the last beat, and adds the last part to the data
CRC carried past the rows that follow it.

Timing
------

The NI runs on the fabric clock of 2604 ps. Alone it is synthesized with
the port budgets of the Physical design note (Port budgets): ``ej_i``,
``inj_credit_i``, ``dr_i`` and ``local_dead_i`` arrive 10% into the cycle,
``axi_req_i`` 15%, and every other input, ``inj_ready_i`` and
``ep_reset_i`` among them, 40%. Every output has 40%.

==========================================  ===========  ==========================================
Run                                         Worst slack  Worst path
==========================================  ===========  ==========================================
``make synth TOP=tmw_ini_ni``,              +159.1       ``u_reorder.u_release.wr_head_q[0]`` to
commit ``be3112a``                                       ``u_dest.span_ok_q[3]``
``make synth TOP=tmw_tile`` (tile 0),       +68.3        ``u_ini_ni.u_reorder.u_release.wr_head_q[5]``
commit ``e40ed6e``                                       to ``u_ini_ni.u_dest.span_ok_q[8]``
==========================================  ===========  ==========================================

The worst path runs from a write head of the reorder release, through nets
of up to 42 sinks, into the span flag that the destination table keeps for
each tile. It is the worst ``clk`` path of tile 0 as well, so the NI sets
the fabric clock margin of the tile. The estimate of the
layout meets by 8 ps alone, on a path from the re-send candidate of the
slot table (``u_slots.rs_cand_q``) into the injector's output register.

No worst path starts at a port, so the budgets at the NI's inputs do not
set its figure. The lone run is the optimistic one. Inside the tile the
same path, between other bits of the same registers, has 90.8 ps less, and
there synthesis estimates every wire from the area of the whole tile. A
change of the release logic or of the destination table must therefore be
judged by ``make synth TOP=tmw_tile``, and not by the lone NI.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - figure
     - target
     - measured (test)
   * - AR handshake to head flit at the router, idle NI
     - 1 cycle
     - 1 cycle (``ini_latency``)
   * - 64-byte reads, a lone read 131 cycles from AR to the last R beat
     - one read every 4 cycles, 32 reads outstanding over a round trip of
       about 130 cycles
     - missed: one read every 5.000 cycles (400 reads in 2,000 cycles,
       commit 338d6eb), the limit of the local output, which carries five
       flits per read (``ini_throughput``, expected failure)

Tests
-----

The testbench ``tb_ini_ni`` drives the NI with an AXI master, a fabric model
and target models. The targets decode every packet with their own CRC, check
header fields against the issued transactions, apply writes to their memory
and follow the target rules of the protocol note (window, early NACK, cache
answers, parking, re-execution, refusal at non-idempotent targets, syncs). A
reference memory checks every read beat's lanes and the final memory; the
scoreboard checks ID order, RLAST, exactly one response per transaction,
response codes and that every transaction ran exactly its beats. The fabric
model checks that first sends draw their numbers in order, never the cap or
more past what the answers it delivered confirm, that a sync goes only at the
cap, at most once per lifetime without an acknowledge, and that its base
passes no one-piece transaction that has not run. An assertion in the sender
checks that no flit leaves with unknown bits. Every test has a cycle
watchdog.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - test
     - scenario
   * - ``ini_smoke``, ``ini_random``
     - every burst type, size, length, alignment and strobe pattern,
       DECERR, backpressure on every channel, then a read back of every write
   * - ``ini_order``
     - two IDs, answers from targets with very different delays
   * - ``ini_long``
     - bursts of up to 256 beats over more pieces than slots
   * - ``ini_exclusive``
     - exclusive accesses up to 128 bytes
   * - ``ini_wrap``, ``ini_wrap_s2``
     - WRAP writes of every size and wrapping length from every start beat,
       each read back with its own shape, and exclusive WRAP reads. Every
       burst must become the pieces worked out from its beat addresses: one
       WRAP piece with its own address and length when the container fits a
       window, else INCR pieces cut at the window boundaries
   * - ``ini_dr6``
     - a write with late data followed by reads to its target
   * - ``ini_latency``, ``ini_throughput``
     - the figures above
   * - ``ini_drop``, ``ini_dr2``
     - lost request and response copies, a lost response followed by many
       pieces to the same target
   * - ``ini_nack``
     - poisoned write data and copies ejected on the way
   * - ``ini_critical``
     - critical pieces with a corrupted, a lost or a late copy (DR-3, DR-11)
   * - ``ini_slow``, ``ini_late``
     - answers after the timeout (DR-4), answers past the lifetime
   * - ``ini_blackhole``
     - a target that loses everything: one SLVERR each
   * - ``ini_reexec``
     - same-ID reads whose data carries its execution time, with lost answers
   * - ``ini_local_dead``, ``ini_ep_reset``
     - the local router dies, the endpoint is reset, under traffic
   * - ``ini_local_cut``
     - the local router dies while a response packet is between its head and
       its tail, several times under reads, writes and critical writes, and is
       restored each time: every cut packet counts one CRC drop, and the
       responses after the restore keep their own rows
   * - ``ini_local_revive``
     - the local router dies while its VC holds requests of the NI, mostly
       with a write packet open and in every other kill with the VC full,
       keeps them 3 to 30 cycles and up to 20 cycles past its revival: the NI
       never sends beyond the free places, also while it owes the place of a
       tail, and all six credits are back at the end
   * - ``ini_path``
     - the source's own registers rule XY out, then every path
   * - ``ini_confirm_cap``
     - every request to one target is lost while more than half the
       sequence space is given up, then a write and a read of its data
       (protocol case ``confirm_cap_sync``)
   * - ``ini_late_sync``
     - built with a cap of 8: held responses bring the cap, the first sync
       waits in the fabric almost for its lifetime (protocol case
       ``late_sync``)
   * - ``ini_repeat_give_up``, ``ini_repeat_overtake``
     - protocol cases ``repeat_then_give_up`` and
       ``repeat_overtakes_original``, with copies lost, held and ejected by
       directed fabric rules
   * - ``ini_nack_copy``
     - an unreachable NACK names one copy of a critical write
   * - ``ini_repeat_waiting``
     - a younger same-ID read that ran before a re-execution and whose
       answer is still on its way is repeated, and that answer refused
   * - ``ini_repeat_switch``
     - a read is repeated while a critical read waits early on YX and XY
       has been ruled out: the repeat takes YX, where a repeat on XY would
       be refused and end the read in SLVERR
   * - ``ini_repeat_health``
     - a read that failed once is repeated after a timeout set the XY
       health bit, while a read of another ID waits early on XY and keeps
       XY as the current algorithm: the repeat takes YX (the case that ended
       a read of sweep map 179 in SLVERR, where a cut write kept XY current)
   * - ``ini_repeat_own_path``
     - a read resent on XY while the source registers ruled YX out is
       repeated after a restore and an unreachable NACK on XY, once its own
       answer has freed the last copy on XY: the repeat takes YX at once
   * - ``ini_early_health``
     - a read that failed once on XY is NACKed early on YX. A restore
       clears the health bits and an older read's timeout sets the YX one:
       the early copy takes XY, where a copy on YX would be refused and end
       the read in SLVERR (``top_early_after_restore`` builds the same case in
       the whole fabric)
   * - ``ini_slverr_count``
     - twelve single-piece reads and writes wait when the local router
       dies: the error manager's SLVERR counter reads twelve, as many as the
       master's SLVERR responses, and the first error names the lowest slot
       with OVERFLOW set
   * - ``ini_ep_reset_short``
     - an endpoint reset of two cycles while every answer is still out: no
       request is taken before the last old answer has come
   * - ``ini_xfill``
     - unknown values in every AXI field the master may leave open
   * - ``ini_sync_other``
     - built with a cap of 8: the cap binds while the source registers rule
       out the destination's algorithm, so the sync takes the other one
   * - ``ini_qos_limit``
     - outstanding limits of 3 reads and 2 writes, then 5 and 4, with no
       target answering: exactly that many of each kind leave
   * - ``ini_noroute``
     - the source's registers rule out both algorithms to a destination
       after a read copy was NACKed early and after a write copy was lost:
       each piece ends with one SLVERR, reported with its own sequence number
       and address, and no copy leaves again

``tb_reorder`` tests the reorder unit alone against a slot-table model, with
both copies of an answer on the two VCs, one of them corrupted
(``reorder_copies``), bursts over more pieces than slots
(``reorder_long``), a copy whose tail is lost ahead of a good copy on its VC
(``reorder_lost_tail``), and local router deaths that cut a copy after its
head (``reorder_local_cut``), also with the rest of most cut copies arriving
after the revival (``reorder_local_rest``). In the last three every such copy
must count one CRC drop, and every credit must come back. The router model
of ``tb_reorder`` and ``tb_ini_ni`` counts its credits through a kill, as the
Router note ("Local port") describes.

Not built, and known issues
---------------------------

- Timing at the block constraints is met with little margin, see "Timing".
- One read every five cycles over a round trip of about 130 cycles, against
  one every four, because the local output carries five flits per read. The
  NI adds 17 cycles to a slot's life, most of them in the reorder unit (see
  "Slot life of a read").
- An exclusive write over 64 bytes is carried as a normal write and answered
  OKAY, as the architecture says, although AXI expects a failed exclusive
  write not to update memory.
- An unmapped address gets DECERR also while the local router is dead.
- A held read or write waits at the head of its queue for the span rule or a
  path change of its destination, and the requests behind it wait with it.
- The token bucket is charged for one copy of a critical piece.
- A head sent in the cycle after a domain register fell may go toward a port
  that has just died; the router drains it and the timeout recovers it.
- Repeats can amplify traffic under heavy loss, see "Recovery".
- Because a repeat waits for the copy it replaces, the held copies in
  ``ini_repeat_give_up`` and ``ini_repeat_overtake`` reach the target after
  their lifetime, so these tests do not reach the target rules for a late
  read copy (window entry that never ran, attempt 0 in the window).
- The protocol cases ``completion_after_lap`` and ``filter_reexec_no_entry``
  concern the target NI alone and have no test here.
