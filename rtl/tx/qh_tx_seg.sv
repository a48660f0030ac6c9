// Work intake for qh_tx. Up to eight work items are open at once. Message starts go to qh_rel one
// at a time, oldest first, and a refused start waits 32 cycles while the items behind it move on.
// Every started message walks its packets through the admission pipeline of qh_tx_admit, oldest
// first, and an admitted packet goes straight into the slot table. A refused admission rewinds its
// message to the refused PSN, and the answers already in flight for that message are dropped.
module qh_tx_seg
  import qh_pkg::*;
  import qh_tx_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] max_payload_log2,
    input logic       running,

    // Work items
    input  logic     work_valid,
    output logic     work_ready,
    input  qh_work_t work_item,

    // Message start
    output logic                 msg_valid,
    input  logic                 msg_ready,
    output logic [CTX_IDX_W-1:0] msg_idx,
    output logic [   CONN_W-1:0] msg_conn,
    output logic [          7:0] msg_opcode,
    output logic [WQE_IDX_W-1:0] msg_wqe_index,
    output logic [         15:0] msg_npkts,
    output logic [MSG_LEN_W-1:0] msg_length,
    output logic [     CQ_W-1:0] msg_cq,
    output logic [         63:0] msg_wr_id,
    output logic                 msg_fence,
    input  logic                 msg_resp_valid,
    input  logic                 msg_resp_ok,
    input  logic [    PSN_W-1:0] msg_resp_psn,
    input  logic                 msg_resp_fence,
    input  logic                 msg_resp_flush,

    // Admission
    output logic                 adm_valid,
    input  logic                 adm_ready,
    output logic [CTX_IDX_W-1:0] adm_idx,
    output logic [    PSN_W-1:0] adm_psn,
    input  logic                 adm_resp_valid,
    input  logic                 adm_resp_ok,

    // Slot table
    input  logic       [     SLOT_W:0] slot_free_count,
    input  logic                       slot_taken,
    output logic                       emit_valid,
    output qh_tx_pkt_t                 emit_pkt,
    output logic       [ADM_CNT_W-1:0] slots_promised,
    output logic                       walk_wait,
    output logic                       walk_load,

    // Slots not yet launched, for pacing
    input logic [SLOTS-1:0]                slot_live,
    input logic [SLOTS-1:0][CTX_IDX_W-1:0] slot_idx,

    // New packets that have not claimed their chunks yet, and those that need one chunk
    input logic [SLOTS-1:0] slot_unclaimed,
    input logic [SLOTS-1:0] slot_small,

    // New packets of pinned connections in slots, launching ones included, and the long ones
    input logic [SLOTS-1:0] slot_pinned,
    input logic [SLOTS-1:0] slot_long,

    // Whether the path of a connection pinned to path p is up, by p
    input logic [N_PATHS-1:0] pinned_up,

    // The connection of an entry moved to error in qh_rel
    input logic                 close_valid,
    input logic [CTX_IDX_W-1:0] close_idx,

    // Message kill from the error path
    input  logic                 kill_valid,
    input  logic [CTX_IDX_W-1:0] kill_idx,
    input  logic [    PSN_W-1:0] kill_first_psn,
    output logic                 kill_open,

    // Unstarted work items of a pinned connection whose path is down, given back to qh_sq
    output logic                 back_valid,
    output logic [CTX_IDX_W-1:0] back_idx,
    output logic [WQE_IDX_W-1:0] back_index,
    output logic [   PATH_W-1:0] back_path,
    input  logic                 back_done,
    input  logic                 back_ok,

    // Invalid or flushed work item: pin and window release, and lerr unless flushed
    output logic                 inv_req,
    input  logic                 inv_gnt,
    output logic [CTX_IDX_W-1:0] inv_idx,
    output logic [    PSN_W-1:0] inv_psn,
    output logic                 inv_flush,
    output logic                 inv_from_window,
    output logic [ INLINE_W-1:0] inv_window,

    // For the checker
    output logic [MSG_W:0] open_count
);

  typedef enum logic [2:0] {
    M_FREE,
    M_START,
    M_STARTING,
    M_WAIT,
    M_WALK,
    M_INVALID,
    M_FLUSH,
    M_BACK
  } msg_state_e;

  localparam int unsigned GAP_W = $clog2(RETRY_GAP + 1);

  msg_state_e [MSGS-1:0] state;
  qh_tx_msg_t [MSGS-1:0] msg;
  logic [MSGS-1:0][PSN_W-1:0] first_psn;
  logic [MSGS-1:0][PSN_W-1:0] next_psn;
  logic [MSGS-1:0][15:0] next_left;
  logic [MSGS-1:0][MSG_LEN_W-1:0] next_off;
  logic [MSGS-1:0][15:0] emit_left;
  logic [MSGS-1:0][GAP_W-1:0] gap;
  logic [MSGS-1:0][1:0] gen;
  logic [MSGS-1:0][ADM_CNT_W-1:0] inflight;
  logic [MSGS-1:0] abort;
  logic [MSGS-1:0] cancel;
  logic [MSGS-1:0] closed;
  logic [MSGS-1:0][MSGS-1:0] older;
  logic [MSGS-1:0][MSGS-1:0] same_conn;

  // The slot table's pick, on the low corner of its age matrix
  function automatic logic [MSGS-1:0] oldest_msg(input logic [MSGS-1:0] req,
                                                 input logic [MSGS-1:0][MSGS-1:0] age);
    logic [SLOTS-1:0] req_wide;
    logic [SLOTS-1:0][SLOTS-1:0] age_wide;
    req_wide = SLOTS'(req);
    age_wide = '0;
    for (int j = 0; j < MSGS; j++) age_wide[j] = SLOTS'(age[j]);
    return MSGS'(oldest(req_wide, age_wide));
  endfunction

  if (MSGS > SLOTS) begin : g_msgs_fit
    $error("qh_tx_seg: the age pick needs MSGS <= SLOTS");
  end

  function automatic logic [MSG_W-1:0] msg_index(input logic [MSGS-1:0] onehot);
    logic [MSG_W-1:0] index;
    index = '0;
    for (int i = 0; i < MSGS; i++) begin
      if (onehot[i]) index = index | MSG_W'(i);
    end
    return index;
  endfunction

  // Entry vectors
  logic [MSGS-1:0] free_vec;
  logic [MSGS-1:0] unstarted_vec;
  logic [MSGS-1:0] loading_vec;
  logic [MSGS-1:0] start_vec;
  logic [MSGS-1:0] walk_vec;
  logic [MSGS-1:0] invalid_vec;
  logic [MSGS-1:0] open_vec;
  logic [MSGS-1:0] kill_hit;
  logic [MSGS-1:0] cancel_hit;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MSGS-1:0] back_vec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MSG_W-1:0] fill_entry;
  logic fill;
  qh_tx_msg_t item;

  // Give-back to qh_sq
  typedef enum logic [1:0] {
    B_IDLE,
    B_PICK,
    B_ASK,
    B_WAIT
  } back_state_e;

  localparam int unsigned RETURNS = 4;

  back_state_e back_state;
  logic [GAP_W-1:0] back_gap;
  logic [CONN_W-1:0] back_conn_q;
  logic [MSGS-1:0] back_mask;
  logic [MSGS-1:0] back_cand;
  logic [MSGS-1:0] back_conn;
  logic [MSGS-1:0] back_pick;
  logic [MSGS-1:0] back_same;
  logic back_busy;
  logic back_fill;
  logic [MSGS-1:0] back_join;
  logic back_accept;

  logic [RETURNS-1:0] ret_valid;
  logic [RETURNS-1:0][CTX_IDX_W-1:0] ret_idx;
  logic [RETURNS-1:0][CONN_W-1:0] ret_conn;
  logic [RETURNS-1:0][WQE_IDX_W-1:0] ret_index;
  logic [RETURNS-1:0] ret_hit;
  logic [RETURNS-1:0] ret_clear;
  logic [$clog2(RETURNS)-1:0] ret_free;
  logic fill_back;

  // Fence buffer
  logic fence_push;
  qh_tx_msg_t fence_push_item;
  logic fence_probe_due;
  logic fence_pop;
  logic fence_retry;
  qh_tx_msg_t fence_head;
  logic fence_full;
  logic [FENCE_DEPTH-1:0] fence_held_valid;
  logic [FENCE_DEPTH-1:0][CTX_IDX_W-1:0] fence_held_idx;
  // Only the checker reads the level
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FENCE_W:0] fence_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MSGS-1:0] probe_flag;
  logic [MSGS-1:0] in_fence;
  logic [MSGS-1:0] move_vec;
  logic fill_fenced;
  logic probe_load;
  logic refuse_push;
  logic move;
  logic [MSGS-1:0] move_pick;
  logic [MSG_W-1:0] move_entry;

  always_comb begin
    for (int e = 0; e < MSGS; e++) begin
      free_vec[e] = (state[e] == M_FREE);
      unstarted_vec[e] = (state[e] == M_START) || (state[e] == M_STARTING) || (state[e] == M_WAIT);
      open_vec[e] = (state[e] == M_WALK) && !abort[e] && !cancel[e];
      loading_vec[e] = unstarted_vec[e] || (open_vec[e] && (next_left[e] != '0));
      invalid_vec[e] = (state[e] == M_INVALID) || (state[e] == M_FLUSH) || (state[e] == M_BACK);
      back_vec[e] = (state[e] == M_BACK);
      kill_hit[e] = open_vec[e] && (msg[e].idx == kill_idx) && (first_psn[e] == kill_first_psn);
      cancel_hit[e] = kill_valid && !free_vec[e] && !abort[e] && !kill_hit[e] &&
          (msg[e].idx == kill_idx);
      in_fence[e] = 1'b0;
      for (int k = 0; k < FENCE_DEPTH; k++) begin
        if (fence_held_valid[k] && (fence_held_idx[k] == msg[e].idx)) in_fence[e] = 1'b1;
      end
      move_vec[e] = (state[e] == M_START) && in_fence[e] && !probe_flag[e] && !back_conn[e];
    end
  end

  // A paced connection has one packet between admission and launch at a time, so that its packets
  // waiting out the gap never fill the slot table
  logic [MSGS-1:0] asking_vec;
  logic [MSGS-1:0] paced_wait;

  always_comb begin
    for (int e = 0; e < MSGS; e++) begin
      asking_vec[e] = (inflight[e] != '0);
    end
    for (int e = 0; e < MSGS; e++) begin
      paced_wait[e] = 1'b0;
      if (msg[e].pace_gap != '0) begin
        paced_wait[e] = asking_vec[e] || ((same_conn[e] & asking_vec) != '0);
        for (int s = 0; s < SLOTS; s++) begin
          if (slot_live[s] && (slot_idx[s] == msg[e].idx)) paced_wait[e] = 1'b1;
        end
      end
    end
  end

  // A pinned connection whose path is not up asks for no admission, so that its packets do not
  // sit in slots and staging that other connections could use
  logic [MSGS-1:0] path_wait;

  always_comb begin
    for (int e = 0; e < MSGS; e++) begin
      path_wait[e] = !msg[e].sprayed && !pinned_up[msg[e].path];
    end
  end

  // A pinned connection holds at most PINNED_SLOTS new packets in slots, PINNED_LONG of them
  // longer than 1 KB, whatever the state of its link. A link that is up but gives no credit would
  // otherwise let it fill the slot table and staging before the link goes down. The count is
  // registered, so it takes every admission in flight plus one more for the cycle it lags.
  logic [MSGS-1:0] pinned_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pinned_full <= '0;
    end else begin
      for (int e = 0; e < MSGS; e++) begin
        logic [SLOT_W:0] held;
        logic [SLOT_W:0] held_long;
        logic long_msg;
        held = '0;
        held_long = '0;
        for (int s = 0; s < SLOTS; s++) begin
          if (slot_pinned[s] && (slot_idx[s] == msg[e].idx)) begin
            held = held + 1'b1;
            held_long = held_long + (SLOT_W + 1)'(slot_long[s]);
          end
        end
        long_msg = (msg[e].length > MSG_LEN_W'(PINNED_SHORT_BYTES)) &&
            (msg[e].payload_log2 > 4'd10);
        pinned_full[e] <= !msg[e].sprayed &&
            (((held + (SLOT_W + 1)'(inflight[e])) >= (SLOT_W + 1)'(PINNED_SLOTS - 1)) ||
             (long_msg &&
              ((held_long + (SLOT_W + 1)'(inflight[e])) >= (SLOT_W + 1)'(PINNED_LONG - 1))));
      end
    end
  end

  // Messages of one connection start and load their packets in work order. A message starts only
  // once every earlier message of its connection has left the intake, so that the packets of a
  // later message are always younger in the slot table than those of an earlier one. A message of
  // a sprayed connection also waits while its connection has a packet of more than one chunk still
  // to claim, or UNCLAIMED_SMALL one-chunk packets, which keeps one connection from filling the
  // slot table with packets that wait at launch for an older one. Short sends from pages that miss
  // the TLB still get several translations under way.
  logic [MSGS-1:0] claim_wait;

  function automatic logic unclaimed_full(
      input logic [SLOTS-1:0] unclaimed, input logic [SLOTS-1:0] single,
      input logic [SLOTS-1:0][CTX_IDX_W-1:0] owner, input logic [CTX_IDX_W-1:0] idx);
    logic longer;
    logic [SLOT_W:0] count;
    longer = 1'b0;
    count  = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (unclaimed[s] && (owner[s] == idx)) begin
        longer = longer || !single[s];
        count  = count + 1'b1;
      end
    end
    return longer || (count >= (SLOT_W + 1)'(UNCLAIMED_SMALL));
  endfunction

  always_comb begin
    for (int e = 0; e < MSGS; e++) begin
      claim_wait[e] = msg[e].sprayed &&
          unclaimed_full(slot_unclaimed, slot_small, slot_idx, msg[e].idx);
    end
  end

  // A sprayed message stops loading packets while its connection has WALK_UNCLAIMED of them still
  // to claim. Otherwise a message whose first packet waits for a page walk fills the free slots
  // with packets that cannot claim before it, and the claim runs dry. The count is registered,
  // because the walk pick feeds the ready of the response jobs.
  logic [MSGS-1:0] walk_full;

  function automatic logic [SLOT_W:0] unclaimed_count(
      input logic [SLOTS-1:0] unclaimed, input logic [SLOTS-1:0][CTX_IDX_W-1:0] owner,
      input logic [CTX_IDX_W-1:0] idx);
    logic [SLOT_W:0] count;
    count = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (unclaimed[s] && (owner[s] == idx)) count = count + 1'b1;
    end
    return count;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_full <= '0;
    end else begin
      for (int e = 0; e < MSGS; e++) begin
        walk_full[e] <= msg[e].sprayed &&
            (unclaimed_count(slot_unclaimed, slot_idx, msg[e].idx) >=
             (SLOT_W + 1)'(WALK_UNCLAIMED));
      end
    end
  end

  always_comb begin
    for (int e = 0; e < MSGS; e++) begin
      start_vec[e] = (state[e] == M_START) && ((same_conn[e] & ~free_vec) == '0) &&
          !claim_wait[e] && (!in_fence[e] || probe_flag[e]) && !back_conn[e];
      walk_vec[e] = open_vec[e] && (next_left[e] != '0) && (gap[e] == '0) && !walk_full[e] &&
          ((same_conn[e] & loading_vec) == '0) && !paced_wait[e] && !path_wait[e] &&
          !pinned_full[e];
    end
  end

  assign kill_open = |kill_hit;

  always_comb begin
    open_count = '0;
    for (int e = 0; e < MSGS; e++) open_count = open_count + (MSG_W + 1)'(!free_vec[e]);
  end

  // Give-back. The unstarted items of a pinned connection whose path is down would otherwise keep
  // their entries until the path is back, and other connections' work could not get in. We pick
  // such a connection, stop its starts, and ask qh_sq to rewind its sq_fetch to the oldest of
  // those items. Once qh_sq agrees, the items leave like flushed ones, giving back their pins and
  // windows. Items of the connection still on their way from qh_sq are dropped at the intake until
  // the rewound WQE arrives again, which the return records keep track of.
  assign back_busy = (back_state != B_IDLE);
  assign back_accept = (back_state == B_WAIT) && back_done && back_ok;

  always_comb begin
    for (int e = 0; e < MSGS; e++) begin
      back_cand[e] = ((state[e] == M_START) || (state[e] == M_WAIT)) && path_wait[e] &&
          !probe_flag[e] && !in_fence[e];
      back_conn[e] = back_busy && (msg[e].idx == back_idx);
      back_same[e] = back_conn[e] && ((state[e] == M_START) || (state[e] == M_WAIT)) &&
          !probe_flag[e] && !in_fence[e];
    end
  end

  assign back_pick = oldest_msg((back_state == B_PICK) ? back_same : back_cand, older);

  // Records of connections given back. An item of such a connection is dropped unless it is the
  // rewound WQE, which clears the record, as does an item of another connection in that entry.
  always_comb begin
    ret_free = '0;
    for (int k = RETURNS - 1; k >= 0; k--) begin
      if (!ret_valid[k]) ret_free = ($clog2(RETURNS))'(k);
    end
    fill_back = 1'b0;
    for (int k = 0; k < RETURNS; k++) begin
      ret_hit[k] = ret_valid[k] && (ret_idx[k] == work_item.idx);
      ret_clear[k] = fill && ret_hit[k] &&
          ((ret_conn[k] != work_item.conn) || (ret_index[k] == work_item.wqe_index));
      if (ret_hit[k] && !ret_clear[k]) fill_back = 1'b1;
    end
    back_fill = back_busy && (work_item.idx == back_idx);
    if (back_accept && back_fill && (work_item.conn == back_conn_q)) fill_back = 1'b1;
    back_join = '0;
    if (fill && back_fill && !fill_back) back_join[fill_entry] = 1'b1;
  end

  assign back_valid = (back_state == B_ASK);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      back_state <= B_IDLE;
      back_gap <= '0;
      back_mask <= '0;
      ret_valid <= '0;
    end else begin
      if (back_gap != '0) back_gap <= back_gap - 1'b1;
      unique case (back_state)
        B_IDLE: begin
          if ((back_gap == '0) && (|back_cand) && !(&ret_valid)) back_state <= B_PICK;
        end
        B_PICK: begin
          back_mask <= back_same | back_join;
          if (|back_same) begin
            back_state <= B_ASK;
          end else begin
            back_state <= B_IDLE;
            back_gap <= GAP_W'(RETRY_GAP);
          end
        end
        B_ASK: back_state <= B_WAIT;
        B_WAIT: begin
          if (back_done) begin
            back_state <= B_IDLE;
            back_gap <= GAP_W'(RETRY_GAP);
          end
        end
        default: back_state <= B_IDLE;
      endcase

      // Items of the connection that arrive meanwhile are younger, so they go back as well
      if ((back_state == B_ASK) || (back_state == B_WAIT)) back_mask <= back_mask | back_join;

      for (int k = 0; k < RETURNS; k++) begin
        if (ret_clear[k]) ret_valid[k] <= 1'b0;
      end
      if (back_accept) ret_valid[ret_free] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if ((back_state == B_IDLE) && (|back_cand)) begin
      back_idx <= msg[msg_index(back_pick)].idx;
      back_conn_q <= msg[msg_index(back_pick)].conn;
      back_path <= msg[msg_index(back_pick)].path;
    end
    if (back_state == B_PICK) back_index <= msg[msg_index(back_pick)].wqe_index;
    if (back_accept) begin
      ret_idx[ret_free] <= back_idx;
      ret_conn[ret_free] <= back_conn_q;
      ret_index[ret_free] <= back_index;
    end
  end

  // Intake of a work item

  always_comb begin
    fill_entry = '0;
    for (int e = MSGS - 1; e >= 0; e--) begin
      if (free_vec[e]) fill_entry = MSG_W'(e);
    end
  end

  // A work item of a buffered connection waits at the intake while the buffer is full, so that
  // such items never fill every entry and leave none to lend to the buffer's oldest item
  assign work_ready = (|free_vec) && running && rst_n && !probe_load &&
      !(fill_fenced && fence_full);
  assign fill = work_valid && work_ready;

  qh_tx_item u_item (
      .max_payload_log2(max_payload_log2),
      .work_item       (work_item),
      .item            (item)
  );

  // Message start, one in flight
  logic msg_wait;
  logic [MSG_W-1:0] msg_entry;
  logic [MSGS-1:0] start_pick;
  logic start_load;

  assign start_pick = oldest_msg(start_vec, older);
  assign start_load = (|start_vec) && !msg_valid && (!msg_wait || msg_resp_valid);

  // A work item that finds nothing waiting to start, and nothing of its connection in the intake
  // or waiting to claim, starts in the cycle after it is taken
  logic fill_start;
  logic [MSGS-1:0] fill_behind;
  logic fill_claim_wait;

  always_comb begin
    for (int e = 0; e < MSGS; e++) begin
      fill_behind[e] = !free_vec[e] && (msg[e].idx == work_item.idx);
    end
    fill_claim_wait = item.sprayed &&
        unclaimed_full(slot_unclaimed, slot_small, slot_idx, work_item.idx);
  end

  assign fill_start = fill && !fill_fenced && !(|start_vec) && !(|fill_behind) &&
      !fill_claim_wait && !fill_back && !back_fill && !msg_valid && (!msg_wait || msg_resp_valid);

  assign msg_idx = msg[msg_entry].idx;
  assign msg_conn = msg[msg_entry].conn;
  assign msg_opcode = msg[msg_entry].opcode;
  assign msg_wqe_index = msg[msg_entry].wqe_index;
  assign msg_npkts = msg[msg_entry].npkts;
  assign msg_length = msg[msg_entry].length;
  assign msg_cq = msg[msg_entry].scq;
  assign msg_wr_id = msg[msg_entry].wr_id;
  assign msg_fence = msg[msg_entry].fence;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      msg_valid <= 1'b0;
      msg_wait  <= 1'b0;
      msg_entry <= '0;
    end else begin
      if (msg_valid && msg_ready) begin
        msg_valid <= 1'b0;
        msg_wait  <= 1'b1;
      end else if (msg_resp_valid) begin
        msg_wait <= 1'b0;
      end
      if (start_load) begin
        msg_valid <= 1'b1;
        msg_entry <= msg_index(start_pick);
      end else if (fill_start) begin
        msg_valid <= 1'b1;
        msg_entry <= fill_entry;
      end
    end
  end

  // A start refused for a fence moves the work item into the fence buffer, and later items of its
  // connection follow it there one per cycle, oldest first
  always_comb begin
    fill_fenced = 1'b0;
    for (int k = 0; k < FENCE_DEPTH; k++) begin
      if (fence_held_valid[k] && (fence_held_idx[k] == work_item.idx)) fill_fenced = 1'b1;
    end
  end

  assign refuse_push = msg_resp_valid && !msg_resp_ok && msg_resp_fence &&
      !probe_flag[msg_entry] && !fence_full;
  assign move_pick = oldest_msg(move_vec, older);
  assign move_entry = msg_index(move_pick);
  assign move = (|move_vec) && !refuse_push && !fence_full;
  assign fence_push = refuse_push || move;
  assign fence_push_item = refuse_push ? msg[msg_entry] : msg[move_entry];
  assign fence_pop = msg_resp_valid && msg_resp_ok && probe_flag[msg_entry];
  assign fence_retry = msg_resp_valid && !msg_resp_ok && probe_flag[msg_entry];

  // The oldest buffered item is lent to a free entry, ahead of new work, for one start request
  assign probe_load = fence_probe_due && (|free_vec) && running;

  qh_tx_fence u_fence (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fence_push),
      .push_item (fence_push_item),
      .probe_due (fence_probe_due),
      .probe     (probe_load),
      .pop       (fence_pop),
      .retry     (fence_retry),
      .head_item (fence_head),
      .full      (fence_full),
      .held_valid(fence_held_valid),
      .held_idx  (fence_held_idx),
      .count     (fence_count)
  );

  // Admission requests
  logic [MSGS-1:0] walk_pick;
  logic [MSG_W-1:0] walk_entry;
  logic [ADM_CNT_W-1:0] adm_count;
  logic adm_load;

  // A message answered ok asks for its first admission in the same cycle when it could walk in
  // the next one and no other entry is walking. The request is built from the answer in parallel
  // with the walk pick, which saves the cycle the entry would spend in M_WALK before its pick.
  logic direct_ok;
  logic direct_load;
  logic [MSG_W-1:0] load_entry;

  assign direct_ok = msg_resp_valid && msg_resp_ok && !msg_resp_flush &&
      !msg[msg_entry].invalid && !cancel[msg_entry] && (msg[msg_entry].pace_gap == '0) && (gap[msg_entry] == '0) &&
      !path_wait[msg_entry] && !pinned_full[msg_entry] &&
      ((same_conn[msg_entry] & loading_vec) == '0) && !(|walk_vec);

  assign walk_pick = oldest_msg(walk_vec, older);
  assign walk_entry = msg_index(walk_pick);
  assign direct_load = adm_load && direct_ok;
  assign load_entry = direct_ok ? msg_entry : walk_entry;
  assign slots_promised = adm_count;
  assign walk_wait = (|walk_vec) || direct_ok;
  assign walk_load = adm_load;

  qh_tx_adm_t answer;
  logic answer_drop;
  logic [MSG_W-1:0] answer_entry;

  qh_tx_admit u_admit (
      .clk            (clk),
      .rst_n          (rst_n),
      .running        (running),
      .walk_valid     (|walk_vec),
      .walk_msg       (msg[walk_entry]),
      .walk_entry     (walk_entry),
      .walk_gen       (gen[walk_entry]),
      .walk_psn       (next_psn[walk_entry]),
      .walk_first     (first_psn[walk_entry]),
      .walk_left      (next_left[walk_entry]),
      .walk_offset    (next_off[walk_entry]),
      .direct_valid   (direct_ok),
      .direct_msg     (msg[msg_entry]),
      .direct_entry   (msg_entry),
      .direct_gen     (gen[msg_entry]),
      .direct_psn     (msg_resp_psn),
      .slot_free_count(slot_free_count),
      .slot_taken     (slot_taken),
      .load           (adm_load),
      .count          (adm_count),
      .adm_valid      (adm_valid),
      .adm_ready      (adm_ready),
      .adm_idx        (adm_idx),
      .adm_psn        (adm_psn),
      .adm_resp_valid (adm_resp_valid),
      .answer         (answer)
  );

  // Answers of entries that were rewound, aborted, killed or cancelled since their request are
  // dropped
  assign answer_entry = answer.entry;
  assign answer_drop = abort[answer_entry] || (kill_valid && kill_hit[answer_entry]) ||
      cancel[answer_entry] || cancel_hit[answer_entry] || (answer.gen != gen[answer_entry]);
  assign emit_valid = adm_resp_valid && adm_resp_ok && !answer_drop;
  assign emit_pkt = answer.pkt;

  // Invalid and flushed work items leave one at a time
  logic [MSG_W-1:0] inv_entry;

  always_comb begin
    inv_entry = '0;
    for (int e = MSGS - 1; e >= 0; e--) begin
      if (invalid_vec[e]) inv_entry = MSG_W'(e);
    end
  end

  assign inv_req = |invalid_vec;
  assign inv_idx = msg[inv_entry].idx;
  assign inv_psn = first_psn[inv_entry];
  assign inv_flush = (state[inv_entry] == M_FLUSH) || (state[inv_entry] == M_BACK);
  assign inv_from_window = msg[inv_entry].from_window;
  assign inv_window = msg[inv_entry].window;

  // Age and connection matrices. A lent fence item goes ahead of the unstarted items of its
  // connection and behind the started ones.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older <= '0;
      same_conn <= '0;
    end else if (probe_load) begin
      for (int j = 0; j < MSGS; j++) begin
        older[fill_entry][j] <= (j != 32'(fill_entry));
        older[j][fill_entry] <= 1'b0;
        same_conn[fill_entry][j] <= !free_vec[j] && !unstarted_vec[j] &&
            (msg[j].idx == fence_head.idx);
        same_conn[j][fill_entry] <= unstarted_vec[j] && (msg[j].idx == fence_head.idx);
      end
    end else if (fill) begin
      for (int j = 0; j < MSGS; j++) begin
        older[fill_entry][j] <= 1'b0;
        if (j != 32'(fill_entry)) older[j][fill_entry] <= 1'b1;
        same_conn[fill_entry][j] <= !free_vec[j] && (msg[j].idx == work_item.idx) &&
            (j != 32'(fill_entry));
        same_conn[j][fill_entry] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill) msg[fill_entry] <= item;
    else if (probe_load) msg[fill_entry] <= fence_head;
  end

  // Per-entry state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < MSGS; e++) begin
        state[e] <= M_FREE;
        gap[e] <= '0;
        gen[e] <= '0;
        inflight[e] <= '0;
        first_psn[e] <= '0;
        next_psn[e] <= '0;
        next_left[e] <= '0;
        next_off[e] <= '0;
        emit_left[e] <= '0;
      end
      abort <= '0;
      cancel <= '0;
      closed <= '0;
      probe_flag <= '0;
    end else begin
      for (int e = 0; e < MSGS; e++) begin
        logic is_msg_resp;
        logic is_load;
        logic is_answer;
        logic [ADM_CNT_W-1:0] inflight_next;
        is_msg_resp = msg_resp_valid && (32'(msg_entry) == e);
        is_load = adm_load && (32'(load_entry) == e);
        is_answer = adm_resp_valid && (32'(answer_entry) == e);
        inflight_next = inflight[e] + ADM_CNT_W'(is_load) - ADM_CNT_W'(is_answer);
        inflight[e] <= inflight_next;

        if (gap[e] != '0) gap[e] <= gap[e] - 1'b1;
        if (kill_valid && kill_hit[e]) abort[e] <= 1'b1;

        // A fault of the connection cancels the later messages still in the intake
        if (cancel_hit[e]) cancel[e] <= 1'b1;

        // A started message of a connection in error that waits for its pinned path sends no
        // more packets. qh_rel completes it flushed whether they leave or not, and the work
        // items behind it could otherwise not start and be flushed until the path is back.
        if (close_valid && !free_vec[e] && (msg[e].idx == close_idx)) closed[e] <= 1'b1;
        if (closed[e] && open_vec[e] && (next_left[e] != '0) && path_wait[e]) cancel[e] <= 1'b1;

        // Packet walk
        if (is_load) begin
          next_psn[e]  <= next_psn[e] + 1'b1;
          next_left[e] <= next_left[e] - 1'b1;
          next_off[e]  <= next_off[e] + (MSG_LEN_W'(1) << msg[e].payload_log2);
        end
        if (is_answer && !answer_drop && !adm_resp_ok) begin
          next_psn[e] <= answer.pkt.psn;
          next_left[e] <= answer.left;
          next_off[e] <= answer.offset;
          gap[e] <= GAP_W'(RETRY_GAP);
          gen[e] <= gen[e] + 1'b1;
        end

        unique case (state[e])
          M_FREE: begin
            if (probe_load && (32'(fill_entry) == e)) begin
              state[e] <= M_START;
              probe_flag[e] <= 1'b1;
              abort[e] <= 1'b0;
              cancel[e] <= 1'b0;
              closed[e] <= 1'b0;
              gap[e] <= '0;
            end else if (fill && (32'(fill_entry) == e)) begin
              state[e] <= fill_back ? M_BACK : fill_start ? M_STARTING : M_START;
              abort[e] <= 1'b0;
              cancel[e] <= 1'b0;
              closed[e] <= 1'b0;
              gap[e] <= '0;
            end
          end
          M_START: begin
            if (back_accept && back_mask[e]) state[e] <= M_BACK;
            else if (start_load && start_pick[e]) state[e] <= M_STARTING;
            else if (move && move_pick[e]) state[e] <= M_FREE;
          end
          M_STARTING: begin
            if (is_msg_resp) probe_flag[e] <= 1'b0;
            if (is_msg_resp) begin
              if (msg_resp_ok) begin
                first_psn[e] <= msg_resp_psn;
                emit_left[e] <= msg[e].npkts;
                if (direct_load) begin
                  next_psn[e]  <= msg_resp_psn + 1'b1;
                  next_left[e] <= msg[e].npkts - 1'b1;
                  next_off[e]  <= MSG_LEN_W'(1) << msg[e].payload_log2;
                end else begin
                  next_psn[e]  <= msg_resp_psn;
                  next_left[e] <= msg[e].npkts;
                  next_off[e]  <= '0;
                end
                // A flushed message takes no PSN, so it must send nothing. A cancelled one took
                // its PSNs before the fault reached qh_rel, and it leaves the same way.
                if (msg_resp_flush || cancel[e]) state[e] <= M_FLUSH;
                else if (msg[e].invalid) state[e] <= M_INVALID;
                else state[e] <= M_WALK;
              end else if (probe_flag[e] || refuse_push) begin
                state[e] <= M_FREE;
              end else begin
                gap[e]   <= GAP_W'(RETRY_GAP);
                state[e] <= M_WAIT;
              end
            end
          end
          M_WAIT: begin
            if (back_accept && back_mask[e]) state[e] <= M_BACK;
            else if (gap[e] == '0) state[e] <= M_START;
          end
          M_WALK: begin
            if (is_answer && emit_valid) begin
              emit_left[e] <= emit_left[e] - 1'b1;
              if (emit_left[e] == 16'd1) state[e] <= M_FREE;
            end
            if ((abort[e] || (kill_valid && kill_hit[e])) && (inflight_next == '0)) begin
              state[e] <= M_FREE;
            end else if (cancel[e] && (inflight_next == '0)) begin
              // Its last packet never reached the slots, so its pin and window go back here
              state[e] <= M_FLUSH;
            end
          end
          M_INVALID, M_FLUSH, M_BACK: begin
            if (inv_gnt && (32'(inv_entry) == e)) state[e] <= M_FREE;
          end
          default: state[e] <= M_FREE;
        endcase
      end
    end
  end

endmodule
