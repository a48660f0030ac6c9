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
     - top-level test read_then_write (64 KB reads followed by short writes on one connection, whose completions the scoreboard checks in WQE order)
   * - 3
     - A send finds its ring full after its PSN was marked. The resend is dropped as a duplicate and the connection stalls until its retry limit.
     - critical
     - A unit that refuses a packet with retry later after the mark clears it through qh_reseq.
     - top-level tests ring_full (refusals on a ring of 8 slots, every send lands) and ring_last_slot
   * - 4
     - A window cut leaves staging full of packets beyond the new window, and the resend of the oldest packet finds no room.
     - critical
     - Admission to staging checks the window, an admitted packet may leave after a cut, and one maximum packet of staging is kept for retransmissions.
     - qh_rel unit test (admission, window cuts), top-level test cwnd_marks
   * - 5
     - With paths of unequal delay, NAKing the lowest hole on every retransmission NAKs packets still in flight, and resends grow without bound.
     - major
     - Rule removed. Retransmissions are chained like new packets with a signed distance, and double losses on one path fall to the timer.
     - qh_rel unit test (chain distances), qh_reseq unit test (chain NAKs at the receiver), top-level tests lost_nak, two_losses_one_path and loss_ratio (resent-to-lost ratio at most 2, with unequal path delays).
   * - 6
     - One side resets while the other holds part of a frame from it, and the cumulative credit counts no longer share a start.
     - critical
     - Initialisation handshake after reset. The peer drops its partial frame and restarts its counts, and no data moves before fresh credit.
     - qh_link unit test, top-level tests reset_mid and reset_one
   * - 7
     - Both ends post eight reads on one connection and both message tables fill with reads waiting for responses that need entries on the other side.
     - critical
     - Requests take at most six of the eight message-table entries.
     - qh_rel unit test (refusal past six requests)
   * - 8
     - Two 4,144-byte frames need 518 flits of a 512-flit buffer, so under whole-packet credit every frame waits a credit round trip and four links reach about 189 Gb/s.
     - critical
     - A flit needs a credit and a frame may pause between flits.
     - qh_link unit test (credit count), top-level tests throughput and four_node (no flit without credit on any link of four instances)
   * - 9
     - Translation after the CRC puts a page walk of 100 to 400 cycles inside the credit loop.
     - major
     - Lookup and translation start from the header and are used after the CRC passes. A walk fills all eight page addresses of its line.
     - qh_tpt unit test (hit under walk), top-level test throughput
   * - 10
     - Counting inline latency from the first data write gives 38 cycles or more.
     - minor
     - Latency is counted from the W handshake of the doorbell write that ends the inline sequence.
     - top-level tests inline_latency (counted from the W handshake of ``INLINE_DB``, failing above 30 cycles) and inline_fast_path
   * - 11
     - 32 KB of staging is about 90 % full at 190 Gb/s, leaving ready packets little time to wait for a path.
     - minor
     - Staging raised to 36 KB.
     - top-level test throughput (target missed, see the README)
   * - 12
     - The SRAM table lacked the DRR ring, message kinds and prefetch slots.
     - minor
     - Table completed, 1,508,352 bits.
     - make synth RAM macro table, which counts 2,007,040 bits of macros, over the limit (see the README)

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
     - top-level test read_both_ways (two reads each way on 32 connections, 64 requests against 32 responder entries at each end)
   * - R2
     - A receive ring fills with sends that cannot complete because an earlier send of each connection was lost. The lost sends are then refused for ever.
     - critical
     - The ring's last free slot is kept for a send at its connection's cumulative point, and software returns slots in any order.
     - top-level tests ring_last_slot (a lost send at the head of a ring takes the kept slot) and send_three_to_one
   * - R3
     - A fetch-add overtakes an earlier write to the same location that was lost, so the location ends with the wrong value.
     - critical
     - A read or atomic runs only when every earlier PSN of its connection is placed.
     - top-level test atomic_after_lost_write (an 8-byte write dropped once, then a fetch-add to it on a sprayed connection, and the result and the location checked)
   * - R4
     - A context with a parked completion record is evicted while its window has a hole, and the record is lost or reported for the entry's new connection.
     - critical
     - Records are tagged with connection and PSN and kept through eviction. A nearly full pool is meant to refuse out-of-order packets that need a record.
     - qh_reseq unit test (records kept by connection and PSN, out-of-order record packets refused with one record left), top-level test eviction_holes (writes with notification above holes in windows that are evicted).
   * - R5
     - Six connections of one set with reads outstanding from both ends. Three long pins per node fill the limit and no response can take a pin, so all reads fail.
     - critical
     - A response may take the fourth way, and new work on that connection waits until the response is acknowledged.
     - top-level test read_shared_set (six connections of one set with reads and writes outstanding from both ends)
   * - R6
     - An rst_n pulse in mid-burst leaves an AXI write burst open at the interconnect, and the next write's data lands at the old address.
     - critical
     - An AXI shim reset only at power-on completes open bursts with zero strobes and drops old responses.
     - qh_host unit test (rst_n in mid-burst), top-level test reset_mid

Responder review
----------------

The responder design was reviewed before its RTL by working the cases below through it. Each row
is a case that failed on the design as first written. The SRAM figures and the AXI caps of the
design were recomputed and held, with 13,440 bits left under the limit once the fixes below are
in.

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
     - top-level test resp_record_pool
   * - A one-packet read completes at the responder, the requester acknowledges the response at once and the responder frees its entry and pin. A retried read of another connection of that set evicts the context before the coalesced acknowledgment of the request PSN is built, so the requester waits ``RETRY_TIMEOUT`` and resends the read to learn that it was received.
     - major
     - An answered read or atomic acknowledges its request PSN and every earlier one, because the responder runs it only after they are placed.
     - rel unit testbench (Answer as acknowledgment: an answer for a read acknowledges its PSN and the write before it). No top-level test forces the eviction.
   * - The requester completes a read and releases its pin. Its context is evicted before the due response acknowledgment is built, the flag is lost, and the responder keeps its entry and the fourth way of its set until its own timer resends, 4,096 cycles later.
     - major
     - ``qh_reseq`` holds a short pin on an entry while a response acknowledgment is due.
     - reseq unit testbench (the acknowledgment made due by the last packet of a response keeps its pin until it is taken). No top-level test forces the eviction.
   * - The responder is reset after running a fetch-add at PSN 10 of a connection created at PSN 0. The requester's timer resends the request, the responder fetches the record from host memory with ``epsn`` 0 and takes PSN 10 as new. It holds an entry and a pin for ever waiting for PSNs 0 to 9, and with the atomic at PSN 0 it would add a second time.
     - critical
     - Read and atomic requests are dropped while ``CTRL.enable`` is clear, which it is after ``rst_n`` until software has rewritten the records on both ends.
     - top-level test resp_reset_responder
   * - The requester is reset with a read outstanding. The responder resends response packets, the requester refetches a stale record whose ``resp_epsn`` puts them in the window, and they are placed through the old ``lkey`` into a buffer that software may have reused.
     - critical
     - Read and atomic responses are dropped too while ``CTRL.enable`` is clear.
     - top-level test resp_reset_requester
   * - ``ACK_COUNT`` is 64 and a read of 1 MB is outstanding. The requester acknowledges responses by count only after 64 PSNs, so the 32-PSN response window closes and the read moves 32 packets per timed acknowledgment, 256 to 512 cycles each.
     - major
     - The response window counts its advance against ``min(ACK_COUNT, 16)``.
     - reseq unit testbench (the 16-PSN count), top-level test resp_long_read
   * - Six connections of one set, three with long pins on the responder's side. A 1 MB read on a fourth connection holds the remaining way for about 17,700 cycles, so writes and reads of the other two connections are refused with retry later for that time and, with a few such reads queued, reach their retry limit with no packet lost.
     - major
     - None in the design. A response needs its cache entry for its chain state and acknowledgments. The specification states the limit and how to set ``RETRY_TIMEOUT`` for it.
     - read_shared_set
   * - Write traffic at full rate keeps the intake of ``qh_tx`` busy. With no rule for sharing packet slots, response jobs may wait behind it indefinitely, and a read fails at the requester's retry limit.
     - major
     - Response jobs and the intake take free packet slots in turn.
     - top-level test resp_reads_under_writes
   * - Fetch-adds to one counter from two connections. The first finishes its write and waits for its response to be acknowledged, still holding ``line_tail``. The second becomes ready, chooses the first as the atomic to wait on, and is never released, because the first's write response has already come back.
     - critical
     - An atomic gives up ``line_tail`` in the cycle its write (or its read, if it writes nothing) completes.
     - resp unit testbench (Atomics), top-level tests fetch_add_line and cmp_swap_race
   * - A connection's head response reaches the responder's retry limit while a later atomic of the connection has its AXI read open and a later read is still waiting for a hole. Both entries are freed at once. The atomic's read data returns to an entry that was given to another request, and the parked start record of the read later starts whatever request then holds its entry number.
     - critical
     - At the retry limit entries go to draining and are freed only once nothing of them is outstanding: after the last AXI response of a running atomic, and on the arrival of the start record of one not yet started.
     - resp unit testbench (Retry limit: a started read, an atomic waiting on its line and a read held behind a hole are drained, and every entry and pin is freed). No test holds an atomic's AXI read open at the limit.
   * - An acknowledgment that frees the last live entry of a connection is applied in the cycle a new entry of that connection starts. The new entry copies the old ``una``, 32 or more below its ``first``, so its window is shut, it hands out no packet, no acknowledgment or timer can open it, and the read never completes.
     - critical
     - The ``una`` written by an acknowledgment in that cycle is bypassed into the copy.
     - resp unit testbench (Reads of many sizes and Mixed with faults) and top-level test read_eight run entries of one connection back to back. Neither forces the acknowledgment into the cycle of the start.
   * - Fetch-adds to one line from two connections. Atomic A holds ``line_tail`` and its write response comes back in cycle ``b``. In ``b + 1`` A releases every entry whose ``wait_on`` names it, which is none, and gives up ``line_tail``, while atomic C enters its chain in the same cycle, still sees A's ``line_tail``, records A in ``wait_on`` and takes ``line_tail``. Nothing will release C, and every later atomic to that line waits behind it.
     - critical
     - The line compare ignores ``line_tail`` of an entry released in the same cycle, and the new atomic issues at once.
     - resp unit testbench (Atomics), top-level test fetch_add_line
   * - Sixteen fetch-adds to sixteen lines. The first eight reads return and their writes take all 8 atomic writes (or placement holds every free write ID). The ninth read's result is registered and waits for its write, and the tenth beat arrives one cycle later with no register to go to. The master must not lower ``rready``, so one result is lost.
     - critical
     - Each atomic holds one of 8 slots from its read to its last response. The slot holds the operands, then the original and new values, until the write is granted.
     - resp unit testbench (Mixed with faults: 40 % atomics on 24 connections with AW ready 40 % and W ready 50 % of cycles, every result checked). The stall of the ninth result is not forced.
   * - A fetch-add whose line read gets an error response. The ALU adds to the beat's data, which is not the memory's value, and the sum is written over the 8 bytes.
     - critical
     - An atomic whose read fails writes nothing. It is placed and wakes its successor right after the read, and its response is an error packet.
     - resp unit testbench (Mixed with faults: AXI error responses on 6 % of atomic reads and writes, each answered by an error packet and every host word checked at the end)
   * - Atomic A of connection 1 runs on a line, atomic B of connection 2 waits on A, and atomic C of connection 3 waits on B. Connection 2's head response reaches the retry limit. B has started and has no AXI transaction open, so it is freed at once and its entry is taken by a read. A's completion releases nobody, C waits for an entry that never completes, and the line is blocked for good.
     - critical
     - A draining atomic that waits on its line stays in the chain. When released it skips its read and write, wakes its successor and is freed.
     - resp unit testbench (Retry limit: an atomic waiting on a line behind another connection's slow atomic never runs, and the atomic queued behind it does)
   * - The requester's record pool holds 64 records, 63 above holes and one at ``epsn``. A sprayed 4-packet read lands in a region of 8 KB. Response packet 2 arrives before packet 1, is not the last and has no ``nak``, so the check does not count it as a record packet. After the mark its local check fails on bounds, and its record of status 4 has no room. The record is lost and the read completes with status 0 over bytes that were never placed, or the placed reports stall.
     - critical
     - Every response packet is a record packet at the check, and one placed without a record gives its count back.
     - top-level test resp_local_fault_pool
   * - The acknowledgment of a one-packet read response is lost, and the responder's timer hands a resend job to ``qh_tx``, which waits on the payload read. An acknowledgment for a write in the other direction then carries the response point and frees the entry, its pin is released, and a new read takes the entry. The resend's payload read fails, and its failure report sets ``error`` in the new read, which completes with status 1. Had the context been evicted, the resend's chain request would have changed another connection's VC 1 chain.
     - major
     - ``qh_tx`` reports the end of every response job, each entry counts its jobs not yet ended, and an entry is freed only when the count is zero.
     - resp unit testbench (Mixed with faults: lost responses and acknowledgments with random back-pressure on jobs, and every entry and pin checked free at the end of the phase). No test forces the acknowledgment between the resend job and its payload read.
   * - 32 connections keep 6 fetch-adds each outstanding to one counter. The entries are full and one is freed per atomic, every 200 to 800 cycles. Each free goes to whichever refused request comes back first, so one connection can lose 41 frees in a row, pass the 32,768 cycles of the default retry settings without progress and fail with status 2 with nothing lost.
     - major
     - A connection refused at its ``epsn`` joins a 32-entry waiter queue, and free entries are kept for queued connections in order. The specification bounds the wait at 64 atomics on a hot line and says how to set ``RETRY_TIMEOUT`` for it.
     - resp unit testbench (Admission, Waiter expiry and Waiter order). The 64-atomic bound on a hot line is not run.
   * - On the requester, ``ACK_COUNT`` writes received on a connection raise its flag and the acknowledgment builder reads the entry. One cycle later the last packet of a read response on that connection is placed. The flag is already up, so that report keeps no pin. The acknowledgment is taken with the old response point, the leftover progress only restarts the timer, the read completes and releases its long pin, and an eviction in the next 512 cycles loses the acknowledgment. The responder then holds its entry until its own timer resends.
     - major
     - A report that passes the last packet of a response sets a response-due bit and keeps its pin even when the flag is up, and the bit raises the flag again if an earlier acknowledgment is applied while it is set.
     - reseq unit testbench (response-due acknowledgment)
   * - An atomic becomes its connection's head when the response before it is acknowledged, and then waits 6,000 cycles for its line. Its ``stamp`` is already ``RETRY_TIMEOUT`` old when its packet is handed out, so the scan resends the response within 32 cycles of the first copy and counts a retry with nothing lost.
     - minor
     - The ``stamp`` also restarts when the head hands out a packet while no packet of its connection is outstanding.
     - resp unit testbench (Timer: no timer resend earlier than ``RETRY_TIMEOUT`` after the packet was handed out)
   * - Write 9 of a connection is lost, and reads at PSNs 10 and 11 are taken into entries E1 and E2 and held. The resend of 9 arrives and both start records are released. E1 starts while E2 is live, so it copies E2's ``una``, which E2 has not set because it has not started. With ``una`` 0 from reset and E1's ``first`` at 500, E1's window is shut. It hands out nothing, it is never the head, so its timer never runs, and no acknowledgment comes because the requester has received nothing. The read fails at the requester, and E1 and its pin are never freed.
     - critical
     - An entry copies ``una`` only from started entries of its connection. With none, ``una`` is its own ``first`` and it is marked as the head.
     - resp unit testbench (Reads of many sizes arriving behind holes, and Retry limit with a read held behind a hole). Each phase ends only when every read is answered and acknowledged.
   * - The SRAM table for reads and atomics leaves out the closed bit that ``qh_reseq`` keeps for each of its 256 entries.
     - minor
     - Added to the ``qh_reseq`` row.
     - the elaboration step of ``make synth`` (qh_reseq RAM bits in the README)
   * - Connection A posts a 1 MB read and then a write with ``fence``, and 15 other connections stream writes. The write's message start is refused and retried every 32 cycles in the intake of ``qh_tx``, which takes one work item at a time, so every other connection's work waits about 17,700 cycles, the length of the read, and write throughput drops to zero meanwhile.
     - major
     - A refused fenced work item and the later work items of its connection wait in a 4-entry fence buffer while ``qh_rel`` blocks the connection at ``qh_sq``, and the intake goes on with other connections. The buffer adds 2,176 bits, and 13,440 are left under the limit.
     - top-level test tx_fence_path (six rounds of fenced WQEs behind eight reads and atomics while two more pairs stream writes, which must all complete). The write rate during a fence wait is not measured.
   * - The collision tables say nothing about a read into local bytes followed on one connection by a write whose source is those bytes, nor about a read and a write or atomic of another connection on the same remote bytes.
     - minor
     - Rows added. The write may send old or new data byte by byte unless it has ``fence``, and across connections the order is free.
     - top-level test resp_fence
   * - The requester's record pool stands at 63. Response packet j is lost, and j + 1, the last of its response, is refused with retry later, so its retry-later resend takes the entry's one waiting place for ``BACKOFF`` and is refused again each time it is sent. The timer then expires for j while that place is taken, and the plan does not say which resend wins. If the timer's resend is dropped while its retry is counted, the entry reaches the retry limit without j being resent, though j alone would have been taken at ``resp_epsn``.
     - minor
     - A timer resend of ``una`` takes the waiting place unless ``una`` already waits there, and the later packet is left to its next NAK or the timer.
     - message model qh_rel_msg (response packets refused for the requester's record pool, one waiting refusal per sequence, and timer resends of the oldest response PSN meanwhile). No directed test.

Review of the pipelined reliability stage, the wide striped path and the credit floor
-------------------------------------------------------------------------------------

These three changes to the architecture were reviewed before their RTL by a reviewer who had no
part in them, working concrete cases through the plan.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - Entry E is gathered and refilled with connection B while a resend pass for connection A's PSN still waits in the resend-pass queue of ``qh_rel``. The pass reads B's state, and if A's PSN falls in B's open range, B's packet at that PSN is resent without a loss behind it.
     - minor
     - The decide stage drops a resend pass whose connection differs from the entry's or whose slot has left the table. An empty table means ``una`` has reached ``next_psn``, so no old PSN is open after a refill.
     - rel unit testbench (random phase and the directed refill case)
   * - P2
     - The lowest-pending tree is one cycle behind its bits, so every completion pick of an entry is followed by a wasted pick of the same entry, which also reserves a completion-queue place. Completions run at half rate.
     - minor
     - No completion is picked in the cycle after a completion, so no pick is wasted and completions run at most one per two cycles. A registered flag keeps a compare with the read stage out of the priority chain.
     - rel unit testbench (random phase)
   * - P3
     - The head pointer, count, open reads, fence, hold and chain bits are 256-way muxes at the decide stage's entry register, followed by the slot select, the compares and the write data. That is most of the old worst path, moved behind the RAM.
     - major
     - These flops are selected in the read stage into registers, with the decide stage's values forwarded for the same entry.
     - ``make synth`` of ``qh_rel``
   * - P4
     - Acknowledgments come ahead of completions and resend passes in the pick order. Under an acknowledgment every cycle, completions and resends never run and the message table fills.
     - major
     - Acknowledgments, answers and local errors give up the next cycle when a later source waited, so the others get every other cycle under a flood.
     - rel unit testbench (random phase and the directed flood case); top-level test flood
   * - P5
     - Answers from ``qh_rel`` move from two to three cycles after the handshake, and the wide stream adds two cycles from frame start to first flit. Against 27 cycles measured, the inline send budget of 30 cycles is used up.
     - minor
     - The latency of each change is stated and the inline fast path takes no other stage.
     - top-level test inline_latency seed 121 (28 cycles)
   * - S1
     - A 1 x 4 path of 4 KB writes charges every flit to link 0's 512-flit buffer of its VC. Two 260-flit frames never fit, so the second waits for the first to be placed and its credit to return, about 3 flits a cycle at best against the 3.8 needed, and much less behind host latency.
     - major
     - Per-lane buffers and credits on a striped path: flit j of a word is charged to and stored in link pW + j, and ``qh_rx`` takes the W flits of a word in lane order.
     - top-level tests throughput_striped seed 99 and throughput_2x2 seed 146, both listed known failures because the wide path is not built
   * - S2
     - A path is busy from its grant until the trailer word is taken, and the next frame then needs its grant, the staging read and three stream stages. On a 1 x 4 path a frame is 65 words, so a 5-cycle gap costs 7 %, more than the 5 % allowed.
     - major
     - One waiting start per stream, and the path's busy clears at the last staging read, so back-to-back frames leave no gap.
     - top-level test throughput_striped seed 99, a listed known failure because the wide path is not built
   * - S3
     - With one stream active the staging port must return a word every cycle. Three queue words and a two-cycle read give full rate only if the room test counts words in flight and the same cycle's pop.
     - minor
     - The room test counts both.
     - top-level test throughput_striped seed 99, a listed known failure because the wide path is not built
   * - S4
     - A credit flit every 16 cycles on the first lane holds the whole wide path for a cycle, 6.25 % of a 1 x 4 path under traffic in both directions.
     - minor
     - The credit flits of a wide path go together on all its lanes at most every 64 cycles.
     - top-level test throughput_striped seed 99, a listed known failure because the wide path is not built
   * - C1
     - A frame the receiver frees before its end (an orphan, a frame cut by an init, a frame that meets a full buffer) was charged 35 credits at its start. Returning only its flits leaks credit until the next init.
     - major
     - The receiver counts each frame's charge as its flits arrive (35 at the start, one past the 35th) and returns exactly that count on every kind of free. After an init it advertises 512 minus the counted charges of held frames.
     - top-level tests flood and stats seed 91
   * - C2
     - Behind slow host writes a buffer now holds at most 14 small frames for the whole placement time, which bounds the rate of small sends per link and VC.
     - minor
     - The specification states the small-frame rate under the floor.
     - top-level test send_three_to_one

Review of connection rebuilds
-----------------------------

The rule for the initial PSNs of a rebuilt connection pair (interface specification, "Rebuilding
a connection") was written after the case below failed in simulation, and then reviewed by
working two-node cases through the specification and the microarchitecture.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - The requester is reset with four 1 MB reads outstanding. The pairs are rebuilt once the responder's CTX_CMD succeeds, and both ends start the response sequence at zero again. Responses of the old reads that are still in the fabric or in a receive buffer fall in the new response window and are placed through the old reads' ``lkey`` (65 writes to old sinks).
     - critical
     - Software writes an initial response PSN into both records (``resp_psn`` and the peer's ``resp_epsn``) as it does for requests, and a rebuilt pair takes new initial PSNs in both sequences that put every old PSN in the half of the PSN space before them.
     - top-level test resp_reset_requester seed 315, a listed known failure for another reason (a response PSN sent twice)
   * - B2
     - A busy NAK of the old pair, with cumulative PSN ``nak_psn + 2^23``, reaches the rebuilt sender. With ``X`` near the top of a ``2^23`` bound that value falls inside the new pair's open PSNs, and ``una`` jumps over lost packets, which then complete without their data.
     - critical
     - The bound on ``X - E`` is ``2^22``, so an old busy NAK's cumulative PSN always lies after the new ``next_psn`` until the new pair has used about ``2^22`` PSNs.
     - message model qh_rel_msg (a rebuild at the top of the scaled bound with busy NAKs of the old pair in flight). No top-level test.
   * - B3
     - A busy NAK for a response packet carries ``nak_psn + 2^23`` of the response sequence in the cumulative field of the request sequence. When the peer's two sequences sit about ``2^23`` apart, its request ``una`` jumps. This was possible before the rebuild rule and is more likely now that software chooses both initial PSNs.
     - critical
     - ``qh_rx`` passes no request acknowledgment to ``qh_rel`` for an acknowledgment with ``rack`` clear and ``nak_rsp`` set, so the request ``una`` never moves on it.
     - not covered. No test puts the two sequences about ``2^23`` apart, and in the message model they start one PSN apart, so its busy NAKs for responses never name open request PSNs. The reseq unit testbench checks ``rack`` clear and ``nak_rsp`` on every busy NAK it sends, but the guard in ``qh_rx`` is not checked by any test.
   * - B4
     - ``E`` of the response sequence counted at the responder's present ``MAX_PAYLOAD`` is too low when the register was smaller earlier in the old pair's life, and old responses then fall in the new window.
     - minor
     - ``E`` is counted at the smallest ``MAX_PAYLOAD`` in force while the old pair ran.
     - not covered by a test, because the rule binds software. The message model keeps ``X - E`` within the scaled bound and finds old packets taken as new past it.

Review of the owed NAKs
-----------------------

The rule that a receiver keeps every NAK it owes, per PSN, replaced the single NAK per connection.
It was reviewed from the specification and the microarchitecture alone, by working two-node cases
through them, before the RTL was tested.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N1
     - Two packets of one connection are refused with retry later inside ``BACKOFF``. The set sends both NAKs back to back, the sender ignores the second while the first waits, and the second PSN keeps its refused mark, so it waits for the retry timer (n refusals cost about n x ``RETRY_TIMEOUT``).
     - major
     - A retry-later NAK of the request sequence waits while a lower PSN keeps a refused mark whose NAK has gone, and becomes due when a copy of that PSN is taken.
     - qh_reseq unit testbench (random phase with retry-later NAKs) and message model qh_rel_msg (the NAK of a second refused PSN waits for the copy of the first); no directed case
   * - N2
     - The owed-NAK RAM adds 160,256 bits, which takes the storage named in the documents to about 1.71 Mbit against 1.5 Mbit.
     - major
     - Each entry keeps six owed places (PSN low bits and reason) and the two far PSNs, 122 bits, so the RAM is 31,232 bits. A seventh NAK is dropped, counted in NAK_OVERFLOW and left to the sender's timer. The places and the head order are in ``qh_reseq_owed``.
     - reseq unit testbench (every owed NAK sent, retry-later ones once nothing gates them, the rest after eviction), planned with ``refusal_naks`` 327, ``loss_ratio`` 113 and ``random_stream`` 11 to 13, none of which has run on the six places yet; no hierarchical synthesis has measured the total
   * - N3
     - A lost NAK is already in an acknowledgment when the timer resend of its PSN is refused. The refusal replaces the lost reason, the ack-sent update then leaves it, and the sender resends that PSN twice.
     - minor
     - An ack-sent update that reported a lost NAK frees the place of its PSN whatever reason is there now, because the resend that NAK asks for also answers the refusal.
     - reseq unit testbench (accepts either NAK when a refusal meets a lost NAK of its PSN, but does not yet require one of the two); no directed top-level case
   * - N4
     - The lowest lost predecessor past the window had no rule for the window moving up to it, for its rank against the lost PSNs in the window, or for a copy of it arriving.
     - minor
     - The specification gives all three: it keeps its place, ranks after the lost PSNs in the window, and a copy clears it.
     - formal/reseq (no NAK names a marked PSN)
   * - N5
     - A lost NAK for a PSN is found in the few cycles between qh_tx taking the acknowledgment that names that PSN and the ack-sent update of that acknowledgment. It merges into the place the PSN still holds, the update then frees the place, and the second NAK is never sent.
     - major
     - ``qh_reseq_ack`` notes the take until the update lands. A NAK for the reported PSN raised after the take (a check in its stage 2, a NAK from ``qh_rx`` or a refusal when it was given) sets a keep bit, and the update then leaves the place owed. An eviction in between also sends it.
     - qh_reseq unit testbench seed 8 (cover point ``c_nak_after_take``)

Link initialisation under striped groupings
-------------------------------------------

Both cases below came from the top-level test ``init_groupings``, which restarts the switch ports
of one link under every grouping while writes run.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - I1
     - Under one path of four links the test posted writes on two connections pinned to path 1, which that grouping does not have. Their packets wait as the specification requires. In a run of that traffic all 24 writes of each node on those connections stayed outstanding, and so did every write of a connection pinned to path 0 and the last ones of the sprayed connections, with no frame granted on either node, which fits the ``pinned_hold`` weakness. The test could not pass on a correct design.
     - critical (test)
     - The test pins one connection to every path of the grouping under way and posts to those only, and runs writes on every path again after the init.
     - top-level test init_groupings seeds 155 and 158 (``+init_width=0``), and seed 153, which runs all three groupings
   * - I2
     - An init arrives while a frame granted on path 1 of a two-link grouping waits for its header to leave. The frame leaves on link 1 padded for two links, and a receiver with one-link paths drops it as DROP_FRAMING, so it is lost and resent.
     - minor
     - The frame stream pads again with the width in use in every cycle until its header is taken, so the frame leaves on link 1 padded for one link.
     - top-level test init_groupings seeds 154 and 156 (``+init_width=1``), where one such frame left with no frame padded wrongly. Seed 154 is a listed known failure for a whole frame of path 1 that the receiver dropped as a CRC error after the init (README).

Review of the pipelined list engine
-----------------------------------

The list engine of ``qh_sq`` was reviewed after its RTL was written, by a reviewer who had no
part in its design, working only from the interface specification and the microarchitecture. Inserts, visits,
rotations and removals on one destination or one slot were worked cycle by cycle through the four
stages and their forwarding, and the pipeline gave the right lists in every such case. The rows
below are the cases the two documents get wrong or leave open around it.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - Connection C is the only one of destination D and has ten WQEs posted under a window of four packets. Its reserved PSNs fill the window, ``qh_rel`` blocks it, and the next visit of D finds C held and finishes as a removal, which empties the list and keeps D out of the ring. The acknowledgment that opens the window brings the unblock, but the documents put a connection into a list only from a doorbell or a promotion, so C keeps six posted WQEs and is never visited again unless software rings once more. Neither document says where ``qh_sq`` keeps the hold, whether a block that arrives in the cycle the group stage decides a visit of C is seen by that decision, what an unblock does when it arrives after the removal is decided but before it issues, or whether a doorbell that activates a held connection may take the fast path.
     - critical
     - No change was needed. ``qh_sq`` keeps the hold per cache entry in flops, written in the cycle after the block or unblock. A decision in the cycle a block arrives does not see it and may fetch one more burst. A visit that finds the connection held finishes as a removal and sets it idle, and a doorbell of a held connection only moves ``sq_pi`` and never takes a fast path. Every unblock also sets the connection's pending bit in any state, so the connection comes back through a promotion, which is decided after the removal whatever the order of the unblock and the removal's list operation. The microarchitecture now says so.
     - top-level test hold_single (seed 127), and the existing pending_word (seed 125) with 32 connections of one bitmap word held the same way
   * - L2
     - Connection C of destination D1 posts four WQEs of 256 KB (4,096 units each) with one doorbell whenever it is idle. Each activation takes the fast path, fetches all four and leaves no posted work, so C never enters a list, is never visited and is never charged its 16,384 units. Nothing D1 sends is weighed against destination D2, whose backlogged connection with quantum 64 is charged for every 4 KB it sends, so deficit round robin no longer shares the links between the two. The same charge is lost when a listed connection is removed by the visit that fetched its last WQEs, because units are charged only at the connection's next visit.
     - major
     - The debt of the connection's cache entry is no longer dropped. An activation whose debt is above zero skips the fast path and enters its list, and its first visit charges the debt. The inline fast path adds its one unit and is taken only while the debt is below the connection's quantum, so a connection that sends nothing but inline WQEs still enters its list once it owes a quantum. The debt starts at zero when an entry is filled, so units owed at an eviction are still lost, which the specification now says.
     - top-level test drr_burst (seed 128, four instances): a connection of quantum 1 that rings four 64 KB writes whenever it is idle against eight backlogged connections of quantum 64 towards another node, eight so that a hold of one does not take that node out of the DRR ring. Top-level test inline_owed (seed 129): inline sends of a connection that owes its quantum must be read from the send queue.
   * - L3
     - Connection C is listed in slot 12 of destination D with posted work when software drops it with ``CTX_CMD`` and rewrites its record with ``state`` 0, for example to rebuild it after an error before the visit that would remove it. A listed connection holds no pin, so the command succeeds. The next doorbell activates C into slot 40 of D, and C is now visited twice a round. Once a visit through one slot removes C and sets it idle, the visit through the other slot meets a connection that is not listed, and neither document says what that visit does. If it rotates, the slot stays taken by an idle connection, and each later activation of C adds another slot.
     - minor
     - Each cache entry of ``qh_sq`` keeps in flops the slot its connection was last listed in, written by every insert and, after a fill, by the first visit. A visit through another slot finishes as a removal and leaves the group as it is, so the old slot is freed at its first visit and the connection is visited once a round. The slot is not written back with the record, which would have put it in the group RAMs and over the SRAM limit.
     - top-level test listed_rewrite (seed 130), where the rewritten connection and another of the same quantum each completed 52 writes after the doorbell
   * - L4
     - An idle connection rings a doorbell for one WQE 100 cycles after ``rst_n`` rises. The specification says the scheduler clears its destination table in the 4,096 cycles after reset and the connection waits as pending, while the microarchitecture clears no RAM and takes inserts from the first cycle, so the documents give two different first fetches for the same case. Neither says how the pending bitmap reads a word left from before the reset. If connection 5 was pending at the reset and connection 7 of the same word is set afterwards, the read-modify-write keeps bit 5, and connection 5 is promoted with no doorbell since the reset.
     - minor
     - The specification takes the microarchitecture's rule, so doorbells are taken and scheduled from the first cycle after reset. No RTL change was needed. The pending bitmap reads a word as zero while its summary bit is clear, and the summary is reset, so a bit left from before the reset is never promoted.
     - unit testbench sq_pending (seeds 1 to 6), which sets a bit, resets the bitmap, sets another bit of the same word and expects only that one back. Unit testbench sq_lists (seeds 1 to 6), which resets the list engine in the middle of a fill with its RAMs left as they are and inserts in the first cycle after the reset. A doorbell in the first cycles after reset has no directed top-level test.

Pinned connections
------------------

The cases below were worked through when a pinned connection was made to follow the grouping in
use and to wait at the send scheduler while its path is down.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K1
     - A connection pinned to path 2 posts twelve writes while the links form one path of four. Its packets wait for as long as the grouping lasts, its work items take every message entry of the intake, and every other connection waits behind them.
     - critical
     - A pinned connection sends on its path modulo the number of paths of the grouping in use, for its packets, its response packets and the acknowledgments it owes. A path of the grouping is never missing, and the switch already starts new path chains.
     - top-level tests pinned_hold (seed 407) and pinned_regroup (seed 409)
   * - K2
     - A pinned connection's link goes down and it goes on posting. Its new work items reach the intake and take the message entries while the link stays down.
     - critical
     - qh_rel blocks the connection at qh_sq while its path is down, through a hold pass on every change of that state, and qh_sq fetches nothing for it meanwhile. Work items fetched before the link went down and not started are given back (K6).
     - top-level tests pinned_down (seed 408, link 2 of both nodes down for 20,000 cycles under pinned and sprayed writes) and link_down_pinned (seed 408)
   * - K3
     - A pinned connection with packets unacknowledged has its path go down. Each timer deadline rebuilds ``una`` into a packet slot, and the slot table fills with resends that cannot leave.
     - major
     - At most two resends of such a connection wait in slots, never two of one PSN. A further one is dropped and reported done, the timer sends it again, and the retry limit still ends the connection.
     - top-level test link_down_pinned seed 408, whose writes pinned to the link that goes down are in flight when it does and wait out 20,000 cycles (about four timer deadlines), and pinned_resend_down seed 411, where five NAK resends and the timer fall due while the path is down.
   * - K4
     - A pinned connection has WQEs in the prefetch buffer of ``qh_sq`` when its path goes down. They are still handed to the intake after the hold and keep message entries that other connections need. In link_down_pinned seed 408, whose sender was behind its offer with WQEs queued, no data frame left node 0 from about 2,200 cycles into the outage until the link was back.
     - critical
     - The emission of ``qh_sq`` drops the places of a held connection whose pinned path is down, sets ``sq_fetch`` back to the first of them and drops the later places of every fetch of that entry in flight. The promotion after the unblock fetches them again in order.
     - top-level test link_down_pinned (seed 408), where the give-back happens once
   * - K5
     - A connection pinned to path 1 is held while link 1 is down, with WQEs posted or given back from the prefetch buffer and nothing in flight, so its cache entry holds no pin. Eight sprayed connections of its cache set then run writes, and its entry is evicted. The hold and the unblock are kept only with the cache entry, so when link 1 comes up nothing lists the connection or sets it pending, and none of its writes is sent until its next doorbell.
     - critical
     - The writeback of a victim whose group is idle with ``sq_fetch`` behind ``sq_pi``, which only a held connection can be, writes ``state`` as pending, and ``qh_sq`` sets the connection's pending bit. Its promotion reads it again, and while it is still held its first visit removes it and the hold is set again after the fill. Keeping such an entry pinned while held was also possible, but the requirement is met whatever becomes of the entry, and a pin would take a way of the set for the whole outage.
     - top-level test held_evicted (seed 414), where the record of the held connection was written back in both cases and its 6 and 44 writes completed 2,132 and 9,300 cycles after link 1 came up, against a bound of 30,000
   * - K6
     - A connection pinned to path 1 posts sixteen 16 KB writes while link 1 is up but returns no credit, and the link then goes down. Its new packets hold 15 of the 16 slots, its unstarted work items hold the intake, its timer resend waits for a slot in the resend unit, which stops every other resend and the timer wheel, and the retry limit is never reached.
     - critical
     - A pinned connection holds at most six new packets in slots, four of them over 1 KB, at any link state. A resend of a connection whose path is down that finds no slot is dropped and left to the timer. Unstarted work items of such a connection are given back to qh_sq, which rewinds ``sq_fetch`` as for the prefetch recall, and a started message of a connection that moved to error stops asking for admission while its path is down.
     - top-level tests pinned_stall (seeds 701 to 703) and pinned_stall_retry (seeds 704 to 709)

Send completions
----------------

The case below was worked through ``qh_rel`` and ``qh_cq`` when send completions began to read
``wr_id`` and ``length`` back from the WQE.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - ``qh_cq`` finds the send queue of a completion in a table kept per context cache entry, which is right only while the entry holds the connection. The read came before the pin was given back only because ``qh_rel`` released the pin of an emptied table at least a cycle after it pushed the last completion. A change of latency in either unit would let the entry be evicted and filled for another connection first, and the completion would carry ``wr_id`` and ``length`` from another send queue.
     - critical
     - ``qh_rel`` gives back the pin only when ``qh_cq`` takes the table's last completion, and ``qh_cq`` takes a completion only once its note is at the head of the note queue, so the order holds whatever the latencies. The specification says that a failed WQE read changes only the entry (status 0 becomes 5, ``wr_id`` and ``length`` zero) and leaves the connection as it is.
     - top-level tests ctx_set_completions seed 325 and wqe_read_error seed 326

Chains across a grouping change
-------------------------------

The case below was worked through both orders of switching and an init, with two nodes joined
by a switch that groups each port after the markers of the block on that port.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - Node A has switched to two paths of two links and sends PSN 40 and 41 of a sprayed connection on path 1, 41 chained to 40, while node B still has one path of four links. PSN 40 reaches B before B's markers and is queued in the buffer of link 0, and PSN 41 after them in the buffer of link 2. Frames of different buffers are checked in any order, so 41 can be checked first and NAK 40 as lost, and A resends a packet that B has. The same happens when B switches first, with a chain A sent on one link landing in two buffers of B. A's new path chains cover only A's own switch.
     - minor
     - The receiver holds its chain checks from every switch of its receive grouping (markers or an init from a wider grouping) until every frame queued in its eight buffers at the switch has left its buffer, and a packet checked meanwhile NAKs no predecessor. A chain that spans the receiver's switch then has its older packet marked before the newer one is checked, and a chain never spans the sender's switch. A loss whose successor is checked during the hold is left to the retry timer. Three other rules were rejected. Checking only frames that arrive in the buffer the sender meant fails here, because 41 is the frame in the intended buffer and 40 the one that moved. Marking packets unchained until the sender has seen the peer's markers does not work through a switch, because the markers a node receives follow its own switch and not the peer's. A fixed hold after a switch is not enough, because a frame can wait in its buffer for a packet slot or a context lookup for any time.
     - top-level tests mode_cycle seeds 140 to 159, mode_change seeds 91 to 95 and one_path seed 403, and loss_ratio seed 113 and loss_throughput seed 81 for the speed of loss recovery

Message table of qh_rel
-----------------------

The case below was found by ``a_table_span`` in the ``qh_rel`` unit testbench and worked through
the microarchitecture's rules for the kept low bits of the message table.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - A connection in error holds two flushed messages, each recording ``next_psn`` as its last PSN. The first completes and sets ``head_first`` to ``next_psn`` plus one, past every reserved PSN, and the next message start finds ``next_psn`` below ``head_first``. When the second completes, its last PSN is rebuilt from its 20 kept bits, which are now below the low 20 bits of ``head_first``, so the upper bits gain one and ``head_first`` moves 2^20 past ``next_psn``. No completion carries a PSN, and a resend in error only names a message ahead of the flushed ones, so nothing wrong left the block, but the span that the table's compares rely on was broken.
     - minor
     - The completion of a flushed message sets ``head_first`` to ``next_psn``, so ``head_first`` never passes ``next_psn``.
     - rel unit testbench, where ``a_head_first_kept`` checks every completion. Without the fix it stops seeds 1, 2 and 9 within 2,700 cycles, and seed 9 first showed the case on ``a_table_span``.

Response packets in qh_tx
-------------------------

The cases below came from two top-level tests that passed or failed with the timing of the
design, and were worked through ``qh_resp`` and ``qh_tx`` from their fabric traces.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Q1
     - The responder's retry timer starts when a packet job is handed to ``qh_tx``. The first copy of a response packet waits in ``qh_tx`` for longer than ``RETRY_TIMEOUT`` (1,500 cycles in the test), the timer's resend of the same PSN is filled while the first copy still sits in its slot, and because resends launch first, the first copy leaves after the resend without the retrans flag.
     - major
     - ``qh_tx`` reports the PSN and resend flag of every job when its packet starts on a path. ``qh_resp`` keeps per entry the packet after the last first copy started, runs the timer of its head only once the first copy of ``una`` has started, and restarts the stamp at that start.
     - top-level test resp_reset_requester seed 315 (17 data packets sent again, none without retrans), resp unit testbench
   * - Q2
     - After a failed payload read, a 4 KB resend of response PSN 2 starts two cycles before the error packet of PSN 6 of the same response starts on another path. The error frame is 0 bytes long and ends first, so the requester sees data of the response after its first error packet.
     - major
     - An error packet is not taken for launch while a data frame of its response is between its take and the end of its trailer in a stream. The streams report the response entry of every data frame they hold. The checker asserts that no data frame of a response ends after an error packet of it (``a_rsp_data_ends_before_error``).
     - top-level test resp_resend_after_failure seed 331, and resp_resend_fails seed 330 for the failure in a resend (the error packet waited for a data frame in 641 cycles of seed 331)
