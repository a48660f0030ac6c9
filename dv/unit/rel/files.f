-f rtl/common/common.f
-f rtl/rel/rel.f
rtl/chk/qh_hs_chk.sv
rtl/chk/qh_fifo_chk.sv
rtl/chk/qh_rel_chk.sv
dv/unit/rel/tb_qh_rel.sv
