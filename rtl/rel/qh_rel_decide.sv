// Decide stage of qh_rel. From the merged words of one entry and the request, this works out the
// writes back, the answers, the resends and the timer links, and it holds no state. The table
// searches, the timer terms and the holds at qh_sq are blocks of their own.
module qh_rel_decide
  import qh_pkg::*;
  import qh_rel_pkg::*;
(
    input qh_cfg_t cfg,
    input logic [TIME_W-1:0] now,
    input rel_req_t req,
    input logic [LAST_W-1:0] psn_before,

    // Entry
    input rel_state_t st,
    input chain_word_t chains,
    input msg_row_t msgs,
    input answer_word_t answers,
    input logic [COUNT_W-1:0] cnt,
    input logic [SLOT_W-1:0] hd,
    input logic [READS_W-1:0] reads,
    input logic fence_wait,
    input logic blocked,
    input logic resending,
    input logic stranded,

    // Writes back
    output logic state_we,
    output rel_state_t state_wr,
    output logic chain_we,
    output chain_word_t chain_wr,
    output logic msg_we,
    output rel_msg_t msg_wr,
    output logic [SLOT_W-1:0] msg_wslot,
    output logic answer_we,
    output answer_word_t answer_wr,
    output logic [COUNT_W-1:0] count_next,
    output logic [READS_W-1:0] reads_next,
    output logic fence_wait_next,
    output logic complete_go,
    output logic set_pending,

    // Answers
    output logic msg_fits,
    output logic msg_fenced,
    output logic adm_fits,
    output logic chain_fits,
    output logic [CHAIN_KEEP_W-1:0] chain_diff,
    output logic pin_valid_d,
    output logic pin_acquire_d,
    output logic dirty_d,
    output logic error_d,
    output logic timeout_d,
    output logic exceeded_d,
    output logic block_d,
    output logic unblock_d,
    output logic cqe_push,
    output cqe_entry_t cqe_in,

    // Resends and timer links
    output logic rtx_push,
    output rtx_entry_t rtx_in,
    output logic resend_push,
    output resend_entry_t resend_in,
    output logic insert_push,
    output logic [TIME_W-1:0] insert_deadline
);

  function automatic qh_cqe_status_e answer_status(input logic remote_error,
                                                   input logic local_error);
    if (remote_error) return CQE_REMOTE_ACCESS;
    if (local_error) return CQE_LOCAL_ACCESS;
    return CQE_OK;
  endfunction

  function automatic logic [23:0] earliest(input logic a_valid, input logic [23:0] a,
                                           input logic b_valid, input logic [23:0] b,
                                           input logic c_valid, input logic [23:0] c);
    logic [23:0] low;
    low = '1;
    if (a_valid && a < low) low = a;
    if (b_valid && b < low) low = b;
    if (c_valid && c < low) low = c;
    return low;
  endfunction

  logic [CWND_W-1:0] window;
  logic [PSN_W-1:0] adm_offset;
  logic ack_advances;
  logic head_acked;
  logic head_failed;
  qh_cqe_status_e complete_status;
  logic hold_update;

  assign window = window_of(st.snd.cwnd, cfg.window);

  assign adm_offset = req.psn - st.snd.una;
  assign adm_fits = st.snd.error || (adm_offset < PSN_W'(window));
  assign chain_diff = req.psn[CHAIN_KEEP_W-1:0] - chains[req.vc][req.path].psn_low;
  assign chain_fits = chains[req.vc][req.path].live &&
      ((chain_diff[CHAIN_KEEP_W-1:CHAIN_W-1] == '0) ||
       (chain_diff[CHAIN_KEEP_W-1:CHAIN_W-1] == '1));
  assign ack_advances = psn_lt(st.snd.una, req.psn) && !psn_lt(st.snd.next_psn, req.psn);

  // Reads and atomics take at most MSG_TABLE_REQ slots, and a fenced start waits for all of them
  logic msg_request;

  assign msg_request = is_request(req.opcode);
  assign msg_fenced = req.fence && (reads != '0) && !st.snd.error;
  assign msg_fits = (cnt < COUNT_W'(MSG_TABLE)) &&
      (!msg_request || reads < READS_W'(MSG_TABLE_REQ)) && !msg_fenced;

  // Table searches
  // The WQE index of the slot leaves whole, as msg_wqe
  /* verilator lint_off UNUSEDSIGNAL */
  rel_msg_t msg_rd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PSN_W-1:0] msg_last;
  logic [WQE_IDX_W-1:0] msg_wqe;
  logic answer_found;
  logic [SLOT_W-1:0] answer_slot;
  logic waiting_found;
  logic [SLOT_W-1:0] waiting_slot;
  logic [PSN_W-1:0] waiting_first;
  logic [PSN_W-1:0] lookup_psn;
  logic lookup_found;
  logic [SLOT_W-1:0] lookup_slot;
  logic [PSN_W-1:0] lookup_first;
  logic resend_held;
  logic resend_waiting;

  qh_rel_table u_table (
      .resend        (req.op == STEP_RESEND),
      .psn           (req.psn),
      .psn2          (req.psn2[LAST_W-1:0]),
      .slot          (req.slot),
      .psn_before    (psn_before),
      .head_first    (st.head_first),
      .sent_next     (st.sent_next),
      .sq_comp       (st.snd.sq_comp),
      .msgs          (msgs),
      .answers       (answers),
      .cnt           (cnt),
      .hd            (hd),
      .lookup_psn    (lookup_psn),
      .msg_rd        (msg_rd),
      .msg_last      (msg_last),
      .msg_wqe       (msg_wqe),
      .answer_found  (answer_found),
      .answer_slot   (answer_slot),
      .waiting_found (waiting_found),
      .waiting_slot  (waiting_slot),
      .waiting_first (waiting_first),
      .lookup_found  (lookup_found),
      .lookup_slot   (lookup_slot),
      .lookup_first  (lookup_first),
      .resend_held   (resend_held),
      .resend_waiting(resend_waiting)
  );

  // Timers
  logic [TIME_W-1:0] retry_elapsed;
  logic [TIME_W-1:0] refused_elapsed;
  logic [TIME_W-1:0] pace_elapsed;
  logic una_open;
  logic retry_armed;
  logic retry_due;
  logic refused_over;
  logic pace_over;

  qh_rel_timers u_timers (
      .cfg            (cfg),
      .now            (now),
      .progress_at    (st.progress_at),
      .refused_at     (st.refused_at),
      .sent_at        (st.sent_at),
      .pace_gap       (st.pace_gap),
      .una            (st.snd.una),
      .sent_next      (st.sent_next),
      .err_psn        (st.err_psn),
      .error          (st.snd.error),
      .cnt            (cnt),
      .waiting_found  (waiting_found),
      .retry_elapsed  (retry_elapsed),
      .refused_elapsed(refused_elapsed),
      .pace_elapsed   (pace_elapsed),
      .una_open       (una_open),
      .retry_armed    (retry_armed),
      .retry_due      (retry_due),
      .refused_over   (refused_over),
      .pace_over      (pace_over)
  );

  assign lookup_psn = (req.op != STEP_WHEEL) ? req.psn2 : retry_due ? st.snd.una : st.refused_psn;

  // Head message. Acknowledgments still move una in error, so the failed message and those after
  // it are decided by the error before any acknowledgment is looked at.
  assign head_acked = low_lt(msg_rd.last_low, st.snd.una[LAST_W-1:0]);
  assign head_failed = st.snd.error && !st.err_done &&
      !low_lt(msg_rd.last_low, st.err_psn[LAST_W-1:0]);

  // A read or atomic also waits for its answer. In error its responses are dropped, so one that is
  // still unanswered is flushed instead.
  rel_answer_t head_answer;
  qh_cqe_status_e head_answer_status;

  assign head_answer = answers[hd];
  assign head_answer_status = answer_status(head_answer.remote_error, head_answer.local_error);

  // Nothing completes while a resend of the entry may still read its WQE, because software
  // reuses the slot of a completed WQE
  always_comb begin
    complete_go = 1'b0;
    complete_status = CQE_OK;
    if (cnt != '0 && !resending) begin
      if (msg_rd.flushed || (st.snd.error && st.err_done)) begin
        complete_go = 1'b1;
        complete_status = CQE_FLUSHED;
      end else if (head_failed) begin
        complete_go = 1'b1;
        complete_status = (head_answer.open && head_answer_status != CQE_OK) ?
            head_answer_status : st.err_status;
      end else if (head_acked) begin
        if (!head_answer.open) begin
          complete_go = 1'b1;
          complete_status = CQE_OK;
        end else if (head_answer.answered) begin
          complete_go = 1'b1;
          complete_status = head_answer_status;
        end else if (st.snd.error) begin
          complete_go = 1'b1;
          complete_status = CQE_FLUSHED;
        end
      end
    end
  end

  logic answer_advances;

  assign answer_advances = psn_lt(st.snd.una, req.psn2) && !psn_lt(st.snd.next_psn, req.psn2);

  // Error status of the named message with this record's added
  logic answer_remote;
  logic answer_local;
  qh_cqe_status_e answer_result;

  assign answer_remote = answers[answer_slot].remote_error ||
      (req.answer_status == 4'(CQE_REMOTE_ACCESS));
  assign answer_local = answers[answer_slot].local_error ||
      (req.answer_status == 4'(CQE_LOCAL_ACCESS));
  assign answer_result = answer_status(answer_remote, answer_local);

  // Acknowledgment terms
  logic [PSN_W-1:0] una_after;
  logic nak_open;
  logic [PSN_W-1:0] advance;
  logic [CWND_W:0] acked_sum;
  logic [CWND_W-1:0] cwnd_half;

  assign una_after = ack_advances ? req.psn : st.snd.una;
  assign nak_open = !psn_lt(req.psn2, una_after) && psn_lt(req.psn2, st.sent_next);
  assign advance = req.psn - st.snd.una;
  assign acked_sum = {1'b0, st.acked} +
      ((advance > PSN_W'({CWND_W{1'b1}})) ? {1'b0, {CWND_W{1'b1}}} : {1'b0, advance[CWND_W-1:0]});
  assign cwnd_half = (window > CWND_W'(1)) ? window >> 1 : CWND_W'(1);

  // Timer terms
  logic retry_left;
  logic refused_left;
  logic pace_left;
  logic [TIME_W-1:0] retry_remain;
  logic [TIME_W-1:0] refused_remain;
  logic [TIME_W-1:0] pace_remain;
  logic chain_new;
  logic chain_arm;
  logic chain_pace;

  assign chain_new = (req.vc == 1'b0) && !psn_lt(req.psn, st.sent_next);
  assign chain_arm = chain_new && (st.snd.una == st.sent_next) && !st.snd.error;
  assign chain_pace = (req.vc == 1'b0) && (st.pace_gap != '0) && !st.snd.error;

  always_comb begin
    state_we = 1'b0;
    state_wr = st;
    chain_we = 1'b0;
    chain_wr = chains;
    msg_we = 1'b0;
    msg_wr = '0;
    msg_wslot = hd + SLOT_W'(cnt);
    answer_we = 1'b0;
    answer_wr = answers;
    count_next = cnt;
    reads_next = reads;
    set_pending = 1'b0;
    pin_valid_d = 1'b0;
    pin_acquire_d = 1'b0;
    dirty_d = 1'b0;
    error_d = 1'b0;
    timeout_d = 1'b0;
    exceeded_d = 1'b0;
    hold_update = 1'b0;
    rtx_push = 1'b0;
    rtx_in = '{
        idx: req.idx,
        conn: st.conn,
        psn: st.snd.una,
        first_psn: st.head_first,
        wqe_index: msg_wqe
    };
    resend_push = 1'b0;
    resend_in = '{
        idx: req.idx,
        conn: st.conn,
        psn: lookup_psn,
        first_psn: lookup_first,
        slot: lookup_slot,
        unanswered: 1'b0
    };
    insert_push = 1'b0;
    insert_deadline = now;
    retry_left = 1'b0;
    refused_left = 1'b0;
    pace_left = 1'b0;
    retry_remain = cfg.retry_timeout;
    refused_remain = TIME_W'(cfg.backoff) - refused_elapsed;
    pace_remain = TIME_W'(st.pace_gap) - pace_elapsed;
    cqe_push = 1'b0;
    cqe_in = '0;

    unique case (req.op)
      STEP_FILL: begin
        state_we = 1'b1;
        state_wr = '0;
        state_wr.conn = req.conn;
        state_wr.snd = req.fill_snd;
        state_wr.err_done = req.fill_snd.error;
        state_wr.err_status = CQE_FLUSHED;
        state_wr.sent_next = req.fill_snd.next_psn;
        state_wr.head_first = req.fill_snd.next_psn;
        state_wr.recover_psn = req.fill_snd.next_psn;
        state_wr.pace_gap = req.pace_gap;
      end

      STEP_ACK: begin
        if (req.conn == st.conn) begin
          state_we = 1'b1;
          dirty_d = 1'b1;
          hold_update = 1'b1;
          if (ack_advances) begin
            state_wr.snd.una = req.psn;
            state_wr.snd.retries = '0;
            state_wr.progress_at = now;
          end
          if (req.nak && req.nak_reason == NAK_ACCESS && !st.snd.error && !psn_lt(
                  req.psn2, state_wr.snd.una
              ) && psn_lt(
                  req.psn2, st.snd.next_psn
              )) begin
            error_d = 1'b1;
            state_wr.snd.error = 1'b1;
            state_wr.err_status = CQE_REMOTE_ACCESS;
            state_wr.err_psn = req.psn2;
          end

          // One window cut per window of packets in flight, one packet more per window acknowledged
          if (!st.snd.error) begin
            if (req.marks != '0 && !psn_lt(una_after, st.recover_psn)) begin
              state_wr.snd.cwnd = cwnd_half;
              state_wr.recover_psn = st.sent_next;
              state_wr.acked = '0;
            end else if (ack_advances && st.snd.cwnd != '0 && st.snd.cwnd < cfg.window) begin
              if (acked_sum >= {1'b0, st.snd.cwnd}) begin
                state_wr.snd.cwnd = st.snd.cwnd + 1'b1;
                state_wr.acked = '0;
              end else begin
                state_wr.acked = acked_sum[CWND_W-1:0];
              end
            end
          end

          if (req.nak && nak_open && !st.snd.error) begin
            // A resend for a lost NAK starts the timer again. Otherwise a timer that ran from an
            // older start expires while that resend is still on its way, and resends the same PSN.
            if (req.nak_reason == NAK_LOST && lookup_found) begin
              resend_push = 1'b1;
              state_wr.progress_at = now;
            end
            if (req.nak_reason == NAK_RETRY_LATER && !st.refused) begin
              state_wr.refused = 1'b1;
              state_wr.refused_psn = req.psn2;
              state_wr.refused_at = now;
              insert_push = 1'b1;
              insert_deadline = now + TIME_W'(cfg.backoff);
            end
          end
          if (cnt != '0) set_pending = 1'b1;
        end
      end

      // An answer with its last record also acknowledges its request PSN and every earlier one. A
      // failed answer moves the connection to error at once, like an access NAK, because its
      // request is then settled and the responses still due to it will be dropped.
      STEP_ANSWER: begin
        if (answer_found) begin
          hold_update = 1'b1;
          answer_we = 1'b1;
          answer_wr[answer_slot].remote_error = answer_remote;
          answer_wr[answer_slot].local_error = answer_local;
          if (req.answer_last) begin
            answer_wr[answer_slot].answered = 1'b1;
            state_we = 1'b1;
            dirty_d = 1'b1;
            state_wr.snd.retries = '0;
            state_wr.progress_at = now;
            if (answer_advances) state_wr.snd.una = req.psn2;
            if (answer_result != CQE_OK && !st.snd.error) begin
              error_d = 1'b1;
              state_wr.snd.error = 1'b1;
              state_wr.err_status = answer_result;
              state_wr.err_psn = req.psn;
            end
          end
          set_pending = 1'b1;
        end
      end

      STEP_PROGRESS: begin
        if (reads != '0 && !st.snd.error) begin
          state_we = 1'b1;
          dirty_d = (st.snd.retries != '0);
          state_wr.snd.retries = '0;
          state_wr.progress_at = now;
        end
      end

      STEP_LERR: begin
        hold_update = 1'b1;
        if (!st.snd.error) begin
          error_d = 1'b1;
          state_we = 1'b1;
          dirty_d = 1'b1;
          state_wr.snd.error = 1'b1;
          state_wr.err_status = req.status;
          state_wr.err_psn = req.psn;
        end
        if (cnt != '0) set_pending = 1'b1;
      end

      STEP_COMPLETE: begin
        if (complete_go) begin
          state_we = 1'b1;
          dirty_d = 1'b1;
          hold_update = 1'b1;
          count_next = cnt - 1'b1;
          state_wr.snd.sq_comp = msg_wqe + 1'b1;
          // A flushed message records next_psn as its last PSN but takes none. Setting head_first
          // one past it would move the upper bits rebuilt for the next flushed message by 2^20.
          state_wr.head_first = msg_rd.flushed ? st.snd.next_psn : msg_last + 1'b1;
          if (!msg_rd.flushed && !st.err_done && head_failed) state_wr.err_done = 1'b1;
          if (is_request(msg_rd.opcode)) reads_next = reads - 1'b1;
          cqe_push = 1'b1;
          cqe_in.cq = st.cq;
          cqe_in.idx = req.idx;
          cqe_in.cqe.conn = st.conn;
          cqe_in.cqe.opcode = msg_rd.opcode;
          cqe_in.cqe.status = complete_status;
          cqe_in.cqe.wqe_index = msg_wqe;
          if (cnt != COUNT_W'(1)) set_pending = 1'b1;
          else cqe_in.unpin = 1'b1;
        end
      end

      // The packet may have been acknowledged while its WQE index was read
      STEP_RESEND: begin
        if (req.conn == st.conn && resend_held && (req.unanswered ? resend_waiting && !st.snd.error : !psn_lt(
                req.psn, st.snd.una
            ) && psn_lt(
                req.psn, st.sent_next
            ) && (!st.snd.error || psn_lt(
                req.psn, st.err_psn
            )))) begin
          rtx_push = 1'b1;
          rtx_in.psn = req.psn;
          rtx_in.first_psn = req.psn2;
        end
      end

      // A response packet on VC 1 only moves its own chain
      STEP_CHAIN: begin
        hold_update = (req.vc == 1'b0);
        chain_we = 1'b1;
        for (int path = 0; path < N_PATHS; path++) begin
          if (!chain_close(req.psn[CHAIN_KEEP_W-1:0] - chains[req.vc][path].psn_low)) begin
            chain_wr[req.vc][path].live = 1'b0;
          end
        end
        chain_wr[req.vc][req.path] = '{live: 1'b1, psn_low: req.psn[CHAIN_KEEP_W-1:0]};
        if (chain_new) begin
          state_we = 1'b1;
          state_wr.sent_next = req.psn + 1'b1;
        end
        if (chain_arm) begin
          state_wr.progress_at = now;
          retry_left = 1'b1;
        end
        if (chain_pace) begin
          state_we = 1'b1;
          state_wr.paced = 1'b1;
          state_wr.sent_at = now;
          pace_left = 1'b1;
          pace_remain = TIME_W'(st.pace_gap);
        end
        insert_push = retry_left || pace_left;
        insert_deadline = now + earliest(retry_left, retry_remain, refused_left, refused_remain,
                                         pace_left, pace_remain);
      end

      // An entry due on the wheel may resend una, resend a refused PSN or end its pacing, and is
      // linked again for whatever is still ahead
      STEP_WHEEL: begin
        hold_update  = 1'b1;
        retry_left   = retry_armed;
        retry_remain = cfg.retry_timeout - retry_elapsed;
        if (retry_due) begin
          state_we = 1'b1;
          dirty_d = 1'b1;
          timeout_d = 1'b1;
          retry_remain = cfg.retry_timeout;
          if (st.snd.retries >= cfg.retry_limit) begin
            exceeded_d = 1'b1;
            error_d = !st.snd.error;
            retry_left = 1'b0;
            state_wr.snd.error = 1'b1;
            state_wr.err_status = CQE_RETRY_EXCEEDED;
            state_wr.err_psn = una_open ? st.snd.una : waiting_first;
            set_pending = 1'b1;
          end else begin
            state_wr.snd.retries = st.snd.retries + 1'b1;
            state_wr.progress_at = now;
            if (psn_lt(st.snd.una, st.sent_next)) begin
              resend_push = lookup_found;
            end else begin
              resend_push = 1'b1;
              resend_in.psn = waiting_first;
              resend_in.first_psn = waiting_first;
              resend_in.slot = waiting_slot;
              resend_in.unanswered = 1'b1;
            end
          end
        end

        // The head message may be acknowledged and still waiting to complete, so una is looked up
        // like a NAKed PSN. A backoff that falls due with it waits for the next visit.
        if (st.refused) begin
          state_we = 1'b1;
          if (state_wr.snd.error) begin
            state_wr.refused = 1'b0;
          end else if (refused_over && !retry_due) begin
            state_wr.refused = 1'b0;
            resend_push = lookup_found && !psn_lt(st.refused_psn, st.snd.una) &&
                psn_lt(st.refused_psn, st.sent_next);
          end else begin
            refused_left = 1'b1;
            if (refused_over) refused_remain = '0;
          end
        end

        if (st.paced) begin
          state_we = 1'b1;
          if (state_wr.snd.error || pace_over) state_wr.paced = 1'b0;
          else pace_left = 1'b1;
        end

        insert_push = retry_left || refused_left || pace_left;
        insert_deadline = now + earliest(retry_left, retry_remain, refused_left, refused_remain,
                                         pace_left, pace_remain);
      end

      STEP_MSG: begin
        hold_update = msg_fenced;
        if (msg_fits) begin
          state_we = 1'b1;
          dirty_d = 1'b1;
          hold_update = 1'b1;
          count_next = cnt + 1'b1;
          if (msg_request) reads_next = reads + 1'b1;
          answer_we = 1'b1;
          answer_wr[msg_wslot] = '{open: msg_request && !st.snd.error, default: 1'b0};
          state_wr.cq = req.cq;
          msg_we = 1'b1;
          msg_wr.opcode = req.opcode;
          msg_wr.wqe_low = req.wqe_index[WQE_LOW_W-1:0];
          if (st.snd.error) begin
            msg_wr.flushed = 1'b1;
            msg_wr.last_low = st.snd.next_psn[LAST_W-1:0];
            set_pending = 1'b1;
          end else begin
            msg_wr.last_low = st.snd.next_psn[LAST_W-1:0] + LAST_W'(req.npkts) - 1'b1;
            state_wr.snd.next_psn = st.snd.next_psn + PSN_W'(req.npkts);
          end
          if (cnt == '0) begin
            pin_valid_d = 1'b1;
            pin_acquire_d = 1'b1;
            state_wr.head_first = st.snd.next_psn;
          end
        end
      end

      // The pinned path of the entry went down or came up
      STEP_HOLD: hold_update = 1'b1;

      default: ;
    endcase
  end

  // Holds at qh_sq
  qh_rel_hold u_hold (
      .cfg            (cfg),
      .next_psn       (state_wr.snd.next_psn),
      .una            (state_wr.snd.una),
      .cwnd           (state_wr.snd.cwnd),
      .error          (state_wr.snd.error),
      .paced          (state_wr.paced),
      .stranded       (stranded),
      .count_next     (count_next),
      .reads_next     (reads_next),
      .fence_wait     (fence_wait),
      .fence_start    (req.op == STEP_MSG && msg_fenced),
      .hold_update    (hold_update),
      .blocked        (blocked),
      .fence_wait_next(fence_wait_next),
      .block_d        (block_d),
      .unblock_d      (unblock_d)
  );

endmodule
