rtl/sq/qh_sq_pkg.sv
rtl/sq/qh_sq_pending.sv
rtl/sq/qh_sq_lists.sv
rtl/sq/qh_sq_fetch.sv
rtl/sq/qh_sq.sv
