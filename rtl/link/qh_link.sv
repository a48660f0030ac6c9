// Link layer of the block: four links with credits and the initialisation handshake, the eight
// receive buffers and the path grants. In this release every path is one link (path p is link
// p). Received data flits are written to the buffer of their link and VC and shown on rxs, and
// flits freed by placement come back to the peer as credit on the same link.
module qh_link
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Only the path fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input qh_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [N_LINKS-1:0]             link_tx_valid,
    input  logic [N_LINKS-1:0]             link_tx_ready,
    output logic [N_LINKS-1:0][FLIT_W-1:0] link_tx_data,
    output logic [N_LINKS-1:0]             link_tx_sop,
    output logic [N_LINKS-1:0]             link_tx_eop,
    output logic [N_LINKS-1:0]             link_tx_vc,
    output logic [N_LINKS-1:0]             link_tx_ctrl,

    input logic [N_LINKS-1:0]             link_rx_valid,
    input logic [N_LINKS-1:0][FLIT_W-1:0] link_rx_data,
    input logic [N_LINKS-1:0]             link_rx_sop,
    input logic [N_LINKS-1:0]             link_rx_eop,
    input logic [N_LINKS-1:0]             link_rx_vc,
    input logic [N_LINKS-1:0]             link_rx_ctrl,

    qh_txpath_if.link   path,
    qh_rxstream_if.link rxs,
    qh_rxbuf_if.link    rxbuf,

    output logic       [N_LINKS-1:0] link_up,
    output qh_events_t               ev
);

  localparam int unsigned SCORE_W = 10;

  logic [N_LINKS-1:0] frame_done;
  logic [N_LINKS-1:0] ev_framing;
  logic [N_LINKS-1:0][N_VCS-1:0][SCORE_W-1:0] credit_score;
  logic [N_LINKS-1:0] free_here;

  // Frees by link
  always_comb begin
    for (int l = 0; l < N_LINKS; l++) begin
      free_here[l] = rxbuf.free_valid && (rxbuf.free_buf[RXBUF_ID_W-1:1] == 2'(l));
    end
  end

  for (genvar l = 0; l < N_LINKS; l++) begin : g_port
    qh_link_port #(
        .SCORE_W(SCORE_W)
    ) u_port (
        .clk         (clk),
        .rst_n       (rst_n),
        .tx_valid    (link_tx_valid[l]),
        .tx_ready    (link_tx_ready[l]),
        .tx_data     (link_tx_data[l]),
        .tx_sop      (link_tx_sop[l]),
        .tx_eop      (link_tx_eop[l]),
        .tx_vc       (link_tx_vc[l]),
        .tx_ctrl     (link_tx_ctrl[l]),
        .rx_valid    (link_rx_valid[l]),
        .rx_data     (link_rx_data[l]),
        .rx_sop      (link_rx_sop[l]),
        .rx_eop      (link_rx_eop[l]),
        .rx_vc       (link_rx_vc[l]),
        .rx_ctrl     (link_rx_ctrl[l]),
        .s_valid     (path.s_valid[l]),
        .s_ready     (path.s_ready[l]),
        .s_data      (path.s_data[l]),
        .s_sop       (path.s_sop[l]),
        .s_eop       (path.s_eop[l]),
        .s_vc        (path.s_vc[l]),
        .frame_done  (frame_done[l]),
        .wr_valid    (rxs.valid[l]),
        .wr_data     (rxs.data[l]),
        .wr_sop      (rxs.sop[l]),
        .wr_eop      (rxs.eop[l]),
        .wr_vc       (rxs.vc[l]),
        .wr_addr     (rxs.addr[l]),
        .free_valid  (free_here[l]),
        .free_vc     (rxbuf.free_buf[0]),
        .free_flits  (rxbuf.free_flits),
        .up          (link_up[l]),
        .credit_score(credit_score[l]),
        .ev_framing  (ev_framing[l])
    );
  end

  qh_link_rxbuf u_rxbuf (
      .clk     (clk),
      .wr_valid(rxs.valid),
      .wr_vc   (rxs.vc),
      .wr_addr (rxs.addr),
      .wr_data (rxs.data),
      .rd_valid(rxbuf.rd_valid),
      .rd_buf  (rxbuf.rd_buf),
      .rd_addr (rxbuf.rd_addr),
      .rd_data (rxbuf.rd_data)
  );

  // Striped paths are not built yet, so only the one-link mode grants
  assign path.path_up = (cfg.path_width_log2 == 2'd0) ? (link_up & cfg.path_enable) : '0;

  qh_link_grant #(
      .SCORE_W(SCORE_W)
  ) u_grant (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (path.req_valid),
      .req_ready   (path.req_ready),
      .req_vc      (path.req_vc),
      .req_paths   (path.req_paths),
      .gnt_path    (path.gnt_path),
      .path_up     (path.path_up),
      .frame_done  (frame_done),
      .credit_score(credit_score)
  );

  always_comb begin
    ev = '0;
    ev[EV_DROP_FRAMING] = |ev_framing;
  end

endmodule
