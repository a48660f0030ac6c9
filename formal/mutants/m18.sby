# Full proof by k-induction that mutant M18 (reset value of f_beat) leaves every output of
# qh_sq_fetch unchanged when read beats come only for open reads
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
!python3 mutant_copy.py mutants.tsv M18 qh_sq_fetch.sv qh_sq_fetch_mutant.sv
read_slang qh_pkg.sv qh_sq_pkg.sv qh_axi_rd_if.sv qh_work_if.sv qh_fifo.sv qh_ram_1r1w.sv qh_sq_fetch.sv qh_sq_fetch_mutant.sv qh_sq_fetch_m18_miter.sv --top qh_sq_fetch_m18_miter
prep -top qh_sq_fetch_m18_miter
memory_map
opt -fast

[files]
mutant_copy.py
../../dv/mutants/mutants.tsv
../../rtl/common/qh_pkg.sv
../../rtl/sq/qh_sq_pkg.sv
../../rtl/common/qh_axi_rd_if.sv
../../rtl/common/qh_work_if.sv
../../rtl/common/qh_fifo.sv
../../rtl/common/qh_ram_1r1w.sv
../../rtl/sq/qh_sq_fetch.sv
qh_sq_fetch_m18_miter.sv
