qh_pkg_small.sv
qh_axi_rd_if.sv
qh_axi_wr_if.sv
qh_ctx_pin_if.sv
qh_ctx_fill_if.sv
qh_resp_if.sv
qh_rack_if.sv
qh_rstart_if.sv
qh_rsp_tx_if.sv
qh_fifo.sv
qh_ram_1r1w.sv
qh_ram_tiled.sv
qh_ram_slice.sv
qh_resp_intake.sv
qh_resp_start.sv
qh_resp_jobs.sv
qh_resp_atomic.sv
qh_resp.sv
qh_resp_props.sv
qh_resp_formal.sv
