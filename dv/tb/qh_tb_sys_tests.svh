// System tests, included in the qh_tb_tests class

  localparam longint unsigned NQ_RING_BASE = 64'h0000_0005_8000_0000;
  localparam longint unsigned NQ_INT_BASE = 64'h0000_0006_0000_1000;
  localparam int NQ_ARM_BIT = 31;
  localparam int NQ_OVF_FLAG_BIT = 31;

  // Writes posted by these tests ring their own doorbells, so a reset can hold them back
  bit posting_stopped;
  bit doorbells_held[MAX_NODES];
  int streams_running;

  task automatic ring(int n, qh_conn_state c);
    bit [1:0] resp;
    drv[n].lock.get(1);
    if (!doorbells_held[n]) begin
      drv[n].write_raw(REG_DOORBELL, {16'(c.conn), 16'(c.posted)}, resp);
      if (resp != 2'b00) sb.error($sformatf("node %0d: doorbell answered %0d", n, resp));
      env.doorbells[n]++;
    end
    drv[n].lock.put(1);
  endtask

  task automatic sys_post(int n, int conn, int length, bit [7:0] opcode = WQE_WRITE);
    qh_conn_state c;
    longint unsigned loff;
    longint unsigned roff;
    c = model.nodes[n].conns[conn];
    loff = $urandom_range(int'(env.src_region[n].length) - length - 128, 0);
    loff = env.align_offset(env.src_region[n], loff, -1);
    roff = env.alloc_dst(c.peer_node, length, -1);
    env.post(n, conn, opcode, length, loff, roff, env.src_region[n].key(),
             env.dst_region[c.peer_node].key(), 0);
    ring(n, c);
  endtask

  task automatic sys_stream(int n, int conn, int count, int max_gap, int max_length);
    streams_running++;
    for (int i = 0; i < count && !posting_stopped; i++) begin
      int length;
      length = random_length();
      if (length > max_length) length = $urandom_range(max_length, 1);
      sys_post(n, conn, length);
      env.cycles($urandom_range(max_gap, 0));
    end
    streams_running--;
  endtask

  task automatic sys_streams(int conns_a[$], int conns_b[$], int count, int max_gap,
                             int max_length);
    foreach (conns_a[i]) begin
      automatic int ca = conns_a[i];
      automatic int cb = conns_b[i];
      fork
        sys_stream(0, ca, count, max_gap, max_length);
        sys_stream(1, cb, count, max_gap, max_length);
      join_none
    end
  endtask

  // CTX_CMD again while the line is still pinned by the last packets of an old connection
  task automatic invalidate_retry(int n, int conn);
    bit [31:0] value;
    for (int attempt = 0; attempt < 50; attempt++) begin
      drv[n].write_ok(REG_CTX_CMD, 32'h8000_0000 | conn);
      for (int i = 0; i < 100; i++) begin
        drv[n].read_ok(REG_CTX_CMD_STATUS, value);
        if (!value[0]) break;
      end
      if (value[1:0] == 0) return;
      env.cycles(200);
    end
    sb.error($sformatf("node %0d: CTX_CMD for conn %0d still fails (status %h)", n, conn, value));
  endtask

  // Every sequence of the rebuilt pair moves 2^21 on from the old pair's initial PSN, because
  // old packets may still be in flight and the tests use far fewer PSNs than that on one pair. A
  // pair built for the first time starts its requests at random.
  task automatic reconnect(int a, int conn_a, int b, int conn_b);
    bit [PSN_W-1:0] psn_a;
    bit [PSN_W-1:0] psn_b;
    bit [PSN_W-1:0] rsp_a;
    bit [PSN_W-1:0] rsp_b;
    qh_conn_state c;
    psn_a = PSN_W'($urandom);
    psn_b = PSN_W'($urandom);
    rsp_a = '0;
    rsp_b = '0;
    if (model.nodes[a].conns.exists(conn_a)) begin
      psn_a = model.nodes[a].conns[conn_a].psn0 + PSN_W'(1 << 21);
      rsp_a = model.nodes[a].conns[conn_a].resp_psn0 + PSN_W'(1 << 21);
    end
    if (model.nodes[b].conns.exists(conn_b)) begin
      psn_b = model.nodes[b].conns[conn_b].psn0 + PSN_W'(1 << 21);
      rsp_b = model.nodes[b].conns[conn_b].resp_psn0 + PSN_W'(1 << 21);
    end
    c = env.add_conn(a, conn_a, b, conn_b, psn_a, psn_b, 0, 1'($urandom), $urandom_range(3, 0), 0,
                     rsp_a, rsp_b);
    c = env.add_conn(b, conn_b, a, conn_a, psn_b, psn_a, 0, c.sprayed, c.path, 0, rsp_b, rsp_a);
    invalidate_retry(a, conn_a);
    invalidate_retry(b, conn_b);
  endtask

  // Frames built here go straight into the switch port of the receiving link
  function automatic void send_raw(int dst, int link, int vc, bit [127:0] flits[$]);
    qh_frame f;
    int p;
    f = new();
    f.flit = flits;
    f.vc = vc;
    f.src = -1;
    f.link = link;
    p = fabric.port(dst, link, vc);
    f.due = cycle > fabric.last_due[p] ? cycle : fabric.last_due[p];
    fabric.last_due[p] = f.due;
    fabric.port_q[p].push_back(f);
    fabric.injected++;
  endfunction

  // Header and zero-padded payload, cut to flit_count flits if given, then a zlib trailer
  function automatic void build_frame(qh_hdr_t hdr, int payload_len, ref bit [127:0] flits[$],
                                      input int flit_count = -1, input bit trailer = 1);
    bit [255:0] h;
    int unsigned crc;
    int body;
    h = hdr;
    flits.delete();
    flits.push_back(h[127:0]);
    flits.push_back(h[255:128]);
    body = (payload_len + 15) / 16;
    for (int i = 0; i < body; i++) begin
      bit [127:0] v;
      v = '0;
      for (int b = 0; b < 16 && i * 16 + b < payload_len; b++) v[b*8+:8] = 8'($urandom);
      flits.push_back(v);
    end
    if (flit_count >= 0) while (flits.size() > flit_count) void'(flits.pop_back());
    if (!trailer) return;
    crc = 0;
    foreach (flits[i]) begin
      bit [127:0] v;
      v = flits[i];
      if (i == 0) v[HDR_CMARK_BIT] = 1'b0;
      crc = qh_crc32_flit(crc, v, 16);
    end
    flits.push_back(128'(crc));
  endfunction

  function automatic void send_frame(int dst, int link, qh_hdr_t hdr, int payload_len,
                                     int vc = VC_REQ);
    bit [127:0] flits[$];
    build_frame(hdr, payload_len, flits);
    send_raw(dst, link, vc, flits);
  endfunction

  function automatic qh_hdr_t write_header(int src, int src_conn, int dst, int dst_conn,
                                           bit [PSN_W-1:0] psn, int len, bit [KEY_W-1:0] rkey,
                                           longint unsigned roffset);
    qh_hdr_t h;
    h = '0;
    h.opcode = OP_WRITE;
    h.flags.first = 1;
    h.flags.last = 1;
    h.src_node = NODE_W'(node_id_of(src));
    h.dst_node = NODE_W'(node_id_of(dst));
    h.src_conn = CONN_W'(src_conn);
    h.dst_conn = CONN_W'(dst_conn);
    h.psn = psn;
    h.len = PLEN_W'(len);
    h.rkey = rkey;
    h.roffset = ROFF_W'(roffset);
    return h;
  endfunction

  task automatic read_stats(int n, ref bit [31:0] values[N_EVENTS]);
    for (int e = 0; e < N_EVENTS; e++) drv[n].read_ok(REG_STAT_BASE + 16'(4 * e), values[e]);
  endtask

  // Connections of a node that have moved to error in the model
  function automatic int model_conn_errors(int n);
    int count;
    count = 0;
    foreach (model.nodes[n].conns[c]) begin
      qh_msg failed[$];
      failed = model.msgs.find(m) with (m.src == n && m.conn == c &&
                                        !(m.exp_status inside {CQE_OK, CQE_FLUSHED}));
      if (failed.size() != 0) count++;
    end
    return count;
  endfunction

  // Four copies of one frame, one per link, delivered in the same cycle
  task automatic rogue_group(int dst, qh_hdr_t hdr, int payload_len, string what,
                             int flit_count = -1, bit bad_crc = 0, bit step_psn = 0,
                             bit orphan = 0);
    int at_start;
    at_start = fabric.rx_multi_eop[dst];
    if (orphan) begin
      for (int l = 0; l < N_LINKS; l++) fabric.cut_sop[dst][l] = 1;
      env.cycles(4);
    end
    for (int l = 0; l < N_LINKS; l++) begin
      bit [127:0] flits[$];
      qh_hdr_t h;
      h = hdr;
      h.path = PATH_W'(l);
      if (step_psn) h.psn = hdr.psn + PSN_W'(l);
      build_frame(h, payload_len, flits, flit_count);
      if (bad_crc) flits[flits.size()-1] = ~flits[flits.size()-1];
      send_raw(dst, l, (h.opcode == OP_ACK) ? VC_RSP : VC_REQ, flits);
    end
    env.cycles(600);
    if (fabric.rx_multi_eop[dst] == at_start)
      sb.error($sformatf("test setup: the four %s frames did not end in one cycle", what));
  endtask

  task automatic test_stats();
    int a[$];
    int b[$];
    qh_region broken;
    qh_region no_right;
    longint unsigned lo;
    longint unsigned hi;
    qh_conn_state c;
    qh_hdr_t base;
    qh_hdr_t h;
    int injected[qh_event_e];
    bit [31:0] stats[MAX_NODES][N_EVENTS];
    int conn_errors[MAX_NODES];
    int flood_busy;

    start(12);
    check_stats = 0;
    for (int e = 0; e < EV_COUNT; e++) injected[qh_event_e'(e)] = 0;

    // Sprayed traffic both ways over all four links
    for (int i = 0; i < 8; i++) begin
      a.push_back(1000 + 13 * i);
      b.push_back(2000 + 7 * i);
      env.connect(0, a[i], 1, b[i], 1);
    end
    notify_pct = 20;
    streams(a, b, 6, 200, 16384);

    // One host error, one local key fault and one remote fault, each on its own connection
    broken = env.add_region(0, 16384, ACC_LOCAL_READ);
    env.fill_random(0, broken);
    lo = broken.pages[0];
    hi = broken.pages[0];
    foreach (broken.pages[p]) begin
      if (broken.pages[p] < lo) lo = broken.pages[p];
      if (broken.pages[p] > hi) hi = broken.pages[p];
    end
    knobs.err_lo[0] = lo;
    knobs.err_hi[0] = hi + 4096;
    no_right = env.add_region(1, 65536, ACC_LOCAL_WRITE);
    env.connect(0, 1100, 1, 2100);
    env.connect(0, 1101, 1, 2101);
    env.connect(0, 1102, 1, 2102);
    env.post(0, 1100, WQE_WRITE, 3000, 100, env.alloc_dst(1, 3000), broken.key(),
             env.dst_region[1].key(), 1, CQE_HOST_ERROR);
    begin
      bit [31:0] lkey;
      lkey = env.src_region[0].key();
      lkey[31:14] = lkey[31:14] + 1;
      env.post(0, 1101, WQE_WRITE, 2000, 64, env.alloc_dst(1, 2000), lkey,
               env.dst_region[1].key(), 1, CQE_LOCAL_ACCESS);
    end
    env.post(0, 1102, WQE_WRITE, 1000, 128, 0, env.src_region[0].key(), no_right.key());
    env.post_std(0, 1102, 700);
    env.wait_done(2000000);
    knobs.err_lo[0] = 0;
    knobs.err_hi[0] = 0;
    env.cycles(2000);

    // Rogue frames on all four links of node 1 at once
    c = model.nodes[1].conns[b[0]];
    base = write_header(0, a[0], 1, b[0], c.epsn0 + 0, 64, env.dst_region[1].key(),
                        env.alloc_dst(1, 4096));
    rogue_group(1, base, 64, "bad CRC", -1, 1);
    injected[EV_DROP_CRC] += 4;
    rogue_group(1, base, 64, "truncated", 5);
    injected[EV_DROP_FRAMING] += 4;
    rogue_group(1, base, 64, "orphan", -1, 0, 0, 1);
    injected[EV_DROP_FRAMING] += 4;
    // A send must be one whole packet, so one without last is a field drop
    h = base;
    h.opcode = OP_SEND;
    h.flags.last = 0;
    rogue_group(1, h, 64, "send without last");
    injected[EV_DROP_FIELD] += 4;
    h = base;
    h.dst_node = 12'h777;
    rogue_group(1, h, 64, "wrong node");
    injected[EV_DROP_NODE] += 4;
    h = base;
    h.dst_conn = 16'd9000;
    rogue_group(1, h, 64, "unknown connection");
    injected[EV_DROP_CONN] += 4;
    h = base;
    h.src_conn = h.src_conn + 1;
    rogue_group(1, h, 64, "wrong source");
    injected[EV_DROP_SOURCE] += 4;
    h = base;
    h.psn = c.epsn0 - 50;
    rogue_group(1, h, 64, "duplicate", -1, 0, 1);
    injected[EV_DROP_DUP] += 4;
    h = base;
    h.psn = c.epsn0 + 600;
    rogue_group(1, h, 64, "out-of-window", -1, 0, 1);
    injected[EV_DROP_WINDOW] += 4;

    // Short wrong-node frames flooding all four links: each counts once, as busy or as node
    begin
      bit [31:0] node_drops[2];
      bit [31:0] busy_drops[2];
      int flood;
      read_stat(1, EV_DROP_NODE, node_drops[0]);
      read_stat(1, EV_DROP_BUSY, busy_drops[0]);
      h = base;
      h.dst_node = 12'h777;
      h.len = 0;
      flood = 0;
      for (int k = 0; k < 24; k++)
        for (int l = 0; l < N_LINKS; l++) begin
          bit [127:0] flits[$];
          h.path = PATH_W'(l);
          build_frame(h, 0, flits);
          send_raw(1, l, VC_REQ, flits);
          flood++;
        end
      env.cycles(2000);
      read_stat(1, EV_DROP_NODE, node_drops[1]);
      read_stat(1, EV_DROP_BUSY, busy_drops[1]);
      flood_busy = busy_drops[1] - busy_drops[0];
      $display("flood of %0d frames: %0d dropped as busy, %0d as wrong node", flood, flood_busy,
               node_drops[1] - node_drops[0]);
      if (node_drops[1] - node_drops[0] + flood_busy != flood)
        sb.error($sformatf("node 1: %0d flood frames counted as DROP_NODE and %0d as DROP_BUSY, %0d sent",
                           node_drops[1] - node_drops[0], flood_busy, flood));
      injected[EV_DROP_NODE] += flood - flood_busy;
    end
    env.cycles(3000);

    // Read every counter once traffic has drained
    for (int n = 0; n < 2; n++) begin
      read_stats(n, stats[n]);
      conn_errors[n] = model_conn_errors(n);
    end
    for (int n = 0; n < 2; n++) begin
      int expected[N_EVENTS];
      bit exact[N_EVENTS];
      int delivered;
      for (int e = 0; e < N_EVENTS; e++) begin
        expected[e] = 0;
        exact[e] = 1;
      end
      expected[EV_DOORBELL] = env.doorbells[n];
      expected[EV_TX_PKT] = fabric.data_from[n];
      expected[EV_TX_ACK] = fabric.ack_from[n];
      expected[EV_TX_RETRANS] = fabric.retrans_from[n];
      expected[EV_RX_ACK] = fabric.ack_to[n];
      expected[EV_RX_NAK] = fabric.nak_to[n];
      if (n == 1) begin
        foreach (injected[e]) expected[e] += injected[e];
        expected[EV_PROT_FAULT] = 1;
      end
      expected[EV_AXI_RD_ERROR] = mem_counts[n].rd_error_beats;
      expected[EV_AXI_WR_ERROR] = mem_counts[n].wr_error_resps;
      expected[EV_CTX_WRITEBACK] = mem_counts[n].ctx_writes;
      expected[EV_TLB_MISS] = mem_counts[n].pgl_reads;
      expected[EV_CONN_ERROR] = conn_errors[n];

      // Every delivered frame is placed, refused, acknowledged, or dropped as busy or duplicate
      delivered = int'(stats[n][EV_RX_PKT] + stats[n][EV_PROT_FAULT] + stats[n][EV_DROP_BUSY] +
                       stats[n][EV_DROP_DUP] + stats[n][EV_RX_ACK]) -
          (n == 1 ? injected[EV_DROP_DUP] + flood_busy : 0);
      if (delivered != fabric.data_to[n] + fabric.ack_to[n])
        sb.error($sformatf("node %0d: RX_PKT %0d + PROT_FAULT %0d + DROP_BUSY %0d + DROP_DUP %0d + RX_ACK %0d (less %0d injected) against %0d frames delivered",
                           n, stats[n][EV_RX_PKT], stats[n][EV_PROT_FAULT],
                           stats[n][EV_DROP_BUSY], stats[n][EV_DROP_DUP], stats[n][EV_RX_ACK],
                           n == 1 ? injected[EV_DROP_DUP] + flood_busy : 0,
                           fabric.data_to[n] + fabric.ack_to[n]));
      exact[EV_RX_PKT] = 0;
      exact[EV_DROP_BUSY] = 0;

      // Busy drops of honest frames are recovered by the timer, and bring timeouts and duplicates
      if (int'(stats[n][EV_DROP_BUSY]) != (n == 1 ? flood_busy : 0) ||
          int'(stats[1-n][EV_DROP_BUSY]) != (n == 0 ? flood_busy : 0)) begin
        exact[EV_TIMEOUT] = 0;
        exact[EV_DROP_DUP] = 0;
        exact[EV_RX_ACK] = 0;
        exact[EV_RX_NAK] = 0;
      end
      exact[EV_CTX_HIT] = 0;
      exact[EV_CTX_MISS] = 0;
      if (stats[n][EV_CTX_HIT] == 0) sb.error($sformatf("node %0d: STAT CTX_HIT is 0", n));
      if (stats[n][EV_CTX_MISS] < 32'(mem_counts[n].ctx_reads))
        sb.error($sformatf("node %0d: STAT CTX_MISS %0d below the %0d context reads", n,
                           stats[n][EV_CTX_MISS], mem_counts[n].ctx_reads));

      for (int e = 0; e < N_EVENTS; e++) begin
        string label;
        qh_event_e event_id;
        event_id = qh_event_e'(e);
        label = e < EV_COUNT ? event_id.name() : $sformatf("%0d", e);
        if (exact[e] && stats[n][e] != 32'(expected[e]))
          sb.error($sformatf("node %0d: STAT %s is %0d, expected %0d", n, label, stats[n][e],
                             expected[e]));
      end
      $display("node %0d: %0d doorbells, %0d packets out, %0d in, %0d acks out, %0d context reads, %0d writebacks, %0d page-list reads",
               n, stats[n][EV_DOORBELL], stats[n][EV_TX_PKT], stats[n][EV_RX_PKT],
               stats[n][EV_TX_ACK], mem_counts[n].ctx_reads, stats[n][EV_CTX_WRITEBACK],
               stats[n][EV_TLB_MISS]);
      $display("node %0d: %0d cycles with several frames starting, %0d with several ending", n,
               fabric.tx_multi_sop[n], fabric.rx_multi_eop[n]);
    end
    if (fabric.nak_reason_from[1][NAK_ACCESS] != 1)
      sb.error($sformatf("node 1 sent %0d access NAKs, expected 1",
                         fabric.nak_reason_from[1][NAK_ACCESS]));

    // stat_clear empties every counter
    for (int n = 0; n < 2; n++) begin
      drv[n].write_ok(REG_CTRL, 32'h3);
      read_stats(n, stats[n]);
      for (int e = 0; e < N_EVENTS; e++)
        if (stats[n][e] != 0)
          sb.error($sformatf("node %0d: STAT %0d reads %0d after stat_clear", n, e, stats[n][e]));
      expect_reg(n, REG_CTRL, 32'h1);
    end
  endtask

  // Completion and notification queues

  task automatic setup_cq(int n, int q, int size_log2, int nq = -1, bit paused = 0);
    qh_cq_state c;
    bit [AXIL_AW-1:0] reg_base;
    c = new();
    c.num = q;
    c.base = CQ_RING_BASE + longint'(q) * 'h10_0000;
    c.size_log2 = size_log2;
    c.paused = paused;
    c.nq = nq;
    model.nodes[n].cqs[q] = c;
    model.nodes[n].mem.clear(c.base, 32 << size_log2);
    sb.allow(n, c.base, c.base + (32 << size_log2));
    reg_base = REG_CQ_BASE + AXIL_AW'(q * CQ_STRIDE);
    drv[n].write_ok(reg_base + CQ_BASE_LO_OFF, c.base[31:0]);
    drv[n].write_ok(reg_base + CQ_BASE_HI_OFF, c.base[63:32]);
    drv[n].write_ok(reg_base + CQ_SIZE_OFF, size_log2);
    drv[n].write_ok(reg_base + CQ_CI_OFF, 0);
    drv[n].write_ok(reg_base + CQ_CTRL_OFF, nq < 0 ? 0 : (nq << 8));
    if (nq >= 0) arm_cq(n, q);
  endtask

  task automatic arm_cq(int n, int q);
    qh_cq_state c;
    c = model.nodes[n].cqs[q];
    c.armed = 1;
    c.answered_at_arm = c.answered;
    drv[n].write_ok(REG_CQ_BASE + AXIL_AW'(q * CQ_STRIDE) + CQ_CTRL_OFF, (c.nq << 8) | 1);
  endtask

  task automatic setup_nq(int n, int q, int size_log2, int thresh, int timer);
    qh_nq_state s;
    bit [AXIL_AW-1:0] reg_base;
    s = new();
    s.num = q;
    s.base = NQ_RING_BASE + longint'(q) * 'h1_0000;
    s.size_log2 = size_log2;
    s.int_addr = NQ_INT_BASE + longint'(q) * 64 + longint'(q % 16) * 4;
    s.int_data = 32'h1E00_0000 | q;
    s.thresh = thresh;
    s.timer = timer;
    model.nodes[n].nqs[q] = s;
    model.nodes[n].mem.clear(s.base, 8 << size_log2);
    sb.allow(n, s.base, s.base + (8 << size_log2));
    sb.allow(n, s.int_addr & ~64'd63, (s.int_addr & ~64'd63) + 64);
    reg_base = REG_NQ_BASE + AXIL_AW'(q * NQ_STRIDE);
    drv[n].write_ok(reg_base + NQ_BASE_LO_OFF, s.base[31:0]);
    drv[n].write_ok(reg_base + NQ_BASE_HI_OFF, s.base[63:32]);
    drv[n].write_ok(reg_base + NQ_SIZE_OFF, size_log2);
    drv[n].write_ok(reg_base + NQ_CI_OFF, 0);
    drv[n].write_ok(reg_base + NQ_INT_ADDR_LO_OFF, s.int_addr[31:0]);
    drv[n].write_ok(reg_base + NQ_INT_ADDR_HI_OFF, s.int_addr[63:32]);
    drv[n].write_ok(reg_base + NQ_INT_DATA_OFF, s.int_data);
    drv[n].write_ok(reg_base + NQ_THRESH_OFF, thresh);
    drv[n].write_ok(reg_base + NQ_TIMER_OFF, timer);
    drv[n].write_ok(reg_base + NQ_CI_OFF, 1 << NQ_ARM_BIT);
  endtask

  // Interrupt handler: takes the entries and arms the queue again
  bit nq_handler_on;
  longint unsigned nq_armed_cycle[$];

  task automatic nq_handler(int n, int q);
    qh_nq_state s;
    int handled;
    s = model.nodes[n].nqs[q];
    handled = s.irqs;
    forever begin
      env.cycles(8);
      if (!nq_handler_on || s.irqs == handled) continue;
      handled = s.irqs;
      env.cycles(20);
      drv[n].write_ok(REG_NQ_BASE + AXIL_AW'(q * NQ_STRIDE) + NQ_CI_OFF,
                      (1 << NQ_ARM_BIT) | (s.written & 32'hFFFF));
      nq_armed_cycle.push_back(cycle);
    end
  endtask

  task automatic nq_settings(int n, int q, int thresh, int timer);
    qh_nq_state s;
    bit [AXIL_AW-1:0] reg_base;
    s = model.nodes[n].nqs[q];
    s.thresh = thresh;
    s.timer = timer;
    reg_base = REG_NQ_BASE + AXIL_AW'(q * NQ_STRIDE);
    drv[n].write_ok(reg_base + NQ_THRESH_OFF, thresh);
    drv[n].write_ok(reg_base + NQ_TIMER_OFF, timer);
  endtask

  // Entries answered since 8 cycles before the previous interrupt's AW, the slack of PI
  function automatic int entries_before_irq(qh_nq_state nq, int i);
    longint unsigned from;
    int count;
    from = i == 0 ? 0 : nq.irq_aw_cycle[i-1] - 8;
    count = 0;
    foreach (nq.answer_cycle[k])
      if (nq.answer_cycle[k] > from && nq.answer_cycle[k] <= nq.irq_aw_cycle[i]) count++;
    return count;
  endfunction

  // Every interrupt needs new entries answered before its AW, count of them when not timed
  function automatic void check_nq_irqs(qh_nq_state nq, int count, int first = 0);
    if (nq.irq_aw_cycle.size() != nq.irqs)
      sb.error($sformatf("nq %0d: %0d interrupt addresses for %0d interrupt writes", nq.num,
                         nq.irq_aw_cycle.size(), nq.irqs));
    for (int i = first; i < nq.irq_aw_cycle.size(); i++)
      if (entries_before_irq(nq, i) < count)
        sb.error($sformatf("nq %0d: interrupt %0d presented with %0d new entries answered, needs %0d",
                           nq.num, i, entries_before_irq(nq, i), count));
  endfunction

  task automatic wait_nq(int n, int q, int written, int limit);
    for (int i = 0; i < limit && model.nodes[n].nqs[q].written < written; i += 16) env.cycles(16);
  endtask

  // Twelve connections, each with its own CQ, all reporting to one NQ
  task automatic test_nq_coalesce();
    int a[$];
    int b[$];
    qh_nq_state nq;
    int irqs;
    int written;
    longint unsigned first_entry;
    for (int n = 0; n < 2; n++) begin
      knobs.lat_min[n] = 40;
      knobs.lat_max[n] = 40;
    end
    start(12);
    setup_nq(0, 3, 6, 4, 60000);
    nq = model.nodes[0].nqs[3];
    nq_handler_on = 1;
    fork
      nq_handler(0, 3);
    join_none
    for (int i = 0; i < 12; i++) begin
      a.push_back(400 + 64 * i + i);
      b.push_back(3000 + i);
      setup_cq(0, 1 + i, 8, 3);
      env.connect(0, a[i], 1, b[i], 2, -1, 1 + i, 0);
    end

    // By count: one write per connection, an interrupt for every four entries counted while armed
    foreach (a[i]) env.post_std(0, a[i], $urandom_range(5000, 1));
    env.wait_done(400000);
    wait_nq(0, 3, 12, 20000);
    env.cycles(3000);
    if (nq.written != 12)
      sb.error($sformatf("nq 3: %0d notification entries for 12 armed completions", nq.written));
    if (nq.written - nq.answered_at_irq >= 4)
      sb.error($sformatf("nq 3: %0d entries left uncovered with a count of 4 and the queue armed",
                         nq.written - nq.answered_at_irq));
    check_nq_irqs(nq, 4);
    for (int i = 0; i < nq.irq_aw_cycle.size(); i++) begin
      longint unsigned counted;
      longint unsigned armed;
      int start;

      // At most 8 cycles after the fourth new entry's B, or 40 after a re-arm that found it
      // counted. Entries answered up to the previous AW may belong to either interrupt, so the
      // latest candidate for the fourth is taken.
      start = 0;
      foreach (nq.answer_cycle[k]) if (i > 0 && nq.answer_cycle[k] <= nq.irq_aw_cycle[i-1]) start = k + 1;
      if (start + 3 >= nq.answer_cycle.size()) continue;
      counted = nq.answer_cycle[start+3];
      armed = 0;
      foreach (nq_armed_cycle[k]) if (nq_armed_cycle[k] <= nq.irq_aw_cycle[i]) armed = nq_armed_cycle[k];
      if (counted >= armed ? nq.irq_aw_cycle[i] > counted + 8 : nq.irq_aw_cycle[i] > armed + 40)
        sb.error($sformatf("nq 3: interrupt %0d presented at %0d, fourth entry answered at %0d, armed at %0d",
                           i, nq.irq_aw_cycle[i], counted, armed));
    end

    // By timer: three entries spread out, one interrupt 2,000 cycles after the first
    for (int i = 0; i < 3; i++) arm_cq(0, 1 + i);
    nq_settings(0, 3, 200, 2000);
    irqs = nq.irqs;
    written = nq.written;
    for (int i = 0; i < 3; i++) begin
      env.post_std(0, a[i], 200);
      env.cycles(300);
    end
    env.wait_done(400000);
    wait_nq(0, 3, written + 3, 20000);
    env.cycles(4000);
    if (nq.written != written + 3)
      sb.error($sformatf("nq 3: %0d notification entries for 3 armed completions",
                         nq.written - written));
    check_nq_irqs(nq, 1, irqs);
    if (nq.irqs != irqs + 1)
      sb.error($sformatf("nq 3: %0d interrupts by the timer, expected 1", nq.irqs - irqs));
    else begin
      longint unsigned delay;
      first_entry = nq.answer_cycle[written];
      delay = nq.irq_aw_cycle[irqs] - first_entry;
      $display("nq 3: timer interrupt presented %0d cycles after the first entry's B", delay);
      if (delay < 2000 || delay > 2000 + 40)
        sb.error($sformatf("nq 3: timer interrupt presented %0d cycles after the first entry's B, timer 2000",
                           delay));
    end

    // Re-arm: a CQ left unarmed reports nothing, and reports again once armed
    written = nq.written;
    env.post_std(0, a[5], 300);
    env.post_std(0, a[5], 300);
    env.wait_done(400000);
    env.cycles(3000);
    if (nq.written != written)
      sb.error("nq 3: notification from a CQ that was not armed again");
    arm_cq(0, 6);
    env.post_std(0, a[5], 300);
    env.wait_done(400000);
    wait_nq(0, 3, written + 1, 20000);
    env.cycles(3000);
    if (nq.written != written + 1)
      sb.error($sformatf("nq 3: %0d entries after the CQ was armed again, expected 1",
                         nq.written - written));

    // After an interrupt that software leaves unarmed, the next one waits for the arm
    nq_handler_on = 0;
    irqs = nq.irqs;
    for (int i = 0; i < 2; i++) arm_cq(0, 1 + i);
    for (int i = 0; i < 2; i++) env.post_std(0, a[i], 200);
    env.wait_done(400000);
    for (int i = 0; i < 4000 && nq.irqs == irqs; i += 4) env.cycles(4);
    irqs = nq.irqs;
    for (int i = 0; i < 2; i++) arm_cq(0, 1 + i);
    for (int i = 0; i < 2; i++) env.post_std(0, a[i], 200);
    env.wait_done(400000);
    env.cycles(6000);
    if (nq.irqs != irqs)
      sb.error($sformatf("nq 3: %0d interrupts while the queue was not armed", nq.irqs - irqs));
    else begin
      longint unsigned armed_at;
      drv[0].write_ok(REG_NQ_BASE + 16'(3 * NQ_STRIDE) + NQ_CI_OFF,
                      (1 << NQ_ARM_BIT) | (nq.written & 32'hFFFF));
      armed_at = cycle;
      env.cycles(200);
      if (nq.irqs != irqs + 1)
        sb.error("nq 3: no interrupt after arming with entries waiting");
      else if (nq.irq_aw_cycle[irqs] > armed_at + 40)
        sb.error($sformatf("nq 3: interrupt presented %0d cycles after the arm was written",
                           nq.irq_aw_cycle[irqs] - armed_at));
    end
    check_nq_irqs(nq, 1);
  endtask

  // A full CQ and a full NQ: entries dropped, counted, flagged and interrupted
  task automatic test_cq_nq_full();
    bit [31:0] value;
    qh_node_state s;
    int dropped;
    int written;
    s = model.nodes[0];
    start(12);
    drv[0].write_ok(REG_INT_ENABLE, (1 << INT_CQ_OVERFLOW) | (1 << INT_NQ_OVERFLOW));

    // A CQ of four entries that software does not consume
    setup_cq(0, 5, 2, -1, 1);
    env.connect(0, 70, 1, 71, 0, -1, 5, 0);
    env.connect(0, 72, 1, 73, 0, -1, 0, 0);
    for (int i = 0; i < 7; i++) env.post_std(0, 70, $urandom_range(3000, 1));
    for (int i = 0; i < 5; i++) env.post_std(0, 72, $urandom_range(3000, 1));
    for (int i = 0; i < 20000 && sb.outstanding() > 3; i += 16) env.cycles(16);
    env.cycles(4000);
    dropped = sb.drop_pending(0, 70);
    drv[0].read_ok(REG_CQ_BASE + 16'(5 * CQ_STRIDE) + CQ_OVF_OFF, value);
    if (dropped != 3 || value != 3)
      sb.error($sformatf("cq 5: OVF %0d with %0d completions missing, expected 3", value, dropped));
    expect_reg(0, REG_CQ_BASE + 16'(5 * CQ_STRIDE) + CQ_PI_OFF, 4, 32'hFFFF);
    read_stat(0, EV_CQ_OVERFLOW, value);
    if (value != 3) sb.error($sformatf("node 0: STAT CQ_OVERFLOW %0d, expected 3", value));
    drv[0].read_ok(REG_INT_STATUS, value);
    if (!value[INT_CQ_OVERFLOW]) sb.error($sformatf("node 0: INT_STATUS %h after a CQ overflow", value));
    if (s.err_irqs != 1)
      sb.error($sformatf("node 0: %0d error interrupts after a CQ overflow, expected 1", s.err_irqs));
    value = s.mem.read_vec(s.int_addr, 4);
    if (value != 32'h0000_0A11) sb.error($sformatf("node 0: error interrupt wrote %h", value));
    drv[0].write_ok(REG_CQ_BASE + 16'(5 * CQ_STRIDE) + CQ_OVF_OFF, 0);
    expect_reg(0, REG_CQ_BASE + 16'(5 * CQ_STRIDE) + CQ_OVF_OFF, 0);
    drv[0].write_ok(REG_INT_STATUS, 32'h1F);
    s.mem.write_vec(s.int_addr, 0, 4);

    // An NQ of two entries that five armed CQs report to
    setup_nq(0, 2, 1, 1, 60000);
    for (int i = 0; i < 5; i++) begin
      setup_cq(0, 10 + i, 6, 2);
      env.connect(0, 80 + i, 1, 90 + i, 0, -1, 10 + i, 0);
      env.post_std(0, 80 + i, $urandom_range(3000, 1));
    end
    env.wait_done(400000);
    env.cycles(4000);
    written = s.nqs[2].written;
    drv[0].read_ok(REG_NQ_BASE + 16'(2 * NQ_STRIDE) + NQ_OVF_OFF, value);
    if (written != 2 || value != (32'd3 | (1 << NQ_OVF_FLAG_BIT)))
      sb.error($sformatf("nq 2: %0d entries written and OVF %h, expected 2 and 3 with the flag",
                         written, value));
    read_stat(0, EV_NQ_OVERFLOW, value);
    if (value != 3) sb.error($sformatf("node 0: STAT NQ_OVERFLOW %0d, expected 3", value));
    drv[0].read_ok(REG_INT_STATUS, value);
    if (!value[INT_NQ_OVERFLOW]) sb.error($sformatf("node 0: INT_STATUS %h after an NQ overflow", value));
    if (s.err_irqs != 2)
      sb.error($sformatf("node 0: %0d error interrupts after an NQ overflow, expected 2", s.err_irqs));
    value = s.mem.read_vec(s.int_addr, 4);
    if (value != 32'h0000_0A11) sb.error($sformatf("node 0: error interrupt wrote %h", value));
  endtask

  // Reset of one instance while the other holds frames and data in flight
  task automatic test_reset_one();
    int a[$];
    int b[$];
    int target;
    int other;
    bit with_por;
    bit [31:0] value;
    bit [31:0] drops;
    bit [31:0] retries;
    longint unsigned started;
    if (!$value$plusargs("reset_node=%d", target)) target = 0;
    with_por = $test$plusargs("reset_por");
    other = 1 - target;
    start(12);
    check_stats = 0;
    for (int n = 0; n < 2; n++) begin
      drv[n].write_ok(REG_RETRY_TIMEOUT, 1500);
      drv[n].write_ok(REG_RETRY_LIMIT, 3);
    end
    pairs(6, a, b, 2);
    sys_streams(a, b, 4, 150, 16384);
    env.cycles(2500);

    // Stop posting, then wait for a frame open in each direction on the target's links
    posting_stopped = 1;
    while (streams_running != 0) env.cycles(1);
    started = cycle;
    forever begin
      bit out_open;
      bit in_open;
      out_open = 0;
      in_open = 0;
      for (int l = 0; l < N_LINKS; l++) begin
        out_open |= fabric.tx_open[target][l];
        in_open |= fabric.rx_open[target][l];
      end
      if (out_open && in_open) break;
      if (cycle - started > 20000 || sb.outstanding() == 0) begin
        sb.error("test setup: no moment with frames open both ways on the target's links");
        break;
      end
      env.cycles(1);
    end
    $display("reset of node %0d at cycle %0d with %0d requests outstanding, por_n %0s", target,
             cycle, sb.outstanding(), with_por ? "pulsed too" : "held high");

    env.consumers_paused = 1;
    doorbells_held[target] = 1;
    drv[target].lock.get(1);
    knobs.flit_after_reset = 1;
    @(negedge ctl.clk);
    ctl.rst_n[target] = 1'b0;
    if (with_por) ctl.por_node_n[target] = 1'b0;
    env.cycles(16);
    @(posedge ctl.clk);
    fork
      begin
        @(negedge ctl.clk);
        ctl.rst_n[target] = 1'b1;
        ctl.por_node_n[target] = 1'b1;
      end
      drv[target].write_raw_ok(REG_NODE_ID, node_id_of(target));
    join
    drv[target].read_raw_ok(REG_NODE_ID, value);
    if (value[NODE_W-1:0] != NODE_W'(node_id_of(target)))
      sb.error($sformatf("node %0d: NODE_ID reads %h after reset", target, value));
    drv[target].lock.put(1);
    knobs.flit_after_reset = 0;
    doorbells_held[target] = 0;

    // Software on the reset side starts over and tears its connections down
    sb.reset_node(target);
    env.configure(target, 12);
    drv[target].write_ok(REG_RETRY_TIMEOUT, 1500);
    drv[target].write_ok(REG_RETRY_LIMIT, 3);
    foreach (model.nodes[target].conns[conn])
      model.nodes[target].mem.write_vec(CTX_BASE + longint'(conn) * CTX_REC_BYTES, '0,
                                        CTX_REC_BYTES);
    env.consumers_paused = 0;
    env.wait_links(target);

    // The other side's requests complete, fail or run out of retries
    env.wait_done(600000);
    read_stat(target, EV_DROP_CONN, drops);
    read_stat(other, EV_RETRY_EXCEEDED, retries);
    $display("after the reset: node %0d dropped %0d packets of torn-down connections, node %0d hit the retry limit %0d times",
             target, drops, other, retries);

    // Both sides build the connections again and carry new traffic
    foreach (a[i]) reconnect(0, a[i], 1, b[i]);
    posting_stopped = 0;
    sys_streams(a, b, 3, 150, 16384);
    env.cycles(1);
    while (streams_running != 0) env.cycles(16);
    env.wait_done(2000000);
  endtask

  // Every receive check beyond those of the rogue test, with honest traffic alongside
  task automatic test_rogue_full();
    qh_conn_state c;
    qh_hdr_t base;
    qh_hdr_t h;
    qh_region no_right;
    qh_region wrong_pd;
    qh_region invalid;
    qh_event_e events[$];
    bit [31:0] at_start[qh_event_e];
    bit [31:0] value;
    int expected[qh_event_e];
    int naks_before;
    int access_naks_before;
    int delivered_before;
    int prot_faults;
    bit [127:0] flits[$];
    int a[$];
    int b[$];
    bit honest_done;
    qh_opcode_e bad_len[4];

    bad_len = '{OP_READ_REQ, OP_SEND, OP_FETCH_ADD, OP_CMP_SWAP};
    test_rogue();

    // Honest traffic on pinned paths 0 and 2, rogue frames on links 1 and 3
    env.connect(0, 66, 1, 67, 0, 2);
    a = '{60, 66};
    b = '{61, 67};
    no_right = env.add_region(1, 65536, ACC_LOCAL_WRITE | ACC_REMOTE_READ);
    wrong_pd = env.add_region(1, 65536, ACC_REMOTE_WRITE);
    wrong_pd.pd = wrong_pd.pd + 1;
    begin
      bit [1023:0] raw;
      qh_region_t entry;
      raw = model.nodes[1].mem.read_vec(RGN_BASE + longint'(wrong_pd.index) * 32, 32);
      entry = raw[255:0];
      entry.pd = wrong_pd.pd;
      model.nodes[1].mem.write_vec(RGN_BASE + longint'(wrong_pd.index) * 32, 1024'(entry), 32);
    end
    invalid = env.add_region(1, 65536, ACC_REMOTE_WRITE, -1, 0);
    drv[1].write_ok(REG_TPT_FLUSH, 1);

    events = '{EV_DROP_CRC, EV_DROP_FRAMING, EV_DROP_FIELD, EV_DROP_NODE, EV_DROP_CONN,
               EV_DROP_SOURCE, EV_DROP_WINDOW, EV_DROP_DUP, EV_PROT_FAULT, EV_RX_PKT};
    env.cycles(2000);
    foreach (events[i]) begin
      read_stat(1, events[i], at_start[events[i]]);
      expected[events[i]] = 0;
    end
    naks_before = fabric.nak_from[1];
    access_naks_before = fabric.nak_reason_from[1][NAK_ACCESS];
    delivered_before = fabric.data_to[1];

    fork
      begin
        foreach (a[i]) begin
          automatic int ca = a[i];
          fork
            for (int k = 0; k < 6; k++) begin
              env.post_std(0, ca, $urandom_range(12000, 1));
              env.cycles($urandom_range(300, 0));
            end
          join_none
        end
        wait fork;
        honest_done = 1;
      end
    join_none

    c = model.nodes[1].conns[63];
    base = write_header(0, 62, 1, 63, c.epsn0, 64, env.dst_region[1].key(),
                        env.alloc_dst(1, 8192));

    // Broken frames
    base.path = 2'd1;
    build_frame(base, 64, flits, 5);
    send_raw(1, 1, VC_REQ, flits);
    expected[EV_DROP_FRAMING]++;
    build_frame(base, 64, flits, 1, 0);
    send_raw(1, 3, VC_REQ, flits);
    expected[EV_DROP_FRAMING]++;
    build_frame(base, 64, flits, 2, 0);
    send_raw(1, 1, VC_REQ, flits);
    expected[EV_DROP_FRAMING]++;
    env.cycles(300);
    fabric.cut_eop[1][3] = 1;
    env.cycles(4);
    send_frame(1, 3, base, 64);
    env.cycles(300);
    if (fabric.cut_eop[1][3]) sb.error("test setup: end of frame was not taken off");
    h = base;
    h.dst_node = 12'h3A3;
    send_frame(1, 3, h, 64);
    expected[EV_DROP_FRAMING]++;
    expected[EV_DROP_NODE]++;
    h = base;
    h.psn = c.epsn0 + 7;
    send_frame(1, 1, h, 64, VC_RSP);
    expected[EV_DROP_FIELD]++;
    env.cycles(400);

    // Reads and atomics of the wrong length, a send that is not one whole packet, and responses
    // or acknowledgments that break the field rules
    foreach (bad_len[i]) begin
      h = base;
      h.opcode = bad_len[i];
      h.len = bad_len[i] == OP_SEND ? 13'd64 : 13'd0;
      if (bad_len[i] == OP_SEND) h.flags.first = 0;
      send_frame(1, i % 2 ? 3 : 1, h, int'(h.len));
      expected[EV_DROP_FIELD]++;
    end
    // A read response on the request VC, and an atomic response that is not 8 bytes
    h = base;
    h.opcode = OP_READ_RESP;
    send_frame(1, 1, h, 64, VC_REQ);
    h.opcode = OP_ATOMIC_RESP;
    h.len = 13'd16;
    send_frame(1, 3, h, 16, VC_RSP);
    h = base;
    h.opcode = OP_ACK;
    h.len = 13'd0;
    send_frame(1, 1, h, 0, VC_REQ);
    h.len = 13'd16;
    send_frame(1, 3, h, 16, VC_RSP);
    expected[EV_DROP_FIELD] += 4;
    env.cycles(400);

    // Wrong source node, unknown connection, window edge and an old duplicate
    h = base;
    h.src_node = 12'h555;
    send_frame(1, 1, h, 64);
    expected[EV_DROP_SOURCE]++;
    h = base;
    h.dst_conn = 16'hFFF0;
    send_frame(1, 3, h, 64);
    expected[EV_DROP_CONN]++;
    h = base;
    h.psn = c.epsn0 + 256;
    send_frame(1, 1, h, 64);
    expected[EV_DROP_WINDOW]++;
    h = base;
    h.psn = c.epsn0 - 200;
    send_frame(1, 3, h, 64);
    expected[EV_DROP_DUP]++;
    env.cycles(400);

    // Translation faults, each at its own PSN so that none is taken for a duplicate. They are
    // spaced out because a connection holds one NAK at a time and drops the others.
    prot_faults = 0;
    h = base;
    h.psn = c.epsn0 + 1;
    h.rkey = no_right.key();
    h.roffset = 0;
    send_frame(1, 1, h, 64);
    prot_faults++;
    env.cycles(500);
    h.psn = c.epsn0 + 2;
    h.rkey = wrong_pd.key();
    send_frame(1, 3, h, 64);
    prot_faults++;
    env.cycles(500);
    h.psn = c.epsn0 + 3;
    h.rkey = invalid.key();
    send_frame(1, 1, h, 64);
    prot_faults++;
    env.cycles(500);
    h.psn = c.epsn0 + 4;
    h.rkey = env.dst_region[1].key();
    h.roffset = ROFF_W'(env.dst_region[1].length - 32);
    send_frame(1, 3, h, 64);
    prot_faults++;
    env.cycles(500);
    h.psn = c.epsn0 + 5;
    h.rkey = {18'h0, 14'(16383)};
    h.roffset = 0;
    send_frame(1, 1, h, 64);
    prot_faults++;
    expected[EV_PROT_FAULT] += prot_faults;

    while (!honest_done) env.cycles(16);
    env.wait_done(1000000);
    env.cycles(3000);

    foreach (events[i]) begin
      read_stat(1, events[i], value);
      if (events[i] == EV_RX_PKT) expected[events[i]] = fabric.data_to[1] - delivered_before;
      if (value - at_start[events[i]] != 32'(expected[events[i]]))
        sb.error($sformatf("node 1: STAT %s went up by %0d, expected %0d", events[i].name(),
                           value - at_start[events[i]], expected[events[i]]));
    end
    if (fabric.nak_reason_from[1][NAK_ACCESS] - access_naks_before != prot_faults ||
        fabric.nak_from[1] - naks_before != prot_faults)
      sb.error($sformatf("node 1 sent %0d NAKs, %0d of them access errors, expected %0d access NAKs",
                         fabric.nak_from[1] - naks_before,
                         fabric.nak_reason_from[1][NAK_ACCESS] - access_naks_before, prot_faults));
  endtask

  // One path of four links against four one-link paths
  task automatic test_throughput_striped();
    test_throughput_grouped(2);
  endtask
