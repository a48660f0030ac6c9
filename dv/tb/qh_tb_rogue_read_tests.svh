// Rogue read and atomic traffic, included in the qh_tb_tests class

  function automatic qh_hdr_t request_header(int src, int src_conn, int dst, int dst_conn,
                                             bit [PSN_W-1:0] psn, bit [7:0] opcode,
                                             bit [KEY_W-1:0] rkey, longint unsigned roffset,
                                             int read_length = 0);
    qh_hdr_t h;
    h = write_header(src, src_conn, dst, dst_conn, psn, opcode == OP_READ_REQ ? 16 : 32, rkey,
                     roffset);
    h.opcode = opcode;
    h.aux = opcode == OP_READ_REQ ? 32'(read_length) : 32'd0;
    return h;
  endfunction

  function automatic qh_hdr_t response_header(int src, int src_conn, int dst, int dst_conn,
                                              bit [PSN_W-1:0] psn, bit [7:0] opcode,
                                              bit [KEY_W-1:0] lkey, longint unsigned loffset,
                                              int len, bit [PSN_W-1:0] request_psn);
    qh_hdr_t h;
    h = write_header(src, src_conn, dst, dst_conn, psn, len, lkey, loffset);
    h.opcode = opcode;
    h.aux = 32'(request_psn);
    return h;
  endfunction

  // One rogue frame on link 1 or 3, then time for its outcome. A connection holds one NAK at a
  // time, so frames that are answered are spaced out.
  int rogue_link;
  int rogue_expected[MAX_NODES][qh_event_e];

  task automatic rogue_frame(int dst, qh_hdr_t h, int payload_len, int vc, qh_event_e outcome);
    h.path = PATH_W'(rogue_link);
    send_frame(dst, rogue_link, h, payload_len, vc);
    rogue_link = rogue_link == 1 ? 3 : 1;
    rogue_expected[dst][outcome]++;
    env.cycles(500);
  endtask

  // Malformed, out-of-window, unauthorized, duplicate and misaligned requests at node 1's
  // responder, and responses nobody asked for at node 0's requester, beside honest reads,
  // atomics and writes on pinned paths 0 and 2
  task automatic test_rogue_reads();
    qh_event_e events[$];
    bit [31:0] at_start[MAX_NODES][qh_event_e];
    int access_naks[MAX_NODES];
    int delivered[MAX_NODES];
    bit [31:0] value;
    qh_conn_state requester;
    qh_conn_state responder;
    qh_region wrong_pd;
    qh_region no_write;
    qh_hdr_t h;
    bit [PSN_W-1:0] next;
    longint unsigned target;
    bit [63:0] init;
    bit [63:0] sum;
    bit [KEY_W-1:0] bad_key;
    qh_msg adds[$];
    bit honest_done;
    int a[$];
    int b[$];

    start_reads(12);
    check_stats = 0;
    rogue_link = 1;
    a = '{60, 64};
    b = '{61, 65};
    env.connect(0, 60, 1, 61, 0, 0);
    env.connect(0, 64, 1, 65, 0, 2);
    env.connect(0, 162, 1, 163, 0, 0);
    env.connect(0, 170, 1, 171, 0, 2);
    wrong_pd = env.add_region(1, 65536, ACC_REMOTE_READ);
    wrong_pd.pd = wrong_pd.pd + 1;
    begin
      bit [1023:0] raw;
      qh_region_t entry;
      raw = model.nodes[1].mem.read_vec(RGN_BASE + longint'(wrong_pd.index) * 32, 32);
      entry = raw[255:0];
      entry.pd = wrong_pd.pd;
      model.nodes[1].mem.write_vec(RGN_BASE + longint'(wrong_pd.index) * 32, 1024'(entry), 32);
    end
    no_write = env.add_region(0, 65536, ACC_LOCAL_READ | ACC_REMOTE_WRITE);
    drv[1].write_ok(REG_TPT_FLUSH, 1);

    // One honest fetch-add on the pair the rogue requests use
    init = {$urandom, $urandom};
    target = env.alloc_target(1, init);
    env.post_atomic(0, 162, WQE_FETCH_ADD, target, {$urandom, $urandom});
    adds.push_back(last_msg());
    env.wait_done(200000);
    env.cycles(1000);

    events = '{EV_DROP_FIELD, EV_DROP_CONN, EV_DROP_SOURCE, EV_DROP_WINDOW, EV_DROP_DUP,
               EV_PROT_FAULT};
    for (int n = 0; n < 2; n++) begin
      foreach (events[i]) begin
        read_stat(n, events[i], at_start[n][events[i]]);
        rogue_expected[n][events[i]] = 0;
      end
      access_naks[n] = fabric.nak_reason_from[n][NAK_ACCESS];
      delivered[n] = fabric.data_to[n];
    end

    fork
      begin
        fork
          for (int k = 0; k < 6; k++) begin
            env.post_read(0, 60, $urandom_range(12000, 1));
            env.post_std(0, 60, $urandom_range(8000, 1));
            env.cycles($urandom_range(400, 0));
          end
          for (int k = 0; k < 6; k++) begin
            env.post_read(1, 65, $urandom_range(12000, 1));
            env.post_atomic(1, 65, WQE_FETCH_ADD, env.alloc_target(0, {$urandom, $urandom}),
                            {$urandom, $urandom});
            env.cycles($urandom_range(400, 0));
          end
        join
        honest_done = 1;
      end
    join_none

    // Requests at node 1, connection 163, whose epsn is one past the honest fetch-add
    requester = model.nodes[0].conns[162];
    responder = model.nodes[1].conns[163];
    next = responder.epsn0 + 1;

    // Duplicates are acknowledged again and never run
    h = request_header(0, 162, 1, 163, next - 1, OP_FETCH_ADD, env.atomic_region[1].key(), target);
    rogue_frame(1, h, 32, VC_REQ, EV_DROP_DUP);
    h = request_header(0, 162, 1, 163, next - 5, OP_READ_REQ, env.read_region[1].key(), 0, 4096);
    rogue_frame(1, h, 16, VC_REQ, EV_DROP_DUP);

    // Malformed
    h = request_header(0, 162, 1, 163, next, OP_READ_REQ, env.read_region[1].key(), 0, 64);
    h.len = 13'd32;
    rogue_frame(1, h, 32, VC_REQ, EV_DROP_FIELD);
    h = request_header(0, 162, 1, 163, next, OP_READ_REQ, env.read_region[1].key(), 0,
                       1 << 24);
    rogue_frame(1, h, 16, VC_REQ, EV_DROP_FIELD);
    h = request_header(0, 162, 1, 163, next, OP_FETCH_ADD, env.atomic_region[1].key(), target);
    h.len = 13'd16;
    rogue_frame(1, h, 16, VC_REQ, EV_DROP_FIELD);
    h = request_header(0, 162, 1, 163, next, OP_CMP_SWAP, env.atomic_region[1].key(), target);
    rogue_frame(1, h, 32, VC_RSP, EV_DROP_FIELD);

    // Out of the window, from the wrong source and to no connection
    h = request_header(0, 162, 1, 163, next + 256, OP_READ_REQ, env.read_region[1].key(), 0, 64);
    rogue_frame(1, h, 16, VC_REQ, EV_DROP_WINDOW);
    h = request_header(0, 162, 1, 163, next + 300, OP_FETCH_ADD, env.atomic_region[1].key(),
                       target);
    rogue_frame(1, h, 32, VC_REQ, EV_DROP_WINDOW);
    h = request_header(0, 162, 1, 163, next, OP_FETCH_ADD, env.atomic_region[1].key(), target);
    h.src_conn = 16'd170;
    rogue_frame(1, h, 32, VC_REQ, EV_DROP_SOURCE);
    h = request_header(0, 162, 1, 163, next, OP_READ_REQ, env.read_region[1].key(), 0, 64);
    h.dst_conn = 16'hFFF2;
    rogue_frame(1, h, 16, VC_REQ, EV_DROP_CONN);

    // Remote checks, each at its own PSN above epsn and answered with an access NAK that the
    // requester ignores, because no open message of its has that PSN
    bad_key = env.read_region[1].key();
    bad_key[KEY_W-1:KEY_W-8] = bad_key[KEY_W-1:KEY_W-8] + 1;
    h = request_header(0, 162, 1, 163, next + 1, OP_READ_REQ, bad_key, 0, 64);
    rogue_frame(1, h, 16, VC_REQ, EV_PROT_FAULT);
    h = request_header(0, 162, 1, 163, next + 2, OP_READ_REQ, wrong_pd.key(), 0, 64);
    rogue_frame(1, h, 16, VC_REQ, EV_PROT_FAULT);
    h = request_header(0, 162, 1, 163, next + 3, OP_READ_REQ, env.dst_region[1].key(), 0, 64);
    rogue_frame(1, h, 16, VC_REQ, EV_PROT_FAULT);
    h = request_header(0, 162, 1, 163, next + 4, OP_FETCH_ADD, env.read_region[1].key(), 64);
    rogue_frame(1, h, 32, VC_REQ, EV_PROT_FAULT);
    h = request_header(0, 162, 1, 163, next + 5, OP_READ_REQ, env.read_region[1].key(),
                       env.read_region[1].length - 100, 200);
    rogue_frame(1, h, 16, VC_REQ, EV_PROT_FAULT);
    h = request_header(0, 162, 1, 163, next + 6, OP_CMP_SWAP, env.atomic_region[1].key(),
                       env.atomic_region[1].length);
    rogue_frame(1, h, 32, VC_REQ, EV_PROT_FAULT);
    h = request_header(0, 162, 1, 163, next + 7, OP_FETCH_ADD, env.atomic_region[1].key(),
                       target + 4);
    rogue_frame(1, h, 32, VC_REQ, EV_PROT_FAULT);

    // Responses nobody asked for at node 0, connection 170, whose resp_epsn is 0
    h = response_header(1, 171, 0, 170, 24'd32, OP_READ_RESP, env.sink_region[0].key(), 0, 64,
                        24'd5);
    rogue_frame(0, h, 64, VC_RSP, EV_DROP_WINDOW);
    h = response_header(1, 171, 0, 170, 24'hFFFFF0, OP_READ_RESP, env.sink_region[0].key(), 0,
                        64, 24'd5);
    rogue_frame(0, h, 64, VC_RSP, EV_DROP_DUP);
    h = response_header(1, 171, 0, 170, 24'd0, OP_READ_RESP, env.sink_region[0].key(), 0, 64,
                        24'd5);
    h.src_conn = 16'd172;
    rogue_frame(0, h, 64, VC_RSP, EV_DROP_SOURCE);
    h = response_header(1, 171, 0, 170, 24'd0, OP_READ_RESP, env.sink_region[0].key(), 0, 64,
                        24'd5);
    h.dst_conn = 16'hFFF3;
    rogue_frame(0, h, 64, VC_RSP, EV_DROP_CONN);
    h = response_header(1, 171, 0, 170, 24'd0, OP_READ_RESP, env.sink_region[0].key(), 0, 4112,
                        24'd5);
    rogue_frame(0, h, 4112, VC_RSP, EV_DROP_FIELD);
    h = response_header(1, 171, 0, 170, 24'd0, OP_ATOMIC_RESP, env.sink_region[0].key(), 0, 8,
                        24'd5);
    rogue_frame(0, h, 8, VC_REQ, EV_DROP_FIELD);

    // In the window, and failing the local check, so nothing is placed and no NAK is sent
    h = response_header(1, 171, 0, 170, 24'd0, OP_READ_RESP, no_write.key(), 0, 64, 24'd5);
    rogue_frame(0, h, 64, VC_RSP, EV_PROT_FAULT);
    bad_key = env.sink_region[0].key();
    bad_key[KEY_W-1:KEY_W-8] = bad_key[KEY_W-1:KEY_W-8] + 1;
    h = response_header(1, 171, 0, 170, 24'd1, OP_READ_RESP, bad_key, 0, 64, 24'd6);
    rogue_frame(0, h, 64, VC_RSP, EV_PROT_FAULT);
    h = response_header(1, 171, 0, 170, 24'd2, OP_READ_RESP, env.sink_region[0].key(),
                        env.sink_region[0].length - 32, 64, 24'd7);
    rogue_frame(0, h, 64, VC_RSP, EV_PROT_FAULT);
    h = response_header(1, 171, 0, 170, 24'd3, OP_ATOMIC_RESP, no_write.key(), 64, 8, 24'd8);
    rogue_frame(0, h, 8, VC_RSP, EV_PROT_FAULT);

    // The rogue's pair still works: a read and another add, which must see only the first
    while (!honest_done) env.cycles(16);
    env.post_read(0, 162, $urandom_range(9000, 1));
    env.post_atomic(0, 162, WQE_FETCH_ADD, target, {$urandom, $urandom});
    adds.push_back(last_msg());
    env.wait_done(1000000);
    env.cycles(3000);

    sum = init;
    foreach (adds[i]) begin
      if (adds[i].seen_status != CQE_OK)
        sb.error($sformatf("honest fetch-add %0d completed with status %0d", i, adds[i].seen_status));
      if (result_of(adds[i]) != sum)
        sb.error($sformatf("honest fetch-add %0d returned %h, expected %h", i, result_of(adds[i]),
                           sum));
      sum += adds[i].compare_add;
    end
    expect_target(1, target, sum);

    for (int n = 0; n < 2; n++) begin
      foreach (events[i]) begin
        read_stat(n, events[i], value);
        if (value - at_start[n][events[i]] != 32'(rogue_expected[n][events[i]]))
          sb.error($sformatf("node %0d: STAT %s went up by %0d, expected %0d", n, events[i].name(),
                             value - at_start[n][events[i]], rogue_expected[n][events[i]]));
      end
    end
    if (fabric.nak_reason_from[1][NAK_ACCESS] - access_naks[1] != rogue_expected[1][EV_PROT_FAULT])
      sb.error($sformatf("node 1 sent %0d access NAKs, expected %0d",
                         fabric.nak_reason_from[1][NAK_ACCESS] - access_naks[1],
                         rogue_expected[1][EV_PROT_FAULT]));
    if (fabric.nak_reason_from[0][NAK_ACCESS] != access_naks[0])
      sb.error($sformatf("node 0 sent %0d access NAKs for responses, expected none",
                         fabric.nak_reason_from[0][NAK_ACCESS] - access_naks[0]));
  endtask

  // Refusals on one connection close together, each of which must bring its own access NAK:
  // read requests with a wrong key at node 1's responder, then sends to a ring that was never
  // enabled. Frames alternate between links 1 and 3, so every refusal after the first falls due
  // while its connection still holds the NAK of an earlier one.
  task automatic test_refusal_naks();
    localparam int unsigned BURST = 6;
    qh_conn_state responder;
    qh_conn_state receiver;
    qh_hdr_t h;
    bit [KEY_W-1:0] bad_key;
    bit [31:0] faults_before;
    bit [31:0] faults_after;
    int naks_before;
    int naks;
    int link;

    start_reads(12);
    check_stats = 0;
    env.connect(0, 162, 1, 163, 0, 0);
    env.connect(0, 62, 1, 63, 0, 2);
    env.cycles(2000);
    read_stat(1, EV_PROT_FAULT, faults_before);
    naks_before = fabric.nak_reason_from[1][NAK_ACCESS];
    link = 1;

    // Reads with a wrong key, refused by the remote checks
    responder = model.nodes[1].conns[163];
    bad_key = env.read_region[1].key();
    bad_key[KEY_W-1:KEY_W-8] = bad_key[KEY_W-1:KEY_W-8] + 1;
    for (int k = 1; k <= BURST; k++) begin
      h = request_header(0, 162, 1, 163, responder.epsn0 + PSN_W'(k), OP_READ_REQ, bad_key, 0, 64);
      h.path = PATH_W'(link);
      send_frame(1, link, h, 16);
      link = link == 1 ? 3 : 1;
    end
    env.cycles(3000);
    naks = fabric.nak_reason_from[1][NAK_ACCESS] - naks_before;
    if (naks != BURST)
      sb.error($sformatf("node 1 sent %0d access NAKs for %0d refused reads", naks, BURST));

    // Sends to ring 0, which was never enabled, refused at placement
    receiver = model.nodes[1].conns[63];
    for (int k = 1; k <= BURST; k++) begin
      h = write_header(0, 62, 1, 63, receiver.epsn0 + PSN_W'(k), 48, '0, 0);
      h.opcode = OP_SEND;
      h.aux = 32'h5E4D0000 + k;
      h.path = PATH_W'(link);
      send_frame(1, link, h, 48);
      link = link == 1 ? 3 : 1;
    end
    env.cycles(3000);
    naks = fabric.nak_reason_from[1][NAK_ACCESS] - naks_before - BURST;
    if (naks != BURST)
      sb.error($sformatf("node 1 sent %0d access NAKs for %0d refused sends", naks, BURST));

    read_stat(1, EV_PROT_FAULT, faults_after);
    if (faults_after - faults_before != 2 * BURST)
      sb.error($sformatf("node 1: STAT PROT_FAULT went up by %0d, expected %0d",
                         faults_after - faults_before, 2 * BURST));
  endtask
