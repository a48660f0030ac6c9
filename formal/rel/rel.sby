[tasks]
window
chain
message

[options]
window: mode prove
chain: mode prove
chain: depth 3
message: mode bmc
message: depth 8

[engines]
window: abc pdr
chain: smtbmc yices
message: smtbmc yices

[script]
window: read_slang -D WINDOW_ONLY qh_pkg.sv qh_rel_pkg.sv qh_rel_table.sv qh_rel_timers.sv qh_rel_hold.sv qh_rel_decide.sv qh_rel_formal.sv --top qh_rel_formal
chain: read_slang -D WINDOW_ONLY -D CHAINS qh_pkg.sv qh_rel_pkg.sv qh_rel_table.sv qh_rel_timers.sv qh_rel_hold.sv qh_rel_decide.sv qh_rel_formal.sv --top qh_rel_formal
message: read_slang -D MESSAGE_ONLY qh_pkg.sv qh_rel_pkg.sv qh_rel_table.sv qh_rel_timers.sv qh_rel_hold.sv qh_rel_decide.sv qh_rel_formal.sv --top qh_rel_formal
prep -top qh_rel_formal
opt -fast

[files]
../../rtl/common/qh_pkg.sv
../../rtl/rel/qh_rel_pkg.sv
../../rtl/rel/qh_rel_table.sv
../../rtl/rel/qh_rel_timers.sv
../../rtl/rel/qh_rel_hold.sv
../../rtl/rel/qh_rel_decide.sv
qh_rel_formal.sv
