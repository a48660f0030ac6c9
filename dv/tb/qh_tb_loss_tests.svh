  // Loss recovery tests, included in qh_tb_tests

  int min_lost;

  function automatic int conn_key(int node, int conn);
    return qh_tb_pkg::fabric.conn_key(node, conn);
  endfunction

  function automatic bit [PSN_W-1:0] first_psn(int node, int conn);
    return model.nodes[node].conns[conn].psn0;
  endfunction

  function automatic int resends(int node, int conn);
    int key;
    key = conn_key(node, conn);
    return qh_tb_pkg::fabric.resent_of.exists(key) ? qh_tb_pkg::fabric.resent_of[key] : 0;
  endfunction

  function automatic int resends_at(int node, int conn, bit [PSN_W-1:0] psn);
    int key;
    key = conn_key(node, conn);
    if (!qh_tb_pkg::fabric.resends_at.exists(key)) return 0;
    if (!qh_tb_pkg::fabric.resends_at[key].exists(int'(psn))) return 0;
    return qh_tb_pkg::fabric.resends_at[key][int'(psn)];
  endfunction

  function automatic qh_fault_rule data_rule(qh_fault_e action, int node, int conn,
                                             longint psn = -1);
    qh_fault_rule r;
    r = qh_tb_pkg::fabric.add_rule(action);
    r.kind = FRAME_DATA;
    r.node = node;
    r.conn = conn;
    r.psn = psn;
    r.retrans = 0;
    return r;
  endfunction

  function automatic qh_fault_rule ack_rule(qh_fault_e action, qh_frame_kind_e kind, int node,
                                            int conn);
    qh_fault_rule r;
    r = qh_tb_pkg::fabric.add_rule(action);
    r.kind = kind;
    r.node = node;
    r.conn = conn;
    return r;
  endfunction

  // Every rule acted as often as asked, every held frame came out after its retransmission, and
  // resends stay within the ratio to the packets the fabric lost
  task automatic check_faults(int max_resent_per_lost);
    int lost;
    bit [31:0] busy;
    bit [31:0] busy_total;
    foreach (qh_tb_pkg::fabric.rules[i]) begin
      qh_fault_rule r;
      r = qh_tb_pkg::fabric.rules[i];
      if (r.hits == 0 || (r.count > 0 && r.hits != r.count))
        sb.error($sformatf("fault rule %0d (%s, node %0d conn %0d) acted %0d times, expected %0d",
                           i, r.action.name(), r.node, r.conn, r.hits, r.count));
    end
    if (qh_tb_pkg::fabric.released != qh_tb_pkg::fabric.held_count)
      sb.error($sformatf("%0d held frames never released, their retransmission never came",
                         qh_tb_pkg::fabric.held_count - qh_tb_pkg::fabric.released));
    lost = qh_tb_pkg::fabric.dropped + qh_tb_pkg::fabric.corrupted + qh_tb_pkg::fabric.held_count;
    $display("loss: %0d packets lost (%0d dropped, %0d corrupted, %0d held), %0d resent", lost,
             qh_tb_pkg::fabric.dropped, qh_tb_pkg::fabric.corrupted,
             qh_tb_pkg::fabric.held_count, qh_tb_pkg::fabric.retrans_frames);
    if (max_resent_per_lost > 0 &&
        qh_tb_pkg::fabric.retrans_frames > max_resent_per_lost * lost)
      sb.error($sformatf("%0d packets resent for %0d lost, more than %0d to 1",
                         qh_tb_pkg::fabric.retrans_frames, lost, max_resent_per_lost));

    // A packet that the receiver drops as busy without a retry-later NAK may be named lost by the
    // next one, so only NAKs beyond those drops are wrong
    busy_total = 0;
    for (int n = 0; n < num_nodes; n++) begin
      read_stat(n, EV_DROP_BUSY, busy);
      busy_total += busy;
    end
    if (qh_tb_pkg::fabric.naks_unexplained > int'(busy_total))
      sb.error($sformatf("%0d NAKs named a packet that the fabric did not lose, with %0d DROP_BUSY",
                         qh_tb_pkg::fabric.naks_unexplained, busy_total));
  endtask

  // TX_RETRANS of every node counts exactly the resent frames the fabric took from it
  task automatic check_resend_counts();
    bit [31:0] value;
    for (int n = 0; n < num_nodes; n++) begin
      read_stat(n, EV_TX_RETRANS, value);
      if (value != 32'(qh_tb_pkg::fabric.retrans_from[n]))
        sb.error($sformatf("node %0d: STAT TX_RETRANS %0d, the fabric took %0d resent frames", n,
                           value, qh_tb_pkg::fabric.retrans_from[n]));
    end
  endtask

  // A lost packet of a message that completed must have been sent again
  function automatic void check_lost_resent();
    foreach (qh_tb_pkg::fabric.lost_at[key]) begin
      foreach (qh_tb_pkg::fabric.lost_at[key][psn]) begin
        if (qh_tb_pkg::fabric.resends_at.exists(key) &&
            qh_tb_pkg::fabric.resends_at[key].exists(psn))
          continue;
        sb.error($sformatf("node %0d conn %0d: psn %h was lost and never resent", key / 65536,
                           key % 65536, psn));
      end
    end
  endfunction

  function automatic void expect_resends(int node, int conn, bit [PSN_W-1:0] psn, int count);
    if (resends(node, conn) != count || resends_at(node, conn, psn) != count)
      sb.error($sformatf("node %0d conn %0d: %0d resends (%0d of psn %h), expected %0d of psn %h",
                         node, conn, resends(node, conn), resends_at(node, conn, psn), psn, count,
                         psn));
  endfunction

  task automatic wait_until_sent(int key, int count, int limit = 500000);
    for (int waited = 0; qh_tb_pkg::fabric.frame_ends[key].size() < count; waited += 20) begin
      if (waited >= limit) begin
        sb.error($sformatf("only %0d packets sent after %0d cycles, waiting for %0d",
                           qh_tb_pkg::fabric.frame_ends[key].size(), limit, count));
        return;
      end
      env.cycles(20);
    end
  endtask

  task automatic stat_delta(int n, qh_event_e e, bit [31:0] start_value, int expected,
                            bit at_least = 0);
    bit [31:0] value;
    read_stat(n, e, value);
    if (at_least ? int'(value - start_value) < expected : int'(value - start_value) != expected)
      sb.error($sformatf("node %0d: STAT %s went up by %0d, expected %s%0d", n, e.name(),
                         value - start_value, at_least ? "at least " : "", expected));
  endtask

  // Tests

  // The last packet of a message is lost with nothing behind it, so only the timer finds it
  task automatic test_tail_loss();
    qh_fault_rule pinned;
    qh_fault_rule sprayed;
    start(10);
    check_stats = 0;
    env.connect(0, 21, 1, 121, 0, 1);
    env.connect(0, 22, 1, 122, 1);
    pinned = data_rule(FAULT_DROP, 0, 21);
    pinned.last = 1;
    sprayed = data_rule(FAULT_DROP, 0, 22);
    sprayed.last = 1;
    env.post_std(0, 21, 3000);
    env.post_std(0, 22, 5000);
    env.wait_done(200000);
    check_faults(2);
    check_lost_resent();
    expect_resends(0, 21, pinned.hit_psn, 1);
    expect_resends(0, 22, sprayed.hit_psn, 1);
  endtask

  // Cycle at which the first flit of a data packet was first presented on a link, or -1
  function automatic longint first_sop(int node, int conn, bit [PSN_W-1:0] psn, bit retrans);
    foreach (qh_tb_pkg::fabric.sop_at[node][i]) begin
      qh_hdr_t hdr;
      hdr = qh_hdr_t'({128'h0, qh_tb_pkg::fabric.sop_flit[node][i]});
      if (hdr.opcode == OP_ACK || int'(hdr.src_conn) != conn) continue;
      if (hdr.psn == psn && hdr.flags.retrans == retrans)
        return longint'(qh_tb_pkg::fabric.sop_at[node][i]);
    end
    return -1;
  endfunction

  // First read address presented at addr after cycle from, or -1
  function automatic longint first_ar(int node, longint unsigned addr, longint unsigned from);
    foreach (qh_tb_pkg::mem_counts[node].ar_at[i])
      if (qh_tb_pkg::mem_counts[node].ar_addr[i] == addr &&
          qh_tb_pkg::mem_counts[node].ar_at[i] > from)
        return longint'(qh_tb_pkg::mem_counts[node].ar_at[i]);
    return -1;
  endfunction

  // Single-packet writes whose only packet is dropped, so the timer starts at its launch and its
  // deadline is RETRY_TIMEOUT after the first flit. The resend shows at the master as a new read
  // of the WQE slot. Eight connections fall due alone, then two and then four together.
  localparam int TIMER_GROUPS[3] = '{1, 2, 4};
  localparam int TIMER_HOST_LATENCY = 200;
  localparam int TIMER_LATE = 32;

  // Within a wheel slot the WQE reads of the resends come one host read apart, so the read with
  // r reads of its slot before it gets r read latencies on top of the two cycles per connection
  function automatic int timer_limit(int others, int earlier);
    return 160 + 2 * others + TIMER_LATE + earlier * (TIMER_HOST_LATENCY + TIMER_LATE);
  endfunction

  task automatic test_timer_bound();
    int conns[$];
    longint unsigned wqe_at[int];
    longint nominal[int];
    longint read_at[int];
    bit [31:0] timeout;
    int least;
    int most;
    int conn;
    for (int n = 0; n < 2; n++) begin
      qh_tb_pkg::knobs.lat_min[n] = TIMER_HOST_LATENCY;
      qh_tb_pkg::knobs.lat_max[n] = TIMER_HOST_LATENCY;
    end
    start(10);
    check_stats = 0;
    qh_tb_pkg::fabric.keep_frames = 1;
    qh_tb_pkg::mem_counts[0].keep_ar = 1;
    drv[0].read_ok(REG_RETRY_TIMEOUT, timeout);

    // Posting, group by group
    conn = 25;
    for (int g = 0; g < 3; g++) begin
      int count;
      count = (g == 0) ? 8 : 1;
      for (int k = 0; k < count; k++) begin
        int group[$];
        for (int j = 0; j < TIMER_GROUPS[g]; j++) begin
          qh_conn_state c;
          env.connect(0, conn, 1, conn + 100, conn % 2, conn % 4);
          void'(data_rule(FAULT_DROP, 0, conn, first_psn(0, conn)));
          c = model.nodes[0].conns[conn];
          wqe_at[conn] = c.sq_base + longint'(c.posted % (1 << c.sq_log2)) * 64;
          conns.push_back(conn);
          group.push_back(conn);
          conn++;
        end
        foreach (group[j]) env.post_std(0, group[j], $urandom_range(1024, 64));
        env.cycles(900 + $urandom_range(300, 0));
      end
    end
    env.wait_done(300000);
    check_faults(2);
    check_lost_resent();

    // First flit and resend read of every connection
    foreach (conns[i]) begin
      longint sop;
      longint ar;
      expect_resends(0, conns[i], first_psn(0, conns[i]), 1);
      sop = first_sop(0, conns[i], first_psn(0, conns[i]), 0);
      ar = (sop < 0) ? -1 : first_ar(0, wqe_at[conns[i]], longint'(sop));
      if (sop < 0 || ar < 0) begin
        sb.error($sformatf("node 0 conn %0d: no first flit (%0d) or no resend WQE read (%0d)",
                           conns[i], sop, ar));
        continue;
      end
      nominal[conns[i]] = sop + longint'(timeout);
      read_at[conns[i]] = ar;
    end

    // Delays against the bound
    least = 1 << 30;
    most = -(1 << 30);
    foreach (read_at[c]) begin
      int delay;
      int others;
      int earlier;
      delay = int'(read_at[c] - nominal[c]);
      others = 0;
      earlier = 0;
      foreach (nominal[other])
        if (other != c && nominal[other] < nominal[c] + 64 && nominal[other] + 64 > nominal[c]) begin
          others++;
          if (read_at.exists(other) && read_at[other] < read_at[c]) earlier++;
        end
      $display("timer_bound: conn %0d nominal %0d, resend WQE read %0d cycles later, %0d others due near it, %0d read before it",
               c, nominal[c], delay, others, earlier);
      if (delay < least) least = delay;
      if (delay > most) most = delay;
      if (delay < 0 || delay > timer_limit(others, earlier))
        sb.error($sformatf("node 0 conn %0d: resend WQE read %0d cycles after its nominal cycle, bound 0 to %0d",
                           c, delay, timer_limit(others, earlier)));
    end
    $display("timer_bound: RETRY_TIMEOUT %0d, host latency %0d, %0d samples, %0d to %0d cycles late",
             timeout, TIMER_HOST_LATENCY, read_at.size(), least, most);
    if (read_at.size() != conns.size())
      sb.error($sformatf("only %0d of %0d connections measured", read_at.size(), conns.size()));
  endtask

  // An original held in the fabric arrives after its retransmission and must be taken as a
  // duplicate
  task automatic test_orig_after_retrans();
    bit [31:0] dup;
    start(10);
    check_stats = 0;
    env.connect(0, 31, 1, 131, 0, 2);
    env.connect(0, 32, 1, 132, 1);
    void'(data_rule(FAULT_HOLD, 0, 31, first_psn(0, 31) + 1));
    void'(data_rule(FAULT_HOLD, 0, 32, first_psn(0, 32) + 2));
    read_stat(1, EV_DROP_DUP, dup);
    for (int i = 0; i < 2; i++) begin
      env.post_std(0, 31, 4000);
      env.post_std(0, 32, 4000);
    end
    env.wait_done(200000);
    for (int i = 0; i < 100 && qh_tb_pkg::fabric.released != qh_tb_pkg::fabric.held_count; i++)
      env.cycles(100);
    env.cycles(2000);
    stat_delta(1, EV_DROP_DUP, dup, 2, 1);
    check_faults(2);
    check_lost_resent();
  endtask

  // Contexts start a few PSNs below 2^24, and losses, a hold and a double loss sit on the wrap
  task automatic test_psn_wrap();
    int a[$];
    int b[$];
    start(10);
    check_stats = 0;
    qh_tb_pkg::knobs.drop_ppm = 10000;
    for (int i = 0; i < 4; i++) begin
      a.push_back(41 + i);
      b.push_back(141 + i);
      env.connect_at(0, a[i], 1, b[i], PSN_W'(24'hFFFFFF - $urandom_range(12, 4)),
                     PSN_W'(24'hFFFFFF - $urandom_range(12, 4)), i % 2, i);
    end
    void'(data_rule(FAULT_DROP, 0, 41, 24'hFFFFFF));
    void'(data_rule(FAULT_DROP, 0, 42, 24'h000000));
    void'(data_rule(FAULT_DROP, 0, 43, 24'hFFFFFF));
    void'(data_rule(FAULT_DROP, 0, 43, 24'h000000));
    void'(data_rule(FAULT_HOLD, 0, 44, 24'h000001));
    fork
      begin
        foreach (a[i]) begin
          automatic int ca = a[i];
          automatic int cb = b[i];
          fork
            for (int k = 0; k < 8; k++) env.post_std(0, ca, $urandom_range(8192, 2049));
            for (int k = 0; k < 8; k++) env.post_std(1, cb, $urandom_range(8192, 2049));
          join_none
        end
        wait fork;
      end
    join
    env.wait_done(1000000);
    for (int n = 0; n < 2; n++)
      foreach (a[i]) begin
        int conn;
        int key;
        conn = (n == 0) ? a[i] : b[i];
        key = conn_key(n, conn);
        if (!qh_tb_pkg::fabric.sent_end.exists(key) || qh_tb_pkg::fabric.sent_end[key] > 24'h1000)
          sb.error($sformatf("test setup: node %0d conn %0d never crossed PSN 2^24", n, conn));
      end
    check_faults(2);
    check_lost_resent();
  endtask

  // The NAK for a lost packet is lost too, so the timer has to recover it
  task automatic test_lost_nak();
    bit [PSN_W-1:0] lost;
    start(10);
    check_stats = 0;
    env.connect(0, 51, 1, 151, 0, 1);
    lost = first_psn(0, 51) + 1;
    void'(data_rule(FAULT_DROP, 0, 51, lost));
    void'(ack_rule(FAULT_DROP, FRAME_NAK, 1, 151));
    env.post_std(0, 51, 6000);
    env.post_std(0, 51, 3000);
    env.wait_done(200000);
    if (resends_at(0, 51, lost) == 0) sb.error($sformatf("psn %h never resent", lost));
    check_faults(2);
    check_lost_resent();
  endtask

  // The second packet of a write is lost, and so is its first resend, so it must go out twice more.
  // Random writes with 1 % of their packets dropped follow on eight connections.
  task automatic test_resend_twice();
    qh_fault_rule twice;
    bit [PSN_W-1:0] lost;
    int a[$];
    int b[$];
    start(10);
    check_stats = 0;
    env.connect(0, 71, 1, 171, 0, 1);
    lost = first_psn(0, 71) + 1;
    twice = data_rule(FAULT_DROP, 0, 71, lost);
    twice.retrans = -1;
    twice.count = 2;
    env.post_std(0, 71, 6000);
    env.wait_done(300000);
    expect_resends(0, 71, lost, 2);

    qh_tb_pkg::knobs.drop_ppm = 10000;
    for (int i = 0; i < 8; i++) begin
      a.push_back(72 + i);
      b.push_back(172 + i);
      env.connect(0, a[i], 1, b[i], i % 2, i % 4);
    end
    streams(a, b, 8, 300, 32768);
    env.wait_done(3000000);
    check_faults(2);
    check_lost_resent();
    check_resend_counts();
  endtask

  // The second acknowledgment of a stream is covered by the next one. The only acknowledgment of
  // a single packet is not, and the resend meets a receiver that already has it.
  task automatic test_lost_ack();
    bit [31:0] dup;
    start(10);
    check_stats = 0;
    env.connect(0, 61, 1, 161, 0, 0);
    env.connect(0, 62, 1, 162, 0, 3);
    begin
      qh_fault_rule mid;
      mid = ack_rule(FAULT_DROP, FRAME_ACK, 1, 161);
      mid.skip = 1;
    end
    void'(ack_rule(FAULT_DROP, FRAME_ACK, 1, 162));
    read_stat(1, EV_DROP_DUP, dup);
    for (int i = 0; i < 8; i++) env.post_std(0, 61, 3000);
    env.post_std(0, 62, 800);
    env.wait_done(200000);
    check_faults(0);
    if (resends(0, 61) != 0)
      sb.error($sformatf("node 0 conn 61: %0d resends after a lost acknowledgment in mid-stream",
                         resends(0, 61)));
    expect_resends(0, 62, first_psn(0, 62), 1);
    stat_delta(1, EV_DROP_DUP, dup, 1);
  endtask

  // Two packets in a row lost on one path, pinned and sprayed
  task automatic test_two_losses_one_path();
    qh_fault_rule sprayed;
    start(10);
    check_stats = 0;
    env.connect(0, 71, 1, 171, 0, 2);
    env.connect(0, 72, 1, 172, 1);
    void'(data_rule(FAULT_DROP, 0, 71, first_psn(0, 71) + 2));
    void'(data_rule(FAULT_DROP, 0, 71, first_psn(0, 71) + 3));
    sprayed = data_rule(FAULT_DROP, 0, 72);
    sprayed.path = 1;
    sprayed.count = 2;
    env.post_std(0, 71, 8000);
    env.post_std(0, 71, 4000);
    env.post_std(0, 72, 12000);
    env.post_std(0, 72, 4000);
    env.wait_done(200000);
    check_faults(2);
    check_lost_resent();
  endtask

  // A damaged byte in a frame fails its CRC: a data packet on each kind of connection, and an
  // acknowledgment
  task automatic corrupt_frames(qh_fault_e action, int bytes[3]);
    bit [31:0] crc0;
    bit [31:0] crc1;
    qh_fault_rule r;
    start(10);
    check_stats = 0;
    env.connect(0, 81, 1, 181, 0, 1);
    env.connect(0, 82, 1, 182, 1);
    env.connect(0, 83, 1, 183, 0, 3);
    r = data_rule(action, 0, 81, first_psn(0, 81) + 1);
    r.byte_index = bytes[0];
    r = data_rule(action, 0, 82, first_psn(0, 82) + 2);
    r.byte_index = bytes[1];
    if (action == FAULT_CORRUPT_HEADER) r = ack_rule(action, FRAME_ACK, 1, 183);
    else r = data_rule(action, 0, 83, first_psn(0, 83));
    r.byte_index = bytes[2];
    read_stat(0, EV_DROP_CRC, crc0);
    read_stat(1, EV_DROP_CRC, crc1);
    env.post_std(0, 81, 4000);
    env.post_std(0, 82, 6000);
    env.post_std(0, 83, (action == FAULT_CORRUPT_HEADER) ? 500 : 1);
    env.wait_done(200000);
    check_faults(2);
    check_lost_resent();
    if (action == FAULT_CORRUPT_HEADER) begin
      stat_delta(0, EV_DROP_CRC, crc0, 1);
      stat_delta(1, EV_DROP_CRC, crc1, 2);
    end else begin
      stat_delta(0, EV_DROP_CRC, crc0, 0);
      stat_delta(1, EV_DROP_CRC, crc1, 3);
    end
  endtask

  // Header bytes 12 (PSN), 10 (destination connection) and 12 of an acknowledgment (cumulative
  // PSN). Payload bytes first, last (4095 wraps to the packet's last byte) and the only one.
  task automatic test_corrupt_header();
    corrupt_frames(FAULT_CORRUPT_HEADER, '{12, 10, 12});
  endtask

  task automatic test_corrupt_payload();
    corrupt_frames(FAULT_CORRUPT_PAYLOAD, '{0, 4095, 0});
  endtask

  // A pinned connection whose path dies: its head message fails at the retry limit, the rest of
  // its queue is flushed, and connections on the other paths carry on
  task automatic test_retry_limit();
    int a[$];
    int b[$];
    int key;
    int packets;
    bit [PSN_W-1:0] head;
    bit [31:0] retry;
    bit [31:0] conn_error;
    qh_fault_rule dead;
    int lengths[4] = '{3000, 2000, 5000, 1000};
    qh_msg failing;
    start(10);
    check_stats = 0;
    env.connect(0, 91, 1, 191, 0, 3);
    for (int i = 0; i < 3; i++) begin
      a.push_back(92 + i);
      b.push_back(192 + i);
      env.connect(0, a[i], 1, b[i], 0, i);
    end
    read_stat(0, EV_RETRY_EXCEEDED, retry);
    read_stat(0, EV_CONN_ERROR, conn_error);
    env.post_std(0, 91, 3000);
    env.post_std(0, 91, 3000);
    fork
      streams(a, b, 6, 3000, 16384);
      begin
        for (int i = 0; i < 2000 && model.nodes[0].conns[91].pending.size() != 0; i++)
          env.cycles(100);

        // Path 3 dies
        key = conn_key(0, 91);
        head = qh_tb_pkg::fabric.sent_end[key];
        dead = qh_tb_pkg::fabric.add_rule(FAULT_DROP);
        dead.path = 3;
        dead.count = -1;
        model.nodes[0].conns[91].doomed = 1;
        packets = 0;
        foreach (lengths[i]) begin
          env.post_std(0, 91, lengths[i]);
          packets += (lengths[i] + 1023) / 1024;
        end

        // Work posted after the failure
        failing = model.nodes[0].conns[91].pending[0];
        for (int i = 0; i < 2000 && !failing.done; i++) env.cycles(100);
        env.post_std(0, 91, 2000);
        env.post_std(0, 91, 700);
      end
    join
    env.wait_done(600000);

    if (resends_at(0, 91, head) != 7)
      sb.error($sformatf("node 0 conn 91: psn %h resent %0d times, RETRY_LIMIT is 7", head,
                         resends_at(0, 91, head)));
    if (PSN_W'(qh_tb_pkg::fabric.sent_end[key] - head) > PSN_W'(packets))
      sb.error($sformatf("node 0 conn 91: PSNs up to %h sent, the failed queue ends at %h",
                         qh_tb_pkg::fabric.sent_end[key], head + packets));
    stat_delta(0, EV_RETRY_EXCEEDED, retry, 1);
    stat_delta(0, EV_CONN_ERROR, conn_error, 1);
    check_faults(0);
  endtask

  // More active connections than the cache holds, and past 1,024 on the sender, under loss. Half
  // the writes carry a notification, so parked records meet evicted windows with holes.
  task automatic test_eviction_holes();
    int a[$];
    int b[$];
    int peak;
    bit [31:0] writebacks;
    start(10);
    check_stats = 0;
    notify_pct = 50;
    qh_tb_pkg::knobs.drop_ppm = 10000;
    pairs(1500, a, b, 2);

    // The links take a flit in one cycle of ten while the doorbells go in, so that the work piles
    // up behind them. A slow host would not do, because it slows the doorbells down as well.
    qh_tb_pkg::knobs.tx_stall_pct = 90;
    foreach (a[i])
      env.post_std(0, a[i], $urandom_range(3072, 1), -1, -1,
                   ($urandom_range(99, 0) < notify_pct) ? WQE_WRITE_NOTIFY : WQE_WRITE);
    foreach (a[i]) if (model.nodes[0].conns[a[i]].pending.size() != 0) peak++;
    qh_tb_pkg::knobs.tx_stall_pct = 0;
    env.wait_done(3000000);
    $display("eviction_holes: at most %0d connections of node 0 had work outstanding", peak);
    if (peak <= 1024)
      sb.error($sformatf("test setup: only %0d connections active at once, not past 1,024", peak));
    read_stat(1, EV_CTX_WRITEBACK, writebacks);
    if (writebacks == 0) sb.error("node 1: no context was written back");
    if (qh_tb_pkg::fabric.dropped == 0) sb.error("test setup: no packet was dropped");
    check_faults(2);
    check_lost_resent();
  endtask

  // Marks on the path of one connection cut its window, and it grows back once they stop. The
  // long path delay and a 32-packet WINDOW make the window, not the link, the limit.
  function automatic int peak_in_flight(int key, int from, int to);
    int peak;
    peak = 0;
    for (int i = from; i < to && i < qh_tb_pkg::fabric.in_flight[key].size(); i++)
      if (qh_tb_pkg::fabric.in_flight[key][i] > peak) peak = qh_tb_pkg::fabric.in_flight[key][i];
    return peak;
  endfunction

  task automatic test_cwnd_marks();
    int key;
    int open_peak;
    int marked_peak;
    int recovered_peak;
    qh_fault_rule marks;
    qh_tb_pkg::knobs.path_delay[0] = 300;
    start(8);
    check_stats = 0;
    for (int n = 0; n < 2; n++) drv[n].write_ok(REG_WINDOW, 32);
    env.connect(0, 11, 1, 111, 0, 0);
    key = conn_key(0, 11);
    qh_tb_pkg::fabric.watch(0, 11, first_psn(0, 11));
    fork
      for (int i = 0; i < 8; i++) env.post_std(0, 11, 16384);
    join_none
    wait_until_sent(key, 200);
    marks = data_rule(FAULT_MARK, 0, 11);
    marks.retrans = -1;
    marks.count = -1;
    wait_until_sent(key, 280);
    marks.count = marks.hits;
    env.wait_done(1500000);

    open_peak = peak_in_flight(key, 60, 200);
    marked_peak = peak_in_flight(key, 250, 280);
    recovered_peak = peak_in_flight(key, 420, 480);
    $display("cwnd_marks: at most %0d packets in flight before the marks, %0d under them, %0d after",
             open_peak, marked_peak, recovered_peak);
    foreach (qh_tb_pkg::fabric.in_flight[key][i])
      if (qh_tb_pkg::fabric.in_flight[key][i] > 32) begin
        sb.error($sformatf("packet %0d left with %0d in flight, WINDOW is 32", i,
                           qh_tb_pkg::fabric.in_flight[key][i]));
        break;
      end
    if (open_peak < 24)
      sb.error($sformatf("test setup: only %0d packets in flight without marks", open_peak));
    if (marked_peak > open_peak / 2)
      sb.error($sformatf("%0d packets in flight under marks, no cut from %0d", marked_peak,
                         open_peak));
    if (recovered_peak <= marked_peak || recovered_peak < 2 * marked_peak)
      sb.error($sformatf("%0d packets in flight after the marks, no recovery from %0d",
                         recovered_peak, marked_peak));
    begin
      bit [31:0] busy;
      read_stat(1, EV_DROP_BUSY, busy);
      if (busy != 0) sb.error($sformatf("node 1: STAT DROP_BUSY %0d with marks only", busy));
      if (qh_tb_pkg::fabric.retrans_frames != 0)
        sb.error($sformatf("%0d packets resent with marks only", qh_tb_pkg::fabric.retrans_frames));
    end
    check_faults(0);
  endtask

  // Gaps are taken between frame ends. Every frame carries 1 KB, so ends are spaced like starts
  // except for control flits the design slips into a frame, which we allow for with 16 cycles.
  function automatic void gaps(int key, output int least, output int mean);
    longint unsigned sum;
    int count;
    least = 1 << 30;
    sum = 0;
    count = qh_tb_pkg::fabric.frame_ends[key].size();
    for (int i = 1; i < count; i++) begin
      int gap;
      gap = int'(qh_tb_pkg::fabric.frame_ends[key][i] - qh_tb_pkg::fabric.frame_ends[key][i-1]);
      if (gap < least) least = gap;
      sum += gap;
    end
    mean = (count > 1) ? int'(sum / (count - 1)) : 0;
  endfunction

  // Least gap between frames of one connection that belong to one message (inner) and that
  // start a new message (outer), with 1 KB packets and 4 KB messages
  function automatic void message_gaps(int key, int first, int last, output int inner,
                                       output int outer);
    inner = 1 << 30;
    outer = 1 << 30;
    for (int i = first + 1; i <= last && i < qh_tb_pkg::fabric.frame_ends[key].size(); i++) begin
      int gap;
      gap = int'(qh_tb_pkg::fabric.frame_ends[key][i] - qh_tb_pkg::fabric.frame_ends[key][i-1]);
      if ((i - first) % 4 != 0) inner = (gap < inner) ? gap : inner;
      else outer = (gap < outer) ? gap : outer;
    end
  endfunction

  // Least and most cycles between the first flits of successive data packets of a connection of
  // node 0, as first presented on any link
  function automatic void paced_starts(int conn, output int least, output int most,
                                       output int count);
    longint unsigned last;
    least = 1 << 30;
    most = 0;
    count = 0;
    foreach (qh_tb_pkg::fabric.sop_at[0][i]) begin
      qh_hdr_t hdr;
      int gap;
      hdr = qh_hdr_t'({128'h0, qh_tb_pkg::fabric.sop_flit[0][i]});
      if (hdr.opcode == OP_ACK || int'(hdr.src_conn) != conn) continue;
      if (count > 0) begin
        gap = int'(qh_tb_pkg::fabric.sop_at[0][i] - last);
        if (gap < least) least = gap;
        if (gap > most) most = gap;
      end
      last = qh_tb_pkg::fabric.sop_at[0][i];
      count++;
    end
  endfunction

  // A granted packet may wait on its link for the frame going out, one 1 KB frame of 67 flits
  // plus the control flits slipped into it, so its first flit can come that much less than
  // pace_gap after the one before
  localparam int PACE_SLACK = 67 + 16;

  // The paced connection is sprayed over every link, and the unpaced one is pinned to path 2.
  // The unpaced one first runs alone and then beside the paced one, and must take as long.
  task automatic test_pacing();
    int paced_inner;
    int paced_outer;
    int free_least;
    int free_mean;
    int pace_gap = 600;
    int free_key;
    int sop_least;
    int sop_most;
    int sop_count;
    longint unsigned alone;
    longint unsigned beside;
    int count;
    start(10);
    check_stats = 0;
    env.connect_at(0, 13, 1, 113, PSN_W'($urandom), PSN_W'($urandom), 1, 0, pace_gap);
    env.connect(0, 14, 1, 114, 0, 2);
    qh_tb_pkg::fabric.watch(0, 13, first_psn(0, 13));
    qh_tb_pkg::fabric.watch(0, 14, first_psn(0, 14));
    free_key = conn_key(0, 14);
    qh_tb_pkg::fabric.keep_frames = 1;

    // Unpaced alone
    for (int i = 0; i < 6; i++) env.post_std(0, 14, 4096);
    env.wait_done(400000);
    count = qh_tb_pkg::fabric.frame_ends[free_key].size();
    alone = qh_tb_pkg::fabric.frame_ends[free_key][count-1] -
        qh_tb_pkg::fabric.frame_ends[free_key][0];

    // Both, the paced one started first
    for (int i = 0; i < 6; i++) env.post_std(0, 13, 4096);
    env.cycles(400);
    for (int i = 0; i < 6; i++) env.post_std(0, 14, 4096);
    env.wait_done(400000);
    beside = qh_tb_pkg::fabric.frame_ends[free_key][qh_tb_pkg::fabric.frame_ends[free_key].size()-1] -
        qh_tb_pkg::fabric.frame_ends[free_key][count];

    message_gaps(conn_key(0, 13), 0, qh_tb_pkg::fabric.frame_ends[conn_key(0, 13)].size() - 1,
                 paced_inner, paced_outer);
    paced_starts(13, sop_least, sop_most, sop_count);
    gaps(free_key, free_least, free_mean);
    $display("pacing: gap %0d cycles, paced packets at least %0d apart inside a message and %0d between messages, unpaced at least %0d (mean %0d)",
             pace_gap, paced_inner, paced_outer, free_least, free_mean);
    $display("pacing: 24 unpaced packets take %0d cycles alone and %0d beside the paced connection",
             alone, beside);
    if (paced_inner < pace_gap - 16)
      sb.error($sformatf("packets of one paced message %0d cycles apart, pace_gap is %0d",
                         paced_inner, pace_gap));
    if (paced_outer < pace_gap - 16)
      sb.error($sformatf("paced messages %0d cycles apart, pace_gap is %0d", paced_outer,
                         pace_gap));
    $display("pacing: %0d paced first flits at least %0d and at most %0d cycles apart",
             sop_count, sop_least, sop_most);
    if (sop_count != 24)
      sb.error($sformatf("%0d first flits of the paced connection seen, 24 packets sent",
                         sop_count));
    if (sop_least < pace_gap - PACE_SLACK)
      sb.error($sformatf("paced first flits %0d cycles apart, pace_gap is %0d", sop_least,
                         pace_gap));
    if (free_least >= pace_gap - 16)
      sb.error($sformatf("test setup: the unpaced connection is spaced %0d cycles too", free_least));
    if (real'(beside) > 1.05 * real'(alone) + 64.0)
      sb.error($sformatf("the paced connection slows the unpaced one from %0d to %0d cycles",
                         alone, beside));
  endtask

  // Latest cycles past BACKOFF for the WQE read of a retry-later resend, and past pace_gap for
  // the next first flit of a paced connection. +late=N checks against another bound, to show
  // that a tighter one fails.
  localparam int RETRY_LATER_LATE = 192;
  localparam int PACE_LATE = 192;

  localparam int BACKOFF_VALUES[12] = '{16, 100, 640, 1024, 1500, 2047, 2048, 2112, 3000, 4500,
                                        8191, 20000};

  // Cycle at which the last flit of the first NAK towards conn of node n was presented after
  // cycle from, or -1
  function automatic longint nak_arrival(int n, int conn, longint unsigned from);
    foreach (qh_tb_pkg::fabric.rx_end_at[n][i]) begin
      qh_hdr_t hdr;
      if (qh_tb_pkg::fabric.rx_end_at[n][i] < from) continue;
      hdr = qh_hdr_t'({128'h0, qh_tb_pkg::fabric.rx_head[n][i]});
      if (hdr.opcode == OP_ACK && hdr.flags.nak && int'(hdr.dst_conn) == conn)
        return longint'(qh_tb_pkg::fabric.rx_end_at[n][i]);
    end
    return -1;
  endfunction

  // One case at a time, so that host memory is otherwise idle: a single-packet write whose
  // packet the fabric drops, and a retry-later NAK for it from the testbench at a random point
  // after its first flit. RETRY_TIMEOUT is raised so that the timer never resends first.
  task automatic test_retry_later_bound();
    int cases;
    int least;
    int most;
    int worst_backoff;
    int bound;
    bit [31:0] value;
    if (!$value$plusargs("cases=%d", cases)) cases = 36;
    if (!$value$plusargs("late=%d", bound)) bound = RETRY_LATER_LATE;
    for (int n = 0; n < 2; n++) begin
      qh_tb_pkg::knobs.lat_min[n] = TIMER_HOST_LATENCY;
      qh_tb_pkg::knobs.lat_max[n] = TIMER_HOST_LATENCY;
    end
    start(10);
    check_stats = 0;
    qh_tb_pkg::fabric.keep_frames = 1;
    qh_tb_pkg::mem_counts[0].keep_ar = 1;
    drv[0].write_ok(REG_RETRY_TIMEOUT, 1_000_000);
    least = 1 << 30;
    most = -(1 << 30);

    for (int k = 0; k < cases; k++) begin
      int conn;
      int backoff;
      longint unsigned wqe_at;
      longint unsigned posted;
      longint sop;
      longint arrived;
      longint ar;
      int late;
      qh_conn_state c;
      qh_hdr_t h;
      conn = 300 + k;
      backoff = BACKOFF_VALUES[$urandom_range(11, 0)];
      drv[0].write_ok(REG_BACKOFF, backoff);
      drv[0].read_ok(REG_BACKOFF, value);
      if (value != 32'(backoff)) sb.error($sformatf("BACKOFF reads %0d after %0d", value, backoff));
      env.connect(0, conn, 1, conn + 1000, k % 2, k % 4);
      void'(data_rule(FAULT_DROP, 0, conn, first_psn(0, conn)));
      c = model.nodes[0].conns[conn];
      wqe_at = c.sq_base + longint'(c.posted % (1 << c.sq_log2)) * 64;
      posted = cycle;
      env.post_std(0, conn, $urandom_range(1024, 1));
      sop = -1;
      for (int waited = 0; sop < 0 && waited < 20000; waited += 8) begin
        env.cycles(8);
        sop = first_sop(0, conn, first_psn(0, conn), 0);
      end
      if (sop < 0) begin
        sb.error($sformatf("case %0d: conn %0d sent nothing", k, conn));
        break;
      end
      env.cycles($urandom_range(300, 0));
      h = ack_header(1, conn + 1000, 0, conn, first_psn(0, conn), NAK_RETRY_LATER,
                     first_psn(0, conn));
      qh_tb_pkg::fabric.inject(0, $urandom_range(N_LINKS - 1, 0), h, 0);
      env.wait_done(backoff + 20000);
      expect_resends(0, conn, first_psn(0, conn), 1);

      arrived = nak_arrival(0, conn, longint'(sop));
      ar = (arrived < 0) ? -1 : first_ar(0, wqe_at, longint'(arrived));
      if (arrived < 0 || ar < 0) begin
        sb.error($sformatf("case %0d: conn %0d has no NAK arrival (%0d) or no resend WQE read (%0d)",
                           k, conn, arrived, ar));
        continue;
      end
      late = int'(ar - arrived) - backoff;
      $display("retry_later_bound: case %0d conn %0d BACKOFF %0d, NAK at %0d, WQE read %0d cycles after it (%0d past BACKOFF)",
               k, conn, backoff, arrived, ar - arrived, late);
      if (late < least) least = late;
      if (late > most) begin
        most = late;
        worst_backoff = backoff;
      end
      if (late < 0 || late > bound)
        sb.error($sformatf("case %0d conn %0d: resend WQE read %0d cycles after the retry-later NAK, BACKOFF %0d, bound %0d to %0d",
                           k, conn, ar - arrived, backoff, backoff, backoff + bound));
    end
    check_faults(2);
    check_lost_resent();
    $display("retry_later_bound: %0d cases, host latency %0d, WQE read %0d to %0d cycles past BACKOFF (worst at BACKOFF %0d), bound %0d",
             cases, TIMER_HOST_LATENCY, least, most, worst_backoff, bound);
  endtask

  // Every spacing is held to pace_gap + PACE_ANY_LATE + 2^MAX_PAYLOAD / 64. The tighter
  // pace_gap + PACE_LATE holds from PACE_MIN_GAP only for a packet with nothing left to fetch, which
  // we take to be one with no WQE, region or page-list read at node 0 between the two first
  // flits. Only one connection sends at a time, so every such read belongs to it.
  localparam int PACE_GAPS[10] = '{56, 150, 300, 526, 600, 1000, 1500, 2048, 2500, 4000};
  localparam int PACE_MIN_GAP = 600;
  localparam int PACE_ANY_LATE = 2300;
  localparam int PACE_PAYLOAD_LOG2 = 10;

  // Whether node 0 read a WQE, a region entry or a page-list line after from_cycle, up to to_cycle
  function automatic bit fetched_between(longint unsigned from_cycle, longint unsigned to_cycle);
    qh_mem_counts c;
    c = qh_tb_pkg::mem_counts[0];
    for (int i = c.ar_at.size() - 1; i >= 0 && c.ar_at[i] > from_cycle; i--)
      if (c.ar_at[i] <= to_cycle && c.ar_addr[i] >= RGN_BASE && c.ar_addr[i] < CQ_RING_BASE)
        return 1;
    return 0;
  endfunction

  // Whether the first flit of the last packet of a write on conn has been seen since index first
  function automatic bit last_packet_started(int conn, int first);
    for (int i = first; i < qh_tb_pkg::fabric.sop_at[0].size(); i++) begin
      qh_hdr_t hdr;
      hdr = qh_hdr_t'({128'h0, qh_tb_pkg::fabric.sop_flit[0][i]});
      if (hdr.opcode != OP_ACK && int'(hdr.src_conn) == conn && hdr.flags.last) return 1;
    end
    return 0;
  endfunction

  // One paced connection at a time with two writes of 3 to 6 packets, on links that carry nothing
  // else. In the first half of the cases both writes are posted at once. In the second half the
  // second one is posted from a new region once the last packet of the first has started, while
  // the scheduler still holds the connection for its gap, which is the slowest way to the next
  // packet. +host_latency=N fixes the latency of both host memories.
  task automatic test_pacing_bound();
    int cases;
    int latency;
    int fewest;
    int bound;
    int any_bound;
    int most_any[int];
    int most_tight[int];
    if (!$value$plusargs("cases=%d", cases)) cases = 2 * $size(PACE_GAPS);
    if (!$value$plusargs("late=%d", bound)) bound = PACE_LATE;
    if (!$value$plusargs("any_late=%d", any_bound)) any_bound = PACE_ANY_LATE;
    any_bound += (1 << PACE_PAYLOAD_LOG2) / 64;
    if ($value$plusargs("host_latency=%d", latency))
      for (int n = 0; n < 2; n++) begin
        knobs.lat_min[n] = latency;
        knobs.lat_max[n] = latency;
      end
    start(PACE_PAYLOAD_LOG2);
    check_stats = 0;
    qh_tb_pkg::fabric.keep_frames = 1;
    qh_tb_pkg::mem_counts[0].keep_ar = 1;
    fewest = 1 << 30;

    for (int k = 0; k < cases; k++) begin
      int conn;
      int pace_gap;
      int first;
      int count;
      int most;
      int least;
      int tight;
      bit late_post;
      longint unsigned last;
      conn = 500 + k;
      pace_gap = PACE_GAPS[k % $size(PACE_GAPS)];
      late_post = (k / $size(PACE_GAPS)) % 2 == 1;
      first = qh_tb_pkg::fabric.sop_at[0].size();
      env.connect_at(0, conn, 1, conn + 1000, PSN_W'($urandom), PSN_W'($urandom), k % 2, k % 4,
                     pace_gap);
      env.post_std(0, conn, $urandom_range(6144, 2049));
      if (late_post) begin
        qh_region source;
        int length;
        longint unsigned loff;
        while (!last_packet_started(conn, first)) env.cycles(1);
        length = $urandom_range(6144, 2049);
        source = env.add_region(0, 16384, ACC_LOCAL_READ);
        env.fill_random(0, source);
        loff = $urandom_range(16384 - length, 0);
        env.post(0, conn, WQE_WRITE, length, loff, env.alloc_dst(1, length), source.key(),
                 env.dst_region[1].key());
      end else begin
        env.post_std(0, conn, $urandom_range(6144, 2049));
      end
      env.wait_done(200000);

      count = 0;
      most = 0;
      least = 1 << 30;
      tight = -1;
      for (int i = first; i < qh_tb_pkg::fabric.sop_at[0].size(); i++) begin
        qh_hdr_t hdr;
        longint unsigned at;
        hdr = qh_hdr_t'({128'h0, qh_tb_pkg::fabric.sop_flit[0][i]});
        if (hdr.opcode == OP_ACK || int'(hdr.src_conn) != conn) continue;
        at = qh_tb_pkg::fabric.sop_at[0][i];
        if (count > 0) begin
          int gap;
          gap = int'(at - last);
          if (gap > most) most = gap;
          if (gap < least) least = gap;
          if (!fetched_between(last, at) && gap > tight) tight = gap;
        end
        last = at;
        count++;
      end
      $display("pacing_bound: case %0d conn %0d pace_gap %0d%s, %0d packets, first flits %0d to %0d cycles apart (%0d past pace_gap), %0d with nothing to fetch",
               k, conn, pace_gap, late_post ? " late write" : "", count, least, most,
               most - pace_gap, tight);
      if (count < 6) sb.error($sformatf("case %0d: only %0d packets of conn %0d seen", k, count, conn));
      if (least < pace_gap - PACE_SLACK)
        sb.error($sformatf("case %0d conn %0d: first flits %0d cycles apart, pace_gap %0d", k, conn,
                           least, pace_gap));
      if (least - pace_gap < fewest) fewest = least - pace_gap;
      if (!most_any.exists(pace_gap) || most > most_any[pace_gap]) most_any[pace_gap] = most;
      if (!most_tight.exists(pace_gap) || tight > most_tight[pace_gap])
        most_tight[pace_gap] = tight;
      if (most > pace_gap + any_bound)
        sb.error($sformatf("case %0d conn %0d: first flits %0d cycles apart, pace_gap %0d, bound %0d",
                           k, conn, most, pace_gap, pace_gap + any_bound));
      if (pace_gap >= PACE_MIN_GAP && tight > pace_gap + bound)
        sb.error($sformatf("case %0d conn %0d: first flits %0d cycles apart with nothing to fetch, pace_gap %0d, bound %0d",
                           k, conn, tight, pace_gap, pace_gap + bound));
    end

    // Worst spacing per gap
    foreach (most_any[gap])
      $display("pacing_bound: pace_gap %0d, worst %0d cycles (%0d past, bound %0d past), worst with nothing to fetch %0d%s",
               gap, most_any[gap], most_any[gap] - gap, any_bound, most_tight[gap],
               gap >= PACE_MIN_GAP ? $sformatf(" (bound %0d)", gap + bound) : "");
    $display("pacing_bound: %0d cases, the next first flit at least %0d cycles past pace_gap", cases,
             fewest);
  endtask

  // Lossy stream of 4,096-byte writes on 16 sprayed connections. Sources cycle through the source
  // region and destinations never repeat, and completed messages are forgotten as we go.
  task automatic loss_run(int messages, int max_resent_per_lost, int target_gbps);
    int lost;
    longint unsigned dst_len;
    int retire_from;
    bit done_posting;
    real gbps;
    longint unsigned bytes;
    longint unsigned span;
    check_stats = 0;
    env.power_on();
    for (int n = 0; n < num_nodes; n++) env.configure(n, 12);
    dst_len = longint'(16 * messages + 2) * 4096;
    for (int n = 0; n < num_nodes; n++) env.add_std_regions(n, 2 * 1024 * 1024, dst_len);
    for (int n = 0; n < num_nodes; n++) env.wait_links(n);
    env.start_consumers();
    for (int i = 0; i < 16; i++) env.connect(0, 100 + i, 1, 200 + 3 * i, 1);
    fork
      begin
        for (int k = 0; k < messages; k++)
          for (int i = 0; i < 16; i++) begin
            longint unsigned loff;
            longint unsigned roff;
            loff = longint'((i * messages + k) % 480 + 1) * 4096 - env.src_region[0].fbo;
            roff = longint'(i * messages + k + 1) * 4096 - env.dst_region[1].fbo;
            env.post(0, 100 + i, WQE_WRITE, 4096, loff, roff, env.src_region[0].key(),
                     env.dst_region[1].key());
          end
        done_posting = 1;
      end
      while (!done_posting || sb.outstanding() != 0) begin
        env.cycles(2000);
        while (retire_from < model.msgs.size() && model.msgs[retire_from].done) begin
          sb.retire(model.msgs[retire_from]);
          retire_from++;
        end
      end
    join_none
    wait (done_posting);
    env.wait_done(longint'(messages) * 6400 + 1000000);

    bytes = sb.node_bytes.exists(1) ? sb.node_bytes[1] : 0;
    span = bytes != 0 ? sb.last_landed[1] - sb.first_landed[1] + 1 : 1;
    gbps = real'(bytes) * 8.0 / (real'(span) * 2.5);
    lost = qh_tb_pkg::fabric.dropped + qh_tb_pkg::fabric.corrupted;
    $display("throughput: %0d bytes placed in %0d cycles, %.1f Gb/s", bytes, span, gbps);
    if (target_gbps > 0 && gbps < target_gbps)
      sb.error($sformatf("throughput %.1f Gb/s below the %0d Gb/s target", gbps, target_gbps));
    if (lost < min_lost)
      sb.error($sformatf("only %0d packets lost, the run needs at least %0d", lost, min_lost));
    check_faults(max_resent_per_lost);
    check_lost_resent();
    check_resend_counts();
  endtask

  task automatic test_loss_ratio();
    int messages;
    if (!$value$plusargs("messages=%d", messages)) messages = 64;
    if (qh_tb_pkg::knobs.drop_ppm == 0) qh_tb_pkg::knobs.drop_ppm = 30000;
    if (qh_tb_pkg::knobs.corrupt_ppm == 0) qh_tb_pkg::knobs.corrupt_ppm = 3000;
    min_lost = 20;
    loss_run(messages, 2, 0);
  endtask

  // The loss target run of make perf
  task automatic test_loss_perf();
    int messages;
    if (!$value$plusargs("messages=%d", messages)) messages = 1900;
    qh_tb_pkg::knobs.drop_ppm = 1000;
    qh_tb_pkg::knobs.corrupt_ppm = 100;
    min_lost = 20;
    loss_run(messages, 2, 150);
  endtask
