-f rtl/common/common.f
rtl/sq/qh_sq_pending.sv
dv/unit/sq_pending/tb_qh_sq_pending.sv
