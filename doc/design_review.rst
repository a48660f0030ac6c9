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

== =============================================== ======== ================================== ==========================
#  Failing case                                    Severity Fix                                Covered by
== =============================================== ======== ================================== ==========================
1  Connections of one context set send in both     critical Long pins hold at most three ways  COVERAGE_1
   directions. Sender pins fill all four ways on            of a set, and a fourth long lookup
   both sides, every arriving packet finds its              answers busy. One way is always
   set busy, no acknowledgment is placed and every          left for short receive pins.
   connection runs out of retries.
2  A read followed by a write on one connection.   critical Responses carry the request PSN.   COVERAGE_2
   The write is acknowledged first and the read's           qh_reseq reports each completed
   completion, sent by qh_reseq to qh_cq, is                response message to qh_rel, which
   never seen by qh_rel, so completions leave               alone writes send-queue
   send-queue order.                                        completions.
3  A send finds its ring full after its PSN was    critical A unit that refuses a packet with  COVERAGE_3
   marked. The resend is dropped as a duplicate             retry later after the mark clears
   and the connection stalls until its retry                it through qh_reseq.
   limit.
4  A window cut leaves staging full of packets     critical Admission to staging checks the    COVERAGE_4
   beyond the new window, and the resend of the             window, an admitted packet may
   oldest packet finds no room.                             leave after a cut, and one maximum
                                                            packet of staging is kept for
                                                            retransmissions.
5  With paths of unequal delay, NAKing the lowest  major    Rule removed. Retransmissions are  COVERAGE_5
   hole on every retransmission NAKs packets still          chained like new packets with a
   in flight, and resends grow without bound.               signed distance, and double losses
                                                            on one path fall to the timer.
6  One side resets while the other holds part of   critical Initialisation handshake after     COVERAGE_6
   a frame from it, and the cumulative credit               reset: the peer drops its partial
   counts no longer share a start.                          frame and restarts its counts, and
                                                            no data moves before fresh credit.
7  Both ends post eight reads on one connection    critical Requests take at most six of the   COVERAGE_7
   and both message tables fill with reads waiting          eight message-table entries.
   for responses that need entries on the other
   side.
8  Two 4,144-byte frames need 518 flits of a       critical A flit needs a credit and a frame  COVERAGE_8
   512-flit buffer, so under whole-packet credit            may pause between flits.
   every frame waits a credit round trip and four
   links reach about 189 Gb/s.
9  Translation after the CRC puts a page walk of   major    Lookup and translation start from  COVERAGE_9
   100 to 400 cycles inside the credit loop.                the header and are used after the
                                                            CRC passes. A walk fills all eight
                                                            page addresses of its line.
10 Counting inline latency from the first data     minor    Latency is counted from the W      COVERAGE_10
   write gives 38 cycles or more.                           handshake of the doorbell write
                                                            that ends the inline sequence.
11 32 KB of staging is about 90 % full at          minor    Staging raised to 36 KB.           COVERAGE_11
   190 Gb/s, leaving ready packets little time to
   wait for a path.
12 The SRAM table lacked the DRR ring, message     minor    Table completed, 1,508,352 bits.   COVERAGE_12
   kinds and prefetch slots.
== =============================================== ======== ================================== ==========================

Second review
-------------

== =============================================== ======== ================================== ==========================
#  Failing case                                    Severity Fix                                Covered by
== =============================================== ======== ================================== ==========================
R1 Reads in both directions on 32 shared           critical Responses take PSNs from a         COVERAGE_R1
   connections, two reads each. The second reads            sequence of their own with its own
   are refused with retry later. Responses in the           window and cumulative
   same PSN space cannot be acknowledged past the           acknowledgment.
   refused request, so neither responder frees an
   entry and every read fails at the retry limit.
R2 A receive ring fills with sends that cannot     critical The ring's last free slot is kept  COVERAGE_R2
   complete because an earlier send of each                 for a send at its connection's
   connection was lost. The lost sends are then             cumulative point, and software
   refused for ever.                                        returns slots in any order.
R3 A fetch-add overtakes an earlier write to the   critical A read or atomic runs only when    COVERAGE_R3
   same location that was lost, so the location             every earlier PSN of its
   ends with the wrong value.                               connection is placed.
R4 A context with a parked completion record is    critical Records are tagged with connection COVERAGE_R4
   evicted while its window has a hole, and the             and PSN and kept through eviction.
   record is lost or reported for the entry's new           A nearly full pool refuses
   connection.                                              out-of-order packets that need a
                                                            record.
R5 Six connections of one set with reads           critical A response may take the fourth    COVERAGE_R5
   outstanding from both ends: three long pins per          way, and new work on that
   node fill the limit and no response can take a           connection waits until the
   pin, so all reads fail.                                  response is acknowledged.
R6 An rst_n pulse in mid-burst leaves an AXI       critical An AXI shim reset only at power-on COVERAGE_R6
   write burst open at the interconnect, and the            completes open bursts with zero
   next write's data lands at the old address.              strobes and drops old responses.
== =============================================== ======== ================================== ==========================
