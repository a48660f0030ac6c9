// Qinghai-RNIC top level. Flat ports outside, one interface instance per unit boundary inside.
// por_n resets only the AXI master shim in qh_host, so that bursts open at an rst_n pulse are
// finished towards an interconnect that was not reset.
module qh_rnic
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic por_n,

    // AXI4-Lite slave
    input  logic [AXIL_AW-1:0] s_axil_awaddr,
    input  logic               s_axil_awvalid,
    output logic               s_axil_awready,
    input  logic [       31:0] s_axil_wdata,
    input  logic [        3:0] s_axil_wstrb,
    input  logic               s_axil_wvalid,
    output logic               s_axil_wready,
    output logic [        1:0] s_axil_bresp,
    output logic               s_axil_bvalid,
    input  logic               s_axil_bready,
    input  logic [AXIL_AW-1:0] s_axil_araddr,
    input  logic               s_axil_arvalid,
    output logic               s_axil_arready,
    output logic [       31:0] s_axil_rdata,
    output logic [        1:0] s_axil_rresp,
    output logic               s_axil_rvalid,
    input  logic               s_axil_rready,

    // AXI4 master
    output logic [ AXI_IDW-1:0] m_axi_awid,
    output logic [  AXI_AW-1:0] m_axi_awaddr,
    output logic [AXI_LENW-1:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [  AXI_DW-1:0] m_axi_wdata,
    output logic [  AXI_SW-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    input  logic [ AXI_IDW-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    output logic [ AXI_IDW-1:0] m_axi_arid,
    output logic [  AXI_AW-1:0] m_axi_araddr,
    output logic [AXI_LENW-1:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    input  logic [ AXI_IDW-1:0] m_axi_rid,
    input  logic [  AXI_DW-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready,

    // Transmit links
    output logic [N_LINKS-1:0]             link_tx_valid,
    input  logic [N_LINKS-1:0]             link_tx_ready,
    output logic [N_LINKS-1:0][FLIT_W-1:0] link_tx_data,
    output logic [N_LINKS-1:0]             link_tx_sop,
    output logic [N_LINKS-1:0]             link_tx_eop,
    output logic [N_LINKS-1:0]             link_tx_vc,
    output logic [N_LINKS-1:0]             link_tx_ctrl,

    // Receive links
    input logic [N_LINKS-1:0]             link_rx_valid,
    input logic [N_LINKS-1:0][FLIT_W-1:0] link_rx_data,
    input logic [N_LINKS-1:0]             link_rx_sop,
    input logic [N_LINKS-1:0]             link_rx_eop,
    input logic [N_LINKS-1:0]             link_rx_vc,
    input logic [N_LINKS-1:0]             link_rx_ctrl
);

  qh_cfg_t cfg;
  logic tpt_flush;
  logic [N_LINKS-1:0] link_up;
  logic regroup;

  // Statistics events
  qh_events_t ev_ctx;
  qh_events_t ev_sq;
  qh_events_t ev_tx;
  qh_events_t ev_link;
  qh_events_t ev_rx;
  qh_events_t ev_tpt;
  qh_events_t ev_place;
  qh_events_t ev_reseq;
  qh_events_t ev_rel;
  qh_events_t ev_cq;
  qh_events_t ev_resp;
  qh_events_t [N_EV_UNITS-1:0] ev_units;
  qh_link_events_t [N_EV_LINK_UNITS-1:0] ev_links;

  assign ev_units[EVS_CTX] = ev_ctx;
  assign ev_units[EVS_SQ] = ev_sq;
  assign ev_units[EVS_TX] = ev_tx;
  assign ev_units[EVS_LINK] = ev_link;
  assign ev_units[EVS_RX] = ev_rx;
  assign ev_units[EVS_TPT] = ev_tpt;
  assign ev_units[EVS_PLACE] = ev_place;
  assign ev_units[EVS_RESEQ] = ev_reseq;
  assign ev_units[EVS_REL] = ev_rel;
  assign ev_units[EVS_CQ] = ev_cq;
  assign ev_units[EVS_RESP] = ev_resp;


  // Host memory clients
  qh_axi_rd_if rd_ctx ();
  qh_axi_rd_if rd_sq ();
  qh_axi_rd_if rd_tx ();
  qh_axi_rd_if rd_tpt ();
  qh_axi_rd_if rd_tpt_walk ();
  qh_axi_rd_if rd_place ();
  qh_axi_rd_if rd_cq ();
  qh_axi_rd_if rd_resp ();
  qh_axi_wr_if wr_ctx ();
  qh_axi_wr_if wr_place ();
  qh_axi_wr_if wr_cq ();
  qh_axi_wr_if wr_resp ();

  // Register ports of units
  qh_regbus_if regs_ctx ();
  qh_regbus_if regs_place ();
  qh_regbus_if regs_cq ();

  // Transmit side
  qh_db_if db ();
  qh_inline_if inl ();
  qh_ctx_lookup_if lk_sq ();
  qh_ctx_lookup_if lk_rx ();
  qh_ctx_pin_if pin_sq ();
  qh_ctx_pin_if pin_tx ();
  qh_ctx_pin_if pin_rx ();
  qh_ctx_pin_if pin_reseq ();
  qh_ctx_pin_if pin_rel ();
  qh_ctx_pin_if pin_resp ();
  qh_ctx_fill_if fill ();
  qh_work_if work ();
  qh_sq_rel_if sq_rel ();
  qh_rel_tx_if rel_tx ();
  qh_tpt_if tpt_tx ();
  qh_tpt_if tpt_rx ();
  qh_ackreq_if ackreq ();
  qh_txpath_if txpath ();

  // Receive side
  qh_rxstream_if rxs ();
  qh_rxbuf_if rxbuf ();
  qh_place_if plc ();
  qh_placed_if placed ();
  qh_reseq_if chk ();
  qh_ack_if ack ();
  qh_cqe_if cqe_rel ();
  qh_cqe_if cqe_reseq ();
  qh_irq_if irq ();

  // Responder
  qh_resp_if resp ();
  qh_rack_if rack ();
  qh_rstart_if rstart ();
  qh_rsp_tx_if rsp_tx ();
  qh_rdone_if rdone ();

  qh_host u_host (
      .clk           (clk),
      .rst_n         (rst_n),
      .por_n         (por_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .cfg           (cfg),
      .tpt_flush     (tpt_flush),
      .link_up       (link_up),
      .ev            (ev_units),
      .ev_link       (ev_links),
      .db            (db),
      .inl           (inl),
      .rd_ctx        (rd_ctx),
      .rd_sq         (rd_sq),
      .rd_tx         (rd_tx),
      .rd_tpt        (rd_tpt),
      .rd_cq         (rd_cq),
      .rd_resp       (rd_resp),
      .wr_ctx        (wr_ctx),
      .wr_place      (wr_place),
      .wr_cq         (wr_cq),
      .wr_resp       (wr_resp),
      .irq           (irq),
      .regs_ctx      (regs_ctx),
      .regs_place    (regs_place),
      .regs_cq       (regs_cq)
  );

  qh_ctx u_ctx (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .lk_sq    (lk_sq),
      .lk_rx    (lk_rx),
      .pin_sq   (pin_sq),
      .pin_tx   (pin_tx),
      .pin_rx   (pin_rx),
      .pin_reseq(pin_reseq),
      .pin_rel  (pin_rel),
      .pin_resp (pin_resp),
      .fill     (fill),
      .rd       (rd_ctx),
      .wr       (wr_ctx),
      .regs     (regs_ctx),
      .ev       (ev_ctx)
  );

  qh_sq u_sq (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .db             (db),
      .inl            (inl),
      .lk             (lk_sq),
      .pin            (pin_sq),
      .fill           (fill),
      .rd             (rd_sq),
      .work           (work),
      .rel            (sq_rel),
      .path_up        (txpath.path_up),
      .path_width_log2(txpath.width_log2),
      .ev             (ev_sq)
  );

  qh_tx u_tx (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .work  (work),
      .pin   (pin_tx),
      .inl   (inl),
      .rel   (rel_tx),
      .tpt   (tpt_tx),
      .rd    (rd_tx),
      .ackreq(ackreq),
      .rsp   (rsp_tx),
      .path  (txpath),
      .ev    (ev_tx)
  );

  qh_link u_link (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .link_tx_valid  (link_tx_valid),
      .link_tx_ready  (link_tx_ready),
      .link_tx_data   (link_tx_data),
      .link_tx_sop    (link_tx_sop),
      .link_tx_eop    (link_tx_eop),
      .link_tx_vc     (link_tx_vc),
      .link_tx_ctrl   (link_tx_ctrl),
      .link_rx_valid  (link_rx_valid),
      .link_rx_data   (link_rx_data),
      .link_rx_sop    (link_rx_sop),
      .link_rx_eop    (link_rx_eop),
      .link_rx_vc     (link_rx_vc),
      .link_rx_ctrl   (link_rx_ctrl),
      .path           (txpath),
      .rxs            (rxs),
      .rxbuf          (rxbuf),
      .ack_marks_valid(ack.valid && ack.ready),
      .ack_marks      (ack.marks),
      .link_up        (link_up),
      .regroup        (regroup),
      .ev             (ev_link),
      .ev_links       (ev_links[EVL_LINK])
  );

  qh_rx u_rx (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .rxs  (rxs),
      .lk   (lk_rx),
      .pin  (pin_rx),
      .tpt  (tpt_rx),
      .chk  (chk),
      .plc  (plc),
      .ack  (ack),
      .rxbuf   (rxbuf),
      .resp    (resp),
      .rack    (rack),
      .ev      (ev_rx),
      .ev_links(ev_links[EVL_RX])
  );

  qh_tpt u_tpt (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .flush (tpt_flush),
      .tx_req(tpt_tx),
      .rx_req(tpt_rx),
      .rd    (rd_tpt_walk),
      .ev    (ev_tpt)
  );

  // Free list reads of the receive rings share the translation read port
  qh_place_rd_share u_rd_share (
      .clk  (clk),
      .rst_n(rst_n),
      .tpt  (rd_tpt_walk),
      .place(rd_place),
      .host (rd_tpt)
  );

  qh_place u_place (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .plc   (plc),
      .rxbuf (rxbuf),
      .wr    (wr_place),
      .rd    (rd_place),
      .placed(placed),
      .regs  (regs_place),
      .ev    (ev_place)
  );

  qh_reseq u_reseq (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .chk   (chk),
      .placed(placed),
      .fill  (fill),
      .pin   (pin_reseq),
      .ackreq(ackreq),
      .cqe   (cqe_reseq),
      .rstart(rstart),
      .rdone (rdone),
      .ev    (ev_reseq)
  );

  qh_rel u_rel (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .regroup        (regroup),
      .path_up        (txpath.path_up),
      .path_width_log2(txpath.width_log2),
      .tx             (rel_tx),
      .ack            (ack),
      .rdone          (rdone),
      .fill           (fill),
      .pin            (pin_rel),
      .sq             (sq_rel),
      .cqe            (cqe_rel),
      .ev             (ev_rel)
  );

  qh_resp u_resp (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .req   (resp),
      .rack  (rack),
      .rstart(rstart),
      .tx    (rsp_tx),
      .pin   (pin_resp),
      .fill  (fill),
      .rd    (rd_resp),
      .wr    (wr_resp),
      .ev    (ev_resp)
  );

  qh_cq u_cq (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .cqe_rel  (cqe_rel),
      .cqe_reseq(cqe_reseq),
      .work     (work),
      .rd       (rd_cq),
      .wr       (wr_cq),
      .irq      (irq),
      .regs     (regs_cq),
      .ev       (ev_cq)
  );

endmodule
