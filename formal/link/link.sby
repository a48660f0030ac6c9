[options]
mode bmc
depth 20

[engines]
smtbmc yices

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
