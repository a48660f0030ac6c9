// Cover points seen at the boundaries between units, bound into qh_rnic
module qh_rnic_chk
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic por_n,

    input logic [N_LINKS-1:0] link_tx_valid,
    input logic [N_LINKS-1:0] link_rx_valid,
    input logic [N_LINKS-1:0] link_up,

    // Frames leaving on each path, and flits written to the receive buffers
    input logic [N_PATHS-1:0]             tx_valid,
    input logic [N_PATHS-1:0]             tx_ready,
    input logic [N_PATHS-1:0]             tx_sop,
    input logic [N_PATHS-1:0][FLIT_W-1:0] tx_data,
    input logic [        1:0]             tx_width_log2,
    input logic [N_LINKS-1:0]             rx_valid,
    input logic [N_LINKS-1:0]             rx_sop,
    input logic [N_LINKS-1:0][FLIT_W-1:0] rx_data,
    input logic [N_LINKS-1:0][       1:0] rx_width_log2,

    input logic    ackreq_valid,
    input logic    ackreq_ready,
    input logic    ackreq_nak,
    input qh_nak_e ackreq_reason,

    input logic                        rel_cqe_valid,
    input logic                        rel_cqe_ready,
    input logic       [           7:0] rel_cqe_status,
    input logic                        reseq_cqe_valid,
    input logic                        reseq_cqe_ready,
    input logic       [           7:0] reseq_cqe_status,
    input logic                        adm_resp_valid,
    input logic                        adm_resp_ok,
    input logic                        resp_answer_valid,
    input logic                        resp_accepted,
    input qh_events_t [N_EV_UNITS-1:0] ev_units
);

  // Opcodes as they leave on a path and arrive on a one-link path
  logic [N_PATHS-1:0] tx_first;
  logic [N_LINKS-1:0] rx_first;
  logic [7:0] tx_opcode[N_PATHS];
  logic [7:0] rx_opcode[N_LINKS];
  logic [PSN_W-1:0] tx_psn[N_PATHS];
  logic [255:0] tx_seen;
  logic [255:0] rx_seen;
  logic tx_psn_top;
  logic tx_psn_zero;

  always_comb begin
    tx_seen = '0;
    rx_seen = '0;
    tx_psn_top = 1'b0;
    tx_psn_zero = 1'b0;
    for (int p = 0; p < N_PATHS; p++) begin
      qh_hdr_t hdr;
      hdr = qh_hdr_t'($bits(qh_hdr_t)'(tx_data[p]));
      tx_first[p] = tx_valid[p] && tx_ready[p] && tx_sop[p];
      tx_opcode[p] = hdr.opcode;
      tx_psn[p] = hdr.psn;
      if (tx_first[p]) tx_seen[tx_opcode[p]] = 1'b1;
      if (tx_first[p] && hdr.opcode != OP_ACK && hdr.psn == '1) tx_psn_top = 1'b1;
      if (tx_first[p] && hdr.opcode != OP_ACK && hdr.psn == '0) tx_psn_zero = 1'b1;
    end
    for (int l = 0; l < N_LINKS; l++) begin
      rx_first[l]  = rx_valid[l] && rx_sop[l] && (rx_width_log2[l] == 2'd0);
      rx_opcode[l] = rx_data[l][7:0];
      if (rx_first[l]) rx_seen[rx_opcode[l]] = 1'b1;
    end
  end

  c_tx_write :
  cover property (@(posedge clk) disable iff (!rst_n) tx_seen[OP_WRITE]);
  c_tx_write_notify :
  cover property (@(posedge clk) disable iff (!rst_n) tx_seen[OP_WRITE_NOTIFY]);
  c_tx_read_req :
  cover property (@(posedge clk) disable iff (!rst_n) tx_seen[OP_READ_REQ]);
  c_tx_send :
  cover property (@(posedge clk) disable iff (!rst_n) tx_seen[OP_SEND]);
  c_tx_fetch_add :
  cover property (@(posedge clk) disable iff (!rst_n) tx_seen[OP_FETCH_ADD]);
  c_tx_cmp_swap :
  cover property (@(posedge clk) disable iff (!rst_n) tx_seen[OP_CMP_SWAP]);
  c_tx_read_resp :
  cover property (@(posedge clk) disable iff (!rst_n) tx_seen[OP_READ_RESP]);
  c_tx_atomic_resp :
  cover property (@(posedge clk) disable iff (!rst_n) tx_seen[OP_ATOMIC_RESP]);
  c_tx_ack :
  cover property (@(posedge clk) disable iff (!rst_n) tx_seen[OP_ACK]);

  c_rx_write :
  cover property (@(posedge clk) disable iff (!rst_n) rx_seen[OP_WRITE]);
  c_rx_write_notify :
  cover property (@(posedge clk) disable iff (!rst_n) rx_seen[OP_WRITE_NOTIFY]);
  c_rx_read_req :
  cover property (@(posedge clk) disable iff (!rst_n) rx_seen[OP_READ_REQ]);
  c_rx_send :
  cover property (@(posedge clk) disable iff (!rst_n) rx_seen[OP_SEND]);
  c_rx_fetch_add :
  cover property (@(posedge clk) disable iff (!rst_n) rx_seen[OP_FETCH_ADD]);
  c_rx_cmp_swap :
  cover property (@(posedge clk) disable iff (!rst_n) rx_seen[OP_CMP_SWAP]);
  c_rx_read_resp :
  cover property (@(posedge clk) disable iff (!rst_n) rx_seen[OP_READ_RESP]);
  c_rx_atomic_resp :
  cover property (@(posedge clk) disable iff (!rst_n) rx_seen[OP_ATOMIC_RESP]);
  c_rx_ack :
  cover property (@(posedge clk) disable iff (!rst_n) rx_seen[OP_ACK]);

  // NAK reasons sent
  logic nak_out;

  assign nak_out = ackreq_valid && ackreq_ready && ackreq_nak;

  c_nak_lost :
  cover property (@(posedge clk) disable iff (!rst_n) nak_out && ackreq_reason == NAK_LOST);
  c_nak_retry_later :
  cover property (@(posedge clk) disable iff (!rst_n) nak_out && ackreq_reason == NAK_RETRY_LATER);
  c_nak_access :
  cover property (@(posedge clk) disable iff (!rst_n) nak_out && ackreq_reason == NAK_ACCESS);
  // No receive check calls for reason 4 (invalid request), so the block never sends it
  a_no_nak_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) !(nak_out && ackreq_reason == NAK_INVALID));

  // Drop causes, any unit
  qh_events_t ev_any;

  always_comb begin
    ev_any = '0;
    for (int u = 0; u < N_EV_UNITS; u++) ev_any |= ev_units[u];
  end

  c_drop_crc :
  cover property (@(posedge clk) disable iff (!rst_n) ev_any[EV_DROP_CRC]);
  c_drop_framing :
  cover property (@(posedge clk) disable iff (!rst_n) ev_any[EV_DROP_FRAMING]);
  c_drop_field :
  cover property (@(posedge clk) disable iff (!rst_n) ev_any[EV_DROP_FIELD]);
  c_drop_node :
  cover property (@(posedge clk) disable iff (!rst_n) ev_any[EV_DROP_NODE]);
  c_drop_conn :
  cover property (@(posedge clk) disable iff (!rst_n) ev_any[EV_DROP_CONN]);
  c_drop_source :
  cover property (@(posedge clk) disable iff (!rst_n) ev_any[EV_DROP_SOURCE]);
  c_drop_window :
  cover property (@(posedge clk) disable iff (!rst_n) ev_any[EV_DROP_WINDOW]);
  c_drop_dup :
  cover property (@(posedge clk) disable iff (!rst_n) ev_any[EV_DROP_DUP]);
  c_drop_busy :
  cover property (@(posedge clk) disable iff (!rst_n) ev_any[EV_DROP_BUSY]);
  c_prot_fault :
  cover property (@(posedge clk) disable iff (!rst_n) ev_any[EV_PROT_FAULT]);
  c_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) ev_any[EV_RING_FULL]);
  c_retry_limit :
  cover property (@(posedge clk) disable iff (!rst_n) ev_any[EV_RETRY_EXCEEDED]);

  // Completion statuses from either producer
  logic [7:0] cqe_seen;

  always_comb begin
    cqe_seen = '0;
    if (rel_cqe_valid && rel_cqe_ready && rel_cqe_status < 8'd8)
      cqe_seen[rel_cqe_status[2:0]] = 1'b1;
    if (reseq_cqe_valid && reseq_cqe_ready && reseq_cqe_status < 8'd8)
      cqe_seen[reseq_cqe_status[2:0]] = 1'b1;
  end

  c_cqe_ok :
  cover property (@(posedge clk) disable iff (!rst_n) cqe_seen[CQE_OK]);
  c_cqe_remote_access :
  cover property (@(posedge clk) disable iff (!rst_n) cqe_seen[CQE_REMOTE_ACCESS]);
  c_cqe_retry_exceeded :
  cover property (@(posedge clk) disable iff (!rst_n) cqe_seen[CQE_RETRY_EXCEEDED]);
  c_cqe_flushed :
  cover property (@(posedge clk) disable iff (!rst_n) cqe_seen[CQE_FLUSHED]);
  c_cqe_local_access :
  cover property (@(posedge clk) disable iff (!rst_n) cqe_seen[CQE_LOCAL_ACCESS]);
  c_cqe_host_error :
  cover property (@(posedge clk) disable iff (!rst_n) cqe_seen[CQE_HOST_ERROR]);
  c_cqe_invalid :
  cover property (@(posedge clk) disable iff (!rst_n) cqe_seen[CQE_INVALID]);

  // Groupings and every change between them
  logic [1:0] width_q;
  logic grouped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      width_q <= '0;
      grouped <= 1'b0;
    end else begin
      width_q <= tx_width_log2;
      grouped <= grouped || (|tx_first);
    end
  end

  c_group_four_paths :
  cover property (@(posedge clk) disable iff (!rst_n) |tx_first && tx_width_log2 == 2'd0);
  c_group_two_paths :
  cover property (@(posedge clk) disable iff (!rst_n) |tx_first && tx_width_log2 == 2'd1);
  c_group_one_path :
  cover property (@(posedge clk) disable iff (!rst_n) |tx_first && tx_width_log2 == 2'd2);
  c_change_four_to_two :
  cover property (@(posedge clk) disable iff (!rst_n) grouped && width_q == 2'd0 && tx_width_log2 == 2'd1);
  c_change_four_to_one :
  cover property (@(posedge clk) disable iff (!rst_n) grouped && width_q == 2'd0 && tx_width_log2 == 2'd2);
  c_change_two_to_four :
  cover property (@(posedge clk) disable iff (!rst_n) grouped && width_q == 2'd1 && tx_width_log2 == 2'd0);
  c_change_two_to_one :
  cover property (@(posedge clk) disable iff (!rst_n) grouped && width_q == 2'd1 && tx_width_log2 == 2'd2);
  c_change_one_to_four :
  cover property (@(posedge clk) disable iff (!rst_n) grouped && width_q == 2'd2 && tx_width_log2 == 2'd0);
  c_change_one_to_two :
  cover property (@(posedge clk) disable iff (!rst_n) grouped && width_q == 2'd2 && tx_width_log2 == 2'd1);

  // Sequence wrap, full sender window, full responder
  logic psn_top_sent;

  always_ff @(posedge clk) begin
    if (!rst_n) psn_top_sent <= 1'b0;
    else if (tx_psn_top) psn_top_sent <= 1'b1;
  end

  c_psn_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) psn_top_sent && tx_psn_zero);
  c_window_full :
  cover property (@(posedge clk) disable iff (!rst_n) adm_resp_valid && !adm_resp_ok);
  c_responder_full :
  cover property (@(posedge clk) disable iff (!rst_n) resp_answer_valid && !resp_accepted);

  // Resets in mid-traffic: rst_n alone, and rst_n with por_n
  logic busy_q;

  always_ff @(posedge clk) busy_q <= |link_tx_valid || |link_rx_valid;

  c_reset_mid_traffic :
  cover property (@(posedge clk) $fell(rst_n) && por_n && busy_q);
  c_por_mid_traffic :
  cover property (@(posedge clk) $fell(por_n) && busy_q);
  c_peer_restart :
  cover property (@(posedge clk) disable iff (!rst_n) |($fell(link_up)));

endmodule

bind qh_rnic qh_rnic_chk u_rnic_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .por_n            (por_n),
    .link_tx_valid    (link_tx_valid),
    .link_rx_valid    (link_rx_valid),
    .link_up          (link_up),
    .tx_valid         (txpath.s_valid),
    .tx_ready         (txpath.s_ready),
    .tx_sop           (txpath.s_sop),
    .tx_data          (txpath.s_data),
    .tx_width_log2    (txpath.width_log2),
    .rx_valid         (rxs.valid),
    .rx_sop           (rxs.sop),
    .rx_data          (rxs.data),
    .rx_width_log2    (rxs.width_log2),
    .ackreq_valid     (ackreq.valid),
    .ackreq_ready     (ackreq.ready),
    .ackreq_nak       (ackreq.nak),
    .ackreq_reason    (ackreq.nak_reason),
    .rel_cqe_valid    (cqe_rel.valid),
    .rel_cqe_ready    (cqe_rel.ready),
    .rel_cqe_status   (cqe_rel.cqe.status),
    .reseq_cqe_valid  (cqe_reseq.valid),
    .reseq_cqe_ready  (cqe_reseq.ready),
    .reseq_cqe_status (cqe_reseq.cqe.status),
    .adm_resp_valid   (rel_tx.adm_resp_valid),
    .adm_resp_ok      (rel_tx.adm_resp_ok),
    .resp_answer_valid(resp.answer_valid),
    .resp_accepted    (resp.accepted),
    .ev_units         (ev_units)
);
