# Full proof by k-induction that mutant M37 (reset value of the qh_resp time counter) leaves every
# output of qh_resp unchanged, at 4 entries, 4 waiters and 2 atomic slots
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
!python3 small_pkg.py qh_pkg.sv qh_pkg_small.sv RSP_ENTRIES=4 RSP_ENTRY_W=2 RSP_WAITERS=4 RSP_SLOTS=2 RSP_SLOT_W=1 CTX_ENTRIES=16 CTX_IDX_W=4 CTX_SETS=4 CTX_SET_W=2
!python3 mutant_copy.py mutants.tsv M37 qh_resp.sv qh_resp_mutant.sv
!yosys -q -p "read_slang -D LISTING qh_pkg_small.sv qh_axi_rd_if.sv qh_axi_wr_if.sv qh_ctx_pin_if.sv qh_ctx_fill_if.sv qh_resp_if.sv qh_rack_if.sv qh_rstart_if.sv qh_rsp_tx_if.sv qh_fifo.sv qh_ram_1r1w.sv qh_ram_tiled.sv qh_ram_slice.sv qh_resp_intake.sv qh_resp_start.sv qh_resp_jobs.sv qh_resp_atomic.sv qh_resp.sv qh_resp_mutant.sv qh_resp_m37_miter.sv --top qh_resp_m37_miter; hierarchy -top qh_resp_m37_miter; proc; flatten; memory_collect; opt_clean; write_json listing.json"
!python3 state_list.py listing.json qh_resp_m37_state.svh --inst u_gold --skip now entries u_intake.waiter_stamp
read_slang qh_pkg_small.sv qh_axi_rd_if.sv qh_axi_wr_if.sv qh_ctx_pin_if.sv qh_ctx_fill_if.sv qh_resp_if.sv qh_rack_if.sv qh_rstart_if.sv qh_rsp_tx_if.sv qh_fifo.sv qh_ram_1r1w.sv qh_ram_tiled.sv qh_ram_slice.sv qh_resp_intake.sv qh_resp_start.sv qh_resp_jobs.sv qh_resp_atomic.sv qh_resp.sv qh_resp_mutant.sv qh_resp_m37_miter.sv --top qh_resp_m37_miter
prep -top qh_resp_m37_miter
memory_map
opt -fast

[files]
mutant_copy.py
state_list.py
../resp/small_pkg.py
../../dv/mutants/mutants.tsv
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
qh_resp_m37_miter.sv
