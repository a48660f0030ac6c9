-f rtl/common/common.f
-f rtl/ctx/ctx.f
rtl/chk/qh_hs_chk.sv
rtl/chk/qh_fifo_chk.sv
rtl/chk/qh_ctx_chk.sv
dv/unit/ctx/tb_qh_ctx.sv
