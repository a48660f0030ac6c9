  // Inline sends

  typedef struct {
    bit [AXIL_AW-1:0] addr;
    bit [31:0] data;
    bit [3:0] strb;
  } axil_write_t;

  // An inline send as the wire must show it
  typedef struct {
    int node;
    int conn;
    int length;
    bit [7:0] data[INLINE_BYTES];
    bit [PSN_W-1:0] psn;
    bit [31:0] imm;
    int msg;
    longint unsigned db_at;
    longint unsigned sop_at;
    bit sop_seen;
    int originals;
    int resends;
  } inline_exp_t;

  inline_exp_t inline_exp[int][int];
  int inline_sends;
  // Connections that carry only inline sends, so any other frame on them is an error
  bit inline_only = 1;
  int inline_doorbells[MAX_NODES];

  localparam int INLINE_LATENCY_LIMIT = 30;

  function automatic int inline_key(int n, int conn);
    return n * 65536 + conn;
  endfunction

  function automatic bit [AXIL_AW-1:0] window_reg(int window, int offset);
    return REG_INLINE_BASE + AXIL_AW'(window * INLINE_STRIDE + offset);
  endfunction

  // Writes presented back to back, one per cycle, with bready held high. w_at gets the cycle of
  // each W handshake, in the order of the writes.
  task automatic axil_burst(int n, axil_write_t writes[$], ref longint unsigned w_at[$],
                            ref bit [1:0] resp[$]);
    virtual qh_tb_axil_if vif;
    int next_aw;
    int next_w;
    int done;
    int wait_cycles;
    w_at.delete();
    resp.delete();
    if (writes.size() == 0) return;
    vif = drv[n].vif;
    drv[n].lock.get(1);
    next_aw = 0;
    next_w = 0;
    done = 0;
    wait_cycles = 0;
    @(negedge vif.clk);
    vif.bready = 1;
    vif.awaddr = writes[0].addr;
    vif.awvalid = 1;
    vif.wdata = writes[0].data;
    vif.wstrb = writes[0].strb;
    vif.wvalid = 1;
    while (done < writes.size()) begin
      bit aw_hs;
      bit w_hs;
      drv[n].settle();
      aw_hs = vif.awvalid && vif.awready;
      w_hs = vif.wvalid && vif.wready;
      if (w_hs) w_at.push_back(cycle);
      if (vif.bvalid) begin
        resp.push_back(vif.bresp);
        done++;
      end
      @(negedge vif.clk);
      if (aw_hs) begin
        next_aw++;
        if (next_aw < writes.size()) vif.awaddr = writes[next_aw].addr;
        else vif.awvalid = 0;
      end
      if (w_hs) begin
        next_w++;
        if (next_w < writes.size()) begin
          vif.wdata = writes[next_w].data;
          vif.wstrb = writes[next_w].strb;
        end else vif.wvalid = 0;
      end
      if (++wait_cycles == AXIL_TIMEOUT)
        abandon($sformatf("node %0d: burst of %0d register writes stuck after %0d responses", n,
                          writes.size(), done));
    end
    vif.bready = 0;
    drv[n].lock.put(1);
    foreach (resp[i])
      if (resp[i] != 2'b00)
        sb.error($sformatf("node %0d: write %0d of a burst (%h) answered %0d", n, i,
                           writes[i].addr, resp[i]));
  endtask

  function automatic void push_write(ref axil_write_t writes[$], input bit [AXIL_AW-1:0] addr,
                                     input bit [31:0] data, input bit [3:0] strb = 4'hF);
    axil_write_t w;
    w.addr = addr;
    w.data = data;
    w.strb = strb;
    writes.push_back(w);
  endfunction

  // First PSN after every message posted so far on a connection
  function automatic bit [PSN_W-1:0] next_psn_of(int n, int conn);
    bit [PSN_W-1:0] psn;
    int payload;
    psn = model.nodes[n].conns[conn].psn0;
    payload = 1 << model.nodes[n].max_payload_log2;
    foreach (model.msgs[i]) begin
      qh_msg m;
      m = model.msgs[i];
      if (m.src != n || m.conn != conn) continue;
      if (model.is_read_or_atomic(m.opcode)) psn += 1;
      else psn += PSN_W'(m.length == 0 ? 1 : (m.length + payload - 1) / payload);
    end
    return psn;
  endfunction

  // Software's half of an inline send: the WQE and its data slot in the send queue, and the
  // expectation of its frame. Returns the index into inline_exp[key].
  function automatic int inline_wqe(int n, int conn, int length, bit [7:0] data[INLINE_BYTES],
                                    bit [31:0] imm = 0);
    qh_node_state s;
    qh_conn_state c;
    qh_msg m;
    qh_wqe_t w;
    bit [511:0] slot;
    inline_exp_t e;
    int key;
    int size;
    s = model.nodes[n];
    c = s.conns[conn];
    key = inline_key(n, conn);
    size = 1 << c.sq_log2;
    if (2 * c.pending.size() + 2 > size - 2)
      sb.error($sformatf("test setup: send queue of node %0d conn %0d is full", n, conn));

    e.psn = next_psn_of(n, conn);
    m = new();
    m.src = n;
    m.dst = c.peer_node;
    m.conn = conn;
    m.peer_conn = c.peer_conn;
    m.wqe_index = c.posted & 16'hFFFF;
    m.wr_id = {$urandom, $urandom};
    m.opcode = WQE_SEND;
    m.length = length > INLINE_BYTES ? INLINE_BYTES : length;
    m.imm = imm;
    m.post_cycle = cycle;
    m.local_status = -1;
    m.inline_send = 1;
    for (int b = 0; b < m.length; b++) m.send_data.push_back(data[b]);
    sb.add_write(m);

    w = '0;
    w.opcode = WQE_SEND;
    w.inline_data = 1'b1;
    w.length = MSG_LEN_W'(length);
    w.imm = imm;
    w.wr_id = m.wr_id;
    s.mem.write_vec(c.sq_base + longint'(c.posted % size) * 64, 1024'(w), 64);
    slot = '0;
    for (int b = 0; b < INLINE_BYTES; b++) slot[b*8+:8] = data[b];
    s.mem.write_vec(c.sq_base + longint'((c.posted + 1) % size) * 64, 1024'(slot), 64);
    c.posted += 2;

    e.node = n;
    e.conn = conn;
    e.length = m.length;
    e.data = data;
    e.imm = m.imm;
    e.msg = m.id;
    inline_exp[key][int'(e.psn)] = e;
    inline_sends++;
    return int'(e.psn);
  endfunction

  // INLINE_IMM keeps its value, so it is written only when a send needs another one
  localparam bit [AXIL_AW-1:0] InlineImmOff = 'h48;
  bit [31:0] window_imm[MAX_NODES][N_INLINE];

  // Window writes of an inline send: data words (all 16, or only those that hold the message,
  // the last one with partial strobes), then the notification value, the length and the doorbell
  function automatic void inline_writes(ref axil_write_t writes[$], input int window,
                                        input int conn, input int length,
                                        input bit [7:0] data[INLINE_BYTES],
                                        input bit [15:0] pi, input int n = 0,
                                        input bit [31:0] imm = 0);
    int words;
    bit all_words;
    all_words = $urandom_range(3, 0) == 0;
    words = all_words ? INLINE_BYTES / 4 : (length + 3) / 4;
    for (int k = 0; k < words; k++) begin
      bit [31:0] value;
      bit [3:0] strb;
      strb = 4'hF;
      for (int b = 0; b < 4; b++) begin
        value[b*8+:8] = data[4*k+b];
        if (!all_words && 4 * k + b >= length) strb[b] = 1'b0;
      end
      push_write(writes, window_reg(window, 4 * k), value, strb);
    end
    if (imm != window_imm[n][window]) begin
      push_write(writes, window_reg(window, InlineImmOff), imm);
      window_imm[n][window] = imm;
    end
    push_write(writes, window_reg(window, INLINE_LEN_OFF), 32'(length));
    push_write(writes, window_reg(window, INLINE_DB_OFF), {16'(conn), pi});
  endfunction

  function automatic void random_inline_data(output bit [7:0] data[INLINE_BYTES]);
    foreach (data[b]) data[b] = 8'($urandom);
  endfunction

  // Frames of inline sends against their expectation
  function automatic void check_send_frame(qh_frame f);
    qh_hdr_t hdr;
    qh_conn_state c;
    int key;
    int psn;
    inline_exp_t e;
    hdr = qh_hdr_t'({f.flit[1], f.flit[0]});
    key = inline_key(f.src, int'(hdr.src_conn));
    if (!inline_exp.exists(key)) return;
    psn = int'(hdr.psn);
    if (!inline_exp[key].exists(psn)) begin
      if (!inline_only) return;
      sb.error($sformatf("node %0d conn %0d: frame with opcode %h psn %h, which no inline send took",
                         f.src, hdr.src_conn, hdr.opcode, hdr.psn));
      return;
    end
    e = inline_exp[key][psn];
    c = model.nodes[e.node].conns[e.conn];
    if (hdr.opcode != OP_SEND || !hdr.flags.first || !hdr.flags.last ||
        int'(hdr.len) != e.length || int'(hdr.dst_node) != model.nodes[c.peer_node].node_id ||
        int'(hdr.dst_conn) != c.peer_conn || f.vc != VC_REQ)
      sb.error($sformatf("node %0d conn %0d psn %h: opcode %h first %0d last %0d len %0d to node %h conn %0d vc %0d, expected a send of %0d bytes to node %h conn %0d",
                         e.node, e.conn, hdr.psn, hdr.opcode, hdr.flags.first, hdr.flags.last,
                         hdr.len, hdr.dst_node, hdr.dst_conn, f.vc, e.length,
                         model.nodes[c.peer_node].node_id, c.peer_conn));
    if (hdr.aux != e.imm || hdr.rkey != '0 || hdr.roffset != '0)
      sb.error($sformatf("node %0d conn %0d psn %h: aux %h rkey %h roffset %h, expected aux %h and zero",
                         e.node, e.conn, hdr.psn, hdr.aux, hdr.rkey, hdr.roffset, e.imm));
    if (!c.sprayed && int'(hdr.path) != c.path)
      sb.error($sformatf("node %0d conn %0d psn %h: path %0d, pinned to %0d", e.node, e.conn,
                         hdr.psn, hdr.path, c.path));
    for (int b = 0; b < e.length && b < int'(hdr.len); b++) begin
      bit [7:0] seen;
      seen = f.flit[HDR_FLITS+b/FLIT_BYTES][(b%FLIT_BYTES)*8+:8];
      if (seen != e.data[b]) begin
        sb.error_kind("inline data", $sformatf(
                      "node %0d conn %0d psn %h: payload byte %0d is %h, expected %h", e.node,
                      e.conn, hdr.psn, b, seen, e.data[b]));
        break;
      end
    end
    if (hdr.flags.retrans) inline_exp[key][psn].resends++;
    else inline_exp[key][psn].originals++;
    if (inline_exp[key][psn].originals > 1)
      sb.error($sformatf("node %0d conn %0d psn %h: sent twice without retrans", e.node, e.conn,
                         hdr.psn));
  endfunction

  function automatic void note_inline_sop(int n, longint unsigned at, bit [127:0] flit);
    qh_hdr_t hdr;
    int key;
    int psn;
    hdr = qh_hdr_t'({128'h0, flit});
    key = inline_key(n, int'(hdr.src_conn));
    psn = int'(hdr.psn);
    if (!inline_exp.exists(key) || !inline_exp[key].exists(psn)) return;
    if (inline_exp[key][psn].sop_seen) return;
    inline_exp[key][psn].sop_seen = 1;
    inline_exp[key][psn].sop_at = at;
  endfunction

  // Ring 0 of every instance takes the inline sends: 256 slots of 64 bytes, reported on CQ 1,
  // every slot handed over at the start
  localparam int INLINE_RING_CQ = 1;

  task automatic inline_checker();
    forever begin
      @(negedge ctl.clk);
      while (fabric.kept.size() != 0) check_send_frame(fabric.kept.pop_front());
      for (int n = 0; n < num_nodes; n++)
        while (fabric.sop_at[n].size() != 0)
          note_inline_sop(n, fabric.sop_at[n].pop_front(), fabric.sop_flit[n].pop_front());
    end
  endtask

  task automatic inline_start();
    for (int n = 0; n < num_nodes; n++) add_ring(n, 0, 8, 6, INLINE_RING_CQ, 256);
    fabric.keep_frames = 1;
    fork
      inline_checker();
    join_none
  endtask

  // Every inline send went out once, and its completion was checked by the scoreboard
  task automatic inline_final();
    int delivered;
    delivered = 0;
    env.cycles(8);
    foreach (inline_exp[key])
      foreach (inline_exp[key][psn]) begin
        inline_exp_t e;
        e = inline_exp[key][psn];
        // A flushed send may have left before the failure, or never
        if (model.msgs[e.msg].exp_status == CQE_FLUSHED && e.originals <= 1) continue;
        if (e.originals != 1)
          sb.error($sformatf("node %0d conn %0d psn %h: inline send seen %0d times on the links",
                             e.node, e.conn, e.psn, e.originals));
        if (model.msgs[e.msg].received) delivered++;
        else if (model.msgs[e.msg].exp_status == CQE_OK)
          sb.error($sformatf("node %0d conn %0d psn %h: inline send never reported at the receiver",
                             e.node, e.conn, e.psn));
      end
    $display("%0d inline sends, %0d reported at the receiver", inline_sends, delivered);
  endtask

  task automatic read_db_status(int n, output bit [31:0] value);
    drv[n].read_ok(REG_DB_STATUS, value);
  endtask

  // Wait until no window of node n is busy
  task automatic wait_windows(int n, int limit = 4000);
    bit [31:0] value;
    longint unsigned began;
    began = cycle;
    forever begin
      read_db_status(n, value);
      if (value[15:8] == 8'h00) return;
      if (cycle - began > limit) begin
        sb.error($sformatf("node %0d: DB_STATUS %h, windows still busy after %0d cycles", n,
                           value, limit));
        return;
      end
      env.cycles(8);
    end
  endtask

  // One inline send on an idle link, returning the cycles from its doorbell's W handshake to its
  // first flit, or -1 if no frame starts within limit cycles
  task automatic inline_one(int n, int conn, int window, int length, output int latency,
                            input int limit = 2000, input bit [31:0] imm = 0);
    axil_write_t writes[$];
    longint unsigned w_at[$];
    bit [1:0] resp[$];
    bit [7:0] data[INLINE_BYTES];
    int key;
    int psn;
    qh_conn_state c;
    c = model.nodes[n].conns[conn];
    random_inline_data(data);
    key = inline_key(n, conn);
    psn = inline_wqe(n, conn, length, data, imm);
    inline_writes(writes, window, conn, length, data, 16'(c.posted), n, imm);
    axil_burst(n, writes, w_at, resp);
    inline_doorbells[n]++;
    inline_exp[key][psn].db_at = w_at[w_at.size()-1];
    for (int i = 0; i < limit && !inline_exp[key][psn].sop_seen; i++) env.cycles(1);
    latency = -1;
    if (!inline_exp[key][psn].sop_seen)
      sb.error($sformatf("node %0d conn %0d psn %h: no frame %0d cycles after the doorbell", n,
                         conn, psn, limit));
    else latency = int'(inline_exp[key][psn].sop_at - inline_exp[key][psn].db_at);
  endtask

  // Doorbell to first flit on a context hit with nothing else queued. Every sample has its own
  // connection, cached by a write that completed before, so that no sample waits behind another.
  task automatic test_inline_latency();
    int conns[$];
    int latency;
    int worst;
    int samples;
    longint unsigned sum;
    start(12);
    inline_start();
    for (int i = 0; i < 4 * N_INLINE; i++) begin
      conns.push_back(100 + i);
      env.connect(0, conns[i], 1, 300 + i, 0, i % N_PATHS);
    end
    foreach (conns[i]) env.post_std(0, conns[i], 64);
    env.wait_done(400000);
    env.cycles(500);

    worst = 0;
    sum = 0;
    samples = 0;
    foreach (conns[i]) begin
      int window;
      int length;
      window = i / 4;
      length = (i == 0) ? 1 : (i == 1) ? INLINE_BYTES : $urandom_range(INLINE_BYTES, 1);
      inline_one(0, conns[i], window, length, latency);
      $display("inline latency: conn %0d window %0d, %0d bytes, %0d cycles", conns[i], window,
               length, latency);
      if (latency >= 0) begin
        samples++;
        sum += latency;
        if (latency > worst) worst = latency;
        if (latency > INLINE_LATENCY_LIMIT)
          sb.error($sformatf("inline latency %0d cycles on conn %0d window %0d, above %0d",
                             latency, conns[i], window, INLINE_LATENCY_LIMIT));
      end
      env.cycles($urandom_range(300, 100));
    end
    $display("inline latency: %0d samples, worst %0d cycles, mean %.1f (target %0d)", samples,
             worst, samples != 0 ? real'(sum) / samples : 0.0, INLINE_LATENCY_LIMIT);
    if (samples != 4 * N_INLINE) sb.error("inline latency: not every send was measured");
    wait_sends(400000);
    inline_final();
    inline_stats(0);
  endtask

  // Statistics of the inline paths: doorbells pushed, and no overflow when no window was busy
  task automatic inline_stats(int overflows_expected, int n = 0);
    bit [31:0] value;
    read_stat(n, EV_DB_OVERFLOW, value);
    if (value != 32'(overflows_expected))
      sb.error($sformatf("node %0d: STAT DB_OVERFLOW %0d, expected %0d", n, value,
                         overflows_expected));
    read_stat(n, EV_DOORBELL, value);
    if (value != 32'(env.doorbells[n] + inline_doorbells[n]))
      sb.error($sformatf("node %0d: STAT DOORBELL %0d, expected %0d", n, value,
                         env.doorbells[n] + inline_doorbells[n]));
  endtask

  // All eight windows written back to back, on several connections in both directions
  task automatic test_inline_b2b();
    int conns[MAX_NODES][$];
    int lengths[$] = '{1, 15, 16, 17, 63, 64};
    int next_length;
    int a[$];
    int b[$];
    start(12);
    inline_start();
    for (int i = 0; i < 6; i++) begin
      int src;
      int conn;
      int peer;
      src = (i < 4) ? 0 : 1;
      conn = 40 + 13 * i;
      peer = 900 + 7 * i;
      conns[src].push_back(conn);
      if (src == 0) env.connect(0, conn, 1, peer, 2);
      else env.connect(1, conn, 0, peer, 2);
    end
    // Plain writes alongside, on their own connections
    pairs(2, a, b);
    fork
      streams(a, b, 6, 600, 16384);
    join_none

    next_length = 0;
    for (int round = 0; round < 12; round++) begin
      axil_write_t writes[2][$];
      for (int n = 0; n < 2; n++)
        for (int w = 0; w < N_INLINE; w++) begin
          int conn;
          int length;
          bit [7:0] data[INLINE_BYTES];
          qh_conn_state c;
          conn = conns[n][$urandom_range(conns[n].size() - 1, 0)];
          c = model.nodes[n].conns[conn];
          if (next_length < lengths.size()) length = lengths[next_length++];
          else length = $urandom_range(INLINE_BYTES, 1);
          random_inline_data(data);
          void'(inline_wqe(n, conn, length, data));
          inline_writes(writes[n], w, conn, length, data, 16'(c.posted));
          inline_doorbells[n]++;
        end
      fork
        begin
          for (int n = 0; n < 2; n++) begin
            automatic int node = n;
            fork
              begin
                longint unsigned w_at[$];
                bit [1:0] resp[$];
                axil_burst(node, writes[node], w_at, resp);
              end
            join_none
          end
          wait fork;
        end
      join
      for (int n = 0; n < 2; n++) wait_windows(n);
      env.cycles($urandom_range(400, 0));
    end
    wait_sends(1000000);
    inline_final();
    for (int n = 0; n < 2; n++) inline_stats(0, n);
    for (int n = 0; n < 2; n++) begin
      bit [31:0] value;
      drv[n].read_ok(REG_INT_STATUS, value);
      if (value[INT_DB_OVERFLOW])
        sb.error($sformatf("node %0d: INT_STATUS %h with no busy window written", n, value));
    end
  endtask

  // Data, length and doorbell writes to a window that is still busy with an earlier doorbell.
  // The first doorbell finds its context cold behind a slow host, which keeps the window busy
  // for as long as the design waits before copying it.
  task automatic test_inline_busy();
    axil_write_t writes[$];
    longint unsigned w_at[$];
    bit [1:0] resp[$];
    bit [7:0] first_data[INLINE_BYTES];
    bit [7:0] other_data[INLINE_BYTES];
    bit [31:0] status;
    bit [31:0] value;
    qh_conn_state a;
    qh_conn_state b;
    int window;
    int first_length;
    int other_length;
    start(12);
    inline_start();
    env.connect(0, 30, 1, 830, 0, 0);
    env.connect(0, 31, 1, 831, 0, 1);
    a = model.nodes[0].conns[30];
    b = model.nodes[0].conns[31];
    drv[0].write_ok(REG_INT_ENABLE, 32'(1) << INT_DB_OVERFLOW);
    window = 3;
    first_length = 40;
    other_length = 23;
    random_inline_data(first_data);
    random_inline_data(other_data);

    knobs.lat_min[0] = 1500;
    knobs.lat_max[0] = 1500;
    void'(inline_wqe(0, 30, first_length, first_data));
    inline_writes(writes, window, 30, first_length, first_data, 16'(a.posted));
    push_write(writes, window_reg(window, 0), ~{first_data[3], first_data[2], first_data[1],
                                                  first_data[0]});
    push_write(writes, window_reg(window, INLINE_LEN_OFF), INLINE_BYTES);
    void'(inline_wqe(0, 31, other_length, other_data));
    push_write(writes, window_reg(window, INLINE_DB_OFF), {16'd31, 16'(b.posted)});
    axil_burst(0, writes, w_at, resp);
    inline_doorbells[0] += 2;
    read_db_status(0, status);
    $display("inline busy: DB_STATUS %h after the burst, its last W %0d cycles after the first doorbell's",
             status, w_at[w_at.size()-1] - w_at[w_at.size()-4]);
    if (!status[8+window])
      sb.error($sformatf("node 0: DB_STATUS %h, window %0d no longer busy, so the writes behind its doorbell were not tested",
                         status, window));
    read_stat(0, EV_DB_OVERFLOW, value);
    if (value != 3) sb.error($sformatf("node 0: STAT DB_OVERFLOW %0d after three busy writes", value));
    drv[0].read_ok(REG_INT_STATUS, value);
    if (!value[INT_DB_OVERFLOW]) sb.error($sformatf("node 0: INT_STATUS %h after busy writes", value));
    knobs.lat_min[0] = 100;
    knobs.lat_max[0] = 400;
    wait_sends(200000);
    wait_windows(0);

    // The window still holds the first send's data and length, so a doorbell alone repeats it
    void'(inline_wqe(0, 30, first_length, first_data));
    writes.delete();
    push_write(writes, window_reg(window, INLINE_DB_OFF), {16'd30, 16'(a.posted)});
    axil_burst(0, writes, w_at, resp);
    inline_doorbells[0]++;
    wait_sends(200000);
    wait_windows(0);

    if (model.nodes[0].err_irqs != 1)
      sb.error($sformatf("node 0: %0d error interrupts for DB_OVERFLOW, expected 1",
                         model.nodes[0].err_irqs));
    drv[0].write_ok(REG_INT_STATUS, 32'(1) << INT_DB_OVERFLOW);
    drv[0].read_ok(REG_INT_STATUS, value);
    if (value[INT_DB_OVERFLOW])
      sb.error($sformatf("node 0: INT_STATUS %h after clearing DB_OVERFLOW", value));
    read_db_status(0, status);
    if (status[15:0] != 0) sb.error($sformatf("node 0: DB_STATUS %h when idle", status));
    inline_final();
    inline_stats(3);
  endtask
