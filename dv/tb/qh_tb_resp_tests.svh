// Responder and requester tests of reads and atomics, included in the qh_tb_tests class

  // Host memory errors at one node, told to the reference model too
  function automatic void set_host_error(int n, longint unsigned lo, longint unsigned hi);
    knobs.err_lo[n] = lo;
    knobs.err_hi[n] = hi;
    model.nodes[n].err_lo = lo;
    model.nodes[n].err_hi = hi;
  endfunction

  task automatic set_reg_all(bit [AXIL_AW-1:0] addr, bit [31:0] value);
    for (int n = 0; n < num_nodes; n++) drv[n].write_ok(addr, value);
  endtask

  // Reset one node with rst_n alone, then the restart procedure: its connection records are
  // written invalid before CTRL.enable is set again
  task automatic reset_and_restart(int target, int retry_timeout, int retry_limit);
    bit [31:0] value;
    env.consumers_paused = 1;
    doorbells_held[target] = 1;
    drv[target].lock.get(1);
    @(negedge ctl.clk);
    ctl.rst_n[target] = 1'b0;
    env.cycles(16);
    @(negedge ctl.clk);
    ctl.rst_n[target] = 1'b1;
    drv[target].read_raw_ok(REG_CTRL, value);
    if (value[0]) sb.error($sformatf("node %0d: CTRL.enable set after rst_n", target));
    drv[target].lock.put(1);
    doorbells_held[target] = 0;

    sb.reset_node(target);
    foreach (model.nodes[target].conns[conn])
      model.nodes[target].mem.write_vec(CTX_BASE + longint'(conn) * CTX_REC_BYTES, '0,
                                        CTX_REC_BYTES);
    env.configure(target, model.nodes[target].max_payload_log2);
    drv[target].write_ok(REG_RETRY_TIMEOUT, retry_timeout);
    drv[target].write_ok(REG_RETRY_LIMIT, retry_limit);
    env.consumers_paused = 0;
    env.wait_links(target);
  endtask

  // Fetch-adds whose responses are in flight or lost when the responder is reset
  task automatic test_resp_reset_responder();
    int a[$];
    int b[$];
    longint unsigned target[4];
    bit [63:0] init[4];
    bit [63:0] after_reset[4];
    qh_msg adds[$];
    qh_fault_rule lose;
    longint unsigned started;
    bit [63:0] sum;
    int executed;
    int failed;
    start_reads(12);
    check_stats = 0;
    set_reg_all(REG_RETRY_TIMEOUT, 1500);
    set_reg_all(REG_RETRY_LIMIT, 3);
    // Slow placement at the requester keeps responses in flight longer
    knobs.lat_min[0] = 300;
    knobs.lat_max[0] = 600;
    pairs(16, a, b, 2);
    for (int t = 0; t < 4; t++) begin
      init[t] = {$urandom, $urandom};
      target[t] = env.alloc_target(1, init[t]);
    end
    // The responses of four connections never arrive, so those requests are resent after the
    // responder has run them
    for (int i = 0; i < 4; i++) begin
      lose = fabric.add_rule(FAULT_DROP);
      lose.kind = FRAME_DATA;
      lose.node = 1;
      lose.conn = b[i];
      lose.opcode = OP_ATOMIC_RESP;
      lose.count = -1;
    end
    foreach (a[i]) begin
      env.post_atomic(0, a[i], WQE_FETCH_ADD, target[i % 4], 64'($urandom) + 1);
      adds.push_back(last_msg());
    end

    // Reset once an add has run whose completion has not come back
    started = cycle;
    forever begin
      int in_flight;
      in_flight = 0;
      foreach (adds[i]) if (adds[i].executed && !adds[i].done) in_flight++;
      if (in_flight >= 4) break;
      if (cycle - started > 200000) begin
        sb.error("test setup: no fetch-add ran with its completion outstanding");
        break;
      end
      env.cycles(1);
    end
    $display("reset of node 1 at cycle %0d, %0d requests outstanding", cycle, sb.outstanding());
    reset_and_restart(1, 1500, 3);
    env.wait_done(600000);

    // Each add applied at most once, and each WQE ends with status 0 or 2
    foreach (adds[i]) begin
      if (!(adds[i].seen_status inside {CQE_OK, CQE_RETRY_EXCEEDED}))
        sb.error($sformatf("conn %0d: fetch-add completed with status %0d, expected 0 or 2",
                           adds[i].conn, adds[i].seen_status));
      if (adds[i].seen_status == CQE_OK && !adds[i].executed)
        sb.error($sformatf("conn %0d: fetch-add completed with status 0 but never wrote its target",
                           adds[i].conn));
      if (adds[i].executed) executed++;
      if (adds[i].seen_status == CQE_RETRY_EXCEEDED) failed++;
    end
    for (int t = 0; t < 4; t++) begin
      sum = init[t];
      foreach (adds[i]) if (i % 4 == t && adds[i].executed) sum += adds[i].compare_add;
      expect_target(1, target[t], sum);
      after_reset[t] = sum;
    end
    $display("%0d of %0d fetch-adds ran, %0d failed at the retry limit", executed, adds.size(),
             failed);
    if (failed == 0) sb.error("no fetch-add reached the retry limit, so no request met the reset responder");

    // Both sides build the connections again and add once more. The adds of one target differ,
    // so the scoreboard can tell which connection wrote it.
    foreach (fabric.rules[i]) fabric.rules[i].count = 0;
    foreach (a[i]) reconnect(0, a[i], 1, b[i]);
    adds.delete();
    foreach (a[i]) begin
      env.post_atomic(0, a[i], WQE_FETCH_ADD, target[i % 4], 64'($urandom) + 1);
      adds.push_back(last_msg());
    end
    env.wait_done(600000);
    foreach (adds[i])
      if (adds[i].seen_status != CQE_OK || !adds[i].executed)
        sb.error($sformatf("conn %0d: fetch-add on the rebuilt connection completed with status %0d, executed %0d",
                           adds[i].conn, adds[i].seen_status, adds[i].executed));
    for (int t = 0; t < 4; t++) begin
      sum = after_reset[t];
      foreach (adds[i]) if (i % 4 == t) sum += adds[i].compare_add;
      expect_target(1, target[t], sum);
    end
  endtask

  // The requester is reset with 1 MB reads outstanding: from then on no AW may reach the old
  // sinks
  task automatic test_resp_reset_requester();
    int a[$];
    int b[$];
    qh_msg reads[$];
    longint unsigned started;
    longint unsigned reset_at;
    int landed;
    start_reads(12);
    check_stats = 0;
    set_reg_all(REG_RETRY_TIMEOUT, 1500);
    set_reg_all(REG_RETRY_LIMIT, 3);
    pairs(4, a, b, 2);
    foreach (a[i]) begin
      env.post_read(0, a[i], 1024 * 1024);
      reads.push_back(last_msg());
    end
    started = cycle;
    forever begin
      int partly;
      partly = 0;
      foreach (reads[i])
        if (reads[i].bytes_landed > 0 && reads[i].bytes_landed < reads[i].bytes_required) partly++;
      if (partly >= 2) break;
      if (cycle - started > 400000) begin
        sb.error("test setup: no read was partly placed");
        break;
      end
      env.cycles(1);
    end
    foreach (reads[i]) landed += reads[i].bytes_landed;
    $display("reset of node 0 at cycle %0d, %0d of %0d read bytes placed", cycle, landed,
             4 * 1024 * 1024);

    // Every line of the old sinks is barred to addresses issued after the reset
    reset_at = cycle + 1;
    foreach (reads[i]) begin
      qh_msg m;
      m = reads[i];
      for (int off = 0; off < m.length; off += 64)
        sb.bar_line(0, model.translate(model.nodes[0], m.lkey, m.loffset + off) >> 6, reset_at);
      sb.bar_line(0, model.translate(model.nodes[0], m.lkey, m.loffset + m.length - 1) >> 6,
                  reset_at);
    end
    reset_and_restart(0, 1500, 3);
    env.wait_done(600000);

    // The responder's entries drain at its retry limit, then the pairs are built again and read.
    // The reads issued before the reset are aborted and not waited for, so we wait for the
    // responder's CTX_CMD to succeed instead. A requester record made valid before that would take
    // the old responses of PSNs below 32.
    foreach (b[i]) invalidate_retry(1, b[i]);
    foreach (a[i]) reconnect(0, a[i], 1, b[i]);
    foreach (a[i]) env.post_read(0, a[i], 65536);
    env.wait_done(600000);
    env.cycles(20000);
    $display("writes to old sinks after the reset: %0d", sb.barred_writes);
  endtask

  // One 1 MB read with ACK_COUNT 8 and then with 64
  task automatic test_resp_long_read();
    longint unsigned span[2];
    int counts[2] = '{8, 64};
    start_reads(12);
    env.connect(0, 41, 1, 141, 1);
    foreach (counts[i]) begin
      qh_msg m;
      set_reg_all(REG_ACK_COUNT, counts[i]);
      env.post_read(0, 41, 1024 * 1024);
      m = last_msg();
      env.wait_done(2000000);
      span[i] = m.done_cycle - m.post_cycle;
      $display("ACK_COUNT %0d: 1 MB read in %0d cycles", counts[i], span[i]);
    end
    if (span[1] >= 2 * span[0])
      sb.error($sformatf("the read took %0d cycles with ACK_COUNT 64, not under twice the %0d of ACK_COUNT 8",
                         span[1], span[0]));
  endtask

  // The throughput stream on 16 connections, and 64 KB reads both ways on four others
  task automatic test_resp_reads_under_writes();
    longint unsigned first;
    longint unsigned last;
    longint unsigned bytes;
    int messages;
    messages = 32;
    start(12, 16 * 1024 * 1024);
    for (int n = 0; n < num_nodes; n++) env.add_read_regions(n);
    for (int i = 0; i < 16; i++) env.connect(0, 100 + i, 1, 200 + 3 * i, 1);
    for (int i = 0; i < 4; i++) env.connect(0, 400 + i, 1, 500 + i, 1);
    fork
      for (int k = 0; k < messages; k++)
        for (int i = 0; i < 16; i++) begin
          longint unsigned page;
          page = longint'(i * messages + k + 1) * 4096;
          env.post(0, 100 + i, WQE_WRITE, 4096, page - env.src_region[0].fbo,
                   page - env.dst_region[1].fbo, env.src_region[0].key(),
                   env.dst_region[1].key());
        end
      for (int k = 0; k < 4; k++)
        for (int i = 0; i < 4; i++) begin
          if (i < 2) env.post_read(0, 400 + i, 65536);
          else env.post_read(1, 500 + i, 65536);
          env.cycles(200);
        end
    join
    env.wait_done(4000000);
    first = '1;
    last = 0;
    bytes = 0;
    foreach (model.msgs[i]) begin
      qh_msg m;
      m = model.msgs[i];
      if (m.opcode == WQE_READ) begin
        if (m.seen_status != CQE_OK)
          sb.error($sformatf("node %0d conn %0d: read completed with status %0d", m.src, m.conn,
                             m.seen_status));
        continue;
      end
      if (m.post_cycle < first) first = m.post_cycle;
      if (m.done_cycle > last) last = m.done_cycle;
      bytes += m.length;
    end
    $display("writes under reads: %0d bytes from first post to last completion in %0d cycles, %.1f Gb/s",
             bytes, last - first, real'(bytes) * 8.0 / (real'(last - first) * 2.5));
  endtask

  // Fenced writes behind an atomic of the same bytes, behind a read of their target and behind a
  // read into their own source
  task automatic test_resp_fence();
    qh_region shared;
    qh_region local_buffer;
    qh_msg atomics[$];
    longint unsigned targets[$];
    bit [63:0] written[$];
    bit [63:0] init;
    qh_node_state s;
    qh_node_state d;
    start_reads(12);
    s = model.nodes[0];
    d = model.nodes[1];
    shared = env.add_region(1, 1024 * 1024, ACC_REMOTE_WRITE | ACC_REMOTE_READ | ACC_LOCAL_READ);
    env.fill_random(1, shared);
    local_buffer = env.add_region(0, 256 * 1024, ACC_LOCAL_WRITE | ACC_LOCAL_READ);
    env.fill_random(0, local_buffer);
    env.connect(0, 80, 1, 180, 1);
    env.connect(0, 81, 1, 181, 1);
    env.connect(0, 82, 1, 182, 1);
    for (int round = 0; round < 3; round++) begin
      longint unsigned target;
      longint unsigned loff;
      longint unsigned area;
      longint unsigned buffer;
      longint unsigned roff;
      int length;
      bit [7:0] placed[$];
      qh_conn_state c;

      // A fetch-add, then a fenced write of the same 8 bytes
      init = {$urandom, $urandom};
      target = env.alloc_target(1, init);
      env.post_atomic(0, 80, WQE_FETCH_ADD, target, {$urandom, $urandom});
      atomics.push_back(last_msg());
      loff = $urandom_range(int'(env.src_region[0].length) - 128, 0);
      written.push_back(64'(s.mem.read_vec(model.translate(s, env.src_region[0].key(), loff), 8)));
      targets.push_back(target);
      env.post(0, 80, WQE_WRITE, 8, loff, target, env.src_region[0].key(),
               env.atomic_region[1].key(), 1, -1, '0, '0, 1);

      // A read, then a fenced write of its source: the read returns the old bytes
      length = $urandom_range(12000, 1);
      area = longint'(round) * 65536 + $urandom_range(4000, 0);
      env.post(0, 81, WQE_READ, length, env.alloc_sink(0, length), area, env.sink_region[0].key(),
               shared.key());
      loff = $urandom_range(int'(env.src_region[0].length) - length - 128, 0);
      env.post(0, 81, WQE_WRITE, length, loff, area, env.src_region[0].key(), shared.key(), 1, -1,
               '0, '0, 1);

      // A read into a local buffer, then a fenced write from it: the write sends what the read
      // placed, which the model would otherwise take from the buffer as it is now
      length = $urandom_range(12000, 1);
      buffer = longint'(round) * 65536 + $urandom_range(4000, 0);
      roff = $urandom_range(int'(env.read_region[1].length) - length - 128, 0);
      placed.delete();
      for (int i = 0; i < length; i++)
        placed.push_back(d.mem.read_byte(model.translate(d, env.read_region[1].key(), roff + i)));
      env.post(0, 82, WQE_READ, length, buffer, roff, local_buffer.key(),
               env.read_region[1].key());
      area = env.alloc_dst(1, length);
      c = s.conns[82];
      env.post(0, 82, WQE_WRITE, length, buffer, area, local_buffer.key(),
               env.dst_region[1].key(), 0, -1, '0, '0, 1);
      for (int i = 0; i < length; i++) begin
        longint unsigned addr;
        addr = model.translate(d, env.dst_region[1].key(), area + i);
        sb.expect_lines[1][addr>>6].data[addr&63] = placed[i];
      end
      env.doorbell(0, c, env.epoch);
    end
    env.wait_done(2000000);

    // The write lands after the atomic: the atomic found the old value, the write's bytes stay
    foreach (atomics[i]) begin
      if (result_of(atomics[i]) != atomics[i].original || !atomics[i].executed)
        sb.error($sformatf("fetch-add %0d returned %h, expected the value it replaced", i,
                           result_of(atomics[i])));
      expect_target(1, targets[i], written[i]);
    end
  endtask

  // An AXI error on the responder's source read of the second packet of a three-packet read
  task automatic test_resp_error_packet();
    qh_region source;
    qh_msg broken;
    qh_msg good;
    int payload;
    bit [31:0] faults;
    start_reads(12);
    check_stats = 0;
    payload = 4096;
    source = env.add_region(1, 3 * 4096, ACC_REMOTE_READ, 0);
    env.fill_random(1, source);
    set_host_error(1, source.pages[1], source.pages[1] + 4096);
    env.connect(0, 90, 1, 190, 1);
    env.connect(0, 91, 1, 191, 1);
    env.post_read(0, 90, $urandom_range(5000, 1));
    env.post(0, 90, WQE_READ, 2 * payload + 1000, env.alloc_sink(0, 2 * payload + 1000), 0,
             env.sink_region[0].key(), source.key());
    broken = last_msg();
    if (broken.exp_status != CQE_REMOTE_ACCESS || broken.bytes_required != payload)
      sb.error($sformatf("test setup: the model expects status %0d and %0d bytes", broken.exp_status,
                         broken.bytes_required));
    env.post_std(0, 90, $urandom_range(3000, 1));
    env.post_read(0, 91, 3 * payload);
    good = last_msg();
    env.wait_done(1000000);
    $display("read with an error packet: status %0d, %0d bytes placed", broken.seen_status,
             broken.bytes_landed);
    if (broken.bytes_landed != payload)
      sb.error($sformatf("the first packet placed %0d bytes, expected %0d", broken.bytes_landed,
                         payload));
    if (good.seen_status != CQE_OK) sb.error("the read of the other connection failed");
    read_stat(0, EV_PROT_FAULT, faults);
    if (faults != 0) sb.error($sformatf("node 0: PROT_FAULT %0d for an error packet", faults));
    read_stat(1, EV_AXI_RD_ERROR, faults);
    $display("node 1: AXI_RD_ERROR %0d", faults);
    if (faults == 0) sb.error("node 1 counted no read error, so the error was never met");
  endtask

  // Writes with notification parked above holes that the fabric keeps open: conns lists the
  // sending side's connections, each of which gets one dropped write and then its notifications
  task automatic park_records(int sender, int conns[$], int records, ref qh_fault_rule holes[$]);
    int per_conn[$];
    foreach (conns[i]) per_conn.push_back(0);
    for (int i = 0; i < records; i++) per_conn[i % conns.size()]++;
    foreach (conns[i]) begin
      qh_fault_rule r;
      qh_conn_state c;
      c = model.nodes[sender].conns[conns[i]];
      r = fabric.add_rule(FAULT_DROP);
      r.kind = FRAME_DATA;
      r.node = sender;
      r.conn = conns[i];
      r.psn = c.psn0;
      r.count = -1;
      holes.push_back(r);
      env.post_std(sender, conns[i], 64);
      for (int k = 0; k < per_conn[i]; k++) env.post_std(sender, conns[i], 64, -1, -1,
                                                          WQE_WRITE_NOTIFY);
    end
  endtask

  task automatic fill_holes(qh_fault_rule holes[$]);
    foreach (holes[i]) begin
      if (holes[i].hits == 0) sb.error($sformatf("test setup: hole %0d was never dropped", i));
      holes[i].count = 0;
    end
  endtask

  // The responder's record pool held at 63 while reads above the holes arrive. Node 1's ends of
  // the connections fall at most two to a context set, so no lookup is refused as busy.
  task automatic test_resp_record_pool();
    int hole_a[$];
    int late_a[$];
    qh_fault_rule holes[$];
    qh_msg early[$];
    bit [31:0] busy[3];
    start_reads(12);
    check_stats = 0;
    set_reg_all(REG_RETRY_TIMEOUT, 16384);
    for (int i = 0; i < 32; i++) begin
      env.connect(0, 100 + i, 1, 2000 + i);
      env.connect(0, 200 + i, 1, 2100 + i);
      hole_a.push_back(100 + i);
      late_a.push_back(200 + i);
    end
    park_records(0, hole_a, 63, holes);
    env.cycles(3000);
    read_stat(1, EV_DROP_BUSY, busy[0]);
    foreach (hole_a[i]) begin
      env.post_read(0, hole_a[i], $urandom_range(4096, 1));
      early.push_back(last_msg());
    end
    env.cycles(6000);
    read_stat(1, EV_DROP_BUSY, busy[1]);
    $display("reads above the holes: node 1 DROP_BUSY went up by %0d", busy[1] - busy[0]);
    if (busy[1] - busy[0] < 32'(early.size()))
      sb.error($sformatf("node 1 refused %0d times, fewer than the %0d reads above the holes",
                         busy[1] - busy[0], early.size()));
    foreach (early[i])
      if (early[i].done)
        sb.error($sformatf("conn %0d: the read completed while its hole was open", early[i].conn));
    fill_holes(holes);
    env.wait_done(1000000);
    // Entries are freed once the acknowledgments of the last responses arrive
    env.cycles(3000);

    // 32 reads at once on connections with nothing open take all 32 entries
    read_stat(1, EV_DROP_BUSY, busy[1]);
    foreach (late_a[i]) begin
      int length;
      longint unsigned roff;
      length = $urandom_range(2048, 1);
      roff = $urandom_range(int'(env.read_region[1].length) - length - 128, 0);
      env.post(0, late_a[i], WQE_READ, length, env.alloc_sink(0, length), roff,
               env.sink_region[0].key(), env.read_region[1].key(), 0);
    end
    foreach (late_a[i]) env.doorbell(0, model.nodes[0].conns[late_a[i]], env.epoch);
    env.wait_done(1000000);
    read_stat(1, EV_DROP_BUSY, busy[2]);
    $display("32 reads at once: node 1 DROP_BUSY went up by %0d", busy[2] - busy[1]);
    if (busy[2] != busy[1])
      sb.error($sformatf("node 1 refused %0d of the 32 reads sent at once", busy[2] - busy[1]));
  endtask

  // The requester's record pool held full while a sprayed read places two packets in its 8 KB
  // sink and fails the local check on the other two
  task automatic test_resp_local_fault_pool();
    int hole_b[$];
    qh_fault_rule holes[$];
    qh_region narrow;
    qh_msg m;
    bit [31:0] faults[2];
    start_reads(12);
    check_stats = 0;
    check_rx_stats = 0;
    set_reg_all(REG_RETRY_TIMEOUT, 16384);
    for (int i = 0; i < 32; i++) begin
      env.connect(0, 100 + i, 1, 2000 + i);
      hole_b.push_back(2000 + i);
    end
    narrow = env.add_region(0, 8192, ACC_LOCAL_WRITE);
    park_records(1, hole_b, 63, holes);
    env.cycles(3000);
    read_stat(0, EV_PROT_FAULT, faults[0]);
    env.connect(0, 1000, 1, 1100, 1);
    env.post(0, 1000, WQE_READ, 4 * 4096, 0, $urandom_range(100000, 0), narrow.key(),
             env.read_region[1].key());
    m = last_msg();
    if (m.exp_status != CQE_LOCAL_ACCESS) sb.error("test setup: the read is expected to fail locally");
    env.cycles(8000);
    fill_holes(holes);
    env.wait_done(1000000);
    read_stat(0, EV_PROT_FAULT, faults[1]);
    $display("read into the 8 KB sink: status %0d, PROT_FAULT at node 0 went up by %0d",
             m.seen_status, faults[1] - faults[0]);
    if (faults[1] - faults[0] != 2)
      sb.error($sformatf("node 0: PROT_FAULT went up by %0d, expected 2 (packets 2 and 3)",
                         faults[1] - faults[0]));
  endtask
