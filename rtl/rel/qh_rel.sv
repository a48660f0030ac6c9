// Sender reliability state per cached context. Every request from qh_tx, every received
// acknowledgment and every fill or gather of the sender group goes through one two-stage
// pipeline: stage 0 reads the state, chain and message-table RAMs, stage 1 decides, writes them
// back and answers. A bypass register covers an update of the entry read in the cycle before.
// Completions leave in message-table order, one per pass, from a per-entry pending bit. A scan
// over the entries resends the oldest unacknowledged packet of a connection that has made no
// progress for the retry timeout, and fails it at the retry limit.
module qh_rel
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input qh_cfg_t cfg,

    qh_rel_tx_if.rel        tx,
    qh_ack_if.rel           ack,
    qh_ctx_fill_if.rel      fill,
    qh_ctx_pin_if.holder    pin,
    qh_sq_rel_if.rel        sq,
    qh_cqe_if.producer      cqe,
    output qh_events_t      ev
);

  localparam int unsigned SLOT_W = 3;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned MSGTAB_AW = CTX_IDX_W + SLOT_W;
  localparam int unsigned CQE_FIFO_DEPTH = 4;

  // qh_sq stops scheduling a connection this deep in messages, leaving room for the work items it
  // has already fetched, so that qh_tx rarely meets a refused message start
  localparam int unsigned BLOCK_AT = 4;

  typedef enum logic [3:0] {
    STEP_NONE,
    STEP_GATHER,
    STEP_FILL,
    STEP_ACK,
    STEP_LERR,
    STEP_COMPLETE,
    STEP_TIMEOUT,
    STEP_CHAIN,
    STEP_ADM,
    STEP_MSG
  } rel_step_e;

  // Per-entry state word
  typedef struct packed {
    logic [PSN_W-1:0]  head_first;
    logic [PSN_W-1:0]  sent_next;
    logic [CONN_W-1:0] conn;
    logic [CQ_W-1:0]   cq;
    logic              err_done;
    qh_cqe_status_e    err_status;
    logic [PSN_W-1:0]  err_psn;
    qh_ctx_snd_t       snd;
  } rel_state_t;

  // Message table entry
  typedef struct packed {
    logic [PSN_W-1:0]     last_psn;
    logic [7:0]           opcode;
    logic [WQE_IDX_W-1:0] wqe_index;
    logic                 flushed;
  } rel_msg_t;

  typedef logic [N_PATHS-1:0][PSN_W-1:0] chain_word_t;

  typedef struct packed {
    logic [CTX_IDX_W-1:0] idx;
    logic [CONN_W-1:0]    conn;
    qh_ctx_snd_t          snd;
  } fill_entry_t;

  typedef struct packed {
    logic [CQ_W-1:0] cq;
    qh_cqe_t         cqe;
  } cqe_entry_t;

  typedef struct packed {
    logic [CTX_IDX_W-1:0] idx;
    logic [PSN_W-1:0]     psn;
    qh_cqe_status_e       status;
  } lerr_entry_t;

  typedef struct packed {
    logic [CTX_IDX_W-1:0] idx;
    logic [CONN_W-1:0]    conn;
    logic [PSN_W-1:0]     psn;
    logic [PSN_W-1:0]     first_psn;
    logic [WQE_IDX_W-1:0] wqe_index;
  } rtx_entry_t;

  // Stage 0 request
  rel_step_e                 s0_op;
  logic [CTX_IDX_W-1:0]    s0_idx;
  logic [SLOT_W-1:0]       s0_slot;

  // Stage 1 request
  rel_step_e                 s1_op;
  logic [CTX_IDX_W-1:0]    s1_idx;
  logic [CONN_W-1:0]       s1_conn;
  logic [PSN_W-1:0]        s1_psn;
  logic [PSN_W-1:0]        s1_psn2;
  logic [15:0]             s1_npkts;
  logic [7:0]              s1_opcode;
  logic [WQE_IDX_W-1:0]    s1_wqe_index;
  logic [CQ_W-1:0]         s1_cq;
  logic                    s1_nak;
  qh_nak_e                 s1_nak_reason;
  logic [PATH_W-1:0]       s1_path;
  logic                    s1_vc;
  qh_cqe_status_e          s1_status;
  qh_ctx_snd_t             s1_fill_snd;

  // RAM ports
  rel_state_t              state_rd;
  rel_state_t              state_wr;
  logic                    state_we;
  chain_word_t             chain_rd;
  chain_word_t             chain_wr;
  logic                    chain_we;
  rel_msg_t                msg_rd;
  rel_msg_t                msg_wr;
  logic                    msg_we;
  logic [MSGTAB_AW-1:0]    msg_waddr;

  // Bypass of the previous cycle's writes
  logic                    state_byp_valid;
  logic [CTX_IDX_W-1:0]    state_byp_idx;
  rel_state_t              state_byp;
  logic                    chain_byp_valid;
  logic [CTX_IDX_W-1:0]    chain_byp_idx;
  chain_word_t             chain_byp;

  rel_state_t              st;
  chain_word_t             chains;

  // Table bookkeeping in flops
  logic [CTX_ENTRIES-1:0][SLOT_W-1:0]  head;
  logic [CTX_ENTRIES-1:0][COUNT_W-1:0] count;
  logic [CTX_ENTRIES-1:0][N_PATHS-1:0] chain_has;
  logic [CTX_ENTRIES-1:0]  pending;
  logic [CTX_ENTRIES-1:0]  blocked;
  logic                    block_d;
  logic                    unblock_d;

  // Retransmission timer
  localparam int unsigned TIME_W = 24;
  logic [CTX_ENTRIES-1:0]  armed;
  logic [CTX_ENTRIES-1:0]  expired;
  logic [TIME_W-1:0]       now;
  logic [CTX_IDX_W-1:0]    scan_idx;
  logic [CTX_IDX_W-1:0]    scan_idx_q;
  logic [TIME_W-1:0]       scan_stamp;
  logic                    scan_fire;
  logic                    stamp_we;
  logic                    stamp_touch;
  logic                    expire_valid;
  logic [CTX_IDX_W-1:0]    expire_idx;
  logic                    timeout_ok;
  logic                    rtx_push;
  rtx_entry_t              rtx_in;
  rtx_entry_t              rtx_out;
  logic [2:0]              rtx_level;
  logic                    timeout_d;
  logic                    exceeded_d;

  // Fill queue
  logic                    fill_q_valid;
  logic                    fill_q_ready;
  fill_entry_t             fill_q_data;
  fill_entry_t             fill_in;

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    lerr_q_room;
  logic [2:0]              lerr_q_level;
  logic                    fill_q_room;
  logic [2:0]              fill_q_level;
  logic                    cqe_room;
  logic                    rtx_room;
  /* verilator lint_on UNUSEDSIGNAL */

  // Local error queue
  logic                    lerr_q_valid;
  logic                    lerr_q_ready;
  lerr_entry_t             lerr_q_data;

  // Completion queue
  logic                    cqe_push;
  cqe_entry_t              cqe_in;
  cqe_entry_t              cqe_out;
  logic [$clog2(CQE_FIFO_DEPTH+1)-1:0] cqe_level;

  // Pending completion pick
  logic                    pick_valid;
  logic [CTX_IDX_W-1:0]    pick_idx;
  logic                    complete_ok;

  // ---------------------------------------------------------------------------
  // Fill capture
  // ---------------------------------------------------------------------------

  assign fill_in = '{idx: fill.fill_idx, conn: fill.fill_conn, snd: fill.fill_rec.snd};

  qh_fifo #(
      .WIDTH($bits(fill_entry_t)),
      .DEPTH(4)
  ) u_fill_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fill.fill_valid),
      .in_ready (fill_q_room),
      .in_data  (fill_in),
      .out_valid(fill_q_valid),
      .out_ready(fill_q_ready),
      .out_data (fill_q_data),
      .count    (fill_q_level)
  );

  // Local errors come without a ready, so they wait here for their turn
  qh_fifo #(
      .WIDTH($bits(lerr_entry_t)),
      .DEPTH(4)
  ) u_lerr_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tx.lerr_valid),
      .in_ready (lerr_q_room),
      .in_data  ({tx.lerr_idx, tx.lerr_psn, tx.lerr_status}),
      .out_valid(lerr_q_valid),
      .out_ready(lerr_q_ready),
      .out_data (lerr_q_data),
      .count    (lerr_q_level)
  );

  // ---------------------------------------------------------------------------
  // Stage 0: pick one operation
  // ---------------------------------------------------------------------------

  always_comb begin
    pick_valid = 1'b0;
    pick_idx = '0;
    for (int i = CTX_ENTRIES - 1; i >= 0; i--) begin
      if (pending[i]) begin
        pick_valid = 1'b1;
        pick_idx = CTX_IDX_W'(i);
      end
    end
  end

  always_comb begin
    expire_valid = 1'b0;
    expire_idx = '0;
    for (int i = CTX_ENTRIES - 1; i >= 0; i--) begin
      if (expired[i]) begin
        expire_valid = 1'b1;
        expire_idx = CTX_IDX_W'(i);
      end
    end
  end

  assign timeout_ok = expire_valid && (rtx_level <= 3'd2) &&
      (cqe_level <= ($bits(cqe_level))'(CQE_FIFO_DEPTH - 2)) &&
      !(s1_op != STEP_NONE && s1_idx == expire_idx);

  // A completion needs room for its entry, and must not overtake one of the same entry
  assign complete_ok = pick_valid && (cqe_level <= ($bits(cqe_level))'(CQE_FIFO_DEPTH - 2)) &&
      !(s1_op != STEP_NONE && s1_idx == pick_idx);

  always_comb begin
    s0_op = STEP_NONE;
    s0_idx = '0;
    if (fill.gather_valid) begin
      s0_op = STEP_GATHER;
      s0_idx = fill.gather_idx;
    end else if (fill_q_valid) begin
      s0_op = STEP_FILL;
      s0_idx = fill_q_data.idx;
    end else if (ack.valid) begin
      s0_op = STEP_ACK;
      s0_idx = ack.idx;
    end else if (lerr_q_valid) begin
      s0_op = STEP_LERR;
      s0_idx = lerr_q_data.idx;
    end else if (complete_ok) begin
      s0_op = STEP_COMPLETE;
      s0_idx = pick_idx;
    end else if (timeout_ok) begin
      s0_op = STEP_TIMEOUT;
      s0_idx = expire_idx;
    end else if (tx.chain_valid) begin
      s0_op = STEP_CHAIN;
      s0_idx = tx.chain_idx;
    end else if (tx.adm_valid) begin
      s0_op = STEP_ADM;
      s0_idx = tx.adm_idx;
    end else if (tx.msg_valid) begin
      s0_op = STEP_MSG;
      s0_idx = tx.msg_idx;
    end
    s0_slot = head[s0_idx];
  end

  assign fill_q_ready = (s0_op == STEP_FILL);
  assign lerr_q_ready = (s0_op == STEP_LERR);
  assign ack.ready = (s0_op == STEP_ACK);
  assign tx.chain_ready = (s0_op == STEP_CHAIN);
  assign tx.adm_ready = (s0_op == STEP_ADM);
  assign tx.msg_ready = (s0_op == STEP_MSG);

  // ---------------------------------------------------------------------------
  // RAMs
  // ---------------------------------------------------------------------------

  qh_ram_1r1w #(
      .WIDTH($bits(rel_state_t)),
      .DEPTH(CTX_ENTRIES)
  ) u_state_ram (
      .clk    (clk),
      .rd_en  (s0_op != STEP_NONE),
      .rd_addr(s0_idx),
      .rd_data(state_rd),
      .wr_en  (state_we),
      .wr_addr(s1_idx),
      .wr_data(state_wr)
  );

  qh_ram_1r1w #(
      .WIDTH($bits(chain_word_t)),
      .DEPTH(CTX_ENTRIES)
  ) u_chain_ram (
      .clk    (clk),
      .rd_en  (s0_op == STEP_CHAIN),
      .rd_addr(s0_idx),
      .rd_data(chain_rd),
      .wr_en  (chain_we),
      .wr_addr(s1_idx),
      .wr_data(chain_wr)
  );

  qh_ram_1r1w #(
      .WIDTH($bits(rel_msg_t)),
      .DEPTH(CTX_ENTRIES * MSG_TABLE)
  ) u_msg_ram (
      .clk    (clk),
      .rd_en  (s0_op == STEP_COMPLETE || s0_op == STEP_TIMEOUT),
      .rd_addr({s0_idx, s0_slot}),
      .rd_data(msg_rd),
      .wr_en  (msg_we),
      .wr_addr(msg_waddr),
      .wr_data(msg_wr)
  );

  // ---------------------------------------------------------------------------
  // Stage 1 registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_op <= STEP_NONE;
    end else begin
      s1_op <= s0_op;
    end
  end

  always_ff @(posedge clk) begin
    s1_idx <= s0_idx;
    s1_conn <= ack.conn;
    s1_psn <= ack.cum_psn;
    s1_psn2 <= ack.nak_psn;
    s1_nak <= ack.nak;
    s1_nak_reason <= ack.nak_reason;
    s1_npkts <= tx.msg_npkts;
    s1_opcode <= tx.msg_opcode;
    s1_wqe_index <= tx.msg_wqe_index;
    s1_cq <= tx.msg_cq;
    s1_path <= tx.chain_path;
    s1_vc <= tx.chain_vc;
    s1_status <= lerr_q_data.status;
    s1_fill_snd <= fill_q_data.snd;
    unique case (s0_op)
      STEP_FILL: s1_conn <= fill_q_data.conn;
      STEP_LERR: s1_psn <= lerr_q_data.psn;
      STEP_CHAIN: s1_psn <= tx.chain_psn;
      STEP_ADM: s1_psn <= tx.adm_psn;
      default: ;
    endcase
  end

  assign st = (state_byp_valid && state_byp_idx == s1_idx) ? state_byp : state_rd;
  assign chains = (chain_byp_valid && chain_byp_idx == s1_idx) ? chain_byp : chain_rd;

  // ---------------------------------------------------------------------------
  // Stage 1: decide
  // ---------------------------------------------------------------------------

  logic [COUNT_W-1:0]   cnt;
  logic [SLOT_W-1:0]    hd;
  logic [CWND_W-1:0]    window;
  logic [PSN_W-1:0]     adm_offset;
  logic [PSN_W-1:0]     chain_diff;
  logic                 chain_fits;
  logic                 ack_advances;
  logic                 msg_fits;
  logic                 head_acked;
  logic                 head_failed;
  logic                 complete_go;
  qh_cqe_status_e       complete_status;

  // Responses, registered
  logic                 msg_resp_valid_q;
  logic                 msg_resp_ok_q;
  logic                 msg_resp_flush_q;
  logic [PSN_W-1:0]     msg_resp_psn_q;
  logic                 adm_resp_valid_q;
  logic                 adm_resp_ok_q;
  logic                 chain_resp_valid_q;
  logic                 chain_resp_has_q;
  logic [CHAIN_W-1:0]   chain_resp_dist_q;
  qh_ctx_snd_t          gather_q;
  logic                 set_pending;
  logic                 pin_valid_d;
  logic                 pin_acquire_d;
  logic                 dirty_d;
  logic                 error_d;
  logic                 error_q;

  assign cnt = count[s1_idx];
  assign hd = head[s1_idx];

  always_comb begin
    window = cfg.window;
    if (st.snd.cwnd != '0 && st.snd.cwnd < cfg.window) window = st.snd.cwnd;
  end

  assign adm_offset = s1_psn - st.snd.una;
  assign chain_diff = s1_psn - chains[s1_path];
  assign chain_fits = (chain_diff[PSN_W-1:CHAIN_W-1] == '0) ||
      (chain_diff[PSN_W-1:CHAIN_W-1] == '1);
  assign ack_advances = psn_lt(st.snd.una, s1_psn) && !psn_lt(st.snd.next_psn, s1_psn);
  assign msg_fits = (cnt < COUNT_W'(MSG_TABLE_REQ));

  // Head message: acknowledged, or the one that failed
  assign head_acked = psn_lt(msg_rd.last_psn, st.snd.una);
  assign head_failed = st.snd.error && !st.err_done && !psn_lt(msg_rd.last_psn, st.err_psn);

  always_comb begin
    complete_go = 1'b0;
    complete_status = CQE_OK;
    if (cnt != '0) begin
      if (msg_rd.flushed) begin
        complete_go = 1'b1;
        complete_status = CQE_FLUSHED;
      end else if (head_acked) begin
        complete_go = 1'b1;
        complete_status = CQE_OK;
      end else if (head_failed) begin
        complete_go = 1'b1;
        complete_status = st.err_status;
      end else if (st.snd.error && st.err_done) begin
        complete_go = 1'b1;
        complete_status = CQE_FLUSHED;
      end
    end
  end

  always_comb begin
    state_we = 1'b0;
    state_wr = st;
    chain_we = 1'b0;
    chain_wr = chains;
    msg_we = 1'b0;
    msg_wr = '0;
    msg_waddr = {s1_idx, SLOT_W'(hd + SLOT_W'(cnt))};
    set_pending = 1'b0;
    pin_valid_d = 1'b0;
    pin_acquire_d = 1'b0;
    dirty_d = 1'b0;
    error_d = 1'b0;
    timeout_d = 1'b0;
    exceeded_d = 1'b0;
    block_d = 1'b0;
    unblock_d = 1'b0;
    rtx_push = 1'b0;
    rtx_in = '{idx: s1_idx, conn: st.conn, psn: st.snd.una, first_psn: st.head_first,
               wqe_index: msg_rd.wqe_index};
    stamp_touch = 1'b0;
    cqe_push = 1'b0;
    cqe_in = '0;

    unique case (s1_op)
      STEP_FILL: begin
        state_we = 1'b1;
        state_wr = '0;
        state_wr.conn = s1_conn;
        state_wr.snd = s1_fill_snd;
        state_wr.err_done = s1_fill_snd.error;
        state_wr.err_status = CQE_FLUSHED;
        state_wr.sent_next = s1_fill_snd.next_psn;
        state_wr.head_first = s1_fill_snd.next_psn;
      end

      STEP_ACK: begin
        if (s1_conn == st.conn) begin
          state_we = 1'b1;
          dirty_d = 1'b1;
          if (ack_advances) begin
            state_wr.snd.una = s1_psn;
            state_wr.snd.retries = '0;
            stamp_touch = 1'b1;
          end
          if (s1_nak && s1_nak_reason == NAK_ACCESS && !st.snd.error &&
              !psn_lt(s1_psn2, state_wr.snd.una) && psn_lt(s1_psn2, st.snd.next_psn)) begin
            error_d = 1'b1;
            state_wr.snd.error = 1'b1;
            state_wr.err_status = CQE_REMOTE_ACCESS;
            state_wr.err_psn = s1_psn2;
          end
          if (cnt != '0) set_pending = 1'b1;
        end
      end

      STEP_LERR: begin
        if (!st.snd.error) begin
          error_d = 1'b1;
          state_we = 1'b1;
          dirty_d = 1'b1;
          state_wr.snd.error = 1'b1;
          state_wr.err_status = s1_status;
          state_wr.err_psn = s1_psn;
        end
        if (cnt != '0) set_pending = 1'b1;
      end

      STEP_COMPLETE: begin
        if (complete_go) begin
          state_we = 1'b1;
          dirty_d = 1'b1;
          state_wr.snd.sq_comp = msg_rd.wqe_index + 1'b1;
          state_wr.head_first = msg_rd.last_psn + 1'b1;
          if (!msg_rd.flushed && !head_acked && head_failed) state_wr.err_done = 1'b1;
          cqe_push = 1'b1;
          cqe_in.cq = st.cq;
          cqe_in.cqe.conn = st.conn;
          cqe_in.cqe.opcode = msg_rd.opcode;
          cqe_in.cqe.status = complete_status;
          cqe_in.cqe.wqe_index = msg_rd.wqe_index;
          if (cnt != COUNT_W'(1)) set_pending = 1'b1;
          else pin_valid_d = 1'b1;
          if (blocked[s1_idx] && cnt <= COUNT_W'(BLOCK_AT)) unblock_d = 1'b1;
        end
      end

      STEP_CHAIN: begin
        if (s1_vc == 1'b0) begin
          chain_we = 1'b1;
          chain_wr[s1_path] = s1_psn;
        end
        if (!psn_lt(s1_psn, st.sent_next)) begin
          state_we = 1'b1;
          state_wr.sent_next = s1_psn + 1'b1;
        end
      end

      // Resend the oldest packet, or fail it at the limit
      STEP_TIMEOUT: begin
        if (cnt != '0 && !st.snd.error && psn_lt(st.snd.una, st.sent_next)) begin
          state_we = 1'b1;
          dirty_d = 1'b1;
          timeout_d = 1'b1;
          if (st.snd.retries >= cfg.retry_limit) begin
            exceeded_d = 1'b1;
            error_d = 1'b1;
            state_wr.snd.error = 1'b1;
            state_wr.err_status = CQE_RETRY_EXCEEDED;
            state_wr.err_psn = st.snd.una;
            set_pending = 1'b1;
          end else begin
            state_wr.snd.retries = st.snd.retries + 1'b1;
            rtx_push = 1'b1;
          end
        end
      end

      STEP_MSG: begin
        if (msg_fits) begin
          state_we = 1'b1;
          dirty_d = 1'b1;
          state_wr.cq = s1_cq;
          msg_we = 1'b1;
          msg_wr.opcode = s1_opcode;
          msg_wr.wqe_index = s1_wqe_index;
          if (st.snd.error) begin
            msg_wr.flushed = 1'b1;
            msg_wr.last_psn = st.snd.next_psn;
            set_pending = 1'b1;
          end else begin
            msg_wr.last_psn = st.snd.next_psn + PSN_W'(s1_npkts) - 1'b1;
            state_wr.snd.next_psn = st.snd.next_psn + PSN_W'(s1_npkts);
          end
          if (cnt == '0) begin
            pin_valid_d = 1'b1;
            pin_acquire_d = 1'b1;
            state_wr.head_first = st.snd.next_psn;
            stamp_touch = 1'b1;
          end
          if (!blocked[s1_idx] && cnt + 1'b1 >= COUNT_W'(BLOCK_AT)) block_d = 1'b1;
        end
      end

      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Stage 1: commit
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_byp_valid <= 1'b0;
      chain_byp_valid <= 1'b0;
      pending <= '0;
      blocked <= '0;
      head <= '0;
      count <= '0;
      chain_has <= '0;
    end else begin
      state_byp_valid <= state_we;
      chain_byp_valid <= chain_we;

      if (s0_op == STEP_COMPLETE) pending[s0_idx] <= 1'b0;
      if (set_pending) pending[s1_idx] <= 1'b1;
      if (block_d) blocked[s1_idx] <= 1'b1;
      if (unblock_d) blocked[s1_idx] <= 1'b0;

      unique case (s1_op)
        STEP_FILL: begin
          head[s1_idx] <= '0;
          count[s1_idx] <= '0;
          chain_has[s1_idx] <= '0;
          pending[s1_idx] <= 1'b0;
          blocked[s1_idx] <= 1'b0;
        end
        STEP_MSG: if (msg_fits) count[s1_idx] <= cnt + 1'b1;
        STEP_COMPLETE: begin
          if (complete_go) begin
            head[s1_idx] <= hd + 1'b1;
            count[s1_idx] <= cnt - 1'b1;
          end
        end
        STEP_CHAIN: if (s1_vc == 1'b0) chain_has[s1_idx][s1_path] <= 1'b1;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    state_byp_idx <= s1_idx;
    state_byp <= state_wr;
    chain_byp_idx <= s1_idx;
    chain_byp <= chain_wr;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      msg_resp_valid_q <= 1'b0;
      adm_resp_valid_q <= 1'b0;
      chain_resp_valid_q <= 1'b0;
    end else begin
      msg_resp_valid_q <= (s1_op == STEP_MSG);
      adm_resp_valid_q <= (s1_op == STEP_ADM);
      chain_resp_valid_q <= (s1_op == STEP_CHAIN);
    end
  end

  always_ff @(posedge clk) begin
    msg_resp_ok_q <= msg_fits;
    msg_resp_flush_q <= st.snd.error;
    msg_resp_psn_q <= st.snd.next_psn;
    // A connection in error admits the rest of a message already started, so qh_tx never waits on
    // a window that can no longer open. Later messages are flushed at their start instead.
    adm_resp_ok_q <= st.snd.error || (adm_offset < PSN_W'(window));
    chain_resp_has_q <= (s1_vc == 1'b0) && chain_has[s1_idx][s1_path] && chain_fits && (chain_diff != '0);
    chain_resp_dist_q <= chain_diff[CHAIN_W-1:0];
    gather_q <= st.snd;
  end

  assign tx.msg_resp_valid = msg_resp_valid_q;
  assign tx.msg_resp_ok = msg_resp_ok_q;
  assign tx.msg_resp_flush = msg_resp_flush_q;
  assign tx.msg_resp_psn = msg_resp_psn_q;
  assign tx.adm_resp_valid = adm_resp_valid_q;
  assign tx.adm_resp_ok = adm_resp_ok_q;
  assign tx.chain_resp_valid = chain_resp_valid_q;
  assign tx.chain_resp_has = chain_resp_has_q;
  assign tx.chain_resp_dist = chain_resp_dist_q;

  // Gather answers two cycles after its request
  assign fill.gather_snd = gather_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill.snd_dirty <= 1'b0;
      pin.valid <= 1'b0;
    end else begin
      fill.snd_dirty <= dirty_d;
      pin.valid <= pin_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    fill.snd_dirty_idx <= s1_idx;
    pin.idx <= s1_idx;
    pin.acquire <= pin_acquire_d;
  end

  assign pin.is_long = 1'b1;

  // ---------------------------------------------------------------------------
  // Completions
  // ---------------------------------------------------------------------------

  qh_fifo #(
      .WIDTH($bits(cqe_entry_t)),
      .DEPTH(CQE_FIFO_DEPTH)
  ) u_cqe_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cqe_push),
      .in_ready (cqe_room),
      .in_data  (cqe_in),
      .out_valid(cqe.valid),
      .out_ready(cqe.ready),
      .out_data (cqe_out),
      .count    (cqe_level)
  );

  assign cqe.cq = cqe_out.cq;
  assign cqe.cqe = cqe_out.cqe;

  // ---------------------------------------------------------------------------
  // Retransmission timer
  // ---------------------------------------------------------------------------

  logic                 touch_q;
  logic [CTX_IDX_W-1:0] touch_idx_q;

  assign stamp_we = stamp_touch || scan_fire;

  qh_ram_1r1w #(
      .WIDTH(TIME_W),
      .DEPTH(CTX_ENTRIES)
  ) u_stamp_ram (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(scan_idx),
      .rd_data(scan_stamp),
      .wr_en  (stamp_we),
      .wr_addr(stamp_touch ? s1_idx : scan_idx_q),
      .wr_data(now)
  );

  // A stamp written in the last two cycles may not be in the word just read
  assign scan_fire = armed[scan_idx_q] && !expired[scan_idx_q] && !stamp_touch &&
      ((now - scan_stamp) >= cfg.retry_timeout) &&
      !(touch_q && touch_idx_q == scan_idx_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed <= '0;
      expired <= '0;
      now <= '0;
      scan_idx <= '0;
      scan_idx_q <= '0;
      touch_q <= 1'b0;
      touch_idx_q <= '0;
    end else begin
      now <= now + 1'b1;
      scan_idx <= scan_idx + 1'b1;
      scan_idx_q <= scan_idx;
      touch_q <= stamp_touch;
      touch_idx_q <= s1_idx;

      if (scan_fire) expired[scan_idx_q] <= 1'b1;
      if (s0_op == STEP_TIMEOUT) expired[s0_idx] <= 1'b0;

      unique case (s1_op)
        STEP_FILL: begin
          armed[s1_idx] <= 1'b0;
          expired[s1_idx] <= 1'b0;
        end
        STEP_MSG: if (msg_fits && cnt == '0) armed[s1_idx] <= 1'b1;
        STEP_COMPLETE: if (complete_go && cnt == COUNT_W'(1)) armed[s1_idx] <= 1'b0;
        default: ;
      endcase
    end
  end

  qh_fifo #(
      .WIDTH($bits(rtx_entry_t)),
      .DEPTH(4)
  ) u_rtx_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rtx_push),
      .in_ready (rtx_room),
      .in_data  (rtx_in),
      .out_valid(tx.rtx_valid),
      .out_ready(tx.rtx_ready),
      .out_data (rtx_out),
      .count    (rtx_level)
  );

  assign tx.rtx_idx = rtx_out.idx;
  assign tx.rtx_conn = rtx_out.conn;
  assign tx.rtx_psn = rtx_out.psn;
  assign tx.rtx_first_psn = rtx_out.first_psn;
  assign tx.rtx_wqe_index = rtx_out.wqe_index;

  // Blocking on a deep message table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sq.block_valid <= 1'b0;
      sq.unblock_valid <= 1'b0;
    end else begin
      sq.block_valid <= block_d;
      sq.unblock_valid <= unblock_d;
    end
  end

  always_ff @(posedge clk) begin
    sq.block_conn <= st.conn;
    sq.unblock_conn <= st.conn;
  end

  // Errors are flushed through the message table, so qh_sq keeps handing the work over
  assign sq.error_valid = 1'b0;
  assign sq.error_conn = '0;

  logic timeout_q;
  logic exceeded_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_q <= 1'b0;
      timeout_q <= 1'b0;
      exceeded_q <= 1'b0;
    end else begin
      error_q <= error_d;
      timeout_q <= timeout_d;
      exceeded_q <= exceeded_d;
    end
  end

  always_comb begin
    ev = '0;
    ev[EV_CONN_ERROR] = error_q;
    ev[EV_TIMEOUT] = timeout_q;
    ev[EV_RETRY_EXCEEDED] = exceeded_q;
  end

endmodule
