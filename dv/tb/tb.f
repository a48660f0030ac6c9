+incdir+dv/tb
dv/model/qh_model_pkg.sv
dv/tb/qh_tb_axil_if.sv
dv/tb/qh_tb_ctl_if.sv
dv/tb/qh_tb_pkg.sv
dv/tb/qh_tb_lane_pkg.sv
dv/tb/qh_tb_inline_probe.sv
dv/tb/qh_tb_sq_probe.sv
dv/tb/qh_tb_account.sv
dv/tb/qh_tb_port_account.sv
dv/tb/qh_tb_stage_account.sv
dv/tb/qh_tb_window_account.sv
dv/tb/qh_tb_ring_account.sv
dv/tb/qh_tb_tests.sv
dv/tb/qh_tb_axi_mem.sv
dv/tb/qh_tb_link_port.sv
dv/tb/qh_tb_reset_chk.sv
dv/tb/qh_tb_node.sv
dv/tb/qh_tb_top.sv
dv/dpi/qh_crc_dpi.c
