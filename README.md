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
- Send completions in WQE order, connection error with flushed later WQEs, and the retry limit.
- Resends rebuilt from the WQE: one per lost NAK, the oldest unacknowledged packet when the
  retransmission timer expires, and a refused packet after the retry-later backoff, with the
  timers on a 32-slot wheel.
- Congestion window cuts on marked acknowledgments and growth per window acknowledged, and
  connections held at the scheduler while their window is full, their message table is deep or
  they are paced.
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
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv` whose unit is listed in `dv/mutants/in_ci.txt` |
| `make model` | rumur on the protocol models in `model/` (outside CI) |

A top-level test runs by hand as `build/dv/top/sim +test=<name> +verilator+seed+<n>` after
`make test`.

## Measured results

| Target | Required | Measured | Where |
|---|---|---|---|
| Write payload between two instances, 16 connections, 4,096-byte payloads, host latency 100 to 400 cycles | 190 Gb/s | 131.0 Gb/s | `make test`, test `throughput` seed 71 |
| The same with 1 in 1,000 dropped and 1 in 10,000 corrupted | 150 Gb/s | 121.9 Gb/s (no packet happened to be dropped in this run) | `make test`, test `loss_throughput` seed 81 |
| Packets resent over packets lost | at most 2 | 2 resent for 1 lost, with 3,000 per million dropped and 1,000 per million corrupted on a random stream. By hand on seeds 14, 15, 16, 18 and 19 with the same rates, 20 resent for 12 lost, with 9 for 4 on seed 18 | `make test`, test `random_stream` seed 13 |
| On-chip SRAM | 1.5 Mbit | not measured, `make synth` is not set up | |
| Inline send, doorbell to first flit, context hit | 30 cycles | not measured, the inline data path is not built | |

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
  `random_stream` seed 13 with 3,000 drops and 1,000 corruptions per million, which passes with 2
  resent for 1 lost. Seed 18 of the same run resends 9 packets for 4 lost. Frames refused as busy
  by the receiver are resent but not counted as lost. A probe of an earlier build showed a NAK
  resend followed by up to four timer resends of the same PSN without cumulative progress, and
  why that resend was not placed has not been found.
- Events of one kind that happen on several links in one cycle are counted once.
- qh_rx keeps the order of 16 frames per receive buffer. A frame that arrives with 15 queued is
  dropped as DROP_BUSY and recovered only by the retransmission timer, which a flood of frames of
  a few flits can cause.
- Send-queue completions carry `wr_id` and `length` as zero. Keeping them in qh_rel would take
  196,608 bits, so they are to be read from the WQE at completion through a read client of
  qh_host that is not built.
- qh_rel holds 279,040 bits of RAM (state 96,768, message table 100,352, first PSNs 49,152,
  path chains 24,576, timer wheel 8,192) against its budget of 88,064. It held 190,208 before the
  timer wheel, NAK resends and congestion window were added.
- Pacing holds a connection at the scheduler, so it spaces messages and not the packets of one
  message.
- The inline data path is not built. Inline windows are never released, so a second inline doorbell
  on a window counts DB_OVERFLOW. The inline latency target is not measured.
- A repeated init flit restarts a peer's credit counts while data is in flight when the link round
  trip exceeds 64 cycles.
- Receive-ring registers have no reset value.
- Not built yet: reads, sends, atomics and the responder, notification queues and their
  interrupts, receive rings, sprayed path choice by congestion,
  byte striping with deskew and bundling mode changes, and the `coverage`, `formal`, `synth` and
  `pnr` targets.
- qh_place has no unit testbench and is covered by the top-level tests only.
- Mutants: the rows of ctx, link, host, cq, rel, tpt and reseq run in CI and every one is killed,
  except M22 (qh_ctx), waived as equivalent in `dv/mutants/waivers.tsv`. The 17 rows of sq, tx, rx
  and place are drawn but not run in CI, because each needs a top-level build and the whole list
  would take over an hour.
- The AXI host memory model of the top-level testbench and the one of the qh_host unit testbench
  are two copies of one idea and could be one model.
