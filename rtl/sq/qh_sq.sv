// Send-queue scheduler. Doorbells, promotions of pending connections and DRR visits each look up
// their context with a long pin and then pass one group stage, which alone updates the send-queue
// group and decides activation, descriptor fetches and list changes. Active connections sit in
// per-destination lists, or in the pending bitmap while all 1,024 slots are taken, and fetched
// WQEs leave as work items in the order their fetches were scheduled.
module qh_sq
  import qh_pkg::*;
  import qh_sq_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    // Only cfg.enable is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  qh_cfg_t                   cfg,
    /* verilator lint_on UNUSEDSIGNAL */
           qh_db_if.sq                db,
           qh_inline_if.sq            inl,
           qh_ctx_lookup_if.requester lk,
           qh_ctx_pin_if.holder       pin,
           qh_ctx_fill_if.sq          fill,
           qh_axi_rd_if.client        rd,
           qh_work_if.sq              work,
           qh_sq_rel_if.sq            rel,
    output qh_events_t                ev
);

  localparam int unsigned MAX_VISITS = 4;
  localparam int unsigned RETRY_DELAY = 64;
  localparam int unsigned TIME_W = 16;
  localparam int unsigned RELEASE_DEPTH = 4;
  localparam int unsigned SLOT_GROUP_W = 32;
  localparam int unsigned N_SLOT_GROUPS = N_SLOTS / SLOT_GROUP_W;
  localparam int unsigned SLOT_GROUP_IDX_W = $clog2(N_SLOT_GROUPS);
  localparam int unsigned SLOT_IN_GROUP_W = $clog2(SLOT_GROUP_W);
  localparam int signed DEFICIT_MIN = -(2 ** (DEFICIT_W - 1));
  localparam int unsigned DRR_W = 16;

  typedef enum logic [1:0] {
    REQ_DOORBELL,
    REQ_PROMOTE,
    REQ_VISIT
  } req_kind_e;

  typedef struct packed {
    req_kind_e            kind;
    logic [CONN_W-1:0]    conn;
    logic [WQE_IDX_W-1:0] pi;
    logic [SLOT_W-1:0]    slot;
    logic [DEST_W-1:0]    dest;
    deficit_t             deficit;
    logic                 is_inline;
    logic [INLINE_W-1:0]  window;
    logic [6:0]           inline_len;
  } lookup_req_t;

  function automatic logic [SLOT_IN_GROUP_W-1:0] lowest32(input logic [SLOT_GROUP_W-1:0] vec);
    logic [SLOT_IN_GROUP_W-1:0] pos;
    pos = '0;
    for (int i = SLOT_GROUP_W - 1; i >= 0; i--) begin
      if (vec[i]) pos = SLOT_IN_GROUP_W'(i);
    end
    return pos;
  endfunction

  function automatic logic [BURST_W-1:0] cap_burst(input logic [16:0] value);
    return (value >= 17'(MAX_BURST)) ? BURST_W'(MAX_BURST) : BURST_W'(value);
  endfunction

  function automatic logic [BURST_W-1:0] min_burst(input logic [BURST_W-1:0] a,
                                                   input logic [BURST_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  logic [TIME_W-1:0] now;

  always_ff @(posedge clk) begin
    if (!rst_n) now <= '0;
    else now <= now + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Send-queue groups, tags and per-entry flags, one per cache entry
  // ---------------------------------------------------------------------------

  // The groups are flops rather than RAM because the group stage, emission and gather read them,
  // and fill, the group stage and emission write them, all in the same cycle.
  qh_ctx_sq_t group[CTX_ENTRIES];
  logic [CTX_ENTRIES-1:0][CONN_W-1:0] entry_conn;
  logic [CTX_ENTRIES-1:0] entry_valid;
  logic [CTX_ENTRIES-1:0] entry_blocked;
  logic [CTX_ENTRIES-1:0] entry_error;
  logic [CTX_ENTRIES-1:0][DEBT_W-1:0] entry_debt;

  // Entry holding a connection, for qh_rel events that name only the connection
  function automatic logic [CTX_WAYS-1:0] ways_of(input logic [CONN_W-1:0] conn,
                                                  input logic [CTX_ENTRIES-1:0] valid,
                                                  input logic [CTX_ENTRIES-1:0][CONN_W-1:0] tags);
    logic [CTX_WAYS-1:0] hits;
    for (int w = 0; w < CTX_WAYS; w++) begin
      hits[w] = valid[{conn[CTX_SET_W-1:0], CTX_WAY_W'(w)}] &&
          (tags[{conn[CTX_SET_W-1:0], CTX_WAY_W'(w)}] == conn);
    end
    return hits;
  endfunction

  logic [CTX_WAYS-1:0] block_ways;
  logic [CTX_WAYS-1:0] unblock_ways;
  logic [CTX_WAYS-1:0] error_ways;

  assign block_ways = rel.block_valid ? ways_of(rel.block_conn, entry_valid, entry_conn) : '0;
  assign unblock_ways = rel.unblock_valid ? ways_of(rel.unblock_conn, entry_valid, entry_conn) : '0;
  assign error_ways = rel.error_valid ? ways_of(rel.error_conn, entry_valid, entry_conn) : '0;

  // ---------------------------------------------------------------------------
  // Lookup requests and their tags
  // ---------------------------------------------------------------------------

  lookup_req_t req_table[N_TAGS];
  qh_ctx_status_e resp_status[N_TAGS];
  logic [CTX_IDX_W-1:0] resp_idx[N_TAGS];
  qh_ctx_ro_t resp_ro[N_TAGS];
  logic [N_TAGS-1:0] tag_busy;
  logic [TAG_W-1:0] free_tag;
  logic tag_free_any;

  always_comb begin
    free_tag = '0;
    for (int i = N_TAGS - 1; i >= 0; i--) begin
      if (!tag_busy[i]) free_tag = TAG_W'(i);
    end
  end

  assign tag_free_any = !(&tag_busy);

  // Sources waiting for a lookup
  logic visit_q_valid;
  lookup_req_t visit_q;
  logic promote_q_valid;
  lookup_req_t promote_q;
  logic retry_valid;
  logic retry_due;
  logic [TIME_W-1:0] retry_wait;
  logic [TAG_W-1:0] retry_tag;
  logic [TIME_W-1:0] retry_time;
  logic retry_pop;

  logic lk_valid_q;
  logic [TAG_W-1:0] lk_tag_q;
  logic can_load;
  logic load_visit;
  logic load_promote;
  logic load_retry;
  logic load_db;
  logic load_new;
  lookup_req_t new_req;

  assign retry_wait = now - retry_time;
  assign retry_due = retry_valid && !retry_wait[TIME_W-1];
  assign can_load = !lk_valid_q || lk.req_ready;
  assign load_visit = can_load && tag_free_any && visit_q_valid;
  assign load_promote = can_load && tag_free_any && !visit_q_valid && promote_q_valid;
  assign load_retry = can_load && !visit_q_valid && !promote_q_valid && retry_due;
  assign db.ready = can_load && tag_free_any && !visit_q_valid && !promote_q_valid && !retry_due;
  assign load_db = db.valid && db.ready;
  assign load_new = load_visit || load_promote || load_db;
  assign retry_pop = load_retry;

  always_comb begin
    if (load_visit) begin
      new_req = visit_q;
    end else if (load_promote) begin
      new_req = promote_q;
    end else begin
      new_req = '0;
      new_req.kind = REQ_DOORBELL;
      new_req.conn = db.conn;
      new_req.pi = db.pi;
      new_req.is_inline = db.is_inline;
      new_req.window = db.window;
      new_req.inline_len = db.inline_len;
    end
  end

  assign lk.req_valid = lk_valid_q;
  assign lk.req_tag   = lk_tag_q;
  assign lk.req_conn  = req_table[lk_tag_q].conn;
  assign lk.req_long  = 1'b1;

  always_ff @(posedge clk) begin
    if (load_new) req_table[free_tag] <= new_req;
    if (lk.resp_valid) begin
      resp_status[lk.resp_tag] <= lk.resp_status;
      resp_idx[lk.resp_tag] <= lk.resp_idx;
      resp_ro[lk.resp_tag] <= lk.resp_ro;
    end
  end

  // Responses wait here for the group stage; there are never more than N_TAGS of them
  logic ready_valid;
  logic ready_pop;
  logic [TAG_W-1:0] ready_tag;
  logic ready_bypass;
  // Queue levels and in_ready of queues that cannot overflow are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic ready_in_ready;
  logic [TAG_W:0] ready_count;
  /* verilator lint_on UNUSEDSIGNAL */

  qh_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(N_TAGS)
  ) u_ready_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lk.resp_valid && !ready_bypass),
      .in_ready (ready_in_ready),
      .in_data  (lk.resp_tag),
      .out_valid(ready_valid),
      .out_ready(ready_pop),
      .out_data (ready_tag),
      .count    (ready_count)
  );

  // ---------------------------------------------------------------------------
  // Group stage
  // ---------------------------------------------------------------------------

  logic g1_valid;
  logic [TAG_W-1:0] g1_tag;
  lookup_req_t g1_req;
  qh_ctx_status_e g1_status;
  logic [CTX_IDX_W-1:0] g1_idx;
  logic [DEST_W-1:0] g1_peer;
  logic [4:0] g1_log2;
  logic [5:0] g1_page;
  logic [8:0] g1_quantum;
  logic g2_go;

  // An answer that finds the queue empty and the group stage free goes straight in
  assign ready_pop = ready_valid && (!g1_valid || g2_go);
  assign ready_bypass = lk.resp_valid && !ready_valid && (!g1_valid || g2_go);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      g1_valid <= 1'b0;
      g1_tag <= '0;
      g1_req <= '0;
      g1_status <= CTX_HIT;
      g1_idx <= '0;
      g1_peer <= '0;
      g1_log2 <= '0;
      g1_page <= '0;
      g1_quantum <= '0;
    end else if (!g1_valid || g2_go) begin
      g1_valid <= ready_valid || ready_bypass;
      if (ready_bypass) begin
        g1_tag <= lk.resp_tag;
        g1_req <= req_table[lk.resp_tag];
        g1_status <= lk.resp_status;
        g1_idx <= lk.resp_idx;
        g1_peer <= lk.resp_ro.peer_node;
        g1_log2 <= (lk.resp_ro.sq_log2 > 5'd16) ? 5'd16 : lk.resp_ro.sq_log2;
        g1_page <= lk.resp_ro.sq_base[11:6];
        g1_quantum <= (lk.resp_ro.quantum == '0) ? 9'd64 : {1'b0, lk.resp_ro.quantum};
      end else begin
        g1_tag <= ready_tag;
        g1_req <= req_table[ready_tag];
        g1_status <= resp_status[ready_tag];
        g1_idx <= resp_idx[ready_tag];
        g1_peer <= resp_ro[ready_tag].peer_node;
        g1_log2 <= (resp_ro[ready_tag].sq_log2 > 5'd16) ? 5'd16 : resp_ro[ready_tag].sq_log2;
        g1_page <= resp_ro[ready_tag].sq_base[11:6];
        g1_quantum <= (resp_ro[ready_tag].quantum == '0) ? 9'd64 :
            {1'b0, resp_ro[ready_tag].quantum};
      end
    end
  end

  // Room in the prefetch buffer, less what started visits hold
  logic [PF_W:0] places_used;
  logic [FID_W:0] fetches_used;
  logic [$clog2(MAX_VISITS+1)-1:0] visits;
  logic signed [7:0] places_free;
  logic signed [4:0] fetches_free;
  logic fast_ok;

  assign places_free = 8'(PF_SLOTS) - 8'(places_used) - 8'(visits) * 8'(MAX_BURST);
  assign fetches_free = 5'(PF_FETCHES) - 5'(fetches_used) - 5'(visits);
  assign fast_ok = cfg.enable && (places_free > 0) && (fetches_free > 0);

  // Free slots
  logic [N_SLOTS-1:0] slot_free_map;
  logic [N_SLOT_GROUPS-1:0] slot_group_any;
  logic [SLOT_GROUP_IDX_W-1:0] slot_group;
  logic [SLOT_W-1:0] slot_cand;
  logic [SLOT_W-1:0] slot_cand_q;
  logic slot_cand_valid_q;
  logic slot_alloc_prev;
  logic slot_ok;

  for (genvar g = 0; g < N_SLOT_GROUPS; g++) begin : g_slot_any
    assign slot_group_any[g] = |slot_free_map[g*SLOT_GROUP_W+:SLOT_GROUP_W];
  end

  assign slot_group = lowest32(slot_group_any);
  assign slot_cand = {slot_group, lowest32(slot_free_map[slot_group*SLOT_GROUP_W+:SLOT_GROUP_W])};
  assign slot_ok = slot_cand_valid_q && !slot_alloc_prev;

  // Pending state seen by the group stage. The lists are unusable while their tails are cleared
  // after reset, and activations meanwhile wait in the pending bitmap.
  logic pending_any;
  logic lists_ready;

  // Group stage decision
  qh_ctx_sq_t g_old;
  qh_ctx_sq_t g_new;
  logic g_blocked;
  logic g_error;
  logic [DEBT_W-1:0] g_debt;
  logic is_hit;
  logic is_db;
  logic is_promote;
  logic is_visit;
  logic old_idle;
  logic [WQE_IDX_W-1:0] dist_new;
  logic [WQE_IDX_W-1:0] dist_old;
  logic [16:0] ring_size;
  logic pi_ok;
  logic [WQE_IDX_W-1:0] pi_next;
  logic [WQE_IDX_W-1:0] fetch_flushed;
  logic consume_skip;
  logic [WQE_IDX_W-1:0] fetch_base;
  logic [WQE_IDX_W-1:0] avail;
  logic has_work;
  logic [WQE_IDX_W-1:0] ring_pos;
  logic [16:0] ring_room;
  logic [6:0] page_room;
  logic [BURST_W-1:0] burst_limit;
  logic [BURST_W-1:0] fast_count;
  logic signed [DRR_W-1:0] credit;
  deficit_t credit_kept;
  deficit_t credit_carried;

  assign g_old = group[g1_idx];
  assign g_blocked = entry_blocked[g1_idx];
  assign g_error = entry_error[g1_idx];
  assign g_debt = entry_debt[g1_idx];
  assign is_hit = (g1_status == CTX_HIT);
  assign is_db = (g1_req.kind == REQ_DOORBELL);
  assign is_promote = (g1_req.kind == REQ_PROMOTE);
  assign is_visit = (g1_req.kind == REQ_VISIT);
  assign old_idle = (g_old.state != SQ_PENDING) && (g_old.state != SQ_LISTED);

  // Producer index: a value behind the current one is dropped, because the cache may answer two
  // doorbells of one connection out of order
  assign ring_size = 17'd1 << g1_log2;
  assign dist_new = g1_req.pi - g_old.sq_fetch;
  assign dist_old = g_old.sq_pi - g_old.sq_fetch;
  assign pi_ok = (dist_new >= dist_old) && ({1'b0, dist_new} <= ring_size);
  assign pi_next = (is_db && pi_ok) ? g1_req.pi : g_old.sq_pi;

  // Error flush and data slot of an inline WQE
  assign fetch_flushed = g_error ? pi_next : g_old.sq_fetch;
  assign consume_skip = !g_error && g_old.skip_valid && (fetch_flushed == g_old.skip_index) &&
      (fetch_flushed != pi_next);
  assign fetch_base = consume_skip ? fetch_flushed + 1'b1 : fetch_flushed;
  assign avail = pi_next - fetch_base;
  assign has_work = (avail != '0) && !g_error && !g_blocked;

  // Burst limits: four WQEs, the ring end and the 4 KB page
  assign ring_pos = fetch_base & WQE_IDX_W'(ring_size - 17'd1);
  assign ring_room = ring_size - {1'b0, ring_pos};
  assign page_room = 7'd64 - {1'b0, g1_page + ring_pos[5:0]};
  assign burst_limit = min_burst(
      min_burst(cap_burst({1'b0, avail}), cap_burst(ring_room)), cap_burst({10'd0, page_room})
  );
  assign fast_count = fast_ok ? min_burst(burst_limit, cap_burst(17'(places_free))) : '0;

  // DRR credit in 64-byte units
  assign credit = DRR_W'(g1_req.deficit) + DRR_W'(g1_quantum) - DRR_W'(g_debt);
  assign credit_kept = (credit > DRR_W'(g1_quantum)) ? deficit_t'(g1_quantum) : deficit_t'(credit);
  assign credit_carried = (credit < DRR_W'(DEFICIT_MIN)) ? deficit_t'(DEFICIT_MIN) :
      deficit_t'(credit);

  // Inline fast path: the doorbell's WQE is the only one left to fetch, so the two slots before pi
  // are taken without a read and the work item names the window
  logic fast_room;
  logic fetch_clear;
  logic fast_take;
  logic [WQE_IDX_W-1:0] fast_index;
  logic [DEBT_W-1:0] fast_units;

  assign fast_index = g1_req.pi - WQE_IDX_W'(2);
  assign fast_take = is_hit && is_db && g1_req.is_inline && cfg.enable && pi_ok && !g_error &&
      !g_blocked && (fetch_base == fast_index) && fetch_clear && fast_room;
  assign fast_units = (g1_req.inline_len == '0) ? '0 : DEBT_W'(1);

  logic g_write;
  logic [BURST_W-1:0] fetch_count;
  logic do_insert;
  logic [SLOT_W-1:0] insert_slot;
  logic do_alloc;
  logic do_set_pending;
  logic do_finish;
  logic finish_remove;
  deficit_t finish_deficit;
  logic do_free_slot;
  logic do_release;
  logic do_retry;
  logic debt_clear;
  logic visit_done;

  always_comb begin
    g_new = g_old;
    g_write = 1'b0;
    fetch_count = '0;
    do_insert = 1'b0;
    insert_slot = g1_req.slot;
    do_alloc = 1'b0;
    do_set_pending = 1'b0;
    do_finish = 1'b0;
    finish_remove = 1'b0;
    finish_deficit = g1_req.deficit;
    do_free_slot = 1'b0;
    do_release = 1'b0;
    do_retry = 1'b0;
    debt_clear = 1'b0;
    visit_done = is_visit;

    if (is_hit) begin
      g_new.sq_pi = pi_next;
      g_new.sq_fetch = fetch_base;
      g_new.skip_valid = g_old.skip_valid && !g_error && !consume_skip;
      g_write = 1'b1;

      if (fast_take) begin
        g_new.skip_valid = 1'b0;
      end else if (is_db || is_promote) begin
        if (has_work && (is_db ? old_idle : (g_old.state != SQ_LISTED))) begin
          // Activation fetches at once when there is room and then finds a place for the rest
          fetch_count = fast_count;
          if (avail == WQE_IDX_W'(fast_count)) begin
            g_new.state  = SQ_IDLE;
            do_free_slot = is_promote;
          end else if (is_promote) begin
            do_insert   = 1'b1;
            g_new.state = SQ_LISTED;
          end else if (slot_ok && lists_ready && !pending_any) begin
            do_alloc = 1'b1;
            do_insert = 1'b1;
            insert_slot = slot_cand_q;
            g_new.state = SQ_LISTED;
          end else begin
            do_set_pending = 1'b1;
            g_new.state = SQ_PENDING;
          end
        end else if (is_promote) begin
          do_free_slot = 1'b1;
          if (g_old.state != SQ_LISTED) g_new.state = SQ_IDLE;
        end
      end else begin
        do_finish = 1'b1;
        if (g_old.state != SQ_LISTED) begin
          // A record rewritten by software while its connection was listed loses its slot and is
          // left as it is
          finish_remove = 1'b1;
          g_new = g_old;
          g_write = 1'b0;
        end else if (!has_work) begin
          finish_remove = 1'b1;
          g_new.state   = SQ_IDLE;
        end else begin
          debt_clear = 1'b1;
          if (credit <= 0) begin
            finish_deficit = credit_carried;
          end else begin
            fetch_count = burst_limit;
            finish_deficit = credit_kept;
            if (avail == WQE_IDX_W'(burst_limit)) begin
              finish_remove = 1'b1;
              g_new.state   = SQ_IDLE;
            end
          end
        end
      end

      g_new.sq_fetch = fetch_base + WQE_IDX_W'(fetch_count) + (fast_take ? WQE_IDX_W'(2) : '0);
      do_release = (fetch_count == '0) && !fast_take;
    end else if (is_visit) begin
      do_finish = 1'b1;
      finish_remove = (g1_status == CTX_INVALID);
    end else if (g1_status == CTX_INVALID) begin
      do_free_slot = is_promote;
    end else begin
      do_retry = 1'b1;
    end

    if (g_new == g_old) g_write = 1'b0;
  end

  // Stage outputs
  logic insert_ready;
  logic finish_ready;
  logic set_ready;
  logic g2_release_ready;
  logic g2_release_valid;
  logic [CTX_IDX_W-1:0] g2_release_idx;
  logic g2_release_pop;
  // Queue levels and in_ready of queues that cannot overflow are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(RELEASE_DEPTH+1)-1:0] g2_release_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign g2_go = g1_valid && insert_ready && finish_ready && set_ready && g2_release_ready;

  qh_fifo #(
      .WIDTH(CTX_IDX_W),
      .DEPTH(RELEASE_DEPTH)
  ) u_release_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (g2_go && is_hit && do_release),
      .in_ready (g2_release_ready),
      .in_data  (g1_idx),
      .out_valid(g2_release_valid),
      .out_ready(g2_release_pop),
      .out_data (g2_release_idx),
      .count    (g2_release_count)
  );

  logic retry_push;
  // Queue levels and in_ready of queues that cannot overflow are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic retry_in_ready;
  logic [TAG_W:0] retry_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign retry_push = g2_go && do_retry;

  qh_fifo #(
      .WIDTH(TAG_W + TIME_W),
      .DEPTH(N_TAGS)
  ) u_retry_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (retry_push),
      .in_ready (retry_in_ready),
      .in_data  ({g1_tag, TIME_W'(now + TIME_W'(RETRY_DELAY))}),
      .out_valid(retry_valid),
      .out_ready(retry_pop),
      .out_data ({retry_tag, retry_time}),
      .count    (retry_count)
  );

  // ---------------------------------------------------------------------------
  // Lists, pending bitmap and prefetch
  // ---------------------------------------------------------------------------

  logic visit_allowed;
  logic visit_start;
  logic visit_valid;
  logic [DEST_W-1:0] visit_dest;
  deficit_t visit_deficit;
  logic [SLOT_W-1:0] visit_head;
  logic [CONN_W-1:0] visit_conn;
  logic list_slot_free_valid;
  logic [SLOT_W-1:0] list_slot_free;
  // Queue levels and in_ready of queues that cannot overflow are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SLOT_W:0] ring_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // A visit holds room for a full burst, and the fast path may take one more in the same cycle
  assign visit_allowed = cfg.enable && !visit_q_valid && (visits < $bits(
      visits
  )'(MAX_VISITS)) && (places_free >= 8'(2 * MAX_BURST)) && (fetches_free >= 5'd2);

  qh_sq_lists u_lists (
      .clk              (clk),
      .rst_n            (rst_n),
      .insert_valid     (g2_go && do_insert),
      .insert_ready     (insert_ready),
      .insert_slot      (insert_slot),
      .insert_conn      (g1_req.conn),
      .insert_dest      (g1_peer),
      .finish_valid     (g2_go && do_finish),
      .finish_ready     (finish_ready),
      .finish_remove    (finish_remove),
      .finish_dest      (g1_req.dest),
      .finish_head      (g1_req.slot),
      .finish_deficit   (finish_deficit),
      .visit_allowed    (visit_allowed),
      .visit_start      (visit_start),
      .visit_valid      (visit_valid),
      .visit_dest       (visit_dest),
      .visit_deficit    (visit_deficit),
      .visit_head       (visit_head),
      .visit_conn       (visit_conn),
      .slot_free_valid  (list_slot_free_valid),
      .slot_free        (list_slot_free),
      .ready_after_reset(lists_ready),
      .ring_count       (ring_count)
  );

  logic take_allowed;
  logic take_start;
  logic take_result_valid;
  logic take_found;
  logic [CONN_W-1:0] take_conn;
  logic [SLOT_W-1:0] take_slot;

  // The group stage allocates only for doorbells, so a take waits while one is there
  assign take_allowed = slot_ok && lists_ready && !promote_q_valid && !(g1_valid && is_db);

  qh_sq_pending u_pending (
      .clk          (clk),
      .rst_n        (rst_n),
      .unblock_valid(rel.unblock_valid),
      .unblock_conn (rel.unblock_conn),
      .set_valid    (g2_go && do_set_pending),
      .set_ready    (set_ready),
      .set_conn     (g1_req.conn),
      .take_allowed (take_allowed),
      .take_start   (take_start),
      .result_valid (take_result_valid),
      .result_found (take_found),
      .result_conn  (take_conn),
      .pending_any  (pending_any)
  );

  fetch_req_t fetch_req;
  logic fetch_valid;
  logic acq_valid;
  logic [CTX_IDX_W-1:0] acq_idx;
  logic acq_ready;
  logic [CTX_IDX_W-1:0] emit_idx;
  // Emission and queue details are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic emit_valid;
  logic [WQE_IDX_W-1:0] emit_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic emit_writes_group;
  logic emit_hold;
  logic skip_set;
  logic skip_clear;
  logic [WQE_IDX_W-1:0] skip_index;
  logic debt_add;
  logic [DEBT_W-1:0] debt_units;
  logic e1_release_valid;
  logic [CTX_IDX_W-1:0] e1_release_idx;
  logic e1_release_pop;

  assign fetch_valid = g2_go && is_hit && (fetch_count != '0);
  assign fetch_req = '{
          conn: g1_req.conn,
          idx: g1_idx,
          ro: resp_ro[g1_tag],
          start: fetch_base,
          count: fetch_count
      };

  // Fast-path work item, an inline send of the window's length
  qh_work_t fast_item;

  always_comb begin
    fast_item = '0;
    fast_item.from_window = 1'b1;
    fast_item.window = g1_req.window;
    fast_item.idx = g1_idx;
    fast_item.conn = g1_req.conn;
    fast_item.wqe_index = fast_index;
    fast_item.ro = resp_ro[g1_tag];
    fast_item.wqe.opcode = WQE_SEND;
    fast_item.wqe.inline_data = 1'b1;
    fast_item.wqe.length = MSG_LEN_W'(g1_req.inline_len);
  end

  // A window whose doorbell leaves the fast path is given back here, and its data is read from the
  // send queue instead. A doorbell that will be tried again keeps its window.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inl.drop_valid <= 1'b0;
    end else begin
      inl.drop_valid <= g2_go && is_db && g1_req.is_inline && !do_retry && !fast_take;
    end
  end

  always_ff @(posedge clk) begin
    inl.drop_window <= g1_req.window;
  end

  // The group write and the emission's skip update each need the single dirty port
  assign emit_hold = g2_go && g_write && emit_writes_group;

  qh_sq_fetch u_fetch (
      .clk              (clk),
      .rst_n            (rst_n),
      .req_valid        (fetch_valid),
      .req              (fetch_req),
      .places_used      (places_used),
      .fetches_used     (fetches_used),
      .acq_valid        (acq_valid),
      .acq_idx          (acq_idx),
      .acq_ready        (acq_ready),
      .rd               (rd),
      .emit_valid       (emit_valid),
      .emit_idx         (emit_idx),
      .emit_index       (emit_index),
      .emit_skip_valid  (group[emit_idx].skip_valid),
      .emit_skip_index  (group[emit_idx].skip_index),
      .emit_conn_error  (entry_error[emit_idx]),
      .emit_writes_group(emit_writes_group),
      .emit_hold        (emit_hold),
      .skip_set         (skip_set),
      .skip_clear       (skip_clear),
      .skip_index       (skip_index),
      .debt_add         (debt_add),
      .debt_units       (debt_units),
      .release_valid    (e1_release_valid),
      .release_idx      (e1_release_idx),
      .release_ready    (e1_release_pop),
      .fast_valid       (g2_go && fast_take),
      .fast_item        (fast_item),
      .fast_ready       (fast_room),
      .probe_idx        (g1_idx),
      .probe_clear      (fetch_clear),
      .work             (work)
  );

  // ---------------------------------------------------------------------------
  // Pins: acquires for fetches first, then releases
  // ---------------------------------------------------------------------------

  logic pin_valid_q;
  logic pin_acquire_q;
  logic [CTX_IDX_W-1:0] pin_idx_q;

  assign acq_ready = acq_valid;
  assign e1_release_pop = !acq_valid && e1_release_valid;
  assign g2_release_pop = !acq_valid && !e1_release_valid && g2_release_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pin_valid_q <= 1'b0;
      pin_acquire_q <= 1'b0;
      pin_idx_q <= '0;
    end else begin
      pin_valid_q <= acq_valid || e1_release_valid || g2_release_valid;
      pin_acquire_q <= acq_valid;
      pin_idx_q <= acq_valid ? acq_idx : (e1_release_valid ? e1_release_idx : g2_release_idx);
    end
  end

  assign pin.valid = pin_valid_q;
  assign pin.acquire = pin_acquire_q;
  assign pin.is_long = 1'b1;
  assign pin.idx = pin_idx_q;

  // ---------------------------------------------------------------------------
  // State updates
  // ---------------------------------------------------------------------------

  logic group_write;
  logic emit_group_write;
  logic [DEBT_W:0] debt_sum;

  assign debt_sum = {1'b0, entry_debt[emit_idx]} + {1'b0, debt_units};

  assign group_write = g2_go && g_write;
  assign emit_group_write = skip_set || skip_clear;

  always_ff @(posedge clk) begin
    if (fill.fill_valid) group[fill.fill_idx] <= fill.fill_rec.sq;
    if (group_write) group[g1_idx] <= g_new;
    if (skip_set) begin
      group[emit_idx].skip_valid <= 1'b1;
      group[emit_idx].skip_index <= skip_index;
    end
    if (skip_clear) group[emit_idx].skip_valid <= 1'b0;
    if (fill.fill_valid) entry_conn[fill.fill_idx] <= fill.fill_conn;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
      entry_blocked <= '0;
      entry_error <= '0;
      entry_debt <= '0;
    end else begin
      for (int w = 0; w < CTX_WAYS; w++) begin
        if (block_ways[w]) entry_blocked[{rel.block_conn[CTX_SET_W-1:0], CTX_WAY_W'(w)}] <= 1'b1;
        if (unblock_ways[w]) begin
          entry_blocked[{rel.unblock_conn[CTX_SET_W-1:0], CTX_WAY_W'(w)}] <= 1'b0;
        end
        if (error_ways[w]) entry_error[{rel.error_conn[CTX_SET_W-1:0], CTX_WAY_W'(w)}] <= 1'b1;
      end

      if (g2_go && debt_clear) entry_debt[g1_idx] <= '0;
      if (g2_go && fast_take) begin
        if (entry_debt[g1_idx] == {DEBT_W{1'b1}}) entry_debt[g1_idx] <= {DEBT_W{1'b1}};
        else entry_debt[g1_idx] <= entry_debt[g1_idx] + fast_units;
      end
      if (debt_add) begin
        if (g2_go && debt_clear && g1_idx == emit_idx) entry_debt[emit_idx] <= debt_units;
        else if (debt_sum[DEBT_W]) entry_debt[emit_idx] <= {DEBT_W{1'b1}};
        else entry_debt[emit_idx] <= debt_sum[DEBT_W-1:0];
      end

      // A fill starts the entry afresh
      if (fill.fill_valid) begin
        entry_valid[fill.fill_idx] <= 1'b1;
        entry_blocked[fill.fill_idx] <= 1'b0;
        entry_error[fill.fill_idx] <= 1'b0;
        entry_debt[fill.fill_idx] <= '0;
      end
    end
  end

  // Dirty marks follow the write by one cycle, when the new value is visible to a gather
  logic dirty_q;
  logic [CTX_IDX_W-1:0] dirty_idx_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dirty_q <= 1'b0;
      dirty_idx_q <= '0;
    end else begin
      dirty_q <= group_write || emit_group_write;
      dirty_idx_q <= group_write ? g1_idx : emit_idx;
    end
  end

  assign fill.sq_dirty = dirty_q;
  assign fill.sq_dirty_idx = dirty_idx_q;

  // Gather
  qh_ctx_sq_t gather_pipe[CTX_GATHER_LAT];

  always_ff @(posedge clk) begin
    gather_pipe[0] <= group[fill.gather_idx];
    for (int i = 1; i < CTX_GATHER_LAT; i++) gather_pipe[i] <= gather_pipe[i-1];
  end

  assign fill.gather_sq = gather_pipe[CTX_GATHER_LAT-1];

  // Slots, tags, visits and promotions
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_free_map <= '1;
      slot_cand_q <= '0;
      slot_cand_valid_q <= 1'b0;
      slot_alloc_prev <= 1'b0;
      take_slot <= '0;
      tag_busy <= '0;
      lk_valid_q <= 1'b0;
      lk_tag_q <= '0;
      visit_q_valid <= 1'b0;
      visit_q <= '0;
      promote_q_valid <= 1'b0;
      promote_q <= '0;
      visits <= '0;
    end else begin
      slot_cand_q <= slot_cand;
      slot_cand_valid_q <= |slot_group_any;
      slot_alloc_prev <= (g2_go && do_alloc) || take_start;
      if (g2_go && do_alloc) slot_free_map[slot_cand_q] <= 1'b0;
      if (take_start) begin
        slot_free_map[slot_cand_q] <= 1'b0;
        take_slot <= slot_cand_q;
      end
      if (list_slot_free_valid) begin
        slot_free_map[list_slot_free] <= 1'b1;
      end
      if (g2_go && do_free_slot) begin
        slot_free_map[g1_req.slot] <= 1'b1;
      end
      if (take_result_valid && !take_found) begin
        slot_free_map[take_slot] <= 1'b1;
      end

      if (load_new) tag_busy[free_tag] <= 1'b1;
      if (g2_go && !do_retry) tag_busy[g1_tag] <= 1'b0;

      if (can_load) begin
        lk_valid_q <= load_new || load_retry;
        lk_tag_q   <= load_retry ? retry_tag : free_tag;
      end

      if (visit_valid) begin
        visit_q_valid <= 1'b1;
        visit_q <= '{
            kind: REQ_VISIT,
            conn: visit_conn,
            pi: '0,
            slot: visit_head,
            dest: visit_dest,
            deficit: visit_deficit,
            is_inline: 1'b0,
            window: '0,
            inline_len: '0
        };
      end else if (load_visit) begin
        visit_q_valid <= 1'b0;
      end

      if (take_result_valid && take_found) begin
        promote_q_valid <= 1'b1;
        promote_q <= '{
            kind: REQ_PROMOTE,
            conn: take_conn,
            pi: '0,
            slot: take_slot,
            dest: '0,
            deficit: '0,
            is_inline: 1'b0,
            window: '0,
            inline_len: '0
        };
      end else if (load_promote) begin
        promote_q_valid <= 1'b0;
      end

      visits <= visits + $bits(visits)'(visit_start) - $bits(visits)'(g2_go && visit_done);
    end
  end

  // Doorbells are counted where they are accepted, in qh_host
  assign ev = '0;

endmodule
