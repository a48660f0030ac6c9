-f rtl/common/common.f
-f rtl/reseq/reseq.f
rtl/chk/qh_hs_chk.sv
rtl/chk/qh_fifo_chk.sv
rtl/chk/qh_reseq_chk.sv
dv/unit/reseq/tb_qh_reseq.sv
