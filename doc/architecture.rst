Qinghai-RNIC microarchitecture
==============================

The block is eleven units joined by SystemVerilog interfaces. Transmit work flows from doorbells
through the scheduler to segmentation, staging and the links. Receive work flows from the link
buffers through the checks to placement, resequencing and completion. A small write-back cache of
256 contexts stands between the units and the 65,536 connection records in host memory, so an
idle connection holds no state on chip.

Everything runs on ``clk`` at 400 MHz. The per-packet pipelines take a new packet every four
cycles, which is line rate for 256-byte packets on four links, and a 4 KB packet stream never waits
on per-packet work.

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
``qh_regbus_if``        qh_host, ctx, place, cq  registers owned by a unit
``qh_db_if``            qh_host, qh_sq           doorbells from the 16-entry FIFO
``qh_inline_if``        qh_tx, qh_host           inline window reads and release
``qh_ctx_lookup_if``    qh_sq, qh_rx, qh_ctx     lookups answered hit, busy, invalid or error
``qh_ctx_pin_if``       five holders, qh_ctx     pin acquire and release
``qh_ctx_fill_if``      qh_ctx, group owners     fill broadcast, writeback gather, dirty marks
``qh_work_if``          qh_sq, qh_tx             work items with their WQE and pin
``qh_rel_tx_if``        qh_tx, qh_rel            PSN reservation, admission, chains, resends
``qh_tpt_if``           qh_tx or qh_rx, qh_tpt   translation and protection checks
``qh_txpath_if``        qh_tx, qh_link           path grants and per-path frame streams
``qh_rxstream_if``      qh_link, qh_rx           data flits as they enter the buffers
``qh_place_if``         qh_rx, qh_place          placement segments and frees
``qh_rxbuf_if``         qh_place, qh_link        buffer reads and frees
``qh_placed_if``        qh_place, qh_reseq       packets whose write responses are back
``qh_reseq_if``         qh_rx, qh_reseq          check-and-mark, clear, re-acknowledge, NAK
``qh_ackreq_if``        qh_reseq, qh_tx          acknowledgments to send
``qh_ack_if``           qh_rx, qh_rel            acknowledgments received
``qh_sq_rel_if``        qh_rel, qh_sq            block, unblock and error of a connection
``qh_cqe_if``           qh_rel or qh_reseq, cq   completion entries
``qh_irq_if``           qh_cq, qh_host           interrupt writes
``qh_resp_if``          qh_rx, qh_resp           read and atomic requests (later work)
======================= ======================== ===============================================

Context cache
-------------

The cache has 64 sets of four ways, indexed by the low six bits of the connection number. The
entry number ``{set, way}`` is what every unit uses to index its own state. Each group of the
context record lives in the RAM of the unit that writes it, so no unit waits for another's read
port: the read-only group in ``qh_ctx``, the send-queue group in ``qh_sq``, the sender group in
``qh_rel`` and the receiver group with both bitmaps in ``qh_reseq``. A fill broadcasts the record
to every owner in one cycle. A writeback reads every group back with a fixed latency of two cycles
and writes the 128-byte record in one 2-beat burst.

Pins keep an entry in place while work refers to it. Short pins belong to received packets and
always drain. Long pins belong to work items and to connections with unacknowledged packets, and
they may hold at most three ways of a set, so one way is always left for the short pins that carry
the acknowledgments which release long pins. A window with holes pins nothing, so its context can
be evicted and its bitmaps travel to host memory with it.

Transmit path
-------------

``qh_sq`` keeps up to 1,024 active connections in circular lists per destination (only the tail is
stored, the head is the tail's successor) and visits destinations by deficit round robin.
Connections that find no free slot wait in a 64K-bit pending bitmap with summary levels and a
rotating start. Descriptors are fetched up to four at a time, with up to eight fetches in flight
into 32 reserved slots.

``qh_tx`` reserves the PSNs of a message from ``qh_rel``, asks for admission of each packet against
the window, translates the source through ``qh_tpt`` and reads the payload into the 36 KB staging
buffer, realigning it on the 512-bit path. A packet is ready once its data is in. Ready packets
leave oldest first, each on the path that ``qh_link`` grants, with the header built at the grant
and the CRC appended as the frame streams out. Acknowledgments go ahead of everything else.

Receive path
------------

``qh_link`` writes every data flit into the buffer of its link and VC and shows it to ``qh_rx`` as
it goes in. ``qh_rx`` computes the CRC on the fly, captures the header and starts the context
lookup and the translation at once, so a page walk overlaps the rest of the frame. Nothing is acted
on before the CRC passes. ``qh_place`` then reads the payload from the buffer and writes it to host
memory in bursts that never cross 4 KB, rotated to the target alignment. When all the write
responses of a packet are back, ``qh_reseq`` marks it placed, advances the cumulative point and
releases completions in PSN order.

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
qh_rel      message tables, path chains, timer wheel                   88,064
qh_tpt      region cache 64 x 256, TLB 256 x 96                        40,960
qh_cq       64 CQs and 32 NQs                                          18,432
qh_place    64 receive rings                                           8,192
qh_host     inline buffers, ID tables, counters                        18,432
Total                                                                  1,508,352
=========== ========================================================== ===========
