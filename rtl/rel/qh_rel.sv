// Sender reliability state per cached context. Every request from qh_tx, every received
// acknowledgment, every fill or gather and every entry due on the timer wheel goes through one
// two-stage pipeline, in which stage 0 reads the state, chain, first-PSN and message-table RAMs and
// stage 1 (qh_rel_decide) decides, writes them back and answers. A bypass register covers an update
// of the entry read in the cycle before. A lost NAK or an expired backoff finds its message among
// the eight first PSNs and comes round once more to read the WQE index for the resend.
module qh_rel
  import qh_pkg::*;
  import qh_rel_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input qh_cfg_t cfg,
    input logic regroup,

           qh_rel_tx_if.rel     tx,
           qh_ack_if.rel        ack,
           qh_rdone_if.rel      rdone,
           qh_ctx_fill_if.rel   fill,
           qh_ctx_pin_if.holder pin,
           qh_sq_rel_if.rel     sq,
           qh_cqe_if.producer   cqe,
    output qh_events_t          ev
);

  localparam int unsigned CQE_FIFO_DEPTH = 4;
  localparam int unsigned CQE_LEVEL_W = $clog2(CQE_FIFO_DEPTH + 1);

  typedef struct packed {
    logic [CTX_IDX_W-1:0] idx;
    logic [CONN_W-1:0]    conn;
    logic [15:0]          pace_gap;
    rel_snd_t             snd;
  } fill_entry_t;

  typedef struct packed {
    logic [CTX_IDX_W-1:0] idx;
    logic [PSN_W-1:0]     psn;
    qh_cqe_status_e       status;
  } lerr_entry_t;

  // Stage 0 request
  rel_step_e s0_op;
  logic [CTX_IDX_W-1:0] s0_idx;
  logic [SLOT_W-1:0] s0_slot;

  // Stage 1 request
  rel_step_e s1_op;
  logic [CTX_IDX_W-1:0] s1_idx;
  logic [CONN_W-1:0] s1_conn;
  logic [PSN_W-1:0] s1_psn;
  logic [PSN_W-1:0] s1_psn2;
  logic [15:0] s1_npkts;
  logic [7:0] s1_opcode;
  logic [WQE_IDX_W-1:0] s1_wqe_index;
  logic [CQ_W-1:0] s1_cq;
  logic s1_nak;
  qh_nak_e s1_nak_reason;
  logic [N_PATHS-1:0] s1_marks;
  logic [PATH_W-1:0] s1_path;
  logic s1_vc;
  logic s1_fence;
  logic [3:0] s1_answer_status;
  logic s1_answer_last;
  logic s1_unanswered;
  logic [SLOT_W-1:0] s1_slot;
  qh_cqe_status_e s1_status;
  rel_snd_t s1_fill_snd;
  logic [15:0] s1_pace_gap;

  // RAM ports
  rel_state_t state_rd;
  rel_state_t state_wr;
  logic state_we;
  chain_word_t chain_rd;
  chain_word_t chain_wr;
  logic chain_we;
  first_word_t first_rd;
  logic first_we;
  logic [MSG_TABLE*3-1:0] first_be;
  first_word_t first_wr;
  rel_msg_t msg_rd;
  rel_msg_t msg_wr;
  logic msg_we;
  logic [MSGTAB_AW-1:0] msg_waddr;
  answer_word_t answer_rd;
  answer_word_t answer_wr;
  logic answer_we;

  // Bypass of the previous cycle's writes
  logic state_byp_valid;
  logic [CTX_IDX_W-1:0] state_byp_idx;
  rel_state_t state_byp;
  logic chain_byp_valid;
  logic [CTX_IDX_W-1:0] chain_byp_idx;
  chain_word_t chain_byp;
  logic first_byp_valid;
  logic [CTX_IDX_W-1:0] first_byp_idx;
  logic [SLOT_W-1:0] first_byp_slot;
  logic [PSN_W-1:0] first_byp;
  logic answer_byp_valid;
  logic [CTX_IDX_W-1:0] answer_byp_idx;
  answer_word_t answer_byp;

  rel_state_t st;
  chain_word_t chains;
  first_word_t firsts;
  answer_word_t answers;

  // Table bookkeeping in flops
  logic [CTX_ENTRIES-1:0][SLOT_W-1:0] head;
  logic [CTX_ENTRIES-1:0][COUNT_W-1:0] count;
  logic [CTX_ENTRIES-1:0][N_VCS-1:0][N_PATHS-1:0] chain_has;
  logic [CTX_ENTRIES-1:0] pending;

  // Reads and atomics not yet completed, and fenced starts waiting for them
  logic [CTX_ENTRIES-1:0][READS_W-1:0] reads;
  logic [CTX_ENTRIES-1:0] fence_wait;
  logic [READS_W-1:0] reads_next;
  logic fence_wait_next;

  // Reasons to hold a connection at qh_sq, and what qh_sq was last told
  logic [CTX_ENTRIES-1:0] blocked;
  logic block_d;
  logic unblock_d;

  // Timers
  logic [TIME_W-1:0] now;
  logic insert_push;
  logic [TIME_W-1:0] insert_deadline;
  logic insert_room;
  logic wheel_valid;
  logic [CTX_IDX_W-1:0] wheel_idx;
  logic wheel_ok;

  // Resends
  logic rtx_push;
  rtx_entry_t rtx_in;
  rtx_entry_t rtx_out;
  logic [2:0] rtx_level;
  logic resend_push;
  resend_entry_t resend_in;
  resend_entry_t resend_out;
  logic resend_valid;
  logic [2:0] resend_level;
  logic resend_ok;
  logic timeout_d;
  logic exceeded_d;

  // Fill queue
  logic fill_q_valid;
  logic fill_q_ready;
  fill_entry_t fill_q_data;
  fill_entry_t fill_in;

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic lerr_q_room;
  logic [2:0] lerr_q_level;
  logic fill_q_room;
  logic [2:0] fill_q_level;
  logic cqe_room;
  logic rtx_room;
  logic resend_room;
  /* verilator lint_on UNUSEDSIGNAL */

  // Response progress, dropped when full because it only renews a timer
  logic progress_valid;
  logic [CTX_IDX_W-1:0] progress_idx;
  /* verilator lint_off UNUSEDSIGNAL */
  logic progress_room;
  logic [2:0] progress_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // Local error queue
  logic lerr_q_valid;
  logic lerr_q_ready;
  lerr_entry_t lerr_q_data;

  // Completion queue
  logic cqe_push;
  cqe_entry_t cqe_in;
  cqe_entry_t cqe_out;
  logic [CQE_LEVEL_W-1:0] cqe_level;

  // Pending completion pick
  logic pick_valid;
  logic [CTX_IDX_W-1:0] pick_idx;
  logic complete_ok;
  logic ack_ok;
  logic chain_ok;
  logic room_rtx;
  logic room_resend;

  // Fill capture
  assign fill_in = '{
          idx: fill.fill_idx,
          conn: fill.fill_conn,
          pace_gap: fill.fill_rec.ro.pace_gap,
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
      .DEPTH(4)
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
      .DEPTH(4)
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

  qh_fifo #(
      .WIDTH(CTX_IDX_W),
      .DEPTH(4)
  ) u_progress_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rdone.prog_valid && progress_room),
      .in_ready (progress_room),
      .in_data  (rdone.prog_idx),
      .out_valid(progress_valid),
      .out_ready(s0_op == STEP_PROGRESS),
      .out_data (progress_idx),
      .count    (progress_level)
  );

  // ---------------------------------------------------------------------------
  // Stage 0: pick one operation
  // ---------------------------------------------------------------------------

  // The lowest pending entry, found by a tree of pairs and registered. The pick is one cycle
  // behind the pending bits, which is safe: an entry that has just entered stage 1 is kept out by
  // complete_ok, and a completion of an entry with an empty table does nothing.
  localparam int unsigned PICK_LEVELS = CTX_IDX_W;

  logic [PICK_LEVELS:0][CTX_ENTRIES-1:0] pick_tree_valid;
  logic [PICK_LEVELS:0][CTX_ENTRIES-1:0][CTX_IDX_W-1:0] pick_tree_idx;

  always_comb begin
    for (int level = 0; level <= PICK_LEVELS; level++) begin
      for (int i = 0; i < CTX_ENTRIES; i++) begin
        if (level == 0) begin
          pick_tree_valid[level][i] = pending[i];
          pick_tree_idx[level][i]   = CTX_IDX_W'(i);
        end else if (i < (CTX_ENTRIES >> level)) begin
          pick_tree_valid[level][i] = pick_tree_valid[level-1][2*i] ||
              pick_tree_valid[level-1][2*i+1];
          pick_tree_idx[level][i] = pick_tree_valid[level-1][2*i] ?
              pick_tree_idx[level-1][2*i] : pick_tree_idx[level-1][2*i+1];
        end else begin
          pick_tree_valid[level][i] = 1'b0;
          pick_tree_idx[level][i]   = '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
    end else begin
      pick_valid <= pick_tree_valid[PICK_LEVELS][0];
    end
  end

  always_ff @(posedge clk) begin
    pick_idx <= pick_tree_idx[PICK_LEVELS][0];
  end

  // Each queue keeps room for the push of the operation already in stage 1
  assign room_rtx = (rtx_level <= 3'd2);
  assign room_resend = (resend_level <= 3'd2);

  assign ack_ok = ack.valid &&
      (!(ack.nak && ack.nak_reason == NAK_LOST) || room_resend) &&
      (!(ack.nak && ack.nak_reason == NAK_RETRY_LATER) || insert_room);

  // A completion needs room for its entry, and must not overtake one of the same entry
  assign complete_ok = pick_valid && (cqe_level <= ($bits(
      cqe_level
  ))'(CQE_FIFO_DEPTH - 2)) && !(s1_op != STEP_NONE && s1_idx == pick_idx);

  // These two read the head or a stored slot of the message table, so they wait out a change of
  // the same entry in stage 1
  assign resend_ok = resend_valid && room_rtx && !(s1_op != STEP_NONE && s1_idx == resend_out.idx);
  assign wheel_ok = wheel_valid && room_resend && insert_room &&
      !(s1_op != STEP_NONE && s1_idx == wheel_idx);

  assign chain_ok = tx.chain_valid && insert_room;

  always_comb begin
    s0_op  = STEP_NONE;
    s0_idx = '0;
    if (fill.gather_valid) begin
      s0_op  = STEP_GATHER;
      s0_idx = fill.gather_idx;
    end else if (fill_q_valid) begin
      s0_op  = STEP_FILL;
      s0_idx = fill_q_data.idx;
    end else if (lerr_q_valid) begin
      s0_op  = STEP_LERR;
      s0_idx = lerr_q_data.idx;
    end else if (ack_ok) begin
      s0_op  = STEP_ACK;
      s0_idx = ack.idx;
    end else if (rdone.rec_valid) begin
      s0_op  = STEP_ANSWER;
      s0_idx = rdone.rec_idx;
    end else if (complete_ok) begin
      s0_op  = STEP_COMPLETE;
      s0_idx = pick_idx;
    end else if (resend_ok) begin
      s0_op  = STEP_RESEND;
      s0_idx = resend_out.idx;
    end else if (wheel_ok) begin
      s0_op  = STEP_WHEEL;
      s0_idx = wheel_idx;
    end else if (progress_valid) begin
      s0_op  = STEP_PROGRESS;
      s0_idx = progress_idx;
    end else if (chain_ok) begin
      s0_op  = STEP_CHAIN;
      s0_idx = tx.chain_idx;
    end else if (tx.adm_valid) begin
      s0_op  = STEP_ADM;
      s0_idx = tx.adm_idx;
    end else if (tx.msg_valid) begin
      s0_op  = STEP_MSG;
      s0_idx = tx.msg_idx;
    end
    s0_slot = (s0_op == STEP_RESEND) ? resend_out.slot : head[s0_idx];
  end

  assign fill_q_ready = (s0_op == STEP_FILL);
  assign lerr_q_ready = (s0_op == STEP_LERR);
  assign ack.ready = (s0_op == STEP_ACK);
  assign rdone.rec_ready = (s0_op == STEP_ANSWER);
  assign tx.chain_ready = (s0_op == STEP_CHAIN);
  assign tx.adm_ready = (s0_op == STEP_ADM);
  assign tx.msg_ready = (s0_op == STEP_MSG);

  // ---------------------------------------------------------------------------
  // RAMs
  // ---------------------------------------------------------------------------

  qh_ram_1r1w #(
      .WIDTH($bits(rel_state_t)),
      .DEPTH(CTX_ENTRIES)
  ) u_state_ram (
      .clk    (clk),
      .rd_en  (s0_op != STEP_NONE),
      .rd_addr(s0_idx),
      .rd_data(state_rd),
      .wr_en  (state_we),
      .wr_addr(s1_idx),
      .wr_data(state_wr)
  );

  qh_ram_1r1w #(
      .WIDTH($bits(chain_word_t)),
      .DEPTH(CTX_ENTRIES)
  ) u_chain_ram (
      .clk    (clk),
      .rd_en  (s0_op == STEP_CHAIN),
      .rd_addr(s0_idx),
      .rd_data(chain_rd),
      .wr_en  (chain_we),
      .wr_addr(s1_idx),
      .wr_data(chain_wr)
  );

  // First PSN of each message, one 24-bit lane per table slot
  qh_ram_1r1w_be #(
      .WIDTH($bits(first_word_t)),
      .DEPTH(CTX_ENTRIES)
  ) u_first_ram (
      .clk    (clk),
      .rd_en  (s0_op != STEP_NONE),
      .rd_addr(s0_idx),
      .rd_data(first_rd),
      .wr_en  (first_we),
      .wr_addr(s1_idx),
      .wr_be  (first_be),
      .wr_data(first_wr)
  );

  // Answer state of the eight slots of a table, all compared at once
  qh_ram_1r1w #(
      .WIDTH($bits(answer_word_t)),
      .DEPTH(CTX_ENTRIES)
  ) u_answer_ram (
      .clk    (clk),
      .rd_en  (s0_op != STEP_NONE),
      .rd_addr(s0_idx),
      .rd_data(answer_rd),
      .wr_en  (answer_we),
      .wr_addr(s1_idx),
      .wr_data(answer_wr)
  );

  qh_ram_1r1w #(
      .WIDTH($bits(rel_msg_t)),
      .DEPTH(CTX_ENTRIES * MSG_TABLE)
  ) u_msg_ram (
      .clk    (clk),
      .rd_en  (s0_op == STEP_COMPLETE || s0_op == STEP_WHEEL || s0_op == STEP_RESEND),
      .rd_addr({s0_idx, s0_slot}),
      .rd_data(msg_rd),
      .wr_en  (msg_we),
      .wr_addr(msg_waddr),
      .wr_data(msg_wr)
  );

  // ---------------------------------------------------------------------------
  // Stage 1 registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_op <= STEP_NONE;
    end else begin
      s1_op <= s0_op;
    end
  end

  always_ff @(posedge clk) begin
    s1_idx <= s0_idx;
    s1_conn <= ack.conn;
    s1_psn <= ack.cum_psn;
    s1_psn2 <= ack.nak_psn;
    s1_nak <= ack.nak;
    s1_nak_reason <= ack.nak_reason;
    s1_marks <= ack.marks;
    s1_npkts <= tx.msg_npkts;
    s1_opcode <= tx.msg_opcode;
    s1_wqe_index <= tx.msg_wqe_index;
    s1_cq <= tx.msg_cq;
    s1_path <= tx.chain_path;
    s1_vc <= tx.chain_vc;
    s1_fence <= tx.msg_fence;
    s1_answer_status <= rdone.rec_status;
    s1_answer_last <= rdone.rec_last;
    s1_unanswered <= resend_out.unanswered;
    s1_slot <= s0_slot;
    s1_status <= lerr_q_data.status;
    s1_fill_snd <= fill_q_data.snd;
    s1_pace_gap <= fill_q_data.pace_gap;
    unique case (s0_op)
      STEP_FILL: s1_conn <= fill_q_data.conn;
      STEP_LERR: s1_psn <= lerr_q_data.psn;
      STEP_RESEND: begin
        s1_conn <= resend_out.conn;
        s1_psn  <= resend_out.psn;
        s1_psn2 <= resend_out.first_psn;
      end
      STEP_ANSWER: begin
        s1_psn  <= rdone.rec_req_psn;
        s1_psn2 <= rdone.rec_req_psn + 1'b1;
      end
      STEP_CHAIN: s1_psn <= tx.chain_psn;
      STEP_ADM: s1_psn <= tx.adm_psn;
      default: ;
    endcase
  end

  assign st = (state_byp_valid && state_byp_idx == s1_idx) ? state_byp : state_rd;
  assign chains = (chain_byp_valid && chain_byp_idx == s1_idx) ? chain_byp : chain_rd;
  assign answers = (answer_byp_valid && answer_byp_idx == s1_idx) ? answer_byp : answer_rd;

  always_comb begin
    firsts = first_rd;
    if (first_byp_valid && first_byp_idx == s1_idx) firsts[first_byp_slot] = first_byp;
  end

  // ---------------------------------------------------------------------------
  // Stage 1: decide
  // ---------------------------------------------------------------------------

  logic [COUNT_W-1:0] cnt;
  logic [COUNT_W-1:0] count_next;
  logic [SLOT_W-1:0] hd;
  logic [PSN_W-1:0] chain_diff;
  logic chain_fits;
  logic msg_fits;
  logic adm_fits;
  logic complete_go;

  // Responses, registered
  logic msg_resp_valid_q;
  logic msg_resp_ok_q;
  logic msg_resp_flush_q;
  logic msg_fenced;
  logic msg_resp_fence_q;
  logic [PSN_W-1:0] msg_resp_psn_q;
  logic adm_resp_valid_q;
  logic adm_resp_ok_q;
  logic chain_resp_valid_q;
  logic chain_resp_has_q;
  logic [CHAIN_W-1:0] chain_resp_dist_q;
  rel_snd_t gather_q;
  logic set_pending;
  logic pin_valid_d;
  logic pin_acquire_d;
  logic dirty_d;
  logic error_d;
  logic error_q;

  assign cnt = count[s1_idx];
  assign hd  = head[s1_idx];

  qh_rel_decide u_decide (
      .cfg             (cfg),
      .now             (now),
      .s1_op           (s1_op),
      .s1_idx          (s1_idx),
      .s1_conn         (s1_conn),
      .s1_psn          (s1_psn),
      .s1_psn2         (s1_psn2),
      .s1_npkts        (s1_npkts),
      .s1_opcode       (s1_opcode),
      .s1_wqe_index    (s1_wqe_index),
      .s1_cq           (s1_cq),
      .s1_nak          (s1_nak),
      .s1_nak_reason   (s1_nak_reason),
      .s1_marks        (s1_marks),
      .s1_path         (s1_path),
      .s1_vc           (s1_vc),
      .s1_fence        (s1_fence),
      .s1_answer_status(s1_answer_status),
      .s1_answer_last  (s1_answer_last),
      .s1_unanswered   (s1_unanswered),
      .s1_slot         (s1_slot),
      .s1_status       (s1_status),
      .s1_fill_snd     (s1_fill_snd),
      .s1_pace_gap     (s1_pace_gap),
      .st              (st),
      .chains          (chains),
      .firsts          (firsts),
      .msg_rd          (msg_rd),
      .answers         (answers),
      .cnt             (cnt),
      .hd              (hd),
      .reads           (reads[s1_idx]),
      .fence_wait      (fence_wait[s1_idx]),
      .blocked         (blocked[s1_idx]),
      .state_we        (state_we),
      .state_wr        (state_wr),
      .chain_we        (chain_we),
      .chain_wr        (chain_wr),
      .first_we        (first_we),
      .first_be        (first_be),
      .first_wr        (first_wr),
      .msg_we          (msg_we),
      .msg_wr          (msg_wr),
      .msg_waddr       (msg_waddr),
      .answer_we       (answer_we),
      .answer_wr       (answer_wr),
      .count_next      (count_next),
      .reads_next      (reads_next),
      .fence_wait_next (fence_wait_next),
      .complete_go     (complete_go),
      .set_pending     (set_pending),
      .msg_fits        (msg_fits),
      .msg_fenced      (msg_fenced),
      .adm_fits        (adm_fits),
      .chain_fits      (chain_fits),
      .chain_diff      (chain_diff),
      .pin_valid_d     (pin_valid_d),
      .pin_acquire_d   (pin_acquire_d),
      .dirty_d         (dirty_d),
      .error_d         (error_d),
      .timeout_d       (timeout_d),
      .exceeded_d      (exceeded_d),
      .block_d         (block_d),
      .unblock_d       (unblock_d),
      .cqe_push        (cqe_push),
      .cqe_in          (cqe_in),
      .rtx_push        (rtx_push),
      .rtx_in          (rtx_in),
      .resend_push     (resend_push),
      .resend_in       (resend_in),
      .insert_push     (insert_push),
      .insert_deadline (insert_deadline)
  );

  // ---------------------------------------------------------------------------
  // Stage 1: commit
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_byp_valid <= 1'b0;
      chain_byp_valid <= 1'b0;
      first_byp_valid <= 1'b0;
      answer_byp_valid <= 1'b0;
      pending <= '0;
      reads <= '0;
      fence_wait <= '0;
      blocked <= '0;
      head <= '0;
      count <= '0;
      chain_has <= '0;
    end else begin
      state_byp_valid  <= state_we;
      chain_byp_valid  <= chain_we;
      first_byp_valid  <= first_we;
      answer_byp_valid <= answer_we;

      if (s0_op == STEP_COMPLETE) pending[s0_idx] <= 1'b0;
      if (set_pending) pending[s1_idx] <= 1'b1;
      if (block_d) blocked[s1_idx] <= 1'b1;
      if (unblock_d) blocked[s1_idx] <= 1'b0;
      count[s1_idx] <= count_next;
      reads[s1_idx] <= reads_next;
      fence_wait[s1_idx] <= fence_wait_next;

      unique case (s1_op)
        STEP_FILL: begin
          head[s1_idx] <= '0;
          count[s1_idx] <= '0;
          chain_has[s1_idx] <= '0;
          reads[s1_idx] <= '0;
          fence_wait[s1_idx] <= 1'b0;
          pending[s1_idx] <= 1'b0;
          blocked[s1_idx] <= 1'b0;
        end
        STEP_COMPLETE: if (complete_go) head[s1_idx] <= hd + 1'b1;
        STEP_CHAIN: chain_has[s1_idx][s1_vc][s1_path] <= 1'b1;
        default: ;
      endcase

      // A grouping change drops every chain at once, including the one stage 1 writes now. The
      // valid bits are flops, so the chain RAM itself is left alone.
      if (regroup) chain_has <= '0;
    end
  end

  always_ff @(posedge clk) begin
    state_byp_idx <= s1_idx;
    state_byp <= state_wr;
    chain_byp_idx <= s1_idx;
    chain_byp <= chain_wr;
    first_byp_idx <= s1_idx;
    first_byp_slot <= msg_waddr[SLOT_W-1:0];
    first_byp <= st.snd.next_psn;
    answer_byp_idx <= s1_idx;
    answer_byp <= answer_wr;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      msg_resp_valid_q   <= 1'b0;
      adm_resp_valid_q   <= 1'b0;
      chain_resp_valid_q <= 1'b0;
    end else begin
      msg_resp_valid_q   <= (s1_op == STEP_MSG);
      adm_resp_valid_q   <= (s1_op == STEP_ADM);
      chain_resp_valid_q <= (s1_op == STEP_CHAIN);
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
    chain_resp_has_q <= chain_has[s1_idx][s1_vc][s1_path] && chain_fits && (chain_diff != '0);
    chain_resp_dist_q <= chain_diff[CHAIN_W-1:0];
    gather_q <= st.snd;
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

  // Gather answers two cycles after its request
  always_comb begin
    fill.gather_snd = '0;
    fill.gather_snd.sq_comp = gather_q.sq_comp;
    fill.gather_snd.error = gather_q.error;
    fill.gather_snd.retries = gather_q.retries;
    fill.gather_snd.cwnd = gather_q.cwnd;
    fill.gather_snd.una = gather_q.una;
    fill.gather_snd.next_psn = gather_q.next_psn;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill.snd_dirty <= 1'b0;
      pin.valid <= 1'b0;
    end else begin
      fill.snd_dirty <= dirty_d;
      pin.valid <= pin_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    fill.snd_dirty_idx <= s1_idx;
    pin.idx <= s1_idx;
    pin.acquire <= pin_acquire_d;
  end

  assign pin.is_long = 1'b1;

  // ---------------------------------------------------------------------------
  // Completions
  // ---------------------------------------------------------------------------

  qh_fifo #(
      .WIDTH($bits(cqe_entry_t)),
      .DEPTH(CQE_FIFO_DEPTH)
  ) u_cqe_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cqe_push),
      .in_ready (cqe_room),
      .in_data  (cqe_in),
      .out_valid(cqe.valid),
      .out_ready(cqe.ready),
      .out_data (cqe_out),
      .count    (cqe_level)
  );

  assign cqe.cq = cqe_out.cq;
  assign cqe.cqe = cqe_out.cqe;
  assign cqe.ctx_idx = cqe_out.idx;
  assign cqe.queued = cqe_push && cqe_room;
  assign cqe.queued_idx = cqe_in.idx;

  // ---------------------------------------------------------------------------
  // Timers and resends
  // ---------------------------------------------------------------------------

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
      .insert_room    (insert_room),
      .insert_idx     (s1_idx),
      .insert_deadline(insert_deadline),
      .fill_valid     (s1_op == STEP_FILL),
      .fill_idx       (s1_idx),
      .due_valid      (wheel_valid),
      .due_ready      (s0_op == STEP_WHEEL),
      .due_idx        (wheel_idx)
  );

  qh_fifo #(
      .WIDTH($bits(resend_entry_t)),
      .DEPTH(4)
  ) u_resend_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (resend_push),
      .in_ready (resend_room),
      .in_data  (resend_in),
      .out_valid(resend_valid),
      .out_ready(s0_op == STEP_RESEND),
      .out_data (resend_out),
      .count    (resend_level)
  );

  qh_fifo #(
      .WIDTH($bits(rtx_entry_t)),
      .DEPTH(4)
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

  // qh_reseq drops the responses of a connection from the cycle it moves to error
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rdone.close_valid <= 1'b0;
    end else begin
      rdone.close_valid <= error_d;
    end
  end

  always_ff @(posedge clk) begin
    rdone.close_idx <= s1_idx;
  end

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
