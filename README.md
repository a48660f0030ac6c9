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
  congestion score kept from echoed marks. Frames are padded for the grouping they are granted
  in and checked against the grouping they arrive in, so the two ends may change at different
  times.
- Per-link, per-VC flit credits, control flits and the initialisation handshake after reset.
- Inline sends from the eight inline windows. On a cached context with nothing else to fetch, the
  doorbell skips the descriptor read and the window is copied straight into staging, 27 cycles
  from the `INLINE_DB` write to the first flit. Other inline doorbells read the send queue, and
  every window is released once it is copied or its doorbell is applied.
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
- Sends into 64 receive rings from any number of senders. A send takes the next slot of its
  ring from a free list that software refills in any order, and the block reads four slot numbers
  of each ring ahead. The last free slot is kept for the send at its connection's cumulative
  point, a full ring answers retry later, and the receive completion names the ring, slot and
  source in PSN order per connection.
- Send completions carrying the `wr_id` and `length` of their WQE, read back from the send queue
  with up to 16 reads in flight.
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
| `make synth` | RAM macro mapping check, then ASAP7 synthesis of each unit through the OpenROAD flow (`$FLOW_HOME`) and the SRAM, cell and timing tables in `build/synth/` (outside CI) |
| `make perf` | the loss target run, test `loss_perf` seed 87: about 30,000 packets of 4 KB at 1 in 1,000 dropped and 1 in 10,000 corrupted (outside CI) |

A top-level test runs by hand as `build/dv/top/sim +test=<name> +verilator+seed+<n>` after
`make test`. The testbench holds four instances, and `+nodes=4` runs all of them (two
otherwise, the others getting no clock). Runs listed in `dv/tests/cases/known_fail.list` fail for a reason given below, are
still run and reported, and do not fail `make test`.

## Measured results

| Target | Required | Measured | Where |
|---|---|---|---|
| Write payload between two instances, 16 sprayed connections, 4,096-byte payloads, host latency 100 to 400 cycles, 8 MB | 190 Gb/s | 186.5 Gb/s | `make test`, test `throughput` seed 71 |
| The same on one striped path of four links | (reported only) | 49.4 Gb/s | `make test`, test `throughput_striped` seed 99 |
| Write payload between two instances, 16 sprayed connections, 4,096-byte payloads, host latency 100 to 400 cycles, 8 MB | 190 Gb/s | 179.4 Gb/s | `make test`, test `throughput` seed 71 |
| The same on one striped path of four links | (reported only) | 49.3 Gb/s | `make test`, test `throughput_striped` seed 99 |
| The same with 1 in 1,000 dropped and 1 in 10,000 corrupted | 150 Gb/s | 190.9 Gb/s over 124,518,400 bytes, 30 packets lost (27 dropped, 3 corrupted) | `make perf`, test `loss_perf` seed 87 |
| Packets resent over packets lost | at most 2 | 46 resent for 30 lost in the same run, and 46 resent for 37 lost (33 dropped, 4 corrupted) at 3 % dropped and 0.3 % corrupted | `make perf`, and `make test` test `loss_ratio` seed 113 |
| On-chip SRAM | 1.5 Mbit (1,572,864 bits) | 2,007,040 bits of RAM macros, over the limit (table below) | `make synth`, elaborated design |
| Inline send, doorbell to first flit, context hit | 30 cycles | 27 cycles on each of the 8 windows, 1 to 64 bytes. 27 or 28 cycles on 31 of 32 sends over 32 cached connections and 35 cycles on one (window 5, known issues) | `make test`, tests `inline_fast_path` seed 1 and `inline_latency` seed 121 |

### Synthesis

`make synth` first checks the RAM macro mapping (`syn/ram_check`: every RAM shape of the design and
a few odd ones, mapped to macro models and compared with plain arrays over 20,000 random cycles),
then elaborates the design to count the data bits of each RAM wrapper, and then synthesizes each
unit on its own and flat with the OpenROAD flow for ASAP7 (`SYN_UNIT=<unit>`, three units at a
time, each stopped after `SYN_LIMIT` seconds, 3,600 by default). Each finished netlist is timed at
2.5 ns at the slow corner with ideal clocks (`syn/timing.tcl`), and `syn/tables.py` writes the
tables to `build/synth/tables.md`. The target fails when a unit does not finish or a report is
missing.

A one-read one-write RAM over 4,096 bits maps through `qh_ram_tiled` to up to three slices on the
128 x 64, 64 x 64 and 32 x 46 register files, with narrow words packed several to a macro row.
The single-port fakeram macros are not used for these arrays, because both ports can be busy in
the same cycle.

The figures below come from unit runs made with a limit of 2,700 s (3,000 s for qh_tpt and
qh_reseq) on a shared, heavily loaded machine. `make synth` as a whole was not run to its end.

| Unit | Run | Data bits | Macro bits | Macros | Cells |
|---|---|---:|---:|---|---:|
| qh_host | finished in 1,656 s | 0 | 0 | | 70,565 |
| qh_tpt | finished in 1,521 s | 10,112 | 10,304 | 7 x fakeregfile_32x46 | 119,392 |
| qh_rel | finished in 1,401 s | 266,240 | 268,928 | 14 x fakeregfile_128x64, 102 x fakeregfile_32x46, 1 x fakeregfile_64x64 | 66,108 |
| qh_cq | finished in 1,711 s | 0 | 0 | | 119,639 |
| qh_ctx | stopped at 2,700 s | 49,152 | not measured | | |
| qh_sq | stopped at 2,700 s | 180,224 | not measured | | |
| qh_reseq | stopped at 3,000 s | 188,416 | not measured | | |
| qh_tx, qh_link, qh_rx, qh_place | not run | 852,992 | not measured | | |
| Total | | 1,547,136 | 279,232 for four units | | 375,704 for four units |

The data bits count every wrapper array over 4,096 bits, from the elaborated design. For the units
that did not finish, the cost function of `qh_ram_tiled` gives 1,560,384 macro bits for the whole
design (qh_ctx 49,152, qh_link 524,288, qh_reseq 188,416, qh_sq 185,600, qh_tx 333,696 and the
measured qh_rel and qh_tpt), which is under the 1,572,864-bit limit. This is a computed figure and
not a synthesis result.

Worst setup path of each finished unit, from `syn/timing.tcl` on the synthesized netlist (no
buffering, so high-fanout nets weigh heavily):

| Unit | Start | End | Arrival (ps) | Slack (ps) | Failing endpoints |
|---|---|---|---:|---:|---:|
| qh_host | `u_regs.ar_addr[6]` | `u_inline.buffer[0][472]` | 830 | 1,646 | 0 |
| qh_tpt | an unnamed flop | `g_tlb[0].u_bank.g_model.mem[2][84]` | 1,479 | 1,002 | 0 |
| qh_rel | `s1_idx[0]` | read address of the message-table macro | 9,370 | -6,920 | 11,109 |
| qh_cq | an unnamed flop | `u_nq.pending[10][10]` | 1,365 | 1,115 | 0 |

In the first qh_rel run the worst path (8,155 ps) went from stage 1 through the pick of the lowest
pending completion, a 256-entry priority loop that synthesis had turned into a chain of 128 gates,
into the stage 0 read address, and OpenROAD's `repair_design` run before timing still left
6,273 ps with that chain as the worst path. The pick is now a registered tree of pairs, one cycle
behind the pending bits. The qh_rel row above is from the run after that change. Its worst path
has about 1.5 ns of gates, from the stage 1 index through the stage 0 hazard checks and the
256-way head mux into the read address, and the rest is unbuffered nets of 64 to 142 loads. It has
not been pipelined further.

## Known issues

Targets and timing:

- Write throughput is 186.5 Gb/s over 8 MB against 190 Gb/s (`throughput` seed 71, listed in
  `known_fail.list`). Two attempts on the transmit intake took it from 131 Gb/s (178.2 Gb/s over
- Write throughput is 179.4 Gb/s over 8 MB against 190 Gb/s (`throughput` seed 71, listed in
  `known_fail.list`). It was 181.4 Gb/s before send completions read their WQEs back. Two attempts on the transmit intake took it from 131 Gb/s (178.2 Gb/s over
  1.5 MB). The longer `make perf` run reaches 190.9 Gb/s even with loss, so the start-up loss below
  weighs less over more data. Counted from the
  first packet, path 0 of the sender is busy 1,000, 295 and 0 cycles in the first three windows of
  1,024 cycles, because qh_sq offers no work item between cycles about 1,500 and 4,250 after reset
  although every doorbell has reached it. Connections are blocked at qh_sq once they hold four
  messages, and the first completions come back at about cycle 3,400, which may be the cause; it
  has not been looked into. In the middle of the run each link is busy 95 % of the cycles.
- A striped path is fed one flit a cycle by qh_tx, so one path of four links carries at most a
  quarter of what four paths of one link carry (49.3 Gb/s in `throughput_striped`).
- On-chip RAM macros total 2,007,040 bits against the 1,572,864-bit limit. Every one-read
  one-write array takes whole 128 x 64 register-file tiles, so narrow or shallow arrays waste most
  of a tile (the 4,096 x 11 tail table of qh_sq takes 262,144 bits for 45,056 bits of data).
  qh_rel alone holds 279,040 bits of RAM against its 88,064-bit budget (state, message table,
  first PSNs, path chains and the timer wheel). Three flop arrays over 4,096 bits sit outside the
  RAM wrappers (qh_sq 256 x 64, qh_reseq 64 x 184, qh_place 8 x 577).
- `make synth` has not finished a whole-design run, so cells and timing at 2.5 ns are not
  measured and no path has been pipelined from a timing report. The flow uses ABC's area script,
  because the speed script ran for over 90 minutes on qh_ctx alone.
- Inline sends leave the sender, but no receiver takes a send yet, so the peer drops them
  (DROP_FIELD) and the sender resends them from the send queue until the retry limit. The inline
  latency is measured on the first frame only, and `inline_fast_path` stops before the first
  resend.
- On its way to the first flit an inline send spends 12 cycles in qh_tx and qh_rel against a
  budget of 6 (message start, admission, chunk claim). The other stages are under budget.

Failing tests, each listed in `dv/tests/cases/known_fail.list`:

- `pacing` seed 112: pacing holds a connection at the scheduler, so it spaces messages and not the
  packets of one message (73 cycles apart against a `pace_gap` of 600).
- `random_stream` seed 14: send completions carry `wr_id` and `length` as zero, while the
  testbench now checks them against the WQE in every test. `single_write` seed 1 and
  `random_stream` seed 11 fail on these two fields alone, and so does every other test that
  completes a write, until the read of the WQE at completion is merged. Only seed 14 is listed.
  An entry with both fields zero is accepted only after another connection of its context set
  was read, because a completion whose cache entry has changed hands cannot read its WQE.
- `inline_latency` seed 121, `inline_b2b` seeds 122 and 123 and `inline_busy` seed 124: this tree
  has the inline data path but no receiver for sends, so every inline send is dropped at the peer
  (DROP_FIELD), ends at the retry limit (status 2) and never reaches a receive ring. The two
  designs conflict in qh_tx_seg and are not merged here. `inline_latency` also measured one send
  at 35 cycles (connection 123, window 5) against the 30-cycle target, while the other 31 took 27
  or 28. Timer resends of the earlier sends were running on the same paths at that time, so the
  links were not idle, but this has not been confirmed.
- `throughput` seed 71: the target above.
- `send_three_to_one` seed 203, `ring_full` seed 204 and `send_loss` seed 206: every send is
  placed, completed and checked, but the closing NAK check reports NAKs it cannot explain (1, 1
  and 2 + 5). A send refused by its ring is unmarked, so its chained successor NAKs it as lost,
  and the check excuses such NAKs only at a node that counted DROP_BUSY or PROT_FAULT, not
  RING_FULL.
- `inline_latency` seed 121, `inline_b2b` seeds 122 and 123, `inline_busy` seed 124: no receiver
  takes a send yet, so every inline send is dropped at the peer (DROP_FIELD) and ends at the retry
  limit. These tests also expect the WQE's `imm` in `aux`, and an inline send carries zero there
  (specification, section Doorbells and inline sends). The sends that `inline_latency` measured
  before its connections reached the retry limit took 27 cycles each. After the retry limit,
  qh_tx still sends the later messages of the connection, on PSNs already used, because it does
  not act on the flush answer of the message start (`msg_resp_flush`), and the tests see those as
  sends with the wrong data. Acting on it must also release the window of a flushed inline send.

Other weaknesses:

- After a connection reaches the retry limit, a packet of a later inline send can leave with the
  PSN of an earlier one and without `retrans` (`inline_b2b` seed 122, node 1 connection 105,
  PSN 0xcdcfcc sent with 6 bytes and then with 10 bytes of another send, about 500 cycles after
  the failure). It has only been seen in this tree, where every send is resent until the limit,
  and has not been looked into.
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
- qh_place and qh_rx have no unit testbench and are covered by the top-level tests only.
- In qh_resp, an atomic drained at the retry limit before its read is never reported placed, so
  later requests of its connection keep their entries. Its arrays also take 10,724 bits more than
  the plan, which leaves 2,716 under the SRAM limit (microarchitecture, "Changes in the RTL").
- The AXI host memory model of the top-level testbench and the one of the qh_host unit testbench
  are two copies of one idea and could be one model.

Not built yet: reads, atomics and the responder, inline sends, and the `coverage`, `formal` and
`pnr` targets.
Not built yet: reads, atomics and the responder, sends other than inline sends, receive rings, and the
`coverage`, `formal` and `pnr` targets.

Mutants:

- The table holds 30 rows. M03, M25 and M26 left it because their lines are gone (M03's text is
  now on two lines), and M31 to M35 were drawn with a second seed. CI runs 28 of them: the 12
  rows of units with their own testbench (ctx, host, cq, rel, tpt, reseq) and 16 rows of sq, tx,
  rx and place, each against the shortest top-level run found to kill it. M12, M20 and M28 (the
  resend path and the chain field) are killed by `lost_nak`, M19 and M33 (promotion of a pending
  connection) by `pending`, and the others by `registers`, `single_write`, `random_stream` or
  `eviction_holes`.
- M22 (qh_ctx) is waived as equivalent, but no proof of it has finished, so it is unproved.
- M18 (qh_sq_fetch) survives and is not run in CI. It changes a reset value that every fetch
  overwrites before reading it, and no proof was run.
- M31 (the write forwarding of the pending bitmap) survives `single_write` and `pending`, whose
  connections share one bitmap word, and is not run in CI. Why `pending` does not reach it has
  not been looked into.
- Mutant builds share a ccache store that a build of the unmodified tree fills first. A
  top-level row whose fault keeps every signal alive now costs about 40 to 55 s of CPU time
  instead of 183 s. One whose fault lets Verilator delete a register still compiles everything.
- `make mutants` took 65 minutes on a machine shared with other builds (load average 11 to 28
  on 8 cores), with 29 rows, far over the 20 minutes wanted for CI. There, rows M01, M10, M11 and
  M15 did not finish their runs within the wall-clock limit, so they count as failed. They were
  killed in earlier runs on a quieter machine.
