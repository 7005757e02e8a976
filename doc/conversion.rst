Clock and width conversion
==========================

Every tile converts its two AXI4 ports between the endpoint clock and the fabric
clock, and between the port width and the internal 128-bit AXI. Both chains sit
in ``tmw_tile``. The routers are not part of the tile: ``tmw_noc`` instantiates
``tmw_mesh``, which holds every link as a plain named net in one place, and the
tiles around it hold only the network interfaces and the conversion.

.. list-table::
   :header-rows: 1

   * - side
     - chain
   * - initiator
     - master, width converter (endpoint clock), ``tmw_axi_cdc`` initiator flavour,
       ``tmw_ini_ni`` (fabric clock)
   * - target
     - ``tmw_tgt_ni`` (fabric clock), ``tmw_axi_cdc`` target flavour, width
       converter (endpoint clock), slave

A 64-bit port uses ``tmw_axi_upsize`` on the initiator side and
``tmw_axi_downsize`` on the target side. A 256-bit port uses the downsizer on
the initiator side and the upsizer on the target side. A 128-bit port has no
converter.

Asynchronous FIFO
-----------------

``tmw_cdc_fifo`` carries one channel. The write pointer and the read pointer
are gray coded and cross through ``tmw_sync``. The storage is a flop array
written in the source clock and read by the destination. Every FIFO of the
crossing is 8 entries deep.

The free entry at the write pointer is written on every source edge while the
FIFO has room, and a push only moves the pointer past it. The write enables of
the storage therefore start from the pointer and the full compare and do not
wait for the valid of the source, which at the W FIFO of the target flavour
comes out of the run arithmetic. The entry is hidden from the destination
until the pointer that the destination sees has moved, and when the FIFO is full the entry at the
pointer is the oldest one, which is not written.

Publishing an entry
~~~~~~~~~~~~~~~~~~~

The storage and the write pointer have no reset. When a reset of the source
side asserts inside the setup and hold window of an edge that pushes an entry,
the request flag of the handshake and the registers that drive valid and data
clear at once, while each bit of the entry and of the write pointer settles on
its own. Such an entry must never reach the destination. The parameter
``StagedPublish`` selects how the write pointer is published:

.. list-table::
   :header-rows: 1

   * - shape
     - FIFOs of the crossing
     - gray pointer seen by the destination
   * - staged (``StagedPublish = 1``, the default)
     - B, R
     - loaded from the write pointer at every source edge while the request
       flag is low, so it moves one edge after the push
   * - direct (``StagedPublish = 0``)
     - AW, W, AR
     - moves at the edge of the push

In the staged shape the reset sets the request flag at once, so the pointer
seen by the destination stops before the entry that the reset may have cut,
and the round of the reset clears both pointers. An entry written at an
earlier edge is published whole or not at all, because its publication
changes one bit of the gray pointer. The full compare uses the write pointer,
so an entry that is written but not yet published is never overwritten. The
FIFO still takes one entry per source cycle, and a B or R entry is offered one
source cycle later than it would be in the direct shape.

The request FIFOs keep the direct shape, because the AR path has no cycle to
spare (section Crossing latency). A request cut by a reset of its source side
may be published there, but the far side of the crossing never offers it. In
the initiator flavour the fabric side holds its requests with its down flag,
which passes through a two-flop synchronizer from the endpoint reset and rises
at the same fabric edge at which the synchronized write pointer can first
show the entry, and then drops them. In the target flavour the endpoint side
gates its requests with the fabric reset at once and drops them in its drain.

Depth
~~~~~

The depth covers the pointer round trip at full rate. A push is seen by the
reader after at most three of its edges, and in the staged shape after one
source edge more. The freed entry is seen by the writer after at most three of
its edges. One entry of a request FIFO therefore returns after
3 x 1.876 ns + 3 x 2.604 ns = 13.4 ns, and one of a response FIFO written on
the fabric clock, the longest case, after 4 x 2.604 ns + 3 x 1.876 ns =
16.0 ns. The slower side moves 5.2 and 6.2 entries in these times at 384 MHz,
so 8 entries keep both directions at one entry per cycle of the slower clock.
The unit test measures this rate in both shapes.

Head register
~~~~~~~~~~~~~

The AW, W and AR FIFOs of the target flavour offer their head entry from a
register, which leaves the endpoint cycle to the converter and the port. On W
the strobes of each beat are still cut from the run at the head (section
Target flavour), and with the register that sum and lane mask start from flops
rather than from the read multiplexer of the storage. The register loads the
entry at the next read pointer on every edge. An entry is
offered only from the edge at which its synchronized write pointer arrives, and
its storage was written at least one destination cycle before that edge, so the
register already holds it and the crossing takes no extra cycle.

Crossing latency
~~~~~~~~~~~~~~~~

A request taken on the endpoint edge E0 is offered to the fabric after the
second fabric edge that follows, and the network interface takes it on the
third. The AR crossing into the fabric therefore takes between 2 and 3 fabric
cycles, within the 3 cycles of the zero-load budget of the architecture note
(section Router pipeline).

A request pushed by the target interface on fabric edge F0 is offered by the
crossing after the second endpoint edge that follows, between 1 and 2 endpoint
cycles (0.72 to 1.44 fabric cycles) after F0. The register slice of the target
port (section Target port slices) offers it to the slave one endpoint cycle
later, between 1.44 and 2.16 fabric cycles after F0, and the slave takes it
one endpoint cycle after that. The budget allows 2 fabric cycles, so the
request reaches the port up to 0.16 fabric cycles late when the two clocks
line up badly. The target interface pushes a read at zero load at the edge
that ends the cycle of its request on the local output, within its own step
of 1 cycle. These figures are worked out from the synchronizer depth.
``top_latency_y0`` to ``_y3`` measure the whole path of every pair over a grid of clock phases.

The B and R FIFOs are staged (section Publishing an entry), so a response
takes one cycle of its source clock more than these figures give for a request.
In the target flavour a response also waits one endpoint cycle in the
register where its ID is looked up (section Target flavour).

Reset handshake
~~~~~~~~~~~~~~~

The FIFO is reset as a whole. A reset of either side reaches the other through
a request and an acknowledge, both pointers are cleared, and each side holds
valid and ready low until the round is over.

* A reset sets the owed-round flag of its side at once, and the request line
  follows it at the next edge, even while the reset is still asserted. The
  peer acknowledges and stays isolated through the whole reset.
* The side clears its pointers and drops its request only once its reset is
  released, so a reset makes exactly one round and the peer cannot come up
  between the reset and its round.
* A new request waits until the peer has dropped the acknowledge of the last
  round, so every round ends on a fresh acknowledge.
* The pointers have no asynchronous reset. A side clears its own pointers only
  while the other side is isolated, so a synchronizer never sees a pointer
  jump that its side still acts on.
* The request line, acknowledge and wait flags of a side are reset only when
  both sides are in reset (power-up). A reset of one side alone must not cut a
  round that the peer is in.
* The acknowledge drops only after the request was seen low in two
  consecutive cycles, because the requester clears its pointers in the cycle
  its request falls and their synchronized copy may settle one cycle later.
* The destination never withdraws an entry it offers. While an offered entry
  has not been taken, or while ``dst_hold_i`` is high, it does not
  acknowledge a request.

One round after a reset of the source side:

.. list-table::
   :header-rows: 1

   * - step
     - source
     - destination
   * - 1
     - reset asserted, round owed, side down, request raised at the next edge
     - running, may still pop entries published before the reset
   * - 2
     -
     - request seen after two edges, acknowledge raised, side down, read
       pointer cleared
   * - 3
     - reset released
     -
   * - 4
     - acknowledge seen, write pointer cleared, request dropped
     -
   * - 5
     -
     - request seen low twice, acknowledge dropped, side up
   * - 6
     - acknowledge seen low after two edges, side up
     -

Steps 2 and 3 may come in either order. A reset of the destination side runs
the same round with the roles swapped. A reset of both sides runs two rounds,
one for each.

Crossing of one AXI port
------------------------

``tmw_axi_cdc`` holds five FIFOs (AW, W, AR, B, R). Its port side is where the
master is and its far side leads to the slave. The initiator flavour has the
port side on the endpoint clock and the target flavour has it on the fabric
clock.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``slv_req_i``, ``slv_rsp_o``
     - slave port
     - AXI from the master
   * - ``mst_req_o``, ``mst_rsp_i``
     - master port
     - AXI toward the slave
   * - ``slv_down_o``
     - output, port clock
     - either side is in reset, or a FIFO half of the port side has not yet
       finished the round that followed
   * - ``slv_aw_cont_i``, ``slv_ar_cont_i``
     - input, port clock
     - the address on offer continues a burst that a width converter splits
       (initiator flavour)
   * - ``slv_far_reset_o``
     - output, port clock
     - the far side was reset, and the port side is not up again since
   * - ``slv_open_o``
     - output, port clock
     - the port side takes new requests now: the far side is out of reset, the
       port side is up and, in the initiator flavour, not in flush
   * - ``slv_b_stray_o``, ``slv_r_stray_o``
     - output, port clock
     - the B or R beat on offer matched no request open at the slave (target
       flavour, low in the initiator flavour)
   * - ``mst_down_o``
     - output, far clock
     - the same as ``slv_down_o`` for the far side
   * - ``mst_open_o``
     - output, far clock
     - the far side offers new requests now: the port side is out of reset and
       the far side is up and, in the target flavour, not in drain. It falls
       together with a reset of the port side

A side learns of a reset of the far side through a reset synchronizer, which
stretches a short pulse over two edges, and then a two-flop synchronizer, so
its down flag rises on an edge of its own clock two or three cycles after the
far reset. A FIFO half on the side that was not reset goes down only when the
round reaches it, so each side also keeps its flag up until every one of its
five FIFO halves has been seen down after the reset and is up again. Without
this a side could report up, and take requests, while the round of a FIFO of
the other side was still on its way.

The flags are not raised asynchronously, because the interfaces and the
crossing use them as synchronous inputs of many flops. The handshakes of the
ports stop earlier, as described below.

Reset of the far side at the ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The output of the far reset synchronizer of each side falls together with the
far reset and rises on an edge of its own clock two edges after the release.
The crossing gates these handshakes with it, so they stop from the first edge
at which the far reset is asserted:

.. list-table::
   :header-rows: 1

   * - flavour and side
     - far reset
     - gated signals
   * - initiator, endpoint side
     - fabric
     - AWREADY, WREADY and ARREADY toward the master
   * - initiator, fabric side
     - endpoint
     - BREADY and RREADY toward ``tmw_ini_ni``
   * - target, fabric side
     - endpoint
     - AWREADY, WREADY and ARREADY toward ``tmw_tgt_ni``
   * - target, endpoint side
     - fabric
     - AWVALID and ARVALID of a request not yet on offer

The push of the FIFO behind each gated ready takes the same gate, so the FIFO
and the peer see the same handshake. The down flag follows two or three cycles
later and takes over, and the gate opens again before the flag falls.

A handshake is decided at a clock edge, so a ready that falls between two
edges only removes the handshake at the next one, which AXI allows at any
time. A valid is different, because AXI forbids withdrawing it. We therefore
gate only a valid that no edge has sampled: a request on offer at the last
edge is not gated and stays until it is taken, and a valid that rose at the
last edge falls before the next. That valid faces the address slices of the
port, not the slave (section Target port slices), so at the slave an address
whose valid is up when the reset arrives stays until it is taken.
This holds only because the far side is then in reset and the near side is
held, first by the gate and then by its down flag, so no new request can rise
in its place.

The remaining hazard is metastability. The far reset is asynchronous to the
port clock, and when it falls inside the setup and hold window of an edge
while valid and the gated signal are both high, the flops at the two ends of
the handshake can resolve it differently. The FIFO pointer on the near side is
harmless, because the reset round clears it while its peer is isolated. The
bookkeeping of the crossing and the peer's own state are not: the master can
see a request taken that the crossing never counted, and then waits for a
response that never comes, or the crossing counts one that the master never
sent and ends it with an extra SLVERR. The window is the setup and hold window
of the flops, a small fraction of the 1.876 ns endpoint period, and it opens at
most once per far reset. The simulation models resolve every edge cleanly, so
no test exercises it.

In a tile, ``mst_down_o`` of the initiator crossing is ``ep_reset_i`` of
``tmw_ini_ni``, ``slv_open_o`` of the initiator crossing is ``narrow_open_i``
of the downsizer of a 256-bit initiator port, and ``slv_far_reset_o`` of the
target crossing is ``slave_reset_i`` of ``tmw_tgt_ni``. The target interface
therefore sees an endpoint reset but not the round that follows a fabric
reset, in which the crossing simply takes no request for a few cycles.
``mst_open_o`` of the target crossing is ``open_i`` of the target port slices
(section Target port slices).

Initiator flavour
~~~~~~~~~~~~~~~~~

The endpoint side counts every accepted transaction until its response leaves.
Writes are counted per ID. Reads are kept per ID in order with their burst
length, because a completion must end each burst with RLAST on its last beat.
At most 48 reads and 48 writes are open, which covers the 32 slots of the
initiator interface and the entries of the FIFOs. Write data is taken only for
a write whose address was accepted, so the side always knows which beats are
still owed.

When the endpoint side goes down, the side enters flush:

* no new address is taken, from the first endpoint edge of a fabric reset,
* write data still owed is taken and dropped once the fabric reset is
  released,
* responses offered by the B and R FIFOs before they went down are still
  delivered,
* once the B FIFO is down and no data is owed, every open write ends with one
  B of SLVERR,
* once the R FIFO is down, every open read ends with SLVERR beats up to and
  including RLAST.

Flush ends when the side is up and nothing is open. Exactly one response
leaves for every accepted transaction. The ID of the next completion made here
is chosen a cycle ahead, so these completions leave one burst every second
cycle at most, and a read leaves the table a cycle after its last beat. Both
keep the search over open IDs and the table lookup out of the response path.

The handshakes of the port arrive after the input budget of the port (and
after the upsizer of a 64-bit port), so they only select among values formed
from registers. Each count of open writes, the total and the count of owed
data take their value plus one, minus one or unchanged, and each ID lane
updates by the ID of the response on offer, which comes from the FIFO or the
completion register, gated by the ready of the port.

The read table takes its push into a register and enters it in the next
cycle, because the read address comes straight from the port (or through the
upsizer) and would otherwise reach the lanes in the cycle it arrives. A
response needs the fabric round trip, so it never meets a staged entry. A
completion made here is armed only from an entry already in its lane, and the
flush still waits for a staged one. The pop of a read that has ended takes its
lane from a register of its own, beside the register that selects the head,
so the pop logic of the table and the head select load different flops.

A 256-bit initiator port has its downsizer in front of the crossing, and a
fabric reset may fall between the pieces of one of its bursts. The downsizer
flags every piece after the first (``aw_cont_o``, ``ar_cont_o``, which drive
``slv_aw_cont_i`` and ``slv_ar_cont_i``). During a flush the endpoint side
takes such pieces as well, owes their data and ends them with SLVERR like the
earlier pieces, and the flush lasts until the last piece has been taken. So
the master sees its burst end with SLVERR, and no piece of it reaches the
fabric after the reset.

The fabric side offers requests only while it is up, because the initiator
interface takes nothing while ``ep_reset_i`` is high. After an endpoint reset
the requests still queued on the fabric side are taken and dropped, so they
cannot block the reset round, and one that was on offer is withdrawn with
them. After a fabric reset alone the queued requests are newer than the reset,
and they wait until the side is up.

Target flavour
~~~~~~~~~~~~~~

A write address leaves toward the slave only when the W FIFO holds all data of
that burst beside the data still owed to earlier bursts. A 64-byte piece of
narrow beats has up to 64 beats (INCR at one byte), more than the FIFO holds, so
write data crosses in runs rather than in beats. A run is a row of the 128-bit
bus with the data and strobes of the consecutive beats of one burst that fall
in that row, at rising addresses. Each run entry also carries the beat size,
the row offset of its first beat and its beat count. The endpoint side sends
one beat per cycle from a run, with the strobes of the run cut to the lanes of
that beat, so every beat reaches the slave with the strobes and strobed bytes
that the target interface sent. Unstrobed lanes may carry bytes of other beats
of the run.

.. list-table::
   :header-rows: 1

   * - piece shape
     - runs
   * - FIXED
     - one per beat (at most 4)
   * - INCR
     - one per row touched (at most 4)
   * - WRAP within one row
     - 1, or 2 when the burst starts above the wrap base
   * - WRAP over several rows
     - one per row, plus 1 when the first beat is not at the start of its row
       (at most 5)

The port side takes write data only for an address it holds, and it keeps up to
two addresses. It packs the beats, and the address crosses together with the
last run of its burst and the run count, so the endpoint side compares the W
FIFO level with the runs it owes. The runs of one burst must fit the W FIFO
(8 entries), which every piece of the target interface does.

The endpoint side counts the reads and writes open at the slave, per channel
and ID. Each channel has 32 lanes in a ``tmw_open_ids`` instance, and a lane
holds one open ID with its count. The port slices keep their lanes in the same
module (section Target port slices).
A B, or an R beat with RLAST, closes a request only when a lane of its channel
holds its ID. Every B and R beat is looked up, and one whose ID has no lane of
its channel matches no request. It leaves the counts alone and crosses with a
flag in its FIFO entry (``slv_b_stray_o``, ``slv_r_stray_o``), in a drain too.
The target interface counts a flagged response in ``CNT_TGT_UNEXPECTED_RSP``
and never matches it to a request of its own (Interface note, Responses that
match no request). Without the flag such a response could complete a request
of the same ID that the interface has sent and that still waits in the
crossing, as every new request does during a drain.

* The handshake and ID of each request and response are registered, and the
  lanes are matched and updated a cycle later, which keeps the ID compare off
  the port. The counts therefore fall a cycle after the response.
* A B or R beat waits in a register for that cycle (``tmw_cdc_rsp_hold``, one
  for each channel), so its flag is known when it enters its FIFO. This
  register costs every response one endpoint cycle.
  The port ready looks only at the register and the FIFO, so while a FIFO is
  down in a drain the register takes a response every second cycle, and a
  flagged one waits there until the FIFO is up again.
* The register loads the port on every edge with its ready high, because
  BVALID and RVALID arrive late from the port. An edge with the ready high
  and no response leaves it empty. The payload that the crossing then shows
  toward the target interface while its valid is low is that of the last
  edge, and no rule of the interface reads it.
* A request with an ID that has no lane is offered only while three lanes of
  its channel are free, because up to three issues are not yet in the lanes
  that the free count sees. The 32 lanes let 30 IDs per channel be open at
  once, against the 32 requests that a target interface holds, and more
  requests of an open ID need no lane.
* The room flag is registered from the lanes of the cycle. Their free lanes
  are added in a tree of counts that stop at three, five levels deep for 32
  lanes, rather than in a chain of 32 increments.
* The lowest free lane and each count plus and minus one are worked out from
  registers, and the ID matches of the cycle only select among them. A free
  lane that a new ID takes only sets its count to one, so the match of the new
  ID against every lane reaches no adder.

When the endpoint side goes down, the side enters drain:

* an address already offered stays offered until it is taken,
* the bursts already issued are finished, because the W FIFO keeps its entries
  while data is owed,
* responses of the slave are taken and dropped, except one that matches no
  request, which crosses flagged once its FIFO is up,
* no new request leaves, from the first endpoint edge of a fabric reset,
* after a fabric reset, requests still queued on the endpoint side and the
  write data of writes not issued are taken and dropped, so they cannot block
  the reset round.

Drain ends when the side is up and the slave has answered every request. Note
that the count of requests open at the slave lives in the endpoint domain, so
a fabric reset does not lose it.

Rules for the network interfaces
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The initiator crossing withdraws its requests when ``ep_reset_i`` rises, so
``tmw_ini_ni`` may hold its ready signals low while that flag is high. Toward
``tmw_tgt_ni`` the crossing offers B and R entries, and an entry offered before
a reset stays offered until it is taken, as AXI requires. The target interface
must therefore keep taking responses while ``slave_reset_i`` is high and drop
them where it has already answered the transaction. An interface that holds
BREADY or RREADY low in that state stops the reset round. A flagged response
must never complete a request of the interface.

Width converters
----------------

Both converters keep the AXI ID and pass AxCACHE, AxPROT, AxQOS and AxUSER
unchanged. Same-ID order holds because every queue inside is kept per ID in
order.

Upsizer
~~~~~~~

``tmw_axi_upsize`` takes a narrow master to a wide slave. On a 64-bit initiator
port it sits between the master and the crossing, and on a 256-bit target port
(the four memory targets) between the crossing and the slave.

Packing is set by the parameter ``PackBytes``, whose default of 0 turns it
off. It serves the memory targets, whose upsizer is meant to run with 64 bytes
(one piece). At a 64-bit initiator port it would only add logic to the address
path from the port, which has no time to spare. The width test runs both
upsizers with 64 bytes.

A modifiable INCR burst (AxCACHE bit 1 set) that is not exclusive is packed
when the wide rows that it touches span at most 64 bytes (``PackBytes``, one
piece). It keeps its address and leaves at the wide size, in one beat for every
wide row from the row of its first byte to the row of its last. The limit keeps
every request of a target port within one piece, as the specification
requires, and bounds the gather buffer.

Whether a burst packs is tested for every narrow size at once, each with its
shifts fixed, and the size picks the result, so the valid of a burst that is
not packed waits for a short compare and not for the length arithmetic.

The narrow beats of a packed write gather by row in a buffer of 64 bytes with
their strobes. The write address waits in a register until the last narrow
beat has arrived and then leaves, and the wide beats follow it without a gap,
because a target port issues AW only with all W beats at hand. Later writes
wait behind it, so AW and W keep their order. A packed write that was taken
before a fabric reset still leaves after it, and the port slice behind the
upsizer cuts it (section Target port slices). Read data comes back in wide
beats and leaves as the narrow beats of the burst, each taken from the group of
its address. A wide read may hold bytes around the burst that the master did
not ask for, which AXI allows for a modifiable read.

Every other burst passes with the same address, length, size and burst type,
so each narrow beat is one beat of the wide side. Write data is copied into
every lane group of the wide bus, the strobes are moved to the group of the
beat address, and read data is taken from that group. Exclusive bursts are
never packed, because the exclusive monitor of the slave pairs a read and a
write by their shape.

With packing on, a 64-byte INCR burst reaches a 256-bit memory target in these
beats:

.. list-table::
   :header-rows: 1

   * - burst at the target crossing
     - not modifiable
     - modifiable, start aligned to 32 bytes
     - modifiable, start 16 bytes into a row
   * - 4 beats of 16 bytes
     - 4 beats, half of the strobes each
     - 2 beats, all strobes
     - 4 beats, half of the strobes each (three rows span 96 bytes, so the
       burst is not packed)

The width test computes the beats of every burst at the wider slave from this
rule, independently of the RTL, and checks their sum against the beats that
its slave counts. Its slave also checks that every modifiable INCR burst within
the limit comes in full beats and that the data of a packed write has no gap.

Write beat addresses come from a queue of the accepted write bursts in order.
Read beat addresses come from a per-ID queue of open reads, so the slave may
answer reads of different IDs out of order and interleave their beats. A
register slice sits in front of the read queue. The lane of each wide beat is
looked up as the beat enters the slice and travels with it, as in the
downsizer, so the pop behind the slice starts from a register and not from an
ID compare over the lanes. Whether a narrow read beat ends its wide beat or its
burst is kept per ID a beat ahead, so the pop of the read queue waits for no
address arithmetic.

Write responses pass unchanged. A wide read beat whose ID has neither a lane
nor a staged push in the read queue matches no request. It is marked so as it
enters the slice, leaves as one narrow beat with its own RLAST, and touches
neither the read queue nor the per-ID state. The crossing then flags it
(section Target flavour).

The read queue takes its push into a register and enters it in the next
cycle, because the read address comes from the port and would otherwise reach
every lane of the queue through the ID decode in the cycle it arrives. The
entry is in its lane before the first data beat can leave the slice, which is
two cycles after the address handshake at the earliest, and a beat that enters
the slice in the cycle after the handshake is given the lane that the staged
push will enter. The full flag counts the staged push, so the queue still
holds 48 reads.

The narrow read beats leave through a second register slice, so RREADY of the
port never reaches the pop of the read queue. Read data takes one more
endpoint cycle to the master, and the beat rate stays one per cycle.

The register slices of both converters hold their input ready low while their
reset is asserted and in the first cycle after it, so a target port never
drives BREADY or RREADY high while its endpoint is in reset.

Downsizer
~~~~~~~~~

``tmw_axi_downsize`` takes a wide master to a narrow slave. A burst whose size
fits the narrow bus passes unchanged and each beat keeps its lanes. A wider
burst is carried at the narrow size, and every wide beat becomes the narrow
beats from its address to the end of its size container.

.. list-table::
   :header-rows: 1

   * - wide burst
     - narrow pieces
   * - INCR
     - INCR bursts of at most 256 narrow beats, cut at wide beat boundaries
   * - WRAP, up to 16 narrow beats
     - one WRAP burst with the same wrap boundary
   * - WRAP, more than 16 narrow beats
     - two INCR bursts, from the start to the wrap top and from the wrap base
   * - FIXED
     - one INCR burst per wide beat, over the bytes of that beat

The first piece is issued and the wide address accepted in the same cycle, so a
master that drives its write data only after the address is accepted cannot
stall the later pieces. The responses of the pieces of a write merge into one B
with the worst response. Read beats gather per ID into a wide beat with the
worst response, and RLAST comes with the last wide beat. The slave may reorder
and interleave responses of different IDs.

The merge of piece responses starts from EXOKAY, so a burst carried as one
piece keeps the response of its slave, EXOKAY included. An exclusive burst
that must be cut in several pieces can no longer be exclusive, because no
exclusive monitor can pair the pieces with one reservation. The downsizer ends
it as a failed exclusive:

* A read runs as normal reads without AxLOCK, and the master gets its data
  with OKAY.
* A write never reaches the slave, because AXI forbids a failed exclusive
  write to update memory. The splitter hands the burst over whole, and the
  downsizer takes it once every earlier write has been answered. It then takes
  and drops the write data up to WLAST and answers OKAY with the ID of the
  burst. Later writes wait until that OKAY has left.

The narrow side of a downsizer tells on ``narrow_open_i`` whether it takes new
transfers, and the address and data of a failed exclusive write are taken only
while it does. At a 256-bit initiator port the input is ``slv_open_o`` of the
crossing, so such a write is not taken from the first edge of a fabric reset
until the flush after it has ended, like every other write of the port
(section What each reset does at the ports). Data of a failed write that was
taken before the reset waits through it. Its OKAY may still leave during the
reset, because it does not depend on the fabric. The target downsizer ties the
input high, since its slave shares its reset.

Among the bursts that AXI allows as exclusive (a power of two up to 128 bytes,
aligned to that total, at most 16 beats), only a FIXED burst of more than one
beat wider than the narrow port is cut. Others keep AxLOCK. Waiting for the
earlier writes costs throughput only on this failed case.

Whether a write must be cut follows from the splitter's length arithmetic on
the address as it arrives. An exclusive write therefore waits one cycle on
offer while the test is registered, and only then leaves or is ended here.
This keeps the arithmetic out of the valid and ready of every write, at the
cost of one endpoint cycle on each exclusive write. AXI keeps the address
stable while it is on offer, so the registered test stays true. The ready of
a failed exclusive write is formed from that registered test and the state of
the queues, without AWVALID, because an address seen on offer stays there
until it is taken.

At a 256-bit initiator port (``AwRegister`` set) the downsizer works on a copy
of the wide AW that is registered on every edge, and raises AWREADY only from
the cycle after the address was first seen on offer, when the copy equals it.
AWREADY then comes from registers, so no input of the port reaches it (AWLOCK
reaches the wait of an exclusive write only through the copy), and the input
budget of the port ends at the copy instead of running through the splitter
into the write piece FIFO. A register slice is not used, because it would take
an address ahead, also during a fabric reset when the crossing cannot answer
it, which breaks the reset rules of the port below. The copy costs one
endpoint cycle on every write address of these ports, and addresses are taken
at most every other cycle. A wide beat of full size needs two narrow W beats,
so only writes of one beat of 16 bytes or less are slowed by the address rate.
The target downsizer takes its wide side from the crossing, whose AW FIFO
already offers its head from a register, and has no copy.

The length of the first piece reaches the port in the cycle the address
arrives, so the splitter builds it without a comparator or an adder: an INCR
piece saturates at the most narrow beats, a split WRAP ends its first piece at
the wrap top, and the narrow beats of a partial first wide beat fill the low
bits that the shift leaves free. The piece count of an INCR burst is its
length shifted by the beats of a piece, and the beats left after the first
piece take one subtraction from the length. Whether a read beat ends its wide beat or its
burst, and whether a write response is the last of its burst, is kept per ID a
beat ahead, so the pops of the read and write queues wait for no arithmetic.
Only the busy flag of the splitter waits for the valid of the port. Its other
registers are read only while it is busy, so they load in every idle cycle and
on every piece taken, and the copy of the wide AR follows the port while the
splitter is idle. The port's valid then drives a few flops instead of the
enables of the whole address. The piece is worked out twice, once from the
port and once from the registers of a busy burst, and the busy flag picks the
result, so the fields of the port reach the arithmetic without a select in
front of it.

A narrow beat fills the group of the wide beat that its address selects. The
groups gathered earlier in the same wide beat come from the lane's buffer, and
every other group is zero. Each lane keeps a mask of the groups its buffer
holds for the current wide beat, cleared when the wide beat leaves. A wide
beat therefore never carries data of an earlier read of its ID, neither in
the groups outside a narrow beat nor below an unaligned start.

Which group of a wide R beat takes the narrow beat in the slice is worked out
for every lane from its head copy, its first-beat flag and its address
register, and the slice's lane selects the result beside the lane's buffer.
Selecting the head copy first put the address decode behind the lane
multiplexer, ahead of a select that loads every data bit of the wide port.

The lane of each R and B response is looked up as the response enters its
register slice, and the lane travels with it. The pop behind the slice then
starts from a register and not from an ID compare over the 8 lanes. The lane
of an ID cannot change while a response of that ID is in the slice, because
the lane is held until the last burst of the ID has been answered. Both
queues also take their push into a register as in the upsizer, and the lookup
answers with the lane that a staged push will enter, so a response that
arrives in the cycle after its address still finds its lane.

A B or R beat whose ID has neither a lane nor a staged push in its queue
matches no request. It is marked so in its slice and passes to the wide side
unchanged, an R beat as one wide beat with its own RLAST and its data in one
group. It leaves the queues and the per-ID state alone, and the crossing then
flags it (section Target flavour). Such a B waits in its slice while the OKAY
of a failed exclusive write is on offer.

Both queues pop one cycle after the last beat of a read or the last response
of a write has left. The pop and its lane are registered, so the new head
copy and the lane update start from flops instead of from the slice's lane
select, the last-beat flag and the ready of the wide port. A beat or response
of the lane being popped waits in its slice for that cycle, because the head
copy it needs is loaded at that edge. This costs one endpoint cycle between
two bursts of one ID whose responses follow each other at once, and nothing
between different IDs.

The downsizer tracks reads and writes per ID in 8 lanes. When all lanes are in
use, a new address waits even when its ID has a lane, because the full flag
does not look at the incoming ID and so no path runs from an AXI ID to a ready.
A new address then reaches the slave only after the slave has answered every
request of one ID, so a slave that waits for further requests before it
answers can stall its port for good.

Target port slices
~~~~~~~~~~~~~~~~~~

``tmw_axi_req_slice`` puts a register slice of two entries on each of AW, W
and AR of every target port, behind the downsizer of a 64-bit port, the
upsizer of a 256-bit port, or the crossing of a 128-bit port. AW, AR and
WVALID reach the slave from flops, and the ready signals of the three channels
end at the slices. B and R pass through, apart from the answers to cut requests
described below.

The W slice offers its two entries in turn, and WDATA, WSTRB and WLAST leave
through a select of the two. WREADY then moves only the read side and a few
flags, and never reaches the enables of the data, which would load a net of
one sink per bit (73 to 289) from a port input. An empty entry follows the
input, and while both are empty the read side returns to entry 0, so the
port shows the same W payload in every cycle, reset included, as a slice
with one output register.

Each slice takes a beat in every cycle, so a burst leaves without bubbles. W
has a slice of its own and is not held behind an address the slave has not
taken. The crossing and the converters offer the data of a burst only after
its address has been taken, which is now when the address enters the AW
slice, so the first data
beat reaches the slave one cycle after its address, as it did without the
slices. A slave that stalls AW can see W first, which AXI allows.

A request in a slice was taken from the crossing before it reached the slave.
The crossing counts it as issued from that cycle, so the drain after a fabric
reset waits for its response as well. An endpoint reset clears the slices
together with the slave.

The slices also keep the reset rule of the port (section What each reset
does at the ports). Until commit ``9be5065`` the upsizer of a memory target
could take a packed write from the crossing, hold it while its data gathered
and offer it after a fabric reset had begun, and an address could wait in the
spare entry of a slice through the reset. ``top_reset_fabric`` and ``top_reset_first``
saw such writes reach a 256-bit slave seven fabric cycles after the reset.
Each address slice now takes ``open_i`` (``mst_open_o`` of the crossing),
which falls with the fabric reset and rises once the drain after it is over.

* The slave sees only the main entry of an address slice. An entry on offer
  there when the reset arrives stays until the slave takes it, and its data
  follows it to the slave.
* An entry that enters main at an edge with ``open_i`` low, or that waited in
  the spare entry at such an edge, is cut. It never reaches the slave.
* The data of a cut write is taken and dropped, after the data of every
  write offered before it.
* A cut request is answered with SLVERR once the slave has answered every
  request it took, so the responses of one ID keep their order: one B for a
  write once its data is dropped, and a read's full burst of beats with
  RLAST on the last.

These answers reach the crossing while it drains and are dropped there like
the slave's own. The master already has its SLVERR from the initiator side of
the fabric reset, so it sees exactly one response. Requests that the
converters still hold when the reset arrives reach the slices after it and
are cut in the same way, because the crossing stays closed until every
request it issued has been answered.

The slices learn which requests the slave holds from lanes of open IDs, one
set per channel, kept like those of the crossing (section Target flavour). A
lane holds an ID and the count of its requests that the slave has taken. A B,
or an R beat with RLAST, closes a request only when a lane of its channel
holds its ID. Any other response matches no request, passes on to the
converter and leaves the lanes alone, so it cannot release a cut answer early
or hold one back for good. The slices count the requests of the slave side,
so behind a downsizer each piece of a burst has its own entry, and a response
that the downsizer marks as matching no request has matched no lane here
either.

* The handshakes and IDs at the slave are registered and matched a cycle
  later. Each channel keeps a flag that no lane is in use and no request is
  staged, registered from the lanes of the cycle before, so it reads a cycle
  late and can only hold an answer back. The cut answers wait for that flag,
  so no ID compare or lane update reaches the port or the moves of an
  address slice.
* Every ID open at the slave is also open at the crossing, whose lanes are
  no more than the 32 of each slice channel, so the slices check no room.

Because an address may still be cut while it waits in the spare entry, the
data of a burst enters the W slice only once its address is in main. A slave
that stalls AW therefore sees W before AW only for the address on offer.

``open_i`` falls asynchronously to the endpoint clock. At each edge exactly
one flop of an address slice samples it, the cut flag of main when main loads
and the cut flag of the spare entry otherwise, and every other register
follows those flags a cycle later. The port valid is the main valid flag
gated by the cut flag, one gate after two flops.

Every slice adds one endpoint cycle to its channel. The crossing offers an
entry from the edge at which its synchronized write pointer arrives, so a
valid from a register can only follow one edge later, and the AR path through
the converters and the initiator crossing holds no register that could be
removed. The cycle on AR is not taken back. With the slices every pair of
``top_latency_y0`` to ``_y3`` takes exactly its limit of 10 plus 4 fabric
cycles per hop, counted in fabric clock edges between the two AR handshakes,
at every phase cell the tests reach (Verification note).

We tried to take the cycle back on the fabric side, where the target NI holds
every AR in its own queue for a cycle before the crossing. Commit ``a263744``
offered an AR to the crossing in the cycle the NI issues it when its queue
was empty, which put every pair one cycle under its limit. With it,
``top_stress_reset_dead_link_s1`` saw a write first presented at a slave
five fabric cycles after a fabric reset, against the four that the
scoreboard allows, and ``top_stress_ep_reset_critical`` saw a write of one ID
execute at a target ahead of an older write of the same ID that had not yet
ended. Both tests pass without the change, which was taken out again
(commit ``f84d0f2``). Both failures are writes, which the change does not
touch, and neither was traced.

After the merge of the early switch to class 1 (commit ``69b6b98``),
``top_throughput`` gave 0.504 and the other two figures were unchanged. The
throughput test then runs on eight seeds (``top_throughput`` and
``top_throughput_s2`` to ``_s8``), and most of them miss 0.5 with and without
the slices. The second row was measured on commit ``af1b2f4`` of the main line,
which has the early switch and no slices.

.. list-table::
   :header-rows: 1

   * - commit
     - seed 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - ``69b6b98``, with the slices
     - 0.504
     - 0.499
     - 0.493
     - 0.514
     - 0.481
     - 0.491
     - 0.483
     - 0.506
   * - ``af1b2f4``, without them
     - 0.500
     - 0.486
     - 0.507
     - 0.465
     - 0.495
     - 0.496
     - 0.503
     - 0.506

The means over the eight seeds are 0.496 with the slices and 0.495 without,
so the slices cost no throughput that these runs can resolve. Five seeds miss
0.5 with the slices and four without.

After the next merge of the main line (commit ``fb8a998``) ``top_throughput``
gave 0.500, and ``top_latency`` and ``top_read_stream`` the figures of the
slices alone.

On the main line with the slices and the early switch (commit ``5c4ddda``)
the eight seeds of ``top_throughput`` gave 0.546, 0.537, 0.520, 0.525,
0.524, 0.525, 0.517 and 0.541. With the AR cycle taken back (commit
``a263744``, since taken out) seed 1 fell to 0.4998 while the mean of the
eight seeds stayed at 0.528, because the earlier AR moved the random traffic
of that seed onto another course. Before the slices the worst pairs of
``top_latency`` were at 10, 14, 18, 22, 26, 29 and 34 cycles.

Per-ID queues
-------------

``tmw_id_queue`` holds the open reads or writes of both converters and the
read table of the initiator crossing. All lanes share one pool of entries, and
each entry links to the next one of its ID. Every lane keeps in registers:

* its ID, its head and tail entries,
* a copy of the head entry's data, which is what the user reads,
* the entry behind the head,
* a flag that the lane holds one entry.

A pop therefore finds its last entry without a pointer compare, loads the new
head copy from the pool at the entry behind the head, and loads the entry after
that from the links. It never follows two links in one cycle, which keeps the
pop within the endpoint cycle when the lane comes from a register slice. A push
into a lane of two in the same cycle is taken as the entry after the new head
directly, because its link is written only at that edge.

With ``PushRegister`` set the push enters a register first and its lane in the
next cycle. The staged ID and data are taken on every edge and used only
behind the staged valid, and the count of held entries is chosen among its
value plus one, minus one and unchanged, so the push handshake of a port drives
only a few flops. The lane that a staged push joins is matched in the cycle of
``push_i`` against the lanes as the next edge leaves them, so a lane that the
push staged before it takes for the same ID counts and a lane that a pop
empties does not. The match is kept one-hot in a register, and every lane
decides its update from the one-hot lanes of push and pop, which keeps the
compare of the pushed ID out of the path to the head copies. The pool entry of
a staged push also comes from a register. The lowest free entry is chosen at
the edge before, from the free entries as that edge leaves them, so it is the
entry that a search in the cycle of the push would find, and the search over
the pool does not drive the enables of the pool. Because the register always
holds the lowest free entry, the entry left lowest after a staged push is the
second lowest one, which groups of eight entries search beside the lowest.
Neither search waits for the register.

A pop loads the head copy of its lane with the new head's data whenever the
lane pops, also when the pop empties the lane, whose copy is then never read.
The lane's single flag only selects that data and stays off the enables of
the head copies.

With ``HeadByLane`` set the user names the lane of the head it pops, found a
cycle ahead on ``lookup_id_i``, and the lookup answers with the lane of a
staged push of the same ID. ``lookup_hit_o`` tells whether the looked-up ID
has a lane or a staged push, which the converters use to find responses that
match no request. With ``PopByLane`` set the pop takes its lane from
``pop_lane_i`` rather than from the head lane, for a user that registers its
pop and reads another lane's head meanwhile. The head copies of all lanes are
also outputs (``lane_data_o``), for a user that decodes every lane before its
lane select.

What each reset does at the ports
---------------------------------

.. list-table::
   :header-rows: 1

   * - reset
     - initiator port (endpoint)
     - target port (endpoint)
     - fabric side
   * - endpoint reset alone
     - ready low during the reset and its round, nothing open survives
     - valid and ready low during the reset and its round, BREADY and RREADY
       included
     - no request taken at the target crossing and no response at the
       initiator crossing from the first fabric edge of the reset,
       ``ep_reset_i`` and ``slave_reset_i`` high, requests and responses in
       the FIFOs are cleared
   * - fabric reset alone
     - no address or write data taken from the first edge of the reset, owed
       write data taken and dropped after it, every open transaction ends
       with exactly one SLVERR response
     - issued bursts finish, responses are taken and dropped, no new request
       until the slave has answered all, and a request that the converter or
       the slices still hold is answered inside the tile and never offered
     - the FIFOs are cleared, nothing taken before the reset comes back

An access in the first cycle after either reset ends is accepted normally.

Verification
------------

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``tb_cdc_fifo_*``
     - the staged shape under three clock pairs (533/384 MHz both ways, random
       periods) with jitter; resets of either side and of both, from glitches
       to long pulses, in mid-traffic; resets asserted in the step of a pushing
       or popping edge after the flops sampled, so the storage and the pointers
       take the transfer while the reset clears the rest (at least 100 of each
       side); no phantom, stale, duplicated or lost entry, and no entry pushed
       at the edge of a source reset popped; an access in the first cycle
       after each reset; one entry per cycle of the slower clock without
       resets
   * - ``tb_cdc_fifo_direct_*``
     - the same three runs in the direct shape, where some entries pushed at
       the edge of a source reset must be popped, which shows that the
       stimulus reaches the case
   * - ``tb_cdc_fifo_head_*``
     - the direct runs with the head entry offered from a register
   * - ``tb_axi_cdc_*``
     - initiator and target crossing at 533/384 MHz with endpoint and fabric
       resets in mid-traffic, each started at a random phase of the other
       clock, the target side with every piece shape of the
       target interface (at least 100 writes of 9 to 64 beats), and a 256-bit
       initiator through the downsizer with bursts cut by a fabric reset
       between their pieces (no request taken before a reset reaches the
       fabric after it) and one write in ten a failed exclusive write (OKAY,
       memory unchanged, offered during fabric resets and never taken in
       one); every process seeded from the test seed; exactly one
       response per transaction, data
       against a byte-level reference, SLVERR only after a fabric reset, no
       request replayed or lost across the crossing, write data at hand after
       every address at the slave, no new request at the slave while older
       ones are open after a fabric reset; concurrent assertions that no
       handshake of the table in section Reset of the far side at the ports
       completes from the first edge of the other side's reset to its release;
       requests taken in the first cycle a port is up again; no response of
       the target slave, which answers only requests it took, reaches the
       target interface flagged
   * - ``top_excl_reset``
     - the whole fabric: failed exclusive writes handed to the four 256-bit
       masters during three fabric resets; no AW, W or AR handshake at any
       initiator port while the fabric reset is asserted, each write ends
       with OKAY after the reset, and reads after it find memory unchanged
   * - ``tb_width_*``
     - 64 to 128 and 128 to 256 bits up, 256 to 128 and 128 to 64 bits down,
       10,000 bursts each against a byte-level reference of the master and a
       memory slave at the other width; every burst type, size, length,
       alignment and strobe pattern, reordered and interleaved responses; one
       burst in ten exclusive, in AXI shapes, with an exclusive monitor per ID
       in the slave and an independent reference monitor in the master;
       exclusive pairs that pass, fail after another write, and, at the
       downsizers, are cut (read OKAY, write OKAY with memory unchanged); at
       the upsizers, modifiable INCR bursts in full beats and the beat count
       of the packing rule, with unaligned starts, narrow sizes, sparse
       strobes and bursts that end inside a wide beat; at the downsizers,
       every group of the narrow width that holds no byte of a read beat
       reads zero; every ready signal of both ports low in reset
   * - ``tb_down_lanes``
     - the downsizer of a 256-bit initiator port against a slave that
       returns data only in the lanes of its beat: a 4-byte read at
       ``0x9_0000_0018``, a 1-byte read of size 5 at ``0x15bf`` before and
       after a read of ``0x1580``, and 2,000 random reads of every size,
       burst type and alignment; every lane of every wide beat checked, the
       bytes of the beat against memory and all others against zero
   * - ``tb_conv_reset_*``
     - the target chain of a 256-bit port (crossing, upsizer with packing,
       port slices), and with ``_64`` and ``_128`` that of a 64-bit port
       (crossing, downsizer, slices) and of a 128-bit port (crossing,
       slices), each with a fabric reset at every endpoint edge from 0 to 12
       after the last address of a case leaves the crossing, at a random
       phase:
       one packed write, two packed writes, two writes that are not packed and
       two packed reads, each with a slave that takes addresses at once and
       with one that stalls each address for 30 cycles; no request of before
       the reset offered anew at the port from the first endpoint edge of the
       reset, AXI stability of AW, W and AR at the port, every write offered
       before the reset executed with its data and every other one not, no
       write data at the port without its address, exactly one response at
       the crossing for every request it issued, and a write and read after
       the reset that complete with OKAY and the written data
   * - ``tb_conv_unexpected_*``
     - the three chains of ``tb_conv_reset_*`` under B and R beats that match
       no request: during the drain after power-up; on an idle chain (a B of
       an unused ID, a B of an ID with only a read open, an R beat with
       RLAST and a burst of three); and during the drain after a fabric
       reset that falls while the slave holds a write and a read; fabric
       resets of 2 to 20 cycles between and after; each response reaches the
       fabric side once, in a drain too, no new request reaches the slave
       before the held ones end, and a write and its read back complete after
       every step, and with ``_cut`` ten cases of ``tb_conv_reset_*`` after
       them. In every ``tb_conv_*`` run the B and R beats that reach the
       fabric side flagged are, per ID, those that a count of open requests
       kept by the testbench at the crossing's slave side finds to match no
       request
   * - ``tb_conv_unexpected_open_*``
     - the three chains with a write, and then a read, held at the slave when
       a B or an R beat of no request arrives on its channel, followed by a
       fabric reset that cuts a write or a read in the port slices (five
       delays each); the response reaches the fabric side once, and no error
       answer of the slices leaves while the slave holds a request it took,
       which the slave of every ``tb_conv_*`` run checks

Known gaps:

* The synchronizers of the simulation models have no metastability, so the
  one-cycle skew between pointer bits and handshake lines is never exercised.
  The two-sample rule for the acknowledge and the W FIFO level check of the
  target flavour are argued above, and a test that removes the level check
  fails only because some writes of the test leave their address before their
  data.
* The crossing latency figures are derived, not measured on their own.
* A request cut by an endpoint reset is held back from the initiator NI by
  the down flag of the fabric side, which rises at the same edge as the
  synchronized write pointer only while both synchronizers resolve alike. If
  the pointer resolves one edge earlier, the cut request is on offer for one
  fabric cycle. This is argued, not tested.
* Every pair of the latency tests is at its limit, with no cycle to spare
  (section Target port slices). A synchronizer that resolves one cycle late
  in silicon would exceed it, and zero-delay simulation never shows that.
* RREADY and BREADY of the wide port reach the per-ID state of the
  downsizer and its pop registers, though no longer the lanes of its queues.
  A register slice on the wide R and B outputs would cut these paths, but
  it adds an endpoint cycle to every response of a 256-bit initiator and of a
  64-bit target, and with it ``top_throughput`` fell from 0.505 to 0.483 flits
  per node per cycle (0.494 with the R slice alone), below the target of 0.5.
  The downsizer therefore has no output slice.
* The metastability hazard of the far reset at the ports (section Reset of the
  far side at the ports) is argued, not tested, and so is the single sampling
  flop of ``open_i`` in the target port slices (section Target port slices).
* A flagged response that is still in its FIFO when a fabric reset clears
  the FIFO is lost without a count, like every other response there. No test
  sends one in that window.
* A response of an ID that has a request open at the slave is taken as that
  request's answer, even when the slave sent it in error, so it is neither
  flagged nor counted.
* ``tb_conv_reset_*`` drives one ID at a time and 64-byte INCR bursts of
  16-byte beats only, so the downsizer's split pieces and the upsizer's narrow
  and unaligned shapes meet a fabric reset only in the whole-fabric reset
  tests.
* The upsizer has one gather buffer, so packed writes pass one at a time: a
  64-byte write of 16-byte beats holds the narrow side for about 7 endpoint
  cycles (4 beats in, the address, 2 beats out) instead of 4. A second buffer
  would overlap the gathering of one write with the beats of the one before.
  No test measures the write throughput of a memory target.
