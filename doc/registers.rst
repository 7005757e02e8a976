Registers and error manager
===========================

The register block ``tmw_regs`` is an APB4 slave on the fabric clock. It holds
the global fault settings, the software kill bits of every link and router,
the restore command, the status and domain registers of every router, the
settings of every network interface, and the error manager ``tmw_err_mgr``.
The error manager counts the events of all routers and interfaces,
captures the first error and drives the two interrupts ``irq_fault_o`` and
``irq_corr_o``. Both modules take the configuration struct ``Cfg``, and every
programmable limit resets to its value in ``Cfg.limits``.

Ports
-----

=======================  ===  ====================================================
Port                     Dir  Meaning
=======================  ===  ====================================================
``clk_i``, ``rst_ni``    in   fabric clock, active-low asynchronous reset
``instance_id_i``        in   strapped fabric instance ID, static
APB4 ``p*``              in   ``psel``, ``penable``, ``pwrite``, ``paddr[15:0]``,
                              ``pwdata[31:0]``, ``pstrb[3:0]``, ``pprot[2:0]``
``prdata_o``             out  read data, valid with ``pready_o``
``pready_o``             out  high in the first access cycle of every transfer (see below)
``pslverr_o``            out  error response, valid with ``pready_o``
``router_ctrl_o[t]``     out  thresholds, kill bits and restore of router ``t``
``router_status_i[t]``   in   dead ports, reasons, domain registers, epoch, empty VCs
``router_events_i[t]``   in   event counts of router ``t`` in this cycle
``ni_ctrl_o[t]``         out  settings of the two NIs of tile ``t``
``restore_o``            out  the restore pulse, for the NIs
``ini_events_i[t]``      in   events of the initiator NI of tile ``t`` in this cycle
``tgt_events_i[t]``      in   events of the target NI of tile ``t`` in this cycle
``irq_fault_o``          out  fault interrupt, level
``irq_corr_o``           out  correctable interrupt, level
=======================  ===  ====================================================

Every output comes from a register. The status and event inputs are taken
into registers before any logic, because they come from every tile of the
mesh.

APB transfers
-------------

The block has no wait states. It decodes the address and takes the read data
in the setup phase, and answers in the first access cycle from registers
alone. A write takes effect at the end of its access cycle, so a read in the
next transfer, even back to back, returns the new value. A status register
reads its value in the setup cycle.

The reset reaches the block through a two-stage synchronizer, so the block
is still in reset for up to two fabric cycles after ``rst_ni`` rises. A
transfer whose setup phase falls in those cycles is not lost: the block takes
its first access cycle as the setup and answers with one wait state.

* ``PSLVERR`` is returned for an address that no register occupies, for an
  address whose two low bits are not zero, for a restore refused while
  busy, and for a write of ``LIFETIME`` that would leave the allowance at or
  above the lifetime. Such a transfer has no effect and reads zero.
* A write to a read-only register or field is ignored and answered OKAY.
* ``pstrb`` selects the bytes that a write changes. A W1C bit is cleared only
  when its byte is written with a one.
* ``pprot`` is not checked. Every privilege and security attribute is
  accepted alike.

Register map
------------

Offsets are byte offsets on the 16-bit APB address. Every register is 32 bits
wide and reserved bits read zero. The access types are RW (read and write),
RO (read only), W1C (read, write one to clear) and WO (write only, reads
zero).

==============  ============================================
Base            Block
==============  ============================================
``0x0000``      global control, kill and restore
``0x1000``      routers, ``0x10`` per router
``0x2000``      network interfaces, ``0x10`` per tile
``0x3000``      error manager
==============  ============================================

The C header ``sw/tmw_regs.h`` carries the same map as offsets, reset values,
field shifts and masks. ``scripts/gen_regs_header.py`` writes it from the
table in ``scripts/regs_table.py``, together with the register map package of
the testbench. The test ``regs_header`` fails when either file differs from
what the generator writes now.

Global registers
~~~~~~~~~~~~~~~~

==========  ===============  ======  ==============  ===========================
Offset      Name             Access  Reset           Fields
==========  ===============  ======  ==============  ===========================
``0x0000``  ``ID``           RO      ``0x544D574E``  ``VALUE[31:0]``
``0x0004``  ``VERSION``      RO      ``0x04040100``  ``MINOR[7:0]``,
                                                     ``MAJOR[15:8]``,
                                                     ``MESH_X[23:16]``,
                                                     ``MESH_Y[31:24]``
``0x0008``  ``INSTANCE``     RO      strap           ``ID[1:0]``
``0x0010``  ``FAULT_CTRL``   RW      ``0x00401004``  ``UE_THRESHOLD[7:0]``,
                                                     ``HB_TIMEOUT[15:8]``,
                                                     ``AGE_THRESHOLD[23:16]``
``0x0014``  ``RESTORE``      WO, RO  ``0x00000000``  ``START[0]`` (WO),
                                                     ``BUSY[1]`` (RO)
``0x0018``  ``LIFETIME``     RW      ``0x01000400``  ``LIFETIME[10:0]``,
                                                     ``ALLOWANCE[26:16]``
``0x0020``  ``LINK_KILL_H``  RW      ``0x00000000``  ``LINKS[11:0]``
``0x0024``  ``LINK_KILL_V``  RW      ``0x00000000``  ``LINKS[11:0]``
``0x0028``  ``ROUTER_KILL``  RW      ``0x00000000``  ``ROUTERS[15:0]``
==========  ===============  ======  ==============  ===========================

``ID`` reads "TMWN" in ASCII. The three fields of ``FAULT_CTRL`` go to every
router as ``ue_threshold``, ``hb_timeout`` and ``age_threshold``, whose
meaning is given in the fault manager and allocator notes. Their reset values
are those of ``Cfg.limits`` (4, 16 and 64 in the default configuration).

Lifetime
~~~~~~~~

``LIFETIME`` holds the packet lifetime and the answer allowance of the whole
fabric, both in cycles. They reach every NI alike, as ``timeout`` and
``allowance`` of ``ni_ctrl_o[t]``, in the cycle after the access phase.
``LIFETIME`` is also the per-slot timeout of every initiator NI. The
allowance is used by the target NIs, which drop a copy that has not executed
when its age is at least ``LIFETIME - ALLOWANCE`` (end-to-end protocol note,
section "Answer allowance"). The reset values come from ``Cfg.limits``
(``ni_timeout`` 1024 and ``answer_allowance`` 256 in the default
configuration); the protocol note gives the budget behind 256.

The allowance is kept below the lifetime. A write whose result, after its
byte strobes are applied, has ``ALLOWANCE >= LIFETIME`` is refused with
``PSLVERR`` and changes neither field. A lifetime of zero is therefore
refused as well. Both fields sit in one register so that software can move
them together in one write, for example a shorter lifetime with a smaller
allowance. Software changes ``LIFETIME`` while no transaction is open,
because a copy in flight is judged by the value in force when it arrives.

Kill
~~~~

Every link of the mesh has one kill bit, so the two ends of a link can never
disagree. Tile ``t`` is at ``x = t % 4``, ``y = t / 4``, and north is
``y + 1``.

* ``LINK_KILL_H`` bit ``y*3 + x`` kills the link between ``(x,y)`` and
  ``(x+1,y)``. It drives ``kill_port[E]`` of the west end and
  ``kill_port[W]`` of the east end.
* ``LINK_KILL_V`` bit ``y*4 + x`` kills the link between ``(x,y)`` and
  ``(x,y+1)``. It drives ``kill_port[N]`` of the south end and
  ``kill_port[S]`` of the north end.
* ``ROUTER_KILL`` bit ``t`` drives ``kill_router`` of router ``t`` and
  ``neighbor_killed[d]`` of each neighbour on the port ``d`` that faces
  router ``t``.

The router control outputs are wired straight from these registers, so every
bit that one write changes reaches all its ports in the same cycle, the
cycle after the access phase. Edge ports have no link and their bits are
always zero. A kill is a level, and the port stays dead while its bit is set.

Restore
~~~~~~~

A write of one to ``RESTORE.START`` starts a restore, and ``BUSY`` is set
from the cycle after the access phase. The restore pulse, in which
``restore_o`` and the ``restore`` bit of every router are high together for
exactly one cycle, waits until the links that the restore revives have
drained. A link port is revived when the router status shows it dead and
neither its link kill bit nor the kill bit of either router is set. The
pulse is given once every such port and the facing port at the other end of
its link show ``VCS_EMPTY``, because a fault manager revives a port only
when the input VCs at both ends of its link are empty. The block reads the
registered router status, so the pulse comes three cycles after the last of
these ports shows empty. A dead port takes nothing from its link, so a port
seen empty is still empty when the pulse reaches the routers, whatever the
traffic does in between. When nothing has to drain, which is always the case without traffic,
the pulse comes in the cycle after the access phase.

From the pulse on, ``BUSY`` stays set for ``4 * (max(MeshX, MeshY) - 1) + 4``
cycles, which is 16 cycles in the 4x4 mesh. The first term is the longest
config flit flight (four cycles a hop over the longest line of the mesh).
The last four cycles are one more hop of margin for the register between
this block and the routers and for a bypass grant taken a cycle late. The
routers act on the pulse one cycle after it (Router note, Restore), which
this margin covers.

The drain of a killed link ends without help from software. A dead port
takes no flit from its link, and every open packet in its input VCs is
closed by a poisoned tail. The wait therefore lasts until the flits that the
input VCs of the two ends hold have left through other outputs, which under
load depends on the traffic behind them. With every source of the mesh
testbench backlogged, the two ends of a link killed and cleared 5 to 30
cycles earlier were empty at most 97 cycles after the restore (``make test
TESTS="mesh_restore_load_s1 mesh_restore_load_s2 mesh_restore_load_s3"``).
Under the whole-fabric load of ``top_release_restore_traffic_s1``, two of
its six links took longer than the test's 40 register reads to drain,
because the packets in their input VCs waited behind other traffic at
their next outputs. One case does not drain: a port declared dead by
a detector while the far end stays alive, with the heartbeat timeout set to
zero, so that the far end keeps its flits. ``BUSY`` then stays set until
software writes the link's kill bit, because a killed link is not revived.

A write of one to ``START`` in an access cycle in which ``BUSY`` is set is
refused with ``PSLVERR`` and has no effect: no pulse, and the accepted
restore goes on. A write with ``START`` zero, or with byte 0 not strobed,
never starts or is refused. Software clears a latched fault by lowering its
kill bits and then writing ``START``, as the fault manager note describes.
Once ``BUSY`` has fallen, every port that the restore revived is alive at
both ends. The kill registers are not changed by a restore.

Router registers
~~~~~~~~~~~~~~~~

Router ``t`` has three read-only registers at ``0x1000 + 0x10*t``. Offset
``0xC`` of each router is not mapped. The values follow ``router_status_i``
one cycle late.

==================  =================  ======  =================================
Offset              Name               Access  Fields
==================  =================  ======  =================================
``0x1000 + 0x10t``  ``ROUTER_STATUS``  RO      ``DEAD[3:0]`` (N, E, S, W),
                                               ``ROUTER_DEAD[4]``, ``EPOCH[5]``,
                                               ``VCS_EMPTY[12:8]`` (N, E, S,
                                               W, L)
``0x1004 + 0x10t``  ``ROUTER_REASON``  RO      ``N[2:0]``, ``E[6:4]``,
                                               ``S[10:8]``, ``W[14:12]``
``0x1008 + 0x10t``  ``ROUTER_DOMAIN``  RO      ``N[1:0]``, ``E[5:4]``,
                                               ``S[9:8]``, ``W[13:12]``
==================  =================  ======  =================================

``VCS_EMPTY`` of a link port is set when the port's input VCs hold no flit,
owe no credit and have no open packet, which is the flag a fault manager
revives on. ``VCS_EMPTY`` of the local port also needs its output VCs to
hold no flit and every credit back.

A reason field holds ``dead_reason_e``: 0 none, 1 uncorrectable count, 2
heartbeat timeout, 3 fatal control error, 4 software kill, 5 killed
neighbour. ``ROUTER_DOMAIN`` holds the four domain registers.

Network interface registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Tile ``t`` has four registers at ``0x2000 + 0x10*t``. They drive
``ni_ctrl_o[t]`` directly, beside the lifetime and allowance of
``LIFETIME``, which are the same for every tile.

==================  ================  ======  ==============  ====================
Offset              Name              Access  Reset           Fields
==================  ================  ======  ==============  ====================
``0x2000 + 0x10t``  ``NI_CTRL``       RW      ``0x00000000``  ``FORCE_CRITICAL[16]``
``0x2004 + 0x10t``  ``NI_QOS_MAP``    RW      ``0xFFAA5500``  ``QOS<q>[2q+1:2q]``
``0x2008 + 0x10t``  ``NI_BUCKET``     RW      ``0x000040FF``  ``RATE[7:0]``,
                                                              ``DEPTH[15:8]``
``0x200C + 0x10t``  ``NI_LIMITS``     RW      ``0x00002020``  ``RD_LIMIT[5:0]``,
                                                              ``WR_LIMIT[13:8]``
==================  ================  ======  ==============  ====================

``NI_CTRL`` has no timeout field: bits 10:0 are reserved, read zero and
ignore writes, because the timeout is the fabric's ``LIFETIME``.
``QOS<q>`` is the fabric level of AxQOS value ``q``, and the reset map sends
AxQOS 0 to 3 to level 0 and so on up to AxQOS 12 to 15 at level 3. ``RATE``
is in flits per 256 cycles and ``DEPTH`` in flits. ``RD_LIMIT`` and
``WR_LIMIT`` bound the outstanding reads and writes. Every reset value except
the QoS map comes from ``Cfg.limits``.

Error manager registers
~~~~~~~~~~~~~~~~~~~~~~~

==========================  ========================  ========  ==============
Offset                      Name                      Access    Reset
==========================  ========================  ========  ==============
``0x3000``                  ``ERR_FIRST``             W1C, RO   ``0x00000000``
``0x3004``                  ``ERR_FIRST_SEQ``         RO        ``0x00000000``
``0x3008``                  ``ERR_FIRST_ADDR_LO``     RO        ``0x00000000``
``0x300C``                  ``ERR_FIRST_ADDR_HI``     RO        ``0x00000000``
``0x3010``                  ``CORR_TOTAL``            RW        ``0x00000000``
``0x3014``                  ``UNCORR_TOTAL``          RW        ``0x00000000``
``0x3018``                  ``CORR_IRQ_THRESHOLD``    RW        ``0x00000010``
``0x3020``                  ``IRQ_STATUS``            W1C       ``0x00000000``
``0x3024``                  ``IRQ_ENABLE``            RW        ``0x0000017F``
``0x3100 + 4k``             ``CNT_ROUTER_<event>``    RW        ``0x00000000``
``0x3140 + 4k``             ``CNT_INI_<event>``       RW        ``0x00000000``
``0x3180 + 4k``             ``CNT_TGT_<event>``       RW        ``0x00000000``
==========================  ========================  ========  ==============

``ERR_FIRST`` has ``VALID[0]`` and ``OVERFLOW[1]`` (W1C) and the read-only
fields ``INSTANCE[5:4]``, ``UNIT[9:8]``, ``TILE[15:12]``, ``PORT[18:16]`` and
``CODE[27:24]``. ``ERR_FIRST_SEQ`` holds ``SEQ[12:0]``, and the two address
registers hold ``ADDR[39:0]``. ``CORR_IRQ_THRESHOLD`` is 16 bits wide. The
status and enable registers have ``UE[0]``, ``DEAD[1]``, ``TIMEOUT[2]``,
``SLVERR[3]``, ``UNREACHABLE[4]``, ``DROP[5]``, ``SLAVE[6]`` and ``CORR[8]``.
The counters are 16 bits wide and the totals 32 bits. ``k`` runs from 0 to 6
for the router and from 0 to 11 for each NI.

Error manager
-------------

Events
~~~~~~

The event inputs carry, in every cycle, how many events of each kind
happened. A router reports per port, and its ``corrected`` field holds up to
4 events of a port and its ``uncorrectable`` and ``hb_missed`` fields up to 2,
one for each word of the link that can carry the fault. An NI raises most
kinds at most twice in a cycle: its flag counts one, and the bit of the same
code in ``second`` counts another. SLVERR also adds ``slverr_more``, because
the initiator NI can end every slot with SLVERR in one cycle. ``second`` and
``slverr_more`` are set only with their flag. The code of an event is its
counter slot ``k`` inside its unit.

====  ==================  ===========  ====  ==================  ===========
Code  Router event        Cause        Code  NI event            Cause
====  ==================  ===========  ====  ==================  ===========
0     ``corrected``       correctable  0     ``timeout``         TIMEOUT
1     ``uncorrectable``   UE           1     ``resend``          counted
2     ``hb_missed``       UE           2     ``slverr``          SLVERR
3     ``head_swallowed``  UE           3     ``decerr``          counted
4     ``port_died``       DEAD         4     ``nack``            counted
5     ``drained``         DROP         5     ``crc_drop``        DROP
6     ``unreachable``     UNREACHABLE  6     ``stale_drop``      DROP
                                       7     ``dup_drop``        counted
                                       8     ``unreachable``     UNREACHABLE
                                       9     ``non_idempotent``  SLVERR
                                       10    ``unexpected_rsp``  SLAVE
                                       11    ``late_drop``       counted
====  ==================  ===========  ====  ==================  ===========

The initiator and the target NI of every tile report the same twelve events,
each NI for the copies below. A dash marks an event that the NI never raises.

.. list-table::
   :header-rows: 1
   :widths: 18 41 41

   * - event
     - initiator NI
     - target NI
   * - ``timeout``
     - an attempt of one of its request copies that had no answer within the
       timeout
     - \-
   * - ``resend``
     - a resend of one of its pieces, after the piece's first failure
     - \-
   * - ``slverr``
     - a slot that it ends with SLVERR (failed twice, dead local router), and
       a read or write burst that it ends at once with SLVERR
     - a request copy that it answers with SLVERR in place of the slave
       (slave reset, refused resend)
   * - ``decerr``
     - an AXI burst that it takes outside every target's range, one per burst
     - \-
   * - ``nack``
     - a NACK that it takes for one of its request copies
     - a NACK that it sends for a request copy
   * - ``crc_drop``
     - an answer copy that fails its CRC, or that is not an answer for this
       tile and instance
     - a request copy that fails its checks (Target NI note, Events)
   * - ``stale_drop``
     - an answer copy older than the lifetime or than its slot's acceptance
       floor
     - an expired request copy, and a write copy whose window entry never
       executed
   * - ``dup_drop``
     - an answer copy inside the lifetime and the floor that it does not
       take, such as a second copy for a slot that already has a good one
     - a second copy of a request, not a resend, whose first copy was taken
   * - ``unreachable``
     - an unreachable NACK for one of its request copies, and a packet that
       its router ejected as unreachable
     - an unreachable NACK that it sends, and a response that it drops
       without a path
   * - ``non_idempotent``
     - \-
     - a resent read refused at a non-idempotent target, which raises
       ``slverr`` as well
   * - ``unexpected_rsp``
     - \-
     - a B or R beat of the slave that matches no waiting request
   * - ``late_drop``
     - \-
     - a request copy whose sequence number has already finished

``slverr`` and ``decerr`` count the errors that the fabric makes. A slave's
own SLVERR or DECERR goes to the master and raises no event. ``decerr``
counts one for every burst that the initiator NI takes, so a master burst
that the downsizer of a 256-bit port hands over as several bursts counts once
for each of them.
Events marked counted are normal operation or are answered to the master
directly: a resend follows a timeout or NACK that is already counted, a
second copy of a critical packet is always dropped, an early NACK is flow
control, and DECERR is a master's own addressing error. A late drop is a
request copy whose sequence number has already finished, which the
end-to-end protocol allows (a read copy left behind by a repeat, or any copy
older than the window). These events have their counters but raise no
interrupt and are never captured.

``stale_drop`` keeps the drops that the protocol logs as errors, an expired
copy and a write copy whose window entry never executed. ``unexpected_rsp``
is a B or an R beat from the slave that matches no request waiting at the
slave. It is a slave protocol error, and its record holds the response's AXI
ID in ``SEQ`` and zero in the address.

Every other event is an error. An error sets its cause in ``IRQ_STATUS``,
adds one to ``UNCORR_TOTAL`` and can be captured as the first error. A
corrected event adds one to ``CORR_TOTAL``. Several events of a kind in one
cycle add as many. A head flit with a double error
is reported both as ``uncorrectable`` and as ``head_swallowed``, and counts
as two events. A router's ``uncorrectable`` covers every link word it takes
(flit, control, credit and domain mirror words), and its ``hb_missed`` covers
control and credit words. Router events reach the error manager one cycle
after their cause.

Counters and totals
~~~~~~~~~~~~~~~~~~~

Every counter and both totals saturate at all ones and never wrap. They are
RW so that software can clear or preset them. A written value replaces the
old one, and the events counted in the same cycle are added to it, so no
event is lost to a write.

First-error capture
~~~~~~~~~~~~~~~~~~~

When ``VALID`` is clear, the first error seen is captured with the strapped
instance ID, its unit (0 router, 1 initiator NI, 2 target NI), tile, port and
code. A record of an NI also holds the sequence number and address that the
NI reported with the event. A router record holds port ``L`` (4) for an
unreachable verdict and zero sequence number and address. The record is held
until software writes one to ``VALID``, which clears the whole record.

When several errors arrive in the same cycle, one is captured by this
priority:

#. the lowest tile,
#. then the router, the initiator NI, the target NI,
#. then the lowest code,
#. then the lowest port.

``OVERFLOW`` is set when more than one error arrived in the capture cycle,
or an error arrived while a record was held. It is cleared by writing one to
it, separately from ``VALID``. A clear of ``VALID`` and a new error in the
same cycle leave the new error captured.

Interrupts
~~~~~~~~~~

``IRQ_STATUS`` holds the raw causes, and ``IRQ_ENABLE`` masks them on the
way to the outputs. Both outputs are levels.

* ``irq_fault_o`` is high while any of ``UE``, ``DEAD``, ``TIMEOUT``,
  ``SLVERR``, ``UNREACHABLE``, ``DROP`` or ``SLAVE`` is set and enabled.
* ``irq_corr_o`` is high while ``CORR`` is set and enabled.
* ``CORR`` is set when ``CORR_TOTAL > CORR_IRQ_THRESHOLD`` becomes true,
  whether by an event or by a write of either register. It is not set again
  while the total stays above the threshold, so after clearing it software
  clears the total or raises the threshold.
* A status bit is cleared by writing one to it. A new event in the same
  cycle sets it again.

Every enable bit is set at reset, so a fault is signalled even before
software has set the block up.

Latency
~~~~~~~

An event in cycle ``n`` appears as follows. A read sees a value in the cycle
after it was written, because its data is taken in the setup phase.

============================================  ==========================
What                                          Written at the end of cycle
============================================  ==========================
counters, first-error record, ``IRQ_STATUS``  ``n + 2``
fault causes, ``irq_fault_o``
``CORR_TOTAL``, ``UNCORR_TOTAL``              ``n + 3``
``IRQ_STATUS.CORR``, ``irq_corr_o``           ``n + 4``
============================================  ==========================

Timing
------

Every path starts at a register or at an APB input, and the error manager
is pipelined in four stages: input registers, event counts and the first
error candidate, counters and capture, totals. The counts are balanced adder
trees over the per-source counts. ``make synth TOP=tmw_regs`` meets the fabric
clock (2604 ps) at the ASAP7 slow corner with a worst slack of 187.5 ps, in
24,959 cells of which 5,913 are registers. Synthesis spends spare time on area, so this
slack is not the margin of a build for speed. The worst path is the 32-bit
saturating add of a total after a write.

The write strobe reaches every strobe merge of the block, so we keep it off
the totals' adders:

* The error manager takes its strobe from ``err_strb_q``, a copy of
  ``strb_q`` that carries ``dont_touch``, because synthesis joins equal
  registers otherwise. ``a_err_strobe_copy`` checks that the two are equal.
* The per-source counters merge the strobe once, into the counter that the
  write offset names, and each counter's written sum takes that word.

Verification
------------

``tb_regs`` (in ``dv/unit/regs``) drives the block through the APB master
``tmw_apb_bfm`` and drives the status and event inputs. Its model is written
from this note, and its offsets, reset values and access types come from the
register map package that the generator writes, never from the RTL. Each
test is selected with ``+test=`` and runs in ``make test``. Every line of
``dv/tests.txt`` that starts with ``regs_`` passes on the simulator and on
Verilator (``make test SIM=verilator``).

=========================  =======================================================
Test                       What it checks
=========================  =======================================================
``regs_reset``             every register and output at reset, a read in the first
                           cycle after reset, three resets in the middle of writes
                           and events
``regs_access_s<n>``       random reads and writes of every register with random
                           strobes and idle gaps, including back to back; RO
                           writes ignored, W1C, WO reads zero; unmapped and
                           misaligned accesses get PSLVERR and change nothing; the
                           router and NI outputs after every write
``regs_kill``              every link alone reaches exactly its two ends, every
                           router alone reaches its neighbours' facing ports, then
                           random sets; a monitor checks in every cycle that both
                           ends of each link and all neighbours of a router agree
``regs_restore``           a restore write at every distance from 2 to 19 cycles
                           after a restore pulse, refused exactly inside the busy
                           window; the pulse is one cycle, in the cycle after the
                           access, on every router and ``restore_o`` alike;
                           ``BUSY`` as read; writes without ``START``
``regs_restore_wait``      a restore that waits for one link, full at either end:
                           no pulse, ``BUSY`` set, a second ``START`` refused;
                           the pulse at most three cycles after both ends show
                           empty and the busy window after it; killed links and
                           routers are not waited for; a kill written during the
                           wait ends it
``regs_first_error_s<n>``  the priority between two tiles, between the three units
                           of a tile, between codes and between ports;
                           counted-only events not captured; a held record and
                           ``OVERFLOW``; a clear that lands in the capture cycle
                           of a new error; 300 random sets of simultaneous events
``regs_counters_s<n>``     random traffic on every counter; 40 cycles with the
                           largest count of one source in each input field;
                           saturation of every counter and both totals with
                           several events a cycle; a counter write during traffic
``regs_irq``               each fault cause alone, counted-only events (late
                           drops among them), W1C with
                           zeros and unwritten bytes, a W1C that lands in the
                           cycle its bit is set again, masks on both interrupts,
                           the correctable threshold passed by one and by several
                           events, no second interrupt without a new pass, a
                           threshold written below the total
``regs_lifetime``          the former per-tile timeout bits written apart on two
                           tiles read zero and change no NI; edges of the legal
                           values; allowance equal to or above the lifetime and a
                           zero lifetime refused, also by byte strobes that leave
                           such a value; 600 random writes and strobes against the
                           model; in every cycle all NIs carry one lifetime and
                           allowance, with the allowance below the lifetime
``regs_header``            the header and the testbench map match the generator
=========================  =======================================================

Every test also reads back the counters, totals, record and interrupt
outputs against the model after each step. The block carries concurrent
assertions on the APB handshake (ready only in the access phase, access only
after a setup, address and data stable), on the restore pulse (one cycle,
equal on every router, never while busy), and in the error manager on held
records, rising counters and the interrupt levels.

Known gaps
~~~~~~~~~~

* No formal proof covers the block.
* A change of ``LIFETIME`` while transactions are open is not tested. The
  note asks software to change it only when no transaction is open.
* The counters are kept per event kind for the whole fabric, not per tile.
  Only the first-error record tells where an error was.
* The record has no time stamp, and ``OVERFLOW`` does not tell how many
  errors were missed (the totals do).
* The meaning of the sequence number and address of an NI record is the
  NI's. The record holds what the NI reports in the cycle of the event.
