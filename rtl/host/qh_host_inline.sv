// Inline windows: eight 64-byte buffers written by software and read whole by qh_tx
module qh_host_inline
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Software writes
    input logic                wr_valid,
    input logic [INLINE_W-1:0] wr_window,
    input logic [         3:0] wr_word,
    input logic [         3:0] wr_strb,
    input logic [        31:0] wr_data,
    input logic                len_valid,
    input logic [         6:0] len_data,

    // A doorbell claims its window until qh_tx releases it
    input  logic                     claim_valid,
    input  logic [INLINE_W-1:0]      claim_window,
    output logic [N_INLINE-1:0]      busy,
    output logic [N_INLINE-1:0][6:0] len,

    // Immediate of the send, kept like the length
    input  logic                      imm_valid,
    output logic [N_INLINE-1:0][31:0] imm,

    qh_inline_if.host inl
);

  logic [INLINE_BYTES*8-1:0] buffer[N_INLINE];

  // Data words, byte strobes honoured
  always_ff @(posedge clk) begin
    if (wr_valid) begin
      for (int unsigned b = 0; b < 4; b++) begin
        if (wr_strb[b]) buffer[wr_window][{wr_word, 2'(b)}*8+:8] <= wr_data[b*8+:8];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      len <= '0;
    end else if (len_valid) begin
      len[wr_window] <= len_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      imm <= '0;
    end else if (imm_valid) begin
      imm[wr_window] <= wr_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= '0;
    end else begin
      for (int unsigned w = 0; w < N_INLINE; w++) begin
        if (claim_valid && (claim_window == INLINE_W'(w))) busy[w] <= 1'b1;
        else if (inl.release_valid && (inl.release_window == INLINE_W'(w))) busy[w] <= 1'b0;
        else if (inl.drop_valid && (inl.drop_window == INLINE_W'(w))) busy[w] <= 1'b0;
      end
    end
  end

  // Read port
  always_ff @(posedge clk) begin
    if (inl.rd_valid) inl.rd_data <= buffer[inl.rd_window];
  end

endmodule
