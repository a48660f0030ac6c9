// AXI4-Lite slave of node 0 across rst_n pulses, included in the qh_tb_tests class

  bit axil_watching;
  int axil_b_seen;
  int axil_r_seen;
  bit [1:0] axil_last_bresp;
  bit [31:0] axil_last_rdata;
  bit [1:0] axil_last_rresp;

  // B and R handshakes of one slave, sampled once the driver has set its side of the cycle.
  // A response that is presented must stay, unchanged, until its handshake, reset or not.
  task automatic axil_watch(int n);
    virtual qh_tb_axil_if vif;
    bit b_held;
    bit r_held;
    bit [1:0] b_resp;
    bit [31:0] r_data;
    bit [1:0] r_resp;
    vif = drv[n].vif;
    while (axil_watching) begin
      @(negedge vif.clk);
      #0.4;
      if (b_held && (!vif.bvalid || vif.bresp != b_resp))
        sb.error($sformatf("node %0d @%0d: B response %s before its handshake (rst_n %0d)", n,
                           cycle, vif.bvalid ? "changed" : "withdrawn", vif.rst_n));
      if (r_held && (!vif.rvalid || vif.rdata != r_data || vif.rresp != r_resp))
        sb.error($sformatf("node %0d @%0d: R response %s before its handshake (rst_n %0d)", n,
                           cycle, vif.rvalid ? "changed" : "withdrawn", vif.rst_n));
      b_held = vif.bvalid && !vif.bready;
      r_held = vif.rvalid && !vif.rready;
      b_resp = vif.bresp;
      r_data = vif.rdata;
      r_resp = vif.rresp;
      if (vif.bvalid && vif.bready) begin
        axil_b_seen++;
        axil_last_bresp = vif.bresp;
      end
      if (vif.rvalid && vif.rready) begin
        axil_r_seen++;
        axil_last_rdata = vif.rdata;
        axil_last_rresp = vif.rresp;
      end
    end
  endtask

  // A write of INT_DATA and a read of VERSION presented together, returning once the slave has
  // taken both addresses and the write data. The valids are low again at the next falling edge.
  task automatic axil_issue(int n, bit [31:0] value, output bit ok);
    virtual qh_tb_axil_if vif;
    bit aw_done;
    bit w_done;
    bit ar_done;
    vif = drv[n].vif;
    @(negedge vif.clk);
    vif.awaddr = REG_INT_DATA;
    vif.wdata = value;
    vif.wstrb = 4'hF;
    vif.araddr = REG_VERSION;
    vif.awvalid = 1;
    vif.wvalid = 1;
    vif.arvalid = 1;
    for (int waited = 0; vif.awvalid || vif.wvalid || vif.arvalid; waited++) begin
      if (waited == 100) begin
        sb.error($sformatf("node %0d: INT_DATA write and VERSION read not accepted in 100 cycles", n));
        vif.awvalid = 0;
        vif.wvalid = 0;
        vif.arvalid = 0;
        ok = 0;
        return;
      end
      drv[n].settle();
      aw_done = vif.awvalid && vif.awready;
      w_done = vif.wvalid && vif.wready;
      ar_done = vif.arvalid && vif.arready;
      @(negedge vif.clk);
      if (aw_done) vif.awvalid = 0;
      if (w_done) vif.wvalid = 0;
      if (ar_done) vif.arvalid = 0;
    end
    ok = 1;
  endtask

  // Waits with both response readies high for the counts to reach b_target and r_target, and
  // then checks that nothing more comes
  task automatic axil_collect(int n, int b_target, int r_target, int limit, string what);
    virtual qh_tb_axil_if vif;
    vif = drv[n].vif;
    @(negedge vif.clk);
    vif.bready = 1;
    vif.rready = 1;
    for (int waited = 0; axil_b_seen < b_target || axil_r_seen < r_target; waited++) begin
      if (waited == limit) begin
        sb.error($sformatf("node %0d, %s: %0d of 1 B and %0d of 1 R within %0d cycles of rst_n rising",
                           n, what, 1 - (b_target - axil_b_seen), 1 - (r_target - axil_r_seen),
                           limit));
        break;
      end
      @(negedge vif.clk);
    end
    repeat (50) @(negedge vif.clk);
    if (axil_b_seen > b_target || axil_r_seen > r_target)
      sb.error($sformatf("node %0d, %s: %0d B and %0d R responses for one write and one read", n,
                         what, 1 + axil_b_seen - b_target, 1 + axil_r_seen - r_target));
    vif.bready = 0;
    vif.rready = 0;
  endtask

  task automatic axil_pulse(int n, int hold);
    @(negedge ctl.clk);
    ctl.rst_n[n] = 0;
    repeat (hold) @(negedge ctl.clk);
    ctl.rst_n[n] = 1;
  endtask

  // (a) Responses presented with the readies low, then rst_n
  task automatic axil_case_presented(int n, int hold);
    virtual qh_tb_axil_if vif;
    bit ok;
    int b_start;
    int r_start;
    vif = drv[n].vif;
    b_start = axil_b_seen;
    r_start = axil_r_seen;
    vif.bready = 0;
    vif.rready = 0;
    axil_issue(n, 32'hA000_0000 | 32'(hold), ok);
    if (!ok) return;
    for (int waited = 0; !(vif.bvalid && vif.rvalid); waited++) begin
      if (waited == 100) begin
        sb.error($sformatf("node %0d: no B and R presented within 100 cycles before the reset", n));
        return;
      end
      @(negedge vif.clk);
      drv[n].settle();
    end
    if (vif.bresp != AXI_OKAY || vif.rresp != AXI_OKAY || vif.rdata != QH_VERSION)
      sb.error($sformatf("node %0d: before the reset BRESP %0d, RRESP %0d, VERSION %h", n,
                         vif.bresp, vif.rresp, vif.rdata));
    repeat ($urandom_range(3, 0)) @(negedge vif.clk);
    $display("cycle %0d: node %0d rst_n low for %0d cycles with B and R presented", cycle, n, hold);
    axil_pulse(n, hold);
    axil_collect(n, b_start + 1, r_start + 1, 400, $sformatf("responses presented, rst_n low %0d cycles", hold));
    if (axil_b_seen > b_start && axil_r_seen > r_start && axil_last_bresp != AXI_OKAY || axil_last_rresp != AXI_OKAY || axil_last_rdata != QH_VERSION)
      sb.error($sformatf("node %0d: after the reset BRESP %0d, RRESP %0d, VERSION %h", n,
                         axil_last_bresp, axil_last_rresp, axil_last_rdata));
  endtask

  // (b) rst_n low in the cycle after the slave took both addresses and the write data
  task automatic axil_case_accepted(int n, int hold);
    virtual qh_tb_axil_if vif;
    bit ok;
    int b_start;
    int r_start;
    vif = drv[n].vif;
    b_start = axil_b_seen;
    r_start = axil_r_seen;
    vif.bready = 1;
    vif.rready = 1;
    axil_issue(n, 32'hB000_0000 | 32'(hold), ok);
    if (!ok) return;
    // axil_issue returns at the falling edge after the last handshake
    ctl.rst_n[n] = 0;
    $display("cycle %0d: node %0d rst_n low for %0d cycles right after the accept", cycle, n, hold);
    repeat (hold) @(negedge ctl.clk);
    ctl.rst_n[n] = 1;
    axil_collect(n, b_start + 1, r_start + 1, 400, $sformatf("accepted, rst_n low %0d cycles", hold));
    // The write may be lost with the reset, but a mapped address is answered OKAY
    if (axil_b_seen > b_start && axil_last_bresp != AXI_OKAY)
      sb.error($sformatf("node %0d: BRESP %0d for the write accepted before the reset", n,
                         axil_last_bresp));
    if (axil_r_seen > r_start && (axil_last_rresp != AXI_OKAY || axil_last_rdata != QH_VERSION))
      sb.error($sformatf("node %0d: RRESP %0d, VERSION %h for the read accepted before the reset",
                         n, axil_last_rresp, axil_last_rdata));
  endtask

  // (c) A write and a read presented in the first cycle after the one in which rst_n rises
  task automatic axil_case_after(int n, int hold);
    virtual qh_tb_axil_if vif;
    bit [31:0] value;
    bit [31:0] readback;
    int b_start;
    int r_start;
    vif = drv[n].vif;
    b_start = axil_b_seen;
    r_start = axil_r_seen;
    value = 32'hC000_0000 | 32'($urandom_range(65535, 0));
    axil_pulse(n, hold);
    // The falling edge after the rise cycle
    @(negedge vif.clk);
    vif.awaddr = REG_INT_DATA;
    vif.wdata = value;
    vif.wstrb = 4'hF;
    vif.araddr = REG_VERSION;
    vif.awvalid = 1;
    vif.wvalid = 1;
    vif.arvalid = 1;
    vif.bready = 1;
    vif.rready = 1;
    drv[n].settle();
    if (!vif.awready || !vif.wready || !vif.arready)
      sb.error($sformatf("node %0d: first cycle after rst_n rose (low %0d cycles): AWREADY %0d WREADY %0d ARREADY %0d",
                         n, hold, vif.awready, vif.wready, vif.arready));
    @(negedge vif.clk);
    vif.awvalid = 0;
    vif.wvalid = 0;
    vif.arvalid = 0;
    axil_collect(n, b_start + 1, r_start + 1, 400, $sformatf("presented after rst_n low %0d cycles", hold));
    if (axil_b_seen > b_start && axil_r_seen > r_start && axil_last_bresp != AXI_OKAY || axil_last_rresp != AXI_OKAY || axil_last_rdata != QH_VERSION)
      sb.error($sformatf("node %0d: access after the reset answered BRESP %0d, RRESP %0d, VERSION %h",
                         n, axil_last_bresp, axil_last_rresp, axil_last_rdata));
    drv[n].read_raw_ok(REG_INT_DATA, readback);
    if (readback != value)
      sb.error($sformatf("node %0d: INT_DATA reads %h after the write in the first cycle, expected %h",
                         n, readback, value));
  endtask

  // Node 0 only; node 1 keeps its links up throughout
  task automatic test_axil_reset();
    int holds[6] = '{1, 2, 3, 4, 5, 6};
    env.power_on();
    for (int n = 0; n < num_nodes; n++) env.configure(n, 12);
    for (int n = 0; n < num_nodes; n++) env.add_std_regions(n);
    for (int n = 0; n < num_nodes; n++) env.wait_links(n);

    holds.shuffle();
    drv[0].lock.get(1);
    axil_watching = 1;
    fork
      axil_watch(0);
    join_none
    foreach (holds[i]) begin
      axil_case_presented(0, holds[i]);
      axil_case_accepted(0, holds[i]);
      axil_case_after(0, holds[i]);
    end
    axil_watching = 0;
    env.cycles(4);
    drv[0].lock.put(1);
    $display("node 0: %0d B and %0d R handshakes over 18 resets", axil_b_seen, axil_r_seen);

    // The instance works normally afterwards
    env.configure(0, 12);
    for (int n = 0; n < num_nodes; n++) env.wait_links(n);
    env.start_consumers();
    env.connect(0, 21, 1, 121);
    env.post_std(0, 21, 3000);
    env.post_std(1, 121, 5000);
    env.wait_done(400000);
  endtask
