// Descriptor prefetch of qh_sq. A fetch reads up to four WQEs of one connection into reserved,
// consecutive places of a 32-entry circular buffer, and the buffer is emitted strictly in the
// order the places were reserved, so work items leave in scheduling order and the WQEs of a
// connection stay in order. Each place holds one long pin that leaves with its work item.
module qh_sq_fetch
  import qh_pkg::*;
  import qh_sq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Fetch requests, accepted only with a free fetch and enough places
    input logic       req_valid,
    input fetch_req_t req,

    output logic [ PF_W:0] places_used,
    output logic [FID_W:0] fetches_used,

    // Extra pins taken for the second and later WQEs of a fetch
    output logic                 acq_valid,
    output logic [CTX_IDX_W-1:0] acq_idx,
    input  logic                 acq_ready,

    qh_axi_rd_if.client rd,

    // Emission check against the connection's send-queue group
    output logic                 emit_valid,
    output logic [CTX_IDX_W-1:0] emit_idx,
    output logic [WQE_IDX_W-1:0] emit_index,
    output logic                 emit_load,
    output logic [CTX_IDX_W-1:0] emit_load_idx,
    input  logic                 emit_skip_valid,
    input  logic [WQE_IDX_W-1:0] emit_skip_index,
    input  logic                 emit_conn_error,
    input  logic                 emit_conn_blocked,
    input  logic [  N_PATHS-1:0] pinned_down,
    output logic                 emit_writes_group,
    input  logic                 emit_hold,

    // Group updates made by an emission
    output logic                 skip_set,
    output logic                 skip_clear,
    output logic [WQE_IDX_W-1:0] skip_index,
    output logic                 fetch_rewind,
    output logic                 debt_add,
    output logic [   DEBT_W-1:0] debt_units,

    // Work items that qh_tx gives back, with the flags of their entry and a busy group write port
    input  logic back_blocked,
    input  logic back_error,
    input  logic back_hold,
    output logic back_rewind,

    // Pins of dropped places
    output logic                 release_valid,
    output logic [CTX_IDX_W-1:0] release_idx,
    input  logic                 release_ready,

    // Inline fast path: one work item from the group stage, pushed ahead of emission
    input  logic     fast_valid,
    input  qh_work_t fast_item,
    output logic     fast_ready,

    // No fetch of this cache entry is in flight, so a fast-path item cannot overtake one
    input  logic [CTX_IDX_W-1:0] probe_idx,
    output logic                 probe_clear,

    qh_work_if.sq work
);

  localparam int unsigned WORK_DEPTH = 2;
  localparam int unsigned RELEASE_DEPTH = 4;

  typedef enum logic [1:0] {
    F_IDLE,
    F_ACQUIRE,
    F_ADDRESS
  } fetch_state_e;

  // Fetch table
  logic [PF_FETCHES-1:0] fid_busy;
  logic [PF_FETCHES-1:0][CONN_W-1:0] f_conn;
  logic [PF_FETCHES-1:0][CTX_IDX_W-1:0] f_idx;
  qh_ctx_ro_t [PF_FETCHES-1:0] f_ro;
  logic [PF_FETCHES-1:0][WQE_IDX_W-1:0] f_start;
  logic [PF_FETCHES-1:0][BURST_W-1:0] f_count;
  logic [PF_FETCHES-1:0][PF_W-1:0] f_base;
  logic [PF_FETCHES-1:0][1:0] f_beat;
  logic [PF_FETCHES-1:0] f_recalled;
  logic [FID_W-1:0] new_fid;

  always_comb begin
    new_fid = '0;
    for (int i = PF_FETCHES - 1; i >= 0; i--) begin
      if (!fid_busy[i]) new_fid = FID_W'(i);
    end
  end

  // Places
  logic [PF_SLOTS-1:0] p_arrived;
  logic [PF_SLOTS-1:0] p_error;
  logic [PF_SLOTS-1:0] p_last;
  logic [PF_SLOTS-1:0][FID_W-1:0] p_fid;
  logic [PF_SLOTS-1:0][WQE_IDX_W-1:0] p_index;
  logic [PF_W-1:0] head;
  logic [PF_W-1:0] tail;

  // Issue queue of fetches waiting for their address
  logic issue_valid;
  logic issue_pop;
  logic [FID_W-1:0] issue_fid;
  // Queue levels and in_ready of queues that cannot overflow are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic issue_in_ready;
  logic [FID_W:0] issue_count;
  logic work_in_ready;
  logic release_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  qh_fifo #(
      .WIDTH(FID_W),
      .DEPTH(PF_FETCHES)
  ) u_issue_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_valid),
      .in_ready (issue_in_ready),
      .in_data  (new_fid),
      .out_valid(issue_valid),
      .out_ready(issue_pop),
      .out_data (issue_fid),
      .count    (issue_count)
  );

  // Read data lands in the place reserved for its beat
  logic [ PF_W-1:0] beat_place;
  logic [FID_W-1:0] beat_fid;

  assign beat_fid   = rd.r_tag[FID_W-1:0];
  assign beat_place = f_base[beat_fid] + PF_W'(f_beat[beat_fid]);

  // Emission stages
  logic e0_go;
  logic e1_valid;
  logic e1_go;
  logic [PF_W-1:0] e1_place;
  logic [AXI_DW-1:0] wqe_data;
  logic [FID_W-1:0] e1_fid;
  logic [$clog2(WORK_DEPTH+1)-1:0] work_count;
  logic [$clog2(RELEASE_DEPTH+1)-1:0] release_count;
  logic rel_push;
  logic work_push;
  logic fast_q_valid;
  qh_work_t fast_q;
  logic fast_push;

  qh_ram_1r1w #(
      .WIDTH(AXI_DW),
      .DEPTH(PF_SLOTS)
  ) u_wqe_ram (
      .clk    (clk),
      .rd_en  (e0_go),
      .rd_addr(head),
      .rd_data(wqe_data),
      .wr_en  (rd.r_valid),
      .wr_addr(beat_place),
      .wr_data(rd.r_data)
  );

  // The fast-path item goes first and leaves room for the one in E1. It goes straight into the
  // work queue when there is room, and waits in its register otherwise.
  logic fast_room;
  qh_work_t fast_data;

  assign fast_room = (work_count + $bits(work_count)'(e1_valid)) < $bits(work_count)'(WORK_DEPTH);
  assign fast_push = (fast_q_valid || fast_valid) && fast_room;
  assign fast_data = fast_q_valid ? fast_q : fast_item;
  assign fast_ready = !fast_q_valid || fast_room;

  assign e1_go = e1_valid && !emit_hold && !fast_push;
  assign e0_go = p_arrived[head] && (!e1_valid || e1_go) && ((work_count + $bits(
      work_count
  )'(e1_valid) + $bits(
      work_count
  )'(fast_push)) < $bits(
      work_count
  )'(WORK_DEPTH)) && ((release_count + $bits(
      release_count
  )'(e1_valid)) < $bits(
      release_count
  )'(RELEASE_DEPTH));

  // Emission decision
  qh_wqe_t wqe;
  qh_wqe_t error_wqe;
  logic drop_skip;
  logic drop;
  logic [MSG_LEN_W-UNIT_LOG2:0] units_full;
  qh_work_t item;

  // A failed descriptor read leaves as a work item with an opcode no WQE uses. qh_tx completes it
  // as an invalid request, and qh_cq gives its entry status 5 and the opcode of its own WQE read.
  always_comb begin
    error_wqe = '0;
    error_wqe.opcode = WQE_HOST_ERROR;
  end

  // The RAM word is valid only in the cycle after e0_go, and E1 can be held longer, so the word is
  // kept in a register from then on
  logic e1_fresh;
  logic [AXI_DW-1:0] wqe_kept;
  logic [AXI_DW-1:0] wqe_word;

  always_ff @(posedge clk) begin
    if (!rst_n) e1_fresh <= 1'b0;
    else e1_fresh <= e0_go;
  end

  always_ff @(posedge clk) begin
    if (e1_fresh) wqe_kept <= wqe_data;
  end

  assign wqe_word = e1_fresh ? wqe_data : wqe_kept;
  assign wqe = p_error[e1_place] ? error_wqe : qh_wqe_t'(wqe_word);
  assign emit_load = e0_go;
  assign emit_load_idx = f_idx[p_fid[head]];
  assign emit_valid = e1_valid;
  assign emit_idx = f_idx[e1_fid];
  assign emit_index = p_index[e1_place];
  // The place after an inline WQE holds its data, not a descriptor. It is dropped here when it was
  // fetched, and the group stage steps over it when it was not.
  assign drop_skip = emit_skip_valid && (emit_skip_index == emit_index);

  // Recall of a pinned connection whose path is down. Once qh_sq holds such a connection, its
  // places still in the buffer are dropped and sq_fetch is set back to the first of them, so
  // that they are fetched again after the unblock instead of filling the transmit intake. The
  // later places of every fetch of the entry that is in flight go with it. We wait for the hold,
  // because only a held connection is sure to be promoted again.
  logic stranded;
  logic recall_first;
  logic recall_drop;

  assign stranded = !f_ro[e1_fid].sprayed && pinned_down[f_ro[e1_fid].path];
  assign recall_first = !f_recalled[e1_fid] && !emit_conn_error && !drop_skip &&
      emit_conn_blocked && stranded;
  assign recall_drop = f_recalled[e1_fid] || recall_first;
  assign drop = emit_conn_error || drop_skip || recall_drop;

  assign skip_set = e1_go && !drop && wqe.inline_data;
  assign skip_clear = e1_go && !emit_conn_error && drop_skip;
  assign skip_index = emit_index + 1'b1;
  assign fetch_rewind = e1_go && recall_first;
  assign emit_writes_group = e1_valid &&
      ((!drop && wqe.inline_data) || (!emit_conn_error && drop_skip) || recall_first);

  // Work items given back by qh_tx. They are the unstarted items of a pinned connection whose
  // path is down, and we take them on the same terms as a recall, rewinding sq_fetch to the
  // oldest of them. Every fetch of the entry still in the buffer is marked recalled, so that none
  // of its places rewinds sq_fetch forward again. Items of the connection already past E1 still
  // reach qh_tx, which drops them until the rewound WQE comes back. A request that finds the group
  // write port busy is refused, and qh_tx asks again later.
  logic back_take;

  assign back_take = work.back_valid && !back_hold && !(e1_valid && emit_writes_group);
  assign back_rewind = back_take && back_blocked && !back_error && pinned_down[work.back_path];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      work.back_done <= 1'b0;
      work.back_ok   <= 1'b0;
    end else begin
      work.back_done <= work.back_valid;
      work.back_ok   <= back_rewind;
    end
  end

  assign units_full = (MSG_LEN_W - UNIT_LOG2 + 1)'(({1'b0, wqe.length} + 33'd63) >> UNIT_LOG2);
  assign debt_add = e1_go && !drop;
  assign debt_units = (units_full > (MSG_LEN_W - UNIT_LOG2 + 1)'({DEBT_W{1'b1}})) ? {DEBT_W{1'b1}} :
      DEBT_W'(units_full);

  assign rel_push = e1_go && drop;
  assign work_push = e1_go && !drop;

  always_comb begin
    item.from_window = 1'b0;
    item.window = '0;
    item.idx = emit_idx;
    item.conn = f_conn[e1_fid];
    item.wqe_index = emit_index;
    item.ro = f_ro[e1_fid];
    item.wqe = wqe;
  end

  qh_fifo #(
      .WIDTH($bits(qh_work_t)),
      .DEPTH(WORK_DEPTH)
  ) u_work_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (work_push || fast_push),
      .in_ready (work_in_ready),
      .in_data  (fast_push ? fast_data : item),
      .out_valid(work.valid),
      .out_ready(work.ready),
      .out_data (work.item),
      .count    (work_count)
  );

  qh_fifo #(
      .WIDTH(CTX_IDX_W),
      .DEPTH(RELEASE_DEPTH)
  ) u_release_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rel_push),
      .in_ready (release_in_ready),
      .in_data  (emit_idx),
      .out_valid(release_valid),
      .out_ready(release_ready),
      .out_data (release_idx),
      .count    (release_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) fast_q_valid <= 1'b0;
    else if (fast_valid && (fast_q_valid || !fast_push)) fast_q_valid <= 1'b1;
    else if (fast_push) fast_q_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (fast_valid && (fast_q_valid || !fast_push)) fast_q <= fast_item;
  end

  always_comb begin
    probe_clear = 1'b1;
    for (int i = 0; i < PF_FETCHES; i++) begin
      if (fid_busy[i] && (f_idx[i] == probe_idx)) probe_clear = 1'b0;
    end
  end

  // Fetch issue: take the extra pins, then send the read
  fetch_state_e fstate;
  logic [FID_W-1:0] cur_fid;
  logic [BURST_W-1:0] acq_left;
  logic [AXI_AW-1:0] cur_addr;
  logic [4:0] ring_log2;
  logic [WQE_IDX_W-1:0] ring_mask;
  logic [AXI_AW-1:0] ring_offset;

  assign ring_log2 = (f_ro[issue_fid].sq_log2 > 5'd16) ? 5'd16 : f_ro[issue_fid].sq_log2;
  assign ring_mask = WQE_IDX_W'((17'd1 << ring_log2) - 17'd1);
  assign ring_offset = AXI_AW'(f_start[issue_fid] & ring_mask) << 6;

  assign issue_pop = (fstate == F_IDLE) && issue_valid;
  assign acq_valid = (fstate == F_ACQUIRE);
  assign acq_idx = f_idx[cur_fid];
  assign rd.ar_valid = (fstate == F_ADDRESS);
  assign rd.ar_addr = cur_addr;
  assign rd.ar_len = AXI_LENW'(f_count[cur_fid] - 1'b1);
  assign rd.ar_tag = CLIENT_TAG_W'(cur_fid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fstate   <= F_IDLE;
      cur_fid  <= '0;
      acq_left <= '0;
      cur_addr <= '0;
    end else begin
      unique case (fstate)
        F_IDLE: begin
          if (issue_valid) begin
            cur_fid  <= issue_fid;
            cur_addr <= f_ro[issue_fid].sq_base + ring_offset;
            acq_left <= f_count[issue_fid] - 1'b1;
            fstate   <= (f_count[issue_fid] == BURST_W'(1)) ? F_ADDRESS : F_ACQUIRE;
          end
        end
        F_ACQUIRE: begin
          if (acq_ready) begin
            acq_left <= acq_left - 1'b1;
            if (acq_left == BURST_W'(1)) fstate <= F_ADDRESS;
          end
        end
        F_ADDRESS: begin
          if (rd.ar_ready) fstate <= F_IDLE;
        end
        default: fstate <= F_IDLE;
      endcase
    end
  end

  // Table and place bookkeeping
  logic fid_free;

  // A place is given back only after its emission, because E1 still reads its bookkeeping
  assign fid_free = e1_go && p_last[e1_place];

  always_ff @(posedge clk) begin
    if (req_valid) begin
      f_conn[new_fid] <= req.conn;
      f_idx[new_fid] <= req.idx;
      f_ro[new_fid] <= req.ro;
      f_start[new_fid] <= req.start;
      f_count[new_fid] <= req.count;
      f_base[new_fid] <= tail;
      for (int k = 0; k < MAX_BURST; k++) begin
        if (BURST_W'(k) < req.count) begin
          p_fid[tail+PF_W'(k)]   <= new_fid;
          p_index[tail+PF_W'(k)] <= req.start + WQE_IDX_W'(k);
          p_last[tail+PF_W'(k)]  <= (BURST_W'(k + 1) == req.count);
        end
      end
    end
    if (rd.r_valid) p_error[beat_place] <= (rd.r_resp != AXI_OKAY);
  end

  // A fetch never starts in the cycle of a recall or a rewind for qh_tx, because both wait for
  // group writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f_recalled <= '0;
    end else begin
      for (int i = 0; i < PF_FETCHES; i++) begin
        if (fetch_rewind && fid_busy[i] && (f_idx[i] == emit_idx)) f_recalled[i] <= 1'b1;
        if (back_rewind && fid_busy[i] && (f_idx[i] == work.back_idx)) f_recalled[i] <= 1'b1;
      end
      if (req_valid) f_recalled[new_fid] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fid_busy <= '0;
      f_beat <= '0;
      p_arrived <= '0;
      head <= '0;
      tail <= '0;
      places_used <= '0;
      fetches_used <= '0;
      e1_valid <= 1'b0;
      e1_place <= '0;
      e1_fid <= '0;
    end else begin
      if (req_valid) begin
        fid_busy[new_fid] <= 1'b1;
        f_beat[new_fid] <= '0;
        tail <= tail + PF_W'(req.count);
      end
      if (fid_free) fid_busy[e1_fid] <= 1'b0;
      fetches_used <= fetches_used + (FID_W + 1)'(req_valid) - (FID_W + 1)'(fid_free);

      if (rd.r_valid) begin
        p_arrived[beat_place] <= 1'b1;
        f_beat[beat_fid] <= f_beat[beat_fid] + 1'b1;
      end

      if (e0_go) begin
        p_arrived[head] <= 1'b0;
        head <= head + 1'b1;
        e1_valid <= 1'b1;
        e1_place <= head;
        e1_fid <= p_fid[head];
      end else if (e1_go) begin
        e1_valid <= 1'b0;
      end

      places_used <= places_used + (req_valid ? (PF_W + 1)'(req.count) : '0) - (PF_W + 1)'(e1_go);
    end
  end

endmodule
