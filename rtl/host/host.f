rtl/host/qh_axi_slice.sv
rtl/host/qh_id_pool.sv
rtl/host/qh_axi_grant.sv
rtl/host/qh_axi_rd_arb.sv
rtl/host/qh_axi_wr_arb.sv
rtl/host/qh_host_irq.sv
rtl/host/qh_host_inline.sv
rtl/host/qh_host_stats.sv
rtl/host/qh_host_regs.sv
rtl/host/qh_host.sv
