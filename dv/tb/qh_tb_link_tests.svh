  // Link load tests: small frames on one link, grouping changes under traffic, striped throughput

  qh_event_e clean_events[$] = '{EV_DROP_BUSY, EV_DROP_CRC, EV_DROP_FRAMING, EV_DROP_FIELD,
                                 EV_DROP_WINDOW, EV_DROP_DUP, EV_TX_RETRANS, EV_TIMEOUT};

  // Nothing refused, dropped or resent on a fabric that loses nothing
  // A run that stalls a link past RETRY_TIMEOUT may see timer resends, which it allows
  task automatic expect_clean_links(string what, bit allow_resends = 0);
    bit [31:0] value;
    for (int n = 0; n < num_nodes; n++) begin
      foreach (clean_events[i]) begin
        if (allow_resends && clean_events[i] inside {EV_TX_RETRANS, EV_TIMEOUT, EV_DROP_DUP})
          continue;
        read_stat(n, clean_events[i], value);
        if (value != 0)
          sb.error($sformatf("%s: node %0d STAT %s is %0d", what, n, clean_events[i].name(), value));
      end
      if (fabric.nak_reason_from[n][NAK_LOST] != 0)
        sb.error($sformatf("%s: node %0d sent %0d lost NAKs", what, n,
                           fabric.nak_reason_from[n][NAK_LOST]));
    end
    if (allow_resends)
      $display("%s: %0d packets resent by the timer", what, fabric.retrans_frames);
    else if (fabric.retrans_frames != 0)
      sb.error($sformatf("%s: %0d packets resent with nothing lost", what, fabric.retrans_frames));
  endtask

  // Zero-byte writes, 1-byte sends, 1-byte reads and their acknowledgments and responses in both
  // directions on path 0 alone, behind host writes that take their time
  task automatic flood_stream(int n, int conn, int count);
    for (int i = 0; i < count; i++) begin
      case ($urandom_range(2, 0))
        0: env.post_std(n, conn, 0);
        1: post_send(n, conn, 1);
        default: env.post_read(n, conn, 1);
      endcase
      if ($urandom_range(7, 0) == 0) env.cycles($urandom_range(40, 0));
    end
  endtask

  task automatic test_flood();
    int a[$];
    int b[$];
    int count;
    longint unsigned frames_before;
    if (!$value$plusargs("flood_count=%d", count)) count = 150;
    for (int n = 0; n < 2; n++) begin
      knobs.aw_stall_pct[n] = 50;
      knobs.w_stall_pct[n] = 50;
      knobs.b_bubble_pct[n] = 50;
    end
    start_reads(12);
    for (int n = 0; n < 2; n++) begin
      drv[n].write_ok(REG_LINK_MODE, 32'h10);
      add_ring(n, 0, 8, 6, 1, 256);
      fork
        automatic int node = n;
        ring_software(node, 0, 64);
      join_none
    end
    env.cycles(2000);
    for (int i = 0; i < 8; i++) begin
      int ca;
      int cb;
      ca = 3000 + 17 * i;
      cb = 5000 + 11 * i;
      a.push_back(ca);
      b.push_back(cb);
      env.connect(0, ca, 1, cb, i % 2, 0);
      set_rring(0, ca, 0);
      set_rring(1, cb, 0);
    end
    frames_before = fabric.frames;
    fork
      begin
        foreach (a[i]) begin
          automatic int ca = a[i];
          automatic int cb = b[i];
          fork
            flood_stream(0, ca, count);
            flood_stream(1, cb, count);
          join_none
        end
        wait fork;
      end
    join
    wait_sends(3000000);
    for (int n = 0; n < 2; n++)
      for (int l = 1; l < N_LINKS; l++)
        if (fabric.link_flits[n][l] != 0)
          sb.error($sformatf("node %0d: %0d flits on link %0d, which no enabled path uses", n,
                             fabric.link_flits[n][l], l));
    $display("flood: %0d frames, %0d acknowledgments", fabric.frames - frames_before,
             fabric.ack_frames);
    expect_clean_links("flood");
  endtask

  // Every grouping in turn on both nodes, twice, with sprayed and pinned connections busy in
  // both directions. A change is neither a loss nor a reason to resend.
  task automatic test_mode_cycle();
    int a[$];
    int b[$];
    int widths[8] = '{1, 2, 1, 0, 1, 2, 1, 0};
    bit done_streaming;
    start(12);
    pairs(8, a, b, 1);
    for (int i = 0; i < 8; i++) begin
      int ca;
      int cb;
      ca = 20000 + i;
      cb = 30000 + i;
      a.push_back(ca);
      b.push_back(cb);
      env.connect(0, ca, 1, cb, 0, i % N_PATHS);
    end
    fork
      begin
        streams(a, b, 10, 400, 16384);
        done_streaming = 1;
      end
    join_none
    foreach (widths[i]) begin
      int w;
      w = widths[i];
      env.cycles($urandom_range(6000, 3000));
      $display("cycle %0d: LINK_MODE width log2 %0d", cycle, w);
      fork
        drv[0].write_ok(REG_LINK_MODE, 32'hF0 | 32'(w));
        begin
          env.cycles($urandom_range(300, 0));
          drv[1].write_ok(REG_LINK_MODE, 32'hF0 | 32'(w));
        end
      join
    end
    wait (done_streaming);
    env.wait_done(3000000);
    for (int n = 0; n < num_nodes; n++) begin
      qh_tb_lane_pkg::qh_lane_group g;
      g = qh_tb_lane_pkg::group_of(n);
      // The last change may still be draining when the traffic is done
      for (int c = 0; c < 20000 && (g.markers_in < 4 * 8 || g.markers_out < 4 * 8); c++)
        env.cycles(1);
      if (g.markers_in != 4 * 8 || g.markers_out != 4 * 8 || g.striped_flits == 0)
        sb.error($sformatf("node %0d: %0d markers from the design, %0d to it, %0d striped flits",
                           n, g.markers_in, g.markers_out, g.striped_flits));
    end
    expect_clean_links("mode_cycle");
  endtask

  // Payload placed at node 1 between its first and last placement since the last call
  function automatic real placed_gbps(output longint unsigned bytes);
    longint unsigned span;
    bytes = sb.node_bytes.exists(1) ? sb.node_bytes[1] : 0;
    span = bytes != 0 ? sb.last_landed[1] - sb.first_landed[1] + 1 : 1;
    sb.node_bytes.delete(1);
    return real'(bytes) * 8.0 / (real'(span) * 2.5);
  endfunction

  // 16 x 16 writes of 4,096 bytes on 16 sprayed connections, from page batch onwards
  task automatic grouped_batch(int batch);
    for (int k = 0; k < 16; k++)
      for (int i = 0; i < 16; i++) begin
        longint unsigned page;
        page = longint'(batch * 256 + i * 16 + k + 1) * 4096;
        env.post(0, 100 + i, WQE_WRITE, 4096, page - env.src_region[0].fbo,
                 page - env.dst_region[1].fbo, env.src_region[0].key(), env.dst_region[1].key());
      end
    env.wait_done(3000000);
  endtask

  // The same traffic on four one-link paths and then on paths of 2 ** width_log2 links. Striping
  // must carry within 5 % of the sprayed figure.
  task automatic test_throughput_grouped(int width_log2);
    real sprayed;
    real grouped;
    longint unsigned bytes;
    start(12, 16 * 1024 * 1024);
    for (int i = 0; i < 16; i++) env.connect(0, 100 + i, 1, 200 + 3 * i, 1);
    grouped_batch(0);
    sprayed = placed_gbps(bytes);
    $display("throughput on four one-link paths: %0d bytes, %.1f Gb/s", bytes, sprayed);
    if (bytes != 16 * 16 * 4096) sb.error($sformatf("%0d bytes placed on one-link paths", bytes));

    for (int n = 0; n < 2; n++) drv[n].write_ok(REG_LINK_MODE, 32'hF0 | 32'(width_log2));
    for (int n = 0; n < 2; n++) expect_reg(n, REG_LINK_MODE, 32'hF0 | 32'(width_log2));
    env.cycles(2000);
    grouped_batch(1);
    grouped = placed_gbps(bytes);
    $display("throughput on %0d paths of %0d links: %0d bytes, %.1f Gb/s, %.1f %% of one-link paths",
             4 >> width_log2, 1 << width_log2, bytes, grouped, 100.0 * grouped / sprayed);
    if (bytes != 16 * 16 * 4096)
      sb.error($sformatf("%0d bytes placed on paths of %0d links", bytes, 1 << width_log2));
    if (grouped < 0.95 * sprayed)
      sb.error($sformatf("paths of %0d links carry %.1f Gb/s, below 95 %% of %.1f Gb/s on one-link paths",
                         1 << width_log2, grouped, sprayed));
  endtask
