// Unit testbench for qh_rel: random message starts, admissions, chains, acknowledgments, NAKs,
// local errors, fills and gathers on a few cache entries, checked against a model of the sender
// rules in the interface specification (Reliability, Completion order, Receive checks and errors).
module tb_qh_rel;
  import qh_pkg::*;

  localparam int unsigned N_IDX = 4;
  localparam int unsigned CYCLES = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  qh_cfg_t cfg;
  qh_events_t ev;

  qh_rel_tx_if tx ();
  qh_ack_if ack ();
  qh_ctx_fill_if fill ();
  qh_ctx_pin_if pin ();
  qh_sq_rel_if sq ();
  qh_cqe_if cqe ();

  qh_rel dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .tx   (tx),
      .ack  (ack),
      .fill (fill),
      .pin  (pin),
      .sq   (sq),
      .cqe  (cqe),
      .ev   (ev)
  );

  always #1 clk = ~clk;

  // Model state per entry
  typedef struct {
    logic [CTX_IDX_W-1:0] idx;
    logic [CONN_W-1:0]    conn;
    logic [PSN_W-1:0]     una;
    logic [PSN_W-1:0]     next_psn;
    logic [PSN_W-1:0]     sent;
    logic                 error;
    qh_cqe_status_e       err_status;
    logic [PSN_W-1:0]     err_psn;
    logic                 err_done;
    logic [WQE_IDX_W-1:0] sq_comp;
    logic [WQE_IDX_W-1:0] wqe_next;
    logic [PSN_W-1:0]     head_first;
    int                   resends;
    int                   pins;
    logic [N_PATHS-1:0]   chain_has;
    logic [PSN_W-1:0]     chain_psn[N_PATHS];
  } entry_t;

  typedef struct {
    logic [PSN_W-1:0]     last;
    logic [7:0]           opcode;
    logic [WQE_IDX_W-1:0] wqe;
    logic                 flushed;
  } msg_t;

  typedef struct {
    logic [CONN_W-1:0]    conn;
    logic [7:0]           opcode;
    logic [7:0]           status;
    logic [WQE_IDX_W-1:0] wqe;
  } cqe_t;

  entry_t ent[N_IDX];
  msg_t table_q[N_IDX][$];
  cqe_t expect_q[N_IDX][$];

  // Packets of messages accepted but not yet chained: psn, whether admitted
  logic [PSN_W-1:0] todo_q[N_IDX][$];

  int errors = 0;
  logic final_gather = 1'b0;
  int cqes_seen = 0;
  int cycle = 0;

  // Expected answers two cycles after each handshake
  typedef enum {
    R_MSG,
    R_ADM,
    R_CHAIN,
    R_GATHER
  } resp_kind_e;

  typedef struct {
    int         due;
    resp_kind_e kind;
    logic       ok;
    logic       flush;
    logic [PSN_W-1:0] psn;
    logic       has;
    logic [CHAIN_W-1:0] distance;
    qh_ctx_snd_t snd;
    int         idx;
    logic [7:0] opcode;
    logic [WQE_IDX_W-1:0] wqe;
    logic [15:0] npkts;
    logic       deferred;
  } resp_t;

  int deferred_msgs = 0;
  int timeout_entry = 0;
  int timeout_events = 0;
  int resends_total = 0;
  int exceeded_total = 0;

  resp_t resp_q[$];

  function automatic int find(logic [CTX_IDX_W-1:0] idx);
    for (int i = 0; i < N_IDX; i++) if (ent[i].idx == idx) return i;
    return -1;
  endfunction

  function automatic logic [CWND_W-1:0] window();
    return cfg.window;
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors < 20) begin
      $display("ERROR cycle %0d: %s", cycle, what);
      $fflush();
    end
    if (errors > 50) $fatal(1, "FAIL tb_qh_rel: too many errors");
  endfunction

  // Retire every message that can complete, in order
  function automatic void settle(int e);
    while (table_q[e].size() != 0) begin
      msg_t m = table_q[e][0];
      cqe_t c;
      c.conn = ent[e].conn;
      c.opcode = m.opcode;
      c.wqe = m.wqe;
      if (m.flushed) c.status = CQE_FLUSHED;
      else if (psn_lt(m.last, ent[e].una)) c.status = CQE_OK;
      else if (ent[e].error && !ent[e].err_done && !psn_lt(m.last, ent[e].err_psn)) begin
        c.status = ent[e].err_status;
        ent[e].err_done = 1'b1;
      end else if (ent[e].error && ent[e].err_done) c.status = CQE_FLUSHED;
      else break;
      void'(table_q[e].pop_front());
      ent[e].head_first = m.last + 1'b1;
      expect_q[e].push_back(c);
      ent[e].sq_comp = m.wqe + 1'b1;
    end
  endfunction

  function automatic void apply_msg(int e, logic [7:0] opcode, logic [WQE_IDX_W-1:0] wqe,
                                    logic [15:0] npkts);
    msg_t m;
    if (table_q[e].size() == 0) ent[e].head_first = ent[e].next_psn;
    m.opcode = opcode;
    m.wqe = wqe;
    m.flushed = ent[e].error;
    if (ent[e].error) m.last = ent[e].next_psn;
    else begin
      m.last = ent[e].next_psn + PSN_W'(npkts) - 1'b1;
      for (int k = 0; k < npkts; k++) todo_q[e].push_back(ent[e].next_psn + PSN_W'(k));
      ent[e].next_psn = ent[e].next_psn + PSN_W'(npkts);
    end
    table_q[e].push_back(m);
    settle(e);
  endfunction

  // Handshake monitor: applies each accepted operation to the model in acceptance order
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if (fill.gather_valid) begin
        resp_t r;
        int e;
        e = find(fill.gather_idx);
        r = '{kind: R_GATHER, snd: '0, default: 0};
        r.due = cycle + 2;
        r.idx = e;
        r.snd = '0;
        r.snd.next_psn = ent[e].next_psn;
        r.snd.una = ent[e].una;
        r.snd.error = ent[e].error;
        r.snd.sq_comp = ent[e].sq_comp;
        resp_q.push_back(r);
      end

      if (ack.valid && ack.ready) begin
        int e;
        e = find(ack.idx);
        if (ack.conn == ent[e].conn) begin
          if (psn_lt(ent[e].una, ack.cum_psn) && !psn_lt(ent[e].next_psn, ack.cum_psn))
            ent[e].una = ack.cum_psn;
          if (ack.nak && ack.nak_reason == NAK_ACCESS && !ent[e].error &&
              !psn_lt(ack.nak_psn, ent[e].una) && psn_lt(ack.nak_psn, ent[e].next_psn)) begin
            ent[e].error = 1'b1;
            ent[e].err_status = CQE_REMOTE_ACCESS;
            ent[e].err_psn = ack.nak_psn;
          end
          settle(e);
        end
      end

      if (tx.lerr_valid) begin
        int e;
        e = find(tx.lerr_idx);
        if (!ent[e].error) begin
          ent[e].error = 1'b1;
          ent[e].err_status = tx.lerr_status;
          ent[e].err_psn = tx.lerr_psn;
        end
        settle(e);
      end

      // A message is applied at once when the outcome is certain. The design may hold completed
      // messages in its table for a few cycles, so when the table plus the completions not yet
      // seen reach the limit, the design's answer decides and the message is applied with it.
      if (tx.msg_valid && tx.msg_ready) begin
        resp_t r;
        int e;
        e = find(tx.msg_idx);
        r = '{kind: R_MSG, snd: '0, default: 0};
        r.due = cycle + 2;
        r.idx = e;
        r.opcode = tx.msg_opcode;
        r.wqe = tx.msg_wqe_index;
        r.npkts = tx.msg_npkts;
        r.ok = (table_q[e].size() < MSG_TABLE_REQ);
        r.deferred = r.ok && (table_q[e].size() + expect_q[e].size() >= MSG_TABLE_REQ);
        r.flush = ent[e].error;
        r.psn = ent[e].next_psn;
        if (r.deferred) deferred_msgs++;
        else if (r.ok) apply_msg(e, r.opcode, r.wqe, r.npkts);
        resp_q.push_back(r);
      end

      if (tx.adm_valid && tx.adm_ready) begin
        resp_t r;
        int e;
        e = find(tx.adm_idx);
        r = '{kind: R_ADM, snd: '0, default: 0};
        r.due = cycle + 2;
        r.idx = e;
        r.ok = ent[e].error || ((tx.adm_psn - ent[e].una) < PSN_W'(window()));
        resp_q.push_back(r);
      end

      if (tx.chain_valid && tx.chain_ready) begin
        resp_t r;
        logic [PSN_W-1:0] diff;
        int e;
        e = find(tx.chain_idx);
        r = '{kind: R_CHAIN, snd: '0, default: 0};
        r.due = cycle + 2;
        r.idx = e;
        diff = tx.chain_psn - ent[e].chain_psn[tx.chain_path];
        r.has = ent[e].chain_has[tx.chain_path] && diff != '0 &&
            (diff[PSN_W-1:CHAIN_W-1] == '0 || diff[PSN_W-1:CHAIN_W-1] == '1);
        r.distance = diff[CHAIN_W-1:0];
        ent[e].chain_has[tx.chain_path] = 1'b1;
        ent[e].chain_psn[tx.chain_path] = tx.chain_psn;
        if (psn_lt(ent[e].sent, tx.chain_psn + 1'b1)) ent[e].sent = tx.chain_psn + 1'b1;
        resp_q.push_back(r);
      end

      // Answers due now
      while (resp_q.size() != 0 && resp_q[0].due == cycle) begin
        resp_t r;
        r = resp_q.pop_front();
        unique case (r.kind)
          R_MSG: begin
            if (!tx.msg_resp_valid) fail("missing message answer");
            else if (r.deferred) begin
              deferred_msgs--;
              if (tx.msg_resp_ok) begin
                if (tx.msg_resp_flush != ent[r.idx].error) fail("message flush flag");
                else if (!ent[r.idx].error && tx.msg_resp_psn != ent[r.idx].next_psn)
                  fail("first PSN of a deferred message");
                apply_msg(r.idx, r.opcode, r.wqe, r.npkts);
              end
            end else if (tx.msg_resp_ok != r.ok)
              fail($sformatf("message ok %0b expected %0b", tx.msg_resp_ok, r.ok));
            else if (r.ok && tx.msg_resp_flush != r.flush) fail("message flush flag");
            else if (r.ok && !r.flush && tx.msg_resp_psn != r.psn)
              fail($sformatf("first PSN %0h expected %0h", tx.msg_resp_psn, r.psn));
          end
          R_ADM: begin
            if (!tx.adm_resp_valid || tx.adm_resp_ok != r.ok) fail($sformatf("admission answer %0b expected %0b (error %0b una %h)", tx.adm_resp_ok, r.ok, ent[r.idx].error, ent[r.idx].una));
          end
          R_CHAIN: begin
            if (!tx.chain_resp_valid || tx.chain_resp_has != r.has) fail("chain answer");
            else if (r.has && tx.chain_resp_dist != r.distance) fail("chain distance");
          end
          R_GATHER: begin
            if (fill.gather_snd.next_psn != r.snd.next_psn || fill.gather_snd.una != r.snd.una ||
                fill.gather_snd.error != r.snd.error ||
                (final_gather && fill.gather_snd.sq_comp != r.snd.sq_comp))
              fail("gathered sender group");
          end
        endcase
      end

      // Resends name the oldest unacknowledged packet and its message
      if (tx.rtx_valid && tx.rtx_ready) begin
        int e;
        e = find(tx.rtx_idx);
        ent[e].resends++;
        resends_total++;
        if (tx.rtx_psn != ent[e].una || tx.rtx_conn != ent[e].conn)
          fail($sformatf("resend of %h, oldest unacknowledged is %h", tx.rtx_psn, ent[e].una));
        else if (table_q[e].size() == 0) fail("resend with no message outstanding");
        else if (tx.rtx_first_psn != ent[e].head_first || tx.rtx_wqe_index != table_q[e][0].wqe)
          fail("resend names the wrong message");
      end

      // Retry limit: the oldest packet fails its message
      if (ev[EV_TIMEOUT]) timeout_events++;

      if (ev[EV_RETRY_EXCEEDED]) begin
        int e;
        exceeded_total++;
        e = timeout_entry;
        if (ent[e].resends != int'(cfg.retry_limit))
          fail($sformatf("retry limit after %0d resends", ent[e].resends));
        ent[e].error = 1'b1;
        ent[e].err_status = CQE_RETRY_EXCEEDED;
        ent[e].err_psn = ent[e].una;
        settle(e);
      end

      // Completion entries
      if (cqe.valid && cqe.ready) begin
        int e;
        e = -1;
        cqes_seen++;
        for (int i = 0; i < N_IDX; i++) if (ent[i].conn == cqe.cqe.conn) e = i;
        if (e < 0 || expect_q[e].size() == 0)
          fail($sformatf("unexpected completion conn %0h wqe %0d status %0d (model: table %0d error %0b una %h err_psn %h)", cqe.cqe.conn, cqe.cqe.wqe_index, cqe.cqe.status, (e < 0) ? -1 : table_q[e].size(), ent[e].error, ent[e].una, ent[e].err_psn));
        else begin
          cqe_t c;
          c = expect_q[e].pop_front();
          if (c.status != cqe.cqe.status || c.wqe != cqe.cqe.wqe_index || c.opcode != cqe.cqe.opcode)
            fail($sformatf("completion conn %0h wqe %0d status %0d, expected wqe %0d status %0d",
                           cqe.cqe.conn, cqe.cqe.wqe_index, cqe.cqe.status, c.wqe, c.status));
          if (cqe.cq != 6'(e)) fail("completion queue number");
        end
      end

      // Pins
      if (pin.valid) begin
        int e;
        e = find(pin.idx);
        if (!pin.is_long) fail("short pin from qh_rel");
        if (pin.acquire) ent[e].pins++;
        else ent[e].pins--;
        if (ent[e].pins < 0 || ent[e].pins > 1) fail("pin count");
      end
    end
  end

  // Stimulus
  task automatic do_fill(int e);
    qh_ctx_rec_t rec;
    rec = '0;
    ent[e].conn = 16'(e * 64 + $urandom_range(0, 63) * 256);
    ent[e].una = PSN_W'($urandom);
    if ($urandom_range(0, 3) == 0) ent[e].una = '1 - PSN_W'($urandom_range(0, 20));
    ent[e].next_psn = ent[e].una;
    ent[e].sent = ent[e].una;
    ent[e].error = 1'b0;
    ent[e].err_done = 1'b0;
    ent[e].sq_comp = 16'($urandom);
    ent[e].wqe_next = ent[e].sq_comp;
    ent[e].chain_has = '0;
    table_q[e].delete();
    todo_q[e].delete();
    rec.snd.next_psn = ent[e].next_psn;
    rec.snd.una = ent[e].una;
    rec.snd.sq_comp = ent[e].sq_comp;
    fill.fill_valid <= 1'b1;
    fill.fill_idx <= ent[e].idx;
    fill.fill_conn <= ent[e].conn;
    fill.fill_rec <= rec;
    @(posedge clk);
    fill.fill_valid <= 1'b0;
    @(posedge clk);
  endtask

  // Each valid is assigned once per step, because a clear followed by a set of the same valid in
  // one time step is lost in this simulator.
  task automatic tx_driver();
    repeat (CYCLES) begin
      int e;
      int choice;
      logic want_msg;
      logic want_adm;
      logic want_chain;
      logic want_lerr;
      e = $urandom_range(0, N_IDX - 1);
      choice = $urandom_range(0, 99);
      want_msg = (choice < 20 && table_q[e].size() < MSG_TABLE);
      want_adm = !want_msg && choice < 60 && todo_q[e].size() != 0;
      want_chain = !want_msg && !want_adm && choice < 90 && todo_q[e].size() != 0 &&
          (todo_q[e][0] - ent[e].una) < PSN_W'(window());
      want_lerr = !want_msg && !want_adm && !want_chain && choice == 95 && !ent[e].error &&
          todo_q[e].size() != 0;
      tx.msg_valid <= want_msg;
      tx.adm_valid <= want_adm;
      tx.chain_valid <= want_chain;
      tx.lerr_valid <= want_lerr;
      if (want_msg) begin
        tx.msg_idx <= ent[e].idx;
        tx.msg_conn <= ent[e].conn;
        tx.msg_opcode <= 8'($urandom_range(0, 1));
        tx.msg_wqe_index <= ent[e].wqe_next;
        tx.msg_npkts <= 16'($urandom_range(1, 6));
        tx.msg_cq <= 6'(e);
        ent[e].wqe_next = ent[e].wqe_next + 1'b1;
        do @(posedge clk); while (!tx.msg_ready);
      end else if (want_adm) begin
        tx.adm_idx <= ent[e].idx;
        tx.adm_psn <= todo_q[e][0];
        do @(posedge clk); while (!tx.adm_ready);
      end else if (want_chain) begin
        tx.chain_idx <= ent[e].idx;
        tx.chain_psn <= todo_q[e].pop_front();
        tx.chain_path <= 2'($urandom);
        tx.chain_vc <= 1'b0;
        do @(posedge clk); while (!tx.chain_ready);
      end else begin
        tx.lerr_idx <= ent[e].idx;
        if (want_lerr) tx.lerr_psn <= todo_q[e][0];
        tx.lerr_status <= CQE_LOCAL_ACCESS;
        @(posedge clk);
      end
    end
  endtask

  task automatic ack_driver();
    repeat (CYCLES * 4) begin
      int e;
      logic [PSN_W-1:0] limit;
      logic [PSN_W-1:0] span;
      logic want;
      e = $urandom_range(0, N_IDX - 1);
      limit = ent[e].sent;
      if (ent[e].error && psn_lt(ent[e].err_psn, limit)) limit = ent[e].err_psn;
      span = limit - ent[e].una;
      want = !psn_lt(limit, ent[e].una) && $urandom_range(0, 3) != 0;
      ack.valid <= want;
      if (want) begin
        ack.idx <= ent[e].idx;
        ack.conn <= ($urandom_range(0, 30) == 0) ? ent[e].conn ^ 16'h1 : ent[e].conn;
        ack.cum_psn <= ent[e].una + PSN_W'($urandom_range(0, int'(span)));
        ack.nak <= 1'b0;
        ack.nak_reason <= NAK_NONE;
        ack.nak_psn <= '0;
        ack.marks <= '0;
        if ($urandom_range(0, 60) == 0 && span != 0) begin
          ack.nak <= 1'b1;
          ack.nak_reason <= NAK_ACCESS;
          ack.nak_psn <= limit - 1'b1;
        end
        do @(posedge clk); while (!ack.ready);
      end else begin
        @(posedge clk);
      end
    end
  endtask

  task automatic gather_driver();
    repeat (CYCLES) begin
      repeat ($urandom_range(20, 80)) @(posedge clk);
      while (deferred_msgs != 0 || tx.msg_valid) @(posedge clk);
      fill.gather_valid <= 1'b1;
      fill.gather_idx <= ent[$urandom_range(0, N_IDX - 1)].idx;
      @(posedge clk);
      fill.gather_valid <= 1'b0;
    end
  endtask

  initial begin
    cfg = '0;
    cfg.window = 9'($urandom_range(4, 16));
    cfg.retry_timeout = 24'hFF_FFFF;
    cfg.retry_limit = 4'd7;
    tx.msg_valid = 1'b0;
    tx.adm_valid = 1'b0;
    tx.chain_valid = 1'b0;
    tx.lerr_valid = 1'b0;
    tx.rtx_ready = 1'b1;
    ack.valid = 1'b0;
    fill.fill_valid = 1'b0;
    fill.gather_valid = 1'b0;
    cqe.ready = 1'b1;
    for (int i = 0; i < N_IDX; i++) begin
      ent[i].idx = CTX_IDX_W'(i * 37 + 5);
      ent[i].pins = 0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int i = 0; i < N_IDX; i++) do_fill(i);
    repeat (4) @(posedge clk);

    fork
      tx_driver();
      ack_driver();
      gather_driver();
      forever begin
        cqe.ready <= ($urandom_range(0, 3) != 0);
        @(posedge clk);
      end
    join_any
    disable fork;
    $display("stimulus done at cycle %0d", cycle);
    tx.msg_valid <= 1'b0;
    tx.adm_valid <= 1'b0;
    tx.chain_valid <= 1'b0;
    tx.lerr_valid <= 1'b0;
    ack.valid <= 1'b0;
    fill.gather_valid <= 1'b0;
    cqe.ready <= 1'b1;
    @(posedge clk);

    // Drain: acknowledge everything that was sent, then flush what was never sent
    for (int round = 0; round < 4; round++) begin
      for (int e = 0; e < N_IDX; e++) begin
        logic [PSN_W-1:0] limit;
        limit = ent[e].sent;
        if (ent[e].error && psn_lt(ent[e].err_psn, limit)) limit = ent[e].err_psn;
        ack.valid <= 1'b1;
        ack.idx <= ent[e].idx;
        ack.conn <= ent[e].conn;
        ack.cum_psn <= limit;
        ack.nak <= 1'b0;
        do @(posedge clk); while (!ack.ready);
        ack.valid <= 1'b0;
        @(posedge clk);
        if (!ent[e].error && todo_q[e].size() != 0) begin
          tx.lerr_valid <= 1'b1;
          tx.lerr_idx <= ent[e].idx;
          tx.lerr_psn <= todo_q[e][0];
          tx.lerr_status <= CQE_HOST_ERROR;
          @(posedge clk);
          tx.lerr_valid <= 1'b0;
        end
      end
      repeat (200) @(posedge clk);
    end

    $display("drain done at cycle %0d", cycle);

    // Timeouts: one connection sends three messages and hears nothing back
    cfg.retry_timeout = 24'd300;
    cfg.retry_limit = 4'd2;
    timeout_entry = 1;
    do_fill(1);
    ent[1].resends = 0;
    for (int m = 0; m < 3; m++) begin
      tx.msg_valid <= 1'b1;
      tx.msg_idx <= ent[1].idx;
      tx.msg_conn <= ent[1].conn;
      tx.msg_opcode <= 8'd0;
      tx.msg_wqe_index <= ent[1].wqe_next;
      tx.msg_npkts <= 16'd2;
      tx.msg_cq <= 6'd1;
      ent[1].wqe_next = ent[1].wqe_next + 1'b1;
      do @(posedge clk); while (!tx.msg_ready);
      tx.msg_valid <= 1'b0;
      repeat (3) @(posedge clk);
    end
    while (todo_q[1].size() != 0) begin
      tx.chain_valid <= 1'b1;
      tx.chain_idx <= ent[1].idx;
      tx.chain_psn <= todo_q[1].pop_front();
      tx.chain_path <= 2'd0;
      tx.chain_vc <= 1'b0;
      do @(posedge clk); while (!tx.chain_ready);
      tx.chain_valid <= 1'b0;
      @(posedge clk);
    end

    // First resend, then progress on one packet restarts the count
    repeat (700) @(posedge clk);
    if (ent[1].resends == 0) fail("no resend after the timeout");
    ack.valid <= 1'b1;
    ack.idx <= ent[1].idx;
    ack.conn <= ent[1].conn;
    ack.cum_psn <= ent[1].una + 1'b1;
    ack.nak <= 1'b0;
    do @(posedge clk); while (!ack.ready);
    ack.valid <= 1'b0;
    ent[1].resends = 0;
    repeat (3000) @(posedge clk);
    if (!ent[1].error) fail("retry limit not reached");
    repeat (200) @(posedge clk);
    // Completion index travels with the record
    final_gather = 1'b1;
    for (int e = 0; e < N_IDX; e++) begin
      fill.gather_valid <= 1'b1;
      fill.gather_idx <= ent[e].idx;
      @(posedge clk);
      fill.gather_valid <= 1'b0;
      repeat (3) @(posedge clk);
    end

    for (int e = 0; e < N_IDX; e++) begin
      if (table_q[e].size() != 0) fail($sformatf("entry %0d left %0d messages", e, table_q[e].size()));
      if (expect_q[e].size() != 0) fail($sformatf("entry %0d missing %0d completions", e, expect_q[e].size()));
      if (ent[e].pins != 0) fail($sformatf("entry %0d holds %0d pins", e, ent[e].pins));
    end
    if (cqes_seen < 100) fail($sformatf("only %0d completions", cqes_seen));

    // Every timeout either resends or fails the connection, and each is counted once
    if (timeout_events != resends_total + exceeded_total || exceeded_total == 0)
      fail($sformatf("%0d timeout events for %0d resends and %0d retry-limit failures",
                     timeout_events, resends_total, exceeded_total));
    $display("qh_rel unit test: %0d completions, %0d errors", cqes_seen, errors);
    if (errors == 0) $display("PASS tb_qh_rel");
    else $display("FAIL tb_qh_rel");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (CYCLES * 20) @(posedge clk);
    $display("FAIL tb_qh_rel: watchdog (msg %b adm %b chain %b ack %b pending %0d)", tx.msg_valid, tx.adm_valid, tx.chain_valid, ack.valid, $countones(dut.pending));
    $finish;
  end

endmodule
