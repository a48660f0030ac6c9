// Send-queue completions pick up wr_id and length from their WQE on the way into qh_cq. Every
// entry from qh_rel takes a slot of a 16-entry in-order buffer and reads the 64-byte WQE line at
// sq_base + (wqe_index mod ring size) * 64, with sq_base and sq_log2 taken from a table per cache
// entry that each work item writes as it passes to qh_tx. Entries leave in arrival order once
// their read is back, so up to 16 reads are in flight.
module qh_cq_wqe
  import qh_pkg::*;
#(
    parameter int unsigned DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    qh_work_if.monitor  work,
    qh_cqe_if.cq_unit   in,
    qh_cqe_if.producer  out,
    qh_axi_rd_if.client rd
);

  localparam int unsigned SLOT_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned LINE_W = AXI_AW - 6;
  localparam int unsigned MAX_SQ_LOG2 = 16;

  typedef struct packed {
    logic [CONN_W-1:0] conn;
    logic [LINE_W-1:0] line;
    logic [4:0]        log2;
  } note_t;

  typedef struct packed {
    logic [CQ_W-1:0]      cq;
    logic [CONN_W-1:0]    conn;
    logic [7:0]           opcode;
    logic [7:0]           status;
    logic [WQE_IDX_W-1:0] wqe_index;
  } record_t;

  // Send queue of every cache entry, as the last work item of the entry saw it
  note_t note_wr;
  note_t note_rd;

  assign note_wr.conn = work.item.conn;
  assign note_wr.line = work.item.ro.sq_base[AXI_AW-1:6];
  assign note_wr.log2 = (work.item.ro.sq_log2 > 5'(MAX_SQ_LOG2)) ? 5'(MAX_SQ_LOG2) :
      work.item.ro.sq_log2;

  // Buffer
  record_t record[DEPTH];
  logic [DEPTH-1:0][63:0] wr_id;
  logic [DEPTH-1:0][31:0] length;
  logic [DEPTH-1:0] done;
  logic [DEPTH-1:0] failed;
  logic [SLOT_W-1:0] head;
  logic [SLOT_W-1:0] tail;
  logic [COUNT_W-1:0] count;

  // Intake, note read
  logic take;
  logic s1_valid;
  logic s1_move;
  logic [SLOT_W-1:0] s1_slot;
  logic [CONN_W-1:0] s1_conn;
  logic [WQE_IDX_W-1:0] s1_index;

  // Address
  logic s2_valid;
  logic s2_move;
  logic s2_found;
  logic [SLOT_W-1:0] s2_slot;
  logic [LINE_W-1:0] s2_line;

  // Completion
  logic pop;
  logic [SLOT_W-1:0] r_slot;

  // Only wr_id and length are taken from the WQE
  /* verilator lint_off UNUSEDSIGNAL */
  qh_wqe_t r_wqe;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in.ready = (count != COUNT_W'(DEPTH)) && (!s1_valid || s1_move);
  assign take = in.valid && in.ready;

  qh_ram_1r1w #(
      .WIDTH($bits(note_t)),
      .DEPTH(CTX_ENTRIES)
  ) u_notes (
      .clk    (clk),
      .rd_en  (take),
      .rd_addr(in.ctx_idx),
      .rd_data(note_rd),
      .wr_en  (work.valid && work.ready),
      .wr_addr(work.item.idx),
      .wr_data(note_wr)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else begin
      if (take) s1_valid <= 1'b1;
      else if (s1_move) s1_valid <= 1'b0;
      if (s1_move) s2_valid <= 1'b1;
      else if (s2_move) s2_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      s1_slot  <= tail;
      s1_conn  <= in.cqe.conn;
      s1_index <= in.cqe.wqe_index;
    end
  end

  // Address stage. An entry given to another connection since the completion's messages ran has
  // lost the send queue, so the WQE is not read.
  assign s1_move = s1_valid && (!s2_valid || s2_move);

  always_ff @(posedge clk) begin
    if (s1_move) begin
      logic [LINE_W-1:0] offset;
      offset = LINE_W'(s1_index & WQE_IDX_W'((32'd1 << note_rd.log2) - 1));
      s2_slot  <= s1_slot;
      s2_found <= (note_rd.conn == s1_conn);
      s2_line  <= note_rd.line + offset;
    end
  end

  assign rd.ar_valid = s2_valid && s2_found;
  assign rd.ar_addr = {s2_line, 6'd0};
  assign rd.ar_len = '0;
  assign rd.ar_tag = CLIENT_TAG_W'(s2_slot);
  assign s2_move = s2_valid && (!s2_found || rd.ar_ready);

  // Read data fills the slot named by the tag
  assign r_slot = rd.r_tag[SLOT_W-1:0];
  assign r_wqe = qh_wqe_t'(rd.r_data);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
      done  <= '0;
    end else begin
      if (take) begin
        tail <= tail + 1'b1;
        done[tail] <= 1'b0;
      end
      if (pop) head <= head + 1'b1;
      count <= count + COUNT_W'(take) - COUNT_W'(pop);
      if (s2_move && !s2_found) done[s2_slot] <= 1'b1;
      if (rd.r_valid) done[r_slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      record[tail] <= record_t'({
        in.cq, in.cqe.conn, in.cqe.opcode, in.cqe.status, in.cqe.wqe_index
      });
      wr_id[tail] <= '0;
      length[tail] <= '0;
      failed[tail] <= 1'b0;
    end
    if (rd.r_valid) begin
      wr_id[r_slot]  <= rd.r_resp[1] ? '0 : r_wqe.wr_id;
      length[r_slot] <= rd.r_resp[1] ? '0 : 32'(r_wqe.length);
      failed[r_slot] <= rd.r_resp[1];
    end
  end

  // Completions leave in arrival order
  assign out.valid = (count != '0) && done[head];
  assign pop = out.valid && out.ready;
  assign out.cq = record[head].cq;
  assign out.ctx_idx = '0;

  always_comb begin
    out.cqe = '0;
    out.cqe.wr_id = wr_id[head];
    out.cqe.conn = record[head].conn;
    out.cqe.opcode = record[head].opcode;
    out.cqe.status = record[head].status;
    out.cqe.length = length[head];
    out.cqe.wqe_index = record[head].wqe_index;
    // A failed WQE read turns a good completion into a host error
    if (failed[head] && (record[head].status == 8'(CQE_OK))) out.cqe.status = 8'(CQE_HOST_ERROR);
  end

  // Only the send queue of the work item is kept; the CQE fields filled here arrive as zero
  logic unused_inputs;
  assign unused_inputs = ^{work.item, in.cqe, rd.r_last, rd.r_tag};

endmodule
