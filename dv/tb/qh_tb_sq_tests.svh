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
