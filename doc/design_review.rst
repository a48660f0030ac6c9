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
     - qh_rel unit test (chain distances), qh_reseq unit test (chain NAKs at the receiver).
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
     - qh_reseq keeps records by connection and PSN and refuses out-of-order record packets with one record left (qh_reseq unit test). Eviction with a parked record has no test yet.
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

Responder review
----------------

The responder design was reviewed before its RTL by working the cases below through it. Each row
is a case that failed on the design as first written. The SRAM figures and the AXI caps of the
design were recomputed and held, with 17,952 bits left under the limit. None of the tests named
here exists yet.

.. list-table::
   :header-rows: 1
   :widths: 42 8 32 18

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The record pool holds 63 notification records above holes when a read arrives that is not at its connection's ``epsn``. The check does not count it as a record packet, the read takes an entry, its start record finds no free record and is dropped, and the entry never starts. The read fails at the requester's retry limit and the entry is never freed.
     - critical
     - Reads and atomics are record packets at the sequence check, so the pool limit refuses them with retry later before they take an entry.
     - planned: resp_record_pool
   * - A one-packet read completes at the responder, the requester acknowledges the response at once and the responder frees its entry and pin. A retried read of another connection of that set evicts the context before the coalesced acknowledgment of the request PSN is built, so the requester waits ``RETRY_TIMEOUT`` and resends the read to learn that it was received.
     - major
     - An answered read or atomic acknowledges its request PSN and every earlier one, because the responder runs it only after they are placed.
     - planned: resp_evict_after_read
   * - The requester completes a read and releases its pin. Its context is evicted before the due response acknowledgment is built, the flag is lost, and the responder keeps its entry and the fourth way of its set until its own timer resends, 4,096 cycles later.
     - major
     - ``qh_reseq`` holds a short pin on an entry while a response acknowledgment is due.
     - planned: resp_evict_after_read
   * - The responder is reset after running a fetch-add at PSN 10 of a connection created at PSN 0. The requester's timer resends the request, the responder fetches the record from host memory with ``epsn`` 0 and takes PSN 10 as new. It holds an entry and a pin for ever waiting for PSNs 0 to 9, and with the atomic at PSN 0 it would add a second time.
     - critical
     - Read and atomic requests are dropped while ``CTRL.enable`` is clear, which it is after ``rst_n`` until software has rewritten the records on both ends.
     - planned: resp_reset_responder
   * - The requester is reset with a read outstanding. The responder resends response packets, the requester refetches a stale record whose ``resp_epsn`` puts them in the window, and they are placed through the old ``lkey`` into a buffer that software may have reused.
     - critical
     - Read and atomic responses are dropped too while ``CTRL.enable`` is clear.
     - planned: resp_reset_requester
   * - ``ACK_COUNT`` is 64 and a read of 1 MB is outstanding. The requester acknowledges responses by count only after 64 PSNs, so the 32-PSN response window closes and the read moves 32 packets per timed acknowledgment, 256 to 512 cycles each.
     - major
     - The response window counts its advance against ``min(ACK_COUNT, 16)``.
     - planned: resp_long_read
   * - Six connections of one set, three with long pins on the responder's side. A 1 MB read on a fourth connection holds the remaining way for about 17,700 cycles, so writes and reads of the other two connections are refused with retry later for that time and, with a few such reads queued, reach their retry limit with no packet lost.
     - major
     - None in the design. A response needs its cache entry for its chain state and acknowledgments. The specification states the limit and how to set ``RETRY_TIMEOUT`` for it.
     - planned: resp_fourth_way
   * - Write traffic at full rate keeps the intake of ``qh_tx`` busy. With no rule for sharing packet slots, response jobs may wait behind it indefinitely, and a read fails at the requester's retry limit.
     - major
     - Response jobs and the intake take free packet slots in turn.
     - planned: resp_reads_under_writes
   * - Fetch-adds to one counter from two connections. The first finishes its write and waits for its response to be acknowledged, still holding ``line_tail``. The second becomes ready, chooses the first as the atomic to wait on, and is never released, because the first's write response has already come back.
     - critical
     - An atomic gives up ``line_tail`` in the cycle its write (or its read, if it writes nothing) completes.
     - planned: resp_atomic_hot_line
   * - A connection's head response reaches the responder's retry limit while a later atomic of the connection has its AXI read open and a later read is still waiting for a hole. Both entries are freed at once. The atomic's read data returns to an entry that was given to another request, and the parked start record of the read later starts whatever request then holds its entry number.
     - critical
     - At the retry limit entries go to draining and are freed only once nothing of them is outstanding: after the last AXI response of a running atomic, and on the arrival of the start record of one not yet started.
     - planned: resp_dead_path
   * - An acknowledgment that frees the last live entry of a connection is applied in the cycle a new entry of that connection starts. The new entry copies the old ``una``, 32 or more below its ``first``, so its window is shut, it hands out no packet, no acknowledgment or timer can open it, and the read never completes.
     - critical
     - The ``una`` written by an acknowledgment in that cycle is bypassed into the copy.
     - planned: resp_many_small_reads
