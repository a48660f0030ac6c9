rtl/link/qh_link_port.sv
rtl/link/qh_link_rxbuf.sv
rtl/link/qh_link_grant.sv
rtl/link/qh_link.sv
