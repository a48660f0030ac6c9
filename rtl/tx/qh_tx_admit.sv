// Admission requests of the qh_tx intake. One request can be loaded per cycle, either the next
// packet of the walk pick or the first packet of a message in the cycle of its start answer. The
// requests wait in a FIFO for their answers, which come back in request order, and every request
// holds a promised slot until it is answered.
module qh_tx_admit
  import qh_pkg::*;
  import qh_tx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic running,

    // Next packet of the picked walking entry
    input logic                       walk_valid,
    input qh_tx_msg_t                 walk_msg,
    input logic       [    MSG_W-1:0] walk_entry,
    input logic       [          1:0] walk_gen,
    input logic       [    PSN_W-1:0] walk_psn,
    input logic       [    PSN_W-1:0] walk_first,
    input logic       [         15:0] walk_left,
    input logic       [MSG_LEN_W-1:0] walk_offset,

    // First packet of the message answered in this cycle
    input logic                   direct_valid,
    input qh_tx_msg_t             direct_msg,
    input logic       [MSG_W-1:0] direct_entry,
    input logic       [      1:0] direct_gen,
    input logic       [PSN_W-1:0] direct_psn,

    // Room in the slot table
    input  logic [   SLOT_W:0] slot_free_count,
    output logic               load,
    output logic [ADM_CNT_W-1:0] count,

    // qh_rel
    output logic                 adm_valid,
    input  logic                 adm_ready,
    output logic [CTX_IDX_W-1:0] adm_idx,
    output logic [    PSN_W-1:0] adm_psn,
    input  logic                 adm_resp_valid,
    output qh_tx_adm_t           answer
);

  qh_tx_adm_t adm_req;
  qh_tx_adm_t adm_next;
  qh_tx_adm_t adm_walk;
  qh_tx_adm_t adm_direct;

  // Request for the packet of an entry at the given PSN, packet count and offset. The message
  // fields that only its start needs go unused.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic qh_tx_adm_t admission(input qh_tx_msg_t m, input logic [MSG_W-1:0] entry,
                                           input logic [1:0] entry_gen,
                                           input logic [PSN_W-1:0] psn,
                                           input logic [PSN_W-1:0] first, input logic [15:0] left,
                                           input logic [MSG_LEN_W-1:0] offset);
    qh_tx_adm_t req;
    logic [MSG_LEN_W-1:0] remaining;
    logic [MSG_LEN_W-1:0] payload;
    remaining = m.length - offset;
    payload = MSG_LEN_W'(1) << m.payload_log2;
    req = '0;
    req.entry = entry;
    req.gen = entry_gen;
    req.left = left;
    req.offset = offset;
    req.pkt.opcode = m.opcode;
    req.pkt.operands = m.operands;
    req.pkt.operand = m.operand;
    req.pkt.notify = (m.opcode == WQE_WRITE_NOTIFY);
    req.pkt.send = m.send;
    req.pkt.first = (psn == first);
    req.pkt.last = (left == 16'd1);
    req.pkt.psn = psn;
    req.pkt.first_psn = first;
    req.pkt.len = (remaining > payload) ? PLEN_W'(payload) : PLEN_W'(remaining);
    if (m.operands) begin
      req.pkt.len = (m.opcode == WQE_READ) ? PLEN_W'(READ_REQ_BYTES) : PLEN_W'(ATOMIC_REQ_BYTES);
    end
    req.pkt.rkey = m.rkey;
    req.pkt.roffset = m.roffset + ROFF_W'(offset);
    req.pkt.imm = m.imm;
    req.pkt.idx = m.idx;
    req.pkt.conn = m.conn;
    req.pkt.peer_node = m.peer_node;
    req.pkt.peer_conn = m.peer_conn;
    req.pkt.sprayed = m.sprayed;
    req.pkt.path = m.path;
    req.pkt.lkey = m.lkey;
    req.pkt.pd = m.pd;
    req.pkt.loffset = m.loffset + ROFF_W'(offset);
    req.pkt.is_inline = m.is_inline;
    req.pkt.inline_addr = m.inline_addr;
    req.pkt.from_window = m.from_window;
    req.pkt.window = m.window;
    req.pkt.pace_gap = m.pace_gap;
    return req;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign adm_walk = admission(walk_msg, walk_entry, walk_gen, walk_psn, walk_first, walk_left,
                              walk_offset);
  assign adm_direct = admission(direct_msg, direct_entry, direct_gen, direct_psn, direct_psn,
                                direct_msg.npkts, '0);

  // Load, with a slot promised to every request between load and answer. One more slot is kept
  // back for a resend or response that may fill in the same cycle, whether or not one does,
  // because that fill is decided late in the cycle.
  assign load = (walk_valid || direct_valid) && (!adm_valid || adm_ready) && running &&
      (count < ADM_CNT_W'(ADM_DEPTH)) && ((SLOT_W + 1)'(count) + 1'b1 < slot_free_count);
  assign adm_next = direct_valid ? adm_direct : adm_walk;

  always_ff @(posedge clk) begin
    if (!rst_n) adm_valid <= 1'b0;
    else if (load) adm_valid <= 1'b1;
    else if (adm_ready) adm_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (load) adm_req <= adm_next;
  end

  assign adm_idx = adm_req.pkt.idx;
  assign adm_psn = adm_req.pkt.psn;

  always_ff @(posedge clk) begin
    if (!rst_n) count <= '0;
    else count <= count + ADM_CNT_W'(load) - ADM_CNT_W'(adm_resp_valid);
  end

  // Requests waiting for their answers. The FIFO is bounded by count, and every answer has its
  // request here, so its flags go unread.
  /* verilator lint_off UNUSEDSIGNAL */
  logic answer_valid;
  logic [ADM_CNT_W-1:0] answer_level;
  logic answer_room;
  /* verilator lint_on UNUSEDSIGNAL */

  qh_fifo #(
      .WIDTH($bits(qh_tx_adm_t)),
      .DEPTH(ADM_DEPTH)
  ) u_answer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (adm_valid && adm_ready),
      .in_ready (answer_room),
      .in_data  (adm_req),
      .out_valid(answer_valid),
      .out_ready(adm_resp_valid),
      .out_data (answer),
      .count    (answer_level)
  );

endmodule
