# Bounded check of one qh_reseq entry through stages 1 and 2, with one operation every other cycle
[options]
mode bmc
depth 7

[engines]
smtbmc yices

[script]
read_slang qh_pkg.sv qh_reseq_pkg.sv qh_reseq_owed.sv qh_reseq_apply.sv qh_reseq_formal.sv --top qh_reseq_formal
prep -top qh_reseq_formal
opt -fast

[files]
../../rtl/common/qh_pkg.sv
../../rtl/reseq/qh_reseq_pkg.sv
../../rtl/reseq/qh_reseq_owed.sv
../../rtl/reseq/qh_reseq_apply.sv
qh_reseq_formal.sv
