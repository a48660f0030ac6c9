Qinghai-RNIC interface specification
====================================

Qinghai-RNIC is a multipath RDMA network interface for 65,536 connections. It sits between an
accelerator's AXI interconnect and four 128-bit fabric links. Software posts work requests (WQEs)
in send queues in host memory and rings doorbells over AXI4-Lite. The block reads descriptors and
payload over a 512-bit AXI4 master, cuts each message into packets and sends them over up to four
paths. At the far end every packet is checked and its payload is written straight to host memory
in whatever order it arrives. A message completes in order once all of its bytes are placed. A
lost or corrupted packet is rebuilt from host memory and sent again.

This document says what is seen at the ports, in the registers, in host memory and on the links,
fully enough to verify the block from it. The microarchitecture is in the architecture document.
Features that are specified here but not built in this release are listed in the last section.

All multi-byte fields are little-endian. In every layout table, bit ``i`` of a structure is bit
``i % 8`` of byte ``i / 8``. The layouts are also given as packed structures in ``qh_pkg``
(``rtl/common/qh_pkg.sv``), and ``include/qh_regs.h`` gives the register map to software.

Clocking and reset
------------------

The block has one clock, ``clk``, at 400 MHz. The link-layer blocks outside cross to their
serializer clocks. There are two synchronous active-low resets.

========= ===========================================================================
Reset     Effect
========= ===========================================================================
``rst_n`` Resets every unit. Cached contexts, queued work, link state and counters are
          lost. The AXI master shim in ``qh_host`` is not reset by it.
``por_n`` Power-on reset of the AXI master shim alone. It must be asserted together with
          ``rst_n`` at power-up, and may stay deasserted across later ``rst_n`` pulses.
========= ===========================================================================

While ``rst_n`` is low, and in the cycle in which it rises, ``s_axil_awready``,
``s_axil_wready`` and ``s_axil_arready`` are low, every ``link_tx_valid`` is low and flits on
the receive links are ignored. An AXI4-Lite access presented in the first cycle after that is
accepted normally.

The interconnect is not reset with ``rst_n``. When ``rst_n`` is pulsed alone, the AXI master
shim finishes what it had started so that the interconnect never sees a broken transaction: an
address already presented is kept valid until accepted, a write burst whose address was accepted
is completed with every remaining beat sent with ``wstrb`` zero, and read data and write
responses of transactions issued before the reset are taken and discarded. New requests from the
units are issued only once every ID has drained. Software must treat host memory written by
placements in flight at the reset as undefined.

After ``rst_n`` every link runs the initialisation handshake (see Links) before any data moves.
Contexts cached before the reset are lost without writeback, so software must rewrite the context
records of that instance's connections (and of its peers' connections to it) before new work.

Ports
-----

``qh_rnic`` has flat ports. Widths refer to ``qh_pkg``.

AXI4-Lite slave
~~~~~~~~~~~~~~~

============================== ===== ===== ==================================================
Signal                         Dir   Width Notes
============================== ===== ===== ==================================================
``s_axil_awaddr``              in    16    byte address, 32-bit aligned
``s_axil_awvalid/awready``     in/out
``s_axil_wdata``               in    32
``s_axil_wstrb``               in    4     a write with ``wstrb`` other than 4'hF is ignored
                                           but answered OKAY
``s_axil_wvalid/wready``       in/out
``s_axil_bresp``               out   2     OKAY, or DECERR for an unmapped address
``s_axil_bvalid/bready``       out/in
``s_axil_araddr``              in    16
``s_axil_arvalid/arready``     in/out
``s_axil_rdata``               out   32
``s_axil_rresp``               out   2     OKAY, or DECERR for an unmapped address
``s_axil_rvalid/rready``       out/in
============================== ===== ===== ==================================================

The slave takes one write per cycle. The address and data of a write may arrive in either order
or together. A write to the doorbell register or to an inline doorbell is refused with
``s_axil_awready`` and ``s_axil_wready`` low while the 16-entry doorbell FIFO is full, so no
doorbell is ever lost.

AXI4 master
~~~~~~~~~~~

The master has the usual AXI4 channels with 6-bit IDs, 64-bit addresses and 512-bit data
(``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``, ``m_axi_ar*``, ``m_axi_r*``). Every burst is INCR
with a size of 64 bytes (``axsize`` = 6), at most 16 beats long, and never crosses a 4 KB
boundary. At most 64 reads and 64 writes are outstanding, each on its own ID, so the host may
return responses of different IDs in any order. ``m_axi_rready`` and ``m_axi_bready`` are high
whenever the block is out of reset, because every requester holds room for its data before it
asks. Write data follows the order in which addresses were accepted, and the beats of one burst
are presented back to back unless ``m_axi_wready`` is low. The master may present a write address
before, with or after its first data beat.

Links
~~~~~

=================== ===== ========== =====================================================
Signal              Dir   Width      Notes
=================== ===== ========== =====================================================
``link_tx_valid``   out   4          one bit per link
``link_tx_ready``   in    4          the link layer takes the flit when valid and ready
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

Every register is 32 bits wide. Reserved bits read as zero and are ignored on write. An address
that is not listed answers DECERR. Registers marked RO ignore writes.

========== ================= ====== =========== ==============================================
Offset     Name              Access Reset       Fields
========== ================= ====== =========== ==============================================
0x0000     VERSION           RO     0x51480100  block version
0x0004     CTRL              RW     0           bit 0 enable, bit 1 stat_clear (write 1 clears
                                                every statistics counter, reads 0)
0x0008     NODE_ID           RW     0           bits 11:0 this node's fabric ID
0x000C     LINK_MODE         RW     0xF0        bits 1:0 path width log2 (0: four paths of one
                                                link), bits 7:4 path enables
0x0010     MAX_PAYLOAD       RW     12          log2 of the maximum payload, 8 to 12; other
                                                values are clamped into that range
0x0014     STATUS            RO     0           bits 3:0 link up per link
0x0020     CTX_BASE_LO       RW     0           context table base, bits 31:7 (128-byte aligned)
0x0024     CTX_BASE_HI       RW     0           context table base, bits 63:32
0x0028     RGN_BASE_LO       RW     0           region table base, bits 31:5
0x002C     RGN_BASE_HI       RW     0
0x0030     ACK_COUNT         RW     8           bits 7:0 placed packets per acknowledgment
0x0034     ACK_TIMER         RW     256         bits 15:0 cycles before an acknowledgment is
                                                sent anyway
0x0038     RETRY_TIMEOUT     RW     4096        bits 23:0 cycles without progress before the
                                                oldest packet is resent
0x003C     RETRY_LIMIT       RW     7           bits 3:0 resends of one packet before error
0x0040     WINDOW            RW     256         bits 8:0 largest window in packets, 1 to 256
0x0044     CTX_CMD           WO     -           bit 31 go, bits 15:0 connection to invalidate
0x0048     CTX_CMD_STATUS    RO     0           bit 0 busy, bit 1 last command failed (pinned)
0x004C     BACKOFF           RW     1024        bits 15:0 cycles before a retry-later resend
0x0050     INT_STATUS        W1C    0           error causes, see below
0x0054     INT_ENABLE        RW     0           same bits as INT_STATUS
0x0058     INT_ADDR_LO       RW     0           error interrupt write address
0x005C     INT_ADDR_HI       RW     0
0x0060     INT_DATA          RW     0           value written on an error interrupt
0x0064     TPT_FLUSH         WO     -           any write drops the region cache and the TLB
0x0080     DOORBELL          WO     -           bits 31:16 connection, bits 15:0 producer index
0x0084     DB_STATUS         RO     0           bits 4:0 doorbell FIFO level
0x0400+4e  STAT[e]           RO     0           event counter e, 32-bit wrapping
0x1000+w*0x80 INLINE[w]      RW     -           window w of 8, words 0x00 to 0x3C are the
                                                64 data bytes
+0x40      INLINE_LEN[w]     RW     0           bits 6:0 inline length, 0 to 64
+0x44      INLINE_DB[w]      WO     -           bits 31:16 connection, bits 15:0 producer index
0x2000+q*0x20 CQ[q]          RW     0           64 completion queues, see below
0x3000+n*0x40 NQ[n]          RW     0           32 notification queues (later work)
0x4000+r*0x20 RRING[r]       RW     0           64 receive rings (later work)
========== ================= ====== =========== ==============================================

Interrupt status bits are: 0 CQ overflow, 1 NQ overflow, 2 AXI error response, 3 connection
moved to error, 4 write to a busy inline window. When a bit of ``INT_STATUS & INT_ENABLE`` becomes
set, one write of ``INT_DATA`` to ``INT_ADDR`` is issued on the AXI master. It is issued again only
after software has cleared every enabled bit.

Completion queue registers, at ``0x2000 + q*0x20``:

====== ======== ====== ================================================================
Offset Name     Access Fields
====== ======== ====== ================================================================
0x00   BASE_LO  RW     ring base bits 31:5 (32-byte aligned)
0x04   BASE_HI  RW     ring base bits 63:32
0x08   SIZE     RW     bits 4:0 log2 of the number of entries (0 disables the queue)
0x0C   PI       RO     producer index, entries written so far, mod 2^16
0x10   CI       RW     consumer index written by software, mod 2^16
0x14   CTRL     RW     bit 0 arm, bits 12:8 notification queue
0x18   OVF      RO     entries dropped because the queue was full
====== ======== ====== ================================================================

Statistics events (index ``e`` of ``STAT[e]``), each counted once per occurrence:

=== ===================== ===========================================================
e   Name                  Counted when
=== ===================== ===========================================================
0   DOORBELL              a doorbell or inline doorbell is taken from the FIFO
1   DB_OVERFLOW           a write to a busy inline window is dropped
2   TX_PKT                a data packet leaves on a link
3   TX_ACK                an acknowledgment leaves on a link
4   TX_RETRANS            a retransmitted packet leaves
5   RX_PKT                a data packet passes every check
6   RX_ACK                an acknowledgment is taken
7   RX_NAK                an acknowledgment carrying a NAK is taken
8   DROP_CRC              a frame fails its CRC
9   DROP_FRAMING          a frame has a bad length or sop/eop order
10  DROP_FIELD            a header field is not allowed
11  DROP_NODE             destination node is not NODE_ID
12  DROP_CONN             the connection is unknown or invalid
13  DROP_SOURCE           source node or connection differs from the context
14  DROP_WINDOW           PSN at or beyond the cumulative point plus 256
15  DROP_DUP              duplicate PSN
16  DROP_BUSY             the context set had no room for the packet
17  PROT_FAULT            a protection check refused a packet
18  TIMEOUT               the retransmission timer fired
19  RETRY_EXCEEDED        a connection reached its retry limit
20  CQ_OVERFLOW           a completion was dropped on a full CQ
21  NQ_OVERFLOW           a notification was dropped on a full NQ
22  AXI_RD_ERROR          a read response was SLVERR or DECERR
23  AXI_WR_ERROR          a write response was SLVERR or DECERR
24  CTX_HIT               a context lookup hit
25  CTX_MISS              a context lookup missed
26  CTX_WRITEBACK         a dirty context was written back
27  TLB_MISS              a translation needed a page-list walk
=== ===================== ===========================================================

Doorbells
~~~~~~~~~

A doorbell write carries a connection number and the new producer index of its send queue. The
producer index counts 64-byte WQE slots mod 2^16 and replaces the previous value. A producer index
that moves backwards, or more than the ring size ahead of the consumer, is a software error with
undefined effect on that connection only.

An inline send writes up to 64 data bytes into one of the 8 inline windows, its length into
``INLINE_LEN``, and then its doorbell into ``INLINE_DB``. The doorbell write completes the
sequence, and inline latency is counted from its W handshake. The same WQE and its data are also
in the send queue in host memory, because a retransmission is rebuilt from there. A window is busy
from its doorbell until the block has copied it. A data write into a busy window is dropped,
counted in ``DB_OVERFLOW`` and flagged in ``INT_STATUS``.

Host-memory structures
----------------------

Context record
~~~~~~~~~~~~~~

Each connection has a 128-byte record at ``CTX_BASE + conn * 128``. Software writes the whole
record to create a connection, with the bitmaps zero and the sequence fields set to the initial
PSNs agreed with the peer, and then writes ``CTX_CMD`` for that connection. The block caches up to
256 records and writes a record back when it evicts it. Each group of fields has one owner
inside the block.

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
132:128   sq_log2          software   send queue size, 2^sq_log2 slots
141:136   scq              software   CQ for send-queue completions
149:144   rcq              software   CQ for receive notifications
159:152   quantum          software   scheduling quantum in 64-byte units, 0 means 4096
175:160   pace_gap         software   cycles between packets, 0 for none
181:176   rring            software   receive ring for sends
207:192   sq_pi            qh_sq      producer index
223:208   sq_fetch         qh_sq      next WQE to schedule
279:256   next_psn         qh_rel     next PSN to reserve
303:280   una              qh_rel     oldest unacknowledged PSN
312:304   cwnd             qh_rel     window in packets (0 means the WINDOW register)
316:313   retries          qh_rel     resends of the oldest packet
317       error            qh_rel     the connection is in error
335:320   sq_comp          qh_rel     next WQE to complete
407:384   epsn             qh_reseq   cumulative point, first PSN not yet placed
471:448   resp_psn         qh_resp    next response PSN (later work)
767:512   received         qh_reseq   bit i: the PSN in window with low 8 bits i arrived
1023:768  placed           qh_reseq   bit i: that PSN is placed
========= ================ ========== ================================================

Software initialises ``next_psn`` and ``una`` to the same initial PSN and the peer's ``epsn`` to
that PSN. Other bits are reserved and must be zero.

Region table and page lists
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A key is 32 bits: bits 13:0 index one of 16,384 region entries, bits 31:14 are a tag that must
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
255:192   page_list    address of the page list, 8-byte aligned
========= ============ ===================================================================

The page list holds one 8-byte physical address per 4 KB page, and the low 12 bits are ignored.
A byte at offset ``o`` in a region is at virtual position ``v = fbo + o``, in page ``v >> 12``,
at physical address ``page_list[v >> 12] + (v & 0xFFF)``. An access of ``n`` bytes at offset ``o``
is within bounds when ``o + n <= length``. Software must write ``TPT_FLUSH`` after changing an
entry or a page list that may be cached.

Work requests
~~~~~~~~~~~~~

A send queue is a ring of ``2^sq_log2`` slots of 64 bytes. WQE index ``i`` (mod 2^16) is at
``sq_base + (i mod 2^sq_log2) * 64``.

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
191:128   loffset      offset in the local region
255:192   roffset      offset in the remote region (bits 47:0 are used)
287:256   imm          notification value for a write with notification
383:320   compare_add  compare value, or the addend of a fetch-add
447:384   swap         swap value of a compare-swap
511:448   wr_id        software tag returned in the completion
========= ============ ===================================================================

Completion entries
~~~~~~~~~~~~~~~~~~

A completion queue is a ring of 32-byte entries at ``BASE + (PI mod size) * 32``. The phase bit
is 1 on the first pass through the ring and toggles on every wrap, so software can see new entries
without reading ``PI``.

========= ============ ===================================================================
Bits      Field        Meaning
========= ============ ===================================================================
63:0      wr_id        the WQE's wr_id (zero for receive notifications)
79:64     conn         connection number
87:80     opcode       WQE opcode, or 0x81 for a received write with notification
95:88     status       0 OK, 1 remote access error, 2 retry limit, 3 flushed,
                       4 local access error, 5 host error, 6 invalid request
127:96    length       message length (for a notification, the last packet's length)
159:128   imm          notification value
175:160   wqe_index    index of the completed WQE
255       phase        pass bit
========= ============ ===================================================================

A full CQ (``PI - CI == size``) drops the entry, counts it in ``OVF`` and ``CQ_OVERFLOW``, and
sets ``INT_STATUS`` bit 0. It never stalls, because other connections share the CQ.

Packets
-------

A frame is a 32-byte header, the payload padded with zeros to a multiple of 16 bytes, zero pad
flits so that the length is a multiple of the path width in links, and one trailer flit. The
trailer holds the CRC-32 in bytes 0 to 3 and zeros in bytes 4 to 15. A 4,096-byte payload gives a
frame of 259 flits (4,144 bytes).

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
175:144   aux          notification value, request PSN of a response, or the NAK fields
207:176   rkey         remote key
255:208   roffset      offset in the remote region of the first payload byte
========= ============ ===================================================================

Requests (write, write with notification, read request, send, atomics) travel on VC 0.
Responses and acknowledgments travel on VC 1, so a full request buffer never holds back the
acknowledgments that would free it.

A message of ``L`` bytes with maximum payload ``P`` is sent as ``max(1, ceil(L / P))`` packets.
Packet ``k`` carries bytes ``k*P`` to ``min(L, (k+1)*P) - 1``, has ``roffset`` equal to the
WQE's ``roffset + k*P`` and takes PSN ``first + k``. A write with notification carries its value
in ``aux`` of every packet, and the receiver reports it once, for the packet with ``last`` set.

Acknowledgment
~~~~~~~~~~~~~~

An acknowledgment has ``len`` zero and no PSN of its own. Its ``psn`` field is the cumulative PSN:
every PSN before it has been placed. When ``nak`` is set, ``aux`` holds ``nak_psn`` in bits 23:0,
the reason in bits 27:24 (1 lost, 2 retry later, 3 access error, 4 invalid request) and, in
bits 31:28, one bit per path on which a congestion-marked packet of the connection arrived since
the last acknowledgment. Without ``nak``, bits 31:28 carry the marks and the rest is zero.

Control flits
~~~~~~~~~~~~~

A flit with ``ctrl`` set is a control flit. It may be sent between any two flits of a frame.

========= ============ ===================================================================
Bits      Field        Meaning
========= ============ ===================================================================
3:0       kind         1 credit, 2 init, 3 init acknowledge, 4 bundling marker
5:4       lane         lane number within a bundled path (marker)
7:6       mode         new path width log2 (marker)
31:16     credit_req   cumulative credit count of VC 0
47:32     credit_rsp   cumulative credit count of VC 1
========= ============ ===================================================================

Links
-----

Credits
~~~~~~~

One credit is one flit of receive-buffer space on one link and VC. Each receive buffer holds 512
flits. A credit flit carries, for each VC, the cumulative count mod 2^16 of flits that the
receiver has made available since the link was last initialised: 512 at the start, plus every flit
freed since. A sender may send a data flit on VC ``v`` only while ``count_v - sent_v`` (mod 2^16)
is above zero, where ``sent_v`` counts its data flits sent on that VC since initialisation. It
may stop between any two flits of a frame. A receiver sends a credit flit whenever a count has
changed, and at least every 256 cycles.

Whole-frame credit would not do, because two 259-flit frames do not fit in 512 flits and every
frame would then wait a credit round trip.

Initialisation
~~~~~~~~~~~~~~

After reset a link sends an init flit every 64 cycles. A link that receives an init drops any
partial frame it holds from that link, restarts its received and sent counts for both VCs and
answers with an init acknowledge followed by a credit flit. A link sends data only after it has
received a credit flit that followed the peer's init or init acknowledge. ``STATUS`` shows the
links that are up.

Paths
~~~~~

``LINK_MODE`` groups the four links into paths. With path width log2 0 there are four paths of one
link, and path ``p`` is link ``p``. A connection whose context has ``sprayed`` clear sends every
packet on its ``path``. A sprayed connection may send each packet on any enabled path that is up,
and the block picks the path with the most credit and the lowest congestion score. Paths keep
order, and packets of one connection on different paths may arrive in any order.

Reliability
-----------

Every packet except an acknowledgment takes a PSN from its sender's 24-bit space for the
connection. PSNs compare modulo 2^24. A receiver keeps a window of 256 PSNs from its cumulative
point ``epsn``. A packet whose PSN is below ``epsn``, or already received, is a duplicate: it is
dropped and the connection is acknowledged again. A packet at or beyond ``epsn + 256`` is dropped
without reply. A packet in the window is marked received, placed, and the cumulative point advances
over every placed PSN.

An acknowledgment is sent after ``ACK_COUNT`` packets of the connection have been placed since the
last one, or ``ACK_TIMER`` cycles after the oldest of them was placed, whichever comes first.
Placement never waits on transmit. A connection simply keeps a flag that an acknowledgment is due.

The sender keeps ``una``, the oldest unacknowledged PSN. A packet is admitted for sending only
while ``psn - una < window``, where window is the context's ``cwnd`` (or the ``WINDOW`` register
when ``cwnd`` is zero). An admitted packet may leave even if the window shrinks later. An
acknowledgment moves ``una`` to its cumulative PSN when that is ahead of ``una``, and an older one
is ignored.

Loss recovery
~~~~~~~~~~~~~

Each data packet carries its chain field: the signed distance to the previous packet of the same
connection sent on the same path and VC, or none. Paths keep order, so when a packet arrives whose
chained predecessor is neither received nor below ``epsn``, the predecessor is lost and the
receiver NAKs it at once with reason "lost". A hole below the highest PSN received is no evidence
of loss on a multipath connection, and nothing else triggers a NAK. The sender resends a NAKed
packet once per NAK, rebuilt from the WQE in host memory, with ``retrans`` set. A retransmission is
chained like a new packet, which is why the distance is signed.

With no cumulative progress for ``RETRY_TIMEOUT`` cycles while packets are unacknowledged, the
sender resends the oldest unacknowledged packet and counts a retry. This recovers tail loss, two
losses in a row on one path, and lost NAKs. When the oldest packet reaches ``RETRY_LIMIT``
resends, its message completes with status 2, the connection moves to error (``error`` set,
``INT_STATUS`` bit 3) and every later WQE of the connection completes with status 3 (flushed).

A retry-later NAK makes the sender resend that packet after ``BACKOFF`` cycles. A receiver that
refuses a packet with retry later after marking it clears the mark, so that the resend is not
taken for a duplicate.

Congestion marks halve the window at most once per window of packets, and the window grows by one
packet for every window of packets acknowledged. Pacing holds a connection until ``pace_gap``
cycles after its previous packet.

Completion order
~~~~~~~~~~~~~~~~

A WQE completes in send-queue order. A write completes when its last PSN has been acknowledged,
and every earlier WQE of the connection has completed. Completions of one connection therefore
appear in WQE order, while completions of different connections sharing a CQ may interleave in any
order.

A received write with notification is reported on the receiving connection's ``rcq`` when the
cumulative point passes its last packet, so the entry is written only after every byte of that
message and of every earlier message on the connection has been placed, and after the B responses
of those writes.

Receive checks and errors
-------------------------

Every received frame is checked in this order, and the first failing check decides the outcome.
Nothing of a dropped or refused packet reaches host memory.

=== =========================================== ============================================
#   Check                                       Outcome on failure
=== =========================================== ============================================
1   CRC                                         drop, DROP_CRC, no reply
2   framing (sop/eop order, length equal to the drop, DROP_FRAMING, no reply
    frame length for ``len`` and the path)
3   header fields (known opcode, ``len`` within drop, DROP_FIELD, no reply
    MAX_PAYLOAD)
4   ``dst_node`` equals NODE_ID                 drop, DROP_NODE, no reply
5   context valid                               drop, DROP_CONN, no reply
6   ``src_node`` and ``src_conn`` equal the     drop, DROP_SOURCE, no reply
    context's peer
7   context set has room                        drop, DROP_BUSY, no reply (the sender's
                                                timer recovers it)
8   PSN not a duplicate                         drop, DROP_DUP, acknowledge again
9   PSN within the window                       drop, DROP_WINDOW, no reply
10  key, bounds, right and domain               nothing placed, mark cleared, NAK access
                                                error, PROT_FAULT
=== =========================================== ============================================

A protection fault completes the requester's message with status 1, moves the connection to error
and flushes its later WQEs. A local protection fault on the payload source completes the message
with status 4. An AXI error response on a payload read completes the message with status 5.

Collisions
----------

Where requests meet on one address or resource, the outcome is as follows.

=============================================== =============================================
Case                                            Outcome
=============================================== =============================================
Packets of one connection on several paths      placed in arrival order. Each byte is written
                                                once, and completion waits for the cumulative
                                                point, so the order is free.
Two messages writing the same remote bytes      the order of the two writes in host memory is
                                                free. Software must not rely on it.
Original packet arriving after its resend       the later copy is a duplicate: dropped and
                                                acknowledged again.
Many senders on one CQ                          entries are written in the order the CQ takes
                                                them. Each connection's entries are in order.
Doorbell while its context is being evicted     the lookup waits for the writeback, fetches
                                                the record again and takes the doorbell.
Lookup of a line being written back             waits for the write response, then refetches.
Lookup of a line being filled                   joins the fill and is answered with it.
CTX_CMD on a pinned line                        not done, CTX_CMD_STATUS bit 1 set.
CTX_CMD on a line being filled                  waits for the fill to finish, then drops the
                                                line when it is unpinned.
Every way of a set pinned                       the lookup answers busy. A received packet is
                                                dropped, a doorbell is tried again later.
Write to a busy inline window                   dropped and counted.
=============================================== =============================================

Measured targets
----------------

================================= ============ =============================================
Target                            Required     How it is measured
================================= ============ =============================================
Write payload throughput between  190 Gb/s     ``make test`` (test ``throughput``): two
two instances                                  instances, 16 connections sprayed over four
                                               paths, 4,096-byte writes, host latency random
                                               from 100 to 400 cycles. Payload bits placed
                                               at the receiver between the first and last
                                               placement, over the elapsed cycles at 2.5 ns.
Throughput with loss              150 Gb/s     as above with 1 in 1,000 packets dropped and
                                               1 in 10,000 corrupted (later work)
Resent packets                    at most 2x   packets resent over packets lost, same run
                                  lost
On-chip SRAM                      1.5 Mbit     ``make synth`` memory table
Inline send latency               30 cycles    from the W handshake of the inline doorbell
                                               to the first flit valid on a link, context hit
================================= ============ =============================================

Not built in this release
-------------------------

The following are specified by this document or by the requirements and are not built yet: reads,
sends, atomics and the responder; notification queues and their interrupts; receive rings and slot
allocation; retransmission, the timer wheel, the retry limit, congestion window changes and
pacing; byte striping, deskew and bundling mode changes; sprayed paths. The rules below were
settled for them and bind their design.

* Read and atomic responses take PSNs from a response sequence of their own, with its own window
  and cumulative acknowledgment, separate from requests. Otherwise a refused request (retry later)
  holds the cumulative point below the responses that follow it, the responder can never free
  its entries, and reads in both directions stall until the retry limit.
* A read or atomic request is executed only once every earlier PSN of its connection is placed.
  The last free responder entry is kept for a request at its connection's cumulative point.
* A receive ring keeps its last free slot for a send at its connection's cumulative point, and
  software returns slots individually and in any order.
* Parked completion records are tagged with connection and PSN and kept through eviction of the
  context. When the pool is nearly full, out-of-order packets that need a record are refused with
  retry later, and one entry is kept for a packet at the cumulative point.
* A response may take the fourth way of a set. qh_sq then gets busy for new work on that
  connection until the response is acknowledged and its pin released.
