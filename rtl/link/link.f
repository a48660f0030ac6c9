rtl/link/qh_link_port.sv
rtl/link/qh_link_frame.sv
rtl/link/qh_link_deskew.sv
rtl/link/qh_link_order.sv
rtl/link/qh_link_rxbuf.sv
rtl/link/qh_link_grant.sv
rtl/link/qh_link.sv
