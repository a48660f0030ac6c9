rtl/host/qh_host.sv
