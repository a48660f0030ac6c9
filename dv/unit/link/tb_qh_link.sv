// Two qh_link instances joined back to back through a stalling, skewed channel
module tb_qh_link;
  import qh_pkg::*;

  localparam int unsigned SIDES = 2;
  localparam int unsigned WATCHDOG = 3_000_000;
  localparam int unsigned RISK_SPAN = 4000;

  typedef struct {
    int unsigned flits;
    int unsigned vc;
    bit          at_risk;
  } frame_t;

  typedef struct {
    int unsigned link;
    int unsigned vc;
    int unsigned start;
    int unsigned flits;
    int unsigned width_log2;
    logic [FLIT_W-1:0] data[$];
  } held_t;

  typedef struct {
    int unsigned due;
    logic [FLIT_W-1:0] data;
    logic sop;
    logic eop;
    logic vc;
    logic ctrl;
  } wire_flit_t;

  logic clk = 1'b0;
  logic [SIDES-1:0] rst_n;
  qh_cfg_t cfg[SIDES];
  logic [SIDES-1:0] marks_valid;
  logic [SIDES-1:0][N_PATHS-1:0] marks;

  always #1 clk = ~clk;

  // Knobs
  int unsigned seed;
  int unsigned frames_per_side;
  int unsigned stall_pct;
  int unsigned gap_pct;
  int unsigned free_delay_max;
  int unsigned skew_max;
  int unsigned mode_changes;
  int unsigned cycle;
  int errors;

  // Per-side link wires
  logic [SIDES-1:0][N_LINKS-1:0] tx_valid;
  logic [SIDES-1:0][N_LINKS-1:0] tx_ready;
  logic [SIDES-1:0][N_LINKS-1:0][FLIT_W-1:0] tx_data;
  logic [SIDES-1:0][N_LINKS-1:0] tx_sop;
  logic [SIDES-1:0][N_LINKS-1:0] tx_eop;
  logic [SIDES-1:0][N_LINKS-1:0] tx_vc;
  logic [SIDES-1:0][N_LINKS-1:0] tx_ctrl;
  logic [SIDES-1:0][N_LINKS-1:0] rx_valid;
  logic [SIDES-1:0][N_LINKS-1:0][FLIT_W-1:0] rx_data;
  logic [SIDES-1:0][N_LINKS-1:0] rx_sop;
  logic [SIDES-1:0][N_LINKS-1:0] rx_eop;
  logic [SIDES-1:0][N_LINKS-1:0] rx_vc;
  logic [SIDES-1:0][N_LINKS-1:0] rx_ctrl;
  logic [SIDES-1:0][N_LINKS-1:0] link_up;
  logic [SIDES-1:0] regroup;
  qh_events_t ev[SIDES];

  qh_txpath_if path[SIDES] ();
  qh_rxstream_if rxs[SIDES] ();
  qh_rxbuf_if rxbuf[SIDES] ();

  for (genvar s = 0; s < SIDES; s++) begin : g_side
    qh_link u_link (
        .clk            (clk),
        .rst_n          (rst_n[s]),
        .cfg            (cfg[s]),
        .link_tx_valid  (tx_valid[s]),
        .link_tx_ready  (tx_ready[s]),
        .link_tx_data   (tx_data[s]),
        .link_tx_sop    (tx_sop[s]),
        .link_tx_eop    (tx_eop[s]),
        .link_tx_vc     (tx_vc[s]),
        .link_tx_ctrl   (tx_ctrl[s]),
        .link_rx_valid  (rx_valid[s]),
        .link_rx_data   (rx_data[s]),
        .link_rx_sop    (rx_sop[s]),
        .link_rx_eop    (rx_eop[s]),
        .link_rx_vc     (rx_vc[s]),
        .link_rx_ctrl   (rx_ctrl[s]),
        .path           (path[s]),
        .rxs            (rxs[s]),
        .rxbuf          (rxbuf[s]),
        .ack_marks_valid(marks_valid[s]),
        .ack_marks      (marks[s]),
        .link_up        (link_up[s]),
        .regroup        (regroup[s]),
        .ev             (ev[s])
    );
  end

  virtual qh_txpath_if vpath[SIDES];
  virtual qh_rxstream_if vrxs[SIDES];
  virtual qh_rxbuf_if vrxbuf[SIDES];

  initial begin
    vpath[0]  = path[0];
    vpath[1]  = path[1];
    vrxs[0]   = rxs[0];
    vrxs[1]   = rxs[1];
    vrxbuf[0] = rxbuf[0];
    vrxbuf[1] = rxbuf[1];
  end

  // Frame contents
  function automatic logic [FLIT_W-1:0] flit_of(
      int unsigned side, int unsigned seq, int unsigned flits, int unsigned vc, int unsigned index);
    logic [FLIT_W-1:0] value;
    for (int w = 0; w < 4; w++) begin
      value[w*32+:32] = (seq * 32'h9E37_79B9) ^ (index * 32'h85EB_CA6B) ^ (w * 32'hC2B2_AE35) ^
          (side << 31);
    end
    if (index == 0) value[63:0] = {8'h5A, 7'(side), 1'(vc), 16'(flits), 32'(seq)};
    return value;
  endfunction

  function automatic int unsigned pick_len();
    int unsigned r = $urandom_range(99);
    if (r < 35) return $urandom_range(64);
    if (r < 70) return $urandom_range(1024);
    return $urandom_range(4096, 3000);
  endfunction

  // Expected frames per receiving side by sequence number, and the last one seen per buffer
  frame_t expected[SIDES][int unsigned];
  int last_seq[SIDES][N_RXBUF];
  int unsigned sent_frames[SIDES];
  int unsigned got_frames[SIDES];
  int unsigned lost_frames;
  int unsigned epoch[SIDES];
  int unsigned next_seq[SIDES];
  // A path takes a second grant while its first frame is streamed, so frames take turns per path
  int unsigned path_ticket[SIDES][N_PATHS];
  int unsigned path_turn[SIDES][N_PATHS];
  int unsigned risk_until;

  task automatic mark_all_at_risk();
    for (int s = 0; s < SIDES; s++) foreach (expected[s][q]) expected[s][q].at_risk = 1'b1;
    risk_until = cycle + RISK_SPAN;
  endtask

  // Channel, one FIFO per direction and link. Each lane's delay is a common base plus its own
  // skew, and the queue keeps order when the base changes.
  wire_flit_t channel[SIDES][N_LINKS][$];
  int unsigned latency[N_LINKS];

  task automatic set_latency(int unsigned base_min, int unsigned base_max);
    int unsigned base = $urandom_range(base_max, base_min);
    for (int l = 0; l < N_LINKS; l++) latency[l] = base + $urandom_range(skew_max);
    $display("cycle %0d: lane delays %0d %0d %0d %0d", cycle, latency[0], latency[1], latency[2],
             latency[3]);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int s = 0; s < SIDES; s++) begin
      for (int l = 0; l < N_LINKS; l++) begin
        wire_flit_t f;
        if (tx_valid[s][l] && tx_ready[s][l]) begin
          f.due  = cycle + latency[l];
          f.data = tx_data[s][l];
          f.sop  = tx_sop[s][l];
          f.eop  = tx_eop[s][l];
          f.vc   = tx_vc[s][l];
          f.ctrl = tx_ctrl[s][l];
          channel[s][l].push_back(f);
        end
        tx_ready[s][l] <= ($urandom_range(99) >= stall_pct);

        // Deliver to the other side
        if (channel[s][l].size() != 0 && channel[s][l][0].due <= cycle) begin
          f = channel[s][l].pop_front();
          rx_valid[1-s][l] <= 1'b1;
          rx_data[1-s][l] <= f.data;
          rx_sop[1-s][l] <= f.sop;
          rx_eop[1-s][l] <= f.eop;
          rx_vc[1-s][l] <= f.vc;
          rx_ctrl[1-s][l] <= f.ctrl;
        end else begin
          rx_valid[1-s][l] <= 1'b0;
        end
      end
    end
  end

  // Credit model per transmitting side and buffer, written from the link rules. A data flit is
  // charged to the first lane of its path in the grouping of the last marker on its lane.
  bit pending_model[SIDES][N_LINKS];
  bit restarting[SIDES][N_LINKS];
  bit fresh[SIDES][N_LINKS];
  int unsigned grace_until[SIDES];
  logic [CREDIT_W-1:0] limit_model[SIDES][N_LINKS][N_VCS];
  logic [CREDIT_W-1:0] sent_model[SIDES][N_LINKS][N_VCS];
  int unsigned checked_flits;
  int unsigned markers_seen;
  int unsigned deskew_peak;

  always @(posedge clk) begin
    for (int l = 0; l < N_LINKS; l++) begin
      if (g_side[0].u_link.u_deskew.count[l] > deskew_peak)
        deskew_peak = g_side[0].u_link.u_deskew.count[l];
      if (g_side[1].u_link.u_deskew.count[l] > deskew_peak)
        deskew_peak = g_side[1].u_link.u_deskew.count[l];
    end
  end

  // Inits one lane sent since its side's reset, to show that long round trips repeat them
  int unsigned inits_since_reset[SIDES][N_LINKS];
  int unsigned most_inits;

  task automatic credit_reset(int unsigned s);
    for (int l = 0; l < N_LINKS; l++) begin
      inits_since_reset[s][l] = 0;
      pending_model[s][l] = 1'b1;
      restarting[s][l] = 1'b0;
      fresh[s][l] = 1'b0;
      for (int v = 0; v < N_VCS; v++) sent_model[s][l][v] = '0;
    end
  endtask

  always @(posedge clk) begin
    for (int s = 0; s < SIDES; s++) begin
      if (!rst_n[s]) begin
        credit_reset(s);
        continue;
      end
      for (int l = 0; l < N_LINKS; l++) begin
        qh_ctrl_flit_t c;

        // What this side receives
        c = qh_ctrl_flit_t'(rx_data[s][l]);
        if (rx_valid[s][l] && rx_ctrl[s][l]) begin
          if (c.kind == CTRL_INIT) begin
            restarting[s][l] = 1'b1;
            fresh[s][l] = 1'b0;
            // The whole side falls back to one-link paths within a few cycles
            grace_until[s] = cycle + 4;
          end else if (c.kind == CTRL_INIT_ACK) begin
            pending_model[s][l] = 1'b0;
          end else if (c.kind == CTRL_CREDIT && !pending_model[s][l]) begin
            limit_model[s][l][0] = c.credit_req;
            limit_model[s][l][1] = c.credit_rsp;
            fresh[s][l] = 1'b1;
          end
        end
      end

      for (int l = 0; l < N_LINKS; l++) begin
        qh_ctrl_flit_t c;

        // What this side sends
        c = qh_ctrl_flit_t'(tx_data[s][l]);
        if (tx_valid[s][l] && tx_ready[s][l]) begin
          if (tx_ctrl[s][l] && c.kind == CTRL_INIT) begin
            inits_since_reset[s][l]++;
            if (inits_since_reset[s][l] > most_inits) most_inits = inits_since_reset[s][l];
          end else if (tx_ctrl[s][l] && c.kind == CTRL_INIT_ACK) begin
            restarting[s][l] = 1'b0;
            for (int v = 0; v < N_VCS; v++) sent_model[s][l][v] = '0;
          end else if (tx_ctrl[s][l] && c.kind == CTRL_MARKER) begin
            markers_seen++;
          end else if (!tx_ctrl[s][l]) begin
            int unsigned v;
            v = tx_vc[s][l];
            // Every lane of a striped path spends its own credit
            if (!restarting[s][l] && cycle > grace_until[s]) begin
              if (pending_model[s][l] || !fresh[s][l] ||
                  (CREDIT_W'(limit_model[s][l][v] - sent_model[s][l][v]) == '0)) begin
                $display("ERROR: side %0d lane %0d vc %0d: data flit without credit", s, l, v);
                errors++;
              end
              sent_model[s][l][v] = sent_model[s][l][v] + 1'b1;
              checked_flits++;
            end
          end
        end
      end
    end
  end

  // Source of frames per side, standing in for qh_tx. Inputs are driven on the falling edge.
  int unsigned grants[SIDES][N_PATHS];
  bit light;
  int unsigned prev_mode[SIDES];

  task automatic stream_frame(int unsigned s, int unsigned p, int unsigned seq, int unsigned vc,
                              int unsigned flits, int unsigned my_epoch, int unsigned ticket);
    int unsigned index = 0;
    while (path_turn[s][p] != ticket) begin
      @(posedge clk);
      if (epoch[s] != my_epoch) return;
    end
    while (index < flits) begin
      @(negedge clk);
      if (epoch[s] != my_epoch) return;
      if ($urandom_range(99) < gap_pct) begin
        vpath[s].s_valid[p] = 1'b0;
        continue;
      end
      vpath[s].s_valid[p] = 1'b1;
      vpath[s].s_data[p] = flit_of(s, seq, flits, vc, index);
      vpath[s].s_sop[p] = (index == 0);
      vpath[s].s_eop[p] = (index == flits - 1);
      vpath[s].s_vc[p] = 1'(vc);
      do begin
        @(posedge clk);
        if (epoch[s] != my_epoch) return;
      end while (!vpath[s].s_ready[p]);
      if (index == 0) begin
        frame_t f;
        f.flits = flits;
        f.vc = vc;
        f.at_risk = (link_up[s] != '1) || (link_up[1-s] != '1);
        expected[1-s][seq] = f;
      end
      index++;
    end
    @(negedge clk);
    if (epoch[s] == my_epoch) begin
      vpath[s].s_valid[p] = 1'b0;
      path_turn[s][p]++;
    end
  endtask

  task automatic source(int unsigned s);
    int unsigned my_epoch = epoch[s];
    while (sent_frames[s] < frames_per_side) begin
      int unsigned len = (light && s == 0) ? $urandom_range(64) : pick_len();
      int unsigned vc = $urandom_range(1);
      int unsigned width_log2 = cfg[s].path_width_log2;
      int unsigned flits = frame_flits(PLEN_W'(len), 2'(width_log2));
      int unsigned common;
      logic [N_PATHS-1:0] paths;
      int unsigned seq;
      int unsigned granted;
      int unsigned ticket;

      @(negedge clk);
      if (epoch[s] != my_epoch) return;
      // A pinned frame names a path that exists in the old and the new grouping alike
      common = N_PATHS >> ((width_log2 > prev_mode[s]) ? width_log2 : prev_mode[s]);
      paths = ($urandom_range(3) == 0) ? N_PATHS'(1 << $urandom_range(common - 1)) : '1;
      vpath[s].req_vc = 1'(vc);
      vpath[s].req_paths = paths;
      vpath[s].req_flits = FRAME_FLITS_W'(flits);
      // The request is raised only while a path of its set is up, as qh_tx raises it
      forever begin
        vpath[s].req_valid = |(paths & vpath[s].path_up);
        @(posedge clk);
        if (epoch[s] != my_epoch) return;
        if (vpath[s].req_valid && vpath[s].req_ready) break;
        @(negedge clk);
        if (epoch[s] != my_epoch) return;
      end
      granted = vpath[s].gnt_path;
      if (!paths[granted]) begin
        $display("ERROR: side %0d granted path %0d outside %b", s, granted, paths);
        errors++;
      end
      if (paths == '1) grants[s][granted]++;
      seq = next_seq[s]++;
      ticket = path_ticket[s][granted]++;
      sent_frames[s]++;
      fork
        stream_frame(s, granted, seq, vc, flits, my_epoch, ticket);
      join_none
      @(negedge clk);
      vpath[s].req_valid = 1'b0;
      repeat ((light && s == 0) ? 40 : $urandom_range(3)) @(posedge clk);
    end
  endtask

  task automatic quiet_source(int unsigned s);
    vpath[s].path_open = '1;
    vpath[s].req_valid = 1'b0;
    vpath[s].req_vc = 1'b0;
    vpath[s].req_paths = '0;
    vpath[s].req_flits = '0;
    vpath[s].s_valid = '0;
    vpath[s].s_data = '0;
    vpath[s].s_sop = '0;
    vpath[s].s_eop = '0;
    vpath[s].s_vc = '0;
  endtask

  // Receiver per side: frame capture, checks, buffer read-back and frees
  held_t open_frame[SIDES][N_LINKS][N_VCS];
  bit is_open[SIDES][N_LINKS][N_VCS];
  held_t held[SIDES][N_RXBUF][$];
  int occupancy_model[SIDES][N_RXBUF];
  int unsigned readbacks;
  int unsigned striped_frames;

  task automatic close_frame(int unsigned s, int unsigned l, int unsigned v, bit complete);
    held_t h = open_frame[s][l][v];
    int unsigned seq;
    int unsigned flits;
    int unsigned b = l * N_VCS + v;

    is_open[s][l][v] = 1'b0;
    held[s][b].push_back(h);
    seq   = h.data[0][31:0];
    flits = h.data[0][47:32];

    if (!complete || h.data[0][63:56] != 8'h5A || flits != h.flits ||
        !expected[s].exists(seq)) begin
      // Only a frame caught in a reset may arrive cut short
      if (cycle > risk_until) begin
        $display("ERROR: side %0d link %0d vc %0d: broken or unknown frame of %0d flits", s, l, v,
                 h.flits);
        errors++;
      end
      return;
    end

    if (int'(seq) <= last_seq[s][b]) begin
      $display("ERROR: side %0d buffer %0d: frame %0d after frame %0d", s, b, seq, last_seq[s][b]);
      errors++;
    end
    last_seq[s][b] = seq;
    if (expected[s][seq].vc != v) begin
      $display("ERROR: side %0d link %0d: frame %0d on vc %0d", s, l, seq, v);
      errors++;
    end
    expected[s].delete(seq);
    for (int i = 0; i < h.flits; i++) begin
      if (h.data[i] !== flit_of(1 - s, seq, flits, v, i)) begin
        $display("ERROR: side %0d link %0d vc %0d: frame %0d flit %0d corrupt", s, l, v, seq, i);
        errors++;
        break;
      end
    end
    if (cfg[s].path_width_log2 != 0) striped_frames++;
    got_frames[s]++;
  endtask

  // A path's flits of a cycle are on its lanes in frame order, each in its own lane's buffer
  always @(posedge clk) begin
    for (int s = 0; s < SIDES; s++) begin
      if (!rst_n[s]) continue;
      for (int k = 0; k < N_LINKS; k++) begin
        int unsigned l;
        int unsigned w;
        w = (vrxs[s].width_log2[k] >= 2) ? 2 : vrxs[s].width_log2[k];
        l = k & ~((1 << w) - 1);
        if (vrxs[s].valid[k]) begin
          int unsigned v;
          v = vrxs[s].vc[k];
          if (vrxs[s].sop[k]) begin
            if (is_open[s][l][v]) close_frame(s, l, v, 1'b0);
            open_frame[s][l][v].link = l;
            open_frame[s][l][v].vc = v;
            open_frame[s][l][v].start = vrxs[s].addr[k];
            open_frame[s][l][v].flits = 0;
            open_frame[s][l][v].width_log2 = w;
            open_frame[s][l][v].data.delete();
            is_open[s][l][v] = 1'b1;
          end
          if (!is_open[s][l][v]) begin
            $display("ERROR: side %0d link %0d vc %0d: flit outside a frame", s, k, v);
            errors++;
          end else begin
            open_frame[s][l][v].data.push_back(vrxs[s].data[k]);
            open_frame[s][l][v].flits++;
            occupancy_model[s][k*N_VCS+v]++;
            if (occupancy_model[s][k*N_VCS+v] > RXBUF_FLITS) begin
              $display("ERROR: side %0d buffer %0d overrun", s, k * N_VCS + v);
              errors++;
            end
            if (vrxs[s].eop[k]) close_frame(s, l, v, 1'b1);
          end
        end
      end
    end
  end

  // Reads four flits and compares those inside the frame two cycles later
  task automatic read_back(int unsigned s, int unsigned b, const ref held_t h,
                           input int unsigned offset);
    logic [4*FLIT_W-1:0] got;
    int unsigned my_epoch = epoch[s];
    @(negedge clk);
    vrxbuf[s].rd_valid = 1'b1;
    vrxbuf[s].rd_buf   = RXBUF_ID_W'(b);
    vrxbuf[s].rd_addr  = RXBUF_ADDR_W'(h.start + offset);
    @(negedge clk);
    vrxbuf[s].rd_valid = 1'b0;
    @(negedge clk);
    got = vrxbuf[s].rd_data;
    // A reset during the read leaves the buffer to the next frames
    if (epoch[s] != my_epoch) return;
    for (int i = 0; i < 4; i++) begin
      if (offset + i < h.flits && got[i*FLIT_W+:FLIT_W] !== h.data[offset+i]) begin
        $display("ERROR: side %0d buffer %0d: read-back at %0d differs", s, b,
                 h.start + offset + i);
        errors++;
      end
    end
    readbacks++;
  endtask

  task automatic consumer(int unsigned s);
    int unsigned my_epoch = epoch[s];
    forever begin
      int unsigned b = $urandom_range(N_RXBUF - 1);
      @(posedge clk);
      if (epoch[s] != my_epoch) return;
      if (held[s][b].size() == 0) continue;
      repeat ($urandom_range(free_delay_max)) @(posedge clk);
      if (epoch[s] != my_epoch) return;
      begin
        held_t h = held[s][b][0];
        read_back(s, b, h, 0);
        read_back(s, b, h, $urandom_range(h.flits - 1));
        if (epoch[s] != my_epoch) return;
        void'(held[s][b].pop_front());
        @(negedge clk);
        vrxbuf[s].free_valid = 1'b1;
        vrxbuf[s].free_buf   = RXBUF_ID_W'(b);
        vrxbuf[s].free_flits = FRAME_FLITS_W'(h.flits);
        for (int j = 0; j < (1 << h.width_log2); j++) begin
          occupancy_model[s][(h.link + j) * N_VCS + h.vc] -=
              (h.flits + (1 << h.width_log2) - 1 - j) >> h.width_log2;
        end
        @(negedge clk);
        vrxbuf[s].free_valid = 1'b0;
      end
    end
  endtask

  task automatic quiet_receiver(int unsigned s);
    vrxbuf[s].rd_valid = 1'b0;
    vrxbuf[s].rd_buf = '0;
    vrxbuf[s].rd_addr = '0;
    vrxbuf[s].free_valid = 1'b0;
    vrxbuf[s].free_buf = '0;
    vrxbuf[s].free_flits = '0;
    for (int b = 0; b < N_RXBUF; b++) begin
      held[s][b].delete();
      occupancy_model[s][b] = 0;
    end
    for (int l = 0; l < N_LINKS; l++) for (int v = 0; v < N_VCS; v++) is_open[s][l][v] = 1'b0;
  endtask

  // Reset one side in mid-traffic and start its source and consumer again
  task automatic reset_side(int unsigned s, int unsigned cycles);
    $display("cycle %0d: reset side %0d for %0d cycles", cycle, s, cycles);
    epoch[s]++;
    for (int p = 0; p < N_PATHS; p++) begin
      path_ticket[s][p] = 0;
      path_turn[s][p] = 0;
    end
    mark_all_at_risk();
    rst_n[s] <= 1'b0;
    @(posedge clk);
    quiet_source(s);
    quiet_receiver(s);
    repeat (cycles) @(posedge clk);
    mark_all_at_risk();
    rst_n[s] <= 1'b1;
    fork
      source(s);
      consumer(s);
    join_none
  endtask

  // New grouping on both sides, the second one a little later
  task automatic change_mode(int unsigned width_log2);
    int unsigned first = $urandom_range(1);
    $display("cycle %0d: path width log2 %0d", cycle, width_log2);
    prev_mode[first] = cfg[first].path_width_log2;
    cfg[first].path_width_log2 = 2'(width_log2);
    repeat ($urandom_range(400)) @(posedge clk);
    prev_mode[1-first] = cfg[1-first].path_width_log2;
    cfg[1-first].path_width_log2 = 2'(width_log2);
  endtask

  // Sprayed grants per path over a span, with or without marks on one path
  task automatic grant_share(int unsigned span, int marked, output real share[N_PATHS]);
    int unsigned at_start[N_PATHS];
    int unsigned total = 0;
    for (int p = 0; p < N_PATHS; p++) at_start[p] = grants[0][p];
    for (int c = 0; c < span; c++) begin
      @(negedge clk);
      marks_valid[0] = (marked >= 0) && (c % 50 == 0);
      marks[0] = (marked >= 0) ? N_PATHS'(1 << marked) : '0;
    end
    @(negedge clk);
    marks_valid[0] = 1'b0;
    for (int p = 0; p < N_PATHS; p++) total += grants[0][p] - at_start[p];
    for (int p = 0; p < N_PATHS; p++)
      share[p] = (total == 0) ? 0.0 : real'(grants[0][p] - at_start[p]) / real'(total);
    $display("cycle %0d: sprayed grants %0d, shares %0.3f %0.3f %0.3f %0.3f (marked path %0d)",
             cycle, total, share[0], share[1], share[2], share[3], marked);
  endtask

  function automatic bit all_delivered();
    for (int s = 0; s < SIDES; s++) begin
      if (sent_frames[s] < frames_per_side) return 1'b0;
      foreach (expected[1-s][q]) if (!expected[1-s][q].at_risk) return 1'b0;
    end
    return 1'b1;
  endfunction

  initial begin
    real base_share[N_PATHS];
    real marked_share[N_PATHS];
    int unsigned base_min;
    int unsigned base_max;
    int unsigned grouping;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("frames=%d", frames_per_side)) frames_per_side = 3000;
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 20;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 5;
    if (!$value$plusargs("free_delay=%d", free_delay_max)) free_delay_max = 40;
    if (!$value$plusargs("skew=%d", skew_max)) skew_max = 16;
    if (!$value$plusargs("mode_changes=%d", mode_changes)) mode_changes = 8;
    if (!$value$plusargs("latency_min=%d", base_min)) base_min = 2;
    if (!$value$plusargs("latency_max=%d", base_max)) base_max = 24;
    void'($urandom(seed));
    cycle = 0;
    set_latency(base_min, base_max);

    for (int s = 0; s < SIDES; s++) begin
      cfg[s] = '0;
      cfg[s].enable = 1'b1;
      cfg[s].path_enable = '1;
      cfg[s].path_width_log2 = 2'd0;
      prev_mode[s] = 0;
      for (int b = 0; b < N_RXBUF; b++) last_seq[s][b] = -1;
    end
    errors = 0;
    deskew_peak = 0;
    most_inits = 0;
    risk_until = 0;
    light = 1'b0;
    rst_n = '0;
    tx_ready = '0;
    rx_valid = '0;
    marks_valid = '0;
    marks = '0;
    credit_reset(0);
    credit_reset(1);
    quiet_source(0);
    quiet_source(1);
    quiet_receiver(0);
    quiet_receiver(1);

    repeat (5) @(posedge clk);
    rst_n <= '1;
    fork
      source(0);
      source(1);
      consumer(0);
      consumer(1);
    join_none

    // Handshake after reset of one side, then the other, in mid-traffic
    repeat ($urandom_range(6000, 3000)) @(posedge clk);
    reset_side(1, $urandom_range(20, 2));
    repeat ($urandom_range(6000, 3000)) @(posedge clk);
    reset_side(0, $urandom_range(20, 2));

    // Round trips of about 100 and 300 cycles, resets included, so that INITs repeat
    set_latency(45, 55);
    repeat (2000) @(posedge clk);
    reset_side(0, $urandom_range(20, 2));
    repeat ($urandom_range(6000, 3000)) @(posedge clk);
    set_latency(145, 155);
    repeat (2000) @(posedge clk);
    fork
      reset_side(0, $urandom_range(20, 2));
      reset_side(1, $urandom_range(20, 2));
    join
    repeat ($urandom_range(6000, 3000)) @(posedge clk);
    set_latency(base_min, base_max);
    repeat (1000) @(posedge clk);

    // Marks steer sprayed frames away from their path
    light = 1'b1;
    grant_share(5000, -1, base_share);
    grant_share(5000, 0, marked_share);
    light = 1'b0;
    if (base_share[0] < 0.2 || marked_share[0] > 0.02) begin
      $display("ERROR: marked path 0 took %0.3f of sprayed grants, %0.3f without marks",
               marked_share[0], base_share[0]);
      errors++;
    end

    // Groupings changed under traffic, each visited, with one reset while striped
    for (int i = 0; i < mode_changes; i++) begin
      int unsigned order[6] = '{1, 2, 0, 2, 1, 0};
      if (i < 6) grouping = order[i];
      else grouping = (grouping + $urandom_range(2, 1)) % 3;
      change_mode(grouping);
      repeat ($urandom_range(8000, 3000)) @(posedge clk);
      if (i == 3) reset_side($urandom_range(1), $urandom_range(20, 2));
    end
    change_mode(0);

    while (!all_delivered() && cycle < WATCHDOG) @(posedge clk);
    repeat (200) @(posedge clk);

    if (cycle >= WATCHDOG) begin
      $display("ERROR: watchdog: %0d and %0d of %0d frames sent", sent_frames[0], sent_frames[1],
               frames_per_side);
      errors++;
    end
    if (link_up != '1) begin
      $display("ERROR: links not up at the end: %b", link_up);
      errors++;
    end
    if (most_inits < 3) begin
      $display("ERROR: no lane repeated its init, at most %0d after a reset", most_inits);
      errors++;
    end
    if (checked_flits == 0 || readbacks == 0 || striped_frames == 0 || markers_seen == 0) begin
      $display("ERROR: nothing was checked");
      errors++;
    end
    $display(
        "seed %0d: %0d and %0d frames received, %0d while striped, %0d markers, %0d flits checked, deskew peak %0d, up to %0d inits per reset, %0d cycles",
        seed, got_frames[0], got_frames[1], striped_frames, markers_seen, checked_flits,
        deskew_peak, most_inits, cycle);
    if (errors == 0) $display("PASS tb_qh_link seed %0d", seed);
    else $display("FAIL tb_qh_link seed %0d: %0d errors", seed, errors);
    $finish;
  end

endmodule
