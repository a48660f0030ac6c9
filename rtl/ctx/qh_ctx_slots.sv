// Miss slots of the context cache with their waiters. A slot is taken by an allocation, joined by
// later lookups of the line it fills, and released once it is filled, its writeback is done and
// every waiter has been answered.
module qh_ctx_slots
  import qh_pkg::*;
#(
    parameter int unsigned SLOT_W = 3,
    parameter int unsigned WAITER_W = 5,
    localparam int unsigned WAITERS = 1 << WAITER_W
) (
    input logic clk,
    input logic rst_n,

    // Lookup in the decision stage
    input  logic [  CONN_W-1:0] s1_conn,
    input  logic [WAITER_W-1:0] s1_waiter,
    input  logic                s1_long,
    output logic                fill_match,
    output logic                join_room,
    output logic [CTX_IDX_W-1:0] join_idx,
    output logic                wb_any,
    output logic                free_any,
    output logic [  SLOT_W-1:0] free_slot,

    input logic                 do_alloc,
    input logic                 do_join,
    input logic                 alloc_dirty,
    input logic [CTX_IDX_W-1:0] alloc_idx,
    input logic [   CONN_W-1:0] alloc_victim_conn,

    // Waiter to answer
    output logic                   answer_req,
    output logic [   WAITER_W-1:0] answer_waiter,
    output logic                   answer_long,
    output logic [  CTX_IDX_W-1:0] answer_idx,
    output qh_ctx_status_e         answer_status,
    input  logic                   grant_answer,

    // Helpers
    input  logic              gathered_valid,
    input  logic [SLOT_W-1:0] gathered_slot,
    input  logic              wb_done_valid,
    input  logic [SLOT_W-1:0] wb_done_slot,
    output logic              fetch_valid,
    input  logic              fetch_ready,
    output logic [SLOT_W-1:0] fetch_slot,
    input  logic              done_valid,
    input  logic [SLOT_W-1:0] done_slot,
    input  qh_ctx_status_e    done_status,
    output logic [CTX_IDX_W-1:0] done_idx,

    output logic [CTX_MISS_SLOTS-1:0]                slot_busy,
    output logic [CTX_MISS_SLOTS-1:0]                slot_need_gather,
    output logic [CTX_MISS_SLOTS-1:0]                slot_wb_open,
    output logic [CTX_MISS_SLOTS-1:0][   CONN_W-1:0] slot_conn,
    output logic [CTX_MISS_SLOTS-1:0][   CONN_W-1:0] slot_victim_conn,
    output logic [CTX_MISS_SLOTS-1:0][CTX_IDX_W-1:0] slot_idx
);

  logic [CTX_MISS_SLOTS-1:0] slot_dep_valid;
  logic [CTX_MISS_SLOTS-1:0] slot_fetch_sent;
  logic [CTX_MISS_SLOTS-1:0] slot_filled;
  logic [CTX_MISS_SLOTS-1:0][SLOT_W-1:0] slot_dep;
  qh_ctx_status_e [CTX_MISS_SLOTS-1:0] slot_status;
  logic [CTX_MISS_SLOTS-1:0][WAITERS-1:0] waiter_valid;
  logic [CTX_MISS_SLOTS-1:0][WAITERS-1:0] waiter_long;

  logic [CTX_MISS_SLOTS-1:0] fill_hit;
  logic [CTX_MISS_SLOTS-1:0] wb_hit;
  logic [SLOT_W-1:0] join_slot;
  logic [SLOT_W-1:0] wb_slot;
  logic [SLOT_W-1:0] answer_slot;
  logic [WAITERS-1:0] answer_waiting;
  logic [CTX_MISS_SLOTS-1:0] slot_release;

  // Slots matching the connection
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
  assign join_room = !waiter_valid[join_slot][s1_waiter];
  assign join_idx = slot_idx[join_slot];

  // Waiter to answer: the lowest filled slot with a waiter, then its lowest waiter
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

  assign answer_long = waiter_long[answer_slot][answer_waiter];
  assign answer_idx = slot_idx[answer_slot];
  assign answer_status = slot_status[answer_slot];
  assign done_idx = slot_idx[done_slot];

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
        slot_need_gather[free_slot] <= alloc_dirty;
        slot_wb_open[free_slot] <= alloc_dirty;
        slot_dep_valid[free_slot] <= wb_any;
        slot_dep[free_slot] <= wb_slot;
        slot_fetch_sent[free_slot] <= 1'b0;
        slot_filled[free_slot] <= 1'b0;
        slot_conn[free_slot] <= s1_conn;
        slot_victim_conn[free_slot] <= alloc_victim_conn;
        slot_idx[free_slot] <= alloc_idx;
        waiter_valid[free_slot] <= WAITERS'(1) << s1_waiter;
        waiter_long[free_slot][s1_waiter] <= s1_long;
      end

      if (do_join) begin
        waiter_valid[join_slot][s1_waiter] <= 1'b1;
        waiter_long[join_slot][s1_waiter]  <= s1_long;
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

endmodule
