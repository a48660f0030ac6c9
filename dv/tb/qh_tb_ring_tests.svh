// Receive ring and completion tests, included in the qh_tb_tests class

  // Reset values of every register of the 64 rings
  task automatic expect_ring_resets(int n);
    for (int r = 0; r < 64; r++) begin
      expect_reg(n, ring_reg(r, RRING_BASE_LO_OFF), 0);
      expect_reg(n, ring_reg(r, RRING_BASE_HI_OFF), 0);
      expect_reg(n, ring_reg(r, RRING_CFG_OFF), 32'h600);
      expect_reg(n, ring_reg(r, RRING_PI_OFF), 0);
      expect_reg(n, ring_reg(r, RRING_CI_OFF), 0);
      for (int offset = 'h14; offset < 'h20; offset += 4) expect_reg(n, ring_reg(r, offset), 0);
    end
  endtask

  function automatic bit [31:0] clamped_cfg(bit [31:0] value);
    int slot;
    slot = int'(value[11:8]);
    if (slot < 6) slot = 6;
    if (slot > 12) slot = 12;
    return {value[31], 9'd0, value[21:16], 4'd0, 4'(slot), 4'd0, value[3:0]};
  endfunction

  // All 64 rings after power-up, written with other values, and again after an rst_n pulse
  task automatic test_ring_registers();
    bit [31:0] base_lo[MAX_NODES][64];
    bit [31:0] base_hi[MAX_NODES][64];
    bit [31:0] cfg[MAX_NODES][64];
    bit [31:0] pi[MAX_NODES][64];
    env.power_on();
    for (int n = 0; n < num_nodes; n++) expect_ring_resets(n);

    // Enable stays clear, so the block reads no free list from these bases
    for (int n = 0; n < num_nodes; n++)
      for (int r = 0; r < 64; r++) begin
        base_lo[n][r] = $urandom | 32'h1000;
        base_hi[n][r] = $urandom | 32'h1;
        cfg[n][r] = $urandom & 32'h7FFF_FFFF;
        pi[n][r] = $urandom_range(32'hFFFF, 1);
        drv[n].write_ok(ring_reg(r, RRING_BASE_LO_OFF), base_lo[n][r]);
        drv[n].write_ok(ring_reg(r, RRING_BASE_HI_OFF), base_hi[n][r]);
        drv[n].write_ok(ring_reg(r, RRING_PI_OFF), 32'h1234);
        drv[n].write_ok(ring_reg(r, RRING_CFG_OFF), cfg[n][r]);
        expect_reg(n, ring_reg(r, RRING_PI_OFF), 0);
        drv[n].write_ok(ring_reg(r, RRING_PI_OFF), pi[n][r]);
      end
    for (int n = 0; n < num_nodes; n++)
      for (int r = 0; r < 64; r++) begin
        expect_reg(n, ring_reg(r, RRING_BASE_LO_OFF), base_lo[n][r] & 32'hFFFF_F000);
        expect_reg(n, ring_reg(r, RRING_BASE_HI_OFF), base_hi[n][r]);
        expect_reg(n, ring_reg(r, RRING_CFG_OFF), clamped_cfg(cfg[n][r]));
        expect_reg(n, ring_reg(r, RRING_PI_OFF), pi[n][r] & 32'hFFFF);
        expect_reg(n, ring_reg(r, RRING_CI_OFF), 0);
      end

    // rst_n alone, por_n stays high
    for (int n = 0; n < num_nodes; n++) begin
      drv[n].lock.get(1);
      @(negedge ctl.clk);
      ctl.rst_n[n] = 1'b0;
      env.cycles(16);
      @(negedge ctl.clk);
      ctl.rst_n[n] = 1'b1;
      drv[n].lock.put(1);
    end
    for (int n = 0; n < num_nodes; n++) expect_ring_resets(n);
    for (int n = 0; n < num_nodes; n++) env.configure(n, 12);
    for (int n = 0; n < num_nodes; n++) env.wait_links(n);
  endtask

  // Three senders stream sends of 1 to 64 bytes into one ring of node 0 on enough connections that
  // the ring, not the senders, sets the pace. A connection keeps at most 8 messages between start
  // and completion, and each of them waits a round trip through two host accesses and the
  // fabric, so a handful of connections cannot offer a send every 4 cycles. Node 0 acknowledges
  // every placed send at once, so the message tables turn over without the acknowledgment timer,
  // and each connection sends from its own page, so the senders' translations hit the TLB. With
  // +ring_scatter the sources are spread over the whole region instead. While software keeps free
  // slots handed over, the ring must take a send every 4 cycles on average.
  task automatic test_ring_send_rate();
    int per_node;
    int per_conn;
    int base[MAX_NODES];
    bit scatter;
    string sources;
    int conn_s[$];
    int node_s[$];
    longint unsigned page_s[$];
    qh_ring_state g;
    longint unsigned gaps;
    int counted;
    int sends;
    int first;
    int last;
    real average;
    bit [31:0] ring_full;
    if (num_nodes != 4) begin
      sb.error($sformatf("ring_send_rate runs with +nodes=4, not with %0d instances", num_nodes));
      return;
    end
    per_node = 16;
    per_conn = 32;
    void'($value$plusargs("ring_conns=%d", per_node));
    void'($value$plusargs("ring_sends=%d", per_conn));
    scatter = $test$plusargs("ring_scatter");
    sources = scatter ? "scattered pages" : "one page each";
    start(12);
    check_rx_stats = 0;
    drv[0].write_ok(REG_ACK_COUNT, 1);
    add_ring(0, 9, 8, 6, 3, 256);
    g = model.nodes[0].rings[9];

    // Consecutive numbers, so no two connections of a node share a context set
    for (int n = 0; n < 4; n++) base[n] = CTX_SETS * $urandom_range(1000, 1);
    for (int i = 0; i < 3 * per_node; i++) begin
      int conn;
      int page;
      node_s.push_back(1 + i % 3);
      conn_s.push_back(base[node_s[i]] + i / 3);
      conn = base[0] + i;
      page = $urandom_range(int'(env.src_region[node_s[i]].length / 4096) - 1, 0);
      page_s.push_back(longint'(page) * 4096);
      env.connect(node_s[i], conn_s[i], 0, conn, 1);
      set_rring(0, conn, 9);
    end
    fork
      ring_software(0, 9, 40);
    join_none

    // Every send is posted before one doorbell per connection, so the senders are never short
    sends = 0;
    for (int k = 0; k < per_conn; k++)
      foreach (conn_s[i]) begin
        longint unsigned loff;
        int length;
        length = $urandom_range(64, 1);
        if (scatter) loff = $urandom_range(int'(env.src_region[node_s[i]].length) - 256, 0);
        else loff = page_s[i] + longint'($urandom_range(4096 - length, 0));
        env.post(node_s[i], conn_s[i], WQE_SEND, length, loff, 0, env.src_region[node_s[i]].key(),
                 0, 0);
        sends++;
      end
    foreach (conn_s[i]) env.doorbell(node_s[i], model.nodes[node_s[i]].conns[conn_s[i]], env.epoch);
    wait_sends(2000000);
    env.cycles(2000);
    check_ring(0, 9);
    read_stat(0, EV_RING_FULL, ring_full);

    // Gaps after a take that left at least two handed-over slots, the kept one aside, over the
    // middle half of the takes. The senders take a round trip to reach full rate and the last
    // connections run dry one by one at the end.
    gaps = 0;
    counted = 0;
    first = g.take_cycle.size() / 4;
    last = g.take_cycle.size() - g.take_cycle.size() / 4;
    for (int i = first + 1; i < last; i++)
      if (g.free_at_take[i-1] >= 3) begin
        gaps += g.take_cycle[i] - g.take_cycle[i-1];
        counted++;
      end
    if (g.take_cycle.size() != sends)
      sb.error($sformatf("%0d slot writes seen for %0d sends", g.take_cycle.size(), sends));
    if (counted < sends / 4) begin
      sb.error($sformatf("test setup: only %0d of %0d takes found free slots behind them", counted,
                         sends));
      return;
    end
    average = real'(gaps) / real'(counted);
    $display("ring 9: %0d sends on %0d connections from %s in %0d cycles, %.1f cycles apart on average over %0d middle takes with free slots, RING_FULL %0d",
             sends, conn_s.size(), sources,
             g.take_cycle[$] - g.take_cycle[0], average, counted, ring_full);
    if (average > 4.0)
      sb.error($sformatf("one ring took a send every %.1f cycles with free slots handed over, expected at most 4",
                         average));
  endtask

  // Twelve connections of one context set send at once, so entries are evicted while their
  // completions are pending, and every completion must still carry its wr_id and length
  task automatic test_ctx_set_completions();
    int a[$];
    int b[$];
    start(12);
    for (int n = 0; n < num_nodes; n++) begin
      knobs.lat_min[n] = 200;
      knobs.lat_max[n] = 600;
    end
    for (int i = 0; i < 12; i++) begin
      a.push_back(17 + CTX_SETS * (i + 3));
      b.push_back(900 + 7 * i);
      env.connect(0, a[i], 1, b[i], 1);
    end
    fork
      begin
        foreach (a[i]) begin
          automatic int conn = a[i];
          fork
            for (int k = 0; k < 8; k++) begin
              env.post_std(0, conn, $urandom_range(6000, 1));
              env.cycles($urandom_range(100, 0));
            end
          join_none
        end
        wait fork;
      end
    join
    env.wait_done(3000000);
    $display("%0d completions on %0d connections of set %0d, %0d came back with wr_id and length zero",
             sb.completions, a.size(), a[0] % CTX_SETS, sb.fields_zeroed);
  endtask

  // The WQE read of a completion gets an error response: the entry has status 5 and wr_id and
  // length zero, and both connections go on without an error
  task automatic test_wqe_read_error();
    qh_conn_state c;
    qh_msg m;
    longint unsigned line;
    int sent;
    bit [31:0] errors;
    start(12);
    check_stats = 0;
    env.connect(0, 30, 1, 130);
    env.connect(0, 31, 1, 131);
    env.post_std(0, 30, 3000);
    env.wait_done(200000);

    // The descriptor read is over once the first packet is out, and the completion's read
    // comes after the acknowledgment, which takes a host write at the receiver
    c = model.nodes[0].conns[30];
    sent = fabric.data_from[0];
    env.post_std(0, 30, 2000);
    m = last_msg();
    line = c.sq_base + longint'(m.wqe_index % (1 << c.sq_log2)) * 64;
    while (fabric.data_from[0] == sent) env.cycles(1);
    model.nodes[0].err_lo = line;
    model.nodes[0].err_hi = line + 64;
    knobs.err_lo[0] = line;
    knobs.err_hi[0] = line + 64;
    m.exp_status = CQE_HOST_ERROR;
    m.fields_lost = 1;
    env.wait_done(200000);
    knobs.err_lo[0] = 0;
    knobs.err_hi[0] = 0;
    model.nodes[0].err_lo = 0;
    model.nodes[0].err_hi = 0;

    for (int k = 0; k < 3; k++) begin
      env.post_std(0, 31, $urandom_range(5000, 1));
      env.post_std(0, 30, $urandom_range(5000, 1));
    end
    env.wait_done(200000);
    read_stat(0, EV_AXI_RD_ERROR, errors);
    $display("completion with a failed WQE read: status %0d, AXI_RD_ERROR %0d", m.seen_status,
             errors);
    if (errors == 0) sb.error("node 0 counted no read error, so the WQE read never failed");
  endtask
