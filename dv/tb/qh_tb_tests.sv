// Top-level tests, chosen with +test=<name>
package qh_tb_tests_pkg;
  import qh_pkg::*;
  import qh_model_pkg::*;
  import qh_tb_pkg::*;

class qh_tb_tests;
  qh_tb_pkg::qh_env env;
  string name;

  function new();
    env = new();
  endfunction

  function automatic int random_length();
    int r;
    r = $urandom_range(99, 0);
    if (r < 35) return $urandom_range(256, 1);
    if (r < 70) return $urandom_range(4096, 257);
    if (r < 90) return $urandom_range(16384, 4097);
    return $urandom_range(65536, 16385);
  endfunction

  task automatic start(int max_payload_log2, longint unsigned src_len = 2 * 1024 * 1024);
    env.power_on();
    for (int n = 0; n < qh_tb_pkg::num_nodes; n++) env.configure(n, max_payload_log2);
    for (int n = 0; n < qh_tb_pkg::num_nodes; n++) env.add_std_regions(n, src_len);
    for (int n = 0; n < qh_tb_pkg::num_nodes; n++) env.wait_links(n);
    env.start_consumers();
  endtask

  // Post count random writes on one connection with random gaps
  int notify_pct;

  task automatic stream(int node, int conn, int count, int max_gap, int max_length = 65536);
    int my_epoch;
    my_epoch = env.epoch;
    for (int i = 0; i < count; i++) begin
      int length;
      if (env.epoch != my_epoch) return;
      length = random_length();
      if (length > max_length) length = $urandom_range(max_length, 1);
      env.post_std(node, conn, length, -1, -1,
                   ($urandom_range(99, 0) < notify_pct) ? WQE_WRITE_NOTIFY : WQE_WRITE);
      env.cycles($urandom_range(max_gap, 0));
    end
  endtask

  task automatic streams(int conns_a[$], int conns_b[$], int count, int max_gap,
                         int max_length = 65536);
    fork
      begin
        foreach (conns_a[i]) begin
          automatic int ca = conns_a[i];
          automatic int cb = conns_b[i];
          fork
            stream(0, ca, count, max_gap, max_length);
            stream(1, cb, count, max_gap, max_length);
          join_none
        end
        wait fork;
      end
    join
  endtask

  task automatic pairs(int count, ref int conns_a[$], ref int conns_b[$], input int sprayed = 0);
    int used_a[int];
    int used_b[int];
    while (conns_a.size() < count) begin
      int a;
      int b;
      a = $urandom_range(65535, 0);
      b = $urandom_range(65535, 0);
      if (used_a.exists(a) || used_b.exists(b)) continue;
      used_a[a] = 1;
      used_b[b] = 1;
      conns_a.push_back(a);
      conns_b.push_back(b);
      env.connect(0, a, 1, b, sprayed);
    end
  endtask

  // Statistics against what the fabric saw, for runs without loss, faults or resets
  bit check_stats = 1;
  bit check_rx_stats = 1;

  task automatic read_stat(int n, qh_event_e e, output bit [31:0] value);
    drv[n].read_ok(REG_STAT_BASE + 16'(4 * e), value);
  endtask

  // Data frames between the design and the fabric, in either direction
  function automatic bit frames_in_fabric();
    for (int n = 0; n < num_nodes; n++) begin
      qh_tb_lane_pkg::qh_lane_group g;
      g = qh_tb_lane_pkg::group_of(n);
      for (int l = 0; l < N_LINKS; l++) begin
        if (g.cur[l] != null) return 1;
        for (int v = 0; v < N_VCS; v++) if (fabric.port_q[fabric.port(n, l, v)].size() != 0) return 1;
      end
    end
    return 0;
  endfunction

  // The counters count a frame at its start and the fabric at its end, and a receiver counts a
  // frame only after its context is fetched, so the two agree only at a quiet point. We read the
  // counters once no data flit has crossed a link for QUIET_CYCLES, more than a context fill with
  // a writeback takes, and read them again if a flit crossed while they were read. A run whose
  // links never stay quiet that long fails instead of waiting forever.
  localparam int QUIET_CYCLES = 1000;
  localparam int QUIET_LIMIT = 200000;

  // One counter of every node, read at a quiet point as in compare_stats
  task automatic read_stat_quiet(qh_event_e e, output bit [31:0] value[MAX_NODES], output bit ok);
    longint unsigned start_cycle;
    longint unsigned mark;
    start_cycle = cycle;
    ok = 0;
    forever begin
      if (cycle - fabric.last_data_flit >= QUIET_CYCLES && !frames_in_fabric()) begin
        mark = fabric.last_data_flit;
        for (int n = 0; n < num_nodes; n++) read_stat(n, e, value[n]);
        if (fabric.last_data_flit == mark) begin
          ok = 1;
          return;
        end
      end
      if (cycle - start_cycle > QUIET_LIMIT) begin
        sb.error($sformatf("%s not read: the links were never quiet for %0d cycles in %0d",
                           e.name(), QUIET_CYCLES, QUIET_LIMIT));
        return;
      end
      env.cycles(16);
    end
  endtask

  task automatic compare_stats();
    longint unsigned start_cycle;
    longint unsigned mark;
    bit [31:0] tx_pkt[MAX_NODES];
    bit [31:0] tx_ack[MAX_NODES];
    bit [31:0] rx_pkt[MAX_NODES];
    bit [31:0] busy[MAX_NODES];
    bit [31:0] dup[MAX_NODES];
    bit [31:0] ring_full[MAX_NODES];
    bit [31:0] drop_values[MAX_NODES][$];
    qh_event_e drop_events[$];
    drop_events = '{EV_DROP_CRC, EV_DROP_FRAMING, EV_DROP_FIELD, EV_DROP_NODE, EV_DROP_CONN,
                    EV_DROP_SOURCE, EV_DROP_WINDOW, EV_AXI_RD_ERROR, EV_AXI_WR_ERROR};
    start_cycle = cycle;
    forever begin
      if (cycle - fabric.last_data_flit >= QUIET_CYCLES && !frames_in_fabric()) begin
        mark = fabric.last_data_flit;
        for (int n = 0; n < num_nodes; n++) begin
          read_stat(n, EV_TX_PKT, tx_pkt[n]);
          read_stat(n, EV_TX_ACK, tx_ack[n]);
          read_stat(n, EV_RX_PKT, rx_pkt[n]);
          read_stat(n, EV_DROP_BUSY, busy[n]);
          read_stat(n, EV_DROP_DUP, dup[n]);
          read_stat(n, EV_RING_FULL, ring_full[n]);
          drop_values[n].delete();
          foreach (drop_events[i]) begin
            bit [31:0] value;
            read_stat(n, drop_events[i], value);
            drop_values[n].push_back(value);
          end
        end
        if (fabric.last_data_flit == mark) break;
      end
      if (cycle - start_cycle > QUIET_LIMIT) begin
        sb.error($sformatf("statistics not compared: the links were never quiet for %0d cycles in %0d",
                           QUIET_CYCLES, QUIET_LIMIT));
        return;
      end
      env.cycles(16);
    end

    // A frame counts as sent at its start. One that a link restart cut, in either direction,
    // reaches no receiver whole, and one cut on its way to a node is a framing drop there.
    for (int n = 0; n < num_nodes; n++) qh_tb_lane_pkg::group_of(n).settle();
    for (int n = 0; n < num_nodes; n++) begin
      int sent;
      int acks_sent;
      sent = fabric.data_from[n] + fabric.data_cut_from[n];
      acks_sent = fabric.ack_from[n] + fabric.ack_cut_from[n];
      if (sent != fabric.data_started[n] || acks_sent != fabric.ack_started[n])
        sb.error($sformatf({"node %0d: %0d data frames and %0d acknowledgments started, %0d and %0d ",
                            "ended or cut"}, n, fabric.data_started[n], fabric.ack_started[n],
                           sent, acks_sent));
      if (tx_pkt[n] != 32'(sent))
        sb.error($sformatf("node %0d: STAT TX_PKT %0d, fabric saw %0d whole and %0d cut", n,
                           tx_pkt[n], fabric.data_from[n], fabric.data_cut_from[n]));
      if (tx_ack[n] != 32'(acks_sent))
        sb.error($sformatf("node %0d: STAT TX_ACK %0d, fabric saw %0d whole and %0d cut", n,
                           tx_ack[n], fabric.ack_from[n], fabric.ack_cut_from[n]));
      if (!check_rx_stats) continue;
      if (rx_pkt[n] + busy[n] + dup[n] + ring_full[n] !=
          32'(fabric.data_to[n] - fabric.data_cut_to[n]))
        sb.error($sformatf({"node %0d: STAT RX_PKT %0d, DROP_BUSY %0d, DROP_DUP %0d, RING_FULL %0d, ",
                            "fabric delivered %0d whole"}, n, rx_pkt[n], busy[n], dup[n],
                           ring_full[n], fabric.data_to[n] - fabric.data_cut_to[n]));
      foreach (drop_events[i]) begin
        int expected;
        expected = drop_events[i] == EV_DROP_FRAMING ? fabric.cut_to[n] : 0;
        if (drop_values[n][i] != 32'(expected))
          sb.error($sformatf("node %0d: STAT %s is %0d, expected %0d", n, drop_events[i].name(),
                             drop_values[n][i], expected));
      end
    end
  endtask

  // A lost NAK names a packet the fabric lost or the receiver refused. A receiver can refuse a
  // packet without a NAK of its own (a full order queue, a NAK queue without room, a second NAK
  // while one waits), so a NAK the fabric cannot explain is an error only at a node that counted
  // no refusal at all.
  task automatic check_naks();
    bit [31:0] busy;
    bit [31:0] faults;
    bit [31:0] ring_full;
    if (!fabric.strict_naks) return;
    for (int n = 0; n < num_nodes; n++) begin
      if (fabric.unexplained_by[n] == 0) continue;
      read_stat(n, EV_DROP_BUSY, busy);
      read_stat(n, EV_PROT_FAULT, faults);
      read_stat(n, EV_RING_FULL, ring_full);
      if (busy == 0 && faults == 0 && ring_full == 0)
        sb.error($sformatf("node %0d: %0d NAKs lost named packets that were neither lost nor refused, the first %s",
                           n, fabric.unexplained_by[n], fabric.first_unexplained[n]));
    end
  endtask

  task automatic finish();
    env.cycles(3000);
    check_naks();
    if (check_stats && knobs.drop_ppm == 0 && knobs.corrupt_ppm == 0 && sb.outstanding() == 0)
      compare_stats();
    sb.final_check();
    env.report_fabric();
    if (sb.errors != 0) env.dump_stats();
    $display("%0d completions, %0d payload bytes placed, %0d cycles", sb.completions,
             sb.bytes_landed, qh_model_pkg::cycle);
    $display("wire: %0d data packets sent again, %0d of them without retrans", sb.wire_copies,
             sb.wire_unflagged);
    ->qh_tb_pkg::account_report;
    env.cycles(1);
    if (sb.fields_zeroed != 0)
      $display("%0d send completions with wr_id and length zero after their cache set was refilled",
               sb.fields_zeroed);
    if (sb.errors == 0) begin
      $display("PASS %s", name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", name, sb.errors);
      $fatal(1, "test failed");
    end
  endtask

  // Tests

  task automatic expect_reg(int n, bit [15:0] addr, bit [31:0] expected, bit [31:0] mask = '1);
    bit [31:0] value;
    drv[n].read_ok(addr, value);
    if ((value & mask) != (expected & mask))
      sb.error($sformatf("node %0d: register %h reads %h, expected %h", n, addr, value, expected));
  endtask

  // Reset values, clamping, byte strobes and unmapped addresses
  task automatic test_registers();
    bit [1:0] resp;
    bit [31:0] value;
    env.power_on();
    for (int n = 0; n < num_nodes; n++) begin
      expect_reg(n, REG_VERSION, QH_VERSION);
      expect_reg(n, REG_CTRL, 0);
      expect_reg(n, REG_NODE_ID, 0);
      expect_reg(n, REG_LINK_MODE, 32'hF0);
      expect_reg(n, REG_MAX_PAYLOAD, 12);
      expect_reg(n, REG_ACK_COUNT, 8);
      expect_reg(n, REG_ACK_TIMER, 256);
      expect_reg(n, REG_RETRY_TIMEOUT, 4096);
      expect_reg(n, REG_RETRY_LIMIT, 7);
      expect_reg(n, REG_WINDOW, 256);
      expect_reg(n, REG_BACKOFF, 1024);
      expect_reg(n, REG_INT_STATUS, 0);
      drv[n].write_ok(REG_MAX_PAYLOAD, 3);
      expect_reg(n, REG_MAX_PAYLOAD, 8);
      drv[n].write_ok(REG_MAX_PAYLOAD, 15);
      expect_reg(n, REG_MAX_PAYLOAD, 12);
      drv[n].write_ok(REG_NODE_ID, 32'hFFFF_F5A5);
      expect_reg(n, REG_NODE_ID, 32'h5A5);
      drv[n].write_strb(REG_NODE_ID, 32'h0000_0123, 4'b0011, resp);
      if (resp != 2'b00) sb.error($sformatf("node %0d: partial write answered %0d", n, resp));
      expect_reg(n, REG_NODE_ID, 32'h5A5);
      drv[n].write_ok(REG_CQ_BASE + 16'h20 * 5 + CQ_BASE_LO_OFF, 32'h1234_5660);
      expect_reg(n, REG_CQ_BASE + 16'h20 * 5 + CQ_BASE_LO_OFF, 32'h1234_5660);
      drv[n].write_ok(REG_CQ_BASE + 16'h20 * 5 + CQ_SIZE_OFF, 6);
      expect_reg(n, REG_CQ_BASE + 16'h20 * 5 + CQ_SIZE_OFF, 6, 32'h1F);
      drv[n].write(16'h0018, 32'h1, resp);
      if (resp != AXI_DECERR) sb.error($sformatf("node %0d: write to 0x0018 answered %0d", n, resp));
      drv[n].read(16'h001C, value, resp);
      if (resp != AXI_DECERR) sb.error($sformatf("node %0d: read of 0x001C answered %0d", n, resp));
      expect_reg(n, REG_STAT_BASE + 4 * EV_DOORBELL, 0);
    end
    for (int n = 0; n < num_nodes; n++) env.configure(n, 12);
    for (int n = 0; n < num_nodes; n++) env.wait_links(n);
  endtask

  task automatic test_single_write();
    start(12);
    env.connect(0, 7, 1, 300);
    env.post_std(0, 7, 1);
    env.post_std(0, 7, 4096, 0, 0);
    env.post_std(0, 7, 5000, 13, 51);
    env.post_std(1, 300, 3000, 60, 7);
    env.wait_done(400000);
  endtask

  task automatic test_random_stream();
    int a[$];
    int b[$];
    start($urandom_range(12, 10));
    notify_pct = 25;
    pairs(12, a, b, 2);
    streams(a, b, 5, 400);
    env.wait_done(3000000);
    check_faults(2);
    check_lost_resent();
    check_resend_counts();
  endtask

  task automatic test_axi_backpressure();
    int a[$];
    int b[$];
    for (int n = 0; n < 2; n++) begin
      qh_tb_pkg::knobs.aw_stall_pct[n] = 40;
      qh_tb_pkg::knobs.w_stall_pct[n] = 40;
      qh_tb_pkg::knobs.ar_stall_pct[n] = 40;
      qh_tb_pkg::knobs.r_bubble_pct[n] = 30;
      qh_tb_pkg::knobs.b_bubble_pct[n] = 30;
    end
    qh_tb_pkg::knobs.tx_stall_pct = 20;
    qh_tb_pkg::knobs.rx_bubble_pct = 10;
    start(10);
    pairs(6, a, b);
    streams(a, b, 4, 300, 16384);
    env.wait_done(3000000);
  endtask

  // First faulting packet is the first, a middle and the last one of an 8-packet message
  task automatic test_prot_fault();
    qh_model_pkg::qh_region wrong_key;
    qh_model_pkg::qh_region short_mid;
    qh_model_pkg::qh_region short_last;
    qh_model_pkg::qh_region no_right;
    qh_model_pkg::qh_region bad[4];
    bit [31:0] src_key;
    start(10);
    wrong_key = env.add_region(1, 65536, qh_pkg::ACC_REMOTE_WRITE);
    short_mid = env.add_region(1, 3584, qh_pkg::ACC_REMOTE_WRITE);
    short_last = env.add_region(1, 8192 - 100, qh_pkg::ACC_REMOTE_WRITE);
    no_right = env.add_region(1, 65536, qh_pkg::ACC_LOCAL_WRITE | qh_pkg::ACC_REMOTE_READ);
    bad = '{wrong_key, short_mid, short_last, no_right};
    check_rx_stats = 0;
    src_key = env.src_region[0].key();
    for (int i = 0; i < 5; i++) env.connect(0, 40 + i, 1, 80 + i);
    for (int i = 0; i < 4; i++) begin
      bit [31:0] rkey;
      rkey = bad[i].key();
      if (i == 0) rkey[31:14] = rkey[31:14] + 1;
      env.post_std(0, 40 + i, 2000);
      env.post(0, 40 + i, qh_pkg::WQE_WRITE, 8192, 4096 * (i + 1), 0, src_key, rkey);
      env.post_std(0, 40 + i, 3000);
      env.post_std(0, 40 + i, 100);
    end
    for (int i = 0; i < 3; i++) env.post_std(0, 44, 6000);
    env.post_std(1, 84, 5000);
    env.wait_done(1000000);
  endtask

  // Frames that every receive check must refuse, injected on one link of node 1
  task automatic test_rogue();
    qh_hdr_t base;
    qh_hdr_t h;
    qh_conn_state c;
    bit [31:0] start_count[qh_event_e];
    bit [31:0] value;
    int expected[qh_event_e];
    qh_event_e events[$];
    start(12);
    check_stats = 0;
    env.connect(0, 60, 1, 61);
    env.connect(0, 62, 1, 63);
    for (int i = 0; i < 3; i++) env.post_std(0, 60, $urandom_range(9000, 1));
    env.wait_done(400000);

    events = '{EV_DROP_CRC, EV_DROP_FRAMING, EV_DROP_FIELD, EV_DROP_NODE, EV_DROP_CONN,
               EV_DROP_SOURCE, EV_DROP_WINDOW, EV_DROP_DUP, EV_PROT_FAULT, EV_RX_PKT};
    foreach (events[i]) begin
      read_stat(1, events[i], start_count[events[i]]);
      expected[events[i]] = 0;
    end
    c = model.nodes[1].conns[63];
    base = '0;
    base.opcode = OP_WRITE;
    base.flags.first = 1;
    base.flags.last = 1;
    base.path = 2'd1;
    base.src_node = NODE_W'(node_id_of(0));
    base.dst_node = NODE_W'(node_id_of(1));
    base.src_conn = 16'd62;
    base.dst_conn = 16'd63;
    base.psn = c.epsn0;
    base.len = 13'd64;
    base.rkey = env.dst_region[1].key();
    base.roffset = ROFF_W'(env.alloc_dst(1, 4200));

    // One frame at a time, so that each finds the context cached and idle
    fabric.inject(1, 1, base, 64, 1);
    env.cycles(400);
    expected[EV_DROP_CRC]++;
    fabric.inject(1, 1, base, 64, 0, 1);
    env.cycles(400);
    expected[EV_DROP_FRAMING]++;
    h = base;
    h.opcode = 8'h37;
    fabric.inject(1, 1, h, 64);
    env.cycles(400);
    expected[EV_DROP_FIELD]++;
    h = base;
    h.len = 13'd4100;
    fabric.inject(1, 1, h, 4100);
    env.cycles(400);
    expected[EV_DROP_FIELD]++;
    h = base;
    h.dst_node = 12'h777;
    fabric.inject(1, 1, h, 64);
    env.cycles(400);
    expected[EV_DROP_NODE]++;
    h = base;
    h.dst_conn = 16'd5000;
    fabric.inject(1, 1, h, 64);
    env.cycles(400);
    expected[EV_DROP_CONN]++;
    h = base;
    h.src_conn = 16'd99;
    fabric.inject(1, 1, h, 64);
    env.cycles(400);
    expected[EV_DROP_SOURCE]++;
    h = base;
    h.psn = c.epsn0 + 300;
    fabric.inject(1, 1, h, 64);
    env.cycles(400);
    expected[EV_DROP_WINDOW]++;
    h = base;
    h.psn = c.epsn0 - 10;
    fabric.inject(1, 1, h, 64);
    env.cycles(400);
    expected[EV_DROP_DUP]++;
    h = base;
    h.rkey[31:14] = h.rkey[31:14] + 1;
    fabric.inject(1, 1, h, 64);
    env.cycles(400);
    expected[EV_PROT_FAULT]++;
    env.cycles(4000);

    foreach (events[i]) begin
      read_stat(1, events[i], value);
      if (value - start_count[events[i]] != 32'(expected[events[i]]))
        sb.error($sformatf("node 1: STAT %s went up by %0d, expected %0d", events[i].name(),
                           value - start_count[events[i]], expected[events[i]]));
    end

    // The receiver still takes ordinary traffic
    for (int i = 0; i < 3; i++) env.post_std(0, 60, $urandom_range(9000, 1));
    env.wait_done(400000);
  endtask

  // Source faults at the sender: a wrong local key, and a source page that answers SLVERR
  task automatic test_local_errors();
    qh_region broken;
    bit [31:0] lkey;
    longint unsigned lo;
    longint unsigned hi;
    start(10);
    check_rx_stats = 0;
    broken = env.add_region(0, 65536, ACC_LOCAL_READ);
    env.fill_random(0, broken);
    lo = broken.pages[0];
    hi = broken.pages[0];
    foreach (broken.pages[p]) begin
      if (broken.pages[p] < lo) lo = broken.pages[p];
      if (broken.pages[p] > hi) hi = broken.pages[p];
    end
    knobs.err_lo[0] = lo;
    knobs.err_hi[0] = hi + 4096;
    for (int i = 0; i < 3; i++) env.connect(0, 500 + i, 1, 600 + i);
    lkey = env.src_region[0].key();
    lkey[31:14] = lkey[31:14] + 1;
    env.post_std(0, 500, 3000);
    env.post(0, 500, WQE_WRITE, 5000, 100, env.alloc_dst(1, 5000), lkey,
             env.dst_region[1].key(), 1, CQE_LOCAL_ACCESS);
    env.post_std(0, 501, 3000);
    env.post(0, 501, WQE_WRITE, 5000, 4000, env.alloc_dst(1, 5000), broken.key(),
             env.dst_region[1].key(), 1, CQE_HOST_ERROR);
    for (int i = 0; i < 3; i++) env.post_std(0, 502, 7000);
    env.wait_done(1000000);
  endtask

  // Review finding 1: both sides send on connections of one context set
  task automatic test_shared_set();
    int a[$];
    int b[$];
    start(12);
    for (int i = 0; i < 6; i++) begin
      a.push_back(5 + 64 * (i + 1));
      b.push_back(5 + 64 * (i + 20));
      env.connect(0, a[i], 1, b[i]);
    end
    streams(a, b, 4, 50, 16384);
    env.wait_done(3000000);
  endtask

  // Ten receiving connections in one set of four ways
  task automatic test_eviction();
    int a[$];
    int b[$];
    start(10);
    for (int i = 0; i < 10; i++) begin
      a.push_back(300 + 7 * i);
      b.push_back(17 + 64 * (i + 3));
      env.connect(0, a[i], 1, b[i]);
    end
    fork
      begin
        foreach (a[i]) begin
          automatic int ca = a[i];
          fork
            for (int k = 0; k < 3; k++) env.post_std(0, ca, $urandom_range(49152, 16384));
          join_none
        end
        wait fork;
      end
    join
    env.post_std(1, b[0], 3000);
    env.wait_done(3000000);

    // The scenario needs receive windows written back and fetched again
    begin
      bit [31:0] writebacks;
      read_stat(1, EV_CTX_WRITEBACK, writebacks);
      if (writebacks == 0) sb.error("node 1: no context was written back");
    end
  endtask

  // Both instances reset in mid-traffic; the host memory and the fabric keep running
  task automatic test_reset_mid();
    int a[$];
    int b[$];
    bit [31:0] value;
    start(12);
    pairs(6, a, b);
    fork
      streams(a, b, 3, 100, 16384);
    join_none
    env.cycles(4000);

    check_stats = 0;
    $display("reset of both nodes at cycle %0d with %0d requests outstanding", cycle,
             sb.outstanding());
    env.consumers_paused = 1;
    for (int n = 0; n < 2; n++) qh_tb_pkg::drv[n].lock.get(1);
    env.epoch++;
    for (int n = 0; n < 2; n++) fabric.stale_records[n] = 1;
    qh_tb_pkg::knobs.flit_after_reset = 1;
    @(negedge qh_tb_pkg::ctl.clk);
    qh_tb_pkg::ctl.rst_n = '0;
    env.cycles(16);
    @(posedge qh_tb_pkg::ctl.clk);
    fork
      begin
        @(negedge qh_tb_pkg::ctl.clk);
        qh_tb_pkg::ctl.rst_n = '1;
      end
      qh_tb_pkg::drv[0].write_raw_ok(qh_pkg::REG_NODE_ID, qh_tb_pkg::node_id_of(0));
      qh_tb_pkg::drv[1].write_raw_ok(qh_pkg::REG_NODE_ID, qh_tb_pkg::node_id_of(1));
    join
    for (int n = 0; n < 2; n++) begin
      qh_tb_pkg::drv[n].read_raw_ok(qh_pkg::REG_NODE_ID, value);
      if (value[11:0] != 12'(qh_tb_pkg::node_id_of(n)))
        qh_tb_pkg::sb.error($sformatf("node %0d: NODE_ID reads %h after reset", n, value));
      qh_tb_pkg::drv[n].lock.put(1);
    end
    qh_tb_pkg::knobs.flit_after_reset = 0;

    // Software starts over on both sides
    qh_tb_pkg::sb.abort_all();
    for (int n = 0; n < 2; n++) env.configure(n, 12);
    foreach (a[i]) env.connect(0, a[i], 1, b[i]);
    env.consumers_paused = 0;
    for (int n = 0; n < 2; n++) env.wait_links(n);

    // Old frames and acknowledgments built from the old records can still leave after the
    // records are rewritten, so their NAKs are allowed until the fabric has drained
    env.cycles(4000);
    for (int n = 0; n < 2; n++) fabric.stale_records[n] = 0;
    streams(a, b, 3, 100, 16384);
    env.wait_done(3000000);
  endtask

  // LINK_MODE stepped through every grouping on both nodes while sprayed traffic drains
  task automatic test_mode_change();
    int a[$];
    int b[$];
    int widths[6] = '{1, 2, 1, 0, 2, 0};
    bit [31:0] framing;
    // Frames padded for the sender's old width that reach a receiver already set to the new one
    // fail qh_rx's length check and are resent by the timer, so receive counts are not compared
    check_rx_stats = 0;
    start(12);
    pairs(8, a, b, 1);
    fork
      streams(a, b, 8, 300, 16384);
    join_none
    foreach (widths[i]) begin
      int w;
      w = widths[i];
      env.cycles($urandom_range(8000, 4000));
      $display("cycle %0d: LINK_MODE width log2 %0d", cycle, w);
      fork
        drv[0].write_ok(REG_LINK_MODE, 32'hF0 | 32'(w));
        begin
          env.cycles($urandom_range(200, 0));
          drv[1].write_ok(REG_LINK_MODE, 32'hF0 | 32'(w));
        end
      join
    end
    env.wait_done(3000000);
    for (int n = 0; n < num_nodes; n++) begin
      qh_tb_lane_pkg::qh_lane_group g;
      read_stat(n, EV_DROP_FRAMING, framing);
      $display("node %0d: DROP_FRAMING %0d", n, framing);
      g = qh_tb_lane_pkg::group_of(n);
      $display("node %0d: %0d markers from the design, %0d sent to it, %0d flits in striped frames",
               n, g.markers_in, g.markers_out, g.striped_flits);
      // Every change sends one marker per link in each direction
      if (g.markers_in != 4 * 6 || g.markers_out != 4 * 6 || g.striped_flits == 0)
        sb.error($sformatf("node %0d: not every grouping change reached the fabric", n));
    end
  endtask

  // Payload placed at the receiver between its first and last placement
  task automatic measure(int gbps_target, int max_resent_per_lost);
    real gbps;
    longint unsigned span;
    longint unsigned lost;
    longint unsigned bytes;
    bytes = sb.node_bytes.exists(1) ? sb.node_bytes[1] : 0;
    span = bytes != 0 ? sb.last_landed[1] - sb.first_landed[1] + 1 : 1;
    gbps = real'(bytes) * 8.0 / (real'(span) * 2.5);
    $display("throughput: %0d bytes placed in %0d cycles, %.1f Gb/s (target %0d Gb/s)", bytes,
             span, gbps, gbps_target);
    if (gbps < gbps_target)
      qh_tb_pkg::sb.error($sformatf("throughput %.1f Gb/s below the %0d Gb/s target", gbps,
                                    gbps_target));
    if (max_resent_per_lost > 0) begin
      lost = qh_tb_pkg::fabric.dropped + qh_tb_pkg::fabric.corrupted;
      $display("resent %0d packets for %0d lost", qh_tb_pkg::fabric.retrans_frames, lost);
      if (qh_tb_pkg::fabric.retrans_frames > max_resent_per_lost * lost)
        qh_tb_pkg::sb.error($sformatf("%0d packets resent for %0d lost",
                                      qh_tb_pkg::fabric.retrans_frames, lost));
    end
  endtask

  // 16 sprayed connections, 4,096-byte writes, messages per connection x 64 KB in all
  task automatic test_throughput(int messages, int target, int resent_ratio);
    start(12, 16 * 1024 * 1024);
    for (int i = 0; i < 16; i++) env.connect(0, 100 + i, 1, 200 + 3 * i, 1);
    // Each connection writes its own page-aligned buffers, one after another
    for (int k = 0; k < messages; k++)
      for (int i = 0; i < 16; i++) begin
        longint unsigned page;
        longint unsigned loff;
        longint unsigned roff;
        page = longint'(i * messages + k + 1) * 4096;
        loff = page - env.src_region[0].fbo;
        roff = page - env.dst_region[1].fbo;
        env.post(0, 100 + i, WQE_WRITE, 4096, loff, roff, env.src_region[0].key(),
                 env.dst_region[1].key());
      end
    env.wait_done(4000000);
    measure(target, resent_ratio);
  endtask

`include "qh_tb_loss_tests.svh"
`include "dv/tb/qh_tb_sys_tests.svh"
`include "dv/tb/qh_tb_send_tests.svh"
`include "dv/tb/qh_tb_send_dbg.svh"
`include "dv/tb/qh_tb_tx_req.svh"
`include "qh_tb_inline_tests.svh"
`include "dv/tb/qh_tb_inline_dbg.svh"
`include "dv/tb/qh_tb_sq_tests.svh"
`include "dv/tb/qh_tb_read_tests.svh"
`include "dv/tb/qh_tb_resp_tests.svh"
`include "dv/tb/qh_tb_rsp_fail_tests.svh"
`include "dv/tb/qh_tb_ring_tests.svh"
`include "dv/tb/qh_tb_rogue_read_tests.svh"
`include "dv/tb/qh_tb_flush_tests.svh"
`include "dv/tb/qh_tb_link_tests.svh"
`include "dv/tb/qh_tb_lane_tests.svh"
`include "dv/tb/qh_tb_corner_tests.svh"
`include "dv/tb/qh_tb_pinned_tests.svh"
`include "dv/tb/qh_tb_pinned_stall_tests.svh"
`include "dv/tb/qh_tb_axil_reset_tests.svh"
`include "dv/tb/qh_tb_field_tests.svh"
`include "dv/tb/qh_tb_stripe_tests.svh"
`include "dv/tb/qh_tb_tx_tests.svh"
`include "dv/tb/qh_tb_hold_tests.svh"
`include "dv/tb/qh_tb_fault_flush_tests.svh"

  task automatic run();
    int value;
    if (!$value$plusargs("test=%s", name)) name = "single_write";
    sb.test_name = name;
    if ($value$plusargs("drop_ppm=%d", value)) qh_tb_pkg::knobs.drop_ppm = value;
    if ($value$plusargs("corrupt_ppm=%d", value)) qh_tb_pkg::knobs.corrupt_ppm = value;
    if ($value$plusargs("mark_ppm=%d", value)) qh_tb_pkg::knobs.mark_ppm = value;
    if ($value$plusargs("tx_stall_pct=%d", value)) qh_tb_pkg::knobs.tx_stall_pct = value;
    $display("test %s", name);
    case (name)
      "single_write": test_single_write();
      "random_stream": test_random_stream();
      "axi_backpressure": test_axi_backpressure();
      "prot_fault": test_prot_fault();
      "shared_set": test_shared_set();
      "eviction": test_eviction();
      "reset_mid": test_reset_mid();
      "mode_change": test_mode_change();
      "registers": test_registers();
      "rogue": test_rogue();
      "local_errors": test_local_errors();
      "stats": test_stats();
      "nq_coalesce": test_nq_coalesce();
      "cq_nq_full": test_cq_nq_full();
      "reset_one": test_reset_one();
      "rogue_full": test_rogue_full();
      "throughput_striped": test_throughput_striped();
      "pending": test_pending();
      "pending_word": test_pending_word();
      "visit_busy_set": test_visit_busy_set();
      "hold_single": test_hold_single();
      "drr_burst": test_drr_burst();
      "inline_owed": test_inline_owed();
      // 8 MB, as the throughput target is measured over at least that much
      "throughput": test_throughput(128, 190, 0);
      "loss_throughput": begin
        qh_tb_pkg::knobs.drop_ppm = 1000;
        qh_tb_pkg::knobs.corrupt_ppm = 100;
        test_throughput(24, 150, 2);
      end
      "tail_loss": test_tail_loss();
      "timer_bound": test_timer_bound();
      "orig_after_retrans": test_orig_after_retrans();
      "psn_wrap": test_psn_wrap();
      "lost_nak": test_lost_nak();
      "resend_twice": test_resend_twice();
      "lost_ack": test_lost_ack();
      "two_losses_one_path": test_two_losses_one_path();
      "corrupt_header": test_corrupt_header();
      "corrupt_payload": test_corrupt_payload();
      "retry_limit": test_retry_limit();
      "eviction_holes": test_eviction_holes();
      "cwnd_marks": test_cwnd_marks();
      "pacing": test_pacing();
      "retry_later_bound": test_retry_later_bound();
      "pacing_bound": test_pacing_bound();
      "loss_ratio": test_loss_ratio();
      "loss_perf": test_loss_perf();
      "four_node": test_four_node();
      "rogue_peer": test_rogue_peer();
      "send_three_to_one": test_send_three_to_one();
      "ring_full": test_ring_full();
      "ring_last_slot": test_ring_last_slot();
      "send_loss": test_send_loss();
      "rogue_send": test_rogue_send();
      "send_dbg": test_send_dbg();
      "tx_requests": test_tx_requests();
      "tx_responses": test_tx_responses();
      "tx_fence_path": test_tx_fence_path();
      "inline_latency": test_inline_latency();
      "inline_b2b": test_inline_b2b();
      "inline_busy": test_inline_busy();
      "inline_fast_path": test_inline_fast_path();
      "read_sizes": test_read_sizes();
      "read_both_ways": test_read_both_ways();
      "read_eight": test_read_eight();
      "read_then_write": test_read_then_write();
      "atomic_after_lost_write": test_atomic_after_lost_write();
      "fetch_add_line": test_fetch_add_line();
      "cmp_swap_race": test_cmp_swap_race();
      "atomic_dup": test_atomic_dup();
      "read_shared_set": test_read_shared_set();
      "read_33": test_read_33();
      "read_loss": test_read_loss();
      "read_prot": test_read_prot();
      "read_model_check": test_read_model_check();
      "resp_reset_responder": test_resp_reset_responder();
      "resp_reset_requester": test_resp_reset_requester();
      "resp_long_read": test_resp_long_read();
      "resp_reads_under_writes": test_resp_reads_under_writes();
      "resp_fence": test_resp_fence();
      "resp_error_packet": test_resp_error_packet();
      "resp_record_pool": test_resp_record_pool();
      "resp_local_fault_pool": test_resp_local_fault_pool();
      "resp_resend_fails": test_resp_resend_fails();
      "resp_resend_after_failure": test_resp_resend_after_failure();
      "ring_registers": test_ring_registers();
      "ring_send_rate": test_ring_send_rate();
      "ctx_set_completions": test_ctx_set_completions();
      "wqe_read_error": test_wqe_read_error();
      "rogue_reads": test_rogue_reads();
      "refusal_naks": test_refusal_naks();
      "retry_mixed": test_retry_mixed();
      "inline_imm": test_inline_imm();
      "flood": test_flood();
      "mode_cycle": test_mode_cycle();
      "throughput_2x2": test_throughput_grouped(1);
      "drop_framing": test_drop_framing();
      "drop_node": test_drop_node();
      "one_path": test_one_path();
      "pinned_hold": test_pinned_hold();
      "pinned_down": test_pinned_down();
      "peer_restart": test_peer_restart();
      "evict_holes": test_evict_holes();
      "two_rings": test_two_rings();
      "lane_credit_stall": test_lane_credit_stall();
      "lane_skew": test_lane_skew();
      "lane_padding": test_lane_padding();
      "init_groupings": test_init_groupings();
      "link_down_pinned": test_link_down_pinned();
      "pinned_resend_down": test_pinned_resend_down();
      "pinned_regroup": test_pinned_regroup();
      "pinned_stall": test_pinned_stall(0);
      "pinned_stall_retry": test_pinned_stall(1);
      "read_path_down": test_read_path_down();
      "axil_reset": test_axil_reset();
      "marker_lane": test_marker_lane();
      "ack_aux": test_ack_aux();
      "desc_read_error": test_desc_read_error();
      "stripe_partner": test_stripe_partner();
      "staging_deadlock": test_staging_deadlock(3);
      "staging_deadlock_burst": test_staging_deadlock(8);
      "staging_self": test_staging_self(3);
      "staging_self_burst": test_staging_self(8);
      "local_fault_next": test_local_fault_next();
      "local_fault_last": test_local_fault_last();
      "tx_throughput": test_tx_throughput();
      "held_evicted": test_held_evicted();
      "listed_rewrite": test_listed_rewrite();
      "stripe_rx_rate": test_stripe_rx_rate();
      "inline_flush": test_inline_flush();
      "flush_mix": test_flush_mix();
      default: qh_tb_pkg::sb.error($sformatf("no test named %s", name));
    endcase
    finish();
  endtask
endclass

endpackage
