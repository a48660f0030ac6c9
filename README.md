# Qinghai-RNIC

Qinghai-RNIC is a multipath RDMA network interface for 65,536 connections, written in
SystemVerilog for ASAP7 at 400 MHz. It sits between an accelerator's AXI interconnect and four
128-bit fabric links. It sends RDMA writes as packets sprayed over up to four paths, places
payload straight into host memory in any arrival order, completes each message in order once all
of its bytes are placed, and resends lost packets rebuilt from host memory. Connection state lives
in host memory behind a 256-entry context cache.

```
 AXI4-Lite --> qh_host (registers, doorbells, statistics, AXI arbiter) <==> AXI4 512-bit master
                  |                                   ^
                  v                                   |
 qh_ctx <---- qh_sq ----> qh_tx ----> qh_link <====> 4 x 128-bit links
 (context       (lists,     (intake,     (credits, paths,
  cache)         DRR)        staging,     striping, deskew,
    ^                        CRC)         buffers)
    |                          ^             |
    |                          |             v
    +------------------------ qh_rel <--- qh_rx ---> qh_tpt (keys, bounds, pages)
                              (PSNs, NAK     |
                               and timer     v
                               resends,   qh_place ---> qh_reseq ---> qh_cq (CQs, NQs,
                               window)                  (window,        interrupts)
                                                         chain NAKs)
```

The interface specification is `doc/interface.rst`, the microarchitecture `doc/architecture.rst`
and the review of the plan `doc/design_review.rst`. Software sees the registers through
`include/qh_regs.h`.

## Features that work

- RDMA write and write with notification, from 0 bytes to 64 KB and more per message, at any
  source and destination byte alignment, across pages of multi-page regions.
- Doorbells through a 16-entry FIFO, descriptor prefetch, per-destination lists with deficit
  round robin and a 64K-bit pending bitmap for connections past 1,024.
- A transmit intake that holds eight work items, pipelines admissions, translates before it claims
  staging and keeps four chunks of the 36 KB staging buffer for resends. Frames carry CRC-32 (zlib
  polynomial, congestion mark taken as zero).
- Four links grouped by `LINK_MODE` into four paths of one link, two of two or one of four, with
  byte striping and lane deskew on paths of several links. A grouping change takes effect through
  markers while traffic drains, and senders start new path chains after it. Sprayed connections pick a path per packet by credit and by a
  congestion score kept from echoed marks.
- Per-link, per-VC flit credits, control flits and the initialisation handshake after reset.
- Receive checks in a fixed order, each drop counted by cause. A frame that finds no packet slot
  waits in its buffer, and a busy context set answers retry later.
- Translation by key and offset through a 64-entry region cache, a 256-entry TLB and four parallel
  page-list walks, started from the header before the CRC is known.
- Placement at any alignment in bursts that never cross 4 KB, cumulative acknowledgments coalesced
  by count and timer, chain NAKs for lost predecessors, and parked notification records released
  in PSN order, with out-of-order record packets refused when the pool is nearly full.
- Resends rebuilt from the WQE: one per lost NAK, the oldest unacknowledged packet when the timer
  wheel expires, and a refused packet after the retry-later backoff. The retry limit completes the
  head message with an error and flushes the rest.
- Congestion window cuts on marked acknowledgments and growth per window acknowledged, and
  connections held at the scheduler while their window is full, their message table is deep or
  they are paced.
- 32 notification queues shared by armed CQs, with interrupts coalesced per queue by count and by
  timer. Each notification entry and interrupt write waits for the B responses of what it reports.
- Statistics counters that add up events of one kind from several units and several links in the
  same cycle.
- A 4-way write-back context cache with 8 miss slots, pins and a three-way limit on long pins.
- An AXI master shim that finishes open bursts and drains old responses across an `rst_n` pulse.

Reads, atomics and the responder are designed and reviewed in the documents but not built,
except the responder unit `qh_resp`, which has its own testbench and is not yet connected.

## Building and testing

The test command is `make lint test elab mutants`. `bash .ci/run` installs what it needs (apt
packages `zlib1g-dev` and `rumur`) and runs it. Verilator 5.052, slang and Yosys with `read_slang`
are expected on the path.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the whole design, waivers in `rtl/lint.vlt` with their reasons |
| `make test` | unit testbenches (on the seeds of `dv/tests/cases/unit_seeds.list`) and the top-level tests of `dv/tests/cases/top.list`, closing with `N passed, N failed` |
| `make elab` | Yosys elaboration, failing on a latch, a loop, an undriven or a multiply driven net |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv` selected by `dv/mutants/in_ci.txt` |
| `make model` | rumur on the protocol models in `model/` (outside CI) |
| `make synth` | ASAP7 synthesis through the OpenROAD flow (`$FLOW_HOME`), then the SRAM, cell and timing tables in `build/synth/` (outside CI) |
| `make perf` | the loss target run, test `loss_perf` seed 87: about 30,000 packets of 4 KB at 1 in 1,000 dropped and 1 in 10,000 corrupted (outside CI) |

A top-level test runs by hand as `build/dv/top/sim +test=<name> +verilator+seed+<n>` after
`make test`. Runs listed in `dv/tests/cases/known_fail.list` fail for a reason given below, are
still run and reported, and do not fail `make test`.

## Measured results

| Target | Required | Measured | Where |
|---|---|---|---|
| Write payload between two instances, 16 sprayed connections, 4,096-byte payloads, host latency 100 to 400 cycles, 8 MB | 190 Gb/s | 181.4 Gb/s | `make test`, test `throughput` seed 71 |
| The same on one striped path of four links | (reported only) | 49.4 Gb/s | `make test`, test `throughput_striped` seed 99 |
| The same with 1 in 1,000 dropped and 1 in 10,000 corrupted | 150 Gb/s | 190.9 Gb/s over 124,518,400 bytes, 30 packets lost (27 dropped, 3 corrupted) | `make perf`, test `loss_perf` seed 87 |
| Packets resent over packets lost | at most 2 | 46 resent for 30 lost in the same run, and 46 resent for 37 lost (33 dropped, 4 corrupted) at 3 % dropped and 0.3 % corrupted | `make perf`, and `make test` test `loss_ratio` seed 113 |
| On-chip SRAM | 1.5 Mbit (1,572,864 bits) | 2,007,040 bits of RAM macros, over the limit (table below) | `make synth`, elaborated design |
| Inline send, doorbell to first flit, context hit | 30 cycles | not measured, the inline data path is not built | |

### Synthesis

`make synth` elaborates the design with the RAM wrappers mapped to ASAP7 macros (`QH_FAKERAM`) and
synthesizes it with the OpenROAD flow, keeping one module per unit. Every one-read one-write RAM
maps to `fakeregfile_128x64` tiles of 8,192 bits. The macro count per unit below comes from the
elaborated design of one run, made before the last changes to qh_rel, qh_rx and qh_link.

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

Cells per unit and the worst path per unit are not measured. The whole-design run reached
technology mapping and was stopped before it finished, so `make synth` has not yet written its
tables.

## Known issues

Targets and timing:

- Write throughput is 181.4 Gb/s over 8 MB against 190 Gb/s (`throughput` seed 71, listed in
  `known_fail.list`). Two attempts on the transmit intake took it from 131 Gb/s (178.2 Gb/s over
  1.5 MB). The longer `make perf` run reaches 190.9 Gb/s even with loss, so the start-up loss below
  weighs less over more data. Counted from the
  first packet, path 0 of the sender is busy 1,000, 295 and 0 cycles in the first three windows of
  1,024 cycles, because qh_sq offers no work item between cycles about 1,500 and 4,250 after reset
  although every doorbell has reached it. Connections are blocked at qh_sq once they hold four
  messages, and the first completions come back at about cycle 3,400, which may be the cause; it
  has not been looked into. In the middle of the run each link is busy 95 % of the cycles.
- A striped path is fed one flit a cycle by qh_tx, so one path of four links carries at most a
  quarter of what four paths of one link carry (49.4 Gb/s in `throughput_striped`).
- On-chip RAM macros total 2,007,040 bits against the 1,572,864-bit limit. Every one-read
  one-write array takes whole 128 x 64 register-file tiles, so narrow or shallow arrays waste most
  of a tile (the 4,096 x 11 tail table of qh_sq takes 262,144 bits for 45,056 bits of data).
  qh_rel alone holds 279,040 bits of RAM against its 88,064-bit budget (state, message table,
  first PSNs, path chains and the timer wheel). Three flop arrays over 4,096 bits sit outside the
  RAM wrappers (qh_sq 256 x 64, qh_reseq 64 x 134, qh_place 8 x 577).
- `make synth` has not finished a whole-design run, so cells and timing at 2.5 ns are not
  measured and no path has been pipelined from a timing report. The flow uses ABC's area script,
  because the speed script ran for over 90 minutes on qh_ctx alone.
- The inline data path is not built. Inline windows are never released, and the inline latency
  target is not measured. qh_sq does not pass the window of an inline WQE to qh_tx.

Failing tests, each listed in `dv/tests/cases/known_fail.list`:

- `mode_change` seed 91: frames padded for the old width of a grouping change can fail the new
  width's length check at the receiver (DROP_FRAMING) and are recovered by the timer, and the
  receiver then NAKs such a frame as lost from its chained successor, which the testbench does not
  accept. qh_tx pads for its own `LINK_MODE`, not for the grouping the frame is granted in.
- `pacing` seed 112: pacing holds a connection at the scheduler, so it spaces messages and not the
  packets of one message (73 cycles apart against a `pace_gap` of 600).
- `random_stream` seed 14 with `+posted_cqe_fields`: send completions carry `wr_id` and `length`
  as zero. Keeping them in qh_rel would take 196,608 bits, and reading them from the WQE at
  completion needs a read client that is not built. The other runs check them as zero.
- `throughput` seed 71: the target above.

Other weaknesses:

- qh_rx keeps the order of 16 frames per receive buffer. A frame that arrives with 15 queued is
  dropped as DROP_BUSY without a NAK and recovered by the timer. Small frames can fill the queue:
  `cwnd_marks` (256-byte payloads on one link, host write latency up to 400 cycles) shows 6 to 9
  such drops.
- A receiver NAKs as lost a packet it refused itself (retry later or access fault), because it
  is not marked received, so such a packet can be resent twice. The testbench accepts a lost NAK
  it cannot explain only at a node that counted a refusal.
- An acknowledgment that is due but not yet built when its context is evicted is not sent. The
  sender's timer recovers, and the duplicate it resends is acknowledged.
- A resend driven by a lost NAK was seen followed by up to four timer resends of the same PSN with
  no cumulative progress (`random_stream` seed 18 by hand, 9 resent for 4 lost). The cause is not
  found.
- `qh_rel.sv` holds about 960 lines of logic, above the team's split point of about 600.
- qh_place and qh_rx have no unit testbench and are covered by the top-level tests only.
- In qh_resp, an atomic drained at the retry limit before its read is never reported placed, so
  later requests of its connection keep their entries. Its arrays also take 10,724 bits more than
  the plan, which leaves 2,716 under the SRAM limit (microarchitecture, "Changes in the RTL").
- The AXI host memory model of the top-level testbench and the one of the qh_host unit testbench
  are two copies of one idea and could be one model.

Not built yet: reads, atomics and the responder's connections to qh_rx, qh_reseq and qh_tx, sends
and receive rings, inline sends, and the
`coverage`, `formal` and `pnr` targets.

Mutants:

- The table holds 30 rows. M03, M25 and M26 left it because their lines are gone (M03's text is
  now on two lines), and M31 to M35 were drawn with a second seed. CI runs 19 of them: the 12
  rows of units with their own testbench (ctx, host, cq, rel, tpt, reseq) and 7 rows of sq, tx, rx
  and place, each against the shortest top-level run found to kill it. On the merged design, before the last
  two qh_rel changes, every one of them was killed except M22.
- M22 (qh_ctx) is waived as equivalent, but its eqy proof did not finish, so it is unproved.
- M12, M18 to M20, M24, M27 to M29, M31, M33 and M34 (sq, tx, place) are not run in CI, because
  no single top-level run that kills each has been found yet. M12 survived 12 of the 13 runs it
  was tried against.
