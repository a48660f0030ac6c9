Test plan
=========

Every test runs from ``make test`` with assertions on, from random initial state, and with the
four invariant checkers of the testbench active: each payload byte placed exactly once at its
translated address and nowhere else, completions in order and only after their bytes (a send
completion carrying the ``wr_id`` and length that were posted), no flit without a credit, and every request resolved before the cycle watchdog. Expected values come from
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
       frame, the read, send and atomic opcodes, responses and acknowledgments that break the
       field rules, a wrong source node, the window edge, an old duplicate and five translation
       faults (no right, wrong domain, invalid region, out of bounds, missing entry) on links 1
       and 3 while honest writes run on paths 0 and 2. Each counter must move by exactly its
       frames, every access fault must bring one access NAK and no other NAK may be sent.
   * - throughput_striped
     - The throughput measurement with ``LINK_MODE`` set to one path of four links (0x12) and 16
       connections pinned to it. The figure is printed, and only the placed bytes are checked.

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
