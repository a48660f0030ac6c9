// Host side of the block: registers, doorbells, inline windows, statistics, interrupt writer and
// the AXI4 master. Everything runs on rst_n except the two arbiters and the AXI4-Lite holding
// registers and responses, which run on por_n. After an rst_n pulse alone we hold new requests
// off (drain) until every ID that was open at the reset has come back, so the interconnect only
// ever sees complete bursts.
module qh_host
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

    // Configuration, status and events
    output qh_cfg_t                               cfg,
    output logic                                  tpt_flush,
    input  logic            [        N_LINKS-1:0] link_up,
    input  qh_events_t      [     N_EV_UNITS-1:0] ev,
    input  qh_link_events_t [N_EV_LINK_UNITS-1:0] ev_link,

    // Units
    qh_db_if.host        db,
    qh_inline_if.host    inl,
    qh_axi_rd_if.arbiter rd_ctx,
    qh_axi_rd_if.arbiter rd_sq,
    qh_axi_rd_if.arbiter rd_tx,
    qh_axi_rd_if.arbiter rd_tpt,
    qh_axi_rd_if.arbiter rd_cq,
    qh_axi_rd_if.arbiter rd_resp,
    qh_axi_wr_if.arbiter wr_ctx,
    qh_axi_wr_if.arbiter wr_place,
    qh_axi_wr_if.arbiter wr_cq,
    qh_axi_wr_if.arbiter wr_resp,
    qh_irq_if.host       irq,
    qh_regbus_if.host    regs_ctx,
    qh_regbus_if.host    regs_place,
    qh_regbus_if.host    regs_cq
);

  localparam int unsigned N_RD = 6;
  localparam int unsigned N_WR = 5;
  localparam int unsigned RD_CLIENT_W = 3;
  localparam int unsigned CLIENT_W = 3;

  // ID caps per client, in client order (rd: ctx, sq, tx, tpt, cq, resp; wr: ctx, place, cq, irq,
  // resp)
  localparam logic [N_RD-1:0][AXI_IDW:0] RD_CAPS = {7'd8, 7'd16, 7'd16, 7'd40, 7'd16, 7'd16};
  localparam logic [N_WR-1:0][AXI_IDW:0] WR_CAPS = {7'd8, 7'd4, 7'd16, 7'd40, 7'd16};

  qh_axi_wr_if wr_irq ();

  // Reset shim state, on por_n
  logic rst_seen;
  logic drain_q;
  logic drain;
  logic accept;
  logic rd_idle;
  logic wr_idle;

  // Events, the host's own in the last unit slot
  qh_events_t local_events;
  qh_events_t [N_EV_UNITS:0] unit_events_q;
  qh_link_events_t [N_EV_LINK_UNITS-1:0] link_events_q;
  qh_events_t events_any;
  logic [4:0] int_set;
  logic db_event;
  logic db_overflow_event;
  logic rd_error;
  logic wr_error;

  // Register block links
  logic stat_clear;
  logic [$clog2(N_EVENTS)-1:0] stat_index;
  logic [31:0] stat_data;
  logic inline_wr_valid;
  logic [INLINE_W-1:0] inline_window;
  logic [3:0] inline_word;
  logic [3:0] inline_strb;
  logic [31:0] inline_data;
  logic inline_len_valid;
  logic [6:0] inline_len_data;
  logic inline_claim;
  logic [N_INLINE-1:0] inline_busy;
  logic [N_INLINE-1:0][6:0] inline_len;
  logic inline_imm_valid;
  logic [N_INLINE-1:0][31:0] inline_imm;
  logic error_request;
  logic [AXI_AW-1:0] int_addr;
  logic [31:0] int_data;

  // Flattened clients
  logic [N_RD-1:0] ar_valid;
  logic [N_RD-1:0] ar_ready;
  logic [N_RD-1:0][AXI_AW-1:0] ar_addr;
  logic [N_RD-1:0][AXI_LENW-1:0] ar_len;
  logic [N_RD-1:0][CLIENT_TAG_W-1:0] ar_tag;
  logic [N_RD-1:0] r_valid;
  logic [AXI_DW-1:0] r_data;
  logic [1:0] r_resp;
  logic r_last;
  logic [CLIENT_TAG_W-1:0] r_tag;
  logic [N_WR-1:0] aw_valid;
  logic [N_WR-1:0] aw_ready;
  logic [N_WR-1:0][AXI_AW-1:0] aw_addr;
  logic [N_WR-1:0][AXI_LENW-1:0] aw_len;
  logic [N_WR-1:0][CLIENT_TAG_W-1:0] aw_tag;
  logic [N_WR-1:0] w_valid;
  logic [N_WR-1:0] w_ready;
  logic [N_WR-1:0][AXI_DW-1:0] w_data;
  logic [N_WR-1:0][AXI_SW-1:0] w_strb;
  logic [N_WR-1:0] b_valid;
  logic [1:0] b_resp;
  logic [CLIENT_TAG_W-1:0] b_tag;

  // Drain after an rst_n pulse
  always_ff @(posedge clk) begin
    if (!por_n) begin
      rst_seen <= 1'b0;
      drain_q  <= 1'b0;
    end else begin
      rst_seen <= rst_n;
      if (!rst_n) drain_q <= 1'b1;
      else if (rd_idle && wr_idle) drain_q <= 1'b0;
    end
  end

  assign drain  = !rst_n || drain_q;
  assign accept = rst_n && rst_seen && !drain_q;

  // Events
  always_comb begin
    local_events = '0;
    local_events[EV_DOORBELL] = db_event;
    local_events[EV_DB_OVERFLOW] = db_overflow_event;
    local_events[EV_AXI_RD_ERROR] = rd_error;
    local_events[EV_AXI_WR_ERROR] = wr_error;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unit_events_q <= '0;
      link_events_q <= '0;
    end else begin
      unit_events_q <= {local_events, ev};
      link_events_q <= ev_link;
    end
  end

  // Any raise of a kind, for the interrupt status
  always_comb begin
    events_any = '0;
    for (int unsigned u = 0; u <= N_EV_UNITS; u++) events_any |= unit_events_q[u];
    for (int unsigned u = 0; u < N_EV_LINK_UNITS; u++) begin
      for (int unsigned e = 0; e < N_EVENTS; e++) events_any[e] |= |link_events_q[u][e];
    end
  end

  // Interrupt status sources
  always_comb begin
    int_set = '0;
    int_set[INT_CQ_OVERFLOW] = events_any[EV_CQ_OVERFLOW];
    int_set[INT_NQ_OVERFLOW] = events_any[EV_NQ_OVERFLOW];
    int_set[INT_AXI_ERROR] = events_any[EV_AXI_RD_ERROR] || events_any[EV_AXI_WR_ERROR];
    int_set[INT_CONN_ERROR] = events_any[EV_RETRY_EXCEEDED] || events_any[EV_CONN_ERROR];
    int_set[INT_DB_OVERFLOW] = events_any[EV_DB_OVERFLOW];
  end

  qh_host_regs u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .por_n            (por_n),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .cfg              (cfg),
      .tpt_flush        (tpt_flush),
      .link_up          (link_up),
      .int_set          (int_set),
      .stat_clear       (stat_clear),
      .stat_index       (stat_index),
      .stat_data        (stat_data),
      .inline_wr_valid  (inline_wr_valid),
      .inline_window    (inline_window),
      .inline_word      (inline_word),
      .inline_strb      (inline_strb),
      .inline_data      (inline_data),
      .inline_len_valid (inline_len_valid),
      .inline_len_data  (inline_len_data),
      .inline_claim     (inline_claim),
      .inline_busy      (inline_busy),
      .inline_len       (inline_len),
      .inline_imm_valid (inline_imm_valid),
      .inline_imm       (inline_imm),
      .db               (db),
      .db_event         (db_event),
      .db_overflow_event(db_overflow_event),
      .error_request    (error_request),
      .int_addr         (int_addr),
      .int_data         (int_data),
      .regs_ctx         (regs_ctx),
      .regs_place       (regs_place),
      .regs_cq          (regs_cq)
  );

  qh_host_stats u_stats (
      .clk        (clk),
      .rst_n      (rst_n),
      .unit_events(unit_events_q),
      .link_events(link_events_q),
      .clear      (stat_clear),
      .rd_index   (stat_index),
      .rd_data    (stat_data)
  );

  qh_host_inline u_inline (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (inline_wr_valid),
      .wr_window   (inline_window),
      .wr_word     (inline_word),
      .wr_strb     (inline_strb),
      .wr_data     (inline_data),
      .len_valid   (inline_len_valid),
      .len_data    (inline_len_data),
      .claim_valid (inline_claim),
      .claim_window(inline_window),
      .busy        (inline_busy),
      .len         (inline_len),
      .imm_valid   (inline_imm_valid),
      .imm         (inline_imm),
      .inl         (inl)
  );

  qh_host_irq u_irq (
      .clk          (clk),
      .rst_n        (rst_n),
      .error_request(error_request),
      .error_addr   (int_addr),
      .error_data   (int_data),
      .irq          (irq),
      .wr           (wr_irq)
  );

  // Read clients
  assign ar_valid = {
    rd_resp.ar_valid,
    rd_cq.ar_valid,
    rd_tpt.ar_valid,
    rd_tx.ar_valid,
    rd_sq.ar_valid,
    rd_ctx.ar_valid
  };
  assign ar_addr = {
    rd_resp.ar_addr, rd_cq.ar_addr, rd_tpt.ar_addr, rd_tx.ar_addr, rd_sq.ar_addr, rd_ctx.ar_addr
  };
  assign ar_len = {
    rd_resp.ar_len, rd_cq.ar_len, rd_tpt.ar_len, rd_tx.ar_len, rd_sq.ar_len, rd_ctx.ar_len
  };
  assign ar_tag = {
    rd_resp.ar_tag, rd_cq.ar_tag, rd_tpt.ar_tag, rd_tx.ar_tag, rd_sq.ar_tag, rd_ctx.ar_tag
  };
  assign {
    rd_resp.ar_ready, rd_cq.ar_ready, rd_tpt.ar_ready, rd_tx.ar_ready, rd_sq.ar_ready, rd_ctx.ar_ready
  } = ar_ready;
  assign {
    rd_resp.r_valid, rd_cq.r_valid, rd_tpt.r_valid, rd_tx.r_valid, rd_sq.r_valid, rd_ctx.r_valid
  } = r_valid;

  assign rd_ctx.r_data = r_data;
  assign rd_ctx.r_resp = r_resp;
  assign rd_ctx.r_last = r_last;
  assign rd_ctx.r_tag = r_tag;
  assign rd_sq.r_data = r_data;
  assign rd_sq.r_resp = r_resp;
  assign rd_sq.r_last = r_last;
  assign rd_sq.r_tag = r_tag;
  assign rd_tx.r_data = r_data;
  assign rd_tx.r_resp = r_resp;
  assign rd_tx.r_last = r_last;
  assign rd_tx.r_tag = r_tag;
  assign rd_tpt.r_data = r_data;
  assign rd_tpt.r_resp = r_resp;
  assign rd_tpt.r_last = r_last;
  assign rd_tpt.r_tag = r_tag;
  assign rd_cq.r_data = r_data;
  assign rd_cq.r_resp = r_resp;
  assign rd_cq.r_last = r_last;
  assign rd_cq.r_tag = r_tag;
  assign rd_resp.r_data = r_data;
  assign rd_resp.r_resp = r_resp;
  assign rd_resp.r_last = r_last;
  assign rd_resp.r_tag = r_tag;

  // Write clients
  assign aw_valid = {
    wr_resp.aw_valid, wr_irq.aw_valid, wr_cq.aw_valid, wr_place.aw_valid, wr_ctx.aw_valid
  };
  assign aw_addr = {
    wr_resp.aw_addr, wr_irq.aw_addr, wr_cq.aw_addr, wr_place.aw_addr, wr_ctx.aw_addr
  };
  assign aw_len = {wr_resp.aw_len, wr_irq.aw_len, wr_cq.aw_len, wr_place.aw_len, wr_ctx.aw_len};
  assign aw_tag = {wr_resp.aw_tag, wr_irq.aw_tag, wr_cq.aw_tag, wr_place.aw_tag, wr_ctx.aw_tag};
  assign w_valid = {
    wr_resp.w_valid, wr_irq.w_valid, wr_cq.w_valid, wr_place.w_valid, wr_ctx.w_valid
  };
  assign w_data = {wr_resp.w_data, wr_irq.w_data, wr_cq.w_data, wr_place.w_data, wr_ctx.w_data};
  assign w_strb = {wr_resp.w_strb, wr_irq.w_strb, wr_cq.w_strb, wr_place.w_strb, wr_ctx.w_strb};
  assign {
    wr_resp.aw_ready, wr_irq.aw_ready, wr_cq.aw_ready, wr_place.aw_ready, wr_ctx.aw_ready
  } = aw_ready;
  assign {wr_resp.w_ready, wr_irq.w_ready, wr_cq.w_ready, wr_place.w_ready, wr_ctx.w_ready} =
      w_ready;
  assign {wr_resp.b_valid, wr_irq.b_valid, wr_cq.b_valid, wr_place.b_valid, wr_ctx.b_valid} =
      b_valid;

  assign wr_ctx.b_resp = b_resp;
  assign wr_ctx.b_tag = b_tag;
  assign wr_place.b_resp = b_resp;
  assign wr_place.b_tag = b_tag;
  assign wr_cq.b_resp = b_resp;
  assign wr_cq.b_tag = b_tag;
  assign wr_irq.b_resp = b_resp;
  assign wr_irq.b_tag = b_tag;
  assign wr_resp.b_resp = b_resp;
  assign wr_resp.b_tag = b_tag;

  qh_axi_rd_arb #(
      .N_CLIENTS(N_RD),
      .CLIENT_W (RD_CLIENT_W),
      .CAPS     (RD_CAPS)
  ) u_rd_arb (
      .clk          (clk),
      .por_n        (por_n),
      .accept       (accept),
      .drain        (drain),
      .ar_valid     (ar_valid),
      .ar_ready     (ar_ready),
      .ar_addr      (ar_addr),
      .ar_len       (ar_len),
      .ar_tag       (ar_tag),
      .r_valid      (r_valid),
      .r_data       (r_data),
      .r_resp       (r_resp),
      .r_last       (r_last),
      .r_tag        (r_tag),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .idle         (rd_idle),
      .error_event  (rd_error)
  );

  qh_axi_wr_arb #(
      .N_CLIENTS(N_WR),
      .CLIENT_W (CLIENT_W),
      .CAPS     (WR_CAPS)
  ) u_wr_arb (
      .clk          (clk),
      .por_n        (por_n),
      .accept       (accept),
      .drain        (drain),
      .aw_valid     (aw_valid),
      .aw_ready     (aw_ready),
      .aw_addr      (aw_addr),
      .aw_len       (aw_len),
      .aw_tag       (aw_tag),
      .w_valid      (w_valid),
      .w_ready      (w_ready),
      .w_data       (w_data),
      .w_strb       (w_strb),
      .b_valid      (b_valid),
      .b_resp       (b_resp),
      .b_tag        (b_tag),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .idle         (wr_idle),
      .error_event  (wr_error)
  );

endmodule
