// Record fetch for the miss slots. Each slot reads its record as one 2-beat burst. Beats of
// different slots may interleave, so beat 0 waits in a small RAM until beat 1 arrives, and the
// whole record is then broadcast to the owners two cycles after the last beat.
module qh_ctx_fetch
  import qh_pkg::*;
#(
    parameter int unsigned SLOT_W = 3
) (
    input logic              clk,
    input logic              rst_n,
    input logic [AXI_AW-1:0] ctx_base,

    input  logic              fetch_valid,
    output logic              fetch_ready,
    input  logic [SLOT_W-1:0] fetch_slot,
    input  logic [CONN_W-1:0] fetch_conn,

    input logic [CTX_MISS_SLOTS-1:0][CTX_IDX_W-1:0] slot_idx,
    input logic [CTX_MISS_SLOTS-1:0][   CONN_W-1:0] slot_conn,

    qh_axi_rd_if.client rd,

    output logic                           done_valid,
    output logic           [   SLOT_W-1:0] done_slot,
    output qh_ctx_status_e                 done_status,
    output logic                           fill_valid,
    output logic           [CTX_IDX_W-1:0] fill_idx,
    output logic           [   CONN_W-1:0] fill_conn,
    output qh_ctx_rec_t                    fill_rec
);

  localparam logic [AXI_LENW-1:0] REC_LEN = AXI_LENW'(CTX_REC_BYTES / AXI_BEAT_BYTES - 1);
  localparam int unsigned REC_SHIFT = $clog2(CTX_REC_BYTES);

  // Read address
  assign fetch_ready = !rd.ar_valid || rd.ar_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd.ar_valid <= 1'b0;
      rd.ar_addr  <= '0;
      rd.ar_len   <= '0;
      rd.ar_tag   <= '0;
    end else if (fetch_ready) begin
      rd.ar_valid <= fetch_valid;
      if (fetch_valid) begin
        rd.ar_addr <= ctx_base + (AXI_AW'(fetch_conn) << REC_SHIFT);
        rd.ar_len  <= REC_LEN;
        rd.ar_tag  <= CLIENT_TAG_W'(fetch_slot);
      end
    end
  end

  // Beat 0 parking
  logic [SLOT_W-1:0] r_slot;
  logic [CTX_MISS_SLOTS-1:0] low_error;
  logic [AXI_DW-1:0] low_data;
  logic high_valid;
  logic high_error;
  logic [SLOT_W-1:0] high_slot;
  logic [AXI_DW-1:0] high_data;
  qh_ctx_rec_t record;

  assign r_slot = rd.r_tag[SLOT_W-1:0];

  qh_ram_1r1w #(
      .WIDTH(AXI_DW),
      .DEPTH(CTX_MISS_SLOTS)
  ) u_low (
      .clk    (clk),
      .rd_en  (rd.r_valid && rd.r_last),
      .rd_addr(r_slot),
      .rd_data(low_data),
      .wr_en  (rd.r_valid && !rd.r_last),
      .wr_addr(r_slot),
      .wr_data(rd.r_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_error  <= '0;
      high_valid <= 1'b0;
      high_error <= 1'b0;
      high_slot  <= '0;
    end else begin
      if (rd.r_valid && !rd.r_last) low_error[r_slot] <= rd.r_resp[1];
      high_valid <= rd.r_valid && rd.r_last;
      high_error <= rd.r_resp[1] || low_error[r_slot];
      high_slot  <= r_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (rd.r_valid && rd.r_last) high_data <= rd.r_data;
  end

  assign record = {high_data, low_data};

  // Broadcast
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      done_slot <= '0;
      done_status <= CTX_HIT;
      fill_valid <= 1'b0;
      fill_idx <= '0;
      fill_conn <= '0;
    end else begin
      done_valid <= high_valid;
      done_slot <= high_slot;
      done_status <= high_error ? CTX_ERROR : record.ro.valid ? CTX_HIT : CTX_INVALID;
      fill_valid <= high_valid && !high_error && record.ro.valid;
      fill_idx <= slot_idx[high_slot];
      fill_conn <= slot_conn[high_slot];
    end
  end

  always_ff @(posedge clk) begin
    if (high_valid) fill_rec <= record;
  end

endmodule
