// Stages 1 and 2 of qh_reseq. Stage 1 applies the operation to the entry read in stage 0, with the
// write of the operation just ahead taken from a bypass register, and rotates the placed maps to
// their cumulative points. Stage 2 finds the first holes, moves the points, clears the passed bits
// and writes the entry back.
module qh_reseq_apply
  import qh_pkg::*;
  import qh_reseq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Operation picked in stage 0
    input reseq_step_e                 s0_op,
    input logic        [CTX_IDX_W-1:0] s0_idx,
    input op_req_t                     s0_req,

    // Entry read in stage 0
    input rcv_state_t  state_rd,
    input qh_ctx_win_t win_rd,
    input rsp_win_t    rwin_rd,
    input owed_t       owed_rd,

    // Marks kept aside by the builder, records held and busy refusals
    input logic [N_PATHS-1:0] late_marks,
    input logic [ HELD_W-1:0] pool_held,
    input logic               s1_busy_refused,
    input logic               sent_renew,
    input logic               sent_renew_lost,

    // Stage 1, for the hold of stage 0, the gather and the refusal query
    output reseq_step_e                 s1_op,
    output logic        [CTX_IDX_W-1:0] s1_idx,
    output rcv_state_t                  s1_state,
    output qh_ctx_win_t                 s1_win,
    output logic        [    PSN_W-1:0] s1_pred,
    output logic                        s1_rsp,

    // Stage 2 and its write
    output stage2_t     s2,
    output logic        s2_reserve,
    output logic        s2_we,
    output rcv_state_t  state_wr,
    output qh_ctx_win_t win_wr,
    output rsp_win_t    rwin_wr,
    output owed_t       owed_wr,
    output logic        s2_overflow,
    output owed_t       s1_owed,

    // Check answers
    output logic           chk_resp_valid,
    output qh_chk_result_e chk_resp_result,
    output logic           chk_resp_at_epsn
);

  reseq_step_e                        s2_op;
  logic           [    CTX_IDX_W-1:0] s2_idx;

  // Stage 1: apply the operation
  op_req_t                            s1_req;
  logic                               byp_valid;
  logic           [    CTX_IDX_W-1:0] byp_idx;
  rcv_state_t                         byp_state;
  qh_ctx_win_t                        byp_win;
  rsp_win_t                           byp_rwin;
  owed_t                              byp_owed;

  logic           [        PSN_W-1:0] s1_psn;
  logic                               s1_chain_valid;
  logic                               s1_needs_record;
  logic           [       CONN_W-1:0] s1_sent_conn;
  logic           [        PSN_W-1:0] s1_sent_resp_psn;
  qh_nak_e                            s1_reason;
  logic           [       PATH_W-1:0] s1_path;
  logic                               s1_sent_nak;
  logic                               s1_sent_nak_rsp;
  qh_nak_e                            s1_sent_reason;
  logic           [        PSN_W-1:0] s1_sent_nak_psn;
  logic           [      N_PATHS-1:0] s1_sent_marks;
  logic                               s1_has_record;
  qh_rcv_record_t                     s1_record;
  logic                               s1_refuse;
  qh_nak_e                            s1_refuse_reason;
  logic                               s1_hold;
  logic                               s1_from_resp;
  logic                               s1_closed;
  logic                               s1_after_take;
  /* verilator lint_off UNUSEDSIGNAL */
  fill_entry_t                        s1_fill;
  /* verilator lint_on UNUSEDSIGNAL */

  rsp_win_t                           s1_rwin;
  rcv_state_t                         s1_state_new;
  qh_ctx_win_t                        s1_win_new;
  rsp_win_t                           s1_rwin_new;
  logic           [        PSN_W-1:0] s1_offset;
  logic           [        PSN_W-1:0] s1_pred_offset;
  logic           [        PSN_W-1:0] s1_rsp_offset;
  logic           [        PSN_W-1:0] s1_rsp_pred_offset;
  logic           [        PSN_W-1:0] s1_seq_offset;
  logic                               s1_in_window;
  logic                               s1_seq_received;
  logic                               s1_lost;
  logic                               s1_pool_room;
  logic                               s1_nak_set;
  logic                               s1_sent_match;
  logic           [              7:0] s1_unreported;
  logic           [RSP_UNACKED_W-1:0] s1_rsp_unreported;
  qh_chk_result_e                     s1_result;
  logic                               s1_at_epsn;
  logic           [       WINDOW-1:0] s1_rotated;
  logic           [   RSP_WINDOW-1:0] s1_rsp_rotated;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_op <= STEP_NONE;
    end else begin
      s1_op <= s0_op;
    end
  end

  always_ff @(posedge clk) begin
    s1_idx <= s0_idx;
    s1_req <= s0_req;
  end

  assign s1_psn = s1_req.psn;
  assign s1_pred = s1_req.pred;
  assign s1_chain_valid = s1_req.chain_valid;
  assign s1_needs_record = s1_req.needs_record;
  assign s1_reason = s1_req.reason;
  assign s1_path = s1_req.path;
  assign s1_has_record = s1_req.has_record;
  assign s1_refuse = s1_req.refuse;
  assign s1_refuse_reason = s1_req.refuse_reason;
  assign s1_sent_nak = s1_req.sent_nak;
  assign s1_sent_nak_rsp = s1_req.sent_nak_rsp;
  assign s1_sent_reason = s1_req.sent_reason;
  assign s1_sent_nak_psn = s1_req.sent_nak_psn;
  assign s1_sent_marks = s1_req.sent_marks;
  assign s1_sent_conn = s1_req.sent_conn;
  assign s1_sent_resp_psn = s1_req.sent_resp_psn;
  assign s1_record = s1_req.record;
  assign s1_fill = s1_req.fill;
  assign s1_rsp = s1_req.rsp;
  assign s1_hold = s1_req.hold;
  assign s1_from_resp = s1_req.from_resp;
  assign s1_closed = s1_req.closed;
  assign s1_after_take = s1_req.after_take;

  assign s1_state = (byp_valid && byp_idx == s1_idx) ? byp_state : state_rd;
  assign s1_win = (byp_valid && byp_idx == s1_idx) ? byp_win : win_rd;
  assign s1_rwin = (byp_valid && byp_idx == s1_idx) ? byp_rwin : rwin_rd;
  assign s1_owed = (byp_valid && byp_idx == s1_idx) ? byp_owed : owed_rd;
  assign s1_offset = s1_psn - s1_state.epsn;
  assign s1_pred_offset = s1_pred - s1_state.epsn;
  assign s1_rsp_offset = s1_psn - s1_state.resp_epsn;
  assign s1_rsp_pred_offset = s1_pred - s1_state.resp_epsn;
  assign s1_sent_match = (s1_state.conn == s1_sent_conn);

  // Window of the sequence the operation names
  assign s1_seq_offset = s1_rsp ? s1_rsp_offset : s1_offset;
  assign s1_in_window = !s1_seq_offset[PSN_W-1] &&
      (s1_seq_offset < PSN_W'(s1_rsp ? RSP_WINDOW : WINDOW));
  assign s1_seq_received = s1_rsp ? s1_rwin.received[s1_psn[RSP_WINDOW_W-1:0]] :
      s1_win.received[s1_psn[WINDOW_W-1:0]];

  // PSNs the cumulative points passed after the acknowledgment was read
  always_comb begin
    logic [PSN_W-1:0] ahead;
    logic [PSN_W-1:0] rsp_ahead;
    ahead = s1_state.epsn - s1_psn;
    s1_unreported = (ahead > PSN_W'(255)) ? 8'd255 : ahead[7:0];
    rsp_ahead = s1_state.resp_epsn - s1_sent_resp_psn;
    s1_rsp_unreported = (rsp_ahead > PSN_W'(2 ** RSP_UNACKED_W - 1)) ? '1 :
        rsp_ahead[RSP_UNACKED_W-1:0];
  end

  // A predecessor in the window is lost unless marked or refused. A refused PSN has its placed
  // bit set without its received bit, or was refused for a busy lookup, and its NAK already asked
  // for the one resend it gets. One past the window cannot have been taken, so it is lost too.
  always_comb begin
    if (s1_busy_refused) begin
      s1_lost = 1'b0;
    end else if (s1_rsp) begin
      s1_lost = s1_chain_valid && !s1_rsp_pred_offset[PSN_W-1] && (s1_pred != s1_psn) &&
          ((s1_rsp_pred_offset >= PSN_W'(RSP_WINDOW)) ||
           !(s1_rwin.received[s1_pred[RSP_WINDOW_W-1:0]] ||
             s1_rwin.placed[s1_pred[RSP_WINDOW_W-1:0]]));
    end else begin
      s1_lost = s1_chain_valid && !s1_pred_offset[PSN_W-1] && (s1_pred != s1_psn) &&
          ((s1_pred_offset >= PSN_W'(WINDOW)) ||
           !(s1_win.received[s1_pred[WINDOW_W-1:0]] || s1_win.placed[s1_pred[WINDOW_W-1:0]]));
    end
  end

  // The last free record is kept for the packet at the cumulative point
  always_comb begin
    logic [HELD_W:0] held;
    held = (HELD_W + 1)'(pool_held) + (HELD_W + 1)'(s2_reserve);
    if (s1_seq_offset == '0) s1_pool_room = (held < (HELD_W + 1)'(POOL));
    else s1_pool_room = (held < (HELD_W + 1)'(POOL - 1));
  end

  always_comb begin
    s1_state_new = s1_state;
    s1_win_new = s1_win;
    s1_rwin_new = s1_rwin;
    s1_result = CHK_NEW;
    s1_at_epsn = (s1_seq_offset == '0);

    unique case (s1_op)
      STEP_FILL: begin
        s1_state_new = '0;
        s1_state_new.conn = s1_fill.conn;
        s1_state_new.peer_node = s1_fill.rec.ro.peer_node;
        s1_state_new.peer_conn = s1_fill.rec.ro.peer_conn;
        s1_state_new.sprayed = s1_fill.rec.ro.sprayed;
        s1_state_new.path = s1_fill.rec.ro.path;
        s1_state_new.epsn = s1_fill.rec.rcv.epsn;
        s1_state_new.resp_epsn = s1_fill.rec.rcv.resp_epsn;
        s1_win_new = s1_fill.rec.win;
        s1_rwin_new = '0;
      end

      // A response packet of a closed entry answers WINDOW with at_epsn set, a pair that never
      // comes otherwise, so that qh_rx drops it and counts it for the connection
      STEP_CHECK: begin
        if (s1_rsp && s1_closed) begin
          s1_result  = CHK_WINDOW;
          s1_at_epsn = 1'b1;
        end else if (s1_seq_offset[PSN_W-1]) s1_result = CHK_DUP;
        else if (!s1_in_window) s1_result = CHK_WINDOW;
        else if (s1_seq_received) s1_result = CHK_DUP;
        else if (s1_needs_record && !s1_pool_room) s1_result = CHK_RETRY;

        // Mark a new PSN, or leave a refused one with its refused encoding
        if (s1_rsp && s1_result == CHK_NEW) begin
          s1_rwin_new.received[s1_psn[RSP_WINDOW_W-1:0]] = 1'b1;
          s1_rwin_new.placed[s1_psn[RSP_WINDOW_W-1:0]]   = 1'b0;
        end else if (s1_rsp && s1_result == CHK_RETRY) begin
          s1_rwin_new.placed[s1_psn[RSP_WINDOW_W-1:0]] = 1'b1;
        end else if (s1_result == CHK_NEW) begin
          s1_win_new.received[s1_psn[WINDOW_W-1:0]] = 1'b1;
          s1_win_new.placed[s1_psn[WINDOW_W-1:0]]   = 1'b0;
        end else if (s1_result == CHK_RETRY) begin
          s1_win_new.placed[s1_psn[WINDOW_W-1:0]] = 1'b1;
        end
      end

      // A cleared PSN was refused, and keeps that in its placed bit
      STEP_CLEAR: begin
        if (s1_in_window) begin
          if (s1_rsp) begin
            s1_rwin_new.received[s1_psn[RSP_WINDOW_W-1:0]] = 1'b0;
            s1_rwin_new.placed[s1_psn[RSP_WINDOW_W-1:0]]   = 1'b1;
          end else begin
            s1_win_new.received[s1_psn[WINDOW_W-1:0]] = 1'b0;
            s1_win_new.placed[s1_psn[WINDOW_W-1:0]]   = 1'b1;
          end
        end
      end

      // A send refused by its ring is unmarked and NAKed, as a clear and a NAK would do. A start
      // record with hold leaves its PSN unplaced until qh_resp reports it.
      STEP_PLACED: begin
        if (s1_in_window) begin
          if (s1_refuse) begin
            s1_win_new.received[s1_psn[WINDOW_W-1:0]] = 1'b0;
            s1_win_new.placed[s1_psn[WINDOW_W-1:0]]   = 1'b1;
          end else if (s1_rsp) s1_rwin_new.placed[s1_psn[RSP_WINDOW_W-1:0]] = 1'b1;
          else if (!s1_hold) s1_win_new.placed[s1_psn[WINDOW_W-1:0]] = 1'b1;
        end
      end

      STEP_MARK: s1_state_new.marks[s1_path] = 1'b1;

      // The acknowledgment carried everything up to the PSNs it reported. One built before a
      // refill of its entry reported the old connection and changes nothing.
      STEP_ACKSENT: begin
        if (s1_sent_match) begin
          s1_state_new.unacked = s1_unreported;
          s1_state_new.rsp_unacked = s1_rsp_unreported;
          s1_state_new.marks = (s1_state.marks & ~s1_sent_marks) | late_marks;
        end
      end

      default: ;
    endcase
  end

  // Placed maps seen from the cumulative points, without the refused PSNs
  logic [    WINDOW-1:0] s1_done;
  logic [RSP_WINDOW-1:0] s1_rsp_done;

  assign s1_done = s1_win_new.placed & s1_win_new.received;
  assign s1_rsp_done = s1_rwin_new.placed & s1_rwin_new.received;
  assign s1_rotated = WINDOW'({s1_done, s1_done} >> s1_state.epsn[WINDOW_W-1:0]);
  assign s1_rsp_rotated = RSP_WINDOW'({s1_rsp_done, s1_rsp_done} >>
                                      s1_state.resp_epsn[RSP_WINDOW_W-1:0]);

  // Stage 2: advance the cumulative points and write back
  rcv_state_t                         s2_state;
  qh_ctx_win_t                        s2_win;
  rsp_win_t                           s2_rwin;
  logic           [       WINDOW-1:0] s2_rotated;
  logic           [   RSP_WINDOW-1:0] s2_rsp_rotated;
  qh_chk_result_e                     s2_result;
  logic           [        PSN_W-1:0] s2_psn;
  logic                               s2_nak_set;
  logic                               s2_needs_record;
  logic                               s2_sent_match;
  logic           [       PATH_W-1:0] s2_path;
  logic                               s2_has_record;
  logic                               s2_refuse;
  logic                               s2_at_epsn;
  logic                               s2_rsp;
  logic                               s2_hold;
  logic                               s2_from_resp;
  qh_rcv_record_t                     s2_record;
  logic           [              8:0] s2_span;
  logic           [       WINDOW-1:0] s2_pass_mask;
  logic           [              7:0] s2_unacked;
  logic           [   RSP_SPAN_W-1:0] s2_rsp_span;
  logic           [   RSP_WINDOW-1:0] s2_rsp_pass_mask;
  logic           [RSP_UNACKED_W-1:0] s2_rsp_unacked;
  logic                               s2_nak_rsp;
  logic           [        PSN_W-1:0] s2_nak_psn;
  logic                               s2_after_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_op <= STEP_NONE;
    end else begin
      s2_op <= s1_op;
    end
  end

  always_ff @(posedge clk) begin
    s2_idx <= s1_idx;
    s2_state <= s1_state_new;
    s2_win <= s1_win_new;
    s2_rwin <= s1_rwin_new;
    s2_rotated <= s1_rotated;
    s2_rsp_rotated <= s1_rsp_rotated;
    s2_result <= s1_result;
    s2_psn <= s1_psn;
    s2_nak_set <= s1_nak_set;
    s2_needs_record <= s1_needs_record;
    s2_sent_match <= s1_sent_match;
    s2_path <= s1_path;
    s2_has_record <= s1_has_record;
    s2_refuse <= s1_refuse;
    s2_at_epsn <= s1_at_epsn;
    s2_rsp <= s1_rsp;
    s2_hold <= s1_hold;
    s2_from_resp <= s1_from_resp;
    s2_record <= s1_record;
    s2_nak_rsp <= (s1_op == STEP_CHECK) && s1_rsp;
    s2_nak_psn <= ((s1_op == STEP_CHECK) && (s1_result == CHK_NEW)) ? s1_pred : s1_psn;
    s2_after_take <= s1_after_take;
  end

  // Length of the run of placed PSNs from each cumulative point. The request map of a response
  // operation is unchanged, so its run is empty, and the other way round.
  assign s2_span = s2_rsp ? '0 : first_one_256(~s2_rotated);

  always_comb begin
    s2_rsp_span = RSP_SPAN_W'(RSP_WINDOW);
    for (int i = RSP_WINDOW - 1; i >= 0; i--) begin
      if (!s2_rsp_rotated[i]) s2_rsp_span = RSP_SPAN_W'(i);
    end
    if (!s2_rsp) s2_rsp_span = '0;
  end

  always_comb begin
    logic [2*WINDOW-1:0] run;
    run = {WINDOW'(0), (s2_span == 9'd256) ? {WINDOW{1'b1}} : ((WINDOW'(1) << s2_span) - 1'b1)};
    run = run << s2_state.epsn[WINDOW_W-1:0];
    s2_pass_mask = run[WINDOW-1:0] | run[2*WINDOW-1:WINDOW];
  end

  always_comb begin
    logic [2*RSP_WINDOW-1:0] run;
    run = {
      RSP_WINDOW'(0),
      (s2_rsp_span == RSP_SPAN_W'(RSP_WINDOW)) ? {RSP_WINDOW{1'b1}} :
           ((RSP_WINDOW'(1) << s2_rsp_span) - 1'b1)
    };
    run = run << s2_state.resp_epsn[RSP_WINDOW_W-1:0];
    s2_rsp_pass_mask = run[RSP_WINDOW-1:0] | run[2*RSP_WINDOW-1:RSP_WINDOW];
  end

  always_comb begin
    logic [8:0] total;
    logic [RSP_UNACKED_W:0] rsp_total;
    total = 9'(s2_state.unacked) + s2_span;
    s2_unacked = (total > 9'd255) ? 8'd255 : total[7:0];
    rsp_total = (RSP_UNACKED_W + 1)'(s2_state.rsp_unacked) + (RSP_UNACKED_W + 1)'(s2_rsp_span);
    s2_rsp_unacked = rsp_total[RSP_UNACKED_W] ? '1 : rsp_total[RSP_UNACKED_W-1:0];
  end

  // Owed NAKs, of which the head is written into the state word
  /* verilator lint_off UNUSEDSIGNAL */
  owed_head_t s2_head;
  /* verilator lint_on UNUSEDSIGNAL */

  qh_reseq_owed u_owed (
      .clk               (clk),
      .s1_op             (s1_op),
      .s1_result         (s1_result),
      .s1_rsp            (s1_rsp),
      .s1_psn            (s1_psn),
      .s1_pred           (s1_pred),
      .s1_lost           (s1_lost),
      .s1_pred_offset    (s1_pred_offset),
      .s1_rsp_pred_offset(s1_rsp_pred_offset),
      .s1_in_window      (s1_in_window),
      .s1_refuse         (s1_refuse),
      .s1_refuse_reason  (s1_refuse_reason),
      .s1_reason         (s1_reason),
      .s1_sent_match     (s1_sent_match),
      .s1_sent_nak       (s1_sent_nak),
      .s1_sent_nak_rsp   (s1_sent_nak_rsp),
      .s1_sent_reason    (s1_sent_reason),
      .s1_sent_nak_psn   (s1_sent_nak_psn),
      .s1_sent_renew     (sent_renew),
      .s1_sent_renew_lost(sent_renew_lost),
      .s1_epsn           (s1_state.epsn),
      .s1_resp_epsn      (s1_state.resp_epsn),
      .s1_owed           (s1_owed),
      .s1_placed         (s1_win_new.placed),
      .s1_received       (s1_win_new.received),
      .s1_nak_set        (s1_nak_set),
      .s2_op             (s2_op),
      .s2_epsn           (s2_state.epsn),
      .s2_resp_epsn      (s2_state.resp_epsn),
      .s2_span           (s2_span),
      .s2_rsp_span       (s2_rsp_span),
      .s2_head           (s2_head),
      .owed_wr           (owed_wr),
      .s2_overflow       (s2_overflow)
  );

  always_comb begin
    state_wr = s2_state;
    win_wr = s2_win;
    rwin_wr = s2_rwin;
    state_wr.nak = s2_head.valid;
    state_wr.nak_rsp = s2_head.valid && s2_head.rsp;
    state_wr.nak_reason = s2_head.valid ? s2_head.reason : NAK_NONE;
    state_wr.nak_psn = s2_head.valid ? s2_head.psn : '0;
    s2_we = 1'b0;
    unique case (s2_op)
      STEP_FILL, STEP_CLEAR, STEP_NAK, STEP_MARK, STEP_ACKSENT: s2_we = 1'b1;

      // A gather takes the owed NAKs away. It was read without the write of the operation just
      // ahead of it, which it finds in the bypass register now.
      STEP_GATHER: begin
        s2_we = 1'b1;
        if (byp_valid && byp_idx == s2_idx) begin
          state_wr = byp_state;
          win_wr   = byp_win;
          rwin_wr  = byp_rwin;
        end
        state_wr.nak = 1'b0;
        state_wr.nak_rsp = 1'b0;
        state_wr.nak_reason = NAK_NONE;
        state_wr.nak_psn = '0;
      end
      STEP_CHECK: s2_we = (s2_result == CHK_NEW) || (s2_result == CHK_RETRY) || s2_nak_set;
      STEP_PLACED: begin
        s2_we = 1'b1;
        if (s2_span != '0) begin
          state_wr.epsn = s2_state.epsn + PSN_W'(s2_span);
          state_wr.unacked = s2_unacked;
          win_wr.received = s2_win.received & ~s2_pass_mask;
          win_wr.placed = s2_win.placed & ~s2_pass_mask;
        end
        if (s2_rsp_span != '0) begin
          state_wr.resp_epsn = s2_state.resp_epsn + PSN_W'(s2_rsp_span);
          state_wr.rsp_unacked = s2_rsp_unacked;
          rwin_wr.received = s2_rwin.received & ~s2_rsp_pass_mask;
          rwin_wr.placed = s2_rwin.placed & ~s2_rsp_pass_mask;
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      byp_valid <= 1'b0;
    end else begin
      byp_valid <= s2_we;
    end
  end

  always_ff @(posedge clk) begin
    byp_idx   <= s2_idx;
    byp_state <= state_wr;
    byp_win   <= win_wr;
    byp_rwin  <= rwin_wr;
    byp_owed  <= owed_wr;
  end

  // Records parked plus record packets marked but not yet placed or cleared
  assign s2_reserve = (s2_op == STEP_CHECK) && (s2_result == CHK_NEW) && s2_needs_record;

  // Stage 2 as the builder and the pool see it
  assign s2 = '{
          op: s2_op,
          idx: s2_idx,
          state: s2_state,
          psn: s2_psn,
          result: s2_result,
          nak_set: s2_nak_set,
          needs_record: s2_needs_record,
          sent_match: s2_sent_match,
          path: s2_path,
          has_record: s2_has_record,
          refuse: s2_refuse,
          rsp: s2_rsp,
          hold: s2_hold,
          from_resp: s2_from_resp,
          record: s2_record,
          span: s2_span,
          rsp_span: s2_rsp_span,
          unacked: s2_unacked,
          rsp_unacked: s2_rsp_unacked,
          nak_rsp: s2_nak_rsp,
          nak_psn: s2_nak_psn,
          after_take: s2_after_take
      };

  // Check answers, in request order
  logic           chk_resp_valid_q;
  qh_chk_result_e chk_resp_result_q;
  logic           chk_resp_at_epsn_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chk_resp_valid_q <= 1'b0;
    end else begin
      chk_resp_valid_q <= (s2_op == STEP_CHECK);
    end
  end

  always_ff @(posedge clk) begin
    chk_resp_result_q  <= s2_result;
    chk_resp_at_epsn_q <= s2_at_epsn;
  end

  assign chk_resp_valid   = chk_resp_valid_q;
  assign chk_resp_result  = chk_resp_result_q;
  assign chk_resp_at_epsn = chk_resp_at_epsn_q;

endmodule
