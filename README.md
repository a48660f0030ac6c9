# Qinghai-RNIC

Qinghai-RNIC is a multipath RDMA network interface for 65,536 connections, written in
SystemVerilog for ASAP7 at 400 MHz. It sits between an accelerator's AXI interconnect and four
128-bit fabric links. It sends RDMA writes as packets over four paths, places payload straight
into host memory in any arrival order, completes each message in order once all of its bytes are
placed, and resends lost packets rebuilt from host memory. Connection state lives in host memory
behind a 256-entry context cache.

```
 AXI4-Lite --> qh_host (registers, doorbells, statistics, AXI arbiter) <==> AXI4 512-bit master
                  |                                   ^
                  v                                   |
 qh_ctx <---- qh_sq ----> qh_tx ----> qh_link <====> 4 x 128-bit links
 (context       (lists,     (segments,   (credits,
  cache)         DRR)        staging,     buffers)
    ^                        CRC)            |
    |                          ^             v
    +------------------------ qh_rel <--- qh_rx ---> qh_tpt (keys, bounds, pages)
                              (PSNs,         |
                               acks,         v
                               resends)   qh_place ---> qh_reseq ---> qh_cq
```

The interface specification is `doc/interface.rst`, the microarchitecture `doc/architecture.rst`
and the review of the plan `doc/design_review.rst`. Software sees the registers through
`include/qh_regs.h`.

## Features that work

- RDMA write and write with notification, from 0 bytes to 64 KB and more per message, at any
  source and destination byte alignment, across pages of multi-page regions.
- Doorbells through a 16-entry FIFO, descriptor prefetch, per-destination lists with deficit
  round robin and a 64K-bit pending bitmap for connections past 1,024.
- Segmentation at the programmed maximum payload (256 to 4,096 bytes), payload reads into 36 KB of
  staging, frames with CRC-32 (zlib polynomial, congestion mark taken as zero).
- Four 1-link paths with per-link, per-VC flit credits, control flits and the initialisation
  handshake after reset.
- Receive checks in a fixed order (CRC, framing, fields, node, connection, source, sequence window,
  duplicates, key, bounds, rights and domain), each drop counted by cause.
- Translation by key and offset through a 64-entry region cache, a 256-entry TLB and four parallel
  page-list walks, started from the header before the CRC is known.
- Placement at any alignment in bursts that never cross 4 KB, cumulative acknowledgments coalesced
  by count and timer, parked notification records released in PSN order.
- Send completions in WQE order, connection error with flushed later WQEs, retransmission of the
  oldest unacknowledged packet on timeout, rebuilt from the WQE, and the retry limit.
- A 4-way write-back context cache with 8 miss slots, pins and a three-way limit on long pins.
- An AXI master shim that finishes open bursts and drains old responses across an `rst_n` pulse.

## Building and testing

The test command is `make lint test elab mutants`. `bash .ci/run` installs what it needs (apt packages
`zlib1g-dev` and `rumur`) and runs it. Verilator 5.052, slang and Yosys with `read_slang` are
expected on the path.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the whole design, waivers in `rtl/lint.vlt` with their reasons |
| `make test` | unit testbenches and the top-level tests of `dv/tests/cases/top.list`, closing with `N passed, N failed` |
| `make elab` | Yosys elaboration, failing on a latch, a loop, an undriven or a multiply driven net |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv` selected by `dv/mutants/in_ci.txt` |
| `make model` | rumur on the protocol models in `model/` (outside CI) |
| `make synth` | ASAP7 synthesis through the OpenROAD flow (`$FLOW_HOME`), then the SRAM, cell and timing tables in `build/synth/` (outside CI) |

A top-level test runs by hand as `build/dv/top/sim +test=<name> +verilator+seed+<n>` after
`make test`.

## Measured results

| Target | Required | Measured | Where |
|---|---|---|---|
| Write payload between two instances, 16 connections, 4,096-byte payloads, host latency 100 to 400 cycles | 190 Gb/s | 131.0 Gb/s | `make test`, test `throughput` seed 71 |
| The same with 1 in 1,000 dropped and 1 in 10,000 corrupted | 150 Gb/s | 121.9 Gb/s (no packet happened to be dropped in this run) | `make test`, test `loss_throughput` seed 81 |
| Packets resent over packets lost | at most 2 | 58 resent for 6 lost (5 dropped, 1 corrupted), with 3,000 per million dropped on a random stream | `make test`, test `random_stream` seed 13 |
| On-chip SRAM | 1.5 Mbit (1,572,864 bits) | 2,007,040 bits of RAM macros, over the limit (table below) | `make synth`, elaborated design |
| Inline send, doorbell to first flit, context hit | 30 cycles | not measured, the inline data path is not built | |

### Synthesis

`make synth` elaborates the design with the RAM wrappers mapped to ASAP7 macros (`QH_FAKERAM`) and
synthesizes it with the OpenROAD flow, keeping one module per unit. Every one-read one-write RAM
maps to `fakeregfile_128x64` tiles of 8,192 bits. The macro count per unit below comes from the
elaborated design of that run.

| Unit | Tiles | Macro bits |
|---|---:|---:|
| qh_link | 64 | 524,288 |
| qh_sq | 64 | 524,288 |
| qh_tx | 54 | 442,368 |
| qh_rel | 30 | 245,760 |
| qh_reseq | 24 | 196,608 |
| qh_ctx | 6 | 49,152 |
| qh_tpt | 3 | 24,576 |
| Total | 245 | 2,007,040 |

Cells per unit and the worst path per unit are not measured yet. The whole-design run reached
technology mapping, but did not finish in the time we had on a shared machine, so `make synth`
has not yet written its tables.

## Known issues

- Write throughput is 131.0 Gb/s against the 190 Gb/s target, and 121.9 Gb/s against 150 Gb/s in
  the loss test (`make test`, tests `throughput` and `loss_throughput`, listed in
  `dv/tests/cases/known_fail.list`). Two attempts did not close it: lowering ACK_COUNT, blocking a
  connection at qh_sq while its message table is deep, and, on a copy, 40 KB of staging all left the
  figure within a few Gb/s. A probe of the sending instance shows its links idle 30 to 45 % of the
  time with no packet ready, its payload read channel 64 % busy, and qh_tx refusing qh_sq's work
  items in 86 % of cycles, so the limit is qh_tx's in-order intake (one work item at a time through
  message start, admission and translation, with a page-list walk now and then), not the links or
  the host.
- The loss test happened to drop no packet with its seed. Loss recovery is exercised by
  `random_stream` seed 13 with 3,000 drops per million, which passes, but it resends 58 packets
  for 6 lost, far above the 2 to 1 target, because only the timer recovers a loss and every
  expiry resends the oldest packet, and frames dropped as busy by qh_rx are resent too.
- Events of one kind that happen on several links in one cycle are counted once.
- The qh_reseq unit testbench fails on seeds 2 and 4 (CI runs seed 1): after an eviction and
  refill in mid-traffic one acknowledgment is built for the entry's previous connection, and one
  re-acknowledgment is not sent. A congestion mark that arrives after an acknowledgment was read
  waits for the next acknowledgment, and is never sent if no further progress comes.
- qh_rx holds 4 packets per link. A frame that finds no slot is dropped as DROP_BUSY and recovered
  only by the retransmission timer (RETRY_TIMEOUT, 4,096 cycles by default).
- NAKs for loss and retry later are counted but start no resend, and the receiver sends no chain
  NAKs. Loss is recovered by the timer alone.
- Send-queue completions carry `wr_id` and `length` as zero.
- The inline data path is not built. Inline windows are never released, so a second inline doorbell
  on a window counts DB_OVERFLOW. The inline latency target is not measured.
- A repeated init flit restarts a peer's credit counts while data is in flight when the link round
  trip exceeds 64 cycles.
- The parked-record pool of qh_reseq holds 64 records and drops a record when full (asserted in
  its checker). Refusing out-of-order packets near full is not built.
- Receive-ring registers have no reset value.
- Not built yet: reads, sends, atomics and the responder, notification queues and their
  interrupts, receive rings, congestion window cuts and pacing, sprayed path choice by congestion,
  byte striping with deskew and bundling mode changes, and the `coverage`, `formal` and `pnr`
  targets.
- qh_place has no unit testbench and is covered by the top-level tests only.
- Mutants: the rows of ctx, link, host, cq, rel, tpt and reseq run in CI with their unit tests,
  and M01, M02, M04, M05, M11, M15 and M17 (sq, tx, rx and place) with the shortest top-level run
  that kills each. M22 (qh_ctx) is waived but not proved equivalent (`dv/mutants/waivers.tsv`).
  M12 (qh_tx) survived 12 of the 13 top-level runs, and its `eviction` run ran out of wall-clock
  time on a loaded machine. M18 survived the four shortest runs before we stopped, and M19, M20 and
  M24 to M29 have not been tried against single runs yet, so these 10 rows stay out of CI. M03
  (qh_rel) now fails as line gone, because its old text is on two lines of the file, and should be
  deleted from the table.
- RAM macros total 2,007,040 bits against the 1,572,864-bit limit. Every one-read one-write array
  takes whole 128 x 64 register-file tiles, so narrow or shallow arrays waste most of a tile (the
  4,096 x 11 tail table of qh_sq takes 32 tiles, 262,144 bits, for 45,056 bits of data). Folding
  narrow arrays into the tile width with the write mask, and using the 64 x 64 and 32 x 46 tiles for
  shallow arrays, would save about 330,000 bits by our count, which is still not enough on its own.
- Three flop arrays over 4,096 bits sit outside the RAM wrappers: qh_sq (256 x 64), qh_reseq
  (64 x 134) and qh_place (8 x 577). `make synth` raises the flow's limit to 16,384 bits to let them
  through, and lists them.
- The whole design is mapped with the area script of ABC, because the speed script ran for over
  90 minutes on qh_ctx alone without finishing. Timing of qh_ctx and qh_tpt at 2.5 ns is not measured yet, so no path of theirs has been
  pipelined for it.
- The AXI host memory model of the top-level testbench and the one of the qh_host unit testbench
  are two copies of one idea and could be one model.
