Design review
=============

The architecture plan was reviewed before design work by reviewers who had only the requirements
and the plan, and a second review later worked further cases through it. Each row below is a case
that failed on the plan, what was changed, and the test or run that covers it. A row whose
coverage is still missing says so.

Severity is critical for data loss, corruption or a hang, major for a missed target or unbounded
extra traffic, and minor for a budget or definition fault.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Connections of one context set send in both directions. Sender pins fill all four ways on both sides, every arriving packet finds its set busy, no acknowledgment is placed and every connection runs out of retries.
     - critical
     - Long pins hold at most three ways of a set, and a fourth long lookup answers busy. One way is always left for short receive pins.
     - top-level test shared_set
   * - 2
     - A read followed by a write on one connection. The write is acknowledged first and the read's completion, sent by qh_reseq to qh_cq, is never seen by qh_rel, so completions leave send-queue order.
     - critical
     - Responses carry the request PSN. qh_reseq reports each completed response message to qh_rel, which alone writes send-queue completions.
     - not covered, reads are not built
   * - 3
     - A send finds its ring full after its PSN was marked. The resend is dropped as a duplicate and the connection stalls until its retry limit.
     - critical
     - A unit that refuses a packet with retry later after the mark clears it through qh_reseq.
     - not covered, sends are not built
   * - 4
     - A window cut leaves staging full of packets beyond the new window, and the resend of the oldest packet finds no room.
     - critical
     - Admission to staging checks the window, an admitted packet may leave after a cut, and one maximum packet of staging is kept for retransmissions.
     - qh_rel unit test (admission). Window cuts are not built.
   * - 5
     - With paths of unequal delay, NAKing the lowest hole on every retransmission NAKs packets still in flight, and resends grow without bound.
     - major
     - Rule removed. Retransmissions are chained like new packets with a signed distance, and double losses on one path fall to the timer.
     - qh_rel unit test (chain distances), qh_reseq unit test (chain NAKs at the receiver), top-level tests lost_nak, two_losses_one_path and loss_ratio (resent-to-lost ratio at most 2, with unequal path delays)
   * - 6
     - One side resets while the other holds part of a frame from it, and the cumulative credit counts no longer share a start.
     - critical
     - Initialisation handshake after reset. The peer drops its partial frame and restarts its counts, and no data moves before fresh credit.
     - qh_link unit test, top-level test reset_mid
   * - 7
     - Both ends post eight reads on one connection and both message tables fill with reads waiting for responses that need entries on the other side.
     - critical
     - Requests take at most six of the eight message-table entries.
     - qh_rel unit test (refusal past six requests)
   * - 8
     - Two 4,144-byte frames need 518 flits of a 512-flit buffer, so under whole-packet credit every frame waits a credit round trip and four links reach about 189 Gb/s.
     - critical
     - A flit needs a credit and a frame may pause between flits.
     - qh_link unit test (credit count), top-level test throughput
   * - 9
     - Translation after the CRC puts a page walk of 100 to 400 cycles inside the credit loop.
     - major
     - Lookup and translation start from the header and are used after the CRC passes. A walk fills all eight page addresses of its line.
     - qh_tpt unit test (hit under walk), top-level test throughput
   * - 10
     - Counting inline latency from the first data write gives 38 cycles or more.
     - minor
     - Latency is counted from the W handshake of the doorbell write that ends the inline sequence.
     - not covered, the inline data path is not built
   * - 11
     - 32 KB of staging is about 90 % full at 190 Gb/s, leaving ready packets little time to wait for a path.
     - minor
     - Staging raised to 36 KB.
     - top-level test throughput (target missed, see the README)
   * - 12
     - The SRAM table lacked the DRR ring, message kinds and prefetch slots.
     - minor
     - Table completed, 1,508,352 bits.
     - not covered yet, synthesis is not set up

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Reads in both directions on 32 shared connections, two reads each. The second reads are refused with retry later. Responses in the same PSN space cannot be acknowledged past the refused request, so neither responder frees an entry and every read fails at the retry limit.
     - critical
     - Responses take PSNs from a sequence of their own with its own window and cumulative acknowledgment.
     - rule in the specification, reads are not built
   * - R2
     - A receive ring fills with sends that cannot complete because an earlier send of each connection was lost. The lost sends are then refused for ever.
     - critical
     - The ring's last free slot is kept for a send at its connection's cumulative point, and software returns slots in any order.
     - rule in the specification, sends are not built
   * - R3
     - A fetch-add overtakes an earlier write to the same location that was lost, so the location ends with the wrong value.
     - critical
     - A read or atomic runs only when every earlier PSN of its connection is placed.
     - rule in the specification, atomics are not built
   * - R4
     - A context with a parked completion record is evicted while its window has a hole, and the record is lost or reported for the entry's new connection.
     - critical
     - Records are tagged with connection and PSN and kept through eviction. A nearly full pool is meant to refuse out-of-order packets that need a record.
     - qh_reseq keeps records by connection and PSN and refuses out-of-order record packets with one record left (qh_reseq unit test). Top-level test eviction_holes evicts windows with holes and writes with notification above them.
   * - R5
     - Six connections of one set with reads outstanding from both ends. Three long pins per node fill the limit and no response can take a pin, so all reads fail.
     - critical
     - A response may take the fourth way, and new work on that connection waits until the response is acknowledged.
     - rule in the specification, responses are not built
   * - R6
     - An rst_n pulse in mid-burst leaves an AXI write burst open at the interconnect, and the next write's data lands at the old address.
     - critical
     - An AXI shim reset only at power-on completes open bursts with zero strobes and drops old responses.
     - qh_host unit test (rst_n in mid-burst), top-level test reset_mid
