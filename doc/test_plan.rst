Test plan
=========

Every test runs from ``make test`` with assertions on, from random initial state, and with the
four invariant checkers of the testbench active: each payload byte placed exactly once at its
translated address and nowhere else, completions in order and only after their bytes (a send
completion carrying the ``wr_id`` and length that were posted), no flit without a credit, and every request resolved before the cycle watchdog. A fifth check keeps every data packet a sender puts on
the wire, and a PSN sent again on the same connection and sequence must carry the same header
and payload. Only ``retrans``, ``cmark``, ``chain_valid``, ``chain`` and ``path`` may differ, and a
response packet may turn into an error packet on a resend, keeping its other fields. A resent read response reads its
source again, so its payload may differ where it matches what the source holds at the resend. Expected values come from
the reference model in ``dv/model`` and from zlib for CRCs.

At the end of a run without loss or faults, the packet and acknowledgment counters are compared
with the frames the fabric counted. A counter counts a frame at its start and the fabric at its
end, so both are read once no data flit has crossed any link for 1,000 cycles, and read again if
one crossed while the counters were read. A run whose links do not stay quiet that long within
200,000 cycles fails.

A frame counts as sent when its first flit leaves, so a frame that a restart of a switch port
cuts still counts in TX_PKT or TX_ACK of the instance that started it. A frame cut on its way to
an instance counts DROP_FRAMING there and not RX_PKT. After its own restart the fabric takes its
paths as single at once, while the instance goes on in its old grouping until the init reaches
it. A frame the instance starts in that time on a path of several links, no later than its init
acknowledge, is taken as cut when the next start of frame, a marker or the end of the run finds
it open. Every other frame an instance starts must have ended by the end of the run.

Read responses that fail are checked against the packet order of the specification. The first
error packet of a response must not come before the packet whose payload read fails, as the model
predicts it from the host memory errors the test sets. After it has left, neither the failed
packet nor a later one nor a resend of any packet may leave with data. When the source was bad
before the read was posted, no packet after the failed one may leave with data at all. The bytes
of a response packet before the failed one that was lost or resent are not required, because a
resend may leave after the error packet and place nothing. A read that a test makes fail after it
was posted also makes every later message of its connection complete flushed, with none of its
bytes required. So does a write that the test posts with a local fault (status 4 or 5), and the
bytes of such a write that pass its local check must carry its source data if they are placed.

Top-level tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it does
   * - registers
     - Reset values, read and write of every register, partial-strobe writes ignored, unmapped
       addresses answered with DECERR.
   * - single_write
     - Writes of 1 byte, 4 KB and 5,000 bytes at unaligned addresses in both directions.
   * - random_stream
     - Twelve connection pairs in both directions, writes of 1 byte to 64 KB at random source and
       destination alignments across pages of multi-page regions, a quarter with notification.
       Seeds 11 to 20 run it with and without random loss and marks. Every lost packet must be
       resent, at most two packets may be resent per packet lost (none without loss), and
       TX_RETRANS of each instance must equal the resent frames the fabric took from it.
   * - axi_backpressure
     - The random stream with stalls on every AXI channel of both host memories.
   * - prot_fault
     - Protection faults on the first, a middle and the last packet of a message, with status 1 on
       the faulting message and status 3 on the later ones.
   * - refusal_naks
     - Six reads with a wrong remote key, then six sends to a ring that was never enabled, back to
       back on one connection. The responder must send one access NAK for each refusal, six per
       burst, and its PROT_FAULT statistic must rise by twelve.
   * - local_errors
     - A source key fault (status 4) and a host read error on the payload (status 5).
   * - shared_set
     - Connections whose numbers are equal modulo 64 sending in both directions at once.
   * - eviction
     - More than four active connections in one set, so that windows are written back and read
       again while packets are in flight.
   * - rogue
     - Frames with a bad CRC, bad framing, unknown opcode, oversized length, wrong node, unknown
       connection, wrong source, out-of-window and duplicate PSNs, and a wrong key tag.
   * - reset_mid
     - Reset of both instances in mid-traffic, then an AXI4-Lite access and a link flit in the first
       cycle after reset. The host memory is not reset. Lost NAKs that the fabric cannot explain
       are allowed from the reset until 4,000 cycles after the links are up again, because frames
       of before the reset can meet the old records and an acknowledgment built then can still
       leave after the rewrite. New traffic starts only after that, and from then on every lost
       NAK must name a packet that the fabric lost.
   * - mode_change
     - Eight sprayed connection pairs in both directions while ``LINK_MODE`` steps through path
       widths 1, 2, 1, 0 and 2 and back to 0 on both instances, each write a little after the
       other. The fabric ports skew each lane by up to 16 cycles and withhold credit for random
       spans, and the test fails unless markers and striped frames reached the fabric. It runs on
       seeds 91 to 95.
   * - throughput, loss_throughput
     - The throughput measurement of the specification, over 8 MB without loss and over 1.5 MB
       with it. ``throughput`` runs on seeds 71 to 75. ``make perf`` (test ``loss_perf``) measures the loss target over about 124 MB.
   * - tail_loss
     - The last packet of a message is dropped on a pinned and on a sprayed connection, with no
       later traffic. Each connection must resend exactly that packet, once.
   * - orig_after_retrans
     - The fabric holds an original back and delivers it after its retransmission. The original
       must be dropped as a duplicate (DROP_DUP), so no byte is written twice.
   * - psn_wrap
     - Contexts start 4 to 12 PSNs below 2^24 in both directions, with 1 % random drops, drops of
       PSNs 0xFFFFFF and 0, a double loss across the wrap and a held original at PSN 1. Every
       connection must cross the wrap.
   * - lost_nak
     - A packet and then the NAK naming it are dropped on a pinned connection. The NAK must have
       been sent and the timer must recover the packet.
   * - lost_ack
     - The second acknowledgment of a stream is dropped and must cost no resend. The only
       acknowledgment of a one-packet write is dropped, and the one resend must count one
       DROP_DUP at the receiver.
   * - two_losses_one_path
     - Two packets in a row are dropped on the path of a pinned connection, and the first two
       packets of a sprayed connection on path 1.
   * - corrupt_header, corrupt_payload
     - One header byte (PSN, destination connection, an acknowledgment's cumulative PSN) or one
       payload byte (first, last, the only byte of a 1-byte write) is damaged. Each frame must count
       exactly one DROP_CRC where it arrives and be recovered.
   * - retry_limit
     - The path of a pinned connection dies after its first two writes. The next write must
       complete with status 2 after exactly RETRY_LIMIT resends of its first packet, the rest of the
       queue and two WQEs posted after the failure with status 3, with no packet beyond the failed
       queue sent. Connections on the other paths complete normally. RETRY_EXCEEDED and CONN_ERROR
       go up by one.
   * - eviction_holes
     - 1,500 connection pairs, each posting one write of 1 byte to 3 KB in 1 KB packets (half with
       notification) at 1 % drops. The links take a flit in one cycle of ten while the doorbells go
       in, so that more than 1,024 connections of the sender have work waiting at once, and
       receive windows with holes and parked records are evicted. The test fails if 1,024 or fewer
       connections had work waiting or no context was written back.
   * - cwnd_marks
     - One pinned connection with WINDOW 32, 256-byte payloads and a 300-cycle path. Packets in
       flight are measured at the fabric (PSNs sent less the cumulative PSN that has reached the
       sender). Every sample must stay within WINDOW. The peak must be at least 24 in packets 60 to
       199, before the marks. Every packet from 200 to 279 is marked, and the peak in packets 250
       to 279 must be at most half the first. The peak in packets 420 to 479 must be at least
       twice that and above it. Marks are no loss, so DROP_BUSY must stay zero and nothing may be
       resent.
   * - pacing
     - A sprayed connection with ``pace_gap`` 600 and an unpaced one pinned to path 2, both
       sending 4 KB messages of 1 KB packets. Frame ends of the paced connection must be at least
       584 cycles apart both inside a message and between messages (16 cycles allow for control
       flits inside a frame). The unpaced connection sends 24 packets alone and then 24 beside the
       paced one, and the second batch may take at most 5 % and 64 cycles longer than the first.
   * - retry_later_bound
     - 36 single-packet writes, one at a time, each on a connection of its own with host latency
       fixed at 200 cycles and ``RETRY_TIMEOUT`` raised to 1,000,000. The fabric drops the packet
       and the testbench sends a retry-later NAK for it 0 to 300 cycles after its first flit, with
       ``BACKOFF`` drawn from 16 to 20,000 (values on both sides of 2,048). The read of the WQE
       that starts the resend must come between ``BACKOFF`` and ``BACKOFF + 192`` cycles after the
       last flit of the NAK, and the packet must be resent exactly once.
   * - pacing_bound
     - 20 paced connections, one at a time, each sending two writes of 3 to 6 packets of 1 KB,
       with ``pace_gap`` from 56 to 4,000. In the first ten cases both writes are posted at
       once. In the other ten the second write comes from a new 16 KB region and is posted once
       the last packet of the first has started. The first flits of successive packets must be
       at most ``pace_gap + 2316`` cycles apart and at least ``pace_gap - 83``. For ``pace_gap``
       600 and above, two first flits with no WQE, region or page-list read of node 0 between
       them must be at most ``pace_gap + 192`` apart. The worst spacing of each gap is printed.
       ``+host_latency=N`` fixes the latency of both host memories.
   * - loss_ratio
     - 16 sprayed connections write 1,024 packets of 4 KB at 3 % drops and 0.3 % corruption. At
       least 20 packets must be lost, and the packets resent at most twice the packets lost.
   * - loss_perf (``make perf``)
     - The loss target: about 30,000 packets of 4 KB at 1 in 1,000 dropped and 1 in 10,000
       corrupted, at least 20 lost, at least 150 Gb/s and at most 2 resent per lost packet.
   * - drop_framing, drop_node
     - Frames with a good CRC injected on link 1 of node 1 for the connection's next PSN: one with
       three flits more and one with eight flits fewer than any path width allows for its
       ``len``, and two addressed to another node ID (node 0's own and an unused one). Each must
       raise its own counter by one and no other, draw no acknowledgment and place nothing, and
       the next honest packet of the connection must be taken at that PSN.
   * - one_path
     - Both instances switch to one path of four links before any traffic. Sprayed connections and
       one pinned to path 0 write in both directions, and frames must reach the fabric striped.
       Writes pinned to path 2 must leave on path 0 of the one path, as the path rule for pinned
       connections says, and complete before the grouping returns to four paths. Markers must cross in both directions for both changes, and
       nothing may be dropped or resent.
   * - peer_restart
     - The fabric port of link 0 of node 0 restarts on its own, sends an init and withholds its
       credit for 2,000 cycles after the acknowledgment. STATUS bit 0 must clear while the other
       links stay up, a connection pinned to path 1 must complete while link 0 is down, no flit may
       leave on link 0 in that time, and exactly one init acknowledgment must come back. Afterwards
       every write completes with nothing dropped or resent.
   * - link_down_pinned
     - Node 0 writes 1 KB every 666 cycles from a 4 MB source region (seed 408), or a 1 MB one
       whose pages all fit the TLB (``+src_kb=1024``, seeds 412 and 413), on three connections pinned to each path and on four sprayed ones, and node 1 writes back
       on one pinned connection per path. The switch port of one link of node 0, drawn from the
       seed, restarts and withholds its credit for 20,000 cycles. STATUS must show the link down
       and no flit may leave on it. The other connections of node 0 offer 20 bytes a cycle, under
       half of what three links carry at the 190 Gb/s of four, so their bytes placed per 1,000 cycles must keep their rate: the mean over the
       outage within 10 % of the mean over the 10,000 cycles before it, and no outage window
       under half of that mean. Every frame of a pinned connection must leave on its path, and
       every write completes once the link is back.
   * - pinned_resend_down
     - A connection pinned to the path of one link writes 48 KB, and the fabric drops its packets
       1, 3, 5, 7 and 9. Once its eleventh packet has left, that link of both nodes goes down for
       20,000 cycles, while the other connections of link_down_pinned write beside it. The NAKs
       come back on the links that are up, so more than two resends fall due while the path is
       down. The other connections must keep their rate as in link_down_pinned, the timer must
       fire at least once in the outage, every dropped PSN must be resent once the link is back,
       and the write must complete with status 0.
   * - pinned_regroup
     - Two connections pinned to each path and four sprayed ones write both ways while both
       instances go to one path of four links for 16,000 cycles and back. Every frame of a
       pinned connection must leave on its path modulo the paths of the grouping, connections
       pinned to paths 1 to 3 must send frames under one path, eight markers must cross each
       way, and nothing may be dropped or resent.
   * - pinned_stall, pinned_stall_retry
     - Host reads take 100 to 300 cycles and writes 20 to 60, and node 1 acknowledges every
       packet (``ACK_COUNT`` 1). Connection ``a`` of node 0 (3 to 62) is pinned to path 1, and four
       sprayed connections ``a + 2`` to ``a + 5`` write between regions of their own. The switch
       port of link 1 of node 0 frees none of the frames it takes, so no credit comes back on that
       link. Eight to sixteen writes of 8 KB or 16 KB are rung on ``a`` with one doorbell, so the
       first packet leaves whole and the second stops when the 512 credits are spent. 3,000 to
       6,000 cycles after the doorbell the port restarts and never sends credit again, and STATUS
       bit 1 must stay clear to the end. Three writes of 100 to 8,100 bytes are then rung on each
       sprayed connection, and they must complete with status 0 within 40,000 cycles.

       The retry limit must still end ``a``. Its timer start is taken as the last flit of the
       latest acknowledgment that moved its cumulative PSN, or the first flit of its first packet.
       The write holding ``una`` must complete with status 2 no earlier than (``RETRY_LIMIT`` + 1)
       x ``RETRY_TIMEOUT`` after that start, and no later than 856 cycles per deadline and 728
       cycles for the completion on top of it. Every later write of ``a`` must complete with
       status 3. 300 cycles before the window opens, TIMEOUT must have counted ``RETRY_LIMIT``
       deadlines and RETRY_EXCEEDED none. Afterwards one more write on every sprayed connection
       must complete, and ``RETRY_TIMEOUT`` cycles after the failure TIMEOUT must have counted
       ``RETRY_LIMIT`` + 1, with one RETRY_EXCEEDED and one CONN_ERROR.

       pinned_stall runs with ``RETRY_TIMEOUT`` 60,000 and ``RETRY_LIMIT`` 7. pinned_stall_retry
       draws ``RETRY_TIMEOUT`` from 10,000 to 20,000 and ``RETRY_LIMIT`` from 1 to 7, and rings
       the sprayed writes on half of the seeds (``+sprayed_writes=0`` or ``1`` decides).
   * - held_evicted
     - ``MAX_PAYLOAD`` 10, ``RETRY_TIMEOUT`` 60,000 and host latency 100 to 300 cycles. Connection
       ``a`` of node 0 (3 to 62) is pinned to path 1, and eight sprayed connections ``a + 64k`` share
       its cache set. The switch port of link 1 of node 0 restarts and withholds its credit. In
       case 1 six writes of 200 to 3,200 bytes are rung on ``a`` with the link down. In case 2
       forty are rung with the link up, the port restarts 0 to 60 cycles after the first
       descriptor read of ``a``, and four more are rung while the link is down. The other
       connections then run rounds of two writes of 100 to 4,100 bytes each, at least five and
       until the record of ``a`` in host memory carries every posted WQE as ``sq_pi``, which
       only a writeback puts there. No flit may leave on link 1 meanwhile. Once credit is back
       every WQE of ``a`` must complete with status 0 and its bytes placed, with no further
       doorbell, within 30,000 cycles, half of ``RETRY_TIMEOUT``, or ``RETRY_TIMEOUT`` more when
       the restart cut a frame of ``a``, and no RETRY_EXCEEDED may count. ``+held_case`` runs
       one case.
   * - read_path_down
     - A 1 MB read on a connection pinned to path 2, with a write behind it, ``RETRY_TIMEOUT``
       1,500 and ``RETRY_LIMIT`` 3. Once part of the response and the whole write are placed, and
       1,000 cycles later for the write's acknowledgment, link 2 of both nodes goes
       down for 20,000 cycles, longer than the retry limit takes. The read must complete with
       status 2 and the write with status 3, each node must count one RETRY_EXCEEDED (the
       requester for the read, the responder for the responses it drops), the requester one
       CONN_ERROR, and no byte may be placed twice. Once the links are quiet, ``CTX_CMD`` must
       succeed on the responder and then on the requester.
   * - evict_holes
     - The middle one of three packets on a connection is lost and its NAK dropped, with
       RETRY_TIMEOUT at 20,000. Five newer connections of the receiver's context set then push
       the record out, and the record in host memory must hold ``epsn`` at the lost PSN, the
       received bit of the next PSN and not that of the lost one. The timer resend must be the
       only resend and complete the message.
   * - lane_credit_stall
     - 4 KB writes both ways on one path of four links while the switch withholds the credit
       flits of lane 2, then on two paths of two links with lane 1 held, 6,000 cycles each. The
       fabric charges flit ``j`` of a word to link ``pW + j`` (the wide stream of the
       microarchitecture) and checks every flit against its own lane's credit.

       No flit without credit on its lane, and each held lane must have come below the 35-credit
       floor, so the path waited for it. Nothing may be dropped or NAKed as lost. The held lane
       stalls its path for longer than ``RETRY_TIMEOUT``, so timer resends and the duplicates
       they bring are allowed.
   * - lane_skew
     - Writes of up to 9,000 bytes both ways on two paths of two links and on one of four, with
       lane delays of 16, 0, 9 and 16 cycles towards node 0 and rotated by one towards node 1.

       Per-lane credit as in lane_credit_stall, frames padded for their path, nothing dropped or
       resent.
   * - lane_padding
     - Writes of 0 to 272 bytes in 16-byte steps, less 0 or 1, so frames of every flit count
       modulo 4, on two paths of two links and on one of four.

       Every frame padded to a multiple of its path width with zero flits, per-lane credit,
       nothing dropped or resent.
   * - init_groupings
     - Under each grouping (four, two and one path) both switch ports of one link restart in
       mid-traffic, with sprayed connections and one connection pinned to every path of the
       grouping. The restart waits until every path has carried a frame each way, and under
       two paths of two links also until path 1 has a frame going out and the next one granted
       behind it. Writes then run again on every path. ``+init_width`` runs one grouping only.

       One init acknowledge per port, all links up and the configured grouping back after the
       restart, every byte placed once, frames on every path before and after the init, no CRC
       drop, and the counters matched with the frames the restart cut as described above.
       Under two paths of two links some frame granted on path 1 must have left after the init,
       and no frame may be padded for more links than the number of its link allows (one
       that the receiver would drop as DROP_FRAMING).
   * - two_rings
     - Rings 1 and 2 of node 1 take sends at once, so one of them is fed by the read-ahead. The
       free lists of rings 3 and 4 answer SLVERR, ring 4 read first by the stream and ring 3 by
       the scan. Both must read back with enable clear, and one send to each must complete with
       status 1 after an access NAK. Ring 3 is then written again with the error gone and takes
       its sends.
   * - staging_deadlock, staging_deadlock_burst
     - Node 0 sends on 16 sprayed connections to node 1 with ``MAX_PAYLOAD`` 12, each posting
       64 KB writes (16 packets of 4,096 bytes) from random source byte offsets and keeping three
       open, ringing a new one as each completes. ``staging_deadlock`` posts 8 writes per
       connection, and ``staging_deadlock_burst`` posts 12, the first eight at once. Every write's
       bytes and completion are checked against the model, and the run fails when nothing has been
       placed or completed for 50,000 cycles. The listed runs take their sources from a 16 MB region
       (``+src_mb=16``), more pages than the TLB holds.
   * - staging_self, staging_self_burst
     - The traffic of ``staging_deadlock`` and ``staging_deadlock_burst`` with one instance
       (``+nodes=1``, ``NODE_ID`` 1) as its own far end. The fabric returns every frame to the
       receive link of the same number after 4 to 40 cycles and frees it 4 to 24 cycles after its
       end. Connections 1, 3, ..., 31 send to 66, 68, ..., 96, and every pair has two protection
       domains, a 1 MB source region and a 1 MB destination region of its own. Host memory
       answers reads in 100 to 400 cycles with the beats of different IDs interleaved, and writes
       in 20 to 60 cycles. Every byte and completion is checked against the model, and the run
       fails when nothing has been placed or completed for 50,000 cycles.
   * - local_fault_next
     - On four sprayed connections, one doorbell for three writes at ``MAX_PAYLOAD`` 8. W0 has
       100 bytes, W1 has 300 bytes and an ``lkey`` that fails one local check (key tag,
       protection domain, local-read right, bounds by one byte), and W2 has 100 bytes. W0 must
       complete with status 0, W1 with 4 and W2 with 3. No data frame of W2 may reach the links
       and no write may reach its destination lines.
   * - local_fault_last
     - Eight sprayed connections, each with a write W0 of 2 to 6 packets at ``MAX_PAYLOAD`` 8
       whose last packet fails, and two writes of 100 bytes behind it in the same doorbell. The
       fault alternates between a source region that ends one byte before the end of W0 (status
       4) and an SLVERR on one read beat that lies wholly inside the last packet (status 5). The
       two later writes must complete with status 3, with no data frame on the links and no
       write at their destinations.
   * - inline_flush
     - Fifteen sprayed connections at ``MAX_PAYLOAD`` 8 and host latency 100 to 400 cycles. On
       each, a write fails one local check (key tag, protection domain, local-read right, bounds
       in its last packet, or an SLVERR beat in its last packet of 2 to 6), and two to four inline
       sends follow through as many windows in one burst of register writes, in half the cases
       with a plain write behind them. The windows are rung right behind the write's doorbell, up
       to 300 cycles after its descriptor read, or 300 to 900 cycles after it. The write must
       complete with 4 or 5 and everything behind it with 3. No frame of the connection at or
       after the failing packet's PSN may reach the links, no write may reach the barred
       destination lines, no receive entry or ring slot may be taken for a flushed send, and
       ``DB_STATUS`` must show every window free within 200 cycles of the completions. An inline
       send of another connection then goes through each of the eight windows and must be
       delivered and complete with status 0.
   * - flush_mix
     - Ten connections of node 0 at ``MAX_PAYLOAD`` 9, sprayed and pinned, under the grouping of
       ``+grouping`` (path width log2). Each posts 12 to 20 WQEs at random: writes of up to
       2,500 bytes, sends of up to 512 bytes and inline sends, each through a window that
       ``DB_STATUS`` shows free. Seven in ten connections have one WQE that fails locally, chosen
       from the five faults of ``inline_flush`` at a random packet and a send longer than
       ``2^MAX_PAYLOAD`` (status 6). Every WQE must complete once, in order, with the model's
       status, nothing behind a fault may reach the links, a destination or a ring, the windows
       must be free at the end and then carry one send each, and ``DB_OVERFLOW`` must stay 0.
   * - tx_throughput
     - Node 0 writes 8 MB to node 1 on 16 sprayed connections in 64 KB writes from random source
       byte offsets to line-aligned destinations, six open per connection, host latency 100 to
       400 cycles. The sources lie in one 2 MB region, or with ``+src_layout=own`` in a 1 MB
       region per connection. The payload placed at node 1 over the cycles from its first to its
       last placement must reach 190 Gb/s. Both host memories must also have kept every ready
       high, sent every response once due and sent read bursts whole in the order they fell due.
       A cycle account of node 0 taken at its ports is printed at
       the end: per link the cycles with a data flit, idle with request credit for a 4 KB frame
       and idle without, and the AXI read bursts and beats open over the run.
   * - stripe_partner
     - Run with ``+stripe_partner``, under which the switch ports send a striped path's frames a
       word of ``W`` flits a cycle, stopping at the first flit without credit or lane. As in every
       run, they charge every data flit to the link that carries it and count the flits of a
       frame on each link like a frame of their own. ``+lane_skew=16`` skews the lanes by up to 16 cycles. Eight
       sprayed connections write 4 KB both ways on two paths of two links (``+stripe_width=1``)
       or one path of four (``+stripe_width=2``). ``+stripe_change`` then moves to the other
       grouping under traffic, and ``+stripe_init`` restarts the switch ports of one link of both
       nodes in mid-traffic and waits for the configured grouping to come back.

       Every byte placed once, no flit without credit on its own link, no credit count granting
       more than 512 flits, and frames padded for their path. After each phase, once the links
       are quiet, every link and VC of both nodes must advertise exactly 512 credits left, the
       switch must have sent whole words in one cycle, and the design must have sent striped
       frames. The 512 credits are checked once more after the return to one-link paths at the
       end. Without an init nothing may be dropped or resent.
   * - stripe_rx_rate
     - Run with ``+stripe_partner``. Node 0 posts 24 writes of 4 KB, page-aligned at both ends,
       on each of 16 sprayed connections towards node 1, on two paths of two links
       (``+stripe_width=1``) or one path of four (``+stripe_width=2``), with ``RETRY_TIMEOUT``
       60,000. The switch holds every frame towards node 1 until the backlog stops growing, with
       at least 16 frames on every path, and then sends a word of ``W`` flits a cycle on each
       path as lane credit allows. The payload node 1 places from its first placement until a
       path towards it runs out of frames must reach 190 Gb/s, and is printed beside the 201.6
       Gb/s that four links carry in frames of 260 flits. Credit must balance once the links are
       quiet.
   * - axil_reset
     - ``rst_n`` of node 0 pulsed for 1 to 6 cycles, each length once in random order, in three
       cases: with the B and R of a write of ``INT_DATA`` and a read of ``VERSION`` presented
       while ``bready`` and ``rready`` are low, in the cycle after the slave took both addresses
       and the write data with the readies high, and with a write and a read presented in the
       first cycle after the one in which ``rst_n`` rises. Node 0 then sends and receives a write.

       Exactly one B and one R per case within 400 cycles of ``rst_n`` rising, OKAY, and
       ``VERSION`` read as its value. A response presented must stay, unchanged, until its
       handshake, also while ``rst_n`` is low. In the third case all three readies must be high in
       that first cycle, and ``INT_DATA`` must read back the value written.
   * - marker_lane
     - ``LINK_MODE`` from 0xF0 to 0xF1, then 0xF2 and 0xF0 on both nodes, with writes before and
       after.

       Every marker from the design carries its link number modulo the new path width in bits
       5:4, and four markers per change per node are checked.
   * - ack_aux
     - Writes with and without notification both ways on six sprayed pairs, also with 2 % of
       data frames dropped.

       Every acknowledgment without ``nak`` has ``aux`` bits 27:0 zero.
   * - desc_read_error
     - A write on a fresh connection whose descriptor read gets SLVERR on its beat once, then
       one on another connection with DECERR, while a third connection writes alongside.

       Each completes with status 5 and the opcode, ``wr_id`` and ``length`` of its WQE, and
       AXI_RD_ERROR goes up by exactly two.

Every loss test also checks that each fault rule of the fabric acted as often as asked, that
every held frame was released by its retransmission, and that every lost packet of a message
that completed was resent. The fabric counts drops, corruptions and resends itself, so the
resent-to-lost ratio never comes from the design. A NAK for loss that names a packet which the
fabric did not lose and no retry-later NAK named can only come from a frame the receiver refused,
so such a NAK fails the test at a node that counted no DROP_BUSY, PROT_FAULT or RING_FULL.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it does
   * - stats
     - Sprayed writes both ways on eight connections, a host read error, a local key fault and a
       remote access fault, then nine kinds of rogue frame (orphan flits among them) sent on all
       four links of node 1 so that they end in the same cycle, and a flood of 96 short
       wrong-node frames over the four links, each of which must count once as DROP_NODE or
       DROP_BUSY. Every counter is compared with what the testbench saw:
       doorbells written, data frames, acknowledgments and NAKs carried by the fabric, R beats
       and B responses with an error, context writebacks and page-list reads at the host memory,
       and connections in error in the reference model. CTX_HIT must be non-zero and CTX_MISS at
       least the number of context reads. The counters are read again after ``stat_clear``.
   * - nq_coalesce
     - Twelve connections, each with its own armed CQ, all reporting to NQ 3, and an interrupt
       handler that arms the queue again through ``CI`` bit 31. With a count of 4 every interrupt
       covers at least four entries, fewer than four are left uncovered, and each AW comes within
       8 cycles of the B response of the fourth entry, or within 40 cycles of a re-arm that found
       it counted. With a timer of 2,000 cycles, three entries bring one interrupt whose AW comes
       2,000 to 2,040 cycles after the B response of the first. A CQ that was not armed again
       reports nothing, and reports once after it is armed. An NQ left unarmed after an
       interrupt raises no other one for 6,000 cycles, and one within 40 cycles of being armed.
       Every entry must come after the B response of a completion entry of its CQ, and every
       interrupt after the B response of a new entry. Host latency is fixed at 40 cycles.
   * - cq_nq_full
     - A CQ of 4 entries that is never consumed gets 7 completions, and an NQ of 2 entries gets 5
       notifications. The CQ's OVF count and PI, the NQ's OVF count and flag, the CQ_OVERFLOW and
       NQ_OVERFLOW counters, ``INT_STATUS`` and one error interrupt per cause carrying
       ``INT_DATA`` are checked, and a second connection on CQ 0 completes meanwhile.
   * - reset_one
     - ``rst_n`` of one instance (``+reset_node``), and with ``+reset_por`` its ``por_n`` too,
       pulsed while frames are open in both directions on its links. Software reconfigures it and
       writes its connection records as invalid. The other instance's writes must then complete,
       or end with one retry-limit failure followed by flushed entries, and nothing may be placed
       twice. Both sides then build the connections again and new traffic must complete.
   * - rogue_full
     - The rogue test, then truncated frames, frames of 1 and 2 flits, a frame without end of
       frame, reads and atomics of the wrong length, a send without ``first``, responses and acknowledgments
       that break the field rules, a wrong source node, the window edge, an old duplicate and five translation
       faults (no right, wrong domain, invalid region, out of bounds, missing entry) on links 1
       and 3 while honest writes run on paths 0 and 2. Each counter must move by exactly its
       frames, every access fault must bring one access NAK and no other NAK may be sent.
   * - throughput_striped, throughput_2x2
     - 16 x 16 writes of 4 KB on 16 sprayed connections on four one-link paths, then the same
       traffic after ``LINK_MODE`` is set to one path of four links (``throughput_striped``) or
       two paths of two (``throughput_2x2``). The second figure must be at least 95 % of the
       first.
   * - four_node
     - Four instances (``+nodes=4``) joined by the fabric, which routes every frame by its
       ``dst_node`` with each link's own credit. Sixteen connections cover every pair of
       instances, and each side of each writes eight random messages, a fifth with notification.
       Every ordered pair must have placed payload, and the statistics of all four instances are
       compared with the fabric.
   * - rogue_peer
     - The rogue_full test, then, while honest writes run on two connections, a write with
       notification without the remote-write right (one PROT_FAULT, one access NAK and no
       notification entry) and forged acknowledgments towards an idle connection of node 0. A
       cumulative PSN beyond ``next_psn``, an access NAK beyond it, lost NAKs before ``una`` and at
       the first unsent PSN and a retry-later NAK pass the receive checks and must be ignored, so
       nothing is resent and three writes posted on that connection afterwards complete with
       status 0. Acknowledgments from a wrong connection or node, to an unknown connection, for
       another node, with a bad CRC or with a write opcode on VC 1 must each count their drop.
       Every receive counter of both instances must move by exactly what was sent.
   * - send_three_to_one
     - Four instances. Nodes 1, 2 and 3 send into one 64-slot ring of node 0 on two sprayed
       connections each, 20 messages per connection of which a fifth are writes, so about 96 sends
       of 0 to 4,096 bytes share the ring. Software hands each reported slot back after up to 400
       cycles, a random share at a time in a random order, and writes junk above ``SIZE`` in
       every free list entry.
   * - ring_send_rate
     - Four instances. Nodes 1, 2 and 3 send into one 256-slot ring of node 0 on 16 sprayed
       connections each, 32 sends of 1 to 64 bytes per connection from one source page per
       connection, all posted before one doorbell per connection. Node 0 has ``ACK_COUNT`` 1, and
       its connections sit in different context sets. Software hands every reported slot back
       after 16 to 40 cycles. Over the middle half of the takes, those that left at least two
       handed-over slots besides the kept one must come every 4 cycles or less on average. A
       connection holds at most 8 messages for a round trip through host memory at both ends, so
       a few connections cannot offer a send every 4 cycles, and sources scattered over a region
       larger than the TLB hold each sender to four page-list walks at a time.
   * - ring_full
     - A ring of 8 slots with 4 handed over, three connections sending 12 sends each of up to 1 KB,
       and slots handed back up to 2,000 cycles after their entries, out of order. RING_FULL must
       count at least one refusal, and every send must land.
   * - ring_last_slot
     - The worked example of the specification with three free slots: four sends of 64 bytes on
       one pinned connection, and the first dropped once by the fabric. One of the other three
       must be refused, the resend of the first must take the third slot of the free list, and the
       other three sends the first, second and fourth. Ready packets leave oldest first, so the
       three may leave in any order and the test does not fix which of them is refused.
   * - send_loss
     - Sends and writes (a fifth) both ways on four sprayed connection pairs, 150 messages per
       side, into a 64-slot ring on each instance, with 1 in 1,000 data packets dropped and 1 in
       10,000 corrupted. On top of that each instance loses its 50th and 410th new data packet
       (dropped), its 170th (header corrupted) and its 290th (payload corrupted), and its first
       resend, counted from the traffic, so every seed loses them. Each rule must act exactly once
       and each packet it took must be resent.
   * - rogue_send
     - Sends from a rogue peer to node 1: one to a connection whose ring was never enabled and one
       larger than the 64-byte slots of its ring (each one PROT_FAULT and one access NAK), a send
       without ``first`` and one above ``2^MAX_PAYLOAD`` (DROP_FIELD), a duplicate and one beyond
       the window. Ten honest sends then fill and refill the ring's four slots, and no rogue
       frame may take a slot or write a byte.

   * - inline_latency
     - 32 pinned connections over the four paths, each cached by a 64-byte write that has
       completed, then one inline send on each, four per window, 1 to 64 bytes, with the links
       idle. The cycles from the W handshake of the ``INLINE_DB`` write to the first cycle in which
       the frame's first flit is valid on a link are printed for each send, and a send above 30
       cycles, or one with no frame within 2,000 cycles, fails the test.
   * - inline_b2b
     - Twelve rounds in which both instances write all eight windows back to back, one register
       write per cycle, on six connections in both directions, with lengths 1, 15, 16, 17, 63 and
       64 and then random lengths. Data words are written whole, or only as far as the length with
       partial strobes on the last one. Plain writes run on two other connections meanwhile.
       DB_OVERFLOW and ``INT_STATUS`` bit 4 must stay clear, and DOORBELL must count every
       doorbell written.
   * - inline_busy
     - A doorbell on window 3 for a connection whose context is cold, with host latency 1,500
       cycles, followed in the next three cycles by a data write, a length write and a doorbell
       for a second connection on the same window. ``DB_STATUS`` must still show the window busy
       after them, DB_OVERFLOW must count three, and ``INT_STATUS`` bit 4 must be set and raise one
       error interrupt. The second doorbell must send the second connection's WQE from the send
       queue, and a later doorbell alone on the window must send the first data and length again.
   * - inline_fast_path
     - One inline send on each window, 1 to 64 bytes, each on its own pinned connection whose
       context a plain write has cached. A probe bound into each instance notes the cycle of the
       ``INLINE_DB`` W handshake and the first cycle in which a data flit is valid on a link, and
       a send above 30 cycles fails. The frame's opcode, ``first`` and ``last``, connections, PSN,
       ``len`` and payload must match the window. The sends are registered with the model, so
       each must also be reported once in the peer's ring with its data.
   * - pending
     - 24 connection pairs, each given six writes of up to 3,000 bytes behind a single doorbell,
       twice. Every activation then needs a send-queue slot, so the doorbells that arrive while a
       slot is being taken wait in the pending bitmap and must be promoted from there.
   * - pending_word
     - 32 connection pairs numbered past 1,024, whose node 0 ends share bitmap word 20 and whose
       node 1 ends share word 40. In three rounds, both sides give each connection 6 to 16 writes
       of up to 1,024 bytes behind a single doorbell. Once qh_rel holds a connection at four
       messages, it can go on only through its unblock and a promotion from the bitmap, so sets
       and takes of one word follow each other in consecutive cycles, and a lost bit leaves its
       connection stuck until the 20,000-cycle watchdog.
   * - visit_busy_set
     - Three connections of cache set 5 hold their long pins while every acknowledgment they get
       is dropped and ``RETRY_TIMEOUT`` is 120,000 cycles. Doorbells of 20 other connections of
       that set are then answered busy and retried. Two cached connections of other sets are given
       48 writes of 1 to 4 KB each behind one doorbell, so they need DRR visits and, once qh_rel
       holds them, promotions long after those doorbells. Their writes must finish within 60,000
       cycles while the set is still held, and no connection of set 5 may finish before the drops
       stop.
   * - hold_single
     - One connection, the only one of its destination, is given ten writes of 1 to 4 KB behind a
       single doorbell, in six rounds. ``qh_rel`` holds it at four messages, a visit then finds it
       held and takes it off its list, so the rest can go only through its unblock and a
       promotion. Each round must finish, and the stall limit is 20,000 cycles.
   * - drr_burst
     - Four instances (``+nodes=4``). Connection 300 of node 0, quantum 1 and towards node 1,
       rings four 64 KB writes behind one doorbell whenever it is idle, while eight connections
       towards node 2, quantum 64, work through 48 writes of 4 KB each posted behind one doorbell.
       Until they are done, 300 may send no more than a 64th of their bytes plus one burst of
       256 KB, so the burst its first activation fetches on the fast path must be charged by its
       later visits. A held connection leaves its list, and the bound holds only while node 2 has
       a connection in its list. Eight connections keep it there, and a probe counts the cycles in
       which qh_rel held all eight, which a failure reports.
   * - inline_owed
     - Connection 120 (quantum 1) and connection 121 (quantum 64) are each cached by a 64-byte
       write, which leaves one unit owed on both, and then make three inline sends of 64 bytes in
       turn. A probe counts the descriptor reads of ``qh_sq`` from each send queue. Every send of
       120 must be read from its send queue, because it owes its quantum, and no send of 121 may
       be, each within the 30-cycle latency target.
   * - listed_rewrite
     - Seventy sprayed connections of node 0 towards node 1, all of quantum 128, each post sixty
       writes of 1 KB behind one doorbell, so every visit fetches four WQEs and a round takes
       several thousand cycles. Once a connection ``x`` has completed what its last visit
       fetched and nothing has completed for 1,000 cycles, its record is rewritten with
       ``state`` 0 to go on from the next WQE (the highest send-queue slot read at the master
       port), and one ``CTX_CMD`` drops it. A failed command puts the old record back, and the
       drop is tried at the next quiet gap. The doorbell of ``x`` is then rung again. Until
       ``x`` or another connection ``y`` of the list runs out of work, the WQEs each completes
       must agree within a quarter plus four, and every WQE must complete once and in order.
   * - read_sizes
     - Reads of 1 byte to 64 KB on two connections, at random alignments of the remote source and
       the local sink across pages, with a random ``MAX_PAYLOAD`` of 10 to 12 on both instances.
   * - read_both_ways
     - 32 connection pairs, each side posting two reads of up to 16 KB, so both responders see 64
       requests against their 32 entries.
   * - read_eight
     - Eight reads posted at each end of one sprayed connection, more than the six a requester
       keeps open.
   * - read_then_write
     - Four rounds on one connection of a write and then a read of the same bytes (the read must
       return the written data), a read and then a fenced write of the same bytes (the read must
       return the old data), and a 64 KB read followed by four short writes that complete after it.
   * - atomic_after_lost_write
     - On four sprayed connections, an 8-byte write and then a fetch-add to the same bytes, with
       the write's packet dropped once. The fetch-add must return the written value and the target
       must end as that value plus the addend.
   * - fetch_add_line
     - Four instances. Nodes 1 to 3 each have four connections to node 0 and nodes 0, 2 and 3 four
       to node 1, and every connection posts six fetch-adds of random addends to one target of its
       peer, with ``RETRY_TIMEOUT`` 32,768. Each target must end as its start value plus the sum of
       its 72 addends.
   * - cmp_swap_race
     - Six rounds in which eight connections each post a compare-swap of the target's current
       value for a value of their own. Exactly one of each round must find the current value, the
       other seven must find the winner's value, and the target must end as the winner's value.
   * - atomic_dup
     - A fetch-add and a matching compare-swap on two connections whose first two atomic
       responses are dropped, so that the requester's timer sends the atomic again. The
       responder must count a duplicate, the request must have been resent, and each target must
       be changed exactly once.
   * - read_shared_set
     - Six connection pairs of one context set at both ends, each side posting four reads and two
       writes per connection, with ``RETRY_TIMEOUT`` 16,384.
   * - read_33
     - 33 reads of 16 to 32 KB on 33 connections, posted first and their doorbells then written
       back to back. The responder must refuse at least one with retry later (DROP_BUSY), and
       every read must complete with status 0.
   * - read_loss
     - Eight sprayed connection pairs, each side posting eight reads, fetch-adds to a target of
       its own and writes at random, with 1 in 1,000 data frames dropped. Every fetch-add target
       must end as its start value plus its addends.
   * - read_prot
     - Nine connections, each with a good read, then one faulting WQE, then a read and a write
       that must be flushed. The faults are a wrong key tag, a region without remote-read right
       and a read past the region end, an atomic without remote-atomic right, one not aligned to 8
       bytes and one past the region end (status 1, PROT_FAULT at the responder), a read and a
       fetch-add into a sink without local-write right (status 4, PROT_FAULT at the requester, and
       the fetch-add still applied), and a read of 2^24 bytes (status 6). The good read completes
       with status 0, or with status 3 when the failure moves the connection to error before its
       answer arrives. The counters are read once the links are quiet, because the responder
       keeps resending responses to the failed connections after the last WQE completes. The
       responder checks every copy of a faulting request, so its PROT_FAULT must equal the
       copies that the fabric carried to it.
   * - tx_requests
     - One pinned connection whose PSNs wrap posts long and short reads, fetch-adds and fenced
       compare-swaps to its peer, which answers them, and a second connection posts a read of
       16,777,216 bytes. Every request frame is compared with the Packets table of "Reads and
       atomics" (opcode, ``first`` and ``last``, ``len`` 16 or 32, read length or zero in ``aux``,
       ``rkey``, ``roffset``, VC 0 and the operand bytes), and each must leave once without
       ``retrans``. The first request is dropped once, and its resend is checked the same way.
       The overlong read must complete with status 6 and send nothing.
   * - tx_responses
     - Node 1 posts reads of 0 bytes to 9,000 bytes, fetch-adds and compare-swaps to node 0, which
       sends 1 KB response packets. Each response frame of node 0 must carry the opcode, flags,
       ``len``, ``aux`` (request PSN), ``rkey`` and ``roffset`` of the Packets table for its
       position in the read, and a read packet the bytes of node 0's source. One response packet is
       dropped once and must be resent. Reads with a wrong key and into a region without the read
       right go on two more connections and must send no response packet.
   * - tx_fence_path
     - Node 0 posts eight reads and fetch-adds on one connection, two more than its message table
       takes, then a fenced write, send or read and three plain writes, six times over, while two
       more pairs stream writes both ways. The first packet of each fenced WQE must leave after the
       last response packet of every earlier read and atomic of its connection has left the
       responder.
   * - read_model_check
     - A check of the scoreboard itself, with no doorbell rung. Placements of reads and atomics
       are fed to it by hand: right ones must be taken, and a wrong read byte, a byte written
       twice, an atomic target written with no atomic to explain it and a wrong atomic result
       must each be flagged.


The send tests check, from the reference model: every send completes at its sender with opcode
3 and the predicted status, and its receive entry (opcode 0x83) comes on the ring's CQ in PSN
order per connection, with the length, ``imm``, ring, source node and source connection of the
send and zero in every other field. The slot it names must be one the block holds, hold exactly
the payload bytes, each written once and answered before the entry, and no slot the block does
not hold may be written. At the end CI must equal the number of sends reported and PI must read
back, RX_SEND must equal the sends received, and the frames delivered must equal RX_PKT,
DROP_BUSY, DROP_DUP, PROT_FAULT and RING_FULL together where no loss is injected. The model
does not predict which send takes which slot, because the order between receive buffers is
free and packets may leave their sender out of PSN order. Only ring_last_slot checks the slots
themselves.

The read and atomic tests check, from the reference model, every byte a read places in its
local sink against the responder's bytes when the read was posted, or against the data of an
earlier write of the same connection to them, and allow no other write at the requester. Each
atomic target at a responder must only be written, with strobes on its 8 bytes, by a waiting
atomic whose operation takes the target's current value to the value written, never ahead of an
earlier fetch-add of the same connection, and at most once per atomic. The 8 bytes an atomic
places in its sink must be the value its own write replaced, or, for a compare-swap that wrote
nothing, a value the target held that differs from the compare value. Completions come in WQE
order with the predicted status, ``wr_id`` and length, and a read or atomic completing with
status 0 must have every byte of its answer placed and answered. The response sequence is kept
apart from the request sequence in the fabric's loss accounting, so that a NAK of a response PSN
is explained only by a lost or refused response packet.

Every read or atomic request the fabric takes from a sender must match an outstanding WQE of its
connection and carry the ``len``, ``aux`` and operand bytes of the packet table in the
specification. Every response must name in ``aux`` the PSN of a request seen on the wire, come
from that request's peer connection, and carry the requester's ``lkey``, and packet ``k`` of a
read must carry ``loffset + k*P`` with the length, ``first`` and ``last`` that the responder's
maximum payload gives.

The rogue tests send read and atomic opcodes only as field drops.
In the inline tests every frame of an inline send is compared with the send as posted (opcode,
``first`` and ``last``, ``len``, ``imm`` in ``aux``, zero ``rkey`` and ``roffset``, nodes,
connections, PSN and payload), and each send must leave exactly once without ``retrans``. Every
instance has receive ring 0 with 256 slots of 64 bytes, handed over in a shuffled order and filled
with a pattern, reporting on CQ 1. Each received-send entry must come in PSN order for its
connection, carry the length and ``imm`` of the send, and name a slot that was free. The slot must
hold the payload with each byte written once and answered, and the rest of the slot untouched.

Unit testbenches
----------------

``qh_ctx``, ``qh_link``, ``qh_tpt``, ``qh_place``, ``qh_rel``, ``qh_reseq``, ``qh_resp`` and
``qh_host`` (with ``qh_cq``) have testbenches of their own in ``dv/unit``, each against a model of its unit's rules.
The list engine and the pending bitmap of ``qh_sq`` have one each (``sq_lists`` and ``sq_pending``).

The ``sq_lists`` testbench keeps the lists and the DRR ring as queues and follows the engine's
choice of operation at issue. It checks the destination and deficit of every visit against the
ring order, its head slot and connection against the list, and every freed slot against the
removed head. Inserts, finishes (30 % removals while the lists fill, 70 % after) and visits with up
to three in flight run for 80,000 cycles on 1, 2, 3, 8, 64 or 200 destinations, picked by the seed.
With few destinations, operations on one list meet in the pipeline at every distance. Before that
run the engine is reset 5,000 to 20,000 cycles into a fill, with its RAMs left as they are, and the
reference starts again from empty lists. An insert is presented in the first cycle after the
reset, and at least 1,000 visits must follow it.

The ``sq_pending`` testbench keeps the set of connections given to the bitmap and not yet taken.
Every connection a take returns must be in the set, ``pending_any`` must be high while the set is
not empty, and each of its 12 phases ends with a drain in which every connection must come back.
A phase starts with eight updates of one word two cycles apart with an update of another word
between them, the case where the RAM has not yet been written and the older forwarded write
supplies the word. Then unblocks, queued sets and takes run at random for 3,000 cycles on one to
four words out of eight, word 0 and word 1,023 among them. At the end the bitmap is reset four
times with one bit set in a word, and one more bit of that word is set after the reset. Only the
later bit may come back.

The ``qh_reseq`` testbench runs on every seed listed for it in ``dv/tests/cases/unit_seeds.list``.
Besides its random traffic with evictions, chains and a phase that keeps the record pool full, it
has directed cases for the acknowledgment timer and count, chain NAKs (missing, received and
backward predecessors, and a second loss while one NAK waits, whose NAK must follow the first),
the record pool at its limit, a
congestion mark with no progress after it, a mark on a path already in the acknowledgment being
sent, busy NAKs, and refills that land on each cycle around the acknowledgment builder's next
read.

Its response-sequence cases run on one entry that the random model leaves alone. They cover the
32-PSN window (new, received twice, last in the window, past it, before ``resp_epsn``, clears), a
lost response predecessor NAKed with ``nak_rsp``, response records released to ``qh_rel`` in PSN
order only once ``resp_epsn`` passes them, the progress event, the acknowledgment made due at once
by the last packet of a response with its pin kept until that acknowledgment is taken, the count
of ``min(ACK_COUNT, 16)``, 80 response packets placed without records passing the 64-record limit,
a response refused at that limit and NAKed with ``nak_rsp`` while the last place goes to the
response at ``resp_epsn``, start records of a read and of atomics (held at ``epsn``, and two reported out of order), closed
entries from ``qh_rel`` and from a fill with ``error`` set, and ``resp_epsn`` through gather and
fill. In the random traffic every acknowledgment is checked for ``rack`` and ``resp_epsn``, and
every busy NAK for ``rack`` clear and the ``nak_rsp`` it was given.

The ``qh_tpt`` testbench checks every answer against a translation written from "Translation and
protection" and "Remote checks", with random traffic on both ports, flushes, table changes and a
reset in mid-traffic. About one request in ten is check-only with a length of up to 2^24 - 1 bytes,
and about one in ten asks for alignment. Both flags are also set on the transmit port, which must
ignore them. Directed cases give the status from the specification: bounds over a 16 MB region at
exactly the last byte and one byte past it, a check-only request that must read the region entry
alone while every line of its page list returns an error, atomic positions that are not a multiple
of 8, alignment after bounds and after the right, and every one of the five rights against regions
that grant only one.

The ``qh_place`` testbench sends 3,000 packets in the commands ``qh_rx`` would send: writes of one
or two segments, zero-length writes, start records of reads and atomics, response packets, failed
responses without data and dropped frames, spread over the eight receive buffers. Each segment has
a 4 KB page of its own at a random offset. Host memory accepts bursts and beats at random rates and
answers B responses after 2 to 60 cycles, or 300 cycles for one burst in 50. At the end every byte
of every segment must hold its payload byte and no other byte may have been written, and the
bursts must number exactly as the rules of "Placement" give. Every packet but a dropped one must
be reported once, with the index, PSN, record, ``rsp_seq`` and ``hold`` of its command, and only
once every one of its B responses has been delivered. Frees must come in frame order per buffer with
the frame's flits. Receive rings are not exercised here, because the top-level tests cover them.

The ``qh_host`` testbench drives ``qh_cq`` through its real registers and AXI master, so we did not
give ``qh_cq`` a testbench of its own. It logs every write on the master with the cycles of its
AW, first W beat and B response. Its notification and statistics cases are below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - retry_mixed
     - A pinned connection whose path is dropped by the fabric, with a write at its head and
       writes, sends, inline sends, reads, a fetch-add and a zero-byte write with notification
       queued behind, and more posted after the failure. The head must complete with status 2,
       every later WQE with status 3, RETRY_EXCEEDED and CONN_ERROR must count one, ``DB_STATUS``
       must show no busy window afterwards, and ``CTX_CMD`` must drop the connection's cached copy.
   * - inline_imm
     - One fast-path inline send on each window with a notification value written to
       ``INLINE_IMM``, every other one losing its first copy. ``aux`` must hold the value on the
       first copy and on the resend, and the receive entry must report it.
   * - flood
     - ``LINK_MODE`` 0x10 leaves one link. Eight connection pairs, half sprayed, send zero-byte
       writes, 1-byte sends and 1-byte reads both ways while both hosts stall half their AW and W
       cycles and delay B. DROP_BUSY and every other drop counter must stay zero, nothing may be
       resent and no lost NAK may be sent.
   * - mode_cycle
     - Eight sprayed and eight pinned connection pairs stream both ways while ``LINK_MODE`` goes
       through widths 1, 2, 1, 0 twice. No frame may be dropped by any receive check, nothing may be
       resent, no lost NAK may be sent, and every change must send its markers.
   * - Case
     - What it checks
   * - unit register reset values
     - Every CQ, NQ and receive-ring register after reset, and again after an ``rst_n`` pulse in
       traffic.
   * - notification entries
     - An armed CQ posts once and disarms, two CQs share an NQ, entry content and phase across a
       wrap, a full NQ drops with ``OVF``, NQ_OVERFLOW, ``INT_STATUS`` and the error interrupt,
       and no write presented before the B response of the entry it reports.
   * - interrupt coalescing
     - The count fires at ``THRESH`` within 8 cycles, the timer between ``TIMER`` and
       ``TIMER + 40`` cycles from the oldest entry, a re-arm fires at once for waiting entries,
       ``TIMER`` 0 never fires, ``THRESH`` 0 counts as 1.
   * - notification queues under random traffic
     - Sixteen CQs on four NQs, random arming and re-arming, 400 entries from both producers.
       Each NQ entry sits at the next slot with the right content, the k-th entry of a CQ is
       presented only after k of its completion entries are written, and the k-th interrupt of an
       NQ only after k of its entries are written.
   * - simultaneous events
     - Nine units and two per-link sources raising one kind in the same cycle, then 400 cycles of
       random events on every source, against a count kept by the testbench.
   * - AXI4-Lite accesses across rst_n
     - A write of ``INT_DATA`` and a read of ``VERSION`` with both responses presented and the
       readies low while ``rst_n`` is low for 1 to 6 cycles, the same pair with ``rst_n`` low in
       the cycle after acceptance, and a write whose address comes before the pulse and its data
       after it. Every access must get exactly one response within 400 cycles, no presented
       response may fall before its handshake, and ``INT_DATA`` must read 0 afterwards. A later
       write must then take effect.

The ``qh_link`` testbench joins two instances through a channel with a common delay and a skew of
up to 16 cycles per lane. One run covers resets of either side and of both at once with round
trips of about 40, 100 and 300 cycles, the share of sprayed grants taken by a path with and
without congestion marks, and eight grouping changes under traffic through widths 1, 2 and 4
with a reset while striped. Every frame must arrive once, intact and in order per buffer, except
frames caught in a reset, and a credit model checks every data flit against the buffer it is
charged to.

The ``qh_rel`` testbench runs a random phase on four cache entries and then directed cases. Its
model follows the Reliability and Completions sections of the specification, and the directed
cases compare it with numbers worked by hand.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Case
     - Checked
   * - Random phase
     - Every answer to a message start, admission and chain request, every completion (status,
       order, WQE index), the gathered sender group including ``cwnd``, and pins. Lost NAKs on half
       the acknowledgments sent while packets are outstanding, and marks on an eighth. Every NAK
       resend names its PSN and the first PSN and WQE index of its message, in NAK order, and a
       NAK resend may be missing only if its PSN was acknowledged since. A third of the writes
       take two send-queue slots, as inline WQEs do, and some start must lie at least 10 slots past
       the next WQE to complete (the table allows 15). An admission taken in the cycle of a local
       error of its entry, or the next, may be answered by the window as if the error had not
       arrived, because the error waits in the design's queue.
   * - Lost NAKs
     - Six NAKs on three messages of three packets, one for an unsent PSN and one acknowledged by
       its own acknowledgment. Exactly the six expected resends, in order, with their first PSNs
       and WQE indices.
   * - One entry back to back
     - Pairs of operations on one entry 0 to 3 cycles apart, so that the second finds the first in
       each write register, in the RAM and in the entry flops: an acknowledgment that completes
       the head and a message start, two chains on one path (no chain, then distance 1) and an
       acknowledgment of the second, a lost NAK and an acknowledgment of its PSN (no resend when
       the acknowledgment follows in the next cycle, at most one otherwise), and a read
       acknowledged and answered (one completion).
   * - Refill
     - A lost NAK, then a fill of the entry with another connection 0 or 1 cycle later, while
       the resend pass still waits in its queue. The pass is dropped, so no resend leaves.
   * - Acknowledgment flood
     - An acknowledgment every cycle for one entry for 60 cycles, after a NAK and an
       acknowledgment for another. Its two completions and its resend leave during the flood.
   * - Window
     - The worked example of Congestion window and pacing, step by step.
   * - Pacing and window holds
     - A block at the first packet of a paced connection and one unblock between ``pace_gap`` and
       ``pace_gap + 160`` cycles after the last packet. A block when five PSNs are reserved against
       a window of four, kept with four outstanding and released with three.
   * - Timer
     - Each timer resend is ``una`` of the head message, between ``RETRY_TIMEOUT`` and
       ``RETRY_TIMEOUT + 160`` cycles after the last start. Progress restarts the count, and the
       retry limit comes after exactly ``RETRY_LIMIT`` resends.
   * - Retry later
     - The refused PSN is resent between ``BACKOFF`` and ``BACKOFF + 160`` cycles after the NAK, a
       second refusal while one waits is ignored, and a peer that refuses ``una`` every 250 cycles
       still reaches the retry limit after four timeouts.
   * - Reads and atomics in the random phase
     - Reads, fetch-adds and compare-swaps among the writes, one start in six fenced, answers for
       sent requests with error records now and then, answers that name no open request, response
       progress events and VC 1 chain requests. The model checks every start answer including
       the fence flag, every completion and every close of an entry against its moves to error.
   * - Six requests
     - Six reads and atomics are taken and the seventh refused, two writes fill the table and a
       third is refused, and a fenced write is refused with the fence flag. Acknowledged reads wait
       for their answers, in order, and an error record followed by the last record fails its
       read with status 4 and flushes the rest, with one close.
   * - Fence
     - A fenced write behind an open read is refused and blocks the connection, which is
       unblocked when the read completes, and the same write is then taken.
   * - Answer as acknowledgment
     - Answers naming a write or no message acknowledge nothing. An answer for a read acknowledges
       its PSN and the write before it.
   * - Request failures
     - An access NAK on a fetch-add completes it with status 1, and a read whose response held an
       error packet completes with status 1. Each flushes the next WQE and closes the entry once.
   * - VC 1 chains
     - Chain answers of both VCs on shared paths, and a lost NAK for a PSN only reached by a VC 1
       chain gives no resend.
   * - Read timer
     - An acknowledged, unanswered read is resent (its own PSN, first PSN and WQE index) between
       ``RETRY_TIMEOUT`` and ``RETRY_TIMEOUT + 160`` cycles after the acknowledgment, a progress
       event renews the timer and clears the count, and with ``RETRY_LIMIT`` 2 the read fails with
       status 2 after three resends.
   * - Timer in error
     - A write is sent and a fetch-add behind it fails locally. The write is resent once by the
       timer, and after its acknowledgment completes with status 0 and the fetch-add with 6.

The ``qh_resp`` testbench plays ``qh_rx``, ``qh_reseq``, ``qh_tx``, the requester and host
memory, and runs on every seed listed for it in ``dv/tests/cases/unit_seeds.list``. Its model
follows "Reads and atomics" of the specification. It gives every response its PSNs when the start
record is taken, keeps each line's atomics in start order with the value they must find, and
computes every packet's length, offsets and result itself. ``MAX_PAYLOAD`` and ``BACKOFF`` are
drawn per seed. The phases run in the order below, and each ends only when every request is
answered, acknowledged and its entry and pin are free.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Case
     - Checked
   * - Reads of many sizes
     - Eight connections, lengths 0, 1 to 16, ``P - 1`` to ``P + 1``, multiples of ``P``, up to
       20,000 and a few of 100 to 300 KB, arriving a little out of PSN order and behind holes.
       Every packet's PSN, flags, length, source and sink offsets, request PSN and connection
       fields, and the 32-PSN window against the acknowledgments sent.
   * - Admission
     - 31 reads behind holes are taken, the 32nd is refused unless at ``epsn``, two requests at
       ``epsn`` are refused and queued, and as entries are freed the queued connections take them
       in order while other requests, at ``epsn`` or not, are refused.
   * - Waiter expiry
     - With one entry free and two waiters, a request at ``epsn`` of another connection is refused,
       and taken once ``4 * BACKOFF`` cycles have passed since the waiters' last refusal.
   * - Waiter order
     - Every entry is taken and two connections queue, the older one refused again halfway. When
       an entry frees after the younger waiter has expired, a request at ``epsn`` of a third
       connection and the younger waiter are refused, and the older waiter takes the entry.
   * - Retry-later resend
     - A response that its requester refuses with one retry-later NAK must be resent within
       ``BACKOFF`` + 32 cycles of that NAK.
   * - Atomics
     - Sixteen connections of fetch-adds and compare-swaps on three hot lines and 21 others, half
       the compare-swaps set to match. No second read of a line while one is open, every line's
       atomics in start order, the written word and strobe, every result, and every host word at
       the end against the model.
   * - Mixed with faults
     - 24 connections of reads and atomics with 6 % of packets lost and 4 % refused with retry
       later at the requester, random back-pressure on jobs, AR, AW, W and placed reports, host
       latency of 20 to 300 cycles, AXI error responses and failed jobs. Every resend follows a
       NAK of its PSN (one per NAK) and repeats the packet exactly, with the original result of
       an atomic. A retry-later resend comes at least ``BACKOFF`` cycles after its NAK, and the
       packets of a response after a failure or an atomic's AXI error are error packets.
   * - Timer
     - NAKs off and 15 % loss, so only ``RETRY_TIMEOUT`` recovers. No timer resend comes earlier
       than ``RETRY_TIMEOUT`` after the packet was handed out and after the last progress.
   * - Retry limit
     - A connection whose requester receives nothing, with ``RETRY_LIMIT`` 2. Exactly two timer
       resends, one RETRY_EXCEEDED, no more jobs, and every entry and pin freed: a started read,
       an atomic waiting on a line behind another connection's slow atomic (it never runs and the
       atomic queued behind it does), and a read held behind a hole until after the drain.
   * - End of run
     - ``resp_psn`` of every connection and of idle entries filled during traffic, read back by
       gathers. One dirty mark per start. Every pin released.

Planned tests
-------------

These cases come from the design reviews and from the protocol models. They wait for features that
are not built yet, and the rule each one checks is in the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Case
     - Stimulus
     - Expected
   * - Reads in both directions
     - Two instances share 32 connections, each side posts two reads per connection, and the
       responders are full after the first 32.
     - Every read completes, with no retry-limit error.
   * - Ring full of sends that cannot complete
     - A ring with 10 free slots, two connections post six sends each, and the first send of each
       is lost.
     - Both connections complete once the lost sends are repeated.
   * - Atomic after a lost write
     - A write of 5 to a location, then a fetch-add of 1 on a sprayed connection, and the write is
       lost once.
     - The fetch-add returns 5 and the location ends as 6.
   * - Read held behind a write
     - A write of two packets and a read of the same buffer, with the second write packet delayed.
     - The read returns the written data.
   * - Reserved responder entry
     - One free responder entry, and a write, a read and an atomic on one connection with the
       atomic arriving first.
     - The atomic is refused with retry later, everything completes.
   * - Timer through refusals
     - A lost write packet below a read that is refused repeatedly.
     - The lost packet is resent and everything completes.
   * - Parked record across eviction
     - A write with notification placed above a hole, the context evicted, then the hole filled.
     - One notification, for the right connection, after the hole is filled.
   * - Responses in a full set
     - Six connections of one set with reads outstanding from both ends.
     - All reads complete.
   * - Check after an advance
     - Placed reports for the cumulative point and the next PSN back to back, then a check of the
       PSN 255 beyond them.
     - The check answers new, not out of window.

Reads and atomics
~~~~~~~~~~~~~~~~~

Of the cases above, reads in both directions, the atomic after a lost write and responses in a
full set now run as ``read_both_ways``, ``atomic_after_lost_write`` and ``read_shared_set``, and
``read_33``, ``atomic_dup``, ``read_prot`` and ``fetch_add_line`` cover parts of
``resp_33_reads``, ``resp_dup_atomic``, ``resp_remote_faults``, ``resp_local_fault`` and
``resp_atomic_hot_line``. The rest of this section is still planned.

These top-level tests are planned for the responder and the requester's reads and atomics. The
reads and atomics cases above become ``resp_bidir_32`` (reads in both directions),
``resp_atomic_after_lost_write``, ``resp_read_after_write``, ``resp_reserved_entry``,
``resp_timer_through_refusals`` and ``resp_fourth_way`` (responses in a full set). Expected data
comes from the reference model, which applies each atomic once, in the order the specification
allows, and predicts every byte of every local buffer.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Stimulus
     - Expected
   * - resp_read_basic
     - Reads of 0, 1, 4,096, 10,000 bytes and 1 MB at random alignments in both directions, with
       ``MAX_PAYLOAD`` 8 at one end and 12 at the other.
     - Every local buffer matches the remote bytes, status 0, completions in WQE order.
   * - resp_atomic_basic
     - Fetch-adds, and compare-swaps that match and that do not, at random 8-byte aligned
       addresses.
     - The original values land at ``lkey``, memory ends as the model says, a mismatch writes
       nothing.
   * - resp_atomic_hot_line
     - 32 connections each send 20 fetch-adds of 1 to one counter, host latency 100 to 400, and
       ``RETRY_TIMEOUT`` 8,192 as the specification requires for 32 connections on one line.
     - The counter ends 640 higher and the 640 returned values are each start value plus 0 to
       639, once each. Every WQE completes with status 0, and the responder counts no
       TX_RETRANS.
   * - resp_33_reads
     - 33 one-packet reads from 33 connections reach an idle responder together, each at its
       connection's ``epsn``.
     - 32 are taken and one is refused with retry later, and all 33 complete with status 0.
   * - resp_dup_atomic
     - A fetch-add whose response is dropped once, and another whose request acknowledgment is
       dropped so that the request is resent.
     - Each result is placed once and each add applied once.
   * - resp_remote_faults
     - One read or atomic per remote check (key, domain, read right, atomic right, bounds,
       alignment, AXI error on the region entry), each followed by a write.
     - Status 1 on the faulting WQE, status 3 after it, nothing written at the responder.
   * - resp_local_fault
     - A read into a region without the local-write right.
     - Status 4, nothing placed, no NAK sent.
   * - resp_error_packet
     - An AXI error on the responder's payload read of the second packet of a 3-packet read.
     - Status 1, the first packet placed, nothing placed for the second and third.
   * - resp_resend_fails
     - A 40-packet read with host latency 300 to 900 at the responder. The first copy of packet 1
       is dropped, and its source page answers SLVERR from then on, so the resend fails while
       later packets still read their payload.
     - Status 1, packet 0 placed, and no packet after 1 leaves with data once the error packet
       of packet 1 has left. Some later packet must leave after that error packet, or the case
       was not reached.
   * - resp_resend_after_failure
     - Four 10-packet reads of one source whose packet 6 fails its first burst, host latency 200
       to 800, and the first copies of packets 2 and 4 dropped on every connection.
     - Status 1 on all four. No error packet before packet 6's, and no resend with data after it.
       At least one resend of packet 2 or 4 must leave after packet 6 or a later one first left.
   * - resp_fence
     - A fetch-add and then a write of the same 8 bytes with ``fence``, a read and then a
       fenced write of its source, and a read into a local buffer and then a fenced write from
       that buffer.
     - The write lands after the atomic, the read returns the old data, and the last write
       sends the data the read placed.
   * - resp_record_pool
     - The record pool held at 63 by notifications above holes, then reads that are not at
       their ``epsn``, then the holes filled and 32 reads sent at once.
     - The early reads are refused with retry later and complete later, and all 32 entries take
       the last batch.
   * - resp_evict_after_read
     - One-packet reads on connections of one set while other connections of that set force
       evictions.
     - Every read completes with counters TIMEOUT and TX_RETRANS at zero on both ends.
   * - resp_reset_responder
     - ``rst_n`` of the responder after it has run fetch-adds whose responses are still in
       flight, then the restart procedure of the specification.
     - Each add is applied at most once, and each fetch-add WQE completes with status 0 or 2.
   * - resp_reset_requester
     - ``rst_n`` of the requester with 1 MB reads outstanding, then the restart procedure.
     - No byte of the old local buffers is written after the reset.
   * - resp_long_read
     - ``ACK_COUNT`` 64 and one 1 MB read.
     - It completes in less than twice the cycles of the same read with ``ACK_COUNT`` 8.
   * - resp_reads_under_writes
     - The throughput stream of 16 writing connections plus reads of 64 KB on 4 other
       connections.
     - Every read completes with status 0, and the write throughput is reported.
   * - resp_dead_path
     - A pinned connection whose path drops everything from the responder, with a read at its
       head, a running atomic and a read waiting for a hole, then 32 reads on other
       connections.
     - The three WQEs complete with status 2 and the connection moves to error, and all 32 later
       reads are taken at once.
   * - resp_many_small_reads
     - 8 connections each keep 6 one-byte reads outstanding for 20,000 cycles.
     - Every read completes with status 0.
   * - resp_atomic_write_stall
     - 16 fetch-adds to 16 lines at once, with the host returning reads after 100 cycles and
       holding AW ready low for 2,000 cycles.
     - Every add is applied once and every original value is returned. ``m_axi_rready`` stays
       high.
   * - resp_atomic_axi_error
     - A fetch-add whose line read gets SLVERR and a compare-swap whose write gets SLVERR, each
       with a fetch-add of another connection to the same line behind it.
     - Status 1 for the two failed WQEs, the first location unchanged by its failed atomic, and
       both later fetch-adds return the memory's value and complete with status 0.
   * - resp_dead_path_line
     - Fetch-adds of connections 1, 2 and 3 to one line in that order. The host holds connection
       1's read for 40,000 cycles, and connection 2 has a read at its head whose responses are
       all dropped.
     - Connection 2 reaches its response retry limit and its fetch-add is never applied.
       Connection 3's fetch-add runs after connection 1's, and the counter moves by exactly those
       two adds.
   * - resp_local_fault_pool
     - The requester's record pool held full by notifications above holes, then a sprayed
       4-packet read into a region of 8 KB, so that packets 2 and 3 fail the local check, then
       the holes filled.
     - The read completes with status 4, nothing is written outside the region, and each
       notification is reported once.
   * - resp_fence_stall
     - The throughput stream on 15 connections, and on a 16th a 1 MB read followed by a write with
       ``fence``.
     - The fenced write starts only after the read completes, and the other connections place
       data throughout the read with no gap longer than 2,000 cycles.
   * - resp_pool_full_requester
     - The requester's record pool held at 63 by notifications above holes for 40,000 cycles, and
       a 2-packet read whose first response packet is dropped once.
     - The read completes with status 0 before the holes are filled.
   * - resp_reads_behind_hole
     - A connection whose response sequence has passed 1,000, then a write that is lost once and
       four reads after it, all taken by the responder before the write is resent.
     - All four reads complete with status 0, and the responder counts no TX_RETRANS.
   * - resp_resend_after_free
     - A one-packet read whose response acknowledgment is dropped. When the responder's timer
       resends, writes start from the responder's side, the host holds the resend's payload
       read for 1,000 cycles and answers SLVERR, and a new read arrives for the freed entry.
     - The new read completes with status 0 and its data matches.

Cover points for reads and atomics, collected by the testbench from ``qh_resp`` and its peers:

* a request taken into the last free entry with the ``epsn`` flag set, and one refused with it
  clear
* a start record released as it is parked
* an atomic entering its line chain in the cycle its tail is released
* a draining atomic passing through its line chain without touching memory
* an atomic holding its slot while no write ID is free
* a freed entry kept for a queued connection while another request is refused
* a response packet placed with a record of status 4
* an entry whose acknowledgment arrives while one of its jobs is still in ``qh_tx``
* an atomic waiting on its line, and two atomics of one connection to one line started by one
  advance
* a compare-swap that does not match
* a response NAKed as lost, one NAKed with retry later, and a lost NAK ignored during backoff
* a response resent by the timer, and the response retry limit reached with an entry in each of
  the draining cases
* an acknowledgment and a start of one connection in the same cycle
* a gather in the cycle of a start read
* a response window shut at 32 PSNs
* a requester timer resend with every request PSN acknowledged
* a message start refused for a fence
* a responder pin on the fourth way of a set while ``qh_sq`` is answered busy
* an error packet before the last packet of a response
* an answer that acknowledges a request before the acknowledgment that covers it arrives
