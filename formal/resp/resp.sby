# Bounded check to depth 12 from reset of the atomic and admission rules of qh_resp, with free
# neighbours, at 4 entries, 4 waiters, 2 atomic slots and 16 context entries. The cover task
# shows that two atomics of one line and a take of the last free entry are reached within it.
[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 12

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
!python3 small_pkg.py qh_pkg.sv qh_pkg_small.sv RSP_ENTRIES=4 RSP_ENTRY_W=2 RSP_WAITERS=4 RSP_SLOTS=2 RSP_SLOT_W=1 CTX_ENTRIES=16 CTX_IDX_W=4 CTX_SETS=4 CTX_SET_W=2
read_slang --top qh_resp_formal -f files.f
prep -top qh_resp_formal
setundef -undriven -anyseq
memory_map
opt_clean

[files]
files.f
small_pkg.py
../../rtl/common/qh_pkg.sv
../../rtl/common/qh_axi_rd_if.sv
../../rtl/common/qh_axi_wr_if.sv
../../rtl/common/qh_ctx_pin_if.sv
../../rtl/common/qh_ctx_fill_if.sv
../../rtl/common/qh_resp_if.sv
../../rtl/common/qh_rack_if.sv
../../rtl/common/qh_rstart_if.sv
../../rtl/common/qh_rsp_tx_if.sv
../../rtl/common/qh_fifo.sv
../../rtl/common/qh_ram_1r1w.sv
../../rtl/common/qh_ram_tiled.sv
../../rtl/common/qh_ram_slice.sv
../../rtl/resp/qh_resp_intake.sv
../../rtl/resp/qh_resp_start.sv
../../rtl/resp/qh_resp_jobs.sv
../../rtl/resp/qh_resp_atomic.sv
../../rtl/resp/qh_resp.sv
qh_resp_props.sv
qh_resp_formal.sv
