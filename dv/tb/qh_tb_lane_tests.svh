// Striped paths lane by lane: per-lane credit, skew, padding and inits under every grouping,
// included in the qh_tb_tests class

  task automatic set_grouping(int width_log2);
    qh_tb_lane_pkg::qh_lane_group g[2];
    int markers;
    for (int n = 0; n < 2; n++) g[n] = qh_tb_lane_pkg::group_of(n);
    markers = g[0].markers_in + g[0].markers_out + g[1].markers_in + g[1].markers_out;
    for (int n = 0; n < 2; n++) drv[n].write_ok(REG_LINK_MODE, 32'hF0 | 32'(width_log2));
    // No markers when both ends already run this grouping
    if (g[0].rx_mode == width_log2 && g[1].rx_mode == width_log2 && g[0].tx_mode == width_log2 &&
        g[1].tx_mode == width_log2)
      return;
    for (int waited = 0; g[0].markers_in + g[0].markers_out + g[1].markers_in +
         g[1].markers_out < markers + 16; waited += 16) begin
      if (waited > 8000) begin
        sb.error($sformatf("markers of the change to width log2 %0d did not pass both ways",
                           width_log2));
        break;
      end
      env.cycles(16);
    end
    for (int n = 0; n < 2; n++)
      if (g[n].rx_mode != width_log2 || g[n].tx_mode != width_log2)
        sb.error($sformatf("node %0d: the switch groups %0d and %0d after the change to %0d", n,
                           g[n].rx_mode, g[n].tx_mode, width_log2));
  endtask

  task automatic lane_rules(bit on);
    for (int n = 0; n < 2; n++) begin
      qh_tb_lane_pkg::qh_lane_group g;
      g = qh_tb_lane_pkg::group_of(n);
      g.exact_padding = on;
    end
  endtask

  // Writes both ways on sprayed connections, count per connection, lengths from 0 to max_length
  task automatic lane_traffic(int conns[$], int count, int min_length, int max_length);
    fork
      begin
        foreach (conns[i]) begin
          automatic int c = conns[i];
          fork
            for (int k = 0; k < count; k++) begin
              env.post_std(0, c, $urandom_range(max_length, min_length));
              env.post_std(1, c + 1000, $urandom_range(max_length, min_length));
            end
          join_none
        end
        wait fork;
      end
    join
  endtask

  // The switch stops the credit flits of lane 2 of each node's path while 4 KB writes run on
  // one path of four links, and then of lane 1 on two paths of two links. Every flit must keep to
  // its own lane's credit, so the whole path waits for lane 2.
  task automatic test_lane_credit_stall();
    int conns[$] = '{400, 401, 402, 403};
    int stalled[2] = '{2, 1};
    int widths[2] = '{2, 1};
    start(12);
    foreach (conns[i]) env.connect(0, conns[i], 1, conns[i] + 1000, 1);
    foreach (widths[w]) begin
      int lane;
      lane = stalled[w];
      set_grouping(widths[w]);
      lane_rules(1);
      for (int n = 0; n < 2; n++) begin
        qh_tb_lane_pkg::qh_lane_group g;
        g = qh_tb_lane_pkg::group_of(n);
        g.least_credit[lane] = RXBUF_FLITS;
        g.hold_until[lane] = cycle + 6000;
      end
      lane_traffic(conns, 12, 3000, 4096);
      env.wait_done(1000000);
      for (int n = 0; n < 2; n++) begin
        qh_tb_lane_pkg::qh_lane_group g;
        int least;
        g = qh_tb_lane_pkg::group_of(n);
        least = g.least_credit[lane];
        $display("width log2 %0d: node %0d left at least %0d credits on lane %0d while its credit was held",
                 widths[w], n, least, lane);
        // A frame start needs the floor, so a path that waited for the lane came below it
        if (least >= FRAME_CREDIT_MIN)
          sb.error($sformatf("node %0d: lane %0d never ran short of credit, so the stall was not reached",
                             n, lane));
      end
      // Trailing acknowledgments are charged under the rule they were sent under
      env.cycles(2000);
      lane_rules(0);
    end
    set_grouping(0);
    // The held lane stalls its path for longer than RETRY_TIMEOUT, so the timer may resend
    expect_clean_links("lane_credit_stall", 1);
  endtask

  // 16 cycles of skew between the lanes towards each node, on two paths of two links and on one
  // path of four
  task automatic test_lane_skew();
    int conns[$] = '{410, 411, 412};
    int skews[N_LINKS] = '{16, 0, 9, 16};
    start(12);
    for (int n = 0; n < 2; n++) begin
      qh_tb_lane_pkg::qh_lane_group g;
      g = qh_tb_lane_pkg::group_of(n);
      for (int l = 0; l < N_LINKS; l++) g.skew[l] = skews[(l + n) % N_LINKS];
    end
    foreach (conns[i]) env.connect(0, conns[i], 1, conns[i] + 1000, 1);
    for (int w = 1; w <= 2; w++) begin
      set_grouping(w);
      lane_rules(1);
      lane_traffic(conns, 10, 0, 9000);
      env.wait_done(1000000);
      // Trailing acknowledgments are charged under the rule they were sent under
      env.cycles(2000);
      lane_rules(0);
    end
    set_grouping(0);
    expect_clean_links("lane_skew");
  endtask

  // Frames of every length in flits modulo the width, from a bare header to 20 flits, on two
  // paths of two links and on one of four
  task automatic test_lane_padding();
    int conns[$] = '{420, 421};
    int residues[N_LINKS];
    start(12);
    foreach (conns[i]) env.connect(0, conns[i], 1, conns[i] + 1000, 1);
    for (int w = 1; w <= 2; w++) begin
      set_grouping(w);
      lane_rules(1);
      for (int length = 0; length <= 272; length += 16) begin
        foreach (conns[i]) begin
          env.post_std(0, conns[i], length == 0 ? 0 : length - i);
          env.post_std(1, conns[i] + 1000, length == 0 ? 0 : length - 1 + i);
        end
        residues[int'(frame_flits(PLEN_W'(length), 2'd0)) % N_LINKS]++;
      end
      env.wait_done(1000000);
      // Trailing acknowledgments are charged under the rule they were sent under
      env.cycles(2000);
      lane_rules(0);
    end
    foreach (residues[r])
      if (residues[r] == 0) sb.error($sformatf("test setup: no frame of %0d flits modulo 4", r));
    set_grouping(0);
    expect_clean_links("lane_padding");
  endtask

  // Writes both ways on the sprayed connections and on the connections pinned to each path of
  // the grouping
  task automatic init_traffic(int sprayed[$], int paths, int count, int max_length);
    int pinned[$];
    for (int p = 0; p < paths; p++) pinned.push_back(440 + p);
    fork
      lane_traffic(sprayed, count, 1, max_length);
      lane_traffic(pinned, 4 * count, 1, 600);
    join
  endtask

  // The switch ports of one link of both nodes restart together under each grouping while writes
  // run both ways, on sprayed connections and on a connection pinned to every path of the
  // grouping, as after a restart of the fabric. An init sends both directions of a node back to
  // one-link paths, and the configured grouping comes back through markers. Under two paths of
  // two links the restart is timed for a frame granted on path 1 behind the one going out, so
  // that it leaves on link 1 after the init and must be padded for one link there. Every path
  // carries writes before the init and again after it. The frames the restart cuts are matched
  // against the counters at the end (see compare_stats). +init_width runs one grouping only.
  task automatic test_init_groupings();
    int sprayed[$] = '{430, 431};
    int widths[$] = '{0, 1, 2};
    int restart_link[3] = '{2, 0, 3};
    int only;
    bit [31:0] status;
    bit [31:0] framing;
    qh_tb_lane_pkg::qh_lane_group g[2];
    start(12);
    for (int n = 0; n < 2; n++) g[n] = qh_tb_lane_pkg::group_of(n);
    foreach (sprayed[i]) env.connect(0, sprayed[i], 1, sprayed[i] + 1000, 1);
    for (int p = 0; p < N_PATHS; p++) env.connect(0, 440 + p, 1, 1440 + p, 0, p);
    if ($value$plusargs("init_width=%d", only)) widths = '{only};
    foreach (widths[i]) begin
      int w;
      int paths;
      int acks_before[2];
      int moved_before;
      longint unsigned flits_before[2][N_PATHS];
      w = widths[i];
      paths = N_LINKS >> w;
      set_grouping(w);
      for (int n = 0; n < 2; n++) acks_before[n] = g[n].init_acks_in;
      moved_before = fabric.regrouped[0][1] + fabric.regrouped[1][1];
      for (int n = 0; n < 2; n++)
        for (int p = 0; p < paths; p++) flits_before[n][p] = fabric.link_flits[n][p << w];
      fork
        init_traffic(sprayed, paths, 6, 9000);
        begin
          // Every path carries writes both ways before the init
          for (int waited = 0; waited < 40000; waited += 16) begin
            bit all;
            all = 1;
            for (int n = 0; n < 2; n++)
              for (int p = 0; p < paths; p++)
                if (fabric.link_flits[n][p << w] == flits_before[n][p]) all = 0;
            if (all) break;
            env.cycles(16);
          end
          env.cycles($urandom_range(300, 0));
          // Path 1 going out with the next frame granted behind it
          if (w == 1)
            for (int waited = 0; waited < 20000; waited++) begin
              if ((fabric.granted_open[0][1] == 2 && fabric.headers_due[0][1] == 1) ||
                  (fabric.granted_open[1][1] == 2 && fabric.headers_due[1][1] == 1))
                break;
              env.cycles(1);
            end
          $display("cycle %0d: width log2 %0d, switch ports of link %0d restart", cycle, w,
                   restart_link[w]);
          for (int n = 0; n < 2; n++)
            for (int p = 0; p < paths; p++)
              if (fabric.link_flits[n][p << w] == flits_before[n][p])
                sb.error($sformatf("test setup: node %0d sent no frame on path %0d before the init under width log2 %0d",
                                   n, p, w));
          for (int n = 0; n < 2; n++) g[n].peer_restart(restart_link[w], 300);
        end
      join
      env.wait_done(2000000);
      for (int n = 0; n < 2; n++) begin
        env.wait_links(n);
        if (g[n].init_acks_in - acks_before[n] != 1)
          sb.error($sformatf("node %0d: %0d init acknowledges for one restart", n,
                             g[n].init_acks_in - acks_before[n]));
      end
      // The design goes back to its configured grouping after the init
      env.cycles(3000);
      for (int n = 0; n < 2; n++) begin
        if (g[n].rx_mode != w)
          sb.error($sformatf("node %0d: sends in width log2 %0d after the init, configured %0d", n,
                             g[n].rx_mode, w));
        drv[n].read_ok(REG_STATUS, status);
        if (status[3:0] != 4'hF) sb.error($sformatf("node %0d: STATUS %h after the init", n, status));
      end
      $display("width log2 %0d: %0d frames granted on path 1 left in another grouping", w,
               fabric.regrouped[0][1] + fabric.regrouped[1][1] - moved_before);
      if (w == 1 && fabric.regrouped[0][1] + fabric.regrouped[1][1] == moved_before)
        sb.error("no frame granted on path 1 of two links left after the init, so the case was not reached");

      // Every path of the grouping carries writes both ways after the init
      for (int n = 0; n < 2; n++)
        for (int p = 0; p < paths; p++) flits_before[n][p] = fabric.link_flits[n][p << w];
      init_traffic(sprayed, paths, 2, 4000);
      env.wait_done(2000000);
      for (int n = 0; n < 2; n++)
        for (int p = 0; p < paths; p++)
          if (fabric.link_flits[n][p << w] == flits_before[n][p])
            sb.error($sformatf("node %0d: no frame on path %0d after the init under width log2 %0d",
                               n, p, w));
    end
    for (int n = 0; n < 2; n++) begin
      read_stat(n, EV_DROP_FRAMING, framing);
      $display("%s", $sformatf({"node %0d: DROP_FRAMING %0d, %0d frames cut towards it, node %0d ",
                                "resent %0d packets. Of its own frames our restarts cut %0d, %0d ",
                                "started at a pending port and %0d in its old grouping after our ",
                                "restart."}, n, framing, g[n].cut_frames, 1 - n,
                               fabric.retrans_from[1 - n], g[n].cut_out, g[n].pending_starts,
                               g[n].stale_frames));
      // A frame the design sent whole must fit the buffer it lands in
      if (g[n].misfits != 0)
        sb.error($sformatf("node %0d: %0d frames padded for more links than their link takes", n,
                           g[n].misfits));
      read_stat(n, EV_DROP_CRC, status);
      if (status != 0) sb.error($sformatf("node %0d: DROP_CRC %0d", n, status));
    end
    set_grouping(0);
  endtask
