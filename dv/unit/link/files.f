-f rtl/common/common.f
-f rtl/link/link.f
rtl/chk/qh_hs_chk.sv
rtl/chk/qh_fifo_chk.sv
rtl/chk/qh_link_chk.sv
dv/unit/link/tb_qh_link.sv
