Target network interface
========================

The target NI (``tmw_tgt_ni``) takes request packets from the local output of
its router, checks them, filters them against the per-source window of the
end-to-end protocol, drives the AXI master port of its tile and sends the
responses and NACKs back into the router. It runs on the fabric clock. Its
AXI port is the fabric side of the target crossing, with the slave ID
``{source tile, master ID}``.

The rules it implements are those of the end-to-end protocol note ("Target
NI"). This note describes how they are built and the choices the protocol
note leaves open.

=======================  ===================================================
Module                   Job
=======================  ===================================================
``tmw_tgt_input``        request buffers of the two request VCs, CRC on
                         arrival, credits to the router
``tmw_tgt_filter``       stages F and W, ``expected`` per source, window RAM
``tmw_tgt_table``        outstanding table, response matching by ID
``tmw_tgt_issue``        AR queue, write queue, W beats, read assembly
``tmw_tgt_resp``         response queue, staging with CRC, path choice,
                         flit sender
``tmw_crc32``            shared CRC-32 step, one XOR tree per output bit
``tmw_tgt_pkg``          types and piece arithmetic
=======================  ===================================================

Ports
-----

=====================  ===  =====================================================
Port                   Dir  Meaning
=====================  ===  =====================================================
``instance_id_i``      in   strapped fabric instance
``axi_req_o``          out  AXI requests toward the crossing (``tgt128_req_t``)
``axi_rsp_i``          in   AXI responses from the crossing (``tgt128_rsp_t``)
``b_stray_i``          in   the B on ``axi_rsp_i`` matched no request open at the
                            slave (flag of the crossing)
``r_stray_i``          in   the same for the R beat
``slave_reset_i``      in   the endpoint of the slave is in reset or in the round
                            after it (never for a fabric reset alone), synchronous
                            to the fabric clock
``ej_i``               in   local output of the router; request VCs are taken
``ej_credit_o[v]``     out  credit pulse for ``VcReq0`` (0) and ``VcReq1`` (1)
``inj_o``              out  response flits, always on ``VcRsp0``
``inj_ready_i``        in   ``inj_o`` is taken in this cycle
``inj_credit_i[v]``    in   credit pulse for ``VcRsp0`` (0) and ``VcRsp1`` (1)
``dr_i``               in   domain registers of the local router
``local_dead_i``       in   the local router is killed or dead
``ctrl_i``             in   NI settings; only ``timeout`` and ``allowance`` are
                            used here
``events_o``           out  events of one cycle, one or two cycles after them
=====================  ===  =====================================================

The NI keeps its own tick counter, reset by ``rst_ni`` and advanced every
cycle, as every NI of the fabric does. The packet lifetime is
``ctrl_i.timeout``, the same at every NI, and the answer span is the
lifetime less ``ctrl_i.allowance``. Both are taken through registers (the
span as one subtraction ahead of its register), so a new value applies one
cycle after it is written. The NI asserts that the allowance is below the
lifetime, which the register block guarantees.

Request path
------------

Each request VC has a buffer of six flits (``VcDepth``), so a write of five
flits always fits. The CRC runs over the flits as they arrive: the head's 16
payload bytes, then for each data flit its 16 payload bytes and its two strobe
bytes. When the tail arrives, the packet gets its verdict in the entry of its
head:

* good: the CRC checks, no flit is poisoned, the header describes a legal
  piece (any shape for a sync, which carries none) and the number of data
  flits matches it,
* poisoned: the head is clean and a data flit is poisoned, so the header is
  trusted and the CRC is not,
* bad: everything else, including a poisoned head.

A single-flit packet that finds its buffer empty is also offered to the
filter in the cycle it arrives, with its verdict from the same CRC logic.
This keeps a read at one cycle from the head on the local output to AR valid
at the crossing. A data flit that belongs to no packet is dropped. A packet that
passes four data flits is closed as bad at its fifth, and its remaining flits
are dropped up to the tail.

The filter takes a whole packet at once. The freed slots are returned as
credits from a counter, one pulse a cycle per VC, so the credits of a write
come back over the five cycles after it is taken.

Pieces
~~~~~~

The data flits of an INCR or WRAP piece carry the rows of the 64-byte window
that the burst touches, in the order the burst first visits them. Data flit
``j`` therefore holds window row ``base + (first_row - base + j) mod R``,
where ``first_row`` is bits 5:4 of the start address, ``R`` is 4 for INCR and
the number of rows of the wrap container for WRAP, and ``base`` is 0 for INCR
and the container's first row for WRAP. A FIXED piece carries beat ``n`` in
data flit ``n``. Each W beat takes the 16 bytes of its flit, with the flit's
strobes masked to the lanes of the beat. The initiator NI sends a WRAP piece
for every WRAP burst whose container fits one window.

Filter
------

The filter is the two-stage pipeline of the protocol note ("Filter
pipeline"). It handles one operation a cycle: a request packet, a sync or a
completion.

Stage F
~~~~~~~

A completion goes first when the response queue has room for it behind the
operation in W (at least two free places). A completion that waited in W for
the queue would hold every execution behind it, and under a read stream the
queue frees one place per five-flit response, so the slave would run dry.
Once four finished entries wait (a flag that the table registers), a
completion goes first even without that room and waits in W. Executions then
stop until the router takes responses again, so a target whose responses
cannot leave does not keep executing far ahead of them and hold its
initiators' oldest pieces past their timeout.
Otherwise F looks at a complete packet in one of
the buffers, chosen round robin between the VCs. When that packet is held,
the other VC is looked at in the next cycle, so the head of each VC has its
age checked while F stalls. The choice is made from registers, and only the
chosen packet is classified. Both differences to ``expected`` are taken
against the ``expected`` of its source. A new ``expected`` waits one cycle in
an update register, and the lookup sees the array with the update applied.
The register holds both candidates, the copy's ``seq`` plus one and its base,
and F's decision only selects between them. A copy that neither advances
``expected`` nor moves its base writes no update.

Only when neither buffer holds a complete packet does F look at a
single-flit packet in its arrival cycle. Its header comes straight from the
local output, late in the cycle, so F does not classify it in full. F
executes it at once when it is a good read of this instance and tile, not
ejected as unreachable, inside the answer span, and its ``seq`` equals the
``expected`` of its source, and when the slave is out of reset and W, an
outstanding entry and AR room are free. Such a copy is next whatever its
``base_offset``, and its base never moves ``expected``. The check uses one
equality per source and two comparisons of the send tick against bounds
taken from registers (the copy is inside the answer span while its send
tick lies in the last span ticks up to the current one). Every other
single-flit packet stays in its buffer and is classified in full in the next
cycle, so a sync, a NACK, a drop or a read that must wait costs one cycle
more.

For a request F takes the verdict, checks the instance ID, the opcode and the
destination (any destination when the router ejected the packet as
unreachable), and the age against the lifetime and the answer span. It
applies the base and classifies the copy:

==============================================  =======================================
Copy                                            F outcome
==============================================  =======================================
bad verdict, foreign instance, not a request    dropped (``crc_drop``)
or sync, wrong destination, sync ejected as
unreachable
expired                                         dropped (``stale_drop``)
sync                                            to W: acknowledge
ejected as unreachable                          to W: NACK unreachable
next, poisoned                                  to W: NACK lost
next, past the answer span                      dropped (``late_drop``), nothing applied
next, slave in reset                            to W: SLVERR; ``expected`` advances
next                                            executed: issued, entry allocated,
                                                ``expected`` advances
early                                           to W: NACK early
window                                          to W
stale                                           dropped (``stale_drop``)
==============================================  =======================================

The base of a request is ``seq - base_offset``, and a sync carries its base
in ``seq``. A base ahead of ``expected`` moves ``expected`` up to it. The
sequence numbers it skips never executed, but their window entries can still
hold an execution from a whole sequence lap earlier, so F clears their
written bits (all 32 when the jump is 32 or more). A sync whose base is
behind changes nothing and is acknowledged all the same. An expired copy, a
dropped one and a copy ejected as unreachable apply no base, because the
last one belongs to another destination's sequence. A copy that would be
next but is past the answer span applies nothing either, so that its
sequence number stays unrecorded and its resend executes as a first copy.
The span is checked again in every cycle that a copy waits at the head of
F, so a copy that waits there for the slave is dropped once it passes the
span. Every other class keeps its outcome past the span (end-to-end
protocol note, section "Answer allowance").

Drops do not need W and go ahead while W holds. Every other outcome waits
while W holds or re-executes. An execution also waits for a free outstanding
entry and room in its queue (AR or write). A window copy that may be executed
again in W (a resent read at an idempotent target) waits for the same entry
and AR room. Nothing else allocates between F and W, so W never waits for
them, and a stalled F never blocks the completions that free entries.

Stage W
~~~~~~~

W takes the window entry from the RAM, or from the bypass register when the
last write went to the same source and index. A held operation keeps the
entry it took in its first cycle. The entry belongs to the copy when its
written bit is set and its ``seq`` is equal. When F clears a written bit in
the cycle W sets it, the clear wins, because F holds the younger operation.

===================================  ================================================
Operation                            W outcome
===================================  ================================================
execution                            entry written pending with the outstanding index
SLVERR while the slave is in reset   SLVERR answer, entry written done with SLVERR
NACK                                 NACK queued
sync                                 acknowledge queued, no entry written
window, entry not owned              dropped (``stale_drop``)
window, attempt 0                    dropped (``dup_drop``)
window, attempt 1, pending           parked in the outstanding entry
window, attempt 1, write, done       cached response queued
window, attempt 1, read, done        executed again (idempotent target, slave up), or
                                     SLVERR (``non_idempotent`` at a non-idempotent
                                     target)
completion                           entry written done when it is written, pending
                                     and holds the completion's own outstanding
                                     index; response queued
===================================  ================================================

W holds only when it must queue a response and the response queue is full.

F starts the window RAM read for every request copy it looks at and for the
completion at the head of the table, at the entry of the completion's own
source and sequence number. A completion whose entry has since been taken by
a newer execution, or skipped by a base, sends its response and leaves the
entry alone. Matching on the sequence number alone would let a write held at
the slave for a whole sequence lap complete a newer execution's entry.

Outstanding table
-----------------

The table has 32 entries, one for each transaction issued to the slave, reads
and writes together. The window's info field holds an index, which sets the
size. An entry keeps the response context (source, tag, sequence number, QoS,
AXI ID, piece fields, critical bit, algorithm and tick of the executed copy,
re-executed flag) and the parked fields.

An entry is allocated by F or, for a re-execution, by W. The table applies
the allocation in the next cycle, which keeps the filter's decision off its
enables, and leaves the entry out of the free pick meanwhile. Nothing can
address the entry in that cycle, because its request has not left the NI
yet. A slave reset that begins in that cycle clears the request from its
queue, so the entry then starts done with SLVERR. It is done when its B
arrives, when the last beat of its read is in the assembly buffer, or when the
slave is reset. F then picks it as a completion, the oldest done entry first
by the age matrix, because an initiator holds new pieces to this target
while its oldest one is unanswered. The pick is registered a cycle behind
the done bits. A write entry is freed when W
answers it. A read entry stays until the injector has copied its data out.

The slave answers one ID in issue order, and reads may interleave between IDs.
A B or R beat therefore belongs to the oldest entry of its ID and channel that
still waits. For B it is found with an age matrix over the entries. An R beat
feeds the beat placement and the assembly buffer in the cycle it is matched,
so the oldest waiting read of every ID is kept in a register, built from the
state of the next cycle with a matrix of the older entries of the same ID,
and a beat needs only its ID comparison.

A broken slave, or one reset on its own side without the fabric knowing, can
send a B or an R beat that no entry waits for: an unknown ID, a B for an ID
with only reads outstanding, or a beat after the last one of its burst. Such a
response is taken like any other, then dropped. It completes no entry, is
never placed in the assembly buffer and never leads to a response packet. It
is reported as ``unexpected_rsp``, a slave protocol error, one event for each
B and each R beat.

The crossing flags every response whose ID has no request open at the slave
(``b_stray_i``, ``r_stray_i``). An entry of that ID may still wait for the
slave while its request sits in the crossing, and the match by ID alone would
complete it. A flagged response therefore never reaches the table or the beat
placement and is reported as ``unexpected_rsp`` like one that no entry waits
for.

AXI master side
---------------

=================  ========  =================================================
Queue              Depth     Holds
=================  ========  =================================================
AR                 4         AR of executions and re-executions
write              2 jobs    AW and all data flits of a piece
=================  ========  =================================================

A write job holds its whole piece, so AW always leaves with every W beat at
hand. W beats follow their AW in job order.

B and R are taken in every cycle out of reset, each through one register. R
beats are placed into the read assembly buffer (``tmw_ram_1r1w``, 128 rows of
128 bits, four rows per entry). A beat carries the byte lanes of its AxSIZE
container from the beat address on, so the first beat of an unaligned piece
leaves out the bytes below its address, and every other lane of the bus is
ignored.

Bytes of a response data flit that no beat carries are zero. The assembly
rows are reused without being cleared, and a stale byte would hand an earlier
response, possibly of another initiator, to this one. Each entry therefore
keeps one bit per data flit that says whether a beat has reached it:

* The first beat that reaches a row writes it whole, with its own lanes and
  zeros elsewhere. It needs no read.
* A later beat into the same row is merged: the row is read in one cycle and
  written in the next, with the last row written kept in a bypass register
  for a beat that follows at once.

Only narrow INCR and WRAP pieces merge, and a WRAP piece that comes back to
its first row merges there. The read port serves the merge first and the
injector in every other cycle. The injector asserts that no flit leaves with
an unknown bit.

The beat state of an entry also holds the data flit and the merge bit of its
next beat. Both are worked out when the beat before it is placed, and the
first beat of every piece shape goes to flit 0 without a merge. A matched
beat therefore only selects them on its way to the read port. The merge read
is not held back in the first cycle of a slave reset, because only the write
that follows it must be, and such a read costs the injector one cycle.

The status of a read response is the first SLVERR or DECERR among its beats,
otherwise EXOKAY when every beat was EXOKAY, otherwise OKAY.

Responses
---------

Every answer swaps source and destination and copies tag, sequence number,
QoS, critical bit, AXI ID and piece fields from the request. ``base_offset``
is zero.

===============  ===============  ===============  ==============  ==================
Answer           ``send_tick``    copy algorithm   attempt         paths
===============  ===============  ===============  ==============  ==================
slave response   executed copy    executed copy    re-executed     both when critical
parked response  parked resend    parked resend    re-executed     both
cached write     resend           resend           0               both when critical
SLVERR           copy answered    copy answered    0               both when critical
NACK             copy answered    copy answered    0               one
sync ack         sync             sync             0               one
===============  ===============  ===============  ==============  ==================

A read response carries the data flits of its piece. A read that ended in a
slave reset, a refused resend and a read refused during a slave reset are
answered SLVERR without data flits.

A single copy takes the algorithm opposite to the copy answered, or the copy's
own when this router's domain registers rule the opposite out. A response on
both paths sends one copy on each algorithm that is reachable. The response of
an unreachable NACK is sent from this tile with its source field set to the
request's destination, so the initiator matches it to its slot.

The injector copies a response with data from the assembly buffer into one of
two staging buffers, one row a cycle, and runs the CRC over the head and the
rows as they come. The other buffer is sent meanwhile. Routes are taken from
the route unit at the head of each copy. A response with no path is dropped
(``unreachable``), and so is a second copy whose path was lost after the
first was sent.

Resets
------

* Fabric reset: all state is cleared. The window written bits clear, so the
  window RAM contents are ignored. In the round that follows, the crossing
  holds AW, W and AR ready low, and the NI keeps its requests on offer.
* Slave reset (``slave_reset_i``): every entry that still waits for the slave
  is done with SLVERR, the AR and write queues and the R pipeline are cleared,
  and no request is issued. Copies that arrive are answered as the F and W
  tables say, with SLVERR in place of an execution. B and R offered by the
  crossing are taken and dropped. Issue starts again in the first cycle after
  the reset.
* Local router dead (``local_dead_i``): the request buffers are emptied and
  take nothing. The slots they free and a flit that arrives meanwhile are
  returned as credits, one a cycle per VC, because the router counts its
  credits through a kill (Router note, "Local port"). The injector drops
  every response it would send (``unreachable``). Its counter keeps counting
  as well: the flit on offer when the router dies gets its credit back, and
  the place of the tail that closes an open packet is given up, or owed
  when no credit is left. The filter and the AXI side run
  on, so the results are recorded in the window and a resend after the restore
  is answered from it.

Events
------

=====================  =====================================================
Field                  Raised for
=====================  =====================================================
``crc_drop``           bad verdict, foreign instance, wrong destination,
                       a sync ejected here as unreachable, a flit outside
                       a packet, a packet in each buffer emptied by a dead
                       router
``stale_drop``         expired, window entry not owned by a write
``late_drop``          stale, window entry not owned by a read, next but
                       past the answer span
``dup_drop``           second copy (window, attempt 0)
``nack``               every NACK queued
``unreachable``        NACK unreachable, response dropped without a path
``slverr``             SLVERR made here (slave reset, refused resend)
``non_idempotent``     resent read refused at a non-idempotent target
``unexpected_rsp``     B or R beat from the slave that no entry waits for,
                       or that the crossing flagged
=====================  =====================================================

A late drop is a copy that the protocol expects to drop in normal
operation: the copy of a read that its repeat left behind, any copy older
than the window, or a copy that arrives too late to be answered in time.
It is counted apart from ``stale_drop`` so that it raises no error.

Drops in F are registered once more before the merge, so they leave two
cycles after the copy, and every other event one cycle after it.

Two sources can raise one kind in the same cycle: ``stale_drop`` and
``late_drop`` (F and W), ``unreachable`` (W and the injector) and
``unexpected_rsp`` (B and R). Both are reported in that cycle, the second as
the kind's bit in ``second``, so the error manager adds two. ``crc_drop``
can have three sources, F and each of the two request buffers, which a dead
local router flushes in one cycle. At most two are reported in a cycle, and
a third is carried in a small count and reported in a later cycle, so no
drop is lost. ``seq`` and ``addr`` are those of the first event of the cycle, and
for an unexpected response they are its AXI ID and zero.

Memories
--------

=================  ==================  ======================================
Memory             Size                Kind
=================  ==================  ======================================
window             512 x 20 bits       ``tmw_ram_1r1w``
read assembly      128 x 128 bits      ``tmw_ram_1r1w``
request buffers    2 x 6 flits         flops
write queue        2 pieces            flops
staging            2 packets           flops
outstanding table  32 entries          flops, with a 32 x 32 age matrix and
                                       a 32 x 32 same-ID matrix
=================  ==================  ======================================

Verification
------------

The unit testbench in ``dv/unit/tgt_ni`` drives request packets built with its
own CRC and checks the AXI port and the response packets against an
independent model of the window table, written from the protocol note. Every
byte of a read data flit is compared, and a byte that no beat carried must be
zero. The model runs when a copy is queued. The stimulus keeps its order
valid: the slave model offers no answer while a copy of the same sequence
number waits in the NI, and no copy of a sequence number is queued between
the slave's answer and the response it causes. The slave model adds random latency,
backpressure and read interleaving between IDs. Routes are checked against
the routing reference model. The router model takes no flit while the
router is dead, keeps its flits through a kill and returns their credits,
closes a cut response packet with a tail of its own, and counts the credits
of the local output through a kill (Router note, "Local port").

============================  ====================================================
Test                          Checks
============================  ====================================================
``tgt_basic``                 piece shapes (INCR, FIXED, WRAP, narrow, critical);
                              AR one cycle after a read at idle
``tgt_narrow``                narrow and unaligned reads of every burst type, each
                              into rows that a full read has just filled
``tgt_sync``                  syncs dropped, acknowledged ahead of and behind
                              ``expected``; a resend a whole lap back after
                              syncs that cleared its entry
``tgt_completion_after_lap``  a write held at the slave for a whole sequence lap
                              completes after a newer write took its entry
``tgt_reexec_no_entry``       a read resend waits in F while all 32 entries are
                              held at the slave, and completions pass it
``tgt_repeat_overtakes``      the original copy of a repeated read arrives after
                              the repeat executed
``tgt_repeat_give_up``        the late resend of a read whose sequence number a
                              base skipped
``tgt_window``                every row of the copy table on one source; window
                              floor and lifetime at their exact boundaries; an
                              entry taken over by a newer sequence number
``tgt_dr4``                   resends while the slave holds the answer: parked,
                              answered once on both paths with the slave's status;
                              cached answers after; read re-executed or refused
``tgt_stall_expiry``          a copy at the head of F expires while F stalls
``tgt_age_wrap``              a read held at the head of F for AR room while the
                              slave takes no AR for a tick period and 100
                              cycles: dropped within the lifetime, never issued
``tgt_slave_reset``           SLVERR for requests at the slave and arriving during
                              the reset; B taken across the reset edge; requests in
                              the first cycles after it; a one-cycle reset in the
                              cycle the table takes a new entry
``tgt_local_dead``            a cut packet dropped, a response dropped, the resend
                              answered from the cache after
``tgt_local_revive``          twelve kills while the router's VC holds responses,
                              every other one inside a response packet and
                              every fourth with the VC full, kept 3 to 30
                              cycles and up to 20 cycles past the revival: no
                              flit beyond the free places, all six credits
                              back at the end, one ``unreachable`` for each
                              response dropped, less those whose tail was on
                              offer at the kill
``tgt_route``                 response paths with dead links and an isolated
                              router
``tgt_random*``               several sources, every kind of copy, random slave
``tgt_crc_pairs``             60 bad packets on one VC and 60 flits outside a
                              packet on the other, with at least 16 cycles that
                              carry two CRC drops
``tgt_late_drop``             a read and a write whose window entries never
                              executed, a copy older than the window and an
                              expired copy, late and stale drops counted apart
``tgt_unexpected_rsp``        120 B and R beats with an ID that no request
                              carries, alone and in the same cycles, while a read
                              waits at the slave in the first entry and around
                              new requests; all dropped and counted, every real
                              response intact
``tgt_flagged_rsp``           60 flagged B and R beats with the ID of a write
                              and a read held at the slave, then of a write and
                              a read that wait in the NI while the slave takes
                              no request; all counted, none completes those
                              requests, which end later with their own data
``tgt_allowance``             lifetime 600 and allowance 200: reads one tick
                              inside and at the answer span (exact, at idle),
                              writes 20 inside and 5 past it; late first
                              copies dropped and their resends executed once;
                              a late resend of a recorded write answered from
                              the cache; a critical read whose late first copy
                              is dropped and whose second copy executes, and
                              one whose late second copy is a duplicate; a
                              late resend parked; late poisoned and early
                              copies NACKed; a first copy and resend both late,
                              skipped by a later base; a late resend of a done
                              read executed again or refused; a late copy
                              during a slave reset dropped and executed after
                              it
``tgt_flush_pair``            a dead local router flushes a part packet in each
                              request buffer in one cycle: two CRC drops
``tgt_rsp_queue_full``        twenty reads of one source while the router takes
                              no response: all reach the slave
``tgt_cpl_order``             reads held at the slave are released after younger
                              reads have finished behind them while no response
                              leaves: the held reads leave together, with no
                              younger response between
============================  ====================================================

The model counts every event of the unit, and each test compares the counts
of the unit's events with it. Outside ``tgt_late_drop`` the late and stale
drops are compared as one sum.

Each test runs on tile 6 (idempotent) and, with the ``_nonidem`` name, on tile
5 (non-idempotent). Every check also runs in Verilator.

Timing
------

``make synth TOP=tmw_tgt_ni`` synthesizes the NI at the ASAP7 slow corner
against the team's constraints, which put 40 % of the period on every input.
On the RTL of commit f84d0f2 every path meets the fabric clock, with 206.6
ps of slack at the worst one, from ``slave_reset_i`` into the read table.
Commit a263744 had given 120.0 ps with an AR offered to the crossing in the
cycle of its issue, which put ARVALID behind F's decision. That change was
taken out again (Clock and width conversion note, Target port slices). On
commit 07fbeea the worst path had 107.8 ps and ran from the front select of
a request buffer through the class of stage F into the write queue's job
count. On commit 6b3e8ab, which adds the oldest-first completion pick and
the completion offer rule, every path meets with 85.6 ps at the worst one,
from ``inj_ready_i`` into the output register of the response sender, a
path that commit does not change. The full top has run about 200 ps worse
than this block, so the block is held to a margin of about 150 ps, and the
run of commit 6b3e8ab misses that margin.

Synthesis results of this block vary from run to run by more than the
change they are meant to judge. On the RTL before the answer span (commit
7b0b6ae) one run gave -186.6 ps on the filter path into the expected update
register, and one run of commit 507f914, with the answer span but with the
expected update still taken from the fate, gave +33.3 ps on the R capture
path into the beat state. The two halves of commit 6b3e8ab, each on its
own, gave 242.6 ps (the offer rule) and 133.5 ps (the pick), on paths that
neither touches. Each figure is from a single run. The expected
update is now selected from the class bits, off the fate priority, which
the assertions ``a_applies_fate`` and ``a_advances_fate`` tie to the fate.

The structure behind that figure:

* the next beat's flit and merge bit are kept per entry (above), so the
  flit arithmetic lies between the match and the beat state only, and not
  ahead of the assembly buffer's read port and its 128-bit hold enable,
* the table gives the matched entry one-hot as well, and the beat state is
  selected and written with it,
* the table compares the ID of an R beat with its entries a cycle ahead,
  from the ID that the capture register will hold after the edge and the IDs
  as that edge leaves them, so the match of a beat starts from one flop per
  entry,
* the request buffers select their front packet with a one-hot copy of the
  read pointer, so the header that F classifies passes no pointer decode,
* W finds whether a base clear covers its own index from the distance to the
  start of the cleared run. The rotated clear mask only updates the written
  bits, so it stays off W's decision and off the stall that F waits for,
* both differences to ``expected`` form their carries by a parallel prefix,
  and their zero tests compare the operands beside them, because
  ``expected`` arrives late through the front select and the source lookup,
* the update of ``expected`` is selected from registered candidates in the
  cycle after F, on the data side of the source lookup.

Open items
----------

* The constraints give the local output of the router (``ej_i``, and
  ``local_out_i`` of the tile) 40% of the period as input delay. The router
  drives it straight from the output register of its local port, about 100
  ps after the clock edge (``report_checks`` on the netlist of ``make synth
  TOP=tmw_router``, not a make target), so that budget is pessimistic by
  about 800 ps.
* Copies behind the head of a request VC are age-checked only when they reach
  the head. A VC holds at most six flits, and each of them reaches the head
  within one lifetime of arriving, which the wait bound of the protocol note
  ("Widths and lifetime") allows for.
* A copy that waits at the head of F for the slave, and passes the answer
  span while it waits, is dropped and costs its slot one timeout. Under a
  congested target both attempts of a slot can be dropped this way, and the
  slot then ends with SLVERR although nothing executed.
* The answer allowance covers only the time after F. A response that is
  held longer than the allowance (a slave slower than the budget of the
  protocol note) still reaches its initiator expired.
* Events leave one or two cycles late.
* A response whose last flit is on offer to the router when the router dies
  is lost without an ``unreachable`` event, because its staging buffer was
  freed when that flit was loaded (``tgt_local_revive`` allows for it).
* No test reaches the second copy of a response that loses its path after
  the first copy left, nor a write whose last data flit is poisoned into a
  shorter packet than its header describes.
* No formal proof covers this unit.
