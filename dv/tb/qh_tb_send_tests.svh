// Tests of four instances, sends into receive rings and the rogue peer

  // The ordered pairs of instances that a test's messages joined, with payload placed
  task automatic check_pairs_placed(int nodes);
    longint unsigned placed[MAX_NODES][MAX_NODES];
    foreach (model.msgs[i]) begin
      qh_msg m;
      m = model.msgs[i];
      placed[m.src][m.dst] += m.bytes_landed;
    end
    for (int s = 0; s < nodes; s++)
      for (int d = 0; d < nodes; d++) begin
        if (s == d) continue;
        $display("node %0d to node %0d: %0d bytes placed", s, d, placed[s][d]);
        if (placed[s][d] == 0)
          sb.error($sformatf("node %0d placed nothing of node %0d's writes", d, s));
      end
  endtask

  // Connection numbers not yet used on a node
  function automatic int free_conn(ref bit used[MAX_NODES][int], input int n);
    int conn;
    do conn = $urandom_range(65535, 0); while (used[n].exists(conn));
    used[n][conn] = 1;
    return conn;
  endfunction

  // Writes both ways on 16 connections joining every pair of four instances
  task automatic test_four_node();
    int node_a[$];
    int node_b[$];
    int conn_a[$];
    int conn_b[$];
    bit used[MAX_NODES][int];
    if (num_nodes != 4) begin
      sb.error($sformatf("four_node runs with +nodes=4, not with %0d instances", num_nodes));
      return;
    end
    start(12);
    notify_pct = 20;

    // Node i % 4 to the node 1, 2, 3 or 1 places after it, so every pair has a connection
    for (int i = 0; i < 16; i++) begin
      int a;
      int b;
      a = i % 4;
      b = (a + 1 + (i / 4) % 3) % 4;
      node_a.push_back(a);
      node_b.push_back(b);
      conn_a.push_back(free_conn(used, a));
      conn_b.push_back(free_conn(used, b));
      env.connect(a, conn_a[i], b, conn_b[i], 2);
    end

    fork
      begin
        foreach (conn_a[i]) begin
          automatic int k = i;
          fork
            stream(node_a[k], conn_a[k], 8, 300, 32768);
            stream(node_b[k], conn_b[k], 8, 300, 32768);
          join_none
        end
        wait fork;
      end
    join
    env.wait_done(3000000);
    check_pairs_placed(4);
  endtask

  function automatic qh_hdr_t ack_header(int src, int src_conn, int dst, int dst_conn,
                                         bit [PSN_W-1:0] psn, int reason = -1,
                                         bit [PSN_W-1:0] nak_psn = '0);
    qh_hdr_t h;
    qh_ack_aux_t aux;
    h = '0;
    h.opcode = OP_ACK;
    h.src_node = NODE_W'(node_id_of(src));
    h.dst_node = NODE_W'(node_id_of(dst));
    h.src_conn = CONN_W'(src_conn);
    h.dst_conn = CONN_W'(dst_conn);
    h.psn = psn;
    aux = '0;
    if (reason >= 0) begin
      h.flags.nak = 1;
      aux.reason  = 4'(reason);
      aux.nak_psn = nak_psn;
    end
    h.aux = $bits(h.aux)'(aux);
    return h;
  endfunction

  // The rogue_full frames, a write with notification without the right, and forged
  // acknowledgments towards node 0 for its idle connection 62, while honest writes run
  task automatic test_rogue_peer();
    qh_conn_state idle;
    qh_conn_state rcv;
    qh_region no_right;
    qh_hdr_t h;
    qh_event_e events[$];
    bit [31:0] at_start[MAX_NODES][qh_event_e];
    int expected[MAX_NODES][qh_event_e];
    int acks_before[2];
    int naks_before[2];
    int resent_before;
    int access_naks_before;
    int delivered_before;
    bit [127:0] flits[$];
    bit honest_done;

    test_rogue_full();
    env.wait_done(1000000);
    env.cycles(2000);

    no_right = env.add_region(1, 65536, ACC_LOCAL_WRITE | ACC_REMOTE_READ);
    drv[1].write_ok(REG_TPT_FLUSH, 1);
    events = '{EV_RX_ACK, EV_RX_NAK, EV_RX_PKT, EV_DROP_CRC, EV_DROP_FIELD, EV_DROP_NODE,
               EV_DROP_CONN, EV_DROP_SOURCE, EV_DROP_DUP, EV_DROP_WINDOW, EV_PROT_FAULT,
               EV_CONN_ERROR};
    for (int n = 0; n < 2; n++)
      foreach (events[i]) begin
        read_stat(n, events[i], at_start[n][events[i]]);
        expected[n][events[i]] = 0;
      end
    for (int n = 0; n < 2; n++) begin
      acks_before[n] = fabric.ack_to[n];
      naks_before[n] = fabric.nak_to[n];
    end
    resent_before = fabric.retrans_from[0];
    access_naks_before = fabric.nak_reason_from[1][NAK_ACCESS];
    delivered_before = fabric.data_to[1];

    fork
      begin
        for (int k = 0; k < 6; k++) begin
          env.post_std(0, 60, $urandom_range(12000, 1));
          env.post_std(0, 66, $urandom_range(12000, 1));
          env.cycles($urandom_range(300, 0));
        end
        honest_done = 1;
      end
    join_none

    // A write with notification without the remote-write right
    rcv = model.nodes[1].conns[63];
    h = write_header(0, 62, 1, 63, rcv.epsn0 + 6, 64, no_right.key(), 0);
    h.opcode = OP_WRITE_NOTIFY;
    h.aux = 32'hC0FFEE01;
    h.path = 2'd1;
    send_frame(1, 1, h, 64);
    expected[1][EV_PROT_FAULT]++;
    env.cycles(500);

    // Acknowledgments that pass the receive checks but name nothing the idle connection sent.
    // The sender must ignore each of them.
    idle = model.nodes[0].conns[62];
    if (fabric.sent_end.exists(fabric.conn_key(0, 62)))
      sb.error("test setup: node 0 connection 62 has sent packets");
    h = ack_header(1, 63, 0, 62, idle.psn0 + 100);
    send_frame(0, 1, h, 0, VC_RSP);
    expected[0][EV_RX_ACK]++;
    env.cycles(200);
    h = ack_header(1, 63, 0, 62, idle.psn0, NAK_ACCESS, idle.psn0 + 3);
    send_frame(0, 3, h, 0, VC_RSP);
    expected[0][EV_RX_ACK]++;
    expected[0][EV_RX_NAK]++;
    env.cycles(200);
    h = ack_header(1, 63, 0, 62, idle.psn0, NAK_LOST, idle.psn0 - 5);
    send_frame(0, 1, h, 0, VC_RSP);
    expected[0][EV_RX_ACK]++;
    expected[0][EV_RX_NAK]++;
    env.cycles(200);
    h = ack_header(1, 63, 0, 62, idle.psn0, NAK_LOST, idle.psn0);
    send_frame(0, 3, h, 0, VC_RSP);
    expected[0][EV_RX_ACK]++;
    expected[0][EV_RX_NAK]++;
    env.cycles(200);
    h = ack_header(1, 63, 0, 62, idle.psn0, NAK_RETRY_LATER, idle.psn0 + 1);
    send_frame(0, 1, h, 0, VC_RSP);
    expected[0][EV_RX_ACK]++;
    expected[0][EV_RX_NAK]++;
    env.cycles(200);

    // Acknowledgments that a receive check drops
    h = ack_header(1, 64, 0, 62, idle.psn0 + 1);
    send_frame(0, 3, h, 0, VC_RSP);
    expected[0][EV_DROP_SOURCE]++;
    h = ack_header(1, 63, 0, 62, idle.psn0 + 1);
    h.src_node = 12'h555;
    send_frame(0, 1, h, 0, VC_RSP);
    expected[0][EV_DROP_SOURCE]++;
    h = ack_header(1, 63, 0, 16'hFFF1, idle.psn0 + 1);
    send_frame(0, 3, h, 0, VC_RSP);
    expected[0][EV_DROP_CONN]++;
    h = ack_header(1, 63, 0, 62, idle.psn0 + 1);
    h.dst_node = 12'h3A3;
    send_frame(0, 1, h, 0, VC_RSP);
    expected[0][EV_DROP_NODE]++;
    h = ack_header(1, 63, 0, 62, idle.psn0 + 1);
    build_frame(h, 0, flits);
    flits[flits.size()-1] = ~flits[flits.size()-1];
    send_raw(0, 3, VC_RSP, flits);
    expected[0][EV_DROP_CRC]++;
    h = ack_header(1, 63, 0, 62, idle.psn0 + 1);
    h.opcode = OP_WRITE;
    send_frame(0, 1, h, 0, VC_RSP);
    expected[0][EV_DROP_FIELD]++;
    env.cycles(1000);

    // The idle connection still works, and nothing was resent for the forged NAKs
    if (fabric.sent_end.exists(fabric.conn_key(0, 62)))
      sb.error("node 0 connection 62 sent a packet for a forged acknowledgment");
    if (fabric.retrans_from[0] != resent_before)
      sb.error($sformatf("node 0 resent %0d packets without loss",
                         fabric.retrans_from[0] - resent_before));
    for (int k = 0; k < 3; k++) env.post_std(0, 62, $urandom_range(9000, 1));
    while (!honest_done) env.cycles(16);
    env.wait_done(1000000);
    env.cycles(3000);

    for (int n = 0; n < 2; n++) begin
      expected[n][EV_RX_ACK] += fabric.ack_to[n] - acks_before[n];
      expected[n][EV_RX_NAK] += fabric.nak_to[n] - naks_before[n];
    end
    expected[1][EV_RX_PKT] = fabric.data_to[1] - delivered_before;
    for (int n = 0; n < 2; n++)
      foreach (events[i]) begin
        bit [31:0] value;
        read_stat(n, events[i], value);
        if (value - at_start[n][events[i]] != 32'(expected[n][events[i]]))
          sb.error($sformatf("node %0d: STAT %s went up by %0d, expected %0d", n,
                             events[i].name(), value - at_start[n][events[i]],
                             expected[n][events[i]]));
      end
    if (fabric.nak_reason_from[1][NAK_ACCESS] - access_naks_before != 1)
      sb.error($sformatf("node 1 sent %0d access NAKs for the write with notification, expected 1",
                         fabric.nak_reason_from[1][NAK_ACCESS] - access_naks_before));
  endtask

  // Sends and receive rings
  localparam longint unsigned RING_AREA = 64'h0000_0007_0000_0000;

  function automatic bit [AXIL_AW-1:0] ring_reg(int r, int offset);
    return REG_RRING_BASE + AXIL_AW'(r * RRING_STRIDE + offset);
  endfunction

  // Software writes the slot number into the next free list entry, with junk above SIZE
  function automatic void hand_slot(int n, qh_ring_state g, int slot);
    bit [15:0] entry;
    entry = 16'($urandom) << g.size_log2 | 16'(slot);
    model.nodes[n].mem.write_vec(g.free_entry_addr(g.handed), 1024'(entry), 2);
    g.free_list.push_back(slot);
    g.slot_state[slot] = 1;
    g.handed++;
  endfunction

  // Ring r of node n: 2^size_log2 slots of 2^slot_log2 bytes reporting to cq, with free slots
  // handed over in a random order
  task automatic add_ring(int n, int r, int size_log2, int slot_log2, int cq, int free_slots,
                          bit enable = 1);
    qh_ring_state g;
    int order[$];
    g = new();
    g.num = r;
    g.base = RING_AREA + longint'(r) * 'h100_0000;
    g.size_log2 = size_log2;
    g.slot_log2 = slot_log2;
    g.cq = cq;
    g.enabled = enable;
    model.nodes[n].rings[r] = g;
    if (!model.nodes[n].cqs.exists(cq)) env.add_cq(n, cq);
    model.nodes[n].mem.clear(g.base, (longint'(1) << (size_log2 + slot_log2)) + (2 << size_log2));
    drv[n].write_ok(ring_reg(r, RRING_BASE_LO_OFF), g.base[31:0]);
    drv[n].write_ok(ring_reg(r, RRING_BASE_HI_OFF), g.base[63:32]);
    drv[n].write_ok(ring_reg(r, RRING_CFG_OFF), 32'(size_log2) | 32'(slot_log2) << 8 |
                    32'(cq) << 16 | 32'(enable) << 31);
    for (int s = 0; s < (1 << size_log2); s++) order.push_back(s);
    order.shuffle();
    for (int k = 0; k < free_slots; k++) hand_slot(n, g, order[k]);
    drv[n].write_ok(ring_reg(r, RRING_PI_OFF), g.handed & 'hFFFF);
  endtask

  // The receiving connection's record names the ring
  task automatic set_rring(int n, int conn, int r);
    qh_ctx_rec_t rec;
    qh_node_state s;
    longint unsigned addr;
    s = model.nodes[n];
    addr = s.ctx_base + longint'(conn) * CTX_REC_BYTES;
    rec = qh_ctx_rec_t'(s.mem.read_vec(addr, CTX_REC_BYTES));
    rec.ro.rring = RRING_W'(r);
    s.mem.write_vec(addr, 1024'(rec), CTX_REC_BYTES);
    s.conns[conn].rring = r;
    env.invalidate(n, conn);
  endtask

  // Software hands reported slots back after a while, a random share of them in a random order
  task automatic ring_software(int n, int r, int hold_max);
    qh_ring_state g;
    g = model.nodes[n].rings[r];
    forever begin
      int count;
      env.cycles($urandom_range(hold_max, 16));
      if (g.to_return.size() == 0) continue;
      g.to_return.shuffle();
      count = $urandom_range(g.to_return.size(), 1);
      repeat (count) hand_slot(n, g, g.to_return.pop_front());
      drv[n].write_ok(ring_reg(r, RRING_PI_OFF), g.handed & 'hFFFF);
    end
  endtask

  task automatic post_send(int n, int conn, int length);
    longint unsigned loff;
    loff = $urandom_range(int'(env.src_region[n].length) - length - 128, 0);
    env.post(n, conn, WQE_SEND, length, loff, 0, env.src_region[n].key(), 0);
  endtask

  // Sends and some writes on one connection, with random gaps
  task automatic send_stream(int n, int conn, int count, int max_gap, int max_length,
                             int write_pct = 0);
    for (int i = 0; i < count; i++) begin
      if ($urandom_range(99, 0) < write_pct) env.post_std(n, conn, random_length());
      else post_send(n, conn, $urandom_range(max_length, 0));
      env.cycles($urandom_range(max_gap, 0));
    end
  endtask

  function automatic int sends_unreported();
    int count;
    count = 0;
    foreach (model.msgs[i]) begin
      qh_msg m;
      m = model.msgs[i];
      if (m.opcode == WQE_SEND && m.exp_status == CQE_OK && !m.received && !m.aborted) count++;
    end
    return count;
  endfunction

  // Every request completed, then every send reported at its receiver
  task automatic wait_sends(longint unsigned limit);
    longint unsigned start_cycle;
    env.wait_done(limit);
    start_cycle = cycle;
    while (sends_unreported() != 0) begin
      if (cycle - start_cycle > knobs.stall_limit) begin
        sb.error($sformatf("watchdog: %0d sends completed at the sender and never reported at the receiver",
                           sends_unreported()));
        return;
      end
      env.cycles(16);
    end
  endtask

  // CI counts every slot taken and PI reads back, and RX_SEND counts the sends received
  task automatic check_ring(int n, int r);
    qh_ring_state g;
    bit [31:0] value;
    g = model.nodes[n].rings[r];
    drv[n].read_ok(ring_reg(r, RRING_CI_OFF), value);
    if (value[15:0] != 16'(g.reported))
      sb.error($sformatf("node %0d ring %0d: CI reads %0d after %0d sends were reported", n, r,
                         value[15:0], g.reported));
    drv[n].read_ok(ring_reg(r, RRING_PI_OFF), value);
    if (value[15:0] != 16'(g.handed))
      sb.error($sformatf("node %0d ring %0d: PI reads %0d, software wrote %0d", n, r, value[15:0],
                         g.handed));
    $display("node %0d ring %0d: %0d sends received, %0d slots handed over", n, r, g.reported,
             g.handed);
  endtask

  function automatic int sends_received(int n);
    int count;
    count = 0;
    foreach (model.msgs[i]) if (model.msgs[i].dst == n && model.msgs[i].received) count++;
    return count;
  endfunction

  // Receive counters of a node that takes sends, against the fabric and the model
  task automatic check_send_stats(int n, int min_ring_full = 0, int injected = 0);
    bit [31:0] rx_pkt;
    bit [31:0] busy;
    bit [31:0] dup;
    bit [31:0] faults;
    bit [31:0] ring_full;
    bit [31:0] rx_send;
    read_stat(n, EV_RX_PKT, rx_pkt);
    read_stat(n, EV_DROP_BUSY, busy);
    read_stat(n, EV_DROP_DUP, dup);
    read_stat(n, EV_PROT_FAULT, faults);
    read_stat(n, EV_RING_FULL, ring_full);
    read_stat(n, EV_RX_SEND, rx_send);
    $display("node %0d: RX_PKT %0d, RX_SEND %0d, RING_FULL %0d, DROP_BUSY %0d, DROP_DUP %0d",
             n, rx_pkt, rx_send, ring_full, busy, dup);
    if (rx_send != 32'(sends_received(n)))
      sb.error($sformatf("node %0d: STAT RX_SEND %0d, %0d sends received", n, rx_send,
                         sends_received(n)));
    if (rx_pkt + busy + dup + faults + ring_full != 32'(fabric.data_to[n] + injected))
      sb.error($sformatf("node %0d: RX_PKT %0d + DROP_BUSY %0d + DROP_DUP %0d + PROT_FAULT %0d + RING_FULL %0d against %0d frames delivered and %0d injected",
                         n, rx_pkt, busy, dup, faults, ring_full, fabric.data_to[n], injected));
    if (int'(ring_full) < min_ring_full)
      sb.error($sformatf("node %0d: RING_FULL %0d, the test needs at least %0d refusals", n,
                         ring_full, min_ring_full));
  endtask

  // Nodes 1, 2 and 3 send into one ring of node 0 at once, two connections each, with writes
  // among the sends. The ring has fewer slots than there are sends.
  task automatic test_send_three_to_one();
    int conn_s[$];
    int node_s[$];
    bit used[MAX_NODES][int];
    if (num_nodes != 4) begin
      sb.error($sformatf("send_three_to_one runs with +nodes=4, not with %0d instances", num_nodes));
      return;
    end
    start(12);
    check_rx_stats = 0;
    add_ring(0, 5, 6, 12, 3, 64);
    for (int i = 0; i < 6; i++) begin
      int conn;
      node_s.push_back(1 + i % 3);
      conn_s.push_back(free_conn(used, node_s[i]));
      conn = free_conn(used, 0);
      env.connect(node_s[i], conn_s[i], 0, conn, 2);
      set_rring(0, conn, 5);
    end
    fork
      ring_software(0, 5, 400);
    join_none
    fork
      begin
        foreach (conn_s[i]) begin
          automatic int k = i;
          fork
            send_stream(node_s[k], conn_s[k], 20, 200, 4096, 20);
          join_none
        end
        wait fork;
      end
    join
    wait_sends(3000000);
    env.cycles(2000);
    check_ring(0, 5);
    check_send_stats(0);
  endtask

  // A small ring that three connections overfill, with slots handed back late and out of order
  task automatic test_ring_full();
    int a[$];
    int b[$];
    start(12);
    check_rx_stats = 0;
    add_ring(1, 2, 3, 10, 0, 4);
    for (int i = 0; i < 3; i++) begin
      a.push_back(700 + i);
      b.push_back(800 + 5 * i);
      env.connect(0, a[i], 1, b[i], 2);
      set_rring(1, b[i], 2);
    end
    fork
      ring_software(1, 2, 2000);
    join_none
    fork
      begin
        foreach (a[i]) begin
          automatic int k = i;
          fork
            send_stream(0, a[k], 12, 50, 1024);
          join_none
        end
        wait fork;
      end
    join
    wait_sends(3000000);
    env.cycles(2000);
    check_ring(1, 2);
    check_send_stats(1, 1);
  endtask

  // The example of the specification: three free slots, four sends on one pinned connection and
  // the first of them lost. Two of the others take two slots, the third finds the last one kept
  // for the cumulative point and is refused, and the resend of the first takes it. Packets that
  // are ready leave oldest first, so the three may go out in any order.
  task automatic test_ring_last_slot();
    qh_fault_rule rule;
    qh_conn_state c;
    qh_ring_state g;
    qh_msg sent[$];
    start(12);
    check_rx_stats = 0;
    add_ring(1, 3, 2, 8, 0, 3);
    env.connect(0, 70, 1, 71, 0, 1);
    set_rring(1, 71, 3);
    c = model.nodes[0].conns[70];
    rule = fabric.add_rule(FAULT_DROP);
    rule.kind = FRAME_DATA;
    rule.node = 0;
    rule.conn = 70;
    rule.psn = longint'(c.psn0);
    rule.retrans = 0;
    fork
      ring_software(1, 3, 100);
    join_none
    for (int i = 0; i < 4; i++) post_send(0, 70, 64);
    wait_sends(1000000);
    env.cycles(2000);
    if (rule.hits != 1) sb.error($sformatf("the first send was dropped %0d times", rule.hits));
    g = model.nodes[1].rings[3];
    sent = model.msgs.find(m) with (m.src == 0 && m.conn == 70);
    if (sent.size() == 4 && g.free_list.size() >= 4) begin
      int others[$];
      int expected_others[$];
      if (sent[0].slot != g.free_list[2])
        sb.error($sformatf("the resent first send took slot %0d, expected the last free slot %0d",
                           sent[0].slot, g.free_list[2]));
      for (int i = 1; i < 4; i++) others.push_back(sent[i].slot);
      expected_others = '{g.free_list[0], g.free_list[1], g.free_list[3]};
      others.sort();
      expected_others.sort();
      if (others != expected_others)
        sb.error($sformatf("the other sends took slots %p, expected %p", others, expected_others));
    end else sb.error("test setup: four sends and four handed slots expected");
    check_ring(1, 3);
    check_send_stats(1, 1);
  endtask

  // Sends both ways on sprayed connections. Every node loses its 50th, 170th, 290th and 410th
  // new data packet and its first resend, counted from the traffic so that every seed loses the
  // same ones, on top of the random loss of +drop_ppm and +corrupt_ppm.
  task automatic test_send_loss();
    int a[$];
    int b[$];
    qh_fault_rule lose[$];
    qh_fault_e actions[4] = '{FAULT_DROP, FAULT_CORRUPT_HEADER, FAULT_CORRUPT_PAYLOAD, FAULT_DROP};
    int position[4] = '{50, 170, 290, 410};
    start(12);
    check_rx_stats = 0;
    // Each node sends at least 600 data packets, one per message or more
    for (int n = 0; n < 2; n++) begin
      qh_fault_rule r;
      foreach (actions[i]) begin
        r = fabric.add_rule(actions[i]);
        r.kind = FRAME_DATA;
        r.node = n;
        r.retrans = 0;
        r.skip = position[i] - 1;
        r.byte_index = 7 * i + n;
        lose.push_back(r);
      end
      r = fabric.add_rule(FAULT_DROP);
      r.kind = FRAME_DATA;
      r.node = n;
      r.retrans = 1;
      lose.push_back(r);
    end
    add_ring(0, 1, 6, 11, 0, 64);
    add_ring(1, 4, 6, 11, 0, 64);
    for (int i = 0; i < 4; i++) begin
      a.push_back(900 + 3 * i);
      b.push_back(950 + 7 * i);
      env.connect(0, a[i], 1, b[i], 1);
      set_rring(0, a[i], 1);
      set_rring(1, b[i], 4);
    end
    fork
      ring_software(0, 1, 300);
      ring_software(1, 4, 300);
    join_none
    fork
      begin
        foreach (a[i]) begin
          automatic int k = i;
          fork
            send_stream(0, a[k], 150, 60, 2048, 20);
            send_stream(1, b[k], 150, 60, 2048, 20);
          join_none
        end
        wait fork;
      end
    join
    wait_sends(6000000);
    env.cycles(2000);
    $display("%0d data frames dropped and %0d corrupted", fabric.dropped, fabric.corrupted);
    foreach (lose[i]) begin
      int key;
      key = fabric.conn_key(lose[i].node, lose[i].hit_conn);
      if (lose[i].hits != 1) begin
        sb.error($sformatf("fault rule %0d (%s, node %0d) acted %0d times, expected once", i,
                           lose[i].action.name(), lose[i].node, lose[i].hits));
        continue;
      end
      $display("node %0d lost conn %0d psn %h (%s%s)", lose[i].node, lose[i].hit_conn,
               lose[i].hit_psn, lose[i].action.name(), lose[i].retrans == 1 ? ", a resend" : "");
      // A lost resend is itself counted among the resends of its PSN
      if (!fabric.resends_at.exists(key) || !fabric.resends_at[key].exists(int'(lose[i].hit_psn)) ||
          fabric.resends_at[key][int'(lose[i].hit_psn)] < lose[i].retrans + 1)
        sb.error($sformatf("node %0d conn %0d psn %h was lost and never sent again", lose[i].node,
                           lose[i].hit_conn, lose[i].hit_psn));
    end
    check_ring(0, 1);
    check_ring(1, 4);
  endtask

  // Rogue sends into node 1: a ring that is not enabled, a payload above the slot size, broken
  // fields, a duplicate and one beyond the window, while honest sends use the same ring
  task automatic test_rogue_send();
    qh_conn_state c;
    qh_hdr_t h;
    qh_event_e events[$];
    bit [31:0] at_start[qh_event_e];
    bit [31:0] value;
    int expected[qh_event_e];
    int access_naks_before;
    start(12);
    check_stats = 0;
    env.connect(0, 60, 1, 61, 0, 0);
    env.connect(0, 62, 1, 63, 0, 2);
    add_ring(1, 6, 2, 6, 0, 4);
    set_rring(1, 61, 6);
    fork
      ring_software(1, 6, 200);
    join_none
    env.cycles(2000);
    events = '{EV_DROP_FIELD, EV_DROP_DUP, EV_DROP_WINDOW, EV_PROT_FAULT, EV_RX_PKT};
    foreach (events[i]) begin
      read_stat(1, events[i], at_start[events[i]]);
      expected[events[i]] = 0;
    end
    access_naks_before = fabric.nak_reason_from[1][NAK_ACCESS];

    // Connection 63 names ring 0, which was never enabled
    c = model.nodes[1].conns[63];
    h = write_header(0, 62, 1, 63, c.epsn0 + 1, 48, '0, 0);
    h.opcode = OP_SEND;
    h.path = 2'd2;
    h.aux = 32'h5E4D0001;
    send_frame(1, 2, h, 48);
    expected[EV_PROT_FAULT]++;
    env.cycles(500);

    // Ring 6 has 64-byte slots
    set_rring(1, 63, 6);
    h.psn = c.epsn0 + 2;
    h.len = 13'd100;
    send_frame(1, 2, h, 100);
    expected[EV_PROT_FAULT]++;
    env.cycles(500);
    h.psn = c.epsn0 + 3;
    h.len = 13'd32;
    h.flags.first = 0;
    send_frame(1, 2, h, 32);
    expected[EV_DROP_FIELD]++;
    h.flags.first = 1;
    h.len = 13'd4100;
    send_frame(1, 2, h, 4100);
    expected[EV_DROP_FIELD]++;
    h.len = 13'd32;
    h.psn = c.epsn0 - 3;
    send_frame(1, 2, h, 32);
    expected[EV_DROP_DUP]++;
    h.psn = c.epsn0 + 300;
    send_frame(1, 2, h, 32);
    expected[EV_DROP_WINDOW]++;
    env.cycles(500);

    // Honest sends fill and refill the four slots
    for (int i = 0; i < 10; i++) post_send(0, 60, $urandom_range(64, 0));
    wait_sends(1000000);
    env.cycles(3000);
    expected[EV_RX_PKT] = sends_received(1);
    foreach (events[i]) begin
      read_stat(1, events[i], value);
      if (value - at_start[events[i]] != 32'(expected[events[i]]))
        sb.error($sformatf("node 1: STAT %s went up by %0d, expected %0d", events[i].name(),
                           value - at_start[events[i]], expected[events[i]]));
    end
    if (fabric.nak_reason_from[1][NAK_ACCESS] - access_naks_before != 2)
      sb.error($sformatf("node 1 sent %0d access NAKs for the two refused sends",
                         fabric.nak_reason_from[1][NAK_ACCESS] - access_naks_before));
    check_ring(1, 6);
    check_send_stats(1, 0, 3);
  endtask
