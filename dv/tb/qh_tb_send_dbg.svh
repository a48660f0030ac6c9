  // Sends from node 0 into one receive ring of node 1, checked against the free list and the
  // source bytes the test wrote. The completion queues used here are unknown to the scoreboard,
  // so the test reads their entries itself.
  localparam int SendRing = 5;
  localparam int SendScq = 9;
  localparam int SendRcq = 10;
  localparam int SendSizeLog2 = 3;
  localparam int SendSlotLog2 = 8;

  typedef struct {
    int length;
    longint unsigned loffset;
    bit [31:0] imm;
  } send_dbg_t;

  longint unsigned send_ring_base;
  int send_free_pi;
  int send_free_order[$];

  task automatic send_dbg_cq(int n, int q);
    longint unsigned base;
    bit [AXIL_AW-1:0] reg_base;
    base = CQ_RING_BASE + longint'(q) * 'h10_0000;
    model.nodes[n].mem.clear(base, 32 << 6);
    sb.allow(n, base, base + (32 << 6));
    reg_base = REG_CQ_BASE + AXIL_AW'(q * CQ_STRIDE);
    drv[n].write_ok(reg_base + CQ_BASE_LO_OFF, base[31:0]);
    drv[n].write_ok(reg_base + CQ_BASE_HI_OFF, base[63:32]);
    drv[n].write_ok(reg_base + CQ_SIZE_OFF, 6);
  endtask

  function automatic qh_cqe_t send_dbg_entry(int n, int q, int index);
    return qh_cqe_t'(model.nodes[n].mem.read_vec(CQ_RING_BASE + longint'(q) * 'h10_0000 +
                                                   longint'(index % 64) * 32, 32));
  endfunction

  // Entries written so far, found by their phase bit
  function automatic int send_dbg_count(int n, int q);
    for (int count = 0; count < 64; count++) begin
      qh_cqe_t e;
      e = send_dbg_entry(n, q, count);
      if (!e.phase) return count;
    end
    return 64;
  endfunction

  task automatic send_dbg_wait(int n, int q, int count, int limit);
    for (int i = 0; i < limit && send_dbg_count(n, q) < count; i += 64) env.cycles(64);
    if (send_dbg_count(n, q) < count)
      sb.error($sformatf("node %0d cq %0d: %0d entries, expected %0d", n, q,
                         send_dbg_count(n, q), count));
  endtask

  // Software hands slots back: entries at PI, then the new PI
  task automatic send_dbg_free(int slots[$]);
    foreach (slots[i]) begin
      longint unsigned entry;
      entry = send_ring_base + (longint'(1) << (SendSizeLog2 + SendSlotLog2)) +
          longint'(send_free_pi % (1 << SendSizeLog2)) * 2;
      model.nodes[1].mem.write_vec(entry, 1024'(slots[i]), 2);
      send_free_order.push_back(slots[i]);
      send_free_pi++;
    end
    drv[1].write_ok(REG_RRING_BASE + AXIL_AW'(SendRing * RRING_STRIDE) + RRING_PI_OFF,
                    32'(send_free_pi));
  endtask

  task automatic send_dbg_post(int n, qh_conn_state c, ref send_dbg_t sent[$], input int length);
    qh_wqe_t w;
    send_dbg_t s;
    s.length = length;
    s.loffset = $urandom_range(int'(env.src_region[n].length) - 8192, 0);
    s.imm = $urandom;
    w = '0;
    w.opcode = WQE_SEND;
    w.length = MSG_LEN_W'(length);
    w.lkey = env.src_region[n].key();
    w.loffset = s.loffset;
    w.imm = s.imm;
    model.nodes[n].mem.write_vec(c.sq_base + longint'(c.posted % (1 << c.sq_log2)) * 64,
                                 1024'(w), 64);
    c.posted++;
    env.doorbell(n, c, env.epoch);
    sent.push_back(s);
  endtask

  // Receive entry index of the send, its sender entry and the bytes of its slot
  task automatic send_dbg_check(qh_conn_state a, qh_conn_state b, send_dbg_t sent[$], int index,
                                ref int slot_used[int]);
    qh_cqe_t r;
    qh_cqe_t s;
    send_dbg_t m;
    int mismatches;
    m = sent[index];
    r = send_dbg_entry(1, SendRcq, index);
    s = send_dbg_entry(0, SendScq, index);
    if (s.opcode != WQE_SEND || s.status != CQE_OK || s.conn != CONN_W'(a.conn) ||
        s.wqe_index != WQE_IDX_W'(index))
      sb.error($sformatf("send %0d: sender entry opcode %h status %0d conn %0d wqe %0d", index,
                         s.opcode, s.status, s.conn, s.wqe_index));
    if (r.opcode != CQE_OP_RECV_SEND || r.status != CQE_OK || r.conn != CONN_W'(b.conn) ||
        r.length != 32'(m.length) || r.imm != m.imm || r.ring != RRING_W'(SendRing) ||
        r.src_node != NODE_W'(node_id_of(0)) || r.src_conn != CONN_W'(a.conn) || r.wr_id != 0)
      sb.error($sformatf("send %0d: receive entry opcode %h status %0d conn %0d length %0d imm %h ring %0d src %0d/%0d, expected length %0d imm %h",
                         index, r.opcode, r.status, r.conn, r.length, r.imm, r.ring, r.src_node,
                         r.src_conn, m.length, m.imm));
    if (slot_used.exists(int'(r.wqe_index)))
      sb.error($sformatf("send %0d: slot %0d given out twice", index, r.wqe_index));
    slot_used[int'(r.wqe_index)] = index;
    mismatches = 0;
    for (int k = 0; k < m.length; k++) begin
      bit [7:0] expected;
      bit [7:0] got;
      expected = model.nodes[0].mem.read_byte(
          model.translate(model.nodes[0], env.src_region[0].key(), m.loffset + k));
      got = model.nodes[1].mem.read_byte(send_ring_base +
                                         (longint'(r.wqe_index) << SendSlotLog2) + k);
      if (got != expected) mismatches++;
    end
    if (mismatches != 0)
      sb.error($sformatf("send %0d: %0d of %0d bytes in slot %0d differ", index, mismatches,
                         m.length, r.wqe_index));
    $display("send_dbg: send %0d of %0d bytes in slot %0d, %0d bytes differ", index, m.length,
             r.wqe_index, mismatches);
  endtask

  task automatic test_send_dbg();
    qh_conn_state a;
    qh_conn_state b;
    qh_conn_state fault_a;
    qh_conn_state fault_b;
    qh_ctx_rec_t rec;
    send_dbg_t sent[$];
    send_dbg_t faulty[$];
    int slot_used[int];
    int slots[$];
    bit [31:0] value;
    bit [31:0] full;
    bit [AXIL_AW-1:0] ring_regs;
    int receivers[2] = '{777, 778};
    int lengths[6] = '{0, 1, 255, 256, 17, 200};

    start(12);
    check_rx_stats = 0;
    for (int n = 0; n < 2; n++) begin
      send_dbg_cq(n, SendScq);
      send_dbg_cq(n, SendRcq);
    end

    // Two pairs whose receive side names the ring
    a = env.add_conn(0, 21, 1, 777, 24'h00_1000, 24'h77_0000, SendScq, 1);
    b = env.add_conn(1, 777, 0, 21, 24'h77_0000, 24'h00_1000, SendScq, 1);
    fault_a = env.add_conn(0, 22, 1, 778, 24'hFF_FFF0, 24'h10, SendScq, 0, 1);
    fault_b = env.add_conn(1, 778, 0, 22, 24'h10, 24'hFF_FFF0, SendScq, 0, 1);
    foreach (receivers[i]) begin
      longint unsigned addr;
      addr = CTX_BASE + longint'(receivers[i]) * CTX_REC_BYTES;
      rec = qh_ctx_rec_t'(model.nodes[1].mem.read_vec(addr, CTX_REC_BYTES));
      rec.ro.rring = RRING_W'(SendRing);
      model.nodes[1].mem.write_vec(addr, 1024'(rec), CTX_REC_BYTES);
    end
    env.invalidate(0, 21);
    env.invalidate(0, 22);
    env.invalidate(1, 777);
    env.invalidate(1, 778);

    // Ring of 8 slots of 256 bytes, free list handed over in shuffled order
    send_ring_base = env.alloc_page(1);
    model.nodes[1].mem.clear(send_ring_base, 4096);
    sb.allow(1, send_ring_base, send_ring_base + 4096);
    ring_regs = REG_RRING_BASE + AXIL_AW'(SendRing * RRING_STRIDE);
    expect_reg(1, ring_regs + RRING_CFG_OFF, 32'h600);
    drv[1].write_ok(ring_regs + RRING_BASE_LO_OFF, send_ring_base[31:0] | 32'hABC);
    drv[1].write_ok(ring_regs + RRING_BASE_HI_OFF, send_ring_base[63:32]);
    drv[1].write_ok(ring_regs + RRING_CFG_OFF,
                    32'h8000_0000 | (SendRcq << 16) | (SendSlotLog2 << 8) | SendSizeLog2);
    expect_reg(1, ring_regs + RRING_BASE_LO_OFF, send_ring_base[31:0]);
    expect_reg(1, ring_regs + RRING_CFG_OFF,
               32'h8000_0000 | (SendRcq << 16) | (SendSlotLog2 << 8) | SendSizeLog2);
    slots = '{3, 6, 0, 7, 1, 5, 2, 4};
    send_dbg_free(slots);
    expect_reg(1, ring_regs + RRING_PI_OFF, 8);
    expect_reg(1, ring_regs + RRING_CI_OFF, 0);
    env.cycles(500);

    // Six sends into eight free slots
    foreach (lengths[i]) send_dbg_post(0, a, sent, lengths[i]);
    send_dbg_wait(1, SendRcq, 6, 40000);
    send_dbg_wait(0, SendScq, 6, 40000);
    for (int i = 0; i < 6; i++) send_dbg_check(a, b, sent, i, slot_used);
    expect_reg(1, ring_regs + RRING_CI_OFF, 6);
    foreach (slot_used[s]) begin
      int position;
      position = -1;
      foreach (send_free_order[p]) if (send_free_order[p] == s) position = p;
      if (position < 0 || position >= 6)
        sb.error($sformatf("slot %0d was not among the first six free entries", s));
    end

    // Four more with two slots left: some are refused until slots come back
    for (int i = 0; i < 4; i++) send_dbg_post(0, a, sent, $urandom_range(256, 1));
    env.cycles(6000);
    read_stat(1, EV_RING_FULL, full);
    if (full == 0) sb.error("no send was refused by the full ring");
    if (send_dbg_count(1, SendRcq) > 8)
      sb.error($sformatf("%0d sends placed into 8 slots", send_dbg_count(1, SendRcq)));
    slots = '{};
    for (int i = 5; i >= 0; i--) begin
      qh_cqe_t e;
      e = send_dbg_entry(1, SendRcq, i);
      slots.push_back(int'(e.wqe_index));
      slot_used.delete(int'(e.wqe_index));
    end
    send_dbg_free(slots);
    send_dbg_wait(1, SendRcq, 10, 80000);
    send_dbg_wait(0, SendScq, 10, 80000);
    for (int i = 6; i < 10; i++) send_dbg_check(a, b, sent, i, slot_used);
    expect_reg(1, ring_regs + RRING_CI_OFF, 10);
    read_stat(1, EV_RX_SEND, value);
    if (value != 10) sb.error($sformatf("RX_SEND is %0d, expected 10", value));
    $display("send_dbg: %0d refusals for a full ring", full);

    // A send longer than the slot gets an access NAK and fails its connection
    send_dbg_post(0, fault_a, faulty, 300);
    send_dbg_wait(0, SendScq, 11, 40000);
    begin
      qh_cqe_t e;
      e = send_dbg_entry(0, SendScq, 10);
      if (e.conn != CONN_W'(fault_a.conn) || e.opcode != WQE_SEND || e.status != CQE_REMOTE_ACCESS)
        sb.error($sformatf("oversized send: conn %0d opcode %h status %0d", e.conn, e.opcode,
                           e.status));
    end
    read_stat(1, EV_PROT_FAULT, value);
    if (value != 1) sb.error($sformatf("PROT_FAULT is %0d, expected 1", value));
    if (send_dbg_count(1, SendRcq) != 10)
      sb.error($sformatf("%0d receive entries after the oversized send", send_dbg_count(1, SendRcq)));
  endtask
