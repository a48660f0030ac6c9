// Send queue scheduling tests, included in the qh_tb_tests class

  // A write that rings its doorbell only when asked, so that work can pile up behind one doorbell
  task automatic post_held(int n, int conn, int length, bit ring);
    qh_conn_state c;
    longint unsigned loffset;
    c = model.nodes[n].conns[conn];
    loffset = $urandom_range(int'(env.src_region[n].length) - length - 128, 0);
    env.post(n, conn, WQE_WRITE, length, loffset, env.alloc_dst(c.peer_node, length),
             env.src_region[n].key(), env.dst_region[c.peer_node].key(), ring);
  endtask

  // Each connection gets more writes behind its one doorbell than a first fetch takes, so every
  // activation needs a slot. Doorbells of many connections in a row find the slot of the one
  // before still being taken, wait in the pending bitmap and are promoted from there. The
  // connections share one 64-bit word of the bitmap, so its sets and takes follow each other.
  task automatic test_pending();
    int a[$];
    start(12);
    // The whole run takes about 30,000 cycles, so a connection left pending shows up long before
    // the usual watchdog would fire
    qh_tb_pkg::knobs.stall_limit = 20000;
    for (int i = 0; i < 24; i++) begin
      a.push_back(7 * 64 + i);
      env.connect(0, a[i], 1, 1000 + 3 * i);
    end
    for (int round = 0; round < 2; round++) begin
      foreach (a[i]) begin
        for (int k = 0; k < 6; k++) post_held(0, a[i], $urandom_range(3000, 1), k == 5);
      end
    end
    env.wait_done(400000);
  endtask

  // Connections numbered past 1,024 fill bitmap word 20 on node 0 and word 40 on node 1. Each
  // posts its writes behind a single doorbell, so once qh_rel holds it at four messages it goes
  // on only through its unblock, which sets its pending bit, and a promotion from the bitmap. With
  // 32 connections of one word cycling this way, sets and takes of that word come in consecutive
  // cycles, and a bit lost there leaves its connection with work and nothing to wake it.
  task automatic test_pending_word();
    int a[$];
    int b[$];
    start(12);
    qh_tb_pkg::knobs.stall_limit = 20000;
    for (int i = 0; i < 32; i++) begin
      a.push_back(20 * 64 + 2 * i);
      b.push_back(40 * 64 + 63 - i);
      env.connect(0, a[i], 1, b[i]);
    end
    for (int round = 0; round < 3; round++) begin
      fork
        foreach (a[i]) begin
          int count;
          count = $urandom_range(16, 6);
          for (int k = 0; k < count; k++)
            post_held(0, a[i], $urandom_range(1024, 1), k == count - 1);
        end
        foreach (b[i]) begin
          int count;
          count = $urandom_range(16, 6);
          for (int k = 0; k < count; k++)
            post_held(1, b[i], $urandom_range(1024, 1), k == count - 1);
        end
      join
    end
    env.wait_done(1000000);
  endtask

  // Three connections of set 5 keep their long pins while their acknowledgments are dropped, so
  // lookups of other connections of that set are answered busy and retried, and their doorbells
  // hold lookup tags for as long as the set stays full. Two cached connections of other sets post
  // far more writes behind one doorbell than a first fetch takes, so long after those doorbells
  // they still go on only through DRR visits and, once qh_rel holds them at four messages,
  // promotions. Their writes must finish while the set is still held.
  task automatic test_visit_busy_set();
    int held[$];
    int waiting[$];
    int cached[$];
    qh_fault_rule drops[$];
    longint unsigned rung;
    start(12);
    check_stats = 0;
    drv[0].write_ok(REG_RETRY_TIMEOUT, 120000);
    for (int i = 0; i < 3; i++) begin
      held.push_back(5 + 64 * (i + 1));
      env.connect(0, held[i], 1, 2000 + i);
    end
    for (int i = 0; i < 20; i++) begin
      waiting.push_back(5 + 64 * (i + 10));
      env.connect(0, waiting[i], 1, 2100 + i);
    end
    for (int i = 0; i < 2; i++) begin
      cached.push_back(9 + i + 64);
      env.connect(0, cached[i], 1, 2200 + i);
    end

    // Warm contexts of the held and cached connections
    foreach (held[i]) env.post_std(0, held[i], 1000);
    foreach (cached[i]) env.post_std(0, cached[i], 1000);
    env.wait_done(200000);

    foreach (held[i]) begin
      drops.push_back(ack_rule(FAULT_DROP, FRAME_ACK, 1, 2000 + i));
      drops[i].count = -1;
      env.post_std(0, held[i], 2000);
    end
    env.cycles(3000);

    foreach (cached[i]) begin
      for (int k = 0; k < 48; k++) post_held(0, cached[i], $urandom_range(4096, 1024), k == 47);
    end
    foreach (waiting[i]) env.post_std(0, waiting[i], 500);
    rung = cycle;
    wait_conns_idle(0, cached, 60000, "cached connections behind a busy set");
    $display("visit busy set: cached connections done %0d cycles after the doorbells",
             cycle - rung);
    foreach (held[i]) begin
      if (model.nodes[0].conns[held[i]].pending.size() == 0)
        sb.error($sformatf("node 0 conn %0d: acknowledged while its acknowledgments were dropped",
                           held[i]));
    end
    foreach (waiting[i]) begin
      if (model.nodes[0].conns[waiting[i]].pending.size() == 0)
        sb.error($sformatf("node 0 conn %0d: done while its set was held", waiting[i]));
    end

    foreach (drops[i]) drops[i].count = drops[i].hits;
    env.wait_done(400000);
  endtask
