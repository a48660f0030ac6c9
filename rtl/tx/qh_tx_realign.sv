// Rotator stage of the payload path: one host beat becomes up to two byte-masked staging words
module qh_tx_realign
  import qh_pkg::*;
  import qh_tx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     beat_valid,
    input logic        [SLOT_W-1:0] beat_slot,
    input logic signed [      13:0] beat_base,
    input logic        [       6:0] beat_lo,
    input logic        [       6:0] beat_hi,
    input logic        [AXI_DW-1:0] beat_data,
    input logic                     beat_err,
    input logic                     beat_last,

    output logic              wr_valid,
    output logic [SLOT_W-1:0] wr_slot,
    output logic [PAIR_W-1:0] wr_even_pair,
    output logic [AXI_SW-1:0] wr_even_be,
    output logic [PAIR_W-1:0] wr_odd_pair,
    output logic [AXI_SW-1:0] wr_odd_be,
    output logic [AXI_DW-1:0] wr_data,

    // Burst finished, at the same time as its last write
    output logic              done_valid,
    output logic [SLOT_W-1:0] done_slot,
    output logic              done_err
);

  logic [5:0] shift;
  logic [WORD_W-1:0] low_word;
  logic [PAIR_W-1:0] high_pair;
  logic [2*AXI_DW-1:0] doubled;
  logic [AXI_DW-1:0] rotated;
  logic [7:0] window_lo;
  logic [7:0] window_hi;
  logic [2*AXI_SW-1:0] window;

  // Byte m of the rotated beat is packet byte 64*w0 + m when m >= shift, else 64*(w0+1) + m
  assign shift = beat_base[5:0];
  assign low_word = WORD_W'(beat_base >>> 6);
  assign high_pair = PAIR_W'((low_word + 1'b1) >> 1);
  assign doubled = {beat_data, beat_data};
  assign rotated = doubled[(7'd64-7'(shift))*8+:AXI_DW];
  assign window_lo = 8'(shift) + 8'(beat_lo);
  assign window_hi = 8'(shift) + 8'(beat_hi);

  always_comb begin
    for (int k = 0; k < 2 * AXI_SW; k++) begin
      window[k] = (8'(k) >= window_lo) && (8'(k) < window_hi);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_valid   <= 1'b0;
      done_valid <= 1'b0;
    end else begin
      wr_valid   <= beat_valid;
      done_valid <= beat_valid && beat_last;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      wr_slot   <= beat_slot;
      wr_data   <= rotated;
      done_slot <= beat_slot;
      done_err  <= beat_err;
      if (!beat_base[6]) begin
        wr_even_pair <= low_word[WORD_W-1:1];
        wr_even_be <= window[AXI_SW-1:0];
        wr_odd_pair <= high_pair;
        wr_odd_be <= window[2*AXI_SW-1:AXI_SW];
      end else begin
        wr_odd_pair <= low_word[WORD_W-1:1];
        wr_odd_be <= window[AXI_SW-1:0];
        wr_even_pair <= high_pair;
        wr_even_be <= window[2*AXI_SW-1:AXI_SW];
      end
    end
  end

endmodule
