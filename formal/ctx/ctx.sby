# Full proof by k-induction that qh_ctx never takes a pinned entry as a victim
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang qh_pkg.sv qh_axi_rd_if.sv qh_axi_wr_if.sv qh_regbus_if.sv qh_ctx_lookup_if.sv qh_ctx_pin_if.sv qh_ctx_fill_if.sv qh_fifo.sv qh_ram_1r1w.sv qh_ctx_pins.sv qh_ctx_tags.sv qh_ctx_slots.sv qh_ctx_fetch.sv qh_ctx_wb.sv qh_ctx.sv qh_ctx_formal.sv --top qh_ctx_formal
prep -top qh_ctx_formal
setundef -undriven -anyseq
memory_map
opt -fast

[files]
../../rtl/common/qh_pkg.sv
../../rtl/common/qh_axi_rd_if.sv
../../rtl/common/qh_axi_wr_if.sv
../../rtl/common/qh_regbus_if.sv
../../rtl/common/qh_ctx_lookup_if.sv
../../rtl/common/qh_ctx_pin_if.sv
../../rtl/common/qh_ctx_fill_if.sv
../../rtl/common/qh_fifo.sv
../../rtl/common/qh_ram_1r1w.sv
../../rtl/ctx/qh_ctx_pins.sv
../../rtl/ctx/qh_ctx_tags.sv
../../rtl/ctx/qh_ctx_slots.sv
../../rtl/ctx/qh_ctx_fetch.sv
../../rtl/ctx/qh_ctx_wb.sv
../../rtl/ctx/qh_ctx.sv
qh_ctx_formal.sv
