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
  round robin and a 64K-bit pending bitmap for connections past 1,024. The list engine is a
  four-stage pipeline that starts a visit, rotation, insert or remove every cycle (every second
  cycle after an insert), with forwarding between operations on one destination or slot.
  Doorbells hold at most 11 of the 16 lookup tags, so visits of cached connections go on while
  lookups wait on a busy set.
- A transmit intake that holds eight work items, pipelines admissions, translates before it claims
  staging and keeps four chunks of the 36 KB staging buffer for resends. Frames carry CRC-32 (zlib
  polynomial, congestion mark taken as zero).
- Four links grouped by `LINK_MODE` into four paths of one link, two of two or one of four, with
  byte striping and lane deskew on paths of several links. A grouping change takes effect through
  markers while traffic drains. Senders start new path chains after it, and a receiver holds its
  chain checks until the frames queued at its own switch have left their buffers. Sprayed
  connections pick a path per packet by credit and by a congestion score kept from echoed marks. A
  busy path takes its next frame in the last 12 flits of the one going out, so frames on a path
  leave back to back. Frames are padded for the grouping their header leaves in, and the receiver
  takes the padding of a two-link path in the buffers of links 0 and 2 and of a four-link path in
  link 0's, so the two ends may change at different times.
- Per-link, per-VC flit credits, control flits and the initialisation handshake after reset.
  Every frame costs at least 35 credits, so a receive buffer never holds more frames than its
  16-entry order queue keeps.
- Inline sends from the eight inline windows. On a cached context with nothing else to fetch, the
  doorbell skips the descriptor read and the window is copied straight into staging, 28 cycles
  from the `INLINE_DB` write to the first flit, and carry the immediate of the window's
  `INLINE_IMM` register. Other inline doorbells read the send queue, and every window is released
  once it is copied or its doorbell is applied.
- Receive checks in a fixed order, each drop counted by cause. A receiver keeps up to six NAKs it
  owes per connection (lost, retry later, access) and sends each one, lowest first by reason, also
  after an eviction, and placement never waits on transmit. A seventh is counted in NAK_OVERFLOW
  and left to the sender's timer. A frame that finds no packet slot
  waits in its buffer, and a busy context set answers retry later. A packet the receiver refused
  keeps a refused mark, so its successors do not NAK it as lost.
- Translation by key and offset through a 64-entry region cache, a 256-entry TLB and four parallel
  page-list walks, started from the header before the CRC is known.
- Placement at any alignment in bursts that never cross 4 KB, cumulative acknowledgments coalesced
  by count and timer, chain NAKs for lost predecessors, and parked notification records released
  in PSN order, with out-of-order record packets refused when the pool is nearly full.
- Resends rebuilt from the WQE: one per lost NAK, the oldest unacknowledged packet when the timer
  wheel expires, and a refused packet after the retry-later backoff. A resend for a lost NAK
  restarts the retry timer. The retry limit completes the head message with an error, and every
  later message of the connection completes flushed without taking a PSN.
- Congestion window cuts on marked acknowledgments and growth per window acknowledged, and
  connections held at the scheduler while their window is full or their message table is deep.
  Pacing holds each packet of a paced connection at launch until `pace_gap` cycles after the
  previous one, with the hold taken from a register.
- New packets of a pinned connection claim staging and launch in admission order across
  messages, so a later message cannot leave while an earlier one still reads its payload. A
  pinned connection sends on its path modulo the number of paths of the grouping in use. While
  that path is down it is held at the scheduler and keeps at most two resends in packet slots.
- Sends into 64 receive rings from any number of senders. A send takes the next slot of its
  ring from a free list that software refills in any order, and the block reads four slot numbers
  of each ring ahead, with a stream that reads the free list of one busy ring a 64-byte line at a
  time into a 128-entry buffer. The last free slot is kept for the send at its connection's cumulative
  point, a send waits for its slot number rather than being refused, two busy rings get a
  stream each, a full ring answers retry later, and the receive completion names the ring, slot and
  source in PSN order per connection.
- Send completions carrying the `wr_id` and `length` of their WQE, read from the send queue when
  the completion is queued in qh_rel. The context pin is given back only when qh_cq takes the last
  completion, so the read always finds the entry pinned. A failed read gives status 5 and leaves
  the connection as it is.
- 32 notification queues shared by armed CQs, with interrupts coalesced per queue by count and by
  timer. Each notification entry and interrupt write waits for the B responses of what it reports.
- Statistics counters that add up events of one kind from several units and several links in the
  same cycle.
- A 4-way write-back context cache with 8 miss slots, pins and a three-way limit on long pins.
  Every lookup of a line being filled joins its miss slot. An acknowledgment due when an entry is
  gathered is sent from the gathered state.
- An AXI master shim that finishes open bursts and drains old responses across an `rst_n` pulse.

Reads, fetch-adds and compare-swaps run end to end between instances:

- The requester sends each as one request packet with its operands and places read responses and
  atomic results through its own `lkey`, checked for the local-write right. A read or atomic
  completes in send-queue order once its request is acknowledged and its whole response placed,
  and a WQE with `fence` waits in the fence buffer of qh_tx until every earlier read and atomic
  of its connection has completed.
- The responder `qh_resp` holds 32 entries and keeps the last free one for a request at its
  connection's cumulative point, with a waiter queue for connections refused there. A full
  responder answers retry later. A request runs only once every earlier PSN of its connection is
  placed.
- Atomics are one-beat line reads and writes on the AXI master, one at a time per 64-byte line in
  the order they become ready and in parallel across lines. The original value stays in the
  entry, so a resent response carries it and an atomic never runs twice.
- Responses take PSNs from a second sequence per connection, with its own 32-PSN window,
  cumulative acknowledgment (`rack`), chain NAKs and resends rebuilt from host memory. Software
  writes an initial response PSN into both records, and a rebuilt pair starts both sequences
  within `2^22` after the old pair's, so no packet of the old pair is accepted.
- When a response packet fails its payload read, every live packet of that response at or after
  its PSN becomes an error packet, and no later packet or resend of it leaves with data after the
  first error packet. An error packet does not start while a data frame of its response is still
  going out on any path, so the order holds for the ends of frames on the wire.
- The responder's retry timer counts from the start of the first copy of `resp_una` on a path,
  which qh_tx reports back, so a timer resend never overtakes a first copy still waiting in qh_tx.
- Remote checks of the region, rights, bounds and atomic alignment answer access NAKs.

## Building and testing

The test command is `make lint test elab coverage formal mutants`. `bash .ci/run` installs what it
needs (apt packages `zlib1g-dev`, `rumur` and `ccache`), runs each target in turn, writes the time
of each to `build/ci_times.txt` and fails if any target fails. Verilator 5.052, slang, Yosys with
`read_slang` and SymbiYosys are expected on the path.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the whole design, waivers in `rtl/lint.vlt` with their reasons |
| `make test` | unit testbenches (on the seeds of `dv/tests/cases/unit_seeds.list`) and the top-level tests of `dv/tests/cases/top.list`, closing with `N passed, N failed`; the runs of `dv/tests/cases/init_check.list` are repeated with zero initial values and fail when the two logs differ; the simulators record line, branch and cover-point coverage |
| `make elab` | Yosys elaboration, failing on a latch, a loop, an undriven or a multiply driven net |
| `make coverage` | merges the coverage of the last `make test`, with each unit testbench's data moved under its unit's instance in the top-level hierarchy, prints lines and branches per unit and the cover points of the bound checkers, and fails under 90 % or on an unhit point |
| `make formal` | the SymbiYosys proofs in `formal/` except the mutant proofs of `formal/mutants`, each full or bounded with its depth |
| `make mutants` | every deliberate one-line fault of `dv/mutants/mutants.tsv`, each with its unit testbench or the top-level run named in `dv/mutants/runs.txt`, and the equivalence proofs of `dv/mutants/proofs.tsv`, closing with the counts killed, proved, waived, known and failed |
| `make model` | rumur on the protocol models in `model/` (outside CI) |
| `make synth` | RAM macro mapping check, then ASAP7 synthesis of each unit through the OpenROAD flow (`$FLOW_HOME`) and the SRAM, cell and timing tables in `build/synth/` (outside CI) |
| `make perf` | the loss target run, test `loss_perf` seed 87: about 30,000 packets of 4 KB at 1 in 1,000 dropped and 1 in 10,000 corrupted (outside CI) |

A top-level test runs by hand as `build/dv/top/sim +test=<name> +verilator+seed+<n>` after
`make test`. The testbench holds four instances, and `+nodes=4` runs all of them (two
otherwise, the others getting no clock). Runs listed in `dv/tests/cases/known_fail.list` fail for
a reason given below, are still run and reported, and do not fail `make test`.

## Measured results

| Target | Required | Measured | Where |
|---|---|---|---|
| Write payload between two instances, 16 sprayed connections, 4,096-byte payloads, host latency 100 to 400 cycles, 8 MB | 190 Gb/s | 193.3, 190.6, 191.3, 190.4 and 192.5 Gb/s on five seeds | `make test`, test `throughput` seeds 71 to 75 |
| The same traffic on one striped path of four links, and on two paths of two links | within 5 % of four one-link paths in the same run | 50.4 Gb/s against 190.8 Gb/s (26.4 %), and 100.0 Gb/s against 189.0 Gb/s (52.9 %) | `make test`, tests `throughput_striped` seed 99 and `throughput_2x2` seed 146 |
| Writes with 1 in 1,000 dropped and 1 in 10,000 corrupted | 150 Gb/s | 191.3 Gb/s over 1.5 MB in the short run. The long run (192.8 Gb/s over 124.5 MB, 33 lost and 35 resent, no data error) was made on an earlier tree and not repeated | `make test`, test `loss_throughput` seed 81, and `make perf` |
| Packets resent over packets lost | at most 2 | 38 resent for 34 lost (30 dropped, 4 corrupted) at 3 % dropped and 0.3 % corrupted, and at most 2 per lost in `random_stream` seeds 11 to 20 | `make test`, tests `loss_ratio` seed 113 and `random_stream` |
| Inline send, doorbell to first flit, context hit | 30 cycles | worst 29 cycles, mean 29.0, over 32 sends on 32 cached connections and all 8 windows | `make test`, test `inline_latency` seed 121 |
| Sends into one ring from many senders | one every 4 cycles | one every 38.5 cycles | `make test`, test `ring_send_rate` seed 324 |
| Line and branch coverage of the RTL | 90 % each | 99.6 % of lines and 98.5 % of branches for the design, every unit at 98.5 % or more of its lines and 95.5 % or more of its branches, with each unit testbench merged into its unit's instance. 64 of 64 cover points hit | `make coverage` after `make test` |
| On-chip SRAM | 1.5 Mbit (1,572,864 bits) | 1,612,896 data bits in the RAM wrappers over 4,096 bits of the elaborated design (qh_link 524,288, qh_tx 332,800, qh_reseq 258,048, qh_sq 200,704, qh_rel 196,608, qh_ctx 49,152, qh_resp 20,960, qh_cq 20,224, qh_tpt 10,112). Macro bits were not measured on this tree (see Synthesis) | the elaboration step of `make synth` |

### Synthesis

`make synth` first checks the RAM macro mapping (`syn/ram_check`: every RAM shape of the design and
a few odd ones, mapped to macro models and compared with plain arrays over 20,000 random cycles),
then elaborates the design to count the data bits of each RAM wrapper, and then synthesizes each
unit on its own and flat with the OpenROAD flow for ASAP7 (`SYN_UNIT=<unit>`, three units at a
time, each stopped after `SYN_LIMIT` seconds, 1,800 by default). Each finished netlist is timed
at 2.5 ns at the slow corner with ideal clocks after `repair_design` (`syn/timing.tcl`), and
`syn/tables.py` writes the tables to `build/synth/tables.md`. The target fails when a unit does
not finish, a report is missing, a path is negative or the macro bits pass the limit.

A one-read one-write RAM over 4,096 bits maps through `qh_ram_tiled` to up to three slices on the
128 x 64, 64 x 64 and 32 x 46 register files, with narrow words packed several to a macro row.
Every macro write pin (enable, address, data and mask) is driven from a flop of its own stack and
column, so a write lands a cycle after the caller gives it, and a read of the line still waiting
there takes its bits from a bypass. `syn/ram_check` compares this with plain arrays, and fails
with the bypass removed. The change took qh_sq from -6,405 ps to -638 ps.

`make synth` runs at the flow's default `SYNTH_MEMORY_MAX_BITS` of 4,096, so every array over
4,096 bits sits behind a RAM wrapper. The table below comes from one run of `make synth` over all
twelve units (`SYN_JOBS=3 SYN_LIMIT=3600`) on the tree before the receive chain hold, the
owed-NAK keep bit and the ack-flag pick of qh_reseq, the `head_first` rule of qh_rel and the
fast-path debt compare of qh_sq. qh_tx and qh_reseq were killed by the machine's out-of-memory
killer in that run and were run again on the same tree. qh_reseq was run once more on the tree
with its own changes, and qh_tx on the tree with the launch hold of response packets, and those
are the rows given. Every unit finished. No single run of the whole
design as one netlist was made. The slack is the worst setup slack at the slow corner after
`repair_design`.

| Unit | Cells | Flops | Macros | Macro bits | Slack | Failing endpoints |
|---|---:|---:|---|---:|---:|---:|
| qh_host | 79,665 | 13,099 | | 0 | +1,541 ps | 0 |
| qh_ctx | 98,018 | 9,583 | 3 x 128x64 | 24,576 | +878 ps | 0 |
| qh_sq | 228,968 | 34,803 | 15 x 128x64, 44 x 32x46, 4 x 64x64 | 204,032 | +735 ps | 0 |
| qh_tx | 371,601 | 57,561 | 224 x 32x46, 2 x 64x64 | 337,920 | +42 ps | 0 |
| qh_link | 150,583 | 28,766 | 64 x 128x64 | 524,288 | +1,355 ps | 0 |
| qh_rx | 130,947 | 20,734 | | 0 | +1,043 ps | 0 |
| qh_tpt | 121,465 | 22,610 | 7 x 32x46 | 10,304 | +1,332 ps | 0 |
| qh_place | 193,228 | 26,788 | | 0 | +183 ps | 0 |
| qh_reseq | 194,941 | 25,626 | 21 x 128x64, 57 x 32x46, 1 x 64x64 | 260,032 | +120 ps | 0 |
| qh_rel | 109,869 | 16,363 | 5 x 128x64, 86 x 32x46, 1 x 64x64 | 171,648 | +233 ps | 0 |
| qh_cq | 131,203 | 23,680 | 2 x 128x64 | 16,384 | +1,084 ps | 0 |
| qh_resp | 160,905 | 18,730 | 13 x 32x46, 1 x 64x64 | 23,232 | +593 ps | 0 |

The macro bits add up to 1,572,416, 448 under the 1,572,864-bit limit, and the units hold
1,972,682 cells and 298,310 flops in all. The worst paths of the units with the least slack run
in qh_tx from the slot state to the segment offsets of the intake (`u_slots.state` to
`u_seg.next_off`, 2,436 ps), in qh_reseq within the record pool (`u_pool.cand_offset_q` to
`u_pool.pick_kind`), in qh_place from the free-list stream ring to the read address of a ring
line (`u_ring.stream_ring` to `u_ring.rd.ar_addr`, 2,296 ps) and in qh_rel from a read of the
state RAM to the insert queue of the timer wheel (2,245 ps).

qh_tx met 2.5 ns after a third change. A staging read now frees its chunk through a one-hot mask
decoded in the grant cycle, so the chunk register drives only the macro addresses, where before it
also fed the decode of the chunk to free through a net of about 200 loads (-155 ps, 134 failing
endpoints). qh_reseq moved from -133 ps to +120 ps once the flag clear of `ack_flag` took a
one-hot grant instead of decoding the searched index, and the read decision compared entries
against a mask of those after the last pick.

qh_ctx blew up in ABC because each of its 256 entries compared and added seven pin changes every
cycle. Ports that name the same entry are now merged into one change first, which took the
cone from 30,223 to 13,215 cells before mapping. The speed script of ABC was still running on the
restructured qh_ctx after 26 minutes, against 400 s for the area script, so `ABC_AREA = 1` stays.
qh_rel moved from -4,010 ps to +148 ps by registering its RAM writes with a two-deep merge and
computing the entry matches and the PSN before the request a stage ahead. With 13-bit chains and
the registered macro write port of the RAM wrapper it shows +233 ps, and its worst path runs from
a read of the state RAM to the insert queue of the timer wheel.
qh_sq moved from -638 ps to +735 ps. Its group stage now reads the stage copy of the group RAM a
cycle early, in a pick stage, and takes the word through a register, and the decision works out
the work left, the burst limits and the new `sq_fetch` for both producer indices and both skip
choices before the late tests pick one. The worst path now runs from the emission register
`e1_place` of the prefetch buffer into the DRR debt of a cache entry (1,757 ps). The compare of
the debt against the quantum that the inline fast path now makes was added after that run and has
not been synthesized.

## Known issues

Targets and timing:

- qh_sq: the read enable and address of the group stage's stage-copy RAM still come from logic,
  the enable from the group stage's go signal and the address from a 16-way select of the lookup
  answers. Its read data now goes through a byte select and a write merge into a register.
- The pick stage of qh_sq adds a cycle to every doorbell, so the inline fast path takes 29 cycles
  (`inline_latency` seed 121), one under the 30-cycle target.
- The qh_sq group stage writes its group on every hit, so an entry that a doorbell or promotion
  left unchanged is still marked dirty and written back when it is evicted.
- Synthesis: the `head_first` rule of qh_rel, the debt compare of the qh_sq fast path and the
  receive chain hold of qh_rx and qh_link were added after the synthesis run and were not
  synthesized. The two bypasses of the qh_tx intake (admission from the
  message answer, chunk claim at fill) were not checked on the netlist.
- Synthesis: qh_reseq meets 2.5 ns with +120 ps on this tree. It missed by 133 ps with 293
  failing endpoints while the flag clear of `ack_flag` still decoded the searched index of the
  builder's pick, and that clear now takes a one-hot grant. Its ten worst paths now run from the
  candidate offsets of the record pool (`cand_offset_q`) into its pick (`pick_kind`, `cand_q`).
  Its state, window and owed-NAK RAMs still take their read address from the stage-0 pick, and
  their read data pass through stage 1 before a flop.
- The read data of the qh_rel state, chain, answer and message RAMs still pass through the
  two-deep write merge and the decide stage before a flop. A read register would add three cycles
  to the inline fast path and a cycle to the gather answer, which must come two cycles after its
  request. The timer wheel RAM now takes every input from a flop.
- `make synth` synthesizes each unit as its own flat netlist. No netlist of the whole design was
  made, so paths between units are not timed.
- SRAM: the netlists hold 1,572,416 macro bits, 448 under the 1,572,864-bit limit, so the design
  meets it with no margin. The RAM wrappers over 4,096 bits hold 1,612,896 data bits in the
  elaborated design, 40,032 over the limit, because synthesis trims words and macros that nothing
  reads. qh_rel holds 196,608 data bits, most of the excess over its first plan of 88,064 being
  the 328-bit state word per entry (83,968 bits), which that plan did not count. Elaborated with
  the macro models it instantiates 8 x 128x64, 88 x 32x46 and 1 x 64x64 (199,168 macro bits),
  while its netlist, synthesized twice on this tree, keeps 171,648. qh_reseq holds 258,048 data
  bits, of which its owed-NAK places are 31,232 and the builder's copy of the entry state 33,024.
- Striped paths still take one flit a cycle from qh_tx and charge and fill the buffer of their
  first link, against the specification's `W` flits a cycle and per-lane buffers: 50.4 Gb/s
  against 190.8 Gb/s (26.4 %) in `throughput_striped` seed 99 and 100.0 Gb/s against 189.0 Gb/s
  (52.9 %) in `throughput_2x2` seed 146. A per-lane trial (flit k of a frame charged to and
  written into lane k mod W) passed `lane_skew` 151, `lane_padding` 152 and `throughput` 71, but
  sent a lost NAK in `mode_cycle` 147 after the first switch to two-link paths, so it was not
  merged. The word streams out of qh_tx, the CRC over `W` lanes and the deskew of `W` flits a
  cycle are not built.
- One ring takes a send every 38.5 cycles against 4 (`ring_send_rate` seed 324). A fabric trace
  shows each sender launching a frame only every 50 to 100 cycles while it waits for
  acknowledgments, so the limit is on the sending side (read from the trace, not profiled).
- Coverage: NAK reason 4 is never sent, because no receive check calls for it, so its cover point
  is an assertion (`a_no_nak_invalid`).
- Formal: `formal/resp` is bounded to depth 12 at 4 entries and 2 slots, where an atomic gets only
  as far as its line read, so its write-once rules are checked in simulation only. `formal/reseq`
  covers one entry and one watched PSN, bounded to depth 7 (depth 8 ran past 6 minutes). The
  qh_rel one-content-per-PSN task is bounded to depth 8, because a 2-step induction did not finish
  in 900 s on the table walk or with each slot linked to the one before it. The window task is a
  full proof. The qh_link proof is full (k-induction) with the 35-credit floor and frame charges, but
  on one link with an 80-flit buffer, so the 512-flit buffers and striped paths are checked in
  simulation only. The queue of acknowledgments due at eviction and the PSN
  order of completions are asserted in simulation only (`a_final_room`, `a_release_order`).
- Mutants: M39 (qh_resp job defaults) is the one waiver. M37 (reset value of the qh_resp time
  counter) is proved equivalent by induction, but only at 4 entries, 4 waiters and 2 atomic
  slots. M21 and the second draw's M32 left the table with lines that nothing replaces
  (`dv/mutants/README.md`).
- The message model (`make model`) allows two faults per run, lets the timer expire while
  traffic moves only at the retry limit, and gives the rebuilt pair a write alone. With the early
  expiry at any point and the whole workload after a rebuild it passed 1.6 million states without
  an error but does not finish in its 300 s. It leaves out eviction, the six-place limit of owed
  NAKs, NAKs built into an acknowledgment not yet taken, the responder's waiter queue and busy NAKs
  for responses whose request field falls among open request PSNs.
- CI took 32 minutes on 8 idle cores in a clean clone, against the 30 wanted: 7 s for lint,
  953 s for test (builds included, 196 runs passed and 8 known failures), 90 s for elab, 4 s for
  coverage, 46 s for formal and 826 s for the 45 mutant rows (42 killed, 2 proved, 1 waived,
  0 failed), from `build/ci_times.txt`. A run on the tree before, on a machine shared with four simulator
  builds and a synthesis run took 115 minutes, and there the unit-testbench rows of qh_rel and
  qh_resp ran past their 300 s wall-clock limit before their cycle watchdogs fired, and two proofs
  past their 600 s limit, so `make mutants` failed. The rel testbench's watchdog is set at 20 times
  its stimulus length.

Failing tests, each listed in `dv/tests/cases/known_fail.list`:

- `ring_send_rate` seed 324: the target above.
- `throughput_striped` seed 99 and `throughput_2x2` seed 146: the striped paths above.
- `lane_credit_stall` 150, `lane_skew` 151 and `lane_padding` 152: a striped path still charges
  and fills the buffer of its first link. `lane_credit_stall` also holds one lane's credit for
  6,000 cycles, longer than `RETRY_TIMEOUT` (4,096), so the timer resends two packets there even
  with per-lane credit.
- `init_groupings` seed 154 (`+init_width=1`): under two paths of two links the switch ports of
  link 0 restart at cycle 2,306 while the fabric sends node 1 a write of conn 430 on each path,
  PSN `d17cfc` on path 0 and one of `d17cfd` and `d17cfa` on path 1 (links 2 and 3), and cuts
  both. Node 1 counts DROP_FRAMING 1 where the two cut frames call for 2, and DROP_CRC 1, and its
  RX_PKT is one below the frames the fabric delivered whole. So the other of `d17cfd` and
  `d17cfa`, which reached node 1 whole with a good CRC on path 1, was dropped as a CRC error, and
  node 0's timer resent both. Path 1 does not contain link 0, which carried the init. Not
  diagnosed inside the design.
- `link_down_pinned` seed 408: the switch port of link 1 of node 0 restarts at cycle 22,550 and
  withholds its credit for 20,000 cycles. The connections not pinned to link 1 fall from 15,821 to
  1,428 bytes per 1,000 cycles, and node 0 sends no data frame at all from cycle 24,765 until
  link 1 is back at 42,630, although nothing was in flight on link 1 and no timer fired. The
  specification has the packets of other connections go ahead of a held one, so the test's
  expectation stands. This fits the intake weakness below, but the fetches of the held
  connections during the outage have not been traced. The connections also placed only 15,821 of
  the 20,000 bytes offered per 1,000 cycles before the outage. The resend of PSN `bdf3b5` of conn
  1153 without the retrans flag, seen on an earlier tree, does not occur on this one.

Other weaknesses:

- Timer resends of connections that fall due in one wheel slot issue their WQE reads one host
  read apart. With host latency 200 (`timer_bound` seed 114), the read of a resend alone comes
  69 to 128 cycles after `RETRY_TIMEOUT` from the first flit of the lost packet, while the second
  and third of a slot come about 314 and 511 cycles after it. Many connections timing out
  together after a path failure therefore resend about one host latency apart.
- Work items fetched before the path of a pinned connection goes down keep their message entries
  of the intake until it comes back, so a connection with eight items fetched at that moment
  still fills the intake. The hold at the scheduler stops only later work. There is no total
  limit on resends that wait in slots for paths that are down, and a pinned connection's resends
  beyond two while its path is down are dropped and left to the timer, with no directed test.
- A packet that waits for its grant across a grouping switch can leave on its old path number if
  that number exists in the new grouping. The specification allows it, and it is harmless (see
  the pinned paths in the architecture), but the testbench's check of pinned paths would report
  such a packet of a pinned connection as an error. It has not been seen in `pinned_regroup` 409.
- A grouping change can still be draining after the traffic of `mode_cycle` and `one_path` is
  done, so those tests wait for its markers (up to 20,000 and 4,000 cycles). How long the drain
  takes was not measured.
- Of the list-engine review (design review rows L1 to L4), row L3 is still open. A listed
  connection that software drops and rewrites with `state` 0 and then rings again is visited
  through both of its slots, twice a round, until one of those visits finds no work. No test
  covers this case. Rows L1 and L4 needed no RTL change and are covered by `hold_single` and the
  reset cases of the `sq_lists` and `sq_pending` testbenches, and row L2 by `drr_burst` and
  `inline_owed`.
- Owed NAKs: each cached connection keeps six owed places. In the record-pool phase of the
  qh_reseq unit testbench about 640 NAKs per run found no free place and were left to the
  sender's timer, because retry-later NAKs that wait behind a refused PSN hold places. A clear
  that qh_rx pushes just before its entry is gathered can reach the window after the gather, so
  the written-back record can hold that PSN as received and not placed (found by reasoning, not
  seen in a test). An evicted entry stays in the eviction queue for one acknowledgment per owed
  NAK.
- qh_rel message slots keep the low 20 bits of their last PSN and the low 5 bits of their WQE
  index. That relies on qh_tx starting every work item of a connection in send-queue order,
  invalid and flushed ones included, which qh_rel cannot check by itself. A start is taken only
  while the table holds fewer than eight messages, each of at most two send-queue slots, so a
  start lies at most 15 WQE indices past `sq_comp` against the 31 the kept bits allow. The rel unit
  testbench, which gives a third of its writes two slots, reaches 11 to 14 on seeds 1 to 20. The
  checker asserts both spans in simulation only.
- Why holding the responder's retry-later NAK made `read_loss` seed 311 hang in an earlier trial
  was not found. The design no longer holds any NAK.
- The zero-initial-value repeats of `make test` do not vary the X-assign values, which Verilator
  draws from `+verilator+seed`, and Verilator gives every element of an unpacked array the same
  random initial value.
- Frames still in the fabric when both ends are reset can meet the old context record and be
  placed, acknowledged or NAKed with pre-reset PSNs, as the reset section of the specification
  says. `reset_mid` allows such NAKs until 4,000 cycles after the links are up and rebuilds its
  pairs with random initial PSNs, which the rule of "Rebuilding a connection" does not allow, so
  an old packet can fall into a new window with a probability of about 2^-16 per connection.
- A send waiting for its slot number in qh_place holds every placement command behind it, and
  when a third busy ring has to take a stream, that wait is one host round trip.
- A frame whose start-of-frame mark is lost on the wire keeps its 35-credit floor charged until
  the next init, and a peer that breaks the credit floor leaks credit until the next init.
- A packet lost just before a switch of the receiver's grouping, whose chained successor is
  checked during the chain hold that follows, is left to the sender's timer. How long the holds
  of `mode_cycle` last was not measured.
- A frame cut short by an init stays open in its order queue of `qh_rx` until the next frame on
  its link and VC closes it, and a chain hold that counted it lasts as long. Losses in that time
  are left to the sender's timer (found by reasoning, not seen in a test).
- A refused PSN keeps a refused mark, so a lost resend of it is recovered only by the timer. A
  record of a busy refusal expires after 12,288 to 16,384 cycles.
- Paced connections beyond eight wait for a pace entry.
- The responder's retry timer runs only once the first copy of `una` has started on a path, so
  a response entry whose first copy waits in qh_tx for a path that is down is held for as long as
  that path is down, with no timer resend and no retry limit meanwhile. A lost NAK for a PSN of a
  response entry whose first copy has not started could be resent ahead of that first copy if the
  first copies of two entries of one connection started out of PSN order (found by reasoning, not
  seen in a test).
- A read whose responses wait for a path that is down keeps the requester's retry timer running,
  so a path that stays down through the retry limit fails the read with status 2, as the
  specification says for any loss (`read_path_down` seed 410).
- No WQE completes while a resend of its connection still has to read it, so a connection whose
  resends back up behind a slow host memory holds its completions, and a rebuilding CTX_CMD fails
  until they are built.
- `visit_busy_set` seed 126 was not shown to fail on the RTL before the tag split. qh_rx has no
  unit testbench, the `link` unit testbench ignores its seed, and the `sq_pending` testbench
  places its back-to-back unblocks with `force`.
- The DRR debt of a connection is kept in its cache entry and starts at zero on a fill, so units
  still owed when the entry is evicted are never charged.
- Long files: qh_rx, qh_tx, qh_tx_chk and qh_rel are past the split guideline.
- The message model took 79 s of its 300 s limit (270,325 states) on eight threads of a loaded
  machine (`make model`).
