rtl/ctx/qh_ctx.sv
