// Context cache of 256 entries in 64 sets of 4 ways. Tags, dirty bits and LRU order (qh_ctx_tags)
// and pin counts (qh_ctx_pins) sit in flops and the read-only group of each entry in a RAM, while
// the other groups live with their owners. Lookups, waiter answers, gathers and invalidate commands
// share one decision stage that reads and updates the set in the same cycle, so back-to-back
// operations on one set need no forwarding. A miss takes one of 8 miss slots (qh_ctx_slots), which
// writes back a dirty victim (qh_ctx_wb) and fetches the new record (qh_ctx_fetch) before its
// waiters are answered through the same pipeline.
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
  localparam int unsigned REQ_TAG_W = 4;

  // One waiter per port and request tag, so that every lookup of a line being filled can join it
  localparam int unsigned WAITER_W = REQ_TAG_W + 1;

  typedef enum logic [1:0] {
    STEP_LOOKUP = 2'd0,
    STEP_ANSWER = 2'd1,
    STEP_INVAL  = 2'd2,
    STEP_GATHER = 2'd3
  } step_e;

  localparam logic PORT_SQ = 1'b0;
  localparam logic PORT_RX = 1'b1;

  logic [CTX_ENTRIES-1:0][SHORT_PIN_W-1:0] short_pins;
  logic [CTX_ENTRIES-1:0][LONG_PIN_W-1:0] long_pins;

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
  logic s2_ro_read;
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

  // Miss slots
  logic [CTX_MISS_SLOTS-1:0] slot_busy;
  logic [CTX_MISS_SLOTS-1:0] slot_need_gather;
  logic [CTX_MISS_SLOTS-1:0] slot_wb_open;
  logic [CTX_MISS_SLOTS-1:0][CONN_W-1:0] slot_conn;
  logic [CTX_MISS_SLOTS-1:0][CONN_W-1:0] slot_victim_conn;
  logic [CTX_MISS_SLOTS-1:0][CTX_IDX_W-1:0] slot_idx;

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
  logic [CTX_IDX_W-1:0] done_idx;
  qh_ctx_rec_t fill_rec;

  // ---------------------------------------------------------------------------
  // Arbitration
  // ---------------------------------------------------------------------------

  logic answer_req;
  logic [WAITER_W-1:0] answer_waiter;
  logic answer_long;
  logic [CTX_IDX_W-1:0] answer_idx;
  qh_ctx_status_e answer_status;
  logic inval_req;
  logic grant_gather;
  logic grant_answer;
  logic grant_inval;
  logic lookup_open;
  logic grant_sq;
  logic grant_rx;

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
        s1_idx <= answer_idx;
        s1_status <= answer_status;
        s1_port <= answer_waiter[REQ_TAG_W];
        s1_tag <= answer_waiter[REQ_TAG_W-1:0];
        s1_long <= answer_long;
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
  logic hit_any;
  logic [CTX_WAY_W-1:0] hit_way;
  logic victim_any;
  logic [CTX_WAY_W-1:0] victim_way;
  logic victim_dirty;
  logic [TAG_W-1:0] victim_tag;
  logic [CTX_WAYS-1:0] way_pinned;
  logic [CTX_WAYS-1:0] way_long;
  logic [CTX_WAYS-1:0] way_full;
  logic long_free;
  logic fill_match;
  logic join_room;
  logic [CTX_IDX_W-1:0] join_idx;
  logic [WAITER_W-1:0] join_waiter;
  logic wb_any;
  logic free_any;
  logic [SLOT_W-1:0] free_slot;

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

  assign s1_set = s1_conn[CTX_SET_W-1:0];
  assign join_waiter = {s1_port, s1_tag};

  qh_ctx_tags #(
      .TAG_W      (TAG_W),
      .SHORT_PIN_W(SHORT_PIN_W),
      .LONG_PIN_W (LONG_PIN_W)
  ) u_tags (
      .clk         (clk),
      .rst_n       (rst_n),
      .s1_conn     (s1_conn),
      .s1_long     (s1_long),
      .short_pins  (short_pins),
      .long_pins   (long_pins),
      .hit_any     (hit_any),
      .hit_way     (hit_way),
      .victim_any  (victim_any),
      .victim_way  (victim_way),
      .victim_dirty(victim_dirty),
      .victim_tag  (victim_tag),
      .way_pinned  (way_pinned),
      .way_long    (way_long),
      .way_full    (way_full),
      .long_free   (long_free),
      .do_hit      (do_hit),
      .do_alloc    (do_alloc),
      .inval_drop  (inval_drop),
      .done_valid  (done_valid),
      .done_idx    (done_idx),
      .done_status (done_status),
      .fill        (fill)
  );

  assign is_lookup = s1_valid && (s1_step == STEP_LOOKUP);
  assign is_answer = s1_valid && (s1_step == STEP_ANSWER);
  assign is_inval = s1_valid && (s1_step == STEP_INVAL);
  assign is_gather = s1_valid && (s1_step == STEP_GATHER);
  assign hit_idx = {s1_set, hit_way};
  assign alloc_idx = {s1_set, victim_way};

  // A long request may add a long-pinned way only while the set has fewer than three
  assign do_hit = is_lookup && hit_any && !way_full[hit_way] &&
      (!s1_long || way_long[hit_way] || long_free);
  assign do_join = is_lookup && !hit_any && fill_match && join_room &&
      (!s1_long || way_long[join_idx[CTX_WAY_W-1:0]] || long_free);
  assign do_alloc = is_lookup && !hit_any && !fill_match && free_any && victim_any &&
      (!s1_long || long_free);
  assign do_busy = is_lookup && !do_hit && !do_join && !do_alloc;

  assign inval_drop = is_inval && hit_any && !way_pinned[hit_way];
  assign inval_fail = is_inval && (hit_any ? way_pinned[hit_way] : (fill_match || wb_any));

  // ---------------------------------------------------------------------------
  // Pin counts
  // ---------------------------------------------------------------------------

  logic own_pin_valid;
  logic own_pin_up;
  logic [CTX_IDX_W-1:0] own_pin_idx;

  // Lookups take their pin in the decision stage, and waiters answered INVALID or ERROR give it back
  assign own_pin_valid = do_hit || do_join || do_alloc || (is_answer && (s1_status != CTX_HIT));
  assign own_pin_up = !is_answer;
  assign own_pin_idx = do_hit ? hit_idx : do_join ? join_idx : do_alloc ? alloc_idx : s1_idx;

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

  qh_ctx_slots #(
      .SLOT_W  (SLOT_W),
      .WAITER_W(WAITER_W)
  ) u_slots (
      .clk              (clk),
      .rst_n            (rst_n),
      .s1_conn          (s1_conn),
      .s1_waiter        (join_waiter),
      .s1_long          (s1_long),
      .fill_match       (fill_match),
      .join_room        (join_room),
      .join_idx         (join_idx),
      .wb_any           (wb_any),
      .free_any         (free_any),
      .free_slot        (free_slot),
      .do_alloc         (do_alloc),
      .do_join          (do_join),
      .alloc_dirty      (victim_dirty),
      .alloc_idx        (alloc_idx),
      .alloc_victim_conn({victim_tag, s1_set}),
      .answer_req       (answer_req),
      .answer_waiter    (answer_waiter),
      .answer_long      (answer_long),
      .answer_idx       (answer_idx),
      .answer_status    (answer_status),
      .grant_answer     (grant_answer),
      .gathered_valid   (gathered_valid),
      .gathered_slot    (gathered_slot),
      .wb_done_valid    (wb_done_valid),
      .wb_done_slot     (wb_done_slot),
      .fetch_valid      (fetch_valid),
      .fetch_ready      (fetch_ready),
      .fetch_slot       (fetch_slot),
      .done_valid       (done_valid),
      .done_slot        (done_slot),
      .done_status      (done_status),
      .done_idx         (done_idx),
      .slot_busy        (slot_busy),
      .slot_need_gather (slot_need_gather),
      .slot_wb_open     (slot_wb_open),
      .slot_conn        (slot_conn),
      .slot_victim_conn (slot_victim_conn),
      .slot_idx         (slot_idx)
  );

  // ---------------------------------------------------------------------------
  // Read and reply stages
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_respond <= 1'b0;
      s2_gather <= 1'b0;
      s2_ro_read <= 1'b0;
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
      s2_ro_read <= do_hit || (is_answer && (s1_status == CTX_HIT)) || is_gather;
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

  // Every port of the RAM comes straight from a register. A fill writes from the fetch
  // engine's fill registers, which carry the same entry as its done report.
  qh_ram_1r1w #(
      .WIDTH(RO_W),
      .DEPTH(CTX_ENTRIES)
  ) u_ro (
      .clk    (clk),
      .rd_en  (s2_ro_read),
      .rd_addr(s2_idx),
      .rd_data(ro_rd_data),
      .wr_en  (fill.fill_valid),
      .wr_addr(fill.fill_idx),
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
