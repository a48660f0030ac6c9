// Unit testbench of qh_place: writes, zero-length start records and response packets against a
// byte model of host memory and of the receive buffers
module tb_qh_place;
  import qh_pkg::*;

  localparam int unsigned PACKETS = 3000;
  localparam longint unsigned WATCHDOG = 400000;
  localparam int unsigned BUF_MASK = RXBUF_FLITS - 1;

  typedef enum int {
    K_WRITE,
    K_WRITE2,
    K_EMPTY,
    K_READ_START,
    K_ATOMIC_START,
    K_RESPONSE,
    K_RESPONSE_FAIL,
    K_DROP
  } kind_e;

  typedef struct {
    kind_e                kind;
    int unsigned          buf_id;
    int unsigned          frame_start;
    int unsigned          frame_flits;
    logic [CTX_IDX_W-1:0] idx;
    logic [PSN_W-1:0]     psn;
    bit                   report;
    bit                   has_record;
    qh_rcv_record_t       record;
    bit                   rsp_seq;
    bit                   hold;
    int unsigned          bursts;
    int unsigned          b_back;
    longint unsigned      issued_at;
  } packet_t;

  typedef struct {
    longint unsigned         addr;
    int unsigned             len;
    int unsigned             beats_done;
    logic [CLIENT_TAG_W-1:0] tag;
    int                      packet;
  } burst_t;

  typedef struct {
    logic [AXI_DW-1:0] data;
    logic [AXI_SW-1:0] strb;
    logic              last;
  } beat_t;

  typedef struct {
    logic [CLIENT_TAG_W-1:0] tag;
    longint unsigned         due;
    int                      packet;
  } bresp_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  qh_cfg_t cfg;
  qh_events_t ev;

  qh_place_if plc_if ();
  qh_rxbuf_if rxbuf_if ();
  qh_axi_wr_if wr_if ();
  qh_axi_rd_if rd_if ();
  qh_placed_if placed_if ();
  qh_regbus_if regs_if ();

  qh_place u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .plc   (plc_if),
      .rxbuf (rxbuf_if),
      .wr    (wr_if),
      .rd    (rd_if),
      .placed(placed_if),
      .regs  (regs_if),
      .ev    (ev)
  );

  always #1 clk = ~clk;

  longint unsigned cycle = 0;
  int unsigned errors = 0;

  // Receive buffers and the frames in them, oldest first
  logic [FLIT_W-1:0] rxmem[N_RXBUF][RXBUF_FLITS];
  int unsigned buf_tail[N_RXBUF];
  int unsigned buf_used[N_RXBUF];
  int frames[N_RXBUF][$];

  // Packets, the page of each segment and the expected bytes of host memory
  packet_t packets[$];
  int page_owner[longint unsigned];
  logic [7:0] expected[longint unsigned];
  logic [7:0] written[longint unsigned];
  longint unsigned next_page = 64'h10;
  qh_place_cmd_t commands[$];

  // Outcome counts
  int unsigned reported = 0;
  int unsigned freed = 0;
  int unsigned overtakes = 0;
  int unsigned kind_reported[8];
  int unsigned last_reported = 0;
  int unsigned b_long = 0;
  int unsigned aw_total = 0;
  int unsigned cmd_rate = 90;

  // Random command and handshake rates
  int unsigned aw_rate = 80;
  int unsigned w_rate = 80;
  int unsigned placed_rate = 70;

  function automatic qh_rcv_record_t record_random(qh_rec_kind_e kind);
    logic [$bits(qh_rcv_record_t)+31:0] raw;
    qh_rcv_record_t record;
    for (int i = 0; i < $bits(raw) / 32; i++) raw[i*32+:32] = $urandom;
    record = qh_rcv_record_t'(raw[$bits(qh_rcv_record_t)-1:0]);
    record.kind = kind;
    return record;
  endfunction

  // Bursts of a segment by the rule of Placement: whole beats, cut at 16 beats and at 4 KB
  function automatic int unsigned burst_count(longint unsigned addr, int unsigned len);
    longint unsigned beat;
    longint unsigned last_beat;
    int unsigned n = 0;
    if (len == 0) return 0;
    beat = addr >> 6;
    last_beat = (addr + len - 1) >> 6;
    while (beat <= last_beat) begin
      longint unsigned take = last_beat - beat + 1;
      longint unsigned page_left = 64 - (beat & 63);
      if (take > 16) take = 16;
      if (take > page_left) take = page_left;
      beat += take;
      n++;
    end
    return n;
  endfunction

  function automatic logic [7:0] payload_byte(int unsigned b, int unsigned frame_start,
                                              int unsigned k);
    int unsigned flit = (frame_start + HDR_FLITS + k / 16) & BUF_MASK;
    return rxmem[b][flit][(k%16)*8+:8];
  endfunction

  // One packet: its frame, its commands and the bytes it must leave in memory
  task automatic make_packet();
    packet_t pkt;
    int unsigned frame_len;
    int unsigned seg_len[2];
    int unsigned segs;
    longint unsigned seg_addr[2];
    int id = packets.size();
    int unsigned pick = $urandom_range(0, 99);

    if (pick < 30) pkt.kind = K_WRITE;
    else if (pick < 42) pkt.kind = K_WRITE2;
    else if (pick < 47) pkt.kind = K_EMPTY;
    else if (pick < 60) pkt.kind = K_READ_START;
    else if (pick < 72) pkt.kind = K_ATOMIC_START;
    else if (pick < 90) pkt.kind = K_RESPONSE;
    else if (pick < 95) pkt.kind = K_RESPONSE_FAIL;
    else pkt.kind = K_DROP;

    segs = 0;
    frame_len = 0;
    case (pkt.kind)
      K_WRITE, K_RESPONSE: begin
        segs = 1;
        seg_len[0] = ($urandom_range(0, 3) == 0) ? 4096 : $urandom_range(1, 4096);
      end
      K_WRITE2: begin
        segs = 2;
        seg_len[0] = $urandom_range(1, 4095);
        seg_len[1] = $urandom_range(1, 4096 - seg_len[0]);
      end
      K_EMPTY: segs = 1;
      K_READ_START: frame_len = 16;
      K_ATOMIC_START: frame_len = 32;
      K_RESPONSE_FAIL: frame_len = $urandom_range(0, 4096);
      default: frame_len = $urandom_range(0, 4096);
    endcase
    if (pkt.kind == K_EMPTY) seg_len[0] = 0;
    for (int s = 0; s < int'(segs); s++) frame_len += seg_len[s];

    pkt.buf_id = $urandom_range(0, N_RXBUF - 1);
    pkt.frame_flits = int'(frame_flits(PLEN_W'(frame_len), 2'($urandom_range(0, 2))));
    while (buf_used[pkt.buf_id] + pkt.frame_flits > RXBUF_FLITS) @(posedge clk);
    pkt.frame_start = buf_tail[pkt.buf_id];
    for (int f = 0; f < int'(pkt.frame_flits); f++) begin
      rxmem[pkt.buf_id][(pkt.frame_start+f)&BUF_MASK] = {$urandom, $urandom, $urandom, $urandom};
    end
    buf_tail[pkt.buf_id] = (buf_tail[pkt.buf_id] + pkt.frame_flits) & BUF_MASK;
    buf_used[pkt.buf_id] += pkt.frame_flits;
    frames[pkt.buf_id].push_back(id);

    pkt.idx = CTX_IDX_W'($urandom);
    pkt.psn = PSN_W'(id);
    pkt.report = pkt.kind != K_DROP;
    pkt.rsp_seq = pkt.kind == K_RESPONSE || pkt.kind == K_RESPONSE_FAIL;
    pkt.hold = pkt.kind == K_ATOMIC_START;
    pkt.bursts = 0;
    pkt.b_back = 0;
    pkt.issued_at = cycle;
    case (pkt.kind)
      K_READ_START, K_ATOMIC_START: begin
        pkt.has_record = 1'b1;
        pkt.record = record_random(REC_START);
      end
      K_RESPONSE, K_RESPONSE_FAIL: begin
        pkt.has_record = $urandom_range(0, 2) == 0 || pkt.kind == K_RESPONSE_FAIL;
        pkt.record = record_random(REC_RESP);
      end
      default: begin
        pkt.has_record = $urandom_range(0, 3) == 0;
        pkt.record = record_random(REC_CQE);
      end
    endcase

    // Each segment in a page of its own, at any offset that keeps it in the page
    for (int s = 0; s < int'(segs); s++) begin
      seg_addr[s] = (next_page << 12) + longint'($urandom_range(0, 4096 - seg_len[s]));
      page_owner[next_page] = id;
      next_page++;
      pkt.bursts += burst_count(seg_addr[s], seg_len[s]);
    end
    begin
      int unsigned k = 0;
      for (int s = 0; s < int'(segs); s++) begin
        for (int unsigned i = 0; i < seg_len[s]; i++) begin
          expected[seg_addr[s]+i] = payload_byte(pkt.buf_id, pkt.frame_start, k);
          k++;
        end
      end
    end
    packets.push_back(pkt);

    // Commands as qh_rx sends them
    if (segs == 0) begin
      qh_place_cmd_t cmd = '0;
      cmd.kind = (pkt.kind == K_DROP) ? PLC_FREE : PLC_PLACE;
      cmd.buf_id = RXBUF_ID_W'(pkt.buf_id);
      cmd.frame_start = RXBUF_ADDR_W'(pkt.frame_start);
      cmd.frame_flits = FRAME_FLITS_W'(pkt.frame_flits);
      cmd.paddr = {$urandom, $urandom};
      cmd.last_seg = 1'b1;
      cmd.report = pkt.report;
      cmd.idx = pkt.idx;
      cmd.psn = pkt.psn;
      cmd.has_record = pkt.has_record;
      cmd.record = pkt.record;
      cmd.rsp_seq = pkt.rsp_seq;
      cmd.hold = pkt.hold;
      commands.push_back(cmd);
    end else begin
      int unsigned offset = 0;
      for (int s = 0; s < int'(segs); s++) begin
        qh_place_cmd_t cmd = '0;
        cmd.kind = PLC_PLACE;
        cmd.buf_id = RXBUF_ID_W'(pkt.buf_id);
        cmd.frame_start = RXBUF_ADDR_W'(pkt.frame_start);
        cmd.frame_flits = FRAME_FLITS_W'(pkt.frame_flits);
        cmd.src_offset = PLEN_W'(offset);
        cmd.len = PLEN_W'(seg_len[s]);
        cmd.paddr = AXI_AW'(seg_addr[s]);
        cmd.last_seg = s == int'(segs) - 1;
        cmd.report = cmd.last_seg;
        cmd.idx = pkt.idx;
        cmd.psn = pkt.psn;
        cmd.has_record = cmd.last_seg && pkt.has_record;
        cmd.record = pkt.record;
        cmd.rsp_seq = pkt.rsp_seq;
        commands.push_back(cmd);
        offset += seg_len[s];
      end
    end
  endtask

  // Command driver
  always @(posedge clk) begin
    if (!rst_n) begin
      plc_if.valid <= 1'b0;
    end else begin
      if (plc_if.valid && plc_if.ready) void'(commands.pop_front());
      if (!plc_if.valid || plc_if.ready) begin
        if (commands.size() > 0 && $urandom_range(0, 99) < cmd_rate) begin
          plc_if.valid <= 1'b1;
          plc_if.cmd   <= commands[0];
        end else begin
          plc_if.valid <= 1'b0;
        end
      end
    end
  end

  // Receive buffer reads, two cycles to the data, and frees in frame order per buffer
  logic rd_valid_q;
  logic [RXBUF_ID_W-1:0] rd_buf_q;
  logic [RXBUF_ADDR_W-1:0] rd_addr_q;

  always @(posedge clk) begin
    rd_valid_q <= rxbuf_if.rd_valid;
    rd_buf_q   <= rxbuf_if.rd_buf;
    rd_addr_q  <= rxbuf_if.rd_addr;
    for (int f = 0; f < 4; f++) begin
      rxbuf_if.rd_data[f*FLIT_W+:FLIT_W] <= rxmem[rd_buf_q][(int'(rd_addr_q)+f)&BUF_MASK];
    end
    if (rst_n && rxbuf_if.free_valid) begin
      automatic int b = int'(rxbuf_if.free_buf);
      if (frames[b].size() == 0) begin
        errors++;
        $display("ERROR %0d: free of buffer %0d with no frame in it", cycle, b);
      end else begin
        automatic int id = frames[b].pop_front();
        if (int'(rxbuf_if.free_flits) != int'(packets[id].frame_flits)) begin
          errors++;
          $display("ERROR %0d: packet %0d freed %0d flits, its frame has %0d", cycle, id,
                   rxbuf_if.free_flits, packets[id].frame_flits);
        end
        buf_used[b] -= packets[id].frame_flits;
        freed++;
      end
    end
  end

  assign rxbuf_if.fetch_valid = 1'b0;
  assign rxbuf_if.fetch_buf   = '0;
  assign rxbuf_if.fetch_addr  = '0;

  // Host memory: bursts in AW order, beats applied to the oldest burst, B after a random delay
  burst_t aw_q[$];
  beat_t w_q[$];
  bresp_t b_q[$];
  int b_packet;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_if.aw_ready <= 1'b0;
      wr_if.w_ready  <= 1'b0;
      wr_if.b_valid  <= 1'b0;
    end else begin
      int due[$];
      // The B response driven last cycle has just been taken
      if (wr_if.b_valid && b_packet >= 0) packets[b_packet].b_back++;
      if (wr_if.aw_valid && wr_if.aw_ready) begin
        burst_t burst;
        automatic longint unsigned page = wr_if.aw_addr >> 12;
        burst.addr = wr_if.aw_addr;
        burst.len = int'(wr_if.aw_len) + 1;
        burst.beats_done = 0;
        burst.tag = wr_if.aw_tag;
        burst.packet = page_owner.exists(page) ? page_owner[page] : -1;
        if (burst.packet < 0) begin
          errors++;
          $display("ERROR %0d: burst at %h outside every segment", cycle, wr_if.aw_addr);
        end
        if ($test$plusargs("trace"))
          $display(
              "%0d AW %h len %0d tag %0d packet %0d",
              cycle,
              burst.addr,
              burst.len,
              burst.tag,
              burst.packet
          );
        aw_q.push_back(burst);
        aw_total++;
      end
      if (wr_if.w_valid && wr_if.w_ready) begin
        beat_t beat;
        beat.data = wr_if.w_data;
        beat.strb = wr_if.w_strb;
        beat.last = wr_if.w_last;
        w_q.push_back(beat);
      end
      while (aw_q.size() > 0 && w_q.size() > 0) begin
        automatic beat_t beat = w_q.pop_front();
        automatic longint unsigned base = aw_q[0].addr + 64 * longint'(aw_q[0].beats_done);
        for (int i = 0; i < AXI_SW; i++) begin
          if (beat.strb[i]) begin
            if (written.exists(base + i)) begin
              errors++;
              $display("ERROR %0d: byte %h written twice", cycle, base + i);
            end
            written[base+i] = beat.data[i*8+:8];
          end
        end
        aw_q[0].beats_done++;
        if (beat.last != (aw_q[0].beats_done == aw_q[0].len)) begin
          errors++;
          $display("ERROR %0d: w_last %b on beat %0d of %0d", cycle, beat.last, aw_q[0].beats_done,
                   aw_q[0].len);
        end
        if (aw_q[0].beats_done == aw_q[0].len) begin
          bresp_t b;
          automatic burst_t done = aw_q.pop_front();
          b.tag = done.tag;
          b.packet = done.packet;
          if ($urandom_range(0, 49) == 0) begin
            b.due = cycle + 300;
            b_long++;
          end else begin
            b.due = cycle + $urandom_range(2, 60);
          end
          b_q.push_back(b);
        end
      end

      wr_if.aw_ready <= $urandom_range(0, 99) < aw_rate;
      wr_if.w_ready  <= $urandom_range(0, 99) < w_rate;
      wr_if.b_valid  <= 1'b0;
      due.delete();
      for (int i = 0; i < b_q.size(); i++) if (b_q[i].due <= cycle) due.push_back(i);
      if (due.size() > 0) begin
        automatic int pick = due[$urandom_range(0, due.size()-1)];
        if ($test$plusargs("trace"))
          $display(
              "%0d B tag %0d packet %0d busy %b",
              cycle,
              b_q[pick].tag,
              b_q[pick].packet,
              u_dut.trk_busy
          );
        wr_if.b_valid <= 1'b1;
        wr_if.b_resp  <= AXI_OKAY;
        wr_if.b_tag   <= b_q[pick].tag;
        b_packet = b_q[pick].packet;
        b_q.delete(pick);
      end
    end
  end

  // Placed reports: each packet once, with the fields of its command, once its bytes are written
  // and every one of its bursts has its B response
  bit report_done[int];

  always @(posedge clk) begin
    if (!rst_n) begin
      placed_if.ready <= 1'b0;
    end else begin
      if (placed_if.valid && placed_if.ready) begin
        automatic int id = int'(placed_if.psn);
        if (id >= packets.size() || report_done.exists(id) || !packets[id].report) begin
          errors++;
          $display("ERROR %0d: report of PSN %0d, which is not waiting for one", cycle, id);
        end else begin
          automatic packet_t pkt = packets[id];
          report_done[id] = 1'b1;
          if (placed_if.idx != pkt.idx || placed_if.refuse || placed_if.has_record != pkt.has_record
              || (pkt.has_record && placed_if.record != pkt.record) ||
              placed_if.rsp_seq != pkt.rsp_seq || placed_if.hold != pkt.hold) begin
            errors++;
            $display("ERROR %0d: packet %0d (%s) reported idx %0d rec %b/%h rsp %b hold %b", cycle,
                     id, pkt.kind.name(), placed_if.idx, placed_if.has_record, placed_if.record,
                     placed_if.rsp_seq, placed_if.hold);
          end
          if (pkt.b_back != pkt.bursts) begin
            errors++;
            $display("ERROR %0d: packet %0d reported with %0d of %0d bursts answered", cycle, id,
                     pkt.b_back, pkt.bursts);
          end
          if (id < int'(last_reported)) overtakes++;
          else last_reported = id;
          kind_reported[pkt.kind]++;
          reported++;
        end
      end
      placed_if.ready <= $urandom_range(0, 99) < placed_rate;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles, %0d reported", cycle, reported);
  end

  assign rd_if.ar_ready = 1'b1;
  assign rd_if.r_valid = 1'b0;
  assign rd_if.r_data = '0;
  assign rd_if.r_resp = AXI_OKAY;
  assign rd_if.r_last = 1'b0;
  assign rd_if.r_tag = '0;
  assign regs_if.wr_valid = 1'b0;
  assign regs_if.rd_valid = 1'b0;
  assign regs_if.addr = '0;
  assign regs_if.wdata = '0;

  initial begin
    automatic int unsigned seed = 1;
    automatic int unsigned expect_reports = 0;
    if (!$value$plusargs("seed=%d", seed)) void'($value$plusargs("verilator+seed+%d", seed));
    $display("seed %0d", seed);
    void'($urandom(seed));
    cfg = '0;
    for (int b = 0; b < N_RXBUF; b++) begin
      buf_tail[b] = $urandom_range(0, RXBUF_FLITS - 1);
      buf_used[b] = 0;
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    for (int n = 0; n < int'(PACKETS); n++) begin
      while (commands.size() > 4) @(posedge clk);
      make_packet();
      if ($urandom_range(0, 499) == 0) begin
        aw_rate = $urandom_range(20, 100);
        w_rate = $urandom_range(20, 100);
        placed_rate = $urandom_range(10, 100);
        cmd_rate = $urandom_range(30, 100);
      end
    end
    foreach (packets[i]) if (packets[i].report) expect_reports++;
    while (reported < expect_reports || freed < packets.size() || b_q.size() > 0) @(posedge clk);
    repeat (20) @(posedge clk);

    foreach (expected[a]) begin
      if (!written.exists(a)) begin
        errors++;
        if (errors < 20) $display("ERROR byte %h never written", a);
      end else if (written[a] != expected[a]) begin
        errors++;
        if (errors < 20) $display("ERROR byte %h is %h, expected %h", a, written[a], expected[a]);
      end
    end
    foreach (written[a]) begin
      if (!expected.exists(a)) begin
        errors++;
        if (errors < 20) $display("ERROR byte %h written outside every segment", a);
      end
    end
    begin
      automatic int unsigned bursts = 0;
      foreach (packets[i]) bursts += packets[i].bursts;
      if (aw_total != bursts) begin
        errors++;
        $display("ERROR %0d bursts, the segments need %0d", aw_total, bursts);
      end
    end
    if (reported != expect_reports) begin
      errors++;
      $display("ERROR %0d reports, expected %0d", reported, expect_reports);
    end

    $display("%0d packets, %0d reports, %0d frees, %0d bytes, %0d long B delays", packets.size(),
             reported, freed, expected.size(), b_long);
    $display("reports: write %0d, two segments %0d, empty %0d, read start %0d, atomic start %0d",
             kind_reported[K_WRITE], kind_reported[K_WRITE2], kind_reported[K_EMPTY],
             kind_reported[K_READ_START], kind_reported[K_ATOMIC_START]);
    $display("reports: response %0d, failed response %0d, %0d left ahead of an older packet",
             kind_reported[K_RESPONSE], kind_reported[K_RESPONSE_FAIL], overtakes);
    for (int k = int'(K_WRITE); k <= int'(K_RESPONSE_FAIL); k++) begin
      if (kind_reported[k] == 0) begin
        errors++;
        $display("ERROR no report of kind %0d", k);
      end
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
