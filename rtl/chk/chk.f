rtl/chk/qh_hs_chk.sv
rtl/chk/qh_fifo_chk.sv
rtl/chk/qh_tx_chk.sv
rtl/chk/qh_tx_pace_chk.sv
rtl/chk/qh_host_chk.sv
rtl/chk/qh_cq_retire_chk.sv
rtl/chk/qh_cq_chk.sv
rtl/chk/qh_cq_nq_chk.sv
rtl/chk/qh_cq_wqe_chk.sv
rtl/chk/qh_tpt_chk.sv
rtl/chk/qh_link_chk.sv
rtl/chk/qh_ctx_chk.sv
rtl/chk/qh_sq_chk.sv
rtl/chk/qh_sq_fetch_chk.sv
rtl/chk/qh_rel_chk.sv
rtl/chk/qh_rx_chk.sv
rtl/chk/qh_rx_capture_chk.sv
rtl/chk/qh_place_chk.sv
rtl/chk/qh_reseq_chk.sv
rtl/chk/qh_resp_chk.sv
rtl/chk/qh_rnic_chk.sv
rtl/chk/qh_cov_ctx_wb.sv
