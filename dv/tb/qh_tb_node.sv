// One instance with its host memory, host driver port and link partners
module qh_tb_node
  import qh_pkg::*;
  import qh_tb_pkg::*;
#(
    parameter int NODE = 0
) (
    input logic clk,
    input logic rst_n,
    input logic por_n
);

  qh_tb_axil_if axil (.clk(clk));

  logic [ AXI_IDW-1:0] awid;
  logic [  AXI_AW-1:0] awaddr;
  logic [AXI_LENW-1:0] awlen;
  logic [         2:0] awsize;
  logic [         1:0] awburst;
  logic                awvalid;
  logic                awready;
  logic [  AXI_DW-1:0] wdata;
  logic [  AXI_SW-1:0] wstrb;
  logic                wlast;
  logic                wvalid;
  logic                wready;
  logic [ AXI_IDW-1:0] bid;
  logic [         1:0] bresp;
  logic                bvalid;
  logic                bready;
  logic [ AXI_IDW-1:0] arid;
  logic [  AXI_AW-1:0] araddr;
  logic [AXI_LENW-1:0] arlen;
  logic [         2:0] arsize;
  logic [         1:0] arburst;
  logic                arvalid;
  logic                arready;
  logic [ AXI_IDW-1:0] rid;
  logic [  AXI_DW-1:0] rdata;
  logic [         1:0] rresp;
  logic                rlast;
  logic                rvalid;
  logic                rready;

  logic [N_LINKS-1:0]             tx_valid;
  logic [N_LINKS-1:0]             tx_ready;
  logic [N_LINKS-1:0][FLIT_W-1:0] tx_data;
  logic [N_LINKS-1:0]             tx_sop;
  logic [N_LINKS-1:0]             tx_eop;
  logic [N_LINKS-1:0]             tx_vc;
  logic [N_LINKS-1:0]             tx_ctrl;
  logic [N_LINKS-1:0]             rx_valid;
  logic [N_LINKS-1:0][FLIT_W-1:0] rx_data;
  logic [N_LINKS-1:0]             rx_sop;
  logic [N_LINKS-1:0]             rx_eop;
  logic [N_LINKS-1:0]             rx_vc;
  logic [N_LINKS-1:0]             rx_ctrl;
  logic [N_LINKS-1:0]             rx_sop_dut;
  logic [N_LINKS-1:0]             rx_eop_dut;
  logic [N_LINKS-1:0]             sop_cut;
  logic [N_LINKS-1:0]             eop_cut;

  assign axil.rst_n = rst_n;

  // Frame monitors
  always @(posedge clk) begin
    int tx_starts;
    int rx_ends;
    tx_starts = 0;
    rx_ends = 0;
    for (int l = 0; l < N_LINKS; l++) begin
      if (tx_valid[l] && tx_ready[l] && !tx_ctrl[l]) begin
        fabric.last_data_flit = qh_model_pkg::cycle;
        if (tx_sop[l]) tx_starts++;
        if (tx_sop[l] && !tx_eop[l]) fabric.tx_open[NODE][l] = 1;
        else if (tx_eop[l]) fabric.tx_open[NODE][l] = 0;
      end
      if (rx_valid[l] && !rx_ctrl[l]) begin
        fabric.last_data_flit = qh_model_pkg::cycle;
        if (rx_eop_dut[l]) rx_ends++;
        if (rx_sop_dut[l] && !rx_eop_dut[l]) fabric.rx_open[NODE][l] = 1;
        else if (rx_eop_dut[l]) fabric.rx_open[NODE][l] = 0;
      end
    end
    if (!rst_n) begin
      for (int l = 0; l < N_LINKS; l++) fabric.tx_open[NODE][l] = 0;
    end
    if (tx_starts > 1) fabric.tx_multi_sop[NODE]++;
    if (rx_ends > 1) fabric.rx_multi_eop[NODE]++;
  end

  // First cycle of every start-of-frame flit, before the link partner takes it
  logic [N_LINKS-1:0] sop_waiting;

  initial sop_waiting = '0;

  always @(posedge clk) begin
    for (int l = 0; l < N_LINKS; l++) begin
      if (fabric.keep_frames && tx_valid[l] && !tx_ctrl[l] && tx_sop[l] && !sop_waiting[l]) begin
        fabric.sop_at[NODE].push_back(qh_model_pkg::cycle);
        fabric.sop_flit[NODE].push_back(tx_data[l]);
      end
      sop_waiting[l] <= tx_valid[l] && !tx_ctrl[l] && tx_sop[l] && !tx_ready[l];
    end
  end

  // Last flit of every frame towards the design, with its first flit
  logic [N_LINKS-1:0][FLIT_W-1:0] rx_first;

  always @(posedge clk) begin
    for (int l = 0; l < N_LINKS; l++) begin
      if (!fabric.keep_frames || !rx_valid[l] || rx_ctrl[l]) continue;
      if (rx_sop_dut[l]) rx_first[l] = rx_data[l];
      if (rx_eop_dut[l]) begin
        fabric.rx_end_at[NODE].push_back(qh_model_pkg::cycle);
        fabric.rx_head[NODE].push_back(rx_sop_dut[l] ? rx_data[l] : rx_first[l]);
      end
    end
  end

  // Frame marks removed for rogue frames
  initial begin
    sop_cut = '0;
    eop_cut = '0;
  end

  always @(posedge clk) begin
    for (int l = 0; l < N_LINKS; l++) begin
      if (eop_cut[l] && rx_valid[l] && !rx_ctrl[l] && rx_eop[l]) begin
        eop_cut[l] <= 1'b0;
        fabric.cut_eop[NODE][l] = 1'b0;
      end else if (fabric.cut_eop[NODE][l]) eop_cut[l] <= 1'b1;
      if (sop_cut[l] && rx_valid[l] && !rx_ctrl[l] && rx_sop[l]) begin
        sop_cut[l] <= 1'b0;
        fabric.cut_sop[NODE][l] = 1'b0;
      end else if (fabric.cut_sop[NODE][l]) sop_cut[l] <= 1'b1;
    end
  end

  assign rx_sop_dut = rx_sop & ~(sop_cut & rx_valid & ~rx_ctrl);
  assign rx_eop_dut = rx_eop & ~(eop_cut & rx_valid & ~rx_ctrl);

  initial begin
    axil.awvalid = 0;
    axil.wvalid = 0;
    axil.bready = 0;
    axil.arvalid = 0;
    axil.rready = 0;
    axil.awaddr = '0;
    axil.wdata = '0;
    axil.wstrb = '0;
    axil.araddr = '0;
    register_node(NODE, axil);
  end

  // Grants and headers of the transmit streams
  int grant_width[N_PATHS][$];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < N_PATHS; p++) grant_width[p].delete();
      for (int p = 0; p < N_PATHS; p++) fabric.granted_open[NODE][p] = 0;
    end else begin
      for (int p = 0; p < N_PATHS; p++) begin
        if (u_dut.txpath.s_valid[p] && u_dut.txpath.s_ready[p] && u_dut.txpath.s_sop[p] &&
            grant_width[p].size() != 0) begin
          if (grant_width[p].pop_front() != int'(u_dut.txpath.width_log2))
            fabric.regrouped[NODE][p]++;
        end
        if (u_dut.txpath.s_valid[p] && u_dut.txpath.s_ready[p] && u_dut.txpath.s_eop[p])
          fabric.granted_open[NODE][p]--;
      end
      if (u_dut.txpath.req_valid && u_dut.txpath.req_ready) begin
        grant_width[u_dut.txpath.gnt_path].push_back(int'(u_dut.txpath.width_log2));
        fabric.granted_open[NODE][u_dut.txpath.gnt_path]++;
      end
    end
    for (int p = 0; p < N_PATHS; p++) fabric.headers_due[NODE][p] = grant_width[p].size();
  end

  qh_rnic u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .por_n         (por_n),
      .s_axil_awaddr (axil.awaddr),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_wdata  (axil.wdata),
      .s_axil_wstrb  (axil.wstrb),
      .s_axil_wvalid (axil.wvalid),
      .s_axil_wready (axil.wready),
      .s_axil_bresp  (axil.bresp),
      .s_axil_bvalid (axil.bvalid),
      .s_axil_bready (axil.bready),
      .s_axil_araddr (axil.araddr),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_rdata  (axil.rdata),
      .s_axil_rresp  (axil.rresp),
      .s_axil_rvalid (axil.rvalid),
      .s_axil_rready (axil.rready),
      .m_axi_awid    (awid),
      .m_axi_awaddr  (awaddr),
      .m_axi_awlen   (awlen),
      .m_axi_awsize  (awsize),
      .m_axi_awburst (awburst),
      .m_axi_awvalid (awvalid),
      .m_axi_awready (awready),
      .m_axi_wdata   (wdata),
      .m_axi_wstrb   (wstrb),
      .m_axi_wlast   (wlast),
      .m_axi_wvalid  (wvalid),
      .m_axi_wready  (wready),
      .m_axi_bid     (bid),
      .m_axi_bresp   (bresp),
      .m_axi_bvalid  (bvalid),
      .m_axi_bready  (bready),
      .m_axi_arid    (arid),
      .m_axi_araddr  (araddr),
      .m_axi_arlen   (arlen),
      .m_axi_arsize  (arsize),
      .m_axi_arburst (arburst),
      .m_axi_arvalid (arvalid),
      .m_axi_arready (arready),
      .m_axi_rid     (rid),
      .m_axi_rdata   (rdata),
      .m_axi_rresp   (rresp),
      .m_axi_rlast   (rlast),
      .m_axi_rvalid  (rvalid),
      .m_axi_rready  (rready),
      .link_tx_valid (tx_valid),
      .link_tx_ready (tx_ready),
      .link_tx_data  (tx_data),
      .link_tx_sop   (tx_sop),
      .link_tx_eop   (tx_eop),
      .link_tx_vc    (tx_vc),
      .link_tx_ctrl  (tx_ctrl),
      .link_rx_valid (rx_valid),
      .link_rx_data  (rx_data),
      .link_rx_sop   (rx_sop_dut),
      .link_rx_eop   (rx_eop_dut),
      .link_rx_vc    (rx_vc),
      .link_rx_ctrl  (rx_ctrl)
  );

  qh_tb_axi_mem #(
      .NODE(NODE)
  ) u_mem (
      .clk    (clk),
      .por_n  (por_n),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .wvalid (wvalid),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready)
  );

  for (genvar l = 0; l < N_LINKS; l++) begin : g_link
    qh_tb_link_port #(
        .NODE(NODE),
        .LINK(l)
    ) u_port (
        .clk      (clk),
        .dut_rst_n(rst_n),
        .tx_valid (tx_valid[l]),
        .tx_ready (tx_ready[l]),
        .tx_data  (tx_data[l]),
        .tx_sop   (tx_sop[l]),
        .tx_eop   (tx_eop[l]),
        .tx_vc    (tx_vc[l]),
        .tx_ctrl  (tx_ctrl[l]),
        .rx_valid (rx_valid[l]),
        .rx_data  (rx_data[l]),
        .rx_sop   (rx_sop[l]),
        .rx_eop   (rx_eop[l]),
        .rx_vc    (rx_vc[l]),
        .rx_ctrl  (rx_ctrl[l])
    );
  end

endmodule
