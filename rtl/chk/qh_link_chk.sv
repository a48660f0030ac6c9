// Checker bound into qh_link
module qh_link_chk
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [N_LINKS-1:0]             link_tx_valid,
    input logic [N_LINKS-1:0]             link_tx_ready,
    input logic [N_LINKS-1:0][FLIT_W-1:0] link_tx_data,
    input logic [N_LINKS-1:0]             link_tx_sop,
    input logic [N_LINKS-1:0]             link_tx_eop,
    input logic [N_LINKS-1:0]             link_tx_vc,
    input logic [N_LINKS-1:0]             link_tx_ctrl,
    input logic [N_LINKS-1:0]             link_up,

    // Path grants and streams
    input logic                                 req_valid,
    input logic                                 req_ready,
    input logic                                 req_vc,
    input logic [      N_PATHS-1:0]             req_paths,
    input logic [FRAME_FLITS_W-1:0]             req_flits,
    input logic [       PATH_W-1:0]             gnt_path,
    input logic [      N_PATHS-1:0]             path_up,
    input logic [      N_PATHS-1:0]             busy,
    input logic [      N_PATHS-1:0]             full,
    input logic [      N_PATHS-1:0]             s_valid,
    input logic [      N_PATHS-1:0]             s_ready,
    input logic [      N_PATHS-1:0][FLIT_W-1:0] s_data,
    input logic [      N_PATHS-1:0]             s_sop,
    input logic [      N_PATHS-1:0]             s_eop,
    input logic [      N_PATHS-1:0]             s_vc,

    // Port internals
    input logic [N_LINKS-1:0]                            send_data,
    input logic [N_LINKS-1:0]                            lane_vc,
    input logic [N_LINKS-1:0][             CHARGE_W-1:0] charge_amount,
    input logic [N_LINKS-1:0][N_VCS-1:0][  CREDIT_W-1:0] credit_left,
    input logic [N_LINKS-1:0][N_VCS-1:0][ RXBUF_PTR_W:0] occupancy,
    input logic [        1:0]                            tx_mode,
    input logic [        1:0]                            mode_state,
    input logic [N_LINKS-1:0]                            marker_sent,
    input logic [N_LINKS-1:0]                            restart,
    input logic [N_LINKS-1:0]                            frame_restart,
    input logic                                          regroup,
    input logic [N_LINKS-1:0]                            overflow,

    // Deskewed flits into the framing stage, and the space advertised back
    input logic [N_LINKS-1:0]                          frame_in_valid,
    input logic [N_LINKS-1:0]                          frame_in_vc,
    input logic [N_LINKS-1:0]                          frame_in_first,
    input logic [N_LINKS-1:0][N_VCS-1:0][CREDIT_W-1:0] avail,

    // Lane buffer writes and frees, and the fill of the frame records and lane shares
    input logic [N_LINKS-1:0]                                     wr_valid,
    input logic [N_LINKS-1:0]                                     wr_first,
    input logic [N_LINKS-1:0]                                     wr_vc,
    input logic [N_LINKS-1:0][RXBUF_PTR_W-1:0]                    wr_addr,
    input logic [N_LINKS-1:0]                                     free_valid,
    input logic [N_LINKS-1:0]                                     free_vc,
    input logic [N_LINKS-1:0][FRAME_FLITS_W-1:0]                  free_flits,
    input logic [N_RXBUF-1:0][RXBUF_RECORD_W-1:0]                 rec_head,
    input logic [N_RXBUF-1:0][RXBUF_RECORD_W-1:0]                 rec_tail,
    input logic [N_RXBUF-1:0][RXBUF_RECORD_W-1:0]                 share_head,
    input logic [N_RXBUF-1:0][RXBUF_RECORD_W-1:0]                 share_tail,
    input logic [N_RXBUF-1:0][(1<<RXBUF_RECORD_W)-1:0]            share_freed,
    input logic                                                   buf_free_valid,
    input logic [RXBUF_ID_W-1:0]                                  buf_free_buf
);

  // Grouping switch pulse
  localparam logic [1:0] MARK_STATE = 2'd2;

  a_regroup_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) regroup |=> !regroup);

  a_regroup_on_switch :
  assert property (@(posedge clk) disable iff (!rst_n) tx_mode != $past(tx_mode) |-> regroup);

  a_regroup_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
                   regroup |-> $past(mode_state) == MARK_STATE || $past(|restart));

  // A frame leaves in the grouping of its grant, which sets its padding
  a_mode_held_for_grants :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $past(busy != '0) && !$past(|restart) |-> tx_mode == $past(tx_mode));

  // Grant rules
  a_grant_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_valid && req_ready |->
                   req_paths[gnt_path] && path_up[gnt_path] && !full[gnt_path]);

  a_grant_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(req_ready));

  // A request is raised only while a path of its set is up, so it never waits for a path that
  // the grouping in use lacks. It holds with its payload until granted, unless every path of its
  // set goes down, and is then withdrawn.
  a_req_reachable :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> |(req_paths & path_up));

  logic last_vc;
  logic [N_PATHS-1:0] last_paths;
  logic [FRAME_FLITS_W-1:0] last_flits;

  always_ff @(posedge clk) begin
    last_vc <= req_vc;
    last_paths <= req_paths;
    last_flits <= req_flits;
  end

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_valid && !req_ready |=>
                   (req_valid && (req_vc == last_vc) && (req_paths == last_paths) &&
                    (req_flits == last_flits)) || !(|(last_paths & path_up)));

  a_req_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(req_valid));

  for (genvar p = 0; p < N_PATHS; p++) begin : g_path
    a_stream_granted :
    assert property (@(posedge clk) disable iff (!rst_n) s_valid[p] |-> busy[p]);

    qh_hs_chk #(
        .WIDTH(FLIT_W + 3)
    ) u_stream_hs (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (s_valid[p]),
        .ready  (s_ready[p]),
        .payload({s_data[p], s_sop[p], s_eop[p], s_vc[p]})
    );
  end

  // One data flit per path and cycle, so at most one charge per buffer
  a_one_lane_per_path :
  assert property (@(posedge clk) disable iff (!rst_n) tx_mode == 2'd2 |-> $onehot0(send_data));

  // The grouping changes only after the markers, or back to one link on a peer restart
  a_mode_by_marker :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      tx_mode
  ) |-> $past(
      mode_state
  ) == 2'd2 || $past(
      |restart
  ));

  a_no_grant_while_changing :
  assert property (@(posedge clk) disable iff (!rst_n) mode_state != 2'd0 |-> !req_ready);

  for (genvar l = 0; l < N_LINKS; l++) begin : g_link
    logic [N_VCS-1:0] seen;
    logic [N_VCS-1:0][RXBUF_PTR_W-1:0] last_addr;

    qh_hs_chk #(
        .WIDTH(FLIT_W + 4)
    ) u_tx_hs (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (link_tx_valid[l]),
        .ready  (link_tx_ready[l]),
        .payload({link_tx_data[l], link_tx_sop[l], link_tx_eop[l], link_tx_vc[l], link_tx_ctrl[l]})
    );

    a_tx_quiet_in_reset :
    assert property (@(posedge clk) !rst_n |-> !link_tx_valid[l]);

    a_down_after_reset :
    assert property (@(posedge clk) !rst_n |=> !link_up[l]);

    a_data_when_up :
    assert property (@(posedge clk) disable iff (!rst_n) send_data[l] |-> link_up[l]);

    // A flit goes only with the credit of its own lane that it is charged (35 for the first flit
    // of the frame on the lane, none up to its 35th)
    a_data_has_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
                     send_data[l] |->
                     credit_left[l][lane_vc[l]] >= CREDIT_W'(charge_amount[l]));

    a_deskew_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) !overflow[l]);

    // Marker lane in the new grouping
    qh_ctrl_flit_t tx_ctrl_flit;
    assign tx_ctrl_flit = qh_ctrl_flit_t'(link_tx_data[l]);

    a_marker_lane :
    assert property (@(posedge clk) disable iff (!rst_n)
                     link_tx_valid[l] && link_tx_ctrl[l] && tx_ctrl_flit.kind == CTRL_MARKER |->
                     tx_ctrl_flit.lane == (2'(l) & 2'((1 << tx_ctrl_flit.mode) - 1)));

    a_marker_while_draining :
    assert property (@(posedge clk) disable iff (!rst_n)
                     marker_sent[l] |-> mode_state == 2'd2 && !send_data[l]);

    // Consecutive buffer addresses within each VC
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        seen <= '0;
      end else if (wr_valid[l]) begin
        seen[wr_vc[l]] <= 1'b1;
        last_addr[wr_vc[l]] <= wr_addr[l];
      end
    end

    a_addr_consecutive :
    assert property (@(posedge clk) disable iff (!rst_n)
                     wr_valid[l] && seen[wr_vc[l]] |->
                     wr_addr[l] == RXBUF_PTR_W'(last_addr[wr_vc[l]] + 1'b1));

    a_first_opens_share :
    assert property (@(posedge clk) disable iff (!rst_n)
                     wr_valid[l] && !seen[wr_vc[l]] |-> wr_first[l]);

    // Credit the peer has spent since the last restart, a frame costing FRAME_CREDIT_MIN at its
    // start and one for every flit past that many
    logic [N_VCS-1:0][CREDIT_W-1:0] received;
    logic [N_VCS-1:0][CHARGE_W:0] frame_pos;

    always_ff @(posedge clk) begin
      if (!rst_n || frame_restart[l]) begin
        received  <= '0;
        frame_pos <= '0;
      end else if (frame_in_valid[l]) begin
        if (frame_in_first[l]) begin
          received[frame_in_vc[l]]  <= received[frame_in_vc[l]] + CREDIT_W'(FRAME_CREDIT_MIN);
          frame_pos[frame_in_vc[l]] <= (CHARGE_W + 1)'(1);
        end else if (frame_pos[frame_in_vc[l]] >= (CHARGE_W + 1)'(FRAME_CREDIT_MIN)) begin
          received[frame_in_vc[l]] <= received[frame_in_vc[l]] + 1'b1;
        end else begin
          frame_pos[frame_in_vc[l]] <= frame_pos[frame_in_vc[l]] + 1'b1;
        end
      end
    end

    for (genvar v = 0; v < N_VCS; v++) begin : g_vc
      a_no_overrun :
      assert property (@(posedge clk) disable iff (!rst_n)
                       frame_in_valid[l] && frame_in_vc[l] == 1'(v) |->
                       occupancy[l][v] < (RXBUF_PTR_W + 1)'(RXBUF_FLITS));

      // What the peer may still spend is never more than the free space, because no flit costs
      // less than nothing and a start of frame costs more than one flit
      a_credit_within_space :
      assert property (@(posedge clk) disable iff (!rst_n)
                       CREDIT_W'(avail[l][v] - received[v]) <=
                       CREDIT_W'(RXBUF_FLITS) - CREDIT_W'(occupancy[l][v]));

      a_occupancy_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
                       occupancy[l][v] <= (RXBUF_PTR_W + 1)'(RXBUF_FLITS));

      a_free_held :
      assert property (@(posedge clk) disable iff (!rst_n)
                       free_valid[l] && free_vc[l] == 1'(v) |->
                       (RXBUF_PTR_W + 1)'(free_flits[l]) <= occupancy[l][v]);

      // The floor keeps a lane's shares and a buffer's frame records within their 16 places
      a_share_room :
      assert property (@(posedge clk) disable iff (!rst_n)
                       wr_valid[l] && wr_first[l] && wr_vc[l] == 1'(v) |->
                       RXBUF_RECORD_W'(share_tail[l*N_VCS+v] - share_head[l*N_VCS+v]) !=
                       '1);

      a_share_order :
      assert property (@(posedge clk) disable iff (!rst_n)
                       !share_freed[l*N_VCS+v][share_tail[l*N_VCS+v]]);

      a_record_room :
      assert property (@(posedge clk) disable iff (!rst_n)
                       RXBUF_RECORD_W'(rec_tail[l*N_VCS+v] - rec_head[l*N_VCS+v]) != '1);

      a_free_has_record :
      assert property (@(posedge clk) disable iff (!rst_n)
                       buf_free_valid && buf_free_buf == RXBUF_ID_W'(l * N_VCS + v) |->
                       rec_tail[l*N_VCS+v] != rec_head[l*N_VCS+v]);
    end
  end

endmodule

bind qh_link qh_link_chk u_link_chk (
    .clk(clk),
    .rst_n(rst_n),
    .link_tx_valid(link_tx_valid),
    .link_tx_ready(link_tx_ready),
    .link_tx_data(link_tx_data),
    .link_tx_sop(link_tx_sop),
    .link_tx_eop(link_tx_eop),
    .link_tx_vc(link_tx_vc),
    .link_tx_ctrl(link_tx_ctrl),
    .link_up(link_up),
    .req_valid(path.req_valid),
    .req_ready(path.req_ready),
    .req_vc(path.req_vc),
    .req_paths(path.req_paths),
    .req_flits(path.req_flits),
    .gnt_path(path.gnt_path),
    .path_up(path.path_up),
    .busy(u_grant.busy),
    .full(u_grant.full),
    .s_valid(path.s_valid),
    .s_ready(path.s_ready),
    .s_data(path.s_data),
    .s_sop(path.s_sop),
    .s_eop(path.s_eop),
    .s_vc(path.s_vc),
    .send_data(send_data),
    .lane_vc(lane_vc),
    .charge_amount(charge_amount),
    .tx_mode(tx_mode),
    .mode_state(mode_state),
    .marker_sent(marker_sent),
    .restart(restart),
    .frame_restart(restart_q),
    .regroup(regroup),
    .overflow(overflow),
    .credit_left({
      g_port[3].u_port.credit_left,
      g_port[2].u_port.credit_left,
      g_port[1].u_port.credit_left,
      g_port[0].u_port.credit_left
    }),
    .occupancy(occ),
    .frame_in_valid(ds_valid),
    .frame_in_vc(ds_vc),
    .frame_in_first(ds_first),
    .avail(avail),
    .wr_valid(wr_valid),
    .wr_first(wr_first),
    .wr_vc(wr_vc),
    .wr_addr(wr_addr),
    .free_valid(lane_free_valid),
    .free_vc(lane_free_vc),
    .free_flits(lane_free_flits),
    .rec_head(u_order.rec_head),
    .rec_tail(u_order.rec_tail),
    .share_head(u_order.share_head),
    .share_tail(u_order.share_tail),
    .share_freed(u_order.share_freed),
    .buf_free_valid(rxbuf.free_valid),
    .buf_free_buf(rxbuf.free_buf)
);
