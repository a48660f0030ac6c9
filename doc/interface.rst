Qinghai-RNIC interface specification
====================================

Qinghai-RNIC is a multipath RDMA network interface for 65,536 connections. It sits between an
accelerator's AXI interconnect and four 128-bit fabric links. Software posts work requests (WQEs)
in send queues in host memory and rings doorbells over AXI4-Lite. The block reads descriptors and
payload over a 512-bit AXI4 master, cuts each message into packets and sends them over up to four
paths. At the far end every packet is checked and its payload is written straight to host memory
in whatever order it arrives. A message completes in order once all of its bytes are placed. A
lost or corrupted packet is rebuilt from host memory and sent again.

This document gives what is seen at the ports, in the registers, in host memory and on the links.
The microarchitecture is described in the Qinghai-RNIC microarchitecture document.

All multi-byte fields are little-endian. In every layout table, bit ``i`` of a structure is bit
``i % 8`` of byte ``i / 8``. The same layouts are given as packed structures in the package
``qh_pkg``, and the register header gives the register map to software.

Clocking and reset
------------------

The block has one clock, ``clk``, at 400 MHz. The link-layer blocks outside cross to their
serializer clocks. There are two synchronous active-low resets.

========= ===========================================================================
Reset     Effect
========= ===========================================================================
``rst_n`` Resets every unit. Cached contexts, queued doorbells and work, link state,
          configuration registers and counters are lost. The AXI master shim in
          ``qh_host`` and the AXI4-Lite holding registers and response queues are not
          reset by it.
``por_n`` Power-on reset of the AXI master shim and of the AXI4-Lite holding registers
          and response queues. It must be asserted together with ``rst_n`` at power-up,
          and may stay deasserted across later ``rst_n`` pulses.
========= ===========================================================================

In every cycle in which ``rst_n`` is low, and in the cycle in which it rises,
``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready`` and every ``link_tx_valid`` are low,
and flits on the receive links are ignored. These outputs are gated by ``rst_n`` itself, so they
are already low in the first cycle in which ``rst_n`` is sampled low. An AXI4-Lite access
presented in the first cycle after that is accepted normally.

The AXI4-Lite slave keeps its holding registers and its response queues on ``por_n``, so every
access accepted before ``rst_n`` is sampled low is still answered, in the usual order. A B or R
response already presented stays valid and unchanged until its handshake, however long ``rst_n``
is low, and a response can also be presented while ``rst_n`` is low. The effect of an access
accepted before the reset is as follows.

* A write of which the address, the data or both were accepted before the cycle in which
  ``rst_n`` is sampled low gets its usual response (OKAY, or DECERR for an unmapped address) and
  leaves no state in the block after the reset. The register keeps its reset value, and a
  doorbell or inline window write is dropped. When only one half was accepted before the reset,
  the other half is accepted after ``rst_n`` rises and completes that write, not the next one.
* A read accepted before the reset returns either the register's value before the reset or its
  value after it. A read still held in the slave in the cycle in which ``rst_n`` is sampled low
  is carried out after ``rst_n`` rises. Registers that the reset does not change, such as
  ``VERSION``, read the same either way.

For example, with ``s_axil_bready`` and ``s_axil_rready`` low, a write of ``INT_DATA`` and a read
of ``VERSION`` are accepted and both responses are presented. ``rst_n`` is then held low for a
few cycles. Both responses stay presented through the reset, OKAY and the version, and a read of
``INT_DATA`` after the reset returns 0.

While ``por_n`` is low, every valid of the AXI4 master is low and so are ``m_axi_rready`` and
``m_axi_bready``. From the cycle after ``por_n`` rises, ``m_axi_rready`` and ``m_axi_bready``
stay high.

The interconnect is not reset with ``rst_n``. When ``rst_n`` is pulsed alone, the master shim
finishes what it had started so that the interconnect never sees a broken transaction:

* The shim's register slices hold up to two addresses on each of AR and AW and two W beats that
  units handed over before the cycle in which ``rst_n`` is sampled low. These leave as they were,
  and an address stays valid until it is accepted. They are the only addresses that can be
  presented while ``rst_n`` is low, and the first of them can appear in that first cycle.
* Every write burst whose address was granted is completed. The beats that its unit had not yet
  handed to the shim carry ``wstrb`` zero and zero data.
* Read data and write responses of transactions issued before the reset are taken and dropped.
  Error responses among them are counted if they arrive after ``rst_n`` has risen, and not counted
  while it is low.
* No new AR or AW is presented while ``rst_n`` is low, in the cycle it rises, and until every
  read and write ID that was open at the reset has come back.

Host memory written by placements in flight at the reset is undefined. After ``rst_n`` every link
runs the initialisation handshake (see Links) before any data moves. The send scheduler takes
doorbells from the first cycle after reset, and a connection that was listed or pending before the
reset is scheduled again only after a doorbell or an unblock names it. Contexts cached before the
reset are lost without writeback, so software must rewrite the context records of that instance's
connections (and of its peers' connections to it) before new work.

Frames that were still in the fabric at the reset can arrive once the links are up, before
software has rewritten the records. A write or send among them is checked against the record
that host memory held at the reset, which can be older than the state the instance had reached.
It can therefore be placed, acknowledged, or answered with a lost NAK that names a PSN of before
the reset, even one whose packet had reached the instance before the reset. For example, a
packet that arrives after the reset with the PSN one past the record's ``epsn`` is answered with
a lost NAK for that ``epsn``. An answer built before software rewrote the record can still leave
after the rewrite, because an acknowledgment already built is sent even when its context has been
dropped. Such answers carry PSNs of the old connection state, and software that rewrites the
records with new initial PSNs on both sides must expect them until the frames of before the reset
have drained. Reads and
atomics are kept out of this by ``CTRL.enable`` (see Reads and atomics).

Ports
-----

``qh_rnic`` has flat ports. Widths refer to ``qh_pkg``.

AXI4-Lite slave
~~~~~~~~~~~~~~~

============================== ======= ===== ================================================
Signal                         Dir     Width Notes
============================== ======= ===== ================================================
``s_axil_awaddr``              in      16    byte address, bits 1:0 are ignored
``s_axil_awvalid/awready``     in/out
``s_axil_wdata``               in      32
``s_axil_wstrb``               in      4     see Register access
``s_axil_wvalid/wready``       in/out
``s_axil_bresp``               out     2     OKAY, or DECERR for an unmapped address
``s_axil_bvalid/bready``       out/in
``s_axil_araddr``              in      16    byte address, bits 1:0 are ignored
``s_axil_arvalid/arready``     in/out
``s_axil_rdata``               out     32
``s_axil_rresp``               out     2     OKAY, or DECERR for an unmapped address
``s_axil_rvalid/rready``       out/in
============================== ======= ===== ================================================

The address and data of a write may arrive in either order or together, and the slave carries
out one write per cycle while ``s_axil_bready`` is high. Read data comes back two cycles after
the AR handshake at the earliest, and up to four read responses can wait for ``s_axil_rready``.
While the 16-entry doorbell FIFO is full, ``s_axil_awready`` and ``s_axil_wready`` are low for
every address, so no doorbell is ever lost. Reads go on meanwhile.

AXI4 master
~~~~~~~~~~~

The master has the usual AXI4 channels with 6-bit IDs, 64-bit addresses and 512-bit data
(``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``, ``m_axi_ar*``, ``m_axi_r*``). The master port has
these properties:

* Every burst is INCR with a size of 64 bytes (``axsize`` = 6), is 1 to 16 beats long, starts on
  a 64-byte boundary and never crosses a 4 KB boundary.
* At most 64 reads and 64 writes are outstanding, each on its own ID, so the host may return
  responses of different IDs in any order. R beats of different IDs may be interleaved.
* ``wlast`` is set on beat ``awlen`` exactly. Write data follows the order in which addresses
  were granted, and the beats of one burst are presented on consecutive cycles unless
  ``m_axi_wready`` is low. An address may be presented before, with or after its first data beat.
* ``m_axi_rready`` and ``m_axi_bready`` are never low out of power-on reset, because every
  requester holds room for its data before it asks.

No single requester can take every ID. The caps below bound how many transactions of one kind
are outstanding at once, and a test that fills host memory latency can observe them.

==================================== ======================== ===========
Transactions                         Issued by                Cap
==================================== ======================== ===========
context record reads                 context cache            16 reads
descriptor reads                     send scheduler           16 reads
WQE reads for completion entries     completion queues        16 reads
region entry and page-list reads     translation              16 reads
payload reads                        transmit                 40 reads
context record writebacks            context cache            16 writes
completion and notification entry     completion queues        16 writes
writes
payload writes                       placement                40 writes
free list reads                      placement                12 reads, counted in
                                                              the 16 of translation
interrupt writes                     interrupt writer         4 writes
==================================== ======================== ===========

Fabric links
~~~~~~~~~~~~

=================== ===== ========== =====================================================
Signal              Dir   Width      Notes
=================== ===== ========== =====================================================
``link_tx_valid``   out   4          one bit per link
``link_tx_ready``   in    4          the link layer takes the flit when valid and ready,
                                     and may hold ready low in any cycle. A flit stays on
                                     the port unchanged until it is taken
``link_tx_data``    out   4 x 128    flit, byte 0 in bits 7:0
``link_tx_sop``     out   4          first flit of a frame
``link_tx_eop``     out   4          last flit of a frame
``link_tx_vc``      out   4          0 requests, 1 responses and acknowledgments
``link_tx_ctrl``    out   4          control flit, sop, eop and vc are then zero
``link_rx_*``       in    same       the same set without ready, taken every valid cycle
=================== ===== ========== =====================================================

The receive side has no ready. A sender must hold a credit for every data flit (see Links).

Registers
---------

Every register is 32 bits wide. Reserved bits read as zero and are ignored on write.

Register access
~~~~~~~~~~~~~~~

* A write with ``wstrb`` other than 4'hF is ignored and answered OKAY, except on an inline data
  word, where each byte is written when its strobe is set.
* A write to a read-only register is ignored and answered OKAY.
* Every address outside the ranges below answers DECERR, on reads and writes alike. The mapped
  ranges are 0x0000 to 0x0014, 0x0020 to 0x0064, 0x0080, 0x0084, 0x0400 to 0x047F, offsets 0x00
  to 0x48 of each inline window, 0x2000 to 0x27FF, 0x3000 to 0x37FF and 0x4000 to 0x47FF. For
  example 0x0018, 0x0068, 0x0100, 0x104C, 0x2800 and 0x5000 answer DECERR.
* A read and a write that reach the slave in the same cycle may be carried out in either order.
  Software that must read a value it has just written waits for the write response first.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 18 8 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - VERSION
     - RO
     - 0x51480100
     - block version
   * - 0x0004
     - CTRL
     - RW
     - 0
     - bit 0 enable, bit 1 stat_clear. Descriptors are fetched only while enable is set, and
       doorbells are taken either way. Writing 1 to stat_clear clears every statistics counter in
       the next cycle, and the bit reads 0.
   * - 0x0008
     - NODE_ID
     - RW
     - 0
     - bits 11:0 this node's fabric ID
   * - 0x000C
     - LINK_MODE
     - RW
     - 0xF0
     - bits 1:0 path width log2, bits 7:4 path enables, bits 3:2 read 0
   * - 0x0010
     - MAX_PAYLOAD
     - RW
     - 12
     - bits 3:0 log2 of the maximum payload. The whole written value is clamped to 8 to 12, so
       3 gives 8 and 20 gives 12.
   * - 0x0014
     - STATUS
     - RO
     - 0
     - bits 3:0 link up, one bit per link
   * - 0x0020
     - CTX_BASE_LO
     - RW
     - 0
     - context table base, bits 31:0. Every bit is kept, and software must keep the base
       128-byte aligned.
   * - 0x0024
     - CTX_BASE_HI
     - RW
     - 0
     - context table base, bits 63:32
   * - 0x0028
     - RGN_BASE_LO
     - RW
     - 0
     - region table base, bits 31:0, 32-byte aligned by software
   * - 0x002C
     - RGN_BASE_HI
     - RW
     - 0
     - region table base, bits 63:32
   * - 0x0030
     - ACK_COUNT
     - RW
     - 8
     - bits 7:0 placed packets per acknowledgment
   * - 0x0034
     - ACK_TIMER
     - RW
     - 256
     - bits 15:0 cycles before an acknowledgment is sent anyway
   * - 0x0038
     - RETRY_TIMEOUT
     - RW
     - 4096
     - bits 23:0 cycles without progress before the oldest packet is resent
   * - 0x003C
     - RETRY_LIMIT
     - RW
     - 7
     - bits 3:0 resends of one packet before error
   * - 0x0040
     - WINDOW
     - RW
     - 256
     - bits 8:0 largest window in packets. The whole written value is clamped: 0 gives 1, and
       values above 256 give 256.
   * - 0x0044
     - CTX_CMD
     - RW
     - 0
     - write: bit 31 go, bits 15:0 connection to invalidate. Read: bit 31 busy, bits 15:0 the
       connection of the last command.
   * - 0x0048
     - CTX_CMD_STATUS
     - RO
     - 0
     - bit 0 busy, bit 1 the last command failed
   * - 0x004C
     - BACKOFF
     - RW
     - 1024
     - bits 15:0 cycles before a retry-later resend
   * - 0x0050
     - INT_STATUS
     - W1C
     - 0
     - bits 4:0 error causes, see Interrupts
   * - 0x0054
     - INT_ENABLE
     - RW
     - 0
     - bits 4:0, same bits as INT_STATUS
   * - 0x0058
     - INT_ADDR_LO
     - RW
     - 0
     - error interrupt write address, bits 31:0
   * - 0x005C
     - INT_ADDR_HI
     - RW
     - 0
     - error interrupt write address, bits 63:32
   * - 0x0060
     - INT_DATA
     - RW
     - 0
     - value written on an error interrupt
   * - 0x0064
     - TPT_FLUSH
     - WO
     - 
     - any write empties the region cache and the TLB. Reads 0.
   * - 0x0080
     - DOORBELL
     - WO
     - 
     - bits 31:16 connection, bits 15:0 producer index. Reads 0.
   * - 0x0084
     - DB_STATUS
     - RO
     - 0
     - bits 4:0 doorbell FIFO level (0 to 16), bits 15:8 busy inline windows
   * - 0x0400 + 4e
     - STAT[e]
     - RO
     - 0
     - counter of event ``e``, 0 to 31, 32-bit wrapping
   * - 0x1000 + 0x80w
     - INLINE[w]
     - WO
     - 
     - window ``w`` of 8. Words 0x00 to 0x3C hold the 64 data bytes, which are not reset. All
       window registers read 0.
   * - +0x40
     - INLINE_LEN[w]
     - WO
     - 0
     - bits 6:0 inline length. The whole written value is clamped: values above 64 give 64.
   * - +0x44
     - INLINE_DB[w]
     - WO
     - 
     - bits 31:16 connection, bits 15:0 producer index
   * - +0x48
     - INLINE_IMM[w]
     - WO
     - 0
     - immediate of the inline send
   * - 0x2000 + 0x20q
     - CQ[q]
     - RW
     - 0
     - 64 completion queues, see below
   * - 0x3000 + 0x40n
     - NQ[n]
     - RW
     - 0
     - 32 notification queues, see below
   * - 0x4000 + 0x20r
     - RRING[r]
     - RW
     - see below
     - 64 receive rings, see below

Completion queue registers
~~~~~~~~~~~~~~~~~~~~~~~~~~

Queue ``q`` has its registers at ``0x2000 + q*0x20``. Every field resets to 0.

====== ======== ====== ================================================================
Offset Name     Access Fields
====== ======== ====== ================================================================
0x00   BASE_LO  RW     ring base bits 31:5, bits 4:0 read 0 (32-byte aligned)
0x04   BASE_HI  RW     ring base bits 63:32
0x08   SIZE     RW     bits 3:0 log2 of the number of entries, 0 disables the queue.
                       Values above 15 give 15. A write sets PI and CI to 0.
0x0C   PI       RO     bits 15:0 producer index, entries written so far, mod 2^16
0x10   CI       RW     bits 15:0 consumer index written by software, mod 2^16
0x14   CTRL     RW     bit 0 arm, bits 12:8 notification queue
0x18   OVF      RO     bits 15:0 entries dropped. Any write clears it.
0x1C            RO     reads 0
====== ======== ====== ================================================================

SIZE may be written only while the queue has no entry in flight, which software ensures by
writing it before any connection names the queue or after its traffic has stopped and PI has
stopped moving.

Software arms a CQ by writing CTRL with bit 0 set. When ``PI`` of an armed CQ next moves, the CQ
disarms and posts its number to the notification queue in CTRL bits 12:8. Entries after that post
nothing until the CQ is armed again. Many CQs may share one NQ. The usual pattern is to drain the
CQ, re-arm it and then read ``PI`` once more, because an entry that lands between the last read
and the re-arm posts nothing. A CTRL write in the same cycle as the disarm wins.

Notification queue registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Queue ``n`` has its registers at ``0x3000 + n*0x40``.

====== =========== ====== ========== =====================================================
Offset Name        Access Reset      Fields
====== =========== ====== ========== =====================================================
0x00   BASE_LO     RW     0          ring base bits 31:3, bits 2:0 read 0 (8-byte aligned)
0x04   BASE_HI     RW     0          ring base bits 63:32
0x08   SIZE        RW     0          bits 3:0 log2 of the number of entries, 0 disables the
                                     queue. Values above 15 give 15. A write sets PI and
                                     CI to 0, forgets the uncovered entries and arms the
                                     interrupt.
0x0C   PI          RO     0          bits 15:0 entries written, mod 2^16
0x10   CI          RW     0x80000000 bits 15:0 consumer index written by software. Writing
                                     bit 31 as 1 arms the interrupt, and bit 31 reads
                                     whether it is armed.
0x14   INT_ADDR_LO RW     0          interrupt write address, bits 31:0
0x18   INT_ADDR_HI RW     0          interrupt write address, bits 63:32
0x1C   INT_DATA    RW     0          value written on an interrupt
0x20   THRESH      RW     1          bits 15:0 uncovered entries that fire the interrupt,
                                     0 counts as 1
0x24   TIMER       RW     0          bits 15:0 cycles from the oldest uncovered entry to the
                                     interrupt, 0 turns the timer off
0x28   OVF         RO     0          bits 15:0 entries dropped, mod 2^16, bit 31 set by a
                                     drop. Any write clears both.
0x2C               RO     0          offsets 0x2C to 0x3C read 0
====== =========== ====== ========== =====================================================

SIZE may be written only while no entry of the queue is in flight, as for a CQ.

Receive ring registers
~~~~~~~~~~~~~~~~~~~~~~

A receive ring is an array of ``2^SIZE`` slots of ``2^SLOT`` bytes each in host memory, which
sends of any connection whose ``rring`` names the ring are placed into (see Sends and receive
rings). Beside it sits the free list, a ring of ``2^SIZE`` 16-bit slot numbers that software
appends to when it hands slots to the block. Slot ``s`` starts at ``BASE + s * 2^SLOT``, and free
list entry ``i`` (mod 2^16) is the 16-bit word at ``BASE + 2^(SIZE + SLOT) + (i mod 2^SIZE) * 2``.
Bits of an entry above ``SIZE`` are ignored.

Ring ``r`` has its registers at ``0x4000 + r*0x20``. Every ``rst_n`` returns them to their
reset values.

====== ======== ====== ========== ==========================================================
Offset Name     Access Reset      Fields
====== ======== ====== ========== ==========================================================
0x00   BASE_LO  RW     0          ring base bits 31:12, bits 11:0 read 0 (4 KB aligned)
0x04   BASE_HI  RW     0          ring base bits 63:32
0x08   CFG      RW     0x600      bits 3:0 ``SIZE``, log2 of the number of slots, bits 11:8
                                  ``SLOT``, log2 of the slot size in bytes, bits 21:16 CQ
                                  of the ring, bit 31 enable. ``SLOT`` is clamped to 6 to
                                  12, so 0 reads back as 6 and 15 as 12. A write sets PI
                                  and CI to 0 and drops every slot number the block has
                                  read ahead.
0x0C   PI       RW     0          bits 15:0 free list producer index, written by software,
                                  mod 2^16
0x10   CI       RO     0          bits 15:0 free list consumer index, slots taken by sends
                                  so far, mod 2^16
0x14            RO     0          offsets 0x14 to 0x1C read 0
====== ======== ====== ========== ==========================================================

``PI - CI`` (mod 2^16) is the number of free slots, and software must keep it at most
``2^SIZE``. To hand a slot back, software writes its number into free list entry ``PI`` and then
writes ``PI + 1`` to PI, or writes several entries and advances PI over all of them at once.
Slots may be handed back in any order. To set a ring up, software writes BASE, then CFG with
enable set, then the numbers of the free slots into entries 0 to ``n - 1`` and ``n`` to PI. For
example, a ring with ``SIZE`` 4 and ``SLOT`` 8 at base 0x10_0000 has 16 slots of 256 bytes at
0x10_0000 to 0x10_0FFF, and its free list is the 32 bytes at 0x10_1000.

The block reads entries in 64-byte beats, only between CI and PI, and ahead of use (see Sends
and receive rings). An entry that software has handed over must not change until CI has
passed it. CFG may be written only while no send to the ring is in flight, as for a CQ. A ring
whose enable is clear takes no slot and reads no entry.

Interrupts
~~~~~~~~~~

=== ============= ==================================================================
Bit Name          Set when
=== ============= ==================================================================
0   CQ_OVERFLOW   a completion entry is dropped (CQ_OVERFLOW event)
1   NQ_OVERFLOW   a notification is dropped (NQ_OVERFLOW event)
2   AXI_ERROR     a read or write response on the master is SLVERR or DECERR
3   CONN_ERROR    a connection of this node moves to error (CONN_ERROR event, or the
                  retry limit)
4   DB_OVERFLOW   a write to a busy inline window is dropped (DB_OVERFLOW event)
=== ============= ==================================================================

A bit that is set and cleared in the same cycle stays set. When ``INT_STATUS & INT_ENABLE`` goes
from zero to non-zero, one error interrupt is issued. Further causes that arrive while it waits
merge into it, and the next one is issued only after software has cleared every enabled bit.
Enabling a cause that is already set counts as such a change.

An interrupt is one single-beat AXI write at ``INT_ADDR`` with bits 5:0 cleared. ``INT_DATA`` is
placed in byte lane ``INT_ADDR[5:2]`` and ``wstrb`` covers only those four bytes
(``INT_ADDR[1:0]`` is ignored). A waiting error interrupt goes out ahead of notification queue
interrupts.

Notification queue interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each NQ has an interrupt of its own, written like the error interrupt with the NQ's ``INT_ADDR``
and ``INT_DATA``. An entry is uncovered from the moment the NQ's ``PI`` moves over it until an
interrupt of that NQ is issued. The interrupt is issued when the NQ is armed, has uncovered
entries, and either their number reaches ``THRESH`` or ``TIMER`` is not 0 and ``TIMER`` cycles
have passed since the oldest of them was counted. Issuing it disarms the NQ and covers every
entry counted so far. Software arms the NQ again by writing ``CI`` with bit 31 set, normally
together with the consumer index of the entries it has handled. If uncovered entries already meet
either condition at that point, the next interrupt follows at once. After reset every NQ is armed
with ``THRESH`` 1, so each entry raises an interrupt until software changes it.

For example, with ``THRESH`` 8 and ``TIMER`` 4000, a burst of 20 entries raises an interrupt at
the 8th entry. The next 12 wait, uncovered, until software re-arms, and if that happens after
the 16th, the interrupt follows the re-arm at once.

The timer is checked by a scan that visits one NQ per cycle, and on every entry. With the
interrupt writer and the AXI master otherwise idle, the interrupt write's AW is presented:

================================= =========================================================
Cause                             Timing
================================= =========================================================
count reaches ``THRESH``          at most 8 cycles after the B response of that entry
timer                             between ``TIMER`` and ``TIMER + 40`` cycles after the B
                                  response of the oldest uncovered entry
re-arm with a cause already met   within 40 cycles of the ``CI`` write
================================= =========================================================

A notification entry is presented on AW and W only after the B response of the completion entry
that posted it, and an interrupt write only after the B responses of every entry it covers.

Statistics
~~~~~~~~~~

Counter ``e`` counts event ``e``. Every event counts, so two events of one kind raised in the same
cycle by two units, or by one unit on two links, advance the counter by two. A counter shows an
event 3 cycles after its unit raises it. The counters are cleared by ``rst_n`` and by
``CTRL.stat_clear``, and events that reach ``qh_host`` in the cycle of the clear or the cycle
before are dropped with it.

=== ===================== ===========================================================
e   Name                  Counted when
=== ===================== ===========================================================
0   DOORBELL              a doorbell or inline doorbell is pushed into the doorbell FIFO
1   DB_OVERFLOW           a data, length or doorbell write reaches a busy inline window
2   TX_PKT                a data packet starts on a path
3   TX_ACK                an acknowledgment starts on a path
4   TX_RETRANS            a retransmitted packet starts on a path
5   RX_PKT                a data packet passes every check and goes to placement (a
                          send once it has taken a slot)
6   RX_ACK                an acknowledgment passes its checks
7   RX_NAK                such an acknowledgment carries a NAK
8   DROP_CRC              receive check 1
9   DROP_FRAMING          receive check 2, or a run of orphan flits or a flit that
                          overran a full buffer on a link
10  DROP_FIELD            receive check 3
11  DROP_NODE             receive check 4
12  DROP_CONN             receive check 5
13  DROP_SOURCE           receive check 7
14  DROP_WINDOW           receive check 10
15  DROP_DUP              receive check 9
16  DROP_BUSY             receive check 6, a write refused for the record pool, or a
                          frame that found its buffer's order queue full
17  PROT_FAULT            receive check 11, or a send refused by its ring
18  TIMEOUT               the retransmission timer fired, the deadline that ends a message at
                          the retry limit included
19  RETRY_EXCEEDED        a connection reached its retry limit
20  CQ_OVERFLOW           a completion was dropped on a disabled or full CQ
21  NQ_OVERFLOW           a notification was dropped on a disabled or full NQ
22  AXI_RD_ERROR          an R beat carried SLVERR or DECERR
23  AXI_WR_ERROR          a B response carried SLVERR or DECERR
24  CTX_HIT               a context lookup was answered from the cache
25  CTX_MISS              a context lookup allocated or joined a miss slot
26  CTX_WRITEBACK         a dirty context was written back (at its AW handshake)
27  TLB_MISS              a page-list walk started
28  CONN_ERROR            a send queue moved to error (access NAK, local fault, host
                          error or retry limit)
29  RING_FULL             a send was refused with retry later for want of a slot
30  RX_SEND               a send took a slot
31  NAK_OVERFLOW          a NAK found its connection's six owed places taken and was
                          not kept (see Loss recovery)
=== ===================== ===========================================================

Doorbells and inline sends
--------------------------

A doorbell carries a connection number and the new producer index (``pi``) of its send queue,
which counts 64-byte WQE slots mod 2^16. The block keeps ``sq_pi``, the last producer index it
accepted, and ``sq_fetch``, the next slot it will read. Each doorbell is looked up in the context
cache and applied as follows. Ring size is ``2^min(sq_log2, 16)``.

=================================================== ==========================================
Case                                                Outcome
=================================================== ==========================================
``pi - sq_fetch`` (mod 2^16) is at least            ``sq_pi`` becomes ``pi``
``sq_pi - sq_fetch`` and at most the ring size
``pi - sq_fetch`` (mod 2^16) is below               ignored, the doorbell moved backwards
``sq_pi - sq_fetch``
``pi - sq_fetch`` (mod 2^16) is above the ring      ignored
size
the context is busy or its fetch fails              the same doorbell is tried again 64 cycles
                                                    later, as often as needed
the context record is not valid                     the doorbell is dropped
the context is being written back                   the doorbell waits for the writeback, the
                                                    record is fetched again and the doorbell
                                                    is applied to it
=================================================== ==========================================

Two doorbells of one connection may reach the send-queue state in either order, which is why a
backward producer index is ignored rather than applied. Software must not post a slot before the
WQE that last used it has completed, because the block measures the ring against ``sq_fetch``
and a retransmission reads the WQE again. In return, no WQE of a connection completes while a
resend of that connection is still on its way to read its WQE (and its data slot for an inline
send), so a completion, with any status, frees the slot at once. This also covers a WQE that fails
at the retry limit while a timer resend of it is queued, and it keeps the connection pinned, so a
``CTX_CMD`` that rebuilds the connection fails until that resend has been built.

An inline send writes up to 64 data bytes into one of the 8 inline windows, its length into
``INLINE_LEN``, its immediate into ``INLINE_IMM`` and then its doorbell into ``INLINE_DB``. The
length and the immediate keep their values from one send to the next. The doorbell write completes the
sequence, and inline latency is counted from its W handshake. An inline doorbell posts a send
(WQE opcode 3) of ``INLINE_LEN`` bytes whose data is the window. An inline WQE takes two slots:
the descriptor, with ``inline`` set, at index ``i`` and the data at ``i + 1`` (mod ring size), and
its producer index counts both, so the doorbell carries ``i + 2``. Software writes both slots
before the doorbell, with opcode 3, the same length as ``INLINE_LEN`` and the same ``imm`` as
``INLINE_IMM``, because a retransmission is rebuilt from there. The data slot is never taken for a WQE.

The doorbell takes the fast path when the context lookup of its connection returns the record (a
hit, or a miss once the record has been fetched), no earlier WQE is left to fetch (``sq_fetch``
equals ``i``), the connection owes fewer DRR units than its quantum (see Send scheduling), and it
is not held at the scheduler by its window, its message table, pacing, its path or an error. The
latency target applies to a hit. The block then moves ``sq_fetch`` over
both slots without reading them and copies the window straight into the packet, with no read of
host memory and no translation. The first transmission never looks at the send queue, so the block
takes whatever the two slots before the doorbell's producer index hold as this send. Neither slot
is fetched later, so a descriptor that does not match is never sent as a WQE of its own. It is read
only if a packet of the send is retransmitted, and the retransmission then follows what the slots
hold. The fast path takes the immediate from ``INLINE_IMM``, so an inline send carries its
``imm`` in ``aux`` on either path.

Otherwise the doorbell acts as a plain doorbell: the window is released as soon as the doorbell is
applied, and the descriptor and its data are read from the send queue like any other WQE. A
doorbell whose context is busy keeps its window while it waits to be tried again, and one whose
context record is not valid releases it.

A window is busy from its doorbell until the block has copied it into the packet or released it
as above. ``DB_STATUS`` bits 15:8 show the busy windows. A data, length or immediate write to a
busy window is dropped. A doorbell written to a busy window is still pushed, as a plain doorbell,
because the WQE is in the send queue too. Every such write counts DB_OVERFLOW and sets
``INT_STATUS`` bit 4.

For example, a send of 20 bytes on a connection whose ``sq_fetch`` is 6 writes the descriptor at
slot 6 and the data at slot 7, then the five words 0x00 to 0x10 of window 2, 20 into
``INLINE_LEN[2]``, the descriptor's ``imm`` into ``INLINE_IMM[2]`` and ``conn << 16 | 8`` into
``INLINE_DB[2]``.

Send scheduling
~~~~~~~~~~~~~~~

A connection with posted WQEs is active. Active connections of one destination node (``peer_node``)
are served round robin, and destinations are served by deficit round robin in 64-byte units with
quantum ``quantum`` (0 means 64 units, 4,096 bytes). At each visit the credit is the deficit plus
the quantum minus the units of the WQEs the connection has sent since its previous visit
(``ceil(length / 64)`` per WQE, at most 8,191). A connection that still owes such units when it
becomes active is fetched from only by visits, so its first visit charges them. The one exception
is an inline doorbell, which may still take the fast path while the connection owes fewer units
than its quantum. Units still owed when the context of the connection is evicted are not charged.
With credit above zero the visit fetches up to four consecutive WQEs of the connection, and the
deficit becomes the smaller of credit and quantum. Otherwise nothing is fetched and the deficit
becomes the larger of credit and -8,192. A held connection leaves its list (see Reliability), and a
destination whose list is empty leaves the DRR ring and comes back with a deficit of zero. Deficit
round robin therefore shares the links only among destinations that have a connection in their
list, and a destination visited alone gains its quantum at every visit. Up to 1,024 connections are
active in the lists. A connection that finds them full waits and gets the next free place in order
of connection number from a rotating start.

Work of one connection is sent in WQE index order. A WQE whose descriptor read returns an AXI
error completes with status 5.

Host-memory structures
----------------------

Context record
~~~~~~~~~~~~~~

Each connection has a 128-byte record at ``CTX_BASE + conn * 128``. Software writes the whole
record to create a connection and then writes ``CTX_CMD`` for it. The block caches up to 256
records and writes a record back when it evicts it. Each group of fields has one owner inside the
block.

========= ================ ========== ================================================
Bits      Field            Owner      Meaning
========= ================ ========== ================================================
0         valid            software   the connection exists
1         sprayed          software   packets may use any enabled path
3:2       path             software   the path of a pinned connection
19:8      peer_node        software   the peer's node ID
39:24     peer_conn        software   the peer's connection number
55:40     pd               software   protection domain
127:64    sq_base          software   send queue base, 64-byte aligned
132:128   sq_log2          software   send queue size, ``2^min(sq_log2, 16)`` slots
141:136   scq              software   CQ for send-queue completions
149:144   rcq              software   CQ for receive notifications
159:152   quantum          software   scheduling quantum in 64-byte units, 0 means 64
175:160   pace_gap         software   cycles between packets, 0 for none
181:176   rring            software   receive ring for sends
207:192   sq_pi            qh_sq      last accepted producer index
223:208   sq_fetch         qh_sq      next WQE slot to fetch
225:224   state            qh_sq      scheduling state: 0 idle, 1 pending, 2 listed
226       skip_valid       qh_sq      the slot at skip_index is the data of an inline
                                      WQE
242:227   skip_index       qh_sq      that data slot
279:256   next_psn         qh_rel     next PSN to reserve
303:280   una              qh_rel     oldest unacknowledged PSN
312:304   cwnd             qh_rel     window in packets, 0 for none (see Reliability)
316:313   retries          qh_rel     resends of the oldest packet
317       error            qh_rel     the connection is in error
335:320   sq_comp          qh_rel     next WQE to complete
407:384   epsn             qh_reseq   cumulative point, first PSN not yet placed
431:408   resp_epsn        qh_reseq   first response PSN not yet placed
471:448   resp_psn         qh_resp    next response PSN
767:512   received         qh_reseq   bit i: the PSN in window with low 8 bits i arrived
1023:768  placed           qh_reseq   bit i: that PSN is placed
========= ================ ========== ================================================

When it creates a connection, software writes:

* ``next_psn`` and ``una`` equal to an initial request PSN agreed with the peer, and the peer
  writes its ``epsn`` equal to that PSN
* ``resp_psn`` equal to an initial response PSN agreed with the peer, and the peer writes its
  ``resp_epsn`` equal to that PSN
* ``sq_pi``, ``sq_fetch`` and ``sq_comp`` equal to the first WQE index (normally 0)
* ``state``, ``skip_valid``, ``skip_index``, ``retries``, ``error`` and both bitmaps as zero,
  and ``cwnd`` as zero or a window smaller than ``WINDOW``
* every other bit as zero

The reserved bits of the ``qh_rel`` group (319:318 and 383:336) are not kept in the cache and are
written back as zero. A connection in error stays so until software rewrites its record.

Context commands
~~~~~~~~~~~~~~~~

Writing ``CTX_CMD`` with bit 31 set drops the cached copy of connection ``bits 15:0`` so that the
next use reads the record from host memory. Busy is set from the cycle after the write until the
command is decided, normally two cycles later, and a write while busy is ignored. Software polls
``CTX_CMD_STATUS`` until busy is clear and writes the command again if failed is set.

=================================================== ==========================================
State of the connection                             Outcome
=================================================== ==========================================
cached and unpinned                                 dropped without writeback, failed clear
cached and pinned (packets or work in flight,       failed set
including lookups still waiting for a fill)
being fetched                                       failed set
dirty copy being written back (until its B          failed set, because the writeback may
response)                                           land after software's record write
not cached                                          nothing done, failed clear
=================================================== ==========================================

Rebuilding a connection
~~~~~~~~~~~~~~~~~~~~~~~

A connection pair is rebuilt when software writes new records on both ends for a pair that has
carried traffic before, for example after ``rst_n`` of one end or after an error. Packets of the
old pair can still sit in the fabric or in a receive buffer at that point, and the block cannot
tell them from packets of the new pair. It tells them apart only by PSN, so software must give
the new pair new initial PSNs in both sequences (request and response) that keep every old
packet out of the new windows.

The rule is the same for the two sequences. Let ``X`` be the new initial PSN of a sequence and
``E`` the PSN at which the old pair would have sent its next packet in that sequence, that is one
past every PSN it has used. Software must choose ``X`` with ``(X - E) mod 2^24`` below ``2^22``,
so that every old PSN lies less than ``2^22 + 256`` before ``X``. A receiver then takes an old
request as a duplicate or drops it outside the window, and an old response is dropped as a
duplicate or beyond ``resp_epsn + 32``, never placed. An old busy NAK carries the cumulative PSN
``nak_psn + 2^23`` (see "Loss recovery"), which then lies at least ``2^22 - 256`` after ``X``, so
the new sender ignores it as lying after its ``next_psn``. The bound is ``2^22`` rather than
``2^23`` for this reason. All of this holds until the new pair has used about ``2^22`` PSNs of
that sequence, far longer than any packet stays in the fabric or a receive buffer.

Software that cannot read ``E`` back counts it: ``E`` is the old initial PSN plus the PSNs of
every message posted on the old pair. Requests are counted at the sender's ``MAX_PAYLOAD`` and
responses at the responder's, with ``max(1, ceil(L / P))`` per read and one per atomic, in each
case at the smallest value of that register while the old pair ran, because a smaller payload
gives more PSNs. Messages that were posted but never sent only make the count larger, which is
safe while the excess stays below the bound above. An old pair that is known to have used fewer
than ``2^21`` PSNs of a sequence may simply take ``X`` as the old initial PSN plus ``2^21``.

Initial PSNs chosen at random do not meet the rule. With a 32-PSN response window, such a choice
lets an old response through with a probability of about ``2^-18`` per rebuild.

For example, a pair created with response PSN 0 has carried reads of 1 MB and 64 KB at a
``MAX_PAYLOAD`` of 4,096 on one end, 272 response PSNs in all. After the requester is reset, its
software may restart the response sequence at any ``X`` from 272 to ``272 + 2^22 - 1``, and it
writes ``X`` as ``resp_epsn`` while the peer writes it as ``resp_psn``. An old response packet of
PSN 100 that arrives after the rebuild is then 172 or more PSNs before ``resp_epsn``, so it is a
duplicate and is dropped.

Region table and page lists
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A key is 32 bits: bits 13:0 index one of 16,384 region entries and bits 31:14 are a tag that must
match the entry. Entries are 32 bytes at ``RGN_BASE + index * 32``.

========= ============ ===================================================================
Bits      Field        Meaning
========= ============ ===================================================================
0         valid        the region exists
5:1       access       bit 1 local read, 2 local write, 3 remote write, 4 remote read,
                       5 remote atomic
25:8      key_tag      must equal key bits 31:14
47:32     pd           protection domain, must equal the connection's
111:64    length       region length in bytes
139:128   fbo          offset of the region's first byte in its first page
255:192   page_list    address of the page list, 64-byte aligned
========= ============ ===================================================================

The page list holds one 8-byte physical address per 4 KB page, and bits 11:0 of each are
ignored, as are bits 5:0 of ``page_list``. A byte at offset ``o`` in a region is at virtual
position ``v = fbo + o``, in page ``v >> 12``, at physical address
``page_list[v >> 12] + (v & 0xFFF)``. For example, with ``fbo`` = 0x800 a 4 KB access at offset
0x100 starts at offset 0x900 of page 0 and continues from offset 0 of page 1.

Work requests
~~~~~~~~~~~~~

A send queue is a ring of 64-byte slots. WQE index ``i`` (mod 2^16) is at
``sq_base + (i mod 2^min(sq_log2, 16)) * 64``.

========= ============ ===================================================================
Bits      Field        Meaning
========= ============ ===================================================================
7:0       opcode       0 write, 1 write with notification, 2 read, 3 send, 4 fetch-add,
                       5 compare-swap
8         inline       the next slot holds up to 64 bytes of data, and the WQE takes two
                       slots
63:32     length       message length in bytes
95:64     lkey         local key of the source (or sink, for a read)
127:96    rkey         remote key
191:128   loffset      offset in the local region, below 2^48
255:192   roffset      offset in the remote region, below 2^48
287:256   imm          notification value for a write with notification
383:320   compare_add  compare value, or the addend of a fetch-add
447:384   swap         swap value of a compare-swap
511:448   wr_id        software's own tag, copied into the completion entry
========= ============ ===================================================================

A WQE is invalid, and completes with status 6, when its opcode is not built, an offset is 2^48
or more, it needs more than 65,535 packets, it is inline with a length above 64, or it is a send
longer than ``2^MAX_PAYLOAD`` bytes. A send uses ``length``, ``lkey``, ``loffset`` and ``imm``,
and ignores ``rkey`` and ``roffset``.

Completion entries
~~~~~~~~~~~~~~~~~~

A completion queue is a ring of ``2^SIZE`` entries of 32 bytes.

========= ============ ===================================================================
Bits      Field        Meaning
========= ============ ===================================================================
63:0      wr_id        ``wr_id`` of the WQE, zero for notifications
79:64     conn         connection number
87:80     opcode       WQE opcode, 0x81 for a received write with notification, or 0x83
                       for a received send
95:88     status       0 OK, 1 remote access error, 2 retry limit, 3 flushed,
                       4 local access error, 5 host error, 6 invalid request
127:96    length       ``length`` of the WQE. For a notification, the last
                       packet's length.
159:128   imm          notification value, zero for send-queue entries
175:160   wqe_index    index of the completed WQE, zero for notifications
255       phase        1 on the first pass through the ring, toggled on every wrap
========= ============ ===================================================================

The block reads ``wr_id`` and ``length`` back from the WQE in the send queue, with one 64-byte
read at the WQE's slot, before it writes the send-queue entry. Software must therefore leave a
WQE in its slot until the completion entry for it has been written. If that read gets an error
response, the entry is written with ``wr_id`` and ``length`` zero, and status 0 becomes 5. Every
other status is kept. Apart from the count of host memory errors, a failed WQE read has no other
effect. The connection does not move to error, and its later WQEs are sent and completed as usual. The WQE is read for every send-queue entry, whatever has become of the
connection's context cache entry since its messages were sent. After a descriptor read error the
entry takes ``opcode``, ``wr_id`` and ``length`` from this WQE read, and ``opcode`` is 0 when that
read fails too. Entries of one send queue keep their
order, and at most 16 completions wait for their WQE reads at once.

The entry of a received send (opcode 0x83) says where its payload lies. Fields not listed are
zero, apart from ``phase``.

========= ============ ===================================================================
Bits      Field        Meaning
========= ============ ===================================================================
79:64     conn         the receiving connection
95:88     status       0
127:96    length       payload bytes, ``len`` of the packet
159:128   imm          ``aux`` of the packet
175:160   slot         the slot the payload was placed in
181:176   ring         the receive ring (``rring`` of the connection)
203:192   src_node     ``src_node`` of the packet
223:208   src_conn     ``src_conn`` of the packet
========= ============ ===================================================================

The block writes each entry as one beat at the 64-byte line address with ``wstrb`` on the 32
bytes of its half, at ``BASE + (n mod 2^SIZE) * 32`` where ``n`` counts the entries issued to the
queue. A dropped entry does not advance ``n``. An entry is dropped, counted in ``OVF`` and CQ_OVERFLOW, and sets ``INT_STATUS`` bit 0
when the queue is disabled or ``n - CI`` (mod 2^16) is at least ``2^SIZE``. Entries still in
flight count as used. A full queue never stalls, because other connections share it.

``PI`` moves over an entry once its B response, and the B responses of every entry issued before
it to any queue, are back. At most 16 entries are in flight. An entry whose write gets an error
response still moves ``PI``.

Notification entry
~~~~~~~~~~~~~~~~~~

A notification queue is a ring of ``2^SIZE`` entries of 8 bytes.

========= ============ ===================================================================
Bits      Field        Meaning
========= ============ ===================================================================
5:0       cq           the CQ that posted the entry
63        phase        1 on the first pass through the ring, toggled on every wrap
========= ============ ===================================================================

Each entry is one beat at its 64-byte line address with ``wstrb`` on its 8 bytes, at
``BASE + (n mod 2^SIZE) * 8`` where ``n`` counts the entries issued to the queue. A dropped entry
does not advance ``n``. A queue that is
disabled, or full with ``n - CI`` (mod 2^16) at least ``2^SIZE``, drops the entry. The drop is
counted in ``OVF`` and NQ_OVERFLOW, sets ``OVF`` bit 31 and ``INT_STATUS`` bit 1, and raises
the error interrupt when that bit is enabled. Entries still in flight count as used. ``PI`` moves
over an entry in issue order once the B responses of it and of every earlier entry of any NQ are
back, even for an error response, and at most 8 entries are in flight.

Packets
-------

A frame is a 32-byte header, the payload padded with zeros to a multiple of 16 bytes, zero pad
flits and one trailer flit. The frame has ``3 + ceil(len / 16)`` flits rounded up to a multiple
of the path width in links, and the pad flits go before the trailer. A 4,096-byte payload on a
one-link path gives 259 flits (4,144 bytes). The trailer holds the CRC-32 in bytes 0 to 3 and
zeros in bytes 4 to 15.

The CRC is zlib's CRC-32 (``crc32()``) over every byte of the frame before the trailer, with
header bit 11 (the congestion mark) taken as zero, because the fabric may set that bit on the way.

Header
~~~~~~

========= ============ ===================================================================
Bits      Field        Meaning
========= ============ ===================================================================
7:0       opcode       0x00 write, 0x01 write with notification, 0x02 read request, 0x03
                       send, 0x04 fetch-add, 0x05 compare-swap, 0x08 read response, 0x09
                       atomic response, 0x10 acknowledgment
8         first        first packet of a message
9         last         last packet of a message
10        retrans      the packet is a retransmission
11        cmark        congestion mark, set by the fabric
12        chain_valid  the chain field is valid
13        nak          an acknowledgment carries a NAK
24:16     chain        signed distance from the previous PSN of the connection on the same
                       path and VC to this PSN
26:25     path         path the packet was sent on
43:32     src_node     sender's node ID
59:48     dst_node     receiver's node ID
79:64     src_conn     sender's connection number
95:80     dst_conn     receiver's connection number
119:96    psn          packet sequence number (cumulative PSN in an acknowledgment)
140:128   len          payload bytes, 0 to 4,096
175:144   aux          notification value (``imm`` of a write with notification or a
                       send), request PSN of a response, or the NAK fields
207:176   rkey         remote key
255:208   roffset      offset in the remote region of the first payload byte
========= ============ ===================================================================

Other header bits are sent as zero and ignored on receipt. ``chain_valid`` is clear for the
first packet of a connection on a path and VC, also after its context record has been read again,
and when the distance is zero or does not fit in 9 signed bits.

Requests (write, write with notification, read request, send, atomics) travel on VC 0.
Responses and acknowledgments travel on VC 1, so a full request buffer never holds back the
acknowledgments that would free it.

A message of ``L`` bytes with maximum payload ``P`` is sent as ``max(1, ceil(L / P))`` packets.
Packet ``k`` carries bytes ``k*P`` to ``min(L, (k+1)*P) - 1``, has ``roffset`` equal to the
WQE's ``roffset + k*P`` and takes PSN ``first + k``. A write with notification carries its value
in ``aux`` of every packet, and the receiver reports it once, for the packet with ``last`` set.
A zero-length write is one packet with ``len`` zero.

A send is always one packet with ``first`` and ``last`` set, ``len`` equal to the WQE's
``length``, its ``imm`` in ``aux``, and ``rkey`` and ``roffset`` zero. An inline send has the
same header.

Acknowledgment
~~~~~~~~~~~~~~

An acknowledgment has ``len`` zero and no PSN of its own. Its ``psn`` field is the cumulative PSN:
every PSN before it has been placed. When ``nak`` is set, ``aux`` holds ``nak_psn`` in bits 23:0
and the reason in bits 27:24 (1 lost, 2 retry later, 3 access error, 4 invalid request). No
receive check of this block calls for reason 4, so it never sends one. Bits 31:28 hold one bit
per path on which a congestion-marked packet of the connection arrived since the last
acknowledgment. Without ``nak``, bits 27:0 are zero. An acknowledgment goes out on
the connection's own path, or on any enabled path if the connection is sprayed.

Control flits
~~~~~~~~~~~~~

A flit with ``ctrl`` set is a control flit. It may be sent between any two flits of a frame.

========= ============ ===================================================================
Bits      Field        Meaning
========= ============ ===================================================================
3:0       kind         0 idle, 1 credit, 2 init, 3 init acknowledge, 4 bundling marker
5:4       lane         lane of the link in a path of the new width, link number modulo
                       ``W`` (marker)
7:6       mode         new path width log2 (marker)
31:16     credit_req   cumulative credit count of VC 0
47:32     credit_rsp   cumulative credit count of VC 1
========= ============ ===================================================================

Idle flits are ignored on receipt. Bundling markers are described under Paths.

Links
-----

Credits
~~~~~~~

One credit is one flit of receive-buffer space on one link and VC. Each receive buffer holds 512
flits. For each VC the receiver keeps ``avail``, the cumulative count mod 2^16 of credits it has
made available: 512 at reset, plus the charge of every frame freed since. A credit flit carries
``avail`` of both VCs. ``limit_v`` is the last count a sender received, and ``sent_v`` counts the
credits it has charged on that VC since its count restart. A flit that is charged must find
``limit_v - sent_v`` (mod 2^16) at least its charge. A sender may stop between any two flits of a
frame. A credit flit received in cycle ``c`` can release data from cycle ``c + 2``.

A frame shorter than 35 flits is charged 35 credits, the length of a frame with 512 bytes of
payload. The sender charges 35 for the start of frame, nothing for flits 2 to 35 and one for each
flit after the 35th, so a frame of ``n`` flits costs ``max(n, 35)``. It sends a start of frame only
while ``limit_v - sent_v`` is at least 35. The receiver counts a frame the same way and adds
``max(n, 35)`` to ``avail`` when it frees the frame, so a buffer never holds more than 14 frames
(``14 * 35 = 490``, ``15 * 35 = 525``) and its 16-frame order queue never fills. For example, a
write of 16 bytes is a 3-flit frame and costs 35 credits, and a write of 4 KB is a 259-flit frame
and costs 259.

The receiver counts each frame's charge as its flits arrive and gives back exactly that count when
it frees the frame, whether the frame ended normally, was cut by the next start of frame, broken
by the other VC or cut by an init. A dropped flit keeps its place after the last start of frame
on its VC (counted from zero after an init) and is given back at once with the charge of that
place. The flits a frame cut at 260 flits drops have passed the floor and go back one each, and
orphans within 35 flits of the last start of frame go back with nothing. A frame whose start of
frame is lost on the wire therefore keeps its floor charged until the next init, because the
receiver cannot tell its flits from those of the frame before it. After an init the receiver
advertises 512 minus the charges counted for the frames it still holds, a frame still arriving
included with the charge of the flits it has so far. The floor limits small frames to 14 per
buffer, so a link carries at most 14 frames of under 512 bytes per VC in the time the receiver
takes to free one frame.

On a path of several links every lane keeps its own credit. A data flit is charged to the link
that carries it and is stored in that link's buffer, and the flits of one frame on one link are
charged like a frame of their own: the floor for the first of them, nothing for the next 34 and
one for each after that. For example, a 259-flit frame padded to 260 flits on a path of four
links costs each link 65 credits, and a 5-flit frame padded to 6 on a path of two links costs
each of its links 35. Credit flits run on every link, each carrying the counts of its own
link's buffers.

A receiver sends a credit flit when a count has changed and 16 cycles have passed since the
last one, when 256 cycles have passed since the last one, and right after the handshake.
Control flits go ahead of data in the order init acknowledge, init, marker, credit.

Whole-frame credit would not do, because two 259-flit frames do not fit in 512 flits and every
frame would then wait a credit round trip. The 35-credit floor only limits frames with less than
512 bytes of payload, and it is the rule that lets a frame sent with credit always find receive
state.

Initialisation
~~~~~~~~~~~~~~

Each link is pending after reset, and a link sends data only when it is up.

=============================== ==================================================================
Event                           Action
=============================== ==================================================================
reset                           pending, not up, ``sent`` zero. An init flit is sent at once and
                                every 64 cycles while pending.
init received (any state)       The receive side restarts: open frames are cut, and ``avail``
                                becomes 512 minus the credits of the frames still held. ``sent`` becomes zero and
                                the link is not up. A frame being transmitted is swallowed up to
                                its end. Then an init acknowledge is sent, and a credit flit once
                                the link is not pending.
init acknowledge while pending  not pending, a credit flit follows
init acknowledge otherwise      ignored
credit while pending            ignored
credit otherwise                limits updated, the link is up
data flit while pending         dropped without credit
=============================== ==================================================================

``STATUS`` bit ``l`` is set while link ``l`` is up and not pending. Credit is held back until the
init acknowledge arrives, so every credit reaches the peer after the last init. The handshake sets
no bound on the round trip of a link. When the round trip is longer than 64 cycles a pending side
sends several inits, and the peer restarts its receive count at each of them. All of them leave
before the pending side's first credit, and the peer sends no data before that credit arrives, so
every restart happens before the first data flit the restart must count. For example, with a
300-cycle round trip the pending side sends five inits, the peer restarts five times within the
first 450 cycles, and data starts after 450 cycles.

An init received on any link also sends both directions of the block back to four one-link paths
(see Paths), because it means the peer has restarted with that grouping.

Receive framing
~~~~~~~~~~~~~~~

Every received data flit is written to the buffer of the link it arrived on and its VC, and the
flits of one frame on one link are contiguous. A path carries one frame at a time, and the
receiver takes the path's stream back in the order it was sent. The rules below apply to that
deskewed stream. A data flit that arrives while the link's deskew
FIFO is full is dropped and counts DROP_FRAMING. A peer that keeps to the skew bound never causes
it.

* A data flit that is not a start of frame, with no frame open on its VC, is an orphan. It is
  dropped and its charge (see Credits) is returned at once. A run of orphans counts DROP_FRAMING
  once.
* A frame that reaches 260 flits is cut. Its remaining flits are dropped like orphans until the
  next start of frame, and the cut frame counts as a framing drop.
* A start of frame while a frame is open ends the open frame, which becomes a framing drop.
* A flit of the other VC while a frame is open breaks the open frame (framing drop).
* A data flit that arrives with the buffer full is dropped without credit and counts
  DROP_FRAMING. A correct peer never causes it.

Paths
~~~~~

``LINK_MODE`` groups the four links into paths of ``W`` links, where ``W`` is 2 to the path
width log2. Path ``p`` is links ``p*W`` to ``p*W + W - 1``, and its first link is link ``p*W``.
A width log2 of 3 acts as 2.

================ ===== ====== ===================== ==========================
Path width log2  W     Paths  Links of path ``p``   First link of path ``p``
================ ===== ====== ===================== ==========================
0                1     4      ``p``                 ``p``
1                2     2      ``2p``, ``2p + 1``    ``2p``
2                4     1      0 to 3                0
================ ===== ====== ===================== ==========================

Path ``p`` is enabled by bit ``p`` of the path enables, and enable bits of paths that do not
exist are ignored. A path is up while every one of its links is up. Paths keep order, and packets
of one connection on different paths may arrive in any order.

A connection whose context has ``sprayed`` clear is pinned to its ``path``. It sends on path
``path mod n``, where ``n`` is the number of paths of the grouping in use, and so do its response
packets and the acknowledgments it owes. For example, while the links form two paths of two
links, a connection pinned to path 3 sends on path 1, and under one path of four links every
pinned connection sends on path 0. The sender starts new path chains at every switch of its
grouping (see Grouping changes), so a pinned connection stays in order on its new path. A
packet that asked for its path before a switch may still leave on that path number when the new
grouping has it.

While the path of a pinned connection is down or not enabled, its packets wait, and packets of
other connections go ahead of them. The send scheduler holds the connection (see Reliability) and
takes it back when the path comes up. A held connection with posted WQEs left whose context is
evicted meanwhile is written back with ``state`` 1 (pending) and waits for a free list place like
any pending connection. It is then read again and held again, until its path is up. The acknowledgments it owes go on any enabled path that is
up meanwhile. They must not wait, because the peer's retry timer would run out on packets that
have arrived. Its retry timer keeps running while packets are unacknowledged, so a path that
stays down through the retry limit ends the connection with status 2, as in any other loss.
Packets of a started message that are still to be admitted while the connection is in error
and its path is down are never sent, and the message completes like the others of a connection
in error.

A pinned connection holds at most 6 new packets in the 16 packet slots, and at most 4 of them
longer than 1 KB, whether its path is up or down. A link that is up but returns no credit
therefore cannot let one connection fill the slots and staging.

While its path is down, a pinned connection holds no more than this in the transmitter:

* the message entry of the one message it has started. Work items handed to the transmitter
  but not started are given back to the send queue, as are WQEs read but not yet handed on, and
  they are read again once the path is up. Up to four connections can have work given back at a
  time, and a connection in error keeps its work items, because they complete flushed.
* the packet slots of packets admitted before the path went down. Its other packets are not
  admitted until the path is up.
* at most two resends in packet slots, never two of one PSN. A further resend, or one that finds
  no free slot, is dropped and left to the timer, which resends ``una`` at every deadline while
  it is unacknowledged, so every lost packet is still resent once the path is back.

Striping
^^^^^^^^

A path of several links is byte striped. Its frame stream is dealt out to its links in turn,
flit ``i`` of a frame on link ``p*W + (i mod W)``, so every frame starts on the
first link. With the frame padded to ``W`` flits, word ``k`` of ``W x 16`` bytes is flits
``k*W`` to ``k*W + W - 1``, and link ``j`` carries bytes ``16j`` to ``16j + 15`` of every word.
For example, on a path of two links a 5-flit frame of a 32-byte payload is padded to 6 flits,
and each link carries three.

A path of ``W`` links carries ``W`` flits a cycle, one word, so it carries as much as ``W``
one-link paths. Its links may still differ in delay (see Deskew).

Deskew
^^^^^^

Each link has a 30-flit deskew FIFO in flops. The receiver takes a path's flits back from its
links in the order they were dealt, starting again at the first link after every end of frame,
so a late link simply holds the path until its flit arrives. The links of one path may differ in
delay by at most 16 cycles, and so may all four links while a grouping change passes, and then no
deskew FIFO overflows. Each flit of the deskewed frame is written into the buffer of the link it
arrived on, so a frame on a path of ``W`` links takes a share of the buffers of all ``W`` links.

Path choice
^^^^^^^^^^^

Each path keeps an 8-bit congestion score. It rises by 64, saturating at 255, for every
acknowledgment handed to the sender (the ``valid`` and ``ready`` handshake of ``qh_ack_if``) whose
``marks`` bit for that path is set, and falls by 1 every 16 cycles down to 0. A path holds at
most two granted frames, the one going out and the one that follows it with no idle cycle between
them, and a busy path takes its second frame only in the last 12 flits of the first. A frame may
go to an enabled, up path of its request that is idle or in those last flits, and among those the
grant takes, in this order:

1. an idle path,
2. a path whose credit on the frame's VC is at least the frame's length in flits,
3. the lowest congestion score,
4. the most credit on the frame's VC, counted up to 1,023 flits,
5. the lower path number.

A packet of a pinned connection names one path, so only that path can be granted. The scores and credits
are registered, and the grant is decided in the cycle of the request.

Grouping changes
^^^^^^^^^^^^^^^^

After reset both directions use four one-link paths, and a ``LINK_MODE`` width that differs from
the grouping in use is reached through markers. The transmitter waits until all four links have
been up for 32 cycles, then grants no new frames and lets every frame in progress finish. Next it
sends one marker on every link, with the new width log2 in ``mode``, behind the last data flit of
the link. After the fourth marker it switches to the new grouping and grants again. Data flits
sent after the marker on a link belong to the new grouping, and those before it to the old one.

A receiving link holds its marker at the head of its deskew FIFO. Flits behind the marker wait,
while paths of the old grouping go on taking their flits from the other links up to their own
markers. Once all four links show a marker, the four markers are dropped together and the
receiver takes the new grouping from them. No frame is lost or duplicated, and credits stay
per buffer, so no flit needs a new credit.

The sender starts new path chains at every switch of its transmit grouping, both after the
markers of a change and when an init sends it back to one-link paths. A path of the new grouping
writes into another receive buffer than the path of the same number did before, and frames of
different buffers are checked in any order. A chain across the switch could therefore name a
predecessor that still waits in another buffer, and the receiver would NAK that predecessor as
lost. The first packet on each path and VC of every connection granted after the switch goes out
with ``chain_valid`` clear, and the packets behind it chain to it as usual. For example, if
connection 5 sent PSN 40 on path 1 before a change from width 1 to width 2, its next packet on
path 1 (now links 2 and 3) carries no chain, and the one after that names it. The receiver covers
a switch of its own grouping (see Chains across a change).

The change holds the grants for as long as the longest frame in progress takes to leave, plus
a few cycles for the markers. A frame is padded for the width of the grouping its first flit
leaves in, which is the grouping of its grant unless an init comes in between (see below). The
grouping a frame arrives in need not be the one it was padded for.
A switch groups each of its ports after the markers of the block on that port, so while the two
ends of a connection change at different times, a frame padded for two links can reach a
receiver whose links are still single.

A switch keeps link numbers. A frame that left on a path whose first link is link ``l`` arrives
on link ``l`` of the receiver, or on the first link of the receiver's path that contains link
``l``. A frame padded for ``W`` links therefore always starts in the buffer of a link whose number
is a multiple of ``W``, and the receiver accepts the padding of ``W`` links only in such a buffer
(see Receive checks). Frames sent across a change are neither dropped nor resent, while a frame
with surplus flits on another link is a framing drop even when its CRC is good. For example, a
32-byte write is 5 flits. The receiver takes it as 5, 6 or 8 flits in the buffer of link 0, as 5
or 6 flits in the buffer of link 2, and only as 5 flits in the buffers of links 1 and 3.

An init received on any link sends both directions back to four one-link paths at once. The
frames in progress on a path of several links are swallowed, and the configured width is reached
again through markers. The flits of those frames that arrived on the link that carried the init
are dropped, and its receive count restarts. Those that arrived on the other links are dropped
and given back at once with the charge of their place, because the peer's counts on those links
go on. Markers that arrived before the init are dropped. A
frame that was granted on a path of several links but had not sent its first flit when the init
arrived is not swallowed. It leaves on the one-link path of the same number, padded for one
link. For example, a 32-byte write granted on path 1 of a two-link grouping would leave on links
2 and 3 as 6 flits. If an init arrives before its first flit, it leaves on link 1 as 5 flits,
which a receiver takes in any grouping. Padded for two links it would be a framing drop in the
buffer of link 1.

Chains across a change
^^^^^^^^^^^^^^^^^^^^^^

A chain check is sound only when both packets of the chain went through one receive buffer,
because frames of one buffer are checked in arrival order and frames of different buffers in any
order. The buffer a frame lands in depends on two groupings. The sender's grouping decides the
link it leaves on, and the receiver's grouping when it arrives decides which buffer of the
receiver's path takes it. The sender's new path chains cover a switch of the first. The receiver
covers a switch of the second with a chain hold.

At every switch of its receive grouping, the receiver notes the frames queued in each of its
eight receive buffers at that moment. Until every one of those frames has left its buffer, the
chain check is held. A packet checked meanwhile is taken as if ``chain_valid`` were clear, so it
is marked and placed as usual but NAKs no predecessor. A switch of the receive grouping is the
drop of four markers whose width differs from the one in use, or an init while the receive
grouping is wider than one link. A switch during a hold notes the queued frames again, and these
include every frame still left from the earlier switch.

The two orders of switching come out the same at the receiver. For example, node A switches first
from one path of four links to two paths of two and sends PSN 40 and 41 of connection 5 on path
1 (link 2), with 41 chained to 40, while node B still has one path of four links. PSN 40 reaches B
before B's own markers and is queued in the buffer of link 0. B then switches, and PSN 41 is queued
in the buffer of link 2 and may be checked first. PSN 40 was queued at the switch, so the hold is
on when 41 is checked, and 40 is not NAKed. Had PSN 40 already left its buffer, it would have been
marked before PSN 41 was checked. If B switches first instead, from four paths of one link to two
of two, a chain that A sends on its path 1 (link 1) puts PSN 40 in the buffer of link 1 before B's
markers and PSN 41 in that of link 0 after them, which is the same case. A's own switch comes
later and starts new chains, so no chain spans it. An init starts new chains at the sender and is
a switch of the receive grouping when that was wider than one link, and the frames left whole in
the buffers are noted like those of any switch.

The hold costs recovery time only. A packet lost just before a switch, whose chained successor is
checked during the hold, is not NAKed, and the packet chained to that successor names the
successor. The lost packet stays unacknowledged and is resent by the retry timer after
``RETRY_TIMEOUT``. A hold lasts as long as the buffers take to pass on the frames queued at the
switch, at most 16 a buffer, and chain checks resume as before once it ends.

Transmit order
~~~~~~~~~~~~~~

Acknowledgments go out ahead of every other frame. Data packets are ready once their payload has
been read, and ready packets leave oldest first. A packet whose payload translation or read
fails is not sent, and neither is any later packet of its message.

Reliability
-----------

Every packet except an acknowledgment takes a PSN from its sender's 24-bit space for the
connection. PSNs compare modulo 2^24. A receiver keeps a window of 256 PSNs from its cumulative
point ``epsn``. A packet whose PSN is below ``epsn``, or already received, is a duplicate: it is
dropped and the connection is acknowledged again. A packet at or beyond ``epsn + 256`` is dropped
without reply. A packet in the window is marked received, placed, and the cumulative point advances
over every placed PSN.

Placement never waits on transmit. A connection simply keeps a flag that an acknowledgment is
due, and the acknowledgment reports the cumulative point, the congestion marks and the waiting NAK
as they stand when it is built. An acknowledgment of a connection is due when one of these
happens:

* the cumulative point has passed ``ACK_COUNT`` PSNs since the one the last acknowledgment
  reported,
* ``ACK_TIMER`` cycles have passed since the oldest advance or congestion mark not yet reported
  (for one that arrived while an acknowledgment was on its way, counted from when that
  acknowledgment was taken by the transmitter),
* a duplicate arrived (a re-acknowledgment, sent even when nothing else changed),
* a NAK was raised for the connection (see Loss recovery).

The timer is checked by a scan that visits every cache entry once in 256 cycles, so a timed
acknowledgment starts between ``ACK_TIMER`` and ``ACK_TIMER + 256`` cycles after its oldest
event. The scan compares with ``ACK_TIMER`` as it stands, and a new value also applies to
timers already running. Reasons that come together before the acknowledgment is built share it.
Anything that arrives after it was built goes in the next one, and a congestion mark with no
later progress still goes out on the timer. An acknowledgment built before its context was
replaced reports the connection that left and is still sent, while one that was due but not yet
built is not sent at all. For example, with ``ACK_COUNT`` 4, an acknowledgment that reported
PSN 20 while the cumulative point had already reached 23 is followed by the next one as soon as
the point reaches 24.

The sender keeps ``una``, the oldest unacknowledged PSN. A packet is admitted for sending only
while ``psn - una < window``, where window is ``WINDOW``, or ``cwnd`` when that is not zero and
smaller. An admitted packet may leave even if the window shrinks later. A connection holds at
most 8 messages between their first packet and their completion, and requests may take only 6 of
them. An acknowledgment moves ``una`` to its cumulative PSN when that is after ``una`` and not
after ``next_psn``. Any other cumulative PSN is ignored.

The send scheduler stops taking new work from a connection while any of these holds, and the
connection leaves its list until the last of them ends:

* it has 4 or more messages in its table
* it is not in error and its reserved PSNs fill the window (``next_psn - una >= window``)
* it is paced (see Congestion window and pacing)
* it is pinned, not in error, and its path is down or not enabled (see Paths)

Work items already handed to the transmitter are not recalled, and their packets still wait for
admission. The exception is a pinned connection whose path is down, which gives back the work
items it has not started there as well as the WQEs read but not yet handed on (see Paths).

Loss recovery
~~~~~~~~~~~~~

Each data packet carries its chain field: the signed distance to the previous packet of the same
connection sent on the same path and VC, or none. Paths keep order, so when a packet arrives whose
chained predecessor is neither received nor below ``epsn``, the predecessor is lost and the
receiver NAKs it at once with reason "lost". A hole below the highest PSN received is no evidence
of loss on a multipath connection, and nothing else triggers a NAK. The sender resends a NAKed
packet once per NAK, rebuilt from the WQE in host memory, with ``retrans`` set. A retransmission is
chained like a new packet, which is why the distance is signed.

In detail, the receiver looks at the predecessor of a write that its sequence check finds new (in
the window and not received) and that has ``chain_valid`` set. The predecessor is
``p = psn - chain`` modulo 2^24, with ``chain`` taken as a signed 9-bit number. It is lost when
``p`` differs from ``psn``, is not below ``epsn``, and is either at or beyond ``epsn + 256`` or
neither marked received nor refused by this receiver (see below). The packet itself is marked and
placed as usual. Duplicates, packets out of
the window, refused packets, packets without ``chain_valid`` and packets checked during a chain
hold (see Chains across a change) never NAK a predecessor. With
``epsn`` 100 and PSN 101 received, for example, PSN 103 with chain 1 NAKs 102, PSN 102 with chain 1
NAKs nothing, and a resend of 100 with chain -5 NAKs 105 unless 105 has arrived.

A receiver refuses a write or send with retry later in three cases. Its context lookup may
answer busy (receive check 6), the packet may need a parked completion record (the last packet of
a write with notification, or a send) while the record pool is nearly full, or a send may find no
slot in its ring (receive check 12). The pool holds 64 records and counts the
records parked plus the record packets found new and not yet placed or dropped. A record packet
at ``epsn`` is refused when that count is 64, and any other record packet when it is 63 or more,
so the last record is always left for the packet that moves the cumulative point. A packet refused
for a busy lookup or for the pool is dropped before it is marked and counts DROP_BUSY. A send
refused by its ring has been marked, so its mark is cleared again, and it counts RING_FULL. Each
NAK names the refused packet's own PSN.

Every refusal gives the sender exactly one resend, from its NAK, and never a second one from a
lost NAK of its chained successor. A PSN refused for the pool, for its ring or for an access
fault keeps a refused mark in the window (placed set, received clear) until a copy of it is taken,
and a chain check treats a refused predecessor as present. The cumulative point never passes a
refused mark. A PSN refused for a busy lookup has no window to mark, so ``qh_reseq`` keeps it with
its connection in an 8-entry table until a copy is taken or for 12,288 to 16,384 cycles, and the
chain check looks there too. A busy NAK is sent only while that table has two free places, and a
busy refusal without a NAK is left to the lost NAK of its successor or to the timer. For example,
with PSN 102 refused for the pool and PSN 103 arriving with chain 1, nothing is NAKed, and the
retry-later resend of 102 is taken as new.

A busy lookup leaves no context, so that NAK is built from the packet header alone. It goes from
``dst_conn`` to ``src_node`` and ``src_conn`` on the packet's path, and its cumulative PSN is
``nak_psn + 2^23`` (modulo 2^24). That value lies after the sender's ``next_psn``, so the sender
ignores it. Busy NAKs wait in a 4-entry queue, and one that would leave fewer than two places
free is not sent, which leaves its packet to the timer.

Every NAK a receiver raises is sent unless the set below is full, and placement never waits for
it. An acknowledgment carries one NAK, so a connection keeps the NAKs it owes as a set of up to
six places, each holding a PSN of either window and the NAK's reason (lost, retry later or
access). The acknowledgment built next names the lowest owed PSN of the first reason that has
one, in the order lost, retry later, access, and within a reason the request sequence before the
response sequence. Once the transmitter has taken that acknowledgment, its PSN is no longer owed,
and if another NAK is owed a new acknowledgment is due at once.

A NAK that needs a new place while all six are taken is not kept and counts NAK_OVERFLOW. Its
packet is left to the sender's retransmission timer, which covers a NAK lost in the fabric in the
same way. Only a connection with six NAKs outstanding at once can lose one like this.

A retry-later NAK of the request sequence waits while a lower PSN of the window keeps a refused
mark whose NAK has already gone, because the sender keeps one refused PSN per connection and
would ignore a second. It becomes due once a copy of that lower PSN has been taken. NAKs of the
other reasons do not wait for it. With PSNs 101 and 102 both refused for the pool, for example,
the NAK for 101 goes at once and the NAK for 102 when the resend of 101 has been taken.

A lost predecessor at or beyond the window takes none of the six places. A connection keeps one
such PSN per sequence, the lowest, because a sender that keeps to its window never sends a packet that
far ahead, so a NAK for it names no open packet. That PSN keeps its place until its NAK is sent
or a copy of it arrives, also once the window has moved up to it, and it ranks after the lost
PSNs inside the window.

The set changes as follows:

* A NAK for a PSN adds that PSN with the NAK's reason. A refusal replaces any NAK still owed for
  the same PSN, and a lost NAK for a PSN already owed adds nothing. A NAK equal to one that an
  acknowledgment already carries, and that the transmitter has not yet taken, adds nothing
  either. A refusal that replaces a lost NAK already carried by such an acknowledgment is no
  longer owed once that acknowledgment has been taken, because the resend that the lost NAK asks
  for answers the refusal too. The sender thus resends that PSN once, not twice.
* A PSN that a check finds new (marked received) is no longer owed, because its copy has arrived.
  An acknowledgment already built keeps its NAK.
* A fill empties the set.

An eviction ends the set, and every NAK in it is sent. The acknowledgment sent at eviction
(below) carries the NAK that would have gone next, and one more acknowledgment follows for each
other NAK owed, in the same order. A retry-later NAK does not wait behind a refused PSN there,
so the sender may ignore it and leave that packet to its timer. A NAK already built into an
acknowledgment is not repeated. Clears, NAKs, re-acknowledgments and marks that ``qh_rx`` raised
before the gather are applied to the connection that raised them before the entry is refilled,
and an acknowledgment they make due by then is sent in the same way at the refill.

For example, with ``epsn`` 100, an access NAK for 104 owed and an acknowledgment naming it in the
transmitter, access faults at 105 and 106 and a chain check that finds 102 lost give three more
NAKs. The next acknowledgments name 102 (lost), then 105 and 106 (access), one each, every one
due as soon as the one before it has been taken. Had a copy of 102 arrived first, only 105 and
106 would follow.

An acknowledgment that is due when the receiver's context is evicted (its flag raised or its
timer running) is sent before the entry is refilled, built from the state that the gather returned.
It reports that state like any other and needs nothing back from the entry.

A retransmission carries ``retrans`` and is chained like a new packet, which is why the distance
is signed.

A NAK names an open packet when its ``nak_psn`` is at or after ``una`` (as moved by the same
acknowledgment's cumulative PSN) and before the first PSN not yet sent, and the connection is not
in error. A lost NAK for an open packet makes the sender resend exactly that packet once, rebuilt
from its WQE in host memory. Two NAKs for one PSN give two resends. A lost NAK for any other PSN
is ignored. A resend still waiting to be built is dropped if its PSN has been acknowledged
meanwhile, or if the connection has moved to error at or before that PSN.

A retry-later NAK for an open packet makes the sender resend that PSN ``BACKOFF`` cycles later,
provided it is still open then. One refused PSN per connection waits at a time, and a retry-later
NAK that arrives while one waits is ignored, leaving that packet to a later NAK or the timer.

The retransmission timer covers tail loss, two losses in a row on one path, a lost NAK and a lost
acknowledgment. A connection with sent, unacknowledged packets has one deadline, ``RETRY_TIMEOUT``
cycles after its timer start. The timer starts when a packet is sent while no sent packet is
unacknowledged, and starts again on every acknowledgment that moves ``una`` and after every timer
resend. NAKs do not touch it, so a peer that refuses for ever still runs into the retry limit. At
the deadline the sender resends ``una`` alone and counts a retry, and cumulative progress clears
the count. At the first deadline after ``RETRY_LIMIT`` timer resends, the message holding ``una``
completes with status 2 and the connection moves to error. With the reset values (4,096 and 7), a
connection that hears nothing resends ``una`` about 4,096, 8,192 and up to 28,672 cycles after its
first packet and fails about 32,768 cycles after it.

The timer also runs in error while a packet before the failed one is unacknowledged, because the
messages before the failure still need their acknowledgments to complete. Its deadline resends
``una`` as above. At the retry limit the message holding ``una`` completes with status 2, and
every later one, the failed one included, with status 3.

Deadlines are kept on a wheel of 32 slots, one visited every 64 cycles. At the ports a timer
resend first shows as the read of its WQE on the master. When a packet that was sent while
nothing else of its connection was unacknowledged is lost, that read is presented between
``RETRY_TIMEOUT`` and ``RETRY_TIMEOUT + 192`` cycles after the packet's first flit was presented
on a link, with host memory otherwise idle. Resends that fall due in one slot read their WQEs one
after another, each at most one host read latency plus 32 cycles after the one before. A
retry-later resend is timed by the same wheel, and with host memory otherwise idle the read of its
WQE is presented between ``BACKOFF`` and ``BACKOFF + 192`` cycles after the last flit of its NAK
was presented on a link.

Congestion window and pacing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``cwnd`` of zero means no congestion window. Marks and growth are ignored while the connection
is in error. An acknowledgment with any mark bit set cuts the window once ``una`` (as moved by it)
has reached the recovery point: ``cwnd`` becomes half the current window, at least 1, and the
recovery point becomes the first PSN not yet sent. The window is therefore cut at most once for
the packets that were in flight at the previous cut. The recovery point starts at ``next_psn``
when the record is read, so the first mark always cuts.

An acknowledgment that moves ``una`` without cutting adds the number of PSNs it acknowledges (at
most 511) to a count, while ``cwnd`` is not zero and below ``WINDOW``. When the count reaches
``cwnd``, ``cwnd`` grows by one and the count restarts at zero. The count and the recovery point
are not in the context record and start afresh when the record is read.

For example, with ``WINDOW`` 16, ``cwnd`` 0 and PSNs 0 to 11 sent, a marked acknowledgment of 1
gives ``cwnd`` 8 and recovery point 12. A marked acknowledgment of 2 is below the recovery point
and only counts 1. An acknowledgment of 12 counts 10 more, so ``cwnd`` becomes 9. After PSNs 12 to
17 are sent, a marked acknowledgment of 12 gives ``cwnd`` 4 and recovery point 18, and an
acknowledgment of 18 then gives 5.

A connection whose ``pace_gap`` is not zero is paced. Each of its packets on VC 0, resends
included, holds it from the packet's path grant until ``pace_gap`` cycles later, both at the send
scheduler and in the transmitter, so no two of its packets are granted a path less than
``pace_gap`` cycles apart, whether they belong to one message or to two. A granted packet may
still wait on its link behind one frame, so while the links have credit the first flits of two
successive packets of a paced connection are presented at least ``pace_gap - 16`` cycles apart,
less the flits of one frame of ``MAX_PAYLOAD`` bytes (``3 + 2^MAX_PAYLOAD / 16``, so
``pace_gap - 83`` at a ``MAX_PAYLOAD`` of 10). While a paced connection has work, window and
credit, fewer than four of its messages wait for acknowledgment and its links carry nothing else,
the first flit of its next packet is presented at most ``pace_gap + 2300 + 2^MAX_PAYLOAD / 64``
cycles after the first flit of the one before, with host reads answered within 400 cycles. When
the WQE of that packet has already been read, its region and pages hit the region cache and the
TLB and ``pace_gap`` is at least 600 cycles, the bound is ``pace_gap + 192`` cycles. The
transmitter keeps at most one packet of a paced connection between admission and launch, so that
packets waiting out their gap leave the slot table to the other connections. It tracks 8 paced
connections at once, and a ninth waits until one of them has been idle for its gap.

Protocol models
~~~~~~~~~~~~~~~

The reliability protocol is model-checked with rumur (``make model``). The message model has two
nodes joined by two lossy paths that reorder, a 5-bit PSN, a request window of 4 and a response
window of 2. It checks that every packet is placed exactly once, that completions and parked
records leave in order and only after their data, that every work request completes or fails, and
that nothing deadlocks. Its receiver follows "Loss recovery" and "Response sequence":

* A new packet NAKs a chained predecessor that is neither received, refused nor below ``epsn``.
  Duplicates and refused packets NAK nothing.
* A record packet is refused while the record pool is nearly full, and a request while the
  responder is full. Either keeps a refused mark that the cumulative point does not pass and that
  a copy clears.
* The NAKs owed are kept per PSN and sent lost first, then retry later, the request sequence
  before the response sequence and the lowest PSN first. A retry-later NAK of the request sequence
  waits behind a lower refused mark whose NAK has gone.
* A response PSN at or beyond ``resp_epsn`` plus the window is dropped without reply, and every
  response is dropped while the requester's connection is in error. Every acknowledgment built
  from a context carries both cumulative points.
* A lookup may answer busy. Its NAK is built from the header with ``rack`` clear and the request
  field set to ``nak_psn`` plus half the PSN space, and the PSN is kept for the chain check until a
  copy is taken or the record expires.

Its sender resends a NAKed packet once per NAK unless a retry-later resend of that PSN waits,
resends ``una`` on a timer expiry and counts the retry, and resends a refused PSN after the
backoff, with one refused PSN waiting per sequence as in qh_rel. Once per run,
after an error and once every work request and response has completed or failed (so that
``CTX_CMD`` succeeds on both ends), software may rebuild the pair while copies of the old pair are
still in flight. Every sequence then restarts at ``E`` or at ``E + 3``, the two ends of the range
that "Rebuilding a connection" allows, scaled as below. The model checks that no packet of the old
pair is taken as new, and that no acknowledgment or NAK of the old pair moves ``una`` or starts a
resend.

The pipeline model follows the window update of qh_reseq and the sender update of qh_rel cycle by
cycle.

=============== ======================================================== ========= ====== ======
Model           Scope                                                    States    Time   Result
=============== ======================================================== ========= ====== ======
qh_rel_msg      one connection per node pair, a write of two packets,    270,325   79 s   pass
                a read with a two-packet response, one responder entry
qh_rel_pipe     three-stage window update and sender update, one entry,  155,965   2 s    pass
                four checks, 4-bit PSN
=============== ======================================================== ========= ====== ======

The times are from ``make model`` on eight threads of a loaded machine. No counterexample was
found with the rules as built.

The constants are reduced to keep the run under 300 s, and each covers a rule of the chip as
follows. The two paths are symmetric in the model, so rumur explores one of each pair of states
that only swap them. Two faults per run (lost packets, NAKs or acknowledgments, or a busy refusal)
give a loss together with the loss of its NAK, its resend or the acknowledgment. The timer expires
at any quiet point, and once per run while traffic still moves when that expiry reaches the retry
limit, so a sequence can fail with copies in flight. A record pool of two with the other
connections holding one record gives the case where only the packet at the cumulative point may
take the last record. A PSN space of 32 with windows of 4 and 2 keeps the same order of sizes as
the chip, where a window is far below a quarter of the space.

The rebuilt pair posts its write only, which keeps request PSNs open for an old NAK to hit. Old
copies lie at most 5 PSNs before ``E``, and the rebuilt pair moves ``una`` at most 2 past ``X``.
A bound of 4 of 32 on ``X - E`` therefore leaves an old busy NAK's request field at least 6 after
the new ``una``, past the window, as ``2^22`` of ``2^24`` does in the chip, and every old response
below ``resp_epsn``. With the bound raised to 12 an old busy NAK moves the new ``una``, and with
28 an old packet is taken as new.

Two other configurations ran without a counterexample. With one fault per run, the early timer
expiry at any point and the whole workload after a rebuild, the model took 967,167 states. With
paths of one packet and no early expiry it took 136,749 states, but then no sequence fails with
copies in flight and no rebuild is reached. Runs with two faults, the early expiry at any point
and the whole workload after a rebuild were stopped past 1.6 million states without an error.

The models settled these rules:

* Read and atomic responses take their own PSN sequence with its own window and cumulative
  acknowledgment. With one shared sequence, reads in both directions stall with no packet lost.
* A read or atomic runs only when the cumulative point has passed it, and the last free responder
  entry is kept for a request at the cumulative point. A write that follows a read on the same
  connection may be placed before the read runs, so the read may return the newer data.
* The retry timer keeps running through retry-later refusals and counts from the last cumulative
  progress.
* A check must never use a window row whose cumulative advance is still in flight. qh_reseq holds
  an operation for one cycle when its entry is in the apply stage.
* A gathered window may hold placed bits at and above its cumulative point. They are passed on the
  first update after the refill.

The models leave out congestion window changes, pacing, protection faults and access NAKs,
message-table limits, receive rings, eviction and the NAKs sent at eviction, and more than two
faults in a run. The message model never owes more than six NAKs, so the six-place limit and
NAK_OVERFLOW are not reached, and it has no lost predecessor beyond the window. Its
acknowledgments leave as they are built, so the rules for a NAK already built into an
acknowledgment that the transmitter has not taken are not modelled. The responder has one entry
and no waiter queue. A rebuild happens only after the old pair has resolved, and the two sequences
start one PSN apart, so a busy NAK for a response never falls among the open request PSNs. The
model keeps one pending resend per PSN, so two NAKs for one PSN before its resend give one resend
there, and its timer expires at any quiet point (or once at the retry limit while traffic moves)
rather than after a count of cycles.

Completions
-----------

A WQE completes in send-queue order, on the connection's ``scq``. A write completes with status 0
when its last PSN has been acknowledged and every earlier WQE of the connection has completed.
Completions of one connection therefore appear in WQE order, while completions of different
connections sharing a CQ may interleave in any order.

A connection moves to error when one of its messages fails. That message completes with its
status, every earlier message completes normally once acknowledged, and every later WQE completes
with status 3 without being sent, including WQEs posted later. A fault that the requester finds
itself (status 4, 5 or 6) takes effect before the next WQE of the connection is started, even
when that WQE was fetched and waiting to start in the cycle the fault was found. The packets of the failed message
and of messages already started before the failure may still be sent, because a connection in
error admits every packet of a started message. The receiver places or refuses them by its own
checks, and the sender takes no notice of their acknowledgments.

====================================================== ====== ===============================
Failure                                                Status Where seen
====================================================== ====== ===============================
access NAK for a PSN of the message                    1      requester
retry limit                                            2      requester
payload translation fault (key, domain, right,         4      requester
bounds)
AXI error on a descriptor, payload, region entry or    5      requester
page-list read
invalid WQE                                            6      requester
====================================================== ====== ===============================

An access NAK whose ``nak_psn`` is before ``una`` or not before ``next_psn`` names no packet of
an open message and is ignored.

A received write with notification is reported on the receiving connection's ``rcq`` when the
cumulative point passes its last packet. The entry is therefore written only after every byte of
that message and of every earlier message on the connection has been placed, and after the B
responses of those writes. A received send is reported in the same way when the cumulative point
passes it, on the CQ of its ring rather than on ``rcq``, so the receive completions of one
connection are in PSN order on each CQ.

A send completes at its sender like a write, with opcode 3, once its PSN is acknowledged. An
access NAK from the receiving ring completes it with status 1 and moves the connection to error.

Receive checks
--------------

Each link has 4 packet slots for its two buffers, and a VC may take the last free slot only
while the other VC holds one, so neither VC ever waits for the other's frames. A frame takes a
slot at its start of frame when one is free and no older frame of its buffer is waiting. Its
context lookup and (for writes) its translation start as soon as the header is in, but nothing
acts on the frame before its CRC has passed.

A frame that finds no slot stays in its buffer, and its credit is held. Once it has ended and a
slot of its VC is free, its header is read back from the buffer and it is checked like any other
frame. Each buffer keeps the order of 16 frames. A frame sent with credit is never dropped for
want of receive state, because the 35-credit floor (see Credits) leaves at most 14 frames in a
buffer. Only a peer that breaks the credit rule can bring a frame that finds 15 already queued.
Such a frame is freed without any check and counts DROP_BUSY, and so is every further frame that
arrives while the queue is full.

Every other frame is checked in this order, and the first failing check decides the outcome.
Nothing of a dropped or refused packet reaches host memory.

=== ================================================= ===============================================
No. Drop when                                         Outcome
=== ================================================= ===============================================
1   the frame ended by end of frame, was not broken,  drop, DROP_CRC, no reply
    has at least 3 flits and the CRC differs
2   the frame was cut or broken, has fewer than 2     drop, DROP_FRAMING, no reply
    flits, or its length is not the frame length
    for ``len`` on a path of one link, nor on a
    path of ``W`` = 2 or 4 links while the number
    of its buffer's link is a multiple of ``W``
3   the opcode is not write, write with               drop, DROP_FIELD, no reply
    notification or send on VC 0 and not
    acknowledgment on VC 1, an acknowledgment has
    ``len`` not zero, a send lacks ``first`` or
    ``last``, or ``len`` exceeds ``2^MAX_PAYLOAD``.
    Reads and atomics have rules of their own (see
    Reads and atomics).
4   ``dst_node`` differs from NODE_ID                 drop, DROP_NODE, no reply
5   the context record is not valid, or its fetch     drop, DROP_CONN, no reply
    failed, or the packet is a read or atomic
    request or response while ``CTRL.enable`` is
    clear
6   the context set has no room                       drop, DROP_BUSY, NAK retry later (see Loss
                                                      recovery)
7   ``src_node`` or ``src_conn`` differs from the     drop, DROP_SOURCE, no reply
    context's peer
8   (acknowledgment passing 1 to 7)                   handed to the sender, RX_ACK, and RX_NAK if
                                                      ``nak`` is set. Acknowledgments get no
                                                      sequence check.
9   the PSN is a duplicate                            drop, DROP_DUP, acknowledge again
10  the PSN is at or beyond ``epsn + 256``            drop, DROP_WINDOW, no reply
11  translation fails (key, domain, right, bounds,    nothing placed, mark cleared, NAK access
    or a host error on the tables), or a send's ring  error, PROT_FAULT
    has enable clear or a slot size below ``len``
12  a send finds no slot it may take (see Sends and   nothing placed, mark cleared, NAK retry
    receive rings)                                    later, RING_FULL
13  (write or send passing every check)               placed, RX_PKT, and RX_SEND for a send
=== ================================================= ===============================================

A write or send that passes check 10 and needs a parked record is refused with retry later,
without being marked, when the record pool is nearly full (see Loss recovery). It counts
DROP_BUSY. Every send needs a record.

Within one receive buffer, frames are acted on in arrival order. Frames of different buffers
are independent, and the order between them is free.

Translation and protection
--------------------------

Every payload segment is checked against the region named by its key: the remote key and
``roffset`` with remote-write right at the receiver, the local key and ``loffset`` with local-read
right at the sender. The protection domain compared is the connection's ``pd``. The first
failing check decides the status.

===== ================================================================ ==============
Order Condition                                                        Status
===== ================================================================ ==============
1     AXI error on the region-entry read                               host error
2     entry not valid, or ``key_tag`` differs from key bits 31:14      key
3     ``pd`` differs                                                   domain
4     the access right is not set                                      right
5     ``offset + len > length`` (a zero-length access at ``offset``    bounds
      equal to ``length`` passes)
6     AXI error on the page-list read                                  host error
===== ================================================================ ==============

A translation never crosses a 4 KB page of the region's virtual positions, so a payload that
spans pages is checked and translated page by page. The block keeps a 64-entry region cache and
a 256-entry TLB filled from these tables, and reads a page list one 64-byte line of eight pages
at a time.

Software must write ``TPT_FLUSH`` after changing a region entry or a page list that may be
cached. A translation that starts in the cycle after the flush write or later sees only table
contents written before the flush. One that started earlier may see the old or the new contents
of the region entry and of the page-list entry, each independently.

Placement
---------

A received write is placed at the translated addresses in bursts of whole 64-byte beats. A
segment of ``n`` bytes at address ``a`` takes ``ceil(((a mod 64) + n) / 64)`` beats, and its
bursts are cut at 16 beats and at every 4 KB boundary. The strobes cover exactly the bytes of the
segment, so only the first and last beats of a segment may be partial. A zero-length write
writes nothing and is still reported placed.

A packet is reported placed once every B response of its writes is back, even if one of them is
an error response. The error is counted and flagged in ``INT_STATUS`` bit 2, and the packet is
still acknowledged, because withholding it would only stall the connection until its retry limit.

Sends and receive rings
-----------------------

A send lands in a receive ring of the receiver rather than at an address the sender names, so many
senders can enqueue into one ring. The receiver takes the ring from its own context record of the
connection (``rring``). After a send has passed receive checks 1 to 10 and been marked received,
it takes the ring's next free slot: the slot number in free list entry ``CI``, after which ``CI``
advances by one. The payload is placed at the start of the slot as one segment by the rules of
Placement, and the rest of the slot is left as it was. A zero-length send takes a slot and writes
nothing. Once the cumulative point of the connection passes the send, its completion entry
(opcode 0x83) is written to the CQ in the ring's CFG.

With ``free = PI - CI`` (mod 2^16), a send may take a slot when

* the ring's enable is set and ``len`` is at most ``2^SLOT`` (otherwise receive check 11 refuses
  it with an access NAK),
* ``free`` is at least 2, or ``free`` is 1 and the send's PSN equalled ``epsn`` when its sequence
  was checked.

Otherwise it is refused with retry later (receive check 12). The last free slot is kept this way
for the send at a connection's cumulative point, because later sends of that connection that
have taken slots cannot complete before it, and software cannot hand their slots back. For
example, take a ring of 4 free slots and connection 7 at ``epsn`` 10 sending PSNs 10 to 14, of
which 10 is lost. PSNs 11, 12 and 13 take three slots, PSN 14 finds one free slot and is refused,
and the resend of 10 takes the last slot. The cumulative point then passes 10 to 13, their four
entries are written in PSN order, and PSN 14 takes a slot once software hands one back.

A send that may take a slot but whose entry at ``CI`` is still being read waits for it, and the
placement commands behind it wait too.

Sends take slots in the order they reach placement. Sends of one receive buffer reach it in
arrival order, and the order between buffers is free. Because completions follow PSN order per
connection, the slots named by successive entries of a CQ need not ascend.

The block keeps up to 4 entries of each enabled ring read ahead. It scans the rings, one per
cycle, and reads entry ``CI + k`` once ``PI - CI`` exceeds ``k`` and fewer than 4 entries are
held or in flight. With the master idle, the read of an entry is presented on AR within 70
cycles of the PI write or of the slot take that makes room for it. Two rings at a time are also
streamed, each by a stream of its own. A stream reads its ring's entries a 64-byte line at a time,
up to 128 entries past CI and never past PI, with four line reads in flight at most. An idle
stream goes to the ring of the next PI write or slot take. A send that waits for its entry brings
a stream to its ring, an idle one or else the one that served the older slot take, once that
stream's line reads are back. The entries the stream held for its old ring are dropped and read
again later. A streamed ring can take a send every 2 cycles, and one every 4 cycles on average
with host latency of up to 400 cycles, as long as software hands slots back at least 128 entries
ahead of CI. An AXI error on a free list read clears the ring's
enable, and later sends to the ring get access NAKs until software writes CFG again.

A send that took a slot keeps it even if its completion entry is dropped on a full CQ, and software then finds the slot
from CI and its own free list.

Host memory errors
------------------

Every error response on the master is counted in AXI_RD_ERROR (per R beat) or AXI_WR_ERROR (per
B response) and sets ``INT_STATUS`` bit 2. Its outcome depends on what the transaction was for.

=================================== =========================================================
Transaction                         Outcome of an error response
=================================== =========================================================
context record read                 the lookup fails: a received packet is dropped (DROP_CONN)
                                    and a doorbell is tried again 64 cycles later
context record writeback            ignored, the host copy of the record may be stale
descriptor read                     the WQE completes with status 5
WQE read for a completion entry     ``wr_id`` and ``length`` zero, status 0 becomes 5
region entry or page-list read      at the sender the message completes with status 5, at the
                                    receiver the packet is refused with an access NAK
free list read                      the ring's enable is cleared
payload read                        the message completes with status 5
payload write                       see Placement
completion entry write              ``PI`` still moves over the entry
notification entry write            ``PI`` still moves over the entry, and it counts towards
                                    the interrupt
interrupt write                     nothing more
=================================== =========================================================

Collisions
----------

Where requests meet on one address or resource, the outcome is as follows.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - Packets of one connection on several paths
     - placed in arrival order. Each byte is written once, and completion waits for the
       cumulative point, so the order is free.
   * - Two messages writing the same remote bytes
     - the order of the two writes in host memory is free. Software must not rely on it.
   * - Original packet arriving after its resend
     - the later copy is a duplicate: dropped and acknowledged again.
   * - Many connections on one CQ
     - entries are written in the order the CQ takes them, at most one per cycle, round robin
       between send-queue and receive completions. Each connection's entries are in order.
   * - Two doorbells of one connection close together
     - applied in either order. A producer index behind the one already applied is ignored, so
       the larger one stands.
   * - Doorbell while its context is being evicted
     - the lookup waits for the writeback, fetches the record again and takes the doorbell.
       Nothing is lost.
   * - Lookup of a line being filled
     - joins the fill and is answered with it. A line keeps one waiting place for every port and
       request tag, so every lookup of it joins.
   * - Lookup of a line being written back
     - waits for the write response, then fetches the record again.
   * - Every way of a set pinned, or no miss slot free
     - the lookup answers busy. A received packet is refused with retry later, a doorbell is
       tried again later.
   * - Long pins on three ways of a set
     - a lookup from the send side that would pin a fourth way answers busy. The fourth way is
       left to received packets.
   * - CTX_CMD while a command is busy
     - ignored.
   * - CTX_CMD on a pinned, filling or writing-back line
     - not done, failed set (see Context commands).
   * - TPT_FLUSH while translations are in flight
     - see Translation and protection.
   * - Sends of several connections to one ring
     - slots are taken in the order the sends reach placement, which is arrival order within a
       receive buffer and free between buffers. Each slot goes to exactly one send until
       software hands it back.
   * - Send arriving while software hands a slot back (PI write)
     - a send decided before the write sees the old ``PI`` and may be refused with retry later.
       A send decided after it may take the new slot, and waits until its free list entry has
       been read.
   * - Send whose original arrives after its resend took a slot
     - the later copy is a duplicate and takes no slot.
   * - Send refused by its ring, then resent
     - a new packet again, checked against the ring when it arrives.
   * - Last free slot of a ring wanted by several sends
     - taken by the first send to reach placement whose PSN equalled its connection's ``epsn``
       at its check. Every other send is refused with retry later.
   * - Receive ring CFG write with sends in flight
     - not allowed.
   * - Write to a busy inline window
     - dropped and counted. A doorbell is pushed as a plain doorbell.
   * - AXI4-Lite read and write in the same cycle
     - the order is free.
   * - CQ SIZE write with entries in flight
     - not allowed.
   * - NQ SIZE write with entries in flight
     - not allowed.
   * - NQ re-armed while its last interrupt has not been written yet
     - the waiting interrupt is written, and the NQ can fire again only after that.

Context cache timing
~~~~~~~~~~~~~~~~~~~~

These are the latencies of the context cache as seen at the master port and by the units that
look contexts up. They hold with no back-pressure and count from the cycle of the lookup
handshake.

=========================================== ==================================================
Case                                        Latency
=========================================== ==================================================
hit, or busy answer                         answer 3 cycles later
clean miss                                  AR valid 3 cycles later. The waiters are answered
                                            from 4 cycles after the fill, one per cycle, and
                                            the fill comes 2 cycles after the last R beat.
dirty miss                                  AW valid 7 cycles later, the record fetch one cycle
                                            after that without waiting for the B response. The
                                            two W beats follow the AW handshake on the next
                                            cycles with every strobe set.
=========================================== ==================================================

Each record is read as one 2-beat burst. One writeback is in progress at a time. The victim is
the lowest-numbered invalid way of the set, otherwise the least recently used unpinned way. A
hit or an allocation makes a way the most recent.

Reads and atomics
-----------------

A read or atomic WQE is sent as one request packet with one PSN of the request sequence. The
peer's responder runs it once every earlier PSN of the connection is placed, and sends the result
back as response packets that take PSNs from a second sequence of the connection, the response
sequence, which runs in the other direction. Response packets are placed at the requester like
writes, through the requester's own ``lkey``, which the request carries to the responder and the
responder echoes. The WQE completes, in send-queue order, once its request PSN is acknowledged and
its whole response is placed.

For example, a read of 10,000 bytes with the responder's ``MAX_PAYLOAD`` at 12 is one read request
at PSN 40 and three response packets of 4,096, 4,096 and 1,808 bytes. If the responder's next
response PSN is 7, they take response PSNs 7, 8 and 9, and each carries 40 in ``aux``.

Work requests
~~~~~~~~~~~~~

A read (opcode 2) reads ``length`` bytes at ``rkey`` and ``roffset`` of the peer into ``lkey`` and
``loffset``. A fetch-add (4) adds ``compare_add`` to the 8 bytes at ``rkey`` and ``roffset``, and a
compare-swap (5) writes ``swap`` there if they equal ``compare_add``. Both write the 8 bytes found
there before the operation to ``lkey`` and ``loffset``, and ignore ``length``. WQE bit 9 is
``fence``: the WQE is not started until every earlier read and atomic of its connection has
completed. A read longer than 16,777,215 bytes is invalid (status 6).

Packets
~~~~~~~

Every read or atomic request carries a payload of operands, and a response carries the requester's
sink in the header. Fields not listed keep their meaning from Header.

============ ===== ========= ================ ===================== ============================
Packet       VC    ``len``   ``aux``          ``rkey``, ``roffset`` Payload
============ ===== ========= ================ ===================== ============================
read request 0     16        read length,     source at the         bytes 0 to 3 ``lkey``, 8 to
                             below 2^24       responder             13 ``loffset``, rest zero
fetch-add,   0     32        0                target at the         0 to 7 ``compare_add``, 8 to
compare-swap                                  responder             15 ``swap`` (zero for a
                                                                    fetch-add), 16 to 19
                                                                    ``lkey``, 24 to 29
                                                                    ``loffset``, rest zero
read         1     0 to      bits 23:0        ``lkey`` and          bytes ``k*P`` to
response           4,096     request PSN,     ``loffset + k*P``     ``min(L, (k+1)*P) - 1`` of
                             27:24 status                           the read
atomic       1     8         as above         ``lkey`` and          the 8 bytes found before the
response                                      ``loffset``           operation
============ ===== ========= ================ ===================== ============================

A read request and an atomic request are single packets with ``first`` and ``last`` set. The
response to a read of ``L`` bytes is ``max(1, ceil(L / P))`` packets, where ``P`` is the
responder's maximum payload when the response starts, and packet ``k`` takes response PSN
``first + k``. An atomic response is one packet. The requester accepts response packets of up to
4,096 bytes whatever its own ``MAX_PAYLOAD``.

A response packet with ``nak`` set is an error packet. It has ``len`` zero, places nothing, and
its ``aux`` bits 27:24 hold status 1. The responder sends one when it cannot read the payload of
that packet, or when an atomic's read or write on its own host gets an error response.

When a packet of a response fails, every packet of that response at or after its PSN that has not
left yet becomes an error packet. Once the first error packet of the response has left, every
packet of the response that leaves after it, first copy or resend, is an error packet too. A
packet before the failed one carries its payload until then, so a resend recorded after the
failure never leaves as an error packet ahead of the first one. Packets after the failed one can
have left with their payload before the failure, for example when the failure is in a resend.
A packet leaves when its frame ends on the wire, and packets of one response may go out on
different paths, so an error packet does not start while a packet of its response with payload
that was granted a path before it is still going out. For example, a 0-byte error packet waits
for a 4 KB resend of an earlier packet of its response that started two cycles before it on
another path.

Response sequence
~~~~~~~~~~~~~~~~~

The response sequence of a connection works like the request sequence in "Reliability" and "Loss
recovery", with these differences.

* The responder keeps ``resp_psn``, the next response PSN, in its context record, and the oldest
  unacknowledged response PSN ``resp_una`` on chip. It sends a response packet only while
  ``psn - resp_una`` is below 32, and the congestion window does not apply.
* The requester keeps ``resp_epsn`` and a window of 32 response PSNs. A response PSN below
  ``resp_epsn`` or already received is a duplicate (dropped, acknowledged again), and one at or
  beyond ``resp_epsn + 32`` is dropped without reply. Chain NAKs are raised within the response
  window exactly as for requests, and they name a response PSN.
* An acknowledgment carries both cumulative points. Header bit 14 (``rack``) says that header bits
  231:208 hold the sender's ``resp_epsn``, and bit 15 (``nak_rsp``) says that the NAK names a
  response PSN. Every acknowledgment built from a context has ``rack`` set. A busy NAK, built from
  a header alone, has ``rack`` clear, and ``nak_rsp`` set when the refused packet was a response.
  Its cumulative field then holds ``nak_psn + 2^23`` of the response sequence, which means nothing
  to the request sequence, so an acknowledgment with ``rack`` clear and ``nak_rsp`` set never
  moves the request ``una``.
  A response cumulative PSN is used when it is after ``resp_una`` and not after ``resp_psn``.
* For the record pool limit every response packet is a record packet, because one that fails
  the requester's local check after it is marked parks a record of status 4. A response packet at
  ``resp_epsn`` counts as a packet at the cumulative point, and one placed without a record gives
  its count back.
* The count that makes an acknowledgment due is ``min(ACK_COUNT, 16)`` response PSNs, so the
  window never closes waiting for the timer. Besides the reasons in "Reliability", an
  acknowledgment is also due when ``resp_epsn`` passes the last packet of a response, because the
  responder holds an entry until then.
* The responder resends a response packet that is NAKed as lost, once per NAK, and one that is
  NAKed with retry later after ``BACKOFF`` cycles. A lost NAK for a packet whose retry-later resend
  is waiting is ignored. With no response progress for ``RETRY_TIMEOUT`` while response packets are
  unacknowledged, it resends ``resp_una``, and at ``RETRY_LIMIT`` resends it drops every response
  of the connection and counts RETRY_EXCEEDED. An atomic of that connection that has not issued
  its read by then is never run. A resent packet is rebuilt, and a resent read packet reads host
  memory again. The timer counts from the start of the first copy of ``resp_una`` on a path, not
  from the moment the packet is built, and it does not run while that first copy still waits in
  the responder, for example for staging or for a path that is down. A timer resend therefore
  never overtakes the first copy of its packet. A timer resend starts between ``RETRY_TIMEOUT``
  and ``RETRY_TIMEOUT + 288`` cycles after the last response progress or after the first copy of
  ``resp_una`` started on a path, whichever is later, and a retry-later resend between
  ``BACKOFF`` and ``BACKOFF + 32`` cycles after its NAK arrived.
* A requester whose connection is in error drops every response packet of that connection
  (DROP_CONN).

The requester counts a retry-later or lost NAK for a request PSN in the usual way. A lost NAK for
a request PSN whose retry-later resend is waiting is ignored there too.

Responder
~~~~~~~~~

The responder holds 32 entries. A read or atomic request is a record packet for the record pool
limit of "Loss recovery", because its entry parks a start record until it runs. One that passes
every receive check and the limit takes an entry and is marked received. With one entry free,
only a request whose PSN equalled ``epsn`` when it was checked may take it. A request that finds no entry it may take is refused with retry
later: it is counted in DROP_BUSY, its mark is cleared, and its NAK names its own PSN. An entry
lives until the requester has acknowledged the whole response.

A connection whose request at ``epsn`` is refused joins a queue of up to 32 waiting connections,
unless it is queued already, and free entries are kept for the queued connections in the order
they joined. A queued connection's request at ``epsn`` may take an entry while more entries are
free than connections are queued ahead of it, and every other request counts the queued
connections as taken entries. A connection leaves the queue when it takes an entry, or
``4 * BACKOFF`` cycles after its last refusal. A request at ``epsn`` therefore waits at most until
the 32 entries and the connections queued ahead of it have turned over. When every entry holds an
atomic to one line, an entry turns over once per atomic, about two host round trips, so software
that aims many connections at one line must set ``RETRY_TIMEOUT`` times ``RETRY_LIMIT`` above
the time of 64 such atomics.

While ``CTRL.enable`` is clear, a read or atomic request and a read or atomic response are
dropped before their lookup and count DROP_CONN. Enable is clear after ``rst_n``, and software
sets it only once it has rewritten the records of the instance's connections and of its peers'
connections to it. Without this, a request resent by a peer across the reset would meet a record
fetched from host memory with an old ``epsn``, be taken as new and run a second time, and a
response resent by a peer would be placed through an ``lkey`` of a read issued before the reset.
A peer's CTX_CMD for such a connection fails until its own reads, atomics and responses there
have failed at their retry limit, because they keep the context pinned.
Software must not clear enable while reads or atomics are in flight, because their responses
would be dropped until the retry limit.

A responder entry keeps its context cached until its response is acknowledged. In a set whose
other three ways hold long pins, the fourth way then serves one connection at a time, and packets
of the other connections of that set are refused with retry later meanwhile. A sender refused
for longer than ``RETRY_TIMEOUT`` times ``RETRY_LIMIT`` fails at its retry limit, so software that
runs long reads on connections sharing a set (connection numbers equal modulo 64) must set
``RETRY_TIMEOUT`` above the longest read it expects divided by ``RETRY_LIMIT``. For example, a
1 MB read at 190 Gb/s holds the way for about 17,700 cycles.

A read is placed, for the cumulative point, as soon as it takes its entry. It runs once every
earlier PSN of its connection is placed, and its payload is read from host memory when each
packet is built. An atomic runs once every earlier PSN of its connection is placed, and is placed
only once its write to host memory has its response, so a later read or atomic of the connection
sees it. Atomics to one 64-byte line run one at a time, in PSN order within a connection and in the
order they become ready across connections. Atomics to different lines run in parallel.

An atomic is a one-beat read of its line and, unless a compare-swap does not match or the read gets
an error response, a one-beat write with ``wstrb`` on its 8 bytes. It sees every placement write
whose write response came back before its read was issued, which includes every write of an earlier
PSN of its connection. It is not atomic with respect to other masters of the host memory.

Remote checks
~~~~~~~~~~~~~

A read or atomic request that passes receive checks 1 to 10 is checked against the region named
by ``rkey``, in this order, before it is offered to the responder.

===== ================================================================ ===================
Order Condition                                                        Outcome
===== ================================================================ ===================
1     AXI error on the region-entry read                               access NAK
2     entry not valid, or ``key_tag`` differs                          access NAK
3     ``pd`` differs from the connection's                             access NAK
4     remote-read right (read) or remote-atomic right (atomic) not set access NAK
5     ``roffset + length > length`` of the region (8 bytes for an      access NAK
      atomic)
6     an atomic whose position ``fbo + roffset`` is not a multiple     access NAK
      of 8
7     AXI error on the page-list read of an atomic                     access NAK
===== ================================================================ ===================

An access NAK clears the mark and counts PROT_FAULT. The requester completes the WQE with status
1 and moves the connection to error. At the requester every response packet is checked against
``lkey`` (the ``rkey`` field) with the local-write right and the connection's ``pd``. A failure
places nothing of that packet, counts PROT_FAULT, sends no NAK, and completes the WQE with status 4.

Duplicates and retained results
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A duplicate read or atomic request is dropped and acknowledged again, like any duplicate, and is
never run again. Its response is delivered by the response sequence, which resends lost response
packets itself, so a request is resent only when its own acknowledgment was lost or when the
requester's timer expires while it waits for the answer.

The responder keeps an atomic's original value in its entry until the whole response is
acknowledged, and every resend of the atomic response carries that value. A connection therefore
has at most as many results kept as it has live entries, which is at most 6 because a requester
has at most 6 requests open. A duplicate that arrives after its entry was freed finds nothing
kept. It is acknowledged again and not executed, and nothing is lost, because the requester has
already placed the result.

Completions
~~~~~~~~~~~

A read or atomic completes when its request PSN is acknowledged, the response cumulative point has
passed its last response packet, and every earlier WQE has completed. Its answer, the response
cumulative point passing its last packet, also acknowledges its request PSN and every earlier one,
because the responder runs it only after they are placed. An answer whose request PSN names no
open read or atomic acknowledges nothing. Its status is the first that
applies: 1 if its request got an access NAK or any of its response packets was an error packet,
4 if a response packet failed the requester's local check, 2 at the retry limit, otherwise 0.

A read or atomic fails like any other message, and the connection moves to error when its answer
arrives with status 1 or 4, not when the WQE reaches the head of the send queue. From then on the
requester drops the responses of the connection, so an earlier read or atomic that is still
unanswered completes with status 3. For example, with reads at PSNs 10 and 11 both acknowledged
and 10 still waiting for its answer, an answer for 11 that carries an error packet completes 10
with status 3 and 11 with status 1.

The requester's retransmission timer also runs while a read or atomic waits for its response, and
response progress renews it and clears the retry count. When it expires with every request PSN
acknowledged, the oldest unanswered read or atomic request is resent and a retry is counted, and at
``RETRY_LIMIT`` that WQE completes with status 2.

At most 6 of the 8 messages of a connection may be reads and atomics, and a start beyond that is
refused like a start into a full table. A fenced WQE that finds a read or atomic of its connection
not yet completed is not started, and the connection is held at the send scheduler until the last
of them completes.

Collisions of reads and atomics
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - A write, then a read of the same bytes on one connection
     - the read returns the written data.
   * - A read, then a write or atomic to the same bytes on one connection
     - the read may return the old or the new data, byte by byte. Set ``fence`` on the later WQE
       to get the old data.
   * - An atomic, then a write to the same bytes on one connection
     - the order is free, and the write may be overwritten. Set ``fence`` on the write to order
       it.
   * - An atomic, then a read or atomic of the same line on one connection
     - the later request sees the atomic.
   * - Atomics to one line from different connections
     - one at a time, in the order they become ready. Each sees the others that ran before it.
   * - An atomic and a write of another connection to the same bytes
     - the order is free.
   * - A read and a write or atomic of another connection to the same bytes
     - the order is free, and the read may return old or new data, byte by byte.
   * - A read or atomic into local bytes, then a write, send or atomic on one connection whose
       source is those bytes
     - the later WQE may send the old or the new data, byte by byte. Set ``fence`` on it to send
       the data the read placed.
   * - Read or atomic with every responder entry taken
     - refused with retry later, and the last free entry is kept for a request at its
       connection's ``epsn``. Entries freed later are kept for the connections refused at their
       ``epsn``, in the order they were first refused.
   * - Read or atomic whose request is resent after it has run
     - a duplicate, acknowledged again and never run twice.
   * - Response packet resent, or arriving after its resend
     - the later copy is a duplicate at the requester.
   * - Response for a connection in error at the requester
     - dropped, DROP_CONN.
   * - Response whose request PSN names no open read or atomic
     - placed through its ``lkey`` like a write, and its answer is ignored.

Context and host memory
~~~~~~~~~~~~~~~~~~~~~~~

The requester's ``resp_epsn`` is context bits 431:408, owned by ``qh_reseq``. The responder's
``resp_psn`` (bits 471:448) is the next response PSN. Software writes both with the initial
response PSN agreed with the peer, the same value on the two ends, when it creates a connection,
and with a new one when it rebuilds it (see "Rebuilding a connection"). The response bitmaps and ``resp_una`` are
never written to the record, because they are empty whenever the context can be evicted.

The responder's atomics take at most 8 reads and 8 writes on the master. Read response payloads
are payload reads of transmit, and response placements are payload writes of placement, within
their caps.

A request taken by the responder and a response packet placed at the requester count RX_PKT. A
response packet counts TX_PKT when it starts on a path and TX_RETRANS when it is a resend, and a
request refused by a full responder counts DROP_BUSY.

Receive check 3 accepts a read request with ``len`` 16 and a length below 2^24, a fetch-add or
compare-swap with ``len`` 32 on VC 0, and a read or atomic response on VC 1, whose ``len`` is at
most 4,096 and, for an atomic response without ``nak``, exactly 8.

Measured targets
----------------

================================= ============ =============================================
Target                            Required     How it is measured
================================= ============ =============================================
Write payload throughput between  190 Gb/s     ``make test`` (``tx_throughput`` seeds 1 to
two instances                                  6): two instances, 16 connections sprayed
                                               over four paths, 64 KB writes from random
                                               source byte offsets to line-aligned
                                               destinations, six open per connection, cut
                                               into 4,096-byte payloads, 8 MB. The sources
                                               lie in one 2 MB region shared by the 16
                                               connections (seeds 1 to 3,
                                               ``+src_layout=shared``) and in a 1 MB region
                                               of its own per connection (seeds 4 to 6,
                                               ``+src_layout=own``). Host memory answers a
                                               read burst a random 100 to 400 cycles after
                                               its address and a write burst as long after
                                               its last beat, but never ahead of the burst
                                               before it with the same ID. Read bursts that
                                               are due together go out one at a time, whole
                                               and in the order they fell due, and no ready
                                               is held low. The far end is the other
                                               instance with ``ACK_COUNT`` at its reset
                                               value of 8, and the links delay 4, 9, 15 and
                                               22 cycles. Payload bits placed at the
                                               receiver between the first and last
                                               placement, over the elapsed cycles at 2.5 ns,
                                               in every run.
Throughput with loss              150 Gb/s     as above with 1 in 1,000 packets dropped and
                                               1 in 10,000 corrupted, about 124 MB (``make
                                               perf``, test ``loss_perf``). ``make test``
                                               keeps a 1.5 MB run of it (``loss_throughput``).
Resent packets                    at most 2x   packets resent over packets lost, counted by
                                  lost         the fabric, same run
On-chip SRAM                      1.5 Mbit     ``make synth`` memory table
Inline send latency               30 cycles    from the W handshake of the inline doorbell
                                               to the first flit valid on a link, context hit
================================= ============ =============================================
