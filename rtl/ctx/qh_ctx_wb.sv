// Writeback of dirty victims. We read the ro group from our own RAM and the other groups from
// their owners through one gather step of the lookup pipeline, then write the 128 bytes as one
// 2-beat burst. The miss slot waits for the B response itself, so the engine takes the next victim
// as soon as the last beat has left.
module qh_ctx_wb
  import qh_pkg::*;
#(
    parameter int unsigned SLOT_W = 3
) (
    input logic              clk,
    input logic              rst_n,
    input logic [AXI_AW-1:0] ctx_base,

    input logic              push_valid,
    input logic [SLOT_W-1:0] push_slot,

    input logic [CTX_MISS_SLOTS-1:0][CTX_IDX_W-1:0] slot_idx,
    input logic [CTX_MISS_SLOTS-1:0][   CONN_W-1:0] slot_victim_conn,

    output logic                        gather_req,
    output logic        [CTX_IDX_W-1:0] gather_req_idx,
    input  logic                        gather_grant,
    input  logic                        gather_issue,
    input  logic                        ro_valid,
    input  qh_ctx_ro_t                  ro_data,
    input  qh_ctx_sq_t                  gather_sq,
    input  qh_ctx_snd_t                 gather_snd,
    input  qh_ctx_rcv_t                 gather_rcv,
    input  qh_ctx_win_t                 gather_win,
    input  qh_ctx_rsp_t                 gather_rsp,

    qh_axi_wr_if.client wr,

    output logic              gathered_valid,
    output logic [SLOT_W-1:0] gathered_slot,
    output logic              done_valid,
    output logic [SLOT_W-1:0] done_slot,
    output logic              written
);

  localparam logic [AXI_LENW-1:0] REC_LEN = AXI_LENW'(CTX_REC_BYTES / AXI_BEAT_BYTES - 1);
  localparam int unsigned REC_SHIFT = $clog2(CTX_REC_BYTES);
  localparam int unsigned QUEUE_CW = $clog2(CTX_MISS_SLOTS + 1);

  typedef enum logic [1:0] {
    WB_IDLE    = 2'd0,
    WB_COLLECT = 2'd1,
    WB_ADDR    = 2'd2,
    WB_DATA    = 2'd3
  } wb_state_e;

  wb_state_e state;
  logic [SLOT_W-1:0] slot;
  logic beat;
  logic [CTX_GATHER_LAT-1:0] gather_pipe;
  qh_ctx_rec_t record;

  // Victims in allocation order
  logic queue_valid;
  logic [SLOT_W-1:0] queue_slot;

  // At most one victim per miss slot is queued, so the queue never refuses
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_ready;
  logic [QUEUE_CW-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  qh_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(CTX_MISS_SLOTS)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_ready (queue_ready),
      .in_data  (push_slot),
      .out_valid(queue_valid),
      .out_ready(gather_grant),
      .out_data (queue_slot),
      .count    (queue_count)
  );

  assign gather_req = (state == WB_IDLE) && queue_valid;
  assign gather_req_idx = slot_idx[queue_slot];
  assign gathered_valid = (state == WB_COLLECT) && gather_pipe[CTX_GATHER_LAT-1];
  assign gathered_slot = slot;

  // Owners answer exactly CTX_GATHER_LAT cycles after gather_valid
  always_ff @(posedge clk) begin
    if (!rst_n) gather_pipe <= '0;
    else gather_pipe <= {gather_pipe[CTX_GATHER_LAT-2:0], gather_issue};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= WB_IDLE;
      slot <= '0;
      beat <= 1'b0;
      wr.aw_addr <= '0;
    end else begin
      case (state)
        WB_IDLE: begin
          if (gather_grant) begin
            slot  <= queue_slot;
            state <= WB_COLLECT;
          end
        end
        WB_COLLECT: begin
          if (gather_pipe[CTX_GATHER_LAT-1]) begin
            wr.aw_addr <= ctx_base + (AXI_AW'(slot_victim_conn[slot]) << REC_SHIFT);
            state <= WB_ADDR;
          end
        end
        WB_ADDR: begin
          if (wr.aw_ready) begin
            beat  <= 1'b0;
            state <= WB_DATA;
          end
        end
        default: begin
          if (wr.w_ready) begin
            beat <= 1'b1;
            if (beat) state <= WB_IDLE;
          end
        end
      endcase
    end
  end

  // Record assembly
  always_ff @(posedge clk) begin
    if (ro_valid) record.ro <= ro_data;
    if ((state == WB_COLLECT) && gather_pipe[CTX_GATHER_LAT-1]) begin
      record.sq  <= gather_sq;
      record.snd <= gather_snd;
      record.rcv <= gather_rcv;
      record.rsp <= gather_rsp;
      record.win <= gather_win;
    end
  end

  assign wr.aw_valid = (state == WB_ADDR);
  assign wr.aw_len = REC_LEN;
  assign wr.aw_tag = CLIENT_TAG_W'(slot);
  assign wr.w_valid = (state == WB_DATA);
  assign wr.w_data = beat ? record[CTX_REC_W-1:AXI_DW] : record[AXI_DW-1:0];
  assign wr.w_strb = '1;
  assign wr.w_last = beat;

  assign done_valid = wr.b_valid;
  assign done_slot = wr.b_tag[SLOT_W-1:0];
  assign written = wr.aw_valid && wr.aw_ready;

endmodule
