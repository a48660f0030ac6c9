// Retransmission of one packet at a time. qh_tx keeps the read-only context fields of every
// cache entry that has handed it a work item, because qh_rel names a resend only by entry,
// PSN and WQE index. We read the WQE back from the send queue in host memory, cut out the named
// packet exactly as the segmenter did, and hand it to the slot table marked as a resend.
module qh_tx_rtx
  import qh_pkg::*;
  import qh_tx_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] max_payload_log2,
    input logic       running,

    // Context fields taken from each work item
    input logic                        note_valid,
    input logic        [CTX_IDX_W-1:0] note_idx,
    input qh_tx_note_t                 note_in,

    // Requests from qh_rel
    input  logic                 rtx_valid,
    output logic                 rtx_ready,
    input  logic [CTX_IDX_W-1:0] rtx_idx,
    input  logic [   CONN_W-1:0] rtx_conn,
    input  logic [    PSN_W-1:0] rtx_psn,
    input  logic [    PSN_W-1:0] rtx_first_psn,
    input  logic [WQE_IDX_W-1:0] rtx_wqe_index,
    output logic                 rtx_done,
    output logic [CTX_IDX_W-1:0] rtx_done_idx,

    // WQE read
    output logic              wqe_ar_valid,
    input  logic              wqe_ar_ready,
    output logic [AXI_AW-1:0] wqe_ar_addr,
    input  logic              wqe_r_valid,
    input  logic [AXI_DW-1:0] wqe_r_data,
    input  logic              wqe_r_err,

    // Slot table
    input  logic       slot_ok,
    output logic       emit_valid,
    output qh_tx_pkt_t emit_pkt,

    // Slot taken by the emit, and the slots whose payload is not all in staging yet
    input logic [SLOT_W-1:0] emit_slot,
    input logic [ SLOTS-1:0] slot_fetching,

    // Resends waiting in slots, and whether the path of a connection pinned to path p is up
    input logic [SLOTS-1:0]                slot_resend,
    input logic [SLOTS-1:0][CTX_IDX_W-1:0] slot_idx,
    input logic [SLOTS-1:0][    PSN_W-1:0] slot_psn,
    input logic [N_PATHS-1:0]              pinned_up,

    // A resend that cannot be rebuilt completes its message with an error
    output logic                           err_req,
    input  logic                           err_gnt,
    output logic           [CTX_IDX_W-1:0] err_idx,
    output logic           [    PSN_W-1:0] err_psn,
    output qh_cqe_status_e                 err_status
);

  typedef enum logic [2:0] {
    RTX_IDLE,
    RTX_LOOKUP,
    RTX_READ,
    RTX_WAIT,
    RTX_BUILD,
    RTX_EMIT,
    RTX_HOLD,
    RTX_ERROR
  } rtx_state_e;

  rtx_state_e state;
  qh_tx_note_t note;
  logic [CTX_IDX_W-1:0] idx;
  logic [CONN_W-1:0] conn;
  logic [PSN_W-1:0] psn;
  logic [PSN_W-1:0] first_psn;
  logic [WQE_IDX_W-1:0] wqe_index;
  // Only the fields a request needs are kept. The upper offset bits were checked when the message
  // was first sent.
  /* verilator lint_off UNUSEDSIGNAL */
  qh_wqe_t wqe_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [7:0] wqe_opcode;
  logic wqe_inline;
  logic [MSG_LEN_W-1:0] wqe_length;
  logic [KEY_W-1:0] wqe_lkey;
  logic [KEY_W-1:0] wqe_rkey;
  logic [ROFF_W-1:0] wqe_loffset;
  logic [ROFF_W-1:0] wqe_roffset;
  logic [31:0] wqe_imm;
  logic [63:0] wqe_compare_add;
  logic [63:0] wqe_swap;
  qh_cqe_status_e status;
  logic [SLOT_W-1:0] hold_slot;

  assign wqe_beat = qh_wqe_t'(wqe_r_data);

  // Context notes, one per cache entry. The write is registered, because the intake's ready is
  // too deep to drive the macro. A read of an entry whose note is still on its way takes the newest
  // note from the write path instead, so that a new connection's note is never missed.
  qh_tx_note_t note_ram;
  qh_tx_note_t note_fwd;
  logic fwd;
  logic note_wr;
  logic [CTX_IDX_W-1:0] note_wr_idx;
  qh_tx_note_t note_wr_data;

  always_ff @(posedge clk) begin
    if (!rst_n) note_wr <= 1'b0;
    else note_wr <= note_valid;
  end

  always_ff @(posedge clk) begin
    if (note_valid) begin
      note_wr_idx  <= note_idx;
      note_wr_data <= note_in;
    end
  end

  qh_ram_1r1w #(
      .WIDTH($bits(qh_tx_note_t)),
      .DEPTH(CTX_ENTRIES)
  ) u_notes (
      .clk    (clk),
      .rd_en  (rtx_valid && rtx_ready),
      .rd_addr(rtx_idx),
      .rd_data(note_ram),
      .wr_en  (note_wr),
      .wr_addr(note_wr_idx),
      .wr_data(note_wr_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fwd <= 1'b0;
    end else if (rtx_valid && rtx_ready) begin
      fwd <= (note_valid && (note_idx == rtx_idx)) || (note_wr && (note_wr_idx == rtx_idx));
    end
  end

  always_ff @(posedge clk) begin
    if (rtx_valid && rtx_ready) note_fwd <= (note_valid && (note_idx == rtx_idx)) ? note_in :
        note_wr_data;
  end

  assign note = fwd ? note_fwd : note_ram;

  // The RAM gives the note only in the lookup cycle, and the build comes after the WQE read from
  // host memory, so the note is kept in a register for it. Its connection was checked in the
  // lookup and is not used again.
  /* verilator lint_off UNUSEDSIGNAL */
  qh_tx_note_t note_kept;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (state == RTX_LOOKUP) note_kept <= note;
  end

  // WQE and data slot addresses
  logic [31:0] wqe_mask;
  logic [31:0] data_mask;
  logic [AXI_AW-1:0] wqe_addr;
  logic [AXI_AW-1:0] data_addr;

  assign wqe_mask  = (32'd1 << note.sq_log2) - 1'b1;
  assign data_mask = (32'd1 << note_kept.sq_log2) - 1'b1;
  assign wqe_addr  = note.sq_base + AXI_AW'({(32'(wqe_index) & wqe_mask), 6'b0});
  assign data_addr = note_kept.sq_base + AXI_AW'({((32'(wqe_index) + 1) & data_mask), 6'b0});

  // The packet as the segmenter cut it
  logic [3:0] payload_log2;
  logic [PSN_W-1:0] index;
  logic [MSG_LEN_W:0] offset;
  logic [MSG_LEN_W:0] remaining;
  logic [MSG_LEN_W:0] payload;
  logic rebuild_ok;
  logic read;
  logic atomic;
  qh_tx_pkt_t rebuilt;

  always_comb begin
    payload_log2 = max_payload_log2;
    if (payload_log2 < 4'd8) payload_log2 = 4'd8;
    if (payload_log2 > 4'd12) payload_log2 = 4'd12;
  end

  assign index = psn - first_psn;
  assign offset = (MSG_LEN_W + 1)'(index) << payload_log2;
  assign payload = (MSG_LEN_W + 1)'(1) << payload_log2;
  assign remaining = (MSG_LEN_W + 1)'(wqe_length) - offset;
  assign read = (wqe_opcode == WQE_READ);
  assign atomic = (wqe_opcode == WQE_FETCH_ADD) || (wqe_opcode == WQE_CMP_SWAP);
  assign rebuild_ok = (((wqe_opcode == WQE_WRITE) || (wqe_opcode == WQE_WRITE_NOTIFY) ||
                        (wqe_opcode == WQE_SEND)) &&
                       ((offset < (MSG_LEN_W + 1)'(wqe_length)) || (index == '0))) ||
      ((read || atomic) && (index == '0));

  always_comb begin
    rebuilt = '0;
    rebuilt.retrans = 1'b1;
    rebuilt.notify = (wqe_opcode == WQE_WRITE_NOTIFY);
    rebuilt.send = (wqe_opcode == WQE_SEND);
    rebuilt.first = (index == '0);
    rebuilt.last = (remaining <= payload);
    rebuilt.psn = psn;
    rebuilt.first_psn = first_psn;
    rebuilt.len = (remaining > payload) ? PLEN_W'(payload) : PLEN_W'(remaining);
    rebuilt.rkey = wqe_rkey;
    rebuilt.roffset = wqe_roffset + ROFF_W'(offset);
    rebuilt.imm = wqe_imm;
    rebuilt.idx = idx;
    rebuilt.conn = conn;
    rebuilt.peer_node = note_kept.peer_node;
    rebuilt.peer_conn = note_kept.peer_conn;
    rebuilt.sprayed = note_kept.sprayed;
    rebuilt.path = note_kept.path;
    rebuilt.pace_gap = note_kept.pace_gap;
    rebuilt.lkey = wqe_lkey;
    rebuilt.pd = note_kept.pd;
    rebuilt.loffset = wqe_loffset + ROFF_W'(offset);
    rebuilt.is_inline = wqe_inline;
    rebuilt.inline_addr = data_addr;

    // Read and atomic requests carry their operands, as the segmenter built them
    rebuilt.opcode = wqe_opcode;
    if (read || atomic) begin
      rebuilt.operands = 1'b1;
      rebuilt.is_inline = 1'b0;
      rebuilt.first = 1'b1;
      rebuilt.last = 1'b1;
      rebuilt.roffset = wqe_roffset;
      rebuilt.loffset = wqe_loffset;
    end
    if (read) begin
      rebuilt.len = PLEN_W'(READ_REQ_BYTES);
      rebuilt.imm = 32'(wqe_length[RSP_LEN_W-1:0]);
      rebuilt.operand = OPERAND_W'({wqe_loffset, 32'd0, wqe_lkey});
    end
    if (atomic) begin
      rebuilt.len = PLEN_W'(ATOMIC_REQ_BYTES);
      rebuilt.imm = '0;
      rebuilt.operand = {(wqe_opcode == WQE_CMP_SWAP) ? wqe_swap : 64'd0, wqe_compare_add};
    end
  end

  // A pinned connection whose path is down keeps at most two resends in slots, and never two of
  // one PSN, so that its timer does not fill the slot table while the path stays down. A resend
  // dropped here is reported done, and the timer sends it again later if it is still open.
  logic stranded;
  logic [SLOTS-1:0] waiting;
  logic [SLOTS-1:0] waiting_psn;
  logic drop;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      waiting[s] = slot_resend[s] && (slot_idx[s] == idx);
      waiting_psn[s] = waiting[s] && (slot_psn[s] == psn);
    end
  end

  assign stranded = !note.sprayed && !pinned_up[note.path];
  assign drop = stranded && ((waiting_psn != '0) || ($countones(waiting) >= PINNED_RESENDS));

  // A resend whose path is down does not wait for a slot. It is dropped like the ones above, so
  // the unit stays free for other connections and the completions of its entry are not held.
  logic stranded_kept;
  logic emit_drop;

  assign stranded_kept = !note_kept.sprayed && !pinned_up[note_kept.path];
  assign emit_drop = (state == RTX_EMIT) && !slot_ok && stranded_kept;

  assign rtx_ready = (state == RTX_IDLE) && running && rst_n;
  assign wqe_ar_valid = (state == RTX_READ);
  assign emit_valid = (state == RTX_EMIT) && slot_ok;
  assign err_req = (state == RTX_ERROR);
  assign err_idx = idx;
  assign err_psn = psn;
  assign err_status = status;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= RTX_IDLE;
    end else begin
      unique case (state)
        RTX_IDLE: if (rtx_valid && rtx_ready) state <= RTX_LOOKUP;
        // A resend queued before its connection gave up the entry finds the next connection's
        // note there, and is dropped so that the error does not land on that connection
        RTX_LOOKUP: state <= ((note.conn == conn) && !drop) ? RTX_READ : RTX_IDLE;
        RTX_READ: if (wqe_ar_ready) state <= RTX_WAIT;
        RTX_WAIT: if (wqe_r_valid) state <= wqe_r_err ? RTX_ERROR : RTX_BUILD;
        RTX_BUILD: state <= rebuild_ok ? RTX_EMIT : RTX_ERROR;
        RTX_EMIT: begin
          if (slot_ok) state <= emit_pkt.is_inline ? RTX_HOLD : RTX_IDLE;
          else if (emit_drop) state <= RTX_IDLE;
        end
        RTX_HOLD: if (!slot_fetching[hold_slot]) state <= RTX_IDLE;
        RTX_ERROR: if (err_gnt) state <= RTX_IDLE;
        default: state <= RTX_IDLE;
      endcase
    end
  end

  // End of each resend. qh_rel holds the completions of the entry until then, so software cannot
  // post a new WQE into the slots we read. An inline send reads its data slot only once it sits
  // in the slot table, so we wait there until its payload is in staging.
  logic leaving;

  assign leaving = ((state == RTX_LOOKUP) && ((note.conn != conn) || drop)) ||
      ((state == RTX_EMIT) && slot_ok && !emit_pkt.is_inline) || emit_drop ||
      ((state == RTX_HOLD) && !slot_fetching[hold_slot]) || ((state == RTX_ERROR) && err_gnt);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rtx_done <= 1'b0;
    end else begin
      rtx_done <= leaving;
    end
  end

  always_ff @(posedge clk) begin
    rtx_done_idx <= idx;
  end

  always_ff @(posedge clk) begin
    if (rtx_valid && rtx_ready) begin
      idx <= rtx_idx;
      conn <= rtx_conn;
      psn <= rtx_psn;
      first_psn <= rtx_first_psn;
      wqe_index <= rtx_wqe_index;
    end
    if (state == RTX_LOOKUP) wqe_ar_addr <= wqe_addr;
    if ((state == RTX_WAIT) && wqe_r_valid) begin
      wqe_opcode <= wqe_beat.opcode;
      wqe_inline <= wqe_beat.inline_data;
      wqe_length <= wqe_beat.length;
      wqe_lkey <= wqe_beat.lkey;
      wqe_rkey <= wqe_beat.rkey;
      wqe_loffset <= wqe_beat.loffset[ROFF_W-1:0];
      wqe_roffset <= wqe_beat.roffset[ROFF_W-1:0];
      wqe_imm <= wqe_beat.imm;
      wqe_compare_add <= wqe_beat.compare_add;
      wqe_swap <= wqe_beat.swap;
      status <= CQE_HOST_ERROR;
    end
    if ((state == RTX_EMIT) && slot_ok) hold_slot <= emit_slot;
    if (state == RTX_BUILD) begin
      emit_pkt <= rebuilt;
      status   <= CQE_INVALID;
    end
  end

endmodule
