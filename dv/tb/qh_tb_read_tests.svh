// Read and atomic tests, included in the qh_tb_tests class

  // Every node gets a source for peers' reads, a sink and a region of atomic targets
  task automatic start_reads(int max_payload_log2);
    start(max_payload_log2);
    for (int n = 0; n < num_nodes; n++) env.add_read_regions(n);
  endtask

  task automatic set_retry_timeout(int cycles);
    for (int n = 0; n < num_nodes; n++) drv[n].write_ok(REG_RETRY_TIMEOUT, cycles);
  endtask

  function automatic qh_msg last_msg();
    return model.msgs[model.msgs.size()-1];
  endfunction

  function automatic bit [63:0] result_of(qh_msg m);
    bit [63:0] r;
    for (int i = 0; i < 8; i++) r[i*8+:8] = m.result[i];
    return r;
  endfunction

  // The target's value in host memory against the one the test worked out itself
  task automatic expect_target(int n, longint unsigned offset, bit [63:0] expected);
    qh_node_state s;
    bit [63:0] value;
    s = model.nodes[n];
    value = 64'(s.mem.read_vec(model.translate(s, env.atomic_region[n].key(), offset), 8));
    if (value != expected)
      sb.error($sformatf("node %0d: atomic target at offset %h holds %h, expected %h", n, offset,
                         value, expected));
  endtask

  // Reads from 1 byte to 64 KB at random alignments on both sides, across pages
  task automatic test_read_sizes();
    int lengths[$];
    start_reads($urandom_range(12, 10));
    env.connect(0, 21, 1, 4021, 2);
    env.connect(0, 22, 1, 4022, 2);
    lengths = '{1, 2, 3, 7, 8, 9, 63, 64, 65, 127, 1000, 4095, 4096, 4097, 8191, 8192, 12293,
                30000, 65535, 65536};
    for (int i = 0; i < 12; i++) lengths.push_back($urandom_range(65536, 1));
    foreach (lengths[i]) begin
      env.post_read(0, 21 + i % 2, lengths[i]);
      if (i % 4 == 0) env.cycles($urandom_range(2000, 0));
    end
    // The largest at both page offsets of note
    env.post_read(0, 21, 65536, 0, 0);
    env.post_read(0, 22, 65536, 63, 1);
    env.wait_done(2000000);
  endtask

  // Two reads each way on 32 connections
  task automatic test_read_both_ways();
    int a[$];
    int b[$];
    start_reads(12);
    pairs(32, a, b, 2);
    foreach (a[i]) begin
      for (int k = 0; k < 2; k++) begin
        env.post_read(0, a[i], $urandom_range(16384, 1));
        env.post_read(1, b[i], $urandom_range(16384, 1));
      end
    end
    env.wait_done(2000000);
  endtask

  // Eight reads at each end of one connection, more than a requester keeps open
  task automatic test_read_eight();
    start_reads(12);
    env.connect(0, 333, 1, 444, 1);
    for (int k = 0; k < 8; k++) begin
      env.post_read(0, 333, $urandom_range(20000, 1));
      env.post_read(1, 444, $urandom_range(20000, 1));
    end
    env.wait_done(2000000);
  endtask

  // A read behind a write of the same bytes sees the write, a fenced write behind a read leaves
  // it the old bytes, and writes behind a long read complete after it
  task automatic test_read_then_write();
    qh_region shared;
    start_reads(12);
    shared = env.add_region(1, 1024 * 1024, ACC_REMOTE_WRITE | ACC_REMOTE_READ | ACC_LOCAL_READ);
    env.fill_random(1, shared);
    env.connect(0, 70, 1, 170, 2);
    for (int round = 0; round < 4; round++) begin
      longint unsigned area;
      int length;
      longint unsigned loff;
      area = longint'(round) * 65536 + $urandom_range(4000, 0);
      length = $urandom_range(9000, 1);
      loff = $urandom_range(int'(env.src_region[0].length) - length - 128, 0);
      // Write, then read the same bytes
      env.post(0, 70, WQE_WRITE, length, loff, area, env.src_region[0].key(), shared.key());
      env.post(0, 70, WQE_READ, length, env.alloc_sink(0, length), area, env.sink_region[0].key(),
               shared.key());
      // Read, then a fenced write of the same bytes
      area += 32768;
      env.post(0, 70, WQE_READ, length, env.alloc_sink(0, length), area, env.sink_region[0].key(),
               shared.key());
      env.post(0, 70, WQE_WRITE, length, loff, area, env.src_region[0].key(), shared.key(), 1, -1,
               '0, '0, 1);
      // A long read, then short writes elsewhere
      env.post_read(0, 70, 65536);
      for (int k = 0; k < 4; k++) env.post_std(0, 70, $urandom_range(512, 1));
    end
    env.wait_done(2000000);
    // Completions of one connection come back in WQE order, which the scoreboard checks entry by
    // entry, so here we only make sure that every one of them came back
    foreach (model.msgs[i])
      if (!model.msgs[i].done)
        sb.error($sformatf("wqe %0d of node %0d conn %0d did not complete", model.msgs[i].wqe_index,
                           model.msgs[i].src, model.msgs[i].conn));
  endtask

  // A write of 8 bytes and a fetch-add to them on a sprayed connection, with the write dropped
  // once, so the fetch-add reaches the responder before the bytes it must add to
  task automatic test_atomic_after_lost_write();
    qh_fault_rule rules[$];
    longint unsigned targets[$];
    bit [63:0] expected[$];
    qh_node_state s;
    start_reads(12);
    check_stats = 0;
    s = model.nodes[0];
    for (int i = 0; i < 4; i++) begin
      qh_fault_rule r;
      env.connect(0, 900 + i, 1, 1900 + i, 1);
      r = fabric.add_rule(FAULT_DROP);
      r.kind = FRAME_DATA;
      r.node = 0;
      r.conn = 900 + i;
      r.opcode = OP_WRITE;
      r.retrans = 0;
      rules.push_back(r);
    end
    for (int i = 0; i < 4; i++) begin
      longint unsigned target;
      longint unsigned loff;
      bit [63:0] written;
      bit [63:0] add;
      target = env.alloc_target(1, {$urandom, $urandom});
      loff = $urandom_range(int'(env.src_region[0].length) - 128, 0);
      written = 64'(s.mem.read_vec(model.translate(s, env.src_region[0].key(), loff), 8));
      // The atomic adds to what the write leaves there
      sb.declare_target(1, model.translate(model.nodes[1], env.atomic_region[1].key(), target),
                        written);
      add = {$urandom, $urandom};
      env.post(0, 900 + i, WQE_WRITE, 8, loff, target, env.src_region[0].key(),
               env.atomic_region[1].key());
      env.post_atomic(0, 900 + i, WQE_FETCH_ADD, target, add);
      if (last_msg().exp_status != CQE_OK)
        sb.error("test setup: the fetch-add is not expected to pass");
      targets.push_back(target);
      expected.push_back(written + add);
    end
    env.wait_done(2000000);
    foreach (rules[i])
      if (rules[i].hits != 1)
        sb.error($sformatf("conn %0d: the write was dropped %0d times, not once", 900 + i,
                           rules[i].hits));
    foreach (targets[i]) expect_target(1, targets[i], expected[i]);
    foreach (model.msgs[i]) begin
      qh_msg m;
      m = model.msgs[i];
      if (m.opcode == WQE_FETCH_ADD && result_of(m) != expected[i/2] - m.compare_add)
        sb.error($sformatf("conn %0d: fetch-add returned %h, expected the written %h", m.conn,
                           result_of(m), expected[i/2] - m.compare_add));
    end
  endtask

  // Fetch-adds from every connection of four instances: nodes 1 to 3 add to one line of node 0,
  // and nodes 0, 2 and 3 to one line of node 1
  task automatic test_fetch_add_line();
    longint unsigned target[2];
    bit [63:0] init[2];
    bit [63:0] sum[2];
    int conn_count[MAX_NODES];
    int requesters[$];
    int owners[$];
    int conns[$];
    bit used[MAX_NODES][int];
    if (num_nodes != 4) begin
      sb.error($sformatf("fetch_add_line runs with +nodes=4, not with %0d instances", num_nodes));
      return;
    end
    start_reads(12);
    // 72 atomics queue at each line, more than the 64 the retry budget must cover
    set_retry_timeout(32768);
    for (int t = 0; t < 2; t++) begin
      init[t] = {$urandom, $urandom};
      sum[t] = '0;
      target[t] = env.alloc_target(t, init[t]);
    end
    for (int t = 0; t < 2; t++)
      for (int n = 0; n < 4; n++) begin
        if (n == t) continue;
        for (int k = 0; k < 4; k++) begin
          int a;
          int b;
          a = free_conn(used, n);
          b = free_conn(used, t);
          env.connect(n, a, t, b, 2);
          requesters.push_back(n);
          owners.push_back(t);
          conns.push_back(a);
        end
      end
    fork
      begin
        foreach (conns[i]) begin
          automatic int k = i;
          fork
            for (int j = 0; j < 6; j++) begin
              bit [63:0] add;
              add = 64'($urandom) + 1;
              sum[owners[k]] += add;
              env.post_atomic(requesters[k], conns[k], WQE_FETCH_ADD, target[owners[k]], add);
              env.cycles($urandom_range(50, 0));
            end
          join_none
        end
        wait fork;
      end
    join
    env.wait_done(3000000);
    for (int t = 0; t < 2; t++) expect_target(t, target[t], init[t] + sum[t]);
  endtask

  // Rounds of compare-swaps from eight connections that all expect the same value: exactly one
  // of each round wins, and the others see its value
  task automatic test_cmp_swap_race();
    longint unsigned target;
    bit [63:0] current;
    int a[$];
    int b[$];
    start_reads(12);
    pairs(8, a, b, 2);
    current = {$urandom, $urandom};
    target = env.alloc_target(1, current);
    for (int round = 0; round < 6; round++) begin
      qh_msg racers[$];
      qh_msg winner;
      int winners;
      foreach (a[i]) begin
        env.post_atomic(0, a[i], WQE_CMP_SWAP, target, current, {16'(round), 16'(i), $urandom});
        racers.push_back(last_msg());
      end
      env.wait_done(1000000);
      winners = 0;
      foreach (racers[i])
        if (result_of(racers[i]) == current) begin
          winners++;
          winner = racers[i];
        end
      if (winners != 1) begin
        sb.error($sformatf("round %0d: %0d compare-swaps found %h, expected exactly one", round,
                           winners, current));
        return;
      end
      foreach (racers[i])
        if (racers[i] != winner && result_of(racers[i]) != winner.swap)
          sb.error($sformatf("round %0d: conn %0d found %h, expected the winner's %h", round,
                             racers[i].conn, result_of(racers[i]), winner.swap));
      expect_target(1, target, winner.swap);
      current = winner.swap;
    end
  endtask

  // The first atomic responses are dropped, so the requester's timer sends the atomic again and
  // the responder must answer the duplicate from its entry without running it twice
  task automatic test_atomic_dup();
    qh_fault_rule r[2];
    longint unsigned target[2];
    bit [63:0] init[2];
    bit [63:0] add;
    bit [63:0] swap;
    bit [31:0] dups;
    start_reads(12);
    check_stats = 0;
    env.connect(0, 12, 1, 112, 0);
    env.connect(0, 13, 1, 113, 1);
    // Two drops each stay well inside the retry limit at both ends
    for (int i = 0; i < 2; i++) begin
      r[i] = fabric.add_rule(FAULT_DROP);
      r[i].kind = FRAME_DATA;
      r[i].node = 1;
      r[i].conn = 112 + i;
      r[i].opcode = OP_ATOMIC_RESP;
      r[i].count = 2;
    end
    for (int t = 0; t < 2; t++) begin
      init[t] = {$urandom, $urandom};
      target[t] = env.alloc_target(1, init[t]);
    end
    add = {$urandom, $urandom};
    swap = {$urandom, $urandom};
    env.post_atomic(0, 12, WQE_FETCH_ADD, target[0], add);
    env.post_atomic(0, 13, WQE_CMP_SWAP, target[1], init[1], swap);
    env.wait_done(1000000);
    expect_target(1, target[0], init[0] + add);
    expect_target(1, target[1], swap);
    foreach (model.msgs[i])
      if (result_of(model.msgs[i]) != init[i])
        sb.error($sformatf("conn %0d: atomic returned %h, expected %h", model.msgs[i].conn,
                           result_of(model.msgs[i]), init[i]));
    foreach (r[i])
      if (r[i].hits != 2)
        sb.error($sformatf("conn %0d: %0d atomic responses dropped, expected 2", 112 + i, r[i].hits));
    read_stat(1, EV_DROP_DUP, dups);
    $display("atomic requests resent: %0d fetch-add, %0d compare-swap; node 1 DROP_DUP %0d",
             fabric.resent_op.exists(OP_FETCH_ADD) ? fabric.resent_op[OP_FETCH_ADD] : 0,
             fabric.resent_op.exists(OP_CMP_SWAP) ? fabric.resent_op[OP_CMP_SWAP] : 0, dups);
    if (!fabric.resent_op.exists(OP_FETCH_ADD) || !fabric.resent_op.exists(OP_CMP_SWAP))
      sb.error("an atomic request was never sent again, so no duplicate reached the responder");
    if (dups == 0) sb.error("node 1 counted no duplicate");
  endtask

  // Six connections of one context set, reads and writes outstanding at both ends
  task automatic test_read_shared_set();
    int a[$];
    int b[$];
    start_reads(12);
    set_retry_timeout(16384);
    for (int i = 0; i < 6; i++) begin
      a.push_back(9 + 64 * (i + 1));
      b.push_back(9 + 64 * (i + 30));
      env.connect(0, a[i], 1, b[i]);
    end
    fork
      begin
        foreach (a[i]) begin
          automatic int k = i;
          fork
            for (int j = 0; j < 4; j++) begin
              env.post_read(0, a[k], $urandom_range(16384, 1));
              if (j % 2 == 1) env.post_std(0, a[k], $urandom_range(4096, 1));
            end
            for (int j = 0; j < 4; j++) begin
              env.post_read(1, b[k], $urandom_range(16384, 1));
              if (j % 2 == 0) env.post_std(1, b[k], $urandom_range(4096, 1));
            end
          join_none
        end
        wait fork;
      end
    join
    env.wait_done(3000000);
  endtask

  // 33 reads from 33 connections, doorbells rung back to back, against 32 responder entries
  task automatic test_read_33();
    int a[$];
    int b[$];
    bit [31:0] busy;
    start_reads(12);
    pairs(33, a, b, 2);
    foreach (a[i]) begin
      qh_conn_state c;
      int length;
      longint unsigned roff;
      c = model.nodes[0].conns[a[i]];
      length = $urandom_range(32768, 16384);
      roff = $urandom_range(int'(env.read_region[1].length) - length - 128, 0);
      env.post(0, a[i], WQE_READ, length, env.alloc_sink(0, length), roff,
               env.sink_region[0].key(), env.read_region[1].key(), 0);
    end
    foreach (a[i]) env.doorbell(0, model.nodes[0].conns[a[i]], env.epoch);
    env.wait_done(2000000);
    read_stat(1, EV_DROP_BUSY, busy);
    $display("node 1: DROP_BUSY %0d", busy);
    if (busy == 0) sb.error("node 1 refused none of 33 reads with 32 entries");
  endtask

  // Reads, fetch-adds and writes both ways on sprayed connections; run with +drop_ppm
  task automatic test_read_loss();
    int a[$];
    int b[$];
    longint unsigned target[2][$];
    bit [63:0] value[2][$];
    start_reads(12);
    check_stats = 0;
    pairs(8, a, b, 1);
    foreach (a[i]) begin
      for (int n = 0; n < 2; n++) begin
        value[n].push_back({$urandom, $urandom});
        target[n].push_back(env.alloc_target(1 - n, value[n][i]));
      end
    end
    fork
      begin
        foreach (a[i]) begin
          automatic int k = i;
          for (int n = 0; n < 2; n++) begin
            automatic int node = n;
            fork
              for (int j = 0; j < 8; j++) begin
                int conn;
                int choice;
                conn = (node == 0) ? a[k] : b[k];
                choice = $urandom_range(99, 0);
                if (choice < 50) env.post_read(node, conn, random_length());
                else if (choice < 75) begin
                  bit [63:0] add;
                  add = {$urandom, $urandom};
                  value[node][k] += add;
                  env.post_atomic(node, conn, WQE_FETCH_ADD, target[node][k], add);
                end else env.post_std(node, conn, random_length());
                env.cycles($urandom_range(300, 0));
              end
            join_none
          end
        end
        wait fork;
      end
    join
    env.wait_done(4000000);
    for (int n = 0; n < 2; n++)
      foreach (target[n][i]) expect_target(1 - n, target[n][i], value[n][i]);
  endtask

  // Remote faults at the responder (key, right, bounds, alignment) and local faults at the
  // requester's sink, each on its own connection with good work before and after it
  task automatic test_read_prot();
    qh_region no_write;
    bit [KEY_W-1:0] bad_key;
    bit [31:0] faults[MAX_NODES];
    bit quiet;
    int conn;
    int remote_faults;
    int local_faults;
    int remote_conns[$];
    start_reads(12);
    check_rx_stats = 0;
    no_write = env.add_region(0, 65536, ACC_LOCAL_READ | ACC_REMOTE_WRITE);
    for (int i = 0; i < 9; i++) env.connect(0, 50 + i, 1, 150 + i);
    remote_faults = 0;
    local_faults = 0;
    for (int i = 0; i < 9; i++) begin
      conn = 50 + i;
      env.post_read(0, conn, $urandom_range(5000, 1));
      case (i)
        0: begin
          bad_key = env.read_region[1].key();
          bad_key[31:14] = bad_key[31:14] + 1;
          env.post(0, conn, WQE_READ, 100, env.alloc_sink(0, 100), 0, env.sink_region[0].key(),
                   bad_key);
          remote_faults++;
        end
        // dst_region has no remote-read right
        1: begin
          env.post(0, conn, WQE_READ, 100, env.alloc_sink(0, 100), 0, env.sink_region[0].key(),
                   env.dst_region[1].key());
          remote_faults++;
        end
        2: begin
          env.post(0, conn, WQE_READ, 200, env.alloc_sink(0, 200),
                   env.read_region[1].length - 100, env.sink_region[0].key(),
                   env.read_region[1].key());
          remote_faults++;
        end
        // One response packet into a sink without local-write right
        3: begin
          env.post(0, conn, WQE_READ, 300, 64, $urandom_range(10000, 0), no_write.key(),
                   env.read_region[1].key());
          local_faults++;
        end
        // read_region has no remote-atomic right
        4: begin
          env.post(0, conn, WQE_FETCH_ADD, 8, env.alloc_sink(0, 8), 64, env.sink_region[0].key(),
                   env.read_region[1].key(), 1, -1, 64'd1);
          remote_faults++;
        end
        5: begin
          longint unsigned target;
          target = env.alloc_target(1, 64'h1234);
          env.post_atomic(0, conn, WQE_FETCH_ADD, target + 4, 64'd5);
          remote_faults++;
        end
        6: begin
          env.post_atomic(0, conn, WQE_CMP_SWAP, env.atomic_region[1].length - 4, 64'd0, 64'd9);
          remote_faults++;
        end
        // The atomic runs, and its result is refused at the requester
        7: begin
          longint unsigned target;
          target = env.alloc_target(1, 64'h55);
          env.post(0, conn, WQE_FETCH_ADD, 8, 128, target, no_write.key(),
                   env.atomic_region[1].key(), 1, -1, 64'd3);
          local_faults++;
        end
        8: env.post(0, conn, WQE_READ, 32'h0100_0000, env.alloc_sink(0, 64), 0,
                    env.sink_region[0].key(), env.read_region[1].key());
        default: ;
      endcase
      begin
        qh_msg m;
        m = last_msg();
        if (m.exp_status == CQE_OK) sb.error($sformatf("test setup: case %0d is expected to pass", i));
      end
      if (remote_faults > remote_conns.size()) remote_conns.push_back(conn);
      // Flushed behind the fault
      env.post_read(0, conn, $urandom_range(5000, 1));
      env.post_std(0, conn, $urandom_range(5000, 1));
    end
    env.wait_done(2000000);

    // The responder's timer still resends responses to the failed connections after the last WQE
    // completes, so we read at a quiet point. Every copy of a faulting request is counted.
    read_stat_quiet(EV_PROT_FAULT, faults, quiet);
    if (!quiet) return;
    foreach (remote_conns[i]) begin
      int copies;
      copies = 1 + resends_at(0, remote_conns[i], first_psn(0, remote_conns[i]) + 1);
      if (copies > 1)
        $display("conn %0d: the faulting request reached node 1 %0d times", remote_conns[i],
                 copies);
      remote_faults += copies - 1;
    end
    if (faults[1] != 32'(remote_faults))
      sb.error($sformatf("node 1: PROT_FAULT %0d, expected %0d", faults[1], remote_faults));
    if (faults[0] != 32'(local_faults))
      sb.error($sformatf("node 0: PROT_FAULT %0d, expected %0d", faults[0], local_faults));
  endtask

  // Scoreboard self-check without the design: reads and atomics are posted without doorbells,
  // and their placements are fed to the scoreboard by hand, right and then wrong
  task automatic feed_bytes(int n, longint unsigned addr[$], bit [7:0] data[$]);
    foreach (addr[i]) begin
      bit [511:0] line;
      bit [63:0] strb;
      line = '0;
      strb = '0;
      line[(addr[i]&63)*8+:8] = data[i];
      strb[addr[i]&63] = 1'b1;
      sb.on_write_beat(n, addr[i] >> 6, line, strb);
      sb.on_write_landed(n, addr[i] >> 6, strb);
    end
  endtask

  task automatic feed_target(int n, longint unsigned addr, bit [63:0] value);
    bit [511:0] line;
    line = '0;
    line[(addr&63)*8+:64] = value;
    sb.on_write_beat(n, addr >> 6, line, 64'hFF << (addr & 63));
    sb.on_write_landed(n, addr >> 6, 64'hFF << (addr & 63));
  endtask

  task automatic feed_result(qh_msg m, bit [63:0] value);
    longint unsigned addr[$];
    bit [7:0] data[$];
    for (int i = 0; i < 8; i++) begin
      addr.push_back(model.translate(model.nodes[m.src], m.lkey, m.loffset + i));
      data.push_back(value[i*8+:8]);
    end
    feed_bytes(m.src, addr, data);
  endtask

  // The scoreboard must flag what the step did, and the flag is then taken back
  task automatic expect_flagged(string what, int errors_before);
    if (sb.errors == errors_before) sb.error($sformatf("model check: %s was not caught", what));
    else begin
      $display("model check: %s caught, as it must be", what);
      sb.errors = errors_before;
    end
  endtask

  task automatic test_read_model_check();
    qh_msg read;
    qh_msg add;
    qh_msg cas;
    longint unsigned addr[$];
    bit [7:0] data[$];
    longint unsigned target;
    longint unsigned target_addr;
    bit [63:0] init;
    int errors_before;
    qh_node_state s;
    qh_node_state d;
    start_reads(12);
    check_stats = 0;
    s = model.nodes[0];
    d = model.nodes[1];
    env.connect(0, 31, 1, 131);

    // A read of 300 bytes placed right
    env.post(0, 31, WQE_READ, 300, env.alloc_sink(0, 300), 5000, env.sink_region[0].key(),
             env.read_region[1].key(), 0);
    read = last_msg();
    for (int i = 0; i < 300; i++) begin
      addr.push_back(model.translate(s, read.lkey, read.loffset + i));
      data.push_back(d.mem.read_byte(model.translate(d, read.rkey, read.roffset + i)));
    end
    feed_bytes(0, addr, data);
    if (sb.errors != 0 || read.bytes_landed != 300 || read.exp_status != CQE_OK)
      sb.error($sformatf("model check: a right read leaves %0d errors and %0d bytes landed",
                         sb.errors, read.bytes_landed));

    // The same read again with one byte wrong, and a byte written twice
    env.post(0, 31, WQE_READ, 300, env.alloc_sink(0, 300), 5000, env.sink_region[0].key(),
             env.read_region[1].key(), 0);
    read = last_msg();
    addr.delete();
    for (int i = 0; i < 300; i++) addr.push_back(model.translate(s, read.lkey, read.loffset + i));
    data[17] = ~data[17];
    errors_before = sb.errors;
    feed_bytes(0, addr, data);
    expect_flagged("a wrong read byte", errors_before);
    errors_before = sb.errors;
    addr = addr[5:5];
    data = data[5:5];
    feed_bytes(0, addr, data);
    expect_flagged("a read byte written twice", errors_before);

    // A fetch-add and a compare-swap that matches its result
    init = 64'h0123_4567_89AB_CDEF;
    target = env.alloc_target(1, init);
    target_addr = model.translate(d, env.atomic_region[1].key(), target);
    env.post(0, 31, WQE_FETCH_ADD, 8, env.alloc_sink(0, 8), target, env.sink_region[0].key(),
             env.atomic_region[1].key(), 0, -1, 64'd1000);
    add = last_msg();
    env.post(0, 31, WQE_CMP_SWAP, 8, env.alloc_sink(0, 8, 61), target, env.sink_region[0].key(),
             env.atomic_region[1].key(), 0, -1, init + 1000, 64'h5555);
    cas = last_msg();
    errors_before = sb.errors;
    feed_result(add, init);
    feed_target(1, target_addr, init + 1000);
    feed_target(1, target_addr, 64'h5555);
    feed_result(cas, init + 1000);
    if (sb.errors != errors_before || !add.result_checked || !cas.result_checked ||
        add.bytes_landed != 8 || cas.bytes_landed != 8)
      sb.error("model check: right atomics were not taken");

    // A write at the target that no atomic explains, and a result that is not what was replaced
    errors_before = sb.errors;
    feed_target(1, target_addr, 64'h7777);
    expect_flagged("an atomic run twice", errors_before);
    env.post(0, 31, WQE_FETCH_ADD, 8, env.alloc_sink(0, 8), target, env.sink_region[0].key(),
             env.atomic_region[1].key(), 0, -1, 64'd1);
    add = last_msg();
    feed_target(1, target_addr, 64'h7778);
    errors_before = sb.errors;
    feed_result(add, 64'h5555);
    expect_flagged("a wrong atomic result", errors_before);

    wire_model_check();

    // Nothing was rung, so the design completes none of them
    foreach (model.msgs[i]) model.msgs[i].aborted = 1;
    model.nodes[0].conns[31].pending.delete();
  endtask

  function automatic void wire_frame(qh_hdr_t hdr, bit [7:0] payload[$], ref bit [127:0] flits[$]);
    bit [255:0] h;
    h = hdr;
    flits.delete();
    flits.push_back(h[127:0]);
    flits.push_back(h[255:128]);
    for (int f = 0; f * 16 < payload.size(); f++) begin
      bit [127:0] v;
      v = '0;
      for (int b = 0; b < 16 && f * 16 + b < payload.size(); b++) v[b*8+:8] = payload[f*16+b];
      flits.push_back(v);
    end
  endfunction

  // Copies of one PSN handed to the wire check by hand, on a connection that sends nothing
  task automatic wire_model_check();
    qh_hdr_t request;
    qh_hdr_t response;
    qh_hdr_t h;
    bit [7:0] payload[$];
    bit [127:0] flits[$];
    int errors_before;
    int copies_before;
    int unflagged_before;
    copies_before = sb.wire_copies;
    unflagged_before = sb.wire_unflagged;
    request = '0;
    request.opcode = OP_READ_REQ;
    request.flags.first = 1;
    request.flags.last = 1;
    request.src_conn = 31;
    request.dst_conn = 131;
    request.psn = 24'h00_0500;
    request.len = 16;
    request.aux = 300;
    request.rkey = 32'h1234_5678;
    request.roffset = 48'h1000;
    for (int i = 0; i < 16; i++) payload.push_back(8'($urandom));

    // A resend on another path with its own chain is the same packet
    errors_before = sb.errors;
    wire_frame(request, payload, flits);
    sb.check_wire_copy(0, request, flits);
    h = request;
    h.flags.retrans = 1;
    h.flags.chain_valid = 1;
    h.chain = 9'h1FD;
    h.path = 2;
    wire_frame(h, payload, flits);
    sb.check_wire_copy(0, h, flits);
    if (sb.errors != errors_before) sb.error("model check: a faithful resend was flagged");

    // A payload byte, a header field or a missing retrans differs
    payload[9] = ~payload[9];
    wire_frame(h, payload, flits);
    sb.check_wire_copy(0, h, flits);
    expect_flagged("a resent request with another payload", errors_before);
    payload[9] = ~payload[9];
    h.roffset = 48'h1040;
    wire_frame(h, payload, flits);
    sb.check_wire_copy(0, h, flits);
    expect_flagged("a resent request with another roffset", errors_before);
    h = request;
    wire_frame(h, payload, flits);
    sb.check_wire_copy(0, h, flits);
    expect_flagged("a copy without retrans", errors_before);

    // Responses have their own sequence, so the same PSN as a request is a first copy
    response = '0;
    response.opcode = OP_READ_RESP;
    response.flags.first = 1;
    response.src_conn = 31;
    response.dst_conn = 131;
    response.psn = 24'h00_0500;
    response.len = 16;
    response.aux = 24'h00_0777;
    response.rkey = 32'h0BAD_CAFE;
    response.roffset = 48'h2000;
    wire_frame(response, payload, flits);
    sb.check_wire_copy(0, response, flits);
    if (sb.errors != errors_before) sb.error("model check: a response took the request's PSN space");

    // A response resent as an error packet keeps its other fields, and stays an error packet
    h = response;
    h.flags.retrans = 1;
    h.flags.nak = 1;
    h.len = 0;
    h.aux[27:24] = 4'd1;
    h.aux[23:0] = 24'h00_0778;
    payload.delete();
    wire_frame(h, payload, flits);
    sb.check_wire_copy(0, h, flits);
    expect_flagged("an error packet naming another request", errors_before);
    h.aux[23:0] = 24'h00_0777;
    h.psn = 24'h00_0501;
    response.psn = 24'h00_0501;
    for (int i = 0; i < 16; i++) payload.push_back(8'($urandom));
    wire_frame(response, payload, flits);
    sb.check_wire_copy(0, response, flits);
    payload.delete();
    wire_frame(h, payload, flits);
    sb.check_wire_copy(0, h, flits);
    if (sb.errors != errors_before) sb.error("model check: a response resent as an error packet was flagged");
    h = response;
    h.flags.retrans = 1;
    for (int i = 0; i < 16; i++) payload.push_back(8'($urandom));
    wire_frame(h, payload, flits);
    sb.check_wire_copy(0, h, flits);
    expect_flagged("a response resent without its error", errors_before);
    sb.forget_wire(0, 31);
    sb.kind_count.delete("wire_copy");
    sb.kind_count.delete("wire_retrans");
    sb.wire_copies = copies_before;
    sb.wire_unflagged = unflagged_before;
  endtask
