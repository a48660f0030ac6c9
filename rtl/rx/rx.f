rtl/rx/qh_rx.sv
