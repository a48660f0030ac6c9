// Sender reliability state per cached context. Every request from qh_tx, every received
// acknowledgment, every fill or gather and every entry due on the timer wheel goes through one
// pipeline: qh_rel_pick chooses and registers the operation, qh_rel_store reads the RAMs at the
// registered entry and merges the last write, and qh_rel_decide decides and writes back. A lost
// NAK or an expired backoff finds its message in the table row and comes round once more to read
// the WQE index for the resend.
module qh_rel
  import qh_pkg::*;
  import qh_rel_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input qh_cfg_t cfg,
    input logic regroup,

    // Paths that are up, and the grouping in use
    input logic [N_PATHS-1:0] path_up,
    input logic [        1:0] path_width_log2,

           qh_rel_tx_if.rel     tx,
           qh_ack_if.rel        ack,
           qh_rdone_if.rel      rdone,
           qh_ctx_fill_if.rel   fill,
           qh_ctx_pin_if.holder pin,
           qh_sq_rel_if.rel     sq,
           qh_cqe_if.producer   cqe,
    output qh_events_t          ev
);

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned LEVEL_W = $clog2(QUEUE_DEPTH + 1);

  // Two operations that may push sit in the read and decide stages when the pick looks
  localparam int unsigned PICK_LEVEL = QUEUE_DEPTH - 3;

  // Requests in the read and decide stages
  rel_req_t r_req;
  rel_req_t d_req;

  // RAM words of the entry in the decide stage, and their writes
  rel_state_t st;
  chain_word_t chains;
  answer_word_t answers;
  msg_row_t msgs;
  rel_state_t state_wr;
  logic state_we;
  chain_word_t chain_wr;
  logic chain_we;
  answer_word_t answer_wr;
  logic answer_we;
  rel_msg_t msg_wr;
  logic msg_we;
  logic [SLOT_W-1:0] msg_wslot;

  // Table bookkeeping in flops
  logic [CTX_ENTRIES-1:0][SLOT_W-1:0] head;
  logic [CTX_ENTRIES-1:0][COUNT_W-1:0] count;
  logic [CTX_ENTRIES-1:0][N_VCS-1:0][N_PATHS-1:0] chain_has;

  // Reads and atomics not yet completed, and fenced starts waiting for them
  logic [CTX_ENTRIES-1:0][READS_W-1:0] reads;
  logic [CTX_ENTRIES-1:0] fence_wait;
  logic [READS_W-1:0] reads_next;
  logic fence_wait_next;

  // Resends handed towards qh_tx that have not left it yet. Each one reads its WQE back from the
  // send queue, so the messages of the entry do not complete meanwhile.
  logic [CTX_ENTRIES-1:0][RESENDS_W-1:0] resends;
  logic [RESENDS_W-1:0] resends_after;
  logic resending_now;

  // Reasons to hold a connection at qh_sq, and what qh_sq was last told
  logic [CTX_ENTRIES-1:0] blocked;
  logic block_d;
  logic unblock_d;

  // Timers
  logic [TIME_W-1:0] now;
  logic insert_push;
  logic [TIME_W-1:0] insert_deadline;
  logic [LEVEL_W-1:0] insert_level;
  logic wheel_valid;
  logic wheel_ready;
  logic [CTX_IDX_W-1:0] wheel_idx;

  // Resends
  logic rtx_push;
  rtx_entry_t rtx_in;
  rtx_entry_t rtx_out;
  logic [LEVEL_W-1:0] rtx_level;
  logic resend_push;
  resend_entry_t resend_in;
  resend_entry_t resend_out;
  logic resend_valid;
  logic resend_ready;
  logic [LEVEL_W-1:0] resend_level;
  logic timeout_d;
  logic exceeded_d;

  // Fill and local error queues
  logic fill_q_valid;
  logic fill_q_ready;
  fill_entry_t fill_q_data;
  fill_entry_t fill_in;
  logic lerr_q_valid;
  logic lerr_q_ready;
  lerr_entry_t lerr_q_data;

  // Completion queue
  logic cqe_push;
  cqe_entry_t cqe_in;
  cqe_entry_t cqe_out;
  logic [LEVEL_W-1:0] cqe_level;

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic lerr_q_room;
  logic [LEVEL_W-1:0] lerr_q_level;
  logic fill_q_room;
  logic [LEVEL_W-1:0] fill_q_level;
  logic cqe_room;
  logic rtx_room;
  logic resend_room;
  logic [1:0] release_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic release_room;
  logic cqe_head_valid;

  // Fill capture
  assign fill_in = '{
          idx: fill.fill_idx,
          conn: fill.fill_conn,
          pace_gap: fill.fill_rec.ro.pace_gap,
          sprayed: fill.fill_rec.ro.sprayed,
          path: fill.fill_rec.ro.path,
          snd: '{
              sq_comp: fill.fill_rec.snd.sq_comp,
              error: fill.fill_rec.snd.error,
              retries: fill.fill_rec.snd.retries,
              cwnd: fill.fill_rec.snd.cwnd,
              una: fill.fill_rec.snd.una,
              next_psn: fill.fill_rec.snd.next_psn
          }
      };

  qh_fifo #(
      .WIDTH($bits(fill_entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_fill_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fill.fill_valid),
      .in_ready (fill_q_room),
      .in_data  (fill_in),
      .out_valid(fill_q_valid),
      .out_ready(fill_q_ready),
      .out_data (fill_q_data),
      .count    (fill_q_level)
  );

  // Local errors come without a ready, so they wait here for their turn. They go ahead of
  // acknowledgments, which therefore always see an error reported before them.
  qh_fifo #(
      .WIDTH($bits(lerr_entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_lerr_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tx.lerr_valid),
      .in_ready (lerr_q_room),
      .in_data  ({tx.lerr_idx, tx.lerr_psn, tx.lerr_status}),
      .out_valid(lerr_q_valid),
      .out_ready(lerr_q_ready),
      .out_data (lerr_q_data),
      .count    (lerr_q_level)
  );

  // Pick stage
  logic rd_state;
  logic rd_chain;
  logic rd_msg;
  logic set_pending;
  logic clear_entry;

  assign clear_entry = (d_req.op == STEP_FILL);

  // Pinned paths
  logic hold_found;
  logic [CTX_IDX_W-1:0] hold_idx;
  logic hold_ready;
  logic stranded_d;

  qh_rel_paths u_paths (
      .clk            (clk),
      .rst_n          (rst_n),
      .path_up        (path_up),
      .path_width_log2(path_width_log2),
      .fill_valid     (fill_q_valid && fill_q_ready),
      .fill_idx       (fill_q_data.idx),
      .fill_sprayed   (fill_q_data.sprayed),
      .fill_path      (fill_q_data.path),
      .want_found     (hold_found),
      .want_idx       (hold_idx),
      .taken          (hold_ready),
      .taken_idx      (hold_idx),
      .read_idx       (r_req.idx),
      .decide_stranded(stranded_d)
  );

  qh_rel_pick u_pick (
      .clk         (clk),
      .rst_n       (rst_n),
      .tx          (tx),
      .ack         (ack),
      .rdone       (rdone),
      .gather_valid(fill.gather_valid),
      .gather_idx  (fill.gather_idx),
      .fill_q_valid(fill_q_valid),
      .fill_q_ready(fill_q_ready),
      .fill_q_data (fill_q_data),
      .lerr_q_valid(lerr_q_valid),
      .lerr_q_ready(lerr_q_ready),
      .lerr_q_data (lerr_q_data),
      .resend_valid(resend_valid),
      .resend_ready(resend_ready),
      .resend_data (resend_out),
      .wheel_valid (wheel_valid),
      .wheel_ready (wheel_ready),
      .wheel_idx   (wheel_idx),
      .hold_found  (hold_found),
      .hold_idx    (hold_idx),
      .hold_ready  (hold_ready),
      .cqe_space   (cqe_level <= LEVEL_W'(PICK_LEVEL)),
      .resend_space(resend_level <= LEVEL_W'(PICK_LEVEL)),
      .rtx_space   (rtx_level <= LEVEL_W'(PICK_LEVEL)),
      .insert_space(insert_level <= LEVEL_W'(PICK_LEVEL)),
      .set_pending (set_pending),
      .clear_entry (clear_entry),
      .decide_idx  (d_req.idx),
      .req         (r_req),
      .rd_state    (rd_state),
      .rd_chain    (rd_chain),
      .rd_msg      (rd_msg)
  );

  // Read stage
  qh_rel_store u_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_state  (rd_state),
      .rd_chain  (rd_chain),
      .rd_msg    (rd_msg),
      .rd_idx    (r_req.idx),
      .wr_idx    (d_req.idx),
      .state_we  (state_we),
      .state_wr  (state_wr),
      .chain_we  (chain_we),
      .chain_wr  (chain_wr),
      .answer_we (answer_we),
      .answer_wr (answer_wr),
      .msg_we    (msg_we),
      .msg_wslot (msg_wslot),
      .msg_wr    (msg_wr),
      .st        (st),
      .chains    (chains),
      .answers   (answers),
      .msgs      (msgs)
  );

  // The PSN before the request's is taken here, a stage ahead of its compares
  logic [LAST_W-1:0] d_psn_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_req <= '0;
    end else begin
      d_req <= r_req;
    end
  end

  always_ff @(posedge clk) begin
    d_psn_before <= r_req.psn[LAST_W-1:0] - 1'b1;
  end

  // Decisions
  logic [CHAIN_KEEP_W-1:0] chain_diff;
  logic chain_fits;
  logic msg_fits;
  logic msg_fenced;
  logic adm_fits;
  logic complete_go;
  logic pin_valid_d;
  logic pin_acquire_d;
  logic dirty_d;
  logic error_d;

  // Entry flops, read in the read stage. The decide stage may be changing the same entry in that
  // cycle, so its new values are taken instead.
  logic [COUNT_W-1:0] cnt;
  logic [COUNT_W-1:0] count_next;
  logic [SLOT_W-1:0] hd;
  logic [SLOT_W-1:0] head_next;
  logic [READS_W-1:0] reads_now;
  logic fence_wait_now;
  logic blocked_now;
  logic blocked_next;
  logic chain_has_now;
  logic same_entry;
  logic same_chain;

  assign same_entry = (d_req.op != STEP_NONE) && (d_req.idx == r_req.idx);

  // The grouping change is taken a cycle late, so that it meets a chain request at the same
  // distance from its handshake as before the pick was registered: one accepted in the pulse cycle
  // or later answers without a chain, one accepted in the cycle before keeps its answer but leaves
  // no chain behind.
  logic regroup_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regroup_q <= 1'b0;
    end else begin
      regroup_q <= regroup;
    end
  end
  assign same_chain = same_entry && (d_req.vc == r_req.vc) && (d_req.path == r_req.path);

  always_comb begin
    head_next = hd;
    blocked_next = blocked_now;
    if (complete_go && d_req.op == STEP_COMPLETE) head_next = hd + 1'b1;
    if (block_d) blocked_next = 1'b1;
    if (unblock_d) blocked_next = 1'b0;
    if (d_req.op == STEP_FILL) begin
      head_next = '0;
      blocked_next = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cnt <= '0;
      hd <= '0;
      reads_now <= '0;
      fence_wait_now <= 1'b0;
      blocked_now <= 1'b0;
      chain_has_now <= 1'b0;
    end else if (same_entry) begin
      cnt <= (d_req.op == STEP_FILL) ? '0 : count_next;
      hd <= head_next;
      reads_now <= (d_req.op == STEP_FILL) ? '0 : reads_next;
      fence_wait_now <= (d_req.op == STEP_FILL) ? 1'b0 : fence_wait_next;
      blocked_now <= blocked_next;
      chain_has_now <= !regroup_q && d_req.op != STEP_FILL &&
          ((d_req.op == STEP_CHAIN && same_chain) || chain_has[r_req.idx][r_req.vc][r_req.path]);
    end else begin
      cnt <= count[r_req.idx];
      hd <= head[r_req.idx];
      reads_now <= reads[r_req.idx];
      fence_wait_now <= fence_wait[r_req.idx];
      blocked_now <= blocked[r_req.idx];
      chain_has_now <= !regroup_q && chain_has[r_req.idx][r_req.vc][r_req.path];
    end
  end

  // Resend count of the entry in the read stage, with this cycle's changes
  assign resends_after = resends[r_req.idx] + RESENDS_W'(rtx_push && same_entry) -
      RESENDS_W'(tx.rtx_done && tx.rtx_done_idx == r_req.idx);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resending_now <= 1'b0;
    end else begin
      resending_now <= (resends_after != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resends <= '0;
    end else begin
      for (int i = 0; i < CTX_ENTRIES; i++) begin
        resends[i] <= resends[i] + RESENDS_W'(rtx_push && d_req.idx == CTX_IDX_W'(i)) -
            RESENDS_W'(tx.rtx_done && tx.rtx_done_idx == CTX_IDX_W'(i));
      end
    end
  end

  // Decide stage

  qh_rel_decide u_decide (
      .cfg            (cfg),
      .now            (now),
      .req            (d_req),
      .psn_before     (d_psn_before),
      .st             (st),
      .chains         (chains),
      .msgs           (msgs),
      .answers        (answers),
      .cnt            (cnt),
      .hd             (hd),
      .reads          (reads_now),
      .fence_wait     (fence_wait_now),
      .blocked        (blocked_now),
      .resending      (resending_now),
      .stranded       (stranded_d),
      .state_we       (state_we),
      .state_wr       (state_wr),
      .chain_we       (chain_we),
      .chain_wr       (chain_wr),
      .msg_we         (msg_we),
      .msg_wr         (msg_wr),
      .msg_wslot      (msg_wslot),
      .answer_we      (answer_we),
      .answer_wr      (answer_wr),
      .count_next     (count_next),
      .reads_next     (reads_next),
      .fence_wait_next(fence_wait_next),
      .complete_go    (complete_go),
      .set_pending    (set_pending),
      .msg_fits       (msg_fits),
      .msg_fenced     (msg_fenced),
      .adm_fits       (adm_fits),
      .chain_fits     (chain_fits),
      .chain_diff     (chain_diff),
      .pin_valid_d    (pin_valid_d),
      .pin_acquire_d  (pin_acquire_d),
      .dirty_d        (dirty_d),
      .error_d        (error_d),
      .timeout_d      (timeout_d),
      .exceeded_d     (exceeded_d),
      .block_d        (block_d),
      .unblock_d      (unblock_d),
      .cqe_push       (cqe_push),
      .cqe_in         (cqe_in),
      .rtx_push       (rtx_push),
      .rtx_in         (rtx_in),
      .resend_push    (resend_push),
      .resend_in      (resend_in),
      .insert_push    (insert_push),
      .insert_deadline(insert_deadline)
  );

  // Flops written by the decide stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads <= '0;
      fence_wait <= '0;
      blocked <= '0;
      head <= '0;
      count <= '0;
      chain_has <= '0;
    end else begin
      if (d_req.op != STEP_NONE) begin
        blocked[d_req.idx] <= blocked_next;
        head[d_req.idx] <= head_next;
        count[d_req.idx] <= count_next;
        reads[d_req.idx] <= reads_next;
        fence_wait[d_req.idx] <= fence_wait_next;
      end

      unique case (d_req.op)
        STEP_FILL: begin
          count[d_req.idx] <= '0;
          chain_has[d_req.idx] <= '0;
          reads[d_req.idx] <= '0;
          fence_wait[d_req.idx] <= 1'b0;
        end
        STEP_CHAIN: chain_has[d_req.idx][d_req.vc][d_req.path] <= 1'b1;
        default: ;
      endcase

      // A grouping change drops every chain at once, including the one the decide stage writes
      // now. The valid bits are flops, so the chain RAM itself is left alone.
      if (regroup_q) chain_has <= '0;
    end
  end

  // Answers to qh_tx
  logic msg_resp_valid_q;
  logic msg_resp_ok_q;
  logic msg_resp_flush_q;
  logic msg_resp_fence_q;
  logic [PSN_W-1:0] msg_resp_psn_q;
  logic adm_resp_valid_q;
  logic adm_resp_ok_q;
  logic chain_resp_valid_q;
  logic chain_resp_has_q;
  logic [CHAIN_W-1:0] chain_resp_dist_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      msg_resp_valid_q   <= 1'b0;
      adm_resp_valid_q   <= 1'b0;
      chain_resp_valid_q <= 1'b0;
    end else begin
      msg_resp_valid_q   <= (d_req.op == STEP_MSG);
      adm_resp_valid_q   <= (d_req.op == STEP_ADM);
      chain_resp_valid_q <= (d_req.op == STEP_CHAIN);
    end
  end

  always_ff @(posedge clk) begin
    msg_resp_ok_q <= msg_fits;
    msg_resp_flush_q <= st.snd.error;
    msg_resp_fence_q <= msg_fenced;
    msg_resp_psn_q <= st.snd.next_psn;
    // A connection in error admits the rest of a message already started, so qh_tx never waits on
    // a window that can no longer open. Later messages are flushed at their start instead.
    adm_resp_ok_q <= adm_fits;
    chain_resp_has_q <= chain_has_now && chain_fits && (chain_diff != '0);
    chain_resp_dist_q <= chain_diff[CHAIN_W-1:0];
  end

  assign tx.msg_resp_valid = msg_resp_valid_q;
  assign tx.msg_resp_ok = msg_resp_ok_q;
  assign tx.msg_resp_flush = msg_resp_flush_q;
  assign tx.msg_resp_fence = msg_resp_fence_q;
  assign tx.msg_resp_psn = msg_resp_psn_q;
  assign tx.adm_resp_valid = adm_resp_valid_q;
  assign tx.adm_resp_ok = adm_resp_ok_q;
  assign tx.chain_resp_valid = chain_resp_valid_q;
  assign tx.chain_resp_has = chain_resp_has_q;
  assign tx.chain_resp_dist = chain_resp_dist_q;

  // Gather answers two cycles after its request, straight from the merged state word
  always_comb begin
    fill.gather_snd = '0;
    fill.gather_snd.sq_comp = st.snd.sq_comp;
    fill.gather_snd.error = st.snd.error;
    fill.gather_snd.retries = st.snd.retries;
    fill.gather_snd.cwnd = st.snd.cwnd;
    fill.gather_snd.una = st.snd.una;
    fill.gather_snd.next_psn = st.snd.next_psn;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill.snd_dirty <= 1'b0;
    end else begin
      fill.snd_dirty <= dirty_d;
    end
  end

  always_ff @(posedge clk) begin
    fill.snd_dirty_idx <= d_req.idx;
  end

  // Pins. The pin of an emptied table is released only once qh_cq has taken its last completion,
  // because qh_cq reads the connection's send queue from its own table at the entry number and
  // takes a completion only with that read done. Releases wait here while the decide stage takes a
  // pin in the same cycle.
  logic release_push;
  logic release_valid;
  logic [CTX_IDX_W-1:0] release_idx;

  assign release_push = cqe.valid && cqe.ready && cqe_out.unpin;

  qh_fifo #(
      .WIDTH(CTX_IDX_W),
      .DEPTH(2)
  ) u_release_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (release_push),
      .in_ready (release_room),
      .in_data  (cqe_out.idx),
      .out_valid(release_valid),
      .out_ready(!pin_valid_d),
      .out_data (release_idx),
      .count    (release_level)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pin.valid <= 1'b0;
    end else begin
      pin.valid <= pin_valid_d || release_valid;
    end
  end

  always_ff @(posedge clk) begin
    pin.idx <= pin_valid_d ? d_req.idx : release_idx;
    pin.acquire <= pin_valid_d && pin_acquire_d;
  end

  assign pin.is_long = 1'b1;

  // Completions
  qh_fifo #(
      .WIDTH($bits(cqe_entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_cqe_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cqe_push),
      .in_ready (cqe_room),
      .in_data  (cqe_in),
      .out_valid(cqe_head_valid),
      .out_ready(cqe.ready && cqe.valid),
      .out_data (cqe_out),
      .count    (cqe_level)
  );

  assign cqe.valid = cqe_head_valid && (!cqe_out.unpin || release_room);

  assign cqe.cq = cqe_out.cq;
  assign cqe.cqe = cqe_out.cqe;
  assign cqe.ctx_idx = cqe_out.idx;
  assign cqe.queued = cqe_push && cqe_room;
  assign cqe.queued_idx = cqe_in.idx;

  // Timers and resends
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  qh_rel_wheel #(
      .TIME_W(TIME_W)
  ) u_wheel (
      .clk            (clk),
      .rst_n          (rst_n),
      .now            (now),
      .insert_valid   (insert_push),
      .insert_level   (insert_level),
      .insert_idx     (d_req.idx),
      .insert_deadline(insert_deadline),
      .fill_valid     (d_req.op == STEP_FILL),
      .fill_idx       (d_req.idx),
      .due_valid      (wheel_valid),
      .due_ready      (wheel_ready),
      .due_idx        (wheel_idx)
  );

  qh_fifo #(
      .WIDTH($bits(resend_entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_resend_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (resend_push),
      .in_ready (resend_room),
      .in_data  (resend_in),
      .out_valid(resend_valid),
      .out_ready(resend_ready),
      .out_data (resend_out),
      .count    (resend_level)
  );

  qh_fifo #(
      .WIDTH($bits(rtx_entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_rtx_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rtx_push),
      .in_ready (rtx_room),
      .in_data  (rtx_in),
      .out_valid(tx.rtx_valid),
      .out_ready(tx.rtx_ready),
      .out_data (rtx_out),
      .count    (rtx_level)
  );

  assign tx.rtx_idx = rtx_out.idx;
  assign tx.rtx_conn = rtx_out.conn;
  assign tx.rtx_psn = rtx_out.psn;
  assign tx.rtx_first_psn = rtx_out.first_psn;
  assign tx.rtx_wqe_index = rtx_out.wqe_index;

  // Blocking at qh_sq
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sq.block_valid   <= 1'b0;
      sq.unblock_valid <= 1'b0;
    end else begin
      sq.block_valid   <= block_d;
      sq.unblock_valid <= unblock_d;
    end
  end

  always_ff @(posedge clk) begin
    sq.block_conn   <= st.conn;
    sq.unblock_conn <= st.conn;
  end

  // Errors are flushed through the message table, so qh_sq keeps handing the work over
  assign sq.error_valid = 1'b0;
  assign sq.error_conn  = '0;

  // qh_reseq drops the responses of a connection from the cycle it moves to error, and qh_tx stops
  // the admissions of a pinned message that waits for a path that is down
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rdone.close_valid <= 1'b0;
      tx.close_valid <= 1'b0;
    end else begin
      rdone.close_valid <= error_d;
      tx.close_valid <= error_d;
    end
  end

  always_ff @(posedge clk) begin
    rdone.close_idx <= d_req.idx;
    tx.close_idx <= d_req.idx;
  end

  logic error_q;
  logic timeout_q;
  logic exceeded_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_q <= 1'b0;
      timeout_q <= 1'b0;
      exceeded_q <= 1'b0;
    end else begin
      error_q <= error_d;
      timeout_q <= timeout_d;
      exceeded_q <= exceeded_d;
    end
  end

  always_comb begin
    ev = '0;
    ev[EV_CONN_ERROR] = error_q;
    ev[EV_TIMEOUT] = timeout_q;
    ev[EV_RETRY_EXCEEDED] = exceeded_q;
  end

endmodule
