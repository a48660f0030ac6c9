// Credit loop of one link: our port sends data to the peer's port and buffer, which returns credit
module qh_link_formal
  import qh_pkg::*;
#(
    parameter int unsigned BUF_FLITS = 2
) (
    input logic clk,
    input logic rst_n,

    // Free stimulus
    input logic       near_ready,
    input logic       far_ready,
    input logic       s_valid,
    input logic       s_sop,
    input logic       s_eop,
    input logic       s_vc,
    input logic       free_valid,
    input logic       free_vc,
    input logic [2:0] free_flits
);

  localparam int unsigned SCORE_W = 10;
  localparam int unsigned CREDIT_PERIOD = 16;
  localparam int unsigned CREDIT_GAP = 2;
  localparam int unsigned OCC_W = RXBUF_ADDR_W + 1;

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Wires between the two ends
  logic                           near_tx_valid;
  logic [FLIT_W-1:0]              near_tx_data;
  logic                           near_tx_sop;
  logic                           near_tx_eop;
  logic                           near_tx_vc;
  logic                           near_tx_ctrl;
  logic                           far_tx_valid;
  logic [FLIT_W-1:0]              far_tx_data;
  logic                           far_tx_sop;
  logic                           far_tx_eop;
  logic                           far_tx_vc;
  logic                           far_tx_ctrl;

  // Near end, which sends the data
  logic                           s_ready;
  logic                           send_data;
  logic [ N_VCS-1:0]              near_has_credit;
  logic [ N_VCS-1:0][SCORE_W-1:0] near_score;
  logic                           near_restart;
  logic                           near_up;

  /* verilator lint_off PINCONNECTEMPTY */
  qh_link_port #(
      .SCORE_W      (SCORE_W),
      .CREDIT_PERIOD(CREDIT_PERIOD),
      .CREDIT_GAP   (CREDIT_GAP)
  ) u_near (
      .clk          (clk),
      .rst_n        (rst_n),
      .tx_valid     (near_tx_valid),
      .tx_ready     (near_ready),
      .tx_data      (near_tx_data),
      .tx_sop       (near_tx_sop),
      .tx_eop       (near_tx_eop),
      .tx_vc        (near_tx_vc),
      .tx_ctrl      (near_tx_ctrl),
      .rx_valid     (far_tx_valid && far_ready),
      .rx_data      (far_tx_data),
      .rx_sop       (far_tx_sop),
      .rx_eop       (far_tx_eop),
      .rx_vc        (far_tx_vc),
      .rx_ctrl      (far_tx_ctrl),
      .s_valid      (s_valid),
      .s_ready      (s_ready),
      .s_data       ('0),
      .s_sop        (s_sop),
      .s_eop        (s_eop),
      .s_vc         (s_vc),
      .credit_ok    (near_has_credit[s_vc]),
      .send_data    (send_data),
      .charge_valid (send_data),
      .charge_vc    (s_vc),
      .charge_amount(CHARGE_W'(1)),
      .has_credit   (near_has_credit),
      .credit_score (near_score),
      .marker_req   (1'b0),
      .marker_cancel(1'b0),
      .marker_mode  (2'd0),
      .marker_sent  (),
      .d_valid      (),
      .d_data       (),
      .d_sop        (),
      .d_eop        (),
      .d_vc         (),
      .m_valid      (),
      .m_mode       (),
      .restart      (near_restart),
      .avail        ({N_VCS{CREDIT_W'(BUF_FLITS)}}),
      .up           (near_up)
  );

  // Far end, which only receives
  logic [N_VCS-1:0] far_has_credit;
  logic [N_VCS-1:0][SCORE_W-1:0] far_score;
  logic far_d_valid;
  logic [FLIT_W-1:0] far_d_data;
  logic far_d_sop;
  logic far_d_eop;
  logic far_d_vc;
  logic far_restart;
  logic far_up;
  logic [N_VCS-1:0][CREDIT_W-1:0] avail;
  logic [N_VCS-1:0][OCC_W-1:0] occ;

  qh_link_port #(
      .SCORE_W      (SCORE_W),
      .CREDIT_PERIOD(CREDIT_PERIOD),
      .CREDIT_GAP   (CREDIT_GAP)
  ) u_far (
      .clk          (clk),
      .rst_n        (rst_n),
      .tx_valid     (far_tx_valid),
      .tx_ready     (far_ready),
      .tx_data      (far_tx_data),
      .tx_sop       (far_tx_sop),
      .tx_eop       (far_tx_eop),
      .tx_vc        (far_tx_vc),
      .tx_ctrl      (far_tx_ctrl),
      .rx_valid     (near_tx_valid && near_ready),
      .rx_data      (near_tx_data),
      .rx_sop       (near_tx_sop),
      .rx_eop       (near_tx_eop),
      .rx_vc        (near_tx_vc),
      .rx_ctrl      (near_tx_ctrl),
      .s_valid      (1'b0),
      .s_ready      (),
      .s_data       ('0),
      .s_sop        (1'b0),
      .s_eop        (1'b0),
      .s_vc         (1'b0),
      .credit_ok    (1'b0),
      .send_data    (),
      .charge_valid (1'b0),
      .charge_vc    (1'b0),
      .has_credit   (far_has_credit),
      .credit_score (far_score),
      .marker_req   (1'b0),
      .marker_cancel(1'b0),
      .marker_mode  (2'd0),
      .marker_sent  (),
      .d_valid      (far_d_valid),
      .d_data       (far_d_data),
      .d_sop        (far_d_sop),
      .d_eop        (far_d_eop),
      .d_vc         (far_d_vc),
      .m_valid      (),
      .m_mode       (),
      .restart      (far_restart),
      .avail        (avail),
      .up           (far_up)
  );

  // The sender side of this model has no credit floor, so the buffer charges one credit a flit
  qh_link_frame #(
      .BUF_FLITS (BUF_FLITS),
      .CREDIT_MIN(1)
  ) u_frame (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (far_d_valid),
      .in_data   (far_d_data),
      .in_sop    (far_d_sop),
      .in_eop    (far_d_eop),
      .in_vc     (far_d_vc),
      .in_width  (2'd0),
      .restart   (far_restart),
      .wr_valid  (),
      .wr_data   (),
      .wr_sop    (),
      .wr_eop    (),
      .wr_vc     (),
      .wr_addr   (),
      .wr_width  (),
      .free_valid(free_valid),
      .free_vc   (free_vc),
      .free_flits(FRAME_FLITS_W'(free_flits)),
      .avail     (avail),
      .occ       (occ),
      .ev_framing()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The consumer frees only what the buffer holds, and a frame has at least one flit
  always_comb begin
    if (rst_n && free_valid) assume (OCC_W'(free_flits) <= occ[free_vc] && free_flits != '0);
  end

  // Flits on the wires, counted from the restart that zeroes both ends' counts
  qh_ctrl_flit_t near_ctrl;
  qh_ctrl_flit_t far_ctrl;
  logic near_data_out;
  logic far_credit_out;
  logic [N_VCS-1:0][CREDIT_W-1:0] sent_count;
  logic [N_VCS-1:0][CREDIT_W-1:0] limit_seen;
  logic [N_VCS-1:0][CREDIT_W-1:0] recv_count;
  logic [N_VCS-1:0][CREDIT_W-1:0] credit_value;
  logic credit_seen;
  logic [N_VCS-1:0][CREDIT_W-1:0] credit_held;

  assign near_ctrl = qh_ctrl_flit_t'(near_tx_data);
  assign far_ctrl = qh_ctrl_flit_t'(far_tx_data);
  assign near_data_out = rst_n && near_tx_valid && near_ready && !near_tx_ctrl;
  assign far_credit_out = rst_n && far_tx_valid && far_ready && far_tx_ctrl &&
      (far_ctrl.kind == CTRL_CREDIT);
  assign credit_value[VC_REQ] = far_ctrl.credit_req;
  assign credit_value[VC_RSP] = far_ctrl.credit_rsp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_count  <= '0;
      limit_seen  <= '0;
      recv_count  <= '0;
      credit_seen <= 1'b0;
    end else begin
      if (near_restart) sent_count <= '0;
      else if (near_data_out) sent_count[near_tx_vc] <= sent_count[near_tx_vc] + 1'b1;

      // The near port takes the count one cycle after it crosses its input register
      credit_seen <= far_credit_out;
      credit_held <= credit_value;
      if (credit_seen) limit_seen <= credit_held;

      if (far_restart) recv_count <= '0;
      else if (far_d_valid) recv_count[far_d_vc] <= recv_count[far_d_vc] + 1'b1;
    end
  end

  // No data flit leaves without a credit
  a_data_has_credit :
  assert property (@(posedge clk) !(rst_n && near_data_out) ||
                   (CREDIT_W'(limit_seen[near_tx_vc] - sent_count[near_tx_vc] - 1'b1) <
                    CREDIT_W'(BUF_FLITS)));

  // Credit returned never passes the space freed
  a_credit_within_space_req :
  assert property (@(posedge clk) !(rst_n && far_credit_out) ||
                   (CREDIT_W'(credit_value[VC_REQ] - recv_count[VC_REQ]) <=
                    CREDIT_W'(BUF_FLITS) - CREDIT_W'(occ[VC_REQ])));

  a_credit_within_space_rsp :
  assert property (@(posedge clk) !(rst_n && far_credit_out) ||
                   (CREDIT_W'(credit_value[VC_RSP] - recv_count[VC_RSP]) <=
                    CREDIT_W'(BUF_FLITS) - CREDIT_W'(occ[VC_RSP])));

  // The receive buffer never overruns
  a_no_overrun :
  assert property (@(posedge clk) !(rst_n && far_d_valid) || (occ[far_d_vc] != OCC_W'(BUF_FLITS)));

  // A full buffer and a credit returned after a refill are reachable
  c_full :
  cover property (@(posedge clk) rst_n && (occ[VC_REQ] == OCC_W'(BUF_FLITS)));

  c_refilled :
  cover property (@(posedge clk) rst_n && far_credit_out && (occ[VC_REQ] == '0) &&
                  (recv_count[VC_REQ] == CREDIT_W'(BUF_FLITS + 1)));

endmodule
