// Striped paths against a link partner that charges every flit to its own link and sends a word
// a cycle (+stripe_partner), included in the qh_tb_tests class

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
    if (!restarted) expect_clean_links("stripe_partner");
  endtask
