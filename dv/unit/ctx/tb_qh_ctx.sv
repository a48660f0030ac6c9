// Unit testbench of the context cache


module tb_qh_ctx;
  import qh_pkg::*;

  localparam logic [AXI_AW-1:0] CTX_BASE = 64'h0000_0040_0000_0000;
  localparam int unsigned PORTS = 2;
  localparam int unsigned TAGS = 16;
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned ANSWER_LIMIT = 20000;
  localparam int unsigned GATHER_STAGES = CTX_GATHER_LAT - 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  qh_cfg_t cfg;
  qh_events_t ev;

  always #1 clk = ~clk;

  qh_ctx_lookup_if lk_sq ();
  qh_ctx_lookup_if lk_rx ();
  qh_ctx_pin_if pin_sq ();
  qh_ctx_pin_if pin_tx ();
  qh_ctx_pin_if pin_rx ();
  qh_ctx_pin_if pin_reseq ();
  qh_ctx_pin_if pin_rel ();
  qh_ctx_pin_if pin_resp ();
  qh_ctx_fill_if fill ();
  qh_axi_rd_if rd ();
  qh_axi_wr_if wr ();
  qh_regbus_if regs ();

  qh_ctx dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .lk_sq    (lk_sq),
      .lk_rx    (lk_rx),
      .pin_sq   (pin_sq),
      .pin_tx   (pin_tx),
      .pin_rx   (pin_rx),
      .pin_reseq(pin_reseq),
      .pin_rel  (pin_rel),
      .pin_resp (pin_resp),
      .fill     (fill),
      .rd       (rd),
      .wr       (wr),
      .regs     (regs),
      .ev       (ev)
  );

  // ---------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------

  longint cycle = 0;
  int errors = 0;
  bit random_mode = 0;
  int lookup_rate = 0;
  int owner_rate = 0;
  int release_rate = 0;
  int inval_period = 0;

  // Memory knobs
  int rd_lat_min = 4;
  int rd_lat_max = 20;
  int b_lat_min = 4;
  int b_lat_max = 20;
  int ready_pct = 100;

  // Host memory and the reference copy of every record
  logic [CTX_REC_W-1:0] mem[int];
  logic [CTX_REC_W-1:0] latest[int];
  bit err_conn[int];
  bit bad_conn[int];
  bit dirty[int];
  int wr_pending[int];

  // Cache contents as seen from the fill broadcasts
  bit cached_valid[CTX_ENTRIES];
  logic [CONN_W-1:0] cached_conn[CTX_ENTRIES];
  bit gathered[CTX_ENTRIES];
  int held_short[CTX_ENTRIES];
  int held_long[CTX_ENTRIES];
  logic [CTX_REC_W-1:0] owner[CTX_ENTRIES];
  longint use_stamp[CTX_ENTRIES];
  longint use_count = 0;

  // Lookups
  typedef struct {
    int id;
    logic [CONN_W-1:0] conn;
    bit is_long;
  } lookup_t;

  lookup_t lk_queue[PORTS][$];
  bit presenting[PORTS];
  lookup_t present[PORTS];
  logic [3:0] present_tag[PORTS];
  bit tag_busy[PORTS][TAGS];
  lookup_t tag_req[PORTS][TAGS];
  bit tag_expect_hit[PORTS][TAGS];
  int tag_expect_idx[PORTS][TAGS];
  longint tag_accept[PORTS][TAGS];
  int next_id = 1;
  int conn_outstanding[int];

  bit done[int];
  qh_ctx_status_e done_status[int];
  logic [CTX_IDX_W-1:0] done_idx[int];
  longint done_latency[int];
  longint done_cycle[int];

  // Statistics
  int n_hit = 0;
  int n_busy = 0;
  int n_invalid = 0;
  int n_error = 0;
  int n_fill = 0;
  int n_ar = 0;
  int n_aw = 0;
  int n_gather = 0;
  int n_owner_writes = 0;
  int n_inval_ok = 0;
  int n_inval_fail = 0;
  int n_expect_hit = 0;
  int ev_hit = 0;
  int ev_miss = 0;
  int ev_writeback = 0;
  longint last_b_cycle[int];
  int ev_writeback_at_reset = 0;
  int n_aw_at_reset = 0;

  // Directed pin commands
  typedef struct {
    logic [CTX_IDX_W-1:0] idx;
    bit is_long;
    bit acquire;
  } pin_cmd_t;
  pin_cmd_t pin_queue[$];
  int owner_queue[$];

  // Invalidate commands
  bit cmd_request = 0;
  logic [CONN_W-1:0] cmd_target;
  bit cmd_active = 0;
  int cmd_phase = 0;
  int cmd_wait = 0;
  bit cmd_done = 0;
  bit cmd_result_failed = 0;
  bit cmd_random = 0;

  task automatic fail(input string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  function automatic logic [CTX_REC_W-1:0] random_bits();
    logic [CTX_REC_W-1:0] value;
    for (int i = 0; i < CTX_REC_W / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  function automatic logic [CTX_REC_W-1:0] mem_get(input int conn);
    if (!mem.exists(conn)) begin
      mem[conn] = random_bits();
      mem[conn][0] = !bad_conn.exists(conn);
    end
    return mem[conn];
  endfunction

  function automatic logic [CTX_REC_W-1:0] latest_get(input int conn);
    if (!latest.exists(conn)) latest[conn] = mem_get(conn);
    return latest[conn];
  endfunction

  function automatic bit is_dirty(input int conn);
    return dirty.exists(conn) && dirty[conn];
  endfunction

  function automatic int conn_of(input logic [AXI_AW-1:0] addr);
    return int'((addr - CTX_BASE) >> 7);
  endfunction

  function automatic int find_cached(input int conn);
    for (int w = 0; w < CTX_WAYS; w++) begin
      int index = (conn % CTX_SETS) * CTX_WAYS + w;
      if (cached_valid[index] && cached_conn[index] == CONN_W'(conn)) return index;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Observation of the unit
  // ---------------------------------------------------------------------------

  task automatic forget(input int index);
    cached_valid[index] = 0;
  endtask

  task automatic observe_fill();
    int index;
    int conn;
    int other;
    if (!fill.fill_valid) return;
    n_fill++;
    index = int'(fill.fill_idx);
    conn  = int'(fill.fill_conn);
    if (index / CTX_WAYS != conn % CTX_SETS)
      fail($sformatf("fill of conn %0d into entry %0d", conn, index));
    if (held_short[index] + held_long[index] != 0)
      fail($sformatf(
           "entry %0d filled while pinned (%0d/%0d)", index, held_short[index], held_long[index]));
    if (cached_valid[index] && is_dirty(int'(cached_conn[index])) && !gathered[index])
      fail($sformatf("dirty conn %0d dropped from entry %0d", cached_conn[index], index));
    if (fill.fill_rec != latest_get(conn))
      fail($sformatf("fill of conn %0d carries a stale record", conn));
    if (err_conn.exists(conn) || bad_conn.exists(conn))
      fail($sformatf("fill broadcast for conn %0d", conn));
    other = find_cached(conn);
    if (other >= 0) begin
      if (held_short[other] + held_long[other] != 0)
        fail($sformatf("conn %0d filled again while pinned in entry %0d", conn, other));
      forget(other);
    end
    cached_valid[index] = 1;
    cached_conn[index] = CONN_W'(conn);
    owner[index] = fill.fill_rec;
    gathered[index] = 0;
    use_stamp[index] = ++use_count;
  endtask

  logic gather_seen[GATHER_STAGES];
  logic [CTX_IDX_W-1:0] gather_seen_idx[GATHER_STAGES];

  task automatic observe_gather();
    qh_ctx_rec_t record;
    // Owners answer exactly CTX_GATHER_LAT cycles after gather_valid, noise otherwise
    if (gather_seen[GATHER_STAGES-1]) begin
      record = owner[gather_seen_idx[GATHER_STAGES-1]];
    end else begin
      record = random_bits();
    end
    fill.gather_sq  <= record.sq;
    fill.gather_snd <= record.snd;
    fill.gather_rcv <= record.rcv;
    fill.gather_rsp <= record.rsp;
    fill.gather_win <= record.win;
    for (int s = GATHER_STAGES - 1; s > 0; s--) begin
      gather_seen[s] = gather_seen[s-1];
      gather_seen_idx[s] = gather_seen_idx[s-1];
    end
    gather_seen[0] = fill.gather_valid;
    gather_seen_idx[0] = fill.gather_idx;
    if (fill.gather_valid) begin
      int index = int'(fill.gather_idx);
      n_gather++;
      if (held_short[index] + held_long[index] != 0)
        fail($sformatf("gather of pinned entry %0d", index));
      if (!cached_valid[index] || !is_dirty(int'(cached_conn[index])))
        fail($sformatf("gather of entry %0d that holds no dirty line", index));
      gathered[index] = 1;
    end
  endtask

  function automatic bit expect_hit(input int conn, input bit is_long);
    int index = find_cached(conn);
    if (index < 0) return 0;
    if (held_short[index] + held_long[index] == 0) return 0;
    return !is_long || held_long[index] > 0;
  endfunction

  task automatic observe_port(input int port, input logic valid, input logic [3:0] tag,
                              input qh_ctx_status_e status, input logic [CTX_IDX_W-1:0] idx,
                              input qh_ctx_ro_t ro);
    lookup_t req;
    int conn;
    int index;
    int long_ways;
    qh_ctx_rec_t record;
    if (!valid) return;
    if (!tag_busy[port][tag]) begin
      fail($sformatf("answer on port %0d for idle tag %0d", port, tag));
      return;
    end
    req = tag_req[port][tag];
    conn = int'(req.conn);
    index = int'(idx);
    tag_busy[port][tag] = 0;
    conn_outstanding[conn]--;
    done[req.id] = 1;
    done_status[req.id] = status;
    done_idx[req.id] = idx;
    done_latency[req.id] = cycle - tag_accept[port][tag];
    done_cycle[req.id] = cycle;
    record = latest_get(conn);
    if (tag_expect_hit[port][tag] && (status != CTX_HIT || index != tag_expect_idx[port][tag]))
      fail($sformatf(
           "conn %0d pinned in entry %0d answered %s at %0d",
           conn,
           tag_expect_idx[port][tag],
           status.name(),
           index
           ));
    case (status)
      CTX_HIT: begin
        n_hit++;
        if (err_conn.exists(conn) || bad_conn.exists(conn))
          fail($sformatf("conn %0d answered HIT", conn));
        if (index / CTX_WAYS != conn % CTX_SETS)
          fail($sformatf("conn %0d answered entry %0d", conn, index));
        if (!cached_valid[index] || cached_conn[index] != CONN_W'(conn))
          fail($sformatf("conn %0d answered HIT at entry %0d before its fill", conn, index));
        if (ro != record.ro) fail($sformatf("conn %0d answered with a wrong ro group", conn));
        if (req.is_long) held_long[index]++;
        else held_short[index]++;
        use_stamp[index] = ++use_count;
        long_ways = 0;
        for (int w = 0; w < CTX_WAYS; w++) begin
          if (held_long[(index/CTX_WAYS)*CTX_WAYS+w] > 0) long_ways++;
        end
        if (long_ways > CTX_LONG_PIN_WAYS)
          fail($sformatf("set %0d has %0d long-pinned ways", index / CTX_WAYS, long_ways));
      end
      CTX_BUSY: n_busy++;
      CTX_INVALID: begin
        n_invalid++;
        if (!bad_conn.exists(conn) || err_conn.exists(conn))
          fail($sformatf("conn %0d answered INVALID", conn));
      end
      default: begin
        n_error++;
        if (!err_conn.exists(conn)) fail($sformatf("conn %0d answered ERROR", conn));
      end
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Host memory model
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [CLIENT_TAG_W-1:0] tag;
    int conn;
    longint due;
    int beat;
    bit error_low;
    bit error_high;
    logic [CTX_REC_W-1:0] data;
  } read_job_t;

  typedef struct {
    logic [CLIENT_TAG_W-1:0] tag;
    int conn;
    longint due;
  } write_job_t;

  read_job_t read_jobs[$];
  write_job_t w_jobs[$];
  write_job_t b_jobs[$];
  int w_beat = 0;
  logic [AXI_DW-1:0] w_low;

  function automatic bit chance(input int pct);
    return ($urandom_range(99) < pct);
  endfunction

  task automatic memory_step();
    int ready_list[$];
    // Read address
    if (rd.ar_valid && rd.ar_ready) begin
      read_job_t job;
      n_ar++;
      job.tag  = rd.ar_tag;
      job.conn = conn_of(rd.ar_addr);
      if (wr_pending.exists(job.conn) && wr_pending[job.conn] > 0)
        fail($sformatf("fetch of conn %0d before the B response of its writeback", job.conn));
      job.due = cycle + longint'($urandom_range(rd_lat_max, rd_lat_min));
      job.beat = 0;
      job.data = mem_get(job.conn);
      job.error_low = err_conn.exists(job.conn) && chance(50);
      job.error_high = err_conn.exists(job.conn) && !job.error_low;
      read_jobs.push_back(job);
    end
    rd.ar_ready <= chance(ready_pct);

    // Read data, interleaved across bursts
    foreach (read_jobs[i]) if (read_jobs[i].due <= cycle) ready_list.push_back(i);
    if (ready_list.size() > 0) begin
      int pick = ready_list[$urandom_range(ready_list.size()-1)];
      read_job_t job = read_jobs[pick];
      rd.r_valid <= 1'b1;
      rd.r_tag   <= job.tag;
      rd.r_last  <= (job.beat == 1);
      rd.r_data  <= job.beat == 1 ? job.data[CTX_REC_W-1:AXI_DW] : job.data[AXI_DW-1:0];
      rd.r_resp  <= ((job.beat == 0) ? job.error_low : job.error_high) ? AXI_SLVERR : AXI_OKAY;
      if (job.beat == 1) read_jobs.delete(pick);
      else read_jobs[pick].beat = 1;
    end else begin
      rd.r_valid <= 1'b0;
      rd.r_data  <= random_bits() [AXI_DW-1:0];
      rd.r_last  <= 1'b0;
    end

    // Write address
    if (wr.aw_valid && wr.aw_ready) begin
      write_job_t job;
      n_aw++;
      job.tag  = wr.aw_tag;
      job.conn = conn_of(wr.aw_addr);
      if (!is_dirty(job.conn)) fail($sformatf("writeback of clean conn %0d", job.conn));
      if (!wr_pending.exists(job.conn)) wr_pending[job.conn] = 0;
      wr_pending[job.conn]++;
      w_jobs.push_back(job);
    end
    wr.aw_ready <= chance(ready_pct);

    // Write data
    if (wr.w_valid && wr.w_ready) begin
      if (w_jobs.size() == 0) begin
        fail("write data without an address");
      end else if (w_beat == 0) begin
        if (wr.w_last || wr.w_strb != '1) fail("first writeback beat malformed");
        w_low  = wr.w_data;
        w_beat = 1;
      end else begin
        write_job_t job = w_jobs.pop_front();
        logic [CTX_REC_W-1:0] record = {wr.w_data, w_low};
        if (!wr.w_last || wr.w_strb != '1) fail("last writeback beat malformed");
        if (record != latest_get(job.conn))
          fail($sformatf("writeback of conn %0d lost an update", job.conn));
        mem[job.conn]   = record;
        dirty[job.conn] = 0;
        for (int e = 0; e < CTX_ENTRIES; e++) begin
          if (cached_valid[e] && cached_conn[e] == CONN_W'(job.conn)) forget(e);
        end
        job.due = cycle + longint'($urandom_range(b_lat_max, b_lat_min));
        b_jobs.push_back(job);
        w_beat = 0;
      end
    end
    wr.w_ready <= (w_jobs.size() > 0) && chance(ready_pct);

    // Write response, in any order
    wr.b_valid <= 1'b0;
    for (int i = 0; i < b_jobs.size(); i++) begin
      if (b_jobs[i].due <= cycle) begin
        write_job_t job = b_jobs[i];
        wr.b_valid <= 1'b1;
        wr.b_tag   <= job.tag;
        wr.b_resp  <= AXI_OKAY;
        wr_pending[job.conn]--;
        last_b_cycle[job.conn] = cycle;
        b_jobs.delete(i);
        break;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Owners and pin holders
  // ---------------------------------------------------------------------------

  task automatic owner_write(input int index, input int group, inout bit [3:0] used);
    qh_ctx_rec_t record = owner[index];
    qh_ctx_rec_t noise = random_bits();
    int conn = int'(cached_conn[index]);
    case (group)
      0: record.sq = noise.sq;
      1: record.snd = noise.snd;
      2: begin
        record.rcv = noise.rcv;
        record.win = noise.win;
      end
      default: record.rsp = noise.rsp;
    endcase
    owner[index] = record;
    latest[conn] = record;
    dirty[conn]  = 1;
    used[group]  = 1;
    n_owner_writes++;
    case (group)
      0: begin
        fill.sq_dirty <= 1'b1;
        fill.sq_dirty_idx <= CTX_IDX_W'(index);
      end
      1: begin
        fill.snd_dirty <= 1'b1;
        fill.snd_dirty_idx <= CTX_IDX_W'(index);
      end
      2: begin
        fill.rcv_dirty <= 1'b1;
        fill.rcv_dirty_idx <= CTX_IDX_W'(index);
      end
      default: begin
        fill.rsp_dirty <= 1'b1;
        fill.rsp_dirty_idx <= CTX_IDX_W'(index);
      end
    endcase
  endtask

  task automatic owner_step();
    bit [3:0] used = '0;
    int candidates[$];
    fill.sq_dirty  <= 1'b0;
    fill.snd_dirty <= 1'b0;
    fill.rcv_dirty <= 1'b0;
    fill.rsp_dirty <= 1'b0;
    if (owner_queue.size() > 0) begin
      int index = owner_queue.pop_front();
      for (int g = 0; g < 4; g++) owner_write(index, g, used);
      return;
    end
    if (!random_mode) return;
    for (int e = 0; e < CTX_ENTRIES; e++)
      if (held_short[e] + held_long[e] > 0 && cached_valid[e]) candidates.push_back(e);
    if (candidates.size() == 0) return;
    for (int g = 0; g < 4; g++) begin
      if (chance(owner_rate)) owner_write(candidates[$urandom_range(candidates.size()-1)], g, used);
    end
  endtask

  task automatic drive_pin(input int port, input bit valid, input bit acquire, input bit is_long,
                           input int index);
    case (port)
      0: begin
        pin_sq.valid <= valid;
        pin_sq.acquire <= acquire;
        pin_sq.is_long <= is_long;
        pin_sq.idx <= CTX_IDX_W'(index);
      end
      1: begin
        pin_tx.valid <= valid;
        pin_tx.acquire <= acquire;
        pin_tx.is_long <= is_long;
        pin_tx.idx <= CTX_IDX_W'(index);
      end
      2: begin
        pin_rx.valid <= valid;
        pin_rx.acquire <= acquire;
        pin_rx.is_long <= is_long;
        pin_rx.idx <= CTX_IDX_W'(index);
      end
      3: begin
        pin_reseq.valid <= valid;
        pin_reseq.acquire <= acquire;
        pin_reseq.is_long <= is_long;
        pin_reseq.idx <= CTX_IDX_W'(index);
      end
      4: begin
        pin_rel.valid <= valid;
        pin_rel.acquire <= acquire;
        pin_rel.is_long <= is_long;
        pin_rel.idx <= CTX_IDX_W'(index);
      end
      default: begin
        pin_resp.valid <= valid;
        pin_resp.acquire <= acquire;
        pin_resp.is_long <= is_long;
        pin_resp.idx <= CTX_IDX_W'(index);
      end
    endcase
  endtask

  // Ports 0, 1 and 4 carry long pins, ports 2, 3 and 5 short ones, as in the block
  task automatic pin_step();
    bit port_used[6] = '{default: 0};
    for (int p = 0; p < 6; p++) drive_pin(p, 0, 0, 0, $urandom_range(CTX_ENTRIES - 1));
    while (pin_queue.size() > 0) begin
      pin_cmd_t cmd = pin_queue[0];
      int port = cmd.is_long ? (cmd.acquire ? 4 : 1) : (cmd.acquire ? 2 : 3);
      if (port_used[port]) break;
      void'(pin_queue.pop_front());
      port_used[port] = 1;
      drive_pin(port, 1, cmd.acquire, cmd.is_long, int'(cmd.idx));
      if (cmd.is_long) held_long[cmd.idx] += cmd.acquire ? 1 : -1;
      else held_short[cmd.idx] += cmd.acquire ? 1 : -1;
    end
    if (!random_mode) return;
    for (int p = 0; p < 6; p++) begin
      bit is_long = (p == 0 || p == 1 || p == 4);
      int candidates[$];
      if (port_used[p]) continue;
      for (int e = 0; e < CTX_ENTRIES; e++) begin
        if (is_long ? held_long[e] > 0 : held_short[e] > 0) candidates.push_back(e);
      end
      if (candidates.size() == 0) continue;
      if (chance(release_rate)) begin
        int index = candidates[$urandom_range(candidates.size()-1)];
        drive_pin(p, 1, 0, is_long, index);
        if (is_long) held_long[index]--;
        else held_short[index]--;
      end else if ((p == 4 || p == 2 || p == 5) && chance(3)) begin
        int index = candidates[$urandom_range(candidates.size()-1)];
        if (held_short[index] + held_long[index] < 8) begin
          drive_pin(p, 1, 1, is_long, index);
          if (is_long) held_long[index]++;
          else held_short[index]++;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Lookup requesters
  // ---------------------------------------------------------------------------

  int pool[$];

  task automatic queue_lookup(input int port, input int conn, input bit is_long, output int id);
    lookup_t req;
    id = next_id++;
    req.id = id;
    req.conn = CONN_W'(conn);
    req.is_long = is_long;
    lk_queue[port].push_back(req);
    if (!conn_outstanding.exists(conn)) conn_outstanding[conn] = 0;
    conn_outstanding[conn]++;
  endtask

  task automatic lookup_step(input int port);
    logic ready = (port == 0) ? lk_sq.req_ready : lk_rx.req_ready;
    if (presenting[port] && ready) begin
      logic [3:0] tag = present_tag[port];
      tag_busy[port][tag] = 1;
      tag_req[port][tag] = present[port];
      tag_accept[port][tag] = cycle;
      tag_expect_hit[port][tag] = expect_hit(int'(present[port].conn), present[port].is_long);
      tag_expect_idx[port][tag] = find_cached(int'(present[port].conn));
      if (tag_expect_hit[port][tag]) n_expect_hit++;
      presenting[port] = 0;
    end

    if (random_mode && lk_queue[port].size() == 0 && chance(lookup_rate)) begin
      int conn = pool[$urandom_range(pool.size()-1)];
      int id;
      if (!(cmd_active && cmd_target == CONN_W'(conn)))
        queue_lookup(port, conn, (port == 0) && chance(70), id);
    end

    if (!presenting[port] && lk_queue[port].size() > 0) begin
      for (int t = 0; t < TAGS; t++) begin
        if (!tag_busy[port][t]) begin
          presenting[port] = 1;
          present[port] = lk_queue[port].pop_front();
          present_tag[port] = 4'(t);
          break;
        end
      end
    end

    if (port == 0) begin
      lk_sq.req_valid <= presenting[port];
      lk_sq.req_conn  <= presenting[port] ? present[port].conn : CONN_W'($urandom);
      lk_sq.req_long  <= present[port].is_long;
      lk_sq.req_tag   <= present_tag[port];
    end else begin
      lk_rx.req_valid <= presenting[port];
      lk_rx.req_conn  <= presenting[port] ? present[port].conn : CONN_W'($urandom);
      lk_rx.req_long  <= present[port].is_long;
      lk_rx.req_tag   <= present_tag[port];
    end

    for (int t = 0; t < TAGS; t++) begin
      if (tag_busy[port][t] && cycle - tag_accept[port][t] > longint'(ANSWER_LIMIT))
        $fatal(1, "lookup of conn %0d on port %0d never answered", tag_req[port][t].conn, port);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Invalidate commands on the register port
  // ---------------------------------------------------------------------------

  int cmd_index;
  bit cmd_pinned_at_issue;

  task automatic cmd_step();
    regs.wr_valid <= 1'b0;
    regs.rd_valid <= 1'b0;
    if (!cmd_active && random_mode && inval_period > 0 && cycle % longint'(inval_period) == 0) begin
      int conn = pool[$urandom_range(pool.size()-1)];
      if (!conn_outstanding.exists(conn) || conn_outstanding[conn] == 0) begin
        cmd_request = 1;
        cmd_random  = 1;
        cmd_target  = CONN_W'(conn);
      end
    end
    if (!cmd_active && cmd_request) begin
      cmd_request = 0;
      cmd_active = 1;
      cmd_done = 0;
      cmd_phase = 0;
      regs.wr_valid <= 1'b1;
      regs.addr <= REG_CTX_CMD;
      regs.wdata <= {1'b1, 15'd0, cmd_target};
      return;
    end
    if (!cmd_active) return;
    case (cmd_phase)
      0: begin
        regs.rd_valid <= 1'b1;
        regs.addr <= REG_CTX_CMD_STATUS;
        cmd_phase = 1;
      end
      1: cmd_phase = 2;
      default: begin
        if (!regs.rdata[0]) begin
          cmd_active = 0;
          cmd_done = 1;
          cmd_result_failed = regs.rdata[1];
          if (cmd_random) cmd_finish();
        end else begin
          regs.rd_valid <= 1'b1;
          regs.addr <= REG_CTX_CMD_STATUS;
          cmd_phase = 1;
        end
      end
    endcase
  endtask

  // Pins only fall while a command is pending, so a pin still held now was held at the decision
  task automatic cmd_finish();
    int conn = int'(cmd_target);
    int index = find_cached(conn);
    cmd_random = 0;
    if (cmd_result_failed) begin
      n_inval_fail++;
      return;
    end
    n_inval_ok++;
    if (index >= 0 && held_short[index] + held_long[index] > 0)
      fail($sformatf("invalidate of pinned conn %0d succeeded", conn));
    if (index >= 0) forget(index);
    latest[conn] = mem_get(conn);
    dirty[conn]  = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------

  logic rst_past = 1'b0;

  always @(posedge clk) begin
    cycle++;
    if (cycle > longint'(WATCHDOG)) $fatal(1, "watchdog: %0d cycles", WATCHDOG);
    if (rst_n && !rst_past && (lk_sq.req_ready || lk_rx.req_ready))
      fail("lookup accepted as reset ends");
    rst_past = rst_n;
    if (rst_n) begin
      observe_fill();
      observe_gather();
      observe_port(0, lk_sq.resp_valid, lk_sq.resp_tag, lk_sq.resp_status, lk_sq.resp_idx,
                   lk_sq.resp_ro);
      observe_port(1, lk_rx.resp_valid, lk_rx.resp_tag, lk_rx.resp_status, lk_rx.resp_idx,
                   lk_rx.resp_ro);
      if (ev[EV_CTX_HIT]) ev_hit++;
      if (ev[EV_CTX_MISS]) ev_miss++;
      if (ev[EV_CTX_WRITEBACK]) ev_writeback++;
      memory_step();
      owner_step();
      pin_step();
      lookup_step(0);
      lookup_step(1);
      cmd_step();
    end
  end

  // ---------------------------------------------------------------------------
  // Directed helpers
  // ---------------------------------------------------------------------------

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic lookup(input int port, input int conn, input bit is_long,
                        output qh_ctx_status_e status, output int index, output longint latency);
    int id;
    @(negedge clk);
    queue_lookup(port, conn, is_long, id);
    while (!done.exists(id)) @(negedge clk);
    status  = done_status[id];
    index   = int'(done_idx[id]);
    latency = done_latency[id];
  endtask

  task automatic expect_lookup(input int port, input int conn, input bit is_long,
                               input qh_ctx_status_e want, output int index);
    qh_ctx_status_e status;
    longint latency;
    lookup(port, conn, is_long, status, index, latency);
    if (status != want)
      fail($sformatf("conn %0d answered %s, expected %s", conn, status.name(), want.name()));
  endtask

  task automatic release_pin(input int index, input bit is_long);
    pin_cmd_t cmd;
    @(negedge clk);
    cmd.idx = CTX_IDX_W'(index);
    cmd.is_long = is_long;
    cmd.acquire = 0;
    pin_queue.push_back(cmd);
  endtask

  task automatic write_groups(input int index);
    @(negedge clk);
    owner_queue.push_back(index);
    wait_cycles(2);
  endtask

  task automatic invalidate(input int conn, output bit failed);
    @(negedge clk);
    cmd_target  = CONN_W'(conn);
    cmd_request = 1;
    while (cmd_request || cmd_active) @(negedge clk);
    failed = cmd_result_failed;
    if (!failed) begin
      int index = find_cached(conn);
      if (index >= 0) forget(index);
      latest[conn] = mem_get(conn);
      dirty[conn]  = 0;
    end
  endtask

  // Reference LRU choice: an empty way first, else the unpinned way used least recently
  function automatic int predict_entry(input int conn);
    int set = conn % CTX_SETS;
    int best = -1;
    for (int w = 0; w < CTX_WAYS; w++) begin
      int index = set * CTX_WAYS + w;
      if (!cached_valid[index] && held_short[index] + held_long[index] == 0) return index;
    end
    for (int w = 0; w < CTX_WAYS; w++) begin
      int index = set * CTX_WAYS + w;
      if (held_short[index] + held_long[index] == 0 &&
          (best < 0 || use_stamp[index] < use_stamp[best]))
        best = index;
    end
    return best;
  endfunction

  function automatic int conn_in(input int set, input int k);
    return set + CTX_SETS * k;
  endfunction

  // Miss into the predicted way, then release the pin at once
  task automatic touch(input int conn);
    int want = predict_entry(conn);
    int index;
    int cached = find_cached(conn);
    expect_lookup(1, conn, 0, CTX_HIT, index);
    if (cached >= 0 && index != cached)
      fail($sformatf("conn %0d moved from entry %0d to %0d", conn, cached, index));
    if (cached < 0 && index != want)
      fail($sformatf("conn %0d filled entry %0d, expected %0d", conn, index, want));
    release_pin(index, 0);
    wait_cycles(3);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_fill_and_lru();
    int index;
    int aw_before;
    qh_ctx_status_e status;
    longint latency;
    $display("-- fill order, hit latency and LRU");
    rd_lat_min = 10;
    rd_lat_max = 10;
    lookup(1, conn_in(1, 0), 0, status, index, latency);
    if (status != CTX_HIT || index != CTX_WAYS || latency != 21)
      fail($sformatf("first miss: %s entry %0d after %0d cycles", status.name(), index, latency));
    release_pin(index, 0);
    rd_lat_min = 4;
    rd_lat_max = 20;
    wait_cycles(3);
    for (int k = 1; k < 4; k++) touch(conn_in(1, k));
    for (int k = 0; k < 4; k++) begin
      lookup(1, conn_in(1, k), 0, status, index, latency);
      if (status != CTX_HIT || index != CTX_WAYS + k || latency != 3)
        fail($sformatf(
             "hit of conn %0d: %s entry %0d after %0d cycles",
             conn_in(
                 1, k
             ),
             status.name(),
             index,
             latency
             ));
      release_pin(index, 0);
    end
    wait_cycles(3);
    touch(conn_in(1, 3));
    touch(conn_in(1, 0));
    touch(conn_in(1, 2));
    aw_before = n_aw;
    touch(conn_in(1, 4));
    if (find_cached(conn_in(1, 1)) >= 0) fail("LRU conn was not evicted");
    touch(conn_in(1, 1));
    if (n_aw != aw_before) fail("clean victims were written back");
  endtask

  task automatic test_dirty_eviction();
    int index;
    int aw_before = n_aw;
    int ev_before = ev_writeback;
    $display("-- dirty eviction and refetch");
    expect_lookup(0, conn_in(2, 0), 1, CTX_HIT, index);
    write_groups(index);
    release_pin(index, 1);
    wait_cycles(3);
    for (int k = 1; k < 4; k++) touch(conn_in(2, k));
    touch(conn_in(2, 4));
    wait_cycles(60);
    if (n_aw != aw_before + 1) fail($sformatf("expected one writeback, saw %0d", n_aw - aw_before));
    if (ev_writeback != ev_before + 1) fail("EV_CTX_WRITEBACK not counted");
    if (mem[conn_in(2, 0)] != latest[conn_in(2, 0)]) fail("written-back record differs");
    touch(conn_in(2, 0));
  endtask

  task automatic test_long_limit();
    int index [5];
    int spare;
    $display("-- long pin limit");
    for (int k = 0; k < 3; k++) expect_lookup(0, conn_in(3, k), 1, CTX_HIT, index[k]);
    expect_lookup(0, conn_in(3, 3), 1, CTX_BUSY, spare);
    expect_lookup(1, conn_in(3, 3), 0, CTX_HIT, index[3]);
    expect_lookup(0, conn_in(3, 3), 1, CTX_BUSY, spare);
    expect_lookup(0, conn_in(3, 0), 1, CTX_HIT, spare);
    if (spare != index[0]) fail("second long pin moved the entry");
    release_pin(index[0], 1);
    wait_cycles(1);
    release_pin(index[3], 0);
    for (int k = 0; k < 3; k++) release_pin(index[k], 1);
    wait_cycles(4);
    expect_lookup(0, conn_in(3, 3), 1, CTX_HIT, index[4]);
    release_pin(index[4], 1);
    wait_cycles(4);
  endtask

  task automatic test_all_pinned();
    int index [4];
    int spare;
    $display("-- every way pinned");
    for (int k = 0; k < 4; k++) expect_lookup(1, conn_in(4, k), 0, CTX_HIT, index[k]);
    expect_lookup(1, conn_in(4, 4), 0, CTX_BUSY, spare);
    release_pin(index[1], 0);
    wait_cycles(3);
    expect_lookup(1, conn_in(4, 4), 0, CTX_HIT, spare);
    if (spare != index[1]) fail("miss did not take the only unpinned way");
    release_pin(spare, 0);
    for (int k = 0; k < 4; k++) if (k != 1) release_pin(index[k], 0);
    wait_cycles(4);
  endtask

  task automatic test_lookup_during_writeback();
    int index;
    int id_new;
    int id_old;
    int victim = conn_in(5, 0);
    $display("-- lookup of a line being written back");
    expect_lookup(1, victim, 0, CTX_HIT, index);
    write_groups(index);
    release_pin(index, 0);
    wait_cycles(3);
    for (int k = 1; k < 4; k++) touch(conn_in(5, k));
    b_lat_min = 300;
    b_lat_max = 300;
    @(negedge clk);
    queue_lookup(0, conn_in(5, 4), 0, id_new);
    wait_cycles(2);
    queue_lookup(1, victim, 0, id_old);
    while (!done.exists(id_new) || !done.exists(id_old)) @(negedge clk);
    if (done_status[id_new] != CTX_HIT || done_status[id_old] != CTX_HIT)
      fail("lookups around a writeback failed");
    if (!last_b_cycle.exists(victim) || done_cycle[id_old] <= last_b_cycle[victim])
      fail("line was answered before the B response of its writeback");
    b_lat_min = 4;
    b_lat_max = 20;
    release_pin(int'(done_idx[id_new]), 0);
    release_pin(int'(done_idx[id_old]), 0);
    wait_cycles(4);
  endtask

  task automatic test_join_and_waiters();
    int ids[6];
    int hits = 0;
    int busy = 0;
    int ar_before = n_ar;
    int fill_before = n_fill;
    int first = -1;
    $display("-- joins, one waiter per port and tag");
    rd_lat_min = 100;
    rd_lat_max = 100;
    @(negedge clk);
    for (int k = 0; k < 6; k++) queue_lookup(k % 2, conn_in(6, 0), 0, ids[k]);
    for (int k = 0; k < 6; k++) while (!done.exists(ids[k])) @(negedge clk);
    for (int k = 0; k < 6; k++) begin
      if (done_status[ids[k]] == CTX_HIT) begin
        hits++;
        if (first < 0) first = int'(done_idx[ids[k]]);
        if (int'(done_idx[ids[k]]) != first) fail("joined lookups answered different entries");
        release_pin(int'(done_idx[ids[k]]), 0);
      end else if (done_status[ids[k]] == CTX_BUSY) begin
        busy++;
      end
    end
    if (hits != 6 || busy != 0) fail($sformatf("waiters: %0d hits, %0d busy", hits, busy));
    if (n_ar != ar_before + 1 || n_fill != fill_before + 1)
      fail("joined lookups fetched more than once");
    rd_lat_min = 4;
    rd_lat_max = 20;
    wait_cycles(4);
  endtask

  task automatic test_slots_full();
    int ids[9];
    $display("-- every miss slot in use");
    rd_lat_min = 200;
    rd_lat_max = 200;
    @(negedge clk);
    for (int k = 0; k < 9; k++) queue_lookup(k % 2, conn_in(8 + k, 0), 0, ids[k]);
    for (int k = 0; k < 9; k++) while (!done.exists(ids[k])) @(negedge clk);
    for (int k = 0; k < 8; k++) begin
      if (done_status[ids[k]] != CTX_HIT)
        fail($sformatf("miss %0d answered %s", k, done_status[ids[k]].name()));
      else release_pin(int'(done_idx[ids[k]]), 0);
    end
    if (done_status[ids[8]] != CTX_BUSY) fail("ninth miss was not refused");
    rd_lat_min = 4;
    rd_lat_max = 20;
    wait_cycles(4);
  endtask

  task automatic test_bad_records();
    int index[4];
    int spare;
    int ar_before;
    $display("-- invalid records and read errors");
    bad_conn[conn_in(20, 0)] = 1;
    err_conn[conn_in(20, 1)] = 1;
    expect_lookup(1, conn_in(20, 0), 0, CTX_INVALID, spare);
    ar_before = n_ar;
    expect_lookup(0, conn_in(20, 0), 1, CTX_INVALID, spare);
    if (n_ar != ar_before + 1) fail("invalid record was cached");
    expect_lookup(0, conn_in(20, 1), 1, CTX_ERROR, spare);
    expect_lookup(1, conn_in(20, 1), 0, CTX_ERROR, spare);
    wait_cycles(4);
    for (int k = 0; k < 4; k++) expect_lookup(1, conn_in(20, k + 2), 0, CTX_HIT, index[k]);
    for (int k = 0; k < 4; k++) release_pin(index[k], 0);
    wait_cycles(4);
  endtask

  task automatic test_invalidate();
    int index;
    int other[4];
    int id;
    bit failed;
    int aw_before;
    int ar_before;
    int target = conn_in(21, 0);
    $display("-- invalidate command");

    // Cached, dirty and unpinned: dropped without writeback
    expect_lookup(1, target, 0, CTX_HIT, index);
    write_groups(index);
    release_pin(index, 0);
    wait_cycles(3);
    mem[target] = random_bits();
    mem[target][0] = 1'b1;
    aw_before = n_aw;
    invalidate(target, failed);
    if (failed) fail("invalidate of an unpinned line failed");
    wait_cycles(30);
    if (n_aw != aw_before) fail("invalidated line was written back");
    expect_lookup(1, target, 0, CTX_HIT, index);

    // Pinned: the line stays where it is
    ar_before = n_ar;
    invalidate(target, failed);
    if (!failed) fail("invalidate of a pinned line succeeded");
    expect_lookup(1, target, 0, CTX_HIT, other[0]);
    if (other[0] != index || n_ar != ar_before) fail("refused invalidate dropped the line");
    release_pin(index, 0);
    release_pin(index, 0);
    wait_cycles(3);

    // In fill
    rd_lat_min = 80;
    rd_lat_max = 80;
    @(negedge clk);
    queue_lookup(1, conn_in(21, 1), 0, id);
    wait_cycles(10);
    invalidate(conn_in(21, 1), failed);
    if (!failed) fail("invalidate of a line in fill succeeded");
    while (!done.exists(id)) @(negedge clk);
    release_pin(int'(done_idx[id]), 0);
    rd_lat_min = 4;
    rd_lat_max = 20;
    wait_cycles(3);

    // Writeback in flight
    expect_lookup(1, target, 0, CTX_HIT, index);
    write_groups(index);
    release_pin(index, 0);
    wait_cycles(3);
    for (int k = 2; k < 4; k++) touch(conn_in(21, k));
    touch(conn_in(21, 1));
    b_lat_min = 200;
    b_lat_max = 200;
    touch(conn_in(21, 4));
    if (find_cached(target) >= 0) begin
      wait_cycles(20);
    end
    invalidate(target, failed);
    if (!failed) fail("invalidate during a writeback succeeded");
    wait_cycles(260);
    invalidate(target, failed);
    if (failed) fail("invalidate after the writeback failed");
    b_lat_min = 4;
    b_lat_max = 20;
    for (int k = 0; k < 4; k++) expect_lookup(1, conn_in(21, k), 0, CTX_HIT, other[k]);
    for (int k = 0; k < 4; k++) release_pin(other[k], 0);
    wait_cycles(4);
  endtask

  task automatic drain();
    bit busy;
    random_mode = 0;
    do begin
      @(negedge clk);
      busy = 0;
      for (int p = 0; p < PORTS; p++) begin
        if (presenting[p] || lk_queue[p].size() > 0) busy = 1;
        for (int t = 0; t < TAGS; t++) if (tag_busy[p][t]) busy = 1;
      end
      if (cmd_active || cmd_request) busy = 1;
    end while (busy);
    for (int e = 0; e < CTX_ENTRIES; e++) begin
      for (int k = 0; k < held_short[e]; k++) release_pin(e, 0);
      for (int k = 0; k < held_long[e]; k++) release_pin(e, 1);
    end
    while (pin_queue.size() > 0) @(negedge clk);
    wait_cycles(400);
    if (read_jobs.size() != 0 || w_jobs.size() != 0 || b_jobs.size() != 0)
      fail("host memory not idle after drain");
  endtask

  task automatic check_memory();
    int checked = 0;
    foreach (latest[conn]) begin
      if (find_cached(conn) >= 0 && is_dirty(conn)) continue;
      checked++;
      if (mem_get(conn) != latest[conn])
        fail($sformatf("host record of conn %0d lost an update", conn));
    end
    $display("   %0d records checked against the reference", checked);
  endtask

  task automatic run_random(input int cycles);
    random_mode = 1;
    repeat (cycles) @(negedge clk);
    drain();
  endtask

  task automatic reset_unit(output int first_id);
    rst_n = 1'b0;
    wait_cycles(4);
    for (int p = 0; p < PORTS; p++) begin
      presenting[p] = 0;
      lk_queue[p].delete();
      for (int t = 0; t < TAGS; t++) tag_busy[p][t] = 0;
    end
    foreach (conn_outstanding[c]) conn_outstanding[c] = 0;
    for (int e = 0; e < CTX_ENTRIES; e++) begin
      cached_valid[e] = 0;
      held_short[e] = 0;
      held_long[e] = 0;
      gathered[e] = 0;
    end
    for (int s = 0; s < GATHER_STAGES; s++) gather_seen[s] = 0;
    pin_queue.delete();
    owner_queue.delete();
    read_jobs.delete();
    w_jobs.delete();
    b_jobs.delete();
    w_beat = 0;
    foreach (wr_pending[c]) wr_pending[c] = 0;
    foreach (latest[c]) latest[c] = mem_get(c);
    foreach (dirty[c]) dirty[c] = 0;
    cmd_active = 0;
    cmd_request = 0;
    cmd_random = 0;
    rd.r_valid = 1'b0;
    wr.b_valid = 1'b0;
    rd.ar_ready = 1'b0;
    wr.aw_ready = 1'b0;
    wr.w_ready = 1'b0;
    lk_sq.req_valid = 1'b0;
    lk_rx.req_valid = 1'b0;
    pin_sq.valid = 1'b0;
    pin_tx.valid = 1'b0;
    pin_rx.valid = 1'b0;
    pin_reseq.valid = 1'b0;
    pin_rel.valid = 1'b0;
    pin_resp.valid = 1'b0;
    fill.sq_dirty = 1'b0;
    fill.snd_dirty = 1'b0;
    fill.rcv_dirty = 1'b0;
    fill.rsp_dirty = 1'b0;
    regs.wr_valid = 1'b0;
    regs.rd_valid = 1'b0;

    // A writeback accepted in the last cycle before reset loses its event
    ev_writeback_at_reset = ev_writeback;
    n_aw_at_reset = n_aw;

    // Offer a lookup in the first cycle after reset
    queue_lookup(1, pool[0], 0, first_id);
    present[1] = lk_queue[1].pop_front();
    presenting[1] = 1;
    present_tag[1] = '0;
    lk_rx.req_valid = 1'b1;
    lk_rx.req_conn = present[1].conn;
    lk_rx.req_long = 1'b0;
    lk_rx.req_tag = '0;
    rst_n = 1'b1;
  endtask

  // Reset in mid-traffic, with a lookup offered in the first cycle after reset
  task automatic test_reset();
    int id;
    $display("-- reset under traffic");
    random_mode = 1;
    wait_cycles(3000);
    random_mode = 0;
    reset_unit(id);
    while (!done.exists(id)) @(negedge clk);
    if (done_status[id] != CTX_HIT) fail("first lookup after reset failed");
    release_pin(int'(done_idx[id]), 0);
    wait_cycles(4);
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    cfg = '0;
    cfg.ctx_base = CTX_BASE;
    for (int p = 0; p < PORTS; p++) presenting[p] = 0;
    for (int e = 0; e < CTX_ENTRIES; e++) begin
      cached_valid[e] = 0;
      held_short[e] = 0;
      held_long[e] = 0;
      gathered[e] = 0;
      use_stamp[e] = 0;
    end
    for (int s = 0; s < GATHER_STAGES; s++) gather_seen[s] = 0;
    lk_sq.req_valid = 1'b0;
    lk_rx.req_valid = 1'b0;
    rd.ar_ready = 1'b0;
    rd.r_valid = 1'b0;
    wr.aw_ready = 1'b0;
    wr.w_ready = 1'b0;
    wr.b_valid = 1'b0;
    pin_sq.valid = 1'b0;
    pin_tx.valid = 1'b0;
    pin_rx.valid = 1'b0;
    pin_reseq.valid = 1'b0;
    pin_rel.valid = 1'b0;
    pin_resp.valid = 1'b0;
    fill.sq_dirty = 1'b0;
    fill.snd_dirty = 1'b0;
    fill.rcv_dirty = 1'b0;
    fill.rsp_dirty = 1'b0;
    regs.wr_valid = 1'b0;
    regs.rd_valid = 1'b0;
    regs.addr = '0;
    regs.wdata = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Directed, with ready always high
    test_fill_and_lru();
    test_dirty_eviction();
    test_long_limit();
    test_all_pinned();
    test_lookup_during_writeback();
    test_join_and_waiters();
    test_slots_full();
    test_bad_records();
    test_invalidate();
    drain();
    check_memory();

    // Random traffic on four sets
    for (int set = 32; set < 36; set++) begin
      for (int k = 0; k < 9; k++) pool.push_back(conn_in(set, k));
    end
    bad_conn[conn_in(33, 9)] = 1;
    err_conn[conn_in(34, 9)] = 1;
    pool.push_back(conn_in(33, 9));
    pool.push_back(conn_in(34, 9));
    ready_pct = 70;
    rd_lat_min = 4;
    rd_lat_max = 80;
    b_lat_min = 4;
    b_lat_max = 120;
    lookup_rate = 40;
    owner_rate = 20;
    release_rate = 25;
    inval_period = 701;
    $display("-- random traffic");
    run_random(40000);
    check_memory();
    if (ev_hit + ev_miss != n_hit + n_invalid + n_error)
      fail("hit and miss events differ from the answers");
    if (ev_writeback != n_aw) fail("EV_CTX_WRITEBACK differs from the writebacks seen");

    test_reset();
    $display("-- random traffic after reset");
    run_random(10000);
    check_memory();

    $display("answers: %0d hit, %0d busy, %0d invalid, %0d error (%0d forced hits)", n_hit, n_busy,
             n_invalid, n_error, n_expect_hit);
    $display("memory: %0d fetches, %0d writebacks, %0d gathers, %0d fills, %0d owner writes", n_ar,
             n_aw, n_gather, n_fill, n_owner_writes);
    $display("invalidates: %0d done, %0d refused; events: %0d hit, %0d miss, %0d writeback",
             n_inval_ok, n_inval_fail, ev_hit, ev_miss, ev_writeback);
    if (ev_writeback - ev_writeback_at_reset != n_aw - n_aw_at_reset)
      fail("EV_CTX_WRITEBACK differs from the writebacks seen");
    if (n_busy == 0 || n_inval_ok == 0 || n_inval_fail == 0 || n_expect_hit == 0)
      fail("random run missed a case");
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
