// Unit testbench of qh_reseq against a sequential model of the receive window
module tb_qh_reseq;
  import qh_pkg::*;

  localparam int unsigned CONNS = 6;
  localparam int unsigned SPAN = 48;
  localparam int unsigned PKTS = 160;
  localparam int unsigned WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  qh_cfg_t cfg;
  qh_events_t ev;

  always #1 clk = ~clk;

  qh_reseq_if chk ();
  qh_placed_if placed ();
  qh_ctx_fill_if fill ();
  qh_ctx_pin_if pin ();
  qh_ackreq_if ackreq ();
  qh_cqe_if cqe ();

  qh_reseq dut (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .chk   (chk),
      .placed(placed),
      .fill  (fill),
      .pin   (pin),
      .ackreq(ackreq),
      .cqe   (cqe),
      .ev    (ev)
  );

  // ---------------------------------------------------------------------------
  // Reference: one window per connection, kept by connection so it survives eviction
  // ---------------------------------------------------------------------------

  typedef struct {
    int unsigned idx;
    logic resident;
    logic [PSN_W-1:0] base;
    logic [PSN_W-1:0] epsn;
    bit received[logic [PSN_W-1:0]];
    bit placed[logic [PSN_W-1:0]];
    bit nak_ok[logic [PSN_W-1:0]];
    int unsigned pins;
    int unsigned pending;
    logic [PSN_W-1:0] acked;
  } conn_t;

  conn_t conns[CONNS];
  int unsigned idx_conn[CTX_ENTRIES];
  qh_rcv_record_t records[CONNS][logic [PSN_W-1:0]];
  logic [PSN_W-1:0] record_order[CONNS][$];

  int unsigned errors = 0;
  int unsigned checks_new = 0;
  int unsigned checks_dup = 0;
  int unsigned checks_window = 0;
  int unsigned acks_seen = 0;
  int unsigned naks_seen = 0;
  int unsigned cqes_seen = 0;
  int unsigned evictions = 0;
  int unsigned pins_total = 0;
  int unsigned placed_total = 0;

  function automatic logic [CONN_W-1:0] conn_id(int unsigned c);
    return CONN_W'(16'h0100 + c);
  endfunction

  function automatic qh_chk_result_e model_check(int unsigned c, logic [PSN_W-1:0] p);
    logic [PSN_W-1:0] off;
    off = p - conns[c].epsn;
    if (off[PSN_W-1]) return CHK_DUP;
    if (off >= PSN_W'(WINDOW)) return CHK_WINDOW;
    if (conns[c].received.exists(p)) return CHK_DUP;
    return CHK_NEW;
  endfunction

  task automatic model_advance(int unsigned c);
    while (conns[c].placed.exists(conns[c].epsn)) begin
      conns[c].placed.delete(conns[c].epsn);
      conns[c].received.delete(conns[c].epsn);
      conns[c].epsn = conns[c].epsn + 1'b1;
    end
  endtask

  task automatic fail(string what);
    errors++;
    $error("%s", what);
  endtask

  // ---------------------------------------------------------------------------
  // Responses: check answers, acknowledgments, records, pins
  // ---------------------------------------------------------------------------

  qh_chk_result_e chk_expect[$];
  int unsigned chk_conn_q[$];

  always @(posedge clk) begin
    if (rst_n && chk.chk_resp_valid) begin
      if (chk_expect.size() == 0) begin
        fail("check answer with no check outstanding");
      end else begin
        qh_chk_result_e want;
        want = chk_expect.pop_front();
        void'(chk_conn_q.pop_front());
        if (chk.chk_resp_result != want)
          fail($sformatf("check answered %s, model %s", chk.chk_resp_result.name(), want.name()));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && ackreq.valid && ackreq.ready) begin
      int c;
      logic [PSN_W-1:0] passed;
      acks_seen++;
      c = int'(ackreq.conn) - 16'h0100;
      if (c < 0 || c >= CONNS) begin
        fail($sformatf("acknowledgment for unknown connection %0h", ackreq.conn));
      end else begin
        if (ackreq.peer_conn != conn_id(c) + 16'h1000 || ackreq.peer_node != NODE_W'(c + 7))
          fail("acknowledgment names the wrong peer");
        // Every PSN before the cumulative point must be placed in the model
        passed = ackreq.cum_psn - conns[c].base;
        if (passed > (conns[c].epsn - conns[c].base))
          fail($sformatf("conn %0d acknowledged %0h past the model point %0h", c, ackreq.cum_psn,
                         conns[c].epsn));
        conns[c].acked = ackreq.cum_psn;
        if (ackreq.nak) begin
          naks_seen++;
          if (ackreq.nak_reason == NAK_LOST && !conns[c].nak_ok.exists(ackreq.nak_psn))
            fail($sformatf("conn %0d NAKed %0h, which was never a missing predecessor", c,
                           ackreq.nak_psn));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && cqe.valid && cqe.ready) begin
      int c;
      logic [PSN_W-1:0] want_psn;
      cqes_seen++;
      c = int'(cqe.cqe.conn) - 16'h0100;
      if (c < 0 || c >= CONNS || record_order[c].size() == 0) begin
        fail("record released that was never parked");
      end else begin
        want_psn = record_order[c].pop_front();
        if ((want_psn - conns[c].epsn) < 24'h80_0000 || want_psn == conns[c].epsn)
          fail($sformatf("conn %0d record %0h released before the cumulative point passed it", c,
                         want_psn));
        if (cqe.cqe.imm != records[c][want_psn].imm || cqe.cq != records[c][want_psn].cq ||
            cqe.cqe.opcode != CQE_OP_RECV_NOTIFY || cqe.cqe.length != records[c][want_psn].length)
          fail($sformatf("conn %0d record out of PSN order or corrupted", c));
        records[c].delete(want_psn);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && pin.valid) begin
      if (pin.acquire || pin.is_long) fail("unexpected pin change");
      pins_total++;
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  typedef struct {
    int unsigned c;
    logic [PSN_W-1:0] psn;
    int unsigned due;
    logic has_record;
  } place_t;

  place_t to_place[$];
  int unsigned cycle = 0;

  always @(posedge clk) cycle++;

  task automatic idle_inputs();
    chk.chk_valid <= 1'b0;
    chk.clr_valid <= 1'b0;
    chk.reack_valid <= 1'b0;
    chk.nak_valid <= 1'b0;
    chk.mark_valid <= 1'b0;
    placed.valid <= 1'b0;
    fill.fill_valid <= 1'b0;
    fill.gather_valid <= 1'b0;
  endtask

  task automatic fill_conn(int unsigned c, int unsigned idx);
    qh_ctx_rec_t rec;
    rec = '0;
    rec.ro.valid = 1'b1;
    rec.ro.peer_node = NODE_W'(c + 7);
    rec.ro.peer_conn = conn_id(c) + 16'h1000;
    rec.ro.sprayed = 1'b1;
    rec.rcv.epsn = conns[c].epsn;
    foreach (conns[c].received[p]) rec.win.received[p[WINDOW_W-1:0]] = 1'b1;
    foreach (conns[c].placed[p]) rec.win.placed[p[WINDOW_W-1:0]] = 1'b1;
    fill.fill_valid <= 1'b1;
    fill.fill_idx <= CTX_IDX_W'(idx);
    fill.fill_conn <= conn_id(c);
    fill.fill_rec <= rec;
    @(posedge clk);
    fill.fill_valid <= 1'b0;
    conns[c].idx = idx;
    conns[c].resident = 1'b1;
    idx_conn[idx] = c;
  endtask

  // Gather and compare the window with the model after its advance
  task automatic evict(int unsigned c);
    int unsigned idx;
    logic [PSN_W-1:0] e;
    idx = conns[c].idx;
    fill.gather_valid <= 1'b1;
    fill.gather_idx <= CTX_IDX_W'(idx);
    @(posedge clk);
    fill.gather_valid <= 1'b0;
    @(posedge clk);
    #0;
    @(negedge clk);
    // Walk the gathered window forward to its own cumulative point
    e = fill.gather_rcv.epsn;
    for (int unsigned k = 0; k < WINDOW; k++) begin
      if (!fill.gather_win.placed[e[WINDOW_W-1:0]]) break;
      e = e + 1'b1;
    end
    if (e != conns[c].epsn)
      fail($sformatf("conn %0d gathered point %0h, model %0h", c, e, conns[c].epsn));
    for (int unsigned k = 0; k < WINDOW; k++) begin
      logic [PSN_W-1:0] p;
      p = conns[c].epsn + PSN_W'(k);
      if (fill.gather_win.received[p[WINDOW_W-1:0]] != conns[c].received.exists(p) &&
          (p - fill.gather_rcv.epsn) < PSN_W'(WINDOW))
        fail($sformatf("conn %0d gathered received bit of %0h differs", c, p));
    end
    conns[c].resident = 1'b0;
    evictions++;
  endtask

  // One packet of connection c: check, then place, refuse or drop as a duplicate
  task automatic send_check(int unsigned c, logic [PSN_W-1:0] psn, logic [PSN_W-1:0] prev,
                            logic chain_ok, logic may_refuse);
    qh_chk_result_e want;
    logic [CHAIN_W-1:0] distance;
    logic [PSN_W-1:0] diff;
    diff = psn - prev;
    distance = CHAIN_W'(diff);
    chk.chk_valid <= 1'b1;
    chk.chk_idx <= CTX_IDX_W'(conns[c].idx);
    chk.chk_psn <= psn;
    chk.chk_chain_valid <= chain_ok;
    chk.chk_chain <= distance;
    do @(posedge clk); while (!chk.chk_ready);
    chk.chk_valid <= 1'b0;
    want = model_check(c, psn);
    if (chain_ok && prev != psn && (prev - conns[c].epsn) < PSN_W'(WINDOW) &&
        !conns[c].received.exists(prev) && want != CHK_WINDOW)
      conns[c].nak_ok[prev] = 1'b1;
    chk_expect.push_back(want);
    chk_conn_q.push_back(c);
    case (want)
      CHK_NEW: begin
        place_t item;
        checks_new++;
        conns[c].received[psn] = 1'b1;
        conns[c].pins++;
        if (may_refuse && $urandom_range(0, 9) == 0) begin
          // Refused after the check: clear the mark
          chk.clr_valid <= 1'b1;
          chk.clr_idx <= CTX_IDX_W'(conns[c].idx);
          chk.clr_psn <= psn;
          @(posedge clk);
          chk.clr_valid <= 1'b0;
          conns[c].received.delete(psn);
          conns[c].pins--;
        end else begin
          item.c = c;
          item.psn = psn;
          item.due = cycle + $urandom_range(2, 60);
          item.has_record = ($urandom_range(0, 5) == 0);
          to_place.push_back(item);
        end
      end
      CHK_DUP: begin
        checks_dup++;
        chk.reack_valid <= 1'b1;
        chk.reack_idx <= CTX_IDX_W'(conns[c].idx);
        @(posedge clk);
        chk.reack_valid <= 1'b0;
      end
      default: checks_window++;
    endcase
  endtask

  // Placed reports in any order, with backpressure from the DUT
  initial begin
    placed.valid = 1'b0;
    wait (rst_n);
    forever begin
      @(posedge clk);
      if (to_place.size() != 0) begin
        int pick;
        pick = -1;
        foreach (to_place[i]) if (pick < 0 && to_place[i].due <= cycle) pick = i;
        if (pick >= 0) begin
          place_t item;
          qh_rcv_record_t rec;
          item = to_place[pick];
          to_place.delete(pick);
          rec = '0;
          rec.cq = CQ_W'(item.c + 3);
          rec.opcode = CQE_OP_RECV_NOTIFY;
          rec.imm = {8'hA5, item.psn};
          rec.length = 32'(item.psn) * 3;
          rec.conn = conn_id(item.c);
          placed.valid <= 1'b1;
          placed.idx <= CTX_IDX_W'(conns[item.c].idx);
          placed.psn <= item.psn;
          placed.has_record <= item.has_record;
          placed.record <= rec;
          do @(posedge clk); while (!placed.ready);
          placed.valid <= 1'b0;
          conns[item.c].placed[item.psn] = 1'b1;
          conns[item.c].pins--;
          conns[item.c].pending++;
          placed_total++;
          if (item.has_record) begin
            records[item.c][item.psn] = rec;
          end
          model_advance(item.c);
        end
      end
    end
  end

  // Records leave in PSN order per connection: rebuild the expected order whenever the point moves
  always @(negedge clk) begin
    for (int c = 0; c < CONNS; c++) begin
      foreach (records[c][p]) begin
        bit queued;
        queued = 0;
        foreach (record_order[c][k]) if (record_order[c][k] == p) queued = 1;
        if (!queued && (p - conns[c].base) < (conns[c].epsn - conns[c].base)) begin
          int at;
          at = record_order[c].size();
          for (int k = 0; k < record_order[c].size(); k++) begin
            if ((p - conns[c].base) < (record_order[c][k] - conns[c].base)) begin
              at = k;
              break;
            end
          end
          record_order[c].insert(at, p);
        end
      end
    end
  end

  // Random readiness downstream
  always @(posedge clk) begin
    ackreq.ready <= ($urandom_range(0, 3) != 0);
    cqe.ready <= ($urandom_range(0, 3) != 0);
  end

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  logic [PSN_W-1:0] last_on_path[CONNS][2];
  logic path_used[CONNS][2];

  initial begin
    int unsigned seed;
    int unsigned sent[CONNS];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.ack_count = 8'(4);
    cfg.ack_timer = 16'(50);
    idle_inputs();
    ackreq.ready = 1'b1;
    cqe.ready = 1'b1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Start points near the PSN wrap for half the connections
    for (int c = 0; c < CONNS; c++) begin
      conns[c].base = (c % 2 == 0) ? 24'hFF_FFF0 - PSN_W'(c) : PSN_W'($urandom_range(0, 1000));
      conns[c].epsn = conns[c].base;
      conns[c].acked = conns[c].base;
      conns[c].pins = 0;
      conns[c].pending = 0;
      path_used[c][0] = 0;
      path_used[c][1] = 0;
      sent[c] = 0;
      fill_conn(c, c * 5 + 1);
    end

    // Traffic: each packet picks a connection and a PSN inside a span ahead of the model point,
    // sometimes a late duplicate or a PSN past the window
    for (int n = 0; n < PKTS * CONNS; n++) begin
      int unsigned c;
      int unsigned path;
      logic [PSN_W-1:0] psn;
      int unsigned kind;
      c = $urandom_range(0, CONNS - 1);
      if (!conns[c].resident) begin
        // Refill, possibly at another entry
        int unsigned idx;
        idx = (conns[c].idx + 64 * $urandom_range(1, 3)) % CTX_ENTRIES;
        if (idx_conn[idx] != c && conns[idx_conn[idx]].resident && conns[idx_conn[idx]].idx == idx)
          idx = conns[c].idx;
        fill_conn(c, idx);
      end
      kind = $urandom_range(0, 19);
      if (kind == 0) psn = conns[c].epsn - PSN_W'($urandom_range(1, 8));
      else if (kind == 1) psn = conns[c].epsn + PSN_W'(WINDOW + $urandom_range(0, 4));
      else psn = conns[c].epsn + PSN_W'($urandom_range(0, SPAN - 1));
      path = $urandom_range(0, 1);
      send_check(c, psn, last_on_path[c][path], path_used[c][path], 1'b1);
      last_on_path[c][path] = psn;
      path_used[c][path] = 1;
      if ($urandom_range(0, 7) == 0) begin
        chk.mark_valid <= 1'b1;
        chk.mark_idx <= CTX_IDX_W'(conns[c].idx);
        chk.mark_path <= PATH_W'(path);
        @(posedge clk);
        chk.mark_valid <= 1'b0;
      end
      repeat ($urandom_range(0, 3)) @(posedge clk);

      // Evict a connection with nothing pinned
      if ($urandom_range(0, 59) == 0) begin
        int unsigned v;
        v = $urandom_range(0, CONNS - 1);
        if (conns[v].resident && conns[v].pins == 0) begin
          repeat (6) @(posedge clk);
          if (conns[v].pins == 0) evict(v);
        end
      end
    end

    // Fill every hole so each connection reaches its final point, then let acknowledgments drain
    for (int c = 0; c < CONNS; c++) begin
      logic [PSN_W-1:0] start;
      start = conns[c].epsn;
      if (!conns[c].resident) fill_conn(c, conns[c].idx);
      for (int k = 0; k < SPAN + 8; k++) begin
        logic [PSN_W-1:0] psn;
        psn = start + PSN_W'(k);
        if (!conns[c].received.exists(psn) && model_check(c, psn) == CHK_NEW) begin
          send_check(c, psn, psn, 1'b0, 1'b0);
        end
      end
    end
    wait (to_place.size() == 0);
    repeat (200) @(posedge clk);

    // A duplicate asks for a fresh acknowledgment of every connection
    for (int c = 0; c < CONNS; c++) begin
      chk.reack_valid <= 1'b1;
      chk.reack_idx <= CTX_IDX_W'(conns[c].idx);
      @(posedge clk);
    end
    chk.reack_valid <= 1'b0;
    repeat (500) @(posedge clk);
    if (pins_total != placed_total)
      fail($sformatf("%0d pins released for %0d placed packets", pins_total, placed_total));
    for (int c = 0; c < CONNS; c++) begin
      if (conns[c].acked != conns[c].epsn)
        fail($sformatf("conn %0d last acknowledgment %0h, model point %0h", c, conns[c].acked,
                       conns[c].epsn));
      if (records[c].size() != 0)
        fail($sformatf("conn %0d has %0d records never released", c, records[c].size()));
    end
    if (chk_expect.size() != 0) fail("checks left unanswered");
    if (checks_new < 100 || checks_dup < 10 || checks_window < 5 || cqes_seen < 10 ||
        evictions < 2)
      fail($sformatf("too little coverage: new %0d dup %0d window %0d records %0d evictions %0d",
                     checks_new, checks_dup, checks_window, cqes_seen, evictions));
    $display("seed %0d: new %0d dup %0d window %0d acks %0d naks %0d records %0d evictions %0d",
             seed, checks_new, checks_dup, checks_window, acks_seen, naks_seen, cqes_seen,
             evictions);
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("watchdog: no finish after %0d cycles", WATCHDOG);
    $display("FAIL: watchdog");
    $finish;
  end

endmodule
