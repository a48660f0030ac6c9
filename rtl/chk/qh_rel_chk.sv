// Checker bound into qh_rel
module qh_rel_chk
  import qh_pkg::*;
  import qh_rel_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic fill_valid,
    input logic fill_q_room,
    input logic lerr_valid,
    input logic lerr_q_room,
    input logic cqe_push,
    input logic cqe_room,
    input logic cqe_valid,
    input logic cqe_ready,
    input logic [CQ_W-1:0] cqe_cq,
    input qh_cqe_t cqe_entry,
    input logic msg_valid,
    input logic msg_ready,
    input logic [15:0] msg_npkts,
    input logic msg_resp_valid,
    input logic msg_resp_ok,
    input logic msg_resp_fence,
    input logic adm_valid,
    input logic adm_ready,
    input logic adm_resp_valid,
    input logic chain_valid,
    input logic chain_ready,
    input logic chain_resp_valid,
    input logic chain_resp_has,
    input logic regroup,
    input logic [CTX_ENTRIES-1:0][N_VCS-1:0][N_PATHS-1:0] chain_has,
    input logic gather_valid,
    input logic [CTX_ENTRIES-1:0][3:0] count,
    input logic [CTX_ENTRIES-1:0][2:0] reads,
    input logic rtx_push,
    input logic rtx_room,
    input logic resend_push,
    input logic resend_room,
    input logic insert_push,
    input logic insert_in_ready,
    input logic block_valid,
    input logic unblock_valid,

    // Decide stage
    input rel_req_t d_req,
    input logic [PSN_W-1:0] una,
    input logic [PSN_W-1:0] next_psn,
    input logic [PSN_W-1:0] head_first,
    input logic error,
    input logic [CWND_W-1:0] window,
    input logic adm_fits,
    input msg_row_t msgs,
    input logic [SLOT_W-1:0] hd,
    input logic [COUNT_W-1:0] cnt,
    input logic [PSN_W-1:0] lookup_psn,
    input logic chain_has_now,
    input logic chain_fits,
    input logic [PSN_W-1:0] chain_diff
);

  a_fill_room :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> fill_q_room);

  a_lerr_room :
  assert property (@(posedge clk) disable iff (!rst_n) lerr_valid |-> lerr_q_room);

  a_cqe_room :
  assert property (@(posedge clk) disable iff (!rst_n) cqe_push |-> cqe_room);

  a_msg_npkts :
  assert property (@(posedge clk) disable iff (!rst_n) msg_valid |-> msg_npkts != '0);

  a_msg_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
                   msg_valid && msg_ready |-> ##3 msg_resp_valid);

  a_fence_refuses :
  assert property (@(posedge clk) disable iff (!rst_n)
                   msg_resp_valid && msg_resp_fence |-> !msg_resp_ok);

  a_adm_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
                   adm_valid && adm_ready |-> ##3 adm_resp_valid);

  // Grouping change
  a_regroup_clears :
  assert property (@(posedge clk) disable iff (!rst_n) regroup |-> ##2 chain_has == '0);

  a_regroup_no_chain :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chain_valid && chain_ready && regroup |-> ##3 !chain_resp_has);

  a_chain_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chain_valid && chain_ready |-> ##3 chain_resp_valid);

  a_gather_not_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gather_valid |-> !msg_ready && !adm_ready && !chain_ready);

  a_cqe_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cqe_valid && !cqe_ready |=> cqe_valid && $stable(
      cqe_cq
  ) && $stable(
      cqe_entry
  ));

  a_rtx_room :
  assert property (@(posedge clk) disable iff (!rst_n) rtx_push |-> rtx_room);

  a_resend_room :
  assert property (@(posedge clk) disable iff (!rst_n) resend_push |-> resend_room);

  a_insert_room :
  assert property (@(posedge clk) disable iff (!rst_n) insert_push |-> insert_in_ready);

  a_hold_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(block_valid && unblock_valid));

  // Admission stays below una plus the window
  a_adm_window :
  assert property (@(posedge clk) disable iff (!rst_n)
                   d_req.op == STEP_ADM && adm_fits && !error |->
                   (d_req.psn - una) < PSN_W'(window));

  // A reserved PSN belongs to exactly one message of the table. Flushed messages take no PSNs, so
  // the check is left out in error.
  logic [MSG_TABLE-1:0] owner;
  logic row_read;
  logic probe_reserved;

  always_comb begin
    logic [ PSN_W-1:0] first;
    logic [SLOT_W-1:0] slot;
    first = head_first;
    owner = '0;
    for (int k = 0; k < MSG_TABLE; k++) begin
      slot = hd + SLOT_W'(k);
      if (COUNT_W'(k) < cnt) begin
        owner[k] = ((lookup_psn - first) <= (msgs[slot].last_psn - first));
        first = msgs[slot].last_psn + 1'b1;
      end
    end
  end

  assign row_read = d_req.op inside {STEP_ACK, STEP_ANSWER, STEP_COMPLETE, STEP_WHEEL, STEP_RESEND};
  assign probe_reserved = (lookup_psn - head_first) < (next_psn - head_first);

  a_one_message :
  assert property (@(posedge clk) disable iff (!rst_n)
                   row_read && !error && cnt != '0 && probe_reserved |-> $onehot(
      owner
  ));

  // The chain answer names the last packet granted on the path, kept here for every entry
  logic [CTX_ENTRIES-1:0][N_VCS-1:0][N_PATHS-1:0] sent_valid;
  logic [CTX_ENTRIES-1:0][N_VCS-1:0][N_PATHS-1:0][PSN_W-1:0] sent_psn;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_valid <= '0;
    end else begin
      if (d_req.op == STEP_FILL) sent_valid[d_req.idx] <= '0;
      if (d_req.op == STEP_CHAIN) begin
        sent_valid[d_req.idx][d_req.vc][d_req.path] <= 1'b1;
        sent_psn[d_req.idx][d_req.vc][d_req.path]   <= d_req.psn;
      end
    end
  end

  a_chain_previous :
  assert property (@(posedge clk) disable iff (!rst_n)
                   d_req.op == STEP_CHAIN && chain_has_now && chain_fits && chain_diff != '0 |->
                   sent_valid[d_req.idx][d_req.vc][d_req.path] &&
                   chain_diff == d_req.psn - sent_psn[d_req.idx][d_req.vc][d_req.path]);

  for (genvar i = 0; i < CTX_ENTRIES; i++) begin : g_count
    a_table_bound :
    assert property (@(posedge clk) disable iff (!rst_n) count[i] <= 4'(MSG_TABLE));

    a_reads_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
                     reads[i] <= 3'(MSG_TABLE_REQ) && 4'(reads[i]) <= count[i]);
  end

endmodule

bind qh_rel qh_rel_chk u_rel_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .fill_valid      (fill.fill_valid),
    .fill_q_room     (fill_q_room),
    .lerr_valid      (tx.lerr_valid),
    .lerr_q_room     (lerr_q_room),
    .cqe_push        (cqe_push),
    .cqe_room        (cqe_room),
    .cqe_valid       (cqe.valid),
    .cqe_ready       (cqe.ready),
    .cqe_cq          (cqe.cq),
    .cqe_entry       (cqe.cqe),
    .msg_valid       (tx.msg_valid),
    .msg_ready       (tx.msg_ready),
    .msg_npkts       (tx.msg_npkts),
    .msg_resp_valid  (tx.msg_resp_valid),
    .msg_resp_ok     (tx.msg_resp_ok),
    .msg_resp_fence  (tx.msg_resp_fence),
    .adm_valid       (tx.adm_valid),
    .adm_ready       (tx.adm_ready),
    .adm_resp_valid  (tx.adm_resp_valid),
    .chain_valid     (tx.chain_valid),
    .chain_ready     (tx.chain_ready),
    .chain_resp_valid(tx.chain_resp_valid),
    .chain_resp_has  (tx.chain_resp_has),
    .regroup         (regroup),
    .chain_has       (chain_has),
    .gather_valid    (fill.gather_valid),
    .count           (count),
    .reads           (reads),
    .rtx_push        (rtx_push),
    .rtx_room        (rtx_room),
    .resend_push     (resend_push),
    .resend_room     (resend_room),
    .insert_push     (insert_push),
    .insert_in_ready (u_wheel.queue_in_ready),
    .block_valid     (sq.block_valid),
    .unblock_valid   (sq.unblock_valid),
    .d_req           (d_req),
    .una             (st.snd.una),
    .next_psn        (st.snd.next_psn),
    .head_first      (st.head_first),
    .error           (st.snd.error),
    .window          (u_decide.window),
    .adm_fits        (adm_fits),
    .msgs            (msgs),
    .hd              (hd),
    .cnt             (cnt),
    .lookup_psn      (u_decide.lookup_psn),
    .chain_has_now   (chain_has_now),
    .chain_fits      (chain_fits),
    .chain_diff      (chain_diff)
);
