// Unit testbench for qh_resp. The testbench plays qh_rx, qh_reseq, qh_tx, the requester and host
// memory, and checks every answer, job, placed report and AXI access against its own model of
// the rules in "Reads and atomics" of the interface specification.
module tb_qh_resp;
  import qh_pkg::*;

  localparam int NC = 40;
  localparam int MAXR = 4096;
  localparam int MAX_PRINTS = 200;
  // Seeds 1 to 6 finish within 100,000 cycles
  localparam int WATCHDOG = 200000;
  localparam longint LINE_BASE = 64'h0000_0012_3400_0000;
  localparam int N_LINES = 24;
  localparam int HOT_LINES = 3;

  localparam int K_WRITE = 3;

  // Request states
  localparam int S_NEW = 0;
  localparam int S_ASKED = 1;
  localparam int S_HELD = 2;
  localparam int S_STARTED = 3;
  localparam int S_DONE = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  qh_cfg_t cfg;
  qh_events_t ev;

  qh_resp_if req ();
  qh_rack_if rack ();
  qh_rstart_if rstart ();
  qh_rsp_tx_if tx ();
  qh_ctx_pin_if pin ();
  qh_ctx_fill_if fill ();
  qh_axi_rd_if rd ();
  qh_axi_wr_if wr ();

  qh_resp dut (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .req   (req),
      .rack  (rack),
      .rstart(rstart),
      .tx    (tx),
      .pin   (pin),
      .fill  (fill),
      .rd    (rd),
      .wr    (wr),
      .ev    (ev)
  );

  always #1 clk = ~clk;

  int cycle = 0;
  int errors = 0;
  int trace_conn = -1;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= MAX_PRINTS) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  function automatic int urand(input int lo, input int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(input int permille);
    return int'($urandom % 1000) < permille;
  endfunction

  // Requests, in PSN order per connection
  typedef struct {
    int conn;
    int kind;
    logic [PSN_W-1:0] psn;
    int length;
    logic [KEY_W-1:0] rkey;
    logic [ROFF_W-1:0] roffset;
    logic [KEY_W-1:0] lkey;
    logic [ROFF_W-1:0] loffset;
    logic [63:0] operand;
    logic [63:0] swap;
    logic [63:0] addr;
    int state;
    int send_time;
    int expect_answer;
    bit retry;
    bit placed;
    int place_time;
    int entry;
    logic [PSN_W-1:0] first;
    logic [PSN_W-1:0] last;
    int plog2;
    int next_packet;
    int jobs;
    bit acked;
    bit ran;
    bit result_known;
    logic [63:0] result;
    bit write_expected;
    logic [63:0] new_value;
    bit axi_error;
    bit read_error;
    bit write_error;
    bit failed;
    int fail_time;
    int clean_after_fail;
    bit dead;
  } req_t;

  req_t r[MAXR];
  int nreq = 0;
  int conn_reqs[NC][$];
  int entry_owner[RSP_ENTRIES];

  // Connections
  logic [CTX_IDX_W-1:0] c_idx[NC];
  logic [PSN_W-1:0] c_next_psn[NC];
  logic [PSN_W-1:0] c_resp_psn[NC];
  logic [PSN_W-1:0] c_repsn[NC];
  logic [PSN_W-1:0] c_cum_sent[NC];
  int c_cum_time[NC];
  bit c_got[NC][logic [PSN_W-1:0]];
  int c_owner[NC][logic [PSN_W-1:0]];
  int c_handout[NC][logic [PSN_W-1:0]];
  int c_later_time[NC][logic [PSN_W-1:0]];
  bit c_lost_nak[NC][logic [PSN_W-1:0]];
  int c_naks[NC][logic [PSN_W-1:0]];
  bit c_black_hole[NC];
  bit c_hold_ack[NC];
  int c_pins[CTX_ENTRIES];
  int c_dirty[CTX_ENTRIES];
  int c_starts[CTX_ENTRIES];
  logic [PSN_W-1:0] fill_value[CTX_ENTRIES];
  bit fill_known[CTX_ENTRIES];

  // Traffic knobs
  int ask_gap_max = 3;
  int loss_permille = 0;
  int later_permille = 0;
  int later_next = 0;
  bit nak_enable = 1'b1;
  bit timer_possible = 1'b0;
  int job_ready_pct = 100;
  int end_delay_max = 8;
  int fail_permille = 0;
  int ar_ready_pct = 100;
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int rd_lat_min = 10;
  int rd_lat_max = 40;
  int axi_error_permille = 0;
  int placed_ready_pct = 100;
  int ack_pct = 30;
  int noise_fill_permille = 0;

  // Host memory and its model, one 64-bit word per address / 8
  logic [63:0] mem[logic [60:0]];
  logic [63:0] mval[logic [60:0]];
  int line_queue[logic [57:0]][$];
  bit line_busy[logic [57:0]];
  int reads_open = 0;
  int writes_open = 0;

  // Pending AXI returns
  int rq_time[$];
  int rq_entry[$];
  int bq_time[$];
  int bq_entry[$];
  int aw_entry = -1;
  int w_expect = -1;

  // Ends of jobs and NAKs waiting to go out
  int eq_time[$];
  int eq_entry[$];
  logic [PSN_W-1:0] eq_psn[$];
  bit eq_retrans[$];
  int eq_req[$];
  int nq_time[$];
  int nq_conn[$];
  logic [PSN_W-1:0] nq_psn[$];
  qh_nak_e nq_reason[$];

  // Drivers' held state
  bit start_busy = 1'b0;
  int start_req = -1;
  bit rack_busy = 1'b0;
  int rack_conn = -1;
  bit rack_is_nak = 1'b0;
  logic [PSN_W-1:0] rack_nak_psn;
  qh_nak_e rack_reason;
  int asked_req = -1;
  int answer_req = -1;
  int gather_due[$];
  int gather_idx[$];

  // Counters
  int n_accepted = 0;
  int n_refused = 0;
  int n_jobs = 0;
  int n_resends = 0;
  int n_atomics = 0;
  int n_exceeded = 0;
  int n_error_jobs = 0;

  function automatic logic [57:0] line_of(input logic [63:0] addr);
    return addr[63:6];
  endfunction

  function automatic logic [63:0] mem_get(input logic [60:0] word);
    if (!mem.exists(word)) begin
      mem[word] = {$urandom, $urandom};
      mval[word] = mem[word];
    end
    return mem[word];
  endfunction

  function automatic logic [63:0] model_get(input logic [60:0] word);
    void'(mem_get(word));
    return mval[word];
  endfunction

  function automatic bit is_resp(input int id);
    return r[id].kind != K_WRITE;
  endfunction

  function automatic int npkts_of(input int id, input int plog2);
    if (r[id].kind != RSP_READ) return 1;
    if (r[id].length == 0) return 1;
    return (r[id].length + (1 << plog2) - 1) >> plog2;
  endfunction

  function automatic int live_entries();
    int n = 0;
    for (int e = 0; e < RSP_ENTRIES; e++) if (entry_owner[e] >= 0) n++;
    return n;
  endfunction

  // New requests
  function automatic int add_req(input int conn, input int kind, input int send_time);
    int id = nreq;
    nreq++;
    if (nreq > MAXR) $fatal(1, "too many requests");
    r[id] = '{default: 0};
    r[id].conn = conn;
    r[id].kind = kind;
    r[id].psn = c_next_psn[conn];
    c_next_psn[conn] = c_next_psn[conn] + 1'b1;
    r[id].send_time = send_time;
    r[id].expect_answer = -1;
    r[id].retry = 1'b1;
    r[id].entry = -1;
    r[id].place_time = -1;
    r[id].rkey = $urandom;
    r[id].roffset = {$urandom, $urandom};
    r[id].lkey = $urandom;
    r[id].loffset = {$urandom, $urandom};
    r[id].operand = {$urandom, $urandom};
    r[id].swap = {$urandom, $urandom};
    conn_reqs[conn].push_back(id);
    return id;
  endfunction

  function automatic int add_read(input int conn, input int length, input int send_time);
    int id = add_req(conn, RSP_READ, send_time);
    r[id].length = length;
    return id;
  endfunction

  function automatic int add_atomic(input int conn, input int kind, input int line, input int word,
                                    input int send_time);
    int id = add_req(conn, kind, send_time);
    r[id].addr = LINE_BASE + 64'(line) * 64 + 64'(word) * 8;
    r[id].length = 8;
    // Compare-swaps that can match: compare with the model's current value sometimes
    if (kind == RSP_CMP_SWAP && chance(500)) r[id].operand = model_get(r[id].addr[63:3]);
    return id;
  endfunction

  // A write of the request sequence, placed by the testbench at place_time
  function automatic int add_hole(input int conn, input int place_time);
    int id = add_req(conn, K_WRITE, 0);
    r[id].state = S_DONE;
    r[id].place_time = place_time;
    return id;
  endfunction

  function automatic logic [PSN_W-1:0] conn_epsn(input int conn);
    foreach (conn_reqs[conn][k]) begin
      if (!r[conn_reqs[conn][k]].placed) return r[conn_reqs[conn][k]].psn;
    end
    return c_next_psn[conn];
  endfunction

  // The requester's view after cumulative progress
  function automatic void apply_cum(input int conn, input logic [PSN_W-1:0] cum);
    foreach (conn_reqs[conn][k]) begin
      int id = conn_reqs[conn][k];
      if (is_resp(id) && r[id].state == S_STARTED && !r[id].acked && psn_lt(r[id].last, cum)) begin
        r[id].acked = 1'b1;
      end
    end
  endfunction

  function automatic void retire_entries();
    for (int e = 0; e < RSP_ENTRIES; e++) begin
      int id = entry_owner[e];
      if (id >= 0 && r[id].jobs == 0 && (r[id].acked || r[id].dead) && r[id].state == S_STARTED) begin
        r[id].state = S_DONE;
        entry_owner[e] = -1;
      end
    end
  endfunction

  // Every live request of a black-holed connection is dropped at the retry limit, and an atomic
  // that has not issued its read leaves its line's order
  function automatic void drain_conn();
    int found = 0;
    for (int c = 0; c < NC; c++) begin
      if (!c_black_hole[c]) continue;
      found++;
      foreach (conn_reqs[c][k]) begin
        int id = conn_reqs[c][k];
        if (is_resp(id) && (r[id].state == S_HELD || r[id].state == S_STARTED) && !r[id].dead) begin
          r[id].dead = 1'b1;
          r[id].fail_time = cycle;
          if (r[id].kind != RSP_READ && r[id].state == S_STARTED && !r[id].ran) begin
            logic [57:0] line;
            line = line_of(r[id].addr);
            foreach (line_queue[line][j]) if (line_queue[line][j] == id) begin
              line_queue[line].delete(j);
              break;
            end
          end
        end
      end
    end
    if (found == 0) fail("RETRY_EXCEEDED with no connection black-holed");
  endfunction

  // Expected job fields
  task automatic check_job(input qh_rsp_job_t job);
    int id;
    int k;
    int conn;
    int plen;
    logic [ROFF_W-1:0] step;
    logic [PSN_W-1:0] offset;
    id = entry_owner[job.entry];
    n_jobs++;
    if (id < 0 || r[id].state != S_STARTED) begin
      fail($sformatf("job for entry %0d that holds no started request", job.entry));
      return;
    end
    conn = r[id].conn;
    if (r[id].dead && cycle > r[id].fail_time + 8) fail($sformatf("job of drained request %0d", id));
    if (psn_lt(job.psn, r[id].first) || psn_lt(r[id].last, job.psn)) begin
      fail($sformatf("job psn %0h outside %0h..%0h", job.psn, r[id].first, r[id].last));
      return;
    end
    offset = job.psn - r[id].first;
    k = int'(offset);
    if (!job.retrans) begin
      if (k != r[id].next_packet) fail($sformatf("req %0d: packet %0d handed out, %0d expected", id, k, r[id].next_packet));
      r[id].next_packet = k + 1;
      if ((job.psn - c_cum_sent[conn]) >= PSN_W'(RSP_WINDOW))
        fail($sformatf("req %0d: psn %0h beyond the window at %0h", id, job.psn, c_cum_sent[conn]));
      c_handout[conn][job.psn] = cycle;
    end else begin
      n_resends++;
      if (k >= r[id].next_packet) fail($sformatf("req %0d: resend of packet %0d never sent", id, k));
      if (c_later_time[conn].exists(job.psn) && !c_lost_nak[conn].exists(job.psn) && !timer_possible) begin
        if (cycle - c_later_time[conn][job.psn] < int'(cfg.backoff))
          fail($sformatf("req %0d: retry-later resend after %0d cycles", id, cycle - c_later_time[conn][job.psn]));
      end else if (!c_naks[conn].exists(job.psn) || c_naks[conn][job.psn] == 0) begin
        // A timer resend of an una that the last acknowledgment has just passed is a race the
        // responder cannot see, so only resends at or after that point are timed
        if (!timer_possible) fail($sformatf("req %0d: resend of %0h without a NAK", id, job.psn));
        else if (!psn_lt(job.psn, c_cum_sent[conn]) &&
                 (cycle - c_handout[conn][job.psn] < int'(cfg.retry_timeout) ||
                  cycle - c_cum_time[conn] < int'(cfg.retry_timeout)))
          fail($sformatf("req %0d: timer resend of %0h too early, %0d cycles after its handout and %0d after progress",
                         id, job.psn, cycle - c_handout[conn][job.psn], cycle - c_cum_time[conn]));
      end
      c_later_time[conn].delete(job.psn);
      c_lost_nak[conn].delete(job.psn);
      if (c_naks[conn].exists(job.psn) && c_naks[conn][job.psn] > 0) c_naks[conn][job.psn]--;
    end

    if (conn == trace_conn)
      $display("%0d job req %0d psn %0h retrans %0d error %0d", cycle, id, job.psn, job.retrans, job.error);
    if (job.idx != c_idx[conn]) fail("job idx");
    if (job.conn != CONN_W'(1000 + conn) || job.peer_conn != CONN_W'(2000 + conn) ||
        job.peer_node != NODE_W'(conn + 5))
      fail("job connection fields");
    if (job.path != PATH_W'(conn) || job.sprayed != conn[0] || job.pd != PD_W'(300 + conn))
      fail("job path or domain");
    if (job.req_psn != r[id].psn) fail($sformatf("req %0d: job req_psn %0h", id, job.req_psn));
    if (job.first != (k == 0) || job.last != (job.psn == r[id].last)) fail("job first or last flag");
    if (job.lkey != r[id].lkey) fail("job lkey");

    // Errors: an AXI error of the atomic is known before its job, a failed job a little later
    if (r[id].axi_error && !job.error) fail($sformatf("req %0d: atomic AXI error not sent as error", id));
    // Jobs built before the failure was reported may still wait in the 4-entry job FIFO and
    // the build stage
    if (r[id].failed && cycle > r[id].fail_time + 2 && !job.error) begin
      r[id].clean_after_fail++;
      if (r[id].clean_after_fail > 5)
        fail($sformatf("req %0d: packet after a failure is not an error packet", id));
    end
    if (job.error && !r[id].axi_error && !r[id].failed) fail($sformatf("req %0d: unexpected error packet", id));
    if (job.error) n_error_jobs++;

    if (r[id].kind == RSP_READ) begin
      step = ROFF_W'(k) << r[id].plog2;
      if (job.opcode != OP_READ_RESP) fail("read response opcode");
      plen = (job.psn == r[id].last) ? r[id].length - (k << r[id].plog2) : (1 << r[id].plog2);
      if (!job.error && job.len != PLEN_W'(plen))
        fail($sformatf("req %0d packet %0d: len %0d, %0d expected", id, k, job.len, plen));
      if (job.src_key != r[id].rkey || job.src_offset != r[id].roffset + step)
        fail($sformatf("req %0d packet %0d: source", id, k));
      if (job.loffset != r[id].loffset + step) fail($sformatf("req %0d packet %0d: loffset", id, k));
    end else begin
      if (job.opcode != OP_ATOMIC_RESP) fail("atomic response opcode");
      if (job.loffset != r[id].loffset) fail("atomic loffset");
      if (!job.error) begin
        if (job.len != PLEN_W'(8)) fail("atomic len");
        if (!r[id].result_known) fail($sformatf("req %0d: atomic response before it ran", id));
        else if (job.result != r[id].result)
          fail($sformatf("req %0d: atomic result %0h, %0h expected", id, job.result, r[id].result));
      end
    end
    if (job.error && job.len != 0) fail("error packet with a payload");

    r[id].jobs++;
    eq_time.push_back(cycle + urand(1, end_delay_max));
    eq_entry.push_back(int'(job.entry));
    eq_psn.push_back(job.psn);
    eq_retrans.push_back(job.retrans);
    eq_req.push_back(id);
  endtask

  // The packet reaches the requester, or is lost or refused there
  task automatic deliver(input int id, input logic [PSN_W-1:0] psn);
    int conn = r[id].conn;
    if (c_black_hole[conn]) return;
    if (c_got[conn].exists(psn)) return;
    if (chance(loss_permille)) begin
      if (nak_enable) begin
        nq_time.push_back(cycle + urand(20, 80));
        nq_conn.push_back(conn);
        nq_psn.push_back(psn);
        nq_reason.push_back(NAK_LOST);
      end
      return;
    end
    if (nak_enable && (later_next > 0 || chance(later_permille))) begin
      if (later_next > 0) later_next--;
      nq_time.push_back(cycle + urand(1, 4));
      nq_conn.push_back(conn);
      nq_psn.push_back(psn);
      nq_reason.push_back(NAK_RETRY_LATER);
      return;
    end
    c_got[conn][psn] = 1'b1;
    while (c_got[conn].exists(c_repsn[conn])) c_repsn[conn] = c_repsn[conn] + 1'b1;
  endtask

  // One cycle of every actor
  task automatic actors();
    @(posedge clk);
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_qh_resp: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end

    // Answer to the request of the cycle before, registered by the responder
    if (answer_req >= 0) begin
      int id = answer_req;
      if (!req.answer_valid) fail("no answer");
      if (req.accepted) begin
        n_accepted++;
        if (r[id].expect_answer == 0) fail($sformatf("req %0d (conn %0d) accepted, refusal expected", id, r[id].conn));
        if (entry_owner[req.entry] >= 0)
          fail($sformatf("req %0d took entry %0d still held by req %0d", id, req.entry, entry_owner[req.entry]));
        if (!pin.valid || !pin.acquire || pin.idx != c_idx[r[id].conn]) fail("no pin acquired on acceptance");
        if (pin.is_long) fail("long pin");
        entry_owner[req.entry] = id;
        r[id].entry = int'(req.entry);
        r[id].state = S_HELD;
        if (r[id].kind == RSP_READ) r[id].placed = 1'b1;
      end else begin
        n_refused++;
        if (r[id].expect_answer == 1) fail($sformatf("req %0d (conn %0d) refused, acceptance expected", id, r[id].conn));
        r[id].state = S_NEW;
        r[id].send_time = r[id].retry ? cycle + int'(cfg.backoff) + urand(0, 40) : 32'h7fff_ffff;
      end
    end else if (req.answer_valid) begin
      fail("answer without a request");
    end
    answer_req = asked_req;
    asked_req = -1;

    // Pins
    if (pin.valid) begin
      if (pin.acquire) c_pins[pin.idx]++;
      else begin
        if (c_pins[pin.idx] == 0) fail($sformatf("pin released on idx %0d with none held", pin.idx));
        c_pins[pin.idx]--;
      end
    end
    if (fill.rsp_dirty) c_dirty[fill.rsp_dirty_idx]++;

    // Start records
    if (start_busy && rstart.start_ready) begin
      int id = start_req;
      int conn = r[id].conn;
      r[id].plog2 = int'(cfg.max_payload_log2);
      // A drained atomic that never ran still reports its PSN placed
      if (!r[id].dead) begin
        r[id].first = c_resp_psn[conn];
        r[id].last = c_resp_psn[conn] + PSN_W'(npkts_of(id, r[id].plog2) - 1);
        for (int p = 0; p < npkts_of(id, r[id].plog2); p++) c_owner[conn][r[id].first+PSN_W'(p)] = id;
        c_resp_psn[conn] = c_resp_psn[conn] + PSN_W'(npkts_of(id, r[id].plog2));
        c_starts[c_idx[conn]]++;
        if (r[id].kind != RSP_READ) line_queue[line_of(r[id].addr)].push_back(id);
      end
      r[id].state = S_STARTED;
      start_busy = 1'b0;
    end

    // Placed reports of atomics
    if (rstart.placed_valid && rstart.placed_ready) begin
      int id = -1;
      for (int c = 0; c < NC; c++) begin
        if (c_idx[c] == rstart.placed_idx) begin
          foreach (conn_reqs[c][k]) if (r[conn_reqs[c][k]].psn == rstart.placed_psn) id = conn_reqs[c][k];
        end
      end
      if (id < 0 || r[id].kind == RSP_READ || r[id].kind == K_WRITE)
        fail($sformatf("placed report %0h for no atomic", rstart.placed_psn));
      else if (r[id].placed || !(r[id].ran || (r[id].dead && r[id].state >= S_STARTED)))
        fail($sformatf("req %0d: placed report out of turn", id));
      else r[id].placed = 1'b1;
    end

    // Jobs
    if (tx.job_valid && tx.job_ready) check_job(tx.job);

    // Acknowledgments
    if (rack_busy && rack.ready) begin
      if (rack_conn == trace_conn)
        $display("%0d rack cum %0h nak %0d reason %0d psn %0h", cycle, rack.cum_psn, rack_is_nak, rack_reason, rack_nak_psn);
      if (rack.cum_psn != c_cum_sent[rack_conn]) c_cum_time[rack_conn] = cycle;
      c_cum_sent[rack_conn] = rack.cum_psn;
      apply_cum(rack_conn, rack.cum_psn);
      if (rack_is_nak) begin
        // One resend per NAK at most; NAKs that the responder drops leave their count behind
        if (!c_naks[rack_conn].exists(rack_nak_psn)) c_naks[rack_conn][rack_nak_psn] = 0;
        c_naks[rack_conn][rack_nak_psn]++;
        if (rack_reason == NAK_RETRY_LATER) begin
          if (!c_later_time[rack_conn].exists(rack_nak_psn)) c_later_time[rack_conn][rack_nak_psn] = cycle;
        end else c_lost_nak[rack_conn][rack_nak_psn] = 1'b1;
        // A NAK is dropped while another resend of the entry waits, so the requester NAKs a
        // missing packet again later, as later arrivals would make it do
        nq_time.push_back(cycle + urand(300, 600));
        nq_conn.push_back(rack_conn);
        nq_psn.push_back(rack_nak_psn);
        nq_reason.push_back(NAK_LOST);
      end
      rack_busy = 1'b0;
    end

    // Host memory
    axi_step();

    if (ev[EV_RETRY_EXCEEDED]) begin
      n_exceeded++;
      drain_conn();
    end

    retire_entries();
    drive();
  endtask

  task automatic axi_step();
    // Line read issued
    if (rd.ar_valid && rd.ar_ready) begin
      int e = int'(rd.ar_tag);
      int id = (e < RSP_ENTRIES) ? entry_owner[e] : -1;
      logic [57:0] line;
      logic [60:0] word;
      logic [63:0] orig;
      reads_open++;
      if (reads_open > RSP_SLOTS) fail("more than 8 atomic reads open");
      if (rd.ar_len != 0 || rd.ar_addr[5:0] != 0) fail("atomic read is not one aligned beat");
      if (id < 0 || r[id].kind == RSP_READ || r[id].state != S_STARTED) begin
        fail($sformatf("line read for entry %0d with no started atomic", e));
      end else begin
        line = line_of(r[id].addr);
        word = r[id].addr[63:3];
        if (rd.ar_addr[63:6] != line) fail("atomic read of the wrong line");
        if (line_busy.exists(line) && line_busy[line]) fail($sformatf("req %0d: second atomic on line %0h", id, line));
        if (line_queue[line].size() == 0 || line_queue[line][0] != id)
          fail($sformatf("req %0d: atomic out of its line order", id));
        if (r[id].dead) fail($sformatf("req %0d: drained atomic issued its read", id));
        line_busy[line] = 1'b1;
        n_atomics++;
        r[id].ran = 1'b1;
        r[id].read_error = chance(axi_error_permille);
        r[id].write_error = chance(axi_error_permille);
        orig = model_get(word);
        r[id].result = orig;
        r[id].result_known = 1'b1;
        if (r[id].kind == RSP_FETCH_ADD) begin
          r[id].new_value = orig + r[id].operand;
          r[id].write_expected = 1'b1;
        end else begin
          r[id].new_value = r[id].swap;
          r[id].write_expected = (orig == r[id].operand);
        end
        if (r[id].read_error) r[id].write_expected = 1'b0;
        r[id].axi_error = r[id].read_error || (r[id].write_expected && r[id].write_error);
        if (r[id].write_expected && !r[id].write_error) mval[word] = r[id].new_value;
        rq_time.push_back(cycle + urand(rd_lat_min, rd_lat_max));
        rq_entry.push_back(e);
      end
    end

    // Write address and data
    if (wr.aw_valid && wr.aw_ready) begin
      int e = int'(wr.aw_tag);
      int id = (e < RSP_ENTRIES) ? entry_owner[e] : -1;
      writes_open++;
      if (writes_open > RSP_SLOTS) fail("more than 8 atomic writes open");
      if (aw_entry >= 0 || w_expect >= 0) fail("second write address before the data");
      if (id < 0 || !r[id].write_expected) fail($sformatf("write for entry %0d that expects none", e));
      else if (wr.aw_addr != {r[id].addr[63:6], 6'b0} || wr.aw_len != 0) fail("atomic write address");
      w_expect = id;
    end
    if (wr.w_valid && wr.w_ready) begin
      int id = w_expect;
      if (id < 0) fail("write data before its address");
      else begin
        logic [2:0] word;
        word = r[id].addr[5:3];
        if (wr.w_strb != (AXI_SW'(8'hFF) << (8 * word)) || !wr.w_last) fail("atomic write strobe");
        if (wr.w_data[64*word+:64] != r[id].new_value)
          fail($sformatf("req %0d: wrote %0h, %0h expected", id, wr.w_data[64*word+:64], r[id].new_value));
        if (!r[id].write_error) mem[r[id].addr[63:3]] = wr.w_data[64*word+:64];
        bq_time.push_back(cycle + urand(rd_lat_min, rd_lat_max));
        bq_entry.push_back(r[id].entry);
      end
      w_expect = -1;
    end
  endtask

  // Drive every input for the next cycle
  task automatic drive();
    int id;

    // Request
    req.valid <= 1'b0;
    id = -1;
    for (int k = 0; k < nreq; k++) begin
      if (is_resp(k) && r[k].state == S_NEW && r[k].send_time <= cycle) begin
        id = k;
        break;
      end
    end
    if (id >= 0 && chance(1000 / ask_gap_max)) begin
      qh_hdr_t hdr;
      int conn = r[id].conn;
      hdr = '0;
      hdr.opcode = (r[id].kind == RSP_READ) ? OP_READ_REQ :
                   (r[id].kind == RSP_FETCH_ADD) ? OP_FETCH_ADD : OP_CMP_SWAP;
      hdr.psn = r[id].psn;
      hdr.dst_conn = CONN_W'(1000 + conn);
      hdr.src_conn = CONN_W'(2000 + conn);
      hdr.src_node = NODE_W'(conn + 5);
      hdr.rkey = r[id].rkey;
      hdr.roffset = r[id].roffset;
      hdr.aux = (r[id].kind == RSP_READ) ? 32'(r[id].length) : '0;
      req.valid <= 1'b1;
      req.idx <= c_idx[conn];
      req.hdr <= hdr;
      req.path <= PATH_W'(conn);
      req.sprayed <= conn[0];
      req.pd <= PD_W'(300 + conn);
      req.paddr <= r[id].addr;
      req.at_epsn <= (r[id].psn == conn_epsn(conn));
      if (r[id].kind == RSP_READ) begin
        req.operands <= {64'h0, 16'h0, r[id].loffset, 32'h0, r[id].lkey};
        req.operands_hi <= '0;
      end else begin
        req.operands <= {r[id].swap, r[id].operand};
        req.operands_hi <= {64'h0, 16'h0, r[id].loffset, 32'h0, r[id].lkey};
      end
      r[id].state = S_ASKED;
      asked_req = id;
    end

    // Holes placed
    for (int k = 0; k < nreq; k++) begin
      if (r[k].kind == K_WRITE && !r[k].placed && r[k].place_time >= 0 && r[k].place_time <= cycle)
        r[k].placed = 1'b1;
    end

    // Start records, in PSN order per connection once every earlier PSN is placed
    if (!start_busy) begin
      int cands[$];
      for (int c = 0; c < NC; c++) begin
        foreach (conn_reqs[c][k]) begin
          int q = conn_reqs[c][k];
          if (is_resp(q) && r[q].state == S_HELD) begin
            cands.push_back(q);
            break;
          end
          if (is_resp(q) && r[q].state < S_HELD) break;
          if (!r[q].placed) break;
        end
      end
      if (cands.size() != 0 && chance(700)) begin
        start_req = cands[urand(0, cands.size() - 1)];
        start_busy = 1'b1;
      end
    end
    rstart.start_valid <= start_busy;
    rstart.start_entry <= start_busy ? RSP_ENTRY_W'(r[start_req].entry) : '0;
    rstart.placed_ready <= chance(placed_ready_pct * 10);

    // Jobs and their ends
    tx.job_ready <= chance(job_ready_pct * 10);
    tx.end_valid <= 1'b0;
    tx.end_failed <= 1'b0;
    if (eq_time.size() != 0) begin
      int pick = -1;
      foreach (eq_time[k]) if (eq_time[k] <= cycle) begin
        pick = k;
        break;
      end
      if (pick >= 0) begin
        int q = eq_req[pick];
        bit failed;
        failed = (r[q].kind == RSP_READ) && chance(fail_permille);
        tx.end_valid <= 1'b1;
        tx.end_entry <= RSP_ENTRY_W'(eq_entry[pick]);
        tx.end_failed <= failed;
        tx.end_psn <= eq_psn[pick];
        tx.end_retrans <= eq_retrans[pick];
        if (failed && !r[q].failed) begin
          r[q].failed = 1'b1;
          r[q].fail_time = cycle;
        end
        r[q].jobs--;
        deliver(q, eq_psn[pick]);
        eq_time.delete(pick);
        eq_entry.delete(pick);
        eq_psn.delete(pick);
        eq_retrans.delete(pick);
        eq_req.delete(pick);
      end
    end

    // Acknowledgments and NAKs
    if (!rack_busy) begin
      int pick = -1;
      foreach (nq_time[k]) if (nq_time[k] <= cycle) begin
        pick = k;
        break;
      end
      if (pick >= 0) begin
        int c = nq_conn[pick];
        if (!c_got[c].exists(nq_psn[pick]) && !psn_lt(nq_psn[pick], c_repsn[c])) begin
          rack_busy = 1'b1;
          rack_conn = c;
          rack_is_nak = 1'b1;
          rack_nak_psn = nq_psn[pick];
          rack_reason = nq_reason[pick];
        end
        nq_time.delete(pick);
        nq_conn.delete(pick);
        nq_psn.delete(pick);
        nq_reason.delete(pick);
      end else if (chance(ack_pct * 10)) begin
        int c = urand(0, NC - 1);
        if (!c_hold_ack[c] && (c_repsn[c] != c_cum_sent[c] || chance(20))) begin
          rack_busy = 1'b1;
          rack_conn = c;
          rack_is_nak = 1'b0;
        end
      end
    end
    rack.valid <= rack_busy;
    if (rack_busy) begin
      rack.idx <= c_idx[rack_conn];
      rack.cum_valid <= 1'b1;
      rack.cum_psn <= c_repsn[rack_conn];
      rack.nak_valid <= rack_is_nak;
      rack.nak_reason <= rack_reason;
      rack.nak_psn <= rack_nak_psn;
    end

    // AXI returns, one beat and one B per cycle, R never held back
    rd.ar_ready <= chance(ar_ready_pct * 10);
    wr.aw_ready <= chance(aw_ready_pct * 10);
    wr.w_ready <= chance(w_ready_pct * 10);
    rd.r_valid <= 1'b0;
    wr.b_valid <= 1'b0;
    foreach (rq_time[k]) if (rq_time[k] <= cycle) begin
      int e = rq_entry[k];
      int q = entry_owner[e];
      logic [AXI_DW-1:0] data;
      for (int w = 0; w < 8; w++) data[64*w+:64] = mem_get({r[q].addr[63:6], 3'(w)});
      if (r[q].read_error) data = {16{$urandom}};
      rd.r_valid <= 1'b1;
      rd.r_data <= data;
      rd.r_resp <= r[q].read_error ? AXI_SLVERR : AXI_OKAY;
      rd.r_last <= 1'b1;
      rd.r_tag <= CLIENT_TAG_W'(e);
      reads_open--;
      if (!r[q].write_expected) begin
        line_busy[line_of(r[q].addr)] = 1'b0;
        void'(line_queue[line_of(r[q].addr)].pop_front());
      end
      rq_time.delete(k);
      rq_entry.delete(k);
      break;
    end
    foreach (bq_time[k]) if (bq_time[k] <= cycle) begin
      int e = bq_entry[k];
      int q = entry_owner[e];
      wr.b_valid <= 1'b1;
      wr.b_resp <= r[q].write_error ? AXI_SLVERR : AXI_OKAY;
      wr.b_tag <= CLIENT_TAG_W'(e);
      writes_open--;
      line_busy[line_of(r[q].addr)] = 1'b0;
      void'(line_queue[line_of(r[q].addr)].pop_front());
      bq_time.delete(k);
      bq_entry.delete(k);
      break;
    end

    // Fills of idle cache entries, and gathers
    fill.fill_valid <= 1'b0;
    fill.gather_valid <= 1'b0;
    if (noise_fill_permille > 0 && chance(noise_fill_permille)) begin
      int idx = urand(200, 255);
      fill_value[idx] = PSN_W'($urandom);
      fill_known[idx] = 1'b1;
      fill.fill_valid <= 1'b1;
      fill.fill_idx <= CTX_IDX_W'(idx);
      fill.fill_rec <= '0;
      fill.fill_rec.rsp.resp_psn <= fill_value[idx];
    end
    if (gather_due.size() != 0 && gather_due[0] == cycle + 1) begin
      // checked by gather_check
    end
  endtask

  // The actors run in a process of their own, so that their code is built once rather than at
  // each of the fifty or so places that wait a cycle
  event step_go;
  event step_done;

  initial begin
    forever begin
      @step_go;
      actors();
      ->step_done;
    end
  end

  task automatic step();
    ->step_go;
    @step_done;
  endtask

  task automatic run(input int n);
    repeat (n) step();
  endtask

  function automatic bit all_done();
    for (int k = 0; k < nreq; k++) begin
      if (is_resp(k) && !r[k].dead && r[k].state != S_DONE) return 1'b0;
    end
    for (int e = 0; e < CTX_ENTRIES; e++) if (c_pins[e] != 0) return 1'b0;
    return eq_time.size() == 0 && rq_time.size() == 0 && bq_time.size() == 0;
  endfunction

  // Wait until every request has been answered and every entry freed
  task automatic settle(input string phase, input int limit);
    int waited = 0;
    while (!all_done() && waited < limit) begin
      step();
      waited++;
    end
    if (!all_done()) begin
      for (int k = 0; k < nreq; k++) begin
        if (is_resp(k) && !r[k].dead && r[k].state != S_DONE)
          fail($sformatf("%s: req %0d (conn %0d psn %0h kind %0d) stuck in state %0d, entry %0d, %0d of %0d packets, acked %0d",
                         phase, k, r[k].conn, r[k].psn, r[k].kind, r[k].state, r[k].entry,
                         r[k].next_packet, int'(PSN_W'(r[k].last - r[k].first)) + 1, r[k].acked));
      end
      for (int e = 0; e < CTX_ENTRIES; e++) if (c_pins[e] != 0) fail($sformatf("%s: idx %0d keeps %0d pins", phase, e, c_pins[e]));
    end
    run(20);
    $display("%s done at cycle %0d: accepted %0d refused %0d jobs %0d resends %0d atomics %0d errors %0d",
             phase, cycle, n_accepted, n_refused, n_jobs, n_resends, n_atomics, errors);
  endtask

  // Fill the connections' cache entries
  task automatic fill_conns();
    for (int c = 0; c < NC; c++) begin
      @(posedge clk);
      cycle++;
      fill.fill_valid <= 1'b1;
      fill.fill_idx <= c_idx[c];
      fill.fill_rec <= '0;
      fill.fill_rec.rsp.resp_psn <= c_resp_psn[c];
      fill_value[c_idx[c]] = c_resp_psn[c];
      fill_known[c_idx[c]] = 1'b1;
    end
    @(posedge clk);
    cycle++;
    fill.fill_valid <= 1'b0;
  endtask

  // Gather every known entry and compare with the model
  task automatic gather_check();
    for (int idx = 0; idx < CTX_ENTRIES; idx++) begin
      logic [PSN_W-1:0] expected;
      bit known;
      known = fill_known[idx];
      expected = fill_value[idx];
      for (int c = 0; c < NC; c++) if (c_idx[c] == CTX_IDX_W'(idx)) expected = c_resp_psn[c];
      if (!known) continue;
      @(posedge clk);
      cycle++;
      fill.gather_valid <= 1'b1;
      fill.gather_idx <= CTX_IDX_W'(idx);
      @(posedge clk);
      cycle++;
      fill.gather_valid <= 1'b0;
      @(posedge clk);
      cycle++;
      #0.1;
      if (fill.gather_rsp.resp_psn != expected)
        fail($sformatf("gather idx %0d: resp_psn %0h, %0h expected", idx, fill.gather_rsp.resp_psn, expected));
    end
  endtask

  // Directed admission: 32 entries, the kept last entry and the waiter queue
  task automatic admission();
    int ids[NC];
    int holes[NC];
    int t;
    $display("admission: 31 reads behind holes, then the 32nd entry");
    cfg.backoff = 16'd3000;
    cfg.retry_timeout = 24'hFFFFFF;
    for (int c = 32; c <= 35; c++) c_hold_ack[c] = 1'b1;
    ask_gap_max = 1;
    t = cycle + 2;
    for (int c = 0; c < 32; c++) begin
      holes[c] = add_hole(c, -1);
      ids[c] = add_read(c, 64, t + c);
      r[ids[c]].expect_answer = (c < 31) ? 1 : 0;
      r[ids[c]].retry = 1'b0;
    end
    run(45);
    if (live_entries() != 31) fail($sformatf("%0d entries live, 31 expected", live_entries()));

    // At epsn it takes the last entry, then the responder is full
    ids[32] = add_read(32, 64, cycle);
    r[ids[32]].expect_answer = 1;
    run(6);
    ids[33] = add_read(33, 64, cycle);
    r[ids[33]].expect_answer = 0;
    r[ids[33]].retry = 1'b0;
    run(6);
    ids[34] = add_read(34, 64, cycle);
    r[ids[34]].expect_answer = 0;
    r[ids[34]].retry = 1'b0;
    run(6);
    if (live_entries() != 32) fail($sformatf("%0d entries live, 32 expected", live_entries()));

    // Free one entry: 33 and 34 wait in that order, so 35 and 34 are refused and 33 takes it
    r[holes[0]].place_time = cycle;
    while (c_pins[c_idx[0]] != 0 || r[ids[0]].state != S_DONE) step();
    run(4);
    ids[35] = add_read(35, 64, cycle);
    r[ids[35]].expect_answer = 0;
    r[ids[35]].retry = 1'b0;
    run(4);
    r[ids[34]].state = S_NEW;
    r[ids[34]].send_time = cycle;
    r[ids[34]].expect_answer = 0;
    run(4);
    r[ids[33]].state = S_NEW;
    r[ids[33]].send_time = cycle;
    r[ids[33]].expect_answer = 1;
    run(4);

    // The next free entry goes to 34, now first in the queue
    r[holes[1]].place_time = cycle;
    while (c_pins[c_idx[1]] != 0 || r[ids[1]].state != S_DONE) step();
    run(4);
    r[ids[31]].state = S_NEW;
    r[ids[31]].send_time = cycle;
    r[ids[31]].expect_answer = 0;
    run(4);
    r[ids[34]].state = S_NEW;
    r[ids[34]].send_time = cycle;
    r[ids[34]].expect_answer = 1;
    run(4);

    // Let everything finish; 31 retries normally, 35 stays queued until its refusal expires
    for (int c = 0; c < 32; c++) r[holes[c]].place_time = cycle;
    for (int c = 32; c <= 35; c++) c_hold_ack[c] = 1'b0;
    r[ids[31]].retry = 1'b1;
    r[ids[31]].expect_answer = -1;
    r[ids[31]].state = S_NEW;
    r[ids[31]].send_time = cycle;
    r[ids[35]].retry = 1'b1;
    r[ids[35]].expect_answer = -1;
    r[ids[35]].state = S_NEW;
    r[ids[35]].send_time = cycle;
    settle("admission", 40000);
    cfg.backoff = 16'(urand(30, 90));
  endtask

  // Every entry but one held behind a hole, and the last one taken by a request at epsn
  task automatic fill_entries(ref int ids[NC], ref int holes[NC]);
    for (int c = 36; c <= 39; c++) c_hold_ack[c] = 1'b1;
    ask_gap_max = 1;
    for (int c = 0; c < 31; c++) begin
      holes[c] = add_hole(c, -1);
      ids[c] = add_read(c, 64, cycle + 2 + c);
      r[ids[c]].expect_answer = 1;
    end
    run(40);
    ids[36] = add_read(36, 64, cycle);
    r[ids[36]].expect_answer = 1;
    run(4);
  endtask

  // Holes placed, acknowledgments released, and the two refused waiters from first on resent
  task automatic drain_waiters(ref int ids[NC], ref int holes[NC], input int first,
                               input string name);
    for (int c = 1; c < 31; c++) r[holes[c]].place_time = cycle;
    for (int c = 36; c <= 39; c++) c_hold_ack[c] = 1'b0;
    for (int c = first; c <= first + 1; c++) begin
      r[ids[c]].retry = 1'b1;
      r[ids[c]].expect_answer = -1;
      r[ids[c]].state = S_NEW;
      r[ids[c]].send_time = cycle + 10;
    end
    settle(name, 40000);
  endtask

  // Waiters leave the queue 4 * BACKOFF cycles after their last refusal
  task automatic waiter_expiry();
    int ids[NC];
    int holes[NC];
    int refused_at;
    $display("waiter expiry");
    cfg.backoff = 16'd1500;
    fill_entries(ids, holes);

    // Two more join the queue
    ids[37] = add_read(37, 64, cycle);
    r[ids[37]].expect_answer = 0;
    r[ids[37]].retry = 1'b0;
    run(4);
    ids[38] = add_read(38, 64, cycle);
    r[ids[38]].expect_answer = 0;
    r[ids[38]].retry = 1'b0;
    refused_at = cycle;
    run(4);

    // One entry free with two waiters ahead: refused until the waiters expire
    r[holes[0]].place_time = cycle;
    while (c_pins[c_idx[0]] != 0 || r[ids[0]].state != S_DONE) step();
    run(4);
    if (cycle > refused_at + 4 * int'(cfg.backoff) - 100) fail("waiter expiry test ran too long");
    ids[39] = add_read(39, 64, cycle);
    r[ids[39]].expect_answer = 0;
    r[ids[39]].retry = 1'b0;
    run(4);
    while (cycle < refused_at + 4 * int'(cfg.backoff) + 8) step();
    r[ids[39]].state = S_NEW;
    r[ids[39]].send_time = cycle;
    r[ids[39]].expect_answer = 1;
    run(6);

    drain_waiters(ids, holes, 37, "waiter expiry");
    cfg.backoff = 16'(urand(30, 90));
    cfg.retry_timeout = 24'd100000;
  endtask

  // A younger waiter expires while an older one, refused again since, keeps its place
  task automatic waiter_order();
    int ids[NC];
    int holes[NC];
    int first_refused;
    int second_refused;
    int hold;
    $display("younger waiter expires first");
    cfg.backoff = 16'd1500;
    hold = 4 * int'(cfg.backoff);
    fill_entries(ids, holes);
    if (live_entries() != 32) fail($sformatf("%0d entries live, 32 expected", live_entries()));

    // 37 joins the queue, then 38
    ids[37] = add_read(37, 64, cycle);
    r[ids[37]].expect_answer = 0;
    r[ids[37]].retry = 1'b0;
    run(4);
    ids[38] = add_read(38, 64, cycle);
    r[ids[38]].expect_answer = 0;
    r[ids[38]].retry = 1'b0;
    second_refused = cycle;
    run(4);

    // 37 is refused again halfway, so 38 expires first
    while (cycle < second_refused + hold / 2) step();
    r[ids[37]].state = S_NEW;
    r[ids[37]].send_time = cycle;
    first_refused = cycle;
    run(4);

    // One entry free, kept for the queue
    r[holes[0]].place_time = cycle;
    while (c_pins[c_idx[0]] != 0 || r[ids[0]].state != S_DONE) step();
    run(4);
    if (cycle > second_refused + hold - 100) fail("waiter order test ran too long");
    while (cycle < second_refused + hold + 8) step();

    // 37 still waits, so the free entry is not for 39 or 38
    ids[39] = add_read(39, 64, cycle);
    r[ids[39]].expect_answer = 0;
    r[ids[39]].retry = 1'b0;
    run(4);
    r[ids[38]].state = S_NEW;
    r[ids[38]].send_time = cycle;
    run(4);
    r[ids[37]].state = S_NEW;
    r[ids[37]].send_time = cycle;
    r[ids[37]].expect_answer = 1;
    run(6);
    if (cycle > first_refused + hold - 100) fail("waiter order test ran too long");

    drain_waiters(ids, holes, 38, "waiter order");
    cfg.backoff = 16'(urand(30, 90));
  endtask

  // A refused response packet is resent between BACKOFF and BACKOFF + 32 cycles after its NAK
  task automatic retry_later_resend();
    int id;
    int conn = 6;
    int nak_time;
    logic [PSN_W-1:0] psn;
    $display("retry-later resend");
    cfg.backoff = 16'd200;
    job_ready_pct = 100;
    run(20);
    id = add_read(conn, 3 << cfg.max_payload_log2, cycle);
    later_next = 1;
    while (c_later_time[conn].size() == 0 && cycle < r[id].send_time + 2000) step();
    if (c_later_time[conn].size() == 0) begin
      fail("no retry-later NAK reached the responder");
    end else begin
      void'(c_later_time[conn].first(psn));
      nak_time = c_later_time[conn][psn];
      while (c_later_time[conn].exists(psn) && cycle <= nak_time + int'(cfg.backoff) + 32) step();
      if (c_later_time[conn].exists(psn))
        fail($sformatf("psn %0h not resent %0d cycles after its retry-later NAK", psn, cycle - nak_time));
    end
    later_next = 0;
    settle("retry-later resend", 40000);
    cfg.backoff = 16'(urand(30, 90));
  endtask

  // Random traffic: reads of many sizes, atomics on hot and cold lines, holes, arrival order mixed
  task automatic traffic(input string phase, input int n_conns, input int per_conn, input int atomic_pct,
                         input int long_read_pct);
    int t0 = cycle;
    for (int c = 0; c < n_conns; c++) begin
      int t = t0 + urand(0, 50);
      for (int k = 0; k < per_conn; k++) begin
        int sel = urand(0, 99);
        int id;
        if (chance(200)) void'(add_hole(c, t + urand(0, 300)));
        if (sel < atomic_pct) begin
          int line = chance(600) ? urand(0, HOT_LINES - 1) : urand(HOT_LINES, N_LINES - 1);
          id = add_atomic(c, chance(500) ? RSP_FETCH_ADD : RSP_CMP_SWAP, line, urand(0, 7), t);
        end else begin
          int len;
          case (urand(0, 5))
            0: len = 0;
            1: len = urand(1, 16);
            2: len = (1 << cfg.max_payload_log2) + urand(-1, 1);
            3: len = urand(1, 4) << cfg.max_payload_log2;
            4: len = urand(1, 20000);
            default: len = urand(1, 2000);
          endcase
          if (chance(long_read_pct * 10)) len = urand(100000, 300000);
          if (len < 0) len = 0;
          id = add_read(c, len, t);
        end
        // Requests of a connection arrive a little out of order
        t += urand(0, 60);
        r[id].send_time = t + urand(0, 40);
      end
    end
    settle(phase, 400000);
  endtask

  // Retry limit: a connection whose requester receives nothing is drained. In the first case
  // its read has started and its atomic waits on a line behind another connection's slow
  // atomic, in the second a read is held behind a hole until after the drain, and in the third
  // an atomic and then a read are held behind a hole.
  task automatic drain_case(input int conn, input int mode);
    bit line_case = (mode == 0);
    int id;
    int hole;
    int waiter;
    int after;
    int dropped = -1;
    int resent_before;
    int exceeded_before;
    c_black_hole[conn] = 1'b1;
    if (line_case) void'(add_atomic(1, RSP_FETCH_ADD, N_LINES - 1, 2, cycle));
    run(20);
    id = add_read(conn, 5000, cycle);
    run(4);
    if (line_case) begin
      waiter = add_atomic(conn, RSP_FETCH_ADD, N_LINES - 1, 5, cycle);
      run(4);
      after = add_atomic(2, RSP_CMP_SWAP, N_LINES - 1, 5, cycle);
      run(4);
    end else begin
      hole = add_hole(conn, -1);
      if (mode == 2) begin
        dropped = add_atomic(conn, RSP_FETCH_ADD, N_LINES - 2, 1, cycle);
        run(4);
      end
      waiter = add_read(conn, 300, cycle);
    end
    resent_before = n_resends;
    exceeded_before = n_exceeded;
    while (n_exceeded == exceeded_before && cycle < 60000 + r[id].send_time) step();
    if (n_exceeded != exceeded_before + 1) fail("no RETRY_EXCEEDED");
    if (n_resends - resent_before != int'(cfg.retry_limit))
      fail($sformatf("%0d timer resends before the drain, %0d expected", n_resends - resent_before, cfg.retry_limit));
    if (!r[waiter].dead || r[waiter].ran) fail("the later request was not drained before it ran");
    run(100);
    if (!line_case) r[hole].place_time = cycle;
    settle("drain", 40000);
    if (r[waiter].ran) fail("drained atomic ran");
    if (line_case && !r[after].ran) fail("atomic after the drained one never ran");
    if (line_case && !r[waiter].placed) fail("drained atomic on the line never reported placed");
    if (dropped >= 0) begin
      if (r[dropped].ran) fail("dropped atomic ran");
      if (!r[dropped].placed) fail("dropped atomic never reported placed");
      if (r[waiter].state != S_DONE) fail("the read behind the dropped atomic kept its entry");
    end
    c_black_hole[conn] = 1'b0;
  endtask

  task automatic drain();
    $display("drain at the retry limit");
    cfg.retry_timeout = 24'd300;
    cfg.retry_limit = 4'd2;
    loss_permille = 0;
    rd_lat_min = 3000;
    rd_lat_max = 3000;
    job_ready_pct = 100;
    drain_case(0, 0);
    rd_lat_min = 10;
    rd_lat_max = 40;
    drain_case(4, 1);
    drain_case(5, 2);
    cfg.retry_limit = 4'd7;
  endtask

  initial begin
    void'($value$plusargs("trace_conn=%d", trace_conn));
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.max_payload_log2 = 4'(urand(8, 12));
    cfg.retry_timeout = 24'd100000;
    cfg.retry_limit = 4'd7;
    cfg.backoff = 16'(urand(30, 90));
    req.valid = 1'b0;
    rack.valid = 1'b0;
    rstart.start_valid = 1'b0;
    rstart.placed_ready = 1'b1;
    tx.job_ready = 1'b1;
    tx.end_valid = 1'b0;
    fill.fill_valid = 1'b0;
    fill.gather_valid = 1'b0;
    rd.ar_ready = 1'b1;
    rd.r_valid = 1'b0;
    wr.aw_ready = 1'b1;
    wr.w_ready = 1'b1;
    wr.b_valid = 1'b0;
    for (int e = 0; e < RSP_ENTRIES; e++) entry_owner[e] = -1;
    for (int c = 0; c < NC; c++) begin
      c_idx[c] = CTX_IDX_W'(c * 5 + 1);
      c_next_psn[c] = PSN_W'($urandom);
      c_resp_psn[c] = PSN_W'($urandom);
      if (c == 3) c_resp_psn[c] = 24'hFFFFF0;
      c_repsn[c] = c_resp_psn[c];
      c_cum_sent[c] = c_resp_psn[c];
      c_cum_time[c] = 0;
    end
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    fill_conns();
    $display("max payload 2^%0d, backoff %0d", cfg.max_payload_log2, cfg.backoff);

    // Reads of many sizes, no loss
    traffic("reads", 8, 12, 0, 3);

    admission();
    waiter_expiry();
    waiter_order();
    retry_later_resend();

    // Atomics on shared lines, compare-swap races, from many connections
    noise_fill_permille = 20;
    traffic("atomics", 16, 10, 100, 0);

    // Everything at once, with loss, NAKs, back-pressure and AXI and job errors
    loss_permille = 60;
    later_permille = 40;
    job_ready_pct = 60;
    end_delay_max = 40;
    fail_permille = 10;
    ar_ready_pct = 50;
    aw_ready_pct = 40;
    w_ready_pct = 50;
    placed_ready_pct = 50;
    axi_error_permille = 60;
    rd_lat_min = 20;
    rd_lat_max = 300;
    traffic("mixed", 24, 10, 40, 2);

    // Recovery by the retry timer alone
    nak_enable = 1'b0;
    timer_possible = 1'b1;
    cfg.retry_timeout = 24'd600;
    loss_permille = 150;
    later_permille = 0;
    fail_permille = 0;
    axi_error_permille = 0;
    traffic("timer", 12, 8, 30, 0);

    drain();

    run(100);
    gather_check();
    for (int idx = 0; idx < CTX_ENTRIES; idx++) begin
      if (c_dirty[idx] != c_starts[idx]) fail($sformatf("idx %0d: %0d dirty marks for %0d starts", idx, c_dirty[idx], c_starts[idx]));
    end
    foreach (mem[w]) if (mem[w] != mval[w]) fail($sformatf("host word %0h is %0h, %0h expected", w, mem[w], mval[w]));

    $display("cycles %0d, accepted %0d, refused %0d, jobs %0d, resends %0d, error packets %0d, atomics %0d",
             cycle, n_accepted, n_refused, n_jobs, n_resends, n_error_jobs, n_atomics);
    if (errors == 0) $display("PASS tb_qh_resp");
    else begin
      $display("FAIL tb_qh_resp: %0d errors", errors);
      $fatal(1, "tb_qh_resp failed");
    end
    $finish;
  end

endmodule
