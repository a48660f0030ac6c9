// Transmit unit. Work items are cut into packets, each admitted by qh_rel, translated by qh_tpt,
// given staging chunks and read from host memory at any alignment into staging. A packet is ready
// once all of its bytes are in, and ready packets leave oldest first on whichever path qh_link
// grants, with the header built after qh_rel's chain answer and a CRC-32 trailer. Acknowledgments
// from qh_reseq go ahead of everything else, then resends rebuilt from the WQE in host memory. An
// inline send on the fast path is copied from its window in qh_host straight into staging.
module qh_tx
  import qh_pkg::*;
  import qh_tx_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    // Only the enable, node, path and payload-size fields matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input qh_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    qh_work_if.tx        work,
    qh_ctx_pin_if.holder pin,
    qh_inline_if.tx      inl,
    qh_rel_tx_if.tx      rel,
    qh_tpt_if.requester  tpt,
    qh_axi_rd_if.client  rd,
    qh_ackreq_if.tx      ackreq,
    qh_rsp_tx_if.tx      rsp,
    qh_txpath_if.tx      path,

    output qh_events_t ev
);

  // Inline windows: read once, and given back in the same cycle, because the read data is held
  // in qh_host until the next read
  logic win_ok;
  logic win_go;
  logic [SLOT_W-1:0] win_slot;
  logic [INLINE_W-1:0] win_window;
  logic [6:0] win_len;
  logic win_wait;
  logic win_from_window;
  logic [AXI_DW/2-1:0] win_operands;

  assign inl.rd_valid  = win_go && win_from_window;
  assign inl.rd_window = win_window;
  logic inv_release;
  logic [INLINE_W-1:0] inv_window;

  assign inl.release_valid  = (win_go && win_from_window) || inv_release;
  assign inl.release_window = inv_release ? inv_window : win_window;

  // Observed only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SLOTS-1:0] xlate_busy;
  logic [SLOTS-1:0] slot_ready;
  logic [SLOTS-1:0] copy_busy;
  logic [BURSTS-1:0] burst_busy;
  logic [CHUNK_W-1:0] free_count;
  logic [N_PATHS-1:0] rd_last;
  logic chain_fifo_ready;
  logic [SEG_CNT_W-1:0] seg_count;
  logic [MSG_W:0] open_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Nothing is accepted in the cycle reset is released
  logic running;

  always_ff @(posedge clk) begin
    if (!rst_n) running <= 1'b0;
    else running <= 1'b1;
  end

  // Segmenter
  logic seg_emit_valid;
  qh_tx_pkt_t seg_emit_pkt;
  logic seg_open;
  logic [ADM_CNT_W-1:0] slots_promised;
  logic inv_req;
  logic inv_gnt;
  logic [CTX_IDX_W-1:0] inv_idx;
  logic [PSN_W-1:0] inv_psn;
  logic inv_flush;
  logic inv_from_window;
  logic walk_wait;
  logic walk_load;

  // Response jobs
  logic rsp_slot_ok;
  logic rsp_emit_valid;
  qh_tx_pkt_t rsp_emit_pkt;
  logic rsp_end_valid;
  logic [RSP_ENTRY_W-1:0] rsp_end_entry;
  logic rsp_end_failed;
  logic [PSN_W-1:0] rsp_end_psn;
  logic rsp_end_retrans;

  // Resends
  logic rtx_emit_valid;
  qh_tx_pkt_t rtx_emit_pkt;
  logic rtx_slot_ok;
  logic wqe_ar_valid;
  logic wqe_ar_ready;
  logic [AXI_AW-1:0] wqe_ar_addr;
  logic wqe_r_valid;
  logic [AXI_DW-1:0] wqe_r_data;
  logic wqe_r_err;
  logic rtx_err_req;
  logic rtx_err_gnt;
  logic [CTX_IDX_W-1:0] rtx_err_idx;
  logic [PSN_W-1:0] rtx_err_psn;
  qh_cqe_status_e rtx_err_status;
  logic ev_rtx;
  qh_tx_note_t note_in;

  assign note_in.conn = work.item.conn;
  assign note_in.sq_base = work.item.ro.sq_base;
  assign note_in.sq_log2 = work.item.ro.sq_log2;
  assign note_in.pd = work.item.ro.pd;
  assign note_in.peer_node = work.item.ro.peer_node;
  assign note_in.peer_conn = work.item.ro.peer_conn;
  assign note_in.sprayed = work.item.ro.sprayed;
  assign note_in.path = work.item.ro.path;
  assign note_in.pace_gap = work.item.ro.pace_gap;

  // Slot table
  logic fill_valid;
  qh_tx_pkt_t fill_pkt;
  logic alloc_rtx;
  logic [SLOT_W:0] slot_free_count;
  logic [SLOT_W-1:0] fill_slot;
  logic alloc_valid;
  logic alloc_ready;
  logic [SLOT_W-1:0] alloc_slot;
  logic [NCHUNK_W-1:0] alloc_chunks;
  logic claim_done;
  logic [SLOT_W-1:0] claim_done_slot;
  logic claim_active;
  logic [NCHUNK_W-1:0] claim_count;
  logic seg_valid;
  qh_tx_seg_t seg_data;
  logic seg_in_ready;
  logic seg_claim;
  logic claim_in_ready;
  logic [SLOTS-1:0][SLOTS-1:0] slot_older;
  logic extra_valid;
  logic [SLOT_W-1:0] extra_slot;
  logic done_valid;
  logic [SLOT_W-1:0] done_slot;
  logic done_err;
  logic [N_PATHS-1:0] open_paths;
  logic [N_PATHS-1:0] usable_paths;
  logic cand_valid;
  logic [SLOT_W-1:0] cand_slot;
  logic take_valid;
  logic [SLOT_W-1:0] take_slot;
  logic [SLOTS-1:0] free_mask;
  logic [RSP_ENTRIES-1:0] rsp_streaming;
  qh_tx_pkt_t pkt_table[SLOTS];
  logic [SLOTS-1:0] slot_live;
  logic [SLOTS-1:0] slot_unclaimed;
  logic [SLOTS-1:0] slot_small;
  logic [SLOTS-1:0] slot_used;
  logic [SLOTS-1:0] slot_pinned;
  logic [SLOTS-1:0] slot_long;
  logic [SLOTS-1:0] pace_hold;
  logic [SLOTS-1:0][CTX_IDX_W-1:0] slot_idx;
  logic [SLOTS-1:0][PACE_W-1:0] slot_gap;
  logic [SLOTS-1:0][PSN_W-1:0] slot_psn;
  logic [SLOTS-1:0] slot_resend;
  logic release_valid;
  logic [SLOT_W-1:0] release_slot;
  logic kill_gnt;
  logic kill_valid;
  logic [CTX_IDX_W-1:0] kill_idx;
  logic [PSN_W-1:0] kill_first_psn;
  logic [PSN_W-1:0] kill_psn;
  qh_cqe_status_e kill_status;
  logic kill_pin;
  logic kill_quiet;

  // Payload path
  logic beat_valid;
  logic [SLOT_W-1:0] beat_slot;
  logic signed [13:0] beat_base;
  logic [6:0] beat_lo;
  logic [6:0] beat_hi;
  logic [AXI_DW-1:0] beat_data;
  logic beat_err;
  logic beat_last;
  logic wr_valid;
  logic [SLOT_W-1:0] wr_slot;
  logic [PAIR_W-1:0] wr_even_pair;
  logic [AXI_SW-1:0] wr_even_be;
  logic [PAIR_W-1:0] wr_odd_pair;
  logic [AXI_SW-1:0] wr_odd_be;
  logic [AXI_DW-1:0] wr_data;

  // Staging reads
  logic [N_PATHS-1:0] rd_req;
  logic [N_PATHS-1:0] rd_gnt;
  logic [N_PATHS-1:0][SLOT_W-1:0] rd_slot;
  logic [N_PATHS-1:0][WORD_W-1:0] rd_word;
  logic [N_PATHS-1:0] rd_free;
  logic [N_PATHS-1:0] slot_done;
  logic stage_rd_valid;
  logic [PATH_W-1:0] stage_rd_tag;
  logic rdata_valid;
  logic [PATH_W-1:0] rdata_tag;
  logic [AXI_DW-1:0] rdata;
  logic [PATH_W-1:0] rd_pointer;

  // Launch
  logic [N_PATHS-1:0] stream_active;
  logic [N_PATHS-1:0] stream_waiting;
  logic [N_PATHS-1:0] stream_ending;
  logic [N_PATHS-1:0] start_valid;
  qh_hdr_t start_hdr;
  logic [SLOT_W-1:0] start_slot;
  logic [PLEN_W-1:0] start_len;
  logic [FRAME_FLITS_W-1:0] start_flits;
  logic start_vc;
  logic launch_free_valid;
  logic [SLOT_W-1:0] launch_free_slot;
  logic pin_push;
  logic [CTX_IDX_W-1:0] pin_idx;
  logic grant_valid;
  logic [SLOT_W-1:0] grant_slot;
  logic return_valid;
  logic [SLOT_W-1:0] return_slot;
  logic ev_pkt;
  logic ev_ack;
  qh_tx_ack_t ack_fields;

  // Configuration and the up state of the path each pinned path number maps to in the grouping
  // in use, registered. They reach deep into the segmenter and the slot table, so they come from
  // flops and change a cycle after the register or the link.
  logic [3:0] max_payload_log2;
  logic [N_PATHS-1:0] path_enable;
  logic [NODE_W-1:0] node_id;
  logic [N_PATHS-1:0] pinned_up;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      max_payload_log2 <= '0;
      path_enable <= '0;
      node_id <= '0;
      pinned_up <= '0;
    end else begin
      max_payload_log2 <= cfg.max_payload_log2;
      path_enable <= cfg.path_enable;
      node_id <= cfg.node_id;
      for (int p = 0; p < N_PATHS; p++) begin
        pinned_up[p] <= path.path_up[pinned_path(PATH_W'(p), path.width_log2)];
      end
    end
  end

  qh_tx_seg u_seg (
      .clk             (clk),
      .rst_n           (rst_n),
      .max_payload_log2(max_payload_log2),
      .running         (running),
      .work_valid      (work.valid),
      .work_ready      (work.ready),
      .work_item       (work.item),
      .msg_valid       (rel.msg_valid),
      .msg_ready       (rel.msg_ready),
      .msg_idx         (rel.msg_idx),
      .msg_conn        (rel.msg_conn),
      .msg_opcode      (rel.msg_opcode),
      .msg_wqe_index   (rel.msg_wqe_index),
      .msg_npkts       (rel.msg_npkts),
      .msg_length      (rel.msg_length),
      .msg_cq          (rel.msg_cq),
      .msg_wr_id       (rel.msg_wr_id),
      .msg_fence       (rel.msg_fence),
      .msg_resp_valid  (rel.msg_resp_valid),
      .msg_resp_ok     (rel.msg_resp_ok),
      .msg_resp_psn    (rel.msg_resp_psn),
      .msg_resp_fence  (rel.msg_resp_fence),
      .msg_resp_flush  (rel.msg_resp_flush),
      .adm_valid       (rel.adm_valid),
      .adm_ready       (rel.adm_ready),
      .adm_idx         (rel.adm_idx),
      .adm_psn         (rel.adm_psn),
      .adm_resp_valid  (rel.adm_resp_valid),
      .adm_resp_ok     (rel.adm_resp_ok),
      .slot_free_count (slot_free_count),
      .slot_taken      (rtx_emit_valid || rsp_emit_valid),
      .emit_valid      (seg_emit_valid),
      .emit_pkt        (seg_emit_pkt),
      .slots_promised  (slots_promised),
      .walk_wait       (walk_wait),
      .walk_load       (walk_load),
      .slot_live       (slot_live),
      .slot_idx        (slot_idx),
      .slot_unclaimed  (slot_unclaimed),
      .slot_small      (slot_small),
      .slot_pinned     (slot_pinned),
      .slot_long       (slot_long),
      .pinned_up       (pinned_up),
      .close_valid     (rel.close_valid),
      .close_idx       (rel.close_idx),
      .kill_valid      (kill_valid),
      .kill_idx        (kill_idx),
      .kill_first_psn  (kill_first_psn),
      .kill_open       (seg_open),
      .back_valid      (work.back_valid),
      .back_idx        (work.back_idx),
      .back_index      (work.back_index),
      .back_path       (work.back_path),
      .back_done       (work.back_done),
      .back_ok         (work.back_ok),
      .inv_req         (inv_req),
      .inv_gnt         (inv_gnt),
      .inv_idx         (inv_idx),
      .inv_psn         (inv_psn),
      .inv_flush       (inv_flush),
      .inv_from_window (inv_from_window),
      .inv_window      (inv_window),
      .open_count      (open_count)
  );

  qh_tx_rtx u_rtx (
      .clk             (clk),
      .rst_n           (rst_n),
      .max_payload_log2(max_payload_log2),
      .running         (running),
      .note_valid      (work.valid && work.ready),
      .note_idx        (work.item.idx),
      .note_in         (note_in),
      .rtx_valid       (rel.rtx_valid),
      .rtx_ready       (rel.rtx_ready),
      .rtx_idx         (rel.rtx_idx),
      .rtx_conn        (rel.rtx_conn),
      .rtx_psn         (rel.rtx_psn),
      .rtx_first_psn   (rel.rtx_first_psn),
      .rtx_wqe_index   (rel.rtx_wqe_index),
      .rtx_done        (rel.rtx_done),
      .rtx_done_idx    (rel.rtx_done_idx),
      .wqe_ar_valid    (wqe_ar_valid),
      .wqe_ar_ready    (wqe_ar_ready),
      .wqe_ar_addr     (wqe_ar_addr),
      .wqe_r_valid     (wqe_r_valid),
      .wqe_r_data      (wqe_r_data),
      .wqe_r_err       (wqe_r_err),
      .slot_ok         (rtx_slot_ok),
      .emit_valid      (rtx_emit_valid),
      .emit_pkt        (rtx_emit_pkt),
      .emit_slot       (fill_slot),
      .slot_fetching   (slot_live & ~slot_ready),
      .slot_resend     (slot_live & slot_resend),
      .slot_idx        (slot_idx),
      .slot_psn        (slot_psn),
      .pinned_up       (pinned_up),
      .err_req         (rtx_err_req),
      .err_gnt         (rtx_err_gnt),
      .err_idx         (rtx_err_idx),
      .err_psn         (rtx_err_psn),
      .err_status      (rtx_err_status)
  );

  // A resend takes a free slot that no admission request has been promised, in a cycle with no
  // admitted packet to fill
  assign rtx_slot_ok = !kill_valid && !seg_emit_valid &&
      (slot_free_count > (SLOT_W + 1)'(slots_promised));

  // A response job takes a slot on the same terms, in a cycle with no resend to fill
  assign rsp_slot_ok = rtx_slot_ok && !rtx_emit_valid;

  qh_tx_rsp u_rsp (
      .clk           (clk),
      .rst_n         (rst_n),
      .running       (running),
      .job_valid     (rsp.job_valid),
      .job_ready     (rsp.job_ready),
      .job           (rsp.job),
      .slot_ok       (rsp_slot_ok),
      .intake_wait   (walk_wait),
      .intake_load   (walk_load),
      .emit_valid    (rsp_emit_valid),
      .emit_pkt      (rsp_emit_pkt),
      .end_in_valid  (rsp_end_valid),
      .end_in_entry  (rsp_end_entry),
      .end_in_failed (rsp_end_failed),
      .end_in_psn    (rsp_end_psn),
      .end_in_retrans(rsp_end_retrans),
      .end_valid     (rsp.end_valid),
      .end_entry     (rsp.end_entry),
      .end_failed    (rsp.end_failed),
      .end_psn       (rsp.end_psn),
      .end_retrans   (rsp.end_retrans)
  );

  assign fill_valid = rtx_emit_valid || seg_emit_valid || rsp_emit_valid;
  assign fill_pkt   = seg_emit_valid ? seg_emit_pkt : rtx_emit_valid ? rtx_emit_pkt : rsp_emit_pkt;

  qh_tx_slots u_slots (
      .clk             (clk),
      .rst_n           (rst_n),
      .path_enable     (path_enable),
      .path_width_log2 (path.width_log2),
      .emit_valid      (fill_valid),
      .emit_pkt        (fill_pkt),
      .slot_free_count (slot_free_count),
      .fill_slot       (fill_slot),
      .alloc_valid     (alloc_valid),
      .alloc_ready     (alloc_ready),
      .alloc_slot      (alloc_slot),
      .alloc_chunks    (alloc_chunks),
      .alloc_rtx       (alloc_rtx),
      .claim_done      (claim_done),
      .claim_done_slot (claim_done_slot),
      .tpt_req_valid   (tpt.req_valid),
      .tpt_req_ready   (tpt.req_ready),
      .tpt_req_tag     (tpt.req_tag),
      .tpt_req_key     (tpt.req_key),
      .tpt_req_pd      (tpt.req_pd),
      .tpt_req_access  (tpt.req_access),
      .tpt_req_offset  (tpt.req_offset),
      .tpt_req_len     (tpt.req_len),
      .tpt_resp_valid  (tpt.resp_valid),
      .tpt_resp_tag    (tpt.resp_tag),
      .tpt_resp_status (tpt.resp_status),
      .tpt_resp_paddr  (tpt.resp_paddr),
      .tpt_resp_seg_len(tpt.resp_seg_len),
      .seg_valid       (seg_valid),
      .seg_data        (seg_data),
      .seg_claim       (seg_claim),
      .seg_in_ready    (seg_in_ready),
      .claim_in_ready  (claim_in_ready),
      .slot_older      (slot_older),
      .win_ok          (win_ok),
      .win_go          (win_go),
      .win_slot        (win_slot),
      .win_window      (win_window),
      .win_len         (win_len),
      .win_wait        (win_wait),
      .win_from_window (win_from_window),
      .win_operands    (win_operands),
      .extra_valid     (extra_valid),
      .extra_slot      (extra_slot),
      .done_valid      (done_valid),
      .done_slot       (done_slot),
      .done_err        (done_err),
      .usable_paths    (usable_paths),
      .pace_hold       (pace_hold),
      .cand_valid      (cand_valid),
      .cand_slot       (cand_slot),
      .take_valid      (take_valid),
      .take_slot       (take_slot),
      .return_valid    (return_valid),
      .return_slot     (return_slot),
      .free_mask       (free_mask),
      .rsp_streaming   (rsp_streaming),
      .pkt_table       (pkt_table),
      .release_valid   (release_valid),
      .release_slot    (release_slot),
      .kill_gnt        (kill_gnt),
      .kill_valid      (kill_valid),
      .kill_idx        (kill_idx),
      .kill_first_psn  (kill_first_psn),
      .kill_psn        (kill_psn),
      .kill_status     (kill_status),
      .kill_pin        (kill_pin),
      .kill_quiet      (kill_quiet),
      .seg_open        (seg_open),
      .xlate_busy      (xlate_busy),
      .slot_ready      (slot_ready),
      .copy_busy       (copy_busy),
      .slot_live       (slot_live),
      .slot_unclaimed  (slot_unclaimed),
      .slot_used       (slot_used)
  );

  // Slot fields
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_idx[s] = pkt_table[s].idx;
      slot_small[s] = (pkt_table[s].len <= PLEN_W'(STAGE_CHUNK_BYTES));
      slot_gap[s] = pkt_table[s].pace_gap;
      slot_psn[s] = pkt_table[s].psn;
      slot_resend[s] = pkt_table[s].retrans && !pkt_table[s].response;
      slot_pinned[s] = slot_used[s] && !pkt_table[s].sprayed && !pkt_table[s].retrans &&
          !pkt_table[s].response;
      slot_long[s] = (pkt_table[s].len > PLEN_W'(PINNED_SHORT_BYTES));
    end
  end

  qh_tx_pace u_pace (
      .clk         (clk),
      .rst_n       (rst_n),
      .slot_idx    (slot_idx),
      .slot_gap    (slot_gap),
      .take_valid  (take_valid),
      .take_slot   (take_slot),
      .grant_valid (grant_valid),
      .grant_slot  (grant_slot),
      .return_valid(return_valid),
      .return_slot (return_slot),
      .hold        (pace_hold)
  );

  qh_tx_stage u_stage (
      .clk             (clk),
      .rst_n           (rst_n),
      .max_payload_log2(max_payload_log2),
      .alloc_valid     (alloc_valid),
      .alloc_ready     (alloc_ready),
      .alloc_slot      (alloc_slot),
      .alloc_chunks    (alloc_chunks),
      .alloc_rtx       (alloc_rtx),
      .claim_done      (claim_done),
      .claim_done_slot (claim_done_slot),
      .claim_active    (claim_active),
      .claim_count     (claim_count),
      .wr_valid        (wr_valid),
      .wr_slot         (wr_slot),
      .wr_even_pair    (wr_even_pair),
      .wr_even_be      (wr_even_be),
      .wr_odd_pair     (wr_odd_pair),
      .wr_odd_be       (wr_odd_be),
      .wr_data         (wr_data),
      .rd_valid        (stage_rd_valid),
      .rd_slot         (rd_slot[stage_rd_tag]),
      .rd_word         (rd_word[stage_rd_tag]),
      .rd_free         (rd_free[stage_rd_tag]),
      .rd_tag          (stage_rd_tag),
      .rdata_valid     (rdata_valid),
      .rdata_tag       (rdata_tag),
      .rdata           (rdata),
      .release_valid   (release_valid),
      .release_slot    (release_slot),
      .free_count      (free_count)
  );

  qh_tx_fetch u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .seg_valid      (seg_valid),
      .seg_data       (seg_data),
      .seg_claim      (seg_claim),
      .seg_count      (seg_count),
      .claim_in_ready (claim_in_ready),
      .slot_older     (slot_older),
      .seg_in_ready   (seg_in_ready),
      .claim_active   (claim_active),
      .claim_slot     (claim_done_slot),
      .claim_count    (claim_count),
      .wqe_ar_valid   (wqe_ar_valid),
      .wqe_ar_ready   (wqe_ar_ready),
      .wqe_ar_addr    (wqe_ar_addr),
      .wqe_r_valid    (wqe_r_valid),
      .wqe_r_data     (wqe_r_data),
      .wqe_r_err      (wqe_r_err),
      .win_ok         (win_ok),
      .win_go         (win_go),
      .win_slot       (win_slot),
      .win_len        (win_len),
      .win_data       (inl.rd_data),
      .win_wait       (win_wait),
      .win_from_window(win_from_window),
      .win_operands   (win_operands),
      .ar_valid       (rd.ar_valid),
      .ar_ready       (rd.ar_ready),
      .ar_addr        (rd.ar_addr),
      .ar_len         (rd.ar_len),
      .ar_tag         (rd.ar_tag),
      .r_valid        (rd.r_valid),
      .r_data         (rd.r_data),
      .r_resp         (rd.r_resp),
      .r_last         (rd.r_last),
      .r_tag          (rd.r_tag),
      .extra_valid    (extra_valid),
      .extra_slot     (extra_slot),
      .beat_valid     (beat_valid),
      .beat_slot      (beat_slot),
      .beat_base      (beat_base),
      .beat_lo        (beat_lo),
      .beat_hi        (beat_hi),
      .beat_data      (beat_data),
      .beat_err       (beat_err),
      .beat_last      (beat_last),
      .burst_busy     (burst_busy)
  );

  qh_tx_realign u_realign (
      .clk         (clk),
      .rst_n       (rst_n),
      .beat_valid  (beat_valid),
      .beat_slot   (beat_slot),
      .beat_base   (beat_base),
      .beat_lo     (beat_lo),
      .beat_hi     (beat_hi),
      .beat_data   (beat_data),
      .beat_err    (beat_err),
      .beat_last   (beat_last),
      .wr_valid    (wr_valid),
      .wr_slot     (wr_slot),
      .wr_even_pair(wr_even_pair),
      .wr_even_be  (wr_even_be),
      .wr_odd_pair (wr_odd_pair),
      .wr_odd_be   (wr_odd_be),
      .wr_data     (wr_data),
      .done_valid  (done_valid),
      .done_slot   (done_slot),
      .done_err    (done_err)
  );

  // Staging read port, round robin over the streams
  always_comb begin
    rd_gnt = '0;
    stage_rd_valid = 1'b0;
    stage_rd_tag = rd_pointer;
    for (int k = N_PATHS - 1; k >= 0; k--) begin
      logic [PATH_W-1:0] p;
      p = rd_pointer + PATH_W'(k);
      if (rd_req[p]) begin
        stage_rd_valid = 1'b1;
        stage_rd_tag   = p;
      end
    end
    if (stage_rd_valid) rd_gnt[stage_rd_tag] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) rd_pointer <= '0;
    else if (stage_rd_valid) rd_pointer <= stage_rd_tag + 1'b1;
  end

  // Frame streams
  logic start_rsp;
  logic [N_PATHS-1:0][RSP_ENTRIES-1:0] path_rsp_data;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [N_PATHS-1:0] s_rsp_data;
  logic [N_PATHS-1:0] s_rsp_error;
  logic [N_PATHS-1:0][RSP_ENTRY_W-1:0] s_rsp_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign start_rsp = start_hdr.opcode inside {OP_READ_RESP, OP_ATOMIC_RESP};

  for (genvar p = 0; p < N_PATHS; p++) begin : g_path
    qh_tx_frame u_frame (
        .clk            (clk),
        .rst_n          (rst_n),
        .start_valid    (start_valid[p]),
        .start_hdr      (start_hdr),
        .start_slot     (start_slot),
        .start_len      (start_len),
        .start_flits    (start_flits),
        .start_vc       (start_vc),
        .start_rsp_data (start_rsp && !start_hdr.flags.nak),
        .start_rsp_error(start_rsp && start_hdr.flags.nak),
        .start_entry    (pkt_table[start_slot].entry),
        .width_log2     (path.width_log2),
        .active         (stream_active[p]),
        .waiting        (stream_waiting[p]),
        .ending         (stream_ending[p]),
        .rsp_data_busy  (path_rsp_data[p]),
        .rd_req         (rd_req[p]),
        .rd_gnt         (rd_gnt[p]),
        .rd_slot        (rd_slot[p]),
        .rd_word        (rd_word[p]),
        .rd_free        (rd_free[p]),
        .rd_last        (rd_last[p]),
        .rdata_valid    (rdata_valid && (rdata_tag == PATH_W'(p))),
        .rdata          (rdata),
        .slot_done      (slot_done[p]),
        .s_valid        (path.s_valid[p]),
        .s_ready        (path.s_ready[p]),
        .s_data         (path.s_data[p]),
        .s_sop          (path.s_sop[p]),
        .s_eop          (path.s_eop[p]),
        .s_vc           (path.s_vc[p]),
        .s_rsp_data     (s_rsp_data[p]),
        .s_rsp_error    (s_rsp_error[p]),
        .s_entry        (s_rsp_entry[p])
    );
  end

  // Response entries with a data frame on a path, registered off the launch pick
  logic [RSP_ENTRIES-1:0] rsp_data_any;

  always_comb begin
    rsp_data_any = '0;
    for (int p = 0; p < N_PATHS; p++) rsp_data_any = rsp_data_any | path_rsp_data[p];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) rsp_streaming <= '0;
    else rsp_streaming <= rsp_data_any;
  end

  assign path.path_open = open_paths;

  always_comb begin
    free_mask = '0;
    if (launch_free_valid) free_mask[launch_free_slot] = 1'b1;
    for (int p = 0; p < N_PATHS; p++) begin
      if (slot_done[p]) free_mask[rd_slot[p]] = 1'b1;
    end
  end

  // Launch
  assign ack_fields.conn = ackreq.conn;
  assign ack_fields.peer_node = ackreq.peer_node;
  assign ack_fields.peer_conn = ackreq.peer_conn;
  assign ack_fields.cum_psn = ackreq.cum_psn;
  assign ack_fields.nak = ackreq.nak;
  assign ack_fields.aux.marks = ackreq.marks;
  assign ack_fields.aux.reason = ackreq.nak_reason;
  assign ack_fields.aux.nak_psn = ackreq.nak_psn;
  assign ack_fields.rack = ackreq.rack;
  assign ack_fields.resp_epsn = ackreq.resp_epsn;
  assign ack_fields.nak_rsp = ackreq.nak_rsp;

  qh_tx_launch u_launch (
      .clk             (clk),
      .rst_n           (rst_n),
      .node_id         (node_id),
      .path_enable     (path_enable),
      .path_width_log2 (path.width_log2),
      .running         (running),
      .ack_valid       (ackreq.valid),
      .ack_ready       (ackreq.ready),
      .ack_fields      (ack_fields),
      .ack_sprayed     (ackreq.sprayed),
      .ack_path        (ackreq.path),
      .cand_valid      (cand_valid),
      .cand_slot       (cand_slot),
      .take_valid      (take_valid),
      .take_slot       (take_slot),
      .pkt_table       (pkt_table),
      .req_valid       (path.req_valid),
      .req_ready       (path.req_ready),
      .req_vc          (path.req_vc),
      .req_paths       (path.req_paths),
      .req_flits       (path.req_flits),
      .gnt_path        (path.gnt_path),
      .grant_valid     (grant_valid),
      .grant_slot      (grant_slot),
      .return_valid    (return_valid),
      .return_slot     (return_slot),
      .chain_valid     (rel.chain_valid),
      .chain_ready     (rel.chain_ready),
      .chain_idx       (rel.chain_idx),
      .chain_psn       (rel.chain_psn),
      .chain_path      (rel.chain_path),
      .chain_vc        (rel.chain_vc),
      .chain_retrans   (rel.chain_retrans),
      .chain_resp_valid(rel.chain_resp_valid),
      .chain_resp_has  (rel.chain_resp_has),
      .chain_resp_dist (rel.chain_resp_dist),
      .pin_push        (pin_push),
      .pin_idx         (pin_idx),
      .path_up         (path.path_up),
      .stream_active   (stream_active),
      .stream_waiting  (stream_waiting),
      .stream_ending   (stream_ending),
      .open_paths      (open_paths),
      .usable_paths    (usable_paths),
      .start_valid     (start_valid),
      .start_hdr       (start_hdr),
      .start_slot      (start_slot),
      .start_len       (start_len),
      .start_flits     (start_flits),
      .start_vc        (start_vc),
      .free_valid      (launch_free_valid),
      .free_slot       (launch_free_slot),
      .rsp_end_valid   (rsp_end_valid),
      .rsp_end_entry   (rsp_end_entry),
      .rsp_end_failed  (rsp_end_failed),
      .rsp_end_psn     (rsp_end_psn),
      .rsp_end_retrans (rsp_end_retrans),
      .ev_pkt          (ev_pkt),
      .ev_ack          (ev_ack),
      .ev_rtx          (ev_rtx),
      .chain_fifo_ready(chain_fifo_ready)
  );

  // Pin releases and local errors share one register each, and the chain release never waits
  logic inv_fire;
  logic rtx_err_fire;

  assign kill_gnt = !pin_push;
  assign rtx_err_gnt = !kill_valid;
  assign rtx_err_fire = rtx_err_req && rtx_err_gnt;
  assign inv_gnt = !pin_push && !kill_valid && !rtx_err_fire && !(inv_from_window && win_go);
  assign inv_fire = inv_req && inv_gnt;
  assign inv_release = inv_fire && inv_from_window;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pin.valid <= 1'b0;
      rel.lerr_valid <= 1'b0;
      ev <= '0;
    end else begin
      pin.valid <= pin_push || (kill_valid && kill_pin) || inv_fire;
      rel.lerr_valid <= (kill_valid && !kill_quiet) || rtx_err_fire || (inv_fire && !inv_flush);
      ev <= '0;
      ev[EV_TX_PKT] <= ev_pkt;
      ev[EV_TX_ACK] <= ev_ack;
      ev[EV_TX_RETRANS] <= ev_rtx;
    end
  end

  always_ff @(posedge clk) begin
    if (pin_push) pin.idx <= pin_idx;
    else if (kill_valid) pin.idx <= kill_idx;
    else pin.idx <= inv_idx;

    if (kill_valid) begin
      rel.lerr_idx <= kill_idx;
      rel.lerr_psn <= kill_psn;
      rel.lerr_status <= kill_status;
    end else if (rtx_err_fire) begin
      rel.lerr_idx <= rtx_err_idx;
      rel.lerr_psn <= rtx_err_psn;
      rel.lerr_status <= rtx_err_status;
    end else begin
      rel.lerr_idx <= inv_idx;
      rel.lerr_psn <= inv_psn;
      rel.lerr_status <= CQE_INVALID;
    end
  end

  // Payload and response sources are always translated in full
  assign tpt.req_check_only = 1'b0;
  assign tpt.req_long_len = '0;
  assign tpt.req_align8 = 1'b0;

  assign pin.acquire = 1'b0;
  assign pin.is_long = 1'b1;

endmodule
