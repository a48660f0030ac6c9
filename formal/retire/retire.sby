# Full proofs by k-induction of qh_cq_retire at the two depths the design uses
[tasks]
depth8
depth16

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
depth8: read_slang -G DEPTH=8 --top qh_cq_retire_props qh_cq_retire.sv qh_cq_retire_props.sv
depth16: read_slang -G DEPTH=16 --top qh_cq_retire_props qh_cq_retire.sv qh_cq_retire_props.sv
prep -top qh_cq_retire_props

[files]
../../rtl/cq/qh_cq_retire.sv
qh_cq_retire_props.sv
