// Response packet jobs from qh_resp. A job waits in one register until it can take a free packet
// slot that no admission request has been promised. When the intake also waits for a slot, the two
// take turns. Each job's end is reported back with its PSN when its packet starts on a path,
// which starts the responder's retry timer.
module qh_tx_rsp
  import qh_pkg::*;
  import qh_tx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic running,

    // Jobs
    input  logic        job_valid,
    output logic        job_ready,
    input  qh_rsp_job_t job,

    // Slot table
    input  logic       slot_ok,
    input  logic       intake_wait,
    input  logic       intake_load,
    output logic       emit_valid,
    output qh_tx_pkt_t emit_pkt,

    // End of a job, from the launch pipeline
    input  logic                   end_in_valid,
    input  logic [RSP_ENTRY_W-1:0] end_in_entry,
    input  logic                   end_in_failed,
    input  logic [      PSN_W-1:0] end_in_psn,
    input  logic                   end_in_retrans,
    output logic                   end_valid,
    output logic [RSP_ENTRY_W-1:0] end_entry,
    output logic                   end_failed,
    output logic [      PSN_W-1:0] end_psn,
    output logic                   end_retrans
);

  logic held;
  qh_rsp_job_t job_q;
  logic intake_turn;

  assign emit_valid = held && slot_ok && !(intake_turn && intake_wait);
  assign job_ready  = (!held || emit_valid) && running && rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
      intake_turn <= 1'b0;
    end else begin
      if (job_valid && job_ready) held <= 1'b1;
      else if (emit_valid) held <= 1'b0;

      if (emit_valid) intake_turn <= 1'b1;
      else if (intake_load || !intake_wait) intake_turn <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (job_valid && job_ready) job_q <= job;
  end

  // Packet built from the job
  always_comb begin
    emit_pkt = '0;
    emit_pkt.opcode = job_q.opcode;
    emit_pkt.response = 1'b1;
    emit_pkt.entry = job_q.entry;
    emit_pkt.nak = job_q.error;
    emit_pkt.retrans = job_q.retrans;
    emit_pkt.first = job_q.first;
    emit_pkt.last = job_q.last;
    emit_pkt.psn = job_q.psn;
    emit_pkt.first_psn = job_q.psn;
    emit_pkt.len = job_q.error ? '0 : job_q.len;
    emit_pkt.imm = {4'd0, job_q.error ? RSP_STATUS_ERROR : 4'd0, job_q.req_psn};
    emit_pkt.idx = job_q.idx;
    emit_pkt.conn = job_q.conn;
    emit_pkt.peer_node = job_q.peer_node;
    emit_pkt.peer_conn = job_q.peer_conn;
    emit_pkt.sprayed = job_q.sprayed;
    emit_pkt.path = job_q.path;
    emit_pkt.pd = job_q.pd;

    // The source is translated and read, and the requester's sink goes into the header
    emit_pkt.lkey = job_q.src_key;
    emit_pkt.loffset = job_q.src_offset;
    emit_pkt.rkey = job_q.lkey;
    emit_pkt.roffset = job_q.loffset;

    // An atomic response carries its result and reads nothing
    emit_pkt.operands = (job_q.opcode == OP_ATOMIC_RESP) && !job_q.error;
    emit_pkt.operand = OPERAND_W'(job_q.result);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) end_valid <= 1'b0;
    else end_valid <= end_in_valid;
  end

  always_ff @(posedge clk) begin
    if (end_in_valid) begin
      end_entry <= end_in_entry;
      end_failed <= end_in_failed;
      end_psn <= end_in_psn;
      end_retrans <= end_in_retrans;
    end
  end

endmodule
