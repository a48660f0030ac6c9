// Checker bound into every qh_host
module qh_host_chk
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic por_n,

    // AXI4-Lite slave
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [33:0] s_axil_r,

    // AXI4 master
    input logic                               m_axi_awvalid,
    input logic                               m_axi_awready,
    input logic [AXI_IDW+AXI_AW+AXI_LENW-1:0] m_axi_aw,
    input logic [               AXI_LENW-1:0] m_axi_awlen,
    input logic [                       11:6] m_axi_awaddr,
    input logic [                        2:0] m_axi_awsize,
    input logic [                        1:0] m_axi_awburst,
    input logic                               m_axi_wvalid,
    input logic                               m_axi_wready,
    input logic [            AXI_DW+AXI_SW:0] m_axi_w,
    input logic                               m_axi_arvalid,
    input logic                               m_axi_arready,
    input logic [AXI_IDW+AXI_AW+AXI_LENW-1:0] m_axi_ar,
    input logic [               AXI_LENW-1:0] m_axi_arlen,
    input logic [                       11:6] m_axi_araddr,
    input logic [                        2:0] m_axi_arsize,
    input logic [                        1:0] m_axi_arburst,
    input logic                               m_axi_rready,
    input logic                               m_axi_bready,

    // Arbiters
    input logic [       5:0]               rd_ar_valid,
    input logic [       5:0][  AXI_AW-1:0] rd_ar_addr,
    input logic [       5:0][AXI_LENW-1:0] rd_ar_len,
    input logic [       5:0]               rd_ar_ready,
    input logic [       5:0]               rd_r_valid,
    input logic [       4:0]               wr_aw_valid,
    input logic [       4:0][  AXI_AW-1:0] wr_aw_addr,
    input logic [       4:0][AXI_LENW-1:0] wr_aw_len,
    input logic [       4:0]               wr_aw_ready,
    input logic [       4:0]               wr_b_valid,
    input logic [       4:0]               wr_w_last,
    input logic                            w_take,
    input logic                            beat_last,
    input logic [       2:0]               head_client,
    input logic [AXI_SW-1:0]               beat_strb,
    input logic                            drain,
    input logic                            rd_grant,
    input logic                            rd_id_available,
    input logic                            wr_grant,
    input logic                            wr_id_available,
    input logic [       5:0][   AXI_IDW:0] rd_held,
    input logic [       5:0][   AXI_IDW:0] rd_caps,
    input logic [       4:0][   AXI_IDW:0] wr_held,
    input logic [       4:0][   AXI_IDW:0] wr_caps,
    input logic [ AXI_IDW:0]               rd_free,
    input logic [ AXI_IDW:0]               wr_free,

    // Register side
    input logic                                  inline_claim,
    input logic [                  N_INLINE-1:0] inline_busy,
    input logic [                  INLINE_W-1:0] inline_window,
    input logic                                  inl_release,
    input logic [                  INLINE_W-1:0] inl_rel_window,
    input logic                                  inl_drop,
    input logic [                  INLINE_W-1:0] inl_drop_window,
    input logic                                  db_inline,
    input logic [                  INLINE_W-1:0] db_window,
    input logic                                  db_valid,
    input logic                                  db_ready,
    input logic [CONN_W+WQE_IDX_W+INLINE_W+39:0] db_payload,
    input logic [                           2:0] regbus_wr,
    input logic [                           2:0] regbus_rd
);

  // AXI4-Lite handshakes
  a_lite_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  a_lite_quiet_at_rise :
  assert property (@(posedge clk) disable iff (!por_n)
                   !rst_n ##1 rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  // Responses are held across rst_n pulses
  qh_hs_chk #(
      .WIDTH(2)
  ) u_bresp_hs (
      .clk    (clk),
      .rst_n  (por_n),
      .valid  (s_axil_bvalid),
      .ready  (s_axil_bready),
      .payload(s_axil_bresp)
  );

  qh_hs_chk #(
      .WIDTH(34)
  ) u_rresp_hs (
      .clk    (clk),
      .rst_n  (por_n),
      .valid  (s_axil_rvalid),
      .ready  (s_axil_rready),
      .payload(s_axil_r)
  );

  // Accepted accesses against responses
  logic [7:0] lite_aw_open;
  logic [7:0] lite_w_open;
  logic [7:0] lite_ar_open;

  always_ff @(posedge clk) begin
    if (!por_n) begin
      lite_aw_open <= '0;
      lite_w_open  <= '0;
      lite_ar_open <= '0;
    end else begin
      lite_aw_open <= lite_aw_open + 8'(s_axil_awvalid && s_axil_awready) -
          8'(s_axil_bvalid && s_axil_bready);
      lite_w_open <= lite_w_open + 8'(s_axil_wvalid && s_axil_wready) -
          8'(s_axil_bvalid && s_axil_bready);
      lite_ar_open <= lite_ar_open + 8'(s_axil_arvalid && s_axil_arready) -
          8'(s_axil_rvalid && s_axil_rready);
    end
  end

  a_lite_b_accepted :
  assert property (@(posedge clk) disable iff (!por_n)
                   s_axil_bvalid |-> lite_aw_open != '0 && lite_w_open != '0);

  a_lite_r_accepted :
  assert property (@(posedge clk) disable iff (!por_n) s_axil_rvalid |-> lite_ar_open != '0);

  a_lite_open_bounded :
  assert property (@(posedge clk) disable iff (!por_n)
                   lite_aw_open <= 8'd3 && lite_w_open <= 8'd3 && lite_ar_open <= 8'd6);

  // AXI4 master handshakes, which span rst_n pulses
  qh_hs_chk #(
      .WIDTH(AXI_IDW + AXI_AW + AXI_LENW)
  ) u_aw_hs (
      .clk    (clk),
      .rst_n  (por_n),
      .valid  (m_axi_awvalid),
      .ready  (m_axi_awready),
      .payload(m_axi_aw)
  );

  qh_hs_chk #(
      .WIDTH(AXI_DW + AXI_SW + 1)
  ) u_w_hs (
      .clk    (clk),
      .rst_n  (por_n),
      .valid  (m_axi_wvalid),
      .ready  (m_axi_wready),
      .payload(m_axi_w)
  );

  qh_hs_chk #(
      .WIDTH(AXI_IDW + AXI_AW + AXI_LENW)
  ) u_ar_hs (
      .clk    (clk),
      .rst_n  (por_n),
      .valid  (m_axi_arvalid),
      .ready  (m_axi_arready),
      .payload(m_axi_ar)
  );

  // Burst shape on the master port
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!por_n)
                   m_axi_awvalid |-> m_axi_awsize == 3'd6 && m_axi_awburst == 2'b01 &&
                   m_axi_awlen < AXI_LENW'(AXI_MAX_BEATS) &&
                   (7'(m_axi_awaddr[11:6]) + 7'(m_axi_awlen)) < 7'd64);

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!por_n)
                   m_axi_arvalid |-> m_axi_arsize == 3'd6 && m_axi_arburst == 2'b01 &&
                   m_axi_arlen < AXI_LENW'(AXI_MAX_BEATS) &&
                   (7'(m_axi_araddr[11:6]) + 7'(m_axi_arlen)) < 7'd64);

  a_ready_after_por :
  assert property (@(posedge clk) disable iff (!por_n) $past(
      por_n
  ) |-> m_axi_rready && m_axi_bready);

  // Client rules: at most 16 beats, never across 4 KB
  for (genvar c = 0; c < 6; c++) begin : g_rd_client
    a_rd_burst_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rd_ar_valid[c] |-> rd_ar_len[c] < AXI_LENW'(AXI_MAX_BEATS) &&
                     (7'(rd_ar_addr[c][11:6]) + 7'(rd_ar_len[c])) < 7'd64);

    a_rd_cap :
    assert property (@(posedge clk) disable iff (!por_n) rd_held[c] <= rd_caps[c]);
  end

  for (genvar c = 0; c < 5; c++) begin : g_client

    a_wr_burst_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
                     wr_aw_valid[c] |-> wr_aw_len[c] < AXI_LENW'(AXI_MAX_BEATS) &&
                     (7'(wr_aw_addr[c][11:6]) + 7'(wr_aw_len[c])) < 7'd64);

    a_wr_cap :
    assert property (@(posedge clk) disable iff (!por_n) wr_held[c] <= wr_caps[c]);
  end

  a_client_w_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                   w_take && !drain |-> wr_w_last[head_client] == beat_last);

  // Arbiter state
  a_rd_grant_onehot :
  assert property (@(posedge clk) disable iff (!por_n) $onehot0(
      rd_ar_ready
  ) && $onehot0(
      rd_r_valid
  ));

  a_wr_grant_onehot :
  assert property (@(posedge clk) disable iff (!por_n) $onehot0(
      wr_aw_ready
  ) && $onehot0(
      wr_b_valid
  ));

  a_rd_grant_has_id :
  assert property (@(posedge clk) disable iff (!por_n) rd_grant |-> rd_id_available);

  a_wr_grant_has_id :
  assert property (@(posedge clk) disable iff (!por_n) wr_grant |-> wr_id_available);

  a_free_bound :
  assert property (@(posedge clk) disable iff (!por_n)
                   rd_free <= 7'(AXI_MAX_RD) && wr_free <= 7'(AXI_MAX_WR));

  // Reset shim
  a_no_grant_in_drain :
  assert property (@(posedge clk) disable iff (!por_n) drain |-> !rd_grant && !wr_grant);

  a_no_response_in_drain :
  assert property (@(posedge clk) disable iff (!por_n) drain |-> rd_r_valid == '0 && wr_b_valid == '0);

  a_drain_zero_strobes :
  assert property (@(posedge clk) disable iff (!por_n) w_take && drain |-> beat_strb == '0);

  // Doorbells and inline windows
  qh_hs_chk #(
      .WIDTH(CONN_W + WQE_IDX_W + INLINE_W + 40)
  ) u_db_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (db_valid),
      .ready  (db_ready),
      .payload(db_payload)
  );

  a_claim_free_window :
  assert property (@(posedge clk) disable iff (!rst_n) inline_claim |-> !inline_busy[inline_window]);

  // A window goes back exactly once, by qh_tx after its copy or by qh_sq off the fast path
  a_release_busy_window :
  assert property (@(posedge clk) disable iff (!rst_n) inl_release |-> inline_busy[inl_rel_window]);

  a_drop_busy_window :
  assert property (@(posedge clk) disable iff (!rst_n) inl_drop |-> inline_busy[inl_drop_window]);

  a_one_return :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(inl_release && inl_drop && (inl_rel_window == inl_drop_window)));

  a_queued_window_busy :
  assert property (@(posedge clk) disable iff (!rst_n) db_valid && db_inline |-> inline_busy[db_window]);

  a_regbus_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!por_n) !rst_n |-> regbus_wr == '0 && regbus_rd == '0);

  a_regbus_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) (regbus_wr & regbus_rd) == '0);

endmodule

bind qh_host qh_host_chk u_host_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .por_n          (por_n),
    .s_axil_awvalid (s_axil_awvalid),
    .s_axil_awready (s_axil_awready),
    .s_axil_wvalid  (s_axil_wvalid),
    .s_axil_wready  (s_axil_wready),
    .s_axil_arvalid (s_axil_arvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (s_axil_bready),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (s_axil_rready),
    .s_axil_r       ({s_axil_rresp, s_axil_rdata}),
    .m_axi_awvalid  (m_axi_awvalid),
    .m_axi_awready  (m_axi_awready),
    .m_axi_aw       ({m_axi_awid, m_axi_awaddr, m_axi_awlen}),
    .m_axi_awlen    (m_axi_awlen),
    .m_axi_awaddr   (m_axi_awaddr[11:6]),
    .m_axi_awsize   (m_axi_awsize),
    .m_axi_awburst  (m_axi_awburst),
    .m_axi_wvalid   (m_axi_wvalid),
    .m_axi_wready   (m_axi_wready),
    .m_axi_w        ({m_axi_wdata, m_axi_wstrb, m_axi_wlast}),
    .m_axi_arvalid  (m_axi_arvalid),
    .m_axi_arready  (m_axi_arready),
    .m_axi_ar       ({m_axi_arid, m_axi_araddr, m_axi_arlen}),
    .m_axi_arlen    (m_axi_arlen),
    .m_axi_araddr   (m_axi_araddr[11:6]),
    .m_axi_arsize   (m_axi_arsize),
    .m_axi_arburst  (m_axi_arburst),
    .m_axi_rready   (m_axi_rready),
    .m_axi_bready   (m_axi_bready),
    .rd_ar_valid    (ar_valid),
    .rd_ar_addr     (ar_addr),
    .rd_ar_len      (ar_len),
    .rd_ar_ready    (ar_ready),
    .rd_r_valid     (r_valid),
    .wr_aw_valid    (aw_valid),
    .wr_aw_addr     (aw_addr),
    .wr_aw_len      (aw_len),
    .wr_aw_ready    (aw_ready),
    .wr_b_valid     (b_valid),
    .wr_w_last      ({wr_resp.w_last, wr_irq.w_last, wr_cq.w_last, wr_place.w_last, wr_ctx.w_last}),
    .w_take         (u_wr_arb.w_take),
    .beat_last      (u_wr_arb.beat_last),
    .head_client    (u_wr_arb.head_client),
    .beat_strb      (u_wr_arb.beat_strb),
    .drain          (drain),
    .rd_grant       (u_rd_arb.grant),
    .rd_id_available(u_rd_arb.id_available),
    .wr_grant       (u_wr_arb.grant),
    .wr_id_available(u_wr_arb.id_available),
    .rd_held        (u_rd_arb.held),
    .rd_caps        (RD_CAPS),
    .wr_held        (u_wr_arb.held),
    .wr_caps        (WR_CAPS),
    .rd_free        (u_rd_arb.free_count),
    .wr_free        (u_wr_arb.free_count),
    .inline_claim   (inline_claim),
    .inline_busy    (inline_busy),
    .inline_window  (inline_window),
    .inl_release    (inl.release_valid),
    .inl_rel_window (inl.release_window),
    .inl_drop       (inl.drop_valid),
    .inl_drop_window(inl.drop_window),
    .db_inline      (db.is_inline),
    .db_window      (db.window),
    .db_valid       (db.valid),
    .db_ready       (db.ready),
    .db_payload     ({db.conn, db.pi, db.is_inline, db.window, db.inline_len, db.inline_imm}),
    .regbus_wr      ({regs_cq.wr_valid, regs_place.wr_valid, regs_ctx.wr_valid}),
    .regbus_rd      ({regs_cq.rd_valid, regs_place.rd_valid, regs_ctx.rd_valid})
);
