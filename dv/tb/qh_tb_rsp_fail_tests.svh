// Response packets after a failed payload read, included in the qh_tb_tests class

  // Copies of one read's response packets as the fabric took them from node 1
  typedef struct {
    int packet;
    bit error;
    bit retrans;
    longint unsigned at;
  } rsp_copy_t;

  function automatic void response_copies(int conn, qh_msg m, output rsp_copy_t copies[$]);
    copies.delete();
    foreach (fabric.kept[i]) begin
      qh_hdr_t hdr;
      rsp_copy_t c;
      hdr = qh_hdr_t'({fabric.kept[i].flit[1], fabric.kept[i].flit[0]});
      if (fabric.kept[i].src != 1 || hdr.opcode != OP_READ_RESP || int'(hdr.src_conn) != conn)
        continue;
      c.packet = int'((longint'(hdr.roffset) - m.loffset) >> model.nodes[1].max_payload_log2);
      c.error = hdr.flags.nak;
      c.retrans = hdr.flags.retrans;
      c.at = fabric.kept[i].due;
      copies.push_back(c);
    end
  endfunction

  function automatic qh_fault_rule response_drop(int conn, int packet);
    qh_fault_rule r;
    r = fabric.add_rule(FAULT_DROP);
    r.kind = FRAME_DATA;
    r.node = 1;
    r.conn = conn;
    r.opcode = OP_READ_RESP;
    r.retrans = 0;
    // First copies of one response leave in packet order
    r.skip = packet;
    return r;
  endfunction

  // Packet 1 of a 40-packet read is dropped, and its source page goes bad as soon as the first
  // copy is on the wire, so the resend fails its payload read. Staging holds about nine packets of
  // 4 KB and host memory at the responder is slow, so later packets are still reading their
  // payload in qh_tx when that happens.
  task automatic test_resp_resend_fails();
    int packets = 40;
    int failed = 1;
    qh_region source;
    qh_fault_rule lose;
    qh_msg m;
    rsp_copy_t copies[$];
    longint unsigned error_at;
    longint unsigned start_cycle;
    int later_after;
    start_reads(12);
    check_stats = 0;
    knobs.lat_min[1] = 300;
    knobs.lat_max[1] = 900;
    fabric.keep_frames = 1;
    source = env.add_region(1, packets * 4096, ACC_REMOTE_READ, 0);
    env.fill_random(1, source);
    env.connect(0, 90, 1, 190, 1);
    lose = response_drop(190, failed);
    env.post(0, 90, WQE_READ, packets * 4096, env.alloc_sink(0, packets * 4096), 0,
             env.sink_region[0].key(), source.key());
    m = last_msg();
    if (m.exp_status != CQE_OK) sb.error("test setup: the read is expected to pass when posted");

    start_cycle = cycle;
    while (lose.hits == 0 && cycle - start_cycle < 200000) env.cycles(1);
    if (lose.hits == 0) sb.error($sformatf("packet %0d of the response was never sent", failed));
    set_host_error(1, source.pages[failed], source.pages[failed] + 4096);
    sb.fail_read_from(m, failed);
    env.wait_done(2000000);

    if (m.seen_status != CQE_REMOTE_ACCESS)
      sb.error($sformatf("the read completed with status %0d, expected %0d", m.seen_status,
                         CQE_REMOTE_ACCESS));
    response_copies(190, m, copies);
    error_at = 0;
    foreach (copies[i])
      if (copies[i].error && copies[i].packet == failed && error_at == 0) error_at = copies[i].at;
    if (error_at == 0) sb.error($sformatf("packet %0d never left as an error packet", failed));
    later_after = 0;
    foreach (copies[i])
      if (copies[i].packet > failed && error_at != 0 && copies[i].at > error_at) later_after++;
    $display("error packet of packet %0d at @%0d, %0d copies of later packets left after it",
             failed, error_at, later_after);
    // The model's wire check flags a later packet that leaves with data after the error packet
    if (later_after == 0)
      sb.error("no later packet left after the error packet, so none was in qh_tx at the failure");
  endtask

  // Packet 6 of each of four ten-packet reads fails its first payload burst, and the first copies
  // of packets 2 and 4 are dropped, so their resends can reach qh_tx after the failure is recorded
  // and before the error packet of packet 6 has left
  task automatic test_resp_resend_after_failure();
    int packets = 10;
    int failed = 6;
    qh_region source;
    qh_fault_rule lost[$];
    qh_msg reads[4];
    int late_resends;
    start_reads(12);
    check_stats = 0;
    knobs.lat_min[1] = 200;
    knobs.lat_max[1] = 800;
    fabric.keep_frames = 1;
    source = env.add_region(1, packets * 4096, ACC_REMOTE_READ, 0);
    env.fill_random(1, source);
    set_host_error(1, source.pages[failed], source.pages[failed] + 64);
    for (int i = 0; i < 4; i++) begin
      env.connect(0, 90 + i, 1, 190 + i, 1);
      lost.push_back(response_drop(190 + i, 2));
      lost.push_back(response_drop(190 + i, 4));
    end
    for (int i = 0; i < 4; i++) begin
      env.post(0, 90 + i, WQE_READ, packets * 4096, env.alloc_sink(0, packets * 4096), 0,
               env.sink_region[0].key(), source.key());
      reads[i] = last_msg();
      if (reads[i].exp_status != CQE_REMOTE_ACCESS || reads[i].fail_packet != failed)
        sb.error($sformatf("test setup: the model expects status %0d failing at packet %0d",
                           reads[i].exp_status, reads[i].fail_packet));
    end
    env.wait_done(2000000);

    foreach (lost[i])
      if (lost[i].hits != 1)
        sb.error($sformatf("drop rule %0d acted %0d times, expected once", i, lost[i].hits));
    late_resends = 0;
    foreach (reads[i]) begin
      rsp_copy_t copies[$];
      longint unsigned reached;
      if (reads[i].seen_status != CQE_REMOTE_ACCESS)
        sb.error($sformatf("conn %0d: the read completed with status %0d, expected %0d", 90 + i,
                           reads[i].seen_status, CQE_REMOTE_ACCESS));
      response_copies(190 + i, reads[i], copies);
      // First cycle at which a copy of the failed packet or a later one left
      reached = 0;
      foreach (copies[k])
        if (copies[k].packet >= failed && (reached == 0 || copies[k].at < reached))
          reached = copies[k].at;
      foreach (copies[k]) begin
        if (!copies[k].retrans || copies[k].packet >= failed) continue;
        $display("conn %0d: resend of packet %0d at @%0d%s, packets from %0d on first left at @%0d",
                 190 + i, copies[k].packet, copies[k].at, copies[k].error ? " as an error packet" : "",
                 failed, reached);
        if (reached != 0 && copies[k].at >= reached) late_resends++;
      end
    end
    // The order of error packets and resends on the wire is checked by the model for every copy
    if (late_resends == 0)
      sb.error("no resend of an earlier packet left after the failed packet, so the case was not reached");
  endtask
