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
``qh_resp_if``          qh_rx, qh_resp           read and atomic requests
``qh_rack_if``          qh_rx, qh_resp           response acknowledgments
``qh_rstart_if``        qh_reseq, qh_resp        start records, atomic placed reports
``qh_rsp_tx_if``        qh_resp, qh_tx           response packet jobs
``qh_rdone_if``         qh_reseq, qh_rel         answered reads and atomics, response progress,
                                                 closed entries
======================= ======================== ===============================================

qh_host
-------

The AXI4-Lite slave catches AW, W and AR each in a one-entry holding register, so a write goes
through in the cycle both halves are held, whatever order they came in. Reads collect their data
one cycle after issue from the local mux, the 32 statistics counters or the unit that owns the
address over ``qh_regbus_if``, and a four-entry queue holds read responses. When a read and a
write reach the same forwarding unit in one cycle they take turns. Doorbells go into a 16-entry
FIFO and leave on ``qh_db_if`` one cycle after the W handshake. The eight inline windows are 64
bytes each. A window is busy from its doorbell until ``qh_tx`` releases it after the copy, or
``qh_sq`` releases it when the doorbell does not take the fast path.

The holding registers, the read stage and the two response queues run on ``por_n``, so an
``rst_n`` pulse neither drops a response nor splits a write from its other half. A ``drop`` flag
is set while ``rst_n`` is low and either half of a write is held, and the write it marks is
answered without effect, also when its other half arrives after the reset. Reads are not issued
while ``rst_n`` is low or in the cycle it rises, because the units that answer them are in reset,
so a held read waits and reads the state after the reset. No forwarded access reaches a unit while
``rst_n`` is low.

Each unit brings its own ``qh_events_t`` to ``qh_host``, and a unit that can raise one kind on
several links in a cycle brings a ``qh_link_events_t`` as well, one bit per kind and link. All of
them are registered on arrival. The next stage counts, per kind, how many sources raised it (at
most 19 with the host's own events), and the stage after that adds the count to the counter, so
no cycle holds more than a small adder tree and one 32-bit add. ``INT_STATUS`` takes the OR of the
registered events. ``qh_link`` and ``qh_rx`` still OR their per-link events into their
``qh_events_t``, and the top level ties their ``qh_link_events_t`` inputs (``EVL_LINK`` and
``EVL_RX``) to zero until they drive them. A unit that moves a kind to the per-link input must stop
raising it on its ``qh_events_t``, or it will be counted twice.

The receive-ring registers sit in flops in ``qh_place``, which are reset, so ``qh_host`` forwards
their reads and writes like those of ``qh_cq``.

The interrupt writer issues one 4-byte write per interrupt, for the error status or for
``qh_cq``, with a waiting error interrupt first.

The AXI4 master is split into a read arbiter and a write arbiter, each with a free list of 64 IDs
and a table that maps every open ID to its client and tag. Clients are granted round robin, one
grant per cycle and direction, while an ID is free and the client is under its cap. A write is
granted only on ``aw_valid``, which promises the whole burst back to back, and W beats follow in
grant order through a small order queue. WLAST comes from AWLEN. AR, AW and W leave through
register slices with a skid entry. The two arbiters run on ``por_n``, and a drain flag holds new
grants after an ``rst_n`` pulse until every open ID is back.

The responder ``qh_resp`` is the last client of both arbiters, capped at 8 reads and 8 writes for
its atomics.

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
record is broadcast to every owner two cycles after its last beat. Each slot has a waiting bit for
every port and request tag (32 in all), and a requester never has two lookups out on one tag, so
every lookup of a line being filled joins it. With only four places, a burst of packets of a
connection whose context was being fetched was refused as busy although its set was free. A dirty
victim is gathered first: each owner returns its group exactly ``CTX_GATHER_LAT`` (2) cycles after the gather
request, and one engine writes the 128 bytes as a 2-beat burst while the slot goes on to fetch.
The slot itself waits for the writeback's B response when a later lookup asks for the evicted
connection.

Pins keep an entry in place while work refers to it. Short pins (10-bit counts) belong to received
packets and always drain. Long pins (8-bit counts) belong to work items and to connections with
unacknowledged messages, and they may hold at most three ways of a set, so one way is always left
for the short pins that carry the acknowledgments which release long pins. A window with holes
pins nothing, so its context can be evicted and its bitmaps travel to host memory with it. The
six pin ports (the five units and the responder) are registered twice. In between, ports that
name the same entry are merged into the lowest of them, which carries the net change of the short
and the long count (at most six either way). Each entry then picks the one merged port that names
it, if any, and adds the decision stage's own change of that cycle. We do it this way because
adding up to seven changes in every one of the 256 entries made the pin logic the largest cone in
the cache by far, and technology mapping of the unit did not finish. Pins from the ports reach the
counts two cycles late, which is safe: a late release only keeps an entry pinned for longer, and
an acquire is legal only on an entry that is already pinned, by a holder whose own release comes
through a port and is delayed by the same two cycles. Dirty marks stay one cycle late, so a mark
is still seen before the owner's release. An owner writes its group only while it holds a pin,
so a gather never races an update. Latencies are given in the interface specification, section
Context cache timing.

The cache is split along these seams: ``qh_ctx_tags`` holds the entry states, tags, dirty bits
and LRU order and gives the decision stage its view of the set (hit way, victim, pin summary of
each way), ``qh_ctx_pins`` the pin counts, ``qh_ctx_slots`` the miss slots and their waiters, and
``qh_ctx`` the arbiter, the decision, the read and reply stages and the invalidate command. The
read-only RAM is read with an enable registered in the decision stage, and a fill writes it from
the fetch engine's fill registers, so every RAM port comes from a register.

The responder has the sixth pin port. Its pins are short, so they never count against
the three-way limit, and a long lookup by ``qh_sq`` for a connection on the fourth way answers busy
as usual. The receiver group gains ``resp_epsn``, gathered and filled with the rest of that group.

qh_sq
-----

Doorbells, promotions of pending connections and DRR visits each look up their context with a
long pin and then pass one group stage. That stage alone updates the send-queue group and decides
activation, descriptor fetches and list changes.

Each lookup holds one of 16 tags until the group stage is done with it. A lookup answered busy
keeps its tag and is asked again 64 cycles later. Visits go first, then promotions, then due
retries, then doorbells, except that a due retry goes ahead of a waiting promotion while no tag
is free to it. A retry is the only thing that can free a tag then, and without this rule a set
with three long-pinned ways stops every lookup of ``qh_sq`` and, once the doorbell FIFO fills,
every register write.

Doorbells may hold at most 11 tags, and doorbells and promotions together at most 12. The four
visits that can be in flight therefore always find a tag, and a promotion finds one unless other
promotions are the ones waiting on a busy set. A visit answered busy is finished as a rotation and
never retried. Without the split, doorbells of a set whose three ways are long-pinned can take
every tag, and cached connections with queued work then stop until that set frees, because their
visits wait for a tag.

The send-queue groups of the 256 cache entries are split by how they are read. The producer,
fetch and skip indices sit in RAMs, one copy for the group stage, one for the writeback gather
and one (skip index only) for emission, and each reader reads its copy in the cycle it loads an
entry. A forward register per reader catches writes to that entry from then on. The state and
the skip flag are 3 bits per entry in flops, because every reader needs them in the cycle it
asks. The RAMs take one write a cycle, so the group stage and emission wait while a fill is
written, and emission waits while the group stage writes. The two macro copies are written from
flops one cycle after that write, so a load also takes the write of the cycle before into its
forward register.

The group stage copy is read one cycle early. A lookup answer first enters a pick stage, which
reads the RAM, and moves on into the group stage when that stage is free. On the way the RAM
word, its forward register and the group write of that cycle are merged into a register, which
later writes to the entry update in place. The group stage therefore decides from flops, and the
only logic after the macro is a two-level byte select. Back-to-back operations on one entry still
issue in consecutive cycles, because the write of the first is merged as the second moves in. The
pick stage adds one cycle to every path through the group stage. The group stage writes on every
hit, even when nothing changed, so that the write enable does not wait for the decision. A skip
update of emission therefore waits for any cycle with a hit in the group stage.

The decision itself is laid out for the same reason. The work left, the burst limits and the new
``sq_fetch`` are computed for both producer indices (``sq_pi`` or the doorbell's) and both skip
choices straight from the stage flops, and the late ``pi_ok`` and skip tests only pick among them.

Each cache entry also keeps, in flops, its connection number, a hold flag, an error flag and a
DRR debt. A block, unblock or error from ``qh_rel`` names only the connection, so it is matched
against the four ways of its set and lands in the cycle after it arrives. The group stage reads
the flags of the entry it decides, so a block that arrives in the cycle of a decision is not seen
by it, and at most one more burst is fetched. A visit that finds its connection held fetches
nothing and takes it off its list, and a doorbell of a held connection only moves ``sq_pi``.
Every unblock also sets the connection's bit in the pending bitmap, whatever its state, so a
connection taken off its list for a hold comes back through a promotion. The promotion is decided
long after the visit that removed the connection, so it sees the removal even when the unblock
came between that visit's decision and its list operation. A promotion of a connection that is
listed already or has nothing to fetch gives its slot back.

A held connection that leaves its list with WQEs left, or whose WQEs are given back while it is
idle, is idle with work, and only the unblock takes it back. The hold lives only in its cache
entry, and a held connection with nothing in flight holds no pin, so that entry can be evicted,
after which no unblock would name it. The gather of a victim therefore checks the group it reads.
An idle state with ``sq_fetch`` behind ``sq_pi`` goes into the record as pending, and the
connection is pushed through an 8-entry queue to the set port of the pending bitmap, which it
takes ahead of the group stage. Its promotion reads the record again. A connection that is still
held is then listed by the fill rule below, removed by its first visit and held again, so a held
connection with work is always either cached, listed or pending. Nothing else leaves a
connection idle with work, which the checker asserts at every group write.

For example, connection 5 is pinned to path 1, which is down, and a doorbell for six WQEs finds it
held. Its state stays idle with ``sq_pi`` six ahead of ``sq_fetch``. Other connections of its set
evict its entry, the record is written back with ``state`` 1, and bit 5 of the pending bitmap is
set. When the promotion reads it, ``qh_rel`` blocks it again after the fill and its first visit
removes it, or, once path 1 is up, the promotion or that visit fetches the six WQEs.

The entry also keeps, in flops, the slot its connection was last listed in, which a fill
leaves unknown until the next visit names one. A visit through any other slot, or of a
connection that is not listed, finishes as a removal and leaves the group as it is. This
happens when software drops a listed connection and rewrites its record with ``state`` 0, and a
doorbell then lists it in a second slot before the old one is visited. The old slot is freed at
its next visit, so the connection is visited once a round.

Active connections sit in 1,024 slots linked into circular lists per destination. Only the tail
of each of the 4,096 destination lists is stored (the head is the tail's successor), and every
slot also keeps its successor's connection, so a visit learns the head connection from the tail
alone. Which destinations have a list is kept in a 64 x 64 bitmap RAM, read alongside the tail,
and a word never written since reset reads as zero. No RAM is cleared after reset, so the lists
take inserts from the first cycle. Destinations with a non-empty list wait in the 1,024-entry DRR
ring with their deficits, and up to four ring entries are read ahead into flops. Connections that
find every slot taken wait in the 64K-bit pending bitmap. A two-level summary finds the next
non-empty 64-bit word from a rotating start, and every set or take is a read-modify-write of one
word. The new word is written from flops a cycle later, so the next two operations take it from
those flops rather than the RAM. A word whose summary bit is clear is taken as zero, so a bit
left in the RAM from before a reset is never promoted.

An inline doorbell is decided in the same stage. When its context hits, its connection is not held,
owes less than its quantum and has no earlier WQE left to fetch, the stage moves ``sq_fetch`` over
both slots of the inline WQE and hands the prefetcher a ready work item that names the window. That
item goes into the work queue ahead of the emission stage, straight away when there is room. It
cannot overtake an earlier WQE of its connection, because the stage takes this path only while no
descriptor read of that cache entry is in flight. Any other inline doorbell is applied as a plain
one, and its window is given back to ``qh_host`` one cycle later. A lookup answer that finds the
answer queue empty and the group stage free goes straight into the stage.

A connection that becomes active first tries a fast path, fetching up to four WQEs at once, and
enters a list only if posted work remains. The units of the WQEs it sends are added to its entry's
debt as their work items leave, and each visit charges and clears the debt. A connection that still
owes units when it becomes active skips the fast path and enters its list, so its first visit
charges them. Without this, a connection that posts a few large WQEs whenever it is idle would
never be visited and never charged. The inline fast path adds its one unit to the debt, and it is
taken only while the debt is below the connection's quantum. A connection that sends nothing but
inline WQEs therefore still enters its list once it owes a quantum, and pays at its next visit. The
debt starts at zero when an entry is filled, so units still owed at an eviction are not charged.

Descriptor reads of 1 to 4 beats go into reserved, consecutive places of a 32-entry prefetch buffer
with up to 8 reads in flight. The buffer is emitted strictly in reservation order, so work items
leave in scheduling order. Each place holds one long pin that leaves with its work item, and data
slots of inline WQEs are skipped or dropped.

================================================ ============================================
Path                                             Cycles
================================================ ============================================
doorbell handshake to lookup request             1
lookup answer to AR valid, one-WQE fetch         4, plus one per extra WQE of the fetch
last R beat of a WQE to work item valid          3
emission from the prefetch buffer                2 work items every 3 cycles
================================================ ============================================

A WQE with ``fence`` set is fetched like any other. The fence is enforced by ``qh_rel``
at message start.

List engine
~~~~~~~~~~~

Visits, rotations (the head becomes the tail), removals and inserts go down one pipeline of four
stages and overlap. A new operation can start every cycle, except the cycle after an insert, so
the engine takes one operation a cycle, or one insert every two cycles. Finishes go first, then
inserts, then visits, and up to four visits are in flight. A visit's head reaches the lookup queue
four cycles after the visit starts.

======= ========================================================================================
Stage   Work
======= ========================================================================================
a       operation issued, tail and bitmap word read
b       tail and bitmap word taken from the RAM or an older operation in c or d, and the result
        decided (new tail, list created or emptied, ring push, slot writes)
c       tail, bitmap word and ring written, slot read (the tail, or the head of a removal)
d       slot word taken from the RAM or a recent slot write, visit head handed on, first slot
        write chosen
d + 1   first slot write (the tail's new successor for an insert or removal)
d + 2   second slot write of an insert (the new slot's successor, which is the old head)
======= ========================================================================================

Two operations on one destination meet at the tail and bitmap RAMs, which are written two cycles
after they are read. Every operation carries the tail and bitmap word as they stand after it, and
stage b takes them from the nearest older operation in stage c or d on the same destination or
bitmap word instead of the RAM. Two operations on one slot meet at the slot RAM, written one or
two cycles after stage d, so stage d takes the word from the write of this cycle or the cycle
before when its address matches. The matches are compared a stage ahead, between pipeline
registers. Every RAM address, data word and enable comes straight from a flop, and the slot write
port's flops choose between an insert's second write and the next first write. An insert writes
two slots, so nothing issues in the cycle after it and its second write has the port to itself.
A visit's destination stays out of the ring until its finish, so no rotation or removal of that
destination can overtake the visit. Inserts can, and the visit sees them through the forwarding.

For example, an insert of slot B into the list of slot A alone issues in cycle 0, and the removal
of A follows in cycle 2. The removal reads the tail in cycle 2, while the insert writes B there,
so stage b takes B from the insert in stage d. It reads slot A in cycle 4, while the insert
writes A's successor B, and in cycle 5 it takes that word from the write of the cycle before. Its
own write in cycle 6 makes B its own successor and overwrites the insert's second write of
cycle 5, which had pointed B back to A.

qh_tx
-----

``qh_tx`` takes ``MAX_PAYLOAD``, the node ID and the path enables from its own copy of ``cfg``,
registered, so a change reaches it a cycle after the register.

The intake holds up to eight work items at once, each in a message entry with its own packet walk.
Message starts go to ``qh_rel`` one at a time, oldest entry first, and a start that ``qh_rel``
refuses because the connection's message table is full is asked again 32 cycles later while younger
entries of other connections go ahead. Admission requests are pipelined, one per cycle, taken from
the oldest started entry that still has packets to admit. When no entry is walking, a message
answered ok asks for its first admission in the cycle of the answer, with the request built from
the answer's PSN beside the walk pick. An admission answer comes back three cycles after its
request, and an admitted packet is written into one of 16 packet slots in that cycle. A packet
copied from the WQE or a window needs no translation, so it asks for its staging chunks in the same
cycle when no other slot is waiting to claim. A slot is promised to every admission request when it
is loaded, so an answer never waits for room. A request is loaded only while the free slots exceed the promised ones, by two in a cycle in which a resend or response takes a slot. That fill is decided late, so both compares are made ahead of it and it only picks between them. The free count is registered, less the
fill of the cycle after it was taken, so a slot freed is seen a cycle late and the count never runs
ahead of the table. Admission is only a query in ``qh_rel``, so we do not
wait for one answer before asking the next. When a packet is refused, its entry rewinds to that
PSN, drops the answers of its message that are still in flight and asks again 32 cycles later.
Entries of one connection start, and load their packets, in work order. A resend rebuilt from its
WQE takes a free slot that no admission request has been promised, in a cycle with no admitted
packet to write. A resend names its cache entry, and ``qh_rel`` holds every completion of that
entry until we report the end of the resend on ``rtx_done``. That is once the packet sits in a slot,
or, for an inline send whose payload comes from the data slot of the send queue, once that payload
is in staging. Software reuses the slots of a completed WQE, so a resend read later could carry
the operands of a newer WQE under an old PSN. We still drop a resend whose connection is not the
one that last handed a work item to that entry, because the error of a failed rebuild is reported
by entry and would otherwise fail the new connection.

Each packet is translated by ``qh_tpt`` as soon as it is filled, and the slot number is the
translation tag. The oldest slot waiting for translation and the oldest inline slot are both picked
before the ready of ``qh_tpt`` is known, which then only chooses between the two. A translated piece waits in its slot until the slot claims its chunks, so a
page-list walk of 100 to 400 cycles holds no staging and does not hold back packets of other
messages. The pieces of a packet are translated one at a time, and the next piece is asked for
only once the one before has gone to the read engine, which for the first piece is after the
claim. To keep the walk of the second page off the time a packet holds its chunks, a new packet
of more than 1 KB whose first piece waits to claim asks once for its remaining bytes ahead and
drops the answer. That walk fills the TLB, and the real request made after the first push usually
hits. A packet of 1 KB or less holds at most four chunks meanwhile, and with sources scattered over
more pages than the TLB holds its line can be gone again by the real request, which would cost a
second walk where the walks already set the rate. Resends and response packets do not ask ahead. Claims go to the oldest translated packet, except that the new packets of one
connection claim in admission order, for the reason given in the next section.

A pinned connection also depends on the launch order of the next section. A packet of a later
message that left while an earlier one was still reading its payload would keep the retry timer
running. If the grouping then dropped the path, the timer would resend the earlier PSN, and once
the path came back both that resend and the original in its slot would leave.

Faults found by the requester
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A write whose translation or payload read fails puts its connection in error, and no later WQE of
the connection may leave after it. Three rules keep that order.

1. A message starts only once every earlier message of its connection has left the intake, so
   the packets of a later message are always younger in the slot table than those of an earlier
   one. A message of a sprayed connection also waits while the connection has a new packet of
   more than one staging chunk still to claim, or four one-chunk packets. Without that, a
   connection whose oldest packet waits for a page-list walk fills the slot table with later
   packets that cannot launch before it, and the other connections lose their slots. Up to four
   one-chunk packets may wait, because a short packet spends most of its time in the slot on its
   translation, and a connection of short sends from scattered pages would otherwise start one
   message per page-list walk. A started message of a sprayed connection also stops
   loading packets while its connection has three of them still to claim. When the first packet of
   a message waits for a page-list walk, the later ones cannot claim before it, and without the
   stop they take every free slot while the claim has nothing to do. The count is taken a cycle
   late, and admissions already on their way still land, so a connection can hold a few more.
2. A new packet launches only once every older new packet of its connection has all of its
   data, so a translation or read fault is known before anything later leaves. New packets of
   one connection also claim their chunks in that order, because a later packet that claimed
   first would wait at launch for an earlier one while holding the chunks the earlier one needs.
   Packets of a sprayed connection that have their data may still leave in any order, and
   resends and response packets are not held.
3. The kill of the failing message also dooms every younger new packet of its connection and
   cancels every other entry of the connection in the intake.

A doomed packet never launches. The doomed messages are killed in turn, one a cycle like any
kill, but without a local error, and such a kill gives back the message's pin when its last
packet is in a slot. A cancelled entry asks for no more admissions, drops the admission answers
still in flight and then leaves like a flushed work item, giving back its pin and window. That
also covers a start that was on its way to ``qh_rel`` when the fault was found and is answered
with PSNs. The PSNs that a later message took are never sent. ``qh_rel`` completes all of these
WQEs with status 3, because the connection is in error by the time their turn comes. A killed
packet that still owes its window a copy claims its chunk and makes the copy before its slot is
freed, since the window would otherwise stay busy.

For example, W0 (100 bytes), W1 (300 bytes with a bad ``lkey``) and W2 (100 bytes) of one
connection are rung with one doorbell. W1's packet fails its translation, never claims and is
killed, and the local error reaches ``qh_rel`` while W2 still waits in the intake, so W2's start
is answered with a flush. On a pinned connection W2 starts as soon as W1's packet is in a slot,
and its packet may be translated and read before W1's translation answer comes back, but it waits
at launch behind W1's packet and is doomed by W1's kill. If instead the last packet of a three-packet W0 gets
SLVERR on a payload beat, W1's packet waits at launch behind it in the same way. In both cases
the later WQEs complete with status 3 without leaving.

A resend is not part of this order. When a resend fails its read, the later messages are stopped
only where they are still in the intake or younger than the resend in the slot table.

========================================================= =====================================
Step (``qh_rel`` free, translation hit)                   Cycle
========================================================= =====================================
work item accepted                                        c
message start request                                     c + 2
message start answer                                      c + 4, next start request c + 5
first admission request                                   c + 6, then one per cycle
admission answer, packet written to a slot                request + 2
translation request of the slot                           slot write + 2
========================================================= =====================================

The staging buffer is 36 KB, 144 chunks of 256 bytes in two banks of 512-bit words, with even and
odd packet words in separate banks so that one realigned beat can write both words it touches in
the same cycle. Packets claim chunks one at a time, and a payload burst is issued only once the
chunks it lands in are claimed, so read data is never held up. While a resend waits in the claim
request, the new packet claiming ahead of it stops with four chunks free, which is enough for the
resend to issue its first burst at once. At other times a new packet may claim the last free
chunk, because staging is what limits the write rate and chunks held back would sit idle.
Translated segments
are cut into bursts at 1 KB host boundaries, each taking one of 32 burst tags whose entry says
where its bytes go. A rotator stage turns each host beat into up to two byte-masked staging words.
A failed translation or read kills every packet of its message not yet launched and reports the
message once to ``qh_rel``. Chunks return to the free map as soon as their last word is read out.

The read engine keeps two segment queues. A translated piece of a packet that is still claiming
goes to the claim queue (4 entries), where its next burst waits until the chunks it lands in are
claimed. Pieces of packets that hold all of their chunks go to the ready queue (8 entries), whose
head never waits. When both heads may go, the burst of the older packet is issued first, and a
claim head that waits for chunks never holds up the ready queue. A slot offers its piece only when
the queue the piece goes to has room, so a full claim queue does not hold back the other slots
either. For example, when a claim stops with 12 of its 16 chunks because staging is full, the last
bursts of older packets that hold all of theirs still go, and their launches free the chunks the
claim needs.

Staging cannot deadlock, because no packet waits for a resource that a packet behind it holds.
The resources are the following:

- Chunks. One packet claims at a time, so every other packet in staging holds all of its chunks.
  A new packet needs at most 16 of the 144, and one claiming while a resend waits stops at four
  free. A resend may take all 144.
- Segment queues and burst tags. The pieces of a packet that holds all of its chunks go to the
  ready queue, whose bursts wait only for a tag, and a tag is held only by a burst whose data the
  host is returning. Such a packet therefore gets all of its payload.
- Launch order. A packet waits at launch for earlier packets of its message (or of its connection
  when it is pinned), and for earlier PSNs of its response that hold their chunks. The packets of
  a message or pinned connection claim in order, so the ones it waits for hold all of their
  chunks as well, and the oldest of them can always leave once it has a path.
- Slots. A slot is freed by the launch of its packet alone. A resend waits for a free slot, but
  no packet in a slot waits for a resend that has not claimed its chunks.

Every packet that holds chunks thus launches and frees them, and the claim in progress completes.
``qh_tx_chk`` asserts that the head of the ready queue never belongs to the claiming slot
(``a_ready_queue_claimed``), that it is issued whenever a burst tag and the read channel are free
(``a_ready_queue_served``), and that payload lands only in claimed chunks (``a_write_claimed``).

The launch pipeline picks a frame (acknowledgments first, then the oldest ready packet), asks
``qh_link`` for a path, records the packet as sent through ``qh_rel``'s chain request and starts
the frame on the granted path. Up to four packets wait for their chain answers, which come back
in request order.

The path request is a single stage, so a frame waiting there for a path that has gone holds up
every frame behind it. A ready packet is picked only while one of its paths is up, but a
grouping switch or a link going down can still remove the path while the packet waits for its
grant. We therefore raise the request only while one of its paths is up. A packet whose paths
have all gone is given back to its slot, which returns to ready, and its pace entry is freed. It
has not been recorded as sent, so it leaves once, with its own retrans flag, when it is picked
again. An acknowledgment cannot go back to ``qh_reseq``, so it widens its request to every
enabled path instead, and a pinned acknowledgment whose path is not up takes the wide set when
it is picked. There is one frame stream per path, and it is as wide as the widest path of
that number can be: path 0 has four lanes, path 1 two, and paths 2 and 3 one each.

Frame streams
~~~~~~~~~~~~~

A stream sends a path of ``W`` links one word of ``W`` flits per cycle, so a striped path carries
the same bytes per cycle as ``W`` one-link paths. The frame is the flit sequence of the
interface specification (header, payload zero padded to 16 bytes, pad flits up to a multiple of
``W``, CRC trailer), and word ``k`` holds flits ``kW`` to ``kW + W - 1``. The stream takes ``W``
from the grant's width when the frame starts and keeps it to the frame's end.

Payload comes from staging through the shared read port, which reads one 512-bit word per cycle,
from the even or the odd bank by the word's parity. The port is given round robin to the streams
that have room in their three-word queue. A path of four links uses one word per cycle, each of
two paths of two links one word every second cycle, and each one-link path one word every fourth
cycle, so the port keeps every grouping busy. A stream has room when its queued words, plus the
words in flight, minus the word it pops in the same cycle, are fewer than three. The pop has to
count, because with a two-cycle read latency a four-link path would otherwise get only two words
in three cycles.

The header is two flits, so the payload is two flits out of step with the frame words. We keep a
two-flit carry that holds the header at the start of the frame. On a four-link path each word is
the carry followed by flits 0 and 1 of the queue head, and flits 2 and 3 of the head become the
next carry. A two-link path sends the carry first and then the halves of each queue word in turn,
and a one-link path sends the two carry flits and then the quarters of each word. Flits past the
payload are zero, and bytes past the payload in its last flit are masked to zero.

The stream is a pipeline of three registered stages that move together whenever the output
register is empty or taken by ``qh_link``:

===== ================================================= ==========================================
Stage Work                                              Registers
===== ================================================= ==========================================
A     lane muxes from the carry and queue head, tail    word of ``W`` x 128 bits, first-word and
      byte mask, pad and trailer lanes zeroed           last-word flags
C     CRC terms of the word                             word, ``T``, ``T_last`` (2 x 32 bits)
O     running CRC, trailer written into lane ``W - 1``  word to ``qh_link``, running CRC
      of the last word
===== ================================================= ==========================================

The CRC is CRC-32 of the zlib polynomial with the header's congestion mark taken as zero. One
128-bit step is linear, so step(``s``, ``D``) = ``A``\(``s``) xor ``g``\(``D``), where ``A``
advances the register over 128 zero bits and ``g`` is the step from a zero register. Over a word
of ``W`` flits the register becomes ``A^W(s) xor T`` with ``T`` = xor over lanes ``j`` of
``A^(W-1-j)(g(D_j))``. Stage C computes ``T`` and, for the trailer, ``T_last``, the same sum over
lanes 0 to ``W - 2`` with one power of ``A`` less, since the trailer lane is not covered. Each
term is a constant 32 x 128 matrix, so each bit of ``T`` is an xor tree of at most 512 inputs.
Stage O updates the register (``A^W(s) xor T``, from all ones at the first word) and writes
``~(A^(W-1)(s) xor T_last)`` into the trailer, which is a 32 x 32 matrix and two xors behind the
register. The running register is the only loop, and no stage holds more than an xor tree and a
3-to-1 mux on ``W``.

The RTL does not follow this plan yet. Every stream still sends one flit per cycle.

Compared with the one-flit stream this adds two cycles from the frame start to its first flit on
the link, which the inline send budget absorbs (28 to 30 cycles).

Back-to-back frames on one path must not leave a gap, because a 4 KB frame on a four-link path is
only 65 words and a gap of four cycles would already cost 6 %. This part is built for the
one-flit streams. ``qh_link`` grants a path a second frame while the first is going out, and each
stream holds one waiting start. A busy path is offered its next frame only in the last 12 flits
of the frame going out, which covers the grant, the chain answer and the start. ``qh_tx`` shows
these open paths to ``qh_link`` on ``path_open``, and the grant takes only open paths. Without that
rule a ready packet was tied to a path that had just started a 4 KB frame while another path ran
dry, and ``throughput`` seed 71 fell from 188.9 to 179.9 Gb/s. A frame that has been granted and
has not started keeps its path closed as well, even on an idle stream, because once it starts the
path is busy until its own last flits. The launch counts a grant in the cycle after it, so while
the request register asks for a single path, the launch pick leaves that path out. Otherwise the
packet taken in the grant cycle could be bound to the path that has just closed, and it would hold
the request register for a whole frame while the packets for the other paths waited.

The waiting frame starts its staging reads once the frame ahead has issued its last one, and its words queue behind that
frame's in the three-word queue. Its header is loaded in the cycle after the trailer ahead, and
its first payload word is already there. A stream shows ``active`` from a start until its trailer is loaded and ``waiting`` while it
holds a second start, and the launch pipeline starts a frame only on a stream that is not
``waiting``. A grouping change waits for every path to be idle, which counts waiting frames too.

Pacing is applied at launch. A paced connection takes one of 8 pace entries when one of its
packets is picked, the entry counts ``pace_gap`` cycles from that packet's path grant, and until
then the later packets of the connection are not picked while the other ready packets go ahead.
The per-slot hold reaches the launch pick from a register, so the compare of every slot against
the pace entries is off the pick's path. The register lags the entries by one cycle. A release
is seen a cycle late, which only lengthens a gap by one cycle. A take can make an entry busy or
use up the last free one, so every paced slot is held in the cycle after a paced take. A slot
that is filled with a new packet needs at least two cycles to become ready, by which time the
register has seen its connection.
The intake admits the next packet of a paced connection only once the previous one has launched,
so a paced connection holds at most one slot while it waits and leaves the others to unpaced
traffic.

A pinned connection sends on its path number modulo the number of paths of the grouping in use.
The function ``pinned_path`` works this out from ``path.width_log2`` wherever the path of a pinned
packet or acknowledgment is read: the grant request of the launch, the usable paths of the slot
table, and the path checks of the intake and the resend unit. A pinned path is then never
missing from the grouping, only down or disabled.

The launch works out the path of a packet when it takes it, so a packet that waits for its grant
across a switch still asks for the path number of the old grouping, and is granted there when
that number exists in the new one. For a pinned connection this happens on a switch to more
paths. For example, a connection pinned to path 2 asks for path 0 under two paths of two links,
and after a switch to four one-link paths its waiting packet leaves on link 0 while the next ones
go on link 2. We leave it so, because nothing depends on it. ``qh_rel`` clears every chain at the
switch, so that packet goes out with ``chain_valid`` clear, and no later packet names it, since
the rest of the connection goes to the new path. Paths keep order only within themselves, and the
receiver places and completes packets of different paths in any arrival order.

While its path is down, the connection is held at ``qh_sq``. ``qh_rel_paths`` keeps the pinned
path of every cache entry in flops and marks the entry stranded while that path is down. A change
of the stranded state, or a fill of a stranded connection, asks for a hold pass, a pipeline
operation that only reruns ``qh_rel_hold`` with the stranded term, and so blocks or unblocks the
connection at ``qh_sq`` like a full window. A doorbell on a connection that is not cached can
reach the group stage of ``qh_sq`` before the fill has passed ``qh_rel``, so the group stage
fetches nothing when it activates a stranded connection and lists it instead. Its first visit
then finds the block. Visits do not look at the path themselves, because a connection in error
is not held and must still fetch the work it flushes.

WQEs that are still in the prefetch buffer of ``qh_sq`` when the hold arrives are given back
rather than handed on. The emission drops a place whose connection is held there and pinned to a
path that is down, writes ``sq_fetch`` back to that place's WQE index, and marks every fetch of
the same cache entry still in flight, so that their later places are dropped too. The pins of
the dropped places go back as for a connection in error. The unblock sets the
connection pending, and its promotion, or its next visit if it is still listed, fetches the WQEs
again from the rewound index, so the order of its work items is kept. We wait for the hold before
dropping anything, because only a held connection is sure to be promoted again. The rewind uses
the group RAMs' write port like a skip write, so it waits for group writes and fills, and a fetch
never starts in the cycle of a rewind. Work items that ``qh_tx`` gives back are rewound the same
way (see qh_tx).

For example, a connection pinned to path 1 with WQEs 40 to 43 in one fetch is held while WQE 40
is being emitted. WQE 40 is dropped, ``sq_fetch`` goes back to 40, and 41 to 43 are dropped as
they come up. When path 1 is up again the promotion fetches 40 to 43 anew, also when the entry
was evicted in between and written back pending.

Work items that reached ``qh_tx`` before the hold ask for no admission while the path is down,
so their new packets take no slots. ``qh_tx`` registers the up state of each pinned path number,
as ``qh_rel`` does, so an entry sees a change a cycle after the link. Only the oldest item of a
connection can have started, and we give the unstarted ones back to ``qh_sq`` so that they do not
keep other connections' work out of the intake. The intake picks one such connection at a time,
stops its message starts and asks ``qh_sq`` (``back_valid`` of ``qh_work_if``) to rewind
``sq_fetch`` to the oldest of its unstarted items. ``qh_sq`` agrees on the terms of the recall
above: the entry is held, pinned to a path that is down and not in error, and the group RAMs'
write port is free in that cycle. It then writes the rewind, marks every fetch of the entry still
in flight as recalled, and answers in the next cycle. On an agreement the items leave like flushed
ones, giving back their pins and inline windows, and otherwise the intake asks again 32 cycles
later. Items of the connection that had already left the prefetch buffer still reach the intake
after the rewind, and they are dropped there in the same way until the rewound WQE arrives again.
Four return records (cache entry, connection and WQE index) keep track of this, so at most four
connections have work given back at a time. An item of another connection in the same cache entry
also clears a record.

For example, WQEs 40 to 47 of a connection pinned to path 1 sit in the intake when path 1 goes
down, and 40 has started. Once ``qh_sq`` holds the connection, the intake gives back 41 to 47 and
``sq_fetch`` goes back to 41. WQE 48, which was already in the work FIFO of ``qh_sq``, is dropped
when it arrives. When path 1 is up again, 40 is admitted and the promotion fetches 41 onwards.

A pinned connection holds at most six new packets in slots, four of them longer than 1 KB,
whatever the state of its link. Without this bound a link that stays up but gives no credit lets
one connection fill the slot table and most of staging with packets that cannot leave, and once
the link goes down nothing else gets a slot. Each intake entry registers a flag from the count of
its connection's new packets in slots, launching ones included, plus its admission requests in
flight. The flag is a cycle late, so it is raised one packet early to cover a request loaded in
the cycle it was computed. Packets of 1 KB or less count against the six only, so a connection
whose short packets wait for page-list walks still keeps several translations going.
``qh_tx_chk`` counts the same packets from the slot table (``a_pinned_slots``,
``a_pinned_long``).

The timer of a stranded connection still resends ``una`` every ``RETRY_TIMEOUT`` cycles, and each
resend would wait in a slot until the path came back. The resend unit therefore drops a resend of
such a connection when a resend of the same PSN is already waiting in a slot, when the connection
already has two resends waiting, or when no slot may be taken in the cycle it is ready, and
reports it done to ``qh_rel`` at once. A resend waiting for a slot would hold the resend unit, and
with it the resends of every other connection and the completions of its own entry, which
``qh_rel`` holds until the resend is done. The timer sends the PSN again later if it is still
open, and the retry limit still ends the connection.

When the connection moves to error, ``qh_rel`` tells ``qh_tx`` with the pulse that closes it in
``qh_reseq`` (``close_valid`` and ``close_idx``). A started entry of that connection that still
has packets to admit while its path is down is then cancelled like the later messages after a
kill. ``qh_rel`` completes that message flushed (or with status 2 when it holds ``una``) whether
its packets leave or not, and the items behind it must start to be flushed, which they cannot do
while it waits in the intake.

A message started on a connection in error is answered with a flush by ``qh_rel`` and takes no
PSN. Its entry asks for no admission and leaves like an invalid work item, giving back its pin and
inline window, but without a local error, because ``qh_rel`` completes it as flushed.

Reads and atomics change ``qh_tx`` in three places. A read or atomic request is a one-packet
message whose 16 or 32 operand bytes are written into its staging chunk from the WQE instead of
being read from host memory. The operands take the beat path of the inline window copy, so the
packet is ready as soon as its copy is issued. A resend of the request reads the WQE back and
builds the same packet. Response packet jobs from ``qh_resp`` wait in one register and take a free
slot that no admission request has been promised, in turns with the intake whenever both wait.
They translate with the remote-read right and the job's ``pd`` and launch on VC 1 with a chain
request that names the response sequence. An atomic response copies its 8-byte result like the
operands of a request. A response slot whose translation or payload read fails is not killed. It
gives its chunks back, waits for its outstanding bursts, and leaves as an error packet (``len``
zero, ``nak`` set, status 1 in ``aux``). Every job's end is reported to ``qh_resp`` when its packet
starts on a path, with its PSN, its resend flag and the failure flag of that packet.

The failure also reaches the other packets of the response that are already in ``qh_tx``. Slots of
one response (the same ``qh_resp`` entry) are ordered by PSN, not by age, because a resend of an
earlier packet can arrive after a later packet is already in a slot. A slot claims its chunks
only when no slot of its response with a lower PSN is waiting to claim, and it does not launch
while such a slot is still fetching. A resend of a lower PSN holds the later slots back only once
it has all of its chunks. Before that the later slots may hold the very chunks it waits for
(nine 4 KB packets fill staging), so holding them would stop the claim walk, and with it every
packet of the block, until the requester gives up. When a response slot fails, every live slot
of that response with an equal or later PSN, older or younger, becomes an error packet one cycle
later, and gives back its chunks first if it holds any. A slot does not launch in the cycle it
takes the failure.

Jobs that were already built in ``qh_resp`` reach ``qh_tx`` without the entry's ``error`` bit,
because that bit is set only when the error packet launches. To catch them we keep a per-entry
mark with the lowest failed PSN in ``qh_tx``, written before the failed slot may launch, and a
flag that is set once an error packet of the entry has been taken for launch. Everything taken
after it leaves after it, so the flag stands for an error packet that has left. That holds only
because an error packet is not taken while a data frame of its response is between its take and
the end of its trailer in a stream. Packets of one response go out on several paths, and a
packet leaves when its frame ends on the wire, so a 0-byte error packet started two cycles after
a 4 KB resend on another path would otherwise end first. Each stream keeps the response entry of
its frame going out, of its waiting frame and of the flit in its output register, and the union
over the streams is registered before the launch pick reads it. Slots taken and not yet started
are covered by their own state, because a slot stays in launch until its last staging read. A job that
arrives for a marked entry becomes an error packet if its PSN is not below the mark, or if it is
a resend and the flag is set. A resend below the mark that arrives before that still carries its
payload, as the interface specification requires, so it can never leave as an error packet ahead
of the first one. Live slots take the failure from the mark as well, from a registered compare.
That covers a packet at or after the mark that the launch gave back to its slot, and a resend
that was filled before the flag was set and has not launched yet. The flag reaches that compare
two cycles after the take, so response resends are not picked in those two cycles. The first new
(not resent) packet of an entry clears the mark and the flag, because ``qh_resp`` reuses an entry
only after every job of it has launched.

For example, take slots holding response PSNs 10 and 11 with their payload, and a resend of PSN 7
arriving behind them. While 7 waits for chunks, 10 and 11 may leave with their payload. Once 7
has claimed its chunks, whichever of them is still in its slot waits until 7 has its payload. If
the read of 7 fails, that slot becomes an error packet, and 7 leaves as the first error packet of
the response. Every packet of the response that starts after it is an error packet.

The bound checker (``qh_tx_chk``) watches the order of response packets after a failure. It
records per entry the lowest PSN whose own translation or read failed and whether an error packet
has left, and asserts the following:

================================ =============================================================
Assertion                        Rule
================================ =============================================================
``a_rsp_no_data_after_failure``  no data packet at or after a failed PSN is taken for launch
``a_rsp_no_data_after_error``    no data packet of a response starts once an error packet of
                                 it has started
``a_rsp_first_error_in_order``   the first failed packet of an entry to leave is at or after the
                                 lowest failed PSN
``a_rsp_data_ends_before_error`` no data frame of a response ends (its trailer taken by
                                 ``qh_link``) after an error packet of it has ended
================================ =============================================================

The first rule is checked at the take rather than at the start, because a packet that was taken
before a resend of an earlier PSN even reached ``qh_tx`` cannot be called back.

A work item whose message start is refused for a fence cannot simply be retried in the intake,
because the intake takes one work item at a time and every other connection would wait behind it
for as long as the read runs. It moves with its pin into a 4-entry fence buffer, and ``qh_rel``
blocks its connection at ``qh_sq`` until the connection has no read or atomic open. Every later
work item of that connection that reaches the intake while one is buffered joins it, and the
oldest buffered item is retried every 32 cycles while the intake goes on with other connections.
Four entries are enough for one connection, because ``qh_sq`` holds at most four fetched work items
of a connection beyond a block. When a second fenced connection finds the buffer full, the intake
waits as it does for a full message table.

In the RTL the later items of a buffered connection still enter a message entry first, and move
from there into the buffer one per cycle, oldest first, so work order is kept without a second
write port. For a retry the oldest item is lent to a free message entry, ahead of new work, and
asks for its start like any other entry. It counts as older than the unstarted entries of its
connection and younger than the started ones. Once started it leaves the buffer, and when refused
again it stays at the head and waits another 32 cycles.

Inline send path
----------------

An inline send on the fast path never waits for host memory. ``qh_sq`` builds its work item from
the doorbell, ``qh_tx`` starts it like any one-packet message, and once the packet has its
staging chunk the window is read from ``qh_host`` and written into that chunk through the beat
path of the realigner. The window is released in the cycle of the read, because ``qh_host`` holds
the read data until its next read. The copy lands in staging three cycles after it is issued, and
the launch pipeline takes at least five cycles from a ready packet to its first staging read, so
the packet is marked ready as soon as its copy is issued. A bound assertion checks that no
staging read reaches a slot whose copy is still in flight. The window beat takes a cycle with no
host beat, and new payload bursts wait while a copy is pending, so the copy cannot be starved.

The table accounts for the cycles from the W handshake of ``INLINE_DB`` to the first flit valid
on a link, on a cached context with the block otherwise idle. The budget splits the 30-cycle
target. The fast path figures were measured by the probe of the top-level testbench in test
``inline_fast_path`` (all eight windows, 1 to 64 bytes, each 28 cycles). The plain path is a
64-byte write posted with ``DOORBELL`` on a cached context in the same run, which is what an
inline doorbell off the fast path costs. Host memory in that testbench answers in 100 to 400
cycles.

=================================== ====== ========= ===========================================
Stage                               Budget Fast path Plain path (one measured run)
=================================== ====== ========= ===========================================
``qh_host``, W handshake to          3      2         2
``db.valid``
``qh_sq`` lookup and pick, to work   7      6         147, of which 137 wait for the descriptor
item valid                                            read
``qh_tx`` and ``qh_rel`` issue, to   6      12        538, of which 523 wait for translation
path request                                          and the payload read
path grant and chain answer          3      4         4
header, to frame start on the path   2      3         3
stream
link, to first flit valid            2      1         1
total                                23     28        695
=================================== ====== ========= ===========================================

In the fast path the lookup request leaves one cycle after ``db.valid`` and is answered three
cycles later, and the work item is valid two cycles after the answer. In ``qh_tx`` the message
start goes to ``qh_rel`` one cycle after the work item and is answered three cycles later. The
admission request leaves in the cycle after that answer and is answered three cycles later. The
admitted packet asks for its chunk in the cycle after the admission answer and claims it in the
next, and the window is read in the cycle of the claim. The packet asks for a path two cycles
after the read, and the chain answer comes three cycles after the chain request. ``qh_tx`` is over
its budget by six cycles, which the other stages make up. A message start or admission request
that finds ``qh_rel`` busy waits a cycle, so a send can take 29 cycles (``inline_latency`` seed
121 measures a mean of 28.0 and a worst case of 29 over 32 sends). The message start and the
admission could be merged for a one-packet message, which would save about four cycles, but that
changes ``qh_rel``.

qh_link
-------

Each of the four ports decodes received flits, runs the initialisation handshake, keeps the
credit counts of both VCs for its link's buffers at the peer and muxes control flits ahead of
data into a two-entry output FIFO. The eight receive buffers of 512 flits are each built from
four flit-interleaved banks of 128 x 128 bits (bank = address bits 1:0), so a read returns four
consecutive flits. The framing and the available count of each link's pair of buffers sit in
``qh_link_frame``, after the deskew stage.

On transmit, the word of a path of ``W`` links goes to its lanes in one cycle, flit ``j`` to
link ``pW + j``. Each lane keeps its own credit and its own buffer at the peer, as a one-link path
does, so flit ``j`` is charged to link ``pW + j`` and stored in that link's buffer. Each lane
counts its own place in the frame, restarted by the start of frame, and pays the 35-credit floor
at its first flit and one credit for each of its flits past the 35th. A striped path
then has ``W`` buffers of 512 flits, the same as ``W`` one-link paths. With one shared buffer a
4 KB frame of 260 flits would leave room for only one frame in flight, and a four-link path would
carry about 3 flits a cycle at best. The word is taken only when every lane of the path has room
in its output FIFO, no control flit waiting and credit on the word's VC.

A control flit on any lane costs the whole path one word, because the other lanes cannot run
ahead of it. We send the credit flits of a wide path on all its lanes in the same cycle, once any
lane is due, and space them at least 64 cycles apart while the counts keep changing. The counts
are cumulative, so a late flit loses nothing, and the cost stays below 2 % in both directions.

The grant works on the padded frame length, with the credit of the path's first lane standing
for the path.

On receive, ``qh_link_deskew`` pushes every data flit and marker into a 30-entry lane FIFO. Each
path takes up to a word a cycle from its lanes: starting at its pointer, it takes every lane that
shows a data flit, up to the last lane of the path or the first flit with ``eop``, and it stops
short of a start of frame or a change of VC so that a take never holds two frames. The pointer
is zero at every start of frame when the peer pads its frames, and a late lane only shortens the
take, because the next cycle starts at the late lane. Because the take follows the dealing order,
the deskew needs no timing alignment, and the FIFO depth only has to cover the 16-cycle skew
bound plus the transmitter's output FIFO. We keep the FIFOs in flops (4 x 30 x 134 bits) to stay
under the RAM wrapper threshold.

Every flit goes to the ``qh_link_frame`` of its own lane and is written into that lane's buffer at
the lane's next address. The deskew marks the flits at the first ``W`` places of a frame as the
first of the frame on their lane, and each lane applies the frame rules and the 35-credit floor
to its share of the frame as if it were a frame of its own, so the charges match those the peer
made on that lane. The frame limit of a lane is 260 / ``W`` flits. When a path's ``eop`` is taken,
every lane of the path closes its share, also the lanes that carried no flit in that word, so an
orphan is dropped on every lane alike.

``qh_link_order`` keeps a frame record for every frame, 16 per buffer, in the buffer of the path's
first lane and the frame's VC. The record holds the path width, the lane of the frame's first flit
and the start of its share in each lane. ``qh_rx`` and ``qh_place`` address a frame by its record
number and flit number (``RXBUF_ADDR_W`` is 13 bits, record in the top 4), so the usual frame
start plus offset arithmetic still works. A read of four flits from flit ``k`` looks up the record
and reads from every lane of the path at the lane's start plus ``k / W``, plus one on the lanes
below ``k mod W``. The wrapper then puts the flits back in frame order, still two cycles after the
request. For example, on a path of two links flits 3 to 6 come from lane 1 at its start plus 1
(flits 3 and 5) and lane 0 at its start plus 2 (flits 4 and 6).

The records are needed because the lanes of a path are not at one write address. A lane's buffer
may still hold frames of the one-link path it was before a change, and a frame padded for fewer
links than the path it arrives on leaves the lanes apart again. After a change a lane's buffer
also holds frames of two order queues, those of its old path and those of the new one, and
``qh_rx`` frees the two queues in any order. Each lane therefore keeps its shares in write order,
16 per lane and VC. A free marks the shares named in the frame's record, and a lane gives a share
back to ``qh_link_frame`` only once every older share of the lane is back. Otherwise the writes of
the new path could wrap onto a frame of the old path that is still held. A share freed at the head
of its lane goes back in the cycle of the free, so a one-link path returns credit exactly as
without the records. The records and shares are in flops (about 8,400 bits) because four lanes
write them, and frees and reads look them up, in the same cycle.

``qh_rxstream_if`` carries each lane's flits to ``qh_rx``, and the capture stage of the path's
first lane takes the valid lanes in order, up to four flits a cycle. It runs the CRC over them as
a chain of four 128-bit steps and takes the header and operands by their place in the frame, so a
word can bring the start, the header, both operands and the end of a short frame at once. An init
under a striped grouping also raises ``cut`` on every lane, and the frames open there end as if
cut by the next start of frame.

A grouping change runs through a small state machine. RUN moves to DRAIN once the target width
differs and all links have been up for 32 cycles. DRAIN blocks grants and waits for every path to
be idle. MARK queues one marker per port and switches the grouping when the last one has left.
The 32-cycle wait is there because a peer that was pending can still have a repeated init in
flight on one lane, and the skew could let it overtake a marker on another lane. An init from
the peer drops every marker queued in the deskew FIFOs, so a marker must never be in one at that
point.

An init decoded on a link empties the deskew FIFO of that link. The restart and the cut reach the
frame stage a cycle later, behind the flits the deskew stage took in the cycle of the init,
because under a one-link grouping such a flit arrived before the init and can be the end of a
whole frame. A flit that arrives on the link in the same cycle as the init goes into the emptied
FIFO, as do the flits after it. Without skew it is the first flit the peer sent after its
restart, often the start of a one-link frame. Dropping it would join the rest of that frame to
the frame the restart cut on the same link, and the joined frame would fail its CRC. With the new
start kept, the cut frame ends at that start as a framing drop.

The other FIFOs keep their flits, because the peer's credit counts on those links did not restart
and every flit it sent there must come back. When the receive grouping was striped, the flits
they hold at the init belong to frames that are swallowed. They come out one a cycle under the
one-link grouping, marked drop, and the frame stage gives each back with the charge of its place
without writing it (the floor for a flit that starts a frame, one for a flit past the floor). The
markers queued at any init are dropped at the head, because they belong to a change the peer
gave up.

Frames are padded for the grouping their header leaves in. ``qh_tx`` keeps the unpadded length
of the frame it is asking for and pads it with the width that ``qh_link`` shows on
``qh_txpath_if``. Markers change that width only while no frame is granted, but an init drops it
to one link at once, and a frame granted on a striped path whose header has not been taken then
leaves on the one-link path of the same number. The frame stream therefore pads again with the
width in every cycle until its header is taken, and the CRC covers the pad flits as sent. A
frame granted on path 1 of two links would otherwise leave on link 1 with two-link padding and be
dropped there. On receive, the deskew stage still tags every flit with the grouping in force when it is
popped, but ``qh_rx`` no longer checks the length against that tag. A switch regroups each of its
ports after the markers of the block on that port, so the grouping a frame arrives in is the
receiver's own, while its padding is the sender's. The two differ for as long as the two ends of
a pair are set to different widths, and a check against the tag would drop every frame whose
length does not fit both. ``qh_rx`` instead checks the length against the link of the slot. A
path of ``W`` links starts on a link numbered a multiple of ``W``, and a switch keeps link
numbers, so the padding for two links is taken in the buffers of links 0 and 2 and the padding
for four links only in that of link 0. We do not take every width everywhere, because then a
frame with one zero flit too many and a CRC over it would pass on links 1 and 3 and be placed.

With wide streams the sequence is the same. DRAIN sees a path idle only once its last word has
left the ``qh_tx`` pipeline and been taken into the lane FIFOs, and every marker enters its lane's
output FIFO behind that lane's last data flit. The width on ``qh_txpath_if`` changes in the cycle
of the switch, while no frame is granted, and each stream takes the new width at its next frame
start.

In the first cycle of a new transmit grouping ``qh_link`` raises ``regroup`` for one cycle. This
happens when MARK switches, and when an init drops a grouping wider than one link or a change that
was already sending markers. ``qh_rel`` uses the pulse to start new path chains.

The receive side has a pulse of its own. ``qh_link`` raises ``regroup`` on ``qh_rxstream_if`` in
the cycle after the deskew stage changes the receive grouping, when every flit of the old grouping
is already on the stream. ``qh_rx`` delays it two more cycles and then loads a counter for each of
its eight order queues with the frames queued there, and each pop lowers it. While a counter is
above zero or the pulse is on its way, the dispatch clears ``chain_valid`` in the check requests
it pushes to ``qh_reseq`` (the chain hold). A frame leaves its order queue only after its check
has been answered, so a packet checked once the hold is over finds every older frame of the
switch already marked. The hold costs eight 5-bit counters and four flops.

The grant logic keeps an 8-bit congestion score per path and orders the eligible paths by
{idle, enough credit, inverted score, credit}, so a two-level compare tree over four 20-bit keys
picks the winner within the cycle. Each path counts its frames from grant to the ``eop`` handshake,
and a path with two is not eligible. ``busy`` (one frame or more) is what DRAIN waits on.

========================================================= =====================================
Step                                                      Cycle
========================================================= =====================================
flit valid on ``link_rx``                                 c
flit in the deskew FIFO                                   c + 2
flit shown on ``qh_rxstream_if`` and written, one-link    c + 4
path
buffer read request                                       c + 5 or later, data 2 cycles after
path grant                                                g
first frame flit accepted on the path                     g + 1 or later
that flit valid on ``link_tx``                            one cycle after it is accepted
========================================================= =====================================

The credit loop of one link is proved with SymbiYosys in ``formal/link``. The wrapper joins a
sending port to a receiving port and its ``qh_link_frame``, with a buffer of 80 flits per VC, an
init period of 8 cycles, a credit period of 16 and a gap of 2. Both fabric directions stall at
random and reset can come in any cycle. The sender follows the floor: a frame start needs 35
credits and is charged 35, flits 2 to 35 are free, and every later flit needs and is charged one.
A frame is at most 80 flits long, and the consumer frees whole frames, oldest first. Each data
flit carries its place in the frame, so the wrapper can follow every frame in flight.

The proof is full, by k-induction of depth 2 (about 70 s with Bitwuzla, which finishes where Yices
did not). These properties are proved:

============================ ===============================================================
Property                     Meaning
============================ ===============================================================
``a_data_has_credit``        a data flit leaves the sender only with the credit it is charged
``a_credit_within_space``    the credit handed out beyond what has reached the buffer fits in
                             its free space
``a_no_overrun``             no data flit reaches a full buffer
``a_frames_fit``             the buffer never holds more than two frames (80 / 35, rounded
                             down), so its order queue cannot overflow
============================ ===============================================================

They hold because of the strengthening invariants next to them in the wrapper. The main one is
conservation: for each VC, the credit the sender may still spend, the charge of the flits in
flight and the charge ``held`` by the frames in the buffer add up to the buffer size. The others
tie ``occ`` and ``held`` to the frames the consumer model keeps, keep the flits on the wires in
frame order, order the credit counts in flight between the sender's limit and ``avail``, and
describe the handshake (no data or credit in flight from before a restart, and an empty buffer
until the sender is up). The cover task reaches two frames held, a frame start held back by the
floor while the buffer still has free flits, and a credit returned after a free, within 24
cycles. A full buffer takes more than 80 cycles and is not covered. ``qh_link_chk`` carries
``a_data_has_credit``, ``a_credit_within_space`` and ``a_no_overrun`` as concurrent assertions
over all four links of the full unit, where the buffers are 512 flits.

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
of writes.

The order queue needs no more than 16 entries because of the credit floor. Every frame costs at
least 35 credits of its 512-flit buffer, so a buffer holds at most 14 frames, and a credited frame
always finds an entry. We considered sizing the queue for the 170 smallest frames a buffer can
hold instead, but that takes 8 x 171 entries of 28 bits with four read pointers each, and the
floor costs nothing for frames of 512 bytes or more. On the sending side ``qh_link`` keeps a flit
count per path and charges 35 at the start of frame and one for every flit past the 35th, and a
start of frame waits for 35 credits. On the receiving side ``qh_link_frame`` returns
``max(n, 35)`` when ``qh_rx`` frees a frame of ``n`` flits, and keeps the credits of the frames
still held for the count it advertises after an init. A flit it drops goes back at once with the
charge of its place after the last start of frame on its VC, so the flits a cut frame drops past
its 35th go back one each and orphans within the floor go back with nothing. A frame that nevertheless arrives with 15
frames queued (a peer that ignores the floor) gets a dropped entry, which absorbs further frames
while the queue is full and is freed as DROP_BUSY.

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

A send gets no translation. Its sequence check answers, besides the result, whether its PSN
equalled ``epsn``, and the send then goes to ``qh_place`` as one command carrying that flag, the
ring named by the context's ``rring`` and its completion record. Every send is a record packet at
the sequence check. Its RX_PKT is counted by ``qh_place`` once it has a slot.

Reads and atomics add these cases to dispatch. The capture stage keeps the first two payload
flits of every frame in its slot as operands, and a waiting frame takes them from the same
four-flit read-back as its header. While ``CTRL.enable`` is clear, read and atomic requests and
their responses get no lookup and are dropped as DROP_CONN.

A request asks ``qh_tpt`` as soon as its lookup hits, like a write, so the region walk overlaps the
sequence check. A read asks for a check-only translation over its read length with the
remote-read right, and an atomic for a one-page translation of 8 bytes with the alignment check and
the remote-atomic right. The answer is only acted on once the check has marked the request, so the
outcome is the one of the check order. A read or atomic is a record packet at the sequence check.
A failed translation clears the mark with its record and sends an access NAK. Otherwise the slot
number goes into a 4-entry offer FIFO, and ``qh_resp_if`` is driven from the slot table at the
FIFO's head, because the slot cannot change before its answer is taken. The answer arrives one cycle
after the handshake and is written back to the slot. An accepted request goes to ``qh_place`` as a
zero-length command with a start record naming its responder entry, with ``hold`` set for an
atomic. A refused one is cleared with its record and NAKed with retry later at its own PSN. The
request's pin is released only after the answer, because ``qh_resp`` takes its own pin in the cycle
it accepts.

A response packet is checked against the response window (``chk_rsp_seq``) and translated through
its ``rkey`` field with the local-write right, then placed like a write with a response record
(opcode, ``aux`` and the last flag) and ``rsp_seq`` set on its commands. If that translation fails,
the packet is still marked and reported placed without data, with a record of status 4, and no
NAK is sent, because the responder did nothing wrong. That record is only known to be needed after
the mark, so every response packet is a record packet at the sequence check. An error packet asks
for no translation and is reported in the same way, with the status 1 it carries. A response
refused for a busy lookup gets a busy NAK with ``busy_nak_rsp`` set. ``qh_reseq`` answers a
response of a connection that is closed or in error with a window result and the ``epsn`` flag
set, a pair that never comes otherwise, and the packet is then dropped as DROP_CONN without reply.

An acknowledgment goes to ``qh_rel`` as before and, when it has ``rack`` set or is a NAK with
``nak_rsp`` set, also to ``qh_resp`` on ``qh_rack_if``. A NAK that names a response PSN reaches
``qh_rel`` as a plain acknowledgment, so its cumulative PSN and congestion marks are still used.
Its dispatch waits until both FIFOs have room.

qh_tpt
------

Both request ports share one five-stage pipeline that reads the region cache and then the TLB,
taking one request a cycle and alternating between ports. The region cache holds 64 entries,
direct-mapped on the region index. The TLB holds 256 entries in 8 banks of 32 sets: the bank is
page bits 2:0, the set is page bits 7:3 XOR page bits 12:8 XOR index bits 4:0, and the tag is the
index with page bits 36:8. Page bits 12:8 are folded into the set because buffers that lie a power
of two apart would otherwise share one set. For example, the 16 connections of ``throughput``
read buffers 512 KB apart, and with the set taken from page bits 7:3 alone the eight even
connections shared one set and evicted each other's lines. A request that misses parks in one of
8 slots and joins a walk already fetching the same 64-byte line, or starts one of four walks. A
page walk fills all eight TLB entries of its line, so a sequential stream misses once per 32 KB. A parked request replays with the data its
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

For reads and atomics a request may ask for any of the five rights, and it carries two more flags
and a 24-bit length. A check-only request (a read at the responder) compares ``offset`` plus the
24-bit length with the region length, ignores ``len``, and is answered after the region checks with
a zero address and segment length. It reads no page list, so a read of up to 16 MB is checked at
once, in 5 cycles when its region is cached. The alignment flag (an atomic) adds a check after
bounds that fails with status ALIGN unless ``fbo + offset`` is a multiple of 8, before any page
list is read. A request with neither flag is handled as before. Only the receive port takes the
two flags, since reads and atomics are checked where they arrive, and the transmit port's are
ignored.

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
98 % busy.

Sends take their slot in two stages ahead of the decode, so every command spends two more cycles
there, and AW and W are valid 9 cycles after the command. The ring unit ``qh_place_ring`` keeps each
ring's base, sizes, CQ, enable, PI and CI in flops, with up to four slot numbers read ahead from the
free list and a count of the entries fetched or in flight past CI. In the lookup stage the send at
the head of the command queue copies its ring's state and the slot number held for CI, and in the
next stage it is decided from that copy. It either takes the slot, advancing CI, or is turned into
a free of its frame and a refusal. A send is refused only when its ring is disabled, its payload
does not fit a slot, a CFG write reached its ring after the lookup, or the ring has no free slot
for it (``PI - CI`` below 2, or 0 for the send at its connection's cumulative point). A send to the
ring that is being decided waits one cycle in the lookup stage so that it sees CI after the commit,
which caps one ring at a send every two cycles.

When the ring has a free slot but the number for CI has not arrived yet, the send waits in the
decision stage, and its copy is taken again from the live ring state every cycle until the number
is there. The commands behind it wait too, so the streams below are sized to make this rare. A
number that lands between the lookup and the decision is therefore picked up a cycle later rather
than costing the send a retry.

Refusals wait in a 4-entry queue and go to ``qh_reseq`` on ``qh_placed_if`` ahead of placed
reports, where they clear the mark and raise the NAK as a clear and a NAK from ``qh_rx`` would. The
slot is given out whatever the ring's CQ holds, because the completion entry is only written once
the cumulative point passes the send.

The read-ahead scan visits one ring per cycle and issues a one-beat read of the next free list
entry while the ring has fewer than four entries ahead and ``PI - CI`` covers one more. Four reads
are in flight at most, each in a table entry that keeps its ring, position and word. A CFG write
cancels the reads of its ring still in flight, so a stale slot number never lands.

The scan alone gives a ring at most one slot number every 64 cycles, far short of a ring that takes
a small send every few cycles. Two busy rings therefore also get a stream each, which reads the
ring's free list a line at a time into a buffer of 4 rows of 32 entries (2,048 bits of flops per
stream). Entry ``e`` sits in row ``(e / 32) mod 4`` at word ``e mod 32``, so a line drops into its
row without a shift. A ring of fewer than 32 entries repeats within the line, and word ``w`` then
takes line word ``w mod 2^SIZE``. A stream issues a read whenever one of its four line reads is
free, covering entries from its next entry up to the end of the line, PI, or 128 entries past CI,
whichever comes first. The scan skips a ring that has a stream, and the ring's own four entries
are used up first.

A stream that is off attaches to the ring of the next PI write or slot take that has none. A send
waiting for its number brings a stream to its ring, the idle one if there is one, otherwise the
stream that served the older take, once that stream's line reads are back. The numbers it held
for its old ring are dropped. Two rings never share a stream, so two busy rings keep their own
and do not take the line reads from each other. A third busy ring still moves a stream, at the
cost of one host round trip of waiting. With host latency of 100 to 400 cycles, four line reads of
32 entries keep one ring at a send every 4 cycles or better. The scan and the two streams take
turns at the read port, which they share with ``qh_tpt`` through ``qh_place_rd_share``. That block
tells the data apart by tag bit 7, so ``qh_host`` keeps its four read clients. Within placement,
tag bit 2 marks a line read and bit 3 names its stream.

For reads and atomics every command carries ``rsp_seq`` and ``hold``, and ``qh_place`` passes both
to ``qh_reseq`` with the placed report. A response packet is placed like a write and reported with
``rsp_seq`` set. A request that the responder has accepted comes as a zero-length command with its
start record, and an atomic's also has ``hold`` set. Such a command takes a tracker like any packet,
frees its frame and is reported once it leaves the step engine, since it has no write to wait for.
Note that reports of different packets leave in any order, each once every B response of its own
packet is back, and refusals go ahead of them, so ``qh_reseq`` must not rely on report order.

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
stage 2 of a check, lowered by a clear of a record packet, by each record sent to ``qh_cq``,
``qh_rel`` or ``qh_resp``, and by the placed report of a response packet that parks no record.
Stage 1 adds a check in stage 2 to it, so two record checks back to back see each other.

The acknowledgment builder reads one entry at a time and applies what it reported once the
acknowledgment has been taken by ``qh_tx``. It does not read an entry whose fill is queued or in
the pipeline, and a report whose connection no longer matches the entry is ignored, so a refill
never inherits the acknowledgment of the connection before it. After each report the entry's
unreported advance is recounted from the cumulative point, and a leftover NAK raises the flag
again while leftover progress or marks restart the timer. A mark on a path that the
acknowledgment in flight already reports is kept in a separate register until the report is
applied, because clearing the reported bit would otherwise clear it too. Busy NAKs from ``qh_rx`` wait in their
own 4-entry queue and take turns with the built acknowledgments.

The timer of an entry is a waiting bit and a 16-bit start in a 256-entry RAM. The start is
written with a free-running cycle count when the timer starts (an advance or mark while the bit
is clear), and later arms leave it, so the timer keeps its oldest event. A scan reads one entry a
cycle and raises the flag when the count has moved ``ACK_TIMER`` past the start. The builder's
read of an entry clears its bit, because that acknowledgment reports everything so far. An arm
that comes after the read and no later than the take by ``qh_tx`` sets the bit without writing a
start. The scan then passes the entry over until the ack-sent update, and the update writes the
cycle of the take as the start, so that progress is timed from the take. An arm after the take
starts the timer at its own cycle as usual. A start written
in the cycle the scan reads it comes back as the old word, so that one visit is skipped, which
is harmless because the next visit still comes within 256 cycles of the start. A fire in the same cycle as an arm of its
entry still clears the waiting bit, because the acknowledgment it raises reports that progress,
or the recount after it starts the timer again.

Flagged entries are picked round robin. The pick is a one-hot grant, the first flag after the last
pick or else the first flag of all, found with prefix ORs over the 256 flags. The grant clears the
picked flag directly, and only the read address of the builder's RAM and the registers of the
pick take its encoded index. The read decision asks whether the entry in stage 1, in stage 2 or at
the head of the fill queue is the pick, by testing that entry's flag against the flags between it
and the last pick, so neither the grant nor its index is on that path.

A send refused by its ring comes back from ``qh_place`` as a placed report with its refuse bit set.
That report clears the received bit and sets the placed bit, gives back the record it reserved,
adds the NAK it carries to the entry's owed NAKs, and releases the short pin like any placed
report.

Owed NAKs
~~~~~~~~~

Each entry keeps the NAKs it owes in a third RAM beside the two bitmaps, read and written by the
same stages and bypassed the same way. The word holds six places and one lost predecessor past
each window. A place names its PSN by the low bits that index the window, which is enough
because nothing owed lies below the cumulative point.

=========================  =====  ==========================================================
Field                      Bits   Contents
=========================  =====  ==========================================================
``slot[i].valid``          1      the place holds a NAK
``slot[i].rsp``            1      the PSN is of the response window
``slot[i].reason``         2      1 lost, 2 retry later, 3 access
``slot[i].psn``            8      low 8 bits of a request PSN, low 5 of a response PSN
``far_valid``, ``far_psn`` 2 x 25 lowest lost predecessor past each window
=========================  =====  ==========================================================

That is 122 bits per entry and 31,232 bits for the 256 entries, against 160,256 for the earlier
word of a 2-bit reason per PSN. The cost is the limit of six. A seventh NAK is dropped and
counted in NAK_OVERFLOW, and its packet waits for the sender's timer, which must cover NAKs lost
in the fabric anyway. Six NAKs outstanding on one connection need six losses or refusals inside
one round trip, which none of the loss tests reaches. We also looked at deriving lost NAKs from
the holes of the bitmaps with a pointer per window and refusals from the refused marks. That
needs no limit, but a hole is no evidence of loss on a sprayed connection, and the mark cannot
tell a retry-later refusal from an access fault, so it still needs a reason and a sent bit per
PSN.

The module ``qh_reseq_owed`` holds this logic. Stage 1 applies the operation to the places. A
check found new frees the place of its PSN and, when its chain predecessor is lost, puts a lost
NAK there unless that PSN is owed already. A check refused for the pool, a NAK from ``qh_rx``
(access, or the responder's retry later) and a ring refusal write their reason into the place of
their PSN or into the first free place. An ack-sent update frees the place of the PSN it
reported if the reason there is still the one reported, or if it reported a lost NAK, because
that resend answers a refusal that came after it too. A fill and a gather free every place.

Stage 2 picks the head of the set among the six places and the two far PSNs, by rank (lost
request, far request, lost response, far response, retry-later request, retry-later response,
access) and then by offset from the cumulative point, and writes it into the state word's
``nak`` fields. The builder reads those from its own copy, so it always reports the current head.
Stage 1 also rotates a mask of the refused PSNs that owe nothing, whose NAK has gone, and a
request retry-later NAK is passed over while the first of those lies below it. Any write that
turns the state word's ``nak`` on raises the flag, which covers a NAK that stops waiting when
the copy of the lower PSN is marked. An advance frees the places it passes, although nothing
owed is ever passed. A refused PSN stops the advance, and a lost PSN is freed when it is marked.

An ack-sent update whose NAK is freed while more remain leaves ``nak`` set, and the builder's
usual rule raises the flag again at once. A NAK that arrives while an acknowledgment is being
built or is waiting in ``qh_tx`` is written into the set, and the flag raised by that ack-sent
update carries it in the next acknowledgment. The owed NAKs therefore never wait on transmit,
and placement and ``qh_rx`` never wait on them.

The ack-sent update lands a few cycles after ``qh_tx`` takes the acknowledgment, and until then
the reported PSN keeps its place. A NAK for that PSN raised in between merges into the place, and
the update would then free it, although the NAK came after the take. The builder therefore keeps
a taken bit from the take to the update, and a keep bit that stage 2 sets when an operation raises
a NAK for the reported PSN after the take. A check counts as raised in its stage 2, where its
answer is decided. A NAK from ``qh_rx`` or a ring refusal counts from when it was given, so
``qh_reseq`` notes how many entries of the NAK queue were there at the take. With the keep bit set
the update leaves the place owed, and a gather before the update keeps that NAK for the eviction
queue.

A lost NAK that merges this way leaves the reason of the taken NAK in the place, since a lost NAK
never overwrites a reason. The builder therefore also notes whether every NAK that set the keep
bit was lost. If so, and the take has freed the place by the rule above (the reported NAK was
lost, or the place still holds the reported reason), the update writes lost into the place, and
the gather does the same for the eviction queue. For example, with an acknowledgment naming 105
as retry later taken in cycle t and a check in stage 2 at t + 1 finding 105 lost, the next
acknowledgment names 105 as lost. A refusal after the take has already written its own reason
into the place. A reported far PSN that such a lost NAK has put into a place of the window is
dropped from the far register, so it is not owed twice. The bound checker asserts that a lost
NAK raised at or after the take for the reported PSN leaves it owed as lost after the update, on
reads with no refusal of the entry after them (``a_renewed_nak_lost``).

``formal/reseq`` checks stages 1 and 2 on one entry that is fed back its own writes, with one
operation every other cycle as the busy test of stage 0 gives, and watches one free PSN. It
asserts that the PSN is marked at most once until it is cleared, refused or passed, that the
cumulative point passes it only once it is marked and placed, and that neither the NAK written
into the state word nor any owed place names it while it is marked. PSNs are kept within 8 of
the entry's first cumulative points, and the check is bounded to 7 cycles, which covers two
operations. The bound checker asserts the same rules on every entry in simulation
(``a_mark_once``, ``a_advance_marked``, ``a_no_nak_received``, ``a_owed_not_received``), and also
that no PSN is owed twice and that each record pick of a release job is the lowest offset left
(``a_release_order``).

At a gather the entry's places go with its state into the queue of acknowledgments due at
eviction, less a NAK the builder has already read, and the gather frees them in the RAM. The
rule is the one of the ack-sent update, so a refusal written over the read NAK after the read
stays in the queue, unless the read NAK was a lost one. The
builder sends the head from that state, then one acknowledgment for each other place, in the
order above but without the retry-later wait, since the window is gone. ``qh_rx`` gives its pin
back as it pushes a clear, NAK, re-acknowledgment or mark, so a gather can overtake these in the
side queues. At each gather we count the entries in each of the four queues, and a fill waits at
stage 0 until those entries have left, so they still reach the connection that raised them. A
per-entry bit notes entries gathered and not yet refilled, and a refill of such an entry queues
whatever the old connection made due in between (flag up, timer running or places taken) in the
same way as the gather does.

A refused PSN is marked with placed set and received clear, which no other state uses. A check
refused for the pool, a clear and a ring refusal all leave this mark, a check that takes the PSN
again replaces it with received, and the chain check counts it as present, so the refusal's own
NAK is its only resend. The advance looks at placed and received together and stops at the mark.
Busy refusals have no entry, so ``qh_reseq_refused`` keeps up to eight of them by connection, PSN
and sequence. The chain check of stage 1 compares its predecessor with all eight, a check found
new in stage 2 drops a match, and an entry ages out after three to four ticks of a 4,096-cycle
counter. The busy NAK room that ``qh_rx`` sees includes two free entries of this table.

An entry given up with an acknowledgment due still owes it to the sender. A gather reads the
entry like any operation, and when it reaches stage 2 with the entry's flag up, its timer
running or a NAK owed, the state it read and its owed places go into an 8-entry queue, and the
flag, the timer and the places are cleared. The
builder sends these ahead of busy NAKs and built acknowledgments, with ``rack`` set and no ack-sent
update, because the entry is about to be refilled. A re-acknowledgment marks the entry dirty, so
an entry that owes only a duplicate's acknowledgment is gathered too.

The file ``qh_reseq.sv`` holds the side queues, stage 0, the RAMs and the gather answer.
``qh_reseq_apply`` holds stages 1 and 2 with ``qh_reseq_owed`` for the owed NAKs,
``qh_reseq_ack`` stage 3 and the acknowledgment builder,
and ``qh_reseq_pool`` the parked records. The pool keeps the connection, PSN, kind and last flag of
each record in flops, because every advance compares all 64, and the record bodies (64 x 152 bits)
in a RAM wrapper. A release job runs in three steps. The head advance loads a candidate bit and a
9-bit offset per record into registers, and the advance leaves its queue. Each cycle the lowest
candidate offset is picked into a register and its candidate bit cleared. The cycle after, the
pick is released if its output FIFO has room, counting the push still on its way: the body is
read at the picked address, the place is freed and the record count lowered, and the record is
pushed a cycle later. The next advance loads once the last pick of the job has gone. The free
place for the next park is also found a cycle ahead from the next state of the valid bits, so
the body RAM takes its addresses from registers. No record in an advance's range can park after
the advance is loaded, because every PSN it passes was placed, and its record parked, before the
advance was queued.

Reads and atomics add a second window per entry, for the response sequence. Its received and placed
bitmaps of 32 PSNs sit in a 256 x 64 RAM beside the request window, and ``resp_epsn``, the count of
response PSNs not yet reported and the NAK's sequence bit sit in the state word next to ``epsn``.
Together that is the 88 bits per entry of the plan. The acknowledgment builder keeps its own copy of
the fields it reports, written with every write of the state word. It leaves out the two counts of
unreported progress, which only the pipeline reads, so the copy is 256 x 129 bits against 256 x 143
for the state word. A check, a clear or a placed report names its sequence, and both windows go
through the same stages, so the cycle-level behaviour and the hold on an entry in the apply stage
carry over. The response advance is a find-first-zero over 32 bits. The check answer's flag of
whether the PSN equalled its cumulative point, built for sends, also serves the responder's last
entry. A fill loads ``resp_epsn`` from the record and clears the response bitmaps, and a gather
returns ``resp_epsn`` alone.

An entry whose connection is in error has a closed bit, set by ``close_valid`` from ``qh_rel``
and by a fill of a record with ``error`` set, and cleared by a fill without it. A response check
on a closed entry marks nothing and answers ``CHK_WINDOW`` with ``chk_resp_at_epsn`` set. That
pair never comes otherwise, because a PSN at the cumulative point is always inside the window, so
``qh_rx`` can tell the closed entry apart and count the drop as DROP_CONN. A receiver that ignores
the flag still drops the packet without a reply.

The record pool sits in its own module, ``qh_reseq_pool``, and records carry their kind. An
advance of either window queues one release job when the connection has a record parked, and the
job hands out the records it passes in PSN order: completion entries to ``qh_cq``, start records to
``qh_resp`` and response records to ``qh_rel``, each through a small FIFO. A response record gives
``qh_rel`` the entry, the request PSN and status from ``aux`` and the packet's ``last`` flag. A
start record is released when the request point reaches its PSN, not only when the point has
passed it. A placed report with ``hold`` parks its start record and leaves the PSN unplaced, and
when that PSN already equals ``epsn`` it queues a release job of no length, so the record goes out
as it is parked. The atomic placed reports from ``qh_resp`` merge with those of ``qh_place`` in
front of the check stage, ahead of them, and release no pin because ``qh_resp`` holds its own.
Every response packet is a record packet at its check, and a response packet placed without a
record gives its count back. A placed report is taken only while the release queue has room for
it and for the two reports ahead of it in the pipeline.

An acknowledgment carries both cumulative points, and its flag is raised by either window. Every
acknowledgment built from an entry has ``rack`` set and reports ``resp_epsn``, ``nak_rsp`` says
which sequence its NAK names, and a busy NAK has ``rack`` clear and takes ``nak_rsp`` from
``qh_rx``. The response window counts its advance against ``min(ACK_COUNT, 16)`` so that its
32-PSN window never closes before an acknowledgment is due, and it raises the flag at once when
its point passes the last packet of a response, because the responder holds an entry until then.

While a response acknowledgment is due, ``qh_reseq`` holds a short pin on the entry. A third
stage after the write-back looks for a parked response record with ``last`` set inside the
response advance, one compare per record, because the release job of that advance has not yet
run. A report that passes such a record sets the entry's response-due bit and raises the flag,
even when the flag is already up for another reason or an acknowledgment is being built. The first
report to set the bit keeps its pin, and every placed pin now goes back one cycle later than
before, from that stage. The builder notes whether the bit was set when it read the entry. When
``qh_tx`` takes such an acknowledgment, and no other response was passed after the read, the bit
is cleared and its pin is released. The release waits for a cycle without a placed pin, so the
placed reports are held back at stage 0 for a few cycles and no new acknowledgment is read until
it has gone. A bit that stays set has its flag up already, so the next acknowledgment follows at
once. The requester's context therefore cannot be evicted with the acknowledgment due, and the
responder never waits for its timer to learn that a response arrived. Each response advance also
sends a progress event to ``qh_rel``, which coalesces it per entry.

qh_rel
------

Every request from ``qh_tx``, every received acknowledgment, every fill or gather of the sender
group and every entry due on the timer wheel goes through one pipeline of three stages. The pick
stage (``qh_rel_pick``) chooses one operation and registers it with its entry number. The read
stage (``qh_rel_store``) addresses the state, chain, answer and message-table RAMs straight from
that register, and the decide stage (``qh_rel_decide``, which holds no state) decides, writes the
RAMs back and answers. The decide stage keeps its table searches in ``qh_rel_table``, its timer
terms in ``qh_rel_timers`` and the holds at ``qh_sq`` in ``qh_rel_hold``. No RAM address passes through a compare, a queue level or the head
pointer, so the pick has a whole cycle to itself. The state word keeps the sender group of the
context record without its reserved bits. A connection's message table is a ring of 8 entries
holding the low 20 bits of each message's last PSN, its opcode and the low 5 bits of its WQE
index. Completions leave in table order, one per
pass, driven by a pending bit per entry, through a 4-entry FIFO to ``qh_cq``. The long pin of a
connection is taken when its table goes from empty to one message. The last completion of a table
carries the release with it, and the pin is given back when ``qh_cq`` takes that completion, because
``qh_cq`` reads the connection's send queue by entry number before it takes a completion. A release
waits in a 2-entry queue while the decide stage takes a pin in the same cycle, and a completion
with a release waits at the head of the FIFO while that queue is full. A message start can
therefore take a second pin on the entry before the first one is given back.

============ ======= ==================================================================
Stage        Cycle   Work
============ ======= ==================================================================
Pick         t       priority pick of one source, source handshake, request registered
Read         t + 1   every RAM read at the registered entry, the message table as a
                     whole row of 8 slots
Decide       t + 2   bypass merge, head slot selected, decision, RAM and flop writes,
                     queue pushes, gather answered
Answer       t + 3   registered answers to ``qh_tx``, pin taken, dirty mark, block and
                     unblock, RAM writes
============ ======= ==================================================================

The pick order is gather, fill, local error, acknowledgment, answer, completion, resend pass,
wheel entry, response progress, hold pass, chain, admission and message start. ``qh_tx`` gets its message,
admission and chain answers three cycles after the handshake. A gather is answered straight from
the decide stage, without the answer register, because every owner of a context group returns it
exactly two cycles after the request.

The message table is eight RAMs of 256 words, one per slot, read together at the entry number. The
decide stage takes the slot at the head pointer for a completion, a wheel entry or an
acknowledgment, and the stored slot for a resend pass.

A slot keeps only the low bits of its PSN and WQE index, because the rest follows from the state
word. Every message of the table starts at or after ``head_first``, and the table reserves at most
8 x 65,535 PSNs, which is less than 2^19. The table lookups therefore compare the 20 kept bits
modulo 2^20, which orders any two PSNs less than 2^19 apart exactly as the whole PSNs would. The
PSNs that leave the stage (the new ``head_first`` of a completion and the first PSN of a resend)
are rebuilt from the kept bits and ``head_first``: the upper four bits are those of
``head_first``, plus one when the kept bits are below its low 20 bits. In the same way every WQE
of the table lies within 31 indices of ``sq_comp``, because a table holds 8 messages of at most
two send-queue slots each, so the index is ``sq_comp`` plus the kept 5 bits minus the low 5 bits
of ``sq_comp``, modulo 32. ``qh_rel_chk`` checks both spans on every message start
(``a_wqe_near``, ``a_table_span``). Messages take consecutive PSNs, so the first
PSN of a slot is the last PSN of the slot before it plus one, and that of the head slot is
``head_first`` in the state word. The lookups compare against the last PSNs directly (a PSN is at or
after the first PSN of a slot exactly when it is after the last PSN of the slot before), so no
adder sits in front of the compares. A flushed message takes no PSN but records ``next_psn`` as
its last PSN. The first PSN worked out for the message after it is then one too high, which is
harmless because every message after a flushed one is flushed too and lookups only run below the
failed PSN. The completion of a flushed message sets ``head_first`` to ``next_psn`` and not to one
past its last PSN. Otherwise ``head_first`` would pass ``next_psn``, and the next flushed
completion would rebuild its last PSN 2^20 too high from the kept bits, because they are then below
the low 20 bits of ``head_first``. ``a_head_first_kept`` checks on every completion that
``head_first`` stays at or below ``next_psn``.

The head pointer, the message count, the open read count, the fence flag, the hold flag and the
chain valid bit of the request's path are flops per entry. The read stage selects them at the
registered entry number into registers, next to the RAM read, so the 256-way selects are out of the
decide stage. When the decide stage changes the same entry in that cycle, its new values are
registered instead. The pending and progress bits sit in the pick stage and are only set and
cleared there and from the decide stage.

Every input of the state, chain, answer and message RAMs comes from a register. The read address
is the request register, and the read enables are registered next to it by the pick. The decide stage's writes (the state word, the chain
word, the answer word and one message slot, with an enable per slot) are registered and reach the
RAMs in the next cycle. Operations of one entry can follow each other in every cycle, so an
operation in the decide stage can miss two writes in the words it read: the one its predecessor
decided in the cycle of the read, and the one the RAM took from the write registers in that same
cycle, because a RAM returns the old word when it is written and read together. The write registers
and a second register stage behind them cover both, and the decide stage takes the newer of the two
when its entry number matches. The matches are compared a cycle ahead between registered entry
numbers, so only a register drives each merge select. A write decided three cycles ahead is already
in the RAM when the read happens. The word read therefore passes two levels of mux before the
decide stage takes it. It is not registered first, because a read register would add a cycle to
each of the message, admission and chain answers, three cycles in all on the inline fast path,
which takes 28 or 29 cycles against 30, and ``qh_ctx`` takes every gather answer exactly two
cycles after its request. The cases are these:

=========================================== ============================================
Same entry, back to back                    How the second operation sees the first
=========================================== ============================================
any write, then any read of that RAM        write register or second register of the RAM
message start, then completion or resend    message slot bypass, ``next_psn`` in the
                                            state bypass
completion, then completion                 head and count flops, state bypass
                                            (``head_first``)
completion, then message start              count flop, the new slot is written at
                                            ``head + count``
acknowledgment, then completion             state bypass (``una``)
answer, then answer or completion           answer word bypass
fill, then anything                         state bypass, flops cleared by the fill
anything, then gather                       state bypass, answered from the decide stage
=========================================== ============================================

The lowest pending entry is picked by a registered tree of pairs (``qh_rel_lowest``), one cycle
behind the pending bits, and the pick clears the bit. The tree therefore still shows an entry in
the cycle after its pick, so no completion is picked in the cycle after a completion, and
completions go at most one per two cycles. A registered flag does this, because a compare of the
tree's index with the read stage would sit ahead of the whole priority chain. A bit set by the
decide stage wins over the clear of the same cycle.

Local errors, acknowledgments and answers go ahead of completions, resend passes, wheel entries,
progress passes and the requests of ``qh_tx``, except in the cycle after one of them was taken
while a later source waited. Under an acknowledgment in every cycle the later sources therefore get
every other cycle. Gathers and fills always go first, because a gather has no ready and a fill
comes before everything else of its entry. A message start is not picked while a local error waits
in its queue or is arriving, because the error may belong to an earlier message of the same
connection, and the start must then be flushed.

Every queue that the decide stage pushes keeps room for the two operations in the read and decide
stages. A pick that may push into a queue therefore needs the queue's level at most its depth less
three. The levels are registers of the FIFOs, and the pick result is registered, so the compares
stay out of the RAM address.

================================= ===============================================
Queue (4 entries each)            Operations that may push
================================= ===============================================
completions to ``qh_cq``          completion
resend passes                     lost NAK, wheel entry
resends to ``qh_tx``              resend pass
timer inserts of the wheel        retry-later NAK, wheel entry, chain
================================= ===============================================

Work queued for an entry can outlive an eviction and refill of that entry. A resend pass carries
its connection and is dropped in the decide stage when the state word names another one, or when
its slot has left the table or no longer holds the PSN. The table holds the long pin until it is
empty. Outside an error an empty table means ``una`` has reached ``next_psn``, so a refill of the
same connection leaves no PSN open for an old pass. A connection in error empties its table with
``una`` still behind, for example at the retry limit, so we also count the resends of each entry
from the second pass until ``qh_tx`` reports their end, and nothing of the entry completes while
that count is not zero. The pin therefore outlasts every resend, and software cannot rebuild the
connection under one. A wheel entry or a completion that meets a refilled entry sees an empty table
and does nothing.

Response progress events from ``qh_reseq`` have no ready. Each one sets a progress bit of its
entry, which a second ``qh_rel_lowest`` tree picks like the pending bits, so events for one entry
coalesce and none is dropped. An event only renews the timer of a waiting read, so one pass after
any number of events does the same as one pass per event. An event wins over the pick's clear of
the same cycle, and a fill clears the bit of its entry.

Hold passes come from a third tree over the want bits of ``qh_rel_paths``, set when the stranded
state of an entry changes or a stranded connection is filled. As with completions, no hold pass is
picked in the cycle after one. The pass writes nothing but the block or unblock, with the stranded
state registered from the read stage. A change in the cycles between the pick and the decide sets
the bit again, so the last pass always sees the final state.

Resends take two passes. A lost NAK, a timer expiry (for ``una``) or a refused PSN whose backoff
has run out is matched against the eight first PSNs in the decide stage. The message is the slot whose first
PSN is at or below the PSN and whose successor's is above it, or else the newest message. The head
message is not used for ``una``, because it may be acknowledged and still waiting for room to
complete. The PSN, that first PSN and the slot wait in a 4-entry resend queue. Their second pass
reads the WQE index from the message table, checks that the PSN is still open and queues the
resend to ``qh_tx``.

A resend for a lost NAK also starts the retransmission timer again. Without that, a timer started
at the last acknowledgment before the loss expires while the resend is still on its way and sends
``una`` once more, and every later expiry before the acknowledgment adds another copy.

The timers are a wheel of 32 slots of 256 bits, one bit per cache entry, in a 1R1W RAM
(``qh_rel_wheel``). Every 64 cycles one slot is read and cleared, and its entries are handed to
the pipeline one every two cycles. The pipeline checks each entry's retry, backoff and pacing
times against its state word, acts on those that are due and links the entry again at the
earliest one still ahead. Linking sets one bit with a read-modify-write, so inserts wait in a
4-entry queue while a visit has the read port. An entry is live in one slot only, recorded in
flops, and a stale bit is dropped when its slot comes up. Cumulative progress only rewrites the
timer start in the state word, because the old link comes up earlier and relinks. The wheel RAM
is not reset, so a written bit per slot is kept in flops and a slot read before its first write
is taken as empty.

A visit or an insert takes four cycles through the wheel RAM, and one can start every cycle. The
slot arithmetic (the deadline against ``now``, the live link, the next visited slot) is worked out
in the first cycle and registered, so the RAM's read address and enable come straight from flops.
The word read comes out in the third cycle, is merged, gets its bit set (an insert) or is zeroed
(a visit) and is registered as the write, which reaches the RAM in the fourth cycle. Operations on
one slot can follow each other in every cycle, so a word can miss the two writes still on their
way, as in the read stage of the pipeline:

=================================== ============================================================
Operation on the slot before        What the word read takes instead
=================================== ============================================================
one cycle earlier                   the write register, not yet written
two cycles earlier                  the second write register, written while the word was read
three or more cycles earlier        nothing, the RAM holds the write
=================================== ============================================================

The slot matches are compared a cycle ahead between registers. A visit also waits until the
word of the visit before it has been loaded, and inserts never aim at the slot being visited or
the one after it, so the clear of a visited word cannot meet an insert.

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

The chain PSNs sit in the chain RAM, but whether a path has a chain at all is a bit per entry and
path held in flops (256 x 4). A ``regroup`` pulse from ``qh_link`` clears all of these bits in one
cycle, and the clear wins over the bit that the decide stage sets in the same cycle. The pulse is
registered once more in ``qh_rel`` and clears the bits in the read stage of a chain request, so a
request accepted in the pulse cycle or later answers without a chain, and one accepted in the
cycle before keeps its answer but leaves no chain behind. We clear the flops instead of keeping a
generation number in each RAM word, because the old PSNs are never read behind a clear bit, the
chain answer keeps its fixed latency and no sweep is needed. The pulse is registered in ``qh_link``,
so the clear only has to fan out from one flop.

Send completions do not carry ``wr_id`` and ``length`` out of ``qh_rel``. Keeping them in the
message table would take 96 bits for each of the 2,048 messages (196,608 bits), more than twice
the unit's budget, so ``qh_cq`` reads them back from the WQE instead (see qh_cq). ``qh_rel``
only adds the cache entry number of the connection to each completion record, and marks the
cycle in which it pushes a completion into its output queue (``queued`` and ``queued_idx`` of
the completion interface).

Reads and atomics add three things. Each message-table entry gains an answered bit and an error
status from the response records, and a read or atomic completes only once it is both
acknowledged and answered. These sit in a separate 256 x 32 answer RAM, four bits per slot (open,
answered, remote error, local error), read on every pass and bypassed like the state word, so an
answer can be matched against all eight slots at once. An answer that matches an open read or
atomic is also applied as a cumulative acknowledgment of the PSN after it, through the same
pipeline pass, because the responder runs a request only after every earlier PSN is placed. A
3-bit count per connection of reads and atomics not yet completed refuses a message start with
``fence`` set while it is not zero, and holds the connection at ``qh_sq`` until it is zero. The retransmission
timer also runs while a read or atomic waits for its answer, and is renewed by the response
progress events of ``qh_reseq``. When it expires with every request PSN acknowledged it resends
the oldest unanswered read or atomic request, which the responder takes as a duplicate, and at the
retry limit that message completes with status 2. When a connection moves to error, ``qh_rel``
sets the closed bit of its entry in ``qh_reseq``. Chain requests for response packets use the
VC 1 chain state and leave the request sequence alone. The chain RAM word holds both VCs.

A chain keeps the low 12 bits of its PSN and a live bit, 13 bits where a whole PSN would take 24, so
the chain word is 256 x 104. Every chain request of an entry compares its PSN with all four chains
of its VC on the kept bits and clears the live bit of each chain more than 1,024 PSNs away, before
it writes its own. The PSNs of two chain requests of one VC are less than 1,024 apart, because a
packet only leaves inside the window of 256 (32 for responses) above ``una`` and a resend names an
open packet. In error only the rest of the messages already started leaves, in PSN order. A live
chain is therefore less than 2,048 PSNs from the next request, and its 12-bit distance is the whole
distance. For example, with a chain at PSN 0x000F00 on path 2, a request for 0x001005 on path 0
finds 0x005 - 0xF00 = 0x105 modulo 4,096 on the kept bits, the true distance of 261, so path 2's
chain stays live. A later request for 0x001010 on path 2 finds 272, which does not fit in 9 signed
bits, and leaves without a chain. A chain that was cleared was more than 1,024 PSNs behind a PSN
that had already been sent, and no later packet can come back within 256 of it, so the answer is the
one a whole PSN would give. Storing only the low 9 bits with no live bit would mistake a predecessor
more than 256 PSNs back for a near one. ``a_chain_not_dropped`` in ``qh_rel_chk`` compares every
answer with a copy of the whole PSNs in simulation.

Three properties are checked twice, as concurrent assertions in ``qh_rel_chk`` during simulation
and by a SymbiYosys run in ``formal/rel`` on the decide stage of one entry fed back its own writes,
with a window of 8 and two paths. An admission is never answered beyond ``una`` plus the window,
a reserved PSN belongs to exactly one message of the table, and a chain answer names the last
packet granted on its path and VC. The formal run has two tasks. The window task proves the
admission and chain properties in full with PDR, using the kept-chain invariant (the kept bits
match the last PSN granted, and a live chain lies within 1,024 of the last request of its VC).
It assumes that two chain requests of one VC are less than 1,024 PSNs apart. The message task
leaves the chains out and checks the one-message property on the 20 kept bits of each PSN, with
an invariant that links each live slot to the one before it through the first PSN recorded at its
start, to depth 8 from a filled entry. A 2-step induction of that invariant did not finish within
15 minutes, as the earlier one of the whole table walk over 24-bit PSNs did not, so the property
stays bounded, and the table has not wrapped its eight slots at that depth.

The arrays of ``qh_rel`` over 4,096 bits are below. The plan gave the unit 88,064 bits for message
tables of 30 bits a slot, 9-bit chains and the wheel. The first-PSN RAM (256 x 192, 49,152 bits) is
gone, because first PSNs are worked out from the last PSNs of the row, and a message slot keeps 20
bits of its last PSN and 5 of its WQE index instead of 24 and 16, which takes the table from 49 to
34 bits a slot. The slot is four bits over the plan because the opcode is kept whole, since a
completion reports the opcode byte of an invalid WQE as it was written. A chain takes 13 bits
against the plan's 9, because the live bit and the three bits above the 9-bit distance are what
lets a far chain be told from a near one. Most of the excess is the state word, which the plan
did not count against ``qh_rel``. Its fields follow the sender group of the context record, the
timer starts take the 24 bits of ``RETRY_TIMEOUT``, and the PSNs are whole, because the decide
stage compares them with no room for an adder in front.
The plan is changed to the figures below (see Storage).

=================== ============= =========== ===========================================
Array               Words x bits  Bits        Contents
=================== ============= =========== ===========================================
state word          256 x 328     83,968      sender group, timer starts, error and
                                              pacing state, window bookkeeping
message table       8 x 256 x 34  69,632      low 20 bits of the last PSN, opcode, low 5
                                              bits of the WQE index, flushed bit, one RAM
                                              per slot
chain word          256 x 104     26,624      low 12 bits of the last PSN and a live bit
                                              per VC and path
answer word         256 x 32      8,192       open, answered and two error bits per slot
timer wheel         32 x 256      8,192       one bit per entry and wheel slot
Total                             196,608
=================== ============= =========== ===========================================

qh_cq
-----

Entries from ``qh_rel`` and ``qh_reseq`` are taken round robin, at most one per cycle, checked
against their ring's free space and written as one 32-byte write each. A 16-entry in-flight table
keeps issue order, so ``PI`` moves over an entry only when its own B response and those of every
earlier entry are back. The 64 queues keep base, size, indices, arm bit and overflow count in
flops.

The in-flight tables of ``qh_cq`` and ``qh_cq_nq`` and the WQE read slots of ``qh_cq_wqe`` are all
one module, ``qh_cq_retire``, with the depth and payload width as parameters. A slot is issued at
the tail with its payload, marked done by slot number in any order, and retired from the head
once it and every earlier slot are done. Its checker ``qh_cq_retire_chk`` is bound once into the
module and holds the count bound, issue only with room, and done only for an open slot and only
once.

Send-queue entries first pass ``qh_cq_wqe``, which fills in ``wr_id`` and ``length`` from the
WQE. Each work item that ``qh_sq`` hands to ``qh_tx`` also writes the connection number, send
queue line address and size into a 256 x 79 table at its cache entry. The table is only right
while the cache entry still holds the connection, so we read it when ``qh_rel`` pushes the
completion into its 4-entry output queue. We register the push mark, read the table the cycle
after and put the result into a 4-entry note queue, which stays in step with the queue of
``qh_rel`` because every push there is followed by exactly one note. ``qh_rel`` gives back the pin
of an emptied table only when we take the table's last completion, and we take a completion only
with its note at the head of the note queue. The row is therefore read while the entry is still
pinned, whatever the latencies of the two units. The checker compares the connection of every note
with that of its completion.

A completion from ``qh_rel`` is taken with the note at the head of the note queue, takes one of 16
slots of an in-order buffer, adds its slot offset in the next stage and issues a one-beat read on
the fifth read client of ``qh_host``, tagged with the slot. R data fills the slot, and slots leave
in order once filled, so up to 16 WQE reads overlap host latency while the entries of every CQ
keep their order. An error response leaves ``wr_id`` and ``length`` zero and turns status 0 into 5.

A work item whose descriptor read failed leaves ``qh_sq`` with opcode ``WQE_HOST_ERROR`` (0xFF)
and passes ``qh_tx`` as an invalid request, so ``qh_rel`` queues its completion with that opcode and
status 6, or status 3 when the connection was already in error. ``qh_cq_wqe`` recognises the opcode
and writes the opcode of its own WQE read instead, 0 when that read fails, and turns status 6 into
5. We do this here rather than in ``qh_tx`` because this read is the only place where the WQE is
known again.

When an entry retires and its CQ is armed, the CQ disarms and its number goes into a 4-entry
queue to ``qh_cq_nq``, the notification side. Retiring waits while that queue is full, whatever
the arm bit, so that the 64-way arm lookup stays off the ready path. ``qh_cq_nq`` runs the same
pipeline for its 32 rings (space check, address stage, an 8-entry in-flight table) and hands its
8-byte entries back to ``qh_cq``, which takes completion and notification entries in turn into
one pair of AW and W queues. Client tag bit 7 tells the B responses apart.

Coalescing keeps, per NQ, the number of uncovered entries, the time stamp of the oldest, and
armed, queued and expired bits. A retiring entry checks its own NQ for both causes. Separately, a
scan visits one NQ per cycle and checks the timer and the count, which covers the timer, a
re-arm and a ``THRESH`` write. The scan skips the NQ that is retiring in that cycle and holds
its fire when the retire fires, so at most one NQ is queued per cycle. Each NQ is queued at most
once, so a 32-entry FIFO of NQ numbers never fills. The head of that FIFO picks up its NQ's
address and data and waits on ``qh_irq_if`` for the interrupt writer. Time stamps are 17 bits
against a 16-bit ``TIMER``, and the scan sees every NQ at least once in 32 cycles, so an elapsed
time never wraps before it is seen. An expired timer is remembered in the expired bit while the
NQ is disarmed.

qh_resp
-------

The unit is built in ``rtl/resp``, has its own testbench and is connected at the top level to
``qh_rx``, ``qh_reseq``, ``qh_tx``, ``qh_ctx`` and ``qh_host``. The RTL follows the design below,
except where "Changes in the RTL" says otherwise.

The responder serves reads and atomics that arrive from the peer. It holds 32 entries, one per
request, from the cycle the request is accepted until its whole response has been acknowledged
by the requester. An entry waits until every earlier PSN of its connection is placed, then
reserves PSNs from the connection's response sequence and hands its response to ``qh_tx`` one
packet at a time. A read's payload is read from host memory by ``qh_tx`` as it builds each
packet, and again for a resend. An atomic is a read and a write of one 64-byte line over the
AXI master, and its 8-byte result is kept in the entry, so every resend carries the original
value and the atomic is never executed twice.

Entries
~~~~~~~

The fields that are compared every cycle sit in flops. The rest of an entry sits in a 32-entry
RAM that is read when a packet job is built or an atomic is issued.

================= ======= ===================================================================
Field             Where   Use
================= ======= ===================================================================
state             flops   free, held, active, atomic waiting, atomic running, draining
kind              flops   read, fetch-add or compare-swap
idx               flops   context entry, compared on every acknowledgment
req_psn           RAM     request PSN, sent back in ``aux`` of every response packet
first, last       flops   response PSNs of the response, set when the entry starts
una               flops   the connection's oldest unacknowledged response PSN
next              flops   next packet to hand to ``qh_tx``
sent              flops   packet after the last first copy that ``qh_tx`` reported started
jobs              flops   jobs handed to ``qh_tx`` and not yet ended, 0 to 20
head              flops   the entry holds ``una`` of its connection
line, line_tail,  flops   64-byte line of an atomic and its place in the line's chain
wait_on
resend            flops   one waiting resend: packet number, lost or retry later, due time
stamp, retries    flops   retry timer of a head entry, in 256-cycle ticks
error             flops   a packet failed to build, later packets go out as error packets
conn, peer,       RAM     own connection, peer node and connection, path, sprayed, ``pd``
path, pd
lkey, loffset     RAM     the requester's sink, echoed in the response header
rkey, roffset,    RAM     a read's source region and length
length
address,          RAM     an atomic's physical address and operands, then its result
operands
================= ======= ===================================================================

The connection state of the response sequence is one number per cache entry, ``resp_psn``,
the next response PSN, kept in a 256 x 24 RAM and carried in the context record. The oldest
unacknowledged response PSN is kept in the entries, because a connection with a live entry
holds a pin and cannot be evicted, and a connection with none has every response acknowledged,
so its ``una`` equals ``resp_psn``.

Every live entry holds a short pin on its context, acquired in the cycle it is accepted while the
request's own pin still holds the entry. A short pin never counts against the
three-way limit of long pins, so a response can always use the fourth way of a set. ``qh_sq``
still needs a long pin for new work on that connection, and its lookup answers busy while three
other ways of the set are long-pinned. A response pin always drains, because the requester
keeps its own context pinned while it waits for the response, so the acknowledgment that frees
the entry always finds its context.

Intake
~~~~~~

``qh_rx`` offers a request on ``qh_resp_if`` after the sequence check has marked it and the
remote checks in ``qh_tpt`` have passed. The check counts every read and atomic as a record
packet, so the record pool's limit applies to it, and its start record always finds a free
record when it is parked. The request carries its header, the 32 operand bytes of
its payload, the translated address of an atomic and a flag that its PSN equalled ``epsn`` at
the check. The responder answers in the next cycle.

* With two or more entries free the request takes the lowest free entry.
* With one entry free it takes it only if the flag is set. The flag cannot go stale in the unsafe
  direction, because ``epsn`` cannot pass a PSN that is not yet placed.
* Otherwise it is refused, and ``qh_rx`` clears the mark through ``qh_reseq`` and sends a NAK
  with reason retry later.

Refused requests come back after ``BACKOFF``, and the first one to arrive after an entry is freed
takes it, so without more care one connection can lose every free entry until its retry limit. For
example, with 32 connections sending fetch-adds to one counter, an entry is freed about once per
atomic, every 200 to 800 cycles, and a connection that loses 41 such frees in a row passes the
32,768 cycles of the default retry settings with nothing lost. A connection refused with the flag
set therefore joins a 32-entry waiter queue of cache entry numbers, unless it is queued already. A
queued connection's request with the flag set may take an entry while more entries are free than
waiters are queued ahead of it, and it then leaves the queue. Every other request counts the queued
waiters as taken entries in the rules above. A waiter leaves the queue too when ``4 * BACKOFF``
cycles pass after its last refusal, so a connection that has failed holds nothing back for long.

An accepted request goes from ``qh_rx`` to ``qh_place`` as a zero-length command that carries a
start record, the entry number. A read is reported placed in the usual way, so the cumulative
point can pass it at once. An atomic is reported with ``hold`` set, which parks the record and
leaves the PSN unplaced, and ``qh_resp`` reports the PSN placed itself after the atomic has
written memory. That way a later read or atomic of the connection waits for the atomic, while a
later write does not.

``qh_reseq`` releases a start record to ``qh_resp`` when every earlier PSN of its connection is
placed, in PSN order per connection, from the same record pool that parks write notifications.
The start pipeline then reads ``resp_psn`` and the entry RAM, reserves ``npkts`` PSNs and writes
``resp_psn`` back. The entry's context index is registered with the start record, so the RAM
address is one 2:1 mux (gather or start) behind registers, and the RAM is read in every cycle to
keep the enable a constant. Writes to the RAM (reservations and fills) leave from a register one
cycle after they are decided, so a start that follows a start of the same connection one or two
cycles earlier takes ``resp_psn`` from one of two bypass registers instead of the RAM.
``npkts`` is ``max(1, (length + P - 1) >> log2 P)``, where ``P`` is ``2^MAX_PAYLOAD`` taken when
the entry starts and stored with it, so a resend cuts the response the same way even if the
register changes. An entry that starts while other entries of its connection have started copies
their ``una`` through an AND-OR mux, since they all hold the same value. Otherwise ``una`` is its
own ``first`` and the entry is marked as the head. Held entries of the connection stay out of the
mux, because their ``una`` is not set until they start. An acknowledgment of the same connection
that writes ``una`` in that cycle is bypassed into the copy.

================================================ ==========================================
Step                                             Cycle
================================================ ==========================================
request valid on ``qh_resp_if``                  r
accepted or refused, entry number                r + 1
start record from ``qh_reseq``                   s
``resp_psn`` and entry RAM read                  s + 1
PSNs reserved                                    s + 2
``resp_psn`` written                             s + 3
read entry eligible for packet jobs, atomic      s + 3
enters its line chain
================================================ ==========================================

Packet jobs
~~~~~~~~~~~

An active entry may hand packet ``next`` to ``qh_tx`` while ``first + next - una`` is below 32,
the response window. These 32 subtractions are registered, a round-robin picker chooses one
eligible entry per cycle, the picked entry is registered, the entry RAM is read from that register
in the next cycle, and the job is built in the cycle after: ``roffset + (next << log2 P)``, ``loffset + (next << log2 P)``, the packet length and the
``first`` and ``last`` flags. Jobs go through a 4-entry FIFO, which counts the two jobs in the read and build stages as
taken, and a picked entry is not eligible again until its job has been taken, so no job is ever
dropped. Intake writes the entry RAM from registers one cycle after the request is taken. A waiting resend of an entry goes
ahead of its new packets.

``qh_tx`` reports the end of every response job, when its packet starts on a path or its
failure is reported, and each entry counts its jobs that have not ended. An entry is freed, after
its acknowledgment or while draining, only once that count is zero. A timer resend can still be
waiting for its payload read when an acknowledgment of a write in the other direction frees the
entry, and without the count its failure report would set ``error`` in the entry's next owner and
its chain request would name a context whose pin is gone.

``qh_tx`` translates the read's ``rkey`` and offset with the remote-read right and the entry's
``pd``, reads the payload into staging and sends the packet on VC 1 with the response opcode. An
atomic response carries the 8-byte result from the job itself and reads nothing. When the
translation or payload read of a job fails, ``qh_tx`` sends that packet as an error packet with
``len`` zero and ``nak`` set, and reports the failure. The entry then sets ``error``, and every
later packet and every resend of any of its packets goes out as an error packet too, so the
requester sees the error before the last packet of the response.

Atomics
~~~~~~~

Atomics to one 64-byte line run one at a time, in the order their start records are released,
which is PSN order within a connection. Atomics to other lines run in parallel. Each atomic
entry keeps its line (address bits 63:6) in flops. A new atomic compares its line with every live
atomic in one cycle, and if one of them has ``line_tail`` set, it records that entry in
``wait_on`` and takes ``line_tail`` from it. Only one entry per line ever has ``line_tail``, so
the compare needs no priority. An atomic with nothing to wait on issues at once. When an
atomic's write response comes back (or its read's, if it writes nothing), every entry whose
``wait_on`` names it is released, and there is at most one. In the same cycle the atomic gives up
``line_tail``, because a later atomic that chose it as the one to wait on would never be
released. The compare ignores ``line_tail`` of an entry that is released in that same cycle, and
the new atomic then issues at once. Otherwise it would record ``wait_on`` one cycle after the
release had looked at every ``wait_on``, and it would wait forever.

An atomic issues a one-beat read of its line on its own AXI read client, with its entry number as
the tag, once it holds one of 8 atomic slots. The slot is taken at issue, is loaded with the operands
by the entry RAM read that gives the address, and is kept until the atomic's last AXI response.
The read is made in the cycle after the issue from registered entry and slot numbers, so an
atomic issues at most every third cycle, and intake writes the operands into the RAM from
registers one cycle after the request is taken. The ALU stage takes the 8 bytes at address bits 5:3 of the beat and the operands
of its slot, and computes the new value, the sum for fetch-add and the swap value for a
compare-swap whose compare matched, in one registered stage. The original and new values
replace the operands in the slot. The write is one beat with ``wstrb`` on those 8 bytes, issued
from the slot when the write arbiter grants it. A compare-swap that does not match writes
nothing. The original value is copied into the entry RAM in a cycle the intake leaves free.

We need the slots because R data cannot be held back, while the write may wait for a free ID or
for the cap of 8 writes. With 8 writes outstanding, the next atomic's read data would otherwise
have no register to wait in, and a second beat one cycle later would overwrite it.

Once the write response is back (or right after the read, if nothing is written) the entry
reports the PSN placed to ``qh_reseq``, wakes its successor on the line and becomes eligible for
its single packet job. An AXI error on the write makes the response an error packet. An atomic
whose read gets an error response writes nothing, because its beat does not hold the memory's
value. It is placed and wakes its successor right after the read, and its response is an error
packet.

Since every atomic holds a slot from its read to its last response, at most 8 atomic reads and 8
atomic writes are outstanding. One atomic on one line takes about two host round trips, 200 to
800 cycles with the testbench's host, and 8 lines run at once.

================================================ ==========================================
Step                                             Cycle
================================================ ==========================================
atomic enters its line chain                     a
AR valid, line free                              a + 2
last R beat                                      d
new value registered                             d + 1
AW and W valid                                   d + 2, or later while no write ID is free
B response                                       b
placed report, successor released                b + 1
packet job eligible                              b + 1
================================================ ==========================================

The atomic rules are checked with SymbiYosys in ``formal/resp`` on ``qh_resp`` alone, with free
neighbours constrained to answer only what was asked. The harness builds a copy of ``qh_pkg``
with 4 entries, 4 waiters, 2 atomic slots and 16 cache entries, so that its front end takes a
minute or two rather than most of an hour. It checks three rules: an atomic reads and writes its
line at most once per accepted request (and writes only after reading), no two atomics of one
64-byte line are running at once, and the last free entry goes only to a request at its
connection's cumulative point. The check is bounded to depth 12 from reset, not a full proof. At
that depth an atomic gets as far as its line read, so the rules on its write are only checked in
simulation, where they also run as concurrent assertions in ``qh_resp_chk``, with the other two.
Each step past 12 took the solver several minutes, which is why the depth stops there.

Acknowledgments and resends
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every acknowledgment that carries a response cumulative point comes from ``qh_rx`` over
``qh_rack_if`` into a 4-entry FIFO. One is applied per cycle. The first stage registers it, the
second compares it with every entry in parallel (``idx`` equal, and ``last`` before the
cumulative PSN), moves ``una`` of every entry of the connection when the cumulative PSN lies
after ``una`` and not after ``last + 1`` of one of them, marks the entry that now contains ``una`` as the head,
and frees every entry whose response is wholly acknowledged. Freed entries release their pins one
per cycle from a pending vector before they return to the free list. Cumulative progress also
clears the head's ``retries`` and restarts its ``stamp``. The ``stamp`` restarts too when
``qh_tx`` reports that the first copy of ``una`` has started on a path, and the timer does not run
before that report (``una`` not before ``sent``). A job can wait in ``qh_tx`` for longer than
``RETRY_TIMEOUT``, behind staging, slow reads of other packets or a path that is down. If the timer
counted from the hand-out, its resend would be filled while the first copy still sat in its slot,
and because resends launch first, the first copy would then leave after the resend without the
retrans flag. An atomic can also be the head for longer than ``RETRY_TIMEOUT`` before it has
anything to send, which the same rule covers.

A NAK that names a response PSN goes through the same compare to find the entry whose range contains
it. A lost NAK sets the entry's waiting resend at once, a retry-later NAK sets it with a due time
``BACKOFF`` cycles later, and a NAK while a resend already waits is dropped. A lost NAK for the
packet whose retry-later resend is waiting is ignored, so backoff holds. A timer resend of ``una``
takes the waiting place unless ``una`` already waits there, and a retry-later resend of a later
packet that waited there is left to its next NAK or to the timer. A dropped timer resend would still
count its retry, and the entry could reach the retry limit without ``una`` ever being sent again.

A scan visits one entry per cycle. A head entry whose ``una`` packet has started and is not
acknowledged and whose ``stamp`` is ``RETRY_TIMEOUT`` old resends its ``una`` packet and counts a retry. At
``RETRY_LIMIT`` retries every entry of the connection goes to draining, ``resp_psn`` is left as it
is, and RETRY_EXCEEDED is counted. A draining entry sends nothing more and is freed once nothing
of it is outstanding: at once if it has started and has no AXI transaction open, after its last
AXI response for a running atomic, and when its start record arrives for one not yet started,
because that record is still parked in ``qh_reseq`` and would otherwise start a reused entry. The
requester then fails the read by its own timer.

An atomic that is waiting on its line when it goes to draining is not freed at once, because a
later atomic of another connection may name it in ``wait_on``. It stays in the chain, and when it
is released it skips its read and write, wakes its successor, gives up ``line_tail`` and is freed.

================================================ ==========================================
Step                                             Cycle
================================================ ==========================================
acknowledgment handshake on ``qh_rack_if``       k
compare with every entry                         k + 1
``una`` written, entries freed                   k + 2
first pin release                                k + 3
================================================ ==========================================

Fill and gather
~~~~~~~~~~~~~~~

A fill writes ``resp_psn`` into the RAM. A gather reads it back ``CTX_GATHER_LAT`` cycles later,
and because its latency is fixed it takes the read port from the start pipeline, which waits a
cycle. The responder marks its group dirty on every reservation. The RAM has no other reader.

Interfaces of qh_resp
~~~~~~~~~~~~~~~~~~~~~

================== ============ ==================================================================
Interface          Peer         Carries
================== ============ ==================================================================
``qh_resp_if``     qh_rx        requests with operands and an atomic's address, answer with
                                accepted and entry number
``qh_rack_if``     qh_rx        response cumulative PSN and NAKs that name response PSNs
``qh_rstart_if``   qh_reseq     start records in, placed reports of atomics out
``qh_rsp_tx_if``   qh_tx        packet jobs (entry, packet number, header fields, offsets, length,
                                result, retransmission, error), failure and end reports
``qh_ctx_pin_if``  qh_ctx       short pins of live entries
``qh_ctx_fill_if`` qh_ctx       ``resp_psn`` on fill and gather
``qh_axi_rd_if``   qh_host      atomic reads, at most 8
``qh_axi_wr_if``   qh_host      atomic writes, at most 8
================== ============ ==================================================================

``qh_resp`` has no interface of its own to ``qh_rel``. The response sequence is kept by the
responder, and the only state of ``qh_rel`` that responses use, the VC 1 chains, is reached by
``qh_tx`` through its chain request.

================================================ ==========================================
Step (packet jobs)                               Cycle
================================================ ==========================================
window compares registered                       p
entry picked                                     p + 1
entry RAM read                                   p + 2
job built, pushed into the job FIFO              p + 3
================================================ ==========================================

Signals of the responder's interfaces
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=================== ========================================================================
Interface           Signals
=================== ========================================================================
``qh_resp_if``      ``valid``, ``ready``, ``idx``, ``hdr``, payload bytes 0 to 15 in ``operands``
                    and 16 to 31 in ``operands_hi``, ``paddr``, ``path``, ``sprayed``, ``pd``,
                    ``at_epsn``. The answer is ``answer_valid``, ``accepted`` and ``entry`` one
                    cycle after the handshake. ``ready`` is high out of reset.
``qh_rack_if``      ``valid``, ``ready``, ``idx``, ``cum_valid``, ``cum_psn``, ``nak_valid``,
                    ``nak_reason``, ``nak_psn``
``qh_rstart_if``    ``start_valid``, ``start_ready``, ``start_entry`` from ``qh_reseq``, and
                    ``placed_valid``, ``placed_ready``, ``placed_idx``, ``placed_psn`` back
``qh_rsp_tx_if``    ``job_valid``, ``job_ready``, ``job`` (``qh_rsp_job_t``), and from ``qh_tx``
                    ``end_valid``, ``end_entry``, ``end_failed``, one report per job
=================== ========================================================================

A job's ``src_key`` and ``src_offset`` name the bytes ``qh_tx`` reads for a read response, and
``lkey`` and ``loffset`` go into the ``rkey`` and ``roffset`` fields of the header.

Changes in the RTL
~~~~~~~~~~~~~~~~~~

* The entry RAM is three RAMs, one per reader, so no reader waits for another. The field RAM
  (32 x 247) is written at intake and read by the job builder, the atomic RAM (32 x 216) is
  written at intake and read when a line read is issued, and the result RAM (32 x 64) is written
  when an atomic completes and read by the job builder. A read's length sits in the entry flops,
  because the start pipeline needs it and the RAMs have no port left for it.
* The retry ``stamp`` and the due time of a retry-later resend are 24-bit cycle counts instead of
  256-cycle ticks. With ticks, the rounding alone can move a resend by 255 cycles, which leaves
  nothing of the 288 cycles that the specification allows for the scan.
* Completed atomics leave their slots one per cycle. In that cycle the placed report is queued,
  the successor on the line is woken, ``line_tail`` is dropped and the result is written, so the
  packet job is eligible at ``b + 2`` rather than ``b + 1``.
* A draining atomic that has not issued its read still goes through the atomic engine. It takes a
  slot and the atomic RAM read, which gives its request PSN, and its slot completes at once with
  no AXI access. It then reports its PSN placed, wakes its successor and is freed like any
  completed atomic. An atomic whose start record arrives after the drain goes the same way
  without entering its line chain. Without the placed report ``qh_reseq`` would keep every later
  start record of the connection parked, and the entries of those requests would never be freed.
* A job is built in the cycle after the RAM read and pushed into the job FIFO in that cycle, one
  cycle earlier than the table above.
* A timeout that finds ``retries`` equal to ``RETRY_LIMIT`` drains the connection, so the drain
  comes at the timeout after ``RETRY_LIMIT`` resends.

These choices cost bits. The responder's arrays come to 37,476 bits against the 26,752 planned:
RAMs 16,864, entry flops 32 x 289, atomic slots 8 x 291 with their 96-bit entry map, waiter queue
32 x 29, ``resp_psn`` 6,144, and FIFOs of jobs (4 x 373), acknowledgments (4 x 62) and placed
reports (4 x 32), which the plan did not count. That leaves 2,716 bits under the limit. The stamps
and due times can go back to ticks, with the scan bound widened in the specification, if the bits
are needed.

The unit testbench drains an atomic held behind a hole with a read behind it, and checks that the
atomic reports its PSN placed without running and that the read's entry is freed.

Requester side of reads and atomics
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A read or atomic WQE becomes one request packet with one PSN of the request sequence. ``qh_tx``
writes its operands into staging from the WQE it already holds, with no payload read: 16 bytes for
a read (``lkey`` and ``loffset``), 32 for an atomic (operands, ``lkey`` and ``loffset``). The
responder sends ``lkey`` and ``loffset + k*P`` back in the ``rkey`` and ``roffset`` fields of
response packet ``k``, so the requester places a response like a write, through ``qh_tpt`` with
the local-write right, and stores nothing per read but its message-table entry.

Response packets are checked by ``qh_rx`` against the response window in ``qh_reseq``, 32 PSNs
from ``resp_epsn`` with a received and a placed bitmap of 32 bits each. The last packet of a
response, and every error packet, parks a record in the record pool, and the record is released
to ``qh_rel`` when ``resp_epsn`` passes it. ``qh_rel`` finds the read or atomic by its request PSN
in the connection's message-table row, compares the 8 entries at once and marks it answered. A
read or atomic completes once its request PSN is acknowledged, it is answered, and every earlier
WQE has completed.

The response bitmaps are not in the context record. A requester with a read or atomic in its
message table holds a long pin, and one without has every response placed, so the window is
empty whenever the context can be evicted, and only ``resp_epsn`` is written back.

Storage
-------

Arrays over 4,096 bits sit behind ``qh_ram_1p`` and ``qh_ram_1r1w``, which map to the ASAP7
fakeram and fakeregfile macros in synthesis. For a one-read one-write array, ``qh_ram_tiled`` cuts
the word into up to three slices, each on one of the 128 x 64, 64 x 64 and 32 x 46 register files,
packs a slice narrower than half a macro row several words to a row under the write mask, and
picks the cut with the fewest macro bits. The 4,096 x 11 tail table of ``qh_sq``, for example,
packs four words to a 46-bit row and takes 32 macros of 32 x 46 (47,104 bits). The single-port
fakeram macros are not used for these arrays, because both ports can be busy in the same cycle. The plan's budget against the 1.5 Mbit limit is below.

Read data of every wrapper is valid in the cycle after the read and undefined after a cycle
without one, because the macros do not hold their output. A unit that uses the word later keeps
it in a register of its own, as the resend unit of ``qh_tx`` does with the context note, or reads
again.
The measured figures come from ``make synth`` and are tabled in the README.

=========== ========================================================== ===========
Unit        Arrays                                                     Bits
=========== ========================================================== ===========
qh_link     8 receive buffers of 8 KB                                  524,288
qh_tx       staging, 36 KB                                             294,912
qh_sq       tails 4,096 x 11, slots 1,024 x 80, DRR ring 1,024 x 26,   236,544
            pending bitmap and summary, 32 prefetched WQEs
qh_ctx      256 contexts (groups held by their owners), tags, state    139,264
qh_reseq    256 x 2 x 256-bit bitmaps, 64 parked records of 184 bits   142,848
qh_rel      message tables 256 x 8 x 34, chains 256 x 8 x 13, state    188,416
            words 256 x 328, timer wheel
qh_tpt      region cache 64 x 256, TLB 256 x 96                        40,960
qh_cq       64 CQs of 133 bits and 32 NQs of 294 bits in flops, the    40,576
            send queue table 256 x 79 and 16 WQE read slots of 152
            bits
qh_place    64 receive rings of 170 bits in flops, with four slot      14,976
            numbers read ahead, and two 128-entry free list streams
            of 2,048 bits each
qh_host,    inline buffers, ID tables, counters, responder table       18,432
qh_resp
Total                                                                  1,641,216
=========== ========================================================== ===========

Reads and atomics add the arrays below. Flops are counted with the RAMs,
as in the table above. The limit is taken as 1.5 x 2^20 = 1,572,864 bits. The receive rings of
``qh_place`` and the send queue table and WQE read slots of ``qh_cq`` (24,704 bits) came after
this plan, and with them the plan is 123,176 bits over the limit once reads and atomics are
built, so that much has to come out of existing arrays. Of that, 100,352 bits are the ``qh_rel``
row, which first counted only message tables of 30 bits a slot and 9-bit chains and now also holds
the state words (see qh_rel).

=========== ========================================================== ===========
Unit        Added or changed arrays                                    Bits added
=========== ========================================================== ===========
qh_reseq    response windows 256 x 88 (``resp_epsn``, two 32-bit       23,040
            maps) and response-due and closed bits 2 x 256
qh_rel      answered bit and status per message 256 x 8 x 3, fence      6,912
            counts 256 x 3
qh_host,    qh_host alone is 6,528 (inline 4,096, IDs 2 x 64 x 11,     14,848
qh_resp     counters 1,024). qh_resp: entry RAM 32 x 360, entry flops
            32 x 232, atomic slots 8 x 136, waiter queue 32 x 18,
            ``resp_psn`` 256 x 24, together 26,752. The row grows from
            18,432 to 33,280.
qh_rx       operands of 16 packet slots, 16 x 256 flops                4,096
qh_tx       fence buffer, 4 work items of 610 bits, operands and       5,928
            response fields of the 16 packet slots 16 x 145, operands
            of the 8 message entries 8 x 130 and of the resend 128,
            all in flops
Total                                                                  54,824
=========== ========================================================== ===========

The new total is 1,696,040 bits.
