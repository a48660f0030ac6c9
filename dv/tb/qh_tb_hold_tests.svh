// Held and listed connections whose cache entry or record changes under them, included in
// qh_tb_tests

  localparam int HELD_TIMEOUT = 60000;
  // Once its path is up a held connection is taken back at once, so its work goes out like that
  // of an idle pinned connection. The 44 writes of case 2, at most 3,200 bytes each at
  // MAX_PAYLOAD 1,024, are at most 176 frames of at most 67 flits, about 11,800 cycles of one
  // link, and with six messages open and host reads of up to 300 cycles each message adds a few
  // host round trips. Half of RETRY_TIMEOUT leaves room for all of it while no timer has yet
  // fallen due, so a timer resend cannot be what starts the connection again.
  localparam int HELD_BOUND = HELD_TIMEOUT / 2;
  // How long a stuck connection is watched before the test gives up on it
  localparam int HELD_WATCH = 80000;

  function automatic qh_ctx_rec_t host_record(int n, int conn);
    longint unsigned addr;
    addr = model.nodes[n].ctx_base + longint'(conn) * CTX_REC_BYTES;
    return qh_ctx_rec_t'($bits(qh_ctx_rec_t)'(model.nodes[n].mem.read_vec(addr, CTX_REC_BYTES)));
  endfunction

  task automatic wait_link_state(int n, int link, bit up, int limit, string what);
    bit [31:0] status;
    for (int waited = 0; ; waited += 50) begin
      drv[n].read_ok(REG_STATUS, status);
      if (status[link] == up) return;
      if (waited >= limit) begin
        sb.error($sformatf("%s: node %0d link %0d not %s after %0d cycles (STATUS %h)", what, n,
                           link, up ? "up" : "down", limit, status));
        return;
      end
      env.cycles(50);
    end
  endtask

  function automatic int frames_of(int n, int conn);
    int key;
    key = conn_key(n, conn);
    return fabric.data_of.exists(key) ? fabric.data_of[key] : 0;
  endfunction

  // Rounds of two writes on each of the other connections, each round waiting for its
  // completions, at least five and then until the record of conn in host memory carries every
  // WQE posted on it as its producer index, which only a writeback puts there
  task automatic evicting_rounds(int conn, int others[$], string what);
    bit written;
    int rounds;
    written = 0;
    for (rounds = 0; rounds < 5 || (!written && rounds < 12); rounds++) begin
      foreach (others[i])
        for (int k = 0; k < 2; k++) env.post_std(0, others[i], $urandom_range(4100, 100));
      wait_conns_idle(0, others, 200000, what);
      written = host_record(0, conn).sq.sq_pi == WQE_IDX_W'(model.nodes[0].conns[conn].posted);
    end
    $display("%s: cycle %0d, %0d rounds of the other connections, record of conn %0d written back: %0d",
             what, cycle, rounds, conn, written);
    if (!written)
      sb.error($sformatf("test setup: %s: the record of conn %0d was not written back in %0d rounds",
                         what, conn, rounds));
  endtask

  // Every WQE of conn must complete within HELD_BOUND of the path coming up, or RETRY_TIMEOUT
  // later when the restart cut one of its frames, which only the timer resends
  task automatic held_served(int conn, longint unsigned up_at, string what);
    int key;
    int frames_at_up;
    int left_at_up;
    longint unsigned limit;
    bit [31:0] retry;
    key = conn_key(0, conn);
    frames_at_up = frames_of(0, conn);
    left_at_up = model.nodes[0].conns[conn].pending.size();
    limit = HELD_BOUND;
    if (fabric.lost_of.exists(key) && fabric.lost_of[key] != 0) limit += HELD_TIMEOUT;
    read_stat(0, EV_RETRY_EXCEEDED, retry);
    while (model.nodes[0].conns[conn].pending.size() != 0 && cycle - up_at < limit)
      env.cycles(16);
    if (model.nodes[0].conns[conn].pending.size() == 0) begin
      $display("%s: the %0d writes of conn %0d left at the path's return completed %0d cycles after it, in %0d frames (bound %0d)",
               what, left_at_up, conn, cycle - up_at, frames_of(0, conn) - frames_at_up, limit);
      stat_delta(0, EV_RETRY_EXCEEDED, retry, 0);
      return;
    end
    sb.error($sformatf("%s: conn %0d has %0d of %0d writes outstanding %0d cycles after path 1 came up",
                       what, conn, model.nodes[0].conns[conn].pending.size(), left_at_up, limit));
    while (cycle - up_at < HELD_WATCH) env.cycles(16);
    $display("%s: conn %0d sent %0d data frames in the %0d cycles after path 1 came up, %0d writes outstanding",
             what, conn, frames_of(0, conn) - frames_at_up, HELD_WATCH,
             model.nodes[0].conns[conn].pending.size());
  endtask

  // Connection a of node 0 is pinned to path 1, and eight sprayed connections a + 64k share its
  // cache set. The switch port of link 1 of node 0 restarts and withholds its credit, so path 1
  // stays down at node 0 while a has posted work. The other connections write until the record
  // of a has been written back, and the switch then gives credit again. Every WQE of a must then
  // be read, sent and completed with no further doorbell. In case 1 the writes are posted on a
  // while the path is down. In case 2 forty writes are rung with the path up, the link goes down
  // just after the first descriptor read of a, and four more are rung while it is down.
  task automatic held_case(int which, int a);
    int others[$];
    int count;
    int key;
    longint unsigned rung;
    longint unsigned up_at;
    longint unsigned flits;
    string what;
    qh_tb_lane_pkg::qh_lane_group g;
    what = $sformatf("held_evicted case %0d", which);
    g = qh_tb_lane_pkg::group_of(0);
    key = conn_key(0, a);
    env.connect(0, a, 1, 1000 * which + a, 0, 1);
    for (int k = 1; k <= 8; k++) begin
      others.push_back(a + 64 * k);
      env.connect(0, a + 64 * k, 1, 1000 * which + 100 + 65 * k, 1);
    end
    flits = fabric.link_flits[0][1];

    if (which == 1) begin
      $display("%s: cycle %0d, switch port of link 1 of node 0 restarts, conn %0d", what, cycle, a);
      g.peer_restart(1, 1 << 30);
      wait_link_state(0, 1, 0, 2000, what);
      flits = fabric.link_flits[0][1];
      count = 6;
      for (int k = 0; k < count; k++) post_held(0, a, $urandom_range(3200, 200), k == count - 1);
    end else begin
      mem_counts[0].keep_ar = 1;
      mem_counts[0].ar_at.delete();
      mem_counts[0].ar_addr.delete();
      rung = cycle;
      count = 40;
      for (int k = 0; k < count; k++) post_held(0, a, $urandom_range(3200, 200), k == count - 1);
      begin
        qh_conn_state c;
        longint unsigned ctx_at;
        longint unsigned fetch_at;
        bit found;
        int delay;
        c = model.nodes[0].conns[a];
        found = 0;
        while (!found && cycle - rung < 20000) begin
          env.cycles(1);
          foreach (mem_counts[0].ar_addr[i])
            if (mem_counts[0].ar_addr[i] >= c.sq_base &&
                mem_counts[0].ar_addr[i] < c.sq_base + 'h1_0000) begin
              found = 1;
              fetch_at = mem_counts[0].ar_at[i];
              break;
            end
        end
        mem_counts[0].keep_ar = 0;
        if (!found) sb.error($sformatf("test setup: %s: no descriptor read of conn %0d", what, a));
        // Descriptor data comes back at least 100 cycles after its read, so with the link down
        // within 60 cycles of it the hold reaches the prefetch buffer first
        delay = $urandom_range(60, 0);
        env.cycles(delay);
        ctx_at = sb.ctx_read_at[0][a % CTX_SETS][a];
        $display("%s: cycle %0d, switch port of link 1 of node 0 restarts, conn %0d read its context at %0d and its first descriptors at %0d",
                 what, cycle, a, ctx_at, fetch_at);
        if (c.pending.size() != count)
          sb.error($sformatf("test setup: %s: a write of conn %0d completed before the link went down",
                             what, a));
        g.peer_restart(1, 1 << 30);
      end
      wait_link_state(0, 1, 0, 2000, what);
      flits = fabric.link_flits[0][1];
      for (int k = 0; k < 4; k++) begin
        post_held(0, a, $urandom_range(3200, 200), 1);
        env.cycles($urandom_range(200, 20));
      end
      count += 4;
    end

    evicting_rounds(a, others, what);
    if (fabric.link_flits[0][1] != flits)
      sb.error($sformatf("%s: node 0 sent %0d flits on link 1 while it was down", what,
                         fabric.link_flits[0][1] - flits));

    $display("%s: cycle %0d, link 1 of node 0 gets credit again, %0d of %0d writes of conn %0d outstanding",
             what, cycle, model.nodes[0].conns[a].pending.size(), count, a);
    g.hold_until[1] = cycle;
    wait_link_state(0, 1, 1, 2000, what);
    up_at = cycle;
    held_served(a, up_at, what);
  endtask

  task automatic test_held_evicted();
    int which;
    int a[2];
    for (int n = 0; n < 2; n++) begin
      knobs.lat_min[n] = 100;
      knobs.lat_max[n] = 300;
    end
    start(10);
    set_reg_all(REG_RETRY_TIMEOUT, HELD_TIMEOUT);
    // The restart cuts frames in flight without the fabric seeing them lost, so their NAKs and
    // the frame counts cannot be matched
    check_stats = 0;
    fabric.strict_naks = 0;
    a[0] = $urandom_range(62, 3);
    a[1] = $urandom_range(61, 3);
    if (a[1] >= a[0]) a[1]++;
    if (!$value$plusargs("held_case=%d", which)) which = 0;
    for (int c = 1; c <= 2; c++) if (which == 0 || which == c) held_case(c, a[c-1]);
    env.wait_done(400000);
  endtask

  function automatic int completed_of(int n, int conn);
    qh_conn_state c;
    c = model.nodes[n].conns[conn];
    return c.posted - c.pending.size();
  endfunction

  // The record software writes to go on from WQE index after every earlier WQE, each a write of
  // one packet, has completed
  function automatic qh_ctx_rec_t continued_record(int n, int conn, int index);
    qh_conn_state c;
    qh_ctx_rec_t rec;
    c = model.nodes[n].conns[conn];
    rec = '0;
    rec.ro = host_record(n, conn).ro;
    rec.sq.sq_pi = WQE_IDX_W'(index);
    rec.sq.sq_fetch = WQE_IDX_W'(index);
    rec.snd.next_psn = c.psn0 + PSN_W'(index);
    rec.snd.una = c.psn0 + PSN_W'(index);
    rec.snd.sq_comp = WQE_IDX_W'(index);
    rec.rcv.epsn = c.epsn0;
    rec.rcv.resp_epsn = c.resp_epsn0;
    rec.rsp.resp_psn = c.resp_psn0;
    return rec;
  endfunction

  // One CTX_CMD drop, and whether it was done
  task automatic ctx_drop(int n, int conn, output bit done);
    bit [31:0] value;
    drv[n].write_ok(REG_CTX_CMD, 32'h8000_0000 | conn);
    for (int i = 0; i < 100; i++) begin
      drv[n].read_ok(REG_CTX_CMD_STATUS, value);
      if (!value[0]) break;
    end
    done = value[1:0] == 2'b00;
  endtask

  // Seventy sprayed connections of node 0 towards node 1, all of quantum 128, each post sixty
  // 1 KB writes behind one doorbell, so that every visit fetches four WQEs and a round of the
  // list takes several thousand cycles. Connection x is dropped with CTX_CMD while it is listed
  // and between two visits, with nothing in flight, after its record was rewritten with state 0
  // to go on from the WQE it would fetch next, and its doorbell is then rung again. From that
  // doorbell until x or y runs out of work, x must get the same share as y, another connection
  // of the list with the same quantum, and every WQE must complete once and in order.
  task automatic test_listed_rewrite();
    localparam int CONNS = 70;
    localparam int WRITES = 60;
    localparam int QUIET = 1000;
    int conns[$];
    int x;
    int y;
    int index;
    int attempts;
    int last;
    int x_at;
    int y_at;
    int x_count;
    int y_count;
    longint unsigned last_at;
    longint unsigned started;
    longint unsigned rung;
    bit dropped;
    start(12);
    for (int i = 0; i < CONNS; i++) begin
      conns.push_back(500 + i);
      env.connect(0, 500 + i, 1, 1500 + i, 1);
      set_quantum(0, 500 + i, 128);
    end
    x = conns[$urandom_range(CONNS - 1, 0)];
    do y = conns[$urandom_range(CONNS - 1, 0)]; while (y == x);
    foreach (conns[i])
      for (int k = 0; k < WRITES; k++) post_held(0, conns[i], 1024, k == WRITES - 1);

    // Between two visits of x, once its fetched WQEs have completed
    dropped = 0;
    attempts = 0;
    started = cycle;
    last = completed_of(0, x);
    last_at = cycle;
    while (!dropped && cycle - started < 200000) begin
      env.cycles(16);
      if (completed_of(0, x) != last) begin
        last = completed_of(0, x);
        last_at = cycle;
      end
      if (model.nodes[0].conns[x].pending.size() == 0) break;
      if (last < 8 || cycle - last_at < QUIET) continue;
      index = mem_counts[0].sq_read_end.exists(x) ? mem_counts[0].sq_read_end[x] : 0;
      if (index == last) begin
        qh_ctx_rec_t kept;
        longint unsigned addr;
        addr = model.nodes[0].ctx_base + longint'(x) * CTX_REC_BYTES;
        kept = host_record(0, x);
        model.nodes[0].mem.write_vec(addr, 1024'(continued_record(0, x, index)), CTX_REC_BYTES);
        ctx_drop(0, x, dropped);
        attempts++;
        // Still pinned, so the cached copy stands and the record goes back as it was
        if (!dropped) model.nodes[0].mem.write_vec(addr, 1024'(kept), CTX_REC_BYTES);
      end
      last_at = cycle;
    end
    if (!dropped) begin
      sb.error($sformatf("test setup: conn %0d was never dropped between two visits (%0d tries)",
                         x, attempts));
      env.wait_done(2000000);
      return;
    end
    x_at = completed_of(0, x);
    y_at = completed_of(0, y);
    $display("listed_rewrite: cycle %0d, conn %0d dropped after %0d tries and rewritten at WQE %0d, conn %0d at %0d",
             cycle, x, attempts, x_at, y, y_at);
    env.doorbell(0, model.nodes[0].conns[x], env.epoch);
    rung = cycle;

    while (model.nodes[0].conns[x].pending.size() != 0 &&
           model.nodes[0].conns[y].pending.size() != 0 && cycle - rung < 1000000)
      env.cycles(16);
    x_count = completed_of(0, x) - x_at;
    y_count = completed_of(0, y) - y_at;
    $display("listed_rewrite: in the %0d cycles after the doorbell conn %0d completed %0d writes and conn %0d completed %0d",
             cycle - rung, x, x_count, y, y_count);
    // One fetch of four WQEs either way is a visit that fell on the other side of the window
    if (real'(x_count) > 1.25 * real'(y_count) + 4.0 ||
        real'(y_count) > 1.25 * real'(x_count) + 4.0)
      sb.error($sformatf("conn %0d completed %0d writes against %0d of conn %0d with the same quantum after it was rewritten",
                         x, x_count, y_count, y));
    env.wait_done(2000000);
  endtask
