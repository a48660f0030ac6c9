rtl/rel/qh_rel_wheel.sv
rtl/rel/qh_rel.sv
