// Decision of the qh_sq group stage for one doorbell, promotion or visit: the new send-queue
// group, the descriptor fetch, the list and pending-bitmap changes and the inline fast path.
module qh_sq_decide
  import qh_pkg::*;
  import qh_sq_pkg::*;
(
    input logic enable,

    // Lookup answer in the group stage. The connection and window matter elsewhere.
    /* verilator lint_off UNUSEDSIGNAL */
    input lookup_req_t                 g1_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input qh_ctx_status_e              g1_status,
    input logic           [       4:0] g1_log2,
    input logic           [       5:0] g1_page,
    input logic           [       8:0] g1_quantum,
    input qh_ctx_sq_t                  g_old,
    input logic                        g_blocked,
    input logic                        g_stranded,
    input logic                        g_error,
    input logic           [DEBT_W-1:0] g_debt,
    input logic                        g_slot_valid,
    input logic           [SLOT_W-1:0] g_slot,

    // Room and places
    input logic                     fast_ok,
    input logic signed [       7:0] places_free,
    input logic                     slot_ok,
    input logic        [SLOT_W-1:0] slot_cand,
    input logic                     pending_any,
    input logic                     fetch_clear,
    input logic                     fast_room,

    // Decision
    output logic                       is_hit,
    output logic                       is_db,
    output qh_ctx_sq_t                 g_new,
    output logic                       g_write,
    output logic       [WQE_IDX_W-1:0] fetch_base,
    output logic       [  BURST_W-1:0] fetch_count,
    output logic                       do_insert,
    output logic       [   SLOT_W-1:0] insert_slot,
    output logic                       do_alloc,
    output logic                       do_set_pending,
    output logic                       do_finish,
    output logic                       finish_remove,
    output deficit_t                   finish_deficit,
    output logic                       do_free_slot,
    output logic                       do_release,
    output logic                       do_retry,
    output logic                       debt_clear,
    output logic                       visit_done,
    output logic                       fast_take,
    output logic       [WQE_IDX_W-1:0] fast_index,
    output logic       [   DEBT_W-1:0] fast_units,
    output logic                       slot_write,
    output logic       [   SLOT_W-1:0] slot_value
);

  localparam int signed DEFICIT_MIN = -(2 ** (DEFICIT_W - 1));
  localparam int unsigned DRR_W = 16;

  function automatic logic [BURST_W-1:0] cap_burst(input logic [16:0] value);
    return (value >= 17'(MAX_BURST)) ? BURST_W'(MAX_BURST) : BURST_W'(value);
  endfunction

  function automatic logic [BURST_W-1:0] min_burst(input logic [BURST_W-1:0] a,
                                                   input logic [BURST_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  logic is_promote;
  logic is_visit;
  logic old_idle;
  logic [WQE_IDX_W-1:0] dist_new;
  logic [WQE_IDX_W-1:0] dist_old;
  logic [16:0] ring_size;
  logic pi_ok;
  logic take_pi;
  logic [WQE_IDX_W-1:0] pi_next;
  logic consume_skip;
  logic [BURST_W-1:0] avail_low;
  logic avail_zero;
  logic avail_two;
  logic has_work;
  logic [BURST_W-1:0] avail_cap;
  logic [BURST_W-1:0] room_cap[2];
  logic [BURST_W-1:0] burst_limit;
  logic [BURST_W-1:0] fast_count;
  logic [WQE_IDX_W-1:0] fetch_plus[8];
  logic [BURST_W-1:0] fetch_step;
  logic signed [DRR_W-1:0] credit;
  deficit_t credit_kept;
  deficit_t credit_carried;
  logic owes_little;
  logic stale_visit;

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
  assign take_pi = is_db && pi_ok;
  assign pi_next = take_pi ? g1_req.pi : g_old.sq_pi;

  // Error flush and data slot of an inline WQE. Everything below is worked out for both producer
  // indices and both skip choices from the stage flops, and picked late, because this stage's
  // result feeds its own input on the next cycle.
  assign consume_skip = !g_error && g_old.skip_valid && (g_old.sq_fetch == g_old.skip_index) &&
      (take_pi ? (dist_new != '0) : (dist_old != '0));
  assign fetch_base = g_error ? pi_next : fetch_plus[BURST_W'(consume_skip)];

  // Work left for each pick: sq_pi or the doorbell's index, without or with the skipped slot.
  // Subtracting one more is adding the complement.
  logic [WQE_IDX_W-1:0] avail_pick[4];
  logic [3:0] avail_small;
  logic [BURST_W-1:0] avail_pick_cap[4];
  logic [1:0] pick;

  assign avail_pick[0] = dist_old;
  assign avail_pick[1] = g_old.sq_pi + ~g_old.sq_fetch;
  assign avail_pick[2] = dist_new;
  assign avail_pick[3] = g1_req.pi + ~g_old.sq_fetch;
  assign pick = {take_pi, consume_skip};

  for (genvar k = 0; k < 4; k++) begin : g_avail
    assign avail_small[k] = (avail_pick[k][WQE_IDX_W-1:BURST_W] == '0);
    assign avail_pick_cap[k] = cap_burst({1'b0, avail_pick[k]});
  end

  assign avail_low = avail_pick[pick][BURST_W-1:0];
  assign avail_zero = g_error || (avail_small[pick] && (avail_low == '0));
  assign avail_two = avail_small[pick] && (avail_low == BURST_W'(2));
  assign avail_cap = avail_pick_cap[pick];

  assign has_work = !avail_zero && !g_error && !g_blocked;

  // A visit through a slot other than the one the connection was listed in last
  assign stale_visit = (g_old.state != SQ_LISTED) || (g_slot_valid && (g_slot != g1_req.slot));

  // Burst limits: four WQEs, the ring end and the 4 KB page, for sq_fetch and the slot after it
  for (genvar k = 0; k < 8; k++) begin : g_fetch_plus
    assign fetch_plus[k] = g_old.sq_fetch + WQE_IDX_W'(k);
  end

  for (genvar k = 0; k < 2; k++) begin : g_room
    logic [WQE_IDX_W-1:0] ring_pos;
    logic [16:0] ring_room;
    logic [6:0] page_room;

    assign ring_pos = fetch_plus[k] & WQE_IDX_W'(ring_size - 17'd1);
    assign ring_room = ring_size - {1'b0, ring_pos};
    assign page_room = 7'd64 - {1'b0, g1_page + ring_pos[5:0]};
    assign room_cap[k] = min_burst(cap_burst(ring_room), cap_burst({10'd0, page_room}));
  end

  assign burst_limit = min_burst(avail_cap, room_cap[consume_skip]);
  // A pinned connection whose path is down fetches nothing when it is activated, which can come
  // before qh_rel has seen it filled. It is listed instead, and its visit finds the block. A
  // connection that still owes units is listed too, so that its first visit charges them.
  assign fast_count = (fast_ok && !g_stranded && (g_debt == '0)) ? min_burst(
      burst_limit, cap_burst(17'(places_free))
  ) : '0;

  // DRR credit in 64-byte units
  assign credit = DRR_W'(g1_req.deficit) + DRR_W'(g1_quantum) - DRR_W'(g_debt);
  assign credit_kept = (credit > DRR_W'(g1_quantum)) ? deficit_t'(g1_quantum) : deficit_t'(credit);
  assign credit_carried = (credit < DRR_W'(DEFICIT_MIN)) ? deficit_t'(DEFICIT_MIN) :
      deficit_t'(credit);

  // Inline fast path: the doorbell's WQE is the only one left to fetch, so the two slots before pi
  // are taken without a read and the work item names the window. Its unit is charged at a later
  // visit, so a connection that owes a quantum or more goes through its list instead. Without
  // this, a connection sending only inline WQEs would never be visited and never charged.
  assign owes_little = (g_debt < DEBT_W'(g1_quantum));
  assign fast_index = g1_req.pi - WQE_IDX_W'(2);
  assign fast_take = is_hit && is_db && g1_req.is_inline && enable && pi_ok && !g_error &&
      !g_blocked && !g_stranded && owes_little && avail_two && fetch_clear && fast_room;
  assign fast_units = (g1_req.inline_len == '0) ? '0 : DEBT_W'(1);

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
    fetch_step = '0;
    slot_write = 1'b0;
    slot_value = g1_req.slot;

    if (is_hit) begin
      g_new.sq_pi = pi_next;
      g_new.sq_fetch = fetch_base;
      g_new.skip_valid = g_old.skip_valid && !g_error && !consume_skip;
      // Every hit writes, also one that changes nothing, so the write enable does not wait for
      // the new group
      g_write = 1'b1;

      if (fast_take) begin
        g_new.skip_valid = 1'b0;
      end else if (is_db || is_promote) begin
        if (has_work && (is_db ? old_idle : (g_old.state != SQ_LISTED))) begin
          // Activation fetches at once when there is room and then finds a place for the rest
          fetch_count = fast_count;
          if (avail_small[pick] && (avail_low == fast_count)) begin
            g_new.state  = SQ_IDLE;
            do_free_slot = is_promote;
          end else if (is_promote) begin
            do_insert   = 1'b1;
            g_new.state = SQ_LISTED;
            slot_write  = 1'b1;
          end else if (slot_ok && !pending_any) begin
            do_alloc = 1'b1;
            do_insert = 1'b1;
            insert_slot = slot_cand;
            g_new.state = SQ_LISTED;
            slot_write = 1'b1;
            slot_value = slot_cand;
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
        if (stale_visit) begin
          // A record rewritten by software while its connection was listed loses its slot and is
          // left as it is, and so does a second slot that its next activation took
          finish_remove = 1'b1;
          g_new = g_old;
          g_write = 1'b0;
        end else if (!has_work) begin
          finish_remove = 1'b1;
          g_new.state   = SQ_IDLE;
        end else begin
          slot_write = !g_slot_valid;
          debt_clear = 1'b1;
          if (credit <= 0) begin
            finish_deficit = credit_carried;
          end else begin
            fetch_count = burst_limit;
            finish_deficit = credit_kept;
            if (avail_small[pick] && (avail_low == burst_limit)) begin
              finish_remove = 1'b1;
              g_new.state   = SQ_IDLE;
            end
          end
        end
      end

      fetch_step = BURST_W'(consume_skip) + fetch_count + (fast_take ? BURST_W'(2) : '0);
      g_new.sq_fetch = g_error ? pi_next : fetch_plus[fetch_step];
      do_release = (fetch_count == '0) && !fast_take;
    end else if (is_visit) begin
      do_finish = 1'b1;
      finish_remove = (g1_status == CTX_INVALID);
    end else if (g1_status == CTX_INVALID) begin
      do_free_slot = is_promote;
    end else begin
      do_retry = 1'b1;
    end

  end

endmodule
