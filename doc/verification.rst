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
       switch, and a record of every executed request
   * - ``dv/bfm/tb_apb_master.sv``
     - APB4 master with a blocking read and write task, for the register block
   * - ``dv/ref/tmw_ref_noc_pkg.sv``
     - reference model: address map, widths, expected memory image per
       target, exclusive monitor, expected response under a fault map
   * - ``dv/top/tb_sb_pkg.sv``
     - scoreboard
   * - ``dv/top/tb_top.sv`` and ``tb_*.svh``
     - clocks, resets, the fabric, the models and the tests

The fabric clock runs at 2604 ps. Endpoint clock ``t`` runs at
``1860 + 2t`` ps with its own phase, so no two domains share edges. Both
models on a tile take that tile's endpoint reset through a two-flop
synchronizer, so a model drives its first request in the first endpoint cycle
after its reset ends.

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
  response was lost ends in SLVERR.
- A source or target router that is dead ends every piece in SLVERR.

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
       same pair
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

All tests use ``dv/top/tb_top.f`` and the top ``tb_top`` and share one
image. Each prints ``PASS tb_top <test> seed <n>`` on success.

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
   * - ``top_random_s1``, ``_s2``
     - 25 transactions per master on all sixteen masters: INCR, WRAP and
       FIXED bursts, every size, unaligned starts, random strobes, 10 %
       critical, shared, error and unmapped regions, random slave latency and
       backpressure, random B and R backpressure
     -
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
   * - ``top_latency``
     - zero-load latency from the AR handshake at the initiator to the AR
       handshake at the target, five pairs per hop count 0 to 6, against
       10 plus 4 per hop; a miss fails the test
     - worst latency per hop count
   * - ``top_throughput``
     - uniform random 64-byte reads and writes from all sixteen masters with
       no faults, zero slave latency and no backpressure; 3,000 cycles of
       warm-up, then 10,000 measured cycles; fails below 0.5
     - accepted flits per node per cycle
   * - ``top_read_stream``
     - DR-14: tile 5 keeps up to 48 64-byte reads to tile 6 in flight with a
       zero-latency slave for 4,000 cycles after 1,000 of warm-up
     - reads per cycle beside the limit of one every five cycles
   * - ``top_reset_fabric``
     - two fabric resets under random traffic (20 transactions per master),
       each with reads presented in its last and first cycles
     -
   * - ``top_reset_ep``
     - endpoint resets of tiles 5 and 12 under random traffic (20
       transactions per master)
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
   * - ``top_reread_order``
     - SR-2: two same-ID reads of one location, the first response lost, a
       second master writes the location before the resend executes again;
       the second read must not return the old value after the first
       returned the new one
     -
   * - ``top_protocol_filter_reexec``
     - the model-checking case of a resend that reaches a target whose
       outstanding table is full: tile 0's read of tile 6 loses its
       response, sixty reads of the other tiles are held at tile 6's slave
       for the NI timeout plus 300 cycles, then released; every read ends
       OKAY with correct data and the target never stops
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
   * - ``top_fault_single_00``, ``_07``, ``_12``, ``_17``
     - a write and its read-back between every live pair under a single dead
       router or link, two maps a line: routers 0 and 1, routers 14 and 15,
       links (2,2)-(3,2) and (0,3)-(1,3), links (2,1)-(2,2) and (3,1)-(3,2)
     - live pairs delivered against the model
   * - ``top_fault_double_00``
     - the same under the first two of the 200 two-fault maps
     - live pairs delivered against the model

The whole sweep, every one of the 40 single maps and all 200 two-fault maps,
two maps a line, is in ``dv/tests_sweep.txt`` and runs with ``make test
TEST_LIST=dv/tests_sweep.txt``. It is kept out of the test list of every
landing because of its run time (below).

The two-fault maps come from a fixed stream: map ``n`` (0 to 199) joins
fault sites ``a = (7n + 3) mod 40`` and ``(a + 1 + (13n + n div 40) mod 39)
mod 40``, with the site numbers of the routing model (routers 0 to 15,
horizontal links 16 to 27, vertical links 28 to 39). The 200 maps are all
different. ``+first`` and ``+maps`` select a slice, so the whole sweep runs
as ``+test=fault_double +first=0 +maps=200``.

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
     - ``tb_route_cdg`` (routing model); no top-level 2x2 saturation test yet
     - the top-level part is not written
   * - DR-2
     - ``top_lost_response``
     -
   * - DR-3
     - none at the top level yet (a copy held in the network past the
       lifetime)
     - not written
   * - DR-4
     - ``top_hold_response``
     -
   * - DR-5
     - ``top_fault_link_mid``
     -
   * - DR-6
     - ``top_late_wdata``
     -
   * - DR-7
     - ``top_reset_fabric``, ``top_reset_ep``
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
     - ``top_latency`` and the header budget assertion of the top
     -
   * - DR-13
     - ``top_strobe_resend``
     -
   * - DR-14
     - ``top_read_stream``
     -
   * - DR-15
     - ``top_fault_single_*`` and ``top_fault_double_*``, run time below
     -
   * - SR-1
     - ``top_fault_single_*``, ``top_fault_double_*``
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

Results
-------

The figures below come from ``make test`` on the simulator, four jobs at a
time, with the tests of this note at their list settings. Run times are wall
clock on a shared machine under heavy load and only show the order of
magnitude.

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - test
     - result
     - figure or first failure
   * - ``top_smoke``
     - pass
     - 544 transactions, 16,384 bytes compared, 95 s
   * - ``top_random_s1``, ``_s2``
     - fail
     - router assertions, then SLVERR and hung transactions (case 4)
   * - ``top_excl``
     - fail
     - case 1
   * - ``top_late_wdata``
     - pass
     - reads done 65 to 115 cycles after their AR while the write data
       waited
   * - ``top_latency``
     - fail
     - see below, and case 2
   * - ``top_throughput``
     - fail
     - 0.485 flits per node per cycle against 0.5 (5,171 transactions in
       4,000 cycles)
   * - ``top_read_stream``
     - pass
     - one read every 5.00 cycles (800 reads in 4,000 cycles), at the limit
   * - ``top_hold_response``
     - pass
     -
   * - ``top_protocol_filter_reexec``
     - pass
     - 61 reads, 89 executions at the slave (resends of held reads
       executed again at an idempotent target)
   * - ``top_crit_corrupt``
     - pass
     - three corrupted response copies, three correct reads
   * - ``top_lost_response``
     - pass
     -
   * - ``top_strobe_resend``
     - pass
     -
   * - ``top_reread_order``
     - fail
     - router assertions at (2,0), then every transaction SLVERR (case 4)
   * - ``top_reset_fabric``
     - fail
     - cases 4 and 5
   * - ``top_reset_ep``
     - fail
     - case 4
   * - ``top_reset_slow_slave``
     - fail
     - case 3
   * - ``top_fault_link_mid``, ``top_fault_frozen``
     - fail
     - case 6, before the fault is injected
   * - ``top_kill_router``
     - fail
     - the 24 held reads of the killed tile all end with one SLVERR (SR-5
       holds), then the traffic among the other tiles fails as in case 4
   * - ``top_kill_link``
     - fail
     - case 4
   * - ``top_fault_single_*``, ``top_fault_double_00``
     - pass
     - see below

Zero-load latency from AR to AR, worst of the pairs measured at each hop
count, against 10 plus 4 per hop (``make test TESTS=top_latency``):

======  =====  =====  ======================================================
hops    worst  limit  note
======  =====  =====  ======================================================
0       10     10     met, 9 or 10 on five pairs
1       14     14     met, 13 or 14 on five pairs
2       18     18     met on one pair, the other reads failed (case 2)
3       21     22     met on one pair
4       25     26     met on one pair
5       1082   30     missed: 29 and 30 on two pairs, 1082 on 15 to 4
6       1061   34     missed: 33 on 12 to 3, 1061 on 3 to 12
======  =====  =====  ======================================================

The two misses are reads that were answered only after the NI timeout of
1024 cycles and a resend, so they are lost first attempts rather than slow
pipelines. Reads from tile 0 ended in SLVERR and give no figure (case 2).

Fault maps. Each map takes about 950 fabric cycles, and 40 to 100 s of
simulator time on the loaded machine, because a pair that the source's own
registers rule out gets its SLVERR at once and needs no timeout. The whole
sweep of 240 maps is therefore about 120 lines of 70 to 200 s, some five
hours of simulator time, which is why it has a list of its own. Of it we
ran:

======================  ====  ==========  =========  =====  ====================
maps                    run   live pairs  delivered  model  note
======================  ====  ==========  =========  =====  ====================
single, sites 0 to 39   32    7,320       7,320      7,320  1.0000 delivered
two faults, maps 0..19  16    3,396       3,262      3,262  0.9605 delivered
======================  ====  ==========  =========  =====  ====================

In every map that ran, the pairs delivered equal the pairs the model
predicts, with no corrupted or duplicated completion. Single maps 4, 5, 10,
11, 16, 17, 20 and 21 and two-fault maps 6, 7, 14 and 15 were killed by the
machine running out of memory (case 8) and give no figure. The other 180
two-fault maps were not run. Four of the two-fault lines first failed on a
fault of the scoreboard (a write that had ended in SLVERR and never executed
still held its place in the expected order), which is fixed; the rerun of
maps 0 and 1 passes, and the delivered counts above did not depend on it.

Open cases
----------

Each case gives the stimulus, what the specification expects, and what the
fabric did. The tag is the one the failing tests carry in the test list.

1. ``top-exokay-lost``. Tile 14 (256-bit) runs exclusive pairs to tile 8
   (256-bit), and tile 3 (64-bit) to tile 0 (64-bit): two-beat, 8-byte,
   aligned exclusive reads and writes from two IDs, one at a time. Expected
   EXOKAY for all four. Seen: the slave receives AxLOCK, answers EXOKAY and
   executes the exclusive writes, but the master gets OKAY for the reads
   and the writes. The master therefore takes a written exclusive for a
   failed one, and the memory holds data the model does not expect. The
   pairs 128 to 256 bits and 64 to 256 bits pass.
2. ``top-single-beat-read-slverr``. At zero load, tile 0 (64-bit) reads 8
   bytes (ARLEN 0, ARSIZE 3) from each target in turn. Expected OKAY with
   data. Seen: SLVERR for every target. The reads to tiles 0, 1 and 4
   reached their slaves and were still answered SLVERR, the later ones never
   reached a slave, and reads from tiles 5, 10 and 15 to tile 0 failed the
   same way. The error manager's assertions fire from cycle 147 on, and in a
   second run router (0,0) fired ``a_slots_bounded`` on its east input, so
   this may share its cause with case 4. Reads from 15 to 4 and from 3 to 12
   were answered only after a resend.
3. ``top-slverr-after-fabric-reset``. A slave holds a read of tile 6 while a
   fabric reset of 40 cycles passes; tile 6 then issues a read with the
   same ID to another address one cycle after the reset. Expected: the old
   read ends SLVERR, the new one OKAY with its own data once the slave has
   answered the old one. Seen: the port takes the new read in the first
   cycle after the reset and answers it SLVERR seven cycles later.
4. ``top-router-asserts``. Random traffic on all sixteen masters, no fault
   injected. Expected: no assertion, no dead port, every transaction OKAY
   (or the slave's own answer). Seen: within about 100 cycles router (2,0)
   fires ``a_slots_bounded`` and the switch allocator's
   ``a_grant_when_requested``, fault managers then report dying ports, and
   transactions end in SLVERR or hang. The same family of assertions fires
   in ``top_reread_order``, ``top_reset_*`` and ``top_kill_*``, always
   between cycles 93 and 98. Every one of these tests sends pieces shorter
   than 64 bytes, while ``top_throughput``, which loads the mesh far harder
   but with 64-byte pieces only, fires none, so short packets are the likely
   trigger.
5. Found by ``top_reset_fabric`` behind case 4. A FIXED read of tile 12
   (12 beats of 32 bytes) to tile 9 was open when the fabric reset began at
   cycle 1246. Expected: none of its requests reaches the slave after the
   reset has reached the target port. Seen: its three pieces were presented
   at the slave from cycle 1332 on.
6. ``top-long-write-w-gap``. Tiles 0 and 1 write INCR bursts of up to 64
   beats to tiles 2 and 3, no fault yet. Expected: each target request is
   one piece whose W beats follow its AW without a gap. Seen: the target
   port of tile 3 fires ``a_burst_fits_w_fifo``, and the target port of
   tile 2 takes eight AWs whose 32 W beats are not offered.
7. No tag, reported by the slave model only in ``top_reset_ep``: the target
   ports of 64-bit and 256-bit tiles drive BREADY and RREADY high while
   their endpoint is in reset (the 128-bit ones hold them low). AXI allows
   this, the interface note does not.
8. No tag, a property of the run rather than a test: a simulator run of the
   whole fabric starts at about 1.8 GB and grows by about 0.5 GB per
   thousand fabric cycles (4.3 GB after 5,000 cycles, 3.0 GB with
   assertions off). With eight jobs at once the machine ran out of memory
   and killed tests (exit 137), so the top-level tests are kept short.

Limits of the testbench
-----------------------

- The slave model answers reads and writes in the order it took them and
  never interleaves read data of different IDs.
- The model does not cover exclusive accesses that a converter splits
  (exclusive bursts wider than the internal 128-bit bus); the exclusive test
  uses 64-bit beats only.
- QoS levels, the token bucket, the outstanding limits, force-critical and
  restore are not exercised at the top level.
- The update time of the domain registers after a kill (4 cycles per hop) is
  not measured.
- DR-1 (mixed XY and YX traffic around one 2x2 square at saturation) and
  DR-3 (a copy held in the network past its lifetime) have no top-level test.
- Of the protocol counterexamples in ``dv/tests/cases/protocol`` only the
  full outstanding table case has a top-level form
  (``+test=protocol +case=filter_reexec_no_entry``). The others need a copy
  held inside the fabric, a repeat ejected as unreachable or 8,191 writes in
  a row, which the testbench cannot yet produce, and they are left to the
  unit testbenches. ``top_reread_order`` covers the part of SR-2 that the
  ports can produce.
- The whole testbench compiles and runs in Verilator 5.052 against a
  behavioural model of the fabric. The Verilator build of the full fabric
  had not finished after 50 minutes on the loaded machine and was stopped,
  so ``make test SIM=verilator`` has not been run on these tests.
- The fabric reset check allows 4 fabric cycles between the reset and the
  last request of a cut transaction at a slave, for the reset synchronizer.
