// Striped paths against a per-lane link partner (+stripe_partner), included in qh_tb_tests

  // No data flit on any link for 1,000 cycles and nothing left in the fabric, then long enough
  // for a credit flit on every link
  task automatic wait_quiet(string what);
    for (int waited = 0; cycle - fabric.last_data_flit < QUIET_CYCLES || frames_in_fabric();
         waited += 16) begin
      if (waited > QUIET_LIMIT) begin
        sb.error($sformatf("%s: the links were never quiet for %0d cycles in %0d", what,
                           QUIET_CYCLES, QUIET_LIMIT));
        return;
      end
      env.cycles(16);
    end
    env.cycles(600);
  endtask

  // 4 KB writes both ways under one grouping. The partner must have sent whole words on every
  // path, the design striped frames towards it, and every link must give its credit back.
  task automatic stripe_phase(int conns[$], int width_log2, string what);
    qh_tb_lane_pkg::qh_lane_group g[2];
    longint unsigned words[2];
    longint unsigned striped[2];
    for (int n = 0; n < 2; n++) begin
      g[n] = qh_tb_lane_pkg::group_of(n);
      words[n] = g[n].wide_words;
      striped[n] = g[n].striped_flits;
      g[n].exact_padding = 1;
    end
    lane_traffic(conns, 6, 4096, 4096);
    env.wait_done(1000000);
    wait_quiet(what);
    for (int n = 0; n < 2; n++) begin
      $display("%s, width log2 %0d: node %0d took %0d whole words, sent %0d striped flits", what,
               width_log2, n, g[n].wide_words - words[n], g[n].striped_flits - striped[n]);
      if (g[n].rx_mode != width_log2 || g[n].tx_mode != width_log2)
        sb.error($sformatf("%s: node %0d groups %0d and %0d, expected %0d", what, n, g[n].rx_mode,
                           g[n].tx_mode, width_log2));
      if (g[n].wide_words == words[n])
        sb.error($sformatf("%s: node %0d never took a whole word in one cycle", what, n));
      if (g[n].striped_flits == striped[n])
        sb.error($sformatf("%s: node %0d sent no striped frame", what, n));
      g[n].check_credit_balance(what);
      g[n].exact_padding = 0;
    end
  endtask

  task automatic wait_grouping(int width_log2, string what);
    qh_tb_lane_pkg::qh_lane_group g[2];
    for (int n = 0; n < 2; n++) g[n] = qh_tb_lane_pkg::group_of(n);
    for (int waited = 0; g[0].rx_mode != width_log2 || g[0].tx_mode != width_log2 ||
         g[1].rx_mode != width_log2 || g[1].tx_mode != width_log2; waited += 16) begin
      if (waited > 20000) begin
        sb.error($sformatf("%s: the grouping did not come back to width log2 %0d", what,
                           width_log2));
        return;
      end
      env.cycles(16);
    end
  endtask

  // +stripe_width gives the grouping, 1 for two paths of two links and 2 for one path of four.
  // +stripe_change then moves to the other one while writes run, and +stripe_init restarts the
  // switch ports of one link of both nodes in mid-traffic.
  task automatic test_stripe_partner();
    int conns[$] = '{460, 461, 462, 463, 464, 465, 466, 467};
    int width;
    bit restarted;
    qh_tb_lane_pkg::qh_lane_group g[2];
    if (!$value$plusargs("stripe_width=%d", width)) width = 1;
    start(12);
    for (int n = 0; n < 2; n++) g[n] = qh_tb_lane_pkg::group_of(n);
    if (!g[0].wide_tx || !g[0].lane_credits)
      sb.error("test setup: the run needs +stripe_partner");
    foreach (conns[i]) env.connect(0, conns[i], 1, conns[i] + 1000, 1);
    set_grouping(width);
    stripe_phase(conns, width, "steady");

    if ($test$plusargs("stripe_change")) begin
      width = 3 - width;
      fork
        lane_traffic(conns, 4, 4096, 4096);
        begin
          env.cycles($urandom_range(3000, 1000));
          $display("cycle %0d: LINK_MODE width log2 %0d under traffic", cycle, width);
          set_grouping(width);
        end
      join
      env.wait_done(1000000);
      stripe_phase(conns, width, "after the change");
    end

    if ($test$plusargs("stripe_init")) begin
      int link;
      link = $urandom_range(N_LINKS - 1, 0);
      fork
        lane_traffic(conns, 4, 4096, 4096);
        begin
          env.cycles($urandom_range(3000, 1000));
          $display("cycle %0d: switch ports of link %0d restart under width log2 %0d", cycle,
                   link, width);
          for (int n = 0; n < 2; n++) g[n].peer_restart(link, 300);
        end
      join
      env.wait_done(1000000);
      for (int n = 0; n < 2; n++) env.wait_links(n);
      wait_grouping(width, "after the init");
      stripe_phase(conns, width, "after the init");
      restarted = 1;
    end

    set_grouping(0);
    wait_quiet("back on one-link paths");
    for (int n = 0; n < 2; n++) g[n].check_credit_balance("back on one-link paths");
    if (!restarted) expect_clean_links("stripe_partner");
  endtask

  // Frames queued at the switch towards node n on path p of width log2 w, the one going out
  // included
  function automatic int queued_towards(int n, int p, int w);
    qh_tb_lane_pkg::qh_lane_group g;
    int count;
    g = qh_tb_lane_pkg::group_of(n);
    count = g.cur[p << w] != null;
    for (int l = p << w; l < (p + 1) << w; l++)
      count += fabric.port_q[fabric.port(n, l, VC_REQ)].size();
    return count;
  endfunction

  // Node 0 writes 4 KB from page-aligned sources to page-aligned destinations on 16 sprayed
  // connections while the switch holds every frame towards node 1. Once the connections have
  // filled their message tables the switch lets the backlog go, a word of W flits a cycle on
  // every path as far as node 1's lane credit allows, and we measure what node 1 places from its
  // first placement after that until a path towards it runs out of frames.
  //
  // A path of W links carries W flits a cycle, so the four links carry 64 bytes a cycle in any
  // grouping. A 4,096-byte frame is 259 flits, padded to 260 on a path of two or four links, so
  // the links can bring in 4,096 / 260 x 16 = 63.0 bytes a cycle (201.6 Gb/s). Each write lands
  // in 64 line-aligned beats of the 64-byte master, 64 bytes a cycle, so the framing is the
  // bound. The floor is the 190 Gb/s write payload requirement: a path of W links carries as much
  // as W one-link paths, so a grouping must not cost the figure the four sprayed links reach.
  task automatic test_stripe_rx_rate();
    localparam int CONNS = 16;
    localparam int WRITES = 24;
    localparam real FLOOR_GBPS = 190.0;
    int width;
    int paths;
    int backlog;
    int least;
    longint unsigned bytes_first;
    longint unsigned bytes_end;
    longint unsigned first_at;
    longint unsigned end_at;
    longint unsigned released;
    longint unsigned words;
    real ceiling;
    real gbps;
    qh_tb_lane_pkg::qh_lane_group g[2];
    if (!$value$plusargs("stripe_width=%d", width)) width = 1;
    paths = N_LINKS >> width;
    start(12, 16 * 1024 * 1024);
    for (int n = 0; n < 2; n++) g[n] = qh_tb_lane_pkg::group_of(n);
    if (!g[1].wide_tx || !g[1].lane_credits) sb.error("test setup: the run needs +stripe_partner");
    // No timer may fall due while the switch holds the frames
    set_reg_all(REG_RETRY_TIMEOUT, 60000);
    for (int i = 0; i < CONNS; i++) env.connect(0, 100 + i, 1, 200 + 3 * i, 1);
    set_grouping(width);
    for (int n = 0; n < 2; n++) g[n].exact_padding = 1;

    g[1].hold_frames = 1;
    for (int k = 0; k < WRITES; k++)
      for (int i = 0; i < CONNS; i++) begin
        longint unsigned page;
        page = longint'(i * WRITES + k + 1) * 4096;
        env.post(0, 100 + i, WQE_WRITE, 4096, page - env.src_region[0].fbo,
                 page - env.dst_region[1].fbo, env.src_region[0].key(), env.dst_region[1].key());
      end
    for (int waited = 0, last = -1; waited < 40000; waited += 500) begin
      backlog = 0;
      for (int p = 0; p < paths; p++) backlog += queued_towards(1, p, width);
      if (backlog == last) break;
      last = backlog;
      env.cycles(500);
    end
    least = backlog;
    for (int p = 0; p < paths; p++)
      if (queued_towards(1, p, width) < least) least = queued_towards(1, p, width);
    $display("stripe_rx_rate: cycle %0d, %0d frames held towards node 1, %0d on its emptiest path",
             cycle, backlog, least);
    // Node 0 may open six writes on each connection, so fewer frames on a path mean that its
    // transmit stopped
    if (least < 16)
      sb.error($sformatf("node 0 sent only %0d frames on a path towards node 1 before they were let go",
                         least));

    words = g[1].wide_words;
    bytes_first = 0;
    first_at = 0;
    released = cycle;
    g[1].hold_frames = 0;
    end_at = 0;
    while (end_at == 0 && cycle - released < 200000) begin
      longint unsigned bytes;
      env.cycles(1);
      bytes = sb.node_bytes.exists(1) ? sb.node_bytes[1] : 0;
      if (first_at == 0 && bytes != 0) begin
        first_at = cycle;
        bytes_first = bytes;
      end
      for (int p = 0; p < paths; p++) if (queued_towards(1, p, width) == 0) end_at = cycle;
      bytes_end = bytes;
    end
    if (first_at == 0 || end_at <= first_at + 1000)
      sb.error($sformatf("test setup: node 1 placed from cycle %0d and a path ran dry at %0d",
                         first_at, end_at));
    ceiling = 4096.0 / (260.0 * 16.0) * 64.0 * 8.0 / 2.5;
    gbps = 0.0;
    if (end_at > first_at)
      gbps = real'(bytes_end - bytes_first) * 8.0 / (real'(end_at - first_at) * 2.5);
    $display("stripe_rx_rate: %0d paths of %0d links, node 1 placed %0d bytes in %0d cycles from cycle %0d, %.1f Gb/s, %.2f bytes a cycle",
             paths, 1 << width, bytes_end - bytes_first, end_at - first_at, first_at, gbps,
             gbps * 2.5 / 8.0);
    $display("stripe_rx_rate: links and framing allow %.1f Gb/s (%.2f bytes a cycle), floor %.1f Gb/s, %0d whole words sent",
             ceiling, ceiling * 2.5 / 8.0, FLOOR_GBPS, g[1].wide_words - words);
    if (g[1].wide_words == words) sb.error("stripe_rx_rate: the switch never sent a whole word");
    if (gbps < FLOOR_GBPS)
      sb.error($sformatf("node 1 placed %.1f Gb/s from paths of %0d links, below the %.1f Gb/s floor",
                         gbps, 1 << width, FLOOR_GBPS));

    env.wait_done(1000000);
    wait_quiet("stripe_rx_rate");
    for (int n = 0; n < 2; n++) begin
      g[n].check_credit_balance("stripe_rx_rate");
      g[n].exact_padding = 0;
    end
  endtask
