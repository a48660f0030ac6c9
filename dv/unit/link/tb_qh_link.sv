// Two qh_link instances joined back to back through a stalling channel
module tb_qh_link;
  import qh_pkg::*;

  localparam int unsigned SIDES = 2;
  localparam int unsigned WATCHDOG = 3_000_000;

  typedef struct {
    int unsigned seq;
    int unsigned flits;
    bit          at_risk;
  } frame_t;

  typedef struct {
    int unsigned link;
    int unsigned vc;
    int unsigned start;
    int unsigned flits;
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
  qh_cfg_t cfg;

  always #1 clk = ~clk;

  // Knobs
  int unsigned seed;
  int unsigned frames_per_side;
  int unsigned stall_pct;
  int unsigned gap_pct;
  int unsigned free_delay_max;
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
  qh_events_t ev[SIDES];

  qh_txpath_if path[SIDES] ();
  qh_rxstream_if rxs[SIDES] ();
  qh_rxbuf_if rxbuf[SIDES] ();

  for (genvar s = 0; s < SIDES; s++) begin : g_side
    qh_link u_link (
        .clk          (clk),
        .rst_n        (rst_n[s]),
        .cfg          (cfg),
        .link_tx_valid(tx_valid[s]),
        .link_tx_ready(tx_ready[s]),
        .link_tx_data (tx_data[s]),
        .link_tx_sop  (tx_sop[s]),
        .link_tx_eop  (tx_eop[s]),
        .link_tx_vc   (tx_vc[s]),
        .link_tx_ctrl (tx_ctrl[s]),
        .link_rx_valid(rx_valid[s]),
        .link_rx_data (rx_data[s]),
        .link_rx_sop  (rx_sop[s]),
        .link_rx_eop  (rx_eop[s]),
        .link_rx_vc   (rx_vc[s]),
        .link_rx_ctrl (rx_ctrl[s]),
        .path         (path[s]),
        .rxs          (rxs[s]),
        .rxbuf        (rxbuf[s]),
        .link_up      (link_up[s]),
        .ev           (ev[s])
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

  function automatic int unsigned flits_for(int unsigned len);
    return HDR_FLITS + (len + FLIT_BYTES - 1) / FLIT_BYTES + 1;
  endfunction

  function automatic int unsigned pick_len();
    int unsigned r = $urandom_range(99);
    if (r < 35) return $urandom_range(64);
    if (r < 70) return $urandom_range(1024);
    return $urandom_range(4096, 3000);
  endfunction

  // Expected frames per receiving side, link and VC, in send order
  frame_t expected[SIDES][N_LINKS][N_VCS][$];
  int unsigned sent_frames[SIDES];
  int unsigned got_frames[SIDES];
  int unsigned lost_frames;
  int unsigned epoch[SIDES];
  int unsigned next_seq[SIDES];

  task automatic mark_all_at_risk();
    for (int s = 0; s < SIDES; s++)
      for (int l = 0; l < N_LINKS; l++)
        for (int v = 0; v < N_VCS; v++)
          foreach (expected[s][l][v][i]) expected[s][l][v][i].at_risk = 1'b1;
  endtask

  // Channel, one FIFO per direction and link
  wire_flit_t  channel[  SIDES] [N_LINKS][$];
  int unsigned latency[N_LINKS];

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

  // Credit model per transmitting side and link, written from the link rules
  bit pending_model[SIDES][N_LINKS];
  bit restarting[SIDES][N_LINKS];
  bit fresh[SIDES][N_LINKS];
  logic [CREDIT_W-1:0] limit_model[SIDES][N_LINKS][N_VCS];
  logic [CREDIT_W-1:0] sent_model[SIDES][N_LINKS][N_VCS];
  int unsigned checked_flits;

  task automatic credit_reset(int unsigned s);
    for (int l = 0; l < N_LINKS; l++) begin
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
          end else if (c.kind == CTRL_INIT_ACK) begin
            pending_model[s][l] = 1'b0;
          end else if (c.kind == CTRL_CREDIT && !pending_model[s][l]) begin
            limit_model[s][l][0] = c.credit_req;
            limit_model[s][l][1] = c.credit_rsp;
            fresh[s][l] = 1'b1;
          end
        end

        // What this side sends
        c = qh_ctrl_flit_t'(tx_data[s][l]);
        if (tx_valid[s][l] && tx_ready[s][l]) begin
          if (tx_ctrl[s][l] && c.kind == CTRL_INIT_ACK) begin
            restarting[s][l] = 1'b0;
            for (int v = 0; v < N_VCS; v++) sent_model[s][l][v] = '0;
          end else if (!tx_ctrl[s][l] && !restarting[s][l]) begin
            int unsigned v;
            v = tx_vc[s][l];
            if (pending_model[s][l] || !fresh[s][l] ||
                (CREDIT_W'(limit_model[s][l][v] - sent_model[s][l][v]) == '0)) begin
              $display("ERROR: side %0d link %0d vc %0d: data flit without credit", s, l, v);
              errors++;
            end
            sent_model[s][l][v] = sent_model[s][l][v] + 1'b1;
            checked_flits++;
          end
        end
      end
    end
  end

  // Source of frames per side, standing in for qh_tx. Inputs are driven on the falling edge.
  task automatic stream_frame(int unsigned s, int unsigned p, int unsigned seq, int unsigned vc,
                              int unsigned flits, int unsigned my_epoch);
    int unsigned index = 0;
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
        f.seq = seq;
        f.flits = flits;
        f.at_risk = !link_up[s][p] || !link_up[1-s][p];
        expected[1-s][p][vc].push_back(f);
      end
      index++;
    end
    @(negedge clk);
    if (epoch[s] == my_epoch) vpath[s].s_valid[p] = 1'b0;
  endtask

  task automatic source(int unsigned s);
    int unsigned my_epoch = epoch[s];
    while (sent_frames[s] < frames_per_side) begin
      int unsigned len = pick_len();
      int unsigned vc = $urandom_range(1);
      int unsigned flits = flits_for(len);
      logic [N_PATHS-1:0] paths;
      int unsigned seq;
      int unsigned granted;

      @(negedge clk);
      if (epoch[s] != my_epoch) return;
      paths = ($urandom_range(3) == 0) ? N_PATHS'(1 << $urandom_range(N_PATHS - 1)) : '1;
      vpath[s].req_valid = 1'b1;
      vpath[s].req_vc = 1'(vc);
      vpath[s].req_paths = paths;
      vpath[s].req_flits = FRAME_FLITS_W'(flits);
      do begin
        @(posedge clk);
        if (epoch[s] != my_epoch) return;
      end while (!vpath[s].req_ready);
      granted = vpath[s].gnt_path;
      if (!paths[granted]) begin
        $display("ERROR: side %0d granted path %0d outside %b", s, granted, paths);
        errors++;
      end
      seq = next_seq[s]++;
      sent_frames[s]++;
      fork
        stream_frame(s, granted, seq, vc, flits, my_epoch);
      join_none
      @(negedge clk);
      vpath[s].req_valid = 1'b0;
      repeat ($urandom_range(3)) @(posedge clk);
    end
  endtask

  task automatic quiet_source(int unsigned s);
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

  task automatic close_frame(int unsigned s, int unsigned l, int unsigned v, bit complete);
    held_t h = open_frame[s][l][v];
    int unsigned seq;
    int unsigned flits;
    bit matched = 1'b0;

    is_open[s][l][v] = 1'b0;
    held[s][l*N_VCS+v].push_back(h);
    seq   = h.data[0][31:0];
    flits = h.data[0][47:32];

    if (!complete || h.data[0][63:56] != 8'h5A || flits != h.flits) begin
      // Only a frame caught in a reset may arrive cut short
      if (expected[s][l][v].size() == 0 || !expected[s][l][v][0].at_risk) begin
        $display("ERROR: side %0d link %0d vc %0d: broken frame of %0d flits", s, l, v, h.flits);
        errors++;
      end
      return;
    end

    while (expected[s][l][v].size() != 0) begin
      frame_t e = expected[s][l][v].pop_front();
      if (e.seq == seq) begin
        matched = 1'b1;
        break;
      end
      if (!e.at_risk) begin
        $display("ERROR: side %0d link %0d vc %0d: frame %0d missing, got %0d", s, l, v, e.seq,
                 seq);
        errors++;
      end
      lost_frames++;
    end
    if (!matched) begin
      $display("ERROR: side %0d link %0d vc %0d: unexpected frame %0d", s, l, v, seq);
      errors++;
      return;
    end
    for (int i = 0; i < h.flits; i++) begin
      if (h.data[i] !== flit_of(1 - s, seq, flits, v, i)) begin
        $display("ERROR: side %0d link %0d vc %0d: frame %0d flit %0d corrupt", s, l, v, seq, i);
        errors++;
        break;
      end
    end
    got_frames[s]++;
  endtask

  always @(posedge clk) begin
    for (int s = 0; s < SIDES; s++) begin
      if (!rst_n[s]) continue;
      for (int l = 0; l < N_LINKS; l++) begin
        if (vrxs[s].valid[l]) begin
          int unsigned v;
          v = vrxs[s].vc[l];
          if (vrxs[s].sop[l]) begin
            if (is_open[s][l][v]) close_frame(s, l, v, 1'b0);
            open_frame[s][l][v].link = l;
            open_frame[s][l][v].vc = v;
            open_frame[s][l][v].start = vrxs[s].addr[l];
            open_frame[s][l][v].flits = 0;
            open_frame[s][l][v].data.delete();
            is_open[s][l][v] = 1'b1;
          end
          if (!is_open[s][l][v]) begin
            $display("ERROR: side %0d link %0d vc %0d: flit outside a frame", s, l, v);
            errors++;
          end else begin
            open_frame[s][l][v].data.push_back(vrxs[s].data[l]);
            open_frame[s][l][v].flits++;
            occupancy_model[s][l*N_VCS+v]++;
            if (occupancy_model[s][l*N_VCS+v] > RXBUF_FLITS) begin
              $display("ERROR: side %0d buffer %0d overrun", s, l * N_VCS + v);
              errors++;
            end
            if (vrxs[s].eop[l]) close_frame(s, l, v, 1'b1);
          end
        end
      end
    end
  end

  // Reads four flits and compares those inside the frame two cycles later
  task automatic read_back(int unsigned s, int unsigned b, const ref held_t h,
                           input int unsigned offset);
    logic [4*FLIT_W-1:0] got;
    @(negedge clk);
    vrxbuf[s].rd_valid = 1'b1;
    vrxbuf[s].rd_buf   = RXBUF_ID_W'(b);
    vrxbuf[s].rd_addr  = RXBUF_ADDR_W'(h.start + offset);
    @(negedge clk);
    vrxbuf[s].rd_valid = 1'b0;
    @(negedge clk);
    got = vrxbuf[s].rd_data;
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
        occupancy_model[s][b] -= h.flits;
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

  function automatic bit all_delivered();
    for (int s = 0; s < SIDES; s++) begin
      if (sent_frames[s] < frames_per_side) return 1'b0;
      for (int l = 0; l < N_LINKS; l++)
      for (int v = 0; v < N_VCS; v++)
      foreach (expected[1-s][l][v][i]) if (!expected[1-s][l][v][i].at_risk) return 1'b0;
    end
    return 1'b1;
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("frames=%d", frames_per_side)) frames_per_side = 1200;
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 20;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 5;
    if (!$value$plusargs("free_delay=%d", free_delay_max)) free_delay_max = 40;
    void'($urandom(seed));
    for (int l = 0; l < N_LINKS; l++) latency[l] = $urandom_range(40, 2);

    cfg = '0;
    cfg.enable = 1'b1;
    cfg.path_enable = '1;
    cfg.path_width_log2 = 2'd0;
    cycle = 0;
    errors = 0;
    rst_n = '0;
    tx_ready = '0;
    rx_valid = '0;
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

    // Both sides at once, so that the two INITs cross
    repeat ($urandom_range(6000, 3000)) @(posedge clk);
    fork
      reset_side(0, $urandom_range(20, 2));
      reset_side(1, $urandom_range(20, 2));
    join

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
    if (checked_flits == 0 || readbacks == 0) begin
      $display("ERROR: nothing was checked");
      errors++;
    end
    $display(
        "seed %0d: %0d and %0d frames received, %0d lost to resets, %0d flits checked, %0d cycles",
        seed, got_frames[0], got_frames[1], lost_frames, checked_flits, cycle);
    if (errors == 0) $display("PASS tb_qh_link seed %0d", seed);
    else $display("FAIL tb_qh_link seed %0d: %0d errors", seed, errors);
    $finish;
  end

endmodule
