rtl/sq/qh_sq.sv
