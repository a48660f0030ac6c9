+incdir+dv/unit/host
-f rtl/common/common.f
-f rtl/host/host.f
-f rtl/cq/cq.f
rtl/chk/qh_hs_chk.sv
rtl/chk/qh_fifo_chk.sv
rtl/chk/qh_host_chk.sv
rtl/chk/qh_cq_retire_chk.sv
rtl/chk/qh_cq_chk.sv
rtl/chk/qh_cq_nq_chk.sv
rtl/chk/qh_cq_wqe_chk.sv
dv/model/qh_model_pkg.sv
dv/tb/qh_tb_axil_if.sv
dv/tb/qh_tb_ctl_if.sv
dv/tb/qh_tb_pkg.sv
dv/tb/qh_tb_axi_mem.sv
dv/dpi/qh_crc_dpi.c
dv/unit/host/tb_rd_client.sv
dv/unit/host/tb_wr_client.sv
dv/unit/host/tb_qh_host.sv
