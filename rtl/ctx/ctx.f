rtl/ctx/qh_ctx_pins.sv
rtl/ctx/qh_ctx_fetch.sv
rtl/ctx/qh_ctx_wb.sv
rtl/ctx/qh_ctx.sv
