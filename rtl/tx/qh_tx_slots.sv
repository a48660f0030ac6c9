// Packet slot table of qh_tx. Each admitted packet holds a slot from admission until its last
// staging read, and moves through translation, chunk claim and payload reads to ready, with
// every choice going to the oldest candidate and resends first. A failed translation or read
// kills every packet of its message not yet launched, reports the message once on lerr and dooms
// the later messages of its connection. A new packet launches only once every earlier new packet
// of its connection has all of its data, so nothing later leaves after a packet fails.
module qh_tx_slots
  import qh_pkg::*;
  import qh_tx_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic [N_PATHS-1:0] path_enable,
    input logic [        1:0] path_width_log2,

    // Fill from the segmenter
    input  logic                  emit_valid,
    input  qh_tx_pkt_t            emit_pkt,
    output logic       [SLOT_W:0] slot_free_count,
    output logic     [SLOT_W-1:0] fill_slot,

    // Chunk claim in staging
    output logic                alloc_valid,
    input  logic                alloc_ready,
    output logic [  SLOT_W-1:0] alloc_slot,
    output logic [NCHUNK_W-1:0] alloc_chunks,
    output logic                alloc_rtx,
    input  logic                claim_done,
    input  logic [  SLOT_W-1:0] claim_done_slot,

    // Translation of the local source
    output logic                        tpt_req_valid,
    input  logic                        tpt_req_ready,
    output logic           [       3:0] tpt_req_tag,
    output logic           [ KEY_W-1:0] tpt_req_key,
    output logic           [  PD_W-1:0] tpt_req_pd,
    output logic           [       4:0] tpt_req_access,
    output logic           [ROFF_W-1:0] tpt_req_offset,
    output logic           [PLEN_W-1:0] tpt_req_len,
    input  logic                        tpt_resp_valid,
    input  logic           [       3:0] tpt_resp_tag,
    input  qh_tpt_status_e              tpt_resp_status,
    input  logic           [AXI_AW-1:0] tpt_resp_paddr,
    input  logic           [PLEN_W-1:0] tpt_resp_seg_len,

    // Segments towards the read engine, on its claim queue while the slot is claiming
    output logic                              seg_valid,
    output qh_tx_seg_t                        seg_data,
    output logic                              seg_claim,
    input  logic                              seg_in_ready,
    input  logic                              claim_in_ready,
    output logic       [SLOTS-1:0][SLOTS-1:0] slot_older,

    // Inline window copies, one at a time, when the beat path is free in the next cycle
    input  logic                win_ok,
    output logic                win_go,
    output logic [  SLOT_W-1:0] win_slot,
    output logic [INLINE_W-1:0] win_window,
    output logic [         6:0] win_len,
    output logic                win_wait,
    output logic                win_from_window,
    output logic [AXI_DW/2-1:0] win_operands,

    // Outstanding pieces: extra bursts and finished bursts
    input logic              extra_valid,
    input logic [SLOT_W-1:0] extra_slot,
    input logic              done_valid,
    input logic [SLOT_W-1:0] done_slot,
    input logic              done_err,

    // Launch
    input  logic       [N_PATHS-1:0] usable_paths,
    input  logic       [  SLOTS-1:0] pace_hold,
    output logic                     cand_valid,
    output logic       [ SLOT_W-1:0] cand_slot,
    input  logic                     take_valid,
    input  logic       [ SLOT_W-1:0] take_slot,
    input  logic                     return_valid,
    input  logic       [ SLOT_W-1:0] return_slot,
    input  logic       [  SLOTS-1:0] free_mask,
    input  logic       [RSP_ENTRIES-1:0] rsp_streaming,
    output qh_tx_pkt_t               pkt_table   [SLOTS],

    // Chunks of a killed slot go back to staging
    output logic              release_valid,
    output logic [SLOT_W-1:0] release_slot,

    // Error path
    input  logic                           kill_gnt,
    output logic                           kill_valid,
    output logic           [CTX_IDX_W-1:0] kill_idx,
    output logic           [    PSN_W-1:0] kill_first_psn,
    output logic           [    PSN_W-1:0] kill_psn,
    output qh_cqe_status_e                 kill_status,
    output logic                           kill_pin,
    output logic                           kill_quiet,
    input  logic                           seg_open,

    // For the checker
    output logic [SLOTS-1:0] xlate_busy,
    output logic [SLOTS-1:0] slot_ready,
    output logic [SLOTS-1:0] copy_busy,
    output logic [SLOTS-1:0] slot_live,
    output logic [SLOTS-1:0] slot_unclaimed,
    output logic [SLOTS-1:0] slot_used
);

  typedef enum logic [2:0] {
    SL_FREE,
    SL_ALLOC,
    SL_CLAIM,
    SL_FETCH,
    SL_READY,
    SL_LAUNCH
  } slot_state_e;

  localparam int unsigned PIECE_W = 6;

  slot_state_e [SLOTS-1:0] state;
  qh_tx_pkt_t [SLOTS-1:0] pkt;
  logic [SLOTS-1:0][SLOTS-1:0] older;
  logic [SLOTS-1:0][SLOTS-1:0] same_conn;
  logic [SLOTS-1:0][SLOTS-1:0] same_rsp;
  logic [SLOTS-1:0][SLOTS-1:0] rsp_earlier;
  logic [SLOTS-1:0] killed;
  logic [SLOTS-1:0] doomed;
  logic [SLOTS-1:0] win_owed;
  logic [SLOTS-1:0] queued;
  logic [SLOTS-1:0] err;
  logic [SLOTS-1:0] err_host;
  logic [SLOTS-1:0] win_pending;
  logic [SLOTS-1:0][PLEN_W-1:0] xoff;
  logic [SLOTS-1:0][PIECE_W-1:0] pieces;

  // Translated piece waiting for the slot's chunks
  logic [SLOTS-1:0] held;
  logic [SLOTS-1:0][AXI_AW-1:0] held_paddr;
  logic [SLOTS-1:0][PLEN_W-1:0] held_off;
  logic [SLOTS-1:0][PLEN_W-1:0] held_len;

  logic [SLOTS-1:0] xlate_busy_q;
  logic [SLOTS-1:0] asking_ahead;
  logic [SLOTS-1:0] asked_ahead;
  logic [SLOTS-1:0] failed;
  logic [SLOTS-1:0] stocked;
  logic [SLOTS-1:0] noted;

  // Response entries with a failed packet, and the lowest failed PSN
  logic [RSP_ENTRIES-1:0] rsp_bad;
  logic [RSP_ENTRIES-1:0][PSN_W-1:0] rsp_bad_psn;
  logic [RSP_ENTRIES-1:0] rsp_sent;

  assign xlate_busy = xlate_busy_q;

  // A response that fails to translate or read leaves as an error packet with no payload
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      pkt_table[i] = pkt[i];
      if (failed[i]) begin
        pkt_table[i].len = '0;
        pkt_table[i].nak = 1'b1;
        pkt_table[i].failed = 1'b1;
        pkt_table[i].imm[27:24] = RSP_STATUS_ERROR;
      end
    end
  end

  // State vectors
  logic [SLOTS-1:0] free_vec;
  logic [SLOTS-1:0] alloc_vec;
  logic [SLOTS-1:0] ready_vec;
  logic [SLOTS-1:0] last_vec;
  logic [SLOTS-1:0] need_vec;
  logic [SLOTS-1:0] ahead_vec;
  logic [SLOTS-1:0] ask_vec;
  logic [SLOTS-1:0] usable_vec;
  logic [SLOTS-1:0] drain_vec;
  logic [SLOTS-1:0] err_vec;
  logic [SLOTS-1:0] live_vec;
  logic [SLOTS-1:0] rtx_vec;
  logic [SLOTS-1:0] fetching_vec;
  logic [SLOTS-1:0] behind_vec;
  logic [SLOTS-1:0] unclaimed_vec;
  logic [SLOTS-1:0] claim_behind;
  logic [SLOTS-1:0] fill_conn;
  logic [SLOTS-1:0] claimed_vec;
  logic [SLOTS-1:0] copy_vec;
  logic [SLOTS-1:0] fill_rsp;
  logic [SLOTS-1:0] fill_rsp_earlier;
  logic [SLOTS-1:0] fill_rsp_later;
  logic [SLOTS-1:0] rsp_behind;
  logic [SLOTS-1:0] awaited_vec;
  logic [SLOTS-1:0] rsp_fail;
  logic [SLOTS-1:0] mark_hit;
  logic [SLOTS-1:0] filled;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      logic [N_PATHS-1:0] paths;
      paths = pkt[i].sprayed ? path_enable :
          N_PATHS'(1) << pinned_path(pkt[i].path, path_width_log2);
      free_vec[i] = (state[i] == SL_FREE);
      copy_vec[i] = pkt[i].from_window || pkt[i].operands;
      failed[i] = err[i] && pkt[i].response;
      win_owed[i] = win_pending[i] && pkt[i].from_window;
      alloc_vec[i] = (state[i] == SL_ALLOC) && (!(killed[i] || doomed[i]) || win_owed[i]) &&
          !queued[i] && !err[i] &&
          (held[i] || (xoff[i] == pkt[i].len) || copy_vec[i]) && !claim_behind[i];
      unclaimed_vec[i] = (state[i] == SL_ALLOC) && !queued[i];
      claimed_vec[i] = (state[i] == SL_CLAIM) || (state[i] == SL_FETCH);
      ready_vec[i] = (state[i] == SL_READY) && !killed[i] && !doomed[i] &&
          !(failed[i] && (stocked[i] || !noted[i]));
      last_vec[i] = pkt[i].last;
      need_vec[i] = ((state[i] == SL_ALLOC) || claimed_vec[i]) && !killed[i] && !err[i] &&
          !xlate_busy_q[i] && !held[i] && (xoff[i] != pkt[i].len) && !copy_vec[i];
      ahead_vec[i] = (state[i] == SL_ALLOC) && held[i] && !asked_ahead[i] && !xlate_busy_q[i] &&
          !killed[i] && !err[i] && (xoff[i] != pkt[i].len) && !copy_vec[i] && !pkt[i].is_inline &&
          !pkt[i].retrans && !pkt[i].response && (pkt[i].len > PLEN_W'(AHEAD_BYTES));
      ask_vec[i] = need_vec[i] || ahead_vec[i];
      usable_vec[i] = |(paths & usable_paths);
      drain_vec[i] = ((killed[i] && ((state[i] == SL_FETCH) || (state[i] == SL_READY))) ||
                      (failed[i] && stocked[i] &&
                       ((state[i] == SL_FETCH) || (state[i] == SL_READY)))) &&
          !xlate_busy_q[i] && (pieces[i] == '0) && !win_owed[i];
      err_vec[i] = !pkt[i].response && !killed[i] &&
          ((err[i] && ((state[i] == SL_ALLOC) || claimed_vec[i])) ||
           (doomed[i] && (state[i] != SL_FREE) && (state[i] != SL_LAUNCH)));
      live_vec[i] = (state[i] != SL_FREE) && (state[i] != SL_LAUNCH);
      rtx_vec[i] = pkt[i].retrans;
      fetching_vec[i] = (state[i] == SL_ALLOC) || (state[i] == SL_CLAIM) || (state[i] == SL_FETCH);
      awaited_vec[i] = fetching_vec[i] && (!pkt[i].retrans || (state[i] == SL_FETCH));
      fill_conn[i] = (state[i] != SL_FREE) && !pkt[i].retrans && !emit_pkt.retrans &&
          !pkt[i].response && !emit_pkt.response && (pkt[i].idx == emit_pkt.idx);
      slot_unclaimed[i] = (state[i] == SL_ALLOC) && !pkt[i].retrans && !pkt[i].response;
      fill_rsp[i] = (state[i] != SL_FREE) && pkt[i].response && emit_pkt.response &&
          (pkt[i].entry == emit_pkt.entry);
      fill_rsp_earlier[i] = fill_rsp[i] && psn_lt(pkt[i].psn, emit_pkt.psn);
      fill_rsp_later[i] = fill_rsp[i] && psn_lt(emit_pkt.psn, pkt[i].psn);
    end
  end

  // A new packet waits at launch until every older new packet of its connection has all of its
  // data, so a fault found in an earlier message always comes before a later one leaves. New
  // packets of one connection also claim their chunks in order, because a later packet that
  // claimed first would wait for the earlier one at launch and could hold the chunks the earlier
  // one needs.
  //
  // For a pinned connection the launch order matters for another reason. A later message that
  // left first would keep the retry timer running while the path is gone, and the timer would
  // then resend a PSN whose original is still in its slot.
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      behind_vec[i]   = 1'b0;
      claim_behind[i] = 1'b0;
      rsp_behind[i]   = 1'b0;
      rsp_fail[i]     = 1'b0;
      for (int j = 0; j < SLOTS; j++) begin
        if (same_conn[i][j] && older[j][i] && fetching_vec[j]) behind_vec[i] = 1'b1;
        if (same_conn[i][j] && older[j][i] && unclaimed_vec[j]) claim_behind[i] = 1'b1;
        if (rsp_earlier[i][j] && unclaimed_vec[j]) claim_behind[i] = 1'b1;
        if (rsp_earlier[i][j] && awaited_vec[j]) rsp_behind[i] = 1'b1;
        if (same_rsp[i][j] && !rsp_earlier[j][i] && err[j] && live_vec[j]) rsp_fail[i] = 1'b1;
      end
      if (mark_hit[i] && !filled[i]) rsp_fail[i] = 1'b1;
    end
  end

  // A slot takes the failure from its entry's mark too. That covers a slot the launch gave back
  // after its error packet had left, and a resend that was filled before an error packet of its
  // response was taken and has not launched yet. The compare is registered, and a slot filled in
  // the cycle before still shows its old packet there.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_hit <= '0;
      filled <= '0;
    end else begin
      for (int i = 0; i < SLOTS; i++) begin
        mark_hit[i] <= pkt[i].response && rsp_bad[pkt[i].entry] &&
            (!psn_lt(pkt[i].psn, rsp_bad_psn[pkt[i].entry]) ||
             (pkt[i].retrans && rsp_sent[pkt[i].entry]));
        filled[i] <= emit_valid && (32'(fill_slot) == i);
      end
    end
  end

  // An error packet counts as sent once it is taken for launch, because everything taken after it
  // leaves after it. The entry's flag is set a cycle after the take and reaches mark_hit a cycle
  // later, so response resends are kept off the launch for those two cycles.
  logic error_took;
  logic [SLOT_W-1:0] error_took_slot;
  logic [1:0] resend_hold;
  logic [SLOTS-1:0] rsp_resend_vec;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_took <= 1'b0;
      resend_hold <= '0;
    end else begin
      error_took <= take_valid && failed[take_slot];
      resend_hold <= {resend_hold[0], take_valid && failed[take_slot]};
    end
  end

  always_ff @(posedge clk) begin
    if (take_valid) error_took_slot <= take_slot;
  end

  always_comb begin
    for (int i = 0; i < SLOTS; i++) rsp_resend_vec[i] = pkt[i].response && pkt[i].retrans;
  end

  // Once a response packet fails, every packet of its response at or after that PSN is an error
  // packet. Response slots go by PSN rather than age here, because a resend of an earlier packet
  // can arrive behind a later one. A slot waits at launch while a slot of an earlier PSN is still
  // fetching, but for an earlier resend only once the resend holds all of its chunks, because the
  // later slots may hold the staging it needs. A slot takes the failure one cycle after it is
  // seen, giving back its chunks first if it holds any. Each failure is also noted against its
  // entry before it may launch, so a job that arrives after the failed slot has left is failed at
  // fill. A resend below the noted PSN still carries its payload until an error packet of the
  // entry has left. The first new packet of an entry clears the mark, because qh_resp reuses an
  // entry only once every job of it has launched.
  logic fill_bad;
  logic fill_fresh;
  logic [SLOTS-1:0] note_vec;
  logic [SLOT_W-1:0] note_slot;

  assign note_vec = failed & ~noted & live_vec;
  assign note_slot = first_set(note_vec);

  assign fill_bad = emit_pkt.response && !fill_fresh && rsp_bad[emit_pkt.entry] &&
      ((emit_pkt.retrans && rsp_sent[emit_pkt.entry]) ||
       !psn_lt(emit_pkt.psn, rsp_bad_psn[emit_pkt.entry]));
  assign fill_fresh = emit_pkt.response && emit_pkt.first && !emit_pkt.retrans;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_bad <= '0;
      rsp_bad_psn <= '0;
      rsp_sent <= '0;
    end else begin
      if (emit_valid && fill_fresh) begin
        rsp_bad[emit_pkt.entry]  <= 1'b0;
        rsp_sent[emit_pkt.entry] <= 1'b0;
      end
      if (error_took) rsp_sent[pkt[error_took_slot].entry] <= 1'b1;
      if (|note_vec) begin
        if (!rsp_bad[pkt[note_slot].entry] ||
            psn_lt(pkt[note_slot].psn, rsp_bad_psn[pkt[note_slot].entry])) begin
          rsp_bad_psn[pkt[note_slot].entry] <= pkt[note_slot].psn;
        end
        rsp_bad[pkt[note_slot].entry] <= 1'b1;
      end
    end
  end

  // Free slots for admission, from a registered count less the fill that followed it. A slot
  // freed in the last cycle is counted a cycle late, so the count never runs ahead of the table.
  logic [SLOT_W:0] free_count_q;
  logic fill_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_count_q <= '0;
      fill_q <= 1'b0;
    end else begin
      free_count_q <= ($bits(free_count_q))'($countones(free_vec));
      fill_q <= emit_valid;
    end
  end

  assign slot_free_count = free_count_q - (SLOT_W + 1)'(fill_q);
  assign slot_ready = ready_vec;

  // Fill
  assign fill_slot = first_set(free_vec);

  // Chunk claim, oldest first
  logic [SLOTS-1:0] alloc_pick;
  logic alloc_load;
  // Resends go first wherever packets queue
  assign alloc_pick = oldest((|(alloc_vec & rtx_vec)) ? (alloc_vec & rtx_vec) : alloc_vec, older);
  assign alloc_load = (|alloc_vec) && (!alloc_valid || alloc_ready);

  // A copy packet needs no translation, so when no other slot waits to claim it asks for its
  // chunks in the cycle it is filled instead of one cycle later from SL_ALLOC
  logic fill_claim;
  logic fill_copy;

  assign fill_copy = emit_pkt.from_window || emit_pkt.operands;
  assign fill_claim = emit_valid && fill_copy && !(|alloc_vec) &&
      !(|((fill_conn | fill_rsp) & unclaimed_vec)) && !fill_bad && (!alloc_valid || alloc_ready);

  // Translation request, oldest first. Packets are translated before they claim chunks, so a
  // page-list walk holds no staging. A new packet of more than AHEAD_BYTES whose first piece waits
  // to claim also asks once for its next piece and drops the answer. That starts the walk of the
  // next page before the packet holds chunks, so the request after the first push usually finds
  // the page in the TLB. Shorter packets hold few chunks, and from scattered pages the TLB may
  // lose the line before the real request, which would then walk a second time.
  logic treq_free;
  logic [SLOTS-1:0] inline_need;
  logic [SLOT_W-1:0] any_slot;
  logic [SLOT_W-1:0] inline_slot;
  logic [SLOT_W-1:0] xlate_slot;
  logic xlate_load;
  logic treq_load;

  assign treq_free = !tpt_req_valid || tpt_req_ready;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) inline_need[i] = need_vec[i] && pkt[i].is_inline;
  end

  // Both picks are made before the ready of qh_tpt is known, which then only chooses between them
  // and enables the request register. The request takes its fields from the oldest pick.
  assign any_slot = slot_index(oldest(ask_vec, older));
  assign inline_slot = slot_index(oldest(inline_need, older));
  assign xlate_slot = treq_free ? any_slot : inline_slot;
  assign xlate_load = treq_free ? (|ask_vec) : (|inline_need);
  assign treq_load = treq_free && (|ask_vec) && !pkt[any_slot].is_inline;

  // Translated pieces go to the read engine once their slot is claiming or has its chunks. A
  // piece is offered only when its own queue has room, so a full claim queue never holds back the
  // pieces of slots that hold all of their chunks.
  logic resp_ok;
  logic [SLOTS-1:0] push_cand;
  logic [SLOTS-1:0] push_pick;
  logic [SLOT_W-1:0] push_slot;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      push_cand[i] = held[i] && !killed[i] && !failed[i] &&
          (((state[i] == SL_FETCH) && seg_in_ready) || ((state[i] == SL_CLAIM) && claim_in_ready));
    end
  end

  assign resp_ok = tpt_resp_valid && (tpt_resp_status == TPT_OK) && !killed[tpt_resp_tag] &&
      !asking_ahead[tpt_resp_tag];
  assign push_pick = oldest(push_cand, older);
  assign push_slot = slot_index(push_pick);
  assign seg_valid = |push_cand;
  assign seg_claim = (state[push_slot] == SL_CLAIM);
  assign slot_older = older;

  assign seg_data.slot = push_slot;
  assign seg_data.pkt_off = held_off[push_slot];
  assign seg_data.paddr = held_paddr[push_slot];
  assign seg_data.seg_len = held_len[push_slot];

  // Window and operand copies, as soon as the slot's chunk is claimed
  logic [SLOTS-1:0] win_cand;
  logic [SLOTS-1:0] win_pick;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      win_cand[i] = win_pending[i] && (!killed[i] || pkt[i].from_window) &&
          ((state[i] == SL_FETCH) ||
          ((state[i] == SL_CLAIM) && claim_done && (32'(claim_done_slot) == i)));
    end
  end

  assign win_pick = oldest(win_cand, older);
  assign win_slot = slot_index(win_pick);
  assign win_go = (|win_cand) && win_ok;
  assign win_window = pkt[win_slot].window;
  assign win_len = 7'(pkt[win_slot].len);
  assign win_wait = |win_cand;
  assign win_from_window = pkt[win_slot].from_window;
  assign win_operands = {
    16'd0, pkt[win_slot].loffset, 32'd0, pkt[win_slot].lkey, pkt[win_slot].operand
  };

  always_comb begin
    for (int i = 0; i < SLOTS; i++) copy_busy[i] = copy_vec[i] && (pieces[i] != '0);
  end

  // Launch candidate
  logic [SLOTS-1:0] launch_pick;
  logic [SLOTS-1:0] launch_vec;
  logic [SLOTS-1:0] go_vec;

  // An error packet waits while a data frame of its response is between its take and the end of
  // its trailer in the stream. Frames end on the wire in the order their trailers leave qh_tx, and
  // a 0-byte error packet started on another path two cycles after a 4 KB frame would otherwise
  // end first.
  logic [SLOTS-1:0] rsp_data_launch;
  logic [SLOTS-1:0] error_wait;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      rsp_data_launch[i] = (state[i] == SL_LAUNCH) && pkt_table[i].response && !pkt_table[i].nak;
    end
    for (int i = 0; i < SLOTS; i++) begin
      error_wait[i] = pkt[i].response && pkt_table[i].nak &&
          (rsp_streaming[pkt[i].entry] || (|(same_rsp[i] & rsp_data_launch)));
    end
  end

  // A slot about to take a failure waits, because its length changes in the next cycle
  assign go_vec = ready_vec & usable_vec & ~pace_hold & ~rsp_behind & ~(rsp_fail & ~err) &
      ~(rsp_resend_vec & {SLOTS{|resend_hold}}) & ~error_wait;
  assign launch_vec = (|(go_vec & rtx_vec)) ? (go_vec & rtx_vec) : (go_vec & ~behind_vec);
  assign slot_live = live_vec;
  assign slot_used = ~free_vec;
  assign launch_pick = oldest(launch_vec, older);
  assign cand_valid = (|launch_vec) && !kill_valid;
  assign cand_slot = slot_index(launch_pick);

  // Error path: oldest failing slot first, one message per cycle. A kill also dooms every younger
  // new packet of the connection from other messages, which are the later messages. Each doomed
  // message is then killed in turn without a local error, which gives its pin back, and a slot
  // that still owes a window copy makes it before it is freed so that the window is released.
  logic [SLOT_W-1:0] err_slot;
  logic [SLOTS-1:0] kill_mask;
  logic [SLOTS-1:0] doom_mask;
  logic seg_match;

  assign err_slot = slot_index(oldest(err_vec, older));
  assign kill_valid = (|err_vec) && kill_gnt;
  assign kill_idx = pkt[err_slot].idx;
  assign kill_first_psn = pkt[err_slot].first_psn;
  assign kill_psn = pkt[err_slot].psn;
  assign kill_status = err_host[err_slot] ? CQE_HOST_ERROR : CQE_LOCAL_ACCESS;
  assign kill_quiet = doomed[err_slot];

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      kill_mask[i] = live_vec[i] && !pkt[i].response && (pkt[i].idx == kill_idx) &&
          (pkt[i].first_psn == kill_first_psn);
      doom_mask[i] = live_vec[i] && !pkt[i].response && !pkt[i].retrans &&
          (pkt[i].idx == kill_idx) && (pkt[i].first_psn != kill_first_psn) && older[err_slot][i];
    end
  end

  assign seg_match = seg_open;
  assign kill_pin = (|(kill_mask & last_vec & ~rtx_vec)) || seg_match;

  // Drain of killed slots
  assign release_valid = |drain_vec;
  assign release_slot = first_set(drain_vec);

  // Request registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_valid   <= 1'b0;
      tpt_req_valid <= 1'b0;
    end else begin
      if (alloc_load || fill_claim) alloc_valid <= 1'b1;
      else if (alloc_ready) alloc_valid <= 1'b0;

      if (treq_load) tpt_req_valid <= 1'b1;
      else if (tpt_req_ready) tpt_req_valid <= 1'b0;

    end
  end

  always_ff @(posedge clk) begin
    if (alloc_load) begin
      alloc_slot <= slot_index(alloc_pick);
      alloc_chunks <= NCHUNK_W'((32'(pkt[slot_index(alloc_pick)].len) + 255) >> 8);
      alloc_rtx <= pkt[slot_index(alloc_pick)].retrans;
    end else if (fill_claim) begin
      alloc_slot <= fill_slot;
      alloc_chunks <= NCHUNK_W'((32'(emit_pkt.len) + 255) >> 8);
      alloc_rtx <= emit_pkt.retrans;
    end
    if (treq_load) begin
      tpt_req_tag <= any_slot;
      tpt_req_key <= pkt[any_slot].lkey;
      tpt_req_pd <= pkt[any_slot].pd;
      tpt_req_access <= pkt[any_slot].response ? ACC_REMOTE_READ : ACC_LOCAL_READ;
      tpt_req_offset <= pkt[any_slot].loffset + ROFF_W'(xoff[any_slot]);
      tpt_req_len <= pkt[any_slot].len - xoff[any_slot];
    end
    for (int i = 0; i < SLOTS; i++) begin
      if (resp_ok && (32'(tpt_resp_tag) == i)) begin
        held_paddr[i] <= tpt_resp_paddr;
        held_off[i]   <= xoff[i];
        held_len[i]   <= tpt_resp_seg_len;
      end
      if (xlate_load && pkt[i].is_inline && (32'(xlate_slot) == i)) begin
        held_paddr[i] <= pkt[i].inline_addr;
        held_off[i]   <= '0;
        held_len[i]   <= pkt[i].len;
      end
    end
  end

  // Descriptors
  always_ff @(posedge clk) begin
    if (emit_valid) pkt[fill_slot] <= emit_pkt;
  end

  // Age and message matrices
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older <= '0;
      same_conn <= '0;
      same_rsp <= '0;
      rsp_earlier <= '0;
    end else if (emit_valid) begin
      for (int j = 0; j < SLOTS; j++) begin
        older[fill_slot][j] <= 1'b0;
        if (j != 32'(fill_slot)) older[j][fill_slot] <= 1'b1;
        same_conn[fill_slot][j] <= fill_conn[j] && (j != 32'(fill_slot));
        same_conn[j][fill_slot] <= fill_conn[j] && (j != 32'(fill_slot));
        same_rsp[fill_slot][j] <= fill_rsp[j] && (j != 32'(fill_slot));
        same_rsp[j][fill_slot] <= fill_rsp[j] && (j != 32'(fill_slot));
        rsp_earlier[fill_slot][j] <= fill_rsp_earlier[j] && (j != 32'(fill_slot));
        rsp_earlier[j][fill_slot] <= fill_rsp_later[j] && (j != 32'(fill_slot));
      end
    end
  end

  // Per-slot state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < SLOTS; i++) begin
        state[i]  <= SL_FREE;
        xoff[i]   <= '0;
        pieces[i] <= '0;
      end
      killed <= '0;
      doomed <= '0;
      queued <= '0;
      err <= '0;
      err_host <= '0;
      stocked <= '0;
      noted <= '0;
      xlate_busy_q <= '0;
      asking_ahead <= '0;
      asked_ahead <= '0;
      held <= '0;
      win_pending <= '0;
    end else begin
      for (int i = 0; i < SLOTS; i++) begin
        logic is_resp;
        logic is_inline;
        logic is_push;
        logic is_copy;
        is_resp   = tpt_resp_valid && (32'(tpt_resp_tag) == i);
        is_inline = xlate_load && pkt[i].is_inline && (32'(xlate_slot) == i);
        is_push   = seg_valid && (32'(push_slot) == i);
        is_copy   = win_go && (32'(win_slot) == i);

        // Pieces in flight
        pieces[i] <= pieces[i] + PIECE_W'(is_push) + PIECE_W'(is_copy) +
            PIECE_W'(extra_valid && (32'(extra_slot) == i)) -
            PIECE_W'(done_valid && (32'(done_slot) == i));
        if (is_copy) begin
          win_pending[i] <= 1'b0;
          xoff[i] <= pkt[i].len;
        end

        // Translation progress
        if (treq_load && (32'(any_slot) == i)) xlate_busy_q[i] <= 1'b1;
        if (is_resp) xlate_busy_q[i] <= 1'b0;
        if (treq_load && (32'(any_slot) == i) && ahead_vec[i]) asking_ahead[i] <= 1'b1;
        if (is_resp && asking_ahead[i]) begin
          asking_ahead[i] <= 1'b0;
          asked_ahead[i]  <= 1'b1;
        end
        if (resp_ok && is_resp) xoff[i] <= xoff[i] + tpt_resp_seg_len;
        if (is_inline) xoff[i] <= pkt[i].len;
        if ((resp_ok && is_resp) || is_inline) held[i] <= 1'b1;
        if (is_push) held[i] <= 1'b0;

        // Errors, where a request ahead reports none because the real one asks again
        if (is_resp && !asking_ahead[i] && (tpt_resp_status != TPT_OK) && !err[i]) begin
          err[i] <= 1'b1;
          err_host[i] <= (tpt_resp_status == TPT_HOST);
        end
        if (done_valid && done_err && (32'(done_slot) == i) && !err[i]) begin
          err[i] <= 1'b1;
          err_host[i] <= 1'b1;
        end
        if (rsp_fail[i] && live_vec[i]) err[i] <= 1'b1;
        if (kill_valid && kill_mask[i]) killed[i] <= 1'b1;
        if (kill_valid && doom_mask[i]) doomed[i] <= 1'b1;

        // Chunks held, for the drain of a failed response
        if (alloc_valid && alloc_ready && (32'(alloc_slot) == i)) stocked[i] <= 1'b1;
        if (drain_vec[i] && (32'(release_slot) == i)) stocked[i] <= 1'b0;
        if ((|note_vec) && (32'(note_slot) == i)) noted[i] <= 1'b1;

        // Waiting in the claim request register
        if (alloc_load && alloc_pick[i]) queued[i] <= 1'b1;
        if (fill_claim && (32'(fill_slot) == i)) queued[i] <= 1'b1;
        if (alloc_valid && alloc_ready && (32'(alloc_slot) == i)) queued[i] <= 1'b0;

        // Life cycle
        unique case (state[i])
          SL_FREE: begin
            if (emit_valid && (32'(fill_slot) == i)) begin
              state[i] <= SL_ALLOC;
              killed[i] <= 1'b0;
              doomed[i] <= 1'b0;
              err[i] <= fill_bad;
              err_host[i] <= 1'b0;
              stocked[i] <= 1'b0;
              noted[i] <= 1'b0;
              xoff[i] <= '0;
              pieces[i] <= '0;
              xlate_busy_q[i] <= 1'b0;
              asking_ahead[i] <= 1'b0;
              asked_ahead[i] <= 1'b0;
              held[i] <= 1'b0;
              win_pending[i] <= emit_pkt.from_window || emit_pkt.operands;
            end
          end
          SL_ALLOC: begin
            if (alloc_valid && alloc_ready && (32'(alloc_slot) == i)) state[i] <= SL_CLAIM;
            else if (killed[i] && !queued[i] && !xlate_busy_q[i] && !win_owed[i])
              state[i] <= SL_FREE;
            else if (failed[i] && !queued[i] && !xlate_busy_q[i]) state[i] <= SL_READY;
          end
          // A window copy lands in staging three cycles after it is issued, and the launch
          // pipeline takes longer than that to reach its first staging read, so the packet is
          // ready as soon as its copy is issued
          SL_CLAIM: begin
            if (claim_done && (32'(claim_done_slot) == i))
              state[i] <= is_copy ? SL_READY : SL_FETCH;
          end
          SL_FETCH: begin
            if (drain_vec[i] && (32'(release_slot) == i)) begin
              state[i] <= killed[i] ? SL_FREE : SL_READY;
            end else if (!killed[i] && !err[i] && !xlate_busy_q[i] && !held[i] &&
                         ((pieces[i] == '0) || copy_vec[i]) && (xoff[i] == pkt[i].len) &&
                         !win_pending[i] && !is_copy) begin
              state[i] <= SL_READY;
            end
          end
          SL_READY: begin
            if (drain_vec[i] && (32'(release_slot) == i)) state[i] <= killed[i] ? SL_FREE : SL_READY;
            else if (take_valid && (32'(take_slot) == i)) state[i] <= SL_LAUNCH;
          end
          SL_LAUNCH: begin
            if (free_mask[i]) state[i] <= SL_FREE;
            else if (return_valid && (32'(return_slot) == i)) state[i] <= SL_READY;
          end
          default: state[i] <= SL_FREE;
        endcase
      end
    end
  end

endmodule
