// Receive windows per cached context, one of 256 request PSNs and one of 32 response PSNs.
// Checks, marks, clears and placed reports of either sequence share one three-stage pipeline over
// the window RAMs: stage 0 reads, stage 1 applies the operation and rotates the placed maps to
// their cumulative points, stage 2 finds the first holes, advances the points, clears the passed
// bits and writes back. An operation on the entry that is in stage 1 waits a cycle; stage 2 writes
// reach the next read through a bypass register. Stage 3 releases the pin of a placed packet, or
// keeps it while an acknowledgment is due for the end of a response. Acknowledgments are coalesced
// per entry by count and by a scanning timer, and records parked in qh_reseq_pool are released in
// PSN order.
module qh_reseq
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input qh_cfg_t cfg,

           qh_reseq_if.reseq    chk,
           qh_placed_if.reseq   placed,
           qh_ctx_fill_if.reseq fill,
           qh_ctx_pin_if.holder pin,
           qh_ackreq_if.reseq   ackreq,
           qh_cqe_if.producer   cqe,
           qh_rstart_if.reseq   rstart,
           qh_rdone_if.reseq    rdone,
    output qh_events_t          ev
);

  localparam int unsigned POOL = 64;
  localparam int unsigned SIDE_DEPTH = 8;
  localparam int unsigned RSP_WINDOW_W = 5;
  localparam int unsigned RSP_SPAN_W = 6;
  localparam int unsigned RSP_UNACKED_W = 6;
  localparam int unsigned RSP_ACK_COUNT_MAX = 16;
  localparam int unsigned HELD_W = 7;
  localparam int unsigned BUSY_NAK_DEPTH = 4;

  typedef enum logic [3:0] {
    STEP_NONE,
    STEP_GATHER,
    STEP_FILL,
    STEP_CLEAR,
    STEP_REACK,
    STEP_NAK,
    STEP_MARK,
    STEP_ACKSENT,
    STEP_PLACED,
    STEP_CHECK
  } reseq_step_e;

  // Per-entry state, kept twice: once for the pipeline and once for the acknowledgment builder
  typedef struct packed {
    logic [CONN_W-1:0]        conn;
    logic [NODE_W-1:0]        peer_node;
    logic [CONN_W-1:0]        peer_conn;
    logic                     sprayed;
    logic [PATH_W-1:0]        path;
    logic [PSN_W-1:0]         epsn;
    logic [7:0]               unacked;
    logic [PSN_W-1:0]         resp_epsn;
    logic [RSP_UNACKED_W-1:0] rsp_unacked;
    logic [N_PATHS-1:0]       marks;
    logic                     nak;
    logic                     nak_rsp;
    qh_nak_e                  nak_reason;
    logic [PSN_W-1:0]         nak_psn;
  } rcv_state_t;

  // Response window, never written to the context record
  typedef struct packed {
    logic [RSP_WINDOW-1:0] placed;
    logic [RSP_WINDOW-1:0] received;
  } rsp_win_t;

  typedef struct packed {
    logic [CTX_IDX_W-1:0] idx;
    logic [CONN_W-1:0]    conn;
    qh_ctx_rec_t          rec;
  } fill_entry_t;

  typedef struct packed {
    logic [CTX_IDX_W-1:0] idx;
    logic [PSN_W-1:0]     psn;
    qh_nak_e              reason;
    logic [PATH_W-1:0]    path;
    logic                 record;
    logic                 rsp_seq;
  } side_t;

  // What an acknowledgment reported, so that only that is cleared once it has gone
  typedef struct packed {
    logic [CTX_IDX_W-1:0] idx;
    logic [CONN_W-1:0]    conn;
    logic [PSN_W-1:0]     psn;
    logic [PSN_W-1:0]     resp_psn;
    logic                 nak;
    logic [N_PATHS-1:0]   marks;
  } sent_t;

  typedef struct packed {
    logic [CONN_W-1:0] conn;
    logic [NODE_W-1:0] peer_node;
    logic [CONN_W-1:0] peer_conn;
    logic [PATH_W-1:0] path;
    logic [PSN_W-1:0]  psn;
    logic              rsp;
  } busy_nak_t;

  // ---------------------------------------------------------------------------
  // Side queues for requests that come without a ready
  // ---------------------------------------------------------------------------

  logic                                   fill_q_valid;
  logic                                   fill_q_ready;
  fill_entry_t                            fill_q;

  // One entry layout serves every side queue, and each uses only some of its fields
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                   clear_q_valid;
  logic                                   clear_q_ready;
  side_t                                  clear_q;
  logic                                   reack_q_valid;
  logic                                   reack_q_ready;
  side_t                                  reack_q;
  logic                                   nak_q_valid;
  logic                                   nak_q_ready;
  side_t                                  nak_q;
  logic                                   mark_q_valid;
  logic                                   mark_q_ready;
  side_t                                  mark_q;
  logic                                   acksent_q_valid;
  logic                                   acksent_q_ready;
  sent_t                                  acksent_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   acksent_push;
  sent_t                                  acksent_in;

  // Read only by the bound checker, apart from the ack-sent room
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [                     5:0] side_room;
  logic                                   adv_room;
  logic                                   park_drop;
  logic        [                     1:0] fifo_level_1;
  logic        [$clog2(SIDE_DEPTH+1)-1:0] fifo_level_2;
  logic        [$clog2(SIDE_DEPTH+1)-1:0] fifo_level_3;
  logic        [$clog2(SIDE_DEPTH+1)-1:0] fifo_level_4;
  logic        [$clog2(SIDE_DEPTH+1)-1:0] fifo_level_5;
  logic        [$clog2(SIDE_DEPTH+1)-1:0] fifo_level_6;
  /* verilator lint_on UNUSEDSIGNAL */

  qh_fifo #(
      .WIDTH($bits(fill_entry_t)),
      .DEPTH(2)
  ) u_fill_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fill.fill_valid),
      .in_ready (side_room[0]),
      .in_data  ({fill.fill_idx, fill.fill_conn, fill.fill_rec}),
      .out_valid(fill_q_valid),
      .out_ready(fill_q_ready),
      .out_data (fill_q),
      .count    (fifo_level_1)
  );

  qh_fifo #(
      .WIDTH($bits(side_t)),
      .DEPTH(SIDE_DEPTH)
  ) u_clear_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (chk.clr_valid),
      .in_ready (side_room[1]),
      .in_data  ({chk.clr_idx, chk.clr_psn, NAK_NONE, PATH_W'(0), chk.clr_record, chk.clr_rsp_seq}),
      .out_valid(clear_q_valid),
      .out_ready(clear_q_ready),
      .out_data (clear_q),
      .count    (fifo_level_2)
  );

  qh_fifo #(
      .WIDTH($bits(side_t)),
      .DEPTH(SIDE_DEPTH)
  ) u_reack_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (chk.reack_valid),
      .in_ready (side_room[2]),
      .in_data  ({chk.reack_idx, PSN_W'(0), NAK_NONE, PATH_W'(0), 1'b0, 1'b0}),
      .out_valid(reack_q_valid),
      .out_ready(reack_q_ready),
      .out_data (reack_q),
      .count    (fifo_level_3)
  );

  qh_fifo #(
      .WIDTH($bits(side_t)),
      .DEPTH(SIDE_DEPTH)
  ) u_nak_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (chk.nak_valid),
      .in_ready (side_room[3]),
      .in_data  ({chk.nak_idx, chk.nak_psn, chk.nak_reason, PATH_W'(0), 1'b0, 1'b0}),
      .out_valid(nak_q_valid),
      .out_ready(nak_q_ready),
      .out_data (nak_q),
      .count    (fifo_level_4)
  );

  qh_fifo #(
      .WIDTH($bits(side_t)),
      .DEPTH(SIDE_DEPTH)
  ) u_mark_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (chk.mark_valid),
      .in_ready (side_room[4]),
      .in_data  ({chk.mark_idx, PSN_W'(0), NAK_NONE, chk.mark_path, 1'b0, 1'b0}),
      .out_valid(mark_q_valid),
      .out_ready(mark_q_ready),
      .out_data (mark_q),
      .count    (fifo_level_5)
  );

  qh_fifo #(
      .WIDTH($bits(sent_t)),
      .DEPTH(SIDE_DEPTH)
  ) u_acksent_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (acksent_push),
      .in_ready (side_room[5]),
      .in_data  (acksent_in),
      .out_valid(acksent_q_valid),
      .out_ready(acksent_q_ready),
      .out_data (acksent_q),
      .count    (fifo_level_6)
  );

  // ---------------------------------------------------------------------------
  // Stage 0: pick one operation
  // ---------------------------------------------------------------------------

  reseq_step_e                 s0_op;
  logic        [CTX_IDX_W-1:0] s0_idx;
  reseq_step_e                 s1_op;
  logic        [CTX_IDX_W-1:0] s1_idx;
  reseq_step_e                 s2_op;
  logic        [CTX_IDX_W-1:0] s2_idx;

  logic                        s0_from_resp;
  logic                        placed_open;
  logic                        adv_room_ahead;
  logic                        due_release_pending;

  function automatic logic busy_entry(input reseq_step_e op, input logic [CTX_IDX_W-1:0] op_idx,
                                      input logic [CTX_IDX_W-1:0] idx);
    return op != STEP_NONE && op_idx == idx;
  endfunction

  // A placed report may push an advance, and a pin release owed to a response-due bit needs a
  // cycle without one
  assign placed_open = adv_room_ahead && !due_release_pending;

  always_comb begin
    s0_op = STEP_NONE;
    s0_idx = '0;
    s0_from_resp = 1'b0;
    if (fill.gather_valid) begin
      s0_op  = STEP_GATHER;
      s0_idx = fill.gather_idx;
    end else if (fill_q_valid && !busy_entry(s1_op, s1_idx, fill_q.idx)) begin
      s0_op  = STEP_FILL;
      s0_idx = fill_q.idx;
    end else if (clear_q_valid && !busy_entry(s1_op, s1_idx, clear_q.idx)) begin
      s0_op  = STEP_CLEAR;
      s0_idx = clear_q.idx;
    end else if (nak_q_valid && !busy_entry(s1_op, s1_idx, nak_q.idx)) begin
      s0_op  = STEP_NAK;
      s0_idx = nak_q.idx;
    end else if (reack_q_valid && !busy_entry(s1_op, s1_idx, reack_q.idx)) begin
      s0_op  = STEP_REACK;
      s0_idx = reack_q.idx;
    end else if (mark_q_valid && !busy_entry(s1_op, s1_idx, mark_q.idx)) begin
      s0_op  = STEP_MARK;
      s0_idx = mark_q.idx;
    end else if (acksent_q_valid && !busy_entry(s1_op, s1_idx, acksent_q.idx)) begin
      s0_op  = STEP_ACKSENT;
      s0_idx = acksent_q.idx;
    end else if (placed_open && rstart.placed_valid && !busy_entry(
            s1_op, s1_idx, rstart.placed_idx
        )) begin
      s0_op = STEP_PLACED;
      s0_idx = rstart.placed_idx;
      s0_from_resp = 1'b1;
    end else if (placed_open && placed.valid && !busy_entry(s1_op, s1_idx, placed.idx)) begin
      s0_op  = STEP_PLACED;
      s0_idx = placed.idx;
    end else if (chk.chk_valid && !busy_entry(s1_op, s1_idx, chk.chk_idx)) begin
      s0_op  = STEP_CHECK;
      s0_idx = chk.chk_idx;
    end
  end

  assign fill_q_ready = (s0_op == STEP_FILL);
  assign clear_q_ready = (s0_op == STEP_CLEAR);
  assign nak_q_ready = (s0_op == STEP_NAK);
  assign reack_q_ready = (s0_op == STEP_REACK);
  assign mark_q_ready = (s0_op == STEP_MARK);
  assign acksent_q_ready = (s0_op == STEP_ACKSENT);
  assign placed.ready = (s0_op == STEP_PLACED) && !s0_from_resp;
  assign rstart.placed_ready = (s0_op == STEP_PLACED) && s0_from_resp;
  assign chk.chk_ready = (s0_op == STEP_CHECK);

  // ---------------------------------------------------------------------------
  // RAMs
  // ---------------------------------------------------------------------------

  rcv_state_t  state_rd;
  rcv_state_t  state_wr;
  qh_ctx_win_t win_rd;
  qh_ctx_win_t win_wr;
  rsp_win_t    rwin_rd;
  rsp_win_t    rwin_wr;
  logic        s2_we;

  qh_ram_1r1w #(
      .WIDTH($bits(rcv_state_t)),
      .DEPTH(CTX_ENTRIES)
  ) u_state_ram (
      .clk    (clk),
      .rd_en  (s0_op != STEP_NONE),
      .rd_addr(s0_idx),
      .rd_data(state_rd),
      .wr_en  (s2_we),
      .wr_addr(s2_idx),
      .wr_data(state_wr)
  );

  qh_ram_1r1w #(
      .WIDTH($bits(qh_ctx_win_t)),
      .DEPTH(CTX_ENTRIES)
  ) u_window_ram (
      .clk    (clk),
      .rd_en  (s0_op != STEP_NONE),
      .rd_addr(s0_idx),
      .rd_data(win_rd),
      .wr_en  (s2_we),
      .wr_addr(s2_idx),
      .wr_data(win_wr)
  );

  qh_ram_1r1w #(
      .WIDTH($bits(rsp_win_t)),
      .DEPTH(CTX_ENTRIES)
  ) u_rsp_window_ram (
      .clk    (clk),
      .rd_en  (s0_op != STEP_NONE),
      .rd_addr(s0_idx),
      .rd_data(rwin_rd),
      .wr_en  (s2_we),
      .wr_addr(s2_idx),
      .wr_data(rwin_wr)
  );

  // ---------------------------------------------------------------------------
  // Stage 1: apply the operation
  // ---------------------------------------------------------------------------

  logic                               byp_valid;
  logic           [    CTX_IDX_W-1:0] byp_idx;
  rcv_state_t                         byp_state;
  qh_ctx_win_t                        byp_win;
  rsp_win_t                           byp_rwin;

  logic           [        PSN_W-1:0] s1_psn;
  logic           [        PSN_W-1:0] s1_pred;
  logic                               s1_chain_valid;
  logic                               s1_needs_record;
  logic           [       CONN_W-1:0] s1_sent_conn;
  logic           [        PSN_W-1:0] s1_sent_resp_psn;
  qh_nak_e                            s1_reason;
  logic           [       PATH_W-1:0] s1_path;
  logic                               s1_sent_nak;
  logic           [      N_PATHS-1:0] s1_sent_marks;
  logic                               s1_has_record;
  qh_rcv_record_t                     s1_record;
  logic                               s1_refuse;
  qh_nak_e                            s1_refuse_reason;
  logic                               s1_rsp;
  logic                               s1_hold;
  logic                               s1_from_resp;
  logic                               s1_closed;
  /* verilator lint_off UNUSEDSIGNAL */
  fill_entry_t                        s1_fill;
  /* verilator lint_on UNUSEDSIGNAL */

  rcv_state_t                         s1_state;
  qh_ctx_win_t                        s1_win;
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
  logic           [      N_PATHS-1:0] late_marks;
  logic           [       HELD_W-1:0] pool_held;
  logic                               s2_reserve;
  qh_chk_result_e                     s1_result;
  logic                               s1_at_epsn;
  logic           [       WINDOW-1:0] s1_rotated;
  logic           [   RSP_WINDOW-1:0] s1_rsp_rotated;
  logic           [  CTX_ENTRIES-1:0] closed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_op <= STEP_NONE;
    end else begin
      s1_op <= s0_op;
    end
  end

  always_ff @(posedge clk) begin
    s1_idx <= s0_idx;
    s1_psn <= chk.chk_psn;
    s1_reason <= NAK_NONE;
    s1_path <= '0;
    s1_has_record <= placed.has_record && !s0_from_resp;
    s1_refuse <= placed.refuse && !s0_from_resp;
    s1_refuse_reason <= placed.refuse_reason;
    s1_sent_nak <= acksent_q.nak;
    s1_sent_marks <= acksent_q.marks;
    s1_sent_conn <= acksent_q.conn;
    s1_sent_resp_psn <= acksent_q.resp_psn;
    s1_pred <= chk.chk_psn - {{(PSN_W - CHAIN_W) {chk.chk_chain[CHAIN_W-1]}}, chk.chk_chain};
    s1_chain_valid <= chk.chk_chain_valid;
    s1_needs_record <= (s0_op == STEP_CLEAR) ? clear_q.record : chk.chk_record;
    s1_record <= placed.record;
    s1_fill <= fill_q;
    s1_rsp <= chk.chk_rsp_seq;
    s1_hold <= 1'b0;
    s1_from_resp <= s0_from_resp;
    s1_closed <= closed[s0_idx];
    unique case (s0_op)
      STEP_CLEAR: begin
        s1_psn <= clear_q.psn;
        s1_rsp <= clear_q.rsp_seq;
      end
      STEP_NAK: begin
        s1_psn <= nak_q.psn;
        s1_reason <= nak_q.reason;
        s1_rsp <= 1'b0;
      end
      STEP_MARK: begin
        s1_path <= mark_q.path;
        s1_rsp  <= 1'b0;
      end
      STEP_ACKSENT: begin
        s1_psn <= acksent_q.psn;
        s1_rsp <= 1'b0;
      end
      STEP_PLACED: begin
        s1_psn  <= s0_from_resp ? rstart.placed_psn : placed.psn;
        s1_rsp  <= placed.rsp_seq && !s0_from_resp;
        s1_hold <= placed.hold && !s0_from_resp;
      end
      STEP_CHECK: ;
      default: s1_rsp <= 1'b0;
    endcase
  end

  assign s1_state = (byp_valid && byp_idx == s1_idx) ? byp_state : state_rd;
  assign s1_win = (byp_valid && byp_idx == s1_idx) ? byp_win : win_rd;
  assign s1_rwin = (byp_valid && byp_idx == s1_idx) ? byp_rwin : rwin_rd;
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

  // A predecessor in the window is lost unless marked. One past the window cannot have been
  // taken, so it is lost too. The packet itself counts as received.
  always_comb begin
    if (s1_rsp) begin
      s1_lost = s1_chain_valid && !s1_rsp_pred_offset[PSN_W-1] && (s1_pred != s1_psn) &&
          ((s1_rsp_pred_offset >= PSN_W'(RSP_WINDOW)) ||
           !s1_rwin.received[s1_pred[RSP_WINDOW_W-1:0]]);
    end else begin
      s1_lost = s1_chain_valid && !s1_pred_offset[PSN_W-1] && (s1_pred != s1_psn) &&
          ((s1_pred_offset >= PSN_W'(WINDOW)) || !s1_win.received[s1_pred[WINDOW_W-1:0]]);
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
        else if (s1_rsp) s1_rwin_new.received[s1_psn[RSP_WINDOW_W-1:0]] = 1'b1;
        else s1_win_new.received[s1_psn[WINDOW_W-1:0]] = 1'b1;

        // One NAK waits per entry, and a later one is dropped
        if (!s1_state.nak && (s1_result == CHK_RETRY)) begin
          s1_state_new.nak = 1'b1;
          s1_state_new.nak_rsp = s1_rsp;
          s1_state_new.nak_reason = NAK_RETRY_LATER;
          s1_state_new.nak_psn = s1_psn;
        end else if (!s1_state.nak && (s1_result == CHK_NEW) && s1_lost) begin
          s1_state_new.nak = 1'b1;
          s1_state_new.nak_rsp = s1_rsp;
          s1_state_new.nak_reason = NAK_LOST;
          s1_state_new.nak_psn = s1_pred;
        end
      end

      STEP_CLEAR: begin
        if (s1_in_window) begin
          if (s1_rsp) s1_rwin_new.received[s1_psn[RSP_WINDOW_W-1:0]] = 1'b0;
          else s1_win_new.received[s1_psn[WINDOW_W-1:0]] = 1'b0;
        end
      end

      // A send refused by its ring is unmarked and NAKed, as a clear and a NAK would do. A start
      // record with hold leaves its PSN unplaced until qh_resp reports it.
      STEP_PLACED: begin
        if (s1_in_window) begin
          if (s1_refuse) s1_win_new.received[s1_psn[WINDOW_W-1:0]] = 1'b0;
          else if (s1_rsp) s1_rwin_new.placed[s1_psn[RSP_WINDOW_W-1:0]] = 1'b1;
          else if (!s1_hold) s1_win_new.placed[s1_psn[WINDOW_W-1:0]] = 1'b1;
        end
        if (s1_refuse && !s1_state.nak) begin
          s1_state_new.nak = 1'b1;
          s1_state_new.nak_rsp = 1'b0;
          s1_state_new.nak_reason = s1_refuse_reason;
          s1_state_new.nak_psn = s1_psn;
        end
      end

      STEP_NAK: begin
        if (!s1_state.nak) begin
          s1_state_new.nak = 1'b1;
          s1_state_new.nak_rsp = 1'b0;
          s1_state_new.nak_reason = s1_reason;
          s1_state_new.nak_psn = s1_psn;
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
          if (s1_sent_nak) s1_state_new.nak = 1'b0;
        end
      end

      default: ;
    endcase
  end

  assign s1_nak_set = s1_state_new.nak && !s1_state.nak;

  // Placed maps seen from the cumulative points
  assign s1_rotated = WINDOW'({s1_win_new.placed, s1_win_new.placed} >> s1_state.epsn[WINDOW_W-1:0]);
  assign s1_rsp_rotated = RSP_WINDOW'({s1_rwin_new.placed, s1_rwin_new.placed} >>
                                      s1_state.resp_epsn[RSP_WINDOW_W-1:0]);

  // ---------------------------------------------------------------------------
  // Stage 2: advance the cumulative points and write back
  // ---------------------------------------------------------------------------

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
  logic           [RSP_UNACKED_W-1:0] rsp_ack_count;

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
  end

  // Length of the run of placed PSNs from each cumulative point. The request map of a response
  // operation is unchanged, so its run is empty, and the other way round.
  always_comb begin
    s2_span = 9'd256;
    for (int i = WINDOW - 1; i >= 0; i--) begin
      if (!s2_rotated[i]) s2_span = 9'(i);
    end
    if (s2_rsp) s2_span = '0;
  end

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

  // The response window counts against at most 16, so it never closes waiting for the timer
  assign rsp_ack_count = (cfg.ack_count > 8'(RSP_ACK_COUNT_MAX)) ? RSP_UNACKED_W'(RSP_ACK_COUNT_MAX) :
      RSP_UNACKED_W'(cfg.ack_count);

  always_comb begin
    state_wr = s2_state;
    win_wr = s2_win;
    rwin_wr = s2_rwin;
    s2_we = 1'b0;
    unique case (s2_op)
      STEP_FILL, STEP_CLEAR, STEP_NAK, STEP_MARK, STEP_ACKSENT: s2_we = 1'b1;
      STEP_CHECK: s2_we = (s2_result == CHK_NEW) || s2_nak_set;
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
  end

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

  assign chk.chk_resp_valid   = chk_resp_valid_q;
  assign chk.chk_resp_result  = chk_resp_result_q;
  assign chk.chk_resp_at_epsn = chk_resp_at_epsn_q;

  // ---------------------------------------------------------------------------
  // Stage 3: response-due bit and pin release
  // ---------------------------------------------------------------------------

  // A report that moves resp_epsn over the last packet of a response sets the response-due bit
  // and keeps its pin until an acknowledgment built after the bit was set has been taken. The
  // passed records are still parked here, because their release starts a cycle later.
  logic                   s3_placed;
  logic                   s3_rsp_adv;
  logic [  CTX_IDX_W-1:0] s3_idx;
  logic [     CONN_W-1:0] s3_conn;
  logic [            5:0] s3_from;
  logic [ RSP_SPAN_W-1:0] s3_span;
  logic                   s3_last_found;
  logic                   s3_passes_last;
  logic                   s3_keep_pin;
  logic [CTX_ENTRIES-1:0] rsp_due;
  logic                   due_clear;
  logic [  CTX_IDX_W-1:0] due_release_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_placed  <= 1'b0;
      s3_rsp_adv <= 1'b0;
    end else begin
      s3_placed  <= (s2_op == STEP_PLACED) && !s2_from_resp;
      s3_rsp_adv <= (s2_op == STEP_PLACED) && (s2_rsp_span != '0);
    end
  end

  always_ff @(posedge clk) begin
    s3_idx  <= s2_idx;
    s3_conn <= s2_state.conn;
    s3_from <= s2_state.resp_epsn[5:0];
    s3_span <= s2_rsp_span;
  end

  assign s3_passes_last = s3_rsp_adv && s3_last_found;
  assign s3_keep_pin = s3_passes_last && s3_placed && !rsp_due[s3_idx];

  // Pin of each placed packet goes back once it is counted
  logic                 pin_valid_q;
  logic [CTX_IDX_W-1:0] pin_idx_q;
  logic                 s3_release;
  logic                 dirty_q;
  logic [CTX_IDX_W-1:0] dirty_idx_q;

  assign s3_release = s3_placed && !s3_keep_pin;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pin_valid_q <= 1'b0;
      dirty_q <= 1'b0;
      due_release_pending <= 1'b0;
    end else begin
      pin_valid_q <= s3_release || due_release_pending;
      dirty_q <= s2_we && (s2_op != STEP_FILL);
      if (due_clear) due_release_pending <= 1'b1;
      else if (!s3_release) due_release_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    pin_idx_q   <= s3_release ? s3_idx : due_release_idx;
    dirty_idx_q <= s2_idx;
  end

  assign pin.valid = pin_valid_q;
  assign pin.acquire = 1'b0;
  assign pin.is_long = 1'b0;
  assign pin.idx = pin_idx_q;
  assign fill.rcv_dirty = dirty_q;
  assign fill.rcv_dirty_idx = dirty_idx_q;

  // Gather answers two cycles after its request, seeing the write of the stage ahead
  qh_ctx_rcv_t gather_rcv_q;
  qh_ctx_win_t gather_win_q;

  always_ff @(posedge clk) begin
    gather_rcv_q <= '0;
    gather_rcv_q.epsn <= (s2_we && s2_idx == s1_idx) ? state_wr.epsn : s1_state.epsn;
    gather_rcv_q.resp_epsn <= (s2_we && s2_idx == s1_idx) ? state_wr.resp_epsn : s1_state.resp_epsn;
    gather_win_q <= (s2_we && s2_idx == s1_idx) ? win_wr : s1_win;
  end

  assign fill.gather_rcv = gather_rcv_q;
  assign fill.gather_win = gather_win_q;

  // Progress of the response window, for the retransmission timer of qh_rel
  logic                 prog_valid_q;
  logic [CTX_IDX_W-1:0] prog_idx_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prog_valid_q <= 1'b0;
    end else begin
      prog_valid_q <= (s2_op == STEP_PLACED) && (s2_rsp_span != '0);
    end
  end

  always_ff @(posedge clk) begin
    prog_idx_q <= s2_idx;
  end

  assign rdone.prog_valid = prog_valid_q;
  assign rdone.prog_idx   = prog_idx_q;

  // Closed entries drop their response packets
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closed <= '0;
    end else begin
      if (rdone.close_valid) closed[rdone.close_idx] <= 1'b1;
      if (s1_op == STEP_FILL) closed[s1_idx] <= s1_fill.rec.snd.error;
    end
  end

  // ---------------------------------------------------------------------------
  // Acknowledgment flags, count and timer
  // ---------------------------------------------------------------------------

  logic [CTX_ENTRIES-1:0] ack_flag;
  logic [CTX_ENTRIES-1:0] waiting;
  logic [           15:0] now;
  logic [  CTX_IDX_W-1:0] scan_idx;
  logic [           15:0] scan_start;
  logic                   arm;
  logic                   raise;
  logic                   timer_fire;
  logic [  CTX_IDX_W-1:0] scan_idx_q;

  always_comb begin
    arm   = 1'b0;
    raise = 1'b0;
    unique case (s2_op)
      STEP_PLACED: begin
        if (s2_span != '0) begin
          if (s2_unacked >= cfg.ack_count) raise = 1'b1;
          else arm = 1'b1;
        end
        if (s2_rsp_span != '0) begin
          if (s2_rsp_unacked >= rsp_ack_count) raise = 1'b1;
          else arm = 1'b1;
        end
        if (s2_nak_set) raise = 1'b1;
      end
      STEP_REACK, STEP_NAK: raise = 1'b1;
      STEP_CHECK: raise = s2_nak_set;

      // A mark waits for the next acknowledgment, but no longer than the timer
      STEP_MARK: arm = 1'b1;

      // Whatever came after the acknowledgment was read goes out in the next one. A NAK raises
      // it at once, and progress and marks wait for the count or the timer as usual.
      STEP_ACKSENT: begin
        if (s2_sent_match) begin
          arm = (state_wr.unacked != '0) || (state_wr.rsp_unacked != '0) || (state_wr.marks != '0);
          raise = state_wr.nak || ((state_wr.unacked != '0) && (state_wr.unacked >= cfg.ack_count)) ||
              ((state_wr.rsp_unacked != '0) && (state_wr.rsp_unacked >= rsp_ack_count));
        end
      end
      default: ;
    endcase
  end

  qh_ram_1r1w #(
      .WIDTH(16),
      .DEPTH(CTX_ENTRIES)
  ) u_timer_ram (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(scan_idx),
      .rd_data(scan_start),
      .wr_en  (arm && !waiting[s2_idx]),
      .wr_addr(s2_idx),
      .wr_data(now)
  );

  assign timer_fire = waiting[scan_idx_q] && ((now - scan_start) >= cfg.ack_timer) &&
      !(arm && s2_idx == scan_idx_q);

  // Builder
  logic                                      build_valid;
  logic                                      build_direct;
  logic                                      build_ok;
  logic                                      busy_turn;
  logic                                      busy_go;
  logic                                      busy_q_valid;
  busy_nak_t                                 busy_q;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                      busy_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [$clog2(BUSY_NAK_DEPTH+1)-1:0] busy_count;
  logic       [               CTX_IDX_W-1:0] build_idx;
  logic                                      build_pick_valid;
  logic       [               CTX_IDX_W-1:0] build_pick;
  logic                                      build_read;
  logic                                      build_ready;
  rcv_state_t                                build_state;
  logic       [               CTX_IDX_W-1:0] build_last;
  logic                                      build_due;
  logic                                      due_renew;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_flag <= '0;
      waiting <= '0;
      now <= '0;
      scan_idx <= '0;
      scan_idx_q <= '0;
    end else begin
      now <= now + 1'b1;
      scan_idx <= scan_idx + 1'b1;
      scan_idx_q <= scan_idx;

      if (timer_fire) begin
        waiting[scan_idx_q]  <= 1'b0;
        ack_flag[scan_idx_q] <= 1'b1;
      end
      if (build_read) ack_flag[build_pick] <= 1'b0;
      if (s2_op == STEP_ACKSENT && s2_sent_match && state_wr.unacked == '0 &&
          state_wr.rsp_unacked == '0)
        waiting[s2_idx] <= 1'b0;
      if (arm) waiting[s2_idx] <= 1'b1;
      if (raise) begin
        ack_flag[s2_idx] <= 1'b1;
        waiting[s2_idx]  <= 1'b0;
      end
      if (s3_passes_last) ack_flag[s3_idx] <= 1'b1;
      if (s2_op == STEP_FILL) begin
        ack_flag[s2_idx] <= 1'b0;
        waiting[s2_idx]  <= 1'b0;
      end
    end
  end

  // Round-robin pick among flagged entries
  always_comb begin
    logic [CTX_ENTRIES-1:0] masked;
    masked = CTX_ENTRIES'({ack_flag, ack_flag} >> (build_last + 1'b1));
    build_pick_valid = 1'b0;
    build_pick = '0;
    for (int i = CTX_ENTRIES - 1; i >= 0; i--) begin
      if (masked[i]) begin
        build_pick_valid = 1'b1;
        build_pick = CTX_IDX_W'(i) + build_last + 1'b1;
      end
    end
  end

  // One acknowledgment is read at a time, and the ack-sent queue keeps room for it. A new one is
  // read only after the update of the last one has landed, so that one NAK or mark is never
  // reported twice. An entry with a fill on its way is not read, because the state would be
  // that of the connection leaving.
  assign build_ok = build_pick_valid && !build_valid && !build_ready && !acksent_q_valid &&
      !acksent_push && s1_op != STEP_ACKSENT && s2_op != STEP_ACKSENT && side_room[5] &&
      !due_release_pending &&
      !(fill_q_valid && fill_q.idx == build_pick) &&
      !(s1_op == STEP_FILL && s1_idx == build_pick) &&
      !(s2_op == STEP_FILL && s2_idx == build_pick);

  // Busy NAKs and built acknowledgments take turns
  assign busy_go = busy_q_valid && !build_valid && !build_ready && (busy_turn || !build_ok);
  assign build_read = build_ok && !busy_go;

  // A mark on a path that the acknowledgment in flight already reports would be cleared with it,
  // so it is kept aside until the report is applied. The read returns the old word when a mark is
  // written in the same cycle, so such a mark counts as late too.
  logic pending_apply;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_apply <= 1'b0;
      late_marks <= '0;
    end else begin
      if (build_read) pending_apply <= 1'b1;
      else if (s1_op == STEP_ACKSENT) pending_apply <= 1'b0;

      if (s1_op == STEP_ACKSENT) begin
        late_marks <= '0;
      end else if ((s2_op == STEP_MARK) && ((pending_apply && (s2_idx == build_idx)) ||
                                            (build_read && (s2_idx == build_pick)))) begin
        late_marks <= late_marks | (N_PATHS'(1) << s2_path);
      end
    end
  end

  // The response-due bit is cleared by an acknowledgment read while it was set, unless another
  // response was passed after the read. Its kept pin then goes back.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_due   <= '0;
      build_due <= 1'b0;
      due_renew <= 1'b0;
    end else begin
      if (build_read) begin
        build_due <= rsp_due[build_pick];
        due_renew <= s3_passes_last && (s3_idx == build_pick);
      end else if (s3_passes_last && (s3_idx == build_idx)) begin
        due_renew <= 1'b1;
      end
      if (due_clear) rsp_due[build_idx] <= 1'b0;
      if (s3_keep_pin) rsp_due[s3_idx] <= 1'b1;
    end
  end

  assign due_clear = acksent_push && build_due && !due_renew &&
      !(s3_passes_last && (s3_idx == build_idx));

  always_ff @(posedge clk) begin
    if (due_clear) due_release_idx <= build_idx;
  end

  qh_fifo #(
      .WIDTH($bits(busy_nak_t)),
      .DEPTH(BUSY_NAK_DEPTH)
  ) u_busy_nak_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(chk.busy_nak_valid),
      .in_ready(busy_in_ready),
      .in_data({
        chk.busy_nak_conn,
        chk.busy_nak_peer_node,
        chk.busy_nak_peer_conn,
        chk.busy_nak_path,
        chk.busy_nak_psn,
        chk.busy_nak_rsp
      }),
      .out_valid(busy_q_valid),
      .out_ready(busy_go),
      .out_data(busy_q),
      .count(busy_count)
  );

  // Room for two, because qh_rx pushes a cycle after it looked
  assign chk.busy_nak_room = (busy_count <= ($clog2(BUSY_NAK_DEPTH + 1))'(BUSY_NAK_DEPTH - 2));

  qh_ram_1r1w #(
      .WIDTH($bits(rcv_state_t)),
      .DEPTH(CTX_ENTRIES)
  ) u_ack_ram (
      .clk    (clk),
      .rd_en  (build_read),
      .rd_addr(build_pick),
      .rd_data(build_state),
      .wr_en  (s2_we),
      .wr_addr(s2_idx),
      .wr_data(state_wr)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      build_valid <= 1'b0;
      build_ready <= 1'b0;
      build_direct <= 1'b0;
      build_last <= '0;
      busy_turn <= 1'b0;
    end else begin
      if (build_read) begin
        build_ready <= 1'b1;
        build_direct <= 1'b0;
        build_idx <= build_pick;
        build_last <= build_pick;
        busy_turn <= 1'b1;
      end else if (busy_go) begin
        build_valid <= 1'b1;
        build_direct <= 1'b1;
        busy_turn <= 1'b0;
      end else if (build_ready) begin
        build_ready <= 1'b0;
        build_valid <= 1'b1;
      end else if (ackreq.valid && ackreq.ready) begin
        build_valid <= 1'b0;
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  rcv_state_t ack_state_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // A busy NAK has no entry. Its cumulative PSN lies half the PSN space after the NAKed one, which
  // is after the sender's next PSN, so the sender ignores it.
  always_ff @(posedge clk) begin
    if (build_ready) begin
      ack_state_q <= build_state;
    end else if (busy_go) begin
      ack_state_q <= '0;
      ack_state_q.conn <= busy_q.conn;
      ack_state_q.peer_node <= busy_q.peer_node;
      ack_state_q.peer_conn <= busy_q.peer_conn;
      ack_state_q.path <= busy_q.path;
      ack_state_q.epsn <= busy_q.psn ^ PSN_W'(1 << (PSN_W - 1));
      ack_state_q.nak <= 1'b1;
      ack_state_q.nak_rsp <= busy_q.rsp;
      ack_state_q.nak_reason <= NAK_RETRY_LATER;
      ack_state_q.nak_psn <= busy_q.psn;
    end
  end

  assign ackreq.valid = build_valid;
  assign ackreq.conn = ack_state_q.conn;
  assign ackreq.peer_node = ack_state_q.peer_node;
  assign ackreq.peer_conn = ack_state_q.peer_conn;
  assign ackreq.sprayed = ack_state_q.sprayed;
  assign ackreq.path = ack_state_q.path;
  assign ackreq.cum_psn = ack_state_q.epsn;
  assign ackreq.nak = ack_state_q.nak;
  assign ackreq.nak_reason = ack_state_q.nak_reason;
  assign ackreq.nak_psn = ack_state_q.nak_psn;
  assign ackreq.marks = ack_state_q.marks;
  assign ackreq.rack = !build_direct;
  assign ackreq.resp_epsn = ack_state_q.resp_epsn;
  assign ackreq.nak_rsp = ack_state_q.nak && ack_state_q.nak_rsp;

  assign acksent_push = ackreq.valid && ackreq.ready && !build_direct;
  assign acksent_in = '{
          idx: build_idx,
          conn: ack_state_q.conn,
          psn: ack_state_q.epsn,
          resp_psn: ack_state_q.resp_epsn,
          nak: ack_state_q.nak,
          marks: ack_state_q.marks
      };

  // ---------------------------------------------------------------------------
  // Parked records
  // ---------------------------------------------------------------------------

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ POOL-1:0] pool_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             adv_push;
  logic             s2_parks;
  logic             s2_hold_at_epsn;
  logic             conn_parked;
  logic             park_valid;
  logic             unreserve;
  logic [PSN_W-1:0] adv_from;
  logic [      8:0] adv_span;

  assign s2_parks = s2_has_record && !s2_refuse;
  assign park_valid = (s2_op == STEP_PLACED) && s2_parks;

  // A start record held at the cumulative point leaves as soon as it is parked
  assign s2_hold_at_epsn = s2_hold && s2_parks && (s2_psn == s2_state.epsn);

  // An advance releases records of its connection; it is queued only when some may exist
  assign adv_push = (s2_op == STEP_PLACED) && (conn_parked || s2_parks) &&
      ((s2_span != '0) || (s2_rsp_span != '0) || s2_hold_at_epsn);
  assign adv_from = s2_rsp ? s2_state.resp_epsn : s2_state.epsn;
  assign adv_span = s2_rsp ? 9'(s2_rsp_span) : s2_span;

  // Records parked plus record packets marked but not yet placed or cleared. A response packet
  // counts as a record packet at its check, and gives the count back if it parks nothing.
  assign s2_reserve = (s2_op == STEP_CHECK) && (s2_result == CHK_NEW) && s2_needs_record;
  assign unreserve = ((s2_op == STEP_CLEAR) && s2_needs_record) ||
      ((s2_op == STEP_PLACED) && s2_has_record && s2_refuse) ||
      ((s2_op == STEP_PLACED) && s2_rsp && !s2_has_record && !s2_refuse);

  qh_reseq_pool #(
      .POOL     (POOL),
      .ADV_DEPTH(8)
  ) u_pool (
      .clk           (clk),
      .rst_n         (rst_n),
      .park_valid    (park_valid),
      .park_conn     (s2_state.conn),
      .park_psn      (s2_psn),
      .park_record   (s2_record),
      .park_drop     (park_drop),
      .adv_push      (adv_push),
      .adv_room      (adv_room),
      .adv_room_ahead(adv_room_ahead),
      .adv_idx       (s2_idx),
      .adv_conn      (s2_state.conn),
      .adv_rsp       (s2_rsp),
      .adv_from      (adv_from),
      .adv_span      (adv_span),
      .match_conn    (s2_state.conn),
      .match_any     (conn_parked),
      .last_conn     (s3_conn),
      .last_from     (s3_from),
      .last_span     (s3_span),
      .last_found    (s3_last_found),
      .reserve       (s2_reserve),
      .unreserve     (unreserve),
      .held          (pool_held),
      .occupied      (pool_valid),
      .cqe           (cqe),
      .start_valid   (rstart.start_valid),
      .start_ready   (rstart.start_ready),
      .start_entry   (rstart.start_entry),
      .rec_valid     (rdone.rec_valid),
      .rec_ready     (rdone.rec_ready),
      .rec_idx       (rdone.rec_idx),
      .rec_req_psn   (rdone.rec_req_psn),
      .rec_status    (rdone.rec_status),
      .rec_last      (rdone.rec_last)
  );

  assign ev = '0;

endmodule
