# Qinghai-RNIC

Qinghai-RNIC is a multipath RDMA network interface for 65,536 connections, written in
SystemVerilog for ASAP7 at 400 MHz. It sits between an accelerator's AXI interconnect and four
128-bit fabric links. It sends RDMA writes as packets over up to four paths, places payload
straight into host memory in any arrival order, and completes each message in order once all of
its bytes are placed. Connection state lives in host memory behind a 256-entry context cache.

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
                               acks)         v
                                          qh_place ---> qh_reseq ---> qh_cq
```

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | one module per file, `rtl/qh_rnic.f` lists the design, `rtl/chk/` the bound checkers |
| `dv/` | testbench, reference model, tests, unit testbenches, mutant table |
| `doc/` | `interface.rst` (ports, registers, formats, protocol), `architecture.rst`, `design_review.rst` |
| `include/` | `qh_regs.h`, the register map for software |
| `model/` | Murphi models of the reliability protocol (`make model`, outside CI) |
| `syn/` | elaboration and synthesis scripts |

## Building and testing

The test command is `make lint test elab`. It needs Verilator 5.052, slang, Yosys with
`read_slang`, and zlib. `bash .ci/run` installs the packages and runs it.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the whole design |
| `make test` | unit and top-level tests, printing `N passed, N failed` |
| `make elab` | Yosys elaboration, failing on latches, loops, undriven or multiply driven nets |
| `make model` | rumur on the protocol models |
