// Checker bound into qh_rx
module qh_rx_chk
  import qh_pkg::*;
#(
    parameter  int unsigned N_SLOTS = 16,
    localparam int unsigned SLOT_W  = $clog2(N_SLOTS)
) (
    input logic clk,
    input logic rst_n,

    input logic          plc_valid,
    input logic          plc_ready,
    input qh_place_cmd_t plc_cmd,

    input logic ack_valid,
    input logic ack_ready,
    input logic [CTX_IDX_W+CONN_W+2*PSN_W+5+N_PATHS-1:0] ack_payload,

    input logic                                    lk_req_valid,
    input logic                                    lk_req_ready,
    input logic [                      CONN_W+4:0] lk_payload,
    input logic                                    lk_resp_valid,
    input logic [                             3:0] lk_resp_tag,
    input logic                                    tpt_req_valid,
    input logic                                    tpt_req_ready,
    input logic [4+KEY_W+PD_W+5+ROFF_W+PLEN_W-1:0] tpt_payload,
    input logic                                    tpt_resp_valid,
    input logic [                             3:0] tpt_resp_tag,
    input logic                                    chk_valid,
    input logic                                    chk_ready,
    input logic [             CTX_IDX_W+PSN_W-1:0] chk_payload,
    input logic                                    chk_resp_valid,
    input logic                                    chk_waiting,

    input logic                                 rack_valid,
    input logic                                 rack_ready,
    input logic [    CTX_IDX_W+2*PSN_W+2+4-1:0] rack_payload,
    input logic                                 offer_valid,
    input logic                                 offer_ready,
    input logic [CTX_IDX_W+$bits(qh_hdr_t)-1:0] offer_payload,
    input logic                                 answer_valid,
    input logic                                 answer_offered,

    input logic [N_SLOTS-1:0] lk_wait,
    input logic [N_SLOTS-1:0] tpt_wait,
    input logic [N_SLOTS-1:0] tpt_req,
    input logic               act,
    input logic               act_pop,
    input logic               act_slotted,
    input logic [ SLOT_W-1:0] act_slot,
    input logic               do_pin,
    input logic               pinned
);

  qh_hs_chk #(
      .WIDTH($bits(qh_place_cmd_t))
  ) u_plc_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (plc_valid),
      .ready  (plc_ready),
      .payload(plc_cmd)
  );

  qh_hs_chk #(
      .WIDTH($bits(ack_payload))
  ) u_ack_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (ack_valid),
      .ready  (ack_ready),
      .payload(ack_payload)
  );

  qh_hs_chk #(
      .WIDTH($bits(lk_payload))
  ) u_lk_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (lk_req_valid),
      .ready  (lk_req_ready),
      .payload(lk_payload)
  );

  qh_hs_chk #(
      .WIDTH($bits(tpt_payload))
  ) u_tpt_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (tpt_req_valid),
      .ready  (tpt_req_ready),
      .payload(tpt_payload)
  );

  qh_hs_chk #(
      .WIDTH($bits(chk_payload))
  ) u_chk_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (chk_valid),
      .ready  (chk_ready),
      .payload(chk_payload)
  );

  qh_hs_chk #(
      .WIDTH($bits(rack_payload))
  ) u_rack_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (rack_valid),
      .ready  (rack_ready),
      .payload(rack_payload)
  );

  qh_hs_chk #(
      .WIDTH($bits(offer_payload))
  ) u_offer_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (offer_valid),
      .ready  (offer_ready),
      .payload(offer_payload)
  );

  // The responder answers one cycle after each handshake, for a slot still waiting on it
  a_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) answer_valid |-> $past(
      offer_valid && offer_ready
  ) && answer_offered);

  // Reads and atomics take no data with them
  a_start_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
                   plc_valid && plc_cmd.has_record && (plc_cmd.record.kind == REC_START) |->
                   (plc_cmd.kind == PLC_PLACE) && (plc_cmd.len == '0) && plc_cmd.report &&
                   !plc_cmd.rsp_seq);

  a_hold_start :
  assert property (@(posedge clk) disable iff (!rst_n)
                   plc_valid && plc_cmd.hold |->
                   plc_cmd.has_record && (plc_cmd.record.kind == REC_START));

  // Every reported response packet parks its record
  a_response_record :
  assert property (@(posedge clk) disable iff (!rst_n)
                   plc_valid && (plc_cmd.kind == PLC_PLACE) && plc_cmd.rsp_seq && plc_cmd.report |->
                   plc_cmd.has_record && (plc_cmd.record.kind == REC_RESP));

  // Answers only for slots that asked
  a_lk_resp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lk_resp_valid |-> lk_wait[SLOT_W'(lk_resp_tag)]);

  a_tpt_resp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tpt_resp_valid |-> tpt_wait[SLOT_W'(tpt_resp_tag)] &&
                   !tpt_req[SLOT_W'(tpt_resp_tag)]);

  a_chk_resp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) chk_resp_valid |-> chk_waiting);

  // A slot leaves only when nothing is outstanding for it
  a_pop_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
                   act && act_pop && act_slotted |->
                   !lk_wait[act_slot] && !tpt_wait[act_slot] && !tpt_req[act_slot]);

  a_pin_held :
  assert property (@(posedge clk) disable iff (!rst_n) act && do_pin |-> pinned);

  // Placement never reaches past the payload
  a_place_in_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
                   plc_valid && (plc_cmd.kind == PLC_PLACE) |->
                   ((PLEN_W + 1)'(plc_cmd.src_offset) + (PLEN_W + 1)'(plc_cmd.len) <=
                    (PLEN_W + 1)'(MAX_PAYLOAD)) && (plc_cmd.report == plc_cmd.last_seg));

  // Frames of one buffer leave in the order of their frame records
  logic [N_RXBUF-1:0] seen;
  logic [N_RXBUF-1:0][RXBUF_ADDR_W-1:0] next_start;
  logic frame_done;

  assign frame_done = plc_valid && plc_ready && ((plc_cmd.kind == PLC_FREE) || plc_cmd.last_seg);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen <= '0;
    end else if (frame_done) begin
      seen[plc_cmd.buf_id] <= 1'b1;
      next_start[plc_cmd.buf_id] <= {
        plc_cmd.frame_start[RXBUF_ADDR_W-1:RXBUF_PTR_W] + 1'b1, RXBUF_PTR_W'(0)
      };
    end
  end

  a_frames_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   plc_valid && seen[plc_cmd.buf_id] |->
                   plc_cmd.frame_start == next_start[plc_cmd.buf_id]);

  a_frame_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) plc_valid |-> plc_cmd.frame_flits != '0);

endmodule

bind qh_rx qh_rx_chk u_rx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .plc_valid(plc.valid),
    .plc_ready(plc.ready),
    .plc_cmd(plc.cmd),
    .ack_valid(ack.valid),
    .ack_ready(ack.ready),
    .ack_payload({ack.idx, ack.conn, ack.cum_psn, ack.nak, ack.nak_reason, ack.nak_psn, ack.marks}),
    .lk_req_valid(lk.req_valid),
    .lk_req_ready(lk.req_ready),
    .lk_payload({lk.req_conn, lk.req_long, lk.req_tag}),
    .lk_resp_valid(lk.resp_valid),
    .lk_resp_tag(lk.resp_tag),
    .tpt_req_valid(tpt.req_valid),
    .tpt_req_ready(tpt.req_ready),
    .tpt_payload({
      tpt.req_tag, tpt.req_key, tpt.req_pd, tpt.req_access, tpt.req_offset, tpt.req_len
    }),
    .tpt_resp_valid(tpt.resp_valid),
    .tpt_resp_tag(tpt.resp_tag),
    .chk_valid(chk.chk_valid),
    .chk_ready(chk.chk_ready),
    .chk_payload({chk.chk_idx, chk.chk_psn}),
    .chk_resp_valid(chk.chk_resp_valid),
    .chk_waiting(u_dispatch.wait_out_valid),
    .rack_valid(rack.valid),
    .rack_ready(rack.ready),
    .rack_payload({
      rack.idx, rack.cum_valid, rack.cum_psn, rack.nak_valid, rack.nak_reason, rack.nak_psn
    }),
    .offer_valid(resp.valid),
    .offer_ready(resp.ready),
    .offer_payload({resp.idx, resp.hdr}),
    .answer_valid(resp.answer_valid),
    .answer_offered(slot_phase[offer_slot_q] == PH_OFFERED),
    .lk_wait(lk_wait),
    .tpt_wait(tpt_wait),
    .tpt_req(tpt_req),
    .act(u_dispatch.act),
    .act_pop(u_dispatch.act_pop),
    .act_slotted(u_dispatch.act_slotted),
    .act_slot(u_dispatch.act_slot),
    .do_pin(u_dispatch.do_pin),
    .pinned(u_dispatch.pinned)
);
