rtl/reseq/qh_reseq_pkg.sv
rtl/reseq/qh_reseq_pool.sv
rtl/reseq/qh_reseq_refused.sv
rtl/reseq/qh_reseq_owed.sv
rtl/reseq/qh_reseq_apply.sv
rtl/reseq/qh_reseq_ack.sv
rtl/reseq/qh_reseq.sv
