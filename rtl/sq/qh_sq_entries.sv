// Connection, hold and error flags, DRR debt and list slot of each context cache entry in qh_sq
module qh_sq_entries
  import qh_pkg::*;
  import qh_sq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Fills from the context cache
    input logic                 fill_valid,
    input logic [CTX_IDX_W-1:0] fill_idx,
    input logic [   CONN_W-1:0] fill_conn,

    // qh_rel events, which name only the connection
    input logic              block_valid,
    input logic [CONN_W-1:0] block_conn,
    input logic              unblock_valid,
    input logic [CONN_W-1:0] unblock_conn,
    input logic              error_valid,
    input logic [CONN_W-1:0] error_conn,

    // Group stage
    input  logic [CTX_IDX_W-1:0] stage_idx,
    output logic                 stage_blocked,
    output logic                 stage_error,
    output logic [   DEBT_W-1:0] stage_debt,
    input  logic                 debt_clear,
    input  logic                 fast_take,
    input  logic [   DEBT_W-1:0] fast_units,

    // Emission
    input  logic [CTX_IDX_W-1:0] emit_idx,
    output logic                 emit_error,
    output logic                 emit_blocked,
    input  logic                 debt_add,
    input  logic [   DEBT_W-1:0] debt_units,

    // Entry of a work item that qh_tx gives back
    input  logic [CTX_IDX_W-1:0] back_idx,
    output logic                 back_error,
    output logic                 back_blocked,

    // Connection of an entry being gathered
    input  logic [CTX_IDX_W-1:0] gather_idx,
    output logic [   CONN_W-1:0] gather_conn,

    // List slot of a listed connection, unknown after a fill until a visit names one
    input  logic              slot_write,
    input  logic [SLOT_W-1:0] slot_value,
    output logic              stage_slot_valid,
    output logic [SLOT_W-1:0] stage_slot
);

  logic [CTX_ENTRIES-1:0][CONN_W-1:0] entry_conn;
  logic [CTX_ENTRIES-1:0] entry_valid;
  logic [CTX_ENTRIES-1:0] entry_blocked;
  logic [CTX_ENTRIES-1:0] entry_error;
  logic [CTX_ENTRIES-1:0][DEBT_W-1:0] entry_debt;
  logic [CTX_ENTRIES-1:0] entry_slot_valid;
  logic [CTX_ENTRIES-1:0][SLOT_W-1:0] entry_slot;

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
  logic [DEBT_W:0] debt_sum;

  assign block_ways = block_valid ? ways_of(block_conn, entry_valid, entry_conn) : '0;
  assign unblock_ways = unblock_valid ? ways_of(unblock_conn, entry_valid, entry_conn) : '0;
  assign error_ways = error_valid ? ways_of(error_conn, entry_valid, entry_conn) : '0;

  assign stage_blocked = entry_blocked[stage_idx];
  assign stage_error = entry_error[stage_idx];
  assign stage_debt = entry_debt[stage_idx];
  assign emit_error = entry_error[emit_idx];
  assign emit_blocked = entry_blocked[emit_idx];
  assign back_error = entry_error[back_idx];
  assign back_blocked = entry_blocked[back_idx];
  assign debt_sum = {1'b0, entry_debt[emit_idx]} + {1'b0, debt_units};
  assign gather_conn = entry_conn[gather_idx];
  assign stage_slot_valid = entry_slot_valid[stage_idx];
  assign stage_slot = entry_slot[stage_idx];

  always_ff @(posedge clk) begin
    if (fill_valid) entry_conn[fill_idx] <= fill_conn;
    if (slot_write) entry_slot[stage_idx] <= slot_value;
  end


  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
      entry_blocked <= '0;
      entry_error <= '0;
      entry_debt <= '0;
      entry_slot_valid <= '0;
    end else begin
      for (int w = 0; w < CTX_WAYS; w++) begin
        if (block_ways[w]) entry_blocked[{block_conn[CTX_SET_W-1:0], CTX_WAY_W'(w)}] <= 1'b1;
        if (unblock_ways[w]) entry_blocked[{unblock_conn[CTX_SET_W-1:0], CTX_WAY_W'(w)}] <= 1'b0;
        if (error_ways[w]) entry_error[{error_conn[CTX_SET_W-1:0], CTX_WAY_W'(w)}] <= 1'b1;
      end

      // Debt, saturating
      if (debt_clear) entry_debt[stage_idx] <= '0;
      if (fast_take) begin
        if (entry_debt[stage_idx] == {DEBT_W{1'b1}}) entry_debt[stage_idx] <= {DEBT_W{1'b1}};
        else entry_debt[stage_idx] <= entry_debt[stage_idx] + fast_units;
      end
      if (debt_add) begin
        if (debt_clear && stage_idx == emit_idx) entry_debt[emit_idx] <= debt_units;
        else if (debt_sum[DEBT_W]) entry_debt[emit_idx] <= {DEBT_W{1'b1}};
        else entry_debt[emit_idx] <= debt_sum[DEBT_W-1:0];
      end

      if (slot_write) entry_slot_valid[stage_idx] <= 1'b1;

      // A fill starts the entry afresh
      if (fill_valid) begin
        entry_valid[fill_idx] <= 1'b1;
        entry_blocked[fill_idx] <= 1'b0;
        entry_error[fill_idx] <= 1'b0;
        entry_debt[fill_idx] <= '0;
        entry_slot_valid[fill_idx] <= 1'b0;
      end
    end
  end

endmodule
