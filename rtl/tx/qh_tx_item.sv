// Work item of qh_tx decoded into a message entry
module qh_tx_item
  import qh_pkg::*;
  import qh_tx_pkg::*;
(
    input  logic       [3:0] max_payload_log2,
    input  qh_work_t         work_item,
    output qh_tx_msg_t       item
);

  logic [3:0] item_log2;
  logic [MSG_LEN_W:0] item_npkts;
  logic item_op_ok;
  logic item_send;
  logic item_read;
  logic item_atomic;
  logic item_operands;
  logic item_invalid;
  logic [WQE_IDX_W-1:0] data_slot;
  logic [31:0] sq_mask;

  always_comb begin
    item_log2 = max_payload_log2;
    if (item_log2 < 4'd8) item_log2 = 4'd8;
    if (item_log2 > 4'd12) item_log2 = 4'd12;
  end

  // A read or atomic request is one packet whatever its length
  assign item_read = (work_item.wqe.opcode == WQE_READ);
  assign item_atomic = (work_item.wqe.opcode == WQE_FETCH_ADD) ||
      (work_item.wqe.opcode == WQE_CMP_SWAP);
  assign item_operands = item_read || item_atomic;
  assign item_npkts = ((work_item.wqe.length == '0) || item_operands) ? (MSG_LEN_W + 1)'(1) :
      (MSG_LEN_W + 1)'((work_item.wqe.length - 1'b1) >> item_log2) + 1'b1;
  assign item_op_ok = (work_item.wqe.opcode == WQE_WRITE) ||
      (work_item.wqe.opcode == WQE_WRITE_NOTIFY) || (work_item.wqe.opcode == WQE_SEND) ||
      item_operands;
  assign item_send = (work_item.wqe.opcode == WQE_SEND);
  assign item_invalid = !item_op_ok || (item_npkts > (MSG_LEN_W + 1)'(16'hFFFF)) ||
      (item_read && (work_item.wqe.length[MSG_LEN_W-1:RSP_LEN_W] != '0)) ||
      (item_send && (item_npkts > (MSG_LEN_W + 1)'(1))) ||
      (work_item.wqe.loffset[63:ROFF_W] != '0) ||
      (!item_send && (work_item.wqe.roffset[63:ROFF_W] != '0)) ||
      (work_item.wqe.inline_data && (work_item.wqe.length > MSG_LEN_W'(INLINE_BYTES)));
  assign sq_mask = (32'd1 << work_item.ro.sq_log2) - 1'b1;
  assign data_slot = WQE_IDX_W'((32'(work_item.wqe_index) + 1) & sq_mask);

  always_comb begin
    item.idx = work_item.idx;
    item.conn = work_item.conn;
    item.wqe_index = work_item.wqe_index;
    item.opcode = work_item.wqe.opcode;
    item.length = item_atomic ? '0 : work_item.wqe.length;
    item.scq = work_item.ro.scq;
    item.wr_id = work_item.wqe.wr_id;
    item.rkey = work_item.wqe.rkey;
    item.lkey = work_item.wqe.lkey;
    item.roffset = work_item.wqe.roffset[ROFF_W-1:0];
    item.loffset = work_item.wqe.loffset[ROFF_W-1:0];
    item.imm = item_read ? 32'(work_item.wqe.length[RSP_LEN_W-1:0]) :
        item_atomic ? '0 : work_item.wqe.imm;
    item.pd = work_item.ro.pd;
    item.peer_node = work_item.ro.peer_node;
    item.peer_conn = work_item.ro.peer_conn;
    item.sprayed = work_item.ro.sprayed;
    item.path = work_item.ro.path;
    item.is_inline = work_item.wqe.inline_data && !item_operands;
    item.inline_addr = work_item.ro.sq_base + AXI_AW'({data_slot, 6'b0});
    item.invalid = item_invalid;
    item.operands = item_operands;
    item.fence = work_item.wqe.flags_reserved[0];
    if (item_read) begin
      item.operand = OPERAND_W'({work_item.wqe.loffset[ROFF_W-1:0], 32'd0, work_item.wqe.lkey});
    end else begin
      item.operand = {
        (work_item.wqe.opcode == WQE_CMP_SWAP) ? work_item.wqe.swap : 64'd0,
        work_item.wqe.compare_add
      };
    end
    item.payload_log2 = item_log2;
    item.npkts = item_invalid ? 16'd1 : 16'(item_npkts);
    item.send = item_send;
    item.from_window = work_item.from_window;
    item.window = work_item.window;
    item.pace_gap = work_item.ro.pace_gap;
  end

endmodule
