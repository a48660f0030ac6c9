rtl/cq/qh_cq.sv
