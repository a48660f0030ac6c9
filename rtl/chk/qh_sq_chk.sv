// Checker bound into qh_sq
module qh_sq_chk
  import qh_pkg::*;
  import qh_sq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    db_ready,
    input logic                    lk_req_valid,
    input logic                    lk_req_ready,
    input logic     [  CONN_W-1:0] lk_req_conn,
    input logic     [         3:0] lk_req_tag,
    input logic                    lk_resp_valid,
    input logic     [         3:0] lk_resp_tag,
    input logic     [  N_TAGS-1:0] tag_busy,
    input logic                    visit_waiting,
    input logic     [     TAG_W:0] doorbell_held,
    input logic     [     TAG_W:0] shared_held,
    input logic                    ar_valid,
    input logic                    ar_ready,
    input logic     [  AXI_AW-1:0] ar_addr,
    input logic     [AXI_LENW-1:0] ar_len,
    input logic                    work_valid,
    input logic                    work_ready,
    input qh_work_t                work_item,
    input logic                    pin_valid,
    input logic                    pin_is_long,

    input logic                 ready_in_ready,
    input logic                 retry_push,
    input logic                 retry_in_ready,
    input logic                 retry_due,
    input logic                 retry_load,
    input logic                 lookup_can_load,
    input logic                 fetch_valid,
    input logic [  BURST_W-1:0] fetch_count,
    input logic [       PF_W:0] places_used,
    input logic [      FID_W:0] fetches_used,
    input logic [          2:0] visits,
    input logic [     SLOT_W:0] ring_count,
    input logic                 list_issue,
    input logic                 list_insert,
    input logic                 list_first_write,
    input logic                 list_second_write,
    input logic                 ahead_push,
    input logic                 ahead_room,
    input logic                 visit_push,
    input logic                 visit_room,
    input logic                 fill_valid,
    input logic [CTX_IDX_W-1:0] fill_idx,
    input logic                 group_write,
    input logic [CTX_IDX_W-1:0] group_idx,
    input logic                 emit_group_write,
    input logic                 g2_go,
    input logic                 do_alloc,
    input logic                 do_insert,
    input logic                 slot_ok,
    input logic                 take_start,
    input logic                 set_valid,
    input logic                 set_ready,

    input logic                 fast_take,
    input logic                 fast_db,
    input logic [WQE_IDX_W-1:0] fast_pi,
    input logic [WQE_IDX_W-1:0] fast_fetch,
    input logic                 do_release,

    input logic       gather_pend,
    input logic       evict_in_ready,
    input logic       evict_valid,
    input logic       stage_write,
    input qh_ctx_sq_t stage_new,
    input logic       stage_blocked
);

  // Handshakes
  qh_hs_chk #(
      .WIDTH(CONN_W + 4)
  ) u_lookup_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (lk_req_valid),
      .ready  (lk_req_ready),
      .payload({lk_req_conn, lk_req_tag})
  );

  qh_hs_chk #(
      .WIDTH(AXI_AW + AXI_LENW)
  ) u_ar_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (ar_valid),
      .ready  (ar_ready),
      .payload({ar_addr, ar_len})
  );

  qh_hs_chk #(
      .WIDTH($bits(qh_work_t))
  ) u_work_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (work_valid),
      .ready  (work_ready),
      .payload(work_item)
  );

  a_db_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(db_ready));

  // Descriptor reads: at most four WQEs, never across 4 KB
  a_burst_len :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> ar_len < AXI_LENW'(MAX_BURST));

  a_burst_page :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ar_valid |-> ({1'b0, ar_addr[11:6]} + 7'(ar_len)) < 7'd64);

  a_burst_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> ar_addr[5:0] == '0);

  // Lookups
  a_resp_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) lk_resp_valid |-> tag_busy[lk_resp_tag]);

  a_resp_room :
  assert property (@(posedge clk) disable iff (!rst_n) lk_resp_valid |-> ready_in_ready);

  a_retry_room :
  assert property (@(posedge clk) disable iff (!rst_n) retry_push |-> retry_in_ready);

  // With every tag taken only a retry can free one
  a_retry_when_tags_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
                   retry_due && lookup_can_load && (&tag_busy) |-> retry_load);

  // Doorbells and promotions leave a tag for every visit that can be in flight
  a_visit_tag :
  assert property (@(posedge clk) disable iff (!rst_n) visit_waiting |-> !(&tag_busy));

  a_tag_shares :
  assert property (@(posedge clk) disable iff (!rst_n)
                   doorbell_held <= shared_held &&
                   shared_held <= (TAG_W + 1)'(N_TAGS - 4) &&
                   (TAG_W + 1)'($countones(tag_busy)) >= shared_held);

  a_pins_long :
  assert property (@(posedge clk) disable iff (!rst_n) pin_valid |-> pin_is_long);

  // Prefetch room is reserved before a fetch is made
  a_fetch_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fetch_valid |-> (fetches_used < (FID_W + 1)'(PF_FETCHES)) &&
                   ((places_used + (PF_W + 1)'(fetch_count)) <= (PF_W + 1)'(PF_SLOTS)));

  a_fetch_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fetch_valid |-> fetch_count != '0 && fetch_count <= BURST_W'(MAX_BURST));

  a_places_bound :
  assert property (@(posedge clk) disable iff (!rst_n) places_used <= (PF_W + 1)'(PF_SLOTS));

  a_reserved_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (7'(places_used) + 7'(visits) * 7'(MAX_BURST)) <= 7'(PF_SLOTS) &&
                   (5'(fetches_used) + 5'(visits)) <= 5'(PF_FETCHES));

  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ring_count <= (SLOT_W + 1)'(N_SLOTS));

  // List engine: an insert's second slot write takes the cycle after its first, which nothing
  // else may use
  a_insert_bubble :
  assert property (@(posedge clk) disable iff (!rst_n) list_insert |=> !list_issue);

  a_slot_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(list_first_write && list_second_write));

  a_ahead_room :
  assert property (@(posedge clk) disable iff (!rst_n) ahead_push |-> ahead_room);

  a_visit_room :
  assert property (@(posedge clk) disable iff (!rst_n) visit_push |-> visit_room);

  // The group RAMs take one write a cycle
  a_fill_vs_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(fill_valid && group_write));

  a_fill_vs_skip :
  assert property (@(posedge clk) disable iff (!rst_n) !(fill_valid && emit_group_write));

  a_one_dirty :
  assert property (@(posedge clk) disable iff (!rst_n) !(group_write && emit_group_write));

  a_one_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) !(g2_go && do_alloc && take_start));

  // A slot taken from the free map goes to a list insert in the same decision, or it is lost
  a_alloc_inserted :
  assert property (@(posedge clk) disable iff (!rst_n) g2_go && do_alloc |-> do_insert && slot_ok);

  a_set_room :
  assert property (@(posedge clk) disable iff (!rst_n) set_valid |-> set_ready);

  // The fast path takes an inline doorbell's two slots and nothing else, and keeps the pin for
  // the work item
  a_fast_inline_db :
  assert property (@(posedge clk) disable iff (!rst_n) g2_go && fast_take |-> fast_db);

  a_fast_to_pi :
  assert property (@(posedge clk) disable iff (!rst_n) g2_go && fast_take |-> fast_fetch == fast_pi);

  a_fast_keeps_pin :
  assert property (@(posedge clk) disable iff (!rst_n) g2_go && fast_take |-> !do_release);

  a_fast_no_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) !(g2_go && fast_take && fetch_valid));

  // A victim written back pending always finds room in the queue to the pending bitmap, and the
  // group stage waits while that queue has an entry
  a_evict_room :
  assert property (@(posedge clk) disable iff (!rst_n) gather_pend |-> evict_in_ready);

  a_evict_first :
  assert property (@(posedge clk) disable iff (!rst_n) evict_valid |-> !g2_go);

  // Only a held connection is left idle with WQEs to fetch, so the pending bit set for such a
  // victim is the one its unblock would have set
  a_idle_work_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_write && (stage_new.state == SQ_IDLE) &&
                   (stage_new.sq_pi != stage_new.sq_fetch) |-> stage_blocked);

  c_evict_pending :
  cover property (@(posedge clk) disable iff (!rst_n) gather_pend);

  // A work item that names a window is an inline send no longer than the window
  a_window_item :
  assert property (@(posedge clk) disable iff (!rst_n)
                   work_valid && work_item.from_window |-> work_item.wqe.opcode == WQE_SEND &&
                   work_item.wqe.inline_data &&
                   work_item.wqe.length <= MSG_LEN_W'(INLINE_BYTES));

endmodule

bind qh_sq qh_sq_chk u_sq_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .db_ready        (db.ready),
    .lk_req_valid    (lk.req_valid),
    .lk_req_ready    (lk.req_ready),
    .lk_req_conn     (lk.req_conn),
    .lk_req_tag      (lk.req_tag),
    .lk_resp_valid   (lk.resp_valid),
    .lk_resp_tag     (lk.resp_tag),
    .tag_busy        (u_lookup.tag_busy),
    .visit_waiting   (u_lookup.visit_q_valid),
    .doorbell_held   (u_lookup.doorbell_held),
    .shared_held     (u_lookup.shared_held),
    .ar_valid        (rd.ar_valid),
    .ar_ready        (rd.ar_ready),
    .ar_addr         (rd.ar_addr),
    .ar_len          (rd.ar_len),
    .work_valid      (work.valid),
    .work_ready      (work.ready),
    .work_item       (work.item),
    .pin_valid       (pin.valid),
    .pin_is_long     (pin.is_long),
    .ready_in_ready  (u_lookup.ready_in_ready),
    .retry_push      (u_lookup.retry_push),
    .retry_in_ready  (u_lookup.retry_in_ready),
    .retry_due       (u_lookup.retry_due),
    .retry_load      (u_lookup.load_retry),
    .lookup_can_load (u_lookup.can_load),
    .fetch_valid     (fetch_valid),
    .fetch_count     (fetch_count),
    .places_used     (places_used),
    .fetches_used    (fetches_used),
    .visits          (visits),
    .ring_count      (ring_count),
    .list_issue      (u_lists.start_finish || u_lists.start_insert || u_lists.start_visit),
    .list_insert     (u_lists.start_insert),
    .list_first_write(u_lists.d_first_en),
    .list_second_write(u_lists.p_en),
    .ahead_push      (u_lists.ring_data_q),
    .ahead_room      (u_lists.ahead_in_ready),
    .visit_push      (visit_push),
    .visit_room      (u_lookup.visit_in_ready),
    .fill_valid      (fill.fill_valid),
    .fill_idx        (fill.fill_idx),
    .group_write     (group_write),
    .group_idx       (g1_idx),
    .emit_group_write(skip_set || skip_clear || fetch_rewind || back_rewind),
    .g2_go           (g2_go),
    .do_alloc        (do_alloc),
    .do_insert       (do_insert),
    .slot_ok         (slot_ok),
    .take_start      (take_start),
    .set_valid       (g2_go && do_set_pending),
    .set_ready       (set_ready),
    .fast_take       (fast_take),
    .fast_db         (is_db && g1_req.is_inline && is_hit),
    .fast_pi         (g1_req.pi),
    .fast_fetch      (g_new.sq_fetch),
    .do_release      (do_release),
    .gather_pend     (gather_pend),
    .evict_in_ready  (evict_in_ready),
    .evict_valid     (evict_valid),
    .stage_write     (group_write),
    .stage_new       (g_new),
    .stage_blocked   (g_blocked)
);

