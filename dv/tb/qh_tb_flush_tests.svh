  // Retry limit with mixed work behind it, and the notification value of inline sends

  // A WQE of every kind behind the head message of a connection whose path dies. The head fails
  // with status 2, everything behind it is flushed with status 3, and the connection gives back
  // its context pin and every inline window it held.
  task automatic test_retry_mixed();
    qh_fault_rule dead;
    qh_conn_state c;
    bit [7:0] data[INLINE_BYTES];
    bit [31:0] retry;
    bit [31:0] conn_error;
    longint unsigned target;
    qh_msg head;
    int behind[$];
    start_reads(10);
    inline_start();
    inline_only = 0;
    check_stats = 0;
    check_rx_stats = 0;
    env.connect(0, 71, 1, 171, 0, 3);
    env.connect(0, 72, 1, 172, 0, 0);
    set_rring(1, 171, 0);
    set_rring(1, 172, 0);
    c = model.nodes[0].conns[71];
    target = env.alloc_target(1, {$urandom, $urandom});
    read_stat(0, EV_RETRY_EXCEEDED, retry);
    read_stat(0, EV_CONN_ERROR, conn_error);

    // Warm context, so the first inline send can take the fast path
    env.post_std(0, 71, 2000);
    env.post_std(0, 72, 2000);
    env.wait_done(200000);

    // Path 3 dies
    dead = qh_tb_pkg::fabric.add_rule(FAULT_DROP);
    dead.path = 3;
    dead.count = -1;
    c.doomed = 1;
    env.post_std(0, 71, 3000);
    head = last_msg();

    // Every kind of WQE queued behind it
    random_inline_data(data);
    inline_doorbell(0, 71, 0, 40, data);
    env.post_std(0, 71, 1500);
    behind.push_back(last_msg().id);
    post_send(0, 71, 200);
    behind.push_back(last_msg().id);
    env.post_read(0, 71, 5000);
    behind.push_back(last_msg().id);
    env.post_atomic(0, 71, WQE_FETCH_ADD, target, 64'd5);
    behind.push_back(last_msg().id);
    env.post_std(0, 71, 0, -1, -1, WQE_WRITE_NOTIFY);
    behind.push_back(last_msg().id);
    random_inline_data(data);
    inline_doorbell(0, 71, 1, 64, data);
    post_send(0, 71, 1);
    behind.push_back(last_msg().id);
    env.post_read(0, 71, 1);
    behind.push_back(last_msg().id);

    // The other connection keeps working meanwhile
    for (int i = 0; i < 6; i++) begin
      env.post_std(0, 72, $urandom_range(4000, 1));
      post_send(0, 72, $urandom_range(64, 0));
      env.cycles($urandom_range(3000, 500));
    end
    wait_sends(600000);

    // Work posted after the failure
    env.post_std(0, 71, 700);
    behind.push_back(last_msg().id);
    random_inline_data(data);
    inline_doorbell(0, 71, 2, 9, data);
    env.post_read(0, 71, 100);
    behind.push_back(last_msg().id);
    wait_sends(200000);

    if (head.seen_status != CQE_RETRY_EXCEEDED)
      sb.error($sformatf("head write completed with status %0d, expected %0d", head.seen_status,
                         CQE_RETRY_EXCEEDED));
    foreach (model.msgs[i]) begin
      qh_msg m;
      m = model.msgs[i];
      if (m.src != 0 || m.conn != 71 || m.id <= head.id) continue;
      if (m.seen_status != CQE_FLUSHED)
        sb.error($sformatf("wqe %0d (opcode %h) behind the failure completed with status %0d",
                           m.wqe_index, m.opcode, m.seen_status));
    end
    if (behind.size() != 9) sb.error("test setup: not every WQE behind the failure was posted");
    stat_delta(0, EV_RETRY_EXCEEDED, retry, 1);
    stat_delta(0, EV_CONN_ERROR, conn_error, 1);

    // The pin and the windows are given back
    wait_windows(0);
    env.invalidate(0, 71);
    check_faults(0);
    inline_final();
  endtask

  // Inline send posted and rung on one window, registered with the model
  task automatic inline_doorbell(int n, int conn, int window, int length,
                                 bit [7:0] data[INLINE_BYTES], bit [31:0] imm = 0);
    axil_write_t writes[$];
    longint unsigned w_at[$];
    bit [1:0] resp[$];
    qh_conn_state c;
    c = model.nodes[n].conns[conn];
    void'(inline_wqe(n, conn, length, data, imm));
    inline_writes(writes, window, conn, length, data, 16'(c.posted), n, imm);
    axil_burst(n, writes, w_at, resp);
    inline_doorbells[n]++;
  endtask

  // Inline sends on the fast path, each with its own notification value written to INLINE_IMM.
  // aux must carry it on the first copy and on the resend, which every other send needs because
  // its first copy is lost, and the receive entry reports it.
  task automatic test_inline_imm();
    int latency;
    int conns[$];
    int fast;
    int dropped_key[$];
    int dropped_psn[$];
    start(12);
    inline_start();
    for (int i = 0; i < N_INLINE; i++) begin
      conns.push_back(400 + 9 * i);
      env.connect(0, conns[i], 1, 700 + i, 0, i % N_PATHS);
      set_rring(1, 700 + i, 0);
    end
    foreach (conns[i]) env.post_std(0, conns[i], 64);
    env.wait_done(400000);
    env.cycles(500);

    fast = 0;
    foreach (conns[i]) begin
      bit [PSN_W-1:0] psn;
      psn = next_psn_of(0, conns[i]);
      if (i % 2 == 1) begin
        void'(data_rule(FAULT_DROP, 0, conns[i], psn));
        dropped_key.push_back(inline_key(0, conns[i]));
        dropped_psn.push_back(int'(psn));
      end
      inline_one(0, conns[i], i, $urandom_range(INLINE_BYTES, 1), latency, 2000,
                 32'hA500_0000 | 32'($urandom_range(32'hFFFFFF, 1)));
      if (latency >= 0 && latency <= INLINE_LATENCY_LIMIT) fast++;
      env.cycles($urandom_range(300, 100));
    end
    $display("inline_imm: %0d of %0d sends within %0d cycles of their doorbell", fast,
             conns.size(), INLINE_LATENCY_LIMIT);
    if (fast != conns.size())
      sb.error($sformatf("test setup: only %0d of %0d inline sends took the fast path", fast,
                         conns.size()));
    wait_sends(400000);
    foreach (dropped_key[i])
      if (inline_exp[dropped_key[i]][dropped_psn[i]].resends == 0)
        sb.error($sformatf("conn %0d psn %h: inline send lost its first copy and was never resent",
                           dropped_key[i] % 65536, dropped_psn[i]));
    inline_final();
    check_faults(2);
  endtask
