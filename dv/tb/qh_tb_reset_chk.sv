// Port rules while rst_n is low and in the cycle it rises, bound into every qh_rnic
module qh_tb_reset_chk
  import qh_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               por_n,
    input logic               s_axil_awready,
    input logic               s_axil_wready,
    input logic               s_axil_arready,
    input logic               m_axi_awvalid,
    input logic               m_axi_awready,
    input logic               m_axi_arvalid,
    input logic               m_axi_arready,
    input logic               m_axi_wvalid,
    input logic               m_axi_wready,
    input logic [ AXI_DW-1:0] m_axi_wdata,
    input logic [ AXI_SW-1:0] m_axi_wstrb,
    input logic [N_LINKS-1:0] link_tx_valid
);

  // Outputs are only defined once the synchronous reset has been sampled
  int unsigned edges;
  logic settled;

  initial edges = 0;
  always @(posedge clk) if (edges < 3) edges <= edges + 1;
  assign settled = edges >= 2;

  a_axil_ready_low :
  assert property (@(posedge clk) settled && (!rst_n || $rose(rst_n)) |->
                   !s_axil_awready && !s_axil_wready && !s_axil_arready);

  a_link_valid_low :
  assert property (@(posedge clk) settled && (!rst_n || $rose(rst_n)) |-> link_tx_valid == '0);

  a_master_quiet_at_power_up :
  assert property (@(posedge clk) settled && !por_n |-> !m_axi_awvalid && !m_axi_arvalid && !m_axi_wvalid)
  else $error("por_n low for %0s cycle: awvalid %0d arvalid %0d wvalid %0d",
              $past(por_n) ? "the first" : "a later", m_axi_awvalid, m_axi_arvalid, m_axi_wvalid);

  // Handshakes on the master since rst_n was last sampled low. The shim's register slices hold up
  // to two addresses per channel and two W beats that units handed over before the reset, and
  // these leave as they were.
  int unsigned aw_since;
  int unsigned ar_since;
  int unsigned w_since;
  logic in_reset_q;

  always @(posedge clk) begin
    in_reset_q <= !rst_n;
    if (rst_n && !in_reset_q) begin
      aw_since <= 0;
      ar_since <= 0;
      w_since  <= 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) aw_since <= aw_since + 1;
      if (m_axi_arvalid && m_axi_arready) ar_since <= ar_since + 1;
      if (m_axi_wvalid && m_axi_wready) w_since <= w_since + 1;
    end
  end

  // After power-up the shim may only finish what it had taken before the reset
  a_no_new_aw :
  assert property (@(posedge clk) por_n && $past(por_n) && (!rst_n || $rose(rst_n)) && m_axi_awvalid
                   && in_reset_q |-> aw_since < 2);

  a_no_new_ar :
  assert property (@(posedge clk) por_n && $past(por_n) && (!rst_n || $rose(rst_n)) && m_axi_arvalid
                   && in_reset_q |-> ar_since < 2);

  // Beats the shim already held keep their data, later ones carry no strobes
  a_w_no_strobes :
  assert property (@(posedge clk) por_n && (!rst_n || $rose(rst_n)) && m_axi_wvalid && in_reset_q &&
                   w_since >= 2 |-> m_axi_wstrb == '0);

endmodule

bind qh_rnic qh_tb_reset_chk u_tb_reset_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .por_n         (por_n),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready (s_axil_wready),
    .s_axil_arready(s_axil_arready),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wstrb   (m_axi_wstrb),
    .link_tx_valid (link_tx_valid)
);
