  // Pinned connections through a link outage and through grouping changes

  // Writes of length bytes, one every period cycles from a random phase, up to end_cycle. The
  // schedule is kept in absolute cycles, so a post that waits does not slow the later ones.
  task automatic timed_writes(int n, int conn, int length, int period, longint unsigned end_cycle);
    longint unsigned due;
    due = cycle + longint'($urandom_range(period - 1, 0));
    while (due < end_cycle) begin
      if (cycle < due) env.cycles(int'(due - cycle));
      env.post_std(n, conn, length);
      due += longint'(period);
    end
  endtask

  // Random writes with random gaps up to end_cycle
  task automatic writes_until(int n, int conn, longint unsigned end_cycle, int max_gap,
                              int max_length);
    while (cycle < end_cycle) begin
      env.post_std(n, conn, $urandom_range(max_length, 1));
      env.cycles($urandom_range(max_gap, 0));
    end
  endtask

  function automatic longint unsigned placed_for(int src, int conns[$]);
    bit member[int];
    longint unsigned bytes;
    foreach (conns[i]) member[conns[i]] = 1;
    bytes = 0;
    foreach (model.msgs[i])
      if (model.msgs[i].src == src && member.exists(model.msgs[i].conn))
        bytes += longint'(model.msgs[i].bytes_landed);
    return bytes;
  endfunction

  // Bytes placed for conns of node src in each of count windows of 1,000 cycles
  task automatic placed_windows(int src, int conns[$], int count, ref longint unsigned bytes[$]);
    longint unsigned earlier;
    earlier = placed_for(src, conns);
    for (int w = 0; w < count; w++) begin
      longint unsigned now;
      env.cycles(1000);
      now = placed_for(src, conns);
      bytes.push_back(now - earlier);
      earlier = now;
    end
  endtask

  function automatic real mean_of(longint unsigned values[$]);
    real sum;
    sum = 0.0;
    foreach (values[i]) sum += real'(values[i]);
    return values.size() != 0 ? sum / real'(values.size()) : 0.0;
  endfunction

  // Node 0 writes 1 KB at a fixed rate on three connections pinned to each path and on four
  // sprayed ones, and node 1 writes back on one pinned connection per path. The switch port of
  // link down at node 0 restarts and withholds its credit for 20,000 cycles, so path down is
  // missing at node 0. The other connections of node 0 offer 13 x 1,024 bytes every 666 cycles,
  // 20 bytes a cycle (64 Gb/s), under half of the 142 Gb/s that three links carry at the 190 Gb/s
  // of four. Their rate is therefore set by the offer alone and must not move while the link is
  // down. The mean of the outage windows must stay within 10 % of the windows before it, and
  // every outage window above half of that mean. A window holds about twenty writes and the host
  // latency moves a placement by up to 300 cycles, so a correct design stays well inside both,
  // while work of the held connections stuck in the transmit intake stops the others entirely.
  task automatic test_link_down_pinned();
    localparam int PERIOD = 666;
    localparam int OUTAGE = 20000;
    int down;
    int held[$];
    int others[$];
    int back[$];
    longint unsigned stop;
    longint unsigned flits;
    longint unsigned earlier[$];
    longint unsigned during[$];
    longint unsigned lowest;
    real before_mean;
    real during_mean;
    bit [31:0] status;
    bit seen_down;
    qh_tb_lane_pkg::qh_lane_group g[2];
    int source_kb = 4096;
    // Pages of a source over 1 MB miss the TLB, and the walks then set the sender's rate
    void'($value$plusargs("src_kb=%d", source_kb));
    start(12, source_kb * 1024);
    // The restart cuts frames in flight without the fabric seeing them lost, so their NAKs and
    // the frame counts cannot be matched
    check_stats = 0;
    fabric.strict_naks = 0;
    down = $urandom_range(N_LINKS - 1, 0);
    for (int n = 0; n < 2; n++) begin
      g[n] = qh_tb_lane_pkg::group_of(n);
      g[n].pinned_paths = 1;
    end
    for (int p = 0; p < N_LINKS; p++)
      for (int k = 0; k < 3; k++) begin
        int conn;
        conn = 1100 + 10 * p + k;
        env.connect(0, conn, 1, conn + 1000, 0, p);
        if (p == down) held.push_back(conn);
        else others.push_back(conn);
      end
    for (int k = 0; k < 4; k++) begin
      env.connect(0, 1150 + k, 1, 2150 + k, 1);
      others.push_back(1150 + k);
    end
    for (int p = 0; p < N_LINKS; p++) begin
      env.connect(0, 1160 + p, 1, 2160 + p, 0, p);
      back.push_back(2160 + p);
    end

    stop = cycle + 12000 + 10000 + OUTAGE + 8000;
    foreach (held[i]) begin
      automatic int conn = held[i];
      fork
        timed_writes(0, conn, 1024, PERIOD, stop);
      join_none
    end
    foreach (others[i]) begin
      automatic int conn = others[i];
      fork
        timed_writes(0, conn, 1024, PERIOD, stop);
      join_none
    end
    foreach (back[i]) begin
      automatic int conn = back[i];
      fork
        timed_writes(1, conn, 1024, 4 * PERIOD, stop);
      join_none
    end

    env.cycles(12000);
    placed_windows(0, others, 10, earlier);

    $display("cycle %0d: switch port of link %0d of node 0 restarts for %0d cycles", cycle, down,
             OUTAGE);
    flits = fabric.link_flits[0][down];
    g[0].peer_restart(down, OUTAGE);
    seen_down = 0;
    for (int i = 0; i < 50 && !seen_down; i++) begin
      drv[0].read_ok(REG_STATUS, status);
      seen_down = !status[down];
    end
    if (!seen_down)
      sb.error($sformatf("node 0: link %0d still up after its switch port restarted", down));
    placed_windows(0, others, OUTAGE / 1000 - 1, during);
    drv[0].read_ok(REG_STATUS, status);
    if (status[down]) sb.error($sformatf("test setup: link %0d came back within the outage", down));
    if (fabric.link_flits[0][down] != flits)
      sb.error($sformatf("node 0 sent %0d flits on link %0d while it was down",
                         fabric.link_flits[0][down] - flits, down));

    before_mean = mean_of(earlier);
    during_mean = mean_of(during);
    lowest = during[0];
    foreach (during[i]) if (during[i] < lowest) lowest = during[i];
    $display("bytes placed per 1,000 cycles for the other connections: %.0f before, %.0f during the outage, lowest window %0d",
             before_mean, during_mean, lowest);
    if (before_mean < 0.8 * 20.0 * 1000.0)
      sb.error($sformatf("the other connections placed %.0f bytes per 1,000 cycles before the outage, of 20,000 offered",
                         before_mean));
    if (during_mean < 0.9 * before_mean)
      sb.error($sformatf("the other connections fell from %.0f to %.0f bytes per 1,000 cycles while link %0d was down",
                         before_mean, during_mean, down));
    if (real'(lowest) < 0.5 * before_mean)
      sb.error($sformatf("a window of 1,000 cycles placed %0d bytes for the other connections while link %0d was down, against %.0f before",
                         lowest, down, before_mean));

    env.wait_links(0);
    wait (cycle >= stop);
    env.wait_done(1000000);
  endtask

  // Mean and lowest of a set of windows against the rate before them, for the other connections
  function automatic void check_rate(string what, longint unsigned earlier[$],
                                     longint unsigned during[$], int down);
    real before_mean;
    real during_mean;
    longint unsigned lowest;
    before_mean = mean_of(earlier);
    during_mean = mean_of(during);
    lowest = during[0];
    foreach (during[i]) if (during[i] < lowest) lowest = during[i];
    $display("%s: bytes placed per 1,000 cycles for the other connections: %.0f before, %.0f during the outage, lowest window %0d",
             what, before_mean, during_mean, lowest);
    if (before_mean < 0.8 * 20.0 * 1000.0)
      sb.error($sformatf("the other connections placed %.0f bytes per 1,000 cycles before the outage, of 20,000 offered",
                         before_mean));
    if (during_mean < 0.9 * before_mean)
      sb.error($sformatf("the other connections fell from %.0f to %.0f bytes per 1,000 cycles while link %0d was down",
                         before_mean, during_mean, down));
    if (real'(lowest) < 0.5 * before_mean)
      sb.error($sformatf("a window of 1,000 cycles placed %0d bytes for the other connections while link %0d was down, against %.0f before",
                         lowest, down, before_mean));
  endfunction

  // A connection pinned to one path sends a 48 KB write whose packets 1, 3, 5, 7 and 9 the
  // fabric drops, and that link of both nodes goes down for 20,000 cycles as soon as its eleventh
  // packet has left, while the connections of link_down_pinned that are not on that path write
  // beside it. The NAKs of the lost
  // packets come back on the links that are up, so more resends fall due than the two the
  // connection may keep while its path is down, and its timer falls due too. Once the link is back
  // every lost packet must be resent, the write must complete, and the other connections must
  // keep their rate throughout.
  task automatic test_pinned_resend_down();
    localparam int PERIOD = 666;
    localparam int OUTAGE = 20000;
    localparam int PINNED = 1170;
    int down;
    int others[$];
    int key;
    longint unsigned stop;
    longint unsigned started;
    longint unsigned earlier[$];
    longint unsigned during[$];
    bit [PSN_W-1:0] psn0;
    bit [31:0] timeouts;
    bit [31:0] status;
    bit seen_down;
    qh_msg burst;
    qh_fault_rule rule[5];
    qh_tb_lane_pkg::qh_lane_group g[2];
    start(12, 1024 * 1024);
    check_stats = 0;
    fabric.strict_naks = 0;
    down = $urandom_range(N_LINKS - 1, 0);
    for (int n = 0; n < 2; n++) g[n] = qh_tb_lane_pkg::group_of(n);
    env.connect(0, PINNED, 1, PINNED + 1000, 0, down);
    for (int p = 0; p < N_LINKS; p++)
      for (int k = 0; k < 3; k++) begin
        int conn;
        conn = 1100 + 10 * p + k;
        if (p == down) continue;
        env.connect(0, conn, 1, conn + 1000, 0, p);
        others.push_back(conn);
      end
    for (int k = 0; k < 4; k++) begin
      env.connect(0, 1150 + k, 1, 2150 + k, 1);
      others.push_back(1150 + k);
    end

    stop = cycle + 12000 + 10000 + OUTAGE + 8000;
    foreach (others[i]) begin
      automatic int conn = others[i];
      fork
        timed_writes(0, conn, 1024, PERIOD, stop);
      join_none
    end

    env.cycles(12000);
    placed_windows(0, others, 10, earlier);

    key = conn_key(0, PINNED);
    psn0 = first_psn(0, PINNED);
    for (int i = 0; i < 5; i++) begin
      rule[i] = fabric.add_rule(FAULT_DROP);
      rule[i].kind = FRAME_DATA;
      rule[i].node = 0;
      rule[i].conn = PINNED;
      rule[i].retrans = 0;
      rule[i].psn = longint'(PSN_W'(psn0 + PSN_W'(2 * i + 1)));
    end
    read_stat(0, EV_TIMEOUT, timeouts);
    env.post_std(0, PINNED, 48 * 1024);
    burst = last_msg();
    started = cycle;
    while (!(fabric.sent_end.exists(key) && PSN_W'(fabric.sent_end[key] - psn0) >= PSN_W'(11))) begin
      if (cycle - started > 20000) break;
      env.cycles(1);
    end
    if (!fabric.sent_end.exists(key) || PSN_W'(fabric.sent_end[key] - psn0) < PSN_W'(11))
      sb.error("test setup: the pinned write did not send eleven packets");

    $display("cycle %0d: link %0d of both nodes restarts for %0d cycles", cycle, down, OUTAGE);
    for (int n = 0; n < 2; n++) g[n].peer_restart(down, OUTAGE);
    seen_down = 0;
    for (int i = 0; i < 50 && !seen_down; i++) begin
      drv[0].read_ok(REG_STATUS, status);
      seen_down = !status[down];
    end
    if (!seen_down)
      sb.error($sformatf("node 0: link %0d still up after its switch port restarted", down));
    placed_windows(0, others, OUTAGE / 1000 - 1, during);
    check_rate("pinned_resend_down", earlier, during, down);
    stat_delta(0, EV_TIMEOUT, timeouts, 1, 1);

    for (int n = 0; n < 2; n++) env.wait_links(n);
    wait (cycle >= stop);
    env.wait_done(1000000);
    for (int i = 0; i < 5; i++) begin
      int psn;
      psn = int'(PSN_W'(psn0 + PSN_W'(2 * i + 1)));
      if (rule[i].hits != 1)
        sb.error($sformatf("test setup: PSN %h of the pinned write was dropped %0d times", psn,
                           rule[i].hits));
      if (!fabric.resends_at[key].exists(psn))
        sb.error($sformatf("lost PSN %h of the pinned write was never resent", psn));
    end
    if (burst.seen_status != CQE_OK)
      sb.error($sformatf("pinned write completed with status %0d", burst.seen_status));
  endtask

  // Connections pinned to every path write both ways beside sprayed ones while both nodes go to
  // one path of four links and back. Under one path every pinned connection sends on path 0, so
  // those pinned to paths 1 to 3 must keep sending, and a change is neither a loss nor a reason
  // to resend.
  task automatic test_pinned_regroup();
    int a[$];
    int b[$];
    longint unsigned stop;
    qh_tb_lane_pkg::qh_lane_group g[2];
    start(12);
    for (int n = 0; n < 2; n++) begin
      g[n] = qh_tb_lane_pkg::group_of(n);
      g[n].pinned_paths = 1;
    end
    for (int p = 0; p < N_LINKS; p++)
      for (int k = 0; k < 2; k++) begin
        a.push_back(1200 + 10 * p + k);
        b.push_back(2200 + 10 * p + k);
        env.connect(0, a[$], 1, b[$], 0, p);
      end
    for (int k = 0; k < 4; k++) begin
      a.push_back(1250 + k);
      b.push_back(2250 + k);
      env.connect(0, a[$], 1, b[$], 1);
    end

    stop = cycle + 4000 + 16000 + 6000;
    foreach (a[i]) begin
      automatic int ca = a[i];
      automatic int cb = b[i];
      fork
        writes_until(0, ca, stop, 2000, 4000);
        writes_until(1, cb, stop, 2000, 4000);
      join_none
    end

    env.cycles(4000);
    for (int n = 0; n < 2; n++)
      foreach (g[n].pinned_frames[m, p]) g[n].pinned_frames[m][p] = 0;
    $display("cycle %0d: LINK_MODE one path of four links", cycle);
    fork
      drv[0].write_ok(REG_LINK_MODE, 32'hF2);
      begin
        env.cycles($urandom_range(200, 0));
        drv[1].write_ok(REG_LINK_MODE, 32'hF2);
      end
    join
    env.cycles(16000);
    for (int n = 0; n < 2; n++)
      for (int p = 1; p < N_LINKS; p++)
        if (g[n].pinned_frames[2][p] == 0)
          sb.error($sformatf("node %0d: no frame of a connection pinned to path %0d left under one path",
                             n, p));
    $display("frames of pinned connections under one path, node 0: %0d %0d %0d %0d, node 1: %0d %0d %0d %0d",
             g[0].pinned_frames[2][0], g[0].pinned_frames[2][1], g[0].pinned_frames[2][2],
             g[0].pinned_frames[2][3], g[1].pinned_frames[2][0], g[1].pinned_frames[2][1],
             g[1].pinned_frames[2][2], g[1].pinned_frames[2][3]);

    $display("cycle %0d: LINK_MODE four one-link paths", cycle);
    fork
      drv[1].write_ok(REG_LINK_MODE, 32'hF0);
      begin
        env.cycles($urandom_range(200, 0));
        drv[0].write_ok(REG_LINK_MODE, 32'hF0);
      end
    join
    wait (cycle >= stop);
    env.wait_done(1000000);
    for (int n = 0; n < 2; n++)
      if (g[n].markers_in != 8 || g[n].markers_out != 8)
        sb.error($sformatf("node %0d: %0d markers from the design and %0d to it, expected 8", n,
                           g[n].markers_in, g[n].markers_out));
    expect_clean_links("pinned_regroup");
  endtask

  // A 1 MB read on a connection pinned to path 2 loses link 2 of both nodes once part of its
  // response is placed, for 20,000 cycles, longer than RETRY_TIMEOUT times RETRY_LIMIT + 1. The
  // read must complete with status 2 and the write behind it with status 3. Both ends count one
  // RETRY_EXCEEDED, the requester for the read and the responder for the responses it drops,
  // and CTX_CMD must then succeed on both ends because nothing keeps the context pinned.
  task automatic test_read_path_down();
    localparam int OUTAGE = 20000;
    qh_tb_lane_pkg::qh_lane_group g[2];
    qh_msg read;
    qh_msg behind;
    bit [31:0] retry[2];
    bit [31:0] conn_error;
    bit [31:0] status;
    bit seen_down;
    longint unsigned started;
    start_reads(12);
    check_stats = 0;
    fabric.strict_naks = 0;
    set_reg_all(REG_RETRY_TIMEOUT, 1500);
    set_reg_all(REG_RETRY_LIMIT, 3);
    env.connect(0, 760, 1, 860, 0, 2);
    for (int n = 0; n < 2; n++) begin
      g[n] = qh_tb_lane_pkg::group_of(n);
      read_stat(n, EV_RETRY_EXCEEDED, retry[n]);
    end
    read_stat(0, EV_CONN_ERROR, conn_error);

    env.post_read(0, 760, 1024 * 1024);
    read = last_msg();
    env.post_std(0, 760, 3000);
    behind = last_msg();

    // The write must be placed and acknowledged before the outage, so that the read alone holds
    // the retry limit. A write still unacknowledged would hold una instead, and the read would then
    // complete flushed. The wait covers ACK_TIMER and the link delays.
    started = cycle;
    while (read.bytes_landed == 0 || behind.bytes_landed < behind.bytes_required) begin
      if (cycle - started > 200000) break;
      env.cycles(1);
    end
    env.cycles(1000);
    if (read.bytes_landed == 0 || read.bytes_landed >= read.bytes_required / 2)
      sb.error("test setup: the read was not partly placed when the link went down");
    if (behind.bytes_landed < behind.bytes_required)
      sb.error("test setup: the write behind the read was not placed when the link went down");
    $display("cycle %0d: link 2 down, %0d of %0d read bytes placed", cycle, read.bytes_landed,
             read.bytes_required);

    // From here the bytes not yet placed may stay so
    read.exp_status = CQE_RETRY_EXCEEDED;
    behind.exp_status = CQE_FLUSHED;
    sb.release_message(read);
    sb.release_message(behind);
    model.nodes[0].conns[760].errored = 1;
    for (int n = 0; n < 2; n++) g[n].peer_restart(2, OUTAGE);
    seen_down = 0;
    for (int i = 0; i < 50 && !seen_down; i++) begin
      drv[1].read_ok(REG_STATUS, status);
      seen_down = !status[2];
    end
    if (!seen_down) sb.error("node 1: link 2 still up after the switch port restarted");
    env.cycles(OUTAGE);
    for (int n = 0; n < 2; n++) env.wait_links(n);
    wait_sends(400000);

    if (read.seen_status != CQE_RETRY_EXCEEDED)
      sb.error($sformatf("read completed with status %0d, expected %0d", read.seen_status,
                         CQE_RETRY_EXCEEDED));
    if (behind.seen_status != CQE_FLUSHED)
      sb.error($sformatf("write behind the read completed with status %0d, expected %0d",
                         behind.seen_status, CQE_FLUSHED));
    for (int n = 0; n < 2; n++) stat_delta(n, EV_RETRY_EXCEEDED, retry[n], 1);
    stat_delta(0, EV_CONN_ERROR, conn_error, 1);

    // Node 1 still sends responses it picked before its retry limit once the path is back, and
    // node 0 drops them only while its cached copy is in error. CTX_CMD drops that copy without
    // writeback and the record still holds resp_epsn 0, so node 0 is dropped last, once the links
    // are quiet.
    wait_quiet("read_path_down");
    env.invalidate(1, 860);
    env.invalidate(0, 760);
  endtask
