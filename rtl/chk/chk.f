rtl/chk/qh_hs_chk.sv
rtl/chk/qh_fifo_chk.sv
