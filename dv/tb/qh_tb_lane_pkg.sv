// Shared state of the four fabric switch ports of one node
package qh_tb_lane_pkg;
  import qh_pkg::*;
  import qh_model_pkg::*;
  import qh_tb_pkg::*;

  typedef struct {
    bit [FLIT_W-1:0] data;
    bit sop;
    bit eop;
    bit vc;
    bit ctrl;
  } lane_flit_t;

  typedef struct {
    lane_flit_t flit;
    longint unsigned due;
    bit is_credit;
    bit [CREDIT_W-1:0] counts[N_VCS];
  } line_entry_t;

  typedef struct {
    bit marker;
    int mode;
    lane_flit_t flit;
    int charge;
    longint unsigned taken;
  } rx_entry_t;

  typedef struct {
    longint unsigned due;
    int lane;
    int vc;
    int flits;
    int epoch;
    // Given back as counted, without the frame floor
    bit exact;
  } free_t;

  // The longest frame, 4,096 bytes of payload padded for a path of four links
  localparam int FRAME_LIMIT = int'(frame_flits(PLEN_W'(MAX_PAYLOAD), 2'd2));

  typedef enum {
    TX_RUN,
    TX_DRAIN,
    TX_MARK
  } tx_state_e;

  class qh_lane_group;
    int node;

    // Knobs, from plusargs: largest per-lane skew towards the design and credit holds
    int skew[N_LINKS];
    int credit_hold_per_10k;
    int credit_hold_max;

    // Striped paths: flit j of a word is charged to and stored in link pW + j, and each lane's
    // share of a frame is charged like a frame on a one-link path
    bit lane_credits;
    // Frames must be padded for the grouping they arrive in. Set by a test once both ends keep
    // one grouping.
    bit exact_padding;
    bit lane_restart[N_LINKS];
    // Frames from the design padded for more links than the number of their link allows, which
    // a receiver drops as DROP_FRAMING
    int misfits;
    // Frames towards the design that our restarts cut
    int cut_frames;
    // Frames from the design that our restarts cut, whose start reached a pending port, or that
    // the design began in its old grouping after our restart (see stale)
    int cut_out;
    int pending_starts;
    int stale_frames;
    // Our last restart, the grouping the design sent in until then, and the design's init
    // acknowledge of it
    longint unsigned restart_at;
    int restart_mode;
    longint unsigned init_ack_at;
    // Cycle the start of the frame on each link was taken from the design
    longint unsigned open_at[N_LINKS];
    // With +lane_trace, the flits of the design are printed for a while after our restart
    longint unsigned trace_until;
    // Charging of the frame each buffer is taking, to give back what an init cuts
    bit in_open[N_LINKS];
    int in_vc[N_LINKS];
    // After our own restart the design may still send the rest of a frame the restart cut
    longint unsigned orphans_until;
    // Least credit left on a lane's request VC since the test last cleared it
    int least_credit[N_LINKS];
    // Data frames of pinned connections must leave on their path modulo the paths of the
    // grouping. Set by a test, which also reads the counts by grouping and pinned path.
    bit pinned_paths;
    int pinned_frames[3][N_LINKS];
    // Markers from the design must carry their link number modulo the new path width in lane.
    // Set by a test.
    bit check_marker_lanes;
    int marker_lanes_checked;
    // With +stripe_partner a path of several links sends us a word of W flits a cycle, one per
    // lane in dealing order, and stops at the first flit that cannot go. Lane credits are on from
    // reset. Cycles in which a path sent a whole word are counted.
    bit wide_tx;
    longint unsigned wide_words;
    // While set no frame starts towards the design, so that a test can queue a backlog here
    bit hold_frames;
    // While set for a link, the frames taken from the design on it are forwarded but never freed,
    // so no credit goes back on that link
    bit keep_buffer[N_LINKS];

    // Captured at the rising edge by the ports
    bit cap_valid[N_LINKS];
    lane_flit_t cap[N_LINKS];
    bit rst_n;
    bit prev_rst_n;

    // Outputs for the next rising edge
    bit out_valid[N_LINKS];
    lane_flit_t out[N_LINKS];

    // Receive side, from the design. Each lane charges the buffer of its path's first lane.
    bit [CREDIT_W-1:0] in_count[N_LINKS][N_VCS];
    bit [CREDIT_W-1:0] in_generated[N_LINKS][N_VCS];
    bit [CREDIT_W-1:0] in_wire[N_LINKS][N_VCS];
    bit [CREDIT_W-1:0] in_announced[N_LINKS][N_VCS];
    bit in_wire_valid[N_LINKS];
    bit in_announced_valid[N_LINKS];
    bit [CREDIT_W-1:0] in_charged[N_LINKS][N_VCS];
    int in_pos[N_LINKS];
    int lane_mode_in[N_LINKS];
    rx_entry_t rx_q[N_LINKS][$];
    int rx_mode;
    int rx_mode_before;
    longint unsigned rx_mode_at;
    int rx_ptr[N_LINKS];
    bit [FLIT_W-1:0] rx_frame[N_LINKS][$];
    bit rx_open[N_LINKS];
    int rx_vc[N_LINKS];
    int epoch[N_LINKS];
    free_t free_q[$];
    longint unsigned last_credit[N_LINKS];
    longint unsigned hold_until[N_LINKS];
    bit need_init_ack[N_LINKS];
    bit need_credit[N_LINKS];
    bit force_flit[N_LINKS];
    bit marker_seen;
    int inits;
    int markers_in;

    // Our own restarts of a switch port: pending until the design's init acknowledge
    bit peer_pending[N_LINKS];
    longint unsigned next_init[N_LINKS];
    int inits_out;
    int init_acks_in;
    int markers_out;

    // Transmit side, towards the design
    bit [CREDIT_W-1:0] out_sent[N_LINKS][N_VCS];
    bit [CREDIT_W-1:0] dut_count[N_LINKS][N_VCS];
    bit dut_valid[N_LINKS];
    line_entry_t line[N_LINKS][$];
    qh_frame cur[N_LINKS];
    int cur_pos[N_LINKS];
    int tx_mode;
    int tx_next;
    tx_state_e tx_state;
    bit marker_done[N_LINKS];
    longint unsigned striped_flits;

    function new(int n);
      int max_skew;
      node = n;
      if (!$value$plusargs("lane_skew=%d", max_skew)) max_skew = 0;
      if (!$value$plusargs("credit_hold=%d", credit_hold_per_10k)) credit_hold_per_10k = 0;
      if (!$value$plusargs("credit_hold_max=%d", credit_hold_max)) credit_hold_max = 200;
      lane_credits = 1;
      for (int l = 0; l < N_LINKS; l++) begin
        least_credit[l] = RXBUF_FLITS;
        skew[l] = $urandom_range(max_skew, 0);
        for (int v = 0; v < N_VCS; v++) in_count[l][v] = CREDIT_W'(RXBUF_FLITS);
      end
      tx_state = TX_RUN;
      restart_at = '1;
      init_ack_at = '1;
      if ($test$plusargs("stripe_partner")) wide_tx = 1;
    endfunction

    function automatic int first_of(int lane, int mode);
      return lane & ~((1 << mode) - 1);
    endfunction

    // The design restarted. A striped grouping falls back to one-link paths in both directions.
    function automatic void restart(int l);
      for (int k = 0; k < N_LINKS; k++) begin
        if ((rx_mode != 0 || k == l) && k != l && in_open[k] && in_pos[k] > 0) begin
          free_t fr;
          fr.due = cycle;
          fr.lane = k;
          fr.vc = in_vc[k];
          fr.flits = in_pos[k];
          fr.epoch = epoch[k];
          fr.exact = 0;
          free_q.push_back(fr);
        end
        if (rx_mode != 0 || k == l) in_open[k] = 0;
        if (rx_mode != 0 || k == l) begin
          if (rx_open[k] && rx_frame[k].size() != 0) begin
            fabric.cut_from(node, rx_frame[k][0]);
            cut_out++;
          end
          foreach (rx_q[k][i])
            if (!rx_q[k][i].marker && rx_q[k][i].flit.sop) begin
              fabric.cut_from(node, rx_q[k][i].flit.data);
              cut_out++;
            end
          rx_q[k].delete();
          rx_frame[k].delete();
          rx_open[k] = 0;
          rx_ptr[k] = 0;
        end
        if ((tx_mode != 0 || k == l) && cur[k] != null && cur_pos[k] != 0) begin
          fabric.cut_towards(node, cur[k]);
          cur[k] = null;
          cut_frames++;
        end
        lane_mode_in[k] = 0;
      end
      rx_mode_before = rx_mode;
      rx_mode_at = cycle;
      rx_mode = 0;
      tx_mode = 0;
      tx_next = 0;
      tx_state = TX_RUN;
      epoch[l]++;
      for (int v = 0; v < N_VCS; v++) begin
        in_count[l][v] = CREDIT_W'(RXBUF_FLITS);
        in_charged[l][v] = '0;
        out_sent[l][v] = '0;
      end
      in_announced_valid[l] = 0;
      in_wire_valid[l] = 0;
      dut_valid[l] = 0;
      need_init_ack[l] = 1;
      need_credit[l] = 1;
      inits++;
    endfunction

    // The switch port restarts on its own, as after a reset of the far end. It sends inits
    // every 64 cycles until the design acknowledges one, and its first credit follows hold
    // cycles after that acknowledgment, so that the link stays down long enough to be seen.
    function automatic void peer_restart(int l, int hold);
      restart_mode = rx_mode;
      restart_at = cycle;
      init_ack_at = '1;
      if ($test$plusargs("lane_trace")) trace_until = cycle + 600;
      if (cycle < trace_until)
        for (int k = 0; k < N_LINKS; k++)
          $display("lane @%0d: node %0d restart of link %0d, link %0d sending %s at flit %0d, receiving %0d flits%s",
                   cycle, node, l, k, cur[k] == null ? "nothing" : "a frame", cur_pos[k],
                   rx_frame[k].size(), rx_open[k] ? " open" : "");
      restart(l);
      orphans_until = cycle + 2000;
      inits--;
      need_init_ack[l] = 0;
      peer_pending[l] = 1;
      next_init[l] = cycle;
      hold_until[l] = cycle + hold;
    endfunction

    // After our restart the design goes on sending in its old grouping until our init reaches
    // it, and then swallows the frames it is sending on paths of several links. Our own paths
    // are single from the restart on, so a frame it starts in that time on a path of several
    // links opens here on the path's first link, takes only that link's flits and never ends.
    // Such a frame, started between our restart and the design's init acknowledge, is taken as
    // cut when the next start of frame, a marker or the end of the run finds it open. The design
    // counted it sent.
    function automatic bit stale(int f);
      return restart_mode != 0 && open_at[f] >= restart_at && open_at[f] <= init_ack_at;
    endfunction

    function automatic void close_stale(int f);
      free_t fr;
      if (cycle < trace_until)
        $display("lane @%0d: node %0d link %0d frame started at %0d in the old grouping, %0d flits here",
                 cycle, node, f, open_at[f], rx_frame[f].size());
      fabric.cut_from(node, rx_frame[f][0]);
      stale_frames++;
      fr.due = cycle;
      fr.lane = f;
      fr.vc = rx_vc[f];
      fr.flits = rx_frame[f].size();
      fr.epoch = epoch[f];
      fr.exact = 0;
      free_q.push_back(fr);
      rx_open[f] = 0;
      rx_frame[f].delete();
      in_open[f] = 0;
    endfunction

    // At a quiet point: stale frames left open, and then any frame still open, which the design
    // started and never ended
    function automatic void settle();
      for (int f = 0; f < N_LINKS; f++) begin
        if (rx_open[f] && stale(f)) close_stale(f);
        if (rx_open[f])
          sb.error($sformatf("node %0d link %0d: frame started at cycle %0d never ended", node, f,
                             open_at[f]));
      end
    endfunction

    // A packet that asked for its path before a switch may leave on that path number when the new
    // grouping has it, so the path of the grouping before is taken for a while after the markers
    function automatic void check_pinned_path(qh_conn_state c, qh_hdr_t hdr);
      localparam longint unsigned LATE_GRANT = 4096;
      int paths;
      bit late;
      if (c.sprayed) return;
      paths = N_LINKS >> rx_mode;
      late = (cycle - rx_mode_at < LATE_GRANT) && (int'(hdr.path) == c.path % (N_LINKS >> rx_mode_before));
      if (int'(hdr.path) != c.path % paths && !late)
        sb.error($sformatf("node %0d conn %0d psn %h: on path %0d of %0d, pinned to path %0d",
                           node, c.conn, hdr.psn, hdr.path, paths, c.path));
      pinned_frames[rx_mode][c.path]++;
    endfunction

    function automatic void frame_done(int f);
      qh_hdr_t hdr;
      int n;
      int unsigned crc;
      int dst;
      bit data_frame;
      bit length_ok;
      bit [FLIT_W-1:0] flit;
      bit [FLIT_W-1:0] frame[$];
      free_t fr;
      frame = rx_frame[f];
      rx_frame[f].delete();
      n = frame.size();
      fr.due = cycle + $urandom_range(knobs.free_hold_max, knobs.free_hold_min);
      fr.vc = rx_vc[f];
      if (lane_credits) begin
        for (int j = 0; j < (1 << rx_mode) && j < n; j++) begin
          fr.lane = f + j;
          fr.flits = (n - j + (1 << rx_mode) - 1) >> rx_mode;
          fr.epoch = epoch[f + j];
          free_q.push_back(fr);
        end
      end else begin
        fr.lane = f;
        fr.flits = n;
        fr.epoch = epoch[f];
        free_q.push_back(fr);
      end
      fabric.frames++;
      fabric.link_flits[node][f] += n;
      if (rx_mode != 0) striped_flits += n;
      if (n < HDR_FLITS + 1) begin
        sb.error($sformatf("node %0d link %0d: frame of %0d flits", node, f, n));
        return;
      end
      hdr = qh_hdr_t'({frame[1], frame[0]});
      crc = 0;
      for (int i = 0; i < n - 1; i++) begin
        flit = frame[i];
        if (i == 0) flit[HDR_CMARK_BIT] = 1'b0;
        crc = qh_crc32_flit(crc, flit, 16);
      end
      if (frame[n-1] != FLIT_W'(crc)) begin
        sb.error($sformatf("node %0d link %0d: trailer %h, zlib CRC %h (opcode %h psn %h)", node,
                           f, frame[n-1], crc, hdr.opcode, hdr.psn));
        fabric.bad_frames++;
      end
      // Padding follows the sender's LINK_MODE, which a grouping change may have just moved
      length_ok = (n == int'(frame_flits(hdr.len, 2'd0)));
      if (marker_seen)
        for (int w = 1; w <= 2; w++) if (n == int'(frame_flits(hdr.len, 2'(w)))) length_ok = 1;
      if (exact_padding) length_ok = (n == int'(frame_flits(hdr.len, 2'(rx_mode))));
      begin
        bit fits;
        fits = 0;
        for (int w = 0; w <= 2; w++)
          if (f % (1 << w) == 0 && n == int'(frame_flits(hdr.len, 2'(w)))) fits = 1;
        if (!fits) misfits++;
      end
      if (!length_ok) begin
        sb.error($sformatf("node %0d link %0d: %0d flits for payload %0d", node, f, n, hdr.len));
        fabric.bad_frames++;
      end
      for (int b = int'(hdr.len); b < (n - HDR_FLITS - 1) * FLIT_BYTES; b++) begin
        if (frame[HDR_FLITS+b/16][(b%16)*8+:8] != 8'h00) begin
          sb.error($sformatf("node %0d link %0d: pad byte %0d not zero", node, f, b));
          break;
        end
      end
      data_frame = hdr.opcode != OP_ACK;
      if ((hdr.opcode == OP_ACK || hdr.opcode == OP_READ_RESP || hdr.opcode == OP_ATOMIC_RESP) !=
          (rx_vc[f] == VC_RSP))
        sb.error($sformatf("node %0d link %0d: opcode %h on vc %0d", node, f, hdr.opcode,
                           rx_vc[f]));
      if (int'(hdr.src_node) != node_id_of(node))
        sb.error($sformatf("node %0d link %0d: src_node %h", node, f, hdr.src_node));
      if (data_frame && int'(hdr.path) != (f >> rx_mode))
        sb.error($sformatf("node %0d link %0d: path field %0d", node, f, hdr.path));
      if (pinned_paths && data_frame && model.nodes[node].conns.exists(int'(hdr.src_conn)))
        check_pinned_path(model.nodes[node].conns[int'(hdr.src_conn)], hdr);
      if (data_frame) begin
        fabric.data_from[node]++;
        fabric.data_frames++;
        fabric.payload_bytes[node] += hdr.len;
        if (hdr.flags.retrans) fabric.retrans_frames++;
      end else begin
        fabric.ack_from[node]++;
        fabric.ack_frames++;
      end
      dst = model.node_of_id(int'(hdr.dst_node));
      if (dst < 0 || (dst == node && !fabric.loopback)) begin
        sb.error($sformatf("node %0d link %0d: frame for node %h", node, f, hdr.dst_node));
        return;
      end
      fabric.forward(knobs, node, f, dst, rx_vc[f], frame, data_frame);
    endfunction

    // Flit from the design, checked against what it had seen of our credit
    function automatic void take_tx_flit(int l, lane_flit_t t);
      rx_entry_t e;
      if (cycle < trace_until) begin
        qh_hdr_t hdr;
        qh_ctrl_flit_t c;
        hdr = qh_hdr_t'({128'd0, t.data});
        c = qh_ctrl_flit_t'(t.data);
        if (t.ctrl)
          $display("lane @%0d: node %0d link %0d control kind %0d", cycle, node, l, c.kind);
        else if (t.sop)
          $display("lane @%0d: node %0d link %0d sop vc %0d opcode %h conn %0d psn %h%s%s", cycle,
                   node, l, t.vc, hdr.opcode, hdr.src_conn, hdr.psn, t.eop ? " eop" : "",
                   peer_pending[l] ? " (pending)" : "");
        else if (t.eop)
          $display("lane @%0d: node %0d link %0d eop", cycle, node, l);
      end
      if (t.ctrl) begin
        qh_ctrl_flit_t c;
        c = qh_ctrl_flit_t'(t.data);
        if (t.sop || t.eop || t.vc)
          sb.error($sformatf("node %0d link %0d: control flit with sop, eop or vc set", node, l));
        case (c.kind)
          CTRL_IDLE: ;
          CTRL_CREDIT: begin
            if (peer_pending[l]) return;
            dut_count[l][VC_REQ] = c.credit_req;
            dut_count[l][VC_RSP] = c.credit_rsp;
            dut_valid[l] = 1;
            for (int v = 0; v < N_VCS; v++)
              if (CREDIT_W'(dut_count[l][v] - out_sent[l][v]) > RXBUF_FLITS)
                sb.error($sformatf("node %0d link %0d: credit count %0d grants %0d flits on vc %0d",
                                   node, l, dut_count[l][v],
                                   CREDIT_W'(dut_count[l][v] - out_sent[l][v]), v));
          end
          CTRL_INIT: restart(l);
          CTRL_INIT_ACK: begin
            if (!peer_pending[l])
              sb.error($sformatf("node %0d link %0d: init acknowledge without an init", node, l));
            if (peer_pending[l]) init_ack_at = cycle;
            peer_pending[l] = 0;
            need_credit[l] = 1;
            init_acks_in++;
          end
          CTRL_MARKER: begin
            if (c.mode > 2) sb.error($sformatf("node %0d link %0d: marker mode %0d", node, l, c.mode));
            if (check_marker_lanes) begin
              int width;
              width = c.mode >= 2 ? 4 : 1 << c.mode;
              marker_lanes_checked++;
              if (int'(c.lane) != l % width)
                sb.error($sformatf("node %0d link %0d: marker for width log2 %0d carries lane %0d, expected %0d",
                                   node, l, c.mode, c.lane, l % width));
            end
            e.marker = 1;
            e.mode = int'(c.mode);
            lane_mode_in[l] = int'(c.mode);
            rx_q[l].push_back(e);
            marker_seen = 1;
            markers_in++;
          end
          default:
          sb.error($sformatf("node %0d link %0d: unexpected control flit kind %0d", node, l,
                             c.kind));
        endcase
        return;
      end

      if (t.sop) fabric.started(node, t.data);

      // Data flits reaching a pending port are dropped without credit
      if (peer_pending[l]) begin
        if (t.sop) begin
          fabric.cut_from(node, t.data);
          pending_starts++;
        end
        return;
      end

      begin
        int f;
        f = first_of(l, lane_mode_in[l]);
        if (lane_credits) begin
          if (t.sop) for (int k = l; k < l + (1 << lane_mode_in[l]) && k < N_LINKS; k++)
            lane_restart[k] = 1;
          f = l;
          if (lane_restart[l]) in_pos[l] = 0;
          lane_restart[l] = 0;
        end
        // Charged as the design must charge it, the frame floor at its first flit. A count of
        // bare flits would fall behind the announced count by the floor's surplus on every short
        // frame and meet it again once that surplus wraps the counter.
        if (t.sop && !lane_credits) in_pos[f] = 0;
        if (!in_announced_valid[f] || CREDIT_W'(in_announced[f][t.vc] - in_charged[f][t.vc]) <
            CREDIT_W'(charge_of(in_pos[f])))
          sb.error($sformatf("node %0d link %0d: data flit on vc %0d without credit of link %0d",
                             node, l, t.vc, f));
        if (t.sop) begin
          in_open[f] = 1;
          in_vc[f] = int'(t.vc);
        end
        e.charge = int'(charge_of(in_pos[f]));
        in_charged[f][t.vc] += CREDIT_W'(charge_of(in_pos[f]));
        in_pos[f]++;
        if (t.eop) in_open[f] = 0;
        if (t.vc == VC_REQ &&
            int'(CREDIT_W'(in_announced[f][VC_REQ] - in_charged[f][VC_REQ])) < least_credit[f])
          least_credit[f] = int'(CREDIT_W'(in_announced[f][VC_REQ] - in_charged[f][VC_REQ]));
      end
      e.marker = 0;
      e.flit = t;
      e.taken = cycle;
      rx_q[l].push_back(e);
    endfunction

    // Frames taken back from the lanes in the order the design dealt them out
    function automatic void reassemble();
      bit progress;
      do begin
        progress = 0;
        for (int f = 0; f < N_LINKS; f += (1 << rx_mode)) begin
          int l;
          rx_entry_t e;
          l = f + rx_ptr[f];
          if (rx_q[l].size() == 0 || rx_q[l][0].marker) continue;
          e = rx_q[l].pop_front();
          progress = 1;
          rx_ptr[f] = e.flit.eop ? 0 : (rx_ptr[f] + 1) % (1 << rx_mode);
          if (e.flit.sop) begin
            if (rx_open[f] && stale(f)) close_stale(f);
            if (rx_open[f]) sb.error($sformatf("node %0d link %0d: sop inside a frame", node, f));
            rx_frame[f].delete();
            rx_open[f] = 1;
            open_at[f] = e.taken;
            rx_vc[f] = int'(e.flit.vc);
          end else if (!rx_open[f]) begin
            // The rest of a frame that our restart cut, given back as an orphan
            if (cycle < orphans_until) begin
              free_t fr;
              fr.due = cycle;
              fr.lane = lane_credits ? l : first_of(l, lane_mode_in[l]);
              fr.vc = int'(e.flit.vc);
              fr.flits = e.charge;
              fr.epoch = epoch[fr.lane];
              fr.exact = 1;
              if (e.charge != 0) free_q.push_back(fr);
              continue;
            end
            sb.error($sformatf("node %0d link %0d: data flit outside a frame", node, f));
            continue;
          end else if (int'(e.flit.vc) != rx_vc[f]) begin
            sb.error($sformatf("node %0d link %0d: vc changed inside a frame", node, f));
          end
          rx_frame[f].push_back(e.flit.data);
          if (rx_frame[f].size() > FRAME_LIMIT) begin
            free_t fr;
            sb.error($sformatf("node %0d link %0d: frame longer than %0d flits", node, f,
                               FRAME_LIMIT));
            fr.due = cycle;
            fr.lane = f;
            fr.vc = rx_vc[f];
            fr.flits = rx_frame[f].size();
            fr.epoch = epoch[f];
            free_q.push_back(fr);
            rx_open[f] = 0;
            rx_frame[f].delete();
            continue;
          end
          if (e.flit.eop) begin
            rx_open[f] = 0;
            frame_done(f);
          end
        end

        // Every lane at a marker: the design's new grouping starts, and ours follows it
        if (rx_q[0].size() != 0 && rx_q[0][0].marker && rx_q[1].size() != 0 && rx_q[1][0].marker &&
            rx_q[2].size() != 0 && rx_q[2][0].marker && rx_q[3].size() != 0 && rx_q[3][0].marker) begin
          for (int k = 0; k < N_LINKS; k++) begin
            if (rx_open[k] && stale(k)) close_stale(k);
            if (rx_open[k]) sb.error($sformatf("node %0d link %0d: marker inside a frame", node, k));
          end
          rx_mode_before = rx_mode;
          rx_mode_at = cycle;
          rx_mode = rx_q[0][0].mode;
          for (int k = 0; k < N_LINKS; k++) begin
            if (rx_q[k][0].mode != rx_mode)
              sb.error($sformatf("node %0d: markers for modes %0d and %0d", node, rx_mode,
                                 rx_q[k][0].mode));
            void'(rx_q[k].pop_front());
            rx_ptr[k] = 0;
          end
          tx_next = rx_mode;
          progress = 1;
        end
      end while (progress);
    endfunction

    // Credit a flit costs under the frame floor: the whole floor at the start of frame, nothing
    // up to the floor's length and one flit each after it
    function automatic int unsigned charge_of(int pos);
      if (pos == 0) return FRAME_CREDIT_MIN;
      return pos >= FRAME_CREDIT_MIN ? 1 : 0;
    endfunction

    function automatic bit out_credit(int f, int vc, int pos);
      int l;
      l = f;
      if (lane_credits) begin
        l = f + pos % (1 << tx_mode);
        pos = pos >> tx_mode;
      end
      return dut_valid[l] &&
          CREDIT_W'(dut_count[l][vc] - out_sent[l][vc]) >= CREDIT_W'(charge_of(pos));
    endfunction

    // At a quiet point every frame we sent has been freed, so the credit each link of the design
    // advertises must be exactly its buffer
    function automatic void check_credit_balance(string what);
      for (int l = 0; l < N_LINKS; l++)
        for (int v = 0; v < N_VCS; v++) begin
          int left;
          left = int'(CREDIT_W'(dut_count[l][v] - out_sent[l][v]));
          if (!dut_valid[l])
            sb.error($sformatf("%s: node %0d link %0d sent no credit since its init", what, node, l));
          else if (left != RXBUF_FLITS)
            sb.error($sformatf("%s: node %0d link %0d vc %0d advertises %0d credits left, its buffer holds %0d",
                               what, node, l, v, left, RXBUF_FLITS));
        end
    endfunction

    function automatic bit credit_due(int l);
      if (peer_pending[l] || cycle < hold_until[l]) return 0;
      return need_credit[l] || (in_count[l] != in_generated[l] &&
                                cycle - last_credit[l] >= knobs.credit_gap) ||
          cycle - last_credit[l] >= 200 || (force_flit[l] && cur[first_of(l, tx_mode)] == null);
    endfunction

    function automatic void push_line(int l, lane_flit_t t, bit is_credit);
      line_entry_t e;
      e.flit = t;
      e.due = cycle + skew[l];
      e.is_credit = is_credit;
      for (int v = 0; v < N_VCS; v++) e.counts[v] = in_count[l][v];
      line[l].push_back(e);
    endfunction

    function automatic lane_flit_t ctrl_flit(qh_ctrl_e kind, int l, int mode = 0);
      qh_ctrl_flit_t c;
      lane_flit_t t;
      c = '0;
      c.kind = kind;
      c.mode = 2'(mode);
      c.lane = 2'(l);
      c.credit_req = in_count[l][VC_REQ];
      c.credit_rsp = in_count[l][VC_RSP];
      t.data = FLIT_W'(c);
      t.ctrl = 1;
      t.sop = 0;
      t.eop = 0;
      t.vc = 0;
      return t;
    endfunction

    // One clock step, run between the rising edges
    function automatic void step();
      bit used[N_LINKS];

      if (rst_n && !prev_rst_n && knobs.flit_after_reset)
        for (int l = 0; l < N_LINKS; l++) force_flit[l] = 1;
      prev_rst_n = rst_n;

      for (int l = 0; l < N_LINKS; l++) if (cap_valid[l]) take_tx_flit(l, cap[l]);
      for (int l = 0; l < N_LINKS; l++) begin
        in_announced[l] = in_wire[l];
        in_announced_valid[l] = in_wire_valid[l];
      end
      reassemble();

      // Buffer space freed after the switch took the frame
      while (free_q.size() != 0 && free_q[0].due <= cycle) begin
        free_t fr;
        fr = free_q.pop_front();
        if (keep_buffer[fr.lane]) continue;
        // The design charged the frame floor, so a short frame gives the whole floor back
        if (fr.epoch == epoch[fr.lane] && fr.exact) in_count[fr.lane][fr.vc] += CREDIT_W'(fr.flits);
        else if (fr.epoch == epoch[fr.lane])
          in_count[fr.lane][fr.vc] += CREDIT_W'(fr.flits < FRAME_CREDIT_MIN ? FRAME_CREDIT_MIN : fr.flits);
      end

      // Control flits, one per lane
      for (int l = 0; l < N_LINKS; l++) begin
        used[l] = 1;
        if (credit_hold_per_10k != 0 && cycle >= hold_until[l] &&
            $urandom_range(9999, 0) < credit_hold_per_10k)
          hold_until[l] = cycle + $urandom_range(credit_hold_max, 1);
        if (need_init_ack[l]) begin
          push_line(l, ctrl_flit(CTRL_INIT_ACK, l), 0);
          need_init_ack[l] = 0;
        end else if (peer_pending[l] && cycle >= next_init[l]) begin
          push_line(l, ctrl_flit(CTRL_INIT, l), 0);
          next_init[l] = cycle + 64;
          inits_out++;
        end else if (tx_state == TX_MARK && !marker_done[l]) begin
          push_line(l, ctrl_flit(CTRL_MARKER, l, tx_next), 0);
          marker_done[l] = 1;
          markers_out++;
        end else if (credit_due(l)) begin
          push_line(l, ctrl_flit(CTRL_CREDIT, l), 1);
          for (int v = 0; v < N_VCS; v++) in_generated[l][v] = in_count[l][v];
          last_credit[l] = cycle;
          need_credit[l] = 0;
          force_flit[l] = 0;
        end else begin
          used[l] = 0;
        end
      end

      // Grouping changes towards the design follow the design's own
      if (tx_state == TX_RUN && tx_next != tx_mode) tx_state = TX_DRAIN;
      if (tx_state == TX_DRAIN) begin
        bit idle;
        idle = 1;
        for (int f = 0; f < N_LINKS; f++) if (cur[f] != null) idle = 0;
        if (idle) begin
          tx_state = TX_MARK;
          for (int l = 0; l < N_LINKS; l++) marker_done[l] = 0;
        end
      end else if (tx_state == TX_MARK) begin
        bit all;
        all = 1;
        for (int l = 0; l < N_LINKS; l++) if (!marker_done[l]) all = 0;
        if (all) begin
          tx_mode = tx_next;
          tx_state = TX_RUN;
        end
      end

      // Data, one flit per path or with wide_tx one word, dealt to its lanes in turn
      for (int f = 0; f < N_LINKS; f += (1 << tx_mode)) begin
        int width;
        int l;
        int sent;
        width = 1 << tx_mode;
        if (cur[f] == null && tx_state == TX_RUN && !hold_frames) begin
          int best_link;
          int best_vc;
          best_link = -1;
          best_vc = -1;
          for (int k = f; k < f + width; k++)
          for (int v = 0; v < N_VCS; v++) begin
            int p;
            p = fabric.port(node, k, v);
            if (fabric.port_q[p].size() == 0 || fabric.port_q[p][0].due > cycle || !out_credit(f, v, 0))
              continue;
            if (best_link < 0 || fabric.port_q[p][0].due <
                                 fabric.port_q[fabric.port(node, best_link, best_vc)][0].due) begin
              best_link = k;
              best_vc = v;
            end
          end
          if (best_link >= 0) begin
            cur[f] = fabric.port_q[fabric.port(node, best_link, best_vc)].pop_front();
            cur_pos[f] = 0;
          end
        end
        sent = 0;
        while (cur[f] != null && sent < (wide_tx ? width : 1)) begin
          lane_flit_t t;
          l = f + cur_pos[f] % width;
          if (!(!used[l] && out_credit(f, cur[f].vc, cur_pos[f]) &&
                (force_flit[l] || !($urandom_range(99, 0) < knobs.rx_bubble_pct))))
            break;
          t.data = cur[f].flit[cur_pos[f]];
          t.sop = cur_pos[f] == 0;
          t.eop = cur_pos[f] == cur[f].flit.size() - 1;
          t.vc = cur[f].vc[0];
          t.ctrl = 0;
          push_line(l, t, 0);
          used[l] = 1;
          if (lane_credits) out_sent[l][cur[f].vc] += CREDIT_W'(charge_of(cur_pos[f] >> tx_mode));
          else out_sent[f][cur[f].vc] += CREDIT_W'(charge_of(cur_pos[f]));
          cur_pos[f]++;
          if (cur_pos[f] == cur[f].flit.size()) cur[f] = null;
          force_flit[l] = 0;
          sent++;
        end
        if (width > 1 && sent == width) wide_words++;
      end

      // Lane delays, the same for every flit of a lane so that each lane keeps its order
      for (int l = 0; l < N_LINKS; l++) begin
        out_valid[l] = 0;
        if (line[l].size() != 0 && line[l][0].due <= cycle) begin
          line_entry_t e;
          e = line[l].pop_front();
          out_valid[l] = 1;
          out[l] = e.flit;
          if (e.is_credit) begin
            in_wire[l] = e.counts;
            in_wire_valid[l] = 1;
          end
        end
      end
    endfunction
  endclass

  qh_lane_group groups[MAX_NODES];

  function automatic qh_lane_group group_of(int node);
    if (groups[node] == null) groups[node] = new(node);
    return groups[node];
  endfunction
endpackage
