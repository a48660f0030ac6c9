  // A pinned connection whose link goes down while its packets fill the transmitter

  localparam int STALL_LINK = 1;
  localparam int STALL_SPRAYED = 4;
  localparam int STALL_SPRAYED_WRITES = 3;
  localparam int STALL_REGION = 48 * 1024;
  localparam int STALL_READ_MAX = 300;
  // The sprayed writes lose nothing, so they must not wait for anything of the stalled
  // connection. Their twelve writes carry at most 97,200 bytes, about 2,200 cycles on three links
  // at the required rate. We give them 40,000 cycles, which stays under the 60,000-cycle
  // RETRY_TIMEOUT of the first case, so no deadline of the stalled connection can free them.
  localparam int STALL_SPRAYED_BOUND = 40000;
  // Lateness of one timer deadline: the wheel's 192 cycles, and the WQE and payload reads of the
  // resend, in case its end is what restarts the timer. Eight of these stay under the shortest
  // RETRY_TIMEOUT drawn, so a write that fails a deadline late still falls outside the window.
  // The completion adds two host reads and a CQ write.
  localparam int STALL_DEADLINE_LATE = 192 + 2 * (STALL_READ_MAX + 32);
  localparam int STALL_COMPLETION_LATE = 2 * (STALL_READ_MAX + 32) + 64;

  // Cycle at which the retry timer of conn last started before its path went down. That is the
  // first flit of its first packet, or the last flit of the latest acknowledgment that moved its
  // cumulative PSN. The design takes an acknowledgment a few cycles after its last flit, so a
  // window counted from here opens no later than the design's own.
  function automatic longint unsigned timer_start(int n, int conn);
    bit [PSN_W-1:0] acked;
    longint sop;
    longint unsigned start;
    acked = first_psn(n, conn);
    sop = first_sop(n, conn, acked, 0);
    start = sop < 0 ? 0 : longint'(sop);
    foreach (fabric.rx_end_at[n][i]) begin
      qh_hdr_t hdr;
      hdr = qh_hdr_t'({128'h0, fabric.rx_head[n][i]});
      if (hdr.opcode != OP_ACK || int'(hdr.dst_conn) != conn) continue;
      if (hdr.psn == acked || PSN_W'(hdr.psn - acked) >= PSN_W'(1 << 23)) continue;
      acked = hdr.psn;
      if (fabric.rx_end_at[n][i] > start) start = fabric.rx_end_at[n][i];
    end
    return start;
  endfunction

  function automatic bit all_done(qh_msg messages[$]);
    foreach (messages[i]) if (!messages[i].done) return 0;
    return 1;
  endfunction

  task automatic expect_stalled_link_down(string when);
    bit [31:0] status;
    drv[0].read_ok(REG_STATUS, status);
    if (status[STALL_LINK])
      sb.error($sformatf("test setup: link %0d of node 0 was up %s", STALL_LINK, when));
  endtask

  // Node 0 posts eight to sixteen writes of 8 KB or 16 KB on a connection pinned to path 1 and
  // rings once, while the switch port of link 1 frees none of the frames it takes. The first
  // packet leaves whole and the second stops when the 512 credits are spent. The port then
  // restarts and never sends credit again, so link 1 stays down, and four sprayed connections
  // post three writes each. The sprayed writes must complete within STALL_SPRAYED_BOUND. At the
  // first deadline after RETRY_LIMIT timer resends the write holding una must complete with
  // status 2 and every later one with status 3, and the sprayed connections must go on after.
  // The retry case draws RETRY_TIMEOUT and RETRY_LIMIT from the seed and posts the sprayed
  // writes on half of the seeds (+sprayed_writes=0 or 1 decides).
  task automatic test_pinned_stall(bit retry_case);
    int pinned;
    int count;
    int size;
    int stall;
    int retry_timeout;
    int retry_limit;
    int sprayed_writes;
    int value;
    int sprayed_conns[$];
    longint unsigned rung;
    longint unsigned sprayed_rung;
    longint unsigned watchdog;
    bit [31:0] timeouts;
    bit [31:0] exceeded;
    bit [31:0] conn_errors;
    bit [31:0] status;
    bit seen_down;
    qh_msg writes[$];
    qh_msg sprayed[$];
    qh_msg head;
    qh_region source[STALL_SPRAYED];
    qh_region sink[STALL_SPRAYED];
    qh_tb_lane_pkg::qh_lane_group g;

    // Draws
    pinned = $urandom_range(62, 3);
    count = $urandom_range(16, 8);
    size = $urandom_range(1, 0) ? 16384 : 8192;
    stall = $urandom_range(6000, 3000);
    retry_timeout = 60000;
    retry_limit = 7;
    sprayed_writes = 1;
    if (retry_case) begin
      retry_timeout = $urandom_range(20000, 10000);
      retry_limit = $urandom_range(7, 1);
      sprayed_writes = $urandom_range(1, 0);
    end
    if ($value$plusargs("sprayed_writes=%d", value)) sprayed_writes = value;
    if ($value$plusargs("retry_timeout=%d", value)) retry_timeout = value;
    if ($value$plusargs("retry_limit=%d", value)) retry_limit = value;
    $display("pinned_stall: conn %0d, %0d writes of %0d bytes, link %0d restarts %0d cycles after the doorbell, RETRY_TIMEOUT %0d, RETRY_LIMIT %0d, sprayed writes %0s",
             pinned, count, size, STALL_LINK, stall, retry_timeout, retry_limit,
             sprayed_writes != 0 ? "on" : "off");

    watchdog = 400000 + longint'(retry_limit + 2) * longint'(retry_timeout + STALL_DEADLINE_LATE);
    fork
      begin
        env.cycles(int'(watchdog));
        abandon($sformatf("watchdog: pinned_stall still running after %0d cycles", watchdog));
      end
    join_none

    // Setup
    for (int n = 0; n < 2; n++) begin
      knobs.lat_min[n] = 100;
      knobs.lat_max[n] = STALL_READ_MAX;
      knobs.wr_lat_min[n] = 20;
      knobs.wr_lat_max[n] = 60;
    end
    start(12);
    // The restart cuts a frame of the stalled connection, which the frame counts cannot match
    check_stats = 0;
    fabric.keep_frames = 1;
    g = qh_tb_lane_pkg::group_of(0);
    g.pinned_paths = 1;
    g.keep_buffer[STALL_LINK] = 1;
    drv[1].write_ok(REG_ACK_COUNT, 1);
    drv[0].write_ok(REG_RETRY_TIMEOUT, retry_timeout);
    drv[0].write_ok(REG_RETRY_LIMIT, retry_limit);

    env.connect(0, pinned, 1, pinned, 0, STALL_LINK);
    for (int k = 0; k < STALL_SPRAYED; k++) begin
      sprayed_conns.push_back(pinned + 2 + k);
      env.connect(0, pinned + 2 + k, 1, pinned + 2 + k, 1);
      source[k] = env.add_region(0, STALL_REGION, ACC_LOCAL_READ | ACC_LOCAL_WRITE);
      env.fill_random(0, source[k]);
      sink[k] = env.add_region(1, STALL_REGION, ACC_REMOTE_WRITE | ACC_LOCAL_READ);
    end
    read_stat(0, EV_TIMEOUT, timeouts);
    read_stat(0, EV_RETRY_EXCEEDED, exceeded);
    read_stat(0, EV_CONN_ERROR, conn_errors);

    // Writes on the pinned connection, rung once
    for (int i = 0; i < count; i++) begin
      longint unsigned loff;
      loff = $urandom_range(int'(env.src_region[0].length) - size - 128, 0);
      loff = env.align_offset(env.src_region[0], loff, 0);
      env.post(0, pinned, WQE_WRITE, size, loff, env.alloc_dst(1, size, 0),
               env.src_region[0].key(), env.dst_region[1].key(), 0);
      writes.push_back(last_msg());
    end
    env.doorbell(0, model.nodes[0].conns[pinned], env.epoch);
    rung = cycle;
    head = writes[0];

    // The switch port restarts and withholds its credit from then on
    env.cycles(stall);
    $display("cycle %0d: link %0d restarts, %0d frames of conn %0d whole, a frame of %0d flits open",
             cycle, STALL_LINK, fabric.data_of.exists(conn_key(0, pinned)) ?
             fabric.data_of[conn_key(0, pinned)] : 0, pinned,
             g.rx_open[STALL_LINK] ? g.rx_frame[STALL_LINK].size() : 0);
    g.peer_restart(STALL_LINK, 1 << 30);
    seen_down = 0;
    for (int i = 0; i < 50 && !seen_down; i++) begin
      drv[0].read_ok(REG_STATUS, status);
      seen_down = !status[STALL_LINK];
    end
    if (!seen_down)
      sb.error($sformatf("node 0: link %0d still up after its switch port restarted", STALL_LINK));

    // The write holding una ends at the retry limit and the rest are flushed
    head.exp_status = CQE_RETRY_EXCEEDED;
    foreach (writes[i]) begin
      if (i != 0) writes[i].exp_status = CQE_FLUSHED;
      sb.release_message(writes[i]);
    end
    model.nodes[0].conns[pinned].errored = 1;

    fork
      // Sprayed writes with link 1 down
      if (sprayed_writes != 0) begin
        longint unsigned slowest;
        int finished;
        for (int w = 0; w < STALL_SPRAYED_WRITES; w++)
          for (int k = 0; k < STALL_SPRAYED; k++) begin
            int length;
            length = $urandom_range(8100, 100);
            env.post(0, sprayed_conns[k], WQE_WRITE, length,
                     longint'(w * 8192 + $urandom_range(63, 0)),
                     longint'(w * 8192 + $urandom_range(63, 0)), source[k].key(), sink[k].key());
            sprayed.push_back(last_msg());
          end
        sprayed_rung = cycle;
        while (!all_done(sprayed) && cycle - sprayed_rung <= STALL_SPRAYED_BOUND) env.cycles(16);
        slowest = 0;
        finished = 0;
        foreach (sprayed[i]) begin
          if (sprayed[i].done) finished++;
          if (!sprayed[i].done) begin
            sb.error($sformatf("node 0 conn %0d wqe %0d: sprayed write not complete %0d cycles after it was rung with link %0d down",
                               sprayed[i].conn, sprayed[i].wqe_index, cycle - sprayed_rung,
                               STALL_LINK));
          end else if (sprayed[i].done_cycle - sprayed_rung > slowest) begin
            slowest = sprayed[i].done_cycle - sprayed_rung;
          end
        end
        $display("pinned_stall: %0d of %0d sprayed writes complete, the last %0d cycles after they were rung",
                 finished, sprayed.size(), slowest);
      end

      // Timer of the pinned connection
      begin
        longint unsigned started;
        longint unsigned earliest;
        longint unsigned latest;
        longint unsigned probe;
        bit [31:0] now;
        // An acknowledgment still queued for link 1 reaches the design once it has sent its own
        // credit after the restart, and may move una there
        env.cycles(2000);
        started = timer_start(0, pinned);
        earliest = started + longint'(retry_limit + 1) * longint'(retry_timeout);
        latest = started + longint'(retry_limit + 1) * longint'(retry_timeout + STALL_DEADLINE_LATE) +
            longint'(STALL_COMPLETION_LATE);
        probe = earliest - 300;
        $display("pinned_stall: timer start %0d, head write due to fail from %0d to %0d", started,
                 earliest, latest);

        // Between the last resend and the deadline that ends the write
        if (cycle < probe) env.cycles(int'(probe - cycle));
        read_stat(0, EV_TIMEOUT, now);
        if (int'(now - timeouts) != retry_limit)
          sb.error($sformatf("node 0: STAT TIMEOUT went up by %0d by cycle %0d, before deadline %0d can fall due, expected %0d",
                             now - timeouts, cycle, retry_limit + 1, retry_limit));
        read_stat(0, EV_RETRY_EXCEEDED, now);
        if (now != exceeded)
          sb.error($sformatf("node 0: STAT RETRY_EXCEEDED went up by %0d before the deadline after the last resend",
                             now - exceeded));
        if (head.done)
          sb.error($sformatf("node 0 conn %0d: the write holding una completed at cycle %0d, before the deadline after its last resend",
                             pinned, head.done_cycle));
        expect_stalled_link_down("before the retry limit");

        while (!head.done && cycle <= latest) env.cycles(16);
        if (!head.done)
          sb.error($sformatf("node 0 conn %0d: the write holding una has not completed at cycle %0d, %0d cycles after the timer start, expected from %0d to %0d",
                             pinned, cycle, cycle - started, earliest, latest));
        else if (head.done_cycle < earliest || head.done_cycle > latest)
          sb.error($sformatf("node 0 conn %0d: the write holding una completed at cycle %0d, expected from %0d to %0d",
                             pinned, head.done_cycle, earliest, latest));
        else
          $display("pinned_stall: head write completed at cycle %0d, %0d cycles after the timer start",
                   head.done_cycle, head.done_cycle - started);
        if (head.done && head.seen_status != CQE_RETRY_EXCEEDED)
          sb.error($sformatf("node 0 conn %0d: the write holding una completed with status %0d, expected %0d",
                             pinned, head.seen_status, CQE_RETRY_EXCEEDED));
      end
    join
    if (!head.done) return;

    // The flushed writes, then one more write on every sprayed connection
    env.wait_done(200000);
    for (int k = 0; k < STALL_SPRAYED; k++)
      env.post(0, sprayed_conns[k], WQE_WRITE, $urandom_range(8100, 100),
               longint'(3 * 8192 + $urandom_range(63, 0)), longint'(3 * 8192 + $urandom_range(63, 0)),
               source[k].key(), sink[k].key());
    env.wait_done(STALL_SPRAYED_BOUND);
    foreach (writes[i])
      if (i != 0 && writes[i].seen_status != CQE_FLUSHED)
        sb.error($sformatf("node 0 conn %0d wqe %0d: completed with status %0d, expected %0d",
                           pinned, writes[i].wqe_index, writes[i].seen_status, CQE_FLUSHED));

    // No deadline in error once nothing before the failed write is open
    if (cycle < head.done_cycle + longint'(retry_timeout) + 1000)
      env.cycles(int'(head.done_cycle + longint'(retry_timeout) + 1000 - cycle));
    stat_delta(0, EV_TIMEOUT, timeouts, retry_limit + 1);
    stat_delta(0, EV_RETRY_EXCEEDED, exceeded, 1);
    stat_delta(0, EV_CONN_ERROR, conn_errors, 1);
    expect_stalled_link_down("at the end");
  endtask
