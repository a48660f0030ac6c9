-f rtl/common/common.f
-f rtl/place/place.f
rtl/chk/qh_hs_chk.sv
rtl/chk/qh_fifo_chk.sv
rtl/chk/qh_place_chk.sv
dv/unit/place/tb_qh_place.sv
