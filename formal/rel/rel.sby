[options]
mode bmc
depth 6

[engines]
smtbmc yices

[script]
read_slang qh_pkg.sv qh_rel_pkg.sv qh_rel_decide.sv qh_rel_formal.sv --top qh_rel_formal
prep -top qh_rel_formal
opt -fast

[files]
../../rtl/common/qh_pkg.sv
../../rtl/rel/qh_rel_pkg.sv
../../rtl/rel/qh_rel_decide.sv
qh_rel_formal.sv
