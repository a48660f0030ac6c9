rtl/ctx/qh_ctx_pins.sv
rtl/ctx/qh_ctx_tags.sv
rtl/ctx/qh_ctx_slots.sv
rtl/ctx/qh_ctx_fetch.sv
rtl/ctx/qh_ctx_wb.sv
rtl/ctx/qh_ctx.sv
