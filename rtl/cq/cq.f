rtl/cq/qh_cq_retire.sv
rtl/cq/qh_cq_wqe.sv
rtl/cq/qh_cq_nq.sv
rtl/cq/qh_cq.sv
