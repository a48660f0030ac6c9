# Bounded check of the atomic rules of qh_resp from reset, with free neighbours
[options]
mode bmc
depth 16

[engines]
smtbmc yices

[script]
read_slang --top qh_resp_formal -f files.f
prep -top qh_resp_formal
setundef -undriven -anyseq
opt_clean

[files]
files.f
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
