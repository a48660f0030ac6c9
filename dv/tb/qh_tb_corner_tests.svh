  // Receive drops, the one-path grouping, a switch port restart and eviction with holes

  qh_event_e drop_events[$] = '{EV_DROP_CRC, EV_DROP_FRAMING, EV_DROP_FIELD, EV_DROP_NODE,
                                EV_DROP_CONN, EV_DROP_SOURCE, EV_DROP_WINDOW, EV_DROP_DUP,
                                EV_DROP_BUSY, EV_PROT_FAULT, EV_RX_PKT};

  task automatic snapshot_events(int n, ref bit [31:0] values[qh_event_e]);
    foreach (drop_events[i]) read_stat(n, drop_events[i], values[drop_events[i]]);
  endtask

  // Every counter of drop_events moved by exactly its expected amount, zero unless given
  task automatic expect_events(int n, bit [31:0] start_values[qh_event_e],
                               int expected[qh_event_e], string what);
    bit [31:0] value;
    int want;
    foreach (drop_events[i]) begin
      read_stat(n, drop_events[i], value);
      want = expected.exists(drop_events[i]) ? expected[drop_events[i]] : 0;
      if (value - start_values[drop_events[i]] != 32'(want))
        sb.error($sformatf("%s: node %0d STAT %s went up by %0d, expected %0d", what, n,
                           drop_events[i].name(), value - start_values[drop_events[i]], want));
    end
  endtask

  // Header of the packet node 1 expects next on connection conn_b, for a spare destination
  function automatic qh_hdr_t next_packet_hdr(int conn_a, int conn_b, int len);
    qh_hdr_t h;
    h = '0;
    h.opcode = OP_WRITE;
    h.flags.first = 1;
    h.flags.last = 1;
    h.path = 2'd1;
    h.src_node = NODE_W'(node_id_of(0));
    h.dst_node = NODE_W'(node_id_of(1));
    h.src_conn = 16'(conn_a);
    h.dst_conn = 16'(conn_b);
    h.psn = model.nodes[1].conns[conn_b].epsn0;
    h.len = 13'(len);
    h.rkey = env.dst_region[1].key();
    h.roffset = ROFF_W'(env.alloc_dst(1, 4200));
    return h;
  endfunction

  task automatic wait_conns_idle(int n, int conns[$], int limit, string what);
    for (int waited = 0; ; waited += 16) begin
      bit busy;
      busy = 0;
      foreach (conns[i]) if (model.nodes[n].conns[conns[i]].pending.size() != 0) busy = 1;
      if (!busy) return;
      if (waited >= limit) begin
        sb.error($sformatf("%s: node %0d still has work outstanding after %0d cycles", what, n,
                           limit));
        return;
      end
      env.cycles(16);
    end
  endtask

  // Frames of node 0 and connection conn kept by the fabric that did not leave on path
  task automatic expect_pinned_frames(int conn, int path, string what);
    int wrong;
    wrong = 0;
    foreach (fabric.kept[i]) begin
      qh_hdr_t hdr;
      hdr = qh_hdr_t'({fabric.kept[i].flit[1], fabric.kept[i].flit[0]});
      if (fabric.kept[i].src == 0 && int'(hdr.src_conn) == conn && int'(hdr.path) != path)
        wrong++;
    end
    if (wrong != 0)
      sb.error($sformatf("%s: %0d frames of conn %0d left off path %0d", what, wrong, conn, path));
  endtask

  task automatic wait_markers(qh_tb_lane_pkg::qh_lane_group g[2], int total, string what);
    for (int waited = 0; g[0].markers_in + g[0].markers_out + g[1].markers_in +
         g[1].markers_out < total; waited += 16) begin
      if (waited > 4000) begin
        sb.error($sformatf("markers of the change to %s did not pass both ways", what));
        break;
      end
      env.cycles(16);
    end
  endtask

  // A connection pinned to path 2 posts twelve writes while the links form one path of four, and
  // eight sprayed connections post behind it. Path 2 of one path is path 0, so the pinned writes
  // leave on path 0 and every write completes while the grouping lasts.
  task automatic test_pinned_hold();
    int a[$];
    int pinned[$] = '{710};
    qh_tb_lane_pkg::qh_lane_group g[2];
    start(12);
    for (int n = 0; n < 2; n++) g[n] = qh_tb_lane_pkg::group_of(n);
    for (int n = 0; n < 2; n++) drv[n].write_ok(REG_LINK_MODE, 32'hF2);
    wait_markers(g, 16, "one path");
    fabric.keep_frames = 1;

    env.connect(0, 710, 1, 810, 0, 2);
    for (int i = 0; i < 8; i++) begin
      a.push_back(720 + i);
      env.connect(0, 720 + i, 1, 820 + i, 1);
    end
    for (int k = 0; k < 12; k++) env.post_std(0, 710, $urandom_range(16384, 4096));
    env.cycles(1000);
    for (int k = 0; k < 6; k++)
      foreach (a[i]) env.post_std(0, a[i], $urandom_range(9000, 1));
    wait_conns_idle(0, a, 200000, "pinned_hold");
    wait_conns_idle(0, pinned, 200000, "pinned_hold, writes pinned to path 2");
    if (!fabric.sent_end.exists(conn_key(0, 710)))
      sb.error("a connection pinned to path 2 sent nothing while the links formed one path");
    expect_pinned_frames(710, 0, "pinned_hold");
    fabric.keep_frames = 0;
    fabric.kept.delete();

    for (int n = 0; n < 2; n++) drv[n].write_ok(REG_LINK_MODE, 32'hF0);
    env.wait_done(400000);
    expect_clean_links("pinned_hold");
  endtask

  // Link 2 of both nodes is down for about 20,000 cycles. A connection pinned to path 2 posts
  // twelve writes and eight sprayed connections post behind it. The sprayed writes must finish on
  // the other three paths while the link is down, the pinned one sends nothing meanwhile, and its
  // writes complete in order once the link is back.
  task automatic test_pinned_down();
    qh_tb_lane_pkg::qh_lane_group g[2];
    bit [31:0] status;
    bit seen_down;
    longint unsigned flits;
    int a[$];
    start(12);
    env.connect(0, 730, 1, 830, 0, 2);
    for (int i = 0; i < 8; i++) begin
      a.push_back(740 + i);
      env.connect(0, 740 + i, 1, 840 + i, 1);
    end
    env.post_std(0, 730, 2000);
    env.wait_done(400000);
    env.cycles(500);

    for (int n = 0; n < 2; n++) g[n] = qh_tb_lane_pkg::group_of(n);
    flits = fabric.link_flits[0][2];
    for (int n = 0; n < 2; n++) g[n].peer_restart(2, 20000);
    seen_down = 0;
    for (int i = 0; i < 50 && !seen_down; i++) begin
      drv[0].read_ok(REG_STATUS, status);
      seen_down = !status[2];
    end
    if (!seen_down) sb.error("node 0: link 2 still up after the switch port restarted");

    for (int k = 0; k < 12; k++) env.post_std(0, 730, $urandom_range(16384, 4096));
    env.cycles(200);
    for (int k = 0; k < 4; k++)
      foreach (a[i]) env.post_std(0, a[i], $urandom_range(4000, 1));
    wait_conns_idle(0, a, 12000, "pinned_down, sprayed writes with link 2 down");
    drv[0].read_ok(REG_STATUS, status);
    if (status[2]) sb.error("test setup: link 2 came back before the sprayed writes finished");
    if (fabric.link_flits[0][2] != flits)
      sb.error($sformatf("node 0 sent %0d flits on link 2 while it was down",
                         fabric.link_flits[0][2] - flits));
    if (model.nodes[0].conns[730].pending.size() != 12)
      sb.error($sformatf("%0d writes pinned to path 2 completed while link 2 was down",
                         12 - model.nodes[0].conns[730].pending.size()));

    // The outage lasts 20,000 cycles, longer than wait_links waits on its own
    env.cycles(12000);
    for (int n = 0; n < 2; n++) env.wait_links(n);
    env.wait_done(400000);
    expect_clean_links("pinned_down");
  endtask

  // Frames whose flit count fits no path width for their len, with a good CRC. Each counts
  // DROP_FRAMING, gets no reply and places nothing, and the connection they name is unaffected.
  task automatic test_drop_framing();
    qh_hdr_t h;
    bit [31:0] start_values[qh_event_e];
    int expected[qh_event_e];
    int acks;
    start(12);
    check_stats = 0;
    env.connect(0, 60, 1, 61);
    env.connect(0, 62, 1, 63, 0, 1);
    for (int i = 0; i < 3; i++) env.post_std(0, 60, $urandom_range(9000, 1));
    env.wait_done(400000);
    env.cycles(1000);
    snapshot_events(1, start_values);
    acks = fabric.ack_from[1];

    // 64 bytes take 7 flits on one link and 8 on two or four, so 10 fits none. Connection 63 is
    // not cached, and its checks wait for a context read that may first write back a victim.
    h = next_packet_hdr(62, 63, 64);
    fabric.inject(1, 1, h, 64, 0, 3);
    env.cycles(2000);
    expected[EV_DROP_FRAMING] = 1;
    expect_events(1, start_values, expected, "three flits too many");

    // 1,000 bytes take 66 or 68 flits, and this frame ends after 58
    h = next_packet_hdr(62, 63, 1000);
    fabric.inject(1, 1, h, 1000, 0, -8);
    env.cycles(2000);
    expected[EV_DROP_FRAMING] = 2;
    expect_events(1, start_values, expected, "eight flits missing");
    if (fabric.ack_from[1] != acks)
      sb.error($sformatf("node 1 sent %0d acknowledgments for malformed frames",
                         fabric.ack_from[1] - acks));

    // The PSN they carried is still the one the connection expects
    env.post_std(0, 62, 3000);
    env.wait_done(400000);
    expected[EV_RX_PKT] = 1;
    expect_events(1, start_values, expected, "after the malformed frames");
  endtask

  // Well-formed frames for another node ID, one carrying the sender's own ID, as a misrouted
  // frame would. Each counts DROP_NODE, gets no reply and places nothing.
  task automatic test_drop_node();
    qh_hdr_t h;
    bit [31:0] start_values[qh_event_e];
    int expected[qh_event_e];
    int acks;
    start(12);
    check_stats = 0;
    env.connect(0, 70, 1, 71);
    env.connect(0, 72, 1, 73, 0, 1);
    for (int i = 0; i < 3; i++) env.post_std(0, 70, $urandom_range(9000, 1));
    env.wait_done(400000);
    env.cycles(1000);
    snapshot_events(1, start_values);
    acks = fabric.ack_from[1];

    h = next_packet_hdr(72, 73, 200);
    h.dst_node = NODE_W'(node_id_of(0));
    fabric.inject(1, 1, h, 200);
    env.cycles(400);
    expected[EV_DROP_NODE] = 1;
    expect_events(1, start_values, expected, "frame for node 0");

    h = next_packet_hdr(72, 73, 4096);
    h.dst_node = 12'h777;
    fabric.inject(1, 1, h, 4096);
    env.cycles(400);
    expected[EV_DROP_NODE] = 2;
    expect_events(1, start_values, expected, "frame for node 777");
    if (fabric.ack_from[1] != acks)
      sb.error($sformatf("node 1 sent %0d acknowledgments for frames of other nodes",
                         fabric.ack_from[1] - acks));

    env.post_std(0, 72, 3000);
    env.wait_done(400000);
    expected[EV_RX_PKT] = 1;
    expect_events(1, start_values, expected, "after the frames for other nodes");
  endtask

  // Both nodes on one path of four links. Sprayed connections and one pinned to path 0 run both
  // ways, and one pinned to path 2 sends on path 0 of the one path.
  task automatic test_one_path();
    int a[$] = '{700, 701, 702};
    int b[$] = '{800, 801, 802};
    qh_tb_lane_pkg::qh_lane_group g[2];
    start(12);
    for (int n = 0; n < 2; n++) begin
      g[n] = qh_tb_lane_pkg::group_of(n);
      g[n].pinned_paths = 1;
    end
    for (int n = 0; n < 2; n++) drv[n].write_ok(REG_LINK_MODE, 32'hF2);
    for (int waited = 0; g[0].markers_in + g[0].markers_out + g[1].markers_in +
         g[1].markers_out < 16; waited += 16) begin
      if (waited > 4000) begin
        sb.error("markers of the change to one path did not pass both ways");
        break;
      end
      env.cycles(16);
    end

    env.connect(0, 700, 1, 800, 1);
    env.connect(0, 701, 1, 801, 1);
    env.connect(0, 702, 1, 802, 0, 0);
    env.connect(0, 703, 1, 803, 0, 2);
    for (int i = 0; i < 4; i++)
      foreach (a[k]) begin
        env.post_std(0, a[k], $urandom_range(9000, 1));
        env.post_std(1, b[k], $urandom_range(9000, 1));
      end
    env.post_std(0, 703, 2000);
    env.post_std(0, 703, 50);
    env.post_std(1, 803, 3000);
    wait_conns_idle(0, a, 400000, "one path");
    wait_conns_idle(1, b, 400000, "one path");

    // Under one path a connection pinned to path 2 sends on path 2 mod 1, which the lane groups
    // check frame by frame
    wait_conns_idle(0, '{703}, 400000, "pinned to path 2 under one path");
    wait_conns_idle(1, '{803}, 400000, "pinned to path 2 under one path");
    if (!fabric.sent_end.exists(conn_key(0, 703)) || !fabric.sent_end.exists(conn_key(1, 803)))
      sb.error("a connection pinned to path 2 sent nothing while the links formed one path");
    for (int n = 0; n < 2; n++)
      if (g[n].striped_flits == 0) sb.error($sformatf("node %0d: no frame was striped", n));

    for (int n = 0; n < 2; n++) drv[n].write_ok(REG_LINK_MODE, 32'hF0);
    wait_markers(g, 32, "four paths");
    env.wait_done(400000);
    for (int n = 0; n < 2; n++)
      if (g[n].markers_in != 8 || g[n].markers_out != 8)
        sb.error($sformatf("node %0d: %0d markers from the design and %0d to it, expected 8", n,
                           g[n].markers_in, g[n].markers_out));
    expect_clean_links("one_path");
  endtask

  // The switch port on link 0 of node 0 restarts while the link is idle. The link goes down,
  // path 0 stops at node 0 while the other paths carry on, and the link comes back without a
  // packet lost or resent.
  task automatic test_peer_restart();
    qh_tb_lane_pkg::qh_lane_group g;
    bit [31:0] status;
    bit seen_down;
    longint unsigned flits;
    int conns[$] = '{902};
    start(12);
    env.connect(0, 900, 1, 901, 0, 0);
    env.connect(0, 902, 1, 903, 0, 1);
    env.connect(0, 904, 1, 905, 1);
    for (int i = 0; i < 2; i++)
      for (int k = 0; k < 3; k++) begin
        env.post_std(0, 900 + 2 * k, $urandom_range(6000, 1));
        env.post_std(1, 901 + 2 * k, $urandom_range(6000, 1));
      end
    env.wait_done(400000);
    env.cycles(500);

    g = qh_tb_lane_pkg::group_of(0);
    flits = fabric.link_flits[0][0];
    // Link 0 stays down long enough for a 1,000-byte write on path 1 to finish at the longest
    // host latency, with its descriptor, payload and placement reads in turn
    g.peer_restart(0, 4000);
    seen_down = 0;
    for (int i = 0; i < 50 && !seen_down; i++) begin
      drv[0].read_ok(REG_STATUS, status);
      seen_down = !status[0];
    end
    if (!seen_down) sb.error("node 0: link 0 still up after the switch port restarted");
    if (status[3:1] != 3'b111)
      sb.error($sformatf("node 0: STATUS %h while only link 0 restarted", status));

    for (int k = 0; k < 3; k++) begin
      env.post_std(0, 900 + 2 * k, 1000);
      env.post_std(1, 901 + 2 * k, 1000);
    end
    wait_conns_idle(0, conns, 4000, "path 1 with link 0 down");
    drv[0].read_ok(REG_STATUS, status);
    if (status[0]) sb.error("test setup: link 0 came back ahead of path 1 had finished");
    if (fabric.link_flits[0][0] != flits)
      sb.error($sformatf("node 0 sent %0d flits on link 0 while it was down",
                         fabric.link_flits[0][0] - flits));

    env.wait_links(0);
    env.wait_done(400000);
    if (g.init_acks_in != 1 || g.inits_out != 1)
      sb.error($sformatf("node 0: %0d init acknowledges for %0d inits", g.init_acks_in,
                         g.inits_out));
    expect_clean_links("peer_restart");
  endtask

  // Node 1 holds a hole in the window of connection 17 when four newer connections of its
  // context set push the record out. The window goes to host memory with the hole, comes back
  // on the next packet, and the one resend of the lost PSN completes the message.
  task automatic test_evict_holes();
    bit [PSN_W-1:0] lost;
    bit [PSN_W-1:0] after;
    bit [1023:0] rec;
    int others_a[$];
    int others_b[$];
    start(10);
    check_stats = 0;
    drv[0].write_ok(REG_RETRY_TIMEOUT, 20000);
    env.connect(0, 11, 1, 17, 0, 1);
    for (int i = 0; i < 5; i++) begin
      others_a.push_back(12 + i);
      others_b.push_back(17 + 64 * (i + 1));
      env.connect(0, others_a[i], 1, others_b[i], 0, 2);
    end
    lost = first_psn(0, 11) + 1;
    after = lost + 1;
    void'(data_rule(FAULT_DROP, 0, 11, lost));
    begin
      qh_fault_rule naks;
      naks = ack_rule(FAULT_DROP, FRAME_NAK, 1, 17);
      naks.count = -1;
    end

    // Three packets of 1,024 bytes, the middle one lost
    fabric.watch(0, 11, first_psn(0, 11));
    env.post_std(0, 11, 3000);
    wait_until_sent(conn_key(0, 11), 3);
    env.cycles(1000);
    foreach (others_a[i]) begin
      env.post_std(0, others_a[i], 2000);
      env.post_std(0, others_a[i], 2000);
    end
    wait_conns_idle(0, others_a, 10000, "connections of the same set");
    env.cycles(500);

    if (resends(0, 11) != 0)
      sb.error("test setup: the lost packet was resent ahead of the eviction");
    rec = model.nodes[1].mem.read_vec(CTX_BASE + 17 * CTX_REC_BYTES, CTX_REC_BYTES);
    if (rec[407:384] != lost || !rec[512+int'(after[7:0])] || rec[512+int'(lost[7:0])])
      sb.error($sformatf({"node 1 conn 17: record holds epsn %h and received bits %0d, %0d for ",
                          "psn %h and %h, expected epsn %h with a hole"}, rec[407:384],
                         rec[512+int'(lost[7:0])], rec[512+int'(after[7:0])], lost, after, lost));

    env.wait_done(200000);
    expect_resends(0, 11, lost, 1);
    check_faults(0);
    check_lost_resent();
  endtask

  // Rings 1 and 2 take sends at once, so the one the stream is not on takes its slots from the
  // read-ahead. The free lists of rings 3 and 4 sit in failing host memory. Ring 4 is set up
  // first, so its first read is a line read of the idle stream, and ring 3 is read by the scan
  // while the stream serves ring 1. Both lose their enable and refuse sends with access NAKs
  // until software writes CFG again.
  task automatic test_two_rings();
    longint unsigned lo;
    longint unsigned hi;
    bit [31:0] value;
    bit [31:0] rd_errors;
    int access_naks;
    start(12);
    check_stats = 0;
    check_rx_stats = 0;
    lo = RING_AREA + 3 * 'h100_0000 + (1 << (4 + 8));
    hi = RING_AREA + 4 * 'h100_0000 + (1 << (4 + 8)) + 64;
    set_host_error(1, lo, hi);
    read_stat(1, EV_AXI_RD_ERROR, rd_errors);
    add_ring(1, 4, 4, 8, 0, 8);
    env.cycles(500);
    add_ring(1, 1, 4, 8, 0, 16);
    add_ring(1, 2, 4, 8, 0, 16);
    env.cycles(200);
    add_ring(1, 3, 4, 8, 0, 8);
    env.cycles(500);
    for (int r = 3; r <= 4; r++) begin
      drv[1].read_ok(ring_reg(r, RRING_CFG_OFF), value);
      if (value[31])
        sb.error($sformatf("node 1 ring %0d: still enabled after its free list read failed", r));
      model.nodes[1].rings[r].enabled = 0;
    end
    stat_delta(1, EV_AXI_RD_ERROR, rd_errors, 2, 1);

    env.connect(0, 40, 1, 41, 2);
    env.connect(0, 42, 1, 43, 2);
    env.connect(0, 44, 1, 45, 2);
    env.connect(0, 46, 1, 47, 2);
    env.connect(0, 48, 1, 49, 2);
    set_rring(1, 41, 1);
    set_rring(1, 43, 2);
    set_rring(1, 45, 1);
    set_rring(1, 47, 3);
    set_rring(1, 49, 4);
    fork
      ring_software(1, 1, 300);
      ring_software(1, 2, 300);
    join_none
    access_naks = fabric.nak_reason_from[1][NAK_ACCESS];
    post_send(0, 46, 100);
    post_send(0, 48, 0);
    fork
      send_stream(0, 40, 12, 60, 256);
      send_stream(0, 42, 12, 60, 256);
      send_stream(0, 44, 12, 60, 256);
    join
    wait_sends(1000000);
    env.cycles(2000);
    if (fabric.nak_reason_from[1][NAK_ACCESS] - access_naks != 2)
      sb.error($sformatf("node 1 sent %0d access NAKs for the two sends to disabled rings",
                         fabric.nak_reason_from[1][NAK_ACCESS] - access_naks));
    check_ring(1, 1);
    check_ring(1, 2);
    check_send_stats(1);

    // The error is gone and CFG is written again, so ring 3 takes sends
    set_host_error(1, 0, 0);
    add_ring(1, 3, 4, 8, 0, 8);
    fork
      ring_software(1, 3, 300);
    join_none
    env.connect(0, 50, 1, 51, 2);
    set_rring(1, 51, 3);
    for (int i = 0; i < 12; i++) post_send(0, 50, $urandom_range(256, 0));
    wait_sends(1000000);
    env.cycles(2000);
    check_ring(1, 3);
    check_send_stats(1);
  endtask
