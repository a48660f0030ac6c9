rtl/tpt/qh_tpt_pkg.sv
rtl/tpt/qh_tpt_walk.sv
rtl/tpt/qh_tpt.sv
