// Testbench environment: knobs, fabric queues, host driver and connection setup
package qh_tb_pkg;
  import qh_pkg::*;
  import qh_model_pkg::*;

  localparam int MAX_NODES = 4;

  // Triggered once at the end of a test, before it passes or fails
  event account_report;

  // Host memory map of every node
  localparam longint unsigned CTX_BASE = 64'h0000_0001_0000_0000;
  localparam longint unsigned RGN_BASE = 64'h0000_0002_0000_0000;
  localparam longint unsigned PGL_BASE = 64'h0000_0003_0000_0000;
  localparam longint unsigned SQ_BASE = 64'h0000_0004_0000_0000;
  localparam longint unsigned CQ_RING_BASE = 64'h0000_0005_0000_0000;
  localparam longint unsigned INT_ADDR = 64'h0000_0006_0000_0000;
  localparam longint unsigned DATA_BASE = 64'h0000_0010_0000_0000;
  localparam int SQ_LOG2 = 8;
  localparam int CQ_LOG2 = 10;
  localparam int AXIL_TIMEOUT = 20000;

  import "DPI-C" function int unsigned qh_crc32_flit(
    input int unsigned crc,
    input bit [127:0] flit,
    input int unsigned nbytes
  );

  class qh_knobs;
    // Host memory, per node
    int lat_min[MAX_NODES] = '{100, 100, 100, 100};
    int lat_max[MAX_NODES] = '{400, 400, 400, 400};
    int aw_stall_pct[MAX_NODES];
    int w_stall_pct[MAX_NODES];
    int ar_stall_pct[MAX_NODES];
    int r_bubble_pct[MAX_NODES];
    int b_bubble_pct[MAX_NODES];
    longint unsigned err_lo[MAX_NODES];
    longint unsigned err_hi[MAX_NODES];
    // The next read burst that covers this line address gets rd_once_resp on that line's beat,
    // and the knob clears itself. Zero for none.
    longint unsigned rd_once_line[MAX_NODES];
    bit [1:0] rd_once_resp[MAX_NODES];
    // Write responses take wr_lat_min to wr_lat_max cycles when wr_lat_max is set, else the read
    // latency. With r_interleave the read beats of bursts with different IDs are interleaved.
    int wr_lat_min[MAX_NODES];
    int wr_lat_max[MAX_NODES];
    bit r_interleave[MAX_NODES];

    // Fabric, per link
    int path_delay[N_LINKS] = '{4, 9, 15, 22};
    int drop_ppm;
    int corrupt_ppm;
    int mark_ppm;
    int tx_stall_pct;
    int rx_bubble_pct;
    int path_jitter;
    int free_hold_min;
    int free_hold_max = 8;
    int credit_gap = 4;
    bit flit_after_reset;

    longint unsigned stall_limit = 200000;
  endclass

  class qh_frame;
    bit [127:0] flit[$];
    int vc;
    int src;
    int link;
    longint unsigned due;
  endclass

  // Targeted faults: a frame that matches every field set in a rule gets its action
  typedef enum int {
    FAULT_DROP,
    FAULT_CORRUPT_HEADER,
    FAULT_CORRUPT_PAYLOAD,
    FAULT_HOLD,
    FAULT_MARK
  } qh_fault_e;

  typedef enum int {
    FRAME_ANY,
    FRAME_DATA,
    FRAME_ACK,
    FRAME_NAK
  } qh_frame_kind_e;

  class qh_fault_rule;
    qh_fault_e action;
    qh_frame_kind_e kind = FRAME_ANY;
    int node = -1;
    int conn = -1;
    longint psn = -1;
    int opcode = -1;
    int retrans = -1;
    int last = -1;
    int path = -1;
    int skip;
    int count = 1;
    int ppm = 1000000;
    int byte_index;
    int seen;
    int hits;
    bit [PSN_W-1:0] hit_psn;
    int hit_conn;

    function new(qh_fault_e action);
      this.action = action;
    endfunction

    function bit matches_frame(int src, int link, qh_hdr_t hdr, qh_frame_kind_e frame_kind);
      if (kind != FRAME_ANY && kind != frame_kind) return 0;
      if (node >= 0 && node != src) return 0;
      if (conn >= 0 && conn != int'(hdr.src_conn)) return 0;
      if (psn >= 0 && PSN_W'(psn) != hdr.psn) return 0;
      if (opcode >= 0 && opcode != int'(hdr.opcode)) return 0;
      if (retrans >= 0 && retrans != int'(hdr.flags.retrans)) return 0;
      if (last >= 0 && last != int'(hdr.flags.last)) return 0;
      if (path >= 0 && path != link) return 0;
      return 1;
    endfunction
  endclass

  // A frame held back until its retransmission has passed
  class qh_held_frame;
    qh_frame frame;
    int port;
    int key;
    bit [PSN_W-1:0] psn;
  endclass

  // Switch between the link partners: one queue per destination port and VC
  class qh_fabric;
    qh_frame port_q[MAX_NODES*N_LINKS*N_VCS][$];
    longint unsigned last_due[MAX_NODES*N_LINKS*N_VCS];
    int frames;
    int data_frames;
    int ack_frames;
    int retrans_frames;
    int dropped;
    int corrupted;
    int marked;
    int bad_frames;
    longint unsigned payload_bytes[MAX_NODES];
    int data_from[MAX_NODES];
    int ack_from[MAX_NODES];
    int data_to[MAX_NODES];
    // Start-of-frame flits each node put on a link, and the frames a link restart took before
    // their end, from a node and towards it
    int data_started[MAX_NODES];
    int ack_started[MAX_NODES];
    int data_cut_from[MAX_NODES];
    int ack_cut_from[MAX_NODES];
    int cut_to[MAX_NODES];
    int data_cut_to[MAX_NODES];
    int injected;
    longint unsigned link_flits[MAX_NODES][N_LINKS];

    // Targeted faults and what they did
    qh_fault_rule rules[$];
    qh_held_frame held[$];
    int held_count;
    int released;
    int acks_dropped;
    int acks_corrupted;
    int naks_lost;
    int naks_unexplained;
    int unexplained_by[MAX_NODES];
    string first_unexplained[MAX_NODES];
    // Unexplained NAKs by the connection key and PSN they name, with the node that sent them and
    // where. A frame our restart cut may be found lost only after the NAK that names it.
    int unexplained_src[int][int][$];
    string unexplained_at[int][int][$];
    bit strict_naks = 1;
    // Acknowledgments without nak must carry zero in aux bits 27:0. Set by a test.
    bit check_ack_aux;
    int acks_checked;
    int acks_bad_aux;
    // Set from an instance's reset until software has rewritten its context records
    bit stale_records[MAX_NODES] = '{default: 0};
    int naks_stale = 0;
    bit trace;
    qh_scoreboard board;

    // Frames a node addresses to itself go back to its own receive links
    bit loopback;

    // Data frames from the design and start-of-frame flits as first presented, kept for tests
    // that look at them
    bit keep_frames;
    qh_frame kept[$];
    longint unsigned sop_at[MAX_NODES][$];
    bit [127:0] sop_flit[MAX_NODES][$];
    // Frames towards the design: the cycle their last flit was presented and their first flit
    longint unsigned rx_end_at[MAX_NODES][$];
    bit [127:0] rx_head[MAX_NODES][$];

    // Resent data frames by opcode
    int resent_op[int];
    // Per sending connection, keyed by node * 65536 + connection
    int resent_of[int];
    int lost_of[int];
    int resends_at[int][int];
    bit lost_at[int][int];
    bit refused_at[int][int];
    bit [PSN_W-1:0] sent_end[int];
    int data_of[int];
    bit [PSN_W-1:0] acked_to[int];
    longint unsigned ack_due[int][$];
    bit [PSN_W-1:0] ack_psn[int][$];
    bit watched[int];
    longint unsigned frame_ends[int][$];
    int in_flight[int][$];
    // Acknowledgments by node, and NAKs by reason
    int ack_to[MAX_NODES];
    int nak_from[MAX_NODES];
    int nak_to[MAX_NODES];
    int nak_reason_from[MAX_NODES][16];
    int retrans_from[MAX_NODES];

    // Cycles in which several links of one node start or end a data frame together
    int tx_multi_sop[MAX_NODES];
    int rx_multi_eop[MAX_NODES];

    // Frames open on each link, from the design and towards it, and the last cycle in which a
    // data flit crossed any link
    bit tx_open[MAX_NODES][N_LINKS];
    bit rx_open[MAX_NODES][N_LINKS];
    longint unsigned last_data_flit;

    // Transmit streams of each node: frames granted and not ended, those whose header has not
    // left, and frames granted in one grouping whose header left in another
    int granted_open[MAX_NODES][N_PATHS];
    int headers_due[MAX_NODES][N_PATHS];
    int regrouped[MAX_NODES][N_PATHS];

    // Set by a test to take the end-of-frame or start-of-frame mark off the next frame
    // delivered on a link
    bit cut_eop[MAX_NODES][N_LINKS];
    bit cut_sop[MAX_NODES][N_LINKS];

    function int port(int node, int link, int vc);
      return (node * N_LINKS + link) * N_VCS + vc;
    endfunction

    function int conn_key(int node, int conn);
      return node * 65536 + conn;
    endfunction

    // Response PSNs run in a sequence of their own, so their losses are kept apart
    function int rsp_key(int node, int conn);
      return (1 << 24) + node * 65536 + conn;
    endfunction

    function bit is_response(qh_hdr_t hdr);
      return hdr.opcode inside {OP_READ_RESP, OP_ATOMIC_RESP};
    endfunction

    // Header bit 15 of an acknowledgment: the NAK names a response PSN
    function bit names_response(qh_hdr_t hdr);
      return hdr.flags.reserved[1];
    endfunction

    function qh_fault_rule add_rule(qh_fault_e action);
      qh_fault_rule r;
      r = new(action);
      rules.push_back(r);
      return r;
    endfunction

    function void watch(int node, int conn, bit [PSN_W-1:0] first_psn);
      watched[conn_key(node, conn)] = 1;
      acked_to[conn_key(node, conn)] = first_psn;
    endfunction

    // Invert a few bits of one byte. 0xA5 leaves bit 3 alone, so that the congestion mark, which
    // the CRC does not cover, is never the only bit changed.
    function void corrupt_byte(qh_frame f, int byte_index);
      f.flit[byte_index/16][(byte_index%16)*8+:8] ^= 8'hA5;
    endfunction

    // A random bit that the CRC covers: neither the congestion mark nor the zero bytes of the
    // trailer
    function void corrupt_random(qh_frame f);
      int k;
      int unsigned b;
      k = $urandom_range(f.flit.size() - 1, 0);
      b = (k == f.flit.size() - 1) ? $urandom_range(31, 0) : $urandom_range(127, 0);
      if (k == 0 && b == HDR_CMARK_BIT) b = 0;
      f.flit[k][b] = ~f.flit[k][b];
    endfunction

    function void note_lost(int key, bit [PSN_W-1:0] psn);
      if (!lost_of.exists(key)) lost_of[key] = 0;
      lost_of[key]++;
      lost_at[key][int'(psn)] = 1;
      explain_naks(key, int'(psn));
    endfunction

    // NAKs counted as unexplained that name a packet now known lost are taken back
    function void explain_naks(int key, int psn);
      if (!unexplained_src.exists(key) || !unexplained_src[key].exists(psn)) return;
      foreach (unexplained_src[key][psn][i]) begin
        int src;
        src = unexplained_src[key][psn][i];
        naks_unexplained--;
        unexplained_by[src]--;
        $display("fabric @%0d: the NAK %s names a packet found lost since", cycle,
                 unexplained_at[key][psn][i]);
      end
      unexplained_src[key].delete(psn);
      unexplained_at[key].delete(psn);
      foreach (first_unexplained[n]) first_unexplained[n] = "";
      foreach (unexplained_src[k]) begin
        foreach (unexplained_src[k][p]) begin
          foreach (unexplained_src[k][p][i]) begin
            int src;
            src = unexplained_src[k][p][i];
            if (first_unexplained[src] == "") first_unexplained[src] = unexplained_at[k][p][i];
          end
        end
      end
    endfunction

    function int key_of(int src, qh_hdr_t hdr);
      return is_response(hdr) ? rsp_key(src, int'(hdr.src_conn)) : conn_key(src, int'(hdr.src_conn));
    endfunction

    function void started(int src, bit [127:0] sop_flit);
      qh_hdr_t hdr;
      hdr = qh_hdr_t'({128'd0, sop_flit});
      if (hdr.opcode == OP_ACK) ack_started[src]++;
      else data_started[src]++;
    endfunction

    // A frame of node src that a link restart took before its end, known by its first flit,
    // which holds the opcode, the source connection and the PSN
    function void cut_from(int src, bit [127:0] sop_flit);
      qh_hdr_t hdr;
      hdr = qh_hdr_t'({128'd0, sop_flit});
      if (hdr.opcode == OP_ACK) begin
        ack_cut_from[src]++;
        return;
      end
      data_cut_from[src]++;
      note_lost(key_of(src, hdr), hdr.psn);
    endfunction

    // A frame towards node dst that our restart cut after its first flit, which dst drops as a
    // framing drop
    function void cut_towards(int dst, qh_frame f);
      qh_hdr_t hdr;
      hdr = qh_hdr_t'({f.flit[1], f.flit[0]});
      cut_to[dst]++;
      if (hdr.opcode == OP_ACK) return;
      data_cut_to[dst]++;
      if (f.src < 0) return;
      note_lost(key_of(f.src, hdr), hdr.psn);
      if (board != null) board.on_data_lost(f.src, f.flit);
    endfunction

    // Accounting seen at the switch input, before any fault
    function void account(int src, int dst, qh_hdr_t hdr, qh_frame_kind_e frame_kind);
      int key;
      qh_ack_aux_t aux;
      if (frame_kind == FRAME_DATA) begin
        key = is_response(hdr) ? rsp_key(src, int'(hdr.src_conn)) : conn_key(src, int'(hdr.src_conn));
        if (hdr.flags.retrans) begin
          if (!resent_op.exists(int'(hdr.opcode))) resent_op[int'(hdr.opcode)] = 0;
          resent_op[int'(hdr.opcode)]++;
          if (!resent_of.exists(key)) resent_of[key] = 0;
          resent_of[key]++;
          if (!resends_at[key].exists(int'(hdr.psn))) resends_at[key][int'(hdr.psn)] = 0;
          resends_at[key][int'(hdr.psn)]++;
        end
        if (!sent_end.exists(key) || PSN_W'(hdr.psn + 1 - sent_end[key]) < PSN_W'(1 << 23))
          sent_end[key] = hdr.psn + 1;
        if (!data_of.exists(key)) data_of[key] = 0;
        data_of[key]++;
        if (watched.exists(key)) begin
          while (ack_due[key].size() != 0 && ack_due[key][0] <= cycle) begin
            void'(ack_due[key].pop_front());
            acked_to[key] = ack_psn[key].pop_front();
          end
          frame_ends[key].push_back(cycle);
          in_flight[key].push_back(int'(PSN_W'(sent_end[key] - acked_to[key])));
        end
      end
      if (frame_kind == FRAME_ACK && check_ack_aux) begin
        acks_checked++;
        if (hdr.aux[27:0] != 28'd0) begin
          acks_bad_aux++;
          if (acks_bad_aux == 1 && board != null)
            board.error($sformatf("node %0d conn %0d: acknowledgment of psn %h without nak has aux %h",
                                  src, hdr.src_conn, hdr.psn, hdr.aux));
        end
      end
      // A packet refused with retry later was never marked, so a later packet may name it lost
      if (frame_kind == FRAME_NAK) begin
        aux = qh_ack_aux_t'(hdr.aux);
        key = names_response(hdr) ? rsp_key(dst, int'(hdr.dst_conn)) :
            conn_key(dst, int'(hdr.dst_conn));
        // A packet the receiver refused is not received either, so its successor on the path may
        // NAK it as lost
        if (aux.reason inside {NAK_RETRY_LATER, NAK_ACCESS}) refused_at[key][int'(aux.nak_psn)] = 1;
        if (aux.reason == NAK_LOST && !(lost_at.exists(key) && lost_at[key].exists(int'(aux.nak_psn))) &&
            !(refused_at.exists(key) && refused_at[key].exists(int'(aux.nak_psn))) &&
            stale_records[src]) begin
          // A frame from before the reset met the record left in host memory
          naks_stale++;
          $display("fabric @%0d: node %0d conn %0d NAKs psn %h lost from a record of before its reset",
                   cycle, src, hdr.src_conn, aux.nak_psn);
        end else if (aux.reason == NAK_LOST &&
            !(lost_at.exists(key) && lost_at[key].exists(int'(aux.nak_psn))) &&
            !(refused_at.exists(key) && refused_at[key].exists(int'(aux.nak_psn)))) begin
          naks_unexplained++;
          if (unexplained_by[src] == 0)
            first_unexplained[src] = $sformatf("@%0d conn %0d psn %h", cycle, hdr.src_conn,
                                               aux.nak_psn);
          unexplained_by[src]++;
          unexplained_src[key][int'(aux.nak_psn)].push_back(src);
          unexplained_at[key][int'(aux.nak_psn)].push_back(
              $sformatf("@%0d conn %0d psn %h", cycle, hdr.src_conn, aux.nak_psn));
          if (naks_unexplained <= 3)
            $display("fabric @%0d: node %0d conn %0d NAKs psn %h lost, which the fabric did not lose",
                     cycle, src, hdr.src_conn, aux.nak_psn);
        end
      end
    endfunction

    function void forward(qh_knobs knobs, int src, int link, int dst, int vc, bit [127:0] flits[$],
                          bit data_frame);
      qh_frame f;
      qh_hdr_t hdr;
      qh_frame_kind_e frame_kind;
      int p;
      int key;
      bit drop;
      bit hold;
      bit damaged;
      hdr = qh_hdr_t'({flits[1], flits[0]});
      frame_kind = data_frame ? FRAME_DATA : hdr.flags.nak ? FRAME_NAK : FRAME_ACK;
      key = !data_frame ? conn_key(dst, int'(hdr.dst_conn)) :
          is_response(hdr) ? rsp_key(src, int'(hdr.src_conn)) : conn_key(src, int'(hdr.src_conn));
      account(src, dst, hdr, frame_kind);
      if (data_frame && board != null) board.on_data_frame(src, flits);
      if (data_frame && hdr.flags.retrans) retrans_from[src]++;
      if (frame_kind == FRAME_NAK) begin
        qh_ack_aux_t nak_aux;
        nak_aux = qh_ack_aux_t'(hdr.aux);
        nak_from[src]++;
        nak_reason_from[src][nak_aux.reason]++;
      end
      if (trace)
        $display("fabric @%0d: node %0d link %0d %s conn %0d psn %h%s%s aux %h", cycle, src, link,
                 frame_kind.name(), hdr.src_conn, hdr.psn, hdr.flags.retrans ? " retrans" : "",
                 hdr.flags.last ? " last" : "", hdr.aux);
      if (keep_frames && data_frame) begin
        qh_frame k;
        k = new();
        k.flit = flits;
        k.vc = vc;
        k.src = src;
        k.link = link;
        k.due = cycle;
        kept.push_back(k);
      end
      f = new();
      f.flit = flits;
      f.vc = vc;
      f.src = src;
      f.link = link;
      p = port(dst, link, vc);

      // Rules first, then the random knobs
      foreach (rules[i]) begin
        qh_fault_rule r;
        r = rules[i];
        if (!r.matches_frame(src, link, hdr, frame_kind)) continue;
        r.seen++;
        if (r.seen <= r.skip || (r.count >= 0 && r.hits >= r.count)) continue;
        if ($urandom_range(999999, 0) >= r.ppm) continue;
        r.hits++;
        r.hit_psn = hdr.psn;
        r.hit_conn = int'(hdr.src_conn);
        case (r.action)
          FAULT_DROP: drop = 1;
          FAULT_HOLD: hold = 1;
          FAULT_MARK: begin
            f.flit[0][HDR_CMARK_BIT] = 1'b1;
            marked++;
          end
          FAULT_CORRUPT_HEADER: begin
            corrupt_byte(f, r.byte_index % HDR_BYTES);
            damaged = 1;
            if (data_frame) begin
              corrupted++;
              note_lost(key, hdr.psn);
            end else acks_corrupted++;
          end
          FAULT_CORRUPT_PAYLOAD: begin
            if (hdr.len == 0) corrupt_byte(f, r.byte_index % HDR_BYTES);
            else corrupt_byte(f, HDR_BYTES + r.byte_index % int'(hdr.len));
            damaged = 1;
            if (data_frame) begin
              corrupted++;
              note_lost(key, hdr.psn);
            end else acks_corrupted++;
          end
          default: ;
        endcase
      end
      if (data_frame && !drop && !hold && $urandom_range(999999, 0) < knobs.drop_ppm) drop = 1;
      if (data_frame && board != null && (drop || hold || damaged)) board.on_data_lost(src, flits);
      if (drop) begin
        if (data_frame) begin
          dropped++;
          note_lost(key, hdr.psn);
        end else begin
          acks_dropped++;
          if (frame_kind == FRAME_NAK) naks_lost++;
        end
        return;
      end
      if (hold) begin
        qh_held_frame h;
        h = new();
        h.frame = f;
        h.port = p;
        h.key = key;
        h.psn = hdr.psn;
        held.push_back(h);
        held_count++;
        note_lost(key, hdr.psn);
        return;
      end
      if (data_frame && $urandom_range(999999, 0) < knobs.corrupt_ppm) begin
        corrupt_random(f);
        if (board != null) board.on_data_lost(src, flits);
        damaged = 1;
        corrupted++;
        note_lost(key, hdr.psn);
      end
      if ($urandom_range(999999, 0) < knobs.mark_ppm) begin
        f.flit[0][HDR_CMARK_BIT] = 1'b1;
        marked++;
      end
      if (data_frame && !damaged) data_to[dst]++;
      else if (!data_frame && !damaged) begin
        ack_to[dst]++;
        if (hdr.flags.nak) nak_to[dst]++;
      end
      f.due = cycle + knobs.path_delay[link];
      if (knobs.path_jitter != 0) f.due += $urandom_range(knobs.path_jitter, 0);
      if (f.due < last_due[p]) f.due = last_due[p];
      last_due[p] = f.due;
      port_q[p].push_back(f);

      // The sender sees a cumulative PSN when the acknowledgment reaches it, and ignores one after
      // its next PSN (a busy NAK carries nak_psn + 2^23)
      if (!data_frame && !damaged && watched.exists(key) && sent_end.exists(key)) begin
        bit [PSN_W-1:0] newest;
        newest = ack_psn[key].size() != 0 ? ack_psn[key][$] : acked_to[key];
        if (PSN_W'(hdr.psn - newest) < PSN_W'(1 << 23) &&
            PSN_W'(sent_end[key] - hdr.psn) < PSN_W'(1 << 23)) begin
          ack_due[key].push_back(f.due + HDR_FLITS);
          ack_psn[key].push_back(hdr.psn);
        end
      end

      // The original follows its retransmission, with a margin so that it arrives after it even
      // when the two took paths of different delay
      if (data_frame && hdr.flags.retrans) begin
        for (int i = held.size() - 1; i >= 0; i--) begin
          qh_held_frame h;
          h = held[i];
          if (h.key != key || h.psn != hdr.psn) continue;
          h.frame.due = f.due + 2 * flits.size() + 64;
          if (h.frame.due < last_due[h.port]) h.frame.due = last_due[h.port];
          last_due[h.port] = h.frame.due;
          port_q[h.port].push_back(h.frame);
          data_to[dst]++;
          released++;
          held.delete(i);
        end
      end
    endfunction

    // Frame built by the testbench, with its CRC from zlib unless told otherwise
    function void inject(int dst, int link, qh_hdr_t hdr, int payload_len, bit bad_crc = 0,
                         int extra_flits = 0);
      qh_frame f;
      int unsigned crc;
      int flits;
      bit [255:0] h;
      f = new();
      h = hdr;
      f.flit.push_back(h[127:0]);
      f.flit.push_back(h[255:128]);
      flits = int'(frame_flits(PLEN_W'(payload_len), 2'd0)) + extra_flits;
      for (int i = HDR_FLITS; i < flits - 1; i++) begin
        bit [127:0] v;
        v = '0;
        for (int b = 0; b < 16; b++) if ((i - HDR_FLITS) * 16 + b < payload_len) v[b*8+:8] = 8'($urandom);
        f.flit.push_back(v);
      end
      crc = 0;
      foreach (f.flit[i]) begin
        bit [127:0] v;
        v = f.flit[i];
        if (i == 0) v[HDR_CMARK_BIT] = 1'b0;
        crc = qh_crc32_flit(crc, v, 16);
      end
      if (bad_crc) crc = ~crc;
      f.flit.push_back(128'(crc));
      f.vc = (hdr.opcode == OP_ACK) ? VC_RSP : VC_REQ;
      f.src = -1;
      f.link = link;
      f.due = cycle;
      if (f.due < last_due[port(dst, link, f.vc)]) f.due = last_due[port(dst, link, f.vc)];
      last_due[port(dst, link, f.vc)] = f.due;
      port_q[port(dst, link, f.vc)].push_back(f);
      injected++;
    endfunction

    function void flush_port(int node, int link);
      for (int vc = 0; vc < N_VCS; vc++) port_q[port(node, link, vc)].delete();
    endfunction
  endclass

  // What each host memory saw on its AXI ports
  class qh_mem_counts;
    int ctx_reads;
    int ctx_writes;
    int pgl_reads;
    int rd_error_beats;
    int wr_error_resps;
    int aw_count;
    int ar_count;
    // Read addresses as first presented, kept for tests that time them
    bit keep_ar;
    longint unsigned ar_at[$];
    longint unsigned ar_addr[$];
    // Per connection, one past the highest send-queue slot read, which is sq_fetch as long as
    // the ring has not wrapped
    int sq_read_end[int];
    // Read data as seen on the R channel, and the cycles in which the host held anything back
    int rd_bursts;
    longint unsigned rd_beats;
    longint unsigned rd_first_beat;
    longint unsigned rd_last_beat;
    int rd_out_of_order;
    int rd_interleaved;
    longint unsigned rd_idle_due;
    longint unsigned wr_idle_due;
    longint unsigned ready_stalls;
    longint unsigned r_held;
  endclass

  qh_knobs knobs;
  qh_fabric fabric;
  qh_mem_counts mem_counts[MAX_NODES];
  qh_ref_model model;
  qh_scoreboard sb;

  // A test that cannot go on ends here
  function automatic void abandon(string text);
    sb.error(text);
    $display("fabric: %0d frames (%0d data, %0d ack), %0d outstanding requests, %0d bytes placed",
             fabric.frames, fabric.data_frames, fabric.ack_frames, sb.outstanding(), sb.bytes_landed);
    $display("FAIL %s: %0d errors", sb.test_name, sb.errors);
    $fatal(1, "test abandoned");
  endfunction

  // AXI4-Lite master tasks; signals change on the falling edge
  class qh_host_driver;
    virtual qh_tb_axil_if vif;
    int node;
    semaphore lock;

    function new(int node, virtual qh_tb_axil_if vif);
      this.node = node;
      this.vif = vif;
      lock = new(1);
    endfunction

    task automatic write(bit [AXIL_AW-1:0] addr, bit [31:0] data, output bit [1:0] resp);
      lock.get(1);
      write_raw(addr, data, resp);
      lock.put(1);
    endtask

    task automatic read(bit [AXIL_AW-1:0] addr, output bit [31:0] data, output bit [1:0] resp);
      lock.get(1);
      read_raw(addr, data, resp);
      lock.put(1);
    endtask

    task automatic write_strb(bit [AXIL_AW-1:0] addr, bit [31:0] data, bit [3:0] strb,
                              output bit [1:0] resp);
      lock.get(1);
      write_raw(addr, data, resp, strb);
      lock.put(1);
    endtask

    // Callers of the raw tasks hold the lock
    // Readies may depend on our valids, so they are sampled a little after the falling edge
    task automatic settle();
      #0.2;
    endtask

    task automatic write_raw(bit [AXIL_AW-1:0] addr, bit [31:0] data, output bit [1:0] resp,
                             input bit [3:0] strb = 4'hF);
      bit aw_hs;
      bit w_hs;
      @(negedge vif.clk);
      vif.awaddr = addr;
      vif.awvalid = 1;
      vif.wdata = data;
      vif.wstrb = strb;
      vif.wvalid = 1;
      for (int wait_cycles = 0; vif.awvalid || vif.wvalid; wait_cycles++) begin
        if (wait_cycles == AXIL_TIMEOUT)
          abandon($sformatf("node %0d: register write %h not accepted", node, addr));
        settle();
        aw_hs = vif.awvalid && vif.awready;
        w_hs = vif.wvalid && vif.wready;
        @(negedge vif.clk);
        if (aw_hs) vif.awvalid = 0;
        if (w_hs) vif.wvalid = 0;
      end
      vif.bready = 1;
      for (int wait_cycles = 0; ; wait_cycles++) begin
        if (wait_cycles == AXIL_TIMEOUT)
          abandon($sformatf("node %0d: no response to register write %h", node, addr));
        settle();
        if (vif.bvalid) break;
        @(negedge vif.clk);
      end
      resp = vif.bresp;
      @(negedge vif.clk);
      vif.bready = 0;
    endtask

    task automatic read_raw(bit [AXIL_AW-1:0] addr, output bit [31:0] data, output bit [1:0] resp);
      @(negedge vif.clk);
      vif.araddr = addr;
      vif.arvalid = 1;
      for (int wait_cycles = 0; ; wait_cycles++) begin
        if (wait_cycles == AXIL_TIMEOUT)
          abandon($sformatf("node %0d: register read %h not accepted", node, addr));
        settle();
        if (vif.arready) break;
        @(negedge vif.clk);
      end
      @(negedge vif.clk);
      vif.arvalid = 0;
      vif.rready = 1;
      for (int wait_cycles = 0; ; wait_cycles++) begin
        if (wait_cycles == AXIL_TIMEOUT)
          abandon($sformatf("node %0d: no data for register read %h", node, addr));
        settle();
        if (vif.rvalid) break;
        @(negedge vif.clk);
      end
      data = vif.rdata;
      resp = vif.rresp;
      @(negedge vif.clk);
      vif.rready = 0;
    endtask

    task automatic write_ok(bit [AXIL_AW-1:0] addr, bit [31:0] data);
      bit [1:0] resp;
      write(addr, data, resp);
      if (resp != 2'b00) sb.error($sformatf("node %0d: register write %h answered %0d", node, addr, resp));
    endtask

    task automatic read_ok(bit [AXIL_AW-1:0] addr, output bit [31:0] data);
      bit [1:0] resp;
      read(addr, data, resp);
      if (resp != 2'b00) sb.error($sformatf("node %0d: register read %h answered %0d", node, addr, resp));
    endtask

    task automatic write_raw_ok(bit [AXIL_AW-1:0] addr, bit [31:0] data);
      bit [1:0] resp;
      write_raw(addr, data, resp);
      if (resp != 2'b00) sb.error($sformatf("node %0d: register write %h answered %0d", node, addr, resp));
    endtask

    task automatic read_raw_ok(bit [AXIL_AW-1:0] addr, output bit [31:0] data);
      bit [1:0] resp;
      read_raw(addr, data, resp);
      if (resp != 2'b00) sb.error($sformatf("node %0d: register read %h answered %0d", node, addr, resp));
    endtask
  endclass

  qh_host_driver drv[MAX_NODES];
  virtual qh_tb_ctl_if ctl;
  int num_nodes;

  function automatic void make_globals();
    if (knobs != null) return;
    knobs = new();
    fabric = new();
    model = new();
    sb = new(model);
    fabric.board = sb;
    fabric.trace = $test$plusargs("fabric_trace");
    foreach (mem_counts[n]) mem_counts[n] = new();
  endfunction

  // A test may give an instance another ID in its model state before configuring it
  function automatic int node_id_of(int node);
    if (model != null && model.nodes.exists(node)) return model.nodes[node].node_id;
    return 'h101 * (node + 1);
  endfunction

  // Instances that take part in the test, from +nodes
  function automatic int active_nodes();
    int count;
    if (!$value$plusargs("nodes=%d", count)) count = 2;
    return count;
  endfunction

  function automatic void register_node(int node, virtual qh_tb_axil_if vif);
    qh_node_state n;
    make_globals();
    drv[node] = new(node, vif);
    n = new(node);
    n.node_id = node_id_of(node);
    n.ctx_base = CTX_BASE;
    n.region_base = RGN_BASE;
    n.int_addr = INT_ADDR;
    n.max_payload_log2 = 12;
    model.nodes[node] = n;
    if (node + 1 > num_nodes && node < active_nodes()) num_nodes = node + 1;
  endfunction

  function automatic void register_ctl(virtual qh_tb_ctl_if vif);
    make_globals();
    ctl = vif;
  endfunction

  // Connection and memory setup as software would do it
  class qh_env;
    int next_region[MAX_NODES];
    longint unsigned next_page[MAX_NODES];
    longint unsigned next_pgl[MAX_NODES];
    longint unsigned next_dst[MAX_NODES];
    qh_region src_region[MAX_NODES];
    qh_region dst_region[MAX_NODES];
    // Reads and atomics: a source peers may read, a local sink, and a region of atomic targets
    qh_region read_region[MAX_NODES];
    qh_region sink_region[MAX_NODES];
    qh_region atomic_region[MAX_NODES];
    longint unsigned next_sink[MAX_NODES];
    longint unsigned next_target[MAX_NODES];
    bit [PD_W-1:0] pd[MAX_NODES];
    bit consumers_paused;
    int next_path;
    int epoch;
    longint unsigned first_post;
    longint unsigned last_done;
    longint unsigned bytes_posted;
    int doorbells[MAX_NODES];

    function new();
      for (int n = 0; n < MAX_NODES; n++) begin
        next_region[n] = 100 + $urandom_range(8000, 0);
        next_page[n] = DATA_BASE;
        next_pgl[n] = PGL_BASE;
        pd[n] = PD_W'('h0100 + n * 'h11);
      end
    endfunction

    task automatic cycles(int count);
      repeat (count) @(posedge ctl.clk);
    endtask

    task automatic power_on();
      ctl.por_n = 0;
      ctl.rst_n = '0;
      cycles(20);
      @(negedge ctl.clk);
      ctl.por_n = 1;
      ctl.rst_n = '1;
      cycles(5);
    endtask

    task automatic configure(int n, int max_payload_log2);
      qh_node_state s;
      bit [31:0] value;
      s = model.nodes[n];
      s.max_payload_log2 = max_payload_log2;
      drv[n].read_ok(REG_VERSION, value);
      if (value != QH_VERSION) sb.error($sformatf("node %0d: VERSION reads %h", n, value));
      drv[n].write_ok(REG_CTRL, 0);
      drv[n].write_ok(REG_NODE_ID, s.node_id);
      drv[n].write_ok(REG_LINK_MODE, 32'hF0);
      drv[n].write_ok(REG_MAX_PAYLOAD, max_payload_log2);
      drv[n].write_ok(REG_CTX_BASE_LO, s.ctx_base[31:0]);
      drv[n].write_ok(REG_CTX_BASE_HI, s.ctx_base[63:32]);
      drv[n].write_ok(REG_RGN_BASE_LO, s.region_base[31:0]);
      drv[n].write_ok(REG_RGN_BASE_HI, s.region_base[63:32]);
      drv[n].write_ok(REG_INT_ADDR_LO, s.int_addr[31:0]);
      drv[n].write_ok(REG_INT_ADDR_HI, s.int_addr[63:32]);
      drv[n].write_ok(REG_INT_DATA, 32'h0000_0A11);
      sb.allow(n, s.int_addr, s.int_addr + 64);
      drv[n].read_ok(REG_NODE_ID, value);
      if (value[NODE_W-1:0] != NODE_W'(s.node_id))
        sb.error($sformatf("node %0d: NODE_ID reads %h", n, value));
      add_cq(n, 0);
      drv[n].write_ok(REG_CTRL, 1);
    endtask

    task automatic add_cq(int n, int q);
      qh_cq_state c;
      bit [AXIL_AW-1:0] reg_base;
      c = new();
      c.num = q;
      c.base = CQ_RING_BASE + longint'(q) * 'h10_0000;
      c.size_log2 = CQ_LOG2;
      model.nodes[n].cqs[q] = c;
      model.nodes[n].mem.clear(c.base, 32 << CQ_LOG2);
      sb.allow(n, c.base, c.base + (32 << CQ_LOG2));
      reg_base = REG_CQ_BASE + AXIL_AW'(q * CQ_STRIDE);
      drv[n].write_ok(reg_base + CQ_BASE_LO_OFF, c.base[31:0]);
      drv[n].write_ok(reg_base + CQ_BASE_HI_OFF, c.base[63:32]);
      drv[n].write_ok(reg_base + CQ_SIZE_OFF, CQ_LOG2);
      drv[n].write_ok(reg_base + CQ_CI_OFF, 0);
      drv[n].write_ok(reg_base + CQ_CTRL_OFF, 0);
    endtask

    task automatic wait_links(int n);
      bit [31:0] value;
      for (int i = 0; i < 200; i++) begin
        drv[n].read_ok(REG_STATUS, value);
        if (value[N_LINKS-1:0] == '1) return;
        cycles(50);
      end
      sb.error($sformatf("node %0d: links not up (STATUS %h)", n, value));
    endtask

    // Physical pages are handed out with gaps and shuffled inside each region
    function automatic longint unsigned alloc_page(int n);
      longint unsigned page;
      page = next_page[n];
      next_page[n] += 4096 * (1 + $urandom_range(2, 0));
      return page;
    endfunction

    function automatic qh_region add_region(int n, longint unsigned length, bit [4:0] access,
                                            int fbo = -1, bit valid = 1);
      qh_region r;
      qh_region_t entry;
      longint unsigned pages;
      qh_node_state s;
      s = model.nodes[n];
      r = new();
      r.index = next_region[n];
      next_region[n] += 1 + $urandom_range(3, 0);
      r.tag = KEY_TAG_W'($urandom);
      r.pd = pd[n];
      r.access = access;
      r.length = length;
      r.fbo = (fbo < 0) ? $urandom_range(4095, 0) : fbo;
      r.valid = valid;
      pages = (r.fbo + length + 4095) / 4096;
      if (pages == 0) pages = 1;
      for (longint unsigned p = 0; p < pages; p++) r.pages.push_back(alloc_page(n));
      for (longint unsigned p = pages; p > 1; p--) begin
        int j;
        longint unsigned t;
        j = $urandom_range(int'(p - 1), 0);
        t = r.pages[p-1];
        r.pages[p-1] = r.pages[j];
        r.pages[j] = t;
      end
      r.page_list = next_pgl[n];
      next_pgl[n] += ((pages * 8 + 63) / 64) * 64;
      foreach (r.pages[p]) s.mem.write_vec(r.page_list + p * 8, 1024'(r.pages[p]), 8);
      entry = '0;
      entry.valid = valid;
      entry.access = access;
      entry.key_tag = r.tag;
      entry.pd = r.pd;
      entry.length = ROFF_W'(length);
      entry.fbo = 12'(r.fbo);
      entry.page_list = r.page_list;
      s.mem.write_vec(s.region_base + longint'(r.index) * 32, 1024'(entry), 32);
      s.regions[r.index] = r;
      return r;
    endfunction

    function automatic void fill_random(int n, qh_region r);
      qh_node_state s;
      s = model.nodes[n];
      foreach (r.pages[p]) begin
        for (int l = 0; l < 64; l++) begin
          bit [511:0] v;
          for (int w = 0; w < 16; w++) v[w*32+:32] = $urandom;
          s.mem.lines[(r.pages[p]>>6)+l] = v;
        end
      end
    endfunction

    // Standard regions: a random source and a large destination on every node
    function automatic void add_std_regions(int n, longint unsigned src_len = 2 * 1024 * 1024,
                                            longint unsigned dst_len = 16 * 1024 * 1024);
      src_region[n] = add_region(n, src_len, ACC_LOCAL_READ | ACC_LOCAL_WRITE);
      fill_random(n, src_region[n]);
      dst_region[n] = add_region(n, dst_len, ACC_REMOTE_WRITE | ACC_LOCAL_READ);
      next_dst[n] = 0;
    endfunction

    function automatic void add_read_regions(int n, longint unsigned read_len = 2 * 1024 * 1024,
                                             longint unsigned sink_len = 8 * 1024 * 1024);
      read_region[n] = add_region(n, read_len, ACC_REMOTE_READ | ACC_LOCAL_READ);
      fill_random(n, read_region[n]);
      sink_region[n] = add_region(n, sink_len, ACC_LOCAL_WRITE);
      atomic_region[n] = add_region(n, 64 * 1024, ACC_REMOTE_ATOMIC | ACC_REMOTE_WRITE |
                                    ACC_LOCAL_READ);
      next_sink[n] = 0;
      next_target[n] = 0;
    endfunction

    function automatic longint unsigned alloc_sink(int n, int length, int align = -1);
      longint unsigned off;
      off = next_sink[n] + 64 * $urandom_range(4, 0);
      off = align_offset(sink_region[n], off, align);
      next_sink[n] = off + length;
      if (next_sink[n] > sink_region[n].length)
        sb.error($sformatf("test setup: sink region of node %0d exhausted", n));
      return off;
    endfunction

    // An 8-byte atomic target on a line of its own, holding value
    function automatic longint unsigned alloc_target(int n, bit [63:0] value);
      longint unsigned off;
      qh_node_state s;
      s = model.nodes[n];
      off = align_offset(atomic_region[n], next_target[n], 8 * $urandom_range(7, 0));
      next_target[n] = off + 64;
      if (next_target[n] > atomic_region[n].length)
        sb.error($sformatf("test setup: atomic region of node %0d exhausted", n));
      s.mem.write_vec(model.translate(s, atomic_region[n].key(), off), 1024'(value), 8);
      sb.declare_target(n, model.translate(s, atomic_region[n].key(), off), value);
      return off;
    endfunction

    // A read of length bytes from the peer's read region into this node's sink
    task automatic post_read(int n, int conn, int length, int src_align = -1, int dst_align = -1,
                             bit fence = 0);
      qh_conn_state c;
      longint unsigned loff;
      longint unsigned roff;
      c = model.nodes[n].conns[conn];
      roff = $urandom_range(int'(read_region[c.peer_node].length) - length - 128, 0);
      roff = align_offset(read_region[c.peer_node], roff, src_align);
      loff = alloc_sink(n, length, dst_align);
      post(n, conn, WQE_READ, length, loff, roff, sink_region[n].key(),
           read_region[c.peer_node].key(), 1, -1, '0, '0, fence);
    endtask

    // A fetch-add or compare-swap on a target of the peer, its result into this node's sink
    task automatic post_atomic(int n, int conn, bit [7:0] opcode, longint unsigned target,
                               bit [63:0] compare_add, bit [63:0] swap = '0, bit fence = 0,
                               int sink_align = -1);
      qh_conn_state c;
      c = model.nodes[n].conns[conn];
      post(n, conn, opcode, 8, alloc_sink(n, 8, sink_align), target,
           sink_region[n].key(), atomic_region[c.peer_node].key(), 1, -1, compare_add, swap,
           fence);
    endtask

    // Offset at or after off whose translated address is align bytes into a 64-byte line
    function automatic longint unsigned align_offset(qh_region r, longint unsigned off, int align);
      longint unsigned va;
      if (align < 0) align = $urandom_range(63, 0);
      va = r.fbo + off;
      va = ((va + 63) & ~64'd63) + align;
      return va - r.fbo;
    endfunction

    function automatic longint unsigned alloc_dst(int n, int length, int align = -1);
      longint unsigned off;
      off = next_dst[n] + 64 * $urandom_range(4, 0);
      off = align_offset(dst_region[n], off, align);
      next_dst[n] = off + length;
      if (next_dst[n] > dst_region[n].length)
        sb.error($sformatf("test setup: destination region of node %0d exhausted", n));
      return off;
    endfunction

    function automatic qh_conn_state add_conn(int n, int conn, int peer, int peer_conn,
                                              bit [PSN_W-1:0] psn0, bit [PSN_W-1:0] epsn0,
                                              int cq = 0, bit sprayed = 1, int path = 0,
                                              int pace_gap = 0,
                                              bit [PSN_W-1:0] resp_psn0 = '0,
                                              bit [PSN_W-1:0] resp_epsn0 = '0);
      qh_conn_state c;
      qh_ctx_rec_t rec;
      qh_node_state s;
      s = model.nodes[n];
      c = new();
      c.node = n;
      c.conn = conn;
      c.peer_node = peer;
      c.peer_conn = peer_conn;
      c.pd = pd[n];
      c.sq_base = SQ_BASE + longint'(conn) * 'h1_0000;
      c.sq_log2 = SQ_LOG2;
      c.scq = cq;
      c.rcq = cq;
      c.sprayed = sprayed;
      c.path = path;
      c.psn0 = psn0;
      c.epsn0 = epsn0;
      c.resp_psn0 = resp_psn0;
      c.resp_epsn0 = resp_epsn0;
      rec = '0;
      rec.ro.valid = 1;
      rec.ro.sprayed = sprayed;
      rec.ro.path = PATH_W'(path);
      rec.ro.peer_node = NODE_W'(model.nodes[peer].node_id);
      rec.ro.peer_conn = CONN_W'(peer_conn);
      rec.ro.pd = c.pd;
      rec.ro.sq_base = c.sq_base;
      rec.ro.sq_log2 = 5'(c.sq_log2);
      rec.ro.scq = CQ_W'(cq);
      rec.ro.rcq = CQ_W'(cq);
      rec.ro.pace_gap = 16'(pace_gap);
      rec.snd.next_psn = psn0;
      rec.snd.una = psn0;
      rec.rcv.epsn = epsn0;
      rec.rcv.resp_epsn = resp_epsn0;
      rec.rsp.resp_psn = resp_psn0;
      s.mem.write_vec(s.ctx_base + longint'(conn) * CTX_REC_BYTES, 1024'(rec), CTX_REC_BYTES);
      s.conns[conn] = c;
      sb.forget_wire(n, conn);
      sb.allow(n, s.ctx_base + longint'(conn) * CTX_REC_BYTES,
               s.ctx_base + longint'(conn + 1) * CTX_REC_BYTES);
      return c;
    endfunction

    // Drop a cached copy after software rewrote the record
    // A command on a pinned, filling or writing-back line fails and is written again, as the
    // specification tells software to do
    task automatic invalidate(int n, int conn);
      bit [31:0] value;
      for (int attempt = 0; attempt < 50; attempt++) begin
        drv[n].write_ok(REG_CTX_CMD, 32'h8000_0000 | conn);
        for (int i = 0; i < 100; i++) begin
          drv[n].read_ok(REG_CTX_CMD_STATUS, value);
          if (!value[0]) break;
        end
        if (value[1:0] != 2'b10) break;
        cycles(200);
      end
      if (value[1:0] != 0)
        sb.error($sformatf("node %0d: CTX_CMD for conn %0d ends with status %h", n, conn, value));
    endtask

    // Paths: sprayed 0 pins the pair to path, 1 sprays it, 2 picks either at random
    task automatic connect(int a, int conn_a, int b, int conn_b, int sprayed = 0, int path = -1,
                           int cq_a = 0, int cq_b = 0);
      bit [PSN_W-1:0] psn_a;
      bit [PSN_W-1:0] psn_b;
      qh_conn_state c;
      bit spray;
      psn_a = PSN_W'($urandom);
      psn_b = PSN_W'($urandom);
      spray = (sprayed == 2) ? 1'($urandom) : 1'(sprayed);
      if (path < 0) path = next_path++ % N_PATHS;
      c = add_conn(a, conn_a, b, conn_b, psn_a, psn_b, cq_a, spray, path);
      c = add_conn(b, conn_b, a, conn_a, psn_b, psn_a, cq_b, spray, path);
      invalidate(a, conn_a);
      invalidate(b, conn_b);
    endtask

    // A connection pair with chosen initial PSNs, and a pacing gap on a's side
    task automatic connect_at(int a, int conn_a, int b, int conn_b, bit [PSN_W-1:0] psn_a,
                              bit [PSN_W-1:0] psn_b, int sprayed = 0, int path = -1,
                              int pace_gap = 0);
      qh_conn_state c;
      if (path < 0) path = next_path++ % N_PATHS;
      c = add_conn(a, conn_a, b, conn_b, psn_a, psn_b, 0, 1'(sprayed), path, pace_gap);
      c = add_conn(b, conn_b, a, conn_a, psn_b, psn_a, 0, 1'(sprayed), path);
      invalidate(a, conn_a);
      invalidate(b, conn_b);
    endtask

    task automatic post(int n, int conn, bit [7:0] opcode, int length, longint unsigned loffset,
                        longint unsigned roffset, bit [KEY_W-1:0] lkey, bit [KEY_W-1:0] rkey,
                        bit ring = 1, int local_status = -1, bit [63:0] compare_add = '0,
                        bit [63:0] swap = '0, bit fence = 0);
      qh_conn_state c;
      qh_msg m;
      qh_wqe_t w;
      qh_node_state s;
      int my_epoch;
      my_epoch = epoch;
      s = model.nodes[n];
      c = s.conns[conn];
      while (c.pending.size() >= (1 << c.sq_log2) - 2) @(posedge ctl.clk);
      if (epoch != my_epoch) return;
      m = new();
      m.src = n;
      m.dst = c.peer_node;
      m.conn = conn;
      m.peer_conn = c.peer_conn;
      m.wqe_index = c.posted & 16'hFFFF;
      m.wr_id = {$urandom, $urandom};
      m.opcode = opcode;
      m.length = length;
      m.lkey = lkey;
      m.rkey = rkey;
      m.loffset = loffset;
      m.roffset = roffset;
      m.imm = $urandom;
      m.post_cycle = cycle;
      m.local_status = local_status;
      m.compare_add = compare_add;
      m.swap = swap;
      m.fence = fence;
      sb.add_write(m);
      w = '0;
      w.opcode = opcode;
      w.length = MSG_LEN_W'(length);
      w.lkey = lkey;
      w.rkey = rkey;
      w.loffset = loffset;
      w.roffset = roffset;
      w.imm = m.imm;
      w.wr_id = m.wr_id;
      w.compare_add = compare_add;
      w.swap = swap;
      // WQE bit 9
      w.flags_reserved[0] = fence;
      s.mem.write_vec(c.sq_base + longint'(c.posted % (1 << c.sq_log2)) * 64, 1024'(w), 64);
      c.posted++;
      if (first_post == 0) first_post = cycle;
      bytes_posted += length;
      if (ring) doorbell(n, c, my_epoch);
    endtask

    // A doorbell that waited through a reset belongs to the old contexts and is not sent
    task automatic doorbell(int n, qh_conn_state c, int my_epoch);
      bit [1:0] resp;
      drv[n].lock.get(1);
      if (epoch == my_epoch) begin
        drv[n].write_raw(REG_DOORBELL, {16'(c.conn), 16'(c.posted)}, resp);
        if (resp != 2'b00) sb.error($sformatf("node %0d: doorbell answered %0d", n, resp));
        doorbells[n]++;
      end
      drv[n].lock.put(1);
    endtask

    // A write from the standard source region to the peer's destination region
    task automatic post_std(int n, int conn, int length, int src_align = -1, int dst_align = -1,
                            bit [7:0] opcode = WQE_WRITE);
      qh_conn_state c;
      longint unsigned loff;
      longint unsigned roff;
      c = model.nodes[n].conns[conn];
      loff = $urandom_range(int'(src_region[n].length) - length - 128, 0);
      loff = align_offset(src_region[n], loff, src_align);
      roff = alloc_dst(c.peer_node, length, dst_align);
      post(n, conn, opcode, length, loff, roff, src_region[n].key(),
           dst_region[c.peer_node].key());
    endtask

    // Software side of the completion queues: consume entries and return CI
    task automatic cq_consumer(int n);
      forever begin
        cycles(64);
        if (consumers_paused) continue;
        foreach (model.nodes[n].cqs[q]) begin
          qh_cq_state c;
          int seen;
          c = model.nodes[n].cqs[q];
          if (c.paused) continue;
          seen = c.consumed;
          forever begin
            qh_cqe_t e;
            bit phase;
            longint unsigned addr;
            addr = c.base + longint'(c.consumed % (1 << c.size_log2)) * 32;
            e = qh_cqe_t'(model.nodes[n].mem.read_vec(addr, 32));
            phase = ((c.consumed >> c.size_log2) & 1) == 0;
            if (e.phase != phase || c.consumed >= c.written) break;
            c.consumed++;
          end
          if (c.consumed != seen) begin
            bit [1:0] resp;
            drv[n].lock.get(1);
            if (!consumers_paused)
              drv[n].write_raw(REG_CQ_BASE + AXIL_AW'(q * CQ_STRIDE) + CQ_CI_OFF, c.consumed, resp);
            drv[n].lock.put(1);
          end
        end
      end
    endtask

    task automatic start_consumers();
      for (int n = 0; n < num_nodes; n++) begin
        automatic int node = n;
        fork
          cq_consumer(node);
        join_none
      end
    endtask

    // Wait for every posted request, with a progress watchdog
    task automatic wait_done(longint unsigned limit);
      longint unsigned start;
      longint unsigned last_progress;
      int last_count;
      start = cycle;
      last_progress = cycle;
      last_count = sb.completions;
      while (sb.outstanding() != 0) begin
        cycles(16);
        if (sb.completions != last_count) begin
          last_count = sb.completions;
          last_progress = cycle;
        end
        if (cycle - last_progress > knobs.stall_limit) begin
          sb.error($sformatf("watchdog: no completion for %0d cycles, %0d requests outstanding",
                             knobs.stall_limit, sb.outstanding()));
          dump_stats();
          return;
        end
        if (cycle - start > limit) begin
          sb.error($sformatf("watchdog: %0d requests outstanding after %0d cycles",
                             sb.outstanding(), limit));
          dump_stats();
          return;
        end
      end
      last_done = cycle;
    endtask

    // Non-zero statistics counters of every node, to show where a stuck run lost its packets
    task automatic dump_stats();
      for (int n = 0; n < num_nodes; n++) begin
        string line;
        line = "";
        for (int e = 0; e < EV_COUNT; e++) begin
          bit [31:0] value;
          qh_event_e event_id;
          event_id = qh_event_e'(e);
          drv[n].read_ok(REG_STAT_BASE + AXIL_AW'(4 * e), value);
          if (value != 0) line = {line, $sformatf(" %s=%0d", event_id.name(), value)};
        end
        $display("node %0d statistics:%s", n, line);
      end
    endtask

    function automatic void report_fabric();
      $display("fabric: %0d frames (%0d data, %0d ack, %0d resent), %0d dropped, %0d corrupted, %0d marked",
               fabric.frames, fabric.data_frames, fabric.ack_frames, fabric.retrans_frames,
               fabric.dropped, fabric.corrupted, fabric.marked);
      if (fabric.rules.size() != 0 || fabric.held_count != 0)
        $display("fabric: %0d acks dropped (%0d NAKs), %0d acks corrupted, %0d held, %0d released",
                 fabric.acks_dropped, fabric.naks_lost, fabric.acks_corrupted, fabric.held_count,
                 fabric.released);
    endfunction
  endclass

endpackage
