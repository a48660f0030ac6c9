// Checker bound into qh_reseq
module qh_reseq_chk
  import qh_pkg::*;
  import qh_reseq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic fill_valid,
    input logic clr_valid,
    input logic reack_valid,
    input logic nak_valid,
    input qh_nak_e nak_reason,
    input logic mark_valid,
    input logic [5:0] side_room,
    input logic adv_push,
    input logic adv_room,
    input logic park_drop,
    input logic ack_valid,
    input logic ack_ready,
    input logic [PSN_W-1:0] ack_cum_psn,
    input logic [CONN_W-1:0] ack_conn,
    input logic cqe_valid,
    input logic cqe_ready,
    input qh_cqe_t cqe_entry,
    input logic busy_nak_valid,
    input logic busy_nak_ready,
    input logic [6:0] pool_held,
    input logic [63:0] pool_valid,
    input logic ack_direct,
    input logic ack_nak,
    input qh_nak_e ack_nak_reason,
    input logic [PSN_W-1:0] ack_nak_psn,
    input logic [N_PATHS-1:0] ack_marks,
    input logic [N_PATHS-1:0] late_marks,
    input logic pending_apply,
    input logic sent_taken,
    input logic sent_renew,
    input logic start_valid,
    input logic start_ready,
    input logic [RSP_ENTRY_W-1:0] start_entry,
    input logic rec_valid,
    input logic rec_ready,
    input logic [CTX_IDX_W+PSN_W+5-1:0] rec,
    input logic pin_valid,
    input logic due_clear,
    input logic due_release_pending,
    input logic final_push,
    input logic final_room,
    input logic s2_we,
    input rcv_state_t state_wr,
    input qh_ctx_win_t win_wr,
    input rsp_win_t rwin_wr,
    input owed_t owed_wr,
    input reseq_step_e s1_op,
    input logic s1_rsp,
    input logic [PSN_W-1:0] s1_psn,
    input qh_chk_result_e s1_result,
    input qh_ctx_win_t s1_win,
    input rsp_win_t s1_rwin,
    input reseq_step_e s2_op,
    input logic [8:0] s2_span,
    input logic [RSP_SPAN_W-1:0] s2_rsp_span,
    input qh_ctx_win_t s2_win,
    input rsp_win_t s2_rwin,
    input logic [WINDOW-1:0] s2_pass_mask,
    input logic [RSP_WINDOW-1:0] s2_rsp_pass_mask,
    input logic pick_take,
    input logic tree_found,
    input logic [5:0] tree_pick,
    input logic [63:0] cand_q,
    input logic [63:0][8:0] cand_offset_q,
    input logic [CTX_ENTRIES-1:0] ack_waiting,
    input logic [15:0] ack_timer,
    input logic build_read,
    input logic [CTX_IDX_W-1:0] build_pick,
    input logic acksent_push,
    input logic ack_nak_rsp,
    input logic [PSN_W-1:0] ack_resp_psn,
    input logic [CTX_IDX_W-1:0] s2_idx,
    input qh_chk_result_e s2_result,
    input logic s2_nak_set,
    input logic s2_nak_rsp,
    input logic [PSN_W-1:0] s2_nak_psn,
    input logic s2_rsp,
    input logic [PSN_W-1:0] s2_psn,
    input logic s2_sent_match,
    input logic s2_overflow,
    input logic timer_hold,
    input logic [CTX_IDX_W-1:0] hold_idx
);

  qh_hs_chk #(
      .WIDTH(RSP_ENTRY_W)
  ) u_start_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (start_valid),
      .ready  (start_ready),
      .payload(start_entry)
  );

  qh_hs_chk #(
      .WIDTH(CTX_IDX_W + PSN_W + 5)
  ) u_answer_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (rec_valid),
      .ready  (rec_ready),
      .payload(rec)
  );

  // The pin kept for a response-due bit goes back before the next acknowledgment can clear one,
  // and within the few cycles that placed reports already in the pipeline take
  a_due_release_once :
  assert property (@(posedge clk) disable iff (!rst_n) due_clear |-> !due_release_pending);

  a_due_release_sent :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      due_release_pending
  ) |-> ##[1:4] !due_release_pending);

  a_due_release_pin :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(due_release_pending) |-> pin_valid);

  a_fill_room :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> side_room[0]);

  a_clear_room :
  assert property (@(posedge clk) disable iff (!rst_n) clr_valid |-> side_room[1]);

  a_reack_room :
  assert property (@(posedge clk) disable iff (!rst_n) reack_valid |-> side_room[2]);

  a_nak_room :
  assert property (@(posedge clk) disable iff (!rst_n) nak_valid |-> side_room[3]);

  // qh_rx raises only refusal NAKs on its NAK port
  a_nak_port_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
                   nak_valid |-> nak_reason == NAK_RETRY_LATER || nak_reason == NAK_ACCESS);

  // The NAK an entry reports next never names a PSN its window holds as received
  logic [PSN_W-1:0] nak_offset;
  logic [PSN_W-1:0] rsp_nak_offset;

  assign nak_offset = state_wr.nak_psn - state_wr.epsn;
  assign rsp_nak_offset = state_wr.nak_psn - state_wr.resp_epsn;

  a_no_nak_received :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s2_we && state_wr.nak && !state_wr.nak_rsp && nak_offset < PSN_W'(WINDOW) |->
                   !win_wr.received[state_wr.nak_psn[WINDOW_W-1:0]]);

  a_no_rsp_nak_received :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s2_we && state_wr.nak && state_wr.nak_rsp && rsp_nak_offset < PSN_W'(RSP_WINDOW) |->
                   !rwin_wr.received[state_wr.nak_psn[RSP_WINDOW_W-1:0]]);

  // A check marks a PSN only when its received bit is clear, so each PSN is marked once until it
  // is cleared, refused or passed
  a_mark_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s1_op == STEP_CHECK && s1_result == CHK_NEW |->
                   !(s1_rsp ? s1_rwin.received[s1_psn[RSP_WINDOW_W-1:0]] :
                              s1_win.received[s1_psn[WINDOW_W-1:0]]));

  // The cumulative points pass only PSNs that are marked and placed
  a_advance_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s2_op == STEP_PLACED && s2_span != '0 |->
                   (s2_pass_mask & ~(s2_win.received & s2_win.placed)) == '0);

  a_rsp_advance_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s2_op == STEP_PLACED && s2_rsp_span != '0 |->
                   (s2_rsp_pass_mask & ~(s2_rwin.received & s2_rwin.placed)) == '0);

  // No owed NAK names a PSN the window holds as received, and no PSN is owed twice
  logic owed_received;
  logic owed_twice;

  always_comb begin
    owed_received = 1'b0;
    owed_twice = 1'b0;
    for (int i = 0; i < OWED_SLOTS; i++) begin
      if (owed_wr.slot[i].valid && !owed_wr.slot[i].rsp && win_wr.received[owed_wr.slot[i].psn])
        owed_received = 1'b1;
      if (owed_wr.slot[i].valid && owed_wr.slot[i].rsp &&
          rwin_wr.received[owed_wr.slot[i].psn[RSP_WINDOW_W-1:0]])
        owed_received = 1'b1;
      for (int j = i + 1; j < OWED_SLOTS; j++) begin
        if (owed_wr.slot[i].valid && owed_wr.slot[j].valid &&
            owed_wr.slot[i].rsp == owed_wr.slot[j].rsp && owed_wr.slot[i].psn == owed_wr.slot[j].psn)
          owed_twice = 1'b1;
      end
    end
  end

  a_owed_not_received :
  assert property (@(posedge clk) disable iff (!rst_n) s2_we |-> !owed_received);

  a_owed_once :
  assert property (@(posedge clk) disable iff (!rst_n) s2_we |-> !owed_twice);

  // Records of an advance leave lowest PSN first, so completions leave in PSN order
  logic pick_lowest;

  always_comb begin
    pick_lowest = 1'b1;
    for (int i = 0; i < 64; i++) begin
      if (cand_q[i] && cand_offset_q[i] < cand_offset_q[tree_pick]) pick_lowest = 1'b0;
    end
  end

  a_release_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pick_take && tree_found |-> cand_q[tree_pick] && pick_lowest);

  a_mark_room :
  assert property (@(posedge clk) disable iff (!rst_n) mark_valid |-> side_room[4]);

  a_advance_room :
  assert property (@(posedge clk) disable iff (!rst_n) adv_push |-> adv_room);

  // Gathers come no faster than misses, and the last acknowledgments go ahead of every other
  a_final_room :
  assert property (@(posedge clk) disable iff (!rst_n) final_push |-> final_room);

  a_busy_nak_room :
  assert property (@(posedge clk) disable iff (!rst_n) busy_nak_valid |-> busy_nak_ready);

  // Every placed record found a free place, because its place was counted at the check
  a_record_pool :
  assert property (@(posedge clk) disable iff (!rst_n) !park_drop);

  a_pool_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pool_held <= 7'd64);

  a_pool_held_covers :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(pool_valid) <= int'(pool_held));

  // Marks kept aside belong to the acknowledgment in flight
  a_late_marks_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) late_marks != '0 |-> pending_apply);

  // A NAK keeps the place of a taken one only between the take and the ack-sent update
  a_renew_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) sent_renew |-> sent_taken && pending_apply);

  c_nak_after_take :
  cover property (@(posedge clk) disable iff (!rst_n) sent_renew && s1_op == STEP_ACKSENT);

  // A lost NAK that a check raises at or after the take of an acknowledgment, for the PSN that
  // acknowledgment names, leaves that PSN owed as lost once the ack-sent update has landed. We
  // watch only reads with no refusal on the entry after them, so the place still holds the reason
  // that was read, and drop the watch when a copy of the PSN arrives or a NAK finds no place.
  logic                 watch_taken;
  logic [CTX_IDX_W-1:0] watch_idx;
  logic                 watch_nak;
  logic                 watch_rsp;
  logic [    PSN_W-1:0] watch_psn;
  logic                 watch_lost;
  logic                 watch_void;
  logic                 watch_entry;
  logic                 watch_after;
  logic                 named_rsp;
  logic [    PSN_W-1:0] named_psn;
  logic                 found_new;
  logic                 raised_lost;
  logic                 raised_refusal;
  logic                 take_in_window;
  logic                 owed_lost;

  assign watch_entry = build_read ? (s2_idx == build_pick) : (s2_idx == watch_idx);
  assign watch_after = watch_taken || acksent_push;
  assign named_rsp = acksent_push ? ack_nak_rsp : watch_rsp;
  assign named_psn = acksent_push ? ack_nak_psn : watch_psn;
  assign found_new = (s2_op == STEP_CHECK) && (s2_result == CHK_NEW);
  assign raised_lost = found_new && s2_nak_set && s2_nak_rsp == named_rsp &&
      s2_nak_psn == named_psn;
  assign raised_refusal = s2_nak_set && !found_new;
  assign take_in_window = ack_nak && (ack_nak_rsp ? (ack_nak_psn - ack_resp_psn < PSN_W'(RSP_WINDOW)) :
                                                    (ack_nak_psn - ack_cum_psn < PSN_W'(WINDOW)));

  always_comb begin
    logic [OWED_SLOTS-1:0] hit;
    hit = owed_match(owed_wr, watch_rsp, watch_psn);
    owed_lost = 1'b0;
    for (int i = 0; i < OWED_SLOTS; i++)
    if (hit[i] && owed_wr.slot[i].reason == 2'(NAK_LOST)) owed_lost = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_taken <= 1'b0;
      watch_nak   <= 1'b0;
      watch_lost  <= 1'b0;
      watch_void  <= 1'b1;
    end else if (build_read) begin
      watch_idx   <= build_pick;
      watch_taken <= 1'b0;
      watch_nak   <= 1'b0;
      watch_lost  <= 1'b0;
      watch_void  <= watch_entry && raised_refusal;
    end else begin
      if (acksent_push) begin
        watch_taken <= 1'b1;
        watch_nak   <= take_in_window;
        watch_rsp   <= ack_nak_rsp;
        watch_psn   <= ack_nak_psn;
      end
      if (watch_entry) begin
        if (raised_refusal || s2_overflow || s2_op == STEP_GATHER || s2_op == STEP_FILL)
          watch_void <= 1'b1;
        if (watch_after && found_new && s2_rsp == named_rsp && s2_psn == named_psn)
          watch_void <= 1'b1;
        if (watch_after && raised_lost) watch_lost <= 1'b1;
      end
      if (s2_op == STEP_ACKSENT) watch_taken <= 1'b0;
    end
  end

  a_renewed_nak_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s2_op == STEP_ACKSENT && s2_sent_match && s2_idx == watch_idx && watch_taken &&
                   watch_nak && watch_lost && !watch_void |-> owed_lost);

  c_renewed_nak_lost :
  cover property (@(posedge clk) disable iff (!rst_n)
                  s2_op == STEP_ACKSENT && s2_sent_match && s2_idx == watch_idx && watch_taken &&
                  watch_nak && watch_lost && !watch_void);

  // A running ack timer that has passed ACK_TIMER fires at the next visit of the scan, which
  // comes within 256 cycles. The overdue count restarts when the register changes, and a timer
  // armed while the acknowledgment of its entry waits to be taken counts from the take.
  int unsigned waited[CTX_ENTRIES];
  int unsigned overdue[CTX_ENTRIES];
  logic [15:0] ack_timer_q;
  logic timer_late;

  always_ff @(posedge clk) begin
    ack_timer_q <= ack_timer;
    if (!rst_n) begin
      for (int i = 0; i < CTX_ENTRIES; i++) begin
        waited[i]  <= 0;
        overdue[i] <= 0;
      end
    end else begin
      for (int i = 0; i < CTX_ENTRIES; i++) begin
        waited[i] <= (ack_waiting[i] && !(timer_hold && i == int'(hold_idx))) ? waited[i] + 1 : 0;
        overdue[i] <= (ack_waiting[i] && waited[i] > int'(ack_timer) && ack_timer == ack_timer_q) ?
            overdue[i] + 1 : 0;
      end
    end
  end

  always_comb begin
    timer_late = 1'b0;
    for (int i = 0; i < CTX_ENTRIES; i++) if (overdue[i] > CTX_ENTRIES + 1) timer_late = 1'b1;
  end

  a_ack_timer_fires :
  assert property (@(posedge clk) disable iff (!rst_n) !timer_late);

  a_direct_is_retry :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ack_valid && ack_direct |-> ack_nak && ack_nak_reason == NAK_RETRY_LATER &&
                   ack_marks == '0 && ack_cum_psn == (ack_nak_psn ^ 24'h800000));

  a_ack_plain_fields_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ack_valid && !ack_nak |-> ack_nak_reason == NAK_NONE && ack_nak_psn == '0);

  a_ack_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ack_valid && !ack_ready |=> ack_valid && $stable(
      ack_cum_psn
  ) && $stable(
      ack_conn
  ) && $stable(
      ack_nak
  ) && $stable(
      ack_nak_psn
  ) && $stable(
      ack_marks
  ));

  a_cqe_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cqe_valid && !cqe_ready |=> cqe_valid && $stable(
      cqe_entry
  ));

endmodule

bind qh_reseq qh_reseq_chk u_reseq_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .fill_valid         (fill.fill_valid),
    .clr_valid          (chk.clr_valid),
    .reack_valid        (chk.reack_valid),
    .nak_valid          (chk.nak_valid),
    .nak_reason         (chk.nak_reason),
    .mark_valid         (chk.mark_valid),
    .side_room          (side_room),
    .adv_push           (adv_push),
    .adv_room           (adv_room),
    .park_drop          (park_drop),
    .ack_valid          (ackreq.valid),
    .ack_ready          (ackreq.ready),
    .ack_cum_psn        (ackreq.cum_psn),
    .ack_conn           (ackreq.conn),
    .cqe_valid          (cqe.valid),
    .cqe_ready          (cqe.ready),
    .cqe_entry          (cqe.cqe),
    .busy_nak_valid     (chk.busy_nak_valid),
    .busy_nak_ready     (u_ack.busy_in_ready),
    .pool_held          (pool_held),
    .pool_valid         (pool_valid),
    .ack_direct         (u_ack.build_busy),
    .ack_nak            (ackreq.nak),
    .ack_nak_reason     (ackreq.nak_reason),
    .ack_nak_psn        (ackreq.nak_psn),
    .ack_marks          (ackreq.marks),
    .late_marks         (late_marks),
    .pending_apply      (u_ack.pending_apply),
    .sent_taken         (sent_taken),
    .sent_renew         (sent_renew),
    .start_valid        (rstart.start_valid),
    .start_ready        (rstart.start_ready),
    .start_entry        (rstart.start_entry),
    .rec_valid          (rdone.rec_valid),
    .rec_ready          (rdone.rec_ready),
    .rec                ({rdone.rec_idx, rdone.rec_req_psn, rdone.rec_status, rdone.rec_last}),
    .pin_valid          (pin.valid),
    .due_clear          (u_ack.due_clear),
    .due_release_pending(due_release_pending),
    .final_push         (u_ack.final_push),
    .final_room         (u_ack.final_room),
    .s2_we              (s2_we),
    .state_wr           (state_wr),
    .win_wr             (win_wr),
    .rwin_wr            (rwin_wr),
    .owed_wr            (owed_wr),
    .s1_op              (s1_op),
    .s1_rsp             (s1_rsp),
    .s1_psn             (u_apply.s1_psn),
    .s1_result          (u_apply.s1_result),
    .s1_win             (s1_win),
    .s1_rwin            (u_apply.s1_rwin),
    .s2_op              (s2.op),
    .s2_span            (s2.span),
    .s2_rsp_span        (s2.rsp_span),
    .s2_win             (u_apply.s2_win),
    .s2_rwin            (u_apply.s2_rwin),
    .s2_pass_mask       (u_apply.s2_pass_mask),
    .s2_rsp_pass_mask   (u_apply.s2_rsp_pass_mask),
    .pick_take          (u_pool.pick_take),
    .tree_found         (u_pool.tree_found),
    .tree_pick          (u_pool.tree_pick),
    .cand_q             (u_pool.cand_q),
    .cand_offset_q      (u_pool.cand_offset_q),
    .ack_waiting        (u_ack.waiting),
    .ack_timer          (cfg.ack_timer),
    .build_read         (u_ack.build_read),
    .build_pick         (u_ack.build_pick),
    .acksent_push       (acksent_push),
    .ack_nak_rsp        (ackreq.nak_rsp),
    .ack_resp_psn       (ackreq.resp_epsn),
    .s2_idx             (s2.idx),
    .s2_result          (s2.result),
    .s2_nak_set         (s2.nak_set),
    .s2_nak_rsp         (s2.nak_rsp),
    .s2_nak_psn         (s2.nak_psn),
    .s2_rsp             (s2.rsp),
    .s2_psn             (s2.psn),
    .s2_sent_match      (s2.sent_match),
    .s2_overflow        (s2_overflow),
    .timer_hold         (u_ack.flight_armed && !sent_taken),
    .hold_idx           (u_ack.build_idx)
);
