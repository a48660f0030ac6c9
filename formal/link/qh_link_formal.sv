// Credit loop of one link: a sender that keeps to the credit floor drives our port, whose flits
// reach the peer's port and receive buffer, and a consumer frees whole frames in order
module qh_link_formal
  import qh_pkg::*;
#(
    parameter int unsigned BUF_FLITS = 80
) (
    input logic clk,
    input logic rst_n,

    // Free stimulus
    input logic near_ready,
    input logic far_ready,
    input logic s_valid,
    input logic s_eop,
    input logic s_vc_pick,
    input logic free_req,
    input logic free_vc
);

  localparam int unsigned CM = FRAME_CREDIT_MIN;
  localparam int unsigned SCORE_W = 10;
  localparam int unsigned CREDIT_PERIOD = 16;
  localparam int unsigned CREDIT_GAP = 2;
  localparam int unsigned INIT_PERIOD = 8;
  localparam int unsigned OCC_W = RXBUF_PTR_W + 1;
  localparam int unsigned POS_W = FRAME_FLITS_W;
  localparam int unsigned OUT_W = FLIT_W + 4;
  // Frames the buffer can hold at the floor's charge
  localparam int unsigned QUEUE = BUF_FLITS / CM;
  localparam logic [CREDIT_W-1:0] BUF = CREDIT_W'(BUF_FLITS);

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Sender model. A frame of n flits is charged CM at its start, nothing for flits 2 to CM and
  // one for each flit after that. A start needs CM credits and a charged flit one, and a frame
  // is at most BUF_FLITS long. Each data flit carries its place in the frame in its low bits.
  logic s_open;
  logic s_vc_q;
  logic [POS_W-1:0] s_len;
  logic s_sop;
  logic s_vc;
  logic [POS_W-1:0] s_pos;
  logic [CHARGE_W-1:0] s_charge;
  logic s_credit_ok;
  logic s_ready;
  logic send_data;
  logic [N_VCS-1:0] near_has_credit;
  logic [N_VCS-1:0] near_has_frame_credit;

  assign s_sop = !s_open;
  assign s_vc = s_open ? s_vc_q : s_vc_pick;
  assign s_pos = s_open ? s_len + 1'b1 : POS_W'(1);
  assign s_charge = s_sop ? CHARGE_W'(CM) : (s_len >= POS_W'(CM)) ? CHARGE_W'(1) : '0;
  assign s_credit_ok = s_sop ? near_has_frame_credit[s_vc] :
      (s_len >= POS_W'(CM)) ? near_has_credit[s_vc] : 1'b1;

  always_comb begin
    if (s_valid && s_pos == POS_W'(BUF_FLITS)) assume (s_eop);
  end

  // Wires between the two ends
  logic near_tx_valid;
  logic [FLIT_W-1:0] near_tx_data;
  logic near_tx_sop;
  logic near_tx_eop;
  logic near_tx_vc;
  logic near_tx_ctrl;
  logic far_tx_valid;
  logic [FLIT_W-1:0] far_tx_data;
  logic far_tx_sop;
  logic far_tx_eop;
  logic far_tx_vc;
  logic far_tx_ctrl;

  // Near end, which sends the data
  logic [N_VCS-1:0][SCORE_W-1:0] near_score;
  logic near_restart;
  logic near_up;

  /* verilator lint_off PINCONNECTEMPTY */
  qh_link_port #(
      .SCORE_W      (SCORE_W),
      .INIT_PERIOD  (INIT_PERIOD),
      .CREDIT_PERIOD(CREDIT_PERIOD),
      .CREDIT_GAP   (CREDIT_GAP)
  ) u_near (
      .clk             (clk),
      .rst_n           (rst_n),
      .tx_valid        (near_tx_valid),
      .tx_ready        (near_ready),
      .tx_data         (near_tx_data),
      .tx_sop          (near_tx_sop),
      .tx_eop          (near_tx_eop),
      .tx_vc           (near_tx_vc),
      .tx_ctrl         (near_tx_ctrl),
      .rx_valid        (far_tx_valid && far_ready),
      .rx_data         (far_tx_data),
      .rx_sop          (far_tx_sop),
      .rx_eop          (far_tx_eop),
      .rx_vc           (far_tx_vc),
      .rx_ctrl         (far_tx_ctrl),
      .s_valid         (s_valid),
      .s_ready         (s_ready),
      .s_data          (FLIT_W'(s_pos)),
      .s_sop           (s_sop),
      .s_eop           (s_eop),
      .s_vc            (s_vc),
      .credit_ok       (s_credit_ok),
      .send_data       (send_data),
      .charge_valid    (send_data),
      .charge_vc       (s_vc),
      .charge_amount   (s_charge),
      .has_credit      (near_has_credit),
      .has_frame_credit(near_has_frame_credit),
      .credit_score    (near_score),
      .marker_req      (1'b0),
      .marker_cancel   (1'b0),
      .marker_mode     (2'd0),
      .marker_sent     (),
      .d_valid         (),
      .d_data          (),
      .d_sop           (),
      .d_eop           (),
      .d_vc            (),
      .m_valid         (),
      .m_mode          (),
      .restart         (near_restart),
      .avail           ({N_VCS{BUF}}),
      .up              (near_up)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || near_restart) begin
      s_open <= 1'b0;
      s_vc_q <= 1'b0;
      s_len  <= '0;
    end else if (send_data) begin
      s_open <= !s_eop;
      s_vc_q <= s_vc;
      s_len  <= s_pos;
    end
  end

  // Far end, which only receives
  logic [N_VCS-1:0] far_has_credit;
  logic [N_VCS-1:0] far_has_frame_credit;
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
  logic free_valid;
  logic [FRAME_FLITS_W-1:0] free_flits;

  qh_link_port #(
      .SCORE_W      (SCORE_W),
      .INIT_PERIOD  (INIT_PERIOD),
      .CREDIT_PERIOD(CREDIT_PERIOD),
      .CREDIT_GAP   (CREDIT_GAP)
  ) u_far (
      .clk             (clk),
      .rst_n           (rst_n),
      .tx_valid        (far_tx_valid),
      .tx_ready        (far_ready),
      .tx_data         (far_tx_data),
      .tx_sop          (far_tx_sop),
      .tx_eop          (far_tx_eop),
      .tx_vc           (far_tx_vc),
      .tx_ctrl         (far_tx_ctrl),
      .rx_valid        (near_tx_valid && near_ready),
      .rx_data         (near_tx_data),
      .rx_sop          (near_tx_sop),
      .rx_eop          (near_tx_eop),
      .rx_vc           (near_tx_vc),
      .rx_ctrl         (near_tx_ctrl),
      .s_valid         (1'b0),
      .s_ready         (),
      .s_data          ('0),
      .s_sop           (1'b0),
      .s_eop           (1'b0),
      .s_vc            (1'b0),
      .credit_ok       (1'b0),
      .send_data       (),
      .charge_valid    (1'b0),
      .charge_vc       (1'b0),
      .charge_amount   ('0),
      .has_credit      (far_has_credit),
      .has_frame_credit(far_has_frame_credit),
      .credit_score    (far_score),
      .marker_req      (1'b0),
      .marker_cancel   (1'b0),
      .marker_mode     (2'd0),
      .marker_sent     (),
      .d_valid         (far_d_valid),
      .d_data          (far_d_data),
      .d_sop           (far_d_sop),
      .d_eop           (far_d_eop),
      .d_vc            (far_d_vc),
      .m_valid         (),
      .m_mode          (),
      .restart         (far_restart),
      .avail           (avail),
      .up              (far_up)
  );

  qh_link_frame #(
      .BUF_FLITS (BUF_FLITS),
      .CREDIT_MIN(CM)
  ) u_frame (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (far_d_valid),
      .in_data   (far_d_data),
      .in_sop    (far_d_sop),
      .in_eop    (far_d_eop),
      .in_vc     (far_d_vc),
      .in_first  (far_d_sop),
      .in_drop   (1'b0),
      .in_width  (2'd0),
      .restart   (far_restart),
      .in_end    (1'b0),
      .in_end_vc (1'b0),
      .cut       (1'b0),
      .wr_valid  (),
      .wr_data   (),
      .wr_sop    (),
      .wr_eop    (),
      .wr_vc     (),
      .wr_first  (),
      .wr_addr   (),
      .wr_width  (),
      .free_valid(free_valid),
      .free_vc   (free_vc),
      .free_flits(free_flits),
      .avail     (avail),
      .occ       (occ),
      .ev_framing()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Consumer model: the frames of each buffer in arrival order, freed oldest first
  logic r_open;
  logic r_vc;
  logic [POS_W-1:0] r_len;
  logic [N_VCS-1:0][QUEUE:0][POS_W-1:0] q_len;
  logic [N_VCS-1:0][$clog2(QUEUE+2)-1:0] q_count;
  logic [N_VCS-1:0] push;
  logic [N_VCS-1:0] pop;

  assign free_valid = free_req && (q_count[free_vc] != '0);
  assign free_flits = q_len[free_vc][0];

  always_comb begin
    for (int v = 0; v < N_VCS; v++) begin
      push[v] = far_d_valid && far_d_eop && (far_d_vc == 1'(v));
      pop[v]  = free_valid && (free_vc == 1'(v));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_open  <= 1'b0;
      r_vc    <= 1'b0;
      r_len   <= '0;
      q_count <= '0;
      q_len   <= '0;
    end else begin
      if (far_d_valid) begin
        r_open <= !far_d_eop;
        r_vc   <= far_d_vc;
        r_len  <= far_d_sop ? POS_W'(1) : r_len + 1'b1;
      end

      for (int v = 0; v < N_VCS; v++) begin
        logic [POS_W-1:0] length;
        length = far_d_sop ? POS_W'(1) : r_len + 1'b1;
        if (pop[v]) begin
          for (int i = 0; i < QUEUE; i++) q_len[v][i] <= q_len[v][i+1];
          q_len[v][QUEUE] <= '0;
        end
        if (push[v]) q_len[v][q_count[v]-(pop[v] ? 1 : 0)] <= length;
        q_count[v] <= q_count[v] + push[v] - pop[v];
      end
    end
  end

  // Flits between the two ends: the near port's output FIFO, oldest first, then the far port's
  // input register
  typedef struct packed {
    logic ctrl;
    logic vc;
    logic sop;
    logic eop;
    logic [FLIT_W-1:0] data;
  } wire_flit_t;

  wire_flit_t near_q [2];
  logic [1:0] near_q_valid;
  wire_flit_t far_q [2];
  logic [1:0] far_q_valid;
  wire_flit_t far_in;
  wire_flit_t near_in;

  assign near_q[0] = u_near.u_out.mem[u_near.u_out.rd_ptr];
  assign near_q[1] = u_near.u_out.mem[!u_near.u_out.rd_ptr];
  assign near_q_valid = {u_near.u_out.count == 2'd2, u_near.u_out.count != 2'd0};
  assign far_q[0] = u_far.u_out.mem[u_far.u_out.rd_ptr];
  assign far_q[1] = u_far.u_out.mem[!u_far.u_out.rd_ptr];
  assign far_q_valid = {u_far.u_out.count == 2'd2, u_far.u_out.count != 2'd0};
  assign far_in = {u_far.in_ctrl, u_far.in_vc, u_far.in_sop, u_far.in_eop, u_far.in_data};
  assign near_in = {u_near.in_ctrl, u_near.in_vc, u_near.in_sop, u_near.in_eop, u_near.in_data};

  function automatic logic is_kind(wire_flit_t flit, qh_ctrl_e kind);
    qh_ctrl_flit_t ctrl;
    ctrl = qh_ctrl_flit_t'(flit.data);
    return flit.ctrl && (ctrl.kind == kind);
  endfunction

  function automatic logic [POS_W-1:0] place(wire_flit_t flit);
    return flit.data[POS_W-1:0];
  endfunction

  function automatic logic [CHARGE_W-1:0] charge(wire_flit_t flit);
    if (place(flit) == POS_W'(1)) return CHARGE_W'(CM);
    if (place(flit) > POS_W'(CM)) return CHARGE_W'(1);
    return '0;
  endfunction

  function automatic logic [CREDIT_W-1:0] credit_of(wire_flit_t flit, int v);
    qh_ctrl_flit_t ctrl;
    ctrl = qh_ctrl_flit_t'(flit.data);
    return (v == VC_REQ) ? ctrl.credit_req : ctrl.credit_rsp;
  endfunction

  // The data stream in flight, oldest first: far input register, then the near FIFO
  wire_flit_t stream [3];
  logic [2:0] stream_data;
  logic near_init_flight;
  logic far_init_flight;
  logic far_credit_flight;
  logic data_flight;
  logic [N_VCS-1:0][CREDIT_W-1:0] flight_charge;
  logic [N_VCS-1:0][POS_W-1:0] flight_flits;

  assign stream[0] = far_in;
  assign stream[1] = near_q[0];
  assign stream[2] = near_q[1];
  assign stream_data = {near_q_valid[1] && !near_q[1].ctrl, near_q_valid[0] && !near_q[0].ctrl,
                        u_far.in_valid && !far_in.ctrl};

  assign near_init_flight = (u_far.in_valid && is_kind(far_in, CTRL_INIT)) ||
      (near_q_valid[0] && is_kind(near_q[0], CTRL_INIT)) ||
      (near_q_valid[1] && is_kind(near_q[1], CTRL_INIT));
  assign far_init_flight = (u_near.in_valid && is_kind(near_in, CTRL_INIT)) ||
      (far_q_valid[0] && is_kind(far_q[0], CTRL_INIT)) ||
      (far_q_valid[1] && is_kind(far_q[1], CTRL_INIT));
  assign far_credit_flight = (u_near.in_valid && is_kind(near_in, CTRL_CREDIT)) ||
      (far_q_valid[0] && is_kind(far_q[0], CTRL_CREDIT)) ||
      (far_q_valid[1] && is_kind(far_q[1], CTRL_CREDIT));
  assign data_flight = |stream_data;

  always_comb begin
    for (int v = 0; v < N_VCS; v++) begin
      flight_charge[v] = '0;
      flight_flits[v]  = '0;
      for (int i = 0; i < 3; i++) begin
        if (stream_data[i] && stream[i].vc == 1'(v)) begin
          flight_charge[v] = flight_charge[v] + CREDIT_W'(charge(stream[i]));
          flight_flits[v]  = flight_flits[v] + 1'b1;
        end
      end
    end
  end

  // Charges the buffer holds for the frames it keeps and the one arriving
  logic [N_VCS-1:0][CREDIT_W-1:0] queue_flits;
  logic [N_VCS-1:0][CREDIT_W-1:0] queue_charge;

  always_comb begin
    for (int v = 0; v < N_VCS; v++) begin
      queue_flits[v]  = (r_open && r_vc == 1'(v)) ? CREDIT_W'(r_len) : '0;
      queue_charge[v] = (r_open && r_vc == 1'(v)) ?
          CREDIT_W'((r_len > POS_W'(CM)) ? r_len : POS_W'(CM)) : '0;
      for (int i = 0; i < QUEUE; i++) begin
        if (i < q_count[v]) begin
          queue_flits[v]  = queue_flits[v] + CREDIT_W'(q_len[v][i]);
          queue_charge[v] = queue_charge[v] +
              CREDIT_W'((q_len[v][i] > POS_W'(CM)) ? q_len[v][i] : POS_W'(CM));
        end
      end
    end
  end

  // Each data flit in flight continues the frame before it, from the receiver's open frame to
  // the sender's
  logic chain_ok;

  always_comb begin
    logic open;
    logic vc;
    logic [POS_W-1:0] length;
    open = r_open;
    vc = r_vc;
    length = r_len;
    chain_ok = !r_open || ((r_len != '0) && (r_len < POS_W'(BUF_FLITS)));
    for (int i = 0; i < 3; i++) begin
      if (stream_data[i]) begin
        if (stream[i].sop != !open) chain_ok = 1'b0;
        if ((place(stream[i]) == POS_W'(1)) != stream[i].sop) chain_ok = 1'b0;
        if (open && ((stream[i].vc != vc) || (place(stream[i]) != length + 1'b1))) chain_ok = 1'b0;
        if (place(stream[i]) > POS_W'(BUF_FLITS) || place(stream[i]) == '0) chain_ok = 1'b0;
        if (place(stream[i]) == POS_W'(BUF_FLITS) && !stream[i].eop) chain_ok = 1'b0;
        open = !stream[i].eop;
        vc = stream[i].vc;
        length = place(stream[i]);
      end
    end
    if (s_open != open) chain_ok = 1'b0;
    if (open && ((s_vc_q != vc) || (s_len != length))) chain_ok = 1'b0;
  end

  // Initialisation order: inits go ahead of credits on the far stream and ahead of data on the
  // near stream, because a port sends inits only while pending and never becomes pending again
  logic far_order_ok;
  logic near_order_ok;

  assign far_order_ok =
      !(u_near.in_valid && is_kind(near_in, CTRL_CREDIT) &&
        ((far_q_valid[0] && is_kind(far_q[0], CTRL_INIT)) ||
         (far_q_valid[1] && is_kind(far_q[1], CTRL_INIT)))) &&
      !(far_q_valid[1] && is_kind(far_q[0], CTRL_CREDIT) && is_kind(far_q[1], CTRL_INIT));
  assign near_order_ok =
      !(stream_data[0] && ((near_q_valid[0] && is_kind(near_q[0], CTRL_INIT)) ||
                           (near_q_valid[1] && is_kind(near_q[1], CTRL_INIT)))) &&
      !(stream_data[1] && near_q_valid[1] && is_kind(near_q[1], CTRL_INIT));

  // Credit counts on the far stream: each lies between the near port's limit and the buffer's
  // count, newer ones closer to the count
  logic credits_ordered;

  always_comb begin
    credits_ordered = 1'b1;
    for (int v = 0; v < N_VCS; v++) begin
      logic [CREDIT_W-1:0] last;
      last = u_near.limit[v];
      if (u_near.in_valid && is_kind(near_in, CTRL_CREDIT)) begin
        if (CREDIT_W'(avail[v] - credit_of(near_in, v)) > CREDIT_W'(avail[v] - last))
          credits_ordered = 1'b0;
        last = credit_of(near_in, v);
      end
      for (int i = 0; i < 2; i++) begin
        if (far_q_valid[i] && is_kind(far_q[i], CTRL_CREDIT)) begin
          if (CREDIT_W'(avail[v] - credit_of(far_q[i], v)) > CREDIT_W'(avail[v] - last))
            credits_ordered = 1'b0;
          last = credit_of(far_q[i], v);
        end
      end
    end
  end

  // Invariants, which together make the no-overrun property inductive
  for (genvar v = 0; v < N_VCS; v++) begin : g_vc
    // Every credit is either held by the sender, charged to a flit in flight, or held by a
    // frame in the buffer
    a_conservation :
    assert property (@(posedge clk) disable iff (!started)
                     CREDIT_W'(avail[v] - u_near.sent[v]) ==
                     CREDIT_W'(BUF - CREDIT_W'(u_frame.held[v]) - flight_charge[v]));

    a_spent_within_buffer :
    assert property (@(posedge clk) disable iff (!started)
                     CREDIT_W'(avail[v] - u_near.sent[v]) <= BUF);

    a_limit_between :
    assert property (@(posedge clk) disable iff (!started)
                     CREDIT_W'(avail[v] - u_near.limit[v]) <= CREDIT_W'(avail[v] - u_near.sent[v]));

    // The buffer's own counts match the frames it holds
    a_occupancy :
    assert property (@(posedge clk) disable iff (!started) CREDIT_W'(occ[v]) == queue_flits[v]);

    a_held :
    assert property (@(posedge clk) disable iff (!started)
                     CREDIT_W'(u_frame.held[v]) == queue_charge[v]);

    a_open_frame :
    assert property (@(posedge clk) disable iff (!started)
                     u_frame.open[v] == (r_open && r_vc == 1'(v)) && !u_frame.skipping[v] &&
                     (!u_frame.open[v] || (u_frame.count[v] == r_len)));

    a_queue_room :
    assert property (@(posedge clk) disable iff (!started) q_count[v] <= QUEUE);

    // A data flit leaves only with the credit it is charged, and the credit the receiver has
    // handed out beyond what reached it fits in the free space of its buffer
    a_data_has_credit :
    assert property (@(posedge clk) disable iff (!started)
                     !(send_data && s_vc == 1'(v)) ||
                     (CREDIT_W'(u_near.limit[v] - u_near.sent[v]) >= CREDIT_W'(s_charge)));

    a_credit_within_space :
    assert property (@(posedge clk) disable iff (!started)
                     CREDIT_W'(avail[v] - CREDIT_W'(u_near.sent[v] - flight_charge[v])) <=
                     CREDIT_W'(BUF - CREDIT_W'(occ[v])));

    // The receive buffer never overruns and its frames fit the order queue
    a_no_overrun :
    assert property (@(posedge clk) disable iff (!started)
                     !(far_d_valid && far_d_vc == 1'(v)) || (occ[v] < OCC_W'(BUF_FLITS)));

    a_frames_fit :
    assert property (@(posedge clk) disable iff (!started)
                     !(far_d_valid && far_d_vc == 1'(v) && far_d_eop) || (q_count[v] < QUEUE) || pop[v]);
  end

  // Output FIFO pointers agree with the count
  a_near_fifo :
  assert property (@(posedge clk) disable iff (!started)
                   u_near.u_out.wr_ptr == (u_near.u_out.rd_ptr ^ u_near.u_out.count[0]));

  a_far_fifo :
  assert property (@(posedge clk) disable iff (!started)
                   u_far.u_out.wr_ptr == (u_far.u_out.rd_ptr ^ u_far.u_out.count[0]));

  a_near_live :
  assert property (@(posedge clk) disable iff (!started)
                   u_far.live || (u_near.u_out.count == '0 && !u_far.in_valid));

  a_far_live :
  assert property (@(posedge clk) disable iff (!started)
                   u_near.live || (u_far.u_out.count == '0 && !u_near.in_valid));

  a_near_fifo_count :
  assert property (@(posedge clk) disable iff (!started) u_near.u_out.count <= 2'd2);

  a_far_fifo_count :
  assert property (@(posedge clk) disable iff (!started) u_far.u_out.count <= 2'd2);

  // Flits in flight and their order
  a_chain :
  assert property (@(posedge clk) disable iff (!started) chain_ok);

  a_credits_ordered :
  assert property (@(posedge clk) disable iff (!started) credits_ordered);

  a_far_order :
  assert property (@(posedge clk) disable iff (!started) far_order_ok);

  a_near_order :
  assert property (@(posedge clk) disable iff (!started) near_order_ok);

  // Handshake. The near port is up only after every init of the far port has arrived, and then
  // has nothing in flight from before its restart.
  a_up_after_init :
  assert property (@(posedge clk) disable iff (!started)
                   !u_near.tx_up || (!u_near.pending && !u_far.pending && !far_init_flight));

  a_credit_after_pending :
  assert property (@(posedge clk) disable iff (!started) !far_credit_flight || !u_far.pending);

  a_data_when_up :
  assert property (@(posedge clk) disable iff (!started)
                   u_near.tx_up || (!data_flight && u_near.sent == '0 && !s_open));

  a_no_limit_when_down :
  assert property (@(posedge clk) disable iff (!started) u_near.tx_up || u_near.limit == '0);

  // The buffer is empty until the near port is up, and a late init of the near port reaches the
  // buffer before any data
  a_restart_empty :
  assert property (@(posedge clk) disable iff (!started)
                   !(near_init_flight || !u_near.tx_up) ||
                   (occ == '0 && u_frame.held == '0 && avail == {N_VCS{BUF}} && !r_open &&
                    q_count == '0));

  // Two frames held, the floor holding back a third while the buffer still has free flits, and a
  // credit returned after a frame is freed are reachable. A full buffer needs more than 80 cycles,
  // too deep for the cover run.
  c_two_frames :
  cover property (@(posedge clk) started && q_count[VC_REQ] == 2);

  c_floor :
  cover property (@(posedge clk) started && q_count[VC_REQ] == 2 && s_valid && s_sop &&
                  s_vc == VC_REQ && !near_has_frame_credit[VC_REQ] && occ[VC_REQ] < OCC_W'(BUF_FLITS));

  c_refilled :
  cover property (@(posedge clk) started && u_near.limit[VC_REQ] == BUF + CREDIT_W'(CM));

endmodule
