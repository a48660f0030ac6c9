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

  // The only connection of its destination posts ten writes behind one doorbell, so qh_rel holds
  // it at four messages and a visit takes it off its list. Only the unblock brings it back, and
  // every round must finish well inside the stall limit.
  task automatic test_hold_single();
    start(12);
    qh_tb_pkg::knobs.stall_limit = 20000;
    env.connect(0, 77, 1, 78);
    for (int round = 0; round < 6; round++) begin
      for (int k = 0; k < 10; k++) post_held(0, 77, $urandom_range(4096, 1024), k == 9);
      env.wait_done(100000);
    end
  endtask

  // Set the DRR quantum of a connection in its host record and drop the cached copy
  task automatic set_quantum(int n, int conn, int quantum);
    qh_ctx_rec_t rec;
    longint unsigned addr;
    addr = model.nodes[n].ctx_base + longint'(conn) * CTX_REC_BYTES;
    rec = qh_ctx_rec_t'($bits(qh_ctx_rec_t)'(
        model.nodes[n].mem.read_vec(addr, CTX_REC_BYTES)));
    rec.ro.quantum = 8'(quantum);
    model.nodes[n].mem.write_vec(addr, 1024'(rec), CTX_REC_BYTES);
    env.invalidate(n, conn);
  endtask

  // Connection a of node 0 (quantum 1, towards node 1) rings four 64 KB writes behind one doorbell
  // whenever it is idle, while eight connections towards node 2 (quantum 64) work through a
  // backlog of 4 KB writes posted behind one doorbell each. A held connection leaves its list, so
  // node 2 stays in the DRR ring only while one of the eight is not held, and the probe counts the
  // cycles in which all of them were. Deficit round robin must charge a for every burst, its
  // fast-path burst included, so until the backlog is done a may send no more than one burst
  // beyond a 64th of the bytes sent towards node 2.
  task automatic test_drr_burst();
    localparam int BURST_BYTES = 4 * 65536;
    localparam int B_CONNS = 8;
    localparam int B_WRITES = 48;
    int a;
    int b[$];
    int a_bursts;
    bit a_busy;
    bit b_done;
    longint unsigned a_bytes;
    longint unsigned b_bytes;
    longint unsigned allowed;
    start(12);
    if (num_nodes != 4) begin
      sb.error($sformatf("drr_burst runs with +nodes=4, not with %0d instances", num_nodes));
      return;
    end
    qh_tb_pkg::knobs.stall_limit = 100000;
    a = 300;
    env.connect(0, a, 1, 300, 0, 0);
    set_quantum(0, a, 1);
    for (int i = 0; i < B_CONNS; i++) begin
      b.push_back(301 + i);
      env.connect(0, b[i], 2, 301 + i, 0, i % N_PATHS);
    end
    qh_tb_sq_pkg::watch_set(0, b);

    foreach (b[i]) begin
      for (int k = 0; k < B_WRITES; k++) post_held(0, b[i], 4096, k == B_WRITES - 1);
    end

    a_bursts = 0;
    a_busy = 0;
    b_done = 0;
    while (!b_done) begin
      if (model.nodes[0].conns[a].pending.size() == 0) begin
        if (a_busy) a_bursts++;
        // Past the limit the check below fails anyway, and the destination region stays in bounds
        if (a_bursts < 8) begin
          for (int k = 0; k < 4; k++) post_held(0, a, 65536, k == 3);
          a_busy = 1;
        end else begin
          a_busy = 0;
        end
      end
      env.cycles(16);
      b_done = 1;
      foreach (b[i]) if (model.nodes[0].conns[b[i]].pending.size() != 0) b_done = 0;
    end

    a_bytes = longint'(a_bursts) * BURST_BYTES;
    b_bytes = longint'(B_CONNS) * B_WRITES * 4096;
    allowed = b_bytes / 64 + BURST_BYTES;
    $display("drr burst: conn %0d sent %0d bytes in %0d bursts, %0d connections to node 2 sent %0d, %0d allowed, all held for %0d cycles",
             a, a_bytes, a_bursts, B_CONNS, b_bytes, allowed, qh_tb_sq_pkg::all_held_cycles);
    // Node 2 out of the ring would let a be visited alone, which the bound does not allow for
    if (a_bytes > allowed)
      sb.error($sformatf("conn %0d sent %0d bytes against %0d allowed by its quantum (all connections towards node 2 held for %0d cycles)",
                         a, a_bytes, allowed, qh_tb_sq_pkg::all_held_cycles));
    b.delete();
    qh_tb_sq_pkg::watch_set(-1, b);
    env.wait_done(2000000);
  endtask

  // Descriptor reads of qh_sq from the send queue of one connection so far
  function automatic int unsigned sq_reads_of(int n, int conn);
    longint key;
    key = qh_tb_sq_pkg::read_key(n, model.nodes[n].conns[conn].sq_base);
    return qh_tb_sq_pkg::descriptor_reads.exists(key) ? qh_tb_sq_pkg::descriptor_reads[key] : 0;
  endfunction

  // Connection owed (quantum 1) and connection spare (quantum 64) are each cached by a 64-byte
  // write, which leaves one unit owed on both. An inline doorbell takes the fast path only while
  // its connection owes less than its quantum, so every inline send of owed is read from its
  // send queue and fetched by a visit, and those of spare take the fast path and read nothing.
  task automatic test_inline_owed();
    localparam int SENDS = 3;
    int owed;
    int spare;
    int latency;
    int unsigned reads_before;
    start(12);
    inline_start();
    owed = 120;
    spare = 121;
    env.connect(0, owed, 1, 320, 0, 0);
    env.connect(0, spare, 1, 321, 0, 1);
    set_quantum(0, owed, 1);
    env.post_std(0, owed, 64);
    env.post_std(0, spare, 64);
    env.wait_done(100000);
    env.cycles(500);

    for (int i = 0; i < SENDS; i++) begin
      reads_before = sq_reads_of(0, owed);
      inline_one(0, owed, 0, 64, latency);
      $display("inline owed: conn %0d send %0d, %0d cycles, %0d descriptor reads", owed, i,
               latency, sq_reads_of(0, owed) - reads_before);
      if (sq_reads_of(0, owed) == reads_before)
        sb.error($sformatf("conn %0d owes its quantum, yet inline send %0d read no descriptor",
                           owed, i));
      env.cycles(200);

      reads_before = sq_reads_of(0, spare);
      inline_one(0, spare, 1, 64, latency);
      $display("inline owed: conn %0d send %0d, %0d cycles, %0d descriptor reads", spare, i,
               latency, sq_reads_of(0, spare) - reads_before);
      if (sq_reads_of(0, spare) != reads_before)
        sb.error($sformatf("conn %0d owes less than its quantum, yet inline send %0d read %0d descriptors",
                           spare, i, sq_reads_of(0, spare) - reads_before));
      if (latency < 0 || latency > INLINE_LATENCY_LIMIT)
        sb.error($sformatf("conn %0d: fast-path inline send %0d took %0d cycles", spare, i,
                           latency));
      env.cycles(200);
    end
    wait_sends(400000);
    inline_final();
    inline_stats(0);
  endtask
