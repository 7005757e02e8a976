Verification
============

The top-level testbench ``tb_top`` drives the whole fabric, ``tmw_noc`` in its
default configuration, through its ports. A master model sits on every
initiator port and a slave model on every target port, each on its own
endpoint clock. Tests hand byte-level transactions to the masters, and one
scoreboard checks every response, every byte of read data and every request
that reaches a slave against the transaction-level reference model. The
testbench and the model were written from the specification (the interface,
protocol and routing notes and the architecture note) and the packages
``tmw_pkg`` and ``tmw_axi_pkg``, without reading the RTL of the units.

Testbench
---------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - file
     - contents
   * - ``dv/bfm/tb_axi_pkg.sv``
     - byte-level transaction class, AXI burst arithmetic, the queues between
       tests and models, the log of slave executions and the model knobs
   * - ``dv/bfm/tb_axi_master.sv``
     - AXI4 master on one initiator port: every burst type, size, length,
       alignment and strobe pattern, outstanding transactions on both
       channels, random W valid gaps and random B and R backpressure
   * - ``dv/bfm/tb_axi_slave.sv``
     - AXI4 slave on one target port: sparse byte memory, random latency and
       backpressure, an exclusive monitor per AXI ID, an error region, a hold
       switch, a B or R beat that answers no request when a test asks for
       one, and a record of every executed request
   * - ``dv/bfm/tb_apb_master.sv``
     - APB4 master with a blocking read and write task, for the register block
   * - ``dv/ref/tmw_ref_noc_pkg.sv``
     - reference model: address map, widths, expected memory image per
       target, exclusive monitor, expected response under a fault map
   * - ``dv/top/tb_sb_pkg.sv``
     - scoreboard
   * - ``dv/top/tb_top_links.svh``
     - model of the link codes, a head monitor on every forward bundle of the
       mesh, and the credit hold
   * - ``dv/top/tb_top_regs.svh``
     - register offsets and reset values of the register note, and APB helpers
   * - ``dv/top/tb_top.sv`` and ``tb_*.svh``
     - clocks, resets, the fabric, the models and the tests
   * - ``dv/top/tb_local_credit.sv``
     - bound into ``tmw_noc``: in every cycle and every tile, the count of
       each NI less a place it owes, its flit on offer, the credit on its way
       back and the router's local VC hold six places together (Router note,
       "Local port"). It is built with the top-level testbench only, since
       it reads the state of the routers and NIs by name.

The fabric clock runs at 2604 ps. Endpoint clock ``t`` runs at
``1860 + 2t`` ps with its own phase, so no two domains share edges. The
plusarg ``+ep_period=N`` moves the base from 1876 ps to ``N`` ps, and
``top_random_ep1400``, ``top_random_ep6000``, ``top_reset_ep_ep1400`` and
``top_reset_ep_ep6000`` run random traffic and endpoint resets at the two ends
of the range that the Interface note gives. Both
models on a tile take that tile's endpoint reset through a two-flop
synchronizer, so a model drives its first request in the first endpoint cycle
after its reset ends.

Link observation and credit hold
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The link nets of the mesh carry their data bits in the low bits of each
codeword, so the testbench reads control words, credit words and head flits
directly. It also encodes words with its own model of the link code, written
from the interface note, and checks that model against every control and
credit word of a bundle before it forces anything on it.

A test can hold the packets of one VC in the router upstream of a link
without killing the link. The testbench changes the credit word coming back
over that link. For a credit of the held VC it sends the same word with the
valid bit clear and the check bits of the original, which is a single error
on the valid bit that the receiving router corrects away, so the credit is
lost and counted by the testbench. The heartbeat and every other credit pass
unchanged. When the hold ends, each withheld credit is given back by turning
an idle credit word, of any VC, into a credit of the held VC, again as a
single error. Config flits use no credit and are not counted. At the end the
test checks that the sender again owns every credit of the VC. The
corrections show up as correctable events of that router port.

Every test seeds ``$urandom`` from ``+seed`` and selects itself with
``+test``. The fabric cycle count is kept in ``tb_axi_pkg::fabric_cycle``, and
every model stamps its handshakes with it, so latencies are counted in fabric
clock edges.

Address plan
~~~~~~~~~~~~

Each initiator ``i`` owns a private window of 1 MiB at offset ``i << 20``
inside every target. Reads and writes of one master never overlap in flight,
because the traffic generator redraws or waits on a conflict, so every
private byte has one expected value. The other regions are:

.. list-table::
   :header-rows: 1

   * - region
     - offset in the target
     - expected
   * - private window of initiator ``i``
     - ``i << 20``
     - exact data
   * - shared
     - ``0x1000_0000``, 256 bytes
     - written by every master at once; a read byte must be the initial value
       or a value some master wrote to it
   * - slave error region
     - ``0xf000_0000`` and up
     - the slave answers SLVERR and writes nothing
   * - unmapped
     - ``16 << 32`` and up
     - DECERR, and no request at any slave

A byte nobody has written holds ``init_byte(address)`` in both the slave and
the model.

Reference model
---------------

The model predicts the set of responses a master may see, one bit per AXI
code, from the address map, the slave's error region, the exclusive monitor
and the fault map.

- An address outside every target range is DECERR.
- Under a fault map the model walks the routing reference model for both
  algorithms and both legs. A non-critical piece starts on Extended-XY when
  the source router's own registers allow it, otherwise on Extended-YX. A
  failed attempt is resent once on the other algorithm, or on the same one
  when the source rules the other out. The response of a request copy on
  algorithm A returns on the opposite algorithm, or on A when the target
  router's registers rule the opposite out. After a failure on XY the health
  bit moves later pieces to YX, so both starting algorithms are allowed
  then.
- A critical piece is delivered when a request copy reaches the target on an
  algorithm its source allows and a response copy returns on an algorithm
  its target allows.
- A read at a non-idempotent target whose first attempt executed but whose
  response was lost ends in SLVERR. When the fault map changes under traffic,
  every read to a non-idempotent target that the port had already taken may
  therefore end in SLVERR, because its response may have been cut. A
  restore is such a change too, taken into the model at its write.
  Transactions that start after that write but before the status registers
  show every port alive may still end in SLVERR, because the note gives no
  cycle at which a revived router serves its tile again.
- A source or target router that is dead ends every piece in SLVERR.

A transaction can live under several fault maps, from its acceptance to its
response, and the model also judges it over that sequence of maps. Each
attempt of a piece is sent under one map of the sequence, and a leg of it
(request or response) is lost when the route it was sent on does not deliver
under that map, or when a later map kills a router or link on that route,
which cuts a copy still in flight. A resend is sent under the same or a later
map, on the algorithm that the source's registers allow then. A
non-critical piece whose first attempt is cut under one map and whose resend
fails under a later one therefore may end in SLVERR, although no single map
gives that. A transaction that starts within the settling time after a change
(300 cycles in the fault tests) begins its sequence with the map before the
change. Extended-YX may take a first attempt once a copy on Extended-XY of
the same pair may have failed under any map of the sequence, or was on a
route that a change cut before the transaction started, because the timeout
of that copy sets the health bit. Those hints are cleared by a fabric reset.
With one map the sequence gives the same outcomes as the single map.

Memory is updated when a response arrives. OKAY and EXOKAY writes are
applied, a failed exclusive write (OKAY for an exclusive access of at most 64
bytes) is not, an exclusive access over 64 bytes is applied as a normal
write, and a write that ends in SLVERR leaves its bytes unknown. Unknown
bytes are not compared until they are written again.

Scoreboard
----------

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - invariant
     - how it is checked
   * - exactly one response per transaction
     - The master matches every B and R to the oldest outstanding transaction
       of that ID and fails on one that matches none. RLAST must fall on beat
       ``ARLEN``. A transaction without a response after 6,000 fabric cycles
       ends the test with an error at once, and so does one still open at the end.
   * - response code
     - must be in the model's set, on B and on every R beat
   * - read data
     - every used byte against the model (private), or against the values
       written (shared)
   * - same-ID order
     - responses are matched in order per ID, so a reordering shows as wrong
       data; an OKAY B must come after every byte of its write executed at
       the slave
   * - no write executed twice
     - Every write the slave executes is matched, byte by byte in beat order,
       to the stream of writes of its slave ID {source, master ID}. A write
       that matches bytes already executed is a duplicate, one that matches
       no master write is a phantom.
   * - write order per initiator and target
     - writes of one initiator reach one target in acceptance order, and the
       pieces of one write are not interleaved with another write of the
       same pair. A younger write of one ID may run ahead of an older one
       that has not run only while the older is free to end in SLVERR, as
       one answered SLVERR in place of its execution during an endpoint
       reset of its target. The older write must then end in SLVERR and
       must never run afterwards
   * - no read executed twice at a non-idempotent target
     - every byte a slave reads is counted against the beats of the master
       read that cover it
   * - target requests
     - at most 64 bytes each, W beats follow AW without a gap, strobes only
       on the bytes of the beat, valid and payload held until taken
   * - reset behaviour of the ports
     - no ready or valid of a port while its endpoint is in reset
   * - memory image
     - at the end every known byte of every target equals the model, and no
       byte outside the model's knowledge was written
   * - fabric reset cut
     - no request of a transaction that was open when the fabric reset began
       is first presented at a slave more than 4 fabric cycles after that

Resets
~~~~~~

The interface note allows the following, and the reset tests check exactly
this.

- Fabric reset alone. A transaction accepted before the reset and still open
  may end in OKAY (its response had already crossed to the endpoint side) or
  SLVERR. A read that ends in SLVERR still returns ``ARLEN+1`` beats. Its
  writes may have executed or not, so their bytes become unknown. No request
  of such a transaction may be presented at a slave once the reset has
  reached the target port (4 fabric cycles after it began). A request first
  presented before that may still complete at the slave, and its response is
  dropped. A transaction that is presented to the port in the last cycle of
  the reset and in the first cycle after it must end in OKAY with correct
  data, because no port accepts a transfer while the logic behind it is in
  reset.
- Endpoint reset of tile ``t`` alone. The master of tile ``t`` is reset with
  its port, so its open transactions end without a response and their
  writes become unknown. A response arriving for them afterwards is an
  error. Transactions of other masters to target ``t`` that are open during
  the reset, or start during it, may end in SLVERR. The slave loses the
  requests it had not executed but keeps its memory. New requests of tile
  ``t`` are queued during the reset and presented in the first endpoint
  cycle after it.
- A slave that holds a read across a fabric reset. The master gets SLVERR for
  the old read and issues a new read with the same ID to another address.
  The new read must return the new address's data, and it must reach the
  slave only after the slave's old response.

Tests
-----

All tests use the top ``tb_top``. All but ``top_protocol_confirm_cap_sync``
and ``top_protocol_late_sync`` use ``dv/top/tb_top.f`` and share one image.
Those two use the test build ``dv/top/tb_top_cap.f``, which lowers the
confirmation cap of tile 0 to 8. Each prints ``PASS tb_top <test> seed <n>``
on success.

.. list-table::
   :header-rows: 1
   :widths: 18 56 26

   * - test
     - what it checks
     - figure
   * - ``top_smoke``
     - one 64-byte write and its read-back from every initiator to every
       target (all nine width pairs), and one read and one write to an
       unmapped address from every initiator
     -
   * - ``top_random_s1``, ``_s2``, ``_s3``
     - 25 transactions per master (60 in ``_s3``) on all sixteen masters:
       INCR, WRAP and FIXED bursts, every size, unaligned starts, random
       strobes, 10 % critical, shared, error and unmapped regions, random
       slave latency and backpressure, random B and R backpressure
     -
   * - ``top_random_long_s1``
     - 100 transactions per master (400 and 600 in the sweep list's
       ``random_long_s2`` and ``_s3``), up to 16 open each: every burst type
       and size, INCR bursts up to 256 beats, a strobe density drawn per
       transaction (all bytes, 90 %, 50 %, 10 % or one byte a beat), 25 %
       critical, shared, error and unmapped regions. Slave latency and the
       backpressure of masters and slaves are drawn again every 1,500
       cycles. The test fails when some combination of burst type, size,
       direction and criticality was never issued
     - transactions by burst type and size
   * - ``top_excl``
     - DR-10: two IDs of one initiator take turns with exclusive pairs on one
       target, five initiator and target pairs, all EXOKAY; then a normal
       write between an exclusive read and write fails that exclusive
     -
   * - ``top_late_wdata``
     - DR-6: W data held back for the NI timeout plus 500 cycles after its
       AW, with four reads to the same target behind it; no SLVERR, correct
       data, non-critical and critical
     - read latency while the write waits
   * - ``top_latency_y0`` to ``_y3``
     - zero-load latency from the AR handshake at the initiator to the AR
       handshake at the target, one read at a time, for every pair whose
       source lies in mesh row 0 to 3, each pair in up to 64 phase cells of
       its clocks (Latency and read stream below). Every read over 10 plus 4
       per hop fabric cycles fails the test
     - worst latency per hop count and per width pair, longest elapsed time
   * - ``top_throughput``
     - uniform random 64-byte reads and writes from all sixteen masters with
       no faults, zero slave latency and no backpressure; 1,000 cycles of
       warm-up, then 4,000 measured cycles at the list settings (3,000 and
       10,000 without ``+warmup`` and ``+window``); fails below 0.5
     - accepted flits per node per cycle
   * - ``top_read_stream``
     - DR-14: tile 5 keeps up to 48 64-byte reads to tile 6 in flight with a
       zero-latency slave. The 4,000 reads after the 101st completion must
       complete within 5 × 4,000 + 1 fabric cycles, or the test fails
     - fabric cycles per read
   * - ``top_read_stream_rt130``
     - DR-14: as ``top_read_stream``, with up to 64 reads in flight, AXI IDs
       0 to 15 in turn, and a slave at tile 6 that answers in order after
       101 endpoint cycles, so that a lone read takes about 130 fabric
       cycles from AR to RLAST. The 4,000 reads must complete within
       4 × 4,000 + 1 fabric cycles (expected failure
       ``read-stream-four-cycles``)
     - round trip of a lone read, fabric cycles per read
   * - ``top_read_stream_rt130_five``
     - the same stream judged against 5 × 4,000 + 1 fabric cycles, the limit
       of the local output
     - the same
   * - ``top_reset_fabric``
     - two fabric resets 150 to 225 cycles apart under random traffic (20
       transactions per master), each with reads presented in its last and
       first cycles; with seed 1 the first falls in mid-traffic (168
       transactions open), the second after the traffic has ended
     -
   * - ``top_reset_ep``, ``_s2``
     - endpoint resets of tiles 5 and 12, 250 to 375 cycles apart, under
       random traffic (20 transactions per master); with seed 1 the first
       falls in mid-traffic (18 transactions open), the second after it.
       ``_s2`` has 30 transactions per master and resets 150 to 225 cycles
       apart, both in mid-traffic (343 and 146 open)
     -
   * - ``top_reset_slow_slave``
     - SR-4: slave latency longer than the fabric reset, then a new read
       with the same ID
     -
   * - ``top_hold_response``
     - DR-4: the slave holds a write, an error-region write and a read of a
       non-idempotent target for the NI timeout plus 500 cycles; each ends
       once with the slave's response and executes once
     -
   * - ``top_crit_corrupt``
     - DR-11: one data flit of the Extended-YX response copy of a critical
       read is corrupted on (2,1)-(2,0); the master gets the other copy's
       data, three times (below the uncorrectable-flit threshold of four, so
       the port must stay alive)
     -
   * - ``top_lost_response``
     - DR-2: one write response and one read response from tile 6 to tile 0
       are corrupted on (2,1)-(2,0) while sixty more transactions go to the
       same target; the write is answered from the cache and runs once, the
       read is executed again; a lost read response of non-idempotent tile 5
       ends in SLVERR
     -
   * - ``top_strobe_resend``
     - DR-13: a sparse-strobe write loses a data flit on (1,0)-(2,0) and is
       resent; the memory image shows the masked bytes untouched
     -
   * - ``top_strobe_resend_narrow``
     - DR-13 on a written window: a narrow, unaligned write with sparse
       strobes loses a data flit and is resent, then a sparse full-width write
       loses its response and is answered from the response cache; the
       read-back and the memory image show exactly one execution of each
     -
   * - ``top_reread_order``
     - SR-2: two same-ID reads of one location, the first response lost, a
       second master writes the location before the resend executes again;
       the second read must not return the old value after the first
       returned the new one
     -
   * - ``top_protocol_repeat_overtakes``
     - the model-checking case of a repeat that overtakes the original copy
       of a younger read: tile 0 reads a location of tile 6 twice with one
       ID, the first response is lost, tile 10 writes the location, and the
       second read's copy is held in router (1,0) by a credit hold while the
       first read is resent and executes again. Both reads must return the
       new data with one response each. The held copy is released within
       its lifetime. If the repeat overtook it, the target must drop it as a
       copy left behind (``dup_drop`` up by one), otherwise it executes first
       and the repeat executes again; the target drops nothing as stale or
       corrupt in either order
     -
   * - ``top_protocol_filter_reexec``
     - the model-checking case of a resend that reaches a target whose
       outstanding table is full: tile 0's read of tile 6 loses its
       response, sixty reads of the other tiles are held at tile 6's slave
       for the NI timeout plus 300 cycles, then released; every read ends
       OKAY with correct data and the target never stops
     -
   * - ``top_protocol_completion_after_lap``
     - the model-checking case of a write completion that comes after its
       window entry was reused: the AW channel of tile 6's port is shut, so
       tile 0's write W0 (slave error region) waits there while its slot
       gives up after two timeouts of 300 cycles. 31 reads of another ID
       pass, and W1, with W0's ID, draws W0's sequence number plus 32. W0
       alone is let through between W1's first copy and W1's resend, then
       W1. W1 must end OKAY after the slave took it, each write is taken
       once, and the order of these events is checked at the links and the
       port. The sweep list's ``protocol_completion_after_seq_lap`` passes
       8,191 one-beat reads instead, so W1 draws W0's own sequence number
       after a lap of the whole sequence space
     -
   * - ``top_protocol_confirm_cap_sync``
     - the confirmation cap and the sync, in the test build: every request
       flit on the last links into tile 6 is corrupted (uncorrectable
       threshold at 255), and tile 0 sends eleven reads to tile 6 with a
       timeout of 200. Exactly sequence numbers 0 to 7 must be drawn, every
       read ends SLVERR, the three held by the cap after more than two
       timeouts, and syncs leave at most once per timeout. After the fault a
       write and its read-back must end OKAY behind a sync and its
       acknowledge, the write with sequence number 8 and taken once, and the
       target must drop no copy
     -
   * - ``protocol_confirm_cap_sync_shipped`` (sweep list)
     - the same case on the shipped configuration, where the cap is 4,095:
       every request flit on the last links into tile 6 is swallowed with
       the uncorrectable detector off, and tile 0 keeps 32 one-beat reads
       open with a timeout of 16 cycles until 4,098 have ended. Exactly
       sequence numbers 0 to 4,094 must be drawn, no read may reach tile
       6's slave, every read ends SLVERR,
       the last three after more than two timeouts without a sequence
       number, and syncs leave at most once per timeout. With the timeout
       at 300, a write must then leave as sequence number 4,095 behind a
       sync with base 4,095 and its acknowledge, run once and end OKAY, a
       read must return its data, and the target must drop no copy
     -
   * - ``top_protocol_late_sync``
     - a sync that is ahead when it leaves and behind when it arrives, in
       the test build: four critical reads of tile 0 vanish on the last
       links into tile 6, so tile 0 gives up sequence numbers 0 to 3 unseen.
       With a credit hold on (1,0)-(2,0), four reads (4 to 7) wait in router
       (1,0) and the ninth piece, held by the cap, sends a sync with base 4
       while tile 6 still expects 0. Exactly four credits are given back, so
       the reads run and lift the cap, and four critical reads take tile 6
       to 12 on Extended-YX. The sync goes on 400 cycles after it left
       (lifetime 700). Its acknowledge must echo base 4, the four held
       Extended-XY copies must be dropped as second copies, four writes
       after it must run once and end OKAY, and no copy may be NACKed or
       dropped as stale or late. The sweep list's
       ``protocol_late_sync_shipped`` runs the same test on the shipped
       configuration, where 4,091 critical reads are given up first (32
       open, timeout 16, uncorrectable detector off) and the sync carries
       base 4,091
     -
   * - ``top_protocol_repeat_then_give_up``
     - a repeat followed by a give-up, in the model's order and inside the
       one lifetime of 400 cycles: tile 0 reads tile 6 twice with one ID.
       R0 runs and loses its response, R1's first copy is swallowed, and
       both time out. R0's resend takes the last credit of a hold on
       (1,1)-(2,1) and runs again, R1's resend is held there, and R0's
       re-executed data marks R1 for a repeat. As that data reaches router
       (0,0), links (0,1)-(1,1) and (0,2)-(1,2) are killed by register,
       which the routing model shows cuts Extended-YX alone, so the repeat
       is ejected as unreachable and its NACK ends R1 with SLVERR. A
       critical read R2 then runs with a base that skips R1. The hold ends
       once R2 has run at tile 6, and at the latest 60 cycles before R1's
       resend expires. The resend must then be counted as one late drop at
       the target, with no stale drop, no second copy and no error record,
       and tile 6 must run R0 twice and R2 once. Every event is checked in
       order on the links, at the slave or at the master
     -
   * - ``top_protocol_repeat_then_router_give_up``
     - the same sequence, except that R1 gives up because router (0,0) is
       killed by register once R0 has ended, while R1's repeat still waits
       for its held resend. The router is restored and the links killed
       before R2. R1 must end with SLVERR at the kill and never be
       repeated, and the held resend must again be one late drop without
       an error record, inside the lifetime
     -
   * - ``top_repeat_path``
     - tile 2 reads target 12 in four FIXED pieces of one ID, and router
       (0,1) dies under the first response, so Extended-XY from tile 2 no
       longer reaches tile 12 while Extended-YX does. The pieces whose
       responses were lost execute again on Extended-YX, and the repeats of
       the younger pieces must follow the destination's new algorithm. The
       read must end OKAY with its data after at least one re-execution
       (open case 4)
     -
   * - ``top_reset_first``
     - each reset alone under 64-byte traffic from every tile: a fabric
       reset with reads presented in its last and first cycles (they must
       end OKAY, and no port may be dead after it); an endpoint reset of
       tile 6 with transactions of its own and to its slave open, after which
       its master presents two reads and a write in its first endpoint cycle
       and tiles 1 and 14 write and read its slave, all OKAY; a second
       fabric reset with an APB write whose setup phase falls in the first
       cycle after it, which must overwrite the reset value
     -
   * - ``top_lifetime``
     - DR-3: credits of request VC 0 on (1,1)-(2,1) are withheld while a
       plain write from tile 4 to tile 10 and the Extended-YX copy of a
       critical write from tile 0 to tile 6 wait behind them. The plain write
       times out and is resent around, the critical write ends from its
       other copy. Released after the lifetime, both copies must be dropped as
       expired (target ``stale_drop`` up by 2, ``dup_drop`` unchanged, first
       error record a target stale drop), and each write executes once.
       Traffic among columns 2 and 3 goes on meanwhile
     -
   * - ``top_square``
     - DR-1: tiles 5, 10, 6 and 9 around one 2x2 square send saturating
       64-byte to 256-byte reads and writes to the opposite corner (5 to 10
       and 10 to 5 on Extended-XY, 6 to 9 and 9 to 6 force-critical, so on
       both algorithms, half of 5 and 10 critical); zero slave latency, no
       backpressure; every transaction ends OKAY
     -
   * - ``top_qos``
     - QoS through the registers: a random level map on tile 5 and the reset
       map on tile 9, checked in the head of every packet on its first link
       for all 16 AxQOS values; read and write outstanding limits of 3 and 2,
       then 5 and 4, counted at held slaves; a token bucket of 32 flits per
       256 cycles and 8 flits deep on a read stream and a write stream
     - requests per window against the bucket
   * - ``top_restore``
     - link (1,1)-(2,1) killed by software under 64-byte traffic from every
       tile, then its kill cleared and a restore written under the same
       traffic; the domain registers of all routers against the routing
       model after the kill and after the restore, dead-port bits,
       ``irq_fault_o``, ``RESTORE.BUSY``, and packets on the link again
     -
   * - ``top_restore_router``
     - router 9 killed by software under 64-byte traffic from every tile,
       then its kill cleared and a restore written: ``ROUTER_DEAD`` and the
       four neighbours' facing ports dead for a killed neighbour, the domain
       registers against the routing model before and after, every port
       alive after the restore, and tile 9 served again. Transactions that
       start between the restore write and the first status read showing
       every port alive may end either way
     -
   * - ``top_fault_link_mid``
     - DR-5 and a link killed mid-packet: long writes from tiles 0 and 1 to
       tiles 2 and 3 over link (1,0)-(2,0), which dies under them
     -
   * - ``top_fault_frozen``
     - DR-8: the forward bundle (1,0) to (2,0) is held at its current
       codeword under long writes; the port must die and traffic go around
       it with correct data (the routers' VC overflow assertions are on)
     -
   * - ``top_kill_router``
     - SR-5: router 5 is killed by software with 24 reads of its own tile
       held at two slaves; each ends with exactly one SLVERR, as do reads the
       tile starts afterwards, and random traffic among the other tiles goes
       on
     -
   * - ``top_kill_link``
     - link (1,0)-(2,0) is killed by software under long writes that cross
       it
     -
   * - ``top_fault_random_s1``, ``_s2``
     - random traffic as in ``top_random`` (30 transactions per master, up
       to 12 open) while a link drawn from the seed is forced dead, 200 to
       400 cycles in; every transaction ends once as the model allows under
       either map, with correct data
     -
   * - ``top_fault_single_00``, ``_07``, ``_12``, ``_17``
     - a write and its read-back between every live pair under a single dead
       router or link, two maps a line: routers 0 and 1, routers 14 and 15,
       links (2,2)-(3,2) and (0,3)-(1,3), links (2,1)-(2,2) and (3,1)-(3,2)
     - live pairs delivered against the model
   * - ``top_fault_double_00``
     - the same under two two-fault maps of an older fixed stream (map
       ``n`` joins sites ``a = (7n + 3) mod 40`` and
       ``(a + 1 + (13n + n div 40) mod 39) mod 40``)
     - live pairs delivered against the model
   * - ``top_fault_sweep_05``, ``_40``
     - the fault sweep under traffic (below) on entries 5 (router (1,1)),
       40 (router (3,3), then link (2,0)-(3,0) later) and 41 (links
       (2,0)-(2,1) and (2,2)-(2,3) in one cycle)
     - per map and in total, as in the sweep
   * - ``top_stress_kill_restore_s1``, ``_link``
     - random traffic on all sixteen masters (up to 8 open each, 25 %
       critical, INCR bursts up to 32 beats, a strobe density drawn per
       transaction). A link drawn from the seed is killed by software while a
       head crosses it, its kill is lowered and restores are written until
       every port is alive, and then a router away from it (``_link``:
       another link) is killed while a head crosses one of its links. The
       dead-port bits and every domain register are read against the routing
       model after each step, a head must cross the restored link within 600
       cycles, and afterwards every master writes and reads back one piece
       to three targets, which must end OKAY where the model delivers them.
       The sweep list's ``stress_kill_restore_rounds_s3`` and ``_router_s4``
       restore the second site too and run the sequence four and three times
       on new sites
     - final accesses checked
   * - ``top_stress_ep_reset_critical``
     - tiles 0, 1, 3, 9, 12 and 15 send critical traffic (80 % writes) to
       tile 6 while the other tiles run random traffic. Link (1,0)-(2,0), on
       the Extended-XY path of tiles 0 and 1, is forced dead under a head, and
       20 to 80 cycles later tile 6 has its endpoint reset with critical
       writes of at least two masters in flight. Ready signals must stay low
       in the reset, and afterwards a critical write and its read-back from
       each of the six masters must end OKAY where the model delivers them.
       The test fails when critical writes of fewer than two masters are in
       flight at the reset. Tile 6 cannot keep up with this load, so the
       scoreboard lets one attempt of each piece be held past the answer
       allowance once a transaction has been open for the lifetime less the
       allowance (Protocol note, Copies held by congestion).
       ``top_stress_ep_reset_alive`` keeps the link alive and fails if that
       rule allows SLVERR for any transaction
     - critical writes and masters in flight at the reset, transactions
       open past the limit and those given SLVERR by the rule
   * - ``top_stress_excl_fault_s1``
     - two exclusive threads per master (IDs 4 and 5) on their own locations
       in every target, beside random traffic on IDs 0 to 3. A pair is an
       exclusive read (tried twice for EXOKAY), in a quarter of the pairs a
       write of the location by another ID of the master, the exclusive write
       and a read-back. A link drawn from the seed is forced dead under a head
       and another link is killed by software later, both with exclusive
       accesses open. A spoiled reservation must not end EXOKAY, and the
       scoreboard holds the rest to its exclusive monitor model and the fault
       map. The sweep list's ``stress_excl_fault_s2`` and ``_router_s1`` kill
       a router instead, and ``_router_s1`` meets the late read of
       ``top_stress_late_read``
     - exclusive writes, EXOKAY, spoiled and given-up pairs
   * - ``top_stress_hot_target``
     - every master sends all its traffic to tile 5, up to 4 open each. The
       slave of tile 5 is ready 35 % of the cycles, offers B and R beats 50 %
       of the cycles and answers after 20 to 60 endpoint cycles, and the
       masters hold B and R ready back as drawn from the seed. Link
       (1,1)-(2,1) is forced dead under a head with the backlog built up,
       and the traffic goes on for 1,200 cycles. The sweep list's
       ``stress_hot_target_10`` does the same on tile 10 for 4,000 cycles.
       The backlog holds requests for more than an NI timeout. A timed-out
       piece is resent on the other algorithm, which the dead link may rule
       out, so a transaction open for one timeout may end in SLVERR when some
       attempt fails for its pair under the fault map, and one open for two
       timeouts always may
     - overdue transactions and their fabric SLVERRs
   * - ``top_stress_reset_dead_link_s1``
     - random traffic on all sixteen masters while a link drawn from the seed
       is forced dead under a head and stays dead. Two fabric resets follow,
       each with reads presented in its last cycle. After each reset both
       ends must show the link dead again and every domain register must
       match the routing model, the reads must end OKAY where the model
       delivers them, and afterwards every master writes and reads back one
       piece to three targets, as in ``top_stress_kill_restore_s1``. The
       sweep list's ``stress_reset_dead_link_s2`` gives five resets
     - final accesses checked
   * - ``top_stress_late_read``
     - tile 2 reads eight pieces from tile 12, whose slave takes no address,
       and router 2 is killed by software with the requests waiting at the
       target port and in the mesh. Every read must end in SLVERR. When the
       slave takes addresses again, the target port presents the requests it
       still holds, after their SLVERR. The interface note allows such a late
       execution (Initiator ports, Responses), and the scoreboard matches it
       to the read that ended in the error. It reported phantom reads here
       before that rule was added
     - reads taken at tile 12
   * - ``top_stress_ep_reset_same_id_s1`` to ``_s3``
     - tile 3 (critical) and tile 9 (not critical) each stream 64- and
       128-byte writes of one ID to four locations of tile 6, up to 8 open,
       and take B in one cycle of ten. Tile 6 has six endpoint resets of 6
       to 36 cycles, 250 to 500 cycles apart. A write that reaches tile 6
       during a reset is answered SLVERR in place of its execution, and the
       next write of the ID then runs before that SLVERR has reached the
       master. The scoreboard must allow that and still hold every write to
       acceptance order, and the memory image shows the order in which the
       slave ran the writes to each location. The test fails when no write
       ran ahead of an older one that ended in SLVERR unexecuted
     - writes, OKAY and SLVERR per master, writes passed over
   * - ``top_fault_apart``
     - SR-1 and DR-5 with two faults far apart: random traffic on all
       sixteen masters (up to 8 open, 25 % critical, never the own tile),
       tiles 0, 1, 4 and 5 sending to columns 2 and 3 only. Link
       (1,0)-(2,0) is forced dead under a head, and link (2,0)-(2,1), on
       the Extended-YX detours around it, under a head one timeout and 40
       cycles later, while the resends of the copies cut by the first fault
       are out. Every transaction is judged
       over the maps it lived under, and then every live pair writes and
       reads back one piece, delivered where the model of the final map
       delivers it
     - live pairs delivered, responses only the sequence of maps allows
   * - ``top_resend_cut``
     - the directed form: tile 0 writes 64 bytes to tile 3 along row 0 on
       an idle fabric. Link (1,0)-(2,0) dies under the write's head, and
       link (2,0)-(2,1) under the head of its resend, whose Extended-YX
       detour crosses it and shows that the first fault was announced. The
       write must end in SLVERR and never reach the slave. The routing model delivers the pair under each map alone, so
       the test also checks that the scoreboard counts this SLVERR as one
       that only the sequence of maps allows. A write and read-back of the
       pair afterwards must end OKAY
     -
   * - ``top_slow_write``, ``top_slow_read``,
       ``top_slow_read_non_idempotent``
     - DR-2 and DR-4 at a slow slave: tile 0 sends one 64-byte piece to
       tile 6 (tile 5 for the non-idempotent read), whose slave holds it, so
       the slot times out and resends on Extended-YX. First the resend is
       held in router (0,1) by a credit hold on (0,1)-(1,1) while the slave
       is let go, so the slave's response reaches tile 0 past the lifetime
       and is dropped there. When the hold ends the resend finds the
       execution done: the write must end OKAY from the response cache with
       one execution, the idempotent read OKAY with correct data after a
       second execution, and the non-idempotent read in SLVERR with one
       execution. Then a second piece is held at the slave until its resend
       has crossed the last link into the target, and must end OKAY after
       one execution (the parked resend)
     -
   * - ``top_response_hold``
     - the credit hold on a response VC with its refund: the credits of the
       class 0 response VC on (1,1) east to (2,1) are withheld and used up by
       responses from tile 5 to tile 6. The responses of a read and a write
       of tile 6 to tile 5 then wait in router (1,1) for 300 cycles. After
       the refund both must end OKAY, both responses must cross after it, no
       request may be resent, and the sender must own every credit of the VC
       again. The held responses move east, where no hop is early, so they
       cannot leave on the class 1 VC instead
     -
   * - ``top_allowance_idempotent``, ``top_allowance_non_idempotent``
     - DR-19, the answer allowance: tile 0 sends one 64-byte piece at a
       time to tile 6 (idempotent) or tile 10 (non-idempotent) on
       Extended-XY, and the credit hold on (1,0)-(2,0) keeps its only copy in
       router (1,0) until the copy reaches the last link into the target at a
       chosen age: 80 cycles inside the limit (lifetime less allowance, 768
       at reset), 80 cycles past it, and for a read also 50 cycles before
       the lifetime. Writes and reads. Every piece must end OKAY and execute
       once. Inside the limit there must be no resend and no late drop. Past
       it the target must count one late drop, and the slave must see
       nothing before the resend leaves. The age measured between the first
       and the last link must fall in the band aimed at. A restore after
       each piece past the limit clears the health bit that its timeout set,
       so that every piece leaves on Extended-XY
     - ages at the last link

The stress tests change the fault map several times under one transaction.
The scoreboard judges each transaction over the sequence of maps it lived
under (Reference model). Before it did, these tests added a looser rule of
their own, which allowed SLVERR for a non-critical transaction once two of
the states it lived through each had a failing attempt for its pair. That
rule is gone. The scoreboard counts the responses that only the sequence of
maps allows and prints the first twenty.

Both copies of a critical resend carry attempt 1, so at an idempotent target
the later copy executes again when it finds its entry done, which can be
after the master has its data. The scoreboard gives such an execution to the
answered critical read, if it comes within a lifetime and 100 cycles of the
response, and reports any other execution of an answered read as a phantom.
Seed 3 of ``top_stress_ep_reset_critical`` produces this at tile 4.

Each stress test fails through the scoreboard (a response outside the
model's set, wrong read data, a write executed twice or out of order, a
phantom or missing execution, the memory image) and through its own checks
(dead-port bits, domain registers, final accesses, the spoiled-reservation
rule). Two of them were run once against a copy of the testbench with an
error planted in its models, and both failed:

.. list-table::
   :header-rows: 1

   * - planted error
     - test
     - first errors reported
   * - the scoreboard does not let transactions open at an endpoint reset
       of their target end in SLVERR
     - ``top_stress_ep_reset_critical``
     - 11 scoreboard errors: critical writes and reads to tile 6 answered
       SLVERR, expected OKAY
   * - the slave model keeps another ID's exclusive reservation when a
       normal write hits its location
     - ``stress_excl_fault_router_s1``
     - spoiled exclusive writes answered EXOKAY, reported by the scoreboard
       (expected OKAY) and by the test's own spoiled-reservation check

Routing tests
~~~~~~~~~~~~~

The routing reference model (``tmw_ref_route_pkg``) includes the early
switch to class 1 with the hop rule of the routing note (section "Early
switch"). For every hop of a walk it marks whether the hop is early, judged
on the router the hop reaches and that router's own registers. A walk can be
asked to take class 1 at one early hop, and a class 1 packet whose route
asks for an east move ends there with the unreachable verdict. The allocator
may take either class on an early hop, so a pair counts as delivered with
the early switch only when the walk without the switch and the walks that
switch at each early hop all deliver it. For contrast the model also has a
naive rule that switches on any westbound hop. The protocol model still
walks without the switch, which is sound only because the switch never
changes which pairs are delivered, as the two tests below show.

Each figure below was printed by ``make test TESTS=<test>``. The first two
tests run the model alone, and the RTL that the others ran on is named with
their figures.

.. list-table::
   :header-rows: 1
   :widths: 22 56 22

   * - test
     - what it checks
     - figure
   * - ``tb_route_cdg``
     - Besides the checks of the routing note (early hops of the worked
       examples included), every class choice of the early switch, on both
       algorithms over the fault-free map and all 40 single and 780 double
       fault maps. Each such walk must keep the ports
       and the outcome of the walk without the switch, must never ask for an
       east move in class 1, never return to class 0 or turn into west in
       class 0, and joins the channel dependency graph of its map, which
       must stay free of cycles. A fault then appears, or is cleared, after
       each hop of every walk of the fault-free and single fault maps (the
       maps of ``tb_route_cmp_change``), and no walk that switched early may
       ask for an east move in class 1. The same changes under the naive rule
       must bring such requests, or the check is blind.
     - 672, 22,788 and 375,606 walks with a switch (no fault, single,
       double); live pairs delivered by either algorithm equal with and
       without the switch (240, 9,120 and 164,108), 9,064 and 161,962 under
       the naive rule; 6,009,030 walks under map changes with no east
       request, 121,398 such requests of 2,642,420 under the naive rule
   * - ``tb_route_sweep``
     - Over the 240 maps of the fault sweep, for every live pair and each
       algorithm, delivery with the early switch must equal delivery without
       it, and both totals are printed. The case of the second design review
       (link (1,1)-(1,2) dead, Extended-XY from (3,0) to (1,3)) is delivered
       under the rule in every class choice. The naive rule loses it: with
       class 1 from the first hop the detour west of column 1 turns back east
       at (0,2). Of the second faults that also cut the pair on Extended-YX,
       the naive rule loses the pair on every one and the rule on none.
     - either algorithm 9,120 of 9,120 single and 42,344 of 43,464 double,
       the same with and without the switch; DR-16 lost under the naive rule
       in 9 two-fault maps, under the rule in none
   * - ``tb_route_early``
     - One input unit on every port of every tile (16 local and 48 link
       ports). A head-tail flit enters with this router's output port and
       the initial route state, on a link port as a code word with a toggled
       heartbeat. It is sent for every output port with a neighbour other
       than the input side, every destination and algorithm, all four VCs
       (class 1 neither leaving east nor arriving on the W side) and every
       set of the neighbour's mirrored registers within the mesh edges. The
       VC front must show the output port, the output VC that the turn rule
       gives and the early flag of the model, which is set only for a
       response still in class 0. A request on an early hop shows no flag and
       the class of its pair parity (routing note, "Early switch"). After a
       grant, with a random output class for a response on an early hop and
       the parity class for a request, the lookahead word must match the
       model wherever the head
       reaches the neighbour in the approach phase, including the
       unreachable verdict for a class-1 head whose next output would be E.
       The test fails on any error flag of an input unit, and when no early
       hop or no such verdict was driven.
     - 429,568 heads, 32,888 with the early flag, 108,224 lookahead words
       compared, 2,520 of them class-1 east verdicts (commit ``df03d08``, with
       the parity class of requests; a copy of the RTL with the parity
       inverted failed on 32,888 heads). On the RTL of commit
       af1b2f4, before that rule, 65,776 heads had the flag
   * - ``top_kill_westbound_s1`` to ``_s3``, ``_sw_s2`` to ``_sw_s4``
     - The masters of (0,0) and (1,0) read from the targets of columns 2 and
       3 above row 0, so their responses return on Extended-YX and run west
       along row 0 in class 1 after the turn. The masters of (2,0) and (3,0)
       write to (0,0) and (1,0), west along the destination row, where the
       early switch may also take class 1. No transaction uses the slave
       error or unmapped regions, so every SLVERR comes from the fabric. A
       monitor decodes the heads that enter (2,0) from (3,0) and counts those
       whose output at (2,0) is W, by class, and the class 1 heads that
       entered the mesh at (3,0), which can only have switched early. Link
       (1,0)-(2,0) dies by force (``_s1``) or by the software kill
       (``_sw_*``) right after a multi-flit class 1 head bound for it has
       entered (2,0). The test fails when no such head comes within 3,000
       cycles. Every transaction must end once as the model allows under
       either map, with correct data and no hang. The model delivers every
       pair under this map, and a read of the non-idempotent target 10 that
       was open at the change may end in SLVERR.
     - RTL of commit af1b2f4: killed 3 and 4 cycles after the head; 35 and
       48 class 1 heads bound for the link before the kill, 6 and 6 after
       it; 18 and 26 early class 1 heads from (3,0); 160 transactions each,
       158 OKAY and 2 SLVERR (reads of target 10), none outside the model's
       set. RTL of commit 7b0b6ae, without the early switch: 27 and 28
       class 1 heads before the kill, 2 and 2 after it, none from (3,0);
       159 OKAY and 1 SLVERR, 157 OKAY and 3 SLVERR (all reads of target
       10). RTL of commit 5c4ddda, seeds 1, 2 and 3 by force and 2, 3 and
       4 by software, each in 10 to 14 s: all pass, killed 3 cycles (force)
       and 4 cycles (software) after the head, 35 to 52 class 1 heads bound
       for the link before the kill and 3 to 6 after it, 10 to 21 early
       class 1 heads from (3,0), 3 or 6 SLVERR of 160 (all reads of target
       10)

The early flag is computed in the input unit, beside the lookahead route,
and the route unit's ports are unchanged, so ``tb_route_early`` compares
the input unit and ``tb_route_cmp`` the route unit alone, as before. The
lookahead is compared only for a head in the approach phase with the initial
route state. The other phases of the lookahead are those of the route unit,
which ``tb_route_cmp`` checks.

``tb_route_early`` builds 64 differently parameterized input units, which is
slow on Verilator. Built with the options of the Verilator test template and
without coverage, on the shared machine under a load of about 30, it took
1,807 s to build and 1,594 s to run (it passed), against about 45 s for both
on the simulator. It is therefore left out of the coverage runs (Coverage
note).

Order of one pair's responses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Requests take a fixed class on an early hop, but responses take either, so
two responses of one source and destination can overtake each other in the
mesh and the initiator NI must put them back in order. The ``top_pair_order``
tests aim at this. The master at (0,r) sends 300 reads and writes to the
target at (3,r), with up to 16 open, on one AXI ID or on four (``_ids``).
Every request is a full-width aligned INCR burst of one to four 64-byte
pieces, 15% of them go to the slave error region, and the QoS level is
random. Writes use 64 slots of 256 bytes in the master's private window, and
reads come from a part of that window that nobody writes.

The responses of the pair run west along row r on either algorithm, and
every hop is early, on Extended-XY because the row is the destination's and
clear. We load class 1 of the same links more than class 0:

* The masters at (1,r) and (2,r) read 64-byte pieces from the targets of
  the columns east of them in the other rows, with up to 24 open. Their
  responses turn from the column into west and must stay in class 1.
* Every master outside row r writes 64-byte pieces to the targets at (1,r)
  and (2,r), with up to four open, which slows the local outputs where
  those class 1 packets leave. With more open the fabric ends some of
  those writes in SLVERR (below).

Monitors record the response heads of the pair as they enter the mesh at
the target's local input, cross the first hop west of the target's router,
and leave at the master's local output. A response is overtaken in the mesh
when it leaves after one that entered after it. The test fails when no
response was overtaken, or none by a response of its own ID, and when a
response leaves without having been seen entering and on the first hop. A check at the master port takes
every B and R beat as the answer to the oldest open request of its ID at
the port. The response code must be that of the request's region (SLVERR in
the error region, OKAY elsewhere), and the data of an OKAY read must be the
slave model's initial content of its addresses. The scoreboard checks data,
responses and executions as in every other test.

The check at the port was shown to fail in a copy of the testbench that
put every tenth request one place too early in its ID's queue (R beats
reported with the data of the read issued one later). The overtaking check
fails on runs of one transaction (``+count=1``, seeds 2 to 5).

The figures below were printed by ``make test TESTS=<test>`` on the RTL of
commit 5c4ddda. Each run took 120 to 235 s on the simulator under a load of
about 30. The SLVERR responses are those of the slave error region.

.. list-table::
   :header-rows: 1
   :widths: 24 10 11 11 12 18 14

   * - test
     - responses of the pair
     - first hop class 0 / 1
     - last hop class 0 / 1
     - overtaken in the mesh, of them by its own ID
     - entered behind a higher sequence number (reads of them), left so
     - transactions, SLVERR
   * - ``top_pair_order_s1``
     - 410
     - 393 / 17
     - 47 / 363
     - 10, 10
     - 77 (22 reads), 85
     - 2,801, 45
   * - ``top_pair_order_s2``
     - 413
     - 401 / 12
     - 57 / 356
     - 8, 8
     - 99 (52), 103
     - 2,957, 43
   * - ``top_pair_order_ids_s1``
     - 410
     - 392 / 18
     - 54 / 356
     - 16, 5
     - 82 (28), 96
     - 2,859, 45
   * - ``top_pair_order_ids_s2``
     - 413
     - 403 / 10
     - 68 / 345
     - 11, 4
     - 88 (38), 95
     - 2,910, 43
   * - ``top_pair_order_row3_s1``
     - 410
     - 402 / 8
     - 43 / 367
     - 5, 5
     - 80 (15), 84
     - 3,532, 45
   * - ``top_pair_order_row3_ids_s2``
     - 413
     - 391 / 22
     - 60 / 353
     - 12, 5
     - 86 (27), 94
     - 2,943, 43

Most responses of the pair take class 0 on the first hop and class 1 on
the last, so most of them switch on a later early hop. About one response in
five already enters the mesh behind one with a higher sequence number,
reads and writes alike, so the initiator NI reorders far more often than
the mesh alone makes it. Overtaking in the mesh stays rare, 5 to 16 of
about 410 responses a run.

``top_pair_order_row3_hot_s3`` runs the row 3 form with up to 24 open
writes from each of the twelve masters outside row 3. It failed on the RTL
of commit 5c4ddda and passes on that of commit c9d6c19, whose timing
differs. On the RTL of commit 5c4ddda a
64-byte write from tile 2 to tile 14, handed over at cycle 2,516 and taken
at the port at cycle 2,517, ended in SLVERR at cycle 5,424 with nothing
executed at the slave, where the scoreboard expects OKAY on a fabric
without faults. The pair's own checks passed in that run (7 responses
overtaken in the mesh). A probe with eight open writes a master, row 0,
seed 1 and up to 28 open at the pair's master ended one write from tile 13
to tile 1 in the same way. Whether the slot timed out twice at the congested target
was not traced. The AXI rule of one error response holds, but the
scoreboard has no notion of congestion, and a timeout that ends a write
with nothing executed on a fabric without faults is not in the model's set.

Fault sweep under traffic
~~~~~~~~~~~~~~~~~~~~~~~~~

The sweep covers every single dead router or link and 200 two-fault maps.
Its maps come from the enumeration in the routing model
(``sweep_entry`` in ``tmw_ref_route_pkg``): entries 0 to 39 are the single
sites in the model's numbering (routers 0 to 15, horizontal links 16 to 27,
vertical links 28 to 39), and entries 40 to 239 are 200 different two-fault
maps drawn by a 32-bit xorshift from the named seed ``SweepSeed``
(``0x5EED2026``). The same draw decides whether the two faults of a map
appear in one cycle or apart. The routing model's own sweep,
``tb_route_sweep``, walks the same 240 entries, checks that they are all
different maps with the right number of faults, and prints for each map the
live pairs, the pairs each algorithm delivers, and the pairs the protocol
model must deliver. That last figure is the one the top-level sweep checks.

``+test=fault_sweep`` runs entries ``+first`` to ``+first + +maps - 1``.
Each map runs as follows.

- The forces of the last map are released and the fabric is reset, and the
  test reseeds its generator from the seed and the entry, so a map reruns
  alone with the same traffic. Its timing can still differ by a few cycles
  from the run on its line, so a failure may need the whole line to show
  again (map 49 does).
- Every master issues 24 random reads and writes (``+count``), up to 8
  open, to random targets other than its own tile: every burst type, size
  and alignment, random strobes, 25 % critical, shared, error and unmapped
  regions, with slave latency and backpressure drawn per tile.
- 100 to 300 cycles in, the test waits up to 400 cycles for the head of a
  multi-flit packet on a link of the first site (for a router, any of its
  links) and forces the site dead half a cycle after that edge, so the
  packet is cut. A two-fault map in one cycle waits for either site and
  forces both. A map with its faults apart forces the second site 50 to 450
  cycles later, again under a packet. The report says when a site carried
  no packet within the wait.
- The traffic goes on through detection, announcement and rerouting and is
  drained. Transactions open at a fault change may end as either map
  allows, and so may those that start within 300 cycles after it, because
  their packets can leave before the routers have announced the fault.
- Every live pair then writes one 64-byte piece and reads it back. A pair
  is delivered when both end in OKAY with correct data, and the model
  predicts the pairs for which both the write and the read must be
  delivered.

Per map and in total the test prints the transactions and their responses
by kind, corrupted completions (read data wrong, or a target image that
differs from the model at the end), duplicated executions (a write, or a
read of a non-idempotent target, executed twice), executions that match no
master request, responses the master could not match, transactions found
without a response, responses outside the model's set, and the live pairs
delivered against the model. A map fails on any of these counts above zero
or on fewer delivered pairs than the model predicts. A hung transaction is
caught after 6,000 cycles and ends the run, so the maps after it on that line
do not run. Masters do not target their own tile, because a router made
dead by forcing its links is still alive to its own tile, unlike a dead
router of the specification.

``make sweep`` runs ``dv/tests_sweep.txt``: the two long random seeds
first, because they are the longest lines, then the 240 entries two a line,
in lines that alternate between single and two-fault maps. It runs outside
CI with two lines at once unless ``JOBS`` is given, and ``TESTS`` selects
lines. The summary reads the logs of the selected lines only, which are
removed before the run, and adds up their map reports, in total and apart
for the single and the two-fault maps. It also prints the wall time. The
target fails when a map that a selected line should run has no report, or
when a report does not parse. The lines ``top_fault_sweep_05`` and ``_40``
of the test list run three entries of it in CI.

``+test=fault_sweep +case=repeat_path`` runs the directed form of open
case 4 instead of sweep entries, and ``+trace_src`` and ``+trace_dst`` print
every head between two tiles on every link of the mesh, with its VC,
algorithm, unreachable and poison bits and the header fields, and every AR
and AW that the slave of either tile takes from the other.

Faults are injected on the link nets of the mesh. A dead link has its forward
and credit bundles forced to zero in both directions, which is an
uncorrectable word at both ends. A dead router has every link around it
forced the same way, so its own tile stays connected to its router but to
nothing else. The fault tests use live pairs only (both routers alive,
source and destination different). A corrupted flit has two payload bits of
its codeword flipped for one cycle, chosen by the valid, VC and flit type
fields of the control word on the same bundle, and every such test fails
when no flit was corrupted. Between two fault maps the forces are released
and the fabric is reset, which clears every dead port.

Throughput counts six flits per completed transaction, because a 64-byte
write carries five flits out and one back and a read one out and five back.
The figure is the number of completed transactions in the measured window
times six, divided by sixteen nodes and by the window in fabric cycles.

Latency and read stream
~~~~~~~~~~~~~~~~~~~~~~~

The latency requirement is given in fabric cycles, and we count it as the
architecture's budget does, in rising edges of the fabric clock. A read's
latency is the number of fabric edges from the AR handshake at the initiator
port up to, and not including, the target clock edge at which the target port
offers its AR (the slave is always ready in this test). The hop count is
worked out in the test from the tile coordinates (``x = t % 4``,
``y = t / 4``), and the limit is 10 plus 4 per hop. The test also prints the
elapsed time between the two handshakes in fabric periods. It is longer than
the edge count by the phase at each end and is not checked.

The latency of a pair depends on two phases: that of the initiator clock at
the fabric clock, where the AR enters the fabric, and that of the target clock
at the fabric clock, where it leaves. The fabric between the two crossings is
synchronous, so the second phase is fixed by the fabric edge that follows the
handshake. The test learns the first edge and the period of every clock and
places each read at a chosen handshake edge. A pair is read in a grid of
4 × 16 cells: the handshake's phase at the fabric clock in quarters of a
fabric period, and the target clock's phase at the next fabric edge in
sixteenths of its own period. Each cell takes one read. Pairs whose clocks
never reach some cells within 4,000 endpoint cycles, such as a tile reading
its own target or a target whose period shares a large factor with the
fabric period, are read in every cell they reach. Each read starts 24 fabric
cycles after the previous one completed, so the fabric is idle.

The read stream is measured in steady state. The window opens at the 101st
completion, well after the first response and after the 32 slots have turned
over three times, and it spans the next 4,000 reads (20,000 cycles at the
limit). Its ends are completions seen on the endpoint clock of tile 5, so the
edge count between them can differ by one from the count between the fabric
edges that delivered them. A stream at exactly one read every five cycles
therefore reads at most 20,001 cycles, which is the bound. A stream that loses
one cycle in 2,000 reads exceeds it.

The requirement is one read every four cycles with 32 reads over a round trip
of about 130 fabric cycles. ``top_read_stream_rt130`` builds that round trip
with a slave latency of 101 endpoint cycles at tile 6, and first times one
read alone from its AR handshake to its RLAST at tile 5's port. Its bound is
16,001 cycles. One local output carries the five flits of every response to
tile 5, so no stream can pass it, and ``top_read_stream_rt130_five`` holds the
same stream to the local output's 20,001 cycles.

Checking the checker
~~~~~~~~~~~~~~~~~~~~

Before the fabric was complete, the testbench was brought up against a
behavioural model of the fabric that was written for that purpose and not
kept. The random test found two faults of that model (same-ID write responses
returned out of order, and a narrow write split so that one part was written
twice), which shows the order and duplicate checks at work. Four more faults
were then planted in it one at a time, and ``+test=random +seed=1`` failed on
each:

.. list-table::
   :header-rows: 1

   * - planted fault
     - first error reported
   * - one write sent to its slave twice
     - write executed twice
   * - one bit of read data flipped on one target
     - read byte differs from the model
   * - one write response dropped
     - wrong response code, then a hung transaction
   * - OKAY instead of DECERR for unmapped writes
     - response OKAY, expected DECERR

Review cases
------------

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - case
     - test
     - status
   * - DR-1
     - ``tb_route_cdg`` (routing model) and ``top_square``
     -
   * - DR-2
     - ``top_lost_response``, ``top_slow_write`` (response cache after a
       response that expired)
     -
   * - DR-3
     - ``top_lifetime``
     -
   * - DR-4
     - ``top_hold_response``, ``top_slow_write``, ``top_slow_read``,
       ``top_slow_read_non_idempotent``
     -
   * - DR-5
     - ``top_fault_link_mid``, ``top_fault_apart``
     -
   * - DR-6
     - ``top_late_wdata``
     -
   * - DR-7
     - ``top_reset_fabric``, ``top_reset_ep``, ``top_reset_first``
     -
   * - DR-8
     - ``top_fault_frozen``, and the router unit test
     -
   * - DR-9
     - ``alloc_dr9`` (allocator unit test)
     -
   * - DR-10
     - ``top_excl``
     -
   * - DR-11
     - ``top_crit_corrupt``
     -
   * - DR-12
     - ``top_latency_y0`` to ``_y3`` and the header budget assertion of the top
     -
   * - DR-13
     - ``top_strobe_resend``, ``top_strobe_resend_narrow``
     -
   * - DR-14
     - ``top_read_stream``, ``top_read_stream_rt130``,
       ``top_read_stream_rt130_five``
     - the required rate is missed (Results)
   * - DR-15
     - ``make sweep`` (the fault sweep under traffic), run time below
     - every map ran on commit ``fe905c5``, see Results
   * - SR-1
     - ``make sweep``, ``top_fault_sweep_*``, ``top_fault_single_*``,
       ``top_fault_double_*``, ``top_fault_apart``, ``top_resend_cut``
     -
   * - SR-2
     - ``top_reread_order``
     -
   * - SR-3
     - router unit test
     -
   * - SR-4
     - ``top_reset_slow_slave``
     -
   * - SR-5
     - ``top_kill_router``
     -
   * - DR-19
     - ``top_allowance_idempotent``, ``top_allowance_non_idempotent``,
       ``stress_hot_target_10`` (sweep list). The lifetime is one register
       for the whole fabric, so two tiles can no longer be programmed apart,
       and no top-level test tries to
     -

Test plan
---------

The test plan names the cases that the top-level tests must reach, each
with a cover point of the same name. The cover points are bound into the
fabric from outside by ``dv/cover/tb_cover_bind.sv``, so the RTL holds none
of them, and they are compiled with the top-level testbench on both
simulators. ``make coverage`` measures them with Verilator's
``--coverage-user`` and fails when one of them is not hit. A point bound
into a unit that has several instances (every input port, every switch
allocator) counts as hit when any instance hit it. The results are in the
note Coverage.

The last column names the whole-fabric tests that reached the point. We
ran each of them once on the simulator at its list settings, with a print
at the first hit of every point added to a copy of the cover modules, so
these are hits seen on the simulator and not figures of ``make coverage``.
Tests that aim at a point but were not run this way are given in
parentheses. Every test outside the parentheses belongs in
``COVERAGE_TOP_TESTS``, so that the coverage run takes a test for each
point.

.. list-table::
   :header-rows: 1
   :widths: 26 46 28

   * - cover point
     - case, as the point samples it
     - tests that hit it
   * - ``cp_fault_in_row``
     - a fault between source and destination in one row: a head enters a
       router on a detour while its source and destination share a row
     - ``top_fault_single_00``, ``top_fault_double_00``,
       ``top_fault_link_mid``, ``top_restore``, ``top_kill_router``
   * - ``cp_fault_in_column``
     - the same for a source and destination in one column
     - ``top_fault_double_00``, ``top_kill_router``
   * - ``cp_detour_to_edge_column``
     - a destination column at the mesh edge: a head on a detour toward
       column 0 or 3
     - ``top_fault_single_00``, ``top_fault_double_00``,
       ``top_fault_link_mid``, ``top_restore``
   * - ``cp_link_killed_mid_packet``
     - a link killed mid-packet: an input port dies while one of its VCs
       holds an open packet (head taken, tail not yet)
     - ``top_fault_link_mid`` (``top_fault_frozen``)
   * - ``cp_copy_behind_window``
     - a second copy after the window has slid past it: a target drops a
       copy whose sequence number is older than its window
     - ``top_copy_behind``
   * - ``cp_copy_expired``
     - a target drops a copy older than the lifetime
     - ``top_lifetime``
   * - ``cp_copy_window_reused``
     - a copy inside the window finds that its window entry never executed,
       because a later base skipped its sequence number
     - ``top_copy_window``
   * - ``cp_second_copy_dropped``
     - the second copy of critical traffic dropped as a duplicate
     - ``top_restore``, ``top_fault_link_mid``, ``top_reset_first``,
       ``top_resp_skip``, ``top_crit_corrupt``, ``top_kill_router``
       (``top_random_*``)
   * - ``cp_two_faults_one_row``
     - two faults announced at once in one row: two links of one row that
       share no router die in the same cycle, with the links of a killed
       router left out
     - ``top_row_faults``. The earlier form of the point, which counted
       any two links of a row, was hit in ``top_fault_single_00`` and
       ``top_fault_double_00`` only by a dead router taking down both of
       its row links
   * - ``cp_restore_under_traffic``
     - a restore pulse while a router input VC holds a flit
     - ``top_restore``, ``top_copy_window``, ``top_copy_behind``
       (``top_restore_router``)
   * - ``cp_resp_okay``, ``cp_resp_exokay``, ``cp_resp_slverr``,
       ``cp_resp_decerr``
     - each response kind taken by a master on B or R
     - OKAY in every test, EXOKAY in ``top_excl``, SLVERR in
       ``top_fault_double_00``, ``top_kill_router`` and ``top_reset_first``,
       DECERR in ``top_smoke`` and ``top_kill_router``
   * - ``cp_class_switch_xy``
     - a head changes its VC class (a turn from a Y port to the west
       output) on an Extended-XY route
     - ``top_fault_double_00``, ``top_kill_router``
   * - ``cp_class_switch_yx``
     - the same on an Extended-YX route
     - every test named here
   * - ``cp_unreachable_head``, ``cp_unreachable_router``,
       ``cp_unreachable_initiator``
     - the unreachable verdict: a head marked unreachable, the router event
       and the initiator NI event
     - ``top_fault_double_00``, ``top_kill_router``
   * - ``cp_vc_full``
     - a link input VC holds six flits, its whole depth
     - ``top_smoke``, ``top_restore``, ``top_lifetime``,
       ``top_fault_double_00``, ``top_row_faults``
   * - ``cp_config_bypass``
     - a config flit takes an output while a data flit that has its VC and
       a credit for that output waits for it (the bypass)
     - ``top_row_faults``. The earlier form, which took any waiting data
       flit, was hit in ``top_copy_window`` by a flit that had no credit
   * - ``cp_fabric_reset_alone``
     - a fabric reset with every endpoint out of reset and a router VC
       holding a flit in the cycle before
     - ``top_reset_first`` (``top_reset_fabric``)
   * - ``cp_endpoint_reset_alone``
     - an endpoint reset of one tile with the fabric and every other
       endpoint out of reset and a router VC holding a flit
     - ``top_reset_first`` (``top_reset_ep``, ``top_reset_ep_s2``)

Directed tests for the plan
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Four top-level tests were written for points and events that the other
tests did not reach. Each runs in about a minute on the simulator.

* ``top_resp_skip`` drives the drop of a second response copy whose path
  was lost after the first copy was sent. Tile 3 reads tile 6 as a critical
  transaction. The credits of the class 0 response VC on (2,1) east to
  (3,1) are withheld and filled with responses to tile 7, so the XY
  response copy fills the local input of router (2,1) and the YX copy
  cannot start. The held hop is eastbound because a westbound response may
  take the class 1 VC on an early hop and leave the held VC unfilled. Link
  (2,0)-(2,1) is then killed. The routing model must refuse YX from tile 6
  to tile 3 at router (2,1) itself and keep XY. The target unreachable
  counter must rise by exactly one and the initiator one must not. After a restore of that link
  the held link is killed, because the withheld credits of a response VC
  cannot be given back (see below), and the read must end OKAY with
  correct data from its resend.
* ``top_copy_window`` and ``top_copy_behind`` hold the only copy of a write
  from tile 0 to tile 7 in router (2,0) by withholding request VC 0 credits
  on (2,0) east to (3,0). Router 0 is killed, which must end the write with
  SLVERR at once, and restored. With link (0,0)-(1,0) killed, later reads
  from tile 0 to tile 7 go around on Extended-YX and move the target past
  the held sequence number, by one read or by 40. The lifetime of tiles 0
  and 7 is raised to 2000 cycles first, so the copy is released well inside
  it. The copy must then be dropped without executing, as ``stale_drop``
  with a first-error record of target NI 7 and code 6 inside the window,
  and as ``late_drop`` with no record behind it. A read-back must return
  the initial memory contents.
* ``top_row_faults`` kills links (0,1)-(1,1) and (2,1)-(3,1) in one register
  write while tiles 5 and 6 send 64-byte reads and writes to each other as
  fast as their slots allow. The domain registers of all routers must
  equal the routing model's 100 cycles later, and every transaction must
  end OKAY with correct data.

Each of the four was shown to fail on a copy of the RTL with one line
changed: the skip of the second copy disabled (``top_resp_skip``), a window
copy with an unwritten entry taken as owned (``top_copy_window``), every
sequence number taken as inside the window (``top_copy_behind``), and a
fault announced with count 2 (``top_row_faults``).

The skip is row m36 of the mutant table, so ``make mutants`` runs the
eastbound form of ``top_resp_skip`` against it. On commit 109ef14 the
mutant was killed by the target unreachable count (0 where 1 is expected,
``make mutants MUTANT_IDS=m36``). That count is the only check that sees
the mutant. Its YX copy is not dropped and is sent into router (2,1). A
probe run on the mutant, with a monitor on (2,1) south to (2,0), saw that
copy cross at cycle 667, after the restore of (2,0)-(2,1) at cycle 588, and
the read end OKAY from it at cycle 700, with five slave executions where
the unchanged RTL has six (the resend).

Two limits of the testbench's credit hold showed up here and are fixed.
The hold gave credits back only through idle credit words of the held VC,
so in a hold of the class 0 response VC none of the six withheld credits
came back, and its count took config flits for flits of VC 0. Refunds now
use any idle credit word and config flits are left out of the count, so
``top_copy_window`` and ``top_copy_behind`` check at the end that every
withheld credit came back. With the old count both fail that check (13
flits sent and 11 credits returned), as they do with the count started at
one. A hold of a response VC with its refund has run only as a probe
outside the test list.

The events that no test drove before are driven as follows:

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - event
     - stimulus and expected outcome
     - test
   * - no route for an early copy of a critical read
     - the XY copy is NACKed early while the YX copy is held, and every
       link of the source router dies before the copy is due. The refused
       copy idles without a failure, and the read ends OKAY from the YX
       copy, with no timeout, resend or SLVERR event
     - ``ini_noroute_crit_one``
   * - no route for both copies
     - both copies are NACKed early, then refused, and the resend is
       refused too. The read ends with one SLVERR, reported with its own
       sequence number and address
     - ``ini_noroute_crit_both``
   * - skip of a second response copy
     - as ``top_resp_skip`` above
     - ``top_resp_skip``
   * - NI registers at unused offsets
     - every word of the NI block above tile 15 and every misaligned
       address of an NI register, written and read with the NI registers
       away from their reset values. Each must answer PSLVERR, read zero
       and change no register
     - ``regs_ni_unused``

The unit tests were shown to fail on changed copies of the RTL as well: the
no-route event failing the slot even with a copy still out
(``ini_noroute_crit_one``), the event idling no copy
(``ini_noroute_crit_both``), and the upper offset bits of the NI block left
out of its decode (``regs_ni_unused``). The default arms of the NI register
decode cannot be reached, because the register index is two bits wide and
each of its values is an NI register. They are excluded in
``dv/cover/exclusions.vlt``. The skip of a response copy is driven in the
whole fabric only, so the target NI's own testbench still misses it.

Release cases
~~~~~~~~~~~~~

The ``top_release_`` tests cover restores under load, a router killed under
its own response, responses that match no request, and two points of
splitting and conversion, through the ports and registers alone. Their
expected values come from the interface and register notes, the routing
model and the scoreboard. The slave model can
send one B, or one R beat with RLAST, that answers no request, and a monitor
records every handshake at the target ports and every R beat at the
initiator ports.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - what it checks
   * - ``top_release_restore_traffic_s1``
     - 64-byte traffic from all sixteen masters, each with 40 open, into
       slaves without latency. Six links, (1,2)-(2,2) first and five drawn
       from the seed, are killed one at a time by register. Each kill is
       lowered 5 to 30 cycles later and ``RESTORE.START`` is written in the
       next transfer. Once ``BUSY`` falls both ends must be alive with reason
       0, every domain register must equal the model's fault-free value and
       ``CNT_ROUTER_PORT_DIED`` must have risen by exactly two (one death at
       each end of the killed link). ``IRQ_STATUS.DEAD`` is then cleared and
       must stay clear for 200 cycles, with both ends still alive and the
       counter unchanged. The scoreboard judges every transaction. A link that
       does not come back is restored again before the next one, so that
       each link starts from a fabric without faults
   * - ``top_release_restore_traffic_s2`` to ``_s4``
     - the same with seeds 2 to 4, which draw other links and delays
   * - ``top_release_restore_dying_s1``, ``_s2``
     - the same traffic with 8 open per master. Link (1,2)-(2,2) is killed
       by register, lowered 5 to 30 cycles later and restored. In the cycle
       in which the restore pulse reaches the routers, every bundle of a
       second link drawn from the seed is forced to zero, and the test checks
       that both of its ends die in that cycle, the one before the fault
       managers act on the pulse. Once ``BUSY`` falls the restored link must
       be alive at both ends with reason 0. After the heartbeat timeout the
       forced link must be dead at both ends with one reason and every domain
       register must equal the model's value for that link alone. The force
       is then released and restores must bring every port back, with the
       scoreboard judging every transaction
   * - ``top_release_local_cut``
     - link (2,2)-(2,3) and routers (1,0) and (3,3) are killed, and tile 3
       reads 2 KB from tile 8 in one burst. Router (3,0) is killed so that
       the kill reaches its control input two cycles after the head of the
       third response packet at its local output, which the test checks.
       Every kill is lowered two cycles later and the restore follows 270
       cycles after that. From the restore write on, tile 3 sends eight
       reads with the ID of the cut read (every second one critical, so that
       responses come back on both classes) and a critical write to tile 8,
       and once every port is alive four reads, a read-back and the 2 KB read
       again, which must end OKAY. From the restore on, every packet at the
       local output of router (3,0) must begin with its own head and carry at
       most four data flits. ``+cut_packet`` and ``+cut_offset`` move the
       kill to another packet or cycle
   * - ``top_release_stray_{b,r}_t{0,5,4}``
     - the slave of tile 0 (64 bits), 5 (128 bits) or 4 (256 bits) sends a B,
       or an R beat, with ID 0x37 while nothing is owed. The port must take
       it, and ``CNT_TGT_UNEXPECTED_RSP`` and ``UNCORR_TOTAL`` must rise by
       one, ``IRQ_STATUS.SLAVE`` must be set and the first-error record must
       name the target NI of that tile with code 10 and the ID in
       ``ERR_FIRST_SEQ``. After a fabric reset of 2 to 20 cycles and 100
       cycles more, tiles 6 and 7 read back 8 bytes each and tiles 8 and 9
       write 8 bytes. Each must reach the slave once and end OKAY with
       correct data
   * - ``top_release_stray_drain_{b,r}_t{0,5,4}``
     - the same response after a fabric reset with nothing owed, as after
       power-up, followed by the four accesses; then a write held at the
       slave across a fabric reset and the response sent in the drain that
       follows. It must be counted, the new requests must not reach the slave
       until the held write has run, and they must end OKAY
   * - ``top_release_stray_reads_{b,r}_t{5,4,0}``
     - one B or R beat with ID 0xe7 while nothing is owed, then four 64-byte
       reads of that target from tiles 2, 6, 9 and 13. The counter must rise
       by exactly one and the reads must end OKAY with correct data
   * - ``top_release_wide_read_lanes``
     - tile 12 reads 4 bytes at 0x9_0000_0018 (target 9, 128 bits) after a
       32-byte write and read of the same lanes with bytes that are never
       zero. Every lane of the 256-bit beat but 24 to 27 must be zero. Tile 13
       reads 64 bytes at 0x0_0000_1580 (target 0, 64 bits), then one byte at
       0x0_0000_15bf with ARSIZE 5, and lanes 0 to 30 of that beat must be
       zero. Both addresses of the case are mapped, so they are used as given
   * - ``top_release_wrap_window``
     - tile 1 writes and reads a WRAP burst of two 2-byte beats at
       0x2_0000_0792. The slave of tile 2 must see one AW and one AR, each a
       WRAP of 4 bytes at that address, and the scoreboard checks the data

Results on the RTL of commit ``e082aff``, before the fixes of this release
(``make test``, two jobs), are in the table below. On the merged RTL of the
release (commit ``e0374dd``) every line passes. The restore wait of
``top_release_restore_traffic_s1`` turns on the traffic timing: on commit
``5cb80ee`` one of its links took 132 cycles (44 register reads) to drain, longer
than the test's 40 reads, and every later check of that run passed.

.. list-table::
   :header-rows: 1
   :widths: 28 14 58

   * - test
     - result
     - first failure
   * - ``top_release_restore_traffic_s1``
     - fail (``restore-ends-revive-apart``)
     - link (2,2)-(3,2), lowered 11 cycles after its kill: when ``BUSY``
       fell, router (2,2) still had its E port dead with reason 4 and router
       (3,2) its W port dead with reason 2 (heartbeat timeout), and
       ``CNT_ROUTER_PORT_DIED`` had risen by 3. Links (0,1)-(1,1) (both ends
       still dead with reason 4) and (0,1)-(0,2) (reasons 4 and 2) failed the
       same way, and each came back at a second restore. The scoreboard
       found no error
   * - ``top_release_local_cut``
     - pass
     - the kill reached router (3,0) two cycles after the head of the third
       response packet, which was on the class 1 response VC and ended
       without its tail. The packets after the restore each began with a
       head, including those on that VC, and no assertion fired. A
       failure of ``a_no_double_pop`` about 80 cycles after the restore has
       been seen for this case on this RTL, and it was not reproduced here: the test also passed with the kill in
       fifteen packets between the 3rd and the 24th at one to three cycles
       after the head, and in three runs with random traffic among the
       other tiles that hit the packet. With the format check started
       at the kill instead of the restore, on a copy of the testbench, the
       cut packet's last data flits were reported, so the check is live
   * - ``top_release_stray_b_t5``, ``_r_t5``, ``_b_t4``
     - fail (``unexpected-rsp-stops-target``)
     - the response is taken and counted, but after the fabric reset the
       target presents none of the four requests, and each ends in a fabric
       SLVERR after two timeouts
   * - ``top_release_stray_drain_b_t5``, ``_b_t4``, ``_r_t5``
     - fail (``unexpected-rsp-stops-target``)
     - with a B sent after the idle reset, the new requests reach the slave
       while the held write is still owed. With an R beat, the beat sent in
       the drain is not counted and the new requests end in SLVERR. Without
       any unexpected response the same sequence passes
   * - ``top_release_stray_*_t0``, ``top_release_stray_r_t4``,
       ``_drain_r_t4``, ``_reads_r_t4``
     - fail (``unexpected-rsp-lost-at-converter``)
     - at tile 0 assertions of the downsizer fail when the response is taken,
       a B with ID 0xe7 and every R beat are not counted, and reads after an
       R beat end in SLVERR. At tile 4 assertions of the upsizer fail on an R
       beat, which is counted five times (``UNCORR_TOTAL`` up by seven), and
       the reads after it end in SLVERR
   * - ``top_release_stray_reads_b_t5``, ``_r_t5``, ``_b_t4``
     - pass
     -
   * - ``top_release_wide_read_lanes``
     - fail (``wide-read-stale-lanes``)
     - the 4-byte read returns its bytes on lanes 24 to 27 and again on lanes
       8 to 11. The one-byte read returns bytes of the earlier read on lanes 0
       to 15
   * - ``top_release_wrap_window``
     - fail (``wrap-sent-as-incr``)
     - the slave sees two INCR requests of one beat each, at 0x792 and 0x790,
       on both channels

Local router kill under injection
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``top_local_kill_`` tests kill the router of a tile while that tile's
initiator NI injects, and restore it at once. A monitor on the local ports of
the mesh counts the places of each router's local input VCs that its tile
takes. A flit counts as taken when it is valid while ``local_dead_o`` is low,
and every pulse of ``local_in_credit_o`` frees one place (Router note, Local
port). When the router dies, every VC whose last flit from the tile left a
packet open takes one more place, for the tail that the router makes, and
that tail's credit frees it like a flit's. When the VC was full, the tile
owes that place until the next credit. More than six held, plus a place
owed, is a flit sent into a full VC, and a credit with none held is a credit
for no flit.

The ``top_local_kill_rsp_`` tests kill the router while its target NI
answers reads of other tiles, its initiator NI receives data, and writes
between other tiles cross the router. Their monitor counts the local input
in the same way and the local output from the flits it delivers and the
credits the NIs return, through the kill and the revival. Every local
output VC must hold between zero and six uncredited flits in every cycle.

Each test runs one sequence on tile T (``+tile``):

#. Fill. The slave of T takes no request while T writes 32 lines of 64
   bytes to its own target, and local input VC 0 must fill to exactly six
   flits and no more. This runs once before the kill as a check of the
   probe.
#. Stream. T reads six 256-byte bursts (INCR, AxSIZE 3, AxLEN 31) from its
   own target and then six from a neighbour drawn from the seed, and the
   neighbour writes six of the same shape to T. Slaves answer after 0 to 3
   endpoint cycles with every ready high, and the lifetime is the reset
   value.
#. Kill and restore. 25 to 140 cycles after the hand-over ``ROUTER_KILL``
   bit T is written to one, 11 cycles later to zero, and ``RESTORE.START``
   follows in the next transfer, back to back. The test drives these three
   writes itself, because the APB model leaves an idle cycle after each
   transfer.
#. Once ``BUSY`` falls, every router must be alive with reason 0 and
   ``CNT_ROUTER_PORT_DIED`` must have risen by the ports of router T and the
   facing ports of its neighbours alone. The fill is repeated, and then T
   and the neighbour write and read back 64-byte lines of T, and T of the
   neighbour. All of these must end OKAY with correct data.

Every transaction of the stream must end once, with correct data or SLVERR
as the scoreboard allows. A piece fails at most twice (Interface,
Responses) and a timeout is taken up to 33 cycles after the lifetime
(Initiator NI note, Recovery), so each transaction must end within
2 x (1024 + 33) + 400 = 2,514 cycles of its request. The 400 cycles are the
testbench's allowance for the wait of a read piece for a free slot and for
the port crossings. At the end no transaction may be open, no tile flit may
be held without its credit, every router must be alive and
``IRQ_STATUS.DEAD`` must not have been set again.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - case
   * - ``top_local_kill_t5_s1``, ``_s5``, ``_s10``
     - tile 5 (128-bit initiator and target), three timings
   * - ``top_local_kill_t5_crit_s1``
     - tile 5 with every transaction of the tile critical
   * - ``top_local_kill_t15_s1``, ``_s4``
     - tile 15 (256-bit initiator, 64-bit target). In ``_s1`` local input
       VC 0 holds no flit of the tile when the router dies
   * - ``top_local_kill_t2_s5``
     - tile 2 (64-bit initiator)
   * - ``top_local_kill_t8_s6``
     - tile 8 (256-bit target)

The seeds were chosen from a run of 42 timings on the RTL of commit
``921465e`` so that the list holds each way the case failed there. All eight
lines pass on the design that counts the local port's credits through a
kill. Of the seven ``top_local_kill_rsp_`` lines, six pass, and
``top_local_kill_rsp_crit_t15_s4`` keeps its expected failure
``critical-repeat-bound``: a critical read of tile 7 from tile 15 ends 3,309
cycles after its request, past its deadline of 2,511 cycles. Its local port
checks pass.

Results
-------

The figures below come from ``make test`` on the simulator, one test at a
time, with the tests of this note at their list settings, on the committed
design after the fixes of the open cases that are closed below. Rows marked
"earlier run" were not repeated on that design. Run times are wall clock on a
shared machine under heavy load and only show the order of magnitude.

With the fault sweep, the long random test and the memory measurements in
place, all 41 top-level tests of the list and ``tb_route_sweep`` were run
again (``make test``, one test at a time, with the single-thread simulator
options of Memory of a run) and passed. The rows of ``top_random_long_s1``
and the sweep come from that run.

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - test
     - result
     - figure or first failure
   * - ``top_smoke``
     - pass
     - 544 transactions, 16,384 bytes compared, 48 s
   * - ``top_random_s1``, ``_s2``, ``_s3``
     - pass
     - 400, 400 and 960 transactions, 384, 391 and 925 OKAY, the rest
       SLVERR from the slave error region and DECERR
   * - ``top_random_long_s1``
     - pass
     - 1,600 transactions in 6,578 cycles, 1,521 OKAY, 42 SLVERR from the
       slave error region, 37 DECERR; every burst type and size 0 to 5 in
       both directions, critical and not (12 FIXED reads and writes of size
       5, the rarest shape); 285 s
   * - ``top_excl``
     - pass
     - 23 EXOKAY, and the two OKAY of the spoiled pair
   * - ``top_late_wdata``
     - pass
     - reads done 65 to 108 cycles after their AR while the write data
       waited
   * - ``top_latency_y0`` to ``_y3``
     - pass
     - see below
   * - ``top_throughput``
     - pass
     - 0.514 flits per node per cycle against 0.5 (5,479 transactions in
       4,000 cycles after 1,000 of warm-up)
   * - ``top_read_stream``
     - pass
     - one read every 5.0000 cycles (reads 100 to 4,100 in 20,000 cycles
       against the bound of 20,001), at the limit
   * - ``top_read_stream_rt130``
     - expected failure
     - a lone read takes 131 fabric cycles; one read every 4.9997 cycles
       (reads 100 to 4,100 in 19,999 cycles against the bound of 16,001) on
       commit 6b3e8ab
   * - ``top_read_stream_rt130_five``
     - pass
     - the same run against the bound of 20,001
   * - ``top_hold_response``
     - pass
     -
   * - ``top_protocol_filter_reexec``
     - pass
     - 61 reads, 90 executions at the slave (resends of held reads
       executed again at an idempotent target)
   * - ``top_protocol_repeat_overtakes``
     - pass
     - the held original crossed after the hold and executed first, and the
       repeat then left on Extended-YX and executed again; both reads
       returned the new data
   * - ``top_protocol_completion_after_lap``
     - pass
     - W0 drew sequence number 0 and W1 32; W0's slot gave up at cycle 730
       and the slave took W0 at 1,170, W1's resend left at 1,439, the slave
       took W1 at 1,521 and W1 ended OKAY at 1,558; 55 s
   * - ``protocol_completion_after_seq_lap`` (sweep list)
     - pass
     - W0 and W1 both drew sequence number 0, with 8,191 reads between
       them; the slave took W0 at cycle 19,071, after W1's first copy had
       left at 19,009, W1's resend left at 19,327, the slave took W1 at
       19,409 and W1 ended OKAY at 19,446; 8,193 transactions in 19,548
       cycles, 980 s
   * - ``top_protocol_confirm_cap_sync``
     - pass
     - 8 sequence numbers drawn, 6 syncs and 22 corrupted flits while the
       fault lasted; after it one sync and one acknowledge, the write and
       the read OKAY, no drop at the target; 67 s
   * - ``protocol_confirm_cap_sync_shipped`` (sweep list)
     - pass
     - 4,095 sequence numbers drawn (0 to 4,094), 6 syncs, 8,196 request
       flits swallowed and 8,190 timeouts while the fault lasted (until
       cycle 16,858), with no read of tile 0 at tile 6's slave; after it a
       sync with base 4,095 and its acknowledge, the write (sequence number
       4,095) and the read OKAY, no drop at the target; 4,100 transactions
       in 17,198 cycles, 755 s
   * - ``top_protocol_late_sync``
     - pass
     - the sync (base 4) left at cycle 803 with no copy of tile 0 at tile
       6 yet, crossed (1,0)-(2,0) 404 cycles later, after the eight reads
       had run and the last critical read had ended at 943; acknowledge of
       base 4, ``dup_drop`` up by four, no NACK, no stale or late drop; 61 s
   * - ``protocol_late_sync_shipped`` (sweep list)
     - pass
     - 4,091 critical reads given up unseen (16,364 request flits
       swallowed); the sync (base 4,091) left at cycle 17,448 with no copy
       of tile 0 at tile 6 yet and crossed (1,0)-(2,0) 404 cycles later,
       after the last critical read had ended at 17,588; acknowledge of
       base 4,091, ``dup_drop`` up by four, no NACK, no stale or late drop;
       4,105 transactions in 18,180 cycles, 848 s
   * - ``top_protocol_repeat_then_give_up``
     - fail (tagged ``repeat-waits-for-resend``)
     - R1's resend left tile 0 at cycle 673 and R0's re-executed data
       reached it at 733, but the repeat left only at 1,089, after the
       resend's timeout. The hold had to end at 1,016, the resend crossed
       (1,1)-(2,1) at 1,021 and ran as the next sequence number (four reads
       of tile 0 at tile 6, no late drop). R1 then ended with SLVERR at
       1,135 after the repeat's unreachable NACK, and R2 (base offset 0)
       ended OKAY, so each read still had one response. Commit ``9a48cc7``
   * - ``top_protocol_repeat_then_router_give_up``
     - pass
     - R1's resend left at cycle 673, router (0,0) was killed at 764 and R1
       ended with SLVERR at 784 without a repeat; R2 ran at tile 6 by 926,
       the hold ended at 929, and the resend crossed (1,1)-(2,1) 261 cycles
       after it left; target ``late_drop`` up by one, ``stale_drop`` and
       ``dup_drop`` unchanged, three reads of tile 0 at tile 6, no error
       record of tile 6. Commit ``9a48cc7``
   * - ``top_crit_corrupt``
     - pass
     - three corrupted response copies, three correct reads
   * - ``top_lost_response``
     - pass
     -
   * - ``top_strobe_resend``
     - pass
     -
   * - ``top_strobe_resend_narrow``
     - pass
     - four transactions, four executions: the lost-response write was
       answered from the cache
   * - ``top_reread_order``
     - pass
     - both reads returned the new value
   * - ``top_reset_fabric``, ``_s2``, ``_s3``
     - pass
     - on commit c9d6c19 write #308 from tile 1 (a 128-byte wrap burst of
       64-bit beats) was first presented at the 256-bit target 11 seven
       fabric cycles after the fabric reset, held by the upsizer; the port
       slices now cut such a request (Conversion note), and the test passes
       on commit 9be5065
   * - ``top_reset_ep``, ``_s2``
     - pass
     - 18 and 0 transactions open at the two resets, and 343 and 146 in
       ``_s2`` (30 of tile 5's and 12's own abandoned)
   * - ``top_reset_slow_slave``
     - pass
     - the old read ended SLVERR, the new read OKAY 444 cycles later, after
       the slave's old response
   * - ``top_reset_first``
     - pass
     - on commit c9d6c19 write #729 from tile 2 was first presented at the
       256-bit target 4 seven fabric cycles after the fabric reset, which the
       port slices now prevent (commit 9be5065). The APB write in the first cycle after the fabric reset takes effect
       with the register block's late setup; 128 transactions open at the
       fabric reset and 8 of tile 6 open at its endpoint reset
   * - ``top_fault_link_mid``
     - pass
     - 60 writes and reads over the killed link, all OKAY
   * - ``top_fault_frozen``
     - pass
     - 60 transactions, all OKAY; router (2,0) reports its W port dead for a
       fatal control error and router (1,0) its E port dead
   * - ``top_kill_router``
     - pass
     - the 24 held reads and 8 later reads of the killed tile each end with
       one SLVERR, and the traffic among the other tiles completes
   * - ``top_kill_link``
     - pass
     - 60 transactions, one SLVERR
   * - ``top_lifetime``
     - pass
     - the held copies crossed 1,231 and 1,177 cycles after their requests;
       target ``stale_drop`` 0 to 2, ``dup_drop`` 0 to 0; first error
       record ``0600a223`` (target NI, tile 10, stale drop, overflow)
   * - ``top_square``
     - pass
     - 240 transactions, 598 pieces, in 2,856 cycles, all OKAY
   * - ``top_qos``
     - pass
     - 3 and 5 reads, 2 and 4 writes at the held slaves; 100 reads and 20
       writes in 800 cycles, the refill exactly; every level as mapped
   * - ``top_restore``
     - pass
     - the link came back at the first restore, 136 heads crossed it in the
       next 800 cycles, domain registers equal to the model before and
       after
   * - ``top_fault_random_s1``, ``_s2``
     - pass
     - links (2,2)-(3,2) and (2,1)-(2,2) die with 145 and 163 transactions
       open; 480 transactions each, 459 and 455 OKAY
   * - ``top_restore_router``
     - pass
     - 1,239 transactions, 177 SLVERR from tile 9 and to it while the
       router was dead; alive after the first restore
   * - ``top_fault_single_00``, ``top_fault_double_00``
     - pass
     - 420 of 420 and 386 of 392 live pairs delivered, equal to the model
   * - ``top_fault_single_07``, ``_12``, ``_17``
     - pass (earlier run)
     - see below

Zero-load latency from AR to AR over every pair and every phase cell it
reaches, against 10 plus 4 per hop (``make test TESTS="top_latency_y0
top_latency_y1 top_latency_y2 top_latency_y3"``, commits 18fdb75 and
703b810, the RTL of 5c4ddda). The longest elapsed time is printed, not
checked:

======  =====  =====  =====  ===============  ==============================
hops    pairs  worst  limit  longest elapsed  note
======  =====  =====  =====  ===============  ==============================
0       16     10     10     10.88 periods    met, 10 in every read
1       48     14     14     14.87 periods    met, 14 in every read
2       68     18     18     18.88 periods    met, 18 in every read
3       64     22     22     22.89 periods    met, 22 in every read
4       40     26     26     26.88 periods    met, 26 in every read
5       16     30     30     30.88 periods    met, 30 in every read
6       4      34     34     34.87 periods    met, 34 in every read
======  =====  =====  =====  ===============  ==============================

The four tests made 15,075 reads. 224 of the 256 pairs reached all 64
phase cells, and the others every cell their clocks reach (7 to 46). Every read
ended OKAY, and no pair took a different number of cycles in any cell, at any
initiator and target width. The AR path therefore sits at its limit at every
phase the testbench produces, with no cycle to spare, as the architecture's
budget has none. In elapsed time the longest read of each hop count is 0.87
to 0.89 fabric periods over the limit, and that of each width pair 0.82 to
0.89. The edge count leaves out the time from the handshake to the next fabric edge and from the
last fabric edge to the target's AR, and the elapsed time holds both.

Fault maps on an idle fabric, from ``top_fault_single`` and
``top_fault_double`` on an earlier commit, with the faults forced before any
traffic. Each map took about 950 fabric cycles. Of the 240 maps we then ran:

======================  ====  ==========  =========  =====  ====================
maps                    run   live pairs  delivered  model  note
======================  ====  ==========  =========  =====  ====================
single, sites 0 to 39   32    7,320       7,320      7,320  1.0000 delivered
two faults, maps 0..19  16    3,396       3,262      3,262  0.9605 delivered
======================  ====  ==========  =========  =====  ====================

In every map that ran, the pairs delivered equal the pairs the model
predicts, with no corrupted or duplicated completion. Single maps 4, 5, 10,
11, 16, 17, 20 and 21 and two-fault maps 6, 7, 14 and 15 were killed by the
machine running out of memory (case 3) and give no figure. The other 180
two-fault maps were not run. Four of the two-fault lines first failed on a
fault of the scoreboard (a write that had ended in SLVERR and never executed
still held its place in the expected order), which is fixed; the rerun of
maps 0 and 1 passes, and the delivered counts above did not depend on it.

Fault sweep under traffic. ``make sweep JOBS=4`` ran every map on commit
``fe905c5`` in one run, while other work loaded the machine (load average
18 to 28 on 8 cores). The list's lines were run in another order, the
two-fault maps 100 to 239 first, then maps 0 to 99, then the long random
lines, which were stopped unfinished once every map line had ended. The
120 map lines took 10,747 s of wall time, which is the measured run time
of DR-15 on four jobs. A line took 144 to 869 s, 352 s on average, for
4,334 to 16,744 fabric cycles.

.. list-table::
   :header-rows: 1
   :widths: 14 8 12 22 14 10 10 10

   * - maps
     - run
     - transactions
     - responses
     - corrupted, duplicated, unmatched, extra, missing, outside the model
     - live pairs
     - delivered
     - model
   * - single
     - 40
     - 33,600
     - OKAY 32,491, SLVERR 810, DECERR 299
     - 0, 0, 0, 0, 0, 0
     - 9,120
     - 9,120 (1.0000)
     - 9,120 (1.0000)
   * - two faults
     - 200
     - 163,728
     - OKAY 151,898, SLVERR 10,294, DECERR 1,536
     - 0, 0, 0, 0, 0, 1
     - 43,464
     - 41,866 (0.9632)
     - 41,866 (0.9632)

In every map, every transaction had exactly one response, no completion was
corrupted or duplicated, no response was missing, and the live pairs
delivered equal the pairs the model predicts. The live pairs and the model's
figure of every map equal those of the routing model's sweep (``make test
TESTS=tb_route_sweep``), whose protocol figure for the two-fault maps is the
same 41,866 of 43,464, against 42,344 (0.9742) for either algorithm alone.
One map failed: on map 179 one read ended in SLVERR where the model predicts
OKAY, the response outside the model in the table (case 4 below). The
figures are the sums of the map reports of every line's log, as the summary
of ``make sweep`` adds them.

The repeat rule that fixed map 179 and the converter and router changes of
this release came after that run. On the RTL of this release we ran the
lines of every map that had failed in an earlier run (maps 4, 5, 32, 33,
42, 43, 48 to 51, 86, 87, 136, 137, 144, 145, 150, 151, 178 and 179), and
all pass (``sweep_072`` and ``sweep_089`` on commit ``7a425d6``, the others
on ``9f1d3e5``, before the last change of the scoreboard's rule for late
executions of failed reads). An earlier partial run on commit ``f899591`` had covered maps 0
to 99.

Long random seeds. ``random_long_s2`` and ``random_long_s3`` ran in the
sweep run of this release (``make sweep JOBS=3``, commit ``f899591``) and
passed.

.. list-table::
   :header-rows: 1
   :widths: 18 14 12 30 14 12

   * - line
     - transactions
     - cycles
     - responses
     - read bytes compared
     - run time
   * - ``random_long_s2``
     - 6,400
     - 21,043
     - OKAY 6,121, SLVERR 156, DECERR 123
     - 285,077
     - 765 s
   * - ``random_long_s3``
     - 9,600
     - 31,248
     - OKAY 9,208, SLVERR 198, DECERR 194
     - 407,357
     - 1,012 s

With no fault in these runs the model allows SLVERR only in the slave error
region, so every SLVERR above came from there. Every burst type and size 0
to 5 went out in both directions, critical and not. The rarest shape was a
FIXED burst of size 5, with 16 reads and 17 writes (6 critical) in ``_s2``
and 34 reads and 48 writes (19 critical) in ``_s3``.

End-to-end tests at slow slaves, held credits and faults apart. These ran
with ``make test`` one or two at a time, on the commits given, most of them
on ``412f372`` or ``3e1f2a9``, which have the scoreboard's judgement over
several maps but not the answer allowance of the target NI. The last rows
ran on ``a3e4ec8``, the merge that brought the allowance.

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - test
     - result
     - figure or first failure
   * - ``top_fault_apart``
     - pass
     - the links died at cycles 492 and 1,560 with 127 and 128 transactions
       open; 2,333 transactions (OKAY 2,159, SLVERR 142, DECERR 32), 218 of
       240 live pairs delivered, equal to the model. No response of this
       seed needed the sequence of maps. Run on commit ``3e1f2a9``. It
       failed on ``a3e4ec8`` and passes again on ``3bf410c`` (Open cases,
       case 6)
   * - ``top_resend_cut``
     - pass
     - (1,0)-(2,0) died at cycle 82 under the write, which was NACKed and
       resent at once, (2,0)-(2,1) at 144 under the resend; the write ended
       SLVERR at 188 with no execution, the one response of the run that
       only the sequence of maps allows, and the pair then wrote and read
       OKAY. With the scoreboard and reference model of commit ``7b0b6ae``
       the same test fails: ``response SLVERR, expected OKAY``
   * - ``top_slow_write``
     - pass
     - late: resent at 1,151, slave let go at 1,172, OKAY at 1,516 from the
       cache after one execution; parked: OKAY after one execution
   * - ``top_slow_read``
     - pass
     - late: resent at 1,120, OKAY at 1,520 after two executions; parked:
       OKAY after one execution
   * - ``top_slow_read_non_idempotent``
     - pass
     - late: resent at 1,120, SLVERR at 1,484 after one execution; parked:
       OKAY after one execution
   * - ``top_response_hold``
     - pass
     - in its first form, which held (2,1) west to (1,1) before the early
       switch to class 1 was merged: refund from cycle 535, the write and the
       read OKAY at 560 and 564, two responses across after the refund, no
       resend, every credit back
   * - ``top_allowance_idempotent``, ``top_allowance_non_idempotent``
     - fail (then tagged ``answer-allowance-missing``)
     - without the allowance, copies that reach the last link at age 845
       execute, with no late drop and no resend. A read that reaches tile 6
       at age 971 executes, its response expires at tile 0, and the resend
       executes again (two executions, OKAY). At tile 10 the same read's
       resend is refused: ``read ... response SLVERR, expected OKAY``. Both
       ran on commit ``3e1f2a9``
   * - ``top_fault_random_s1``, ``top_fault_sweep_40``,
       ``top_stress_kill_restore_s1``, ``top_stress_excl_fault_s1``,
       ``top_stress_hot_target``
     - pass
     - on commit ``3e1f2a9``, with the judgement over several maps
   * - the ``top_stress_*`` tests of the list but ``top_stress_hot_target``,
       ``stress_kill_restore_rounds_s3``, ``stress_excl_fault_router_s1``
       (sweep list)
     - pass
     - without the stress tests' own rule for SLVERR over two fault states,
       on a copy of commit ``c2215b0`` with that rule taken out, before it was
       removed in ``1f9cc57``
   * - the seven ``top_stress_*`` tests of the list
     - pass
     - on commit ``fb865fd``, without that rule, with the early switch to
       class 1 and before the answer allowance
   * - ``top_slow_write``, ``top_slow_read``,
       ``top_slow_read_non_idempotent``, ``top_response_hold``,
       ``top_resend_cut``
     - pass
     - on ``a3e4ec8``, with the response hold in its eastbound form
   * - ``top_random_s3``, ``top_random_long_s1``
     - pass
     - on ``a3e4ec8``
   * - ``top_allowance_idempotent``, ``top_allowance_non_idempotent``
     - pass
     - on ``a3e4ec8``: every copy aimed inside the limit reached the last
       link at age 685 and executed without a resend or a late drop, every
       copy aimed past it reached the last link at 845 or 971, was counted as
       one late drop, and its resend executed once; ten pieces, all OKAY
   * - ``stress_hot_target_10`` (sweep list)
     - pass
     - on ``a3e4ec8``: 500 transactions, 867 executions at tile 10, 14
       transactions overdue, none of which ended in a fabric SLVERR
       (``make sweep TESTS=stress_hot_target_10``, 223 s)
   * - ``sweep_029``, ``sweep_068``, ``sweep_089`` (sweep list)
     - pass
     - maps 58, 59, 136, 137, 178 and 179, all with their two faults apart
       except 179; 4,884 transactions, 1,246 of 1,290 live pairs delivered,
       equal to the model; no response needed the sequence of maps;
       ``make sweep JOBS=2``, 763 s

The allowance tests and ``stress_hot_target_10`` were also run on a copy of
this testbench with the target NI and register block of the answer allowance
(commit ``6d8639c`` of its branch, before it was merged), and the allowance
tests again on a copy of commit ``1f9cc57`` with the RTL of that branch at
``4027aaa``. Both allowance tests passed each time, with the same figures: every copy aimed inside the limit reached the last link at age 685
and executed without a resend, every copy aimed past it reached it at 845
or 971, was counted as one late drop, and its resend executed once, all
OKAY. ``stress_hot_target_10`` passed there as well, with 957 executions at
tile 10 and 20 overdue transactions. Three of them still ended in a fabric
SLVERR, a write of tile 12 and two reads of tile 8, 2,559, 2,090 and 2,104
cycles after their requests, with both algorithms serving their pairs. Each
had been open for more than two timeouts, which the test allows because a
resend that arrives late is dropped too and the slot then fails a second
time (End-to-end protocol note, Answer allowance). On commit ``3e1f2a9``,
without the allowance, the line still fails as expected: three reads of
tiles 5, 2 and 8 end in SLVERR 1,241 to 1,847 cycles after their requests
with both paths healthy, outside the model.

Probe of the release RTL
~~~~~~~~~~~~~~~~~~~~~~~~

These runs looked for corruption, hangs and thin margins on the release RTL
(commit ``c2b293d``, whose RTL is that of ``c9d6c19``). The test rows they
added and the scoreboard change below came on later commits, named with
each run, and none of them touches the RTL. The machine was shared with
other work at a load average of 15 to 39 on 8 cores.

Throughput seeds. ``make test TESTS="top_throughput_s9 ... top_throughput_s16"``
and the same for ``mesh_throughput`` and ``mesh_throughput_rw`` (commit
``c75aa78``, the rows of ``mesh_throughput_rw`` on ``b02778d``). Every
seed passes. Together with seeds 1 to 8 the lowest whole-fabric figure is
still seed 6 at 0.502.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - test
     - seeds 9 to 16, flits per node per cycle (at least 0.5)
   * - ``top_throughput_s9`` to ``_s16``
     - 0.519, 0.531, 0.540, 0.525, 0.547, 0.546, 0.532, 0.538
   * - ``mesh_throughput_s9`` to ``_s16``
     - 0.528, 0.527, 0.546, 0.544, 0.519, 0.522, 0.551, 0.531
   * - ``mesh_throughput_rw_s9`` to ``_s16``
     - 0.566, 0.558, 0.566, 0.570, 0.557, 0.556, 0.570, 0.567

Fault sweep sample. ``make sweep JOBS=2`` ran every second line of the
sweep list, that is every map whose number leaves 0 or 1 when divided by
four, 20 single and 100 two-fault maps, in three runs: every fourth line
from ``sweep_000`` to ``sweep_112`` on commit ``65a0f96`` (1,173 s), from
``sweep_004`` to ``sweep_116`` on ``af4ee54`` (496 s), and from
``sweep_002`` to ``sweep_118`` on ``af4ee54`` (613 s). A line took 28 to
125 s. On map 176 three transactions had no response within the
scoreboard's limit of 6,000 cycles (case below), so its line stopped and
map 177 did not run. The other 118 maps passed.

.. list-table::
   :header-rows: 1
   :widths: 14 10 12 30 18 16

   * - maps
     - run
     - transactions
     - responses
     - corrupted, duplicated, unmatched, extra, missing, outside the model
     - live pairs delivered, model
   * - single
     - 20
     - 16,800
     - OKAY 16,272, SLVERR 380, DECERR 148
     - 0, 0, 0, 0, 0, 0
     - 4,560 of 4,560, 4,560
   * - two faults
     - 98
     - 80,164
     - OKAY 74,364, SLVERR 5,030, DECERR 770
     - 0, 0, 0, 0, 0, 0
     - 20,464 of 21,266, 20,464
   * - map 176
     - stopped
     - 384, 381 answered
     - OKAY 341, SLVERR 32, DECERR 8
     - 0, 0, 0, 0, 3, 0
     - not reached

Map 176 (routers (2,2) and (3,2) dead, 396 cycles apart) leaves tile 15
with its west link only. Every master issued its 24 transactions, and three
of tile 15 had no response after 6,000 cycles: write #284 and read #334 to
tile 6 and write #315 to tile 12, which has the ID of #284 and waits for its
B. The line ``top_fault_sweep_176`` of the test list reruns it and fails the
same way (expected failure ``pieces-wait-two-timeouts-each``). With
``+trace_src=15 +trace_dst=6`` every request from tile 15 to tile 6 reaches
tile 6 on Extended-XY through row 3, column 1 and row 1 and executes, and
every response is dropped as unreachable on its first hop, east from
router (2,1), since both algorithms from (2,1) to (3,3) run into a dead
router. The copy of sequence number 2 was cut when router (2,2) died at
cycle 351, and the copies of 3 to 6 that followed were answered with NACK
early. The protocol note sends an early copy again only once its sequence
number is the oldest open one to its destination (Initiator NI, Sending and
failures), and with every response lost a piece stays open until its
second timeout. The pieces to tile 6 therefore leave one at a time, one
send about every 1,055 cycles (2 at 1,406 as its resend, 3 at 2,461 and
3,521, 4 at 4,576 and 5,626, 5 at 6,681), each executes at tile 6 and
fails twice, and write #284 (pieces 4 and 5) is still open 6,000 cycles
after it was handed over. On a copy of the testbench with the
scoreboard's limit at 60,000 cycles (and the watchdog and drain raised to
match) the same line passes: map 176 drains by cycle 15,314 with all 748
transactions answered (OKAY 682, SLVERR 58, DECERR 8), nothing corrupted
or duplicated, and 170 of 182 live pairs delivered, as the model says, and
map 177 passes too. So nothing hangs for good, but the wait grows by two
timeouts for every piece queued behind the first, and nothing in the notes
bounds it. We read it as a limit of the protocol rules rather than a fault
of the RTL against them. It is very likely the unexplained one-at-a-time
sending of case 6 under Open cases.

Long random seeds. ``random_long_s2`` (6,400 transactions, 18,078 cycles,
OKAY 6,134, SLVERR 144, DECERR 122, 285,016 read bytes compared, 304 s) and
``random_long_s3`` (9,600 transactions, 29,843 cycles, OKAY 9,206, SLVERR
204, DECERR 190, 400,940 bytes, 434 s) pass in the same ``make sweep``
run. ``top_random_long_s1`` of the test list passes on commit ``b02778d``
(1,600 transactions, 6,189 cycles, OKAY 1,521, SLVERR 42, DECERR 37).

Stress seeds. ``make test`` with three more seeds of each stress case:

.. list-table::
   :header-rows: 1
   :widths: 40 12 48

   * - tests
     - result
     - commit, note
   * - ``top_stress_ep_reset_critical``, ``_alive``,
       ``top_stress_reset_dead_link_s1``, and ``_s3`` to ``_s5`` of each
     - pass but one
     - ``c75aa78``; ``top_stress_reset_dead_link_s5`` failed (below) and
       passes with the port slices of commit 9be5065
   * - ``top_stress_kill_restore_s3`` to ``_s5``
     - pass
     - ``b02778d``; 1,046 to 1,169 transactions, 127 to 141 SLVERR each
   * - ``top_stress_excl_fault_s3`` to ``_s5``
     - pass
     - ``b02778d``; 258, 267 and 268 EXOKAY
   * - ``top_stress_late_read_s3`` to ``_s5``
     - pass
     - ``b02778d``; the same 1,039 cycles and eight SLVERR in each, so the
       seed changes nothing that this test checks
   * - ``top_stress_ep_reset_same_id_s1`` to ``_s3``
     - pass
     - ``65a0f96``; see below

``top_stress_reset_dead_link_s5`` kills link (2,2)-(2,3) at cycle 339 and
resets the fabric at cycle 973 with 128 transactions open. Write #726 of
tile 6 (ID 1, 30 beats of 8 bytes at ``0x040060091f``, critical) is first
presented at target 4, a 256-bit port, at cycle 983, 8 fabric cycles after
the reset began, where the interface allows no new request after the first
port edge of the reset and the scoreboard four cycles. This is the case of
``new-request-after-fabric-reset`` at a 256-bit target again, and the row
carried that tag. It failed the same way on ``b02778d``, and passes on
the merge of the port slice change, which cuts such a request (commit
9be5065), so the tag is gone.

Same-ID writes around an endpoint reset. The interface note orders the
executions of one initiator's requests at one target by acceptance, each
at most once, and lets a fabric SLVERR stand for a transaction that may not
have executed (Initiator ports, Responses and Ordering). Its table of
resets answers every request that reaches a target in its endpoint reset
with SLVERR, and the target NI note (Resets) records such a copy as
answered in place of an execution, so the expected sequence number moves
past it and a later copy of it never runs (End-to-end protocol note,
Arriving request copy). When the next write of the same ID then runs, the
executions are still in acceptance order. The older write's SLVERR crosses
the mesh and waits for B in ID order at the master, so the younger write
can run at the slave before it arrives. The master still sees B in order,
SLVERR then OKAY, and the older write never runs after the younger, so
AXI4 ordering at the master holds and we found no behaviour that the notes
allow that breaks it.

The scoreboard required the older write to have ended before the younger
ran, which is stricter than the notes. ``top_stress_ep_reset_same_id_s1``
to ``_s3`` show it on this RTL: with the scoreboard of commit ``c75aa78``
they failed with 6, 6 and 2 errors ``same-ID writes executed out of
order``, for example write #23 of tile 9 ended SLVERR at cycle 415 while
its younger write #24 had run at tile 6 at cycle 407. The memory image of
every target matched the model. The earlier failure of
``top_stress_ep_reset_critical`` with the target NI timing change (a
critical write of tile 3 run at tile 6 just after its endpoint reset, ahead
of an older write of the same ID that had not ended) gave the same message,
but that RTL was not run again. The scoreboard now lets a younger write of
an ID run ahead of an older one only while the older is free to end in
SLVERR, the older must then end in SLVERR, and a later execution of it
fails the write order check (commit ``4cc962d``). The three seeds pass with
it and let 6, 6 and 4 writes be passed over. With the changed scoreboard
``top_reset_ep``, ``top_reset_ep_s2``, ``top_stress_ep_reset_critical``,
``top_excl_reset``, ``top_resend_cut``, ``top_fault_random_s1``,
``top_stress_kill_restore_s1`` and ``top_pair_order_s1`` pass, and
``top_reset_first`` and ``top_stress_reset_dead_link_s5`` fail as before
(commit ``b02778d``). The rest of the test list was not run with it.

The changed rule was run once against two copies of the testbench with a
deliberate test bug in the slave model of tile 6, which reports one write of
tile 9 after the next write of its ID (``+case=ep_reset_same_id +seed=1``,
on a copy of commit ``65a0f96``). Both copies failed:

.. list-table::
   :header-rows: 1

   * - planted error
     - first errors reported
   * - the first such write after cycle 1,000 is reported late
     - the held record was the first piece of write #76, so its second piece
       came first: ``its pieces were interleaved with another write``, and
       its OKAY was refused because a piece had been passed over
   * - the first such write within 100 cycles after a release of the
       endpoint reset is reported late
     - write #24, passed over by the younger write as one free to end in
       SLVERR, ``executed at target 6 after a younger write of the same
       initiator``, and its OKAY was refused

Memory of a run
---------------

A run of the whole fabric used to grow by about 0.5 GB per thousand fabric
cycles, with peaks above 6.5 GB, which kept runs short and three at a time.
The growth is the simulator's, not the testbench's. It is the same with the
fabric idle under a minimal bench (``+test=idle +no_sb +no_links +ep_hold``:
scoreboard and link monitor off, every endpoint held in reset, so no model
runs), and it goes away when the simulator runs the design on one thread
with one build thread. With its default threading the simulator runs eight
threads, and its memory rose by about 5 GB between fabric cycles 1,500 and
2,250 of every run, fell back later, and then grew again by about 1 GB per
thousand cycles. The run times depended more on the load of the shared
machine than on the threading, so no speed figure is given.

The figures below are the resident memory of the simulator process, sampled
with ``ps`` every 3 s and read against the fabric cycle that the testbench
prints with ``+progress=250``. Each is a single run on the shared machine,
built by the test templates of ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 34 14 10 10 10 10 12

   * - run
     - threads
     - 1,000
     - 2,000
     - 3,000
     - 4,000
     - peak
   * - ``+test=idle``, whole testbench
     - default
     - 1.6 GB
     - 6.6 GB
     - 2.7 GB
     - 2.2 GB
     - 6.6 GB (6.1 GB at 7,000)
   * - ``+test=idle``, minimal bench
     - default
     - 1.6 GB
     - 6.7 GB
     - 2.7 GB
     - 3.4 GB
     - 6.7 GB
   * - ``+test=idle``, minimal bench
     - one
     - 0.9 GB
     - 1.2 GB
     - 1.2 GB
     - 1.3 GB
     - 1.4 GB
   * - ``+test=idle``, whole testbench
     - one
     - 0.8 GB
     - 0.9 GB
     - 1.0 GB
     - 1.1 GB
     - 1.1 GB
   * - ``+test=random_long +count=60``
     - one
     - 1.1 GB
     - 1.2 GB
     - 1.4 GB
     - 1.4 GB
     - 1.5 GB

On one thread the runs above stayed under 1.6 GB, and the lines of the
sweep on the earlier RTL, of up to 15,447 cycles, under 2.1 GB (sampled
every 10 s). The
testbench adds nothing that grows with time: its queues are emptied as transactions end, the stream
records are retired 4,000 cycles after their response, and the head monitor
records only the bundles a test watches. A slow rise of about 0.1 GB per
thousand cycles is left, and the minimal bench shows it too.

The simulator options in ``tools/tools.mk`` now run the simulator on one
thread with one build thread, so ``make test`` and ``make sweep`` use them
without options on the command line. The runs above were made before that,
with the same options given on the command line.

The long random lines of the sweep list hold far more than most sweep
lines. In the sweep run of this release (sampled every 10 s) the sweep lines
peaked at 1.6 to 3.7 GB, 2.0 GB for the median line, and 7 of the 47 lines
went over 2.5 GB (up to 3.7 GB on ``sweep_041``, 14,095 cycles), while
``random_long_s2`` and ``random_long_s3``
(6,400 and 9,600 transactions in 21,043 and 31,248 cycles) were both at
4.4 GB when first sampled, 13 minutes into their runs, and
``random_long_s3`` peaked at 4.7 GB.
A sweep with three jobs therefore needs about 11 GB while both long lines
run, and up to 11 GB when three long sweep lines meet. Where that growth
comes from was not examined.

Open cases
----------

Each case gives the stimulus, what the specification expects, and what the
fabric did. No test of case 6 carries an expected-failure tag any longer.
The sweep list has no tags, and its line ``sweep_088`` fails on the release
RTL (case 7). The cases of earlier versions of this note (exclusive responses lost
between ports of one width, single-beat reads of a 64-bit port ending in
SLVERR, a new read after a fabric reset ending in SLVERR, router assertions
under short packets, overflow of the target W FIFO by long writes, the
throughput target, a write outstanding limit that let one write fewer into
the fabric, a FIXED read that reached its slave after a fabric reset, an
APB write lost in the first cycle after a fabric reset, and injection
credits that overflowed when a tile's own router was killed and restored
under its traffic) have no failing test left. The FIXED read was found with ``top_reset_fabric`` at ``+gap=150``,
which is now its list setting and passes. The cases below remain.

1. Not tagged, a weakness of two tests that is only partly mended: with
   ``+count=20`` and the default gap of 800 to 1,200 cycles,
   ``top_reset_fabric`` and ``top_reset_ep`` finished their traffic before
   the first reset, so they passed without a reset in mid-traffic. With the
   gaps now in the test list the first reset has 168 and 18 transactions
   open; the second still comes after the traffic. ``top_reset_ep_s2`` has
   both of its resets in mid-traffic. ``top_reset_first`` has
   128 transactions open at its fabric reset and 8 of tile 6 open at its
   endpoint reset.
2. Not tagged, found while writing ``top_lifetime``: when the credits of
   request VC 0 are withheld on the first link of a tile's only path (link
   alive, heartbeats untouched), the tile's write stays in its router's local
   input VC and its resend queues behind it in the NI. The resend never
   leaves, so the slot never times out a second time, and the master had no
   response after 6,000 cycles. The protocol note times a slot from its
   latest send, and credits that stop while a link stays alive are not a
   fault the routers detect, so the specification does not bound this wait;
   the End-to-end protocol note lists it under its open items as outside the
   fault model. ``top_lifetime`` holds its copies one hop further, in a
   transit VC.
3. Not tagged, a property of the run rather than a test: with its default
   threading the simulator grows to 6.7 GB in a run of the whole fabric, even
   with the fabric idle under a minimal bench (Memory of a run). On one
   thread a run stayed under 2.1 GB. The simulator options are not changed
   on this branch.
4. Tagged ``read-slverr-after-fault``: a read whose repeats leave on a
   path that no longer reaches its target ends in SLVERR, while the other
   algorithm delivers. The fabric is wrong here, not the model. The
   End-to-end protocol note (Initiator NI, "Path choice") moves the
   destination's current algorithm to the preferred one as soon as no
   non-critical copy to it is out or early on the old one, and a repeat goes
   on the current algorithm. A timeout of a copy on Extended-XY sets that
   algorithm's health bit, so once the last Extended-XY copy has timed out
   the repeats must leave on Extended-YX. The fabric sends them on
   Extended-XY. They are ejected with the unreachable verdict, and the
   NACKs count as failures, so a piece fails twice although its resend was
   delivered. The interface note lists no such SLVERR, and the model
   predicts OKAY.

   The directed form ``+test=fault_sweep +case=repeat_path`` has tile 2
   read target 12 in four FIXED pieces of one ID (14 one-byte beats) on a
   fresh fabric. Router (0,1) is forced dead at cycle 111, as the first
   response crosses from (0,3) to (0,2) on Extended-YX, so Extended-XY from
   tile 2 no longer reaches tile 12, Extended-YX does, and responses return
   on Extended-XY. The trace options (``+trace_src=2 +trace_dst=12``) show
   every copy.

   .. list-table::
      :header-rows: 1
      :widths: 14 86

      * - cycle
        - copies on the links
      * - 67 to 142
        - the four pieces (seq 0 to 3) go on Extended-XY and execute. The
          responses of seq 0 and 1 are lost in column 0, those of seq 2 and
          3 return on Extended-XY.
      * - 1120 to 1187
        - seq 0 and 1 time out and are resent on Extended-YX, execute again,
          and their responses, flagged as re-executed, return on
          Extended-XY. No copy to tile 12 is left on Extended-XY.
      * - 1202 to 1226
        - the repeats of seq 1, 2 and 3 leave on Extended-XY, are marked
          unreachable at router (0,0) and answered with NACK unreachable
      * - 1238 to 1305
        - seq 2 and 3 are resent on Extended-YX and execute again
      * - 1325 to 1345
        - seq 3 is repeated on Extended-XY again and gets NACK unreachable
      * - 1360
        - the master gets SLVERR (first on beat 4, piece seq 1), after 8
          executions at the slave

   The test fails the same way on the RTL of the earlier sweep run. Map 4 of
   that run, traced alone, shows the same steps: a lost response, a resend
   that executed again, and repeats of the younger pieces on Extended-XY at
   cycles 1279, 1283 and 1408, then SLVERR at 1442. Maps 42, 50, 137, 144
   and 150 failed then with the same signature but were not traced.

   On this release's RTL maps 4 and 42 pass, because the timing has moved
   and no piece of those reads executes again. Maps 32, 49, 50 and 86 fail.
   The traces of maps 32, 49 and 50 show the same steps. Map 86 has the
   same signature (Extended-XY from the source no longer reaches the target,
   Extended-YX does, responses return on Extended-XY) and was not traced.

   .. list-table::
      :header-rows: 1
      :widths: 16 28 56

      * - line, map
        - faults, at cycle
        - read and its repeat
      * - ``sweep_016``, 32
        - link (0,1)-(0,2), 294
        - #59, tile 11 to target 0, ID 1, FIXED, 11 beats of 2 bytes.
          Pieces seq 0 to 2 time out and execute again on Extended-YX, then
          seq 1 and 2 are repeated on Extended-XY at 1,474 and 1,478 and
          the read ends SLVERR at 1,526 after 6 executions
      * - ``sweep_024``, 49
        - link (1,2)-(2,2) at 2,560, link (0,0)-(0,1) at 2,835
        - #1104, tile 15 to target 0, ID 2, WRAP, 16 beats of 8 bytes.
          Pieces seq 6 and 7 time out and execute again on Extended-YX,
          then seq 7 is repeated on Extended-XY at 3,915 and the read ends
          SLVERR at 3,964 after 5 executions
      * - ``sweep_025``, 50
        - router (3,0) and link (0,0)-(0,1), 236
        - #39, tile 10 to target 0, ID 2, FIXED, 15 one-byte beats. Pieces
          seq 2 and 3 time out and execute again on Extended-YX, then seq 3
          is repeated on Extended-XY at 1,278 and the read ends SLVERR at
          1,314 after 6 executions
      * - ``sweep_043``, 86
        - router (3,1) and link (0,0)-(0,1), 396
        - #243, tile 2 to target 8, ID 3, WRAP, 16 one-byte beats. The read
          ends SLVERR at 1,537 after 4 executions

   Map 49 fails only when it runs after map 48 on its line. Alone
   (``+first=49 +maps=1``) it draws the same traffic and faults, but its
   timing differs by a few cycles and it passes. The cause of that
   difference was not examined.

   The initiator NI now changes a destination's current algorithm on its
   own once no copy holds the old one, also when no new piece is sent, and
   waits for a resend, repeat or early re-send that is already due. With
   that change ``top_repeat_path`` passes (it failed on the earlier RTL with
   SLVERR at cycle 1,360), and sweep lines ``sweep_002``, ``sweep_016``,
   ``sweep_021``, ``sweep_024`` and ``sweep_043`` (maps 4, 5, 32, 33, 42,
   43, 48, 49, 86 and 87) pass on commit ``46cd44d`` with ``make sweep
   JOBS=3`` in 460 s. Their tags are removed. ``sweep_025`` still failed on
   map 50 (read #39 ended SLVERR): a due early re-send held the algorithm
   change, and the repeat then left on Extended-XY. The change now waits
   only for a due repeat whose slot last sent on the current algorithm, and
   ``ini_repeat_switch`` fails on the earlier RTL and passes. With that,
   ``sweep_025`` and ``sweep_068`` (maps 50, 51, 136 and 137) pass and lose
   their tags. ``sweep_072`` and ``sweep_075`` (maps 144 and 150) passed in
   the sweep run on commit ``fe905c5`` and lost theirs too.

   That run showed the gap the fix had left. On map 179 (``sweep_089``,
   router (3,1) and link (3,2)-(3,3) in one cycle), read #834 of tile 14, a
   FIXED burst of four pieces to target 3, ended in SLVERR. The responses
   of two pieces were lost at the fault, both timed out, which set the
   Extended-XY health bit, and were resent on Extended-YX. The re-executed
   response of the first marked the second for a repeat, and because a cut
   write was still out on Extended-XY, that algorithm stayed current and
   the repeat left on it. It was refused as unreachable, its second
   failure. The protocol note now sends a non-critical repeat on the
   preferred algorithm, which neither waits for nor holds the change of the
   current one. ``ini_repeat_health`` and ``ini_repeat_own_path`` fail on
   the earlier RTL and pass, and ``sweep_089`` passes with the change
   (``make sweep TESTS=sweep_089``).

5. Closed, no longer tagged: a copy that reached its target late in its
   lifetime still executed. At the non-idempotent tile 10 a read that
   reached the target at age 971 of the 1,024-cycle lifetime executed, its
   response arrived at tile 0 after the timeout and was dropped, and the
   resend was refused with SLVERR on a fault-free fabric. The long
   hot-target line ``stress_hot_target_10`` met the same case in traffic
   (tag ``hot-target-early-slverr``). With the answer allowance of the
   End-to-end protocol note such a copy is dropped as late and its resend
   executes as a first copy. ``top_allowance_idempotent``,
   ``top_allowance_non_idempotent`` and ``stress_hot_target_10`` fail on
   commit ``3e1f2a9``, before the allowance, and pass on ``a3e4ec8``, with
   it (Results). The allowance tests carried the tag
   ``answer-allowance-missing`` until then.

6. Formerly tagged ``fault-apart-serial-failures`` (``top_fault_apart``): passes on
   commit ``3e1f2a9`` and fails on ``a3e4ec8``, the merge of the answer
   allowance, the initiator NI's early re-send path and the registered
   target ports. Stimulus: the test's seed 1, link (1,0)-(2,0) dead at cycle
   493 and link (2,0)-(2,1) at 1,584. Router (2,0) is then left with its
   east port only, so no response from tile 2 reaches tile 13, while
   requests of tile 13 still reach tile 2 on Extended-XY. The model
   therefore expects SLVERR for every write of tile 13 to tile 2, after two
   failures of each piece. Seen: the pieces of tile 13 to tile 2 leave one
   at a time, about 1,090 cycles apart. Each first copy goes on Extended-YX
   and is ejected as unreachable at router (1,0), the resend on
   Extended-XY executes at the slave (its response is lost), and only when
   that resend has timed out does the next piece leave. Five writes of tile
   13, among them one to an unmapped address that the fabric answers
   itself, had no response 6,000 cycles after they were handed over, and
   the scoreboard stopped the test at cycle 8,192. Expected: each piece ends
   in SLVERR within two timeouts of its first send and the pieces of one
   destination do not wait for each other's timeouts. The End-to-end
   protocol note bounds no such wait, so whether this is a fault of the
   fabric or only a slow drain that the testbench's limit of 6,000 cycles
   calls a hang was not settled. With this test laid over earlier states
   of main, it passes on ``7d51204`` (the answer allowance) and
   ``9077579`` (with the early re-send path) and fails on ``d8fce20``, the
   merge of the registered target ports, whose extra cycle shifts the
   timing of the run. Whether the slices cause the serial failures or only
   expose them was not examined. On commit ``3bf410c``, after the router's
   class and allocator changes, the test passes with the limit of 6,000
   cycles: all 2,462 transactions complete (OKAY 2,276, SLVERR 148, DECERR
   38) and 218 of 240 live pairs are delivered, as the model says. Its
   expected-failure tag was therefore removed. Why the pieces left one at a
   time on the earlier commits is not explained.
7. Tagged ``pieces-wait-two-timeouts-each`` (``top_fault_sweep_176``, and
   line ``sweep_088`` of the sweep list): with routers (2,2) and (3,2)
   dead, requests of tile 15 still reach tile 6 but no response gets back,
   and three transactions of tile 15 have no response 6,000 cycles after
   they were handed over. Expected: every transaction ends, here in SLVERR,
   within the scoreboard's limit. With a limit of 60,000 cycles they all
   end and the map passes. The trace, the mechanism and the cycles are in
   Results, Probe of the release RTL. The pieces wait for each other
   because an early copy is re-sent only as the oldest open sequence
   number, which also explains the one-at-a-time sending of case 6. With
   the target NI's completion rules of this release (Target NI note, Stage
   F) the test passed within the limit on commit ``5caf927``, and it fails
   again on the release RTL (commit ``dfa8799``, write #276 of tile 15 with
   no response after 6,000 cycles), so it keeps its tag. No rule bounds the
   wait.

Limits of the testbench
-----------------------

- The slave model answers reads and writes in the order it took them and
  never interleaves read data of different IDs.
- The model does not cover exclusive accesses that a converter splits
  (exclusive bursts wider than the internal 128-bit bus); the exclusive test
  uses 64-bit beats only.
- QoS levels are checked in the head flits on the first link, not in
  arbitration. No test shows that a higher level is served first, because the
  specification gives no figure for it. The token bucket is checked over one
  window per stream, at one rate and depth, and the outstanding limits on one
  tile. Force-critical is used in ``top_square`` only, and restore runs
  once on one link and once on one router.
- The update time of the domain registers after a kill (4 cycles per hop) is
  not measured.
- Zero-delay simulation never resolves a synchronizer late. Where an
  endpoint edge falls inside the setup window of a fabric edge, or the
  reverse, silicon can capture one cycle later and add one cycle to the
  latency at that crossing, and the architecture's budget has no cycle for
  it. No endpoint edge of the testbench ever coincides with a fabric edge,
  so the latency tests cannot show this.
- The read stream is measured from tile 5 to tile 6 only, one hop, with the
  round trip of about 130 cycles built from the slave's latency. A round
  trip made long by hops and load in the mesh is not measured.
- A hold of a response VC with its refund is tested on one link and one
  VC (``top_response_hold``), for 300 cycles, within the lifetime.
- The judgement over several maps has no notion of time. Any leg may be
  cut by any later map of its transaction, also one that came after the leg
  had arrived, so it allows SLVERR more often than the fabric can give it. A
  leg counts as cut only when the route it was sent on crosses a router or
  link that a later map kills. A copy that the routers send on a new route
  after a change is taken to follow the route of the map it was sent under.
- The slow-slave tests hold one 64-byte piece of tile 0 at a time, and the
  allowance tests age one piece of tile 0 at a time on one path, at the
  reset values of the lifetime and the allowance. The ages are measured
  between the first link and the last link into the target, which leaves
  out a few cycles in each NI.
- ``top_square`` loads the 2x2 square from its four corners only. It shows
  that this traffic completes, not that the routing classes break every
  cycle, which the channel dependency test of the routing model covers.
- Every protocol counterexample in ``dv/tests/cases/protocol`` has a
  top-level form, selected with ``+test=protocol +case=<name>``. The CI
  forms of ``completion_after_lap``, ``confirm_cap_sync`` and
  ``late_sync`` are cut down, and their full forms run from the sweep list,
  because they take 13 to 17 minutes each.
- In ``repeat_overtakes_original`` the design holds the repeat until the
  held original has been answered, so the repeat never passes it, which the
  protocol note allows. The drop rule of that case (a copy left behind,
  dropped without a NACK) is therefore not reached at the top level.
- ``top_protocol_completion_after_lap`` runs over a lap of the 32-entry
  window. A completion matched by the window index alone would fail it,
  but one matched by the full sequence number, the rule that the model
  refuted, would pass. ``protocol_completion_after_seq_lap`` runs the full
  lap of 8,192 sequence numbers, where that rule would take W1's entry.
  The scoreboard retires a write's record 4,000 cycles after its response,
  and W0 runs about 18,000 cycles after its SLVERR, so the test puts W0's
  record back before it lets W0 through.
- ``top_protocol_confirm_cap_sync`` runs in the test build that lowers the
  confirmation cap of tile 0 to 8 through the ``ConfirmCap`` parameter of
  ``tmw_noc``, which ``tmw_tile`` hands to its initiator NI, as
  ``ini_late_sync`` does in the unit testbench. ``protocol_confirm_cap_sync_shipped`` reaches
  the shipped cap of 4,095 and a sync that moves the target's expected
  number by 4,095 at once. The state that the cap prevents, a target more
  than half the sequence space behind, cannot be reached by design, and
  the test shows that tile 0 stops one sequence number short of it.
- ``top_protocol_late_sync`` also runs in the test build, and
  ``protocol_late_sync_shipped`` runs it on the shipped cap. The model
  found the case one sequence bit below the width rule. At the shipped
  width the late base is recognised as behind, which is what both forms
  check.
- ``top_protocol_repeat_then_give_up`` follows the model's order inside
  one lifetime, and it fails on the present design. The initiator NI holds
  a repeat until the copy it replaces is answered, refused or timed out
  (Initiator NI note, Recovery). A held copy is none of these before the
  slot's timeout, and a slot times out no earlier than its copy expires,
  so the repeat cannot leave while R1's resend is still alive. If the
  hold ends in time, the resend runs as the next sequence number. If it
  does not, the resend expires. In neither case does a live read copy
  reach a window entry that a base skipped. The model drops the copies
  that a repeat replaces at once and reaches that state.
- ``top_protocol_repeat_then_router_give_up`` reaches the target rule of
  that case inside one lifetime by another cause of the give-up. A dead
  local router ends R1 with SLVERR while its repeat waits, which the
  protocol note gives as a case of a copy that outlives its slot. It is
  not the model's order, because no repeat leaves.
- In both forms R1's resend waits in router (1,1), whose west port dies
  with the kill of (0,1)-(1,1), and goes on when the hold ends. The first
  form has not been run against a design that sends a repeat while the
  copy it replaces is out, so whether it passes there is argued from its
  timing and not shown.
- The CI forms of ``completion_after_lap`` and ``confirm_cap_sync``, with
  the checks they still have, were each run once against a copy of the RTL
  with its rule broken, and each failed by its own checks. A completion that writes any pending entry of
  its window index made W1 end SLVERR. A cap gate that never holds let 11
  sequence numbers out and sent no sync. The present forms of
  ``late_sync`` and ``repeat_then_router_give_up`` were each run once from
  a copy of the testbench whose expected count was off by one (five second
  copies instead of four, two late drops instead of one), and each failed
  on that check, and ``protocol_late_sync_shipped`` has the same checks. The other
  two sweep-list forms were not run against a broken copy. In the
  sequence lap, a completion that took W1's entry would answer W1's resend
  SLVERR before W1 ran, which the checks on W1's response and on its order
  after its own execution catch. On the shipped cap, a cap that let more
  than 4,095 sequence numbers out would fail the count of drawn sequence
  numbers, and a missing or wrong sync would fail the checks on the sync's
  base, the write's sequence number and the drops at the target.
- The whole testbench compiles and runs in Verilator 5.052 against a
  behavioural model of the fabric. The Verilator build of the full fabric
  had not finished after 50 minutes on the loaded machine and was stopped,
  so ``make test SIM=verilator`` has not been run on these tests. The link
  model, the credit hold and the tests added with them have been compiled
  and run on the simulator only; their forces on parts of the link nets
  have not been tried in Verilator.
- The fabric reset check allows 4 fabric cycles between the reset and the
  last request of a cut transaction at a slave, for the reset synchronizer.
