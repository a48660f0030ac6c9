Test plan
=========

Every test runs from ``make test`` with assertions on, from random initial state, and with the
four invariant checkers of the testbench active: each payload byte placed exactly once at its
translated address and nowhere else, completions in order and only after their bytes, no flit
without a credit, and every request resolved before the cycle watchdog. Expected values come from
the reference model in ``dv/model`` and from zlib for CRCs.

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
   * - axi_backpressure
     - The random stream with stalls on every AXI channel of both host memories.
   * - prot_fault
     - Protection faults on the first, a middle and the last packet of a message, with status 1 on
       the faulting message and status 3 on the later ones.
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
       cycle after reset. The host memory is not reset.
   * - throughput, loss_throughput
     - The throughput measurement of the specification, without and with loss.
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
       twice that and above it.
   * - pacing
     - A pinned connection with ``pace_gap`` 600 and an unpaced one, both sending 1 KB packets.
       Frame ends of the paced connection must be at least 584 cycles apart (16 cycles allow for
       control flits inside a frame), and the unpaced one must show shorter gaps.
   * - loss_ratio
     - 16 sprayed connections write 1,024 packets of 4 KB at 3 % drops and 0.3 % corruption. At
       least 20 packets must be lost, and the packets resent at most twice the packets lost.
   * - loss_perf (``make perf``)
     - The loss target: about 30,000 packets of 4 KB at 1 in 1,000 dropped and 1 in 10,000
       corrupted, at least 20 lost, at least 150 Gb/s and at most 2 resent per lost packet.

Every loss test also checks that each fault rule of the fabric acted as often as asked, that
every held frame was released by its retransmission, and that every lost packet of a message
that completed was resent. The fabric counts drops, corruptions and resends itself, so the
resent-to-lost ratio never comes from the design. A NAK for loss that names a packet which the
fabric did not lose and no retry-later NAK named can only come from a frame the receiver dropped
as busy, so the count of such NAKs must not exceed DROP_BUSY of both nodes.

Unit testbenches
----------------

``qh_ctx``, ``qh_link``, ``qh_tpt``, ``qh_rel``, ``qh_reseq`` and ``qh_host`` (with ``qh_cq``) have
testbenches of their own in ``dv/unit``, each against a model of its unit's rules.

The ``qh_reseq`` testbench runs on every seed listed for it in ``dv/tests/cases/unit_seeds.list``.
Besides its random traffic with evictions, chains and a phase that keeps the record pool full, it
has directed cases for the acknowledgment timer and count, chain NAKs (missing, received and
backward predecessors, and a second loss while one NAK waits), the record pool at its limit, a
congestion mark with no progress after it, and busy NAKs.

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
