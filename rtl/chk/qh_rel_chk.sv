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
    input logic cqe_unpin,
    input logic release_room,
    input logic pin_valid,
    input logic pin_acquire,
    input logic release_valid,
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
    input logic [PSN_W-1:0] head_first_wr,
    input logic [WQE_IDX_W-1:0] sq_comp,
    input logic error,
    input logic [CWND_W-1:0] window,
    input logic adm_fits,
    input msg_row_t msgs,
    input logic [SLOT_W-1:0] hd,
    input logic [COUNT_W-1:0] cnt,
    input logic [PSN_W-1:0] lookup_psn,
    input logic chain_has_now,
    input logic chain_fits,
    input logic [CHAIN_KEEP_W-1:0] chain_diff,

    // Resends and the messages they read
    input logic msg_we,
    input logic [SLOT_W-1:0] msg_wslot,
    input rel_msg_t msg_wr,
    input logic complete_go,
    input logic rtx_valid,
    input logic rtx_ready,
    input logic [CTX_IDX_W-1:0] rtx_idx,
    input logic [PSN_W-1:0] rtx_psn,
    input logic [PSN_W-1:0] rtx_first_psn,
    input logic [WQE_IDX_W-1:0] rtx_wqe_index,
    input logic rtx_done,
    input logic [CTX_IDX_W-1:0] rtx_done_idx,
    input logic [CTX_ENTRIES-1:0][RESENDS_W-1:0] resends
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

  // A pin goes back only after qh_cq has taken the table's last completion
  a_unpin_room :
  assert property (@(posedge clk) disable iff (!rst_n) cqe_valid && cqe_unpin |-> release_room);

  a_unpin_after_take :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pin_valid && !pin_acquire |-> $past(release_valid));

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

  // The table keeps 20 bits of each last PSN and 5 of each WQE index, so a message must start
  // within 31 WQE indices of sq_comp and the reserved PSNs must span less than 2^19
  a_wqe_near :
  assert property (@(posedge clk) disable iff (!rst_n)
                   msg_we |-> WQE_IDX_W'(d_req.wqe_index - sq_comp) < WQE_IDX_W'(1 << WQE_LOW_W));

  a_table_span :
  assert property (@(posedge clk) disable iff (!rst_n)
                   msg_we && cnt != '0 |->
                   (next_psn - head_first) < PSN_W'(1 << (LAST_W - 1)));

  // Every completion, a flushed one too, leaves head_first at or below next_psn
  a_head_first_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   d_req.op == STEP_COMPLETE && complete_go |->
                   (next_psn - head_first_wr) < PSN_W'(1 << (LAST_W - 1)));

  // A reserved PSN belongs to exactly one message of the table. Flushed messages take no PSNs, so
  // the check is left out in error.
  logic [MSG_TABLE-1:0] owner;
  logic row_read;
  logic probe_reserved;

  always_comb begin
    logic [LAST_W-1:0] first;
    logic [LAST_W-1:0] probe;
    logic [SLOT_W-1:0] slot;
    first = head_first[LAST_W-1:0];
    probe = lookup_psn[LAST_W-1:0];
    owner = '0;
    for (int k = 0; k < MSG_TABLE; k++) begin
      slot = hd + SLOT_W'(k);
      if (COUNT_W'(k) < cnt) begin
        owner[k] = ((probe - first) <= (msgs[slot].last_low - first));
        first = msgs[slot].last_low + 1'b1;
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

  logic [PSN_W-1:0] sent_diff;
  logic sent_fits;

  assign sent_diff = d_req.psn - sent_psn[d_req.idx][d_req.vc][d_req.path];
  assign sent_fits = (sent_diff[PSN_W-1:CHAIN_W-1] == '0) || (sent_diff[PSN_W-1:CHAIN_W-1] == '1);

  a_chain_previous :
  assert property (@(posedge clk) disable iff (!rst_n)
                   d_req.op == STEP_CHAIN && chain_has_now && chain_fits && chain_diff != '0 |->
                   sent_valid[d_req.idx][d_req.vc][d_req.path] && sent_fits &&
                   chain_diff[CHAIN_W-1:0] == sent_diff[CHAIN_W-1:0]);

  // Only the low bits of each chain are kept, and a far one is dropped. A chain that the whole PSN
  // would still answer must never have been dropped.
  a_chain_not_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
                   d_req.op == STEP_CHAIN && chain_has_now &&
                   sent_valid[d_req.idx][d_req.vc][d_req.path] && sent_fits |-> chain_fits);

  // A resend pushed towards qh_tx names a PSN of the message in the slot whose WQE index it
  // carries, and that message's first PSN
  logic [MSG_TABLE-1:0] resend_owner;
  logic [LAST_W-1:0] resend_first;

  always_comb begin
    logic [LAST_W-1:0] first;
    logic [LAST_W-1:0] probe;
    logic [SLOT_W-1:0] slot;
    first = head_first[LAST_W-1:0];
    probe = d_req.psn[LAST_W-1:0];
    resend_owner = '0;
    resend_first = '0;
    for (int k = 0; k < MSG_TABLE; k++) begin
      slot = hd + SLOT_W'(k);
      if (COUNT_W'(k) < cnt && !msgs[slot].flushed &&
          (probe - first) <= (msgs[slot].last_low - first)) begin
        resend_owner[slot] = 1'b1;
        resend_first = first;
      end
      if (COUNT_W'(k) < cnt && !msgs[slot].flushed) first = msgs[slot].last_low + 1'b1;
    end
  end

  a_resend_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
                   d_req.op == STEP_RESEND && rtx_push |->
                   resend_owner == (MSG_TABLE'(1) << d_req.slot) &&
                   resend_first == d_req.psn2[LAST_W-1:0]);

  // Messages as the decide stage writes and completes them, kept per entry and slot
  logic [CTX_ENTRIES-1:0][MSG_TABLE-1:0] shadow_live;
  logic [CTX_ENTRIES-1:0][MSG_TABLE-1:0] shadow_flushed;
  logic [CTX_ENTRIES-1:0][MSG_TABLE-1:0][WQE_IDX_W-1:0] shadow_wqe;
  logic [CTX_ENTRIES-1:0][MSG_TABLE-1:0][PSN_W-1:0] shadow_first;
  logic [CTX_ENTRIES-1:0][MSG_TABLE-1:0][LAST_W-1:0] shadow_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_live <= '0;
    end else begin
      if (d_req.op == STEP_FILL) shadow_live[d_req.idx] <= '0;
      if (d_req.op == STEP_COMPLETE && complete_go) shadow_live[d_req.idx][hd] <= 1'b0;
      if (msg_we) begin
        shadow_live[d_req.idx][msg_wslot] <= 1'b1;
        shadow_flushed[d_req.idx][msg_wslot] <= msg_wr.flushed;
        shadow_wqe[d_req.idx][msg_wslot] <= d_req.wqe_index;
        shadow_first[d_req.idx][msg_wslot] <= next_psn;
        shadow_last[d_req.idx][msg_wslot] <= msg_wr.last_low;
      end
    end
  end

  // qh_tx reports the end of each resend it took, in the order taken. Until then the message it
  // read must still be in the table, so the PSN belongs to the WQE the resend read.
  localparam int unsigned TAKEN_DEPTH = 8;
  localparam int unsigned TAKEN_W = $clog2(TAKEN_DEPTH);

  logic [TAKEN_W:0] taken_count;
  logic [TAKEN_W-1:0] taken_head;
  logic [TAKEN_W-1:0] taken_tail;
  logic [TAKEN_DEPTH-1:0][CTX_IDX_W-1:0] taken_idx;
  logic [TAKEN_DEPTH-1:0][PSN_W-1:0] taken_psn;
  logic [TAKEN_DEPTH-1:0][PSN_W-1:0] taken_first;
  logic [TAKEN_DEPTH-1:0][WQE_IDX_W-1:0] taken_wqe;
  logic taken_live;
  logic take;

  assign take = rtx_valid && rtx_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_count <= '0;
      taken_head <= '0;
      taken_tail <= '0;
    end else begin
      taken_count <= taken_count + (TAKEN_W + 1)'(take) - (TAKEN_W + 1)'(rtx_done);
      if (take) taken_tail <= taken_tail + 1'b1;
      if (rtx_done) taken_head <= taken_head + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      taken_idx[taken_tail] <= rtx_idx;
      taken_psn[taken_tail] <= rtx_psn;
      taken_first[taken_tail] <= rtx_first_psn;
      taken_wqe[taken_tail] <= rtx_wqe_index;
    end
  end

  always_comb begin
    logic [CTX_IDX_W-1:0] e;
    e = taken_idx[taken_head];
    taken_live = 1'b0;
    for (int k = 0; k < MSG_TABLE; k++) begin
      if (shadow_live[e][k] && !shadow_flushed[e][k] &&
          shadow_wqe[e][k] == taken_wqe[taken_head] &&
          shadow_first[e][k] == taken_first[taken_head] &&
          LAST_W'(taken_psn[taken_head] - taken_first[taken_head]) <=
          (shadow_last[e][k] - taken_first[taken_head][LAST_W-1:0])) begin
        taken_live = 1'b1;
      end
    end
  end

  a_resend_taken_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   take |-> taken_count < (TAKEN_W + 1)'(TAKEN_DEPTH) || rtx_done);

  a_resend_done :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rtx_done |-> taken_count != '0 && rtx_done_idx == taken_idx[taken_head]);

  a_resend_reads_owner :
  assert property (@(posedge clk) disable iff (!rst_n) rtx_done |-> taken_live);

  a_resend_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rtx_done |-> resends[rtx_done_idx] != '0);

  a_resend_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) rtx_push |-> resends[d_req.idx] != '1);

  a_resend_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
                   d_req.op == STEP_FILL |-> resends[d_req.idx] == '0);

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
    .cqe_unpin       (cqe_out.unpin),
    .release_room    (release_room),
    .pin_valid       (pin.valid),
    .pin_acquire     (pin.acquire),
    .release_valid   (release_valid),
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
    .head_first_wr   (state_wr.head_first),
    .sq_comp         (st.snd.sq_comp),
    .error           (st.snd.error),
    .window          (u_decide.window),
    .adm_fits        (adm_fits),
    .msgs            (msgs),
    .hd              (hd),
    .cnt             (cnt),
    .lookup_psn      (u_decide.lookup_psn),
    .chain_has_now   (chain_has_now),
    .chain_fits      (chain_fits),
    .chain_diff      (chain_diff),
    .msg_we          (msg_we),
    .msg_wslot       (msg_wslot),
    .msg_wr          (msg_wr),
    .complete_go     (complete_go),
    .rtx_valid       (tx.rtx_valid),
    .rtx_ready       (tx.rtx_ready),
    .rtx_idx         (tx.rtx_idx),
    .rtx_psn         (tx.rtx_psn),
    .rtx_first_psn   (tx.rtx_first_psn),
    .rtx_wqe_index   (tx.rtx_wqe_index),
    .rtx_done        (tx.rtx_done),
    .rtx_done_idx    (tx.rtx_done_idx),
    .resends         (resends)
);
