// Work intake for qh_tx. We take one work item at a time, reserve its PSNs with qh_rel, then ask
// admission for each packet and hand the admitted packet to the slot table. WRITE and WRITE_NOTIFY
// are cut at 2^max_payload_log2 bytes. Any other opcode, or a write whose offsets or packet count
// do not fit the header, still takes one PSN and is completed with CQE_INVALID through lerr.
module qh_tx_seg
  import qh_pkg::*;
  import qh_tx_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] max_payload_log2,
    input logic       running,

    // Work items
    input  logic     work_valid,
    output logic     work_ready,
    input  qh_work_t work_item,

    // Message start
    output logic                 msg_valid,
    input  logic                 msg_ready,
    output logic [CTX_IDX_W-1:0] msg_idx,
    output logic [   CONN_W-1:0] msg_conn,
    output logic [          7:0] msg_opcode,
    output logic [WQE_IDX_W-1:0] msg_wqe_index,
    output logic [         15:0] msg_npkts,
    output logic [MSG_LEN_W-1:0] msg_length,
    output logic [     CQ_W-1:0] msg_cq,
    output logic [         63:0] msg_wr_id,
    input  logic                 msg_resp_valid,
    input  logic                 msg_resp_ok,
    input  logic [    PSN_W-1:0] msg_resp_psn,

    // Admission
    output logic                 adm_valid,
    input  logic                 adm_ready,
    output logic [CTX_IDX_W-1:0] adm_idx,
    output logic [    PSN_W-1:0] adm_psn,
    input  logic                 adm_resp_valid,
    input  logic                 adm_resp_ok,

    // Slot table
    input  logic       slot_free_any,
    input  logic       hold,
    output logic       emit_valid,
    output qh_tx_pkt_t emit_pkt,
    output logic       reserving,

    // Message kill from the error path
    input  logic                 kill_valid,
    input  logic [CTX_IDX_W-1:0] kill_idx,
    input  logic [    PSN_W-1:0] kill_first_psn,
    output logic                 open,
    output logic [CTX_IDX_W-1:0] open_idx,
    output logic [    PSN_W-1:0] open_first_psn,

    // Invalid work item: lerr and pin release together
    output logic                 inv_req,
    input  logic                 inv_gnt,
    output logic [CTX_IDX_W-1:0] inv_idx,
    output logic [    PSN_W-1:0] inv_psn
);

  typedef enum logic [2:0] {
    SEG_IDLE,
    SEG_MSG,
    SEG_MSG_WAIT,
    SEG_PKT,
    SEG_ADM_WAIT,
    SEG_EMIT,
    SEG_BACKOFF,
    SEG_INVALID
  } seg_state_e;

  localparam int unsigned GAP_W = $clog2(RETRY_GAP + 1);

  seg_state_e state;
  logic [GAP_W-1:0] gap_count;
  logic backoff_msg;
  logic abort;

  // Work item fields kept for the message
  logic [CTX_IDX_W-1:0] idx;
  logic [CONN_W-1:0] conn;
  logic [WQE_IDX_W-1:0] wqe_index;
  logic [7:0] opcode;
  logic [MSG_LEN_W-1:0] length;
  logic [CQ_W-1:0] scq;
  logic [63:0] wr_id;
  logic [KEY_W-1:0] rkey;
  logic [KEY_W-1:0] lkey;
  logic [ROFF_W-1:0] roffset;
  logic [ROFF_W-1:0] loffset;
  logic [31:0] imm;
  logic [PD_W-1:0] pd;
  logic [NODE_W-1:0] peer_node;
  logic [CONN_W-1:0] peer_conn;
  logic sprayed;
  logic [PATH_W-1:0] path;
  logic is_inline;
  logic [AXI_AW-1:0] inline_addr;
  logic invalid;
  logic [3:0] payload_log2;
  logic [15:0] npkts;

  // Packet walk
  logic [PSN_W-1:0] first_psn;
  logic [PSN_W-1:0] psn;
  logic [15:0] pkts_left;
  logic [MSG_LEN_W-1:0] offset;
  qh_tx_pkt_t next_pkt;

  // Checks on a new item
  logic [3:0] item_log2;
  logic [MSG_LEN_W:0] item_npkts;
  logic item_op_ok;
  logic item_invalid;
  logic [WQE_IDX_W-1:0] data_slot;
  logic [31:0] sq_mask;

  always_comb begin
    item_log2 = max_payload_log2;
    if (item_log2 < 4'd8) item_log2 = 4'd8;
    if (item_log2 > 4'd12) item_log2 = 4'd12;
  end

  assign item_npkts = (work_item.wqe.length == '0) ? (MSG_LEN_W + 1)'(1) :
      (MSG_LEN_W + 1)'((work_item.wqe.length - 1'b1) >> item_log2) + 1'b1;
  assign item_op_ok = (work_item.wqe.opcode == WQE_WRITE) ||
      (work_item.wqe.opcode == WQE_WRITE_NOTIFY);
  assign item_invalid = !item_op_ok || (item_npkts > (MSG_LEN_W + 1)'(16'hFFFF)) ||
      (work_item.wqe.loffset[63:ROFF_W] != '0) || (work_item.wqe.roffset[63:ROFF_W] != '0) ||
      (work_item.wqe.inline_data && (work_item.wqe.length > MSG_LEN_W'(INLINE_BYTES)));
  assign sq_mask = (32'd1 << work_item.ro.sq_log2) - 1'b1;
  assign data_slot = WQE_IDX_W'((32'(work_item.wqe_index) + 1) & sq_mask);

  assign work_ready = (state == SEG_IDLE) && running && rst_n;

  // Next packet of the walk
  always_comb begin
    logic [MSG_LEN_W-1:0] remaining;
    logic [MSG_LEN_W-1:0] payload;
    remaining = length - offset;
    payload = MSG_LEN_W'(1) << payload_log2;
    next_pkt = '0;
    next_pkt.notify = (opcode == WQE_WRITE_NOTIFY);
    next_pkt.first = (psn == first_psn);
    next_pkt.last = (pkts_left == 16'd1);
    next_pkt.psn = psn;
    next_pkt.first_psn = first_psn;
    next_pkt.len = (remaining > payload) ? PLEN_W'(payload) : PLEN_W'(remaining);
    next_pkt.rkey = rkey;
    next_pkt.roffset = roffset + ROFF_W'(offset);
    next_pkt.imm = imm;
    next_pkt.idx = idx;
    next_pkt.conn = conn;
    next_pkt.peer_node = peer_node;
    next_pkt.peer_conn = peer_conn;
    next_pkt.sprayed = sprayed;
    next_pkt.path = path;
    next_pkt.lkey = lkey;
    next_pkt.pd = pd;
    next_pkt.loffset = loffset + ROFF_W'(offset);
    next_pkt.is_inline = is_inline;
    next_pkt.inline_addr = inline_addr;
  end

  // Requests towards qh_rel
  assign msg_valid = (state == SEG_MSG);
  assign msg_idx = idx;
  assign msg_conn = conn;
  assign msg_opcode = opcode;
  assign msg_wqe_index = wqe_index;
  assign msg_npkts = invalid ? 16'd1 : npkts;
  assign msg_length = length;
  assign msg_cq = scq;
  assign msg_wr_id = wr_id;

  assign adm_valid = (state == SEG_PKT) && slot_free_any;
  assign adm_idx = idx;
  assign adm_psn = psn;

  assign emit_valid = (state == SEG_EMIT) && !abort && !hold;

  // From the admission request on, one free slot is kept for the packet being admitted
  assign reserving = adm_valid || (state == SEG_ADM_WAIT) || (state == SEG_EMIT);

  assign open = (state == SEG_PKT) || (state == SEG_ADM_WAIT) || (state == SEG_EMIT) ||
      ((state == SEG_BACKOFF) && !backoff_msg);
  assign open_idx = idx;
  assign open_first_psn = first_psn;

  assign inv_req = (state == SEG_INVALID);
  assign inv_idx = idx;
  assign inv_psn = first_psn;

  // Item capture
  always_ff @(posedge clk) begin
    if (work_valid && work_ready) begin
      idx <= work_item.idx;
      conn <= work_item.conn;
      wqe_index <= work_item.wqe_index;
      opcode <= work_item.wqe.opcode;
      length <= work_item.wqe.length;
      scq <= work_item.ro.scq;
      wr_id <= work_item.wqe.wr_id;
      rkey <= work_item.wqe.rkey;
      lkey <= work_item.wqe.lkey;
      roffset <= work_item.wqe.roffset[ROFF_W-1:0];
      loffset <= work_item.wqe.loffset[ROFF_W-1:0];
      imm <= work_item.wqe.imm;
      pd <= work_item.ro.pd;
      peer_node <= work_item.ro.peer_node;
      peer_conn <= work_item.ro.peer_conn;
      sprayed <= work_item.ro.sprayed;
      path <= work_item.ro.path;
      is_inline <= work_item.wqe.inline_data;
      inline_addr <= work_item.ro.sq_base + AXI_AW'({data_slot, 6'b0});
      invalid <= item_invalid;
      payload_log2 <= item_log2;
      npkts <= item_invalid ? 16'd1 : 16'(item_npkts);
    end
  end

  // Walk state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SEG_IDLE;
      gap_count <= '0;
      backoff_msg <= 1'b0;
      abort <= 1'b0;
      first_psn <= '0;
      psn <= '0;
      pkts_left <= '0;
      offset <= '0;
    end else begin
      if (kill_valid && open && (kill_idx == idx) && (kill_first_psn == first_psn)) abort <= 1'b1;

      unique case (state)
        SEG_IDLE: begin
          abort <= 1'b0;
          if (work_valid && work_ready) state <= SEG_MSG;
        end

        SEG_MSG: begin
          if (msg_ready) state <= SEG_MSG_WAIT;
        end

        SEG_MSG_WAIT: begin
          if (msg_resp_valid) begin
            if (msg_resp_ok) begin
              first_psn <= msg_resp_psn;
              psn <= msg_resp_psn;
              pkts_left <= npkts;
              offset <= '0;
              state <= invalid ? SEG_INVALID : SEG_PKT;
            end else begin
              gap_count <= GAP_W'(RETRY_GAP);
              backoff_msg <= 1'b1;
              state <= SEG_BACKOFF;
            end
          end
        end

        SEG_PKT: begin
          if (adm_ready && adm_valid) state <= SEG_ADM_WAIT;
        end

        SEG_ADM_WAIT: begin
          if (adm_resp_valid) begin
            if (abort) begin
              state <= SEG_IDLE;
            end else if (adm_resp_ok) begin
              state <= SEG_EMIT;
            end else begin
              gap_count <= GAP_W'(RETRY_GAP);
              backoff_msg <= 1'b0;
              state <= SEG_BACKOFF;
            end
          end
        end

        SEG_EMIT: begin
          if (abort) begin
            state <= SEG_IDLE;
          end else if (!hold) begin
            psn <= psn + 1'b1;
            pkts_left <= pkts_left - 1'b1;
            offset <= offset + (MSG_LEN_W'(1) << payload_log2);
            state <= (pkts_left == 16'd1) ? SEG_IDLE : SEG_PKT;
          end
        end

        SEG_BACKOFF: begin
          if (abort && !backoff_msg) begin
            state <= SEG_IDLE;
          end else if (gap_count == '0) begin
            state <= backoff_msg ? SEG_MSG : SEG_PKT;
          end else begin
            gap_count <= gap_count - 1'b1;
          end
        end

        SEG_INVALID: begin
          if (inv_gnt) state <= SEG_IDLE;
        end

        default: state <= SEG_IDLE;
      endcase
    end
  end

  // Descriptor handed to the slot table
  always_ff @(posedge clk) begin
    if ((state == SEG_PKT) && adm_valid && adm_ready) emit_pkt <= next_pkt;
  end

endmodule
