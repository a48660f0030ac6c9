// Short and long pin counts of every entry. The six pin ports are registered once and applied
// together with the one change that the decision stage makes in the same cycle.
module qh_ctx_pins
  import qh_pkg::*;
#(
    parameter int unsigned SHORT_PIN_W = 10,
    parameter int unsigned LONG_PIN_W  = 8
) (
    input logic clk,
    input logic rst_n,

    qh_ctx_pin_if.ctx pin_sq,
    qh_ctx_pin_if.ctx pin_tx,
    qh_ctx_pin_if.ctx pin_rx,
    qh_ctx_pin_if.ctx pin_reseq,
    qh_ctx_pin_if.ctx pin_rel,
    qh_ctx_pin_if.ctx pin_resp,

    input logic                 own_valid,
    input logic                 own_up,
    input logic                 own_long,
    input logic [CTX_IDX_W-1:0] own_idx,

    output logic [CTX_ENTRIES-1:0][SHORT_PIN_W-1:0] short_pins,
    output logic [CTX_ENTRIES-1:0][ LONG_PIN_W-1:0] long_pins
);

  localparam int unsigned PIN_PORTS = 6;

  logic [PIN_PORTS-1:0] pin_q_valid;
  logic [PIN_PORTS-1:0] pin_q_acquire;
  logic [PIN_PORTS-1:0] pin_q_long;
  logic [PIN_PORTS-1:0][CTX_IDX_W-1:0] pin_q_idx;
  logic [CTX_ENTRIES-1:0][2:0] short_up;
  logic [CTX_ENTRIES-1:0][2:0] short_down;
  logic [CTX_ENTRIES-1:0][2:0] long_up;
  logic [CTX_ENTRIES-1:0][2:0] long_down;

  // Pin ports are registered once. A late release only makes an entry look pinned for longer,
  // and an acquire is legal only on an entry that is already pinned.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pin_q_valid <= '0;
      pin_q_acquire <= '0;
      pin_q_long <= '0;
      pin_q_idx <= '0;
    end else begin
      pin_q_valid <= {
        pin_resp.valid, pin_rel.valid, pin_reseq.valid, pin_rx.valid, pin_tx.valid, pin_sq.valid
      };
      pin_q_acquire <= {
        pin_resp.acquire,
        pin_rel.acquire,
        pin_reseq.acquire,
        pin_rx.acquire,
        pin_tx.acquire,
        pin_sq.acquire
      };
      pin_q_long <= {
        pin_resp.is_long,
        pin_rel.is_long,
        pin_reseq.is_long,
        pin_rx.is_long,
        pin_tx.is_long,
        pin_sq.is_long
      };
      pin_q_idx <= {pin_resp.idx, pin_rel.idx, pin_reseq.idx, pin_rx.idx, pin_tx.idx, pin_sq.idx};
    end
  end

  always_comb begin
    for (int e = 0; e < CTX_ENTRIES; e++) begin
      short_up[e] = '0;
      short_down[e] = '0;
      long_up[e] = '0;
      long_down[e] = '0;
      for (int p = 0; p < PIN_PORTS; p++) begin
        if (pin_q_valid[p] && (pin_q_idx[p] == CTX_IDX_W'(e))) begin
          if (pin_q_long[p]) begin
            if (pin_q_acquire[p]) long_up[e] = long_up[e] + 3'd1;
            else long_down[e] = long_down[e] + 3'd1;
          end else begin
            if (pin_q_acquire[p]) short_up[e] = short_up[e] + 3'd1;
            else short_down[e] = short_down[e] + 3'd1;
          end
        end
      end
      if (own_valid && (own_idx == CTX_IDX_W'(e))) begin
        if (own_long) begin
          if (own_up) long_up[e] = long_up[e] + 3'd1;
          else long_down[e] = long_down[e] + 3'd1;
        end else begin
          if (own_up) short_up[e] = short_up[e] + 3'd1;
          else short_down[e] = short_down[e] + 3'd1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      short_pins <= '0;
      long_pins  <= '0;
    end else begin
      for (int e = 0; e < CTX_ENTRIES; e++) begin
        short_pins[e] <= short_pins[e] + SHORT_PIN_W'(short_up[e]) - SHORT_PIN_W'(short_down[e]);
        long_pins[e]  <= long_pins[e] + LONG_PIN_W'(long_up[e]) - LONG_PIN_W'(long_down[e]);
      end
    end
  end

endmodule
