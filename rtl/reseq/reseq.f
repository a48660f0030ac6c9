rtl/reseq/qh_reseq_pool.sv
rtl/reseq/qh_reseq.sv
