-f rtl/common/common.f
-f rtl/tpt/tpt.f
rtl/chk/qh_hs_chk.sv
rtl/chk/qh_fifo_chk.sv
rtl/chk/qh_tpt_chk.sv
dv/unit/tpt/tb_qh_tpt.sv
