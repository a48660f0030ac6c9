  // Inline sends and other work behind a message that fails a local check

  // First PSN of node 0 that must never leave on a connection whose message failed locally
  int fail_psn[int];
  int frames_after_fault;

  function automatic void check_after_fault(qh_frame f);
    qh_hdr_t hdr;
    int conn;
    bit [PSN_W-1:0] ahead;
    hdr = qh_hdr_t'({f.flit[1], f.flit[0]});
    conn = int'(hdr.src_conn);
    if (f.src != 0 || f.vc != VC_REQ || !fail_psn.exists(conn)) return;
    if (!(hdr.opcode inside {OP_WRITE, OP_WRITE_NOTIFY, OP_SEND})) return;
    ahead = hdr.psn - PSN_W'(fail_psn[conn]);
    if (ahead >= PSN_W'(1) << (PSN_W - 1)) return;
    frames_after_fault++;
    sb.error_kind("after fault", $sformatf(
                  "node 0 conn %0d: opcode %h psn %h retrans %0d left, at or after psn %h of the failed packet",
                  conn, hdr.opcode, hdr.psn, hdr.flags.retrans, fail_psn[conn]));
  endfunction

  task automatic fault_checker();
    forever begin
      @(negedge ctl.clk);
      while (fabric.kept.size() != 0) begin
        qh_frame f;
        f = fabric.kept.pop_front();
        check_send_frame(f);
        check_after_fault(f);
      end
      for (int n = 0; n < num_nodes; n++)
        while (fabric.sop_at[n].size() != 0)
          note_inline_sop(n, fabric.sop_at[n].pop_front(), fabric.sop_flit[n].pop_front());
    end
  endtask

  // Ring 0 of node 1 takes every send, reported on CQ 1
  task automatic fault_watch_start(int slot_log2);
    add_ring(1, 0, 8, slot_log2, INLINE_RING_CQ, 256);
    fabric.keep_frames = 1;
    inline_only = 0;
    fork
      fault_checker();
    join_none
  endtask

  // Lines of node dst that bytes from to length - 1 of a destination cover and bytes below from
  // do not, barred from now on
  function automatic void bar_bytes(int dst, bit [KEY_W-1:0] rkey, longint unsigned roff,
                                    int from, int length);
    qh_node_state d;
    bit shared[longint unsigned];
    d = model.nodes[dst];
    for (int i = 0; i < from; i++) shared[model.translate(d, rkey, roff + i) >> 6] = 1;
    for (int i = from; i < length; i++) begin
      longint unsigned line_no;
      line_no = model.translate(d, rkey, roff + i) >> 6;
      if (!shared.exists(line_no)) sb.bar_line(dst, line_no, cycle);
    end
  endfunction

  // Regions whose reads fail the local check, and the line of fault_err_region that answers
  // SLVERR
  qh_region fault_pd_region;
  qh_region fault_right_region;
  qh_region fault_bounds_region;
  qh_region fault_err_region;
  longint unsigned fault_err_off;

  task automatic fault_regions();
    longint unsigned va;
    env.pd[0] = env.pd[0] + 1;
    fault_pd_region = env.add_region(0, 65536, ACC_LOCAL_READ);
    env.pd[0] = env.pd[0] - 1;
    fault_right_region = env.add_region(0, 65536, ACC_LOCAL_WRITE | ACC_REMOTE_READ);
    fault_bounds_region = env.add_region(0, 16384 + $urandom_range(4000, 0), ACC_LOCAL_READ);
    fault_err_region = env.add_region(0, 65536, ACC_LOCAL_READ);
    env.fill_random(0, fault_pd_region);
    env.fill_random(0, fault_right_region);
    env.fill_random(0, fault_bounds_region);
    env.fill_random(0, fault_err_region);
    va = (fault_err_region.fbo + 32768) & ~64'd63;
    fault_err_off = va - fault_err_region.fbo;
    knobs.err_lo[0] = model.translate(model.nodes[0], fault_err_region.key(), fault_err_off);
    knobs.err_hi[0] = knobs.err_lo[0] + 64;
  endtask

  localparam int FaultKinds = 6;
  string fault_names[FaultKinds] = '{"key tag", "protection domain", "local-read right",
                                     "bounds", "SLVERR", "invalid send"};

  typedef struct {
    int kind;
    bit [KEY_W-1:0] lkey;
    longint unsigned loff;
    int length;
    int status;
    int packet;
  } fault_wqe_t;

  // A message of packets packets whose packet k is the first to fail. The local check of key,
  // domain and right fails on every packet, so those fail at packet 0.
  function automatic fault_wqe_t make_fault(int kind, int packets, bit last);
    fault_wqe_t f;
    int payload;
    int plen;
    int d;
    payload = 1 << model.nodes[0].max_payload_log2;
    f.kind = kind;
    f.length = (packets - 1) * payload + $urandom_range(payload, 1);
    f.packet = (kind == 3 || kind == 4) ? (last ? packets - 1 : $urandom_range(packets - 1, 0)) : 0;
    f.status = (kind == 4) ? CQE_HOST_ERROR : (kind == 5) ? CQE_INVALID : CQE_LOCAL_ACCESS;
    plen = f.length - f.packet * payload;
    if (plen > payload) plen = payload;
    d = $urandom_range(plen - 1, 0);
    case (kind)
      0: begin
        f.lkey = env.src_region[0].key();
        f.lkey[KEY_W-1:REGION_IDX_W] = f.lkey[KEY_W-1:REGION_IDX_W] + 1;
        f.loff = std_source(f.length);
      end
      1: begin
        f.lkey = fault_pd_region.key();
        f.loff = $urandom_range(65536 - f.length, 0);
      end
      2: begin
        f.lkey = fault_right_region.key();
        f.loff = $urandom_range(65536 - f.length, 0);
      end
      3: begin
        f.lkey = fault_bounds_region.key();
        f.loff = fault_bounds_region.length - f.packet * payload - d;
      end
      4: begin
        f.lkey = fault_err_region.key();
        f.loff = fault_err_off - f.packet * payload - d;
      end
      default: begin
        f.lkey = env.src_region[0].key();
        f.length = payload + $urandom_range(300, 1);
        f.loff = std_source(f.length);
      end
    endcase
    return f;
  endfunction

  // Post the failing WQE on node 0 and ring its doorbell. Bytes of its failing packet and
  // after are barred at the peer, and frames from that PSN on are barred on the links.
  task automatic post_fault(int conn, fault_wqe_t f, output qh_msg m);
    qh_conn_state c;
    longint unsigned roff;
    int payload;
    int index;
    c = model.nodes[0].conns[conn];
    payload = 1 << model.nodes[0].max_payload_log2;
    index = c.posted & 16'hFFFF;
    fail_psn[conn] = int'(next_psn_of(0, conn) + PSN_W'(f.packet));
    if (f.kind == 5) begin
      env.post(0, conn, WQE_SEND, f.length, f.loff, 0, f.lkey, 0, 0);
    end else begin
      roff = env.alloc_dst(1, f.length);
      bar_bytes(1, env.dst_region[1].key(), roff, f.packet * payload, f.length);
      env.post(0, conn, WQE_WRITE, f.length, f.loff, roff, f.lkey, env.dst_region[1].key(), 0,
               f.status);
    end
    m = msg_of(0, conn, index);
    $display("cycle %0d: node 0 conn %0d wqe %0d, %s, fails at packet %0d of %0d bytes, psn %h",
             cycle, conn, index, fault_names[f.kind], f.packet, f.length, fail_psn[conn]);
    if (m == null || m.exp_status != f.status)
      sb.error($sformatf("test setup: conn %0d wqe %0d (%s) is not predicted to fail with %0d",
                         conn, index, fault_names[f.kind], f.status));
    env.doorbell(0, c, env.epoch);
  endtask

  function automatic qh_msg msg_of(int n, int conn, int index);
    for (int i = model.msgs.size() - 1; i >= 0; i--)
      if (model.msgs[i].src == n && model.msgs[i].conn == conn &&
          model.msgs[i].wqe_index == index)
        return model.msgs[i];
    return null;
  endfunction

  // A write from the standard source. One that the model flushes has its destination barred
  // before its doorbell.
  task automatic post_plain(int conn, int length);
    qh_conn_state c;
    longint unsigned roff;
    c = model.nodes[0].conns[conn];
    roff = env.alloc_dst(1, length);
    if (c.errored) bar_bytes(1, env.dst_region[1].key(), roff, 0, length);
    env.post(0, conn, WQE_WRITE, length, std_source(length), roff, env.src_region[0].key(),
             env.dst_region[1].key());
  endtask

  // Inline sends of node 0 that completed flushed must never have left
  function automatic void check_flushed_inline(output int flushed);
    flushed = 0;
    foreach (inline_exp[key])
      foreach (inline_exp[key][psn]) begin
        inline_exp_t e;
        qh_msg m;
        e = inline_exp[key][psn];
        m = model.msgs[e.msg];
        if (m.exp_status != CQE_FLUSHED) continue;
        flushed++;
        if (m.seen_status != CQE_FLUSHED)
          sb.error($sformatf("node %0d conn %0d wqe %0d: flushed inline send completed with %0d",
                             e.node, e.conn, m.wqe_index, m.seen_status));
        if (e.originals + e.resends != 0 || m.received)
          sb.error($sformatf("node %0d conn %0d wqe %0d: flushed inline send seen %0d times on the links%s",
                             e.node, e.conn, m.wqe_index, e.originals + e.resends,
                             m.received ? " and reported at the receiver" : ""));
      end
  endfunction

  // One inline send through each window on a connection that never failed
  task automatic windows_after(int conn);
    int latency;
    int order[$];
    for (int w = 0; w < N_INLINE; w++) order.push_back(w);
    order.shuffle();
    foreach (order[i]) begin
      inline_one(0, conn, order[i], $urandom_range(INLINE_BYTES, 1), latency, 3000,
                 32'($urandom));
      if (latency < 0)
        sb.error($sformatf("window %0d: inline send on conn %0d never left", order[i], conn));
    end
  endtask

  // Every window of node 0 is free within limit cycles of the completions
  task automatic windows_free(string what, int limit);
    bit [31:0] value;
    longint unsigned began;
    began = cycle;
    forever begin
      read_db_status(0, value);
      if (value[15:8] == 8'h00) return;
      if (cycle - began > limit) begin
        sb.error($sformatf("%s: DB_STATUS %h, windows still busy %0d cycles after every WQE completed",
                           what, value, limit));
        return;
      end
      env.cycles(4);
    end
  endtask

  // Sends counted at the receiver: RX_SEND, and ring 0's CI, against the sends reported
  task automatic check_receiver();
    bit [31:0] rx_send;
    check_ring(1, 0);
    read_stat(1, EV_RX_SEND, rx_send);
    if (rx_send != 32'(sends_received(1)))
      sb.error($sformatf("node 1: STAT RX_SEND %0d, %0d sends reported", rx_send,
                         sends_received(1)));
  endtask

  // The failing write, then two to four inline sends through as many windows in one burst, and
  // in some cases a plain write. timing 0 rings the windows right behind the write's doorbell,
  // 1 and 2 wait for the read of its descriptor and then up to 300 or 300 to 900 cycles.
  task automatic inline_fault_case(int conn, int kind, int timing);
    qh_conn_state c;
    fault_wqe_t f;
    qh_msg failed;
    axil_write_t writes[$];
    longint unsigned w_at[$];
    bit [1:0] resp[$];
    int windows[$];
    int first_later;
    longint unsigned rung;
    longint unsigned fetch_at;
    string line;
    c = model.nodes[0].conns[conn];
    f = make_fault(kind, kind >= 3 ? $urandom_range(6, 2) : $urandom_range(3, 1), 1);
    mem_counts[0].keep_ar = 1;
    mem_counts[0].ar_at.delete();
    mem_counts[0].ar_addr.delete();
    rung = cycle;
    post_fault(conn, f, failed);
    first_later = model.msgs.size();

    fetch_at = 0;
    if (timing != 0) begin
      while (fetch_at == 0 && cycle - rung < 20000) begin
        env.cycles(1);
        foreach (mem_counts[0].ar_addr[i])
          if (mem_counts[0].ar_addr[i] >= c.sq_base && mem_counts[0].ar_addr[i] < c.sq_base + 'h1_0000) begin
            fetch_at = mem_counts[0].ar_at[i];
            break;
          end
      end
      if (fetch_at == 0) sb.error($sformatf("test setup: no descriptor read of conn %0d", conn));
      env.cycles(timing == 1 ? $urandom_range(300, 0) : $urandom_range(900, 300));
    end
    mem_counts[0].keep_ar = 0;

    for (int w = 0; w < N_INLINE; w++) windows.push_back(w);
    windows.shuffle();
    while (windows.size() > 2 + $urandom_range(2, 0)) void'(windows.pop_back());
    foreach (windows[i]) begin
      bit [7:0] data[INLINE_BYTES];
      int length;
      bit [31:0] imm;
      length = $urandom_range(INLINE_BYTES, 1);
      imm = 32'($urandom);
      random_inline_data(data);
      void'(inline_wqe(0, conn, length, data, imm));
      inline_writes(writes, windows[i], conn, length, data, 16'(c.posted), 0, imm);
      inline_doorbells[0]++;
    end
    axil_burst(0, writes, w_at, resp);
    if ($urandom_range(1, 0) == 1) post_plain(conn, $urandom_range(2000, 1));

    env.wait_done(400000);
    windows_free($sformatf("conn %0d, %s", conn, fault_names[kind]), 200);
    line = $sformatf("conn %0d, %s at packet %0d of %0d bytes, timing %0d", conn,
                     fault_names[kind], f.packet, f.length, timing);
    if (fetch_at != 0)
      line = {line, $sformatf(", windows rung %0d cycles after the descriptor read",
                              w_at[w_at.size()-1] - fetch_at)};
    line = {line, $sformatf(": status %0d, then", failed.seen_status)};
    for (int i = first_later; i < model.msgs.size(); i++)
      line = {line, $sformatf(" %0d", model.msgs[i].seen_status)};
    $display("%s", line);
  endtask

  // Writes failing a local check on sprayed connections, each with inline sends behind it, in
  // every timing. Afterwards every window carries a send of another connection.
  task automatic test_inline_flush();
    int cases;
    int flushed;
    start(8);
    fault_watch_start(6);
    check_rx_stats = 0;
    fault_regions();
    env.connect(0, 870, 1, 970, 1);
    set_rring(1, 970, 0);
    for (int timing = 0; timing < 3; timing++)
      for (int kind = 0; kind < 5; kind++) begin
        int conn;
        conn = 840 + 8 * timing + kind;
        env.connect(0, conn, 1, conn + 100, 1);
        set_rring(1, conn + 100, 0);
        env.post_std(0, conn, $urandom_range(300, 1));
      end
    env.post_std(0, 870, 64);
    env.wait_done(400000);

    cases = 0;
    for (int timing = 0; timing < 3; timing++)
      for (int kind = 0; kind < 5; kind++) begin
        inline_fault_case(840 + 8 * timing + kind, kind, timing);
        cases++;
      end
    windows_after(870);
    wait_sends(400000);
    env.cycles(2000);

    check_flushed_inline(flushed);
    $display("inline_flush: %0d cases, %0d flushed inline sends, %0d frames after a fault", cases,
             flushed, frames_after_fault);
    if (flushed < 2 * cases) sb.error("test setup: fewer flushed inline sends than cases");
    check_receiver();
    inline_final();
    inline_stats(0);
  endtask

  // Random traffic

  int window_claimed[N_INLINE];
  // +flush_trace prints every WQE of flush_mix as it is posted
  bit flush_trace;
  int mix_flushed[FaultKinds];

  // A window that neither another poster nor the block holds
  task automatic claim_window(output int window);
    bit [31:0] value;
    forever begin
      int free[$];
      for (int w = 0; w < N_INLINE; w++) if (!window_claimed[w]) free.push_back(w);
      if (free.size() != 0) begin
        window = free[$urandom_range(free.size() - 1, 0)];
        window_claimed[window] = 1;
        read_db_status(0, value);
        if (!value[8+window]) return;
        window_claimed[window] = 0;
      end
      env.cycles($urandom_range(40, 8));
    end
  endtask

  task automatic mix_inline(int conn);
    axil_write_t writes[$];
    longint unsigned w_at[$];
    bit [1:0] resp[$];
    bit [7:0] data[INLINE_BYTES];
    int window;
    int length;
    bit [31:0] imm;
    qh_conn_state c;
    c = model.nodes[0].conns[conn];
    claim_window(window);
    length = $urandom_range(INLINE_BYTES, 1);
    imm = 32'($urandom);
    random_inline_data(data);
    void'(inline_wqe(0, conn, length, data, imm));
    inline_writes(writes, window, conn, length, data, 16'(c.posted), 0, imm);
    inline_doorbells[0]++;
    axil_burst(0, writes, w_at, resp);
    window_claimed[window] = 0;
    if (flush_trace)
      $display("cycle %0d: node 0 conn %0d wqe %0d rung through window %0d", cycle, conn,
               (c.posted - 2) & 16'hFFFF, window);
  endtask

  // count WQEs on one connection, the one at fault_at failing locally (none if negative)
  task automatic mix_poster(int conn, int count, int fault_at, int kind);
    qh_conn_state c;
    c = model.nodes[0].conns[conn];
    for (int i = 0; i < count; i++) begin
      int r;
      int index;
      if (i == fault_at) begin
        fault_wqe_t f;
        qh_msg m;
        f = make_fault(kind, $urandom_range(4, 1), 0);
        post_fault(conn, f, m);
        env.cycles($urandom_range(200, 0));
        continue;
      end
      r = $urandom_range(99, 0);
      index = c.posted & 16'hFFFF;
      if (r < 40) post_plain(conn, $urandom_range(2500, 0));
      else if (r < 55) post_send(0, conn, $urandom_range(512, 0));
      else mix_inline(conn);
      if (flush_trace)
        $display("cycle %0d: node 0 conn %0d wqe %0d, %s of %0d bytes posted", cycle, conn, index,
                 r < 40 ? "write" : r < 55 ? "send" : "inline send", msg_of(0, conn, index).length);
      env.cycles($urandom_range(r < 70 ? 60 : 400, 0));
    end
  endtask

  // Good WQEs, local faults and inline sends on sprayed and pinned connections at once, under
  // the grouping of +grouping (path width log2, random when not given)
  task automatic test_flush_mix();
    int width;
    int paths;
    int conns[$];
    int faults;
    int flushed;
    int statuses[int];
    start(9);
    fault_watch_start(9);
    check_rx_stats = 0;
    fault_regions();
    flush_trace = $test$plusargs("flush_trace");
    if (!$value$plusargs("grouping=%d", width)) width = $urandom_range(2, 0);
    set_grouping(width);
    paths = N_PATHS >> width;
    for (int i = 0; i < 10; i++) begin
      int conn;
      bit sprayed;
      conn = 1000 + 37 * i;
      sprayed = (i % 2 == 0);
      env.connect(0, conn, 1, conn + 3000, sprayed, i % paths);
      set_rring(1, conn + 3000, 0);
      conns.push_back(conn);
    end
    env.connect(0, 1500, 1, 4500, 1);
    set_rring(1, 4500, 0);
    $display("flush_mix: path width log2 %0d, %0d paths", width, paths);

    faults = 0;
    fork
      begin
        foreach (conns[i]) begin
          automatic int conn = conns[i];
          automatic int count = $urandom_range(20, 12);
          automatic int fault_at = ($urandom_range(9, 0) < 7) ? $urandom_range(count - 1, 0) : -1;
          automatic int kind = $urandom_range(FaultKinds - 1, 0);
          if (fault_at >= 0) faults++;
          fork
            begin
              env.cycles($urandom_range(1500, 0));
              mix_poster(conn, count, fault_at, kind);
            end
          join_none
        end
        wait fork;
      end
    join
    wait_sends(1000000);
    windows_free("flush_mix", 200);
    windows_after(1500);
    wait_sends(400000);
    env.cycles(2000);

    foreach (model.msgs[i]) begin
      int s;
      s = model.msgs[i].seen_status;
      statuses[s] = statuses.exists(s) ? statuses[s] + 1 : 1;
    end
    check_flushed_inline(flushed);
    $display("flush_mix: %0d of %0d connections failed locally, %0d flushed inline sends, %0d frames after a fault",
             faults, conns.size(), flushed, frames_after_fault);
    foreach (statuses[s]) $display("flush_mix: %0d WQEs completed with status %0d", statuses[s], s);
    if (faults == 0) sb.error("test setup: no connection failed");
    check_receiver();
    inline_final();
    inline_stats(0);
  endtask
