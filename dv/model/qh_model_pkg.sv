// Transaction-level reference model of RDMA writes, sends, reads and atomics, and the scoreboard
// that checks the design
package qh_model_pkg;
  import qh_pkg::*;

  longint unsigned cycle;

  import "DPI-C" function int unsigned qh_crc32_flit(
    input int unsigned crc,
    input bit [127:0] flit,
    input int unsigned nbytes
  );

  // Sparse host memory
  class qh_host_mem;
    bit [511:0] lines[longint unsigned];
    // Unit testbenches read lines never written as their address pattern
    bit patterned;

    function bit [511:0] read_line(longint unsigned line_no);
      bit [AXI_AW-7:0] line;
      if (lines.exists(line_no)) return lines[line_no];
      line = line_no[AXI_AW-7:0];
      return patterned ? 512'({8{line, 6'd0}}) : '0;
    endfunction

    function void write_line(longint unsigned line_no, bit [511:0] data, bit [63:0] strb);
      bit [511:0] old;
      old = read_line(line_no);
      for (int b = 0; b < 64; b++) if (strb[b]) old[b*8+:8] = data[b*8+:8];
      lines[line_no] = old;
    endfunction

    function bit [7:0] read_byte(longint unsigned addr);
      bit [511:0] l;
      l = read_line(addr >> 6);
      return l[(addr[5:0])*8+:8];
    endfunction

    function void write_byte(longint unsigned addr, bit [7:0] value);
      bit [511:0] l;
      l = read_line(addr >> 6);
      l[(addr[5:0])*8+:8] = value;
      lines[addr>>6] = l;
    endfunction

    // Little-endian vector of up to 128 bytes
    function void write_vec(longint unsigned addr, bit [1023:0] value, int nbytes);
      for (int i = 0; i < nbytes; i++) write_byte(addr + i, value[i*8+:8]);
    endfunction

    function bit [1023:0] read_vec(longint unsigned addr, int nbytes);
      bit [1023:0] v;
      v = '0;
      for (int i = 0; i < nbytes; i++) v[i*8+:8] = read_byte(addr + i);
      return v;
    endfunction

    function void clear(longint unsigned addr, longint unsigned nbytes);
      for (longint unsigned a = addr; a < addr + nbytes; a += 64) lines.delete(a >> 6);
    endfunction
  endclass

  class qh_region;
    int index;
    bit [KEY_TAG_W-1:0] tag;
    bit [PD_W-1:0] pd;
    bit [4:0] access;
    longint unsigned length;
    int unsigned fbo;
    longint unsigned page_list;
    longint unsigned pages[$];
    bit valid;

    function bit [KEY_W-1:0] key();
      return {tag, REGION_IDX_W'(index)};
    endfunction
  endclass

  class qh_cq_state;
    int num;
    longint unsigned base;
    int size_log2;
    int written;
    int consumed;
    bit paused;

    // Notification side: the queue it reports to, and its arm
    int nq = -1;
    bit armed;
    int answered;
    int answered_at_arm;
  endclass

  // Receive ring: its free list as software wrote it, and what each slot holds
  class qh_ring_state;
    int num;
    longint unsigned base;
    int size_log2;
    int slot_log2;
    int cq;
    bit enabled;
    int free_list[$];
    int handed;
    int reported;
    // 0 held by software, 1 handed to the block, 2 reported and not yet handed back
    byte slot_state[int];
    bit [7:0] slot_data[int][int];
    bit slot_landed[int][int];
    int to_return[$];
    // Slot takes seen on AW, and the free slots software had handed over at each
    longint unsigned take_cycle[$];
    int free_at_take[$];

    function bit holds(longint unsigned addr);
      return addr >= base && addr < base + (longint'(1) << (size_log2 + slot_log2));
    endfunction

    function longint unsigned free_entry_addr(int index);
      return base + (longint'(1) << (size_log2 + slot_log2)) +
          longint'(index % (1 << size_log2)) * 2;
    endfunction
  endclass

  // Notification queue with its interrupt
  class qh_nq_state;
    int num;
    longint unsigned base;
    int size_log2;
    int written;
    int answered;
    longint unsigned int_addr;
    bit [31:0] int_data;
    int thresh;
    int timer;
    int attempts;
    int irqs;
    int answered_at_irq;
    longint unsigned entry_cycle[$];
    longint unsigned answer_cycle[$];
    longint unsigned irq_cycle[$];
    longint unsigned irq_aw_cycle[$];
    int irq_covered[$];
    int irq_first[$];
  endclass

  // Work request as posted, with what the model expects of it
  class qh_msg;
    int id;
    int src;
    int dst;
    int conn;
    int peer_conn;
    // The connection as built when the WQE was posted; a rebuilt connection starts afresh
    int conn_serial;
    int wqe_index;
    bit [63:0] wr_id;
    bit [7:0] opcode;
    int length;
    bit [KEY_W-1:0] lkey;
    bit [KEY_W-1:0] rkey;
    longint unsigned loffset;
    longint unsigned roffset;
    bit [31:0] imm;
    int exp_status;
    int local_status = -1;
    int bytes_required;
    int bytes_landed;
    bit done;
    bit notified;
    bit aborted;
    bit retired;
    bit peer_reset;
    bit cqe_dropped;
    // The completion's WQE read gets an error response, so wr_id and length come back zero
    bit fields_lost;
    int seen_status = -1;
    // Sends: the payload, and the slot its receive entry named
    bit [7:0] send_data[$];
    bit inline_send;
    int slot = -1;
    bit received;
    longint unsigned post_cycle;
    longint unsigned done_cycle;
    // Reads and atomics: operands, the atomic's target at the responder and what it returned
    bit fence;
    bit [63:0] compare_add;
    bit [63:0] swap;
    longint unsigned target;
    bit executed;
    bit [63:0] original;
    bit [7:0] result[8];
    // A read or atomic still unanswered when a later WQE of its connection fails: the connection
    // may move to error before its answer arrives, and it then completes flushed
    bit may_flush;
    bit flushed_early;
    bit [7:0] result_seen;
    int result_bytes;
    bit result_checked;
    // A read whose response fails: the packet whose payload read fails first, and whether its
    // source was bad when the read was posted
    int fail_packet = -1;
    bit fail_at_post;
    // Response packets that were lost or resent, whose resend may leave as an error packet
    bit rsp_resent[int];
  endclass

  // The 8 bytes an atomic works on, with every value they held and the atomics still to run
  class qh_atomic_target;
    int node;
    longint unsigned addr;
    bit [63:0] value;
    bit [63:0] history[$];
    qh_msg waiting[$];
    int writes;
  endclass

  class qh_conn_state;
    static int built;
    int serial;
    int node;
    int conn;
    int peer_node;
    int peer_conn;
    bit [PD_W-1:0] pd;
    longint unsigned sq_base;
    int sq_log2;
    int scq;
    int rcq;
    bit sprayed;
    int path;
    bit [PSN_W-1:0] psn0;
    bit [PSN_W-1:0] epsn0;
    bit [PSN_W-1:0] resp_psn0;
    bit [PSN_W-1:0] resp_epsn0;
    int posted;
    bit errored;
    bit doomed;
    bit reset_failed;
    qh_msg pending[$];
    qh_msg notify_pending[$];
    int rring;
    qh_msg recv_pending[$];

    function new();
      serial = ++built;
    endfunction
  endclass

  class qh_node_state;
    int index;
    int node_id;
    qh_host_mem mem;
    longint unsigned ctx_base;
    longint unsigned region_base;
    longint unsigned int_addr;
    int max_payload_log2;
    qh_region regions[int];
    qh_conn_state conns[int];
    qh_cq_state cqs[int];
    qh_nq_state nqs[int];
    qh_ring_state rings[int];
    int err_irqs;
    longint unsigned err_irq_cycle;
    // Host addresses that answer SLVERR, as the testbench sets them for this node
    longint unsigned err_lo;
    longint unsigned err_hi;

    function bit in_error(longint unsigned addr);
      return err_hi > err_lo && addr >= (err_lo & ~64'd63) && addr < err_hi;
    endfunction

    function new(int index);
      this.index = index;
      mem = new();
    endfunction
  endclass

  // Expected bytes of one 64-byte line
  class qh_line_exp;
    bit [7:0] data[64];
    bit [63:0] required;
    bit [63:0] optional;
    bit [63:0] written;
    bit [63:0] landed;
    int msg[64];
  endclass

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
  } qh_range_t;

  // Reference model: translation, segmentation and the outcome of each work request
  class qh_ref_model;
    qh_node_state nodes[int];
    qh_msg msgs[$];

    function int node_of_id(int node_id);
      foreach (nodes[i]) if (nodes[i].node_id == node_id) return i;
      return -1;
    endfunction

    function int check_region(qh_node_state n, bit [KEY_W-1:0] key, bit [PD_W-1:0] pd,
                              bit [4:0] access, longint unsigned offset, longint unsigned len);
      qh_region r;
      int index;
      index = int'(key[REGION_IDX_W-1:0]);
      if (!n.regions.exists(index)) return TPT_KEY;
      r = n.regions[index];
      if (!r.valid || r.tag != key[KEY_W-1:REGION_IDX_W]) return TPT_KEY;
      if (r.pd != pd) return TPT_PD;
      if ((r.access & access) == 0) return TPT_RIGHT;
      if (offset + len > r.length) return TPT_BOUNDS;
      return TPT_OK;
    endfunction

    function longint unsigned translate(qh_node_state n, bit [KEY_W-1:0] key,
                                        longint unsigned offset);
      qh_region r;
      longint unsigned va;
      r = n.regions[int'(key[REGION_IDX_W-1:0])];
      va = r.fbo + offset;
      return r.pages[va>>12] + (va & 64'hFFF);
    endfunction

    function bit is_read_or_atomic(bit [7:0] opcode);
      return opcode inside {WQE_READ, WQE_FETCH_ADD, WQE_CMP_SWAP};
    endfunction

    // A read lands at its requester: the responder's bytes as they were when it was posted, in
    // response packets of the responder's maximum payload, each checked against lkey
    function void predict_read(qh_msg m, ref bit [7:0] data[$], ref longint unsigned addr[$],
                               ref byte kind[$]);
      qh_node_state s;
      qh_node_state d;
      qh_conn_state c;
      qh_conn_state pc;
      int payload;
      int packets;
      bit local_fault;
      bit remote_fault;
      bit host_error;
      s = nodes[m.src];
      d = nodes[m.dst];
      c = s.conns[m.conn];
      pc = d.conns[m.peer_conn];
      payload = 1 << d.max_payload_log2;
      packets = (m.length == 0) ? 1 : (m.length + payload - 1) / payload;
      remote_fault = check_region(d, m.rkey, pc.pd, ACC_REMOTE_READ, m.roffset, m.length) != TPT_OK;
      local_fault = 0;
      // An invalid read sends nothing
      if (m.length > 24'hFF_FFFF) packets = 0;
      host_error = 0;
      for (int k = 0; k < packets && !remote_fault; k++) begin
        int first;
        int plen;
        bit bad;
        first = k * payload;
        plen = (m.length - first < payload) ? m.length - first : payload;
        // A packet whose source read gets an error response is an error packet, and so is every
        // later packet of the response
        if (d.err_hi > d.err_lo)
          for (int i = first; i < first + plen; i++)
            if (d.in_error(translate(d, m.rkey, m.roffset + i))) host_error = 1;
        if (host_error) begin
          m.fail_packet = k;
          m.fail_at_post = 1;
          break;
        end
        bad = check_region(s, m.lkey, c.pd, ACC_LOCAL_WRITE, m.loffset + first, plen) != TPT_OK;
        if (bad) local_fault = 1;
        for (int i = first; i < first + plen; i++) begin
          if (bad) continue;
          data.push_back(d.mem.read_byte(translate(d, m.rkey, m.roffset + i)));
          addr.push_back(translate(s, m.lkey, m.loffset + i));
          kind.push_back(c.errored ? 1 : 0);
        end
      end
      if (c.errored) m.exp_status = CQE_FLUSHED;
      else if (m.length > 24'hFF_FFFF) m.exp_status = CQE_INVALID;
      else if (remote_fault || host_error) m.exp_status = CQE_REMOTE_ACCESS;
      else if (local_fault) m.exp_status = CQE_LOCAL_ACCESS;
      else m.exp_status = CQE_OK;
      // The packets before an error packet are placed before the answer can complete the read
      if (!(m.exp_status inside {CQE_OK, CQE_FLUSHED})) begin
        if (!host_error || local_fault) foreach (kind[i]) kind[i] = 1;
        c.errored = 1;
      end
    endfunction

    // An atomic: the 8 bytes at rkey and roffset, with remote-atomic right and 8-byte alignment
    // at the responder, and a sink at the requester with local-write right
    function void predict_atomic(qh_msg m);
      qh_node_state s;
      qh_node_state d;
      qh_conn_state c;
      qh_conn_state pc;
      qh_region r;
      bit remote_fault;
      s = nodes[m.src];
      d = nodes[m.dst];
      c = s.conns[m.conn];
      pc = d.conns[m.peer_conn];
      remote_fault = check_region(d, m.rkey, pc.pd, ACC_REMOTE_ATOMIC, m.roffset, 8) != TPT_OK;
      if (!remote_fault) begin
        r = d.regions[int'(m.rkey[REGION_IDX_W-1:0])];
        if (((r.fbo + m.roffset) & 7) != 0) remote_fault = 1;
      end
      if (c.errored) m.exp_status = CQE_FLUSHED;
      else if (remote_fault) m.exp_status = CQE_REMOTE_ACCESS;
      else if (check_region(s, m.lkey, c.pd, ACC_LOCAL_WRITE, m.loffset, 8) != TPT_OK)
        m.exp_status = CQE_LOCAL_ACCESS;
      else m.exp_status = CQE_OK;
      // A flushed atomic may still have been started before the failure, so it keeps its target
      if (!remote_fault) m.target = translate(d, m.rkey, m.roffset);
      if (!(m.exp_status inside {CQE_OK, CQE_FLUSHED})) c.errored = 1;
    endfunction

    // A send lands in a slot of the receiver's ring, so no address is known in advance
    function void predict_send(qh_msg m);
      qh_node_state s;
      qh_node_state d;
      qh_conn_state c;
      qh_conn_state pc;
      qh_ring_state r;
      s = nodes[m.src];
      d = nodes[m.dst];
      c = s.conns[m.conn];
      pc = d.conns[m.peer_conn];
      r = d.rings.exists(pc.rring) ? d.rings[pc.rring] : null;
      // An inline send carries the data its test wrote into the window and the send queue
      if (!m.inline_send)
        for (int i = 0; i < m.length; i++)
          m.send_data.push_back(s.mem.read_byte(translate(s, m.lkey, m.loffset + i)));
      if (c.errored) m.exp_status = CQE_FLUSHED;
      else if (m.length > (1 << s.max_payload_log2)) m.exp_status = CQE_INVALID;
      else if (m.local_status >= 0) m.exp_status = m.local_status;
      else if (r == null || !r.enabled || m.length > (1 << r.slot_log2))
        m.exp_status = CQE_REMOTE_ACCESS;
      else m.exp_status = CQE_OK;
      if (!(m.exp_status inside {CQE_OK, CQE_FLUSHED})) c.errored = 1;
    endfunction

    // Outcome of a write: status, and for every byte whether it must, may or must not land
    function void predict_write(qh_msg m, ref bit [7:0] data[$], ref longint unsigned addr[$],
                                ref byte kind[$]);
      qh_node_state s;
      qh_node_state d;
      qh_conn_state c;
      qh_conn_state pc;
      int payload;
      int packets;
      bit fault;
      s = nodes[m.src];
      d = nodes[m.dst];
      c = s.conns[m.conn];
      pc = d.conns[m.peer_conn];
      payload = 1 << s.max_payload_log2;
      packets = (m.length == 0) ? 1 : (m.length + payload - 1) / payload;
      fault = 0;
      m.exp_status = c.errored ? CQE_FLUSHED : CQE_OK;
      for (int k = 0; k < packets; k++) begin
        int first;
        int plen;
        first = k * payload;
        plen = (m.length - first < payload) ? m.length - first : payload;
        if (check_region(d, m.rkey, pc.pd, ACC_REMOTE_WRITE, m.roffset + first, plen) != TPT_OK)
          fault = 1;
        for (int i = first; i < first + plen; i++) begin
          // 0 required, 1 optional, 2 forbidden
          byte k_byte;
          k_byte = c.errored ? 1 : 0;
          if (check_region(d, m.rkey, pc.pd, ACC_REMOTE_WRITE, m.roffset + first, plen) != TPT_OK)
            k_byte = 2;
          // A source byte the local check refuses has no address to read
          data.push_back((m.local_status == CQE_LOCAL_ACCESS &&
                          check_region(s, m.lkey, c.pd, ACC_LOCAL_READ, m.loffset + i, 1) != TPT_OK) ?
                         8'h00 : s.mem.read_byte(translate(s, m.lkey, m.loffset + i)));
          addr.push_back((k_byte == 2) ? 0 : translate(d, m.rkey, m.roffset + i));
          kind.push_back(k_byte);
        end
      end
      // The path of the connection is dead, so its next message reaches the retry limit
      if (c.doomed && !c.errored) begin
        m.exp_status = CQE_RETRY_EXCEEDED;
        foreach (kind[i]) if (kind[i] == 0) kind[i] = 1;
        c.errored = 1;
        return;
      end

      // A source the sender cannot read: nothing of the message is required, and the connection
      // moves to error
      if (m.local_status >= 0 && !c.errored) begin
        m.exp_status = m.local_status;
        foreach (kind[i]) if (kind[i] == 0) kind[i] = 1;
        c.errored = 1;
        return;
      end
      if (fault && !c.errored) begin
        m.exp_status = CQE_REMOTE_ACCESS;
        foreach (kind[i]) if (kind[i] == 0) kind[i] = 1;
        c.errored = 1;
      end
    endfunction
  endclass

  // Scoreboard: every AXI write of every instance, and every completion entry
  class qh_scoreboard;
    qh_ref_model model;
    qh_line_exp expect_lines[int][longint unsigned];
    qh_range_t allowed[int][$];
    int errors;
    int completions;
    int bytes_landed;
    longint unsigned node_bytes[int];
    longint unsigned first_landed[int];
    longint unsigned last_landed[int];
    string test_name;

    function new(qh_ref_model model);
      this.model = model;
    endfunction

    // Context reads per node, cache set and connection, by cycle. A send completion that comes
    // back with wr_id and length zero is an error, and its message says whether another
    // connection of the set was read since the post, which would have taken the cache entry.
    longint unsigned ctx_read_at[int][int][int];
    int fields_zeroed;

    function void on_ctx_read(int node, int conn);
      ctx_read_at[node][conn % CTX_SETS][conn] = cycle;
    endfunction

    function bit set_refilled(int node, int conn, longint unsigned since);
      int set;
      set = conn % CTX_SETS;
      if (!ctx_read_at.exists(node) || !ctx_read_at[node].exists(set)) return 0;
      foreach (ctx_read_at[node][set][other])
        if (other != conn && ctx_read_at[node][set][other] >= since) return 1;
      return 0;
    endfunction

    int printed;
    int kind_count[string];

    function void error(string text);
      errors++;
      printed++;
      if (printed <= 60) $display("ERROR @%0d: %s", cycle, text);
      if (printed == 60) $display("ERROR @%0d: further errors not shown", cycle);
    endfunction

    // Errors of one kind are shown the first few times only, so that others stay visible
    function void error_kind(string kind, string text);
      if (!kind_count.exists(kind)) kind_count[kind] = 0;
      kind_count[kind]++;
      if (kind_count[kind] <= 3) error(text);
      else errors++;
    endfunction

    // Where did wrong data come from: look for it in the source of the message
    function void explain(int node, longint unsigned addr, bit [511:0] data, int b, qh_msg m);
      qh_node_state s;
      bit [7:0] seen[$];
      int index;
      if (m.opcode == WQE_READ) begin
        $display("  read %0d: node %0d conn %0d wqe %0d, %0d bytes, loffset %h roffset %h",
                 m.id, m.src, m.conn, m.wqe_index, m.length, m.loffset, m.roffset);
        return;
      end
      s = model.nodes[m.src];
      for (int i = b; i < 64 && seen.size() < 8; i++) seen.push_back(data[i*8+:8]);
      index = -1;
      for (int i = 0; i < m.length; i++) begin
        if (model.translate(model.nodes[m.dst], m.rkey, m.roffset + i) == addr) begin
          index = i;
          break;
        end
      end
      $display("  message %0d: node %0d conn %0d wqe %0d, %0d bytes, loffset %h roffset %h, byte %0d of it",
               m.id, m.src, m.conn, m.wqe_index, m.length, m.loffset, m.roffset, index);
      for (int i = 0; i + seen.size() <= m.length; i++) begin
        bit match;
        match = 1;
        foreach (seen[k])
          if (s.mem.read_byte(model.translate(s, m.lkey, m.loffset + i + k)) != seen[k]) match = 0;
        if (match) begin
          $display("  the data written is message byte %0d onwards (off by %0d)", i, i - index);
          return;
        end
      end
      $display("  the data written is not found in the message source");
    endfunction

    // Lines no write may reach once their owner is gone, by the cycle from which AW counts
    longint unsigned barred_from[int][longint unsigned];
    int barred_writes;

    function void bar_line(int node, longint unsigned line_no, longint unsigned from_cycle);
      barred_from[node][line_no] = from_cycle;
    endfunction

    function void check_barred(int node, longint unsigned line_no, bit [63:0] strb,
                               longint unsigned aw_cycle);
      if (strb == 0 || !barred_from.exists(node) || !barred_from[node].exists(line_no)) return;
      if (aw_cycle < barred_from[node][line_no]) return;
      barred_writes++;
      error_kind("barred", $sformatf("node %0d: write to line %h, barred since cycle %0d, by an AW of cycle %0d",
                                     node, line_no * 64, barred_from[node][line_no], aw_cycle));
    endfunction

    function void allow(int node, longint unsigned lo, longint unsigned hi);
      qh_range_t r;
      r.lo = lo;
      r.hi = hi;
      allowed[node].push_back(r);
    endfunction

    function bit is_allowed(int node, longint unsigned addr);
      foreach (allowed[node][i]) if (addr >= allowed[node][i].lo && addr < allowed[node][i].hi)
        return 1;
      return 0;
    endfunction

    // A read returns what earlier writes of its connection placed at its source
    function void see_earlier_writes(qh_msg m, ref bit [7:0] data[$]);
      qh_node_state d;
      d = model.nodes[m.dst];
      if (!expect_lines.exists(m.dst)) return;
      foreach (data[i]) begin
        longint unsigned a;
        qh_line_exp l;
        qh_msg w;
        a = model.translate(d, m.rkey, m.roffset + i);
        if (!expect_lines[m.dst].exists(a >> 6)) continue;
        l = expect_lines[m.dst][a>>6];
        if (!l.required[a&63]) continue;
        w = model.msgs[l.msg[a&63]];
        if (w.src == m.src && w.conn == m.conn) data[i] = l.data[a&63];
      end
    endfunction

    // Predict and register a write posted on its send queue
    function void add_write(qh_msg m);
      bit [7:0] data[$];
      longint unsigned addr[$];
      byte kind[$];
      qh_node_state s;
      int sink;
      sink = m.dst;
      m.conn_serial = model.nodes[m.src].conns[m.conn].serial;
      if (m.opcode == WQE_SEND) model.predict_send(m);
      else if (m.opcode == WQE_READ) begin
        model.predict_read(m, data, addr, kind);
        sink = m.src;
        if (m.exp_status == CQE_OK) see_earlier_writes(m, data);
      end else if (m.opcode inside {WQE_FETCH_ADD, WQE_CMP_SWAP}) model.predict_atomic(m);
      else model.predict_write(m, data, addr, kind);
      s = model.nodes[m.src];
      if (!(m.exp_status inside {CQE_OK, CQE_FLUSHED}))
        foreach (s.conns[m.conn].pending[j])
          if (s.conns[m.conn].pending[j].opcode inside {WQE_READ, WQE_FETCH_ADD, WQE_CMP_SWAP} &&
              s.conns[m.conn].pending[j].exp_status == CQE_OK)
            s.conns[m.conn].pending[j].may_flush = 1;
      m.id = model.msgs.size();
      model.msgs.push_back(m);
      s.conns[m.conn].pending.push_back(m);
      if (m.opcode inside {WQE_FETCH_ADD, WQE_CMP_SWAP}) add_atomic(m);
      if (m.opcode == WQE_SEND && m.exp_status == CQE_OK)
        model.nodes[m.dst].conns[m.peer_conn].recv_pending.push_back(m);
      if (m.opcode == WQE_WRITE_NOTIFY && m.exp_status == CQE_OK)
        model.nodes[m.dst].conns[m.peer_conn].notify_pending.push_back(m);
      foreach (kind[i]) begin
        qh_line_exp l;
        longint unsigned line_no;
        int b;
        if (kind[i] == 2) continue;
        line_no = addr[i] >> 6;
        b = int'(addr[i] & 63);
        if (!expect_lines[sink].exists(line_no)) expect_lines[sink][line_no] = new();
        l = expect_lines[sink][line_no];
        if (l.required[b] || l.optional[b]) begin
          error($sformatf("test setup: destinations overlap at node %0d address %h", sink,
                          addr[i]));
          continue;
        end
        l.data[b] = data[i];
        l.msg[b] = m.id;
        if (kind[i] == 0) begin
          l.required[b] = 1;
          m.bytes_required++;
        end else l.optional[b] = 1;
      end
    endfunction

    // Atomic targets by node and address, and the sink bytes of atomics at their requesters
    qh_atomic_target targets[int][longint unsigned];
    qh_msg sink_msg[int][longint unsigned];
    int sink_index[int][longint unsigned];

    // The value a test put at an atomic target, or will have put there by earlier writes of the
    // connection, before any atomic of the test reaches it
    function void declare_target(int node, longint unsigned addr, bit [63:0] value);
      qh_atomic_target t;
      t = new();
      t.node = node;
      t.addr = addr;
      t.value = value;
      t.history.push_back(value);
      targets[node][addr] = t;
    endfunction

    function void add_atomic(qh_msg m);
      qh_node_state s;
      if (m.target != 0) begin
        if (!targets.exists(m.dst) || !targets[m.dst].exists(m.target))
          declare_target(m.dst, m.target,
                         64'(model.nodes[m.dst].mem.read_vec(m.target, 8)));
        targets[m.dst][m.target].waiting.push_back(m);
      end
      if (!(m.exp_status inside {CQE_OK, CQE_FLUSHED})) return;
      s = model.nodes[m.src];
      for (int i = 0; i < 8; i++) begin
        longint unsigned a;
        a = model.translate(s, m.lkey, m.loffset + i);
        if (sink_msg.exists(m.src) && sink_msg[m.src].exists(a))
          error($sformatf("test setup: atomic sinks overlap at node %0d address %h", m.src, a));
        sink_msg[m.src][a] = m;
        sink_index[m.src][a] = i;
      end
      if (m.exp_status == CQE_OK) m.bytes_required = 8;
    endfunction

    function bit [63:0] apply_atomic(qh_msg m, bit [63:0] value);
      if (m.opcode == WQE_FETCH_ADD) return value + m.compare_add;
      return (value == m.compare_add) ? m.swap : value;
    endfunction

    // A fenced write waits for every earlier atomic of its connection, so bytes it has yet to
    // place belong to such an atomic first
    function bit fenced_behind(qh_msg w, qh_atomic_target t);
      if (!w.fence) return 0;
      foreach (t.waiting[i])
        if (t.waiting[i].conn_serial == w.conn_serial && t.waiting[i].id < w.id &&
            !t.waiting[i].executed)
          return 1;
      return 0;
    endfunction

    // An atomic's write at its target: the only one of the waiting atomics whose operation
    // takes the current value to the one written, and never one of its connection out of order
    function bit on_atomic_beat(int node, longint unsigned line_no, bit [511:0] data,
                                bit [63:0] strb);
      if (!targets.exists(node)) return 0;
      foreach (targets[node][addr]) begin
        qh_atomic_target t;
        bit [63:0] mask;
        bit [63:0] written;
        qh_msg hit;
        int b;
        t = targets[node][addr];
        if ((addr >> 6) != line_no) continue;
        b = int'(addr & 63);
        mask = 64'hFF << b;
        if ((strb & mask) == 0) continue;
        // A placement write owns bytes it has not yet written
        if (expect_lines.exists(node) && expect_lines[node].exists(line_no)) begin
          qh_line_exp l;
          bit pending;
          l = expect_lines[node][line_no];
          pending = 0;
          for (int k = 0; k < 64; k++)
            if (mask[k] && strb[k] && (l.required[k] || l.optional[k]) && !l.written[k] &&
                !fenced_behind(model.msgs[l.msg[k]], t))
              pending = 1;
          if (pending) continue;
        end
        if (strb != mask) begin
          error($sformatf("node %0d: atomic write at %h with strobes %h, expected %h", node, addr,
                          strb, mask));
          return 1;
        end
        written = data[b*8+:64];
        hit = null;
        foreach (t.waiting[i]) begin
          qh_msg m;
          bit earlier_open;
          m = t.waiting[i];
          if (m.executed || m.result_checked && m.opcode == WQE_CMP_SWAP) continue;
          // Both ends of a rebuilt connection were rewritten, so its old requests never run
          if (model.nodes[m.src].conns[m.conn].serial != m.conn_serial) continue;
          if (m.opcode == WQE_CMP_SWAP && t.value != m.compare_add) continue;
          if (apply_atomic(m, t.value) != written) continue;
          earlier_open = 0;
          for (int k = 0; k < i; k++)
            if (t.waiting[k].conn_serial == m.conn_serial &&
                !t.waiting[k].executed && t.waiting[k].opcode == WQE_FETCH_ADD &&
                t.waiting[k].exp_status inside {CQE_OK, CQE_LOCAL_ACCESS})
              earlier_open = 1;
          if (earlier_open) continue;
          hit = m;
          break;
        end
        t.writes++;
        if (hit == null) begin
          error($sformatf("node %0d: atomic write of %h at %h, which held %h; no waiting atomic gives that",
                          node, written, addr, t.value));
          t.value = written;
          t.history.push_back(written);
          return 1;
        end
        hit.executed = 1;
        hit.original = t.value;
        t.value = written;
        t.history.push_back(written);
        if (hit.result_bytes == 8) check_atomic_result(hit);
        return 1;
      end
      return 0;
    endfunction

    // The 8 bytes an atomic returned: what its own write replaced, or for a compare-swap that
    // wrote nothing, a value the target held and that differs from the compare value
    function void check_atomic_result(qh_msg m);
      bit [63:0] r;
      qh_atomic_target t;
      bit seen;
      for (int i = 0; i < 8; i++) r[i*8+:8] = m.result[i];
      t = targets[m.dst][m.target];
      if (m.executed) begin
        if (r != m.original)
          error($sformatf("node %0d conn %0d wqe %0d: atomic returned %h, its write replaced %h",
                          m.src, m.conn, m.wqe_index, r, m.original));
        m.result_checked = 1;
        return;
      end
      if (m.opcode == WQE_FETCH_ADD || r == m.compare_add) return;
      seen = 0;
      foreach (t.history[i]) if (t.history[i] == r) seen = 1;
      if (!seen)
        error($sformatf("node %0d conn %0d wqe %0d: compare-swap returned %h, which the target never held",
                        m.src, m.conn, m.wqe_index, r));
      m.result_checked = 1;
    endfunction

    function bit on_sink_byte(int node, longint unsigned addr, bit [7:0] value);
      qh_msg m;
      if (!sink_msg.exists(node) || !sink_msg[node].exists(addr)) return 0;
      m = sink_msg[node][addr];
      if (m.result_seen[sink_index[node][addr]]) begin
        error($sformatf("node %0d: byte %h of the result of wqe %0d (conn %0d) written twice",
                        node, addr, m.wqe_index, m.conn));
        return 1;
      end
      m.result[sink_index[node][addr]] = value;
      m.result_seen[sink_index[node][addr]] = 1;
      m.result_bytes++;
      if (m.result_bytes == 8) check_atomic_result(m);
      return 1;
    endfunction

    // Read and atomic requests seen on the wire, by requester connection and request PSN
    qh_msg request_at[longint unsigned];

    function longint unsigned request_key(int node, int conn, bit [PSN_W-1:0] psn);
      return (longint'(node) << 40) | (longint'(conn) << 24) | longint'(psn);
    endfunction

    function bit [7:0] payload_byte(bit [127:0] flits[$], int index);
      return flits[HDR_FLITS+index/16][(index%16)*8+:8];
    endfunction

    // Every copy of a PSN on the wire, by sending connection and sequence: the header less the
    // fields a resend may change, and a CRC of the payload
    typedef struct {
      qh_hdr_t hdr;
      bit [31:0] crc;
      longint unsigned at;
      int copies;
    } qh_wire_copy_t;

    qh_wire_copy_t wire_seen[longint unsigned][int];
    int wire_copies;
    int wire_unflagged;

    function longint unsigned wire_conn(int node, int conn, bit response);
      return (longint'(response) << 32) | (longint'(node) << 16) | longint'(conn);
    endfunction

    // A connection built again starts a new PSN space
    function void forget_wire(int node, int conn);
      wire_seen.delete(wire_conn(node, conn, 0));
      wire_seen.delete(wire_conn(node, conn, 1));
    endfunction

    // Path, chain and the congestion mark may differ between copies, and so does retrans. A
    // response may turn into an error packet on a resend, and stays one from then on.
    function qh_hdr_t wire_fields(qh_hdr_t hdr);
      qh_hdr_t h;
      h = hdr;
      h.flags.retrans = 0;
      h.flags.cmark = 0;
      h.flags.chain_valid = 0;
      h.chain = '0;
      h.path = '0;
      return h;
    endfunction

    // An error packet keeps every field of the packet it replaces but nak, len and the status
    function qh_hdr_t error_fields(qh_hdr_t hdr);
      qh_hdr_t h;
      h = hdr;
      h.flags.nak = 0;
      h.len = '0;
      h.aux[27:24] = '0;
      return h;
    endfunction

    function bit [31:0] wire_crc(qh_hdr_t hdr, bit [127:0] flits[$]);
      bit [31:0] crc;
      int len;
      crc = 0;
      len = int'(hdr.len);
      for (int f = 0; f * 16 < len && HDR_FLITS + f < flits.size(); f++)
        crc = qh_crc32_flit(crc, flits[HDR_FLITS+f], (len - f * 16 < 16) ? len - f * 16 : 16);
      return crc;
    endfunction

    // A resent read response reads host memory again, so its payload may differ from the first
    // copy where the source was written in between. It must then hold what the source holds now.
    function bit reread_matches(int src, qh_hdr_t hdr, bit [127:0] flits[$]);
      qh_msg m;
      longint unsigned key;
      longint unsigned offset;
      qh_node_state d;
      key = request_key(model.node_of_id(int'(hdr.dst_node)), int'(hdr.dst_conn), hdr.aux[23:0]);
      if (!request_at.exists(key)) return 0;
      m = request_at[key];
      d = model.nodes[src];
      offset = longint'(hdr.roffset) - m.loffset;
      for (int b = 0; b < int'(hdr.len); b++)
        if (payload_byte(flits, b) != d.mem.read_byte(model.translate(d, m.rkey, m.roffset + offset + b)))
          return 0;
      return 1;
    endfunction

    function void check_wire_copy(int src, qh_hdr_t hdr, bit [127:0] flits[$]);
      longint unsigned key;
      int psn;
      qh_wire_copy_t now;
      qh_wire_copy_t was;
      bit response;
      bit became_error;
      response = hdr.opcode inside {OP_READ_RESP, OP_ATOMIC_RESP};
      key = wire_conn(src, int'(hdr.src_conn), response);
      psn = int'(hdr.psn);
      now.hdr = wire_fields(hdr);
      now.crc = wire_crc(hdr, flits);
      now.at = cycle;
      now.copies = 1;
      if (!wire_seen.exists(key) || !wire_seen[key].exists(psn)) begin
        wire_seen[key][psn] = now;
        return;
      end
      was = wire_seen[key][psn];
      wire_copies++;
      if (!hdr.flags.retrans) begin
        wire_unflagged++;
        error_kind("wire_retrans", $sformatf("wire: node %0d conn %0d %s psn %h sent again at @%0d without retrans (first @%0d)",
                                             src, hdr.src_conn, response ? "response" : "request",
                                             hdr.psn, cycle, was.at));
      end
      became_error = response && hdr.flags.nak && !was.hdr.flags.nak;
      if (became_error && error_fields(now.hdr) != error_fields(was.hdr))
        error_kind("wire_copy", $sformatf({"wire: node %0d conn %0d response psn %h turned into an error packet ",
                                           "with other fields: @%0d aux %h first %0d last %0d rkey %h roffset %h, ",
                                           "@%0d aux %h first %0d last %0d rkey %h roffset %h"},
                                          src, hdr.src_conn, hdr.psn, was.at, was.hdr.aux,
                                          was.hdr.flags.first, was.hdr.flags.last, was.hdr.rkey,
                                          was.hdr.roffset, cycle, now.hdr.aux, now.hdr.flags.first,
                                          now.hdr.flags.last, now.hdr.rkey, now.hdr.roffset));
      if (became_error) begin
        now.copies = was.copies + 1;
        now.at = was.at;
        wire_seen[key][psn] = now;
        return;
      end
      if (now.hdr == was.hdr && now.crc != was.crc && hdr.opcode == OP_READ_RESP &&
          reread_matches(src, hdr, flits)) begin
        was.copies++;
        was.crc = now.crc;
        wire_seen[key][psn] = was;
        return;
      end
      if (now.hdr != was.hdr || now.crc != was.crc)
        error_kind("wire_copy", $sformatf({"wire: node %0d conn %0d %s psn %h carries two contents: ",
                                           "@%0d opcode %h len %0d aux %h first %0d last %0d rkey %h roffset %h crc %h, ",
                                           "@%0d opcode %h len %0d aux %h first %0d last %0d rkey %h roffset %h crc %h%s"},
                                          src, hdr.src_conn, response ? "response" : "request", hdr.psn,
                                          was.at, was.hdr.opcode, was.hdr.len, was.hdr.aux,
                                          was.hdr.flags.first, was.hdr.flags.last, was.hdr.rkey,
                                          was.hdr.roffset, was.crc, cycle, now.hdr.opcode,
                                          now.hdr.len, now.hdr.aux, now.hdr.flags.first,
                                          now.hdr.flags.last, now.hdr.rkey, now.hdr.roffset, now.crc,
                                          hdr.flags.retrans ? "" : " (no retrans)"));
      was.copies++;
      wire_seen[key][psn] = was;
    endfunction

    // Requests and responses as the fabric takes them from a sender, against the packet table
    // of the specification
    function void on_data_frame(int src, bit [127:0] flits[$]);
      qh_hdr_t hdr;
      hdr = qh_hdr_t'({flits[1], flits[0]});
      check_wire_copy(src, hdr, flits);
      if (hdr.opcode inside {OP_READ_REQ, OP_FETCH_ADD, OP_CMP_SWAP}) on_request_frame(src, hdr, flits);
      if (hdr.opcode inside {OP_READ_RESP, OP_ATOMIC_RESP}) on_response_frame(src, hdr);
    endfunction

    function void on_request_frame(int src, qh_hdr_t hdr, bit [127:0] flits[$]);
      longint unsigned key;
      qh_msg m;
      bit [255:0] operands;
      bit [255:0] expected;
      int size;
      size = (hdr.opcode == OP_READ_REQ) ? 16 : 32;
      key = request_key(src, int'(hdr.src_conn), hdr.psn);
      if (int'(hdr.len) != size || !hdr.flags.first || !hdr.flags.last) begin
        error_kind("wire", $sformatf("wire: node %0d conn %0d request %h with len %0d, first %0d, last %0d",
                                     src, hdr.src_conn, hdr.psn, hdr.len, hdr.flags.first,
                                     hdr.flags.last));
        return;
      end
      operands = '0;
      for (int i = 0; i < size; i++) operands[i*8+:8] = payload_byte(flits, i);
      if (request_at.exists(key)) m = request_at[key];
      else if (model.nodes[src].conns.exists(int'(hdr.src_conn)))
        foreach (model.nodes[src].conns[int'(hdr.src_conn)].pending[i]) begin
          qh_msg p;
          p = model.nodes[src].conns[int'(hdr.src_conn)].pending[i];
          // Several atomics of one connection can share a target, so the sink and operand tell
          // them apart
          if (p.opcode == hdr.opcode && p.rkey == hdr.rkey && ROFF_W'(p.roffset) == hdr.roffset &&
              (p.opcode == WQE_READ ? 24'(p.length) == hdr.aux[23:0] &&
               48'(p.loffset) == operands[111:64] :
               p.compare_add == operands[63:0] && 48'(p.loffset) == operands[239:192])) begin
            m = p;
            break;
          end
        end
      if (m == null) begin
        error_kind("wire", $sformatf("wire: node %0d conn %0d request %h (opcode %h) matches no outstanding WQE",
                                     src, hdr.src_conn, hdr.psn, hdr.opcode));
        return;
      end
      request_at[key] = m;
      expected = '0;
      if (m.opcode == WQE_READ) begin
        expected[31:0] = m.lkey;
        expected[111:64] = 48'(m.loffset);
      end else begin
        expected[63:0] = m.compare_add;
        expected[127:64] = (m.opcode == WQE_CMP_SWAP) ? m.swap : '0;
        expected[159:128] = m.lkey;
        expected[239:192] = 48'(m.loffset);
      end
      if (operands != expected || hdr.aux != ((m.opcode == WQE_READ) ? 32'(m.length) : 32'd0))
        error_kind("wire", $sformatf("wire: node %0d conn %0d wqe %0d request aux %h operands %h, expected %h and %h",
                                     src, m.conn, m.wqe_index, hdr.aux, operands, expected,
                                     (m.opcode == WQE_READ) ? 32'(m.length) : 32'd0));
    endfunction

    // Packet order of a failed read response, by request: the packet index of the first error
    // packet to leave. The packets before the failed one carry their payload until that error
    // packet has left, every packet from the failed one on is an error packet from then on, and
    // so is every resend. A source that was bad at the post fails at the first read of its
    // packet, so no packet after it may ever leave with data.
    int first_error_packet[longint unsigned];
    longint unsigned first_error_at[longint unsigned];

    function void check_error_order(int src, qh_hdr_t hdr, longint unsigned key, int k);
      qh_msg m;
      int bound;
      m = request_at[key];
      if (!hdr.flags.nak && m.fail_at_post && k > m.fail_packet)
        error_kind("error_order", $sformatf({"wire: node %0d conn %0d response psn %h (packet %0d of wqe %0d) ",
                                             "left with data behind packet %0d, whose source was bad from the start"},
                                            src, hdr.src_conn, hdr.psn, k, m.wqe_index,
                                            m.fail_packet));
      if (!first_error_packet.exists(key)) begin
        if (!hdr.flags.nak) return;
        if (m.fail_packet >= 0 && k < m.fail_packet)
          error_kind("error_order", $sformatf({"wire: node %0d conn %0d response psn %h (packet %0d of wqe %0d) ",
                                               "left as an error packet%s ahead of packet %0d, whose read fails"},
                                              src, hdr.src_conn, hdr.psn, k, m.wqe_index,
                                              hdr.flags.retrans ? ", a resend," : "", m.fail_packet));
        first_error_packet[key] = k;
        first_error_at[key] = cycle;
        return;
      end
      if (hdr.flags.nak) return;
      bound = first_error_packet[key];
      if (m.fail_packet >= 0 && m.fail_packet < bound) bound = m.fail_packet;
      if (k >= bound)
        error_kind("error_order", $sformatf({"wire: node %0d conn %0d response psn %h (packet %0d of wqe %0d) ",
                                             "left with data after the error packet of packet %0d at @%0d"},
                                            src, hdr.src_conn, hdr.psn, k, m.wqe_index,
                                            first_error_packet[key], first_error_at[key]));
      else if (hdr.flags.retrans)
        error_kind("error_order", $sformatf({"wire: node %0d conn %0d response psn %h (packet %0d of wqe %0d) ",
                                             "resent with data after the error packet of packet %0d at @%0d"},
                                            src, hdr.src_conn, hdr.psn, k, m.wqe_index,
                                            first_error_packet[key], first_error_at[key]));
    endfunction

    // A read response packet the fabric lost, or a resend of one. Before the failed packet a
    // resend may leave after the error packet and then places nothing, so the bytes of such a
    // packet are no longer required once the read is known to fail.
    function void on_data_lost(int src, bit [127:0] flits[$]);
      qh_hdr_t hdr;
      hdr = qh_hdr_t'({flits[1], flits[0]});
      if (hdr.opcode != OP_READ_RESP || hdr.flags.nak) return;
      note_resent(hdr);
    endfunction

    function void note_resent(qh_hdr_t hdr);
      longint unsigned key;
      qh_msg m;
      int k;
      key = request_key(model.node_of_id(int'(hdr.dst_node)), int'(hdr.dst_conn), hdr.aux[23:0]);
      if (!request_at.exists(key)) return;
      m = request_at[key];
      if (hdr.roffset < ROFF_W'(m.loffset)) return;
      k = int'((longint'(hdr.roffset) - m.loffset) >> model.nodes[m.dst].max_payload_log2);
      m.rsp_resent[k] = 1;
      if (m.fail_packet >= 0) release_packet(m, k);
    endfunction

    function void release_packet(qh_msg m, int k);
      int payload;
      payload = 1 << model.nodes[m.dst].max_payload_log2;
      if (m.length > k * payload)
        release_bytes(m, longint'(k * payload),
                      (m.length - k * payload < payload) ? m.length - k * payload : payload);
    endfunction

    // Bytes of a read that may now be placed or not
    function void release_bytes(qh_msg m, longint unsigned offset, int length);
      qh_node_state s;
      s = model.nodes[m.src];
      for (int i = 0; i < length; i++) begin
        longint unsigned a;
        qh_line_exp l;
        a = model.translate(s, m.lkey, m.loffset + offset + i);
        if (!expect_lines.exists(m.src) || !expect_lines[m.src].exists(a >> 6)) continue;
        l = expect_lines[m.src][a>>6];
        if (!l.required[a&63] || l.msg[a&63] != m.id || l.written[a&63]) continue;
        l.required[a&63] = 0;
        l.optional[a&63] = 1;
        m.bytes_required--;
      end
    endfunction

    // A read predicted to succeed whose packet k will fail its payload read, because the test
    // made its source fail after the read was posted: it now completes with REMOTE_ACCESS, and
    // packets k and later may place nothing, nor may packets before it that were lost or resent
    function void fail_read_from(qh_msg m, int k);
      int payload;
      qh_conn_state c;
      bit later;
      payload = 1 << model.nodes[m.dst].max_payload_log2;
      m.fail_packet = k;
      m.exp_status = CQE_REMOTE_ACCESS;
      c = model.nodes[m.src].conns[m.conn];
      c.errored = 1;
      if (m.length > k * payload) release_bytes(m, longint'(k * payload), m.length - k * payload);
      foreach (m.rsp_resent[j]) if (j < k) release_packet(m, j);
      later = 0;
      foreach (c.pending[i]) begin
        if (c.pending[i] == m) later = 1;
        else if (later && c.pending[i].exp_status == CQE_OK) begin
          c.pending[i].exp_status = CQE_FLUSHED;
          release_message(c.pending[i]);
        end
      end
    endfunction

    // Every byte of message m becomes optional
    function void release_message(qh_msg m);
      int sink;
      sink = (m.opcode == WQE_READ) ? m.src : m.dst;
      if (!expect_lines.exists(sink)) return;
      foreach (expect_lines[sink][line_no]) begin
        qh_line_exp l;
        l = expect_lines[sink][line_no];
        for (int b = 0; b < 64; b++) begin
          if (!l.required[b] || l.msg[b] != m.id) continue;
          l.required[b] = 0;
          l.optional[b] = 1;
          m.bytes_required--;
        end
      end
    endfunction

    // A response names its request PSN in aux and carries the requester's sink as its key and
    // offset, packet k of a read at loffset + k * P
    function void on_response_frame(int src, qh_hdr_t hdr);
      qh_msg m;
      int requester;
      longint unsigned key;
      longint unsigned offset;
      int payload;
      int k;
      int length;
      requester = model.node_of_id(int'(hdr.dst_node));
      key = request_key(requester, int'(hdr.dst_conn), hdr.aux[23:0]);
      if (!request_at.exists(key)) begin
        error_kind("wire", $sformatf("wire: node %0d conn %0d response %h names request %h, which no request carried",
                                     src, hdr.src_conn, hdr.psn, hdr.aux[23:0]));
        return;
      end
      m = request_at[key];
      if (int'(hdr.src_conn) != m.peer_conn || (hdr.opcode == OP_ATOMIC_RESP) != (m.opcode != WQE_READ))
        error_kind("wire", $sformatf("wire: node %0d conn %0d response opcode %h for wqe %0d of node %0d conn %0d",
                                     src, hdr.src_conn, hdr.opcode, m.wqe_index, m.src, m.conn));
      if (hdr.flags.retrans && m.opcode == WQE_READ) note_resent(hdr);
      if (hdr.flags.nak) begin
        if (hdr.len != 0 || hdr.aux[27:24] != 4'd1)
          error_kind("wire", $sformatf("wire: node %0d error packet with len %0d status %0d", src,
                                       hdr.len, hdr.aux[27:24]));
        if (m.opcode == WQE_READ && hdr.roffset >= ROFF_W'(m.loffset))
          check_error_order(src, hdr, key,
                            int'((longint'(hdr.roffset) - m.loffset) >> model.nodes[src].max_payload_log2));
        return;
      end
      if (hdr.rkey != m.lkey || hdr.aux[27:24] != 0) begin
        error_kind("wire", $sformatf("wire: node %0d conn %0d response for wqe %0d carries key %h aux %h, expected key %h",
                                     src, hdr.src_conn, m.wqe_index, hdr.rkey, hdr.aux, m.lkey));
        return;
      end
      offset = longint'(hdr.roffset) - m.loffset;
      if (m.opcode != WQE_READ) begin
        if (hdr.len != 8 || offset != 0)
          error_kind("wire", $sformatf("wire: node %0d atomic response for wqe %0d with len %0d at offset %0d",
                                       src, m.wqe_index, hdr.len, offset));
        return;
      end
      payload = 1 << model.nodes[src].max_payload_log2;
      k = int'(offset / payload);
      length = (m.length - k * payload < payload) ? m.length - k * payload : payload;
      check_error_order(src, hdr, key, k);
      if (longint'(hdr.roffset) < m.loffset || offset % payload != 0 ||
          (m.length != 0 && k * payload >= m.length) || int'(hdr.len) != length ||
          hdr.flags.last != (k * payload + length == m.length) || hdr.flags.first != (k == 0))
        error_kind("wire", $sformatf("wire: node %0d read response for wqe %0d (%0d bytes, P %0d) at offset %0d with len %0d, first %0d, last %0d",
                                     src, m.wqe_index, m.length, payload, offset, hdr.len,
                                     hdr.flags.first, hdr.flags.last));
    endfunction

    // One W beat accepted by a host memory
    function void on_write_beat(int node, longint unsigned line_no, bit [511:0] data,
                                bit [63:0] strb);
      qh_line_exp l;
      bit have;
      if (on_ring_beat(node, line_no, data, strb)) return;
      if (on_atomic_beat(node, line_no, data, strb)) return;
      have = expect_lines.exists(node) && expect_lines[node].exists(line_no);
      if (have) l = expect_lines[node][line_no];
      for (int b = 0; b < 64; b++) begin
        longint unsigned addr;
        if (!strb[b]) continue;
        addr = line_no * 64 + b;
        if (have && (l.required[b] || l.optional[b])) begin
          if (l.written[b])
            error($sformatf("node %0d: byte %h of message %0d written twice", node, addr, l.msg[b]));
          else if (data[b*8+:8] != l.data[b]) begin
            error_kind("data", $sformatf("node %0d: byte %h of message %0d is %h, expected %h", node,
                                         addr, l.msg[b], data[b*8+:8], l.data[b]));
            if (kind_count["data"] <= 3) explain(node, addr, data, b, model.msgs[l.msg[b]]);
          end
          l.written[b] = 1;
        end else if (!on_sink_byte(node, addr, data[b*8+:8]) && !is_allowed(node, addr)) begin
          error($sformatf("node %0d: write to %h outside every expected destination", node, addr));
          break;
        end
      end
      check_cqe_beat(node, line_no, data, strb);
      check_nq_beat(node, line_no, data, strb);
    endfunction

    // B response returned to the design
    function void on_write_landed(int node, longint unsigned line_no, bit [63:0] strb);
      qh_line_exp l;
      count_answered(node, line_no, strb);
      on_ring_landed(node, line_no, strb);
      if (sink_msg.exists(node))
        for (int b = 0; b < 64; b++)
          if (strb[b] && sink_msg[node].exists(line_no * 64 + b)) begin
            qh_msg m;
            m = sink_msg[node][line_no * 64 + b];
            if (m.exp_status == CQE_OK) m.bytes_landed++;
          end
      if (!expect_lines.exists(node) || !expect_lines[node].exists(line_no)) return;
      l = expect_lines[node][line_no];
      for (int b = 0; b < 64; b++) begin
        if (!strb[b] || !l.written[b] || l.landed[b]) continue;
        l.landed[b] = 1;
        bytes_landed++;
        if (!node_bytes.exists(node)) begin
          node_bytes[node] = 0;
          first_landed[node] = cycle;
        end
        node_bytes[node]++;
        last_landed[node] = cycle;
        if (l.required[b]) model.msgs[l.msg[b]].bytes_landed++;
      end
    endfunction

    function void check_cqe_beat(int node, longint unsigned line_no, bit [511:0] data,
                                 bit [63:0] strb);
      qh_node_state n;
      n = model.nodes[node];
      foreach (n.cqs[q]) begin
        qh_cq_state c;
        longint unsigned addr;
        c = n.cqs[q];
        addr = line_no * 64;
        if (addr + 64 <= c.base || addr >= c.base + (longint'(32) << c.size_log2)) continue;
        for (int h = 0; h < 2; h++) begin
          bit [31:0] s;
          s = strb[h*32+:32];
          if (s == 0) continue;
          if (s != '1) begin
            error($sformatf("node %0d: partial write of a completion entry at %h", node,
                            addr + h * 32));
            continue;
          end
          on_cqe(node, c, int'((addr + h * 32 - c.base) >> 5), qh_cqe_t'(data[h*256+:256]));
        end
      end
    endfunction

    function void on_cqe(int node, qh_cq_state c, int slot, qh_cqe_t e);
      qh_node_state n;
      qh_conn_state cs;
      qh_msg m;
      int size;
      bit phase;
      n = model.nodes[node];
      size = 1 << c.size_log2;
      phase = ((c.written >> c.size_log2) & 1) == 0;
      if (slot != c.written % size)
        error($sformatf("node %0d cq %0d: entry written at slot %0d, expected %0d", node, c.num,
                        slot, c.written % size));
      if (e.phase != phase)
        error($sformatf("node %0d cq %0d: phase %0d at slot %0d", node, c.num, e.phase, slot));
      c.written++;
      completions++;
      if (e.opcode == CQE_OP_RECV_NOTIFY) begin
        on_notify(node, c, e);
        return;
      end
      if (e.opcode == CQE_OP_RECV_SEND) begin
        on_recv_send(node, c, e);
        return;
      end
      if (e.opcode >= 8'h80) begin
        error($sformatf("node %0d cq %0d: unexpected receive completion opcode %h conn %0d", node,
                        c.num, e.opcode, e.conn));
        return;
      end
      if (!n.conns.exists(int'(e.conn))) begin
        error($sformatf("node %0d: completion for unknown connection %0d", node, e.conn));
        return;
      end
      cs = n.conns[int'(e.conn)];
      if (cs.pending.size() == 0) begin
        error($sformatf("node %0d conn %0d: completion with nothing outstanding (wqe %0d)", node,
                        e.conn, e.wqe_index));
        return;
      end
      m = cs.pending.pop_front();
      m.done = 1;
      m.done_cycle = cycle;
      if (cs.scq != c.num)
        error($sformatf("node %0d conn %0d: completion in cq %0d, expected cq %0d", node, e.conn,
                        c.num, cs.scq));
      if (e.wqe_index != WQE_IDX_W'(m.wqe_index))
        error($sformatf("node %0d conn %0d: completion for wqe %0d, expected wqe %0d", node, e.conn,
                        e.wqe_index, m.wqe_index));
      if (m.fields_lost) begin
        if (e.wr_id != 0 || e.length != 0)
          error_kind("wr_id", $sformatf("node %0d conn %0d wqe %0d: wr_id %h length %0d after a failed WQE read, expected both zero",
                                        node, e.conn, m.wqe_index, e.wr_id, e.length));
      end else if (e.wr_id != m.wr_id || e.length != 32'(m.length)) begin
        bit refilled;
        refilled = set_refilled(node, int'(e.conn), m.post_cycle);
        if (e.wr_id == 0 && e.length == 0 && refilled) fields_zeroed++;
        error_kind("wr_id", $sformatf("node %0d conn %0d wqe %0d: wr_id %h length %0d, expected %h and %0d%s",
                                      node, e.conn, m.wqe_index, e.wr_id, e.length, m.wr_id,
                                      m.length, refilled ? ", another connection of its set was read since the post" : ""));
      end
      m.seen_status = int'(e.status);
      if (m.peer_reset) begin
        // Its peer was reset: OK, then at most one retry-limit failure, then flushed
        if (!(e.status inside {CQE_OK, CQE_RETRY_EXCEEDED, CQE_FLUSHED}) ||
            (cs.reset_failed && e.status != CQE_FLUSHED))
          error($sformatf("node %0d conn %0d wqe %0d: status %0d after the peer's reset", node,
                          e.conn, m.wqe_index, e.status));
        if (e.status != CQE_OK) cs.reset_failed = 1;
      end else if (m.may_flush && e.status == CQE_FLUSHED) begin
        m.flushed_early = 1;
      end else if (e.status != 8'(m.exp_status))
        error($sformatf("node %0d conn %0d wqe %0d: status %0d, expected %0d", node, e.conn,
                        m.wqe_index, e.status, m.exp_status));
      if (e.opcode != m.opcode)
        error($sformatf("node %0d conn %0d wqe %0d: opcode %h, expected %h", node, e.conn,
                        m.wqe_index, e.opcode, m.opcode));
      if (m.exp_status == CQE_OK && e.status == CQE_OK && m.bytes_landed != m.bytes_required)
        error($sformatf("node %0d conn %0d wqe %0d: completed with %0d of %0d bytes placed", node,
                        e.conn, m.wqe_index, m.bytes_landed, m.bytes_required));
    endfunction

    // Payload written into a ring slot: only a slot the block holds, every byte once
    function bit on_ring_beat(int node, longint unsigned line_no, bit [511:0] data,
                              bit [63:0] strb);
      qh_node_state n;
      n = model.nodes[node];
      foreach (n.rings[i]) begin
        qh_ring_state r;
        r = n.rings[i];
        if (!r.holds(line_no * 64)) continue;
        for (int b = 0; b < 64; b++) begin
          longint unsigned offset;
          int slot;
          int index;
          if (!strb[b]) continue;
          offset = line_no * 64 + b - r.base;
          slot = int'(offset >> r.slot_log2);
          index = int'(offset & ((longint'(1) << r.slot_log2) - 1));
          if (!r.slot_state.exists(slot) || r.slot_state[slot] != 1) begin
            error_kind("slot", $sformatf("node %0d ring %0d: write into slot %0d, which the block does not hold",
                                         node, r.num, slot));
            return 1;
          end
          if (r.slot_data.exists(slot) && r.slot_data[slot].exists(index))
            error_kind("slot", $sformatf("node %0d ring %0d: byte %0d of slot %0d written twice",
                                         node, r.num, index, slot));
          r.slot_data[slot][index] = data[b*8+:8];
        end
        return 1;
      end
      return 0;
    endfunction

    function void on_ring_landed(int node, longint unsigned line_no, bit [63:0] strb);
      qh_node_state n;
      n = model.nodes[node];
      foreach (n.rings[i]) begin
        qh_ring_state r;
        r = n.rings[i];
        if (!r.holds(line_no * 64)) continue;
        for (int b = 0; b < 64; b++) begin
          longint unsigned offset;
          int slot;
          if (!strb[b]) continue;
          offset = line_no * 64 + b - r.base;
          slot = int'(offset >> r.slot_log2);
          r.slot_landed[slot][int'(offset & ((longint'(1) << r.slot_log2) - 1))] = 1;
          bytes_landed++;
        end
      end
    endfunction

    // Receive entry of a send: in PSN order per connection, naming a slot that holds exactly
    // the payload, every byte of it answered
    function void on_recv_send(int node, qh_cq_state c, qh_cqe_t e);
      qh_conn_state cs;
      qh_ring_state r;
      qh_msg m;
      bit [255:0] raw;
      int slot;
      int ring;
      int bad;
      raw = e;
      slot = int'(raw[175:160]);
      ring = int'(raw[181:176]);
      if (!model.nodes[node].conns.exists(int'(e.conn))) begin
        error($sformatf("node %0d: receive entry of a send for unknown connection %0d", node,
                        e.conn));
        return;
      end
      cs = model.nodes[node].conns[int'(e.conn)];
      if (cs.recv_pending.size() == 0) begin
        error($sformatf("node %0d conn %0d: unexpected receive entry of a send (slot %0d)", node,
                        e.conn, slot));
        return;
      end
      m = cs.recv_pending.pop_front();
      r = model.nodes[node].rings[cs.rring];
      if (c.num != r.cq)
        error($sformatf("node %0d conn %0d: send received in cq %0d, ring %0d reports to cq %0d",
                        node, e.conn, c.num, r.num, r.cq));
      if (e.status != CQE_OK || e.length != 32'(m.length) || e.imm != m.imm || ring != cs.rring ||
          int'(raw[203:192]) != model.nodes[m.src].node_id || int'(raw[223:208]) != m.conn)
        error($sformatf("node %0d conn %0d: send entry status %0d length %0d imm %h ring %0d from %h/%0d, expected wqe %0d of node %0d conn %0d: length %0d imm %h ring %0d",
                        node, e.conn, e.status, e.length, e.imm, ring, raw[203:192], raw[223:208],
                        m.wqe_index, m.src, m.conn, m.length, m.imm, cs.rring));
      if (raw[63:0] != 0 || raw[191:182] != 0 || raw[207:204] != 0 || raw[254:224] != 0)
        error($sformatf("node %0d conn %0d: send entry has non-zero reserved bits (%h)", node,
                        e.conn, raw));
      if (!r.slot_state.exists(slot) || r.slot_state[slot] != 1) begin
        error($sformatf("node %0d conn %0d: send entry names slot %0d of ring %0d, which the block does not hold",
                        node, e.conn, slot, r.num));
        return;
      end
      bad = 0;
      for (int i = 0; i < m.length; i++) begin
        if (!r.slot_data.exists(slot) || !r.slot_data[slot].exists(i) ||
            r.slot_data[slot][i] != m.send_data[i] || !r.slot_landed[slot].exists(i)) begin
          bad++;
          if (bad <= 3)
            error($sformatf("node %0d ring %0d slot %0d: byte %0d of wqe %0d (node %0d conn %0d) %s",
                            node, r.num, slot, i, m.wqe_index, m.src, m.conn,
                            !r.slot_data.exists(slot) || !r.slot_data[slot].exists(i) ?
                            "not written" : !r.slot_landed[slot].exists(i) ?
                            "not answered before the entry" :
                            $sformatf("is %h, expected %h", r.slot_data[slot][i],
                                      m.send_data[i])));
        end
      end
      if (r.slot_data.exists(slot) && r.slot_data[slot].size() > m.length)
        error($sformatf("node %0d ring %0d slot %0d: %0d bytes written for a send of %0d",
                        node, r.num, slot, r.slot_data[slot].size(), m.length));
      r.slot_state[slot] = 2;
      r.slot_data.delete(slot);
      r.slot_landed.delete(slot);
      r.reported++;
      r.to_return.push_back(slot);
      m.slot = slot;
      m.received = 1;
    endfunction

    // Receive side of a write with notification
    function void on_notify(int node, qh_cq_state c, qh_cqe_t e);
      qh_conn_state cs;
      qh_msg m;
      int payload;
      int last_len;
      if (!model.nodes[node].conns.exists(int'(e.conn))) begin
        error($sformatf("node %0d: notification for unknown connection %0d", node, e.conn));
        return;
      end
      cs = model.nodes[node].conns[int'(e.conn)];
      if (cs.notify_pending.size() == 0) begin
        error($sformatf("node %0d conn %0d: unexpected notification (imm %h)", node, e.conn, e.imm));
        return;
      end
      m = cs.notify_pending.pop_front();
      m.notified = 1;
      payload = 1 << model.nodes[m.src].max_payload_log2;
      last_len = (m.length == 0) ? 0 : m.length - ((m.length - 1) / payload) * payload;
      if (cs.rcq != c.num)
        error($sformatf("node %0d conn %0d: notification in cq %0d, expected %0d", node, e.conn,
                        c.num, cs.rcq));
      if (e.imm != m.imm || e.length != 32'(last_len) || e.status != CQE_OK || e.wr_id != 0)
        error($sformatf("node %0d conn %0d: notification imm %h length %0d status %0d wr_id %h, expected imm %h length %0d",
                        node, e.conn, e.imm, e.length, e.status, e.wr_id, m.imm, last_len));
      foreach (model.msgs[i]) begin
        qh_msg earlier;
        earlier = model.msgs[i];
        if (earlier.id > m.id) break;
        if (earlier.src != m.src || earlier.conn != m.conn || earlier.aborted || earlier.peer_reset)
          continue;
        if (earlier.exp_status == CQE_OK && earlier.bytes_landed != earlier.bytes_required)
          error($sformatf("node %0d conn %0d: notification of message %0d before message %0d is placed",
                          node, e.conn, m.id, earlier.id));
      end
    endfunction

    int scan_from;
    // Notification entries and interrupt writes seen at a host memory
    function void check_nq_beat(int node, longint unsigned line_no, bit [511:0] data,
                                bit [63:0] strb);
      qh_node_state n;
      n = model.nodes[node];
      if (line_no == (n.int_addr >> 6) && strb != 0) begin
        int lane;
        lane = int'(n.int_addr[5:2]);
        if (strb != 64'hF << (lane * 4))
          error($sformatf("node %0d: error interrupt with strobes %h", node, strb));
        n.err_irqs++;
        n.err_irq_cycle = cycle;
      end
      foreach (n.nqs[q]) begin
        qh_nq_state nq;
        longint unsigned addr;
        nq = n.nqs[q];
        addr = line_no * 64;
        if (line_no == (nq.int_addr >> 6) && strb != 0) on_nq_irq(node, nq, data, strb);
        if (addr + 64 <= nq.base || addr >= nq.base + (longint'(8) << nq.size_log2)) continue;
        for (int h = 0; h < 8; h++) begin
          bit [7:0] s;
          s = strb[h*8+:8];
          if (s == 0) continue;
          if (s != '1) begin
            error($sformatf("node %0d nq %0d: partial write of a notification entry", node, q));
            continue;
          end
          on_nqe(node, nq, int'((addr + h * 8 - nq.base) >> 3), qh_nqe_t'(data[h*64+:64]));
        end
      end
    endfunction

    function void on_nqe(int node, qh_nq_state nq, int slot, qh_nqe_t e);
      qh_node_state n;
      qh_cq_state c;
      bit phase;
      n = model.nodes[node];
      phase = ((nq.written >> nq.size_log2) & 1) == 0;
      if (slot != nq.written % (1 << nq.size_log2))
        error($sformatf("node %0d nq %0d: entry written at slot %0d, expected %0d", node, nq.num,
                        slot, nq.written % (1 << nq.size_log2)));
      if (e.phase != phase)
        error($sformatf("node %0d nq %0d: phase %0d at slot %0d", node, nq.num, e.phase, slot));
      nq.written++;
      nq.entry_cycle.push_back(cycle);
      if (!n.cqs.exists(int'(e.cq))) begin
        error($sformatf("node %0d nq %0d: notification for cq %0d, which is not set up", node,
                        nq.num, e.cq));
        return;
      end
      c = n.cqs[int'(e.cq)];
      if (c.nq != nq.num)
        error($sformatf("node %0d: notification of cq %0d in nq %0d, expected nq %0d", node, c.num,
                        nq.num, c.nq));
      if (!c.armed)
        error($sformatf("node %0d nq %0d: notification of cq %0d, which is not armed", node,
                        nq.num, c.num));
      else if (c.answered == c.answered_at_arm)
        error($sformatf("node %0d nq %0d: notification of cq %0d before a completion entry of it was answered",
                        node, nq.num, c.num));
      c.armed = 0;
    endfunction

    function void on_nq_irq(int node, qh_nq_state nq, bit [511:0] data, bit [63:0] strb);
      int lane;
      lane = int'(nq.int_addr[5:2]);
      if (strb != 64'hF << (lane * 4) || data[lane*32+:32] != nq.int_data)
        error($sformatf("node %0d nq %0d: interrupt writes %h with strobes %h, expected %h in lane %0d",
                        node, nq.num, data[lane*32+:32], strb, nq.int_data, lane));
      nq.irqs++;
      nq.irq_cycle.push_back(cycle);
      nq.irq_first.push_back(nq.answered_at_irq);
      nq.irq_covered.push_back(nq.answered - nq.answered_at_irq);
      nq.answered_at_irq = nq.answered;
    endfunction

    // B responses of completion and notification entries
    function void count_answered(int node, longint unsigned line_no, bit [63:0] strb);
      qh_node_state n;
      longint unsigned addr;
      n = model.nodes[node];
      addr = line_no * 64;
      foreach (n.cqs[q]) begin
        qh_cq_state c;
        c = n.cqs[q];
        if (addr + 64 <= c.base || addr >= c.base + (longint'(32) << c.size_log2)) continue;
        for (int h = 0; h < 2; h++) if (strb[h*32+:32] != 0) c.answered++;
      end
      foreach (n.nqs[q]) begin
        qh_nq_state nq;
        nq = n.nqs[q];
        if (addr + 64 <= nq.base || addr >= nq.base + (longint'(8) << nq.size_log2)) continue;
        for (int h = 0; h < 8; h++)
          if (strb[h*8+:8] != 0) begin
            nq.answered++;
            nq.answer_cycle.push_back(cycle);
          end
      end
    endfunction

    // Address handshakes of interrupt writes
    function void on_aw(int node, longint unsigned addr);
      foreach (model.nodes[node].rings[r]) begin
        qh_ring_state g;
        g = model.nodes[node].rings[r];
        if (!g.holds(addr)) continue;
        g.free_at_take.push_back(g.handed - g.take_cycle.size());
        g.take_cycle.push_back(cycle);
      end
      foreach (model.nodes[node].nqs[q])
        if ((addr >> 6) == (model.nodes[node].nqs[q].int_addr >> 6))
          model.nodes[node].nqs[q].irq_aw_cycle.push_back(cycle);
    endfunction

    // Completions of a connection that a full queue dropped: whatever is still pending
    function int drop_pending(int node, int conn);
      qh_conn_state cs;
      int count;
      cs = model.nodes[node].conns[conn];
      count = cs.pending.size();
      foreach (cs.pending[i]) begin
        cs.pending[i].done = 1;
        cs.pending[i].cqe_dropped = 1;
      end
      cs.pending.delete();
      return count;
    endfunction

    // Reset of one instance: its own requests are lost, its peers' requests may fail
    function void reset_node(int node);
      foreach (model.msgs[i]) begin
        qh_msg m;
        m = model.msgs[i];
        if (m.done || m.aborted) continue;
        if (m.src == node) m.aborted = 1;
        else if (m.dst == node) m.peer_reset = 1;
      end
      foreach (model.nodes[node].conns[c]) begin
        model.nodes[node].conns[c].pending.delete();
        model.nodes[node].conns[c].notify_pending.delete();
        model.nodes[node].conns[c].recv_pending.delete();
      end
    endfunction

    function int outstanding();
      int count;
      count = 0;
      while (scan_from < model.msgs.size() &&
             (model.msgs[scan_from].done || model.msgs[scan_from].aborted))
        scan_from++;
      for (int i = scan_from; i < model.msgs.size(); i++)
        if (!model.msgs[i].done && !model.msgs[i].aborted) count++;
      return count;
    endfunction

    // Forget the lines of a completed message, so that long runs keep a bounded memory. A late
    // write to a forgotten line is still caught, as a write outside every expected destination.
    function void retire(qh_msg m);
      qh_node_state d;
      longint unsigned line_no;
      longint unsigned seen[longint unsigned];
      if (!m.done || m.retired || m.exp_status != CQE_OK || m.length == 0 || m.opcode == WQE_SEND ||
          model.is_read_or_atomic(m.opcode))
        return;
      d = model.nodes[m.dst];
      for (int i = 0; i < m.length; i += 64) begin
        line_no = model.translate(d, m.rkey, m.roffset + i) >> 6;
        seen[line_no] = 1;
      end
      line_no = model.translate(d, m.rkey, m.roffset + m.length - 1) >> 6;
      seen[line_no] = 1;
      foreach (seen[l]) begin
        qh_line_exp e;
        bit own;
        if (!expect_lines[m.dst].exists(l)) continue;
        e = expect_lines[m.dst][l];
        own = 1;
        for (int b = 0; b < 64; b++)
          if ((e.required[b] || e.optional[b]) && e.msg[b] != m.id && !model.msgs[e.msg[b]].retired)
            own = 0;
        if (!own) continue;
        expect_lines[m.dst].delete(l);
        d.mem.lines.delete(l);
      end
      m.retired = 1;
    endfunction

    // Reset of the instances: what was in flight may or may not have landed
    function void abort_all();
      foreach (model.msgs[i]) if (!model.msgs[i].done) model.msgs[i].aborted = 1;
      foreach (model.nodes[n]) foreach (model.nodes[n].conns[c]) begin
        model.nodes[n].conns[c].pending.delete();
        model.nodes[n].conns[c].notify_pending.delete();
        model.nodes[n].conns[c].recv_pending.delete();
        model.nodes[n].conns[c].errored = 0;
      end
    endfunction

    function void final_check();
      int missing;
      missing = 0;
      foreach (model.msgs[i]) begin
        qh_msg m;
        m = model.msgs[i];
        if (!m.done && !m.aborted)
          error($sformatf("node %0d conn %0d wqe %0d (%0d bytes) never completed", m.src, m.conn,
                          m.wqe_index, m.length));
        if (m.opcode == WQE_WRITE_NOTIFY && m.exp_status == CQE_OK && !m.notified && !m.aborted)
          error($sformatf("node %0d conn %0d: notification of wqe %0d never written", m.dst,
                          m.peer_conn, m.wqe_index));
        if (m.opcode == WQE_SEND && m.exp_status == CQE_OK && !m.received && !m.aborted &&
            !m.peer_reset)
          error($sformatf("node %0d conn %0d: send of wqe %0d (node %0d conn %0d) never reported",
                          m.dst, m.peer_conn, m.wqe_index, m.src, m.conn));
      end
      foreach (expect_lines[n]) foreach (expect_lines[n][line_no]) begin
        qh_line_exp l;
        l = expect_lines[n][line_no];
        for (int b = 0; b < 64; b++) begin
          if (!l.required[b] || l.landed[b] || model.msgs[l.msg[b]].aborted ||
              model.msgs[l.msg[b]].flushed_early)
            continue;
          if (model.msgs[l.msg[b]].peer_reset && model.msgs[l.msg[b]].seen_status != CQE_OK)
            continue;
          missing++;
          if (missing <= 5)
            error($sformatf("node %0d: byte %h of message %0d never placed", n, line_no * 64 + b,
                            l.msg[b]));
        end
      end
      if (missing > 5) error($sformatf("%0d bytes never placed in all", missing));
      foreach (model.msgs[i]) begin
        qh_msg m;
        m = model.msgs[i];
        if (!(m.opcode inside {WQE_FETCH_ADD, WQE_CMP_SWAP}) || m.exp_status != CQE_OK || m.aborted ||
            m.flushed_early || m.peer_reset && m.seen_status != CQE_OK)
          continue;
        if (m.result_bytes != 8)
          error($sformatf("node %0d conn %0d wqe %0d: %0d of 8 result bytes of the atomic placed",
                          m.src, m.conn, m.wqe_index, m.result_bytes));
        else if (!m.result_checked)
          error($sformatf("node %0d conn %0d wqe %0d: atomic returned %h but never wrote its target",
                          m.src, m.conn, m.wqe_index, {m.result[7], m.result[6], m.result[5],
                                                       m.result[4], m.result[3], m.result[2],
                                                       m.result[1], m.result[0]}));
      end
      foreach (model.nodes[n]) foreach (model.nodes[n].rings[i]) begin
        qh_ring_state r;
        r = model.nodes[n].rings[i];
        foreach (r.slot_data[slot])
          error($sformatf("node %0d ring %0d: slot %0d holds %0d bytes no receive entry named",
                          n, r.num, slot, r.slot_data[slot].size()));
      end
    endfunction
  endclass

endpackage
