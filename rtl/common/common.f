rtl/common/qh_pkg.sv
rtl/common/qh_axi_rd_if.sv
rtl/common/qh_axi_wr_if.sv
rtl/common/qh_regbus_if.sv
rtl/common/qh_db_if.sv
rtl/common/qh_inline_if.sv
rtl/common/qh_ctx_lookup_if.sv
rtl/common/qh_ctx_pin_if.sv
rtl/common/qh_ctx_fill_if.sv
rtl/common/qh_work_if.sv
rtl/common/qh_sq_rel_if.sv
rtl/common/qh_rel_tx_if.sv
rtl/common/qh_ack_if.sv
rtl/common/qh_tpt_if.sv
rtl/common/qh_txpath_if.sv
rtl/common/qh_rxstream_if.sv
rtl/common/qh_rxbuf_if.sv
rtl/common/qh_place_if.sv
rtl/common/qh_placed_if.sv
rtl/common/qh_reseq_if.sv
rtl/common/qh_ackreq_if.sv
rtl/common/qh_cqe_if.sv
rtl/common/qh_irq_if.sv
rtl/common/qh_resp_if.sv
rtl/common/qh_rack_if.sv
rtl/common/qh_rdone_if.sv
rtl/common/qh_rstart_if.sv
rtl/common/qh_rsp_tx_if.sv
rtl/common/qh_fifo.sv
rtl/common/qh_ram_1p.sv
rtl/common/qh_ram_1r1w.sv
rtl/common/qh_ram_1r1w_be.sv
