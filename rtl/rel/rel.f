rtl/rel/qh_rel_pkg.sv
rtl/rel/qh_rel_wheel.sv
rtl/rel/qh_rel_decide.sv
rtl/rel/qh_rel.sv
