// One fabric link: receive decode, initialisation handshake, credits and the transmit mux.
// Received data flits and markers go on to the deskew stage, and control flits update the
// handshake state and the peer's credit limits. On transmit, control flits go ahead of data. The
// credit counters here belong to this link's receive buffer at the peer, which a striped path
// shares, so the data flit of another lane of the path can be charged to them.
module qh_link_port
  import qh_pkg::*;
#(
    parameter int unsigned SCORE_W = 10,
    parameter int unsigned LINK = 0,
    // Shorter only in the formal proofs
    parameter int unsigned INIT_PERIOD = 64,
    parameter int unsigned CREDIT_PERIOD = 256,
    parameter int unsigned CREDIT_GAP = 16
) (
    input logic clk,
    input logic rst_n,

    // Link wires
    output logic              tx_valid,
    input  logic              tx_ready,
    output logic [FLIT_W-1:0] tx_data,
    output logic              tx_sop,
    output logic              tx_eop,
    output logic              tx_vc,
    output logic              tx_ctrl,
    input  logic              rx_valid,
    input  logic [FLIT_W-1:0] rx_data,
    input  logic              rx_sop,
    input  logic              rx_eop,
    input  logic              rx_vc,
    input  logic              rx_ctrl,

    // Data flits for this lane
    input  logic              s_valid,
    output logic              s_ready,
    input  logic [FLIT_W-1:0] s_data,
    input  logic              s_sop,
    input  logic              s_eop,
    input  logic              s_vc,
    input  logic              credit_ok,
    output logic              send_data,

    // Credit counters of this link's buffer at the peer
    input  logic                             charge_valid,
    input  logic                             charge_vc,
    input  logic [CHARGE_W-1:0]              charge_amount,
    output logic [   N_VCS-1:0]              has_credit,
    output logic [   N_VCS-1:0]              has_frame_credit,
    output logic [   N_VCS-1:0][SCORE_W-1:0] credit_score,

    // Bundling marker to send
    input  logic       marker_req,
    input  logic       marker_cancel,
    input  logic [1:0] marker_mode,
    output logic       marker_sent,

    // Received data flits and markers
    output logic              d_valid,
    output logic [FLIT_W-1:0] d_data,
    output logic              d_sop,
    output logic              d_eop,
    output logic              d_vc,
    output logic              m_valid,
    output logic [       1:0] m_mode,
    output logic              restart,

    // Space of our own buffer for this link, advertised to the peer
    input logic [N_VCS-1:0][CREDIT_W-1:0] avail,

    output logic up
);

  localparam int unsigned INIT_TIMER_W = $clog2(INIT_PERIOD);
  localparam int unsigned CREDIT_TIMER_W = $clog2(CREDIT_PERIOD);
  localparam int unsigned CREDIT_GAP_W = $clog2(CREDIT_GAP);
  localparam int unsigned OUT_W = FLIT_W + 4;

  // Input register
  logic              live;
  logic              in_valid;
  logic [FLIT_W-1:0] in_data;
  logic              in_sop;
  logic              in_eop;
  logic              in_vc;
  logic              in_ctrl;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= 1'b0;
      in_valid <= 1'b0;
    end else begin
      live <= 1'b1;
      in_valid <= live && rx_valid;
    end
  end

  always_ff @(posedge clk) begin
    in_data <= rx_data;
    in_sop  <= rx_sop;
    in_eop  <= rx_eop;
    in_vc   <= rx_vc;
    in_ctrl <= rx_ctrl;
  end

  // Control decode
  /* verilator lint_off UNUSEDSIGNAL */
  qh_ctrl_flit_t ctrl_flit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic got_init;
  logic got_init_ack;
  logic got_credit;
  logic got_marker;
  logic pending;
  logic tx_up;

  assign ctrl_flit = qh_ctrl_flit_t'(in_data);
  assign got_init = in_valid && in_ctrl && (ctrl_flit.kind == CTRL_INIT);
  assign got_init_ack = in_valid && in_ctrl && (ctrl_flit.kind == CTRL_INIT_ACK);
  assign got_credit = in_valid && in_ctrl && (ctrl_flit.kind == CTRL_CREDIT);
  assign got_marker = in_valid && in_ctrl && (ctrl_flit.kind == CTRL_MARKER);

  // Received flits
  assign d_valid = in_valid && !in_ctrl && !pending;
  assign d_data = in_data;
  assign d_sop = in_sop;
  assign d_eop = in_eop;
  assign d_vc = in_vc;
  assign m_valid = got_marker && !pending;
  assign m_mode = ctrl_flit.mode;
  assign restart = got_init;

  // Transmit side
  logic [N_VCS-1:0][CREDIT_W-1:0] limit;
  logic [N_VCS-1:0][CREDIT_W-1:0] sent;
  logic [N_VCS-1:0][CREDIT_W-1:0] credit_left;
  logic [N_VCS-1:0][CREDIT_W-1:0] last_avail;
  logic ack_req;
  logic credit_force;
  logic marker_wait;
  logic [1:0] marker_mode_q;
  logic [INIT_TIMER_W-1:0] init_timer;
  logic [CREDIT_TIMER_W-1:0] credit_timer;
  logic [CREDIT_GAP_W-1:0] credit_gap;

  logic out_in_ready;
  logic out_in_valid;
  logic [OUT_W-1:0] out_in_data;
  logic [OUT_W-1:0] out_data;
  logic out_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic init_due;
  logic credit_due;
  logic ctrl_waiting;
  logic send_ack;
  logic send_init;
  logic send_marker;
  logic send_credit;

  qh_ctrl_flit_t ctrl_out;

  always_comb begin
    for (int v = 0; v < N_VCS; v++) begin
      credit_left[v] = limit[v] - sent[v];
      has_credit[v] = (credit_left[v] != '0);
      has_frame_credit[v] = (credit_left[v] >= CREDIT_W'(FRAME_CREDIT_MIN));
    end
  end

  assign init_due = pending && (init_timer == '0);
  // Changed counts wait out a short gap so that frees of small frames cannot starve data
  assign credit_due = !pending &&
      (credit_force || (credit_timer == '0) || ((avail != last_avail) && (credit_gap == '0)));
  assign ctrl_waiting = ack_req || init_due || marker_wait || credit_due;

  assign send_ack = out_in_ready && ack_req;
  assign send_init = out_in_ready && !ack_req && init_due;
  assign send_marker = out_in_ready && !ack_req && !init_due && marker_wait;
  assign send_credit = out_in_ready && !ack_req && !init_due && !marker_wait && credit_due;
  assign marker_sent = send_marker;

  assign s_ready = out_in_ready && !ctrl_waiting && tx_up && credit_ok;
  assign send_data = s_valid && s_ready;

  always_comb begin
    ctrl_out = '0;
    if (ack_req) begin
      ctrl_out.kind = CTRL_INIT_ACK;
    end else if (init_due) begin
      ctrl_out.kind = CTRL_INIT;
    end else if (marker_wait) begin
      ctrl_out.kind = CTRL_MARKER;
      ctrl_out.mode = marker_mode_q;
      ctrl_out.lane = 2'(LINK) & 2'((1 << marker_mode_q) - 1);
    end else begin
      ctrl_out.kind = CTRL_CREDIT;
      ctrl_out.credit_req = avail[VC_REQ];
      ctrl_out.credit_rsp = avail[VC_RSP];
    end
  end

  assign out_in_valid = send_ack || send_init || send_marker || send_credit || send_data;
  assign out_in_data = send_data ? {1'b0, s_vc, s_sop, s_eop, s_data} :
      {1'b1, 1'b0, 1'b0, 1'b0, FLIT_W'(ctrl_out)};

  qh_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(2)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_in_valid),
      .in_ready (out_in_ready),
      .in_data  (out_in_data),
      .out_valid(out_valid),
      .out_ready(tx_ready),
      .out_data (out_data),
      .count    (out_count)
  );

  // Gated by rst_n so that nothing is offered in the first cycle of a reset
  assign tx_valid = out_valid && rst_n;
  assign tx_ctrl = out_data[FLIT_W+3];
  assign tx_vc = out_data[FLIT_W+2];
  assign tx_sop = out_data[FLIT_W+1];
  assign tx_eop = out_data[FLIT_W];
  assign tx_data = out_data[FLIT_W-1:0];

  // Handshake and credit state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b1;
      tx_up <= 1'b0;
      ack_req <= 1'b0;
      credit_force <= 1'b0;
      marker_wait <= 1'b0;
      marker_mode_q <= '0;
      init_timer <= '0;
      credit_timer <= '0;
      credit_gap <= '0;
      limit <= '0;
      sent <= '0;
      last_avail <= '0;
    end else begin
      if (send_init) init_timer <= INIT_TIMER_W'(INIT_PERIOD - 1);
      else if (init_timer != '0) init_timer <= init_timer - 1'b1;

      if (send_credit) credit_gap <= CREDIT_GAP_W'(CREDIT_GAP - 1);
      else if (credit_gap != '0) credit_gap <= credit_gap - 1'b1;

      if (send_credit) begin
        credit_timer <= CREDIT_TIMER_W'(CREDIT_PERIOD - 1);
        last_avail   <= avail;
        credit_force <= 1'b0;
      end else if (credit_timer != '0) begin
        credit_timer <= credit_timer - 1'b1;
      end

      if (send_ack) ack_req <= 1'b0;

      if (marker_req) begin
        marker_wait   <= 1'b1;
        marker_mode_q <= marker_mode;
      end else if (send_marker || marker_cancel) begin
        marker_wait <= 1'b0;
      end

      if (charge_valid) sent[charge_vc] <= sent[charge_vc] + CREDIT_W'(charge_amount);

      if (got_credit && !pending) begin
        limit[VC_REQ] <= ctrl_flit.credit_req;
        limit[VC_RSP] <= ctrl_flit.credit_rsp;
        tx_up <= 1'b1;
      end

      if (got_init_ack && pending) begin
        pending <= 1'b0;
        credit_force <= 1'b1;
      end

      // Peer restarted: our counts restart from this point of both flit streams
      if (got_init) begin
        ack_req <= 1'b1;
        credit_force <= 1'b1;
        marker_wait <= 1'b0;
        tx_up <= 1'b0;
        sent <= '0;
      end
    end
  end

  // Path chooser view
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_score <= '0;
    end else begin
      for (int v = 0; v < N_VCS; v++) begin
        if (!tx_up) credit_score[v] <= '0;
        else if (credit_left[v] > CREDIT_W'((1 << SCORE_W) - 1)) credit_score[v] <= '1;
        else credit_score[v] <= SCORE_W'(credit_left[v]);
      end
    end
  end

  assign up = tx_up && !pending;

endmodule
