// Checker bound into qh_tx
module qh_tx_chk
  import qh_pkg::*;
  import qh_tx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Work and qh_rel
    input logic                     work_valid,
    input logic                     work_ready,
    input qh_work_t                 work_item,
    input logic                     msg_valid,
    input logic                     msg_ready,
    input logic     [CTX_IDX_W-1:0] msg_idx,
    input logic     [         15:0] msg_npkts,
    input logic                     msg_resp_valid,
    input logic                     msg_resp_ok,
    input logic                     msg_resp_flush,
    input logic     [    PSN_W-1:0] msg_resp_psn,
    input logic                     adm_valid,
    input logic                     adm_ready,
    input logic     [    PSN_W-1:0] adm_psn,
    input logic                     adm_resp_valid,
    input logic                     chain_valid,
    input logic                     chain_ready,
    input logic     [    PSN_W-1:0] chain_psn,
    input logic     [   PATH_W-1:0] chain_path,
    input logic                     chain_resp_valid,
    input logic                     lerr_valid,
    input logic                     pin_valid,
    input logic     [CTX_IDX_W-1:0] pin_idx,
    input logic                     pin_acquire,
    input logic                     pin_is_long,

    // Translation and reads
    input logic                              tpt_req_valid,
    input logic                              tpt_req_ready,
    input logic           [             3:0] tpt_req_tag,
    input logic           [      PLEN_W-1:0] tpt_req_len,
    input logic                              tpt_resp_valid,
    input logic           [             3:0] tpt_resp_tag,
    input logic           [      PLEN_W-1:0] tpt_resp_seg_len,
    input qh_tpt_status_e                    tpt_resp_status,
    input logic                              ar_valid,
    input logic                              ar_ready,
    input logic           [      AXI_AW-1:0] ar_addr,
    input logic           [    AXI_LENW-1:0] ar_len,
    input logic           [CLIENT_TAG_W-1:0] ar_tag,
    input logic                              r_valid,
    input logic           [CLIENT_TAG_W-1:0] r_tag,

    // Paths and streams
    input logic                                 ackreq_valid,
    input logic                                 ackreq_ready,
    input logic [        PSN_W-1:0]             ackreq_cum_psn,
    input logic                                 req_valid,
    input logic                                 req_ready,
    input logic [      N_PATHS-1:0]             req_paths,
    input logic [FRAME_FLITS_W-1:0]             req_flits,
    input logic [      N_PATHS-1:0]             path_up,
    input logic [              1:0]             width_log2,
    input logic [       PATH_W-1:0]             gnt_path,
    input logic [      N_PATHS-1:0]             s_valid,
    input logic [      N_PATHS-1:0]             s_ready,
    input logic [      N_PATHS-1:0][FLIT_W-1:0] s_data,
    input logic [      N_PATHS-1:0]             s_sop,
    input logic [      N_PATHS-1:0]             s_eop,
    input logic [      N_PATHS-1:0]             s_vc,

    // Internal
    input logic [  SLOTS-1:0] xlate_busy,
    input logic [  SLOTS-1:0] ahead_busy,
    input logic [ BURSTS-1:0] burst_busy,
    input logic [CHUNK_W-1:0] free_count,
    input logic               seg_valid,
    input logic               seg_in_ready,
    input logic               seg_claim,
    input logic               claim_in_ready,
    input logic               chain_fifo_ready,
    input logic [N_PATHS-1:0] start_valid,
    input logic [N_PATHS-1:0] stream_active,
    input logic [N_PATHS-1:0] stream_waiting,
    input logic [N_PATHS-1:0] path_enable,
    input logic [N_PATHS-1:0] path_open,
    input logic [N_PATHS-1:0] usable_paths,

    // Launch of packet slots
    input logic              take_valid,
    input logic [SLOT_W-1:0] take_slot,
    input logic              grant_valid,
    input logic [SLOT_W-1:0] grant_slot,
    input logic              return_valid,
    input logic [SLOT_W-1:0] return_slot,
    input logic              pkt_start,
    input logic [SLOT_W-1:0] start_slot,

    // Payload read queues and the claim in staging
    input logic                ready_head_valid,
    input logic [  SLOT_W-1:0] ready_head_slot,
    input logic                claim_head_valid,
    input logic                claim_head_go,
    input logic                claim_active,
    input logic [  SLOT_W-1:0] claim_slot,
    input logic [NCHUNK_W-1:0] claim_count,
    input logic                wqe_ar_valid,
    input logic                tag_avail,
    input logic                win_wait,
    input logic                burst_load,
    input logic                burst_from_claim,
    input logic                wr_valid,
    input logic [  SLOT_W-1:0] wr_slot,
    input logic [  PAIR_W-1:0] wr_even_pair,
    input logic [  AXI_SW-1:0] wr_even_be,
    input logic [  PAIR_W-1:0] wr_odd_pair,
    input logic [  AXI_SW-1:0] wr_odd_be,

    // Intake
    input logic                 seg_emit_valid,
    input logic                 rtx_emit_valid,
    input logic [     SLOT_W:0] slot_free_count,
    input logic [ADM_CNT_W-1:0] slots_promised,
    input logic [      MSG_W:0] open_count,

    // Inline window copies
    input logic              win_go,
    input logic              host_beat,
    input logic [ SLOTS-1:0] win_pending,
    input logic [ SLOTS-1:0] copy_busy,
    input logic              stage_rd_valid,
    input logic [SLOT_W-1:0] stage_rd_slot,

    // Fence buffer
    input logic                                  fence_push,
    input logic                                  fence_pop,
    input logic [      FENCE_W:0]                fence_count,
    input logic [FENCE_DEPTH-1:0]                fence_held_valid,
    input logic [FENCE_DEPTH-1:0][CTX_IDX_W-1:0] fence_held_idx,
    input logic [       MSGS-1:0]                probe_flag,
    input logic [      MSG_W-1:0]                msg_entry,

    // Flushed message starts
    input logic                 entry_fill,
    input logic [    MSG_W-1:0] fill_entry,
    input logic                 walk_load,
    input logic [    MSG_W-1:0] walk_entry,
    input logic                 inv_fire,
    input logic                 inv_flush,
    input logic [    MSG_W-1:0] inv_entry,
    input logic [CTX_IDX_W-1:0] inv_idx,
    input logic                 inv_from_window,
    input logic [ INLINE_W-1:0] inv_window,
    input logic                 win_release_valid,
    input logic [ INLINE_W-1:0] win_release_window,

    // Response jobs
    input logic        job_valid,
    input logic        job_ready,
    input qh_rsp_job_t job,
    input logic        end_valid,

    // Response packets, their own read failures and their starts
    input qh_tx_pkt_t              pkt_table    [SLOTS],
    input logic                    done_valid,
    input logic       [SLOT_W-1:0] done_slot,
    input logic                    done_err,
    input logic                    rsp_start,

    // Connection order of new packets, and the local errors that stop a connection
    input logic                                fill_valid,
    input logic       [        SLOT_W-1:0]     fill_slot,
    input logic       [         SLOTS-1:0]     slot_free,
    input logic       [         SLOTS-1:0]     slot_fetching,
    input logic       [         SLOTS-1:0]     slot_claimed,
    input logic                                claim_valid,
    input logic                                claim_ready,
    input logic       [        SLOT_W-1:0]     alloc_slot,
    input logic       [          MSGS-1:0]     entry_free,
    input logic       [          MSGS-1:0]     entry_unstarted,
    input qh_tx_msg_t [          MSGS-1:0]     entry_msg,
    input qh_tx_pkt_t                          seg_emit_pkt,
    input logic                                kill_valid,
    input logic                                kill_quiet,
    input logic       [        SLOT_W-1:0]     kill_slot,

    // Response frame of each stream's output flit, and error packets held for a data frame
    input logic                                rsp_error_wait,
    input logic [N_PATHS-1:0]                  s_rsp_data,
    input logic [N_PATHS-1:0]                  s_rsp_error,
    input logic [N_PATHS-1:0][RSP_ENTRY_W-1:0] s_rsp_entry,

    // Connections moved to error, and work items given back to qh_sq
    input logic                 close_valid,
    input logic [CTX_IDX_W-1:0] close_idx,
    input logic                 back_valid,
    input logic            back_done,
    input logic            back_ok,
    input logic [MSGS-1:0] entry_back
);

  qh_hs_chk #(
      .WIDTH($bits(qh_rsp_job_t))
  ) u_job (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (job_valid),
      .ready  (job_ready),
      .payload(job)
  );

  // Handshakes
  qh_hs_chk #(
      .WIDTH($bits(qh_work_t))
  ) u_work (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (work_valid),
      .ready  (work_ready),
      .payload(work_item)
  );

  qh_hs_chk #(
      .WIDTH(CTX_IDX_W + 16)
  ) u_msg (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (msg_valid),
      .ready  (msg_ready),
      .payload({msg_idx, msg_npkts})
  );

  qh_hs_chk #(
      .WIDTH(PSN_W)
  ) u_adm (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (adm_valid),
      .ready  (adm_ready),
      .payload(adm_psn)
  );

  qh_hs_chk #(
      .WIDTH(PSN_W + PATH_W)
  ) u_chain (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (chain_valid),
      .ready  (chain_ready),
      .payload({chain_psn, chain_path})
  );

  qh_hs_chk #(
      .WIDTH(4 + PLEN_W)
  ) u_tpt (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (tpt_req_valid),
      .ready  (tpt_req_ready),
      .payload({tpt_req_tag, tpt_req_len})
  );

  qh_hs_chk #(
      .WIDTH(AXI_AW + AXI_LENW + CLIENT_TAG_W)
  ) u_ar (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (ar_valid),
      .ready  (ar_ready),
      .payload({ar_addr, ar_len, ar_tag})
  );

  qh_hs_chk #(
      .WIDTH(PSN_W)
  ) u_ackreq (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (ackreq_valid),
      .ready  (ackreq_ready),
      .payload(ackreq_cum_psn)
  );

  // Path requests hold with their payload until granted, except that a request is dropped once
  // no path of its set is up
  logic [N_PATHS-1:0] last_paths;
  logic [FRAME_FLITS_W-1:0] last_flits;

  always_ff @(posedge clk) begin
    last_paths <= req_paths;
    last_flits <= req_flits;
  end

  a_path_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_valid && !req_ready |=>
                   (req_valid && (req_paths == last_paths) && (req_flits == last_flits)) ||
                   !(|(last_paths & path_up)));

  a_path_req_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(req_valid));

  for (genvar p = 0; p < N_PATHS; p++) begin : g_stream
    qh_hs_chk #(
        .WIDTH(FLIT_W + 3)
    ) u_stream (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (s_valid[p]),
        .ready  (s_ready[p]),
        .payload({s_data[p], s_sop[p], s_eop[p], s_vc[p]})
    );
  end

  // Message starts: one in flight, answered once
  logic [1:0] msg_out;

  always_ff @(posedge clk) begin
    if (!rst_n) msg_out <= '0;
    else msg_out <= msg_out + 2'(msg_valid && msg_ready) - 2'(msg_resp_valid);
  end

  a_msg_single :
  assert property (@(posedge clk) disable iff (!rst_n) msg_valid |-> msg_out == '0);

  a_msg_resp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) msg_resp_valid |-> msg_out == 2'd1);

  // Admissions: at most ADM_DEPTH between acceptance and answer, each answered once
  logic [ADM_CNT_W:0] adm_out;

  always_ff @(posedge clk) begin
    if (!rst_n) adm_out <= '0;
    else
      adm_out <= adm_out + (ADM_CNT_W + 1)'(adm_valid && adm_ready) - (ADM_CNT_W + 1)'(adm_resp_valid);
  end

  a_adm_resp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) adm_resp_valid |-> adm_out != '0);

  a_adm_depth :
  assert property (@(posedge clk) disable iff (!rst_n) adm_out <= (ADM_CNT_W + 1)'(ADM_DEPTH));

  // Every promised slot is still free, and a fill always finds one
  a_promised :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (SLOT_W + 1)'(slots_promised) <= slot_free_count);

  a_fill_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seg_emit_valid || rtx_emit_valid |-> slot_free_count != '0);

  a_fill_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(seg_emit_valid && rtx_emit_valid));

  a_open_count :
  assert property (@(posedge clk) disable iff (!rst_n) open_count <= (MSG_W + 1)'(MSGS));

  a_work_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   open_count == (MSG_W + 1)'(MSGS) |-> !work_ready);

  // Translation answers match a request in flight and never overrun the segment queue
  a_tpt_resp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) tpt_resp_valid |-> xlate_busy[tpt_resp_tag]);

  a_tpt_resp_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tpt_resp_valid && (tpt_resp_status == TPT_OK) |-> tpt_resp_seg_len != '0);

  // A request ahead holds the slot's one translation tag like any other
  a_ahead_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) (ahead_busy & ~xlate_busy) == '0);

  c_ahead_answered :
  cover property (@(posedge clk) disable iff (!rst_n) tpt_resp_valid && ahead_busy[tpt_resp_tag]);

  a_seg_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seg_valid |-> (seg_claim ? claim_in_ready : seg_in_ready));

  a_chain_room :
  assert property (@(posedge clk) disable iff (!rst_n) chain_resp_valid |-> chain_fifo_ready);

  // Bursts: at most 16 beats, inside one 4 KB page, on a tag that is in use
  a_burst_len :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> ar_len < AXI_LENW'(AXI_MAX_BEATS));

  a_burst_page :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ar_valid |-> (32'(ar_addr[11:0]) + (32'(ar_len) + 1) * AXI_BEAT_BYTES) <= 4096);

  a_burst_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> ar_addr[5:0] == '0);

  a_r_tag_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   r_valid |-> (r_tag == WQE_TAG) ||
                   ((r_tag < CLIENT_TAG_W'(BURSTS)) && burst_busy[BURST_W'(r_tag)]));

  a_wqe_read_single :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ar_valid && (ar_tag == WQE_TAG) |-> ar_len == '0);

  // Staging never hands out more chunks than it has
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) free_count <= CHUNK_W'(STAGE_CHUNKS));

  // The ready queue holds only segments of slots that have all of their chunks, and its head is
  // never held back by a head of the claim queue that waits for chunks
  a_ready_queue_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ready_head_valid |-> !(claim_active && (claim_slot == ready_head_slot)));

  logic burst_free;
  assign burst_free = !wqe_ar_valid && tag_avail && (!ar_valid || ar_ready) && !win_wait;

  a_ready_queue_served :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ready_head_valid && burst_free |-> burst_load);

  // Payload lands only in chunks its slot has claimed
  a_write_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wr_valid && claim_active && (wr_slot == claim_slot) |->
                   ((wr_even_be == '0) || (NCHUNK_W'(wr_even_pair[PAIR_W-1:1]) < claim_count)) &&
                   ((wr_odd_be == '0) || (NCHUNK_W'(wr_odd_pair[PAIR_W-1:1]) < claim_count)));

  c_claim_head_passed :
  cover property (@(posedge clk) disable iff (!rst_n)
                  claim_head_valid && !claim_head_go && burst_load && !burst_from_claim);

  c_claim_head_first :
  cover property (@(posedge clk) disable iff (!rst_n)
                  ready_head_valid && burst_load && burst_from_claim);

  // Frames start one at a time, on a stream with no frame waiting
  a_start_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(start_valid));

  a_start_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) (start_valid & stream_waiting) == '0);

  a_wait_behind_active :
  assert property (@(posedge clk) disable iff (!rst_n) (stream_waiting & ~stream_active) == '0);

  // Pins released here are the long pins of work items
  a_pin_kind :
  assert property (@(posedge clk) disable iff (!rst_n) pin_valid |-> pin_is_long && !pin_acquire);

  a_lerr_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(lerr_valid));

  // Frame shape per path: sop opens, eop closes, length as granted and padded for the grouping
  // the header was taken in, which an init may have changed since the grant. A path holds up to
  // two granted frames, so the granted lengths queue two deep.
  logic [N_PATHS-1:0] in_frame;
  logic [N_PATHS-1:0][1:0][FRAME_FLITS_W-1:0] granted;
  logic [N_PATHS-1:0][1:0] grants_held;
  logic [N_PATHS-1:0][FRAME_FLITS_W-1:0] sent;
  logic [N_PATHS-1:0][FRAME_FLITS_W-1:0] expected;
  logic [FRAME_FLITS_W-1:0] pad_mask;

  assign pad_mask = FRAME_FLITS_W'((1 << width_log2) - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame <= '0;
      sent <= '0;
      grants_held <= '0;
    end else begin
      for (int p = 0; p < N_PATHS; p++) begin
        logic add;
        logic done;
        add  = req_valid && req_ready && (gnt_path == PATH_W'(p));
        done = s_valid[p] && s_ready[p] && s_eop[p];
        if (s_valid[p] && s_ready[p]) begin
          sent[p] <= s_eop[p] ? '0 : sent[p] + 1'b1;
          in_frame[p] <= !s_eop[p];
        end
        grants_held[p] <= grants_held[p] + 2'(add) - 2'(done);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < N_PATHS; p++) begin
      logic add;
      logic done;
      add  = req_valid && req_ready && (gnt_path == PATH_W'(p));
      done = s_valid[p] && s_ready[p] && s_eop[p];
      if (done) granted[p][0] <= granted[p][1];
      if (add) granted[p][2'(grants_held[p])-2'(done)] <= req_flits;
      if (s_valid[p] && s_ready[p] && s_sop[p])
        expected[p] <= (granted[p][0] + pad_mask) & ~pad_mask;
    end
  end

  for (genvar p = 0; p < N_PATHS; p++) begin : g_held
    a_grants_held :
    assert property (@(posedge clk) disable iff (!rst_n) grants_held[p] <= 2'd2);
  end

  for (genvar p = 0; p < N_PATHS; p++) begin : g_shape
    a_sop_first :
    assert property (@(posedge clk) disable iff (!rst_n) s_valid[p] |-> (s_sop[p] == !in_frame[p]));

    a_length :
    assert property (@(posedge clk) disable iff (!rst_n)
                     s_valid[p] && s_eop[p] |-> sent[p] + 1'b1 == expected[p]);

    a_grant_in_set :
    assert property (@(posedge clk) disable iff (!rst_n)
                     req_valid && req_ready && (gnt_path == PATH_W'(p)) |-> req_paths[p]);
  end

  // Every packet taken for launch is either granted or given back, and a granted packet starts
  // exactly once. A slot is taken again only after that, so no packet leaves twice.
  logic [SLOTS-1:0] in_launch;
  logic [SLOTS-1:0] to_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_launch <= '0;
      to_start  <= '0;
    end else begin
      if (take_valid) in_launch[take_slot] <= 1'b1;
      if (grant_valid) begin
        in_launch[grant_slot] <= 1'b0;
        to_start[grant_slot]  <= 1'b1;
      end
      if (return_valid) in_launch[return_slot] <= 1'b0;
      if (pkt_start) to_start[start_slot] <= 1'b0;
    end
  end

  a_take_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   take_valid |-> !in_launch[take_slot] && !to_start[take_slot]);

  a_grant_taken :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> in_launch[grant_slot]);

  a_return_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
                   return_valid |-> in_launch[return_slot] && !grant_valid);

  a_return_unreachable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   return_valid |-> !req_valid && !(|(req_paths & path_up)));

  a_start_granted :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_start |-> to_start[start_slot]);

  c_return :
  cover property (@(posedge clk) disable iff (!rst_n) return_valid);

  // A path is open to a new frame only while nothing is queued for it but a frame in its last
  // flits. A frame granted and not yet started counts as queued even on an idle stream.
  logic [N_PATHS-1:0][1:0] unstarted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unstarted <= '0;
    end else begin
      for (int p = 0; p < N_PATHS; p++) begin
        unstarted[p] <= unstarted[p] + 2'(req_valid && req_ready && (gnt_path == PATH_W'(p))) -
            2'(start_valid[p]);
      end
    end
  end

  for (genvar p = 0; p < N_PATHS; p++) begin : g_open
    a_open_unqueued :
    assert property (@(posedge clk) disable iff (!rst_n)
                     path_open[p] |-> (unstarted[p] == '0) && !stream_waiting[p]);
  end

  a_usable_open :
  assert property (@(posedge clk) disable iff (!rst_n) (usable_paths & ~path_open) == '0);

  // In the cycle a request for a single path is granted, no packet bound to that path is taken
  logic single_grant;
  logic [N_PATHS-1:0] take_path;

  assign single_grant = req_valid && req_ready && $onehot(req_paths) && (req_paths != path_enable);
  assign take_path = N_PATHS'(1) << pinned_path(pkt_table[take_slot].path, width_log2);

  a_take_beside_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
                   take_valid && single_grant && !pkt_table[take_slot].sprayed |->
                   take_path != req_paths);

  c_take_beside_grant :
  cover property (@(posedge clk) disable iff (!rst_n) take_valid && single_grant);

  // Inline window copies: the window beat takes a cycle with no host beat, and a slot is never
  // freed while it still owes its window a copy, killed or not, because the window would stay busy
  logic [SLOTS-1:0] window_owed;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) window_owed[i] = win_pending[i] && pkt_table[i].from_window;
  end

  a_window_beat_alone :
  assert property (@(posedge clk) disable iff (!rst_n) win_go |=> !host_beat);

  a_window_owed_live :
  assert property (@(posedge clk) disable iff (!rst_n) (window_owed & slot_free) == '0);

  // A window packet is ready once its copy is issued, so no staging read may reach it before the
  // copy has landed
  a_window_copy_landed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_rd_valid |-> !copy_busy[stage_rd_slot]);

  // Fence buffer bounds, and no work item starts ahead of a buffered item of its connection
  // except the buffer's own oldest item
  logic msg_fenced;

  always_comb begin
    msg_fenced = 1'b0;
    for (int k = 0; k < FENCE_DEPTH; k++) begin
      if (fence_held_valid[k] && (fence_held_idx[k] == msg_idx)) msg_fenced = 1'b1;
    end
  end

  a_fence_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fence_push |-> (fence_count < (FENCE_W + 1)'(FENCE_DEPTH)) || fence_pop);

  a_fence_pop :
  assert property (@(posedge clk) disable iff (!rst_n) fence_pop |-> fence_count != '0);

  a_fence_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   msg_valid && msg_fenced |-> probe_flag[msg_entry]);

  // A message started on a connection in error takes no PSN, so its entry must ask for no
  // admission, and it leaves with its pin and window released and no local error
  logic [MSGS-1:0] flushed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flushed <= '0;
    end else begin
      if (msg_resp_valid && msg_resp_ok && msg_resp_flush) flushed[msg_entry] <= 1'b1;
      if (inv_fire && inv_flush) flushed[inv_entry] <= 1'b0;
      if (entry_fill) flushed[fill_entry] <= 1'b0;
    end
  end

  // A kill cancels every entry of its connection in the intake other than the killed message,
  // which we tell by the PSN its start was answered with. A cancelled entry asks for no more
  // admissions and leaves like a flushed one, also when its start was answered with PSNs.
  logic [MSGS-1:0] started;
  logic [MSGS-1:0][PSN_W-1:0] start_psn;
  logic [MSGS-1:0] cancelled;
  logic [MSGS-1:0] closed;
  qh_tx_pkt_t kill_pkt;

  assign kill_pkt = pkt_table[kill_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started   <= '0;
      cancelled <= '0;
      closed    <= '0;
    end else begin
      for (int e = 0; e < MSGS; e++) begin
        if (close_valid && !entry_free[e] && (entry_msg[e].idx == close_idx)) closed[e] <= 1'b1;
        if (kill_valid && !entry_free[e] && (entry_msg[e].idx == kill_pkt.idx) &&
            !(started[e] && (start_psn[e] == kill_pkt.first_psn))) begin
          cancelled[e] <= 1'b1;
        end
        if (msg_resp_valid && msg_resp_ok && (32'(msg_entry) == e)) begin
          started[e]   <= 1'b1;
          start_psn[e] <= msg_resp_psn;
        end
        if (inv_fire && (32'(inv_entry) == e)) cancelled[e] <= 1'b0;
        if (entry_fill && (32'(fill_entry) == e)) begin
          started[e]   <= 1'b0;
          cancelled[e] <= 1'b0;
          closed[e]    <= 1'b0;
        end
      end
    end
  end

  a_flush_no_admission :
  assert property (@(posedge clk) disable iff (!rst_n)
                   walk_load |-> !flushed[walk_entry] && !cancelled[walk_entry]);

  a_flush_release_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
                   inv_fire && inv_flush |->
                   flushed[inv_entry] || cancelled[inv_entry] || entry_back[inv_entry] ||
                   closed[inv_entry]);

  c_cancel_release :
  cover property (@(posedge clk) disable iff (!rst_n) inv_fire && inv_flush && !flushed[inv_entry]);

  a_flush_fill_free :
  assert property (@(posedge clk) disable iff (!rst_n) entry_fill |-> !flushed[fill_entry]);

  a_flush_pin :
  assert property (@(posedge clk) disable iff (!rst_n)
                   inv_fire && inv_flush |=> pin_valid && (pin_idx == $past(
      inv_idx
  )) && !lerr_valid);

  a_flush_window :
  assert property (@(posedge clk) disable iff (!rst_n)
                   inv_fire && inv_from_window |-> win_release_valid &&
                   (win_release_window == inv_window));

  // Every response job ends exactly once
  logic [SLOT_W+1:0] jobs_open;

  always_ff @(posedge clk) begin
    if (!rst_n) jobs_open <= '0;
    else jobs_open <= jobs_open + (SLOT_W + 2)'(job_valid && job_ready) - (SLOT_W + 2)'(end_valid);
  end

  a_job_end_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   end_valid |-> (jobs_open != '0) || (job_valid && job_ready));

  // Order of response packets after a failure. We note per response entry the lowest PSN whose own
  // translation or read failed, and whether an error packet has left. No data packet is taken for
  // launch at or after a failure, none leaves once an error packet of its response has left, and
  // the first failed packet to leave is never ahead of the failure. The first check is made at the
  // take, because a packet taken before a resend of an earlier PSN even arrived cannot be called
  // back.
  logic [RSP_ENTRIES-1:0] rsp_failed;
  logic [RSP_ENTRIES-1:0][PSN_W-1:0] rsp_failed_psn;
  logic [RSP_ENTRIES-1:0] rsp_err_sent;
  logic tpt_fail;
  logic read_fail;
  qh_tx_pkt_t tpt_fail_pkt;
  qh_tx_pkt_t read_fail_pkt;
  qh_tx_pkt_t start_pkt;
  qh_tx_pkt_t take_pkt;

  assign tpt_fail_pkt = pkt_table[SLOT_W'(tpt_resp_tag)];
  assign read_fail_pkt = pkt_table[done_slot];
  assign start_pkt = pkt_table[start_slot];
  assign take_pkt = pkt_table[take_slot];
  assign tpt_fail = tpt_resp_valid && (tpt_resp_status != TPT_OK) && tpt_fail_pkt.response;
  assign read_fail = done_valid && done_err && read_fail_pkt.response;

  function automatic logic [PSN_W-1:0] lower_psn(input logic seen, input logic [PSN_W-1:0] mark,
                                                 input logic [PSN_W-1:0] psn);
    return (!seen || psn_lt(psn, mark)) ? psn : mark;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_failed <= '0;
      rsp_err_sent <= '0;
    end else begin
      for (int e = 0; e < RSP_ENTRIES; e++) begin
        logic seen;
        logic [PSN_W-1:0] mark;
        seen = rsp_failed[e];
        mark = rsp_failed_psn[e];
        if (job_valid && job_ready && job.first && !job.retrans && (32'(job.entry) == e)) begin
          seen = 1'b0;
          rsp_err_sent[e] <= 1'b0;
        end
        if (tpt_fail && (32'(tpt_fail_pkt.entry) == e)) begin
          mark = lower_psn(seen, mark, tpt_fail_pkt.psn);
          seen = 1'b1;
        end
        if (read_fail && (32'(read_fail_pkt.entry) == e)) begin
          mark = lower_psn(seen, mark, read_fail_pkt.psn);
          seen = 1'b1;
        end
        rsp_failed[e] <= seen;
        rsp_failed_psn[e] <= mark;
        if (rsp_start && start_pkt.nak && (32'(start_pkt.entry) == e)) rsp_err_sent[e] <= 1'b1;
      end
    end
  end

  a_rsp_no_data_after_failure :
  assert property (@(posedge clk) disable iff (!rst_n)
                   take_valid && take_pkt.response && !take_pkt.nak &&
                   rsp_failed[take_pkt.entry] |->
                   psn_lt(take_pkt.psn, rsp_failed_psn[take_pkt.entry]));

  a_rsp_no_data_after_error :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_start && rsp_err_sent[start_pkt.entry] |-> start_pkt.nak);

  a_rsp_first_error_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_start && start_pkt.failed && !rsp_err_sent[start_pkt.entry] |->
                   rsp_failed[start_pkt.entry] &&
                   !psn_lt(start_pkt.psn, rsp_failed_psn[start_pkt.entry]));

  c_rsp_error_sent :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_start && start_pkt.failed);

  // Frames end on the wire in the order their trailers leave qh_tx, so no data frame of a response
  // ends after an error packet of that response has ended, on any path
  logic [RSP_ENTRIES-1:0] rsp_err_ended;
  logic [N_PATHS-1:0] trailer_out;

  assign trailer_out = s_valid & s_ready & s_eop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_err_ended <= '0;
    end else begin
      for (int e = 0; e < RSP_ENTRIES; e++) begin
        if (job_valid && job_ready && job.first && !job.retrans && (32'(job.entry) == e)) begin
          rsp_err_ended[e] <= 1'b0;
        end
        for (int p = 0; p < N_PATHS; p++) begin
          if (trailer_out[p] && s_rsp_error[p] && (32'(s_rsp_entry[p]) == e)) begin
            rsp_err_ended[e] <= 1'b1;
          end
        end
      end
    end
  end

  for (genvar p = 0; p < N_PATHS; p++) begin : g_rsp_end
    a_rsp_data_ends_before_error :
    assert property (@(posedge clk) disable iff (!rst_n)
                     trailer_out[p] && s_rsp_data[p] |-> !rsp_err_ended[s_rsp_entry[p]]);
  end

  c_rsp_error_ended :
  cover property (@(posedge clk) disable iff (!rst_n) |(trailer_out & s_rsp_error));

  c_rsp_error_waits :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_error_wait);

  a_jobs_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) jobs_open <= (SLOT_W + 2)'(SLOTS + 2));

  // Order of the new packets of a connection. Fill stamps give the admission order. A new packet
  // is taken for launch only when no older new packet of its connection is still fetching, and is
  // granted its chunks only when every older one has been. A message starts only when its
  // connection has no started entry in the intake, and, if sprayed, no new packet of more than one
  // chunk and fewer than UNCLAIMED_SMALL new packets still to claim.
  logic [31:0] fill_count;
  logic [SLOTS-1:0][31:0] stamp;
  logic [SLOTS-1:0] is_new;
  logic take_behind;
  logic claim_behind;
  logic start_unclaimed;
  logic [SLOT_W:0] start_unclaimed_count;
  logic start_entry_open;
  qh_tx_pkt_t claim_pkt;

  assign claim_pkt = pkt_table[alloc_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_count <= '0;
    end else if (fill_valid) begin
      fill_count <= fill_count + 1'b1;
      stamp[fill_slot] <= fill_count;
    end
  end

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      is_new[i] = !slot_free[i] && !pkt_table[i].retrans && !pkt_table[i].response;
    end
    take_behind = 1'b0;
    claim_behind = 1'b0;
    start_unclaimed = 1'b0;
    start_unclaimed_count = '0;
    for (int j = 0; j < SLOTS; j++) begin
      if (is_new[j] && slot_fetching[j] && !slot_claimed[j] && (pkt_table[j].idx == msg_idx)) begin
        if (pkt_table[j].len > PLEN_W'(STAGE_CHUNK_BYTES)) start_unclaimed = 1'b1;
        start_unclaimed_count = start_unclaimed_count + 1'b1;
      end
      if (is_new[j] && slot_fetching[j] && (32'(j) != 32'(take_slot)) &&
          (pkt_table[j].idx == take_pkt.idx) && (stamp[j] < stamp[take_slot])) begin
        take_behind = 1'b1;
      end
      if (is_new[j] && slot_fetching[j] && !slot_claimed[j] && (32'(j) != 32'(alloc_slot)) &&
          (pkt_table[j].idx == claim_pkt.idx) && (stamp[j] < stamp[alloc_slot])) begin
        claim_behind = 1'b1;
      end
    end
    start_entry_open = 1'b0;
    for (int e = 0; e < MSGS; e++) begin
      if ((32'(e) != 32'(msg_entry)) && !entry_free[e] && !entry_unstarted[e] &&
          (entry_msg[e].idx == msg_idx)) begin
        start_entry_open = 1'b1;
      end
    end
  end

  a_take_after_older_data :
  assert property (@(posedge clk) disable iff (!rst_n)
                   take_valid && !take_pkt.retrans && !take_pkt.response |-> !take_behind);

  a_claim_after_older :
  assert property (@(posedge clk) disable iff (!rst_n)
                   claim_valid && claim_ready && !claim_pkt.retrans && !claim_pkt.response |->
                   !claim_behind);

  a_start_after_claims :
  assert property (@(posedge clk) disable iff (!rst_n)
                   msg_valid && entry_msg[msg_entry].sprayed |->
                   !start_unclaimed && (start_unclaimed_count < (SLOT_W + 1)'(UNCLAIMED_SMALL)));

  a_start_after_intake :
  assert property (@(posedge clk) disable iff (!rst_n) msg_valid |-> !start_entry_open);

  // No new packet of a later message leaves after a new packet of its connection fails its
  // translation or read. At that kill we mark every live new packet of the connection whose
  // message starts after the failing PSN, and a marked packet is never taken. We also keep the
  // last such fault, and until a start of its connection asked after it is answered without a
  // flush, no new packet of a later message of that connection may enter the slots.
  logic [SLOTS-1:0] barred;
  logic fault_held;
  logic [CTX_IDX_W-1:0] fault_idx;
  logic [PSN_W-1:0] fault_psn;
  logic fault_start_asked;
  logic local_fault;
  logic [CTX_IDX_W-1:0] lerr_idx;
  logic [PSN_W-1:0] lerr_psn;
  logic fill_later;

  assign local_fault = kill_valid && !kill_quiet && !pkt_table[kill_slot].retrans;
  assign lerr_idx = pkt_table[kill_slot].idx;
  assign lerr_psn = pkt_table[kill_slot].psn;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      barred <= '0;
      fault_held <= 1'b0;
      fault_start_asked <= 1'b0;
    end else begin
      for (int i = 0; i < SLOTS; i++) begin
        if (local_fault && is_new[i] && (pkt_table[i].idx == lerr_idx) &&
            psn_lt(lerr_psn, pkt_table[i].first_psn)) begin
          barred[i] <= 1'b1;
        end
      end
      if (fill_valid) barred[fill_slot] <= 1'b0;
      if (local_fault) begin
        fault_held <= 1'b1;
        fault_idx <= lerr_idx;
        fault_psn <= lerr_psn;
        fault_start_asked <= 1'b0;
      end else if (fault_held) begin
        if (msg_valid && msg_ready && (msg_idx == fault_idx)) fault_start_asked <= 1'b1;
        if (fault_start_asked && msg_resp_valid && msg_resp_ok && !msg_resp_flush &&
            (entry_msg[msg_entry].idx == fault_idx)) begin
          fault_held <= 1'b0;
        end
      end
    end
  end

  assign fill_later = seg_emit_valid && !seg_emit_pkt.retrans && !seg_emit_pkt.response &&
      ((fault_held && (seg_emit_pkt.idx == fault_idx) &&
        psn_lt(fault_psn, seg_emit_pkt.first_psn)) ||
       (local_fault && (seg_emit_pkt.idx == lerr_idx) && psn_lt(lerr_psn, seg_emit_pkt.first_psn)));

  a_later_not_admitted :
  assert property (@(posedge clk) disable iff (!rst_n) !fill_later);

  a_later_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n) take_valid |-> !barred[take_slot]);

  c_later_barred :
  cover property (@(posedge clk) disable iff (!rst_n) |barred);

  c_quiet_kill :
  cover property (@(posedge clk) disable iff (!rst_n) kill_quiet);

  // New packets of one pinned connection in slots, launching ones included, counted here from the
  // table itself
  logic [SLOTS-1:0] pinned_new;
  logic [SLOTS-1:0][SLOT_W:0] pinned_held;
  logic [SLOTS-1:0][SLOT_W:0] pinned_long;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      pinned_new[s] = !slot_free[s] && !pkt_table[s].sprayed && !pkt_table[s].retrans &&
          !pkt_table[s].response;
    end
    for (int s = 0; s < SLOTS; s++) begin
      pinned_held[s] = '0;
      pinned_long[s] = '0;
      for (int t = 0; t < SLOTS; t++) begin
        if (pinned_new[t] && (pkt_table[t].idx == pkt_table[s].idx)) begin
          pinned_held[s] = pinned_held[s] + 1'b1;
          if (pkt_table[t].len > PLEN_W'(PINNED_SHORT_BYTES)) pinned_long[s] = pinned_long[s] + 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_pinned
    a_pinned_slots :
    assert property (@(posedge clk) disable iff (!rst_n)
                     pinned_new[s] |-> pinned_held[s] <= (SLOT_W + 1)'(PINNED_SLOTS));

    a_pinned_long :
    assert property (@(posedge clk) disable iff (!rst_n)
                     pinned_new[s] |-> pinned_long[s] <= (SLOT_W + 1)'(PINNED_LONG));
  end

  c_pinned_full :
  cover property (@(posedge clk) disable iff (!rst_n)
                  (pinned_held[fill_slot] == (SLOT_W + 1)'(PINNED_SLOTS)) ||
                  (pinned_long[fill_slot] == (SLOT_W + 1)'(PINNED_LONG)));

  // A give-back asks once and waits for its answer. Only an entry that never started goes back,
  // and only after qh_sq has agreed or when it arrives behind a given-back one.
  logic back_open;

  always_ff @(posedge clk) begin
    if (!rst_n) back_open <= 1'b0;
    else if (back_valid) back_open <= 1'b1;
    else if (back_done) back_open <= 1'b0;
  end

  a_back_one :
  assert property (@(posedge clk) disable iff (!rst_n) back_valid |-> !back_open);

  for (genvar e = 0; e < MSGS; e++) begin : g_back
    a_back_unstarted :
    assert property (@(posedge clk) disable iff (!rst_n) entry_back[e] |-> !started[e]);

    a_back_agreed :
    assert property (@(posedge clk) disable iff (!rst_n)
                     $rose(entry_back[e]) |->
                     $past(back_done && back_ok) || $past(entry_fill && (fill_entry == MSG_W'(e))));
  end

  c_back_given :
  cover property (@(posedge clk) disable iff (!rst_n) back_done && back_ok);

endmodule

bind qh_tx qh_tx_chk u_tx_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .work_valid        (work.valid),
    .work_ready        (work.ready),
    .work_item         (work.item),
    .msg_valid         (rel.msg_valid),
    .msg_ready         (rel.msg_ready),
    .msg_idx           (rel.msg_idx),
    .msg_npkts         (rel.msg_npkts),
    .msg_resp_valid    (rel.msg_resp_valid),
    .msg_resp_ok       (rel.msg_resp_ok),
    .msg_resp_flush    (rel.msg_resp_flush),
    .msg_resp_psn      (rel.msg_resp_psn),
    .adm_valid         (rel.adm_valid),
    .adm_ready         (rel.adm_ready),
    .adm_psn           (rel.adm_psn),
    .adm_resp_valid    (rel.adm_resp_valid),
    .chain_valid       (rel.chain_valid),
    .chain_ready       (rel.chain_ready),
    .chain_psn         (rel.chain_psn),
    .chain_path        (rel.chain_path),
    .chain_resp_valid  (rel.chain_resp_valid),
    .lerr_valid        (rel.lerr_valid),
    .pin_valid         (pin.valid),
    .pin_idx           (pin.idx),
    .pin_acquire       (pin.acquire),
    .pin_is_long       (pin.is_long),
    .tpt_req_valid     (tpt.req_valid),
    .tpt_req_ready     (tpt.req_ready),
    .tpt_req_tag       (tpt.req_tag),
    .tpt_req_len       (tpt.req_len),
    .tpt_resp_valid    (tpt.resp_valid),
    .tpt_resp_tag      (tpt.resp_tag),
    .tpt_resp_seg_len  (tpt.resp_seg_len),
    .tpt_resp_status   (tpt.resp_status),
    .ar_valid          (rd.ar_valid),
    .ar_ready          (rd.ar_ready),
    .ar_addr           (rd.ar_addr),
    .ar_len            (rd.ar_len),
    .ar_tag            (rd.ar_tag),
    .r_valid           (rd.r_valid),
    .r_tag             (rd.r_tag),
    .ackreq_valid      (ackreq.valid),
    .ackreq_ready      (ackreq.ready),
    .ackreq_cum_psn    (ackreq.cum_psn),
    .req_valid         (path.req_valid),
    .req_ready         (path.req_ready),
    .req_paths         (path.req_paths),
    .req_flits         (path.req_flits),
    .path_up           (path.path_up),
    .width_log2        (path.width_log2),
    .gnt_path          (path.gnt_path),
    .s_valid           (path.s_valid),
    .s_ready           (path.s_ready),
    .s_data            (path.s_data),
    .s_sop             (path.s_sop),
    .s_eop             (path.s_eop),
    .s_vc              (path.s_vc),
    .xlate_busy        (xlate_busy),
    .ahead_busy        (u_slots.asking_ahead),
    .burst_busy        (burst_busy),
    .free_count        (free_count),
    .seg_valid         (seg_valid),
    .seg_in_ready      (seg_in_ready),
    .seg_claim         (seg_claim),
    .claim_in_ready    (claim_in_ready),
    .ready_head_valid  (u_fetch.q_valid[0]),
    .ready_head_slot   (u_fetch.q_head[0].slot),
    .claim_head_valid  (u_fetch.q_valid[1]),
    .claim_head_go     (u_fetch.q_go[1]),
    .claim_active      (claim_active),
    .claim_slot        (claim_done_slot),
    .claim_count       (claim_count),
    .wqe_ar_valid      (wqe_ar_valid),
    .tag_avail         (u_fetch.tag_avail),
    .win_wait          (win_wait),
    .burst_load        (u_fetch.burst_load),
    .burst_from_claim  (u_fetch.pick),
    .wr_valid          (wr_valid),
    .wr_slot           (wr_slot),
    .wr_even_pair      (wr_even_pair),
    .wr_even_be        (wr_even_be),
    .wr_odd_pair       (wr_odd_pair),
    .wr_odd_be         (wr_odd_be),
    .chain_fifo_ready  (chain_fifo_ready),
    .start_valid       (start_valid),
    .stream_active     (stream_active),
    .stream_waiting    (stream_waiting),
    .path_enable       (path_enable),
    .path_open         (path.path_open),
    .usable_paths      (usable_paths),
    .take_valid        (take_valid),
    .take_slot         (take_slot),
    .grant_valid       (grant_valid),
    .grant_slot        (grant_slot),
    .return_valid      (return_valid),
    .return_slot       (return_slot),
    .pkt_start         (ev_pkt),
    .start_slot        (start_slot),
    .seg_emit_valid    (seg_emit_valid),
    .rtx_emit_valid    (rtx_emit_valid),
    .slot_free_count   (slot_free_count),
    .slots_promised    (slots_promised),
    .open_count        (open_count),
    .win_go            (win_go),
    .host_beat         (u_fetch.r0_valid),
    .win_pending       (u_slots.win_pending),
    .copy_busy         (copy_busy),
    .stage_rd_valid    (stage_rd_valid),
    .stage_rd_slot     (rd_slot[stage_rd_tag]),
    .fence_push        (u_seg.fence_push),
    .fence_pop         (u_seg.fence_pop),
    .fence_count       (u_seg.fence_count),
    .fence_held_valid  (u_seg.fence_held_valid),
    .fence_held_idx    (u_seg.fence_held_idx),
    .probe_flag        (u_seg.probe_flag),
    .msg_entry         (u_seg.msg_entry),
    .entry_fill        (u_seg.fill || u_seg.probe_load),
    .fill_entry        (u_seg.fill_entry),
    .walk_load         (u_seg.adm_load),
    .walk_entry        (u_seg.load_entry),
    .inv_fire          (inv_fire),
    .inv_flush         (inv_flush),
    .inv_entry         (u_seg.inv_entry),
    .inv_idx           (inv_idx),
    .inv_from_window   (inv_from_window),
    .inv_window        (inv_window),
    .win_release_valid (inl.release_valid),
    .win_release_window(inl.release_window),
    .job_valid         (rsp.job_valid),
    .job_ready         (rsp.job_ready),
    .job               (rsp.job),
    .end_valid         (rsp.end_valid),
    .pkt_table         (pkt_table),
    .done_valid        (done_valid),
    .done_slot         (done_slot),
    .done_err          (done_err),
    .rsp_start         (rsp_end_valid),
    .fill_valid        (fill_valid),
    .fill_slot         (fill_slot),
    .slot_free         (u_slots.free_vec),
    .slot_fetching     (u_slots.fetching_vec),
    .slot_claimed      (u_slots.claimed_vec),
    .claim_valid       (alloc_valid),
    .claim_ready       (alloc_ready),
    .alloc_slot        (alloc_slot),
    .entry_free        (u_seg.free_vec),
    .entry_unstarted   (u_seg.unstarted_vec),
    .entry_msg         (u_seg.msg),
    .seg_emit_pkt      (seg_emit_pkt),
    .kill_valid        (kill_valid),
    .kill_quiet        (kill_quiet),
    .kill_slot         (u_slots.err_slot),
    .rsp_error_wait    (|(u_slots.error_wait & u_slots.slot_ready & u_slots.usable_vec)),
    .s_rsp_data        (s_rsp_data),
    .s_rsp_error       (s_rsp_error),
    .s_rsp_entry       (s_rsp_entry),
    .close_valid       (rel.close_valid),
    .close_idx         (rel.close_idx),
    .back_valid        (work.back_valid),
    .back_done         (work.back_done),
    .back_ok           (work.back_ok),
    .entry_back        (u_seg.back_vec)
);
