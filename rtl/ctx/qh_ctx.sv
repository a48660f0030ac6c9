// Context cache of 256 entries in 64 sets of 4 ways. Tags, pin counts, dirty bits and LRU order sit
// in flops and the read-only group of each entry in a RAM, while the other groups live with their
// owners. Lookups, waiter answers, gathers and invalidate commands share one decision stage that
// reads and updates all of this state in the same cycle, so back-to-back operations on one set need
// no forwarding. A miss takes one of 8 miss slots, which writes back a dirty victim (qh_ctx_wb) and
// fetches the new record (qh_ctx_fetch) before its waiters are answered through the same pipeline.
module qh_ctx
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Only ctx_base is used by the cache
    /* verilator lint_off UNUSEDSIGNAL */
    input qh_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    qh_ctx_lookup_if.ctx lk_sq,
    qh_ctx_lookup_if.ctx lk_rx,
    qh_ctx_pin_if.ctx    pin_sq,
    qh_ctx_pin_if.ctx    pin_tx,
    qh_ctx_pin_if.ctx    pin_rx,
    qh_ctx_pin_if.ctx    pin_reseq,
    qh_ctx_pin_if.ctx    pin_rel,
    qh_ctx_pin_if.ctx    pin_resp,
    qh_ctx_fill_if.ctx   fill,
    qh_axi_rd_if.client  rd,
    qh_axi_wr_if.client  wr,
    qh_regbus_if.unit    regs,

    output qh_events_t ev
);

  localparam int unsigned SLOT_W = $clog2(CTX_MISS_SLOTS);
  localparam int unsigned TAG_W = CONN_W - CTX_SET_W;
  localparam int unsigned RO_W = $bits(qh_ctx_ro_t);
  localparam int unsigned SHORT_PIN_W = 10;
  localparam int unsigned LONG_PIN_W = 8;
  localparam int unsigned DIRTY_PORTS = 4;
  localparam int unsigned LRU_W = 6;
  localparam int unsigned REQ_TAG_W = 4;

  // One waiter per port and request tag, so that every lookup of a line being filled can join it
  localparam int unsigned WAITER_W = REQ_TAG_W + 1;
  localparam int unsigned WAITERS = 1 << WAITER_W;
  localparam int unsigned LONG_WAYS_W = 3;

  typedef enum logic [1:0] {
    ENTRY_INVALID = 2'd0,
    ENTRY_FILL    = 2'd1,
    ENTRY_VALID   = 2'd2
  } entry_state_e;

  typedef enum logic [1:0] {
    STEP_LOOKUP = 2'd0,
    STEP_ANSWER = 2'd1,
    STEP_INVAL  = 2'd2,
    STEP_GATHER = 2'd3
  } step_e;

  localparam logic PORT_SQ = 1'b0;
  localparam logic PORT_RX = 1'b1;

  // Exact LRU as a pairwise age matrix: bit pair_bit(i, j) with i < j is set when way i is older
  function automatic int unsigned pair_bit(input int unsigned i, input int unsigned j);
    return (i == 0) ? j - 1 : (i == 1) ? j + 1 : 5;
  endfunction

  function automatic logic way_older(input logic [LRU_W-1:0] lru, input int unsigned i,
                                     input int unsigned j);
    if (i < j) return lru[pair_bit(i, j)];
    return !lru[pair_bit(j, i)];
  endfunction

  function automatic logic [LRU_W-1:0] lru_touch(input logic [LRU_W-1:0] lru,
                                                 input logic [CTX_WAY_W-1:0] way);
    logic [LRU_W-1:0] next;
    next = lru;
    for (int unsigned i = 0; i < CTX_WAYS; i++) begin
      for (int unsigned j = i + 1; j < CTX_WAYS; j++) begin
        if (i == 32'(way)) next[pair_bit(i, j)] = 1'b0;
        if (j == 32'(way)) next[pair_bit(i, j)] = 1'b1;
      end
    end
    return next;
  endfunction

  // Entry state
  entry_state_e [CTX_ENTRIES-1:0] entry_state;
  logic [CTX_ENTRIES-1:0][TAG_W-1:0] entry_tag;
  logic [CTX_ENTRIES-1:0] entry_dirty;
  logic [CTX_ENTRIES-1:0][SHORT_PIN_W-1:0] short_pins;
  logic [CTX_ENTRIES-1:0][LONG_PIN_W-1:0] long_pins;
  logic [CTX_SETS-1:0][LRU_W-1:0] lru;

  // Miss slots
  logic [CTX_MISS_SLOTS-1:0] slot_busy;
  logic [CTX_MISS_SLOTS-1:0] slot_need_gather;
  logic [CTX_MISS_SLOTS-1:0] slot_wb_open;
  logic [CTX_MISS_SLOTS-1:0] slot_dep_valid;
  logic [CTX_MISS_SLOTS-1:0] slot_fetch_sent;
  logic [CTX_MISS_SLOTS-1:0] slot_filled;
  logic [CTX_MISS_SLOTS-1:0][SLOT_W-1:0] slot_dep;
  logic [CTX_MISS_SLOTS-1:0][CONN_W-1:0] slot_conn;
  logic [CTX_MISS_SLOTS-1:0][CONN_W-1:0] slot_victim_conn;
  logic [CTX_MISS_SLOTS-1:0][CTX_IDX_W-1:0] slot_idx;
  qh_ctx_status_e [CTX_MISS_SLOTS-1:0] slot_status;
  logic [CTX_MISS_SLOTS-1:0][WAITERS-1:0] waiter_valid;
  logic [CTX_MISS_SLOTS-1:0][WAITERS-1:0] waiter_long;

  // Pipeline registers
  logic active;
  logic prefer_rx;
  logic s1_valid;
  step_e s1_step;
  logic s1_port;
  logic [REQ_TAG_W-1:0] s1_tag;
  logic s1_long;
  logic [CONN_W-1:0] s1_conn;
  logic [CTX_IDX_W-1:0] s1_idx;
  qh_ctx_status_e s1_status;
  logic s2_respond;
  logic s2_gather;
  logic s2_port;
  logic [REQ_TAG_W-1:0] s2_tag;
  qh_ctx_status_e s2_status;
  logic [CTX_IDX_W-1:0] s2_idx;
  logic s3_respond;
  logic s3_gather;
  logic s3_port;
  logic [REQ_TAG_W-1:0] s3_tag;
  qh_ctx_status_e s3_status;
  logic [CTX_IDX_W-1:0] s3_idx;
  qh_ctx_ro_t ro_rd_data;

  // Invalidate command
  logic cmd_busy;
  logic cmd_issued;
  logic cmd_failed;
  logic [CONN_W-1:0] cmd_conn;

  // Helper handshakes
  logic gather_req;
  logic [CTX_IDX_W-1:0] gather_req_idx;
  logic gathered_valid;
  logic [SLOT_W-1:0] gathered_slot;
  logic wb_done_valid;
  logic [SLOT_W-1:0] wb_done_slot;
  logic wb_written;
  logic fetch_valid;
  logic fetch_ready;
  logic [SLOT_W-1:0] fetch_slot;
  logic done_valid;
  logic [SLOT_W-1:0] done_slot;
  qh_ctx_status_e done_status;
  qh_ctx_rec_t fill_rec;

  // ---------------------------------------------------------------------------
  // Arbitration
  // ---------------------------------------------------------------------------

  logic answer_req;
  logic [SLOT_W-1:0] answer_slot;
  logic [WAITER_W-1:0] answer_waiter;
  logic inval_req;
  logic grant_gather;
  logic grant_answer;
  logic grant_inval;
  logic lookup_open;
  logic grant_sq;
  logic grant_rx;

  // Waiter to answer: the lowest filled slot with a waiter, then its lowest waiter
  logic [WAITERS-1:0] answer_waiting;

  always_comb begin
    answer_req  = 1'b0;
    answer_slot = '0;
    for (int s = CTX_MISS_SLOTS - 1; s >= 0; s--) begin
      if (slot_busy[s] && slot_filled[s] && (waiter_valid[s] != '0)) begin
        answer_req  = 1'b1;
        answer_slot = SLOT_W'(s);
      end
    end
  end

  assign answer_waiting = waiter_valid[answer_slot];

  always_comb begin
    answer_waiter = '0;
    for (int w = WAITERS - 1; w >= 0; w--) begin
      if (answer_waiting[w]) answer_waiter = WAITER_W'(w);
    end
  end

  assign inval_req = cmd_busy && !cmd_issued;

  assign grant_gather = active && gather_req;
  assign grant_answer = active && !gather_req && answer_req;
  assign grant_inval = active && !gather_req && !answer_req && inval_req;
  assign lookup_open = active && !gather_req && !answer_req && !inval_req;
  assign grant_sq = lookup_open && lk_sq.req_valid && !(lk_rx.req_valid && prefer_rx);
  assign grant_rx = lookup_open && lk_rx.req_valid && !(lk_sq.req_valid && !prefer_rx);

  assign lk_sq.req_ready = grant_sq;
  assign lk_rx.req_ready = grant_rx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      prefer_rx <= 1'b0;
      s1_valid <= 1'b0;
      s1_step <= STEP_LOOKUP;
      s1_port <= PORT_SQ;
      s1_tag <= '0;
      s1_long <= 1'b0;
      s1_conn <= '0;
      s1_idx <= '0;
      s1_status <= CTX_HIT;
    end else begin
      active <= 1'b1;
      if (grant_sq) prefer_rx <= 1'b1;
      if (grant_rx) prefer_rx <= 1'b0;
      s1_valid <= grant_gather || grant_answer || grant_inval || grant_sq || grant_rx;

      if (grant_gather) begin
        s1_step <= STEP_GATHER;
        s1_idx  <= gather_req_idx;
      end else if (grant_answer) begin
        s1_step <= STEP_ANSWER;
        s1_idx <= slot_idx[answer_slot];
        s1_status <= slot_status[answer_slot];
        s1_port <= answer_waiter[REQ_TAG_W];
        s1_tag <= answer_waiter[REQ_TAG_W-1:0];
        s1_long <= waiter_long[answer_slot][answer_waiter];
      end else if (grant_inval) begin
        s1_step <= STEP_INVAL;
        s1_conn <= cmd_conn;
      end else if (grant_sq) begin
        s1_step <= STEP_LOOKUP;
        s1_port <= PORT_SQ;
        s1_conn <= lk_sq.req_conn;
        s1_long <= lk_sq.req_long;
        s1_tag  <= lk_sq.req_tag;
      end else if (grant_rx) begin
        s1_step <= STEP_LOOKUP;
        s1_port <= PORT_RX;
        s1_conn <= lk_rx.req_conn;
        s1_long <= lk_rx.req_long;
        s1_tag  <= lk_rx.req_tag;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------

  logic [CTX_SET_W-1:0] s1_set;
  logic [TAG_W-1:0] s1_conn_tag;
  logic [LRU_W-1:0] set_lru;
  logic [CTX_WAYS-1:0] way_hit;
  logic [CTX_WAYS-1:0] way_pinned;
  logic [CTX_WAYS-1:0] way_long;
  logic [CTX_WAYS-1:0] way_full;
  logic [CTX_WAYS-1:0] way_candidate;
  logic [CTX_WAYS-1:0] way_empty;
  logic [LONG_WAYS_W-1:0] long_ways;
  logic long_free;
  logic hit_any;
  logic [CTX_WAY_W-1:0] hit_way;
  logic victim_any;
  logic [CTX_WAY_W-1:0] victim_way;
  logic victim_oldest;

  assign s1_set = s1_conn[CTX_SET_W-1:0];
  assign s1_conn_tag = s1_conn[CONN_W-1:CTX_SET_W];
  assign set_lru = lru[s1_set];

  // Ways of the set
  always_comb begin
    logic [CTX_IDX_W-1:0] index;
    long_ways = '0;
    for (int w = 0; w < CTX_WAYS; w++) begin
      index = {s1_set, CTX_WAY_W'(w)};
      way_hit[w] = (entry_state[index] == ENTRY_VALID) && (entry_tag[index] == s1_conn_tag);
      way_long[w] = (long_pins[index] != '0);
      way_pinned[w] = way_long[w] || (short_pins[index] != '0);
      way_full[w] = s1_long ? long_pins[index][LONG_PIN_W-1] : short_pins[index][SHORT_PIN_W-1];
      way_candidate[w] = !way_pinned[w] && (entry_state[index] != ENTRY_FILL);
      way_empty[w] = way_candidate[w] && (entry_state[index] == ENTRY_INVALID);
      long_ways = long_ways + LONG_WAYS_W'(way_long[w]);
    end
  end

  assign long_free = (long_ways < LONG_WAYS_W'(CTX_LONG_PIN_WAYS));

  always_comb begin
    hit_any = 1'b0;
    hit_way = '0;
    for (int w = 0; w < CTX_WAYS; w++) begin
      if (way_hit[w]) begin
        hit_any = 1'b1;
        hit_way = CTX_WAY_W'(w);
      end
    end
  end

  // Victim: the first empty way, else the least recently used unpinned way
  always_comb begin
    victim_any = 1'b0;
    victim_way = '0;
    victim_oldest = 1'b0;
    for (int w = 0; w < CTX_WAYS; w++) begin
      victim_oldest = way_candidate[w];
      for (int v = 0; v < CTX_WAYS; v++) begin
        if (v != w && way_candidate[v] && !way_older(set_lru, w, v)) victim_oldest = 1'b0;
      end
      if (victim_oldest) begin
        victim_any = 1'b1;
        victim_way = CTX_WAY_W'(w);
      end
    end
    for (int w = CTX_WAYS - 1; w >= 0; w--) begin
      if (way_empty[w]) victim_way = CTX_WAY_W'(w);
    end
  end

  // Miss slots matching the connection
  logic [CTX_MISS_SLOTS-1:0] fill_hit;
  logic [CTX_MISS_SLOTS-1:0] wb_hit;
  logic fill_match;
  logic [SLOT_W-1:0] join_slot;
  logic wb_any;
  logic [SLOT_W-1:0] wb_slot;
  logic free_any;
  logic [SLOT_W-1:0] free_slot;
  logic join_room;
  logic [WAITER_W-1:0] join_waiter;
  logic [CTX_WAY_W-1:0] join_way;

  always_comb begin
    fill_match = 1'b0;
    join_slot = '0;
    wb_any = 1'b0;
    wb_slot = '0;
    free_any = 1'b0;
    free_slot = '0;
    for (int s = CTX_MISS_SLOTS - 1; s >= 0; s--) begin
      fill_hit[s] = slot_busy[s] && !slot_filled[s] && (slot_conn[s] == s1_conn);
      wb_hit[s]   = slot_busy[s] && slot_wb_open[s] && (slot_victim_conn[s] == s1_conn);
      if (fill_hit[s]) begin
        fill_match = 1'b1;
        join_slot  = SLOT_W'(s);
      end
      if (wb_hit[s]) begin
        wb_any  = 1'b1;
        wb_slot = SLOT_W'(s);
      end
      if (!slot_busy[s]) begin
        free_any  = 1'b1;
        free_slot = SLOT_W'(s);
      end
    end
  end

  // A requester never has two lookups out on one tag, so the room is there
  assign join_waiter = {s1_port, s1_tag};
  assign join_room = !waiter_valid[join_slot][join_waiter];

  assign join_way = slot_idx[join_slot][CTX_WAY_W-1:0];

  // Outcome
  logic is_lookup;
  logic is_answer;
  logic is_inval;
  logic is_gather;
  logic do_hit;
  logic do_join;
  logic do_alloc;
  logic do_busy;
  logic inval_drop;
  logic inval_fail;
  logic [CTX_IDX_W-1:0] hit_idx;
  logic [CTX_IDX_W-1:0] alloc_idx;
  logic victim_dirty;

  assign is_lookup = s1_valid && (s1_step == STEP_LOOKUP);
  assign is_answer = s1_valid && (s1_step == STEP_ANSWER);
  assign is_inval = s1_valid && (s1_step == STEP_INVAL);
  assign is_gather = s1_valid && (s1_step == STEP_GATHER);
  assign hit_idx = {s1_set, hit_way};
  assign alloc_idx = {s1_set, victim_way};
  assign victim_dirty = (entry_state[alloc_idx] == ENTRY_VALID) && entry_dirty[alloc_idx];

  // A long request may add a long-pinned way only while the set has fewer than three
  assign do_hit = is_lookup && hit_any && !way_full[hit_way] &&
      (!s1_long || way_long[hit_way] || long_free);
  assign do_join = is_lookup && !hit_any && fill_match && join_room &&
      (!s1_long || way_long[join_way] || long_free);
  assign do_alloc = is_lookup && !hit_any && !fill_match && free_any && victim_any &&
      (!s1_long || long_free);
  assign do_busy = is_lookup && !do_hit && !do_join && !do_alloc;

  assign inval_drop = is_inval && hit_any && !way_pinned[hit_way];
  assign inval_fail = is_inval && (hit_any ? way_pinned[hit_way] : (fill_match || wb_any));

  // ---------------------------------------------------------------------------
  // Tags, dirty bits and LRU
  // ---------------------------------------------------------------------------

  logic [DIRTY_PORTS-1:0] dirty_q_valid;
  logic [DIRTY_PORTS-1:0][CTX_IDX_W-1:0] dirty_q_idx;
  logic [CTX_IDX_W-1:0] done_idx;

  assign done_idx = slot_idx[done_slot];

  // Dirty marks are taken one cycle late like the pin releases, so a mark sent no later than its
  // owner's release is always seen before the entry can be chosen as a victim.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dirty_q_valid <= '0;
      dirty_q_idx   <= '0;
    end else begin
      dirty_q_valid <= {fill.rsp_dirty, fill.rcv_dirty, fill.snd_dirty, fill.sq_dirty};
      dirty_q_idx <= {
        fill.rsp_dirty_idx, fill.rcv_dirty_idx, fill.snd_dirty_idx, fill.sq_dirty_idx
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_state <= {CTX_ENTRIES{ENTRY_INVALID}};
      entry_dirty <= '0;
      lru <= '0;
    end else begin
      for (int p = 0; p < DIRTY_PORTS; p++) begin
        if (dirty_q_valid[p]) entry_dirty[dirty_q_idx[p]] <= 1'b1;
      end

      if (do_alloc) entry_state[alloc_idx] <= ENTRY_FILL;

      if (inval_drop) begin
        entry_state[hit_idx] <= ENTRY_INVALID;
        entry_dirty[hit_idx] <= 1'b0;
      end

      if (done_valid) begin
        entry_state[done_idx] <= (done_status == CTX_HIT) ? ENTRY_VALID : ENTRY_INVALID;
        entry_dirty[done_idx] <= 1'b0;
      end

      if (do_hit) lru[s1_set] <= lru_touch(set_lru, hit_way);
      else if (do_alloc) lru[s1_set] <= lru_touch(set_lru, victim_way);
    end
  end

  // Tags are qualified by entry_state
  always_ff @(posedge clk) begin
    if (do_alloc) entry_tag[alloc_idx] <= s1_conn_tag;
  end

  // ---------------------------------------------------------------------------
  // Pin counts
  // ---------------------------------------------------------------------------

  logic own_pin_valid;
  logic own_pin_up;
  logic [CTX_IDX_W-1:0] own_pin_idx;

  // Lookups take their pin in the decision stage, and waiters answered INVALID or ERROR give it back
  assign own_pin_valid = do_hit || do_join || do_alloc || (is_answer && (s1_status != CTX_HIT));
  assign own_pin_up = !is_answer;
  assign own_pin_idx = do_hit ? hit_idx : do_join ? slot_idx[join_slot] :
      do_alloc ? alloc_idx : s1_idx;

  qh_ctx_pins #(
      .SHORT_PIN_W(SHORT_PIN_W),
      .LONG_PIN_W (LONG_PIN_W)
  ) u_pins (
      .clk       (clk),
      .rst_n     (rst_n),
      .pin_sq    (pin_sq),
      .pin_tx    (pin_tx),
      .pin_rx    (pin_rx),
      .pin_reseq (pin_reseq),
      .pin_rel   (pin_rel),
      .pin_resp  (pin_resp),
      .own_valid (own_pin_valid),
      .own_up    (own_pin_up),
      .own_long  (s1_long),
      .own_idx   (own_pin_idx),
      .short_pins(short_pins),
      .long_pins (long_pins)
  );

  // ---------------------------------------------------------------------------
  // Miss slots
  // ---------------------------------------------------------------------------

  logic [CTX_MISS_SLOTS-1:0] slot_release;

  always_comb begin
    for (int s = 0; s < CTX_MISS_SLOTS; s++) begin
      slot_release[s] = slot_busy[s] && slot_filled[s] && !slot_wb_open[s] && (waiter_valid[s] == '0);
    end
  end

  // Fetch order: a slot waits for its own gather and for the B response of an older writeback of
  // the same connection.
  always_comb begin
    fetch_valid = 1'b0;
    fetch_slot  = '0;
    for (int s = CTX_MISS_SLOTS - 1; s >= 0; s--) begin
      if (slot_busy[s] && !slot_fetch_sent[s] && !slot_need_gather[s] &&
          !(slot_dep_valid[s] && slot_wb_open[slot_dep[s]])) begin
        fetch_valid = 1'b1;
        fetch_slot  = SLOT_W'(s);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy <= '0;
      slot_need_gather <= '0;
      slot_wb_open <= '0;
      slot_dep_valid <= '0;
      slot_fetch_sent <= '0;
      slot_filled <= '0;
      slot_dep <= '0;
      slot_conn <= '0;
      slot_victim_conn <= '0;
      slot_idx <= '0;
      slot_status <= {CTX_MISS_SLOTS{CTX_HIT}};
      waiter_valid <= '0;
      waiter_long <= '0;
    end else begin
      // Allocation
      if (do_alloc) begin
        slot_busy[free_slot] <= 1'b1;
        slot_need_gather[free_slot] <= victim_dirty;
        slot_wb_open[free_slot] <= victim_dirty;
        slot_dep_valid[free_slot] <= wb_any;
        slot_dep[free_slot] <= wb_slot;
        slot_fetch_sent[free_slot] <= 1'b0;
        slot_filled[free_slot] <= 1'b0;
        slot_conn[free_slot] <= s1_conn;
        slot_victim_conn[free_slot] <= {entry_tag[alloc_idx], s1_set};
        slot_idx[free_slot] <= alloc_idx;
        waiter_valid[free_slot] <= WAITERS'(1) << join_waiter;
        waiter_long[free_slot][join_waiter] <= s1_long;
      end

      if (do_join) begin
        waiter_valid[join_slot][join_waiter] <= 1'b1;
        waiter_long[join_slot][join_waiter]  <= s1_long;
      end

      if (grant_answer) waiter_valid[answer_slot][answer_waiter] <= 1'b0;

      // Progress reported by the helpers
      if (gathered_valid) slot_need_gather[gathered_slot] <= 1'b0;
      if (wb_done_valid) slot_wb_open[wb_done_slot] <= 1'b0;
      if (fetch_valid && fetch_ready) slot_fetch_sent[fetch_slot] <= 1'b1;
      if (done_valid) begin
        slot_filled[done_slot] <= 1'b1;
        slot_status[done_slot] <= done_status;
      end

      for (int s = 0; s < CTX_MISS_SLOTS; s++) begin
        if (slot_release[s]) slot_busy[s] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read and reply stages
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_respond <= 1'b0;
      s2_gather <= 1'b0;
      s2_port <= PORT_SQ;
      s2_tag <= '0;
      s2_status <= CTX_HIT;
      s2_idx <= '0;
      s3_respond <= 1'b0;
      s3_gather <= 1'b0;
      s3_port <= PORT_SQ;
      s3_tag <= '0;
      s3_status <= CTX_HIT;
      s3_idx <= '0;
    end else begin
      s2_respond <= do_hit || do_busy || is_answer;
      s2_gather <= is_gather;
      s2_port <= s1_port;
      s2_tag <= s1_tag;
      s2_status <= is_answer ? s1_status : do_hit ? CTX_HIT : CTX_BUSY;
      s2_idx <= (is_answer || is_gather) ? s1_idx : hit_idx;

      s3_respond <= s2_respond;
      s3_gather <= s2_gather;
      s3_port <= s2_port;
      s3_tag <= s2_tag;
      s3_status <= s2_status;
      s3_idx <= s2_idx;
    end
  end

  qh_ram_1r1w #(
      .WIDTH(RO_W),
      .DEPTH(CTX_ENTRIES)
  ) u_ro (
      .clk    (clk),
      .rd_en  ((s2_respond && (s2_status == CTX_HIT)) || s2_gather),
      .rd_addr(s2_idx),
      .rd_data(ro_rd_data),
      .wr_en  (done_valid && (done_status == CTX_HIT)),
      .wr_addr(done_idx),
      .wr_data(fill_rec.ro)
  );

  assign lk_sq.resp_valid = s3_respond && (s3_port == PORT_SQ);
  assign lk_sq.resp_tag = s3_tag;
  assign lk_sq.resp_status = s3_status;
  assign lk_sq.resp_idx = s3_idx;
  assign lk_sq.resp_ro = (s3_status == CTX_HIT) ? ro_rd_data : '0;

  assign lk_rx.resp_valid = s3_respond && (s3_port == PORT_RX);
  assign lk_rx.resp_tag = s3_tag;
  assign lk_rx.resp_status = s3_status;
  assign lk_rx.resp_idx = s3_idx;
  assign lk_rx.resp_ro = (s3_status == CTX_HIT) ? ro_rd_data : '0;

  assign fill.gather_valid = s2_gather;
  assign fill.gather_idx = s2_idx;

  // ---------------------------------------------------------------------------
  // Fetch and writeback
  // ---------------------------------------------------------------------------

  qh_ctx_fetch #(
      .SLOT_W(SLOT_W)
  ) u_fetch (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctx_base   (cfg.ctx_base),
      .fetch_valid(fetch_valid),
      .fetch_ready(fetch_ready),
      .fetch_slot (fetch_slot),
      .fetch_conn (slot_conn[fetch_slot]),
      .slot_idx   (slot_idx),
      .slot_conn  (slot_conn),
      .rd         (rd),
      .done_valid (done_valid),
      .done_slot  (done_slot),
      .done_status(done_status),
      .fill_valid (fill.fill_valid),
      .fill_idx   (fill.fill_idx),
      .fill_conn  (fill.fill_conn),
      .fill_rec   (fill_rec)
  );

  assign fill.fill_rec = fill_rec;

  qh_ctx_wb #(
      .SLOT_W(SLOT_W)
  ) u_wb (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctx_base        (cfg.ctx_base),
      .push_valid      (do_alloc && victim_dirty),
      .push_slot       (free_slot),
      .slot_idx        (slot_idx),
      .slot_victim_conn(slot_victim_conn),
      .gather_req      (gather_req),
      .gather_req_idx  (gather_req_idx),
      .gather_grant    (grant_gather),
      .gather_issue    (s2_gather),
      .ro_valid        (s3_gather),
      .ro_data         (ro_rd_data),
      .gather_sq       (fill.gather_sq),
      .gather_snd      (fill.gather_snd),
      .gather_rcv      (fill.gather_rcv),
      .gather_win      (fill.gather_win),
      .gather_rsp      (fill.gather_rsp),
      .wr              (wr),
      .gathered_valid  (gathered_valid),
      .gathered_slot   (gathered_slot),
      .done_valid      (wb_done_valid),
      .done_slot       (wb_done_slot),
      .written         (wb_written)
  );

  // ---------------------------------------------------------------------------
  // Invalidate command and status
  // ---------------------------------------------------------------------------

  localparam int unsigned CMD_GO = 31;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_busy   <= 1'b0;
      cmd_issued <= 1'b0;
      cmd_failed <= 1'b0;
      cmd_conn   <= '0;
      regs.rdata <= '0;
    end else begin
      // A command written while one is in progress is ignored
      if (regs.wr_valid && (regs.addr == REG_CTX_CMD) && regs.wdata[CMD_GO] && !cmd_busy) begin
        cmd_busy   <= 1'b1;
        cmd_issued <= 1'b0;
        cmd_failed <= 1'b0;
        cmd_conn   <= regs.wdata[CONN_W-1:0];
      end
      if (grant_inval) cmd_issued <= 1'b1;
      if (is_inval) begin
        cmd_busy   <= 1'b0;
        cmd_failed <= inval_fail;
      end

      if (regs.rd_valid && (regs.addr == REG_CTX_CMD_STATUS))
        regs.rdata <= {30'd0, cmd_failed, cmd_busy};
      else if (regs.rd_valid && (regs.addr == REG_CTX_CMD))
        regs.rdata <= {cmd_busy, 15'd0, cmd_conn};
      else regs.rdata <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev <= '0;
    end else begin
      ev <= '0;
      ev[EV_CTX_HIT] <= do_hit;
      ev[EV_CTX_MISS] <= do_join || do_alloc;
      ev[EV_CTX_WRITEBACK] <= wb_written;
    end
  end

endmodule
