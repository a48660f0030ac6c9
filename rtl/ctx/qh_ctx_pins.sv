// Short and long pin counts of every entry. The six pin ports are registered, and in a second
// stage the ports that name one entry are merged into their lowest port, which carries the net
// change of both counts. Each entry then selects at most one merged change and adds the change
// that the decision stage makes in the same cycle.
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

  // Net change of one count in a cycle, -7 to +7
  localparam int unsigned DELTA_W = 4;

  logic [PIN_PORTS-1:0] pin_q_valid;
  logic [PIN_PORTS-1:0] pin_q_acquire;
  logic [PIN_PORTS-1:0] pin_q_long;
  logic [PIN_PORTS-1:0][CTX_IDX_W-1:0] pin_q_idx;

  logic [PIN_PORTS-1:0] lead;
  logic [PIN_PORTS-1:0][DELTA_W-1:0] lead_short;
  logic [PIN_PORTS-1:0][DELTA_W-1:0] lead_long;

  logic [PIN_PORTS-1:0] merged_valid;
  logic [PIN_PORTS-1:0][CTX_IDX_W-1:0] merged_idx;
  logic [PIN_PORTS-1:0][DELTA_W-1:0] merged_short;
  logic [PIN_PORTS-1:0][DELTA_W-1:0] merged_long;

  logic [CTX_ENTRIES-1:0][DELTA_W-1:0] short_delta;
  logic [CTX_ENTRIES-1:0][DELTA_W-1:0] long_delta;

  // Pin ports are registered twice. A late release only makes an entry look pinned for longer,
  // and an acquire is legal only on an entry that is already pinned, so every port may lag the
  // decision stage as long as the ports keep their order among themselves.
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

  // Merge ports that name one entry
  always_comb begin
    for (int p = 0; p < PIN_PORTS; p++) begin
      lead[p] = pin_q_valid[p];
      lead_short[p] = '0;
      lead_long[p] = '0;
      for (int q = 0; q < PIN_PORTS; q++) begin
        if (pin_q_valid[q] && (pin_q_idx[q] == pin_q_idx[p])) begin
          if (q < p) lead[p] = 1'b0;
          if (pin_q_long[q]) lead_long[p] = pin_q_acquire[q] ? lead_long[p] + 1'b1 : lead_long[p] - 1'b1;
          else lead_short[p] = pin_q_acquire[q] ? lead_short[p] + 1'b1 : lead_short[p] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merged_valid <= '0;
      merged_idx <= '0;
      merged_short <= '0;
      merged_long <= '0;
    end else begin
      merged_valid <= lead;
      merged_idx <= pin_q_idx;
      merged_short <= lead_short;
      merged_long <= lead_long;
    end
  end

  // Per-entry change: at most one merged port, and the decision stage
  logic [DELTA_W-1:0] own_short;
  logic [DELTA_W-1:0] own_long_step;

  assign own_short = (own_valid && !own_long) ? (own_up ? DELTA_W'(1) : '1) : '0;
  assign own_long_step = (own_valid && own_long) ? (own_up ? DELTA_W'(1) : '1) : '0;

  always_comb begin
    for (int e = 0; e < CTX_ENTRIES; e++) begin
      logic [DELTA_W-1:0] port_short;
      logic [DELTA_W-1:0] port_long;
      port_short = '0;
      port_long = '0;
      for (int p = 0; p < PIN_PORTS; p++) begin
        if (merged_valid[p] && (merged_idx[p] == CTX_IDX_W'(e))) begin
          port_short = port_short | merged_short[p];
          port_long = port_long | merged_long[p];
        end
      end
      short_delta[e] = port_short + ((own_idx == CTX_IDX_W'(e)) ? own_short : '0);
      long_delta[e] = port_long + ((own_idx == CTX_IDX_W'(e)) ? own_long_step : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      short_pins <= '0;
      long_pins  <= '0;
    end else begin
      for (int e = 0; e < CTX_ENTRIES; e++) begin
        short_pins[e] <= short_pins[e] + {{(SHORT_PIN_W - DELTA_W) {short_delta[e][DELTA_W-1]}}, short_delta[e]};
        long_pins[e]  <= long_pins[e] + {{(LONG_PIN_W - DELTA_W) {long_delta[e][DELTA_W-1]}}, long_delta[e]};
      end
    end
  end

endmodule
