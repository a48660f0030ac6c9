rtl/sq/qh_sq_pkg.sv
rtl/sq/qh_sq_pending.sv
rtl/sq/qh_sq_lists.sv
rtl/sq/qh_sq_fetch.sv
rtl/sq/qh_sq_groups.sv
rtl/sq/qh_sq_decide.sv
rtl/sq/qh_sq_lookup.sv
rtl/sq/qh_sq_entries.sv
rtl/sq/qh_sq_slots.sv
rtl/sq/qh_sq.sv
