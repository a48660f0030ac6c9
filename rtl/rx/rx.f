rtl/rx/qh_rx_pkg.sv
rtl/rx/qh_rx_rr.sv
rtl/rx/qh_rx_capture.sv
rtl/rx/qh_rx_dispatch.sv
rtl/rx/qh_rx.sv
