// Checker bound into qh_place
module qh_place_chk
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                 plc_valid,
    input logic                                 plc_ready,
    input qh_place_cmd_t                        plc_cmd,
    input logic                                 aw_valid,
    input logic                                 aw_ready,
    input logic           [         AXI_AW-1:0] aw_addr,
    input logic           [       AXI_LENW-1:0] aw_len,
    input logic           [   CLIENT_TAG_W-1:0] aw_tag,
    input logic                                 w_valid,
    input logic                                 w_ready,
    input logic           [AXI_DW+AXI_SW+1-1:0] w_payload,
    input logic                                 b_valid,
    input logic           [   CLIENT_TAG_W-1:0] b_tag,
    input logic                                 placed_valid,
    input logic                                 placed_ready,
    input logic           [PSN_W+CTX_IDX_W-1:0] placed_payload,
    input logic                                 placed_has_record,
    input qh_rcv_record_t                       placed_record,
    input logic                                 placed_refuse,
    input logic                                 placed_rsp_seq,
    input logic                                 placed_hold,
    input logic                                 w_push,
    input logic                                 w_in_ready,
    input logic                                 aw_push,
    input logic                                 aw_in_ready,
    input logic           [               15:0] trk_busy,
    input logic                                 own_read,
    input logic                                 fetch_valid,
    input logic                                 fetch_ready,
    input logic           [     RXBUF_ID_W-1:0] fetch_buf,
    input logic           [   RXBUF_ADDR_W-1:0] fetch_addr,
    input logic                                 rd_valid,
    input logic           [     RXBUF_ID_W-1:0] rd_buf,
    input logic           [   RXBUF_ADDR_W-1:0] rd_addr,
    input logic                                 ar_valid,
    input logic                                 ar_ready,
    input logic           [         AXI_AW-1:0] ar_addr,
    input logic           [       AXI_LENW-1:0] ar_len,
    input logic           [   CLIENT_TAG_W-1:0] ar_tag,
    input logic                                 r_valid,
    input logic           [   CLIENT_TAG_W-1:0] r_tag,
    input logic           [               15:0] reads_busy,
    input logic                                 refuse_push,
    input logic                                 refuse_room,
    input logic                                 alloc_valid,
    input logic                                 alloc_ok,
    input logic                                 alloc_fault,
    input logic                                 alloc_wait,
    input logic           [               15:0] alloc_free,
    input logic           [                2:0] scan_ahead,
    input logic           [                1:0] stream_on,
    input logic                                 stream_same,
    input logic           [ 1:0][         15:0] stream_span,
    input logic           [                1:0] stream_issue,
    input logic           [  1:0][         4:0] stream_first,
    input logic           [  1:0][         5:0] stream_count,
    input logic                                 slot_held,
    input logic                                 slot_streamed
);

  // A header read-back of qh_rx goes out whole in a cycle without a read of our own
  a_fetch_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fetch_valid && fetch_ready |->
                   !own_read && rd_valid && rd_buf == fetch_buf && rd_addr == fetch_addr);

  a_own_read_first :
  assert property (@(posedge clk) disable iff (!rst_n) own_read |-> !fetch_ready);


  qh_hs_chk #(
      .WIDTH($bits(qh_place_cmd_t))
  ) u_plc (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (plc_valid),
      .ready  (plc_ready),
      .payload(plc_cmd)
  );

  qh_hs_chk #(
      .WIDTH(AXI_AW + AXI_LENW + CLIENT_TAG_W)
  ) u_aw (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (aw_valid),
      .ready  (aw_ready),
      .payload({aw_addr, aw_len, aw_tag})
  );

  qh_hs_chk #(
      .WIDTH(AXI_DW + AXI_SW + 1)
  ) u_w (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (w_valid),
      .ready  (w_ready),
      .payload(w_payload)
  );

  qh_hs_chk #(
      .WIDTH(PSN_W + CTX_IDX_W + $bits(qh_rcv_record_t) + 4)
  ) u_placed (
      .clk(clk),
      .rst_n(rst_n),
      .valid(placed_valid),
      .ready(placed_ready),
      .payload({
        placed_payload, placed_record, placed_has_record, placed_refuse, placed_rsp_seq, placed_hold
      })
  );

  // Start records and response packets
  a_hold_is_start :
  assert property (@(posedge clk) disable iff (!rst_n)
                   plc_valid && plc_cmd.hold |->
                   plc_cmd.kind == PLC_PLACE && plc_cmd.len == '0 && plc_cmd.last_seg &&
                   plc_cmd.report && plc_cmd.has_record && plc_cmd.record.kind == REC_START &&
                   !plc_cmd.send && !plc_cmd.rsp_seq);

  a_start_is_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
                   plc_valid && plc_cmd.kind == PLC_PLACE && plc_cmd.has_record &&
                   plc_cmd.record.kind == REC_START |->
                   plc_cmd.len == '0 && !plc_cmd.send && !plc_cmd.rsp_seq);

  a_response_not_send :
  assert property (@(posedge clk) disable iff (!rst_n)
                   plc_valid && plc_cmd.rsp_seq |-> !plc_cmd.send);

  a_refusal_plain :
  assert property (@(posedge clk) disable iff (!rst_n)
                   placed_valid && placed_refuse |-> !placed_rsp_seq && !placed_hold);

  a_hold_report_start :
  assert property (@(posedge clk) disable iff (!rst_n)
                   placed_valid && placed_hold |->
                   !placed_refuse && placed_has_record && placed_record.kind == REC_START);

  // Bursts
  a_burst_length :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |-> aw_len < AXI_LENW'(AXI_MAX_BEATS));

  a_burst_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
                   aw_valid |-> 7'(aw_addr[11:6]) + 7'(aw_len) < 7'd64);

  a_burst_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |-> aw_addr[5:0] == '0);

  // The credit rules keep both FIFOs from overflowing
  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) w_push |-> w_in_ready);

  a_burst_room :
  assert property (@(posedge clk) disable iff (!rst_n) aw_push |-> aw_in_ready);

  // Every B response belongs to a tracker with bursts outstanding
  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
                   b_valid |-> b_tag[7:4] == '0 && trk_busy[b_tag[3:0]]);

  // Free list reads: single beats, each answered once to a read in the table
  qh_hs_chk #(
      .WIDTH(AXI_AW + AXI_LENW + CLIENT_TAG_W)
  ) u_ar (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (ar_valid),
      .ready  (ar_ready),
      .payload({ar_addr, ar_len, ar_tag})
  );

  a_free_read_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ar_valid |-> ar_len == '0 && ar_addr[5:0] == '0 && ar_tag[7:4] == '0 &&
                   (ar_tag[3] -> ar_tag[2]));

  a_free_read_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
                   r_valid |-> r_tag[7:4] == '0 && reads_busy[r_tag[3:0]]);

  // Slot rule
  a_refusal_room :
  assert property (@(posedge clk) disable iff (!rst_n) refuse_push |-> refuse_room);

  a_slot_is_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid && alloc_ok |-> alloc_free != '0);

  a_ok_or_fault :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !(alloc_ok && alloc_fault));

  // A send that waits for its slot number is neither taken nor refused
  a_wait_alone :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_wait |-> !alloc_ok && !alloc_fault);

  c_send_waits :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_wait);

  a_read_ahead_bound :
  assert property (@(posedge clk) disable iff (!rst_n) scan_ahead <= 3'd4);

  // Streams of the busy rings: lines never reach past their row, each buffer keeps 128 entries,
  // and no two streams serve one ring
  for (genvar s = 0; s < 2; s++) begin : g_stream
    a_stream_span :
    assert property (@(posedge clk) disable iff (!rst_n) stream_on[s] |-> stream_span[s] <= 16'd128);

    a_stream_line :
    assert property (@(posedge clk) disable iff (!rst_n)
                     stream_issue[s] |->
                     stream_count[s] != '0 && 6'(stream_first[s]) + stream_count[s] <= 6'd32);
  end

  a_stream_per_ring :
  assert property (@(posedge clk) disable iff (!rst_n) !(stream_on == 2'b11 && stream_same));

  c_two_streams :
  cover property (@(posedge clk) disable iff (!rst_n) stream_on == 2'b11);

  // Entries up to CI + ahead come from the ring's own four, later ones from the stream
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n)
                   alloc_valid |-> !(slot_held && slot_streamed));

  a_no_accept_in_reset :
  assert property (@(posedge clk) !rst_n |-> !plc_ready && !aw_valid && !w_valid);

endmodule

bind qh_place qh_place_chk u_place_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .plc_valid        (plc.valid),
    .plc_ready        (plc.ready),
    .plc_cmd          (plc.cmd),
    .aw_valid         (wr.aw_valid),
    .aw_ready         (wr.aw_ready),
    .aw_addr          (wr.aw_addr),
    .aw_len           (wr.aw_len),
    .aw_tag           (wr.aw_tag),
    .w_valid          (wr.w_valid),
    .w_ready          (wr.w_ready),
    .w_payload        ({wr.w_data, wr.w_strb, wr.w_last}),
    .b_valid          (wr.b_valid),
    .b_tag            (wr.b_tag),
    .placed_valid     (placed.valid),
    .placed_ready     (placed.ready),
    .placed_payload   ({placed.psn, placed.idx}),
    .placed_has_record(placed.has_record),
    .placed_record    (placed.record),
    .placed_refuse    (placed.refuse),
    .placed_rsp_seq   (placed.rsp_seq),
    .placed_hold      (placed.hold),
    .w_push           (w_push),
    .w_in_ready       (w_in_ready),
    .aw_push          (aw_push),
    .aw_in_ready      (aw_in_ready),
    .trk_busy         (trk_busy),
    .own_read         (own_read),
    .fetch_valid      (rxbuf.fetch_valid),
    .fetch_ready      (rxbuf.fetch_ready),
    .fetch_buf        (rxbuf.fetch_buf),
    .fetch_addr       (rxbuf.fetch_addr),
    .rd_valid         (rxbuf.rd_valid),
    .rd_buf           (rxbuf.rd_buf),
    .rd_addr          (rxbuf.rd_addr),
    .ar_valid         (rd.ar_valid),
    .ar_ready         (rd.ar_ready),
    .ar_addr          (rd.ar_addr),
    .ar_len           (rd.ar_len),
    .ar_tag           (rd.ar_tag),
    .r_valid          (rd.r_valid),
    .r_tag            (rd.r_tag),
    .reads_busy       ({u_ring.line_busy[1], 4'b0, u_ring.line_busy[0], u_ring.read_busy}),
    .refuse_push      (refuse_push),
    .refuse_room      (refuse_room),
    .alloc_valid      (dcmd_valid && dcmd.send),
    .alloc_ok         (alloc_ok),
    .alloc_fault      (alloc_fault),
    .alloc_wait       (alloc_wait),
    .alloc_free       (u_ring.snap_free),
    .scan_ahead       (u_ring.ahead[u_ring.scan]),
    .stream_on        (u_ring.stream_on),
    .stream_same      (u_ring.stream_ring[0] == u_ring.stream_ring[1]),
    .stream_span      ({u_ring.stream_next[1] - u_ring.ci[u_ring.stream_ring[1]],
                        u_ring.stream_next[0] - u_ring.ci[u_ring.stream_ring[0]]}),
    .stream_issue     (u_ring.stream_issue),
    .stream_first     ({u_ring.stream_next[1][4:0], u_ring.stream_next[0][4:0]}),
    .stream_count     ({u_ring.stream_count[1], u_ring.stream_count[0]}),
    .slot_held        (u_ring.snap_held),
    .slot_streamed    (u_ring.snap_streamed)
);
