rtl/rel/qh_rel.sv
