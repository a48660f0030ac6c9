rtl/tpt/qh_tpt.sv
