  // Transmit tests: many large writes, later WQEs after a local fault, the sending end's rate

  // A run with writes posted is hung once nothing has completed for this long
  localparam int HANG_CYCLES = 50000;

  int posting;
  int posted_of[int];

  // Writes of 64 KB from random source byte offsets on one connection of node 0. The first
  // first_batch go out at once, and after them a new one whenever fewer than outstanding are open.
  task automatic keep_open(int conn, int first_batch, int outstanding, int total, int dst_align);
    qh_conn_state c;
    c = model.nodes[0].conns[conn];
    posted_of[conn] = 0;
    while (posted_of[conn] < total) begin
      if (posted_of[conn] >= first_batch && c.pending.size() >= outstanding) begin
        env.cycles(16);
        continue;
      end
      if (own_src.exists(conn)) post_own(conn, dst_align);
      else env.post_std(0, conn, 65536, -1, dst_align);
      posted_of[conn]++;
    end
    posting--;
  endtask

  // Posting and completion of the writes of every connection, with a progress watchdog
  task automatic run_writers(int conns[$], int first_batch, int outstanding, int total,
                             int dst_align);
    longint unsigned last_progress;
    int last_count;
    int last_bytes;
    posting = conns.size();
    foreach (conns[i]) begin
      automatic int conn = conns[i];
      fork
        keep_open(conn, first_batch, outstanding, total, dst_align);
      join_none
    end

    last_progress = cycle;
    last_count = sb.completions;
    last_bytes = sb.bytes_landed;
    while (posting != 0 || sb.outstanding() != 0) begin
      env.cycles(16);
      if (sb.completions != last_count || sb.bytes_landed != last_bytes) begin
        last_count = sb.completions;
        last_bytes = sb.bytes_landed;
        last_progress = cycle;
      end
      if (cycle - last_progress > HANG_CYCLES) begin
        sb.error($sformatf("watchdog: no placement or completion for %0d cycles, %0d writes outstanding",
                           HANG_CYCLES, sb.outstanding()));
        $display("  last progress at cycle %0d, %0d cycles after the first post, %0d bytes placed",
                 last_progress, last_progress - env.first_post, sb.bytes_landed);
        foreach (conns[i]) begin
          qh_conn_state c;
          c = model.nodes[0].conns[conns[i]];
          $display("  conn %0d: %0d writes posted, %0d completed", conns[i], posted_of[conns[i]],
                   posted_of[conns[i]] - c.pending.size());
        end
        $display("  %0d doorbells written", env.doorbells[0]);
        env.dump_stats();
        return;
      end
    end
    env.last_done = cycle;
  endtask

  function automatic void sprayed_conns(ref int conns[$]);
    for (int i = 0; i < 16; i++) conns.push_back(100 + i);
  endfunction

  // Source region of node 0 in MB, from +src_mb. A large one spreads the sources over more pages
  // than the TLB holds.
  function automatic longint unsigned source_bytes();
    int megabytes;
    if (!$value$plusargs("src_mb=%d", megabytes)) megabytes = 2;
    return longint'(megabytes) * 1024 * 1024;
  endfunction

  // 16 sprayed connections of node 0 keep three 64 KB writes each open, after a first batch of
  // first_batch. The far end is node 1.
  task automatic test_staging_deadlock(int first_batch);
    int conns[$];
    int writes;
    if (!$value$plusargs("writes=%d", writes)) writes = (first_batch > 3) ? 12 : 8;
    start(12, source_bytes());
    sprayed_conns(conns);
    foreach (conns[i]) env.connect(0, conns[i], 1, 200 + 3 * i, 1);
    run_writers(conns, first_batch, 3, writes, -1);
  endtask

  // Regions of connections that have a pair of their own, and the next free destination offset
  qh_region own_src[int];
  qh_region own_dst[int];
  longint unsigned own_next[int];

  // A 64 KB write from a random source byte offset in the connection's own source region, into
  // the pair's destination region if it has one and node 1's standard one otherwise
  task automatic post_own(int conn, int dst_align);
    qh_region src;
    qh_region dst;
    longint unsigned loff;
    longint unsigned roff;
    src = own_src[conn];
    loff = $urandom_range(int'(src.length) - 65536, 0);
    if (!own_dst.exists(conn)) begin
      roff = env.alloc_dst(1, 65536, dst_align);
      env.post(0, conn, WQE_WRITE, 65536, loff, roff, src.key(), env.dst_region[1].key());
      return;
    end
    dst = own_dst[conn];
    roff = env.align_offset(dst, own_next[conn] + 64 * $urandom_range(4, 0), -1);
    own_next[conn] = roff + 65536;
    if (own_next[conn] > dst.length)
      sb.error($sformatf("test setup: destination region of conn %0d exhausted", conn));
    env.post(0, conn, WQE_WRITE, 65536, loff, roff, src.key(), dst.key());
  endtask

  // The traffic of staging_deadlock with one instance, NODE_ID 1, as its own far end. Connections
  // 1, 3, ..., 31 send to 66, 68, ..., 96, and every pair has two protection domains, a 1 MB
  // source and a 1 MB destination of its own.
  task automatic test_staging_self(int first_batch);
    int conns[$];
    int writes;
    if (num_nodes != 1) sb.error($sformatf("staging_self needs +nodes=1, has %0d instances", num_nodes));
    if (!$value$plusargs("writes=%d", writes)) writes = (first_batch > 3) ? 12 : 8;
    model.nodes[0].node_id = 1;
    fabric.loopback = 1;
    foreach (knobs.path_delay[l]) knobs.path_delay[l] = 4;
    knobs.path_jitter = 36;
    knobs.free_hold_min = 4;
    knobs.free_hold_max = 24;
    knobs.wr_lat_min[0] = 20;
    knobs.wr_lat_max[0] = 60;
    knobs.r_interleave[0] = 1;
    env.power_on();
    env.configure(0, 12);
    env.wait_links(0);
    env.start_consumers();

    for (int i = 0; i < 16; i++) begin
      int sender;
      int receiver;
      bit [PSN_W-1:0] psn_s;
      bit [PSN_W-1:0] psn_r;
      qh_conn_state c;
      sender = 1 + 2 * i;
      receiver = 66 + 2 * i;
      psn_s = PSN_W'($urandom);
      psn_r = PSN_W'($urandom);
      env.pd[0] = PD_W'('h200 + 2 * i);
      own_src[sender] = env.add_region(0, 1024 * 1024, ACC_LOCAL_READ | ACC_LOCAL_WRITE);
      env.fill_random(0, own_src[sender]);
      c = env.add_conn(0, sender, 0, receiver, psn_s, psn_r);
      env.pd[0] = PD_W'('h201 + 2 * i);
      own_dst[sender] = env.add_region(0, 1024 * 1024, ACC_REMOTE_WRITE | ACC_LOCAL_READ);
      own_next[sender] = 0;
      c = env.add_conn(0, receiver, 0, sender, psn_r, psn_s);
      env.invalidate(0, sender);
      env.invalidate(0, receiver);
      conns.push_back(sender);
    end
    run_writers(conns, first_batch, 3, writes, -1);
  endtask

  // Both host memories answered as drawn. No ready was low against a valid, no response waited
  // once due, and read bursts went out whole in the order they fell due.
  function automatic void check_host_answers();
    for (int n = 0; n < 2; n++) begin
      qh_mem_counts c;
      real per_cycle;
      c = mem_counts[n];
      per_cycle = c.rd_beats == 0 ? 0.0 :
          real'(c.rd_beats) / real'(c.rd_last_beat - c.rd_first_beat + 1);
      $display("node %0d host: %0d read bursts, %0d beats, %.3f beats a cycle", n, c.rd_bursts,
               c.rd_beats, per_cycle);
      $display("node %0d host: %0d ready stalls, R idle %0d and B idle %0d cycles with one due", n,
               c.ready_stalls, c.rd_idle_due, c.wr_idle_due);
      $display("node %0d host: %0d bursts out of due order, %0d interleaved, rready low %0d cycles",
               n, c.rd_out_of_order, c.rd_interleaved, c.r_held);
      if (c.ready_stalls != 0 || c.rd_idle_due != 0 || c.wr_idle_due != 0)
        sb.error($sformatf("node %0d: host memory held back a transfer", n));
      if (c.rd_out_of_order != 0 || c.rd_interleaved != 0)
        sb.error($sformatf("node %0d: read bursts not answered whole in the order they fell due", n));
    end
  endfunction

  // 8 MB in 64 KB writes from random source offsets, six open per connection, to line-aligned
  // destinations at node 1. With +src_layout=own each connection reads from a 1 MB region of its
  // own instead of the shared one.
  task automatic test_tx_throughput();
    int conns[$];
    string layout;
    if (!$value$plusargs("src_layout=%s", layout)) layout = "shared";
    if (layout != "shared" && layout != "own") begin
      sb.error($sformatf("no source layout named %s", layout));
      return;
    end
    start(12, source_bytes());
    sprayed_conns(conns);
    foreach (conns[i]) env.connect(0, conns[i], 1, 200 + 3 * i, 1);
    if (layout == "own")
      foreach (conns[i]) begin
        own_src[conns[i]] = env.add_region(0, 1024 * 1024, ACC_LOCAL_READ | ACC_LOCAL_WRITE);
        env.fill_random(0, own_src[conns[i]]);
      end
    run_writers(conns, 0, 6, 8, 0);
    $display("source layout %s", layout);
    check_host_answers();
    if (sb.outstanding() == 0) measure(190, 0);
  endtask

  // Later WQEs of a connection whose message failed a local check

  int fault_case;

  // Destination lines of m at its peer, where no write may land from now on
  function automatic void bar_destination(qh_msg m);
    qh_node_state d;
    d = model.nodes[m.dst];
    for (int i = 0; i < m.length; i++)
      sb.bar_line(m.dst, model.translate(d, m.rkey, m.roffset + i) >> 6, cycle);
  endfunction

  // A write of node 0 from lkey and loff into node 1's destination region
  task automatic post_write(int conn, int length, bit [KEY_W-1:0] lkey, longint unsigned loff,
                            bit ring, int local_status = -1, bit barred = 0);
    longint unsigned roff;
    roff = env.alloc_dst(1, length);
    env.post(0, conn, WQE_WRITE, length, loff, roff, lkey, env.dst_region[1].key(), 0,
             local_status);
    if (barred) bar_destination(last_msg());
    if (ring) env.doorbell(0, model.nodes[0].conns[conn], env.epoch);
  endtask

  function automatic longint unsigned std_source(int length);
    return longint'($urandom_range(int'(env.src_region[0].length) - length - 128, 0));
  endfunction

  // No data frame on the links carries bytes of a later WQE
  function automatic void check_never_sent(int conn, qh_msg later[$]);
    foreach (fabric.kept[k]) begin
      qh_frame f;
      qh_hdr_t hdr;
      f = fabric.kept[k];
      hdr = qh_hdr_t'({f.flit[1], f.flit[0]});
      if (f.src != 0 || int'(hdr.src_conn) != conn) continue;
      foreach (later[j])
        if (hdr.rkey == later[j].rkey && longint'(hdr.roffset) >= later[j].roffset &&
            longint'(hdr.roffset) < later[j].roffset + later[j].length)
          sb.error($sformatf("conn %0d: wqe %0d left at psn %h after an earlier WQE failed locally",
                             conn, later[j].wqe_index, hdr.psn));
    end
  endfunction

  // One case: three writes, the middle or first of them failing, rung with one doorbell
  task automatic finish_fault_case(string name, int conn, qh_msg msgs[$], int failed);
    qh_msg later[$];
    string line;
    env.wait_done(400000);
    env.cycles(2000);
    for (int i = failed + 1; i < msgs.size(); i++) later.push_back(msgs[i]);
    check_never_sent(conn, later);
    line = $sformatf("case %0d (%s), conn %0d: statuses", fault_case, name, conn);
    foreach (msgs[i]) line = {line, $sformatf(" %0d", msgs[i].seen_status)};
    $display("%s", line);
    fault_case++;
  endtask

  // W0 of 100 bytes, W1 of 300 bytes whose lkey fails the local check, W2 of 100 bytes
  task automatic test_local_fault_next();
    string names[4] = '{"key tag", "protection domain", "local-read right", "bounds by one byte"};
    start(8);
    fabric.keep_frames = 1;
    foreach (names[k]) begin
      int conn;
      bit [KEY_W-1:0] lkey;
      longint unsigned loff;
      qh_region r;
      qh_msg msgs[$];
      conn = 600 + k;
      env.connect(0, conn, 1, 700 + k, 1);
      lkey = env.src_region[0].key();
      loff = std_source(300);
      case (k)
        0: lkey[KEY_W-1:REGION_IDX_W] = lkey[KEY_W-1:REGION_IDX_W] + 1;
        1: begin
          env.pd[0] = env.pd[0] + 1;
          r = env.add_region(0, 65536, ACC_LOCAL_READ);
          env.pd[0] = env.pd[0] - 1;
          env.fill_random(0, r);
          lkey = r.key();
          loff = 4096;
        end
        2: begin
          r = env.add_region(0, 65536, ACC_LOCAL_WRITE | ACC_REMOTE_READ);
          env.fill_random(0, r);
          lkey = r.key();
          loff = 4096;
        end
        default: begin
          r = env.add_region(0, 8192, ACC_LOCAL_READ);
          env.fill_random(0, r);
          lkey = r.key();
          loff = 8192 - 299;
        end
      endcase
      post_write(conn, 100, env.src_region[0].key(), std_source(100), 0);
      msgs.push_back(last_msg());
      post_write(conn, 300, lkey, loff, 0, CQE_LOCAL_ACCESS);
      msgs.push_back(last_msg());
      post_write(conn, 100, env.src_region[0].key(), std_source(100), 1, -1, 1);
      msgs.push_back(last_msg());
      finish_fault_case(names[k], conn, msgs, 1);
    end
  endtask

  // W0 of 2 to 6 packets whose last packet fails, by the region ending one byte early or by an
  // SLVERR on one payload read beat, then two writes of 100 bytes
  task automatic test_local_fault_last();
    start(8);
    fabric.keep_frames = 1;
    check_rx_stats = 0;
    for (int k = 0; k < 8; k++) begin
      int conn;
      int packets;
      int length;
      int status;
      bit bounds;
      longint unsigned loff;
      qh_region r;
      qh_msg msgs[$];
      conn = 620 + k;
      packets = 2 + k % 5;
      bounds = (k % 2) == 0;
      length = (packets - 1) * 256 + $urandom_range(256, 128);
      env.connect(0, conn, 1, 720 + k, 1);
      if (bounds) begin
        loff = $urandom_range(4000, 0);
        r = env.add_region(0, loff + length - 1, ACC_LOCAL_READ);
        status = CQE_LOCAL_ACCESS;
      end else begin
        longint unsigned line_va;
        r = env.add_region(0, 16384, ACC_LOCAL_READ);
        loff = $urandom_range(16384 - length, 0);
        // A line that lies wholly inside the last packet, so no earlier packet reads it
        line_va = (r.fbo + loff + (packets - 1) * 256 + 64) & ~64'd63;
        knobs.err_lo[0] = model.translate(model.nodes[0], r.key(), line_va - r.fbo);
        knobs.err_hi[0] = knobs.err_lo[0] + 64;
        status = CQE_HOST_ERROR;
      end
      env.fill_random(0, r);
      post_write(conn, length, r.key(), loff, 0, status);
      msgs.push_back(last_msg());
      post_write(conn, 100, env.src_region[0].key(), std_source(100), 0, -1, 1);
      msgs.push_back(last_msg());
      post_write(conn, 100, env.src_region[0].key(), std_source(100), 1, -1, 1);
      msgs.push_back(last_msg());
      finish_fault_case($sformatf("%0d packets, %s", packets, bounds ? "bounds" : "SLVERR"), conn,
                        msgs, 0);
      knobs.err_lo[0] = 0;
      knobs.err_hi[0] = 0;
    end
  endtask
