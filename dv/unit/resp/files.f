-f rtl/common/common.f
-f rtl/resp/resp.f
rtl/chk/qh_hs_chk.sv
rtl/chk/qh_fifo_chk.sv
rtl/chk/qh_resp_chk.sv
dv/unit/resp/tb_qh_resp.sv
