// Pick stage of qh_rel. One operation a cycle is chosen by fixed priority among the sources and
// registered with its fields, so the RAM reads of the next cycle take their address straight from
// the request register. The pending and progress bits of every entry live here with their
// registered lowest-bit trees.
module qh_rel_pick
  import qh_pkg::*;
  import qh_rel_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sources with a handshake
    qh_rel_tx_if.rel tx,
    qh_ack_if.rel    ack,
    qh_rdone_if.rel  rdone,

    input logic                 gather_valid,
    input logic [CTX_IDX_W-1:0] gather_idx,

    // Queues in front of the pipeline
    input  logic                          fill_q_valid,
    output logic                          fill_q_ready,
    // The pinned path of a fill is taken by qh_rel_paths
    /* verilator lint_off UNUSEDSIGNAL */
    input  fill_entry_t                   fill_q_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          lerr_q_valid,
    output logic                          lerr_q_ready,
    input  lerr_entry_t                   lerr_q_data,
    input  logic                          resend_valid,
    output logic                          resend_ready,
    input  resend_entry_t                 resend_data,
    input  logic                          wheel_valid,
    output logic                          wheel_ready,
    input  logic          [CTX_IDX_W-1:0] wheel_idx,

    // Hold passes of entries whose pinned path went down or came up
    input  logic                 hold_found,
    input  logic [CTX_IDX_W-1:0] hold_idx,
    output logic                 hold_ready,

    // Room behind the decide stage for two more pushes
    input logic cqe_space,
    input logic resend_space,
    input logic rtx_space,
    input logic insert_space,

    // Bit updates from the decide stage
    input logic                 set_pending,
    input logic                 clear_entry,
    input logic [CTX_IDX_W-1:0] decide_idx,

    // Request in the read stage, with the RAMs it reads
    output rel_req_t req,
    output logic     rd_state,
    output logic     rd_chain,
    output logic     rd_msg
);

  // Pending completions and progress events
  logic [CTX_ENTRIES-1:0] pending;
  logic [CTX_ENTRIES-1:0] progress;
  logic pending_found;
  logic [CTX_IDX_W-1:0] pending_idx;
  logic progress_found;
  logic [CTX_IDX_W-1:0] progress_idx;

  qh_rel_lowest u_pending_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .bits (pending),
      .found(pending_found),
      .idx  (pending_idx)
  );

  qh_rel_lowest u_progress_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .bits (progress),
      .found(progress_found),
      .idx  (progress_idx)
  );

  // Readiness of each source
  logic ack_ok;
  logic complete_ok;
  logic resend_ok;
  logic wheel_ok;
  logic chain_ok;
  logic msg_ok;
  logic hold_ok;

  assign ack_ok = ack.valid && (!(ack.nak && ack.nak_reason == NAK_LOST) || resend_space) &&
      (!(ack.nak && ack.nak_reason == NAK_RETRY_LATER) || insert_space);
  // The trees still show the entry picked last cycle, whose bit is already clear, so completions
  // and hold passes skip the cycle after one of their own. This keeps a compare with the request
  // register out of the priority chain.
  logic complete_last;
  logic hold_last;

  assign complete_ok = pending_found && cqe_space && !complete_last;
  assign resend_ok = resend_valid && rtx_space;
  assign wheel_ok = wheel_valid && resend_space && insert_space;
  assign chain_ok = tx.chain_valid && insert_space;
  assign hold_ok = hold_found && !hold_last;

  // A message start waits while a local error is queued or arriving, because the error may be for
  // an earlier message of the same connection and the start must then be flushed
  assign msg_ok = tx.msg_valid && !lerr_q_valid && !tx.lerr_valid;

  // Priority. Gathers and fills come first. Local errors, acknowledgments and answers come next,
  // except in the cycle after one of them was taken while a later source waited, so that a flood
  // of acknowledgments leaves every other cycle to completions, resends and qh_tx.
  logic high_ready;
  logic low_ready;
  logic low_turn;
  rel_step_e op;
  rel_step_e high_op;
  rel_step_e low_op;
  logic [CTX_IDX_W-1:0] idx;
  logic [CTX_IDX_W-1:0] high_idx;
  logic [CTX_IDX_W-1:0] low_idx;

  always_comb begin
    high_op  = STEP_NONE;
    high_idx = '0;
    if (lerr_q_valid) begin
      high_op  = STEP_LERR;
      high_idx = lerr_q_data.idx;
    end else if (ack_ok) begin
      high_op  = STEP_ACK;
      high_idx = ack.idx;
    end else if (rdone.rec_valid) begin
      high_op  = STEP_ANSWER;
      high_idx = rdone.rec_idx;
    end
  end

  always_comb begin
    low_op  = STEP_NONE;
    low_idx = '0;
    if (complete_ok) begin
      low_op  = STEP_COMPLETE;
      low_idx = pending_idx;
    end else if (resend_ok) begin
      low_op  = STEP_RESEND;
      low_idx = resend_data.idx;
    end else if (wheel_ok) begin
      low_op  = STEP_WHEEL;
      low_idx = wheel_idx;
    end else if (progress_found) begin
      low_op  = STEP_PROGRESS;
      low_idx = progress_idx;
    end else if (hold_ok) begin
      low_op  = STEP_HOLD;
      low_idx = hold_idx;
    end else if (chain_ok) begin
      low_op  = STEP_CHAIN;
      low_idx = tx.chain_idx;
    end else if (tx.adm_valid) begin
      low_op  = STEP_ADM;
      low_idx = tx.adm_idx;
    end else if (msg_ok) begin
      low_op  = STEP_MSG;
      low_idx = tx.msg_idx;
    end
  end

  assign high_ready = (high_op != STEP_NONE);
  assign low_ready  = (low_op != STEP_NONE);

  always_comb begin
    op  = STEP_NONE;
    idx = '0;
    if (gather_valid) begin
      op  = STEP_GATHER;
      idx = gather_idx;
    end else if (fill_q_valid) begin
      op  = STEP_FILL;
      idx = fill_q_data.idx;
    end else if (high_ready && !(low_turn && low_ready)) begin
      op  = high_op;
      idx = high_idx;
    end else if (low_ready) begin
      op  = low_op;
      idx = low_idx;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_turn <= 1'b0;
    end else if (low_ready) begin
      low_turn <= (op == high_op) && high_ready;
    end
  end

  assign fill_q_ready = (op == STEP_FILL);
  assign lerr_q_ready = (op == STEP_LERR);
  assign ack.ready = (op == STEP_ACK);
  assign rdone.rec_ready = (op == STEP_ANSWER);
  assign resend_ready = (op == STEP_RESEND);
  assign wheel_ready = (op == STEP_WHEEL);
  assign hold_ready = (op == STEP_HOLD);
  assign tx.chain_ready = (op == STEP_CHAIN);
  assign tx.adm_ready = (op == STEP_ADM);
  assign tx.msg_ready = (op == STEP_MSG);

  // Bits. A set from the decide stage or a new event wins over the pick's clear, and a fill
  // clears what is left of the previous connection. The end of a resend looks for completions
  // again, because they were held while it was out.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending  <= '0;
      progress <= '0;
    end else begin
      if (op == STEP_COMPLETE) pending[idx] <= 1'b0;
      if (clear_entry) pending[decide_idx] <= 1'b0;
      if (set_pending) pending[decide_idx] <= 1'b1;
      if (tx.rtx_done) pending[tx.rtx_done_idx] <= 1'b1;

      if (op == STEP_PROGRESS) progress[idx] <= 1'b0;
      if (clear_entry) progress[decide_idx] <= 1'b0;
      if (rdone.prog_valid) progress[rdone.prog_idx] <= 1'b1;
    end
  end

  // Request register
  rel_req_t pick_req;

  always_comb begin
    pick_req = '{
        op: op,
        idx: idx,
        conn: ack.conn,
        psn: ack.cum_psn,
        psn2: ack.nak_psn,
        npkts: tx.msg_npkts,
        opcode: tx.msg_opcode,
        wqe_index: tx.msg_wqe_index,
        cq: tx.msg_cq,
        nak: ack.nak,
        nak_reason: ack.nak_reason,
        marks: ack.marks,
        path: tx.chain_path,
        vc: tx.chain_vc,
        fence: tx.msg_fence,
        answer_status: rdone.rec_status,
        answer_last: rdone.rec_last,
        unanswered: resend_data.unanswered,
        slot: resend_data.slot,
        status: lerr_q_data.status,
        fill_snd: fill_q_data.snd,
        pace_gap: fill_q_data.pace_gap
    };
    unique case (op)
      STEP_FILL: pick_req.conn = fill_q_data.conn;
      STEP_LERR: pick_req.psn = lerr_q_data.psn;
      STEP_RESEND: begin
        pick_req.conn = resend_data.conn;
        pick_req.psn  = resend_data.psn;
        pick_req.psn2 = resend_data.first_psn;
      end
      STEP_ANSWER: begin
        pick_req.psn  = rdone.rec_req_psn;
        pick_req.psn2 = rdone.rec_req_psn + 1'b1;
      end
      STEP_CHAIN: pick_req.psn = tx.chain_psn;
      STEP_ADM: pick_req.psn = tx.adm_psn;
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req <= '0;
      rd_state <= 1'b0;
      rd_chain <= 1'b0;
      rd_msg <= 1'b0;
      complete_last <= 1'b0;
      hold_last <= 1'b0;
    end else begin
      req <= pick_req;
      complete_last <= (op == STEP_COMPLETE);
      hold_last <= (op == STEP_HOLD);
      rd_state <= (op != STEP_NONE);
      rd_chain <= (op == STEP_CHAIN);
      rd_msg <= (op == STEP_COMPLETE) || (op == STEP_WHEEL) || (op == STEP_RESEND) ||
          (op == STEP_ACK) || (op == STEP_ANSWER);
    end
  end

endmodule
