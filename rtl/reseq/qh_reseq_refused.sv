// PSNs refused for a busy context lookup, kept by connection number because such a refusal
// leaves no entry behind. The chain check asks whether a missing predecessor is one of them, so
// that a busy refusal gets its one resend from the retry-later NAK and not a second one from a
// lost NAK. A busy NAK is only sent while two records are free, and a record is dropped when its
// PSN is checked new again or after three to four ticks of the 4,096-cycle age counter, long
// after the sender's backoff.
module qh_reseq_refused
  import qh_pkg::*;
#(
    parameter int unsigned DEPTH  = 8,
    parameter int unsigned TICK_W = 12
) (
    input logic clk,
    input logic rst_n,

    // Busy NAK taken
    input  logic              add_valid,
    input  logic [CONN_W-1:0] add_conn,
    input  logic [ PSN_W-1:0] add_psn,
    input  logic              add_rsp,
    output logic              room,

    // Chain predecessor of a check in stage 1
    input  logic [CONN_W-1:0] query_conn,
    input  logic [ PSN_W-1:0] query_psn,
    input  logic              query_rsp,
    output logic              query_hit,

    // PSN marked new in stage 2
    input logic              done_valid,
    input logic [CONN_W-1:0] done_conn,
    input logic [ PSN_W-1:0] done_psn,
    input logic              done_rsp
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned AGE_MAX = 3;

  logic [ DEPTH-1:0]             valid;
  logic [ DEPTH-1:0][CONN_W-1:0] conn;
  logic [ DEPTH-1:0][ PSN_W-1:0] psn;
  logic [ DEPTH-1:0]             rsp;
  logic [ DEPTH-1:0][       1:0] age;
  logic [ DEPTH-1:0]             hit;
  logic [ DEPTH-1:0]             done_hit;
  logic [ DEPTH-1:0]             expired;
  logic [TICK_W-1:0]             tick_count;
  logic                          tick;
  logic [ PTR_W-1:0]             free_ptr;
  logic [   PTR_W:0]             free_count;

  // Matches
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      hit[i] = valid[i] && (conn[i] == query_conn) && (psn[i] == query_psn) &&
          (rsp[i] == query_rsp);
      done_hit[i] = done_valid && valid[i] && (conn[i] == done_conn) && (psn[i] == done_psn) &&
          (rsp[i] == done_rsp);
      expired[i] = tick && valid[i] && (age[i] == 2'(AGE_MAX));
    end
  end

  assign query_hit = |hit;

  // Free records
  always_comb begin
    free_ptr   = '0;
    free_count = '0;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (!valid[i]) begin
        free_ptr   = PTR_W'(i);
        free_count = free_count + 1'b1;
      end
    end
  end

  // Two free, because qh_rx pushes a cycle after it looked
  assign room = (free_count >= (PTR_W + 1)'(2));
  assign tick = (tick_count == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      age <= '0;
      tick_count <= '0;
    end else begin
      tick_count <= tick_count + 1'b1;
      for (int i = 0; i < DEPTH; i++) begin
        if (tick && valid[i]) age[i] <= age[i] + 1'b1;
      end
      valid <= valid & ~done_hit & ~expired;
      if (add_valid) begin
        valid[free_ptr] <= 1'b1;
        age[free_ptr]   <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (add_valid) begin
      conn[free_ptr] <= add_conn;
      psn[free_ptr]  <= add_psn;
      rsp[free_ptr]  <= add_rsp;
    end
  end

endmodule
