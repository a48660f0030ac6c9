rtl/reseq/qh_reseq.sv
