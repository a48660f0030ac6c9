// One fabric link: receive decode, initialisation handshake, credits and the transmit mux.
// Received data flits are written to the two receive buffers of this link and control flits
// update the handshake state and the peer's credit limits. On transmit, control flits go ahead of
// data, and a data flit leaves only while the peer's cumulative count is ahead of our sent count.
module qh_link_port
  import qh_pkg::*;
#(
    parameter int unsigned SCORE_W = 10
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

    // Frame stream of the path on this link
    input  logic              s_valid,
    output logic              s_ready,
    input  logic [FLIT_W-1:0] s_data,
    input  logic              s_sop,
    input  logic              s_eop,
    input  logic              s_vc,
    output logic              frame_done,

    // Receive buffer writes, also shown on rxs
    output logic                    wr_valid,
    output logic [      FLIT_W-1:0] wr_data,
    output logic                    wr_sop,
    output logic                    wr_eop,
    output logic                    wr_vc,
    output logic [RXBUF_ADDR_W-1:0] wr_addr,

    // Frees from the buffer heads
    input logic                     free_valid,
    input logic                     free_vc,
    input logic [FRAME_FLITS_W-1:0] free_flits,

    output logic                          up,
    output logic [N_VCS-1:0][SCORE_W-1:0] credit_score,
    output logic                          ev_framing
);

  localparam int unsigned OCC_W = RXBUF_ADDR_W + 1;
  localparam int unsigned COUNT_W = FRAME_FLITS_W;
  localparam int unsigned INIT_PERIOD = 64;
  localparam int unsigned CREDIT_PERIOD = 256;
  localparam int unsigned INIT_TIMER_W = $clog2(INIT_PERIOD);
  localparam int unsigned CREDIT_TIMER_W = $clog2(CREDIT_PERIOD);
  localparam int unsigned CREDIT_GAP = 16;
  localparam int unsigned CREDIT_GAP_W = $clog2(CREDIT_GAP);
  localparam int unsigned OUT_W = FLIT_W + 4;

  // Frames longer than the widest path's maximum frame are cut here
  localparam int unsigned FRAME_LIMIT = (MAX_FRAME_FLITS + N_LINKS - 1) / N_LINKS * N_LINKS;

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

  // Marker and reserved fields are ignored until bundling changes are built
  /* verilator lint_off UNUSEDSIGNAL */
  qh_ctrl_flit_t ctrl_flit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic is_data;
  logic got_init;
  logic got_init_ack;
  logic got_credit;

  assign ctrl_flit = qh_ctrl_flit_t'(in_data);
  assign is_data = in_valid && !in_ctrl;
  assign got_init = in_valid && in_ctrl && (ctrl_flit.kind == CTRL_INIT);
  assign got_init_ack = in_valid && in_ctrl && (ctrl_flit.kind == CTRL_INIT_ACK);
  assign got_credit = in_valid && in_ctrl && (ctrl_flit.kind == CTRL_CREDIT);

  // Handshake state
  logic pending;
  logic tx_up;

  // Receive side per VC
  logic [N_VCS-1:0][OCC_W-1:0] occ;
  logic [N_VCS-1:0][OCC_W-1:0] occ_next;
  logic [N_VCS-1:0][CREDIT_W-1:0] avail;
  logic [N_VCS-1:0][RXBUF_ADDR_W-1:0] wr_ptr;
  logic [N_VCS-1:0] open;
  logic [N_VCS-1:0] skipping;
  logic [N_VCS-1:0][COUNT_W-1:0] count;
  logic [N_VCS-1:0] accept;
  logic [N_VCS-1:0] discard;
  logic [N_VCS-1:0] overrun;
  logic [N_VCS-1:0] freed;

  always_comb begin
    for (int v = 0; v < N_VCS; v++) begin
      logic mine;
      logic full;
      mine = is_data && !pending && (in_vc == 1'(v));
      full = (occ[v] == OCC_W'(RXBUF_FLITS));
      accept[v] = mine && !full && (in_sop || (open[v] && (count[v] != COUNT_W'(FRAME_LIMIT))));
      discard[v] = mine && !full && !accept[v];
      overrun[v] = mine && full;
      freed[v] = free_valid && (free_vc == 1'(v));
      occ_next[v] = occ[v] + OCC_W'(accept[v]) - (freed[v] ? OCC_W'(free_flits) : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occ <= '0;
      wr_ptr <= '0;
      open <= '0;
      skipping <= '0;
      count <= '0;
      for (int v = 0; v < N_VCS; v++) avail[v] <= CREDIT_W'(RXBUF_FLITS);
    end else begin
      occ <= occ_next;
      for (int v = 0; v < N_VCS; v++) begin
        if (accept[v]) begin
          wr_ptr[v] <= wr_ptr[v] + 1'b1;
          open[v]   <= !in_eop;
          count[v]  <= in_sop ? COUNT_W'(1) : count[v] + 1'b1;
          if (in_sop) skipping[v] <= 1'b0;
        end
        if (discard[v]) begin
          open[v] <= 1'b0;
          skipping[v] <= 1'b1;
        end

        // The peer restarts from zero, so we advertise only the space not yet freed
        if (got_init) begin
          avail[v] <= CREDIT_W'(RXBUF_FLITS) - CREDIT_W'(occ_next[v]);
          open[v] <= 1'b0;
          skipping[v] <= 1'b0;
        end else begin
          // A flit we drop still took a credit, so it goes straight back to the peer
          avail[v] <= avail[v] + (freed[v] ? CREDIT_W'(free_flits) : '0) + CREDIT_W'(discard[v]);
        end
      end
    end
  end

  // Buffer write stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_valid <= 1'b0;
    end else begin
      wr_valid <= |accept;
    end
  end

  always_ff @(posedge clk) begin
    wr_data <= in_data;
    wr_sop  <= in_sop;
    wr_eop  <= in_eop;
    wr_vc   <= in_vc;
    wr_addr <= wr_ptr[in_vc];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_framing <= 1'b0;
    end else begin
      ev_framing <= (|(discard & ~open & ~skipping)) || (|overrun);
    end
  end

  // Transmit side
  logic [N_VCS-1:0][CREDIT_W-1:0] limit;
  logic [N_VCS-1:0][CREDIT_W-1:0] sent;
  logic [N_VCS-1:0][CREDIT_W-1:0] credit_left;
  logic [N_VCS-1:0] has_credit;
  logic [N_VCS-1:0][CREDIT_W-1:0] last_avail;
  logic ack_req;
  logic credit_force;
  logic [INIT_TIMER_W-1:0] init_timer;
  logic [CREDIT_TIMER_W-1:0] credit_timer;
  logic [CREDIT_GAP_W-1:0] credit_gap;
  logic tx_in_frame;
  logic tx_discard;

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
  logic send_credit;
  logic send_data;
  logic take_flit;

  qh_ctrl_flit_t ctrl_out;

  always_comb begin
    for (int v = 0; v < N_VCS; v++) begin
      credit_left[v] = limit[v] - sent[v];
      has_credit[v]  = (credit_left[v] != '0);
    end
  end

  assign init_due = pending && (init_timer == '0);
  // Changed counts wait out a short gap so that frees of small frames cannot starve data
  assign credit_due = !pending &&
      (credit_force || (credit_timer == '0) || ((avail != last_avail) && (credit_gap == '0)));
  assign ctrl_waiting = ack_req || init_due || credit_due;

  assign send_ack = out_in_ready && ack_req;
  assign send_init = out_in_ready && !ack_req && init_due;
  assign send_credit = out_in_ready && !ack_req && !init_due && credit_due;

  // A frame cut short by a peer INIT is swallowed up to its eop so that the path frees up
  assign s_ready = tx_discard || (out_in_ready && !ctrl_waiting && tx_up && has_credit[s_vc]);
  assign take_flit = s_valid && s_ready;
  assign send_data = take_flit && !tx_discard;
  assign frame_done = take_flit && s_eop;

  always_comb begin
    ctrl_out = '0;
    if (ack_req) begin
      ctrl_out.kind = CTRL_INIT_ACK;
    end else if (init_due) begin
      ctrl_out.kind = CTRL_INIT;
    end else begin
      ctrl_out.kind = CTRL_CREDIT;
      ctrl_out.credit_req = avail[VC_REQ];
      ctrl_out.credit_rsp = avail[VC_RSP];
    end
  end

  assign out_in_valid = send_ack || send_init || send_credit || send_data;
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
      init_timer <= '0;
      credit_timer <= '0;
      credit_gap <= '0;
      limit <= '0;
      sent <= '0;
      last_avail <= '0;
      tx_in_frame <= 1'b0;
      tx_discard <= 1'b0;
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

      if (send_data) sent[s_vc] <= sent[s_vc] + 1'b1;

      if (take_flit) tx_in_frame <= !s_eop;
      if (take_flit && s_eop) tx_discard <= 1'b0;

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
        tx_up <= 1'b0;
        sent <= '0;
        tx_discard <= take_flit ? !s_eop : tx_in_frame;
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
