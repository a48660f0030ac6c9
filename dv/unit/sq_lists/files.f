-f rtl/common/common.f
rtl/sq/qh_sq_pkg.sv
rtl/sq/qh_sq_lists.sv
dv/unit/sq_lists/tb_qh_sq_lists.sv
