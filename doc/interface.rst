Interface specification
=======================

Tamaraw-NoC joins sixteen tiles in a 4x4 mesh. Every tile has one AXI4 initiator port, which a master drives, and one AXI4 target port, which drives a slave. The fabric carries every request piece as a packet to the target tile and the response back, checks it end to end with a CRC-32 and every hop with SECDED, routes around dead links and routers, and sends critical transactions on two paths. This note specifies what is seen at the ports and registers. The routing function, the end-to-end protocol and the register map are specified in the notes "Routing", "End-to-end protocol" and "Registers", which belong to this specification.

Top level
---------

The top module is ``tmw_noc``. Its parameters are the configuration struct ``Cfg`` (type ``tmw_cfg_t`` in ``tmw_pkg``) and one request and one response struct type per port flavour. A further parameter, ``ConfirmCap``, holds the confirmation cap of the initiator NI of every tile (``2**(SeqW-1) - 1`` by default), and only a test build lowers it.

.. list-table::
   :header-rows: 1
   :widths: 26 10 12 52

   * - port
     - dir
     - clock
     - description
   * - ``clk_i``
     - in
     - fabric
     - fabric clock, 384 MHz nominal
   * - ``rst_ni``
     - in
     - async
     - fabric reset, active low, asynchronous assert, released synchronously inside
   * - ``instance_id_i[1:0]``
     - in
     - static
     - strapped fabric instance ID, placed in every header and error record
   * - ``ep_clk_i[t]``
     - in
     - endpoint
     - endpoint clock of tile ``t``, 533 MHz nominal, asynchronous to the fabric. The crossing supports endpoint periods from 1.4 ns to 6.0 ns against the 2.604 ns fabric clock. The latency figures are for 533 MHz.
   * - ``ep_rst_ni[t]``
     - in
     - async
     - endpoint reset of tile ``t``, active low, for both AXI ports of the tile
   * - ``ini64_req_i``, ``ini64_rsp_o``
     - in, out
     - endpoint
     - initiator ports of the 64-bit class, one array element per tile of that class
   * - ``ini128_*``, ``ini256_*``
     - in, out
     - endpoint
     - initiator ports of the 128-bit and 256-bit classes
   * - ``tgt64_req_o``, ``tgt64_rsp_i``
     - out, in
     - endpoint
     - target ports of the 64-bit class
   * - ``tgt128_*``, ``tgt256_*``
     - out, in
     - endpoint
     - target ports of the 128-bit and 256-bit classes
   * - ``psel_i`` ... ``pslverr_o``
     - 
     - fabric
     - APB4 slave port of the register block, 16-bit byte address, 32-bit data
   * - ``irq_fault_o``
     - out
     - fabric
     - level interrupt for uncorrectable events, see "Registers"
   * - ``irq_corr_o``
     - out
     - fabric
     - level interrupt for correctable events over a threshold

Tile ``t`` (``t = y*4 + x``) owns element ``group_index(Cfg.ini_width, t)`` of the initiator array of its width class and element ``group_index(Cfg.tgt_width, t)`` of the target array of its class. An empty class keeps one element, whose inputs are ignored and whose outputs are held at zero.

Default configuration
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - item
     - value
   * - initiator widths
     - 64 bits on tiles 0 to 3, 128 bits on tiles 4 to 11, 256 bits on tiles 12 to 15
   * - target widths
     - 256 bits on tiles 4, 7, 8 and 11 (the memories), 64 bits on tiles 0, 3, 12 and 15, 128 bits elsewhere
   * - address map
     - target tile ``t`` owns ``[t << 32, (t + 1) << 32)``, addresses from ``16 << 32`` up are unmapped
   * - non-idempotent targets
     - tiles 5 and 10
   * - address, ID widths
     - 40-bit addresses, 4-bit initiator IDs, 8-bit target IDs
   * - sequence, tick widths
     - 13 and 16 bits

The widths of address, ID, sequence number and tick are fixed by the header budget in ``tmw_pkg``. The configuration repeats them, and the top checks at elaboration that they agree and that the header fits 128 bits.

Initiator ports
---------------

Each initiator port is an AXI4 slave with all five channels. ``AWUSER[0]`` and ``ARUSER[0]`` mark a critical transaction, which is sent on both routing algorithms. The per-tile force-critical register marks every transaction of that port critical.

Responses
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - response
     - when
   * - OKAY, EXOKAY, SLVERR, DECERR from the slave
     - the transaction reached its target and the slave answered. A burst split into several pieces returns the worst response of its pieces on B, and per beat on R. From worst to best the responses rank DECERR, SLVERR, OKAY, EXOKAY.
   * - DECERR made by the fabric
     - the address is outside every target's range. The transaction never enters the network.
   * - SLVERR made by the fabric
     - no routing algorithm reaches the target from this tile, or a piece failed twice (timeout or NACK, then the resend failed too), or the tile's router is dead or killed, or the fabric was reset while the transaction was outstanding, or the target's endpoint was in reset, or a resent read reached a non-idempotent target after it had executed.

Every accepted transaction gets exactly one response: one B, or one R burst of ARLEN+1 beats with RLAST on the last. A fabric SLVERR on a read still returns ARLEN+1 beats.

A fabric SLVERR does not tell whether the transaction executed. A piece that left its tile before the SLVERR, for example before the tile's router was killed, can still execute at its target afterwards, at most once, as the ordering rules below give.

Ordering
~~~~~~~~

- Responses to transactions with the same ID on the same channel return in the order the transactions were accepted. Transactions with different IDs may complete in any order.
- Reads and writes are separate ID spaces. The fabric gives no order between a read and a write of the same ID, as AXI4 allows.
- Requests from one initiator to one target execute at the target in the order they were accepted at the initiator port. Writes execute exactly once, even across a resend. A resent read may execute again at an idempotent target, never at a non-idempotent one. Requests from different initiators to one target execute in an order that is free.
- Two masters writing the same address see the slave's own order of execution. The fabric adds no ordering between different initiators.
- Same-ID reads from one master to one location never return an older value after a newer one, also when one of them was resent.

Splitting and atomicity
~~~~~~~~~~~~~~~~~~~~~~~

INCR and WRAP bursts are split into pieces at 64-byte address boundaries, and FIXED bursts into pieces of at most four beats. Every piece is one request at the target, except a FIXED piece whose beats are wider than a 64-bit target port, which the downsizer sends as one request per beat. A burst that crosses a 64-byte boundary is therefore not seen as one burst by the slave, and other masters' accesses may fall between its pieces. Narrow transfers, unaligned addresses and strobes reach the slave with the same bytes written or read. In a read response, the lanes outside a narrow beat may carry bytes of the same piece, and every byte that no beat of the piece carries is zero, so a response never holds data of an earlier transaction.

Exclusive accesses
~~~~~~~~~~~~~~~~~~

An exclusive access of at most 64 bytes reaches the slave as an exclusive access with ID {source tile, master ID}, so every master thread has its own exclusive monitor entry at the slave. An exclusive access that needs more than one piece (over 64 bytes, or FIXED with more than four beats) is carried as normal accesses and answered OKAY, which the master reads as a failed exclusive.

The width converters keep AxLOCK and return the slave's EXOKAY, with one exception. A FIXED exclusive burst of more than one beat whose beats are wider than the bus behind the converter (beats over 128 bits at a 256-bit initiator port, beats over 64 bits toward a 64-bit target) is cut into one normal access per beat. The master then sees OKAY: the read returns its data with OKAY, and the write is not executed and is answered OKAY.

Target ports
------------

Each target port is an AXI4 master. It issues AW only once every W beat of the piece is held in the port, so W follows AW without a gap. The ID is {source tile (4 bits), master ID (4 bits)}. Each request is at most 64 bytes (one piece). A target marked non-idempotent never sees a read executed twice, and a resent read that would need it is answered SLVERR and logged.

Responses that match no request
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A B, or an R beat, that matches no request waiting at the slave on its channel and ID is accepted with BREADY or RREADY as usual and dropped. It never completes another request, never reaches the read data of another request and is never sent into the network, so no master sees it. Each such B and each such R beat is counted in ``CNT_TGT_UNEXPECTED_RSP``, sets ``IRQ_STATUS.SLAVE``, adds one to ``UNCORR_TOTAL`` and can be captured as the first error (code 10 of the target NI), as the note "Registers" describes. A slave sends such a response only when it breaks the AXI protocol, for example after a reset of its own that the fabric did not see.

Latency and throughput
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - figure
     - requirement
   * - zero-load latency from AR at the initiator port to AR at the target port
     - at most 10 plus 4 per hop fabric cycles
   * - accepted throughput, uniform random traffic, 64-byte packets, no faults
     - at least 0.5 flits per node per cycle
   * - domain registers updated after a link is killed under full load
     - within 4 cycles per hop, in every router of its row and column
   * - one tile's read stream
     - one 64-byte read every four cycles, with 32 reads outstanding over a
       round trip of about 130 fabric cycles

The AR-to-AR latency is counted in fabric clock edges between the AR handshake at the initiator port and the one at the target port.

The read-stream figure applies to initiator and target ports of 128 or 256 bits, with a slave that returns read data at its port's rate. At 533 MHz a 64-bit port moves 64 bytes in eight endpoint cycles (15.0 ns), which is longer than the figure allows. ``top_read_stream`` measures a pair of 128-bit ports one hop apart.

The measured figures and the make targets that measured them are in the README.

Faults seen at the ports
------------------------

A dead link or router is detected by the routers on either side (uncorrectable-error count, heartbeat, control-word errors) or set by software. Its row and column learn of it within 4 cycles per hop. From then on new transactions take a routing algorithm that avoids it where one exists, and transactions cut by the fault are resent once. A master therefore sees correct data, or exactly one SLVERR, for every transaction. The fraction of live pairs that stay connected under single and double faults is given by the routing model and printed by the fault tests.

Resets
------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - reset
     - behaviour
   * - fabric reset alone
     - Every initiator port completes each outstanding transaction with SLVERR (read data beats up to RLAST included) and accepts new transactions when the reset is over. Every target port finishes any burst already started, accepts and drops the slave's responses, and issues no new request until every response of a request issued before the reset has been accepted and dropped. Domain registers and dead-port state are lost, and faults are detected anew.
   * - endpoint reset of tile ``t`` alone
     - Both AXI ports of tile ``t`` hold their ready signals low. The initiator side drops the responses of its outstanding packets as they arrive or time out and accepts new transactions only when all 32 slots are free. The target side answers every request that was issued to the reset slave, and every request that arrives during the reset, with SLVERR. The endpoint clock of the tile may be stopped while its reset is held, and requests to the tile still end with SLVERR.
   * - both
     - As a fabric reset, then as the endpoint reset until the later of the two is released.

No port accepts a transfer while the logic behind it is in reset. At a target port this includes BREADY and RREADY, which are low while the endpoint reset of the tile is asserted. A reset of the other clock domain reaches the handshakes of a port through the asynchronous assert of a reset synchronizer. From the first edge of the port clock at which a fabric reset is asserted, an initiator port takes no address and no write data, and a target port offers no new request (an address whose valid is up when the reset arrives stays until it is taken). The rest of the reset behaviour, such as the SLVERR completions, follows within three cycles of the port clock. Every asynchronous FIFO between the domains is reset as a whole, so no transfer is replayed or lost by a reset of one side.

Link and packet formats
-----------------------

These formats are internal to the fabric but are visible to a testbench that injects faults on link nets.

Link bundles
~~~~~~~~~~~~

Each direction of a link carries three codewords in every cycle, idle or not.

.. list-table::
   :header-rows: 1

   * - bundle
     - contents
     - code
   * - forward control
     - ``link_ctrl_t``: valid, VC, flit type, poison, algorithm, output port at the receiver, unreachable, route state, heartbeat (20 bits)
     - (26,20)
   * - forward flit
     - ``flit_t``: 128-bit payload and 32-bit check field
     - (169,160)
   * - backward credit
     - ``link_credit_t``: valid, VC, heartbeat
     - (8,4)
   * - domain mirror
     - the sender's four domain registers
     - (13,8)

Every code is an extended Hamming code with data bit ``i`` at the ``i``-th codeword position that is not a power of two, and the codeword is ``{~parity, ~hamming, data}``. The inverted check bits make all-zero and all-one words uncorrectable. The heartbeat toggles in every control and credit word, and a word whose heartbeat did not toggle is a fatal error that kills the port.

Packets
~~~~~~~

.. list-table::
   :header-rows: 1

   * - packet
     - flits
   * - read request
     - head
   * - write request
     - head and 1 to 4 data flits
   * - read response
     - head and 1 to 4 data flits
   * - write response, NACK
     - head

The head's payload is ``head_t``. Its check field holds the packet's CRC-32. A write data flit carries its 16 byte strobes in bits 15:0 of the check field. An INCR or WRAP piece carries the 16-byte rows of its 64-byte window that its beats touch, one row per data flit, in the order the beats first visit them, and each byte at its position in its row. A FIXED piece carries one beat per flit.

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - field
     - bits
     - meaning
   * - ``dst``, ``src``
     - 4, 4
     - destination and source tile
   * - ``instance_id``
     - 2
     - fabric instance
   * - ``opcode``
     - 3
     - read, write, read response, write response, NACK
   * - ``status``
     - 2
     - AXI response, or NACK reason (lost, unreachable, early)
   * - ``qos``
     - 2
     - fabric QoS level
   * - ``tag``
     - 5
     - initiator slot
   * - ``seq``
     - 13
     - sequence number per source and destination
   * - ``base_offset``
     - 5
     - distance to the oldest open sequence number to the same destination
   * - ``attempt``
     - 1
     - resend or repeat (request), re-executed data (read response)
   * - ``critical``
     - 1
     - sent on both algorithms
   * - ``send_tick``
     - 16
     - tick of the request copy's send, echoed by its response
   * - ``axi_id``
     - 4
     - the master's ID
   * - ``addr``, ``len``, ``size``, ``burst``, ``lock``, ``cache``, ``prot``
     - 40, 8, 3, 2, 1, 4, 3
     - AXI attributes of the piece on the internal 128-bit AXI

The CRC is zlib's CRC-32 (reflected polynomial 0xEDB88320, initial value and final XOR all ones) over the 16 bytes of the head payload, then the 16 payload bytes of each data flit, then, for a write data flit, its two strobe bytes. Byte 0 of a 128-bit word is bits 7:0.

Contention on one resource
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - requests that meet
     - outcome
   * - two packets for one output VC
     - the VC is held by one packet from head to tail, and the other waits. Order between them is free and decided by QoS level, age and round robin.
   * - data flits and a config flit for one output
     - the config flit goes first, in the cycle after it became pending
   * - two config flits for one output
     - the newer value replaces the pending one, and only the lower count is kept by the receiver
   * - a response copy for a slot that already has a good copy
     - dropped and counted
   * - two copies of a critical request at the target
     - the first executes and the second is dropped, or parked when it is a resend that finds the execution pending
   * - a software kill and a detected fault on one port in the same cycle
     - the port dies once, with the kill as its recorded reason
   * - a restore write while a restore is in flight
     - refused with PSLVERR and without effect

Registers
---------

The register block sits on the APB4 port in the fabric clock domain. The register map, access types, reset values and the interrupt rules are in the note "Registers". The C header ``sw/tmw_regs.h`` gives the same map to software.

Every counter of the error manager counts each event, also when several events of one kind happen in one cycle, and stops at its own maximum. A request copy whose sequence number has already finished, which the end-to-end protocol allows, is counted in ``CNT_TGT_LATE_DROP`` and raises no interrupt.
