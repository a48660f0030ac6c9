rtl/rel/qh_rel_pkg.sv
rtl/rel/qh_rel_lowest.sv
rtl/rel/qh_rel_paths.sv
rtl/rel/qh_rel_wheel.sv
rtl/rel/qh_rel_pick.sv
rtl/rel/qh_rel_store.sv
rtl/rel/qh_rel_table.sv
rtl/rel/qh_rel_timers.sv
rtl/rel/qh_rel_hold.sv
rtl/rel/qh_rel_decide.sv
rtl/rel/qh_rel.sv
