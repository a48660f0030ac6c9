// Send-queue scheduler. Doorbells, promotions of pending connections and DRR visits each look up
// their context with a long pin and then pass one group stage, which alone updates the send-queue
// group and decides activation, descriptor fetches and list changes. Active connections sit in
// per-destination lists, or in the pending bitmap while all 1,024 slots are taken, and fetched
// WQEs leave as work items in the order their fetches were scheduled.
module qh_sq
  import qh_pkg::*;
  import qh_sq_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    // Only cfg.enable is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  qh_cfg_t                                 cfg,
    /* verilator lint_on UNUSEDSIGNAL */
           qh_db_if.sq                              db,
           qh_inline_if.sq                          inl,
           qh_ctx_lookup_if.requester               lk,
           qh_ctx_pin_if.holder                     pin,
           qh_ctx_fill_if.sq                        fill,
           qh_axi_rd_if.client                      rd,
           qh_work_if.sq                            work,
           qh_sq_rel_if.sq                          rel,
    input  logic                      [N_PATHS-1:0] path_up,
    input  logic                      [        1:0] path_width_log2,
    output qh_events_t                              ev
);

  localparam int unsigned MAX_VISITS = 4;
  localparam int unsigned TIME_W = 16;
  localparam int unsigned RELEASE_DEPTH = 4;
  // Gathers are at least five cycles apart, so this covers a stall of the set port of over 40
  // cycles
  localparam int unsigned EVICT_DEPTH = 8;
  logic [TIME_W-1:0] now;

  always_ff @(posedge clk) begin
    if (!rst_n) now <= '0;
    else now <= now + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Lookups and the group stage register
  // ---------------------------------------------------------------------------

  logic g1_valid;
  lookup_req_t g1_req;
  qh_ctx_status_e g1_status;
  logic [CTX_IDX_W-1:0] g1_idx;
  logic [DEST_W-1:0] g1_peer;
  logic [4:0] g1_log2;
  logic [5:0] g1_page;
  logic [8:0] g1_quantum;
  qh_ctx_ro_t g1_ro;
  logic pick_read;
  logic [CTX_IDX_W-1:0] pick_read_idx;
  logic pick_advance;
  logic [CTX_IDX_W-1:0] pick_idx;
  logic g2_go;
  logic promote_q_valid;
  logic visit_push;
  lookup_req_t visit_req;
  logic promote_push;
  lookup_req_t promote_req;
  logic do_retry;

  qh_sq_lookup #(
      .MAX_VISITS(MAX_VISITS)
  ) u_lookup (
      .clk            (clk),
      .rst_n          (rst_n),
      .now            (now),
      .db             (db),
      .lk             (lk),
      .visit_push     (visit_push),
      .visit_req      (visit_req),
      .promote_push   (promote_push),
      .promote_req    (promote_req),
      .promote_waiting(promote_q_valid),
      .g2_go          (g2_go),
      .g2_retry       (do_retry),
      .g1_valid       (g1_valid),
      .g1_req         (g1_req),
      .g1_status      (g1_status),
      .g1_idx         (g1_idx),
      .g1_peer        (g1_peer),
      .g1_log2        (g1_log2),
      .g1_page        (g1_page),
      .g1_quantum     (g1_quantum),
      .g1_ro          (g1_ro),
      .pick_read      (pick_read),
      .pick_read_idx  (pick_read_idx),
      .pick_advance   (pick_advance),
      .pick_idx       (pick_idx)
  );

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
  logic [SLOT_W-1:0] slot_cand;
  logic slot_ok;

  // Pending state seen by the group stage
  logic pending_any;

  // Down state of the path each pinned path number maps to
  logic [N_PATHS-1:0] pinned_down;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pinned_down <= '0;
    end else begin
      for (int p = 0; p < N_PATHS; p++) begin
        pinned_down[p] <= !path_up[pinned_path(PATH_W'(p), path_width_log2)];
      end
    end
  end

  // Group stage decision
  qh_ctx_sq_t g_old;
  qh_ctx_sq_t g_new;
  qh_ctx_sq_t stage_sq;
  logic g_blocked;
  logic g_stranded;
  logic g_error;
  logic [DEBT_W-1:0] g_debt;
  logic is_hit;
  logic is_db;
  logic [WQE_IDX_W-1:0] fetch_base;
  logic fast_room;
  logic fetch_clear;
  logic fast_take;
  logic [WQE_IDX_W-1:0] fast_index;
  logic [DEBT_W-1:0] fast_units;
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
  logic debt_clear;
  logic visit_done;
  logic g_slot_valid;
  logic [SLOT_W-1:0] g_slot;
  logic slot_write;
  logic [SLOT_W-1:0] slot_value;

  assign g_old = stage_sq;
  assign g_stranded = !g1_ro.sprayed && pinned_down[g1_ro.path];

  qh_sq_decide u_decide (
      .enable        (cfg.enable),
      .g1_req        (g1_req),
      .g1_status     (g1_status),
      .g1_log2       (g1_log2),
      .g1_page       (g1_page),
      .g1_quantum    (g1_quantum),
      .g_old         (g_old),
      .g_blocked     (g_blocked),
      .g_stranded    (g_stranded),
      .g_error       (g_error),
      .g_debt        (g_debt),
      .g_slot_valid  (g_slot_valid),
      .g_slot        (g_slot),
      .fast_ok       (fast_ok),
      .places_free   (places_free),
      .slot_ok       (slot_ok),
      .slot_cand     (slot_cand),
      .pending_any   (pending_any),
      .fetch_clear   (fetch_clear),
      .fast_room     (fast_room),
      .is_hit        (is_hit),
      .is_db         (is_db),
      .g_new         (g_new),
      .g_write       (g_write),
      .fetch_base    (fetch_base),
      .fetch_count   (fetch_count),
      .do_insert     (do_insert),
      .insert_slot   (insert_slot),
      .do_alloc      (do_alloc),
      .do_set_pending(do_set_pending),
      .do_finish     (do_finish),
      .finish_remove (finish_remove),
      .finish_deficit(finish_deficit),
      .do_free_slot  (do_free_slot),
      .do_release    (do_release),
      .do_retry      (do_retry),
      .debt_clear    (debt_clear),
      .visit_done    (visit_done),
      .fast_take     (fast_take),
      .fast_index    (fast_index),
      .fast_units    (fast_units),
      .slot_write    (slot_write),
      .slot_value    (slot_value)
  );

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

  // A fill takes the group RAMs' write port, so the stage waits for it, and a victim written back
  // pending takes the pending bitmap's set port first
  logic evict_valid;

  assign g2_go = g1_valid && insert_ready && finish_ready && set_ready && g2_release_ready &&
      !fill.fill_valid && !evict_valid;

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
  assign visit_allowed = cfg.enable && (visits < $bits(
      visits
  )'(MAX_VISITS)) && (places_free >= 8'(2 * MAX_BURST)) && (fetches_free >= 5'd2);

  qh_sq_lists u_lists (
      .clk            (clk),
      .rst_n          (rst_n),
      .insert_valid   (g2_go && do_insert),
      .insert_ready   (insert_ready),
      .insert_slot    (insert_slot),
      .insert_conn    (g1_req.conn),
      .insert_dest    (g1_peer),
      .finish_valid   (g2_go && do_finish),
      .finish_ready   (finish_ready),
      .finish_remove  (finish_remove),
      .finish_dest    (g1_req.dest),
      .finish_head    (g1_req.slot),
      .finish_deficit (finish_deficit),
      .visit_allowed  (visit_allowed),
      .visit_start    (visit_start),
      .visit_valid    (visit_valid),
      .visit_dest     (visit_dest),
      .visit_deficit  (visit_deficit),
      .visit_head     (visit_head),
      .visit_conn     (visit_conn),
      .slot_free_valid(list_slot_free_valid),
      .slot_free      (list_slot_free),
      .ring_count     (ring_count)
  );

  logic take_allowed;
  logic take_start;
  logic take_result_valid;
  logic take_found;
  logic [CONN_W-1:0] take_conn;
  logic [SLOT_W-1:0] take_slot;

  // The group stage allocates only for doorbells, so a take waits while one is there
  assign take_allowed = slot_ok && !promote_q_valid && !(g1_valid && is_db);

  // Victims written back pending, in the order of their gathers
  logic [CONN_W-1:0] gather_conn;
  logic [CTX_GATHER_LAT-1:0][CONN_W-1:0] gather_conn_q;
  logic gather_pend;
  logic [CONN_W-1:0] evict_conn;
  logic evict_pop;
  // Queue levels and in_ready of queues that cannot overflow are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic evict_in_ready;
  logic [$clog2(EVICT_DEPTH+1)-1:0] evict_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    gather_conn_q[0] <= gather_conn;
    for (int i = 1; i < CTX_GATHER_LAT; i++) gather_conn_q[i] <= gather_conn_q[i-1];
  end

  qh_fifo #(
      .WIDTH(CONN_W),
      .DEPTH(EVICT_DEPTH)
  ) u_evict_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (gather_pend),
      .in_ready (evict_in_ready),
      .in_data  (gather_conn_q[CTX_GATHER_LAT-1]),
      .out_valid(evict_valid),
      .out_ready(evict_pop),
      .out_data (evict_conn),
      .count    (evict_count)
  );

  assign evict_pop = evict_valid && set_ready;

  qh_sq_pending u_pending (
      .clk          (clk),
      .rst_n        (rst_n),
      .unblock_valid(rel.unblock_valid),
      .unblock_conn (rel.unblock_conn),
      .set_valid    (evict_pop || (g2_go && do_set_pending)),
      .set_ready    (set_ready),
      .set_conn     (evict_valid ? evict_conn : g1_req.conn),
      .take_allowed (take_allowed),
      .take_start   (take_start),
      .result_valid (take_result_valid),
      .result_found (take_found),
      .result_conn  (take_conn),
      .pending_any  (pending_any)
  );

  // Visits and promotions wait for a lookup
  assign visit_push = visit_valid;
  assign visit_req = '{
          kind: REQ_VISIT,
          conn: visit_conn,
          pi: '0,
          slot: visit_head,
          dest: visit_dest,
          deficit: visit_deficit,
          is_inline: 1'b0,
          window: '0,
          inline_len: '0,
          inline_imm: '0
      };
  assign promote_push = take_result_valid && take_found;
  assign promote_req = '{
          kind: REQ_PROMOTE,
          conn: take_conn,
          pi: '0,
          slot: take_slot,
          dest: '0,
          deficit: '0,
          is_inline: 1'b0,
          window: '0,
          inline_len: '0,
          inline_imm: '0
      };

  fetch_req_t fetch_req;
  logic fetch_valid;
  logic acq_valid;
  logic [CTX_IDX_W-1:0] acq_idx;
  logic acq_ready;
  logic [CTX_IDX_W-1:0] emit_idx;
  logic emit_error;
  logic [WQE_IDX_W-1:0] emit_index;
  // Emission details are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic emit_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic emit_writes_group;
  logic emit_hold;
  logic port_busy;
  logic skip_set;
  logic skip_clear;
  logic [WQE_IDX_W-1:0] skip_index;
  logic fetch_rewind;
  logic back_rewind;
  logic back_blocked;
  logic back_error;
  logic emit_blocked;
  logic debt_add;
  logic [DEBT_W-1:0] debt_units;
  logic e1_release_valid;
  logic [CTX_IDX_W-1:0] e1_release_idx;
  logic e1_release_pop;
  logic emit_load;
  logic [CTX_IDX_W-1:0] emit_load_idx;
  logic emit_skip_valid;
  logic [WQE_IDX_W-1:0] emit_skip_index;

  assign fetch_valid = g2_go && is_hit && (fetch_count != '0);
  assign fetch_req = '{
          conn: g1_req.conn,
          idx: g1_idx,
          ro: g1_ro,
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
    fast_item.ro = g1_ro;
    fast_item.wqe.opcode = WQE_SEND;
    fast_item.wqe.inline_data = 1'b1;
    fast_item.wqe.length = MSG_LEN_W'(g1_req.inline_len);
    fast_item.wqe.imm = g1_req.inline_imm;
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

  // The group write, a fill and the emission's skip update or a give-back each need the group
  // RAMs' write port
  assign port_busy = (g2_go && g_write) || fill.fill_valid;
  assign emit_hold = port_busy && emit_writes_group;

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
      .emit_load        (emit_load),
      .emit_load_idx    (emit_load_idx),
      .emit_skip_valid  (emit_skip_valid),
      .emit_skip_index  (emit_skip_index),
      .emit_conn_error  (emit_error),
      .emit_conn_blocked(emit_blocked),
      .pinned_down      (pinned_down),
      .emit_writes_group(emit_writes_group),
      .emit_hold        (emit_hold),
      .skip_set         (skip_set),
      .skip_clear       (skip_clear),
      .skip_index       (skip_index),
      .fetch_rewind     (fetch_rewind),
      .back_blocked     (back_blocked),
      .back_error       (back_error),
      .back_hold        (port_busy),
      .back_rewind      (back_rewind),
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

  assign group_write = g2_go && g_write;

  qh_sq_groups u_groups (
      .clk            (clk),
      .rst_n          (rst_n),
      .fill_valid     (fill.fill_valid),
      .fill_idx       (fill.fill_idx),
      .fill_sq        (fill.fill_rec.sq),
      .pick_read      (pick_read),
      .pick_read_idx  (pick_read_idx),
      .pick_advance   (pick_advance),
      .pick_idx       (pick_idx),
      .stage_idx      (g1_idx),
      .stage_sq       (stage_sq),
      .group_write    (group_write),
      .group_sq       (g_new),
      .emit_load      (emit_load),
      .emit_load_idx  (emit_load_idx),
      .emit_idx       (emit_idx),
      .emit_skip_valid(emit_skip_valid),
      .emit_skip_index(emit_skip_index),
      .skip_set       (skip_set),
      .skip_clear     (skip_clear),
      .skip_index     (skip_index),
      .fetch_rewind   (fetch_rewind || back_rewind),
      .rewind_idx     (back_rewind ? work.back_idx : emit_idx),
      .rewind_index   (back_rewind ? work.back_index : emit_index),
      .gather_valid   (fill.gather_valid),
      .gather_idx     (fill.gather_idx),
      .gather_sq      (fill.gather_sq),
      .gather_pend    (gather_pend),
      .dirty          (fill.sq_dirty),
      .dirty_idx      (fill.sq_dirty_idx)
  );

  qh_sq_entries u_entries (
      .clk             (clk),
      .rst_n           (rst_n),
      .fill_valid      (fill.fill_valid),
      .fill_idx        (fill.fill_idx),
      .fill_conn       (fill.fill_conn),
      .block_valid     (rel.block_valid),
      .block_conn      (rel.block_conn),
      .unblock_valid   (rel.unblock_valid),
      .unblock_conn    (rel.unblock_conn),
      .error_valid     (rel.error_valid),
      .error_conn      (rel.error_conn),
      .stage_idx       (g1_idx),
      .stage_blocked   (g_blocked),
      .stage_error     (g_error),
      .stage_debt      (g_debt),
      .debt_clear      (g2_go && debt_clear),
      .fast_take       (g2_go && fast_take),
      .fast_units      (fast_units),
      .emit_idx        (emit_idx),
      .emit_error      (emit_error),
      .emit_blocked    (emit_blocked),
      .back_idx        (work.back_idx),
      .back_error      (back_error),
      .back_blocked    (back_blocked),
      .debt_add        (debt_add),
      .debt_units      (debt_units),
      .gather_idx      (fill.gather_idx),
      .gather_conn     (gather_conn),
      .slot_write      (g2_go && is_hit && slot_write),
      .slot_value      (slot_value),
      .stage_slot_valid(g_slot_valid),
      .stage_slot      (g_slot)
  );

  qh_sq_slots u_slots (
      .clk             (clk),
      .rst_n           (rst_n),
      .slot_ok         (slot_ok),
      .slot_cand       (slot_cand),
      .alloc           (g2_go && do_alloc),
      .take_start      (take_start),
      .take_slot       (take_slot),
      .take_return     (take_result_valid && !take_found),
      .list_free_valid (list_slot_free_valid),
      .list_free       (list_slot_free),
      .stage_free_valid(g2_go && do_free_slot),
      .stage_free      (g1_req.slot)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) visits <= '0;
    else visits <= visits + $bits(visits)'(visit_start) - $bits(visits)'(g2_go && visit_done);
  end

  // Doorbells are counted where they are accepted, in qh_host
  assign ev = '0;

endmodule
