  // Read and atomic request packets as node 0 sends them, checked against the Packets table.
  // The peer drops every such frame, so the requester's timer resends the oldest of them, and the
  // resend must carry the same packet. The completion queue is unknown to the scoreboard.
  localparam int ReqScq = 11;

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

  function automatic tx_req_t tx_req_random(bit [7:0] opcode, int length, bit fence);
    tx_req_t r;
    r.opcode = opcode;
    r.length = length;
    r.lkey = $urandom;
    r.rkey = $urandom;
    r.loffset = {16'h0, 16'($urandom), 32'($urandom)};
    r.roffset = {16'h0, 16'($urandom), 32'($urandom)};
    r.compare_add = {$urandom, $urandom};
    r.swap = {$urandom, $urandom};
    r.fence = fence;
    return r;
  endfunction

  task automatic tx_req_post(int n, qh_conn_state c, tx_req_t r);
    qh_wqe_t w;
    w = '0;
    w.opcode = r.opcode;
    w.flags_reserved[0] = r.fence;
    w.length = MSG_LEN_W'(r.length);
    w.lkey = r.lkey;
    w.rkey = r.rkey;
    w.loffset = r.loffset;
    w.roffset = r.roffset;
    w.compare_add = r.compare_add;
    w.swap = r.swap;
    w.wr_id = {$urandom, $urandom};
    model.nodes[n].mem.write_vec(c.sq_base + longint'(c.posted % (1 << c.sq_log2)) * 64,
                                 1024'(w), 64);
    c.posted++;
    env.doorbell(n, c, env.epoch);
  endtask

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

  task automatic test_tx_requests();
    qh_conn_state a;
    qh_conn_state bad;
    tx_req_t reqs[$];
    bit [PSN_W-1:0] psn0;
    int originals[int];
    int resends[int];
    int found;
    qh_cqe_t e;

    start(12);
    check_rx_stats = 0;
    check_stats = 0;
    for (int n = 0; n < 2; n++) send_dbg_cq(n, ReqScq);
    psn0 = 24'hFF_FFFE;
    a = env.add_conn(0, 31, 1, 901, psn0, 24'h10, ReqScq, 0, 1);
    void'(env.add_conn(1, 901, 0, 31, 24'h10, psn0, ReqScq, 0, 1));
    bad = env.add_conn(0, 32, 1, 902, 24'h100, 24'h20, ReqScq, 0, 2);
    void'(env.add_conn(1, 902, 0, 32, 24'h20, 24'h100, ReqScq, 0, 2));
    env.invalidate(0, 31);
    env.invalidate(1, 901);
    env.invalidate(0, 32);
    env.invalidate(1, 902);
    fabric.keep_frames = 1;

    // The longest valid read, both atomics, a fenced compare-swap and a short read
    reqs.push_back(tx_req_random(WQE_READ, 16_777_215, 0));
    reqs.push_back(tx_req_random(WQE_FETCH_ADD, $urandom, 0));
    reqs.push_back(tx_req_random(WQE_CMP_SWAP, 0, 1));
    reqs.push_back(tx_req_random(WQE_READ, $urandom_range(4096, 0), 0));
    foreach (reqs[i]) tx_req_post(0, a, reqs[i]);

    // One byte too long: invalid, status 6
    tx_req_post(0, bad, tx_req_random(WQE_READ, 16_777_216, 0));

    // The timer resends the oldest request once the peer has dropped them all
    for (int t = 0; t < 30000; t += 64) begin
      env.cycles(64);
      while (fabric.kept.size() != 0) begin
        qh_frame f;
        qh_hdr_t hdr;
        int index;
        f = fabric.kept.pop_front();
        hdr = qh_hdr_t'({f.flit[1], f.flit[0]});
        if (f.src != 0) continue;
        if (int'(hdr.src_conn) == 32)
          sb.error($sformatf("invalid read went out with opcode %h psn %h", hdr.opcode, hdr.psn));
        if (int'(hdr.src_conn) != 31) continue;
        index = int'(PSN_W'(hdr.psn - psn0));
        if (index >= reqs.size()) begin
          sb.error($sformatf("request with psn %h, beyond the %0d posted", hdr.psn, reqs.size()));
          continue;
        end
        tx_req_check(f, reqs[index], 901);
        if (hdr.flags.retrans) resends[index]++;
        else originals[index]++;
      end
    end

    foreach (reqs[i]) begin
      if (!originals.exists(i) || originals[i] != 1)
        sb.error($sformatf("request %0d (opcode %h) sent %0d times without retrans", i,
                           reqs[i].opcode, originals.exists(i) ? originals[i] : 0));
      $display("tx_requests: request %0d opcode %h, %0d resends", i, reqs[i].opcode,
               resends.exists(i) ? resends[i] : 0);
    end
    if (!resends.exists(0)) sb.error("the oldest request was never resent");

    found = 0;
    for (int k = 0; k < send_dbg_count(0, ReqScq); k++) begin
      e = send_dbg_entry(0, ReqScq, k);
      if (e.conn != CONN_W'(32)) continue;
      found++;
      if (e.status != CQE_INVALID || e.opcode != WQE_READ)
        sb.error($sformatf("overlong read: opcode %h status %0d, expected status %0d", e.opcode,
                           e.status, CQE_INVALID));
    end
    if (found != 1) sb.error($sformatf("%0d completions for the overlong read", found));
    fabric.keep_frames = 0;
  endtask

  // Response packet jobs forced onto qh_tx of node 0, as qh_resp would hand them over, checked
  // against the Packets table. The peer drops the responses, which only the frames show.
  typedef struct {
    qh_rsp_job_t job;
    bit fails;
  } tx_rsp_t;

  function automatic void tx_rsp_check(qh_frame f, tx_rsp_t r, qh_region src);
    qh_hdr_t hdr;
    bit error;
    int len;
    hdr = qh_hdr_t'({f.flit[1], f.flit[0]});
    error = r.job.error || r.fails;
    len = error ? 0 : int'(r.job.len);
    if (hdr.opcode != r.job.opcode || hdr.flags.first != r.job.first ||
        hdr.flags.last != r.job.last || hdr.flags.retrans != r.job.retrans ||
        hdr.flags.nak != error || int'(hdr.len) != len || f.vc != VC_RSP ||
        hdr.dst_conn != r.job.peer_conn || hdr.src_conn != r.job.conn)
      sb.error($sformatf("response psn %h: opcode %h flags %b len %0d vc %0d conn %0d->%0d, expected opcode %h len %0d nak %0d on VC 1",
                         hdr.psn, hdr.opcode, hdr.flags, hdr.len, f.vc, hdr.src_conn,
                         hdr.dst_conn, r.job.opcode, len, error));
    if (hdr.aux != {4'd0, error ? 4'd1 : 4'd0, r.job.req_psn} || hdr.rkey != r.job.lkey ||
        hdr.roffset != r.job.loffset)
      sb.error($sformatf("response psn %h: aux %h rkey %h roffset %h, expected %h %h %h", hdr.psn,
                         hdr.aux, hdr.rkey, hdr.roffset,
                         {4'd0, error ? 4'd1 : 4'd0, r.job.req_psn}, r.job.lkey, r.job.loffset));
    for (int b = 0; b < len; b++) begin
      bit [7:0] seen;
      bit [7:0] expected;
      seen = f.flit[HDR_FLITS+b/FLIT_BYTES][(b%FLIT_BYTES)*8+:8];
      if (r.job.opcode == OP_ATOMIC_RESP) expected = r.job.result[b*8+:8];
      else
        expected = model.nodes[0].mem.read_byte(
            model.translate(model.nodes[0], src.key(), r.job.src_offset + longint'(b)));
      if (seen != expected) begin
        sb.error($sformatf("response psn %h: payload byte %0d is %h, expected %h", hdr.psn, b,
                           seen, expected));
        break;
      end
    end
  endfunction

  task automatic test_tx_responses();
    qh_region src;
    qh_region plain;
    tx_rsp_t rsps[$];
    qh_rsp_job_t base;
    int seen[int];
    int ended[int];
    int idx;

    start(12);
    check_rx_stats = 0;
    check_stats = 0;
    src = env.add_region(0, 65536, ACC_REMOTE_READ);
    env.fill_random(0, src);
    plain = env.add_region(0, 65536, ACC_LOCAL_READ);

    // A write caches the connection, whose entry the jobs then name
    env.connect(0, 41, 1, 941, 0, 1);
    env.post_std(0, 41, 3000);
    env.cycles(20000);
    if (!qh_tb_rsp_pkg::idx_of[0].exists(41)) begin
      sb.error("connection 41 handed qh_tx no work item");
      return;
    end
    idx = qh_tb_rsp_pkg::idx_of[0][41];
    fabric.keep_frames = 1;

    base = '0;
    base.idx = CTX_IDX_W'(idx);
    base.conn = 16'd41;
    base.peer_node = NODE_W'(node_id_of(1));
    base.peer_conn = 16'd941;
    base.path = 2'd1;
    base.pd = env.pd[0];
    base.opcode = OP_READ_RESP;
    base.src_key = src.key();
    base.first = 1'b1;
    base.last = 1'b1;

    // Reads within a page and across pages, a resend, a zero-length packet, an atomic result,
    // an error job, a bad key and a region without the remote-read right
    for (int i = 0; i < 8; i++) begin
      tx_rsp_t r;
      r.job = base;
      r.fails = 0;
      r.job.entry = RSP_ENTRY_W'(i + 1);
      r.job.psn = PSN_W'(24'h30 + i);
      r.job.req_psn = PSN_W'($urandom);
      r.job.lkey = $urandom;
      r.job.loffset = {16'h0, 16'($urandom), 32'($urandom)};
      r.job.src_offset = ROFF_W'($urandom_range(65536 - 4096, 0));
      r.job.len = PLEN_W'($urandom_range(4096, 1));
      case (i)
        1: begin
          r.job.len = 13'd4096;
          r.job.first = 1'b0;
          r.job.retrans = 1'b1;
        end
        2: r.job.len = '0;
        3: begin
          r.job.opcode = OP_ATOMIC_RESP;
          r.job.len = 13'd8;
          r.job.result = {$urandom, $urandom};
        end
        4: r.job.error = 1'b1;
        5: begin
          r.job.src_key = src.key() ^ {KEY_TAG_W'(1), REGION_IDX_W'(0)};
          r.fails = 1;
        end
        6: begin
          r.job.src_key = plain.key();
          r.fails = 1;
        end
        7: r.job.last = 1'b0;
        default: ;
      endcase
      rsps.push_back(r);
      qh_tb_rsp_pkg::jobs[0].push_back(r.job);
    end
    qh_tb_rsp_pkg::enable = 1;

    for (int t = 0; t < 20000 && qh_tb_rsp_pkg::ends.size() < rsps.size(); t += 64) env.cycles(64);
    env.cycles(500);

    while (fabric.kept.size() != 0) begin
      qh_frame f;
      qh_hdr_t hdr;
      int index;
      f = fabric.kept.pop_front();
      hdr = qh_hdr_t'({f.flit[1], f.flit[0]});
      if (f.src != 0 || f.vc != VC_RSP) continue;
      index = int'(hdr.psn) - 'h30;
      if (index < 0 || index >= rsps.size()) begin
        sb.error($sformatf("response frame with psn %h, which no job named", hdr.psn));
        continue;
      end
      tx_rsp_check(f, rsps[index], src);
      seen[index] = seen.exists(index) ? seen[index] + 1 : 1;
    end
    foreach (qh_tb_rsp_pkg::ends[k]) begin
      qh_tb_rsp_pkg::qh_rsp_end_t e;
      int index;
      e = qh_tb_rsp_pkg::ends[k];
      index = int'(e.entry) - 1;
      if (e.node != 0 || index < 0 || index >= rsps.size()) begin
        sb.error($sformatf("end report from node %0d for entry %0d", e.node, e.entry));
        continue;
      end
      ended[index] = ended.exists(index) ? ended[index] + 1 : 1;
      if (e.failed != rsps[index].fails)
        sb.error($sformatf("job %0d ended with failed %0d, expected %0d", index, e.failed,
                           rsps[index].fails));
    end
    foreach (rsps[i]) begin
      if (!seen.exists(i) || seen[i] != 1)
        sb.error($sformatf("job %0d: %0d frames", i, seen.exists(i) ? seen[i] : 0));
      if (!ended.exists(i) || ended[i] != 1)
        sb.error($sformatf("job %0d: %0d end reports", i, ended.exists(i) ? ended[i] : 0));
    end
    $display("tx_responses: %0d jobs taken, %0d frames, %0d end reports",
             qh_tb_rsp_pkg::taken[0], seen.size(), qh_tb_rsp_pkg::ends.size());
    fabric.keep_frames = 0;
    qh_tb_rsp_pkg::enable = 0;
  endtask

  // Every refused message start of node 0 is taken as a fence refusal, so each start refused for
  // a full message table goes through the fence buffer, and the writes behind it follow it there
  task automatic test_tx_fence_path();
    int a[$];
    int b[$];
    start(10);
    qh_tb_rsp_pkg::fence_refuse[0] = 1;
    pairs(4, a, b);
    streams(a, b, 40, 20, 2000);
    env.wait_done(3000000);
    $display("tx_fence_path: %0d work items moved into the fence buffer",
             qh_tb_rsp_pkg::fence_pushes[0]);
    if (qh_tb_rsp_pkg::fence_pushes[0] == 0) sb.error("no work item went through the fence buffer");
  endtask
