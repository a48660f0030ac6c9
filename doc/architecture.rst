Qinghai-RNIC microarchitecture
==============================

The block is twelve units joined by SystemVerilog interfaces. Transmit work flows from doorbells
through the scheduler to segmentation, staging and the links. Receive work flows from the link
buffers through the checks to placement, resequencing and completion. A small write-back cache of
256 contexts stands between the units and the 65,536 connection records in host memory, so an
idle connection holds no state on chip.

Everything runs on ``clk`` at 400 MHz. The per-packet pipelines take a new packet at least every
four cycles, which is line rate for 256-byte packets on four links, and a 4 KB packet stream never
waits on per-packet work. What the block shows at its ports, registers, host memory and links is
given in the Qinghai-RNIC interface specification. This document says how the units produce it.

Block diagram
-------------

::

    AXI4-Lite --> qh_host: registers, doorbells, statistics, interrupt writer,
                  AXI4 arbiter and reset shim <======> AXI4 512-bit master
                     | doorbells                   ^ clients: ctx, sq, tx, tpt,
                     v                             |          place, cq
   qh_ctx <-- lookup -- qh_sq: lists, DRR, prefetch
   tags, pins,             | work items
   fill, writeback         v
     ^                  qh_tx <-- acknowledgments (qh_reseq), PSNs and chains (qh_rel)
     |                     |  translation (qh_tpt), payload reads, staging, CRC
     |                     v
     |                  qh_link <====> 4 x 128-bit transmit and receive links
     |                     | frames in eight 8 KB receive buffers
     |                     v
     +-------------- qh_rx --> qh_tpt (keys, bounds, pages)
                       |   \--> acknowledgments --> qh_rel --> send completions --> qh_cq
                       v
                    qh_place --> placed --> qh_reseq --> receive completions --> qh_cq

Interfaces
----------

Each unit boundary is one interface in ``rtl/common`` with a modport for each side. Requests use
valid and ready. A unit that asks for an answer keeps room for it first, so no response path
applies back-pressure.

======================= ======================== ===============================================
Interface               Between                  Carries
======================= ======================== ===============================================
``qh_axi_rd_if``        clients, qh_host         read bursts with a client tag, data by tag
``qh_axi_wr_if``        clients, qh_host         write bursts streamed back to back, B by tag
``qh_regbus_if``        qh_host, ctx, place, cq  registers owned by a unit, data one cycle later
``qh_db_if``            qh_host, qh_sq           doorbells from the 16-entry FIFO
``qh_inline_if``        qh_tx, qh_host           inline window reads and release
``qh_ctx_lookup_if``    qh_sq, qh_rx, qh_ctx     lookups answered hit, busy, invalid or error
``qh_ctx_pin_if``       five holders, qh_ctx     pin acquire and release
``qh_ctx_fill_if``      qh_ctx, group owners     fill broadcast, writeback gather, dirty marks
``qh_work_if``          qh_sq, qh_tx             work items with their WQE and pin
``qh_rel_tx_if``        qh_tx, qh_rel            PSN reservation, admission, chains, local
                                                 errors, resends
``qh_tpt_if``           qh_tx or qh_rx, qh_tpt   translation and protection checks
``qh_txpath_if``        qh_tx, qh_link           path grants and per-path frame streams
``qh_rxstream_if``      qh_link, qh_rx           data flits as they enter the buffers
``qh_place_if``         qh_rx, qh_place          placement segments and frees
``qh_rxbuf_if``         qh_place, qh_link, qh_rx buffer reads and frees, header read-backs
``qh_placed_if``        qh_place, qh_reseq       packets whose write responses are back
``qh_reseq_if``         qh_rx, qh_reseq          check-and-mark with chain and record, clear,
                                                 re-acknowledge, NAK, congestion marks, busy NAKs
``qh_ackreq_if``        qh_reseq, qh_tx          acknowledgments to send
``qh_ack_if``           qh_rx, qh_rel            acknowledgments received
``qh_sq_rel_if``        qh_rel, qh_sq            block, unblock and error of a connection
``qh_cqe_if``           qh_rel or qh_reseq, cq   completion entries
``qh_irq_if``           qh_cq, qh_host           interrupt writes
``qh_resp_if``          qh_rx, qh_resp           read and atomic requests (not built)
======================= ======================== ===============================================

qh_host
-------

The AXI4-Lite slave catches AW, W and AR each in a one-entry holding register, so a write goes
through in the cycle both halves are held, whatever order they came in. Reads collect their data
one cycle after issue from the local mux, the 32 statistics counters or the unit that owns the
address over ``qh_regbus_if``, and a four-entry queue holds read responses. When a read and a
write reach the same forwarding unit in one cycle they take turns. Doorbells go into a 16-entry
FIFO and leave on ``qh_db_if`` one cycle after the W handshake. The eight inline windows are 64
bytes each.

Events from every unit are OR-ed, registered once and then counted and used to set
``INT_STATUS``. The interrupt writer issues one 4-byte write per interrupt, for the error status
or for ``qh_cq``, with a waiting error interrupt first.

The AXI4 master is split into a read arbiter and a write arbiter, each with a free list of 64 IDs
and a table that maps every open ID to its client and tag. Clients are granted round robin, one
grant per cycle and direction, while an ID is free and the client is under its cap. A write is
granted only on ``aw_valid``, which promises the whole burst back to back, and W beats follow in
grant order through a small order queue. WLAST comes from AWLEN. AR, AW and W leave through
register slices with a skid entry. The two arbiters run on ``por_n``, and a drain flag holds new
grants after an ``rst_n`` pulse until every open ID is back.

qh_ctx
------

The cache has 64 sets of four ways, indexed by the low six bits of the connection number. The
entry number ``{set, way}`` is what every unit uses to index its own state. Tags, pin counts,
dirty bits and the LRU order sit in flops, and the read-only group of each entry sits in a
256-entry RAM. The other groups live with their owners: the send-queue group in ``qh_sq``, the
sender group in ``qh_rel`` and the receiver group with both bitmaps in ``qh_reseq``.

Lookups, answers to waiting lookups, writeback gathers and invalidate commands share one decision
stage that reads and updates all of this state in the same cycle, so back-to-back operations on
one set need no forwarding. The arbiter in front of it serves a gather first, then a waiting
answer, then an invalidate command, then the two lookup ports in turn. LRU is exact, kept as a
6-bit pairwise age matrix per set.

A miss takes one of 8 miss slots. Each slot fetches its record as one 2-beat burst, and beat 0
waits in a small RAM until beat 1 arrives because beats of different slots may interleave. The
record is broadcast to every owner two cycles after its last beat. A dirty victim is gathered
first: each owner returns its group exactly ``CTX_GATHER_LAT`` (2) cycles after the gather
request, and one engine writes the 128 bytes as a 2-beat burst while the slot goes on to fetch.
The slot itself waits for the writeback's B response when a later lookup asks for the evicted
connection.

Pins keep an entry in place while work refers to it. Short pins (10-bit counts) belong to received
packets and always drain. Long pins (8-bit counts) belong to work items and to connections with
unacknowledged messages, and they may hold at most three ways of a set, so one way is always left
for the short pins that carry the acknowledgments which release long pins. A window with holes
pins nothing, so its context can be evicted and its bitmaps travel to host memory with it. The
five pin ports are registered once and applied together with the decision stage's own change.
An owner writes its group only while it holds a pin, so a gather never races an update. Latencies
are given in the interface specification, section Context cache timing.

qh_sq
-----

Doorbells, promotions of pending connections and DRR visits each look up their context with a
long pin and then pass one group stage. That stage alone updates the send-queue group and decides
activation, descriptor fetches and list changes, so it needs no forwarding.

Active connections sit in 1,024 slots linked into circular lists per destination. Only the tail
of each of the 4,096 destination lists is stored (the head is the tail's successor), and every
slot also keeps its successor's connection, so a visit learns the head connection from the tail
alone. Destinations with a non-empty list wait in the 1,024-entry DRR ring with their deficits.
List operations share the tail, slot and ring RAMs and run one at a time, the slowest taking four
cycles, and up to four visits are in flight. Connections that find every slot taken wait in the
64K-bit pending bitmap. A two-level summary finds the next non-empty 64-bit word from a rotating
start, and every set or take is a read-modify-write of one word.

A connection that becomes active first tries a fast path, fetching up to four WQEs at once, and
enters a list only if posted work remains. Descriptor reads of 1 to 4 beats go into reserved,
consecutive places of a 32-entry prefetch buffer with up to 8 reads in flight. The buffer is
emitted strictly in reservation order, so work items leave in scheduling order. Each place holds
one long pin that leaves with its work item, and data slots of inline WQEs are skipped or dropped.

================================================ ============================================
Path                                             Cycles
================================================ ============================================
doorbell handshake to lookup request             1
lookup answer to AR valid, one-WQE fetch         4, plus one per extra WQE of the fetch
last R beat of a WQE to work item valid          3
emission from the prefetch buffer                2 work items every 3 cycles
destination table clear after reset              4,096
================================================ ============================================

qh_tx
-----

The intake takes one work item at a time, reserves the message's PSNs from ``qh_rel`` (retrying
after 32 cycles when the message table is full), asks admission for each packet against the
window and hands admitted packets to a table of 16 packet slots. Each slot holds one translation
request in flight, and the slot number is its ``qh_tpt`` tag.

The staging buffer is 36 KB, 144 chunks of 256 bytes in two banks of 512-bit words, with even and
odd packet words in separate banks so that one realigned beat can write both words it touches in
the same cycle. Packets claim chunks one at a time, oldest first, and a payload burst is issued
only once the chunks it lands in are claimed, so read data is never held up. Translated segments
are cut into bursts at 1 KB host boundaries, each taking one of 32 burst tags whose entry says
where its bytes go. A rotator stage turns each host beat into up to two byte-masked staging words.
A failed translation or read kills every packet of its message not yet launched and reports the
message once to ``qh_rel``. Chunks return to the free map as soon as their last word is read out.

The launch pipeline picks a frame (acknowledgments first, then the oldest ready packet), asks
``qh_link`` for a path, records the packet as sent through ``qh_rel``'s chain request and starts
the frame on the granted path. Up to four packets wait for their chain answers, which come back
in request order. There is one frame stream per path. Each sends the header, the payload zero
padded to 16 bytes, pad flits and the CRC trailer, and fetches staging words into a three-word
queue because the shared read port visits each stream every fourth cycle.

qh_link
-------

Each of the four ports decodes received flits, runs the initialisation handshake, keeps the
credit counts of both VCs and muxes control flits ahead of data into a two-entry output FIFO.
The eight receive buffers of 512 flits are each built from four flit-interleaved banks of
128 x 128 bits (bank = address bits 1:0), so a read returns four consecutive flits. In this
release every path is one link. A grant goes to an idle, initialised path of the request with the
most credit on its VC, and the path stays busy until the end of its frame.

========================================================= =====================================
Step                                                      Cycle
========================================================= =====================================
flit valid on ``link_rx``                                 c
flit shown on ``qh_rxstream_if`` and written              c + 2
buffer read request                                       c + 3 or later, data 2 cycles after
path grant                                                g
first frame flit accepted on the path                     g + 1 or later
that flit valid on ``link_tx``                            one cycle after it is accepted
========================================================= =====================================

qh_rx
-----

Each link has a capture stage that finds frame bounds, takes the header and runs the CRC, 128
bits a cycle, on the link rather than per VC because a link carries one frame at a time. Every
frame written to a buffer gets an entry in that buffer's 16-frame order queue and, if it can, one
of the link's 4 packet slots. The slot number is the tag of its context lookup and translation,
which start as soon as the header is in, so a host page walk overlaps the rest of the frame.

A frame that gets no slot waits in its entry, which keeps its start, length, CRC result and
framing state. Each VC keeps a pointer to its first waiting entry, and a later frame of that VC
also waits so that slots go out in arrival order. Once the first waiting frame has ended and a
slot of its VC is free, the capture stage takes the slot and reads the two header flits back from
the buffer. The read goes through qh_place, which issues it in a cycle without a read of its own,
and the header comes back two cycles later. The frame then enters the slot table as a whole, with
its header and end at once, and from there it is handled like any other. A VC may take the last
free slot only while the other VC holds one, so acknowledgments on VC 1 never wait behind a burst
of writes. A frame that arrives with 15 frames queued gets a dropped entry, which absorbs further
frames while the queue is full and is freed as DROP_BUSY.

Dispatch serves the eight buffer heads, one action per cycle: a settled head is dropped, handed
to ``qh_rel`` as an acknowledgment, sent to ``qh_reseq`` for its sequence check, or placed. A
write whose lookup answers busy is dropped and, when the busy NAK queue of ``qh_reseq`` has room,
answered with a retry-later NAK built from its header. Every
output goes through a small FIFO, and a head is picked only when the FIFOs its action may use
have room, so a stalled neighbour holds up only the heads that need it. Head readiness is
registered, so one buffer gets a decision at most every other cycle. A write needs at most two
translations, because a payload of up to 4 KB spans at most two pages.

========================================================= =====================================
Step (no back-pressure, lookup already answered)          Cycle
========================================================= =====================================
second header flit on ``qh_rxstream_if``                  h
lookup request                                            h + 4
end of frame on ``qh_rxstream_if``                        e
decision                                                  e + 4
free or first placement command, acknowledgment, sequence e + 5
check request, pin release
sequence check answer                                     a
first placement command after a check                     a + 3
========================================================= =====================================

qh_tpt
------

Both request ports share one five-stage pipeline that reads the region cache and then the TLB,
taking one request a cycle and alternating between ports. The region cache holds 64 entries,
direct-mapped on the region index. The TLB holds 256 entries in 8 banks of 32 sets: the bank is
page bits 2:0, the set is page bits 7:3 XOR index bits 4:0, and the tag is the index with page
bits 36:8. A request that misses parks in one of 8 slots and joins a walk already fetching the
same 64-byte line, or starts one of four walks. A page walk fills all eight TLB entries of its
line, so a sequential stream misses once per 32 KB. A parked request replays with the data its
walk fetched, whatever the caches hold by then, and a hit is never held up by another request's
miss. A flush clears every valid bit at once, and walks in flight then answer their parked
requests without filling.

========================================================= =====================================
Case                                                      Cycles from request to answer
========================================================= =====================================
region cache and TLB hit                                  5
one walk                                                  5 + read latency + 1 + 5
region and page walk                                      about 2 x (read latency + 6) + 5
========================================================= =====================================

qh_place
--------

Commands enter a 2-entry queue and are processed in arrival order. Each segment is read from its
buffer four flits a cycle, a byte rotator in its own stage lines the bytes up with the target
address, and the beats collect in an 8-beat W FIFO. A burst's address is offered only once its
first beat is in that FIFO, and the remaining beats follow one a cycle. Bursts of a packet count
against one of 16 trackers, which reports the packet placed 2 cycles after its last B response.
The free of a frame is issued the cycle after the data of its last read arrives. With an idle
engine, AW and W are valid 7 cycles after the command, and a one-read segment is freed after 6.
With the AXI channels always ready, 4 KB packets at random alignment keep the W channel about
98 % busy. The receive-ring registers sit in a 64-entry RAM.

qh_reseq
--------

``qh_reseq`` keeps the received and placed bitmaps of 256 PSNs for every cached entry, with the
cumulative point ``epsn``. Check-and-mark, clear, placed reports and the cumulative advance (a
pipelined find-first-zero over 256 bits) all update this state. Acknowledgment requests are one
flag per entry, coalesced by count and timer, so placement never waits on transmit. Completion
records of writes with notification are parked until the cumulative point passes them and then
go to ``qh_cq`` in PSN order. The window travels with the context on fill and gather, and the
short pin of each placed packet is released after its report is processed.

The check stage does two more things. The chain predecessor of a new packet is computed from the
request before the RAM read, so stage 1 only subtracts ``epsn`` and reads one bit of the received
map, the same depth as the check itself. A missing predecessor sets the entry's NAK and raises
its acknowledgment flag. A record packet is refused with retry later when the record count is at
its limit. That count is a 7-bit register of records parked plus record packets marked, raised in
stage 2 of a check, lowered by a clear of a record packet and by each record sent to ``qh_cq``.
Stage 1 adds a check in stage 2 to it, so two record checks back to back see each other.

The acknowledgment builder reads one entry at a time and applies what it reported once the
acknowledgment has been taken by ``qh_tx``. It does not read an entry whose fill is queued or in
the pipeline, and a report whose connection no longer matches the entry is ignored, so a refill
never inherits the acknowledgment of the connection before it. After each report the entry's
unreported advance is recounted from the cumulative point, and a leftover NAK raises the flag
again while leftover progress or marks restart the timer. Busy NAKs from ``qh_rx`` wait in their
own 4-entry queue and take turns with the built acknowledgments.

qh_rel
------

Every request from ``qh_tx``, every received acknowledgment, every fill or gather of the sender
group and every entry due on the timer wheel goes through one two-stage pipeline. Stage 0 reads the
state, chain, first-PSN and message-table RAMs, and stage 1 decides, writes them back and answers.
A bypass register per RAM covers an update of the entry read in the cycle before. A connection's
message table is a ring of 8 entries holding each message's last PSN, opcode and WQE index, and a
separate RAM holds the first PSN of all 8 in one word. Completions leave in table order, one per
pass, driven by a pending bit per entry, through a 4-entry FIFO to ``qh_cq``. The long pin of a
connection is taken when its table goes from empty to one message and released when it empties.

Resends take two passes. A lost NAK, a timer expiry (for ``una``) or a refused PSN whose backoff
has run out is matched against the eight first PSNs in stage 1. The message is the slot whose first
PSN is at or below the PSN and whose successor's is above it, or else the newest message. The head
message is not used for ``una``, because it may be acknowledged and still waiting for room to
complete. The PSN, that first PSN and the slot wait in a 4-entry resend queue. Their second pass
reads the WQE index from the message table, checks that the PSN is still open and queues the
resend to ``qh_tx``. A pass that may queue a resend, link a timer or push a completion enters
stage 0 only while its queue has room for it and for the operation already in stage 1.

The timers are a wheel of 32 slots of 256 bits, one bit per cache entry, in a 1R1W RAM
(``qh_rel_wheel``). Every 64 cycles one slot is read and cleared, and its entries are handed to
the pipeline one every two cycles. The pipeline checks each entry's retry, backoff and pacing
times against its state word, acts on those that are due and links the entry again at the
earliest one still ahead. Linking sets one bit with a read-modify-write, so inserts wait in a
4-entry queue while a visit has the read port. An entry is live in one slot only, recorded in
flops, and a stale bit is dropped when its slot comes up. Cumulative progress only rewrites the
timer start in the state word, because the old link comes up earlier and relinks.

The slot is chosen two ticks past the deadline's tick, so a visit that happens between the
request and the insert never leaves the slot behind the pointer. A deadline beyond the 2,048
cycles of the wheel is parked in the farthest slot and relinked at each visit, which at the reset
``RETRY_TIMEOUT`` costs each busy connection one extra pass per 2,048 cycles. Late visits are
owed and made up back to back, so the wheel falls behind under load but never skips a slot.

A connection is held at ``qh_sq`` while it has 4 or more messages, while its reserved PSNs fill
the window, or while it is paced. Each pass that touches an entry recomputes the three
conditions, and a block or an unblock goes out when their union changes. The congestion window,
the recovery point and the acknowledged count live in the state word next to ``cwnd``.

A connection in error admits the rest of every message already started, so ``qh_tx`` never
waits on a window that can no longer open. Acknowledgments still move ``una`` in error, so that
messages before the failed one complete normally, and the failed message and the ones after it
are decided by the error before any acknowledgment is looked at.

Send completions carry ``wr_id`` and ``length`` as zero. Keeping them in the message table would
take 96 bits for each of the 2,048 messages (196,608 bits), more than twice the unit's budget,
so they are to be read from the WQE (one 64-byte read at ``sq_base``) when the message completes.
That needs a read client of ``qh_host`` and the send queue base and size per entry (63 bits, or
16,128 bits for 256 entries), and is not built.

qh_cq
-----

Entries from ``qh_rel`` and ``qh_reseq`` are taken round robin, at most one per cycle, checked
against their ring's free space and written as one 32-byte write each. A 16-entry in-flight table
keeps issue order, so ``PI`` moves over an entry only when its own B response and those of every
earlier entry are back. The 64 queues keep base, size, indices, arm bit and overflow count in
flops.

qh_resp
-------

Not built in this release. It will hold 32 inbound reads and atomics, each until its response is
acknowledged, and serialize atomics per 64-byte line.

Storage
-------

Arrays over 4,096 bits sit behind ``qh_ram_1p`` and ``qh_ram_1r1w``, which map to the ASAP7
fakeram and fakeregfile macros in synthesis. The plan's budget against the 1.5 Mbit limit is below.
The measured figures come from ``make synth`` and are tabled in the README.

=========== ========================================================== ===========
Unit        Arrays                                                     Bits
=========== ========================================================== ===========
qh_link     8 receive buffers of 8 KB                                  524,288
qh_tx       staging, 36 KB                                             294,912
qh_sq       tails 4,096 x 11, slots 1,024 x 80, DRR ring 1,024 x 26,   236,544
            pending bitmap and summary, 32 prefetched WQEs
qh_ctx      256 contexts (groups held by their owners), tags, state    139,264
qh_reseq    256 x 2 x 256-bit bitmaps, 64 parked records               139,264
qh_rel      message tables 256 x 8 x 30, path chains 256 x 8 x 9,      88,064
            timer wheel
qh_tpt      region cache 64 x 256, TLB 256 x 96                        40,960
qh_cq       64 CQs and 32 NQs of 192 bits                              18,432
qh_place    64 receive rings of 128 bits                               8,192
qh_host,    inline buffers, ID tables, counters, responder table       18,432
qh_resp
Total                                                                  1,508,352
=========== ========================================================== ===========
