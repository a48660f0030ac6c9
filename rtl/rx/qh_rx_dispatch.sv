// Dispatch of the eight buffer heads, one action per cycle. A settled head is dropped, handed
// to qh_rel as an acknowledgment, sent to qh_reseq for its sequence check, offered to qh_resp as
// a read or atomic request, or placed. Every output goes through a small FIFO, and a head is only
// picked when the FIFOs its action may use have room, so a stalled neighbour holds up only the
// heads that need it. Head readiness is registered to keep the mux chain short.
module qh_rx_dispatch
  import qh_pkg::*;
  import qh_rx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Buffer heads from capture
    input  logic [N_RXBUF-1:0]                    head_valid,
    input  logic [N_RXBUF-1:0]                    head_closed,
    input  logic [N_RXBUF-1:0]                    head_slotted,
    input  logic [N_RXBUF-1:0][      LOCAL_W-1:0] head_slot,
    input  logic [N_RXBUF-1:0][ RXBUF_ADDR_W-1:0] head_start,
    input  logic [N_RXBUF-1:0][FRAME_FLITS_W-1:0] head_flits,
    output logic [N_RXBUF-1:0]                    pop,
    input  logic                                  chain_hold,

    input slot_view_t [N_SLOTS-1:0] view,

    // Phase changes of the slot acted on
    output logic              act,
    output logic [SLOT_W-1:0] act_slot,
    output logic              act_slotted,
    output logic              act_to_chk,
    output logic              act_to_second,
    output logic              act_to_offer,
    output logic [SLOT_W-1:0] chk_done_slot,

    // Requests waiting to be offered to the responder
    output logic              offer_valid,
    input  logic              offer_ready,
    output logic [SLOT_W-1:0] offer_slot,

    qh_reseq_if.rx       chk,
    qh_place_if.rx       plc,
    qh_ack_if.rx         ack,
    qh_rack_if.rx        rack,
    qh_ctx_pin_if.holder pin,

    output qh_events_t ev
);

  typedef struct packed {
    logic [CTX_IDX_W-1:0] idx;
    logic [CONN_W-1:0]    conn;
    logic [PSN_W-1:0]     cum_psn;
    logic                 nak;
    qh_nak_e              reason;
    logic [PSN_W-1:0]     nak_psn;
    logic [N_PATHS-1:0]   marks;
  } ack_t;

  typedef struct packed {
    logic [CTX_IDX_W-1:0] idx;
    logic                 cum_valid;
    logic [PSN_W-1:0]     cum_psn;
    logic                 nak;
    qh_nak_e              reason;
    logic [PSN_W-1:0]     nak_psn;
  } rack_t;

  typedef struct packed {
    logic [CTX_IDX_W-1:0] idx;
    logic [PSN_W-1:0]     psn;
    logic                 chain_valid;
    logic [CHAIN_W-1:0]   chain;
    logic                 record;
    logic                 rsp_seq;
  } chk_req_t;

  logic act_pop;


  logic plc_push;
  qh_place_cmd_t plc_cmd;
  logic ack_push;
  ack_t ack_entry;
  ack_t ack_out;
  logic rack_push;
  rack_t rack_entry;
  rack_t rack_out;
  logic offer_push;
  logic chk_push;
  chk_req_t chk_entry;
  chk_req_t chk_out;
  logic wait_in_ready;
  logic [SLOT_W-1:0] wait_out;

  logic plc_room;
  logic chk_room;
  logic ack_room;
  logic offer_room;
  logic [N_RXBUF-1:0] ready_q;
  logic [N_RXBUF-1:0] eligible;
  logic last_act;
  logic [RXBUF_ID_W-1:0] last_buf;

  logic [2:0] plc_count;
  logic [2:0] ack_count;
  logic [2:0] chk_count;
  logic [2:0] rack_count;
  logic [2:0] offer_count;

  // Watched by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SLOT_W:0] wait_count;
  logic wait_out_valid;
  logic plc_in_ready;
  logic ack_in_ready;
  logic chk_in_ready;
  logic rack_in_ready;
  logic offer_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [N_RXBUF-1:0] head_ready;
  logic [RXBUF_ID_W-1:0] act_buf;
  logic any_ready;

  // Room for two, because the readiness below is a cycle old when it is used
  assign plc_room   = (plc_count <= 3'd2);
  assign chk_room   = (chk_count <= 3'd2) && wait_in_ready;
  assign ack_room   = (ack_count <= 3'd2) && (rack_count <= 3'd2);
  assign offer_room = (offer_count <= 3'd2);

  always_comb begin
    for (int b = 0; b < N_RXBUF; b++) begin
      logic [SLOT_W-1:0] s;
      logic settled;
      logic deciding;
      logic offering;
      s = {LINK_W'(b / N_VCS), head_slot[b]};
      settled = !view[s].waiting && (view[s].phase != PH_WAIT_CHK) && (view[s].phase != PH_OFFERED);
      deciding = head_slotted[b] && (view[s].phase == PH_DECIDE);
      offering = head_slotted[b] && (view[s].phase == PH_CHECKED) && is_request(view[s].pkt.opcode);
      head_ready[b] = plc_room && head_valid[b] && head_closed[b] &&
          (!head_slotted[b] || settled) && (!deciding || (view[s].is_ack ? ack_room : chk_room)) &&
          (!offering || offer_room);
    end
  end

  // A head only turns ready by itself, so a registered readiness is safe once the buffer acted
  // on in the last cycle is left out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q  <= '0;
      last_act <= 1'b0;
      last_buf <= '0;
    end else begin
      ready_q  <= head_ready;
      last_act <= act;
      last_buf <= act_buf;
    end
  end

  assign eligible = ready_q & ~(last_act ? N_RXBUF'(1) << last_buf : '0);

  qh_rx_rr #(
      .N(N_RXBUF)
  ) u_head_rr (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (eligible),
      .take (act),
      .any  (any_ready),
      .grant(act_buf)
  );

  assign act = any_ready;
  assign act_slot = {act_buf[RXBUF_ID_W-1:1], head_slot[act_buf]};
  assign act_slotted = head_slotted[act_buf];

  // The source fields were checked at lookup time
  /* verilator lint_off UNUSEDSIGNAL */
  slot_view_t sv;
  packet_t pkt;
  /* verilator lint_on UNUSEDSIGNAL */
  cause_e cause;
  logic pinned;
  logic needs_record;
  logic is_send;
  logic is_req;
  logic is_rsp;
  qh_ack_aux_t aux;

  assign sv = view[act_slot];
  assign pkt = sv.pkt;
  assign aux = qh_ack_aux_t'(pkt.aux);
  assign is_send = (pkt.opcode == OP_SEND);
  assign is_req = is_request(pkt.opcode);
  assign is_rsp = is_response(pkt.opcode);

  // A response may fail its local check after it is marked, and then it still parks a record
  assign needs_record = is_send || (pkt.last && (pkt.opcode == OP_WRITE_NOTIFY)) || is_req ||
      is_rsp;
  assign cause = sv.cause;
  assign pinned = sv.pinned;

  // Action for the chosen head
  logic do_free;
  logic do_place;
  logic do_empty;
  logic do_ack;
  logic do_rack;
  logic do_pin;
  logic do_reack;
  logic do_fault;
  logic do_refuse;
  logic do_busy_nak;
  logic place_second;
  qh_events_t act_ev;

  always_comb begin
    do_free = 1'b0;
    do_place = 1'b0;
    do_empty = 1'b0;
    do_ack = 1'b0;
    do_rack = 1'b0;
    do_pin = 1'b0;
    do_reack = 1'b0;
    do_fault = 1'b0;
    do_refuse = 1'b0;
    do_busy_nak = 1'b0;
    place_second = 1'b0;
    act_to_chk = 1'b0;
    act_to_second = 1'b0;
    act_to_offer = 1'b0;
    act_pop = 1'b0;
    act_ev = '0;

    if (!act_slotted) begin
      do_free = 1'b1;
      act_pop = 1'b1;
    end else begin
      unique case (sv.phase)
        PH_DECIDE: begin
          if (cause != CAUSE_NONE) begin
            do_free = 1'b1;
            do_pin  = pinned;
            act_pop = 1'b1;
            unique case (cause)
              CAUSE_CRC: act_ev[EV_DROP_CRC] = 1'b1;
              CAUSE_FRAMING: act_ev[EV_DROP_FRAMING] = 1'b1;
              CAUSE_FIELD: act_ev[EV_DROP_FIELD] = 1'b1;
              CAUSE_NODE: act_ev[EV_DROP_NODE] = 1'b1;
              CAUSE_CONN: act_ev[EV_DROP_CONN] = 1'b1;
              // The sender hears retry later, unless the NAK finds no room
              CAUSE_BUSY: begin
                act_ev[EV_DROP_BUSY] = 1'b1;
                do_busy_nak = !sv.is_ack && chk.busy_nak_room;
              end
              default: act_ev[EV_DROP_SOURCE] = 1'b1;
            endcase
          end else if (sv.is_ack) begin
            // A NAK that names a response PSN is for the responder alone. A busy one carries no
            // request cumulative point, so the request side does not see it at all.
            do_free = 1'b1;
            do_ack = pkt.rack || !pkt.nak_rsp;
            do_rack = pkt.rack || (pkt.nak && pkt.nak_rsp);
            do_pin = 1'b1;
            act_pop = 1'b1;
            act_ev[EV_RX_ACK] = 1'b1;
            act_ev[EV_RX_NAK] = pkt.nak;
          end else begin
            act_to_chk = 1'b1;
          end
        end
        PH_CHECKED: begin
          if (sv.result == CHK_DUP) begin
            do_free = 1'b1;
            do_pin = 1'b1;
            do_reack = 1'b1;
            act_pop = 1'b1;
            act_ev[EV_DROP_DUP] = 1'b1;
          end else if (sv.result == CHK_RETRY) begin
            do_free = 1'b1;
            do_pin = 1'b1;
            act_pop = 1'b1;
            act_ev[EV_DROP_BUSY] = 1'b1;
          end else if (sv.result != CHK_NEW) begin
            // A window answer at epsn means the requester's connection is closed or in error
            do_free = 1'b1;
            do_pin = 1'b1;
            act_pop = 1'b1;
            if (is_rsp && sv.at_epsn) act_ev[EV_DROP_CONN] = 1'b1;
            else act_ev[EV_DROP_WINDOW] = 1'b1;
          end else if (is_rsp && (sv.fault || pkt.nak)) begin
            // Reported placed without data, so its record still reaches the requester
            do_place = 1'b1;
            do_empty = 1'b1;
            act_pop = 1'b1;
            act_ev[EV_PROT_FAULT] = sv.fault;
            act_ev[EV_RX_PKT] = !sv.fault;
          end else if (sv.fault) begin
            do_free = 1'b1;
            do_pin = 1'b1;
            do_fault = 1'b1;
            act_pop = 1'b1;
            act_ev[EV_PROT_FAULT] = 1'b1;
          end else if (is_req) begin
            act_to_offer = 1'b1;
          end else begin
            // A send is counted by qh_place once it has a slot
            do_place = 1'b1;
            act_to_second = sv.second;
            act_pop = !sv.second;
            act_ev[EV_RX_PKT] = !sv.second && !is_send;
          end
        end
        PH_SECOND: begin
          do_place = 1'b1;
          place_second = 1'b1;
          act_pop = 1'b1;
          act_ev[EV_RX_PKT] = 1'b1;
        end
        PH_ANSWERED: begin
          act_pop = 1'b1;
          if (sv.accepted) begin
            do_place = 1'b1;
            do_empty = 1'b1;
            act_ev[EV_RX_PKT] = 1'b1;
          end else begin
            do_free = 1'b1;
            do_pin = 1'b1;
            do_refuse = 1'b1;
            act_ev[EV_DROP_BUSY] = 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    pop = '0;
    if (act && act_pop) pop[act_buf] = 1'b1;
  end

  // Commands
  always_comb begin
    plc_cmd = '0;
    plc_cmd.buf_id = act_buf;
    plc_cmd.frame_start = head_start[act_buf];
    plc_cmd.frame_flits = head_flits[act_buf];
    if (do_place) begin
      plc_cmd.kind = PLC_PLACE;
      plc_cmd.src_offset = place_second ? sv.seg_len[0] : '0;
      plc_cmd.len = sv.seg_len[place_second];
      plc_cmd.paddr = sv.seg_paddr[place_second];
      plc_cmd.last_seg = place_second || !sv.second || do_empty;
      plc_cmd.report = plc_cmd.last_seg;
      plc_cmd.idx = sv.idx;
      plc_cmd.psn = pkt.psn;
      plc_cmd.has_record = plc_cmd.last_seg && needs_record;
      plc_cmd.record.kind = REC_CQE;
      plc_cmd.record.cq = sv.rcq;
      plc_cmd.record.opcode = is_send ? CQE_OP_RECV_SEND : CQE_OP_RECV_NOTIFY;
      plc_cmd.record.imm = pkt.aux;
      plc_cmd.record.length = 32'(pkt.len);
      plc_cmd.record.conn = pkt.dst_conn;
      if (is_send) begin
        plc_cmd.len = pkt.len;
        plc_cmd.record.ring = sv.rring;
        plc_cmd.record.src_node = pkt.src_node;
        plc_cmd.record.src_conn = pkt.src_conn;
      end
      if (is_req) begin
        plc_cmd.record.kind = REC_START;
        plc_cmd.record.rsp_entry = sv.entry;
        plc_cmd.record.opcode = pkt.opcode;
        plc_cmd.hold = is_atomic(pkt.opcode);
      end
      if (is_rsp) begin
        plc_cmd.record.kind = REC_RESP;
        plc_cmd.record.opcode = pkt.opcode;
        plc_cmd.record.rsp_last = pkt.last;
        if (sv.fault) plc_cmd.record.imm[27:24] = RSP_STATUS_LOCAL;
        plc_cmd.rsp_seq = 1'b1;
      end
      if (do_empty) begin
        plc_cmd.len   = '0;
        plc_cmd.paddr = '0;
      end
      plc_cmd.send = is_send;
      plc_cmd.at_epsn = sv.at_epsn;
    end else begin
      plc_cmd.kind = PLC_FREE;
    end
  end

  assign plc_push   = act && (do_free || do_place);
  assign ack_push   = act && do_ack;
  assign rack_push  = act && do_rack;
  assign chk_push   = act && act_to_chk;
  assign offer_push = act && act_to_offer;

  always_comb begin
    ack_entry.idx = sv.idx;
    ack_entry.conn = pkt.dst_conn;
    ack_entry.cum_psn = pkt.psn;
    ack_entry.nak = pkt.nak && !pkt.nak_rsp;
    ack_entry.reason = qh_nak_e'(aux.reason);
    ack_entry.nak_psn = aux.nak_psn;
    ack_entry.marks = aux.marks;
    rack_entry.idx = sv.idx;
    rack_entry.cum_valid = pkt.rack;
    rack_entry.cum_psn = sv.resp_epsn;
    rack_entry.nak = pkt.nak && pkt.nak_rsp;
    rack_entry.reason = qh_nak_e'(aux.reason);
    rack_entry.nak_psn = aux.nak_psn;
    chk_entry.idx = sv.idx;
    chk_entry.psn = pkt.psn;
    chk_entry.chain_valid = pkt.chain_valid && !chain_hold;
    chk_entry.chain = pkt.chain;
    chk_entry.record = needs_record;
    chk_entry.rsp_seq = is_rsp;
  end

  qh_fifo #(
      .WIDTH($bits(qh_place_cmd_t)),
      .DEPTH(4)
  ) u_plc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (plc_push),
      .in_ready (plc_in_ready),
      .in_data  (plc_cmd),
      .out_valid(plc.valid),
      .out_ready(plc.ready),
      .out_data (plc.cmd),
      .count    (plc_count)
  );

  qh_fifo #(
      .WIDTH($bits(ack_t)),
      .DEPTH(4)
  ) u_ack_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ack_push),
      .in_ready (ack_in_ready),
      .in_data  (ack_entry),
      .out_valid(ack.valid),
      .out_ready(ack.ready),
      .out_data (ack_out),
      .count    (ack_count)
  );

  assign ack.idx = ack_out.idx;
  assign ack.conn = ack_out.conn;
  assign ack.cum_psn = ack_out.cum_psn;
  assign ack.nak = ack_out.nak;
  assign ack.nak_reason = ack_out.reason;
  assign ack.nak_psn = ack_out.nak_psn;
  assign ack.marks = ack_out.marks;

  qh_fifo #(
      .WIDTH($bits(rack_t)),
      .DEPTH(4)
  ) u_rack_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rack_push),
      .in_ready (rack_in_ready),
      .in_data  (rack_entry),
      .out_valid(rack.valid),
      .out_ready(rack.ready),
      .out_data (rack_out),
      .count    (rack_count)
  );

  assign rack.idx = rack_out.idx;
  assign rack.cum_valid = rack_out.cum_valid;
  assign rack.cum_psn = rack_out.cum_psn;
  assign rack.nak_valid = rack_out.nak;
  assign rack.nak_reason = rack_out.reason;
  assign rack.nak_psn = rack_out.nak_psn;

  // Requests keep their slot while they wait, so only the slot number queues here
  qh_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(4)
  ) u_offer_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (offer_push),
      .in_ready (offer_in_ready),
      .in_data  (act_slot),
      .out_valid(offer_valid),
      .out_ready(offer_ready),
      .out_data (offer_slot),
      .count    (offer_count)
  );

  qh_fifo #(
      .WIDTH($bits(chk_req_t)),
      .DEPTH(4)
  ) u_chk_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (chk_push),
      .in_ready (chk_in_ready),
      .in_data  (chk_entry),
      .out_valid(chk.chk_valid),
      .out_ready(chk.chk_ready),
      .out_data (chk_out),
      .count    (chk_count)
  );

  assign chk.chk_idx = chk_out.idx;
  assign chk.chk_psn = chk_out.psn;
  assign chk.chk_chain_valid = chk_out.chain_valid;
  assign chk.chk_chain = chk_out.chain;
  assign chk.chk_record = chk_out.record;
  assign chk.chk_rsp_seq = chk_out.rsp_seq;

  // Checks are answered in request order, so the slots waiting for them form a queue
  qh_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(N_SLOTS)
  ) u_wait_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (chk_push),
      .in_ready (wait_in_ready),
      .in_data  (act_slot),
      .out_valid(wait_out_valid),
      .out_ready(chk.chk_resp_valid),
      .out_data (wait_out),
      .count    (wait_count)
  );

  assign chk_done_slot = wait_out;

  // Pin releases, sequence side ports and events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pin.valid <= 1'b0;
      chk.reack_valid <= 1'b0;
      chk.nak_valid <= 1'b0;
      chk.clr_valid <= 1'b0;
      chk.mark_valid <= 1'b0;
      chk.busy_nak_valid <= 1'b0;
      ev <= '0;
    end else begin
      pin.valid <= act && do_pin;
      chk.reack_valid <= act && do_reack;
      chk.nak_valid <= act && (do_fault || do_refuse);
      chk.clr_valid <= act && (do_fault || do_refuse);
      chk.mark_valid <= chk_push && pkt.cmark;
      chk.busy_nak_valid <= act && do_busy_nak;
      ev <= (act ? act_ev : '0);
    end
  end

  always_ff @(posedge clk) begin
    pin.idx <= sv.idx;
    chk.reack_idx <= sv.idx;
    chk.nak_idx <= sv.idx;
    chk.nak_reason <= do_refuse ? NAK_RETRY_LATER : NAK_ACCESS;
    chk.nak_psn <= pkt.psn;
    chk.clr_idx <= sv.idx;
    chk.clr_psn <= pkt.psn;
    chk.clr_record <= needs_record;
    chk.clr_rsp_seq <= is_rsp;
    chk.busy_nak_conn <= pkt.dst_conn;
    chk.busy_nak_peer_node <= pkt.src_node;
    chk.busy_nak_peer_conn <= pkt.src_conn;
    chk.busy_nak_path <= pkt.path;
    chk.busy_nak_psn <= pkt.psn;
    chk.busy_nak_rsp <= is_rsp;
    chk.mark_idx <= sv.idx;
    chk.mark_path <= pkt.path;
  end

  assign pin.acquire = 1'b0;
  assign pin.is_long = 1'b0;

endmodule
