# The credit loop of one link with the 35-credit floor: no receive-buffer overrun and no more
# frames than the floor lets the buffer hold, proved by k-induction at an 80-flit buffer, and a
# cover run that reaches two frames held, a start held back by the floor and a credit returned
# after a free.
# Yices did not finish the induction step in 10 minutes, and Bitwuzla proves it in under a minute.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang qh_pkg.sv qh_fifo.sv qh_link_port.sv qh_link_frame.sv qh_link_formal.sv --top qh_link_formal
prep -top qh_link_formal
memory_map
opt -fast

[files]
../../rtl/common/qh_pkg.sv
../../rtl/common/qh_fifo.sv
../../rtl/link/qh_link_port.sv
../../rtl/link/qh_link_frame.sv
qh_link_formal.sv
