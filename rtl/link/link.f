rtl/link/qh_link.sv
