  // Read and atomic packets on the wire against the Packets table, between two instances

  typedef struct {
    bit [7:0] opcode;
    int length;
    bit [KEY_W-1:0] lkey;
    bit [KEY_W-1:0] rkey;
    longint unsigned loffset;
    longint unsigned roffset;
    bit [63:0] compare_add;
    bit [63:0] swap;
    bit fence;
  } tx_req_t;

  // Operand bytes of the request, from the Packets table
  function automatic void tx_req_payload(tx_req_t r, output bit [7:0] bytes[32], output int len);
    foreach (bytes[b]) bytes[b] = 8'h00;
    if (r.opcode == WQE_READ) begin
      len = 16;
      for (int b = 0; b < 4; b++) bytes[b] = r.lkey[b*8+:8];
      for (int b = 0; b < 6; b++) bytes[8+b] = r.loffset[b*8+:8];
    end else begin
      len = 32;
      for (int b = 0; b < 8; b++) bytes[b] = r.compare_add[b*8+:8];
      if (r.opcode == WQE_CMP_SWAP) for (int b = 0; b < 8; b++) bytes[8+b] = r.swap[b*8+:8];
      for (int b = 0; b < 4; b++) bytes[16+b] = r.lkey[b*8+:8];
      for (int b = 0; b < 6; b++) bytes[24+b] = r.loffset[b*8+:8];
    end
  endfunction

  function automatic void tx_req_check(qh_frame f, tx_req_t r, int peer_conn);
    qh_hdr_t hdr;
    bit [7:0] bytes[32];
    int len;
    hdr = qh_hdr_t'({f.flit[1], f.flit[0]});
    tx_req_payload(r, bytes, len);
    if (hdr.opcode != r.opcode || !hdr.flags.first || !hdr.flags.last || hdr.flags.nak ||
        int'(hdr.len) != len || int'(hdr.dst_conn) != peer_conn || f.vc != VC_REQ)
      sb.error($sformatf("request psn %h: opcode %h flags %b len %0d conn %0d vc %0d, expected opcode %h len %0d conn %0d on VC 0",
                         hdr.psn, hdr.opcode, hdr.flags, hdr.len, hdr.dst_conn, f.vc, r.opcode,
                         len, peer_conn));
    if (hdr.aux != ((r.opcode == WQE_READ) ? 32'(r.length) : 32'h0) || hdr.rkey != r.rkey ||
        hdr.roffset != ROFF_W'(r.roffset))
      sb.error($sformatf("request psn %h: aux %h rkey %h roffset %h, expected %h %h %h", hdr.psn,
                         hdr.aux, hdr.rkey, hdr.roffset,
                         (r.opcode == WQE_READ) ? 32'(r.length) : 32'h0, r.rkey,
                         ROFF_W'(r.roffset)));
    for (int b = 0; b < len; b++) begin
      bit [7:0] seen;
      seen = f.flit[HDR_FLITS+b/FLIT_BYTES][(b%FLIT_BYTES)*8+:8];
      if (seen != bytes[b]) begin
        sb.error($sformatf("request psn %h: payload byte %0d is %h, expected %h", hdr.psn, b, seen,
                           bytes[b]));
        break;
      end
    end
  endfunction

  // A read or atomic posted through the model, with the operands it was given
  task automatic tx_req_issue(int n, int conn, bit [7:0] opcode, int length, bit fence,
                              ref tx_req_t reqs[$]);
    tx_req_t r;
    qh_conn_state c;
    c = model.nodes[n].conns[conn];
    r.opcode = opcode;
    r.fence = fence;
    r.lkey = env.sink_region[n].key();
    r.compare_add = {$urandom, $urandom};
    r.swap = {$urandom, $urandom};
    if (opcode == WQE_READ) begin
      r.length = length;
      r.rkey = env.read_region[c.peer_node].key();
      r.roffset = $urandom_range(int'(env.read_region[c.peer_node].length) - length - 128, 0);
      r.loffset = env.alloc_sink(n, length);
    end else begin
      bit [63:0] value;
      value = {$urandom, $urandom};
      if (opcode == WQE_CMP_SWAP && $urandom_range(1, 0)) r.compare_add = value;
      r.length = 8;
      r.rkey = env.atomic_region[c.peer_node].key();
      r.roffset = env.alloc_target(c.peer_node, value);
      r.loffset = env.alloc_sink(n, 8);
    end
    reqs.push_back(r);
    env.post(n, conn, opcode, r.length, r.loffset, r.roffset, r.lkey, r.rkey, 1, -1,
             r.compare_add, r.swap, fence);
  endtask

  // Written from inside forks, where the simulator takes task locals as read only
  int tx_originals[int];
  int tx_resends[int];
  longint unsigned answered[int];
  longint unsigned fence_sent[int];

  function automatic void tx_count(bit retrans, int index);
    if (retrans) tx_resends[index] = tx_resends.exists(index) ? tx_resends[index] + 1 : 1;
    else tx_originals[index] = tx_originals.exists(index) ? tx_originals[index] + 1 : 1;
  endfunction

  function automatic void note_answered(int psn, longint unsigned at);
    answered[psn] = at;
  endfunction

  function automatic void note_fence_sent(int psn, longint unsigned at);
    fence_sent[psn] = at;
  endfunction

  // Requests of node 0, the first of them lost once, so that its resend is checked as well
  task automatic test_tx_requests();
    tx_req_t reqs[$];
    bit [PSN_W-1:0] psn0;
    bit [7:0] ops[4] = '{WQE_READ, WQE_FETCH_ADD, WQE_CMP_SWAP, WQE_READ};
    bit stop;

    start_reads(12);
    check_rx_stats = 0;
    check_stats = 0;
    psn0 = 24'hFF_FFFE;
    env.connect_at(0, 31, 1, 901, psn0, 24'h10, 0, 1);
    env.connect(0, 32, 1, 902, 0, 2);
    fabric.keep_frames = 1;
    tx_originals.delete();
    tx_resends.delete();
    void'(data_rule(FAULT_DROP, 0, 31, psn0));

    // A long read across pages, both atomics, a fenced compare-swap and a short read, each twice
    // so that the PSNs wrap in the middle
    for (int round = 0; round < 2; round++)
      foreach (ops[i])
        tx_req_issue(0, 31, ops[i], (i == 0) ? $urandom_range(20000, 4097) :
                     $urandom_range(4096, 0), ops[i] == WQE_CMP_SWAP, reqs);
    tx_req_issue(0, 31, WQE_READ, 0, 0, reqs);

    // One byte too long is invalid and never sent
    env.post(0, 32, WQE_READ, 16_777_216, 0, 0, env.sink_region[0].key(),
             env.read_region[1].key());

    fork
      env.wait_done(400000);
      while (!stop) begin
        env.cycles(16);
        while (fabric.kept.size() != 0) begin
          qh_frame f;
          qh_hdr_t hdr;
          int index;
          f = fabric.kept.pop_front();
          hdr = qh_hdr_t'({f.flit[1], f.flit[0]});
          if (f.src != 0 || f.vc != VC_REQ) continue;
          if (int'(hdr.src_conn) == 32)
            sb.error($sformatf("invalid read went out with opcode %h psn %h", hdr.opcode, hdr.psn));
          if (int'(hdr.src_conn) != 31) continue;
          index = int'(PSN_W'(hdr.psn - psn0));
          if (index >= reqs.size()) begin
            sb.error($sformatf("request with psn %h, beyond the %0d posted", hdr.psn, reqs.size()));
            continue;
          end
          tx_req_check(f, reqs[index], 901);
          tx_count(hdr.flags.retrans, index);
        end
      end
    join_any
    stop = 1;
    env.cycles(32);
    fabric.keep_frames = 0;

    foreach (reqs[i]) begin
      if (!tx_originals.exists(i) || tx_originals[i] != 1)
        sb.error($sformatf("request %0d (opcode %h) sent %0d times without retrans", i,
                           reqs[i].opcode, tx_originals.exists(i) ? tx_originals[i] : 0));
    end
    $display("tx_requests: %0d requests, the first resent %0d times", reqs.size(),
             tx_resends.exists(0) ? tx_resends[0] : 0);
    if (!tx_resends.exists(0)) sb.error("the lost request was never resent");
    if (model.msgs[model.msgs.size()-1].seen_status != CQE_INVALID)
      sb.error($sformatf("overlong read completed with status %0d, expected %0d",
                         model.msgs[model.msgs.size()-1].seen_status, CQE_INVALID));
  endtask

  // Responses of node 0 to reads and atomics of node 1, checked against the Packets table. Node 0
  // sends 1 KB packets, one response packet is lost once, and two more connections carry reads
  // that node 0 refuses with access NAKs (a wrong key and a region without the read right).
  task automatic tx_rsp_check(qh_frame f, qh_msg m, bit [PSN_W-1:0] req_psn, ref int packets);
    qh_hdr_t hdr;
    int payload;
    int count;
    longint unsigned k;
    int len;
    qh_node_state s;
    hdr = qh_hdr_t'({f.flit[1], f.flit[0]});
    s = model.nodes[0];
    payload = 1 << s.max_payload_log2;
    count = (m.length == 0) ? 1 : (m.length + payload - 1) / payload;
    k = (hdr.roffset - ROFF_W'(m.loffset)) / payload;
    if (hdr.flags.nak || f.vc != VC_RSP || hdr.src_conn != CONN_W'(m.peer_conn) ||
        hdr.dst_conn != CONN_W'(m.conn) || hdr.rkey != m.lkey ||
        hdr.aux != {8'h00, req_psn}) begin
      sb.error($sformatf("response psn %h: flags %b vc %0d conn %0d->%0d rkey %h aux %h, expected conn %0d->%0d rkey %h aux %h on VC 1",
                         hdr.psn, hdr.flags, f.vc, hdr.src_conn, hdr.dst_conn, hdr.rkey, hdr.aux,
                         m.peer_conn, m.conn, m.lkey, {8'h00, req_psn}));
      return;
    end
    if (m.opcode != WQE_READ) begin
      if (hdr.opcode != OP_ATOMIC_RESP || hdr.len != 13'd8 || !hdr.flags.first ||
          !hdr.flags.last || hdr.roffset != ROFF_W'(m.loffset))
        sb.error($sformatf("atomic response psn %h: opcode %h flags %b len %0d roffset %h",
                           hdr.psn, hdr.opcode, hdr.flags, hdr.len, hdr.roffset));
      if (!hdr.flags.retrans) packets++;
      return;
    end
    len = (m.length - int'(k) * payload < payload) ? m.length - int'(k) * payload : payload;
    if (hdr.opcode != OP_READ_RESP || hdr.roffset < ROFF_W'(m.loffset) ||
        (hdr.roffset - ROFF_W'(m.loffset)) % payload != 0 || int'(k) >= count ||
        hdr.flags.first != (k == 0) || hdr.flags.last != (int'(k) == count - 1) ||
        int'(hdr.len) != len) begin
      sb.error($sformatf("read response psn %h: opcode %h flags %b len %0d roffset %h, for a read of %0d bytes into %h",
                         hdr.psn, hdr.opcode, hdr.flags, hdr.len, hdr.roffset, m.length,
                         m.loffset));
      return;
    end
    for (int b = 0; b < len; b++) begin
      bit [7:0] expected;
      bit [7:0] seen;
      expected = s.mem.read_byte(model.translate(s, m.rkey, m.roffset + k * payload + b));
      seen = f.flit[HDR_FLITS+b/FLIT_BYTES][(b%FLIT_BYTES)*8+:8];
      if (seen != expected) begin
        sb.error($sformatf("read response psn %h: payload byte %0d is %h, expected %h", hdr.psn,
                           b, seen, expected));
        break;
      end
    end
    if (!hdr.flags.retrans) packets++;
  endtask

  task automatic test_tx_responses();
    tx_req_t reqs[$];
    qh_msg msgs[$];
    bit [PSN_W-1:0] psn0;
    qh_region plain;
    qh_fault_rule lost;
    int packets;
    int expected_packets;
    int resent;
    bit stop;
    bit [7:0] ops[5] = '{WQE_READ, WQE_FETCH_ADD, WQE_READ, WQE_CMP_SWAP, WQE_READ};

    start_reads(10);
    check_rx_stats = 0;
    check_stats = 0;
    plain = env.add_region(0, 65536, ACC_LOCAL_READ);
    psn0 = PSN_W'($urandom);
    env.connect_at(1, 901, 0, 31, psn0, PSN_W'($urandom), 1, 0);
    env.connect(1, 903, 0, 33, 0, 1);
    env.connect(1, 904, 0, 34, 0, 2);
    fabric.keep_frames = 1;
    lost = qh_tb_pkg::fabric.add_rule(FAULT_DROP);
    lost.kind = FRAME_DATA;
    lost.node = 0;
    lost.opcode = OP_READ_RESP;
    lost.retrans = 0;
    lost.skip = 2;

    // Within a page and across pages, zero bytes, and results of both atomics
    for (int round = 0; round < 3; round++)
      foreach (ops[i]) begin
        int length;
        length = (i == 0) ? $urandom_range(9000, 3000) : (i == 2 && round == 0) ? 0 :
            $urandom_range(1024, 1);
        tx_req_issue(1, 901, ops[i], length, 0, reqs);
        msgs.push_back(last_msg());
        env.cycles($urandom_range(200, 0));
      end
    foreach (msgs[i])
      expected_packets += (msgs[i].opcode != WQE_READ || msgs[i].length == 0) ? 1 :
          (msgs[i].length + 1023) / 1024;

    // Remote faults, answered with access NAKs and no response packet
    begin
      bit [KEY_W-1:0] bad_key;
      bad_key = env.read_region[0].key();
      bad_key[KEY_W-1:REGION_IDX_W] += 1;
      env.post(1, 903, WQE_READ, 100, env.alloc_sink(1, 100), 0, env.sink_region[1].key(), bad_key);
      env.post(1, 904, WQE_READ, 100, env.alloc_sink(1, 100), 0, env.sink_region[1].key(),
               plain.key());
    end

    fork
      env.wait_done(600000);
      while (!stop) begin
        env.cycles(16);
        while (fabric.kept.size() != 0) begin
          qh_frame f;
          qh_hdr_t hdr;
          int index;
          f = fabric.kept.pop_front();
          hdr = qh_hdr_t'({f.flit[1], f.flit[0]});
          if (f.src != 0 || !(hdr.opcode inside {OP_READ_RESP, OP_ATOMIC_RESP})) continue;
          if (int'(hdr.src_conn) != 31) begin
            sb.error($sformatf("response frame from conn %0d, whose requests were refused",
                               hdr.src_conn));
            continue;
          end
          index = int'(PSN_W'(hdr.aux[PSN_W-1:0] - psn0));
          if (index >= msgs.size()) begin
            sb.error($sformatf("response names request psn %h, which node 1 never sent",
                               hdr.aux[PSN_W-1:0]));
            continue;
          end
          if (hdr.flags.retrans) resent++;
          tx_rsp_check(f, msgs[index], hdr.aux[PSN_W-1:0], packets);
        end
      end
    join_any
    stop = 1;
    env.cycles(32);
    fabric.keep_frames = 0;
    $display("tx_responses: %0d response packets for %0d expected, %0d resent", packets,
             expected_packets, resent);
    if (packets != expected_packets)
      sb.error($sformatf("%0d response packets sent once, expected %0d", packets,
                         expected_packets));
    if (lost.hits != 1 || resent == 0) sb.error("the lost response packet was never resent");
  endtask

  // Fenced WQEs behind reads and atomics, with more reads than the message table takes. A fenced
  // WQE may not start before the last response of every earlier read or atomic of its connection
  // has left the responder.
  task automatic test_tx_fence_path();
    int a[$];
    int b[$];
    int fenced;
    qh_msg fence_msgs[$];
    tx_req_t reqs[$];
    bit stop;
    start_reads(10);
    check_stats = 0;
    pairs(3, a, b);
    add_ring(1, 0, 8, 6, 1, 256);
    set_rring(1, b[0], 0);
    fabric.keep_frames = 1;
    fork
      begin
        fork
          streams(a[1:2], b[1:2], 10, 400, 8000);
          for (int round = 0; round < 6; round++) begin
            // Eight reads and atomics, two more than the table holds, then a fenced WQE
            for (int i = 0; i < 8; i++)
              tx_req_issue(0, a[0], (i % 3 == 1) ? WQE_FETCH_ADD : WQE_READ,
                           $urandom_range(6000, 1), 0, reqs);
            case (round % 3)
              0: post_fenced(0, a[0], WQE_WRITE, $urandom_range(3000, 1));
              1: post_fenced(0, a[0], WQE_SEND, $urandom_range(64, 0));
              default: tx_req_issue(0, a[0], WQE_READ, 64, 1, reqs);
            endcase
            fence_msgs.push_back(model.nodes[0].conns[a[0]].pending[$]);
            for (int i = 0; i < 3; i++) env.post_std(0, a[0], $urandom_range(2000, 0));
            env.cycles($urandom_range(2000, 0));
          end
        join
        wait_sends(3000000);
      end
      while (!stop) begin
        env.cycles(4);
        while (fabric.kept.size() != 0) begin
          qh_frame f;
          qh_hdr_t hdr;
          f = fabric.kept.pop_front();
          hdr = qh_hdr_t'({f.flit[1], f.flit[0]});
          if (f.src == 1 && int'(hdr.src_conn) == b[0] &&
              hdr.opcode inside {OP_READ_RESP, OP_ATOMIC_RESP} && hdr.flags.last)
            note_answered(int'(hdr.aux[PSN_W-1:0]), f.due);
          if (f.src == 0 && int'(hdr.src_conn) == a[0] && !hdr.flags.retrans &&
              !fence_sent.exists(int'(hdr.psn)))
            note_fence_sent(int'(hdr.psn), f.due);
        end
      end
    join_any
    stop = 1;
    fabric.keep_frames = 0;

    // Every read and atomic posted before a fenced WQE was answered before the WQE's first packet
    foreach (fence_msgs[k]) begin
      bit [PSN_W-1:0] psn;
      qh_msg m;
      m = fence_msgs[k];
      psn = psn_of(m);
      if (!fence_sent.exists(int'(psn))) begin
        sb.error($sformatf("fenced wqe %0d never sent its first packet (psn %h)", m.wqe_index, psn));
        continue;
      end
      foreach (model.msgs[i]) begin
        qh_msg r;
        bit [PSN_W-1:0] rpsn;
        r = model.msgs[i];
        if (r.id >= m.id || r.src != 0 || r.conn != a[0] || !model.is_read_or_atomic(r.opcode))
          continue;
        rpsn = psn_of(r);
        if (!answered.exists(int'(rpsn)) || answered[int'(rpsn)] > fence_sent[int'(psn)]) begin
          sb.error($sformatf("fenced wqe %0d left at cycle %0d before read or atomic wqe %0d was answered (%s)",
                             m.wqe_index, fence_sent[int'(psn)], r.wqe_index,
                             answered.exists(int'(rpsn)) ?
                             $sformatf("at cycle %0d", answered[int'(rpsn)]) : "never"));
          break;
        end
      end
      fenced++;
    end
    $display("tx_fence_path: %0d fenced WQEs checked behind %0d reads and atomics", fenced,
             reqs.size());
  endtask

  task automatic post_fenced(int n, int conn, bit [7:0] opcode, int length);
    qh_conn_state c;
    longint unsigned loff;
    c = model.nodes[n].conns[conn];
    loff = $urandom_range(int'(env.src_region[n].length) - length - 128, 0);
    if (opcode == WQE_SEND)
      env.post(n, conn, opcode, length, loff, 0, env.src_region[n].key(), 0, 1, -1, '0, '0, 1);
    else
      env.post(n, conn, opcode, length, loff, env.alloc_dst(c.peer_node, length),
               env.src_region[n].key(), env.dst_region[c.peer_node].key(), 1, -1, '0, '0, 1);
  endtask

  // First PSN of a message, counted over the messages before it on its connection
  function automatic bit [PSN_W-1:0] psn_of(qh_msg m);
    bit [PSN_W-1:0] psn;
    int payload;
    psn = model.nodes[m.src].conns[m.conn].psn0;
    payload = 1 << model.nodes[m.src].max_payload_log2;
    foreach (model.msgs[i]) begin
      qh_msg p;
      p = model.msgs[i];
      if (p.id >= m.id) break;
      if (p.src != m.src || p.conn != m.conn) continue;
      if (model.is_read_or_atomic(p.opcode)) psn += 1;
      else psn += PSN_W'(p.length == 0 ? 1 : (p.length + payload - 1) / payload);
    end
    return psn;
  endfunction
