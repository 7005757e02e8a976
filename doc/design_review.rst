Design review
=============

The plan was reviewed against the requirements before design work began. Each reviewer worked concrete cases through the plan and reported only faults that could be shown with a failing case. A second round of cases was raised against the plan later, and a third against the early switch and the answer allowance. Both are entered below with the same columns. Every fix is folded into the specification. The last column names the test or run that covers the case. Where that test is not yet in the suite, the known-issues list in the README says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 8 36 30 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covering test or run
   * - DR-1
     - high
     - With no fault, Extended-XY uses every X-to-Y turn and Extended-YX every Y-to-X turn in class 0. Four packets around one 2x2 square (XY east then north, YX north then west, XY west then south, YX south then east) form a cycle of channel dependencies, so switching class only at the turn back can deadlock.
     - The routing class follows the turn. Class 0 allows every turn except a turn into west. A packet enters class 1 when it turns from north or south into west and never leaves it. Class 1 never moves east.
     - ``route_cdg`` builds the channel dependency graph over the fault-free map and every single and double fault map and finds no cycle. A mesh test drives mixed XY and YX traffic around one 2x2 square at saturation.
   * - DR-2
     - high
     - Seq 0 executes and its response is lost while seqs 1 to 62 to the same target complete. The target's expected sequence number passes 32 beyond seq 0, so the resend of seq 0 is dropped as stale and ends in SLVERR on a healthy fabric. With an unbounded spread, sequence numbers alias and a write can run twice.
     - Span rule. The initiator holds a new packet to a destination while the newest sequence number to it is 32 or more ahead of the oldest live one.
     - Directed test that drops one response and keeps issuing to the same target. The resend is answered from the response cache without SLVERR. Also covered by the protocol model.
   * - DR-3
     - high
     - A critical write's second copy is held in the network long after its slot was freed. Many sequence numbers later it arrives, looks newer than expected and runs a second time.
     - Every packet carries its send tick. Targets drop request copies older than the lifetime and initiators drop stale responses. The lifetime equals the per-slot timeout, and the sequence width covers one lifetime of injection plus 32, which an elaboration assertion checks.
     - Directed test that holds one copy of a critical write past the lifetime while traffic continues. The copy is dropped and counted, and the write runs once.
   * - DR-4
     - high
     - A resend reaches the target while the original write is still queued at the slave. Answering from the response cache returns an empty or stale entry, so the master sees OKAY before the write is done, or a real SLVERR is lost. A non-idempotent read has the same problem.
     - Window entries carry a pending bit. A resend that hits a pending entry is parked and answered when the slave responds, on both paths. A poisoned copy of an executed sequence number gets no NACK, and a NACK on one copy of a critical packet is not a failure while the other copy is outstanding.
     - Directed test in which the slave holds B past the timeout. Exactly one response with the slave's status, and the write runs once. The protocol model checks the same case.
   * - DR-5
     - high
     - A link on the XY path dies. Seq 10 is cut, seq 11 drained, and seqs 12 onward go on YX and arrive early. Each times out and is resent on XY, which the source knows is dead, so each ends in SLVERR.
     - Early arrivals get a NACK with reason early, which is not a failure, and are sent again once they are the oldest live packet to their destination. A resend takes the other path unless the source knows it unreachable. A destination's path changes only when nothing is live to it on the old path.
     - Fault test that kills a link under non-critical traffic to one target. Every transaction completes with correct data and none with SLVERR while a path exists.
   * - DR-6
     - medium
     - AW then AR from one master to one target. The read draws seq 41 at decode and leaves at once while the write (seq 40) waits for its W data, so the read arrives early and is dropped.
     - Sequence numbers are drawn at the single injection point, after the packet is complete and has passed every gate.
     - Directed test with late W data followed by reads to the same target. No early NACK and no timeout.
   * - DR-7
     - high
     - An endpoint reset clears the write pointer of an asynchronous FIFO while the fabric-side read pointer stays. After release the fabric pops stale entries and runs writes nobody issued. A fabric reset replays queued requests that the endpoint side already answered with SLVERR.
     - Each asynchronous FIFO is reset as a whole by a request and acknowledge handshake. Both pointers clear together, and both sides hold valid and ready low until both report the reset over.
     - Reset tests with each domain's reset alone in mid-traffic and an access in the first cycle after it. The scoreboard sees no phantom transaction and exactly one response for each accepted one.
   * - DR-8
     - high
     - A router frozen, or link nets forced, at a valid body-flit codeword. The heartbeat only toggled on idle words, so the neighbor appends duplicate flits, overruns the VC and takes a credit every cycle, and the link is never declared dead.
     - The heartbeat toggles in every control and credit word. A flit into a full VC or a credit beyond the depth is a fatal control error.
     - Fault test that forces a link's nets to a frozen valid flit. The link is declared dead at once and no VC overflows (assertion).
   * - DR-9
     - medium
     - A low-level packet's head won an output VC, then its body flits lose switch allocation every cycle to a high-level stream on the same input. Only heads aged, so the output VC is held for good and the requests behind it time out.
     - Every input VC ages while its front flit, head or body, waits.
     - Allocator unit test with a saturating top-level stream against a low-level packet mid-flight. The low packet's tail leaves within the age bound.
   * - DR-10
     - medium
     - The target NI used the source tile as the slave-side AXI ID, so two cores of one cluster running exclusive loops on different words share one exclusive monitor and livelock.
     - The slave-side AXI ID is {source tile, master ID}, and the header carries the master's ID.
     - Top-level test with two IDs of one initiator running exclusive pairs to one memory target. Both succeed.
   * - DR-11
     - high
     - Both response copies of a critical read interleave on the local output and write the same SRAM rows. One copy fails its CRC and the other passes, and the slot releases a mixed burst.
     - Each response VC lands in its own staging buffer. A copy is written into the SRAM only after its CRC checks and its slot still waits.
     - Directed test that corrupts one copy of a critical read in flight. The master gets the other copy's data.
   * - DR-12
     - high
     - Header fields at minimum widths, a 40-bit address and the CRC need about 135 bits, so a read request would take two flits and a partial write seven, more than a VC holds.
     - A flit is 128 bits of payload plus a 32-bit check field. The head's check field carries the CRC and each write data flit's carries its strobes. The header has a fixed bit budget checked at elaboration.
     - Elaboration assertion on the header budget and the zero-load latency test.
   * - DR-13
     - medium
     - A partial-strobe write needs 64 strobe bits beside 512 data bits, and 32 such writes do not fit a 16 Kbit retention SRAM, so a resend would replay with every strobe set.
     - Retention rows are 144 bits wide (data and strobes).
     - Directed test in which a resent partial-strobe write leaves masked bytes untouched.
   * - DR-14
     - medium
     - One 64-byte read every four cycles is 1.25 flits per cycle through a local output that carries one.
     - No change to the router. The five-port router is required, so one local output limits a tile's read stream to one read every five cycles. The requirement of one read every four cycles, with 32 reads over a round trip of about 130 cycles, stays the target, and its miss is listed in the known issues of the README.
     - Single-initiator read-stream measurement at that round trip, judged against the requirement.
   * - DR-15
     - medium
     - The fault sweep (40 single maps and 200 double maps on the full mesh with recovery timeouts) is about 480,000 mesh cycles, near the whole CI budget on its own.
     - One compiled image, parallel jobs, the shortest legal timeout in fault tests, and the split between per-landing tests and the longer CI stage set from a measured run time.
     - Run time of the sweep measured and recorded.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 8 36 30 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covering test or run
   * - SR-1
     - high
     - Router (2,1) is dead and tile (0,1) writes to tile (2,3) on Extended-YX. If the response must take the request's algorithm, it runs down column 2 into the dead router, is lost, and every resend ends the same way, so the pair is cut off although the opposite algorithm returns through a clear corner.
     - A non-critical response takes the algorithm opposite to the executed request copy, so it returns through the request's corner. Where the target router's own domain registers rule that out, it takes the request's algorithm.
     - Fault sweep with the reference model predicting delivery for both legs of every pair.
   * - SR-2
     - high
     - Two same-ID reads of one location run as seqs 5 and 6. The response to 5 is lost, another master writes the location, and the resend of 5 runs again and returns the new value while 6 returned the old one, so the same-ID read order goes backwards.
     - After a resent read returns, the initiator discards the data of younger same-ID reads from that target and repeats them in order, accepting only the repeated attempt's data.
     - Directed top-level test with a dropped response and a concurrent writer to the same location.
   * - SR-3
     - high
     - A link repeats its previous codeword for one cycle during a tail. The word is rejected for its heartbeat but the link stays in service, so the tail and its credit are lost and the VC stays open for good.
     - The first word whose heartbeat did not toggle is a fatal control error and the port is declared dead at once, as for a double error in the control word.
     - Router test that repeats one control word and one credit word. The port is declared dead and the open packet is closed by a poisoned tail.
   * - SR-4
     - high
     - A read is outstanding at a slow slave when the fabric alone is reset. The master is answered with SLVERR and reissues with the same ID. The slave returns the old data first and the target NI sends it as the new read's data with a good CRC.
     - The target port's endpoint side counts outstanding slave transactions. After a fabric reset it issues no new request until every response of a request issued before the reset has been accepted and dropped.
     - Reset test with a slave latency longer than the fabric reset.
   * - SR-5
     - high
     - A router with 32 reads outstanding at its own tile's initiator NI is killed. Its outputs go silent, the NI cannot inject the resends for want of credits, their timers never start, and the master hangs.
     - The local port is monitored as well. A killed router reports this to both NIs of its tile, and the initiator NI ends every outstanding and every new transaction with exactly one SLVERR.
     - Fault test that kills a router with reads outstanding from its own tile. Every read ends with exactly one SLVERR.

Review of the early switch and the answer allowance
---------------------------------------------------

The early switch to class 1 and the answer allowance were reviewed in the same way before their RTL was written. A deadlock check of the early switch over both algorithms, critical copies, the local ports and config flits found no cycle. The cases below were raised and fixed in the specification.

.. list-table::
   :header-rows: 1
   :widths: 6 8 36 30 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covering test or run
   * - DR-16
     - high
     - Link (1,1)-(1,2) is dead. An Extended-XY request from (3,0) to (1,3) that takes class 1 on its first hop, where only row 0's registers are visible, reaches (1,0) and finds column 1 short. Its detour goes west and turns back east at (0,2), which class 1 forbids, so the pair is refused as unreachable although class 0 delivers it. With a second fault that rules Extended-YX out the transaction ends in SLVERR, and delivery depends on which VC happened to be free.
     - Extended-XY switches early only on a hop into the destination column whose register toward the destination covers the remaining rows, or in the destination row with the remaining hops west clear. Extended-YX switches on any hop whose next router lies at or east of the destination column, because its detours never move east.
     - Channel dependency test and routing sweep with the early switch over every single and double map, pairs delivered equal to those without it; router test of the verdict for an east move in class 1.
   * - DR-17
     - high
     - Responses on the request's algorithm. Link (1,0)-(2,0) is dead and a read from (1,3) to a non-idempotent target at (3,0) executes over Extended-XY. Its Extended-XY response cannot pass row 0, the resend on Extended-YX is refused, and the master gets SLVERR after the read has executed.
     - The plan's text was corrected to the rule already built: a response or NACK takes the algorithm opposite to the request copy it answers, and the request's own only where the target's registers rule the opposite out.
     - Existing target NI response path test.
   * - DR-18
     - high
     - Reads do not execute exactly once. A lost response makes a resent read execute again at an idempotent target after a younger read of the same ID, so reads of one ID could return data out of order.
     - The plan's text was corrected to the rule already built: a re-executed response is flagged, and younger reads of the same ID to that destination drop their data and repeat.
     - Existing reread tests of the initiator NI and the whole fabric.
   * - DR-19
     - high
     - The timeout was a register per tile, and a target judged copies from every source against its own value. With tile (0,0) at 400, tile (3,0) at 2000 and an allowance of 300, a read from (0,0) that arrives at age 450 executes after (0,0) has resent, and the resend is refused with SLVERR on a fault-free fabric. A write's resend can execute after its slot has already ended in SLVERR.
     - One lifetime register for every NI, and an allowance that the register block keeps below it.
     - Register test of the one lifetime and the refused allowance, and a whole-fabric test of the lifetime every NI uses.

Tests in the suite
------------------

The cases above are run by these tests of the test list. Where a row names no test, its covering test is not in the suite yet and the README lists it among the known issues.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Id
     - Tests
   * - DR-1
     - ``tb_route_cdg``, ``mesh_dr1``, ``top_square``
   * - DR-2
     - ``ini_dr2``, ``tgt_window``, ``tgt_dr4``, ``ini_confirm_cap``, ``ini_late_sync``, ``tgt_sync``
   * - DR-3
     - ``tgt_window``, ``tgt_stall_expiry``, ``top_lifetime``
   * - DR-4
     - ``tgt_dr4``, ``tgt_dr4_nonidem``
   * - DR-5
     - ``mesh_reroute_s1`` to ``mesh_reroute_s4`` (network level), ``ini_path``
   * - DR-6
     - ``ini_dr6``
   * - DR-7
     - ``tb_cdc_fifo_ep_to_fabric``, ``tb_cdc_fifo_fabric_to_ep``, ``tb_cdc_fifo_random_clocks``, ``tb_axi_cdc_s1``, ``tb_axi_cdc_s2``, ``top_reset_first``, ``top_reset_ep_s2``, and the proofs ``cdc_fifo_order`` and ``cdc_fifo_visible``
   * - DR-8
     - ``router_freeze``, ``router_corner_freeze``, ``mesh_freeze_s1``, ``mesh_freeze_s2``
   * - DR-9
     - ``alloc_dr9``
   * - DR-10
     - ``ini_exclusive``, ``top_excl``, and every target NI test checks the {source, ID} slave ID
   * - DR-11
     - ``ini_critical``, ``ini_critical_s2``
   * - DR-12
     - the header elaboration check in ``tmw_noc`` (run by ``lint`` and ``elab``), ``router_perf``
   * - DR-13
     - ``top_strobe_resend``, ``top_strobe_resend_narrow``
   * - DR-14
     - ``top_read_stream_rt130`` and ``ini_throughput`` check the read stream of one initiator over a round trip of about 130 cycles against one read every four cycles, and fail (expected failure ``read-stream-four-cycles``). ``top_read_stream_rt130_five`` checks the same stream against the local output's one read every five cycles, and passes
   * - DR-15
     - ``make sweep`` outside CI: every map in 10,747 s on four jobs (Verification note, Fault sweep under traffic)
   * - DR-16
     - ``tb_route_cdg``, ``tb_route_sweep``, ``tb_route_early``, ``router_early``, ``top_kill_westbound_s1``, ``top_kill_westbound_sw_s2``
   * - DR-17
     - ``tgt_route``
   * - DR-18
     - ``ini_reexec``, ``ini_reexec_s2``, ``top_reread_order``
   * - DR-19
     - ``regs_lifetime``, ``top_regs_lifetime``, ``tgt_allowance``, ``tgt_allowance_nonidem``, ``top_allowance_idempotent``, ``top_allowance_non_idempotent``
   * - SR-1
     - ``tgt_route``
   * - SR-2
     - ``ini_reexec``, ``ini_reexec_s2``, ``top_reread_order``
   * - SR-3
     - ``router_hb_ctrl``, ``router_hb_credit``
   * - SR-4
     - ``tb_axi_cdc_s1``, ``tb_axi_cdc_s2``, ``top_reset_slow_slave``
   * - SR-5
     - ``ini_local_dead``, ``tgt_local_dead``, ``router_kill_router``, ``top_kill_router``
