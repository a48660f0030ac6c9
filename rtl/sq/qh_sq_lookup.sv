// Context lookups of qh_sq. Doorbells, promotions and DRR visits each take a tag and look up their
// connection with a long pin, visits first, and a busy context is asked again 64 cycles later. The
// answers wait in order for a pick stage, which reads the group RAM, and then for the group stage,
// whose input register is here. Doorbells and promotions may hold only part of the tags, so that
// visits and promotions still get one while every other tag waits on a busy set.
module qh_sq_lookup
  import qh_pkg::*;
  import qh_sq_pkg::*;
#(
    parameter int unsigned TIME_W = 16,
    parameter int unsigned MAX_VISITS = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic [TIME_W-1:0] now,

    qh_db_if.sq                db,
    qh_ctx_lookup_if.requester lk,

    // Visits, and one waiting promotion. A visit carries no doorbell fields.
    input  logic        visit_push,
    /* verilator lint_off UNUSEDSIGNAL */
    input  lookup_req_t visit_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        promote_push,
    input  lookup_req_t promote_req,
    output logic        promote_waiting,

    // Group stage
    input  logic                           g2_go,
    input  logic                           g2_retry,
    output logic                           g1_valid,
    output lookup_req_t                    g1_req,
    output qh_ctx_status_e                 g1_status,
    output logic           [CTX_IDX_W-1:0] g1_idx,
    output logic           [   DEST_W-1:0] g1_peer,
    output logic           [          4:0] g1_log2,
    output logic           [          5:0] g1_page,
    output logic           [          8:0] g1_quantum,
    output qh_ctx_ro_t                     g1_ro,
    output logic                           pick_read,
    output logic           [CTX_IDX_W-1:0] pick_read_idx,
    output logic                           pick_advance,
    output logic           [CTX_IDX_W-1:0] pick_idx
);

  localparam int unsigned RETRY_DELAY = 64;
  localparam int unsigned SHARED_TAGS = N_TAGS - MAX_VISITS;
  localparam int unsigned DOORBELL_TAGS = SHARED_TAGS - 1;

  // Tags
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

  // Sources waiting for a lookup. Visits queue here, at most one per visit in flight.
  logic visit_q_valid;
  lookup_req_t visit_q;
  logic [CONN_W-1:0] visit_q_conn;
  logic [SLOT_W-1:0] visit_q_slot;
  logic [DEST_W-1:0] visit_q_dest;
  deficit_t visit_q_deficit;
  // Queue levels and in_ready of queues that cannot overflow are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic visit_in_ready;
  logic [$clog2(MAX_VISITS+1)-1:0] visit_count;
  /* verilator lint_on UNUSEDSIGNAL */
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

  // Tags held by doorbells, and by doorbells and promotions together
  logic [TAG_W:0] doorbell_held;
  logic [TAG_W:0] shared_held;
  logic doorbell_room;
  logic shared_room;

  assign doorbell_room = doorbell_held < (TAG_W + 1)'(DOORBELL_TAGS);
  assign shared_room   = shared_held < (TAG_W + 1)'(SHARED_TAGS);

  qh_fifo #(
      .WIDTH(CONN_W + SLOT_W + DEST_W + DEFICIT_W),
      .DEPTH(MAX_VISITS)
  ) u_visit_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (visit_push),
      .in_ready (visit_in_ready),
      .in_data  ({visit_req.conn, visit_req.slot, visit_req.dest, visit_req.deficit}),
      .out_valid(visit_q_valid),
      .out_ready(load_visit),
      .out_data ({visit_q_conn, visit_q_slot, visit_q_dest, visit_q_deficit}),
      .count    (visit_count)
  );

  always_comb begin
    visit_q = '0;
    visit_q.kind = REQ_VISIT;
    visit_q.conn = visit_q_conn;
    visit_q.slot = visit_q_slot;
    visit_q.dest = visit_q_dest;
    visit_q.deficit = visit_q_deficit;
  end

  assign retry_wait = now - retry_time;
  assign retry_due = retry_valid && !retry_wait[TIME_W-1];
  assign can_load = !lk_valid_q || lk.req_ready;
  assign load_visit = can_load && tag_free_any && visit_q_valid;
  assign load_promote = can_load && tag_free_any && shared_room && !visit_q_valid &&
      promote_q_valid;
  // A waiting promotion needs a tag free to it, but a retry brings its own. When every such tag
  // waits for a retry, the retry must go ahead, or nothing ever frees one.
  assign load_retry = can_load && retry_due && !load_visit && !load_promote;
  assign db.ready = can_load && tag_free_any && doorbell_room && shared_room && !visit_q_valid &&
      !promote_q_valid && !retry_due;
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
      new_req.inline_imm = db.inline_imm;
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

  // Pick stage and group stage input
  logic pick_valid;
  logic [TAG_W-1:0] pick_tag;
  logic [TAG_W-1:0] g1_tag;

  // An answer that finds the queue empty and the pick stage free goes straight in
  assign pick_advance = !g1_valid || g2_go;
  assign ready_pop = ready_valid && (!pick_valid || pick_advance);
  assign ready_bypass = lk.resp_valid && !ready_valid && (!pick_valid || pick_advance);
  assign pick_read = ready_pop || ready_bypass;
  assign pick_read_idx = ready_bypass ? lk.resp_idx : resp_idx[ready_tag];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
      pick_tag   <= '0;
      pick_idx   <= '0;
    end else if (!pick_valid || pick_advance) begin
      pick_valid <= ready_valid || ready_bypass;
      pick_tag   <= ready_bypass ? lk.resp_tag : ready_tag;
      pick_idx   <= pick_read_idx;
    end
  end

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
    end else if (pick_advance) begin
      g1_valid <= pick_valid;
      g1_tag <= pick_tag;
      g1_req <= req_table[pick_tag];
      g1_status <= resp_status[pick_tag];
      g1_idx <= pick_idx;
      g1_peer <= resp_ro[pick_tag].peer_node;
      g1_log2 <= (resp_ro[pick_tag].sq_log2 > 5'd16) ? 5'd16 : resp_ro[pick_tag].sq_log2;
      g1_page <= resp_ro[pick_tag].sq_base[11:6];
      g1_quantum <= (resp_ro[pick_tag].quantum == '0) ? 9'd64 : {1'b0, resp_ro[pick_tag].quantum};
    end
  end

  logic retry_push;
  // Queue levels and in_ready of queues that cannot overflow are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic retry_in_ready;
  logic [TAG_W:0] retry_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign retry_push = g2_go && g2_retry;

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

  logic tag_done;
  logic done_doorbell;
  logic done_shared;

  assign tag_done = g2_go && !g2_retry;
  assign done_doorbell = tag_done && (g1_req.kind == REQ_DOORBELL);
  assign done_shared = tag_done && (g1_req.kind != REQ_VISIT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      doorbell_held <= '0;
      shared_held   <= '0;
    end else begin
      doorbell_held <= doorbell_held + (TAG_W + 1)'(load_db) - (TAG_W + 1)'(done_doorbell);
      shared_held <= shared_held + (TAG_W + 1)'(load_db || load_promote) -
          (TAG_W + 1)'(done_shared);
    end
  end

  // Tags, lookup register and waiting sources
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_busy <= '0;
      lk_valid_q <= 1'b0;
      lk_tag_q <= '0;
      promote_q_valid <= 1'b0;
      promote_q <= '0;
    end else begin
      if (load_new) tag_busy[free_tag] <= 1'b1;
      if (g2_go && !g2_retry) tag_busy[g1_tag] <= 1'b0;

      if (can_load) begin
        lk_valid_q <= load_new || load_retry;
        lk_tag_q   <= load_retry ? retry_tag : free_tag;
      end

      if (promote_push) begin
        promote_q_valid <= 1'b1;
        promote_q <= promote_req;
      end else if (load_promote) begin
        promote_q_valid <= 1'b0;
      end
    end
  end

  assign promote_waiting = promote_q_valid;
  assign g1_ro = resp_ro[g1_tag];

endmodule
