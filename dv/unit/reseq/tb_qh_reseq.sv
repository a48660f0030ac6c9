// Unit testbench for qh_reseq, checked against its own model of the receive window rules
module tb_qh_reseq;
  import qh_pkg::*;

  localparam int N_SLOTS = 6;
  localparam int N_CONNS = 10;
  localparam int SETTLE = 24;
  localparam int HIST = 32;
  localparam int COUNT_SLACK = 64;
  localparam int TIMER_SLACK = 64;
  localparam int FORCE_SLACK = 48;
  localparam int RECORD_SLACK = 600;
  localparam int DRAIN_LIMIT = 4000;
  localparam int WATCHDOG = 200000;
  localparam int POOL = 64;
  localparam int CLEAR_SETTLE = 16;
  localparam int NAK_SETTLE = 12;
  localparam int POOL_ACCEPT = 0;
  localparam int POOL_REFUSE = 1;
  localparam int POOL_EITHER = 2;
  localparam int MAX_PRINTS = 100000;

  localparam int MODE_EMPTY = 0;
  localparam int MODE_ACTIVE = 1;
  localparam int MODE_DRAIN = 2;
  localparam int MODE_GATHER = 3;

  localparam int EXPECT_NEW = 0;
  localparam int EXPECT_DUP = 1;
  localparam int EXPECT_WINDOW = 2;
  localparam int EXPECT_RETRY = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  qh_cfg_t cfg;
  qh_events_t ev;

  qh_reseq_if chk ();
  qh_placed_if placed ();
  qh_ctx_fill_if fill ();
  qh_ctx_pin_if pin ();
  qh_ackreq_if ackreq ();
  qh_cqe_if cqe ();
  qh_rstart_if rstart ();
  qh_rdone_if rdone ();

  qh_reseq dut (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .chk   (chk),
      .placed(placed),
      .fill  (fill),
      .pin   (pin),
      .ackreq(ackreq),
      .cqe   (cqe),
      .rstart(rstart),
      .rdone (rdone),
      .ev    (ev)
  );

  always #1 clk = ~clk;

  int cycle = 0;
  logic trace = 1'b0;
  int errors = 0;

  // Connection model
  logic [CONN_W-1:0] conn_num[N_CONNS];
  logic [PSN_W-1:0] c_epsn[N_CONNS];
  logic [PSN_W-1:0] c_resp_epsn[N_CONNS];
  logic [WINDOW-1:0] c_rcv[N_CONNS];
  logic [WINDOW-1:0] c_plc[N_CONNS];
  logic [WINDOW-1:0] c_ref[N_CONNS];
  qh_ctx_ro_t c_ro[N_CONNS];
  int c_slot[N_CONNS];
  logic [PSN_W-1:0] rec_psn[N_CONNS][$];
  qh_rcv_record_t rec_val[N_CONNS][$];
  int rec_budget[N_CONNS];
  int rec_seen[N_CONNS];

  // Cache entries under test
  logic [CTX_IDX_W-1:0] slot_idx[N_SLOTS];
  int s_conn[N_SLOTS];
  int s_mode[N_SLOTS];
  int s_open[N_SLOTS];
  logic [PSN_W-1:0] s_hist[N_SLOTS][HIST];
  logic [PSN_W-1:0] s_new_psn[N_SLOTS][$];
  logic s_new_rec[N_SLOTS][$];
  int s_new_time[N_SLOTS][$];
  logic [PSN_W-1:0] s_flight[N_SLOTS][$];
  logic s_placing[N_SLOTS];
  int s_pins[N_SLOTS];
  int s_change[N_SLOTS];
  int s_dirty[N_SLOTS];
  int s_clr[N_SLOTS];
  int s_drain_start[N_SLOTS];
  logic s_reack_sent[N_SLOTS];
  int s_last_evicted[N_SLOTS];
  int s_advance[N_SLOTS];
  int s_fill_edge[N_SLOTS];
  int ack_offer = 0;
  int stale_seen = 0;
  logic [PSN_W-1:0] s_final_epsn[N_SLOTS];
  int s_evict_cycle[N_SLOTS];
  int evicted_seen = 0;
  logic [PSN_W-1:0] evicted_cum;
  int cfg_time = 0;
  logic [15:0] budget_timer = 16'd0;

  // Busy NAKs, expected in the order given
  logic [CONN_W-1:0] b_conn[$];
  logic [NODE_W-1:0] b_node[$];
  logic [CONN_W-1:0] b_peer[$];
  logic [PATH_W-1:0] b_path[$];
  logic [PSN_W-1:0] b_psn[$];
  int b_time[$];
  logic b_rsp[$];
  int busy_seen = 0;
  int retry_seen = 0;
  int lost_seen = 0;
  int mark_only_seen = 0;

  // Record pool model, packets marked with a record and not yet placed or cleared
  int reserved[N_SLOTS];
  int clear_times[$];
  int record_pct = 30;
  int record_limit = 48;
  int chain_pct = 0;

  // Acknowledgment model
  logic [PSN_W-1:0] a_cum[N_SLOTS];
  int a_count_budget[N_SLOTS];
  int a_timer_budget[N_SLOTS];
  int a_force_budget[N_SLOTS];
  int a_force_time[N_SLOTS];
  int a_last[N_SLOTS];
  int a_prev[N_SLOTS];
  int a_seen[N_SLOTS];
  // Cycles of the events that may raise an acknowledgment with nothing new in it
  int a_credit[N_SLOTS][$];
  logic a_last_nak[N_SLOTS];
  qh_nak_e a_last_reason[N_SLOTS];
  logic [PSN_W-1:0] a_last_nak_psn[N_SLOTS];
  int m_budget[N_SLOTS][N_PATHS];
  qh_nak_e n_reason[N_SLOTS][$];
  logic [PSN_W-1:0] n_psn[N_SLOTS][$];
  int n_time[N_SLOTS][$];
  logic n_maybe[N_SLOTS][$];
  // A retry-later NAK that is owed but may wait behind a lower refused PSN whose NAK has gone
  logic n_wait[N_SLOTS][$];
  // NAKs still owed when the entry was gathered, sent after its eviction, and whether each must be
  qh_nak_e e_reason[N_SLOTS][$];
  logic [PSN_W-1:0] e_psn[N_SLOTS][$];
  logic e_firm[N_SLOTS][$];
  // NAKs the design dropped for want of a slot, not yet noted by the bench
  int d_slot[$];
  logic [PSN_W-1:0] d_psn[$];
  int overflow_seen = 0;
  int evicted_naks_seen = 0;
  int waited_naks_seen = 0;
  int m_last[N_SLOTS][N_PATHS];
  int m_pending[N_SLOTS][N_PATHS];

  // Check answers in request order
  int x_slot[$];
  logic [PSN_W-1:0] x_psn[$];
  int x_expect[$];
  logic x_either[$];
  logic x_record[$];
  int x_pool[$];
  int x_lost[$];
  logic [PSN_W-1:0] x_pred[$];
  int last_result = -1;
  logic last_at_epsn = 1'b0;

  // Response sequence, checked by the directed steps on one entry that the model leaves alone
  int rsp_slot = -1;
  int r_ack_count = 0;
  int r_ack_cycle = 0;
  logic [PSN_W-1:0] r_ack_cum;
  logic [PSN_W-1:0] r_ack_resp;
  logic r_ack_rack;
  logic r_ack_nak;
  logic r_ack_nak_rsp;
  qh_nak_e r_ack_reason;
  logic [PSN_W-1:0] r_ack_nak_psn;
  int r_starts[$];
  logic [CTX_IDX_W-1:0] r_rec_idx[$];
  logic [PSN_W-1:0] r_rec_req_psn[$];
  logic [3:0] r_rec_status[$];
  logic r_rec_last[$];
  int r_prog = 0;
  logic [CTX_IDX_W-1:0] r_prog_idx;

  // Gathers waiting for their data
  int g_due[$];
  int g_slot[$];
  logic [PSN_W-1:0] g_epsn[$];
  logic [PSN_W-1:0] g_resp[$];
  logic [WINDOW-1:0] g_rcv[$];
  logic [WINDOW-1:0] g_plc[$];

  // Driver state
  logic chk_hold = 1'b0;
  logic rsp_placed_hold = 1'b0;
  logic placed_hold = 1'b0;
  int placed_slot = 0;
  logic traffic = 1'b0;
  logic ending = 1'b0;
  int reset_at = -1;
  int reset_left = 0;
  int evict_slot = -1;
  int next_evict = 0;
  int ack_ready_pct = 100;
  int stall_permille = 0;
  int stall_left = 0;
  int cqe_ready_pct = 100;

  // Handshake stability
  logic ack_stall = 1'b0;
  logic [127:0] ack_held;
  logic cqe_stall = 1'b0;
  logic [CQ_W+$bits(qh_cqe_t)-1:0] cqe_held;
  logic rst_seen = 1'b0;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= MAX_PRINTS) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  function automatic int slot_of_idx(input logic [CTX_IDX_W-1:0] idx);
    for (int s = 0; s < N_SLOTS; s++) if (slot_idx[s] == idx) return s;
    return -1;
  endfunction

  function automatic int conn_of_num(input logic [CONN_W-1:0] num);
    for (int c = 0; c < N_CONNS; c++) if (conn_num[c] == num) return c;
    return -1;
  endfunction

  function automatic logic [PSN_W-1:0] settled(input int s);
    return s_hist[s][(cycle + HIST - SETTLE) % HIST];
  endfunction

  function automatic int rec_head(input int c);
    int h;
    h = -1;
    for (int i = 0; i < rec_psn[c].size(); i++)
      if (h < 0 || psn_lt(rec_psn[c][i], rec_psn[c][h])) h = i;
    return h;
  endfunction

  function automatic int parked_total();
    int total;
    total = 0;
    for (int c = 0; c < N_CONNS; c++) total += rec_psn[c].size();
    return total;
  endfunction

  function automatic logic marks_pending(input int s);
    for (int p = 0; p < N_PATHS; p++) if (m_pending[s][p] >= 0) return 1'b1;
    return 1'b0;
  endfunction

  // A lower refused PSN with no firm NAK owed may have had its NAK sent, and then a retry-later
  // NAK above it waits
  function automatic logic retry_gated(input int s, input logic [PSN_W-1:0] psn);
    int c;
    logic [PSN_W-1:0] q;
    logic owed;
    c = s_conn[s];
    for (q = c_epsn[c]; q != psn && PSN_W'(q - c_epsn[c]) < PSN_W'(WINDOW); q++) begin
      if (!c_ref[c][q[WINDOW_W-1:0]]) continue;
      owed = 1'b0;
      for (int i = 0; i < n_psn[s].size(); i++) if (n_psn[s][i] == q && !n_maybe[s][i]) owed = 1'b1;
      if (!owed) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic firm_nak_pending(input int s);
    for (int i = 0; i < n_maybe[s].size(); i++) begin
      if (!n_maybe[s][i]) return 1'b1;
      if (n_wait[s][i] && !retry_gated(s, n_psn[s][i])) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic in_flight(input int s, input logic [PSN_W-1:0] psn);
    for (int i = 0; i < s_flight[s].size(); i++) if (s_flight[s][i] == psn) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int reserved_total();
    int total;
    total = 0;
    for (int s = 0; s < N_SLOTS; s++) total += reserved[s];
    return total;
  endfunction

  // Parked records the design may already have released
  function automatic int releasable();
    int total;
    total = 0;
    for (int c = 0; c < N_CONNS; c++)
      for (int i = 0; i < rec_psn[c].size(); i++) if (psn_lt(rec_psn[c][i], c_epsn[c])) total++;
    return total;
  endfunction

  function automatic int recent_clears();
    int total;
    total = 0;
    for (int i = 0; i < clear_times.size(); i++) if (cycle - clear_times[i] < CLEAR_SETTLE) total++;
    return total;
  endfunction

  function automatic int records_in_flight();
    int total;
    total = 0;
    for (int i = 0; i < x_record.size(); i++) if (x_record[i]) total++;
    return total;
  endfunction

  // Every NAK is sent unless its PSN is found new first. A lost NAK for a PSN with a NAK owed
  // adds nothing, and a refusal replaces what is owed for its PSN, or merges with the same
  // refusal when that one may already be on its way.
  function automatic void note_nak(input int s, input qh_nak_e reason, input logic [PSN_W-1:0] psn,
                                   input logic certain, input int at);
    logic maybe;
    logic waits;
    // The design found no slot for it
    for (int i = 0; i < d_slot.size(); i++) begin
      if (d_slot[i] == s && d_psn[i] == psn) begin
        d_slot.delete(i);
        d_psn.delete(i);
        if (trace) $display("%0d nak idx %0d psn %06h dropped", at, slot_idx[s], psn);
        // It still raises an acknowledgment
        a_credit[s].push_back(at);
        return;
      end
    end
    // A refusal that replaces a lost NAK already built is left to the resend that NAK asks for,
    // also when that NAK has just been taken and its ack-sent update has not yet landed
    maybe = !certain;
    if (reason != NAK_LOST && a_last_nak[s] && a_last_reason[s] == NAK_LOST &&
        a_last_nak_psn[s] == psn && at - a_last[s] < 16)
      maybe = 1'b1;
    for (int i = 0; i < n_reason[s].size(); i++) begin
      if (n_psn[s][i] != psn) continue;
      if (reason == NAK_LOST || n_reason[s][i] == reason || n_reason[s][i] == NAK_LOST) maybe = 1'b1;
      if (reason != NAK_LOST && n_reason[s][i] != reason) begin
        n_maybe[s][i] = 1'b1;
        n_wait[s][i]  = 1'b0;
      end
    end
    // A retry-later NAK may wait behind an earlier refusal for a resend that the bench never
    // sends, so it is owed only while nothing gates it, and always at eviction
    waits = !maybe && reason == NAK_RETRY_LATER;
    n_reason[s].push_back(reason);
    n_psn[s].push_back(psn);
    n_time[s].push_back(at);
    n_maybe[s].push_back(maybe || waits);
    n_wait[s].push_back(waits);
    if (trace)
      $display("%0d nak idx %0d reason %0d psn %06h maybe %0d waits %0d", at, slot_idx[s], reason,
               psn, maybe, waits);
    if (maybe || waits) a_credit[s].push_back(at);
    else arm_force(s, at);
  endfunction

  function automatic void design_nak(input int s, input qh_nak_e reason, input logic [PSN_W-1:0] psn,
                                     input logic certain);
    note_nak(s, reason, psn, certain, cycle);
  endfunction

  // A copy of a refused PSN ends the wait of the retry-later NAKs above it. The first of them
  // becomes due and raises an acknowledgment, which may go out without it if its own copy
  // arrives before the acknowledgment is built.
  function automatic void take_refused_copy(input int s, input logic [PSN_W-1:0] psn);
    int c;
    logic gated[$];
    c = s_conn[s];
    for (int i = 0; i < n_wait[s].size(); i++)
      gated.push_back(n_wait[s][i] && retry_gated(s, n_psn[s][i]));
    c_ref[c][psn[WINDOW_W-1:0]] = 1'b0;
    foreach (gated[i]) begin
      if (gated[i] && !retry_gated(s, n_psn[s][i])) begin
        if (trace) $display("%0d wait ends idx %0d psn %06h", cycle, slot_idx[s], n_psn[s][i]);
        a_credit[s].push_back(cycle);
        break;
      end
    end
  endfunction

  // A PSN found new withdraws the NAK owed for it, which may still go out if it was built already
  function automatic void withdraw_nak(input int s, input logic [PSN_W-1:0] psn);
    for (int i = 0; i < n_reason[s].size(); i++) begin
      if (n_psn[s][i] == psn) begin
        n_maybe[s][i] = 1'b1;
        n_wait[s][i]  = 1'b0;
      end
    end
  endfunction

  // Fresh connections, as software writes them
  function automatic void new_connections();
    for (int c = 0; c < N_CONNS; c++) begin
      conn_num[c] = CONN_W'((c % 2 == 1 ? 37 : 5) + 64 * (c + 1));
      if ($urandom % 2 == 0) c_epsn[c] = PSN_W'(24'hFFFFFF - ($urandom % 300));
      else c_epsn[c] = PSN_W'($urandom);
      c_resp_epsn[c] = PSN_W'($urandom);
      c_rcv[c] = '0;
      c_plc[c] = '0;
      c_ref[c] = '0;
      c_ro[c] = '0;
      c_ro[c].valid = 1'b1;
      c_ro[c].sprayed = 1'($urandom);
      c_ro[c].path = PATH_W'($urandom);
      c_ro[c].peer_node = NODE_W'($urandom);
      c_ro[c].peer_conn = CONN_W'($urandom);
      c_ro[c].pd = PD_W'($urandom);
      c_ro[c].rcq = CQ_W'($urandom);
      c_slot[c] = -1;
      rec_psn[c].delete();
      rec_val[c].delete();
      rec_budget[c] = -1;
    end
  endfunction

  function automatic void clear_slot(input int s);
    s_conn[s] = -1;
    s_mode[s] = MODE_EMPTY;
    s_new_psn[s].delete();
    s_new_rec[s].delete();
    s_new_time[s].delete();
    s_flight[s].delete();
    reserved[s] = 0;
    s_placing[s] = 1'b0;
    s_pins[s] = 0;
    s_change[s] = -1;
    s_dirty[s] = -1;
    s_clr[s] = -100;
    s_advance[s] = -1;
    a_count_budget[s] = -1;
    a_timer_budget[s] = -1;
    a_force_budget[s] = -1;
    a_credit[s].delete();
    n_reason[s].delete();
    n_psn[s].delete();
    n_time[s].delete();
    n_maybe[s].delete();
    n_wait[s].delete();
    for (int p = 0; p < N_PATHS; p++) begin
      m_last[s][p] = -1;
      m_pending[s][p] = -1;
      m_budget[s][p] = -1;
    end
  endfunction

  function automatic void model_reset();
    new_connections();
    for (int s = 0; s < N_SLOTS; s++) begin
      clear_slot(s);
      s_last_evicted[s] = -1;
      s_final_epsn[s] = PSN_W'(0);
      s_evict_cycle[s] = 0;
    end
    x_slot.delete();
    x_psn.delete();
    x_expect.delete();
    x_either.delete();
    x_record.delete();
    x_pool.delete();
    x_lost.delete();
    x_pred.delete();
    clear_times.delete();
    b_conn.delete();
    b_node.delete();
    b_peer.delete();
    b_path.delete();
    b_psn.delete();
    b_time.delete();
    b_rsp.delete();
    g_due.delete();
    g_slot.delete();
    g_epsn.delete();
    g_resp.delete();
    g_rcv.delete();
    g_plc.delete();
    chk_hold = 1'b0;
    placed_hold = 1'b0;
    evict_slot = -1;
    ack_stall = 1'b0;
    cqe_stall = 1'b0;
  endfunction

  // One-cycle requests, set after the negedge and taken at the next posedge
  function automatic void clear_pulses();
    fill.fill_valid = 1'b0;
    fill.gather_valid = 1'b0;
    chk.clr_valid = 1'b0;
    chk.reack_valid = 1'b0;
    chk.nak_valid = 1'b0;
    chk.mark_valid = 1'b0;
    chk.busy_nak_valid = 1'b0;
    rdone.close_valid = 1'b0;
    if (!rsp_placed_hold) rstart.placed_valid = 1'b0;
    if (!chk_hold) chk.chk_valid = 1'b0;
    if (!placed_hold) placed.valid = 1'b0;
  endfunction

  function automatic void start_chk(input int s, input logic [PSN_W-1:0] psn,
                                    input logic record = 1'b0, input logic chain_valid = 1'b0,
                                    input int chain = 0);
    chk.chk_valid = 1'b1;
    chk.chk_idx = slot_idx[s];
    chk.chk_psn = psn;
    chk.chk_record = record;
    chk.chk_chain_valid = chain_valid;
    chk.chk_chain = CHAIN_W'(chain);
    chk.chk_rsp_seq = 1'b0;
    chk_hold = 1'b1;
    s_flight[s].push_back(psn);
  endfunction

  function automatic void start_placed(input int s, input logic [PSN_W-1:0] psn,
                                       input logic has_record, input qh_rcv_record_t record);
    placed.valid = 1'b1;
    placed.idx = slot_idx[s];
    placed.psn = psn;
    placed.has_record = has_record;
    placed.record = record;
    placed.rsp_seq = 1'b0;
    placed.hold = 1'b0;
    placed_hold = 1'b1;
    placed_slot = s;
    s_placing[s] = 1'b1;
  endfunction

  function automatic qh_rcv_record_t make_record(input int c);
    qh_rcv_record_t record;
    record = '0;
    record.cq = CQ_W'($urandom);
    record.opcode = CQE_OP_RECV_NOTIFY;
    record.imm = $urandom;
    record.length = 32'($urandom % 4097);
    record.conn = conn_num[c];
    return record;
  endfunction

  function automatic void give_clr(input int s, input int k);
    logic [PSN_W-1:0] psn;
    psn = s_new_psn[s][k];
    chk.clr_record = s_new_rec[s][k];
    if (s_new_rec[s][k]) begin
      reserved[s]--;
      clear_times.push_back(cycle + 1);
    end
    s_new_psn[s].delete(k);
    s_new_rec[s].delete(k);
    s_new_time[s].delete(k);
    chk.clr_valid = 1'b1;
    chk.clr_idx = slot_idx[s];
    chk.clr_psn = psn;
    chk.clr_rsp_seq = 1'b0;
    c_rcv[s_conn[s]][psn[WINDOW_W-1:0]] = 1'b0;
    c_ref[s_conn[s]][psn[WINDOW_W-1:0]] = 1'b1;
    s_change[s] = cycle + 1;
    s_clr[s] = cycle + 1;
  endfunction

  function automatic void arm_force(input int s, input int at);
    a_credit[s].push_back(at);
    if (a_force_budget[s] < 0) begin
      a_force_budget[s] = FORCE_SLACK;
      a_force_time[s] = cycle + 1;
    end
  endfunction

  function automatic void give_reack(input int s);
    chk.reack_valid = 1'b1;
    chk.reack_idx = slot_idx[s];
    if (trace) $display("%0d reack idx %0d", cycle + 1, slot_idx[s]);
    arm_force(s, cycle + 1);
  endfunction

  function automatic void give_nak(input int s, input qh_nak_e reason, input logic [PSN_W-1:0] psn);
    chk.nak_valid = 1'b1;
    chk.nak_idx = slot_idx[s];
    chk.nak_reason = reason;
    chk.nak_psn = psn;
    note_nak(s, reason, psn, !c_rcv[s_conn[s]][psn[WINDOW_W-1:0]], cycle + 1);
  endfunction

  function automatic void give_mark(input int s, input int path);
    chk.mark_valid = 1'b1;
    chk.mark_idx = slot_idx[s];
    chk.mark_path = PATH_W'(path);
    m_last[s][path] = cycle + 1;
    if (trace) $display("%0d mark idx %0d path %0d", cycle + 1, slot_idx[s], path);
    if (m_pending[s][path] < 0) begin
      m_pending[s][path] = cycle + 1;
      m_budget[s][path] = int'(cfg.ack_timer) + 256 + TIMER_SLACK;
    end
  endfunction

  function automatic void give_busy_nak(input logic [PSN_W-1:0] psn);
    chk.busy_nak_valid = 1'b1;
    chk.busy_nak_conn = CONN_W'($urandom);
    chk.busy_nak_peer_node = NODE_W'($urandom);
    chk.busy_nak_peer_conn = CONN_W'($urandom);
    chk.busy_nak_path = PATH_W'($urandom);
    chk.busy_nak_psn = psn;
    chk.busy_nak_rsp = 1'($urandom);
    b_rsp.push_back(chk.busy_nak_rsp);
    b_conn.push_back(chk.busy_nak_conn);
    b_node.push_back(chk.busy_nak_peer_node);
    b_peer.push_back(chk.busy_nak_peer_conn);
    b_path.push_back(chk.busy_nak_path);
    b_psn.push_back(psn);
    b_time.push_back(cycle + 1);
  endfunction

  function automatic void give_fill(input int s, input int c, input logic error = 1'b0);
    qh_ctx_rec_t rec;
    rec = '0;
    rec.ro = c_ro[c];
    rec.snd.next_psn = PSN_W'($urandom);
    rec.snd.una = PSN_W'($urandom);
    rec.snd.error = error;
    rec.rcv.epsn = c_epsn[c];
    rec.rcv.resp_epsn = c_resp_epsn[c];
    rec.win.received = c_rcv[c];
    rec.win.placed = c_plc[c] | c_ref[c];
    fill.fill_valid = 1'b1;
    fill.fill_idx = slot_idx[s];
    fill.fill_conn = conn_num[c];
    if (trace) $display("%0d fill idx %0d conn %04h epsn %06h", cycle + 1, slot_idx[s], conn_num[c], c_epsn[c]);
    fill.fill_rec = rec;
    s_fill_edge[s] = cycle + 1;
    clear_slot(s);
    s_conn[s] = c;
    c_slot[c] = s;
    s_mode[s] = MODE_ACTIVE;
    s_open[s] = cycle + 4;
    for (int h = 0; h < HIST; h++) s_hist[s][h] = c_epsn[c];
    a_cum[s] = c_epsn[c];
    a_last[s] = cycle + 1;
    a_prev[s] = cycle + 1;
  endfunction

  function automatic void give_gather(input int s);
    int c;
    c = s_conn[s];
    fill.gather_valid = 1'b1;
    fill.gather_idx = slot_idx[s];
    if (trace) $display("%0d gather idx %0d", cycle + 1, slot_idx[s]);
    g_due.push_back(cycle + 1 + CTX_GATHER_LAT);
    g_slot.push_back(s);
    g_epsn.push_back(c_epsn[c]);
    g_resp.push_back(c_resp_epsn[c]);
    g_rcv.push_back(c_rcv[c]);
    g_plc.push_back(c_plc[c] | c_ref[c]);
    s_mode[s] = MODE_GATHER;
  endfunction

  // Model side of the handshakes
  function automatic void take_chk();
    int s;
    int c;
    logic [PSN_W-1:0] psn;
    logic [PSN_W-1:0] distance;
    logic [PSN_W-1:0] settled_distance;
    int expect_result;
    logic either;
    int pool;
    int lost;
    logic [PSN_W-1:0] pred;
    s = slot_of_idx(chk.chk_idx);
    psn = chk.chk_psn;
    if (s < 0 || s_conn[s] < 0) begin
      fail($sformatf("bench sent chk on unknown idx %0d", chk.chk_idx));
      return;
    end
    if (s == rsp_slot) begin
      x_slot.push_back(s);
      x_psn.push_back(psn);
      x_expect.push_back(-1);
      x_either.push_back(1'b0);
      x_record.push_back(chk.chk_record);
      x_pool.push_back(POOL_ACCEPT);
      x_lost.push_back(0);
      x_pred.push_back('0);
      return;
    end
    c = s_conn[s];
    distance = psn - c_epsn[c];
    settled_distance = psn - settled(s);
    either = 1'b0;
    if (psn_lt(psn, c_epsn[c])) expect_result = EXPECT_DUP;
    else if (distance >= PSN_W'(WINDOW)) expect_result = EXPECT_WINDOW;
    else begin
      expect_result = c_rcv[c][psn[WINDOW_W-1:0]] ? EXPECT_DUP : EXPECT_NEW;
      // The design may still see the older cumulative point here, so WINDOW is also correct
      if (!psn_lt(psn, settled(s)) && settled_distance >= PSN_W'(WINDOW)) either = 1'b1;
    end

    // The design counts records parked and record packets marked, and keeps the last place for
    // the packet at the cumulative point
    pool = POOL_ACCEPT;
    if (chk.chk_record && expect_result == EXPECT_NEW) begin
      int high;
      int low;
      logic at_cum_certain;
      logic at_cum_possible;
      high = parked_total() + reserved_total() + recent_clears() + records_in_flight();
      low = parked_total() + reserved_total() - releasable();
      at_cum_certain = (psn == c_epsn[c]) && (settled(s) == c_epsn[c]);
      at_cum_possible = !psn_lt(psn, settled(s)) && !psn_lt(c_epsn[c], psn);
      if (high < POOL - 1 || (high < POOL && at_cum_certain)) pool = POOL_ACCEPT;
      else if (low >= POOL || (low >= POOL - 1 && !at_cum_possible)) pool = POOL_REFUSE;
      else pool = POOL_EITHER;
    end

    // Chain predecessor, lost unless received, refused or below the cumulative point
    pred = psn - PSN_W'(int'($signed(chk.chk_chain)));
    lost = 0;
    if (chk.chk_chain_valid && pred != psn && !psn_lt(pred, c_epsn[c])) begin
      if (PSN_W'(pred - c_epsn[c]) >= PSN_W'(WINDOW) ||
          !(c_rcv[c][pred[WINDOW_W-1:0]] || c_ref[c][pred[WINDOW_W-1:0]]))
        lost = 1;
      if (in_flight(s, pred)) lost = 2;
    end

    if (expect_result == EXPECT_NEW && !either && pool == POOL_ACCEPT) begin
      c_rcv[c][psn[WINDOW_W-1:0]] = 1'b1;
      take_refused_copy(s, psn);
      s_change[s] = cycle;
    end
    x_slot.push_back(s);
    x_psn.push_back(psn);
    x_expect.push_back(expect_result);
    x_either.push_back(either);
    x_record.push_back(chk.chk_record);
    x_pool.push_back(pool);
    x_lost.push_back(lost);
    x_pred.push_back(pred);
  endfunction

  function automatic void take_chk_resp();
    int s;
    int c;
    logic [PSN_W-1:0] psn;
    int expect_result;
    logic either;
    logic record;
    int pool;
    int lost;
    logic [PSN_W-1:0] pred;
    int seen;
    logic allowed;
    if (x_slot.size() == 0) begin
      fail("chk answer with no request outstanding");
      return;
    end
    s = x_slot.pop_front();
    psn = x_psn.pop_front();
    expect_result = x_expect.pop_front();
    either = x_either.pop_front();
    record = x_record.pop_front();
    pool = x_pool.pop_front();
    lost = x_lost.pop_front();
    pred = x_pred.pop_front();
    c = s_conn[s];
    seen = int'(chk.chk_resp_result);
    last_result = seen;
    last_at_epsn = chk.chk_resp_at_epsn;
    for (int i = 0; i < s_flight[s].size(); i++)
      if (s_flight[s][i] == psn) begin
        s_flight[s].delete(i);
        break;
      end
    if (expect_result < 0) return;

    // A packet that would be new may also be refused for the pool
    allowed = (seen == expect_result);
    if (either && seen == EXPECT_WINDOW) allowed = 1'b1;
    if (expect_result == EXPECT_NEW && pool == POOL_REFUSE && seen == EXPECT_NEW) allowed = 1'b0;
    if (expect_result == EXPECT_NEW && pool != POOL_ACCEPT && seen == EXPECT_RETRY) allowed = 1'b1;
    if (!allowed) begin
      if (expect_result == EXPECT_NEW && pool == POOL_REFUSE) expect_result = EXPECT_RETRY;
      fail($sformatf("chk idx %0d psn %06h (epsn %06h, record %0d, pool %0d): expected %0d, seen %0d",
                     slot_idx[s], psn, c_epsn[c], record, pool, expect_result, seen));
      return;
    end

    if (seen == EXPECT_NEW) begin
      if (either || pool != POOL_ACCEPT) begin
        c_rcv[c][psn[WINDOW_W-1:0]] = 1'b1;
        take_refused_copy(s, psn);
        s_change[s] = cycle;
      end
      s_new_psn[s].push_back(psn);
      s_new_rec[s].push_back(record);
      s_new_time[s].push_back(cycle + 2 + int'($urandom % 24));
      if (record) reserved[s]++;
      withdraw_nak(s, psn);
      if (lost != 0) begin
        design_nak(s, NAK_LOST, pred, lost == 1);
        lost_seen++;
      end
    end else if (seen == EXPECT_RETRY) begin
      c_ref[c][psn[WINDOW_W-1:0]] = 1'b1;
      s_change[s] = cycle;
      design_nak(s, NAK_RETRY_LATER, psn, 1'b1);
      retry_seen++;
    end
  endfunction

  function automatic void take_overflow();
    int s;
    int k;
    logic [PSN_W-1:0] psn;
    s = slot_of_idx(dut.u_apply.s1_idx);
    psn = (dut.u_apply.s1_op == qh_reseq_pkg::STEP_CHECK && dut.u_apply.s1_result == CHK_NEW) ?
        dut.u_apply.s1_pred : dut.u_apply.s1_psn;
    overflow_seen++;
    if (s < 0) begin
      fail($sformatf("NAK overflow on idx %0d never filled", dut.u_apply.s1_idx));
      return;
    end
    // A check's NAK is noted from its answer, which comes after this stage, so an older NAK for
    // the same PSN must not be taken for it. Other NAKs were noted when they were given.
    k = -1;
    if (dut.u_apply.s1_op != qh_reseq_pkg::STEP_CHECK)
      for (int i = 0; i < n_psn[s].size(); i++) if (n_psn[s][i] == psn) k = i;
    if (trace) $display("%0d nak overflow idx %0d psn %06h noted %0d", cycle, slot_idx[s], psn, k);
    if (k >= 0) begin
      n_reason[s].delete(k);
      n_psn[s].delete(k);
      n_time[s].delete(k);
      n_maybe[s].delete(k);
      n_wait[s].delete(k);
    end else begin
      d_slot.push_back(s);
      d_psn.push_back(psn);
    end
  endfunction

  function automatic void take_placed();
    int s;
    int c;
    logic [WINDOW_W-1:0] bit_index;
    s = placed_slot;
    c = s_conn[s];
    bit_index = placed.psn[WINDOW_W-1:0];
    placed_hold = 1'b0;
    s_placing[s] = 1'b0;
    if (s == rsp_slot) begin
      s_pins[s]++;
      return;
    end
    if (!c_rcv[c][bit_index] || c_plc[c][bit_index]) fail("bench placed a PSN it does not hold");
    c_plc[c][bit_index] = 1'b1;
    if (placed.has_record) begin
      rec_psn[c].push_back(placed.psn);
      rec_val[c].push_back(placed.record);
      reserved[s]--;
    end
    if (c_plc[c][c_epsn[c][WINDOW_W-1:0]]) s_advance[s] = cycle;
    while (c_plc[c][c_epsn[c][WINDOW_W-1:0]]) begin
      c_rcv[c][c_epsn[c][WINDOW_W-1:0]] = 1'b0;
      c_plc[c][c_epsn[c][WINDOW_W-1:0]] = 1'b0;
      c_epsn[c] = c_epsn[c] + 1'b1;
    end
    s_pins[s]++;
    s_change[s] = cycle;
    if (trace)
      $display("%0d placed idx %0d psn %06h record %0d epsn %06h", cycle, slot_idx[s], placed.psn,
               placed.has_record, c_epsn[c]);
  endfunction

  function automatic logic take_credit(input int s);
    foreach (a_credit[s][i]) begin
      if (a_credit[s][i] < ack_offer) begin
        a_credit[s].delete(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void take_ack();
    int s;
    int c;
    int k;
    logic same;
    logic mark_cause;
    logic nak_cause;

    // Busy NAKs carry the header fields they were given and a cumulative PSN the sender ignores
    if (b_conn.size() > 0 && ackreq.nak && ackreq.nak_reason == NAK_RETRY_LATER &&
        ackreq.conn == b_conn[0] && ackreq.nak_psn == b_psn[0]) begin
      if (ackreq.peer_node != b_node[0] || ackreq.peer_conn != b_peer[0] || ackreq.sprayed ||
          ackreq.path != b_path[0] || ackreq.marks != '0 ||
          ackreq.cum_psn != (b_psn[0] ^ PSN_W'(24'h800000)) || ackreq.rack ||
          ackreq.nak_rsp != b_rsp[0])
        fail($sformatf("busy NAK for conn %04h psn %06h carries wrong fields", ackreq.conn,
                       ackreq.nak_psn));
      void'(b_conn.pop_front());
      void'(b_node.pop_front());
      void'(b_peer.pop_front());
      void'(b_path.pop_front());
      void'(b_psn.pop_front());
      void'(b_time.pop_front());
      void'(b_rsp.pop_front());
      busy_seen++;
      return;
    end

    s = -1;
    for (int i = 0; i < N_SLOTS; i++)
      if (s_conn[i] >= 0 && conn_num[s_conn[i]] == ackreq.conn) s = i;
    // An acknowledgment read before the fill of the entry's next connection arrived reports the
    // connection that left. It was offered at most two cycles after the fill.
    if (s < 0) begin
      // A connection may have left two entries, and only its latest eviction still owes
      int latest;
      latest = -1;
      for (int i = 0; i < N_SLOTS; i++) begin
        c = s_last_evicted[i];
        if (c >= 0 && conn_num[c] == ackreq.conn &&
            (s_conn[i] < 0 || ack_offer <= s_fill_edge[i] + 2 || ackreq.cum_psn == s_final_epsn[i]) &&
            (latest < 0 || s_evict_cycle[i] > s_evict_cycle[latest]))
          latest = i;
      end
      for (int i = 0; i < N_SLOTS; i++) begin
        c = s_last_evicted[i];
        // The last acknowledgment of a gathered entry reports the state the gather returned and
        // may come after the refill
        if (i == latest) begin
          if (ackreq.peer_node != c_ro[c].peer_node || ackreq.peer_conn != c_ro[c].peer_conn ||
              !ackreq.rack || ackreq.resp_epsn != c_resp_epsn[c])
            fail($sformatf("acknowledgment for evicted conn %04h carries wrong peer fields",
                           ackreq.conn));
          if (trace) $display("%0d stale ack conn %04h offered %0d", cycle, ackreq.conn, ack_offer);
          if (ackreq.nak) begin
            k = -1;
            for (int j = 0; j < e_psn[i].size(); j++)
              if (k < 0 && e_psn[i][j] == ackreq.nak_psn && e_reason[i][j] == ackreq.nak_reason) k = j;
            if (k < 0) begin
              fail($sformatf("NAK reason %0d psn %06h of evicted conn %04h was never given",
                             ackreq.nak_reason, ackreq.nak_psn, ackreq.conn));
            end else begin
              e_psn[i].delete(k);
              e_reason[i].delete(k);
              e_firm[i].delete(k);
              evicted_naks_seen++;
            end
          end
          stale_seen++;
          evicted_seen++;
          evicted_cum = ackreq.cum_psn;
          return;
        end
      end
      fail($sformatf("acknowledgment for conn %04h, which is not cached (offered at %0d)",
                     ackreq.conn, ack_offer));
      return;
    end
    c = s_conn[s];
    if (s == rsp_slot) begin
      if (trace)
        $display("%0d rsp ack conn %04h cum %06h resp %06h rack %0d nak %0d %0d %06h rsp %0d", cycle,
                 ackreq.conn, ackreq.cum_psn, ackreq.resp_epsn, ackreq.rack, ackreq.nak,
                 ackreq.nak_reason, ackreq.nak_psn, ackreq.nak_rsp);
      r_ack_count++;
      r_ack_cycle = cycle;
      r_ack_cum = ackreq.cum_psn;
      r_ack_resp = ackreq.resp_epsn;
      r_ack_rack = ackreq.rack;
      r_ack_nak = ackreq.nak;
      r_ack_nak_rsp = ackreq.nak_rsp;
      r_ack_reason = ackreq.nak_reason;
      r_ack_nak_psn = ackreq.nak_psn;
      return;
    end
    // Every acknowledgment built from an entry carries its response point
    if (!ackreq.rack || ackreq.resp_epsn != c_resp_epsn[c] || ackreq.nak_rsp)
      fail($sformatf("acknowledgment for conn %04h: rack %0d resp_epsn %06h nak_rsp %0d, expected 1 %06h 0",
                     ackreq.conn, ackreq.rack, ackreq.resp_epsn, ackreq.nak_rsp, c_resp_epsn[c]));
    if (trace)
      $display("%0d ack conn %04h cum %06h nak %0d %0d %06h marks %b (model epsn %06h, last cum %06h)",
               cycle, ackreq.conn, ackreq.cum_psn, ackreq.nak, ackreq.nak_reason, ackreq.nak_psn,
               ackreq.marks, c_epsn[c], a_cum[s]);
    if (ackreq.peer_node != c_ro[c].peer_node || ackreq.peer_conn != c_ro[c].peer_conn ||
        ackreq.sprayed != c_ro[c].sprayed || ackreq.path != c_ro[c].path)
      fail($sformatf("acknowledgment for conn %04h carries wrong peer or path fields", ackreq.conn));
    if (psn_lt(c_epsn[c], ackreq.cum_psn))
      fail($sformatf("acknowledgment for conn %04h reports cum %06h beyond epsn %06h", ackreq.conn,
                     ackreq.cum_psn, c_epsn[c]));
    if (psn_lt(ackreq.cum_psn, a_cum[s]))
      fail($sformatf("acknowledgment for conn %04h moves cum back from %06h to %06h", ackreq.conn,
                     a_cum[s], ackreq.cum_psn));
    same = ackreq.cum_psn == a_cum[s];

    // NAK contents
    nak_cause = 1'b0;
    if (ackreq.nak) begin
      k = -1;
      for (int i = 0; i < n_reason[s].size(); i++)
        if (k < 0 && (!n_maybe[s][i] || n_wait[s][i]) && n_reason[s][i] == ackreq.nak_reason &&
            n_psn[s][i] == ackreq.nak_psn)
          k = i;
      for (int i = 0; i < n_reason[s].size(); i++)
        if (k < 0 && n_reason[s][i] == ackreq.nak_reason && n_psn[s][i] == ackreq.nak_psn) k = i;
      if (k < 0) begin
        fail($sformatf("NAK reason %0d psn %06h on conn %04h was never given",
                       ackreq.nak_reason, ackreq.nak_psn, ackreq.conn));
      end else begin
        nak_cause = 1'b1;
        if (n_wait[s][k]) waited_naks_seen++;
        n_reason[s].delete(k);
        n_psn[s].delete(k);
        n_time[s].delete(k);
        n_maybe[s].delete(k);
        n_wait[s].delete(k);
        for (int i = n_reason[s].size() - 1; i >= 0; i--)
          if (n_maybe[s][i] && n_reason[s][i] == ackreq.nak_reason && n_psn[s][i] == ackreq.nak_psn)
          begin
            n_reason[s].delete(i);
            n_psn[s].delete(i);
            n_time[s].delete(i);
            n_maybe[s].delete(i);
            n_wait[s].delete(i);
          end
      end
    end

    // Congestion marks
    mark_cause = 1'b0;
    for (int p = 0; p < N_PATHS; p++) begin
      if (ackreq.marks[p]) begin
        if (m_last[s][p] < 0 || m_last[s][p] <= a_prev[s])
          fail($sformatf("acknowledgment for conn %04h reports a mark on path %0d never given",
                         ackreq.conn, p));
        if (m_pending[s][p] >= 0) mark_cause = 1'b1;
        if (m_pending[s][p] >= 0 && m_pending[s][p] < cycle) begin
          m_pending[s][p] = -1;
          m_budget[s][p] = -1;
        end
      end else if (m_pending[s][p] >= 0 && m_pending[s][p] < a_last[s]) begin
        fail($sformatf("mark on path %0d of conn %04h given at %0d missing from acknowledgment",
                       p, ackreq.conn, m_pending[s][p]));
        m_pending[s][p] = -1;
        m_budget[s][p] = -1;
      end
    end

    // Cause
    // A mark explains the acknowledgment first, so that a reack raised after the read keeps its
    // credit for the acknowledgment it raises. A credit of the cycle the acknowledgment was
    // offered in, or later, was raised after the read and stays for a later one.
    if (same) begin
      if (mark_cause) mark_only_seen++;
      else if (!take_credit(s) && !nak_cause)
        fail($sformatf("acknowledgment for conn %04h without new progress, reack, NAK or mark",
                       ackreq.conn));
    end
    if (a_force_budget[s] >= 0 && cycle > a_force_time[s]) a_force_budget[s] = -1;

    a_cum[s] = ackreq.cum_psn;
    a_prev[s] = a_last[s];
    a_last[s] = cycle;
    a_last_nak[s] = ackreq.nak;
    a_last_reason[s] = ackreq.nak_reason;
    a_last_nak_psn[s] = ackreq.nak_psn;
    a_seen[s]++;
  endfunction

  function automatic void take_cqe();
    int c;
    int h;
    qh_rcv_record_t record;
    c = conn_of_num(cqe.cqe.conn);
    if (c < 0) begin
      fail($sformatf("completion for unknown conn %04h", cqe.cqe.conn));
      return;
    end
    h = rec_head(c);
    if (h < 0) begin
      fail($sformatf("completion for conn %04h with no record parked", cqe.cqe.conn));
      return;
    end
    record = rec_val[c][h];
    if (!psn_lt(rec_psn[c][h], c_epsn[c]))
      fail($sformatf("record of conn %04h psn %06h released before epsn %06h passed it",
                     cqe.cqe.conn, rec_psn[c][h], c_epsn[c]));
    if (cqe.cq != record.cq || cqe.cqe.opcode != record.opcode || cqe.cqe.imm != record.imm ||
        cqe.cqe.length != record.length || cqe.cqe.status != 8'd0 || cqe.cqe.wr_id != 64'd0 ||
        cqe.cqe.wqe_index != '0)
      fail($sformatf("record of conn %04h psn %06h: expected cq %0d imm %08h len %0d, seen cq %0d imm %08h len %0d status %0d",
                     cqe.cqe.conn, rec_psn[c][h], record.cq, record.imm, record.length, cqe.cq,
                     cqe.cqe.imm, cqe.cqe.length, cqe.cqe.status));
    rec_psn[c].delete(h);
    rec_val[c].delete(h);
    rec_budget[c] = -1;
    rec_seen[c]++;
  endfunction

  function automatic void check_gather();
    int s;
    int c;
    s = g_slot.pop_front();
    void'(g_due.pop_front());
    c = s_conn[s];
    if (fill.gather_rcv.resp_epsn != g_resp[0])
      fail($sformatf("gather idx %0d: resp_epsn expected %06h, seen %06h", slot_idx[s], g_resp[0],
                     fill.gather_rcv.resp_epsn));
    if (fill.gather_rcv.epsn != g_epsn[0])
      fail($sformatf("gather idx %0d: epsn expected %06h, seen %06h", slot_idx[s], g_epsn[0],
                     fill.gather_rcv.epsn));
    if (fill.gather_win.received != g_rcv[0])
      fail($sformatf("gather idx %0d: received bitmap expected %h, seen %h", slot_idx[s], g_rcv[0],
                     fill.gather_win.received));
    if (fill.gather_win.placed != g_plc[0])
      fail($sformatf("gather idx %0d: placed bitmap expected %h, seen %h", slot_idx[s], g_plc[0],
                     fill.gather_win.placed));
    void'(g_epsn.pop_front());
    void'(g_resp.pop_front());
    void'(g_rcv.pop_front());
    void'(g_plc.pop_front());
    for (int i = 0; i < e_firm[s].size(); i++)
      if (e_firm[s][i])
        fail($sformatf("NAK reason %0d psn %06h owed by evicted conn %04h never sent", e_reason[s][i],
                       e_psn[s][i], conn_num[s_last_evicted[s]]));
    e_reason[s] = n_reason[s];
    e_psn[s] = n_psn[s];
    e_firm[s].delete();
    for (int i = 0; i < n_maybe[s].size(); i++) e_firm[s].push_back(!n_maybe[s][i] || n_wait[s][i]);
    c_slot[c] = -1;
    s_last_evicted[s] = c;
    s_final_epsn[s] = c_epsn[c];
    s_evict_cycle[s] = cycle;
    s_conn[s] = -1;
    s_mode[s] = MODE_EMPTY;
  endfunction

  // Timed obligations, counted in cycles in which the consumer was ready
  function automatic void tick_budgets();
    int c;
    logic [PSN_W-1:0] distance;
    int h;

    // A new ACK_TIMER applies to timers already running, so a longer one extends their budgets.
    // A shorter one leaves them, because the design then fires sooner.
    if (cfg.ack_timer != budget_timer) begin
      if (cfg.ack_timer > budget_timer) begin
        for (int s = 0; s < N_SLOTS; s++) begin
          if (a_timer_budget[s] > 0) a_timer_budget[s] += int'(cfg.ack_timer - budget_timer);
          for (int p = 0; p < N_PATHS; p++)
            if (m_budget[s][p] > 0) m_budget[s][p] += int'(cfg.ack_timer - budget_timer);
        end
      end
      budget_timer = cfg.ack_timer;
    end

    for (int s = 0; s < N_SLOTS; s++) begin
      if (s_conn[s] < 0 || s == rsp_slot) continue;
      c = s_conn[s];
      s_hist[s][cycle%HIST] = c_epsn[c];
      distance = c_epsn[c] - a_cum[s];

      // A new count setting applies from the next advance
      if (cfg.ack_count != 0 && distance >= PSN_W'(cfg.ack_count) && s_advance[s] > cfg_time) begin
        if (a_count_budget[s] < 0) a_count_budget[s] = COUNT_SLACK;
        else if (ackreq.ready) a_count_budget[s]--;
        if (a_count_budget[s] == 0) begin
          fail($sformatf("conn %04h: %0d PSNs passed since cum %06h and no acknowledgment",
                         conn_num[c], distance, a_cum[s]));
          a_count_budget[s] = -1;
        end
      end else a_count_budget[s] = -1;

      if (distance != 0) begin
        if (a_timer_budget[s] < 0) a_timer_budget[s] = int'(cfg.ack_timer) + 256 + TIMER_SLACK;
        else if (ackreq.ready) a_timer_budget[s]--;
        if (a_timer_budget[s] == 0) begin
          fail($sformatf("conn %04h: epsn %06h unacknowledged past the timer (last cum %06h)",
                         conn_num[c], c_epsn[c], a_cum[s]));
          a_timer_budget[s] = -1;
        end
      end else a_timer_budget[s] = -1;

      for (int p = 0; p < N_PATHS; p++) begin
        if (m_budget[s][p] > 0 && ackreq.ready) begin
          m_budget[s][p]--;
          if (m_budget[s][p] == 0) begin
            fail($sformatf("conn %04h: mark on path %0d given at %0d never sent", conn_num[c], p,
                           m_pending[s][p]));
            m_budget[s][p] = -1;
          end
        end
      end

      // The acknowledgments of evicted entries go first, one for each NAK they owe
      if (a_force_budget[s] > 0 && ackreq.ready && !dut.u_ack.final_q_valid &&
          !dut.u_ack.final_more_valid) begin
        a_force_budget[s]--;
        if (a_force_budget[s] == 0) begin
          fail($sformatf("conn %04h: no acknowledgment after reack or NAK at %0d", conn_num[c],
                         a_force_time[s]));
          a_force_budget[s] = -1;
        end
      end
    end

    if (b_time.size() > 0 && cycle - b_time[0] > 4000)
      fail($sformatf("busy NAK psn %06h given at %0d never sent", b_psn[0], b_time[0]));
    while (clear_times.size() > 0 && cycle - clear_times[0] >= CLEAR_SETTLE)
      void'(clear_times.pop_front());

    for (c = 0; c < N_CONNS; c++) begin
      h = rec_head(c);
      if (h >= 0 && psn_lt(rec_psn[c][h], c_epsn[c])) begin
        if (rec_budget[c] < 0) rec_budget[c] = RECORD_SLACK;
        else if (cqe.ready) rec_budget[c]--;
        if (rec_budget[c] == 0) begin
          fail($sformatf("record of conn %04h psn %06h not released after epsn %06h passed it",
                         conn_num[c], rec_psn[c][h], c_epsn[c]));
          rec_budget[c] = -1;
        end
      end else rec_budget[c] = -1;
    end
  endfunction

  // Monitor
  always @(posedge clk) begin
    int s;
    cycle = cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
    if (!rst_n) begin
      if (rst_seen && (ackreq.valid || cqe.valid || chk.chk_resp_valid || pin.valid))
        fail("output valid during reset");
      rst_seen = 1'b1;
    end else begin
      rst_seen = 1'b0;

      // Requests first, then the answers that may come in the same cycle
      if (chk.chk_valid && chk.chk_ready) begin
        take_chk();
        chk_hold = 1'b0;
      end
      if (placed.valid && placed.ready) take_placed();
      if (chk.chk_resp_valid) take_chk_resp();

      // A NAK that finds every owed slot taken is dropped and counted, as the specification allows
      if (dut.u_apply.u_owed.s1_overflow) take_overflow();

      if (pin.valid) begin
        s = slot_of_idx(pin.idx);
        if (pin.acquire || pin.is_long) fail("pin change other than a short release");
        if (s < 0 || s_pins[s] <= 0)
          fail($sformatf("pin release on idx %0d without a placed report", pin.idx));
        else s_pins[s]--;
      end

      if (fill.rcv_dirty) begin
        s = slot_of_idx(fill.rcv_dirty_idx);
        if (s < 0) fail($sformatf("rcv_dirty on idx %0d never filled", fill.rcv_dirty_idx));
        else s_dirty[s] = cycle;
      end

      if (ack_stall && (!ackreq.valid || ack_held != 128'({ackreq.conn, ackreq.peer_node,
          ackreq.peer_conn, ackreq.sprayed, ackreq.path, ackreq.cum_psn, ackreq.nak,
          ackreq.nak_reason, ackreq.nak_psn, ackreq.marks})))
        fail("ackreq dropped or changed while stalled");
      if (ackreq.valid && !ack_stall) ack_offer = cycle;
      ack_stall = ackreq.valid && !ackreq.ready;
      ack_held = 128'({ackreq.conn, ackreq.peer_node, ackreq.peer_conn, ackreq.sprayed, ackreq.path,
                       ackreq.cum_psn, ackreq.nak, ackreq.nak_reason, ackreq.nak_psn,
                       ackreq.marks});
      if (ackreq.valid && ackreq.ready) take_ack();

      if (cqe_stall && (!cqe.valid || cqe_held != {cqe.cq, cqe.cqe}))
        fail("cqe dropped or changed while stalled");
      cqe_stall = cqe.valid && !cqe.ready;
      cqe_held = {cqe.cq, cqe.cqe};
      if (cqe.valid && cqe.ready) take_cqe();

      if (g_due.size() > 0 && g_due[0] == cycle) check_gather();

      if (rstart.placed_valid && rstart.placed_ready) rsp_placed_hold = 1'b0;
      if (rstart.start_valid && rstart.start_ready) begin
        if (trace) $display("%0d start entry %0d", cycle, rstart.start_entry);
        r_starts.push_back(int'(rstart.start_entry));
      end
      if (rdone.rec_valid && rdone.rec_ready) begin
        if (trace)
          $display("%0d answer idx %0d req %06h status %0d last %0d", cycle, rdone.rec_idx,
                   rdone.rec_req_psn, rdone.rec_status, rdone.rec_last);
        r_rec_idx.push_back(rdone.rec_idx);
        r_rec_req_psn.push_back(rdone.rec_req_psn);
        r_rec_status.push_back(rdone.rec_status);
        r_rec_last.push_back(rdone.rec_last);
      end
      if (rdone.prog_valid) begin
        r_prog++;
        r_prog_idx = rdone.prog_idx;
      end

      tick_budgets();
    end
  end

  // Random stimulus, one call per negedge
  function automatic int pick_slot(input int mode);
    int candidates[$];
    for (int s = 0; s < N_SLOTS; s++)
      if (s_mode[s] == mode && cycle >= s_open[s]) candidates.push_back(s);
    if (candidates.size() == 0) return -1;
    return candidates[$urandom%candidates.size()];
  endfunction

  function automatic void random_chk();
    int s;
    int c;
    int roll;
    int span;
    int offset;
    logic [PSN_W-1:0] psn;
    logic [PSN_W-1:0] epsn;
    logic record;
    logic chain_valid;
    int chain;
    s = pick_slot(MODE_ACTIVE);
    if (s < 0 || cycle - s_clr[s] < 8) return;
    c = s_conn[s];
    epsn = c_epsn[c];
    span = int'(PSN_W'(settled(s) + PSN_W'(WINDOW) - epsn));
    roll = int'($urandom % 100);
    if (roll < 65 && span > 0 && span <= WINDOW) begin
      offset = int'($urandom % 100);
      if (offset < 55) offset = int'($urandom % 6);
      else if (offset < 85) offset = int'($urandom % 48);
      else offset = int'($urandom % WINDOW);
      psn = epsn + PSN_W'(offset % span);
    end else if (roll < 75) psn = epsn - PSN_W'(1 + $urandom % 300);
    else if (roll < 85) begin
      if ($urandom % 4 == 0) psn = epsn + PSN_W'(24'h800000 - 2 + $urandom % 4);
      else psn = epsn + PSN_W'(WINDOW + $urandom % 2000);
    end else begin
      offset = int'($urandom % WINDOW);
      psn = epsn + PSN_W'(offset);
      for (int i = 0; i < WINDOW; i++) begin
        psn = epsn + PSN_W'((offset + i) % WINDOW);
        if (c_rcv[c][psn[WINDOW_W-1:0]]) break;
      end
      if (PSN_W'(psn - epsn) >= PSN_W'(span)) psn = epsn - 1'b1;
    end
    if (in_flight(s, psn)) return;
    record = int'($urandom % 100) < record_pct && parked_total() + reserved_total() < record_limit;
    chain_valid = int'($urandom % 100) < chain_pct;
    if ($urandom % 5 == 0) chain = -(1 + int'($urandom % 6));
    else chain = 1 + int'($urandom % 12);
    start_chk(s, psn, record, chain_valid, chain);
  endfunction

  function automatic void random_placed(input int drain_bias);
    int s;
    int k;
    int ready_entries[$];
    int candidates[$];
    for (int i = 0; i < N_SLOTS; i++)
      if ((s_mode[i] == MODE_ACTIVE || s_mode[i] == MODE_DRAIN) && s_new_psn[i].size() > 0)
        candidates.push_back(i);
    if (candidates.size() == 0 || int'($urandom % 100) >= drain_bias) return;
    s = candidates[$urandom%candidates.size()];
    for (int i = 0; i < s_new_psn[s].size(); i++)
      if (s_new_time[s][i] <= cycle) ready_entries.push_back(i);
    if (ready_entries.size() == 0) return;
    k = ready_entries[$urandom%ready_entries.size()];
    if (s_mode[s] == MODE_ACTIVE && $urandom % 100 < 6 && !in_flight(s, s_new_psn[s][k])) begin
      give_clr(s, k);
      return;
    end
    start_placed(s, s_new_psn[s][k], s_new_rec[s][k], make_record(s_conn[s]));
    s_new_psn[s].delete(k);
    s_new_rec[s].delete(k);
    s_new_time[s].delete(k);
  endfunction

  function automatic logic drained(input int s);
    int c;
    int h;
    c = s_conn[s];
    h = rec_head(c);
    if (s_flight[s].size() != 0 || s_new_psn[s].size() != 0 || s_placing[s]) return 1'b0;
    if (s_pins[s] != 0 || settled(s) != c_epsn[c]) return 1'b0;
    if (s_change[s] >= 0 && (s_dirty[s] <= s_change[s] || cycle - s_dirty[s] < 4)) return 1'b0;
    if (h >= 0 && psn_lt(rec_psn[c][h], c_epsn[c])) return 1'b0;
    if (firm_nak_pending(s) || a_force_budget[s] >= 0) return 1'b0;
    return 1'b1;
  endfunction

  // The bench follows one eviction per entry, so an entry is gathered again only once the
  // acknowledgments of its last eviction have left. This matters when the final drain starts
  // just after a refill.
  function automatic logic eviction_queued(input int s);
    return cycle - s_evict_cycle[s] < 16 || dut.u_ack.final_q_valid || dut.u_ack.final_more_valid ||
        (dut.u_ack.build_valid && dut.u_ack.build_direct && !dut.u_ack.build_busy);
  endfunction

  function automatic void run_entries();
    int c;
    int free_conns[$];
    logic gathered;
    gathered = 1'b0;
    for (int s = 0; s < N_SLOTS; s++) begin
      if (s == rsp_slot) continue;
      case (s_mode[s])
        MODE_ACTIVE:
        if (ending || (evict_slot < 0 && traffic && cycle >= next_evict && s == pick_slot(MODE_ACTIVE)))
        begin
          s_mode[s] = MODE_DRAIN;
          s_drain_start[s] = cycle;
          s_reack_sent[s] = 1'b0;
          if (!ending) evict_slot = s;
        end
        MODE_DRAIN: begin
          if (cycle - s_drain_start[s] > DRAIN_LIMIT) begin
            fail($sformatf("idx %0d did not drain (pins %0d, changed %0d, dirty %0d, cum %06h, epsn %06h, flight %0d, new %0d, naks %0d, force %0d, marks %0d)",
                           slot_idx[s], s_pins[s], s_change[s], s_dirty[s], a_cum[s],
                           c_epsn[s_conn[s]], s_flight[s].size(), s_new_psn[s].size(),
                           n_reason[s].size(), a_force_budget[s], marks_pending(s)));
            if (trace) $display("placed hold %0d valid %0d ready %0d idx %0d psn %06h, chk hold %0d ready %0d", placed_hold, placed.valid, placed.ready, placed.idx, placed.psn, chk_hold, chk.chk_ready);
            s_drain_start[s] = cycle;
          end
          if (drained(s) && !gathered && !eviction_queued(s)) begin
            if (a_cum[s] == c_epsn[s_conn[s]] && !marks_pending(s)) begin
              give_gather(s);
              gathered = 1'b1;
            end else if (!s_reack_sent[s] && !chk.reack_valid) begin
              give_reack(s);
              s_reack_sent[s] = 1'b1;
            end
          end
        end
        MODE_EMPTY:
        if (!ending && rst_n && !fill.fill_valid) begin
          free_conns.delete();
          for (c = (s < 3 ? 0 : 1); c < N_CONNS; c += 2)
            if (c_slot[c] < 0 && c != s_last_evicted[s]) free_conns.push_back(c);
          if (free_conns.size() == 0 && s_last_evicted[s] >= 0) free_conns.push_back(s_last_evicted[s]);
          if (free_conns.size() > 0) begin
            give_fill(s, free_conns[$urandom%free_conns.size()]);
            if (evict_slot == s) begin
              evict_slot = -1;
              next_evict = cycle + 600 + int'($urandom % 1200);
            end
          end
        end
        default: ;
      endcase
    end
  endfunction

  function automatic void drive();
    int s;
    logic [PSN_W-1:0] psn;
    clear_pulses();

    if (stall_left > 0) begin
      stall_left--;
      ackreq.ready = 1'b0;
    end else begin
      if (int'($urandom % 1000) < stall_permille) stall_left = 40 + int'($urandom % 200);
      ackreq.ready = int'($urandom % 100) < ack_ready_pct;
    end
    cqe.ready = int'($urandom % 100) < cqe_ready_pct;

    // Reset in mid-traffic
    if (cycle == reset_at) begin
      rst_n = 1'b0;
      reset_left = 6;
      model_reset();
      chk.chk_valid = 1'b0;
      placed.valid = 1'b0;
      return;
    end
    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) rst_n = 1'b1;
      return;
    end
    if (!rst_n) return;

    run_entries();
    if (traffic && !chk_hold && $urandom % 100 < 60) random_chk();
    if (!placed_hold) random_placed(ending ? 90 : 55);

    s = pick_slot(MODE_ACTIVE);
    // One request per side port and cycle. A NAK is given only while no check of its entry is
    // in flight, so that the order of NAKs is known.
    if (s >= 0 && traffic) begin
      if ($urandom % 1000 < 8) begin
        if (!chk.reack_valid) give_reack(s);
      end else if ($urandom % 1000 < 5) begin
        psn = c_epsn[s_conn[s]] + PSN_W'($urandom % 64);
        if ((n_reason[s].size() == 0 || $urandom % 4 == 0) && s_flight[s].size() == 0 &&
            !(chk.chk_valid && chk.chk_idx == slot_idx[s]) && !c_rcv[s_conn[s]][psn[WINDOW_W-1:0]])
          give_nak(s, ($urandom % 2 == 0) ? NAK_RETRY_LATER : NAK_ACCESS, psn);
      end else if ($urandom % 1000 < 20) give_mark(s, int'($urandom % N_PATHS));
    end
    if (traffic && chk.busy_nak_room && $urandom % 1000 < 3) give_busy_nak(PSN_W'($urandom));
  endfunction

  // Directed steps
  task automatic step();
    @(negedge clk);
    clear_pulses();
  endtask

  task automatic wait_chk();
    do step(); while (chk_hold);
  endtask

  task automatic wait_placed();
    do step(); while (placed_hold);
  endtask

  task automatic wait_new(input int s, input int count);
    int limit;
    limit = 200;
    while (s_new_psn[s].size() < count && limit > 0) begin
      step();
      limit--;
    end
    if (limit == 0) fail("directed: chk answers missing");
  endtask

  task automatic wait_ack(input int s, input int seen, input int limit);
    while (a_seen[s] == seen && limit > 0) begin
      step();
      limit--;
    end
  endtask

  task automatic place_from_new(input int s, input logic [PSN_W-1:0] psn);
    logic has_record;
    has_record = 1'b0;
    for (int i = 0; i < s_new_psn[s].size(); i++)
      if (s_new_psn[s][i] == psn) begin
        has_record = s_new_rec[s][i];
        s_new_psn[s].delete(i);
        s_new_rec[s].delete(i);
        s_new_time[s].delete(i);
        break;
      end
    start_placed(s, psn, has_record, make_record(s_conn[s]));
    wait_placed();
  endtask

  task automatic check_one(input int s, input logic [PSN_W-1:0] psn, input logic record,
                           input logic chain_valid, input int chain, input int expect_result);
    int limit;
    start_chk(s, psn, record, chain_valid, chain);
    wait_chk();
    limit = 50;
    while (x_slot.size() != 0 && limit > 0) begin
      step();
      limit--;
    end
    if (last_result != expect_result)
      fail($sformatf("directed: psn %06h answered %0d, expected %0d", psn, last_result,
                     expect_result));
  endtask

  task automatic expect_nak(input int s, input int seen, input qh_nak_e reason,
                            input logic [PSN_W-1:0] psn, input string what);
    wait_ack(s, seen, 100);
    if (a_seen[s] == seen || !a_last_nak[s] || a_last_reason[s] != reason || a_last_nak_psn[s] != psn)
      fail($sformatf("directed %s: no NAK reason %0d psn %06h", what, reason, psn));
    repeat (NAK_SETTLE) step();
  endtask

  task automatic directed();
    int s;
    int c;
    int seen;
    int start;
    int records;
    logic [PSN_W-1:0] epsn;
    s = 0;
    c = s_conn[s];
    ackreq.ready = 1'b1;
    cqe.ready = 1'b1;

    // Timer alone
    cfg.ack_count = 8'd200;
    cfg.ack_timer = 16'd300;
    step();
    epsn = c_epsn[c];
    for (int k = 0; k < 3; k++) begin
      start_chk(s, epsn + PSN_W'(k));
      wait_chk();
    end
    wait_new(s, 3);
    seen = a_seen[s];
    place_from_new(s, epsn);
    start = cycle;
    place_from_new(s, epsn + 1);
    place_from_new(s, epsn + 2);
    wait_ack(s, seen, 1000);
    if (a_seen[s] == seen) fail("directed timer: no acknowledgment");
    else if (a_last[s] < start + 300 - 8 || a_last[s] > start + 300 + 256 + 40)
      fail($sformatf("directed timer: acknowledgment %0d cycles after the first advance (timer 300)",
                     a_last[s] - start));
    else if (a_cum[s] != PSN_W'(epsn + 3)) fail("directed timer: wrong cumulative PSN");

    // Count, placed in reverse order
    cfg.ack_count = 8'd4;
    cfg.ack_timer = 16'd5000;
    epsn = c_epsn[c];
    for (int k = 0; k < 4; k++) begin
      start_chk(s, epsn + PSN_W'(k));
      wait_chk();
    end
    wait_new(s, 4);
    seen = a_seen[s];
    for (int k = 3; k >= 0; k--) place_from_new(s, epsn + PSN_W'(k));
    start = cycle;
    wait_ack(s, seen, 200);
    if (a_seen[s] == seen || a_last[s] - start > COUNT_SLACK)
      fail("directed count: acknowledgment late or missing");
    else if (a_cum[s] != PSN_W'(epsn + 4)) fail("directed count: wrong cumulative PSN");

    // Reack and NAK
    seen = a_seen[s];
    give_reack(s);
    start = cycle + 1;
    wait_ack(s, seen, 100);
    if (a_seen[s] == seen || a_last[s] - start > 32) fail("directed reack: acknowledgment missing");
    repeat (4) step();
    seen = a_seen[s];
    give_nak(s, NAK_ACCESS, c_epsn[c] + 10);
    wait_ack(s, seen, 100);
    if (a_seen[s] == seen || !a_last_nak[s]) fail("directed NAK: no acknowledgment with NAK");

    // Records released in PSN order once the hole is filled
    epsn = c_epsn[c];
    for (int k = 0; k < 3; k++) begin
      start_chk(s, epsn + PSN_W'(k), k != 0);
      wait_chk();
    end
    wait_new(s, 3);
    records = rec_seen[c];
    place_from_new(s, epsn + 2);
    place_from_new(s, epsn + 1);
    repeat (60) step();
    if (rec_seen[c] != records) fail("directed records: released before the hole was placed");
    place_from_new(s, epsn);
    repeat (200) step();
    if (rec_seen[c] != records + 2) fail("directed records: not released after the hole was placed");
    repeat (50) step();

    // A missing chain predecessor is NAKed as lost. A received one, one below the cumulative
    // point and the packet itself are not.
    cfg.ack_count = 8'd200;
    cfg.ack_timer = 16'd5000;
    repeat (20) step();
    epsn = c_epsn[c];
    seen = a_seen[s];
    check_one(s, epsn + 2, 1'b0, 1'b1, 1, EXPECT_NEW);
    expect_nak(s, seen, NAK_LOST, epsn + 1, "chain");
    seen = a_seen[s];
    check_one(s, epsn + 3, 1'b0, 1'b1, 1, EXPECT_NEW);
    check_one(s, epsn + 1, 1'b0, 1'b1, 5, EXPECT_NEW);
    check_one(s, epsn + 5, 1'b0, 1'b1, 0, EXPECT_NEW);
    check_one(s, epsn + 2, 1'b0, 1'b1, 1, EXPECT_DUP);
    repeat (40) step();
    if (a_seen[s] != seen) fail("directed chain: acknowledgment without a lost predecessor");

    // A resend is chained backwards
    check_one(s, epsn + 4, 1'b0, 1'b1, -3, EXPECT_NEW);
    expect_nak(s, seen, NAK_LOST, epsn + 7, "backward chain");

    // A second loss while the first NAK waits follows it
    seen = a_seen[s];
    ackreq.ready = 1'b0;
    check_one(s, epsn + 9, 1'b0, 1'b1, 1, EXPECT_NEW);
    check_one(s, epsn + 11, 1'b0, 1'b1, 1, EXPECT_NEW);
    ackreq.ready = 1'b1;
    for (int k = 0; k < 2; k++) begin
      wait_ack(s, seen, 100);
      if (a_seen[s] == seen || !a_last_nak[s] || a_last_reason[s] != NAK_LOST ||
          a_last_nak_psn[s] != epsn + PSN_W'(8 + 2 * k))
        fail($sformatf("directed two losses: no NAK for psn %06h", epsn + PSN_W'(8 + 2 * k)));
      seen = a_seen[s];
    end
    repeat (NAK_SETTLE) step();
    seen = a_seen[s];
    repeat (60) step();
    if (a_seen[s] != seen) fail("directed chain: a NAK was sent twice");
    for (int k = 0; k < 12; k++)
      if (!c_rcv[c][WINDOW_W'(epsn + PSN_W'(k))])
        check_one(s, epsn + PSN_W'(k), 1'b0, 1'b0, 0, EXPECT_NEW);
    for (int k = 0; k < 12; k++) place_from_new(s, epsn + PSN_W'(k));
    repeat (50) step();

    // A cleared PSN stays refused: its chained successor NAKs nothing and its resend is new
    epsn = c_epsn[c];
    seen = a_seen[s];
    check_one(s, epsn, 1'b0, 1'b0, 0, EXPECT_NEW);
    check_one(s, epsn + 1, 1'b0, 1'b0, 0, EXPECT_NEW);
    for (int k = 0; k < s_new_psn[s].size(); k++)
      if (s_new_psn[s][k] == PSN_W'(epsn + 1)) begin
        give_clr(s, k);
        break;
      end
    step();
    repeat (10) step();
    check_one(s, epsn + 2, 1'b0, 1'b1, 1, EXPECT_NEW);
    check_one(s, epsn + 3, 1'b0, 1'b1, 2, EXPECT_NEW);
    place_from_new(s, epsn);
    place_from_new(s, epsn + 2);
    place_from_new(s, epsn + 3);
    repeat (40) step();
    if (a_seen[s] != seen) fail("directed refused: a refused predecessor was NAKed");
    check_one(s, epsn + 1, 1'b0, 1'b1, 3, EXPECT_NEW);
    place_from_new(s, epsn + 1);
    repeat (50) step();

    // With the records held back, out-of-order record packets are taken until one place is left,
    // and that place still goes to the packet at the cumulative point
    cqe.ready = 1'b0;
    epsn = c_epsn[c];
    records = rec_seen[c];
    for (int k = 1; k < POOL; k++) check_one(s, epsn + PSN_W'(k), 1'b1, 1'b0, 0, EXPECT_NEW);
    seen = a_seen[s];
    check_one(s, epsn + PSN_W'(POOL), 1'b1, 1'b0, 0, EXPECT_RETRY);
    expect_nak(s, seen, NAK_RETRY_LATER, epsn + PSN_W'(POOL), "pool");
    check_one(s, epsn + PSN_W'(POOL + 1), 1'b0, 1'b0, 0, EXPECT_NEW);
    check_one(s, epsn, 1'b1, 1'b0, 0, EXPECT_NEW);
    check_one(s, epsn + PSN_W'(POOL + 2), 1'b1, 1'b0, 0, EXPECT_RETRY);
    for (int k = POOL - 1; k >= 0; k--) place_from_new(s, epsn + PSN_W'(k));
    repeat (100) step();
    if (rec_seen[c] != records) fail("directed pool: records released while the CQ was stalled");
    cqe.ready = 1'b1;
    repeat (400) step();
    if (rec_seen[c] != records + POOL) fail("directed pool: parked records not all released");
    check_one(s, epsn + PSN_W'(POOL), 1'b1, 1'b0, 0, EXPECT_NEW);
    place_from_new(s, epsn + PSN_W'(POOL));
    place_from_new(s, epsn + PSN_W'(POOL + 1));
    repeat (100) step();

    // A mark with no progress to carry it goes out on the timer
    cfg.ack_timer = 16'd300;
    repeat (700) step();
    seen = a_seen[s];
    give_mark(s, 2);
    start = cycle + 1;
    wait_ack(s, seen, 1000);
    if (a_seen[s] == seen) fail("directed mark: never sent");
    else if (a_last[s] < start + 300 - 8 || a_last[s] > start + 300 + 256 + 40)
      fail($sformatf("directed mark: sent %0d cycles after the mark (timer 300)", a_last[s] - start));

    // Progress that arrives while an acknowledgment waits in qh_tx is timed from the take
    cfg.ack_count = 8'd200;
    repeat (700) step();
    epsn = c_epsn[c];
    start_chk(s, epsn);
    wait_chk();
    wait_new(s, 1);
    ackreq.ready = 1'b0;
    give_reack(s);
    for (int k = 0; k < 20 && !ackreq.valid; k++) step();
    place_from_new(s, epsn);
    repeat (700) step();
    seen = a_seen[s];
    ackreq.ready = 1'b1;
    wait_ack(s, seen, 100);
    start = a_last[s];
    seen = a_seen[s];
    wait_ack(s, seen, 1000);
    if (a_seen[s] == seen) fail("directed held timer: progress never acknowledged");
    else if (a_last[s] < start + 300 - 8 || a_last[s] > start + 300 + 256 + 40)
      fail($sformatf("directed held timer: acknowledgment %0d cycles after the take (timer 300)",
                     a_last[s] - start));
    else if (a_cum[s] != PSN_W'(epsn + 1)) fail("directed held timer: wrong cumulative PSN");

    // Busy NAKs go out as given
    seen = busy_seen;
    give_busy_nak(24'h123456);
    step();
    give_busy_nak(24'hFFFFFF);
    repeat (40) step();
    if (busy_seen != seen + 2) fail("directed busy NAK: not sent");
    repeat (50) step();

    // A mark on a path that the acknowledgment in flight already reports, taken in the cycle
    // that acknowledgment is sent, still goes out in the next one
    ackreq.ready = 1'b0;
    give_mark(s, 3);
    step();
    give_reack(s);
    for (int k = 0; k < 20 && !ackreq.valid; k++) step();
    repeat (4) step();
    ackreq.ready = 1'b1;
    give_mark(s, 3);
    step();
    seen = a_seen[s];
    wait_ack(s, seen, 1000);
    if (a_seen[s] == seen) fail("directed late mark: the second mark was never sent");
    repeat (50) step();

    // Refill while an acknowledgment of the leaving connection is held and another one is due.
    // The fill lands at each cycle around the point where the builder frees up, and nothing of
    // the leaving connection may be read once the fill has arrived.
    seen = stale_seen;
    for (int d = 0; d < 10; d++) begin
      int next;
      ackreq.ready = 1'b0;
      give_reack(s);
      repeat (8) step();
      give_reack(s);
      repeat (6) step();
      give_gather(s);
      repeat (5) step();
      next = -1;
      for (int k = 0; k < N_CONNS; k += 2) if (c_slot[k] < 0 && k != s_last_evicted[s]) next = k;
      ackreq.ready = 1'b1;
      repeat (d) step();
      give_fill(s, next);
      repeat (40) step();
    end
    if (stale_seen < seen + 10) fail("directed refill: held acknowledgments of the leaving connection lost");
    repeat (50) step();

    // Eviction while an acknowledgment waits for its timer: it leaves before the refill
    cfg.ack_count = 8'd200;
    cfg.ack_timer = 16'd5000;
    c = s_conn[s];
    epsn = c_epsn[c];
    check_one(s, epsn, 1'b0, 1'b0, 0, EXPECT_NEW);
    place_from_new(s, epsn);
    repeat (20) step();
    if (a_cum[s] != epsn) fail("directed eviction: acknowledged before the timer");
    seen = evicted_seen;
    give_gather(s);
    repeat (60) step();
    if (evicted_seen == seen || evicted_cum != PSN_W'(epsn + 1))
      fail("directed eviction: the acknowledgment due was not sent");
    begin
      int next;
      next = -1;
      for (int k = 0; k < N_CONNS; k += 2) if (c_slot[k] < 0 && k != s_last_evicted[s]) next = k;
      give_fill(s, next);
    end
    repeat (50) step();
  endtask

  // Response sequence steps on the entry rsp_slot
  task automatic rsp_check(input logic [PSN_W-1:0] psn, input logic rsp, input logic record,
                           input logic chain_valid, input int chain, input int expect_result,
                           input logic expect_at_epsn, input string what);
    int limit;
    start_chk(rsp_slot, psn, record, chain_valid, chain);
    chk.chk_rsp_seq = rsp;
    wait_chk();
    limit = 50;
    while (x_slot.size() != 0 && limit > 0) begin
      step();
      limit--;
    end
    if (last_result != expect_result || last_at_epsn != expect_at_epsn)
      fail($sformatf("directed %s: psn %06h answered %0d at_epsn %0d, expected %0d at_epsn %0d",
                     what, psn, last_result, last_at_epsn, expect_result, expect_at_epsn));

    // A refused request keeps its refused mark until it is taken again
    if (!rsp && last_result == EXPECT_RETRY) c_ref[s_conn[rsp_slot]][psn[WINDOW_W-1:0]] = 1'b1;
    if (!rsp && last_result == EXPECT_NEW) c_ref[s_conn[rsp_slot]][psn[WINDOW_W-1:0]] = 1'b0;
  endtask

  task automatic rsp_place(input logic [PSN_W-1:0] psn, input logic rsp, input logic has_record,
                           input qh_rcv_record_t record, input logic hold);
    start_placed(rsp_slot, psn, has_record, record);
    placed.rsp_seq = rsp;
    placed.hold = hold;
    wait_placed();
  endtask

  task automatic rsp_clear(input logic [PSN_W-1:0] psn, input logic rsp, input logic record);
    chk.clr_valid = 1'b1;
    chk.clr_idx = slot_idx[rsp_slot];
    chk.clr_psn = psn;
    chk.clr_record = record;
    chk.clr_rsp_seq = rsp;
    if (!rsp) c_ref[s_conn[rsp_slot]][psn[WINDOW_W-1:0]] = 1'b1;
    step();
  endtask

  task automatic atomic_placed(input logic [PSN_W-1:0] psn);
    rstart.placed_valid = 1'b1;
    rstart.placed_idx = slot_idx[rsp_slot];
    rstart.placed_psn = psn;
    rsp_placed_hold = 1'b1;
    do step(); while (rsp_placed_hold);
  endtask

  task automatic rsp_reack(output logic [PSN_W-1:0] cum);
    int seen;
    seen = r_ack_count;
    chk.reack_valid = 1'b1;
    chk.reack_idx = slot_idx[rsp_slot];
    step();
    wait_rsp_ack(seen, 100);
    if (r_ack_count == seen) fail("directed: no acknowledgment after a reack");
    cum = r_ack_cum;
  endtask

  task automatic wait_rsp_ack(input int seen, input int limit);
    while (r_ack_count == seen && limit > 0) begin
      step();
      limit--;
    end
  endtask

  function automatic qh_rcv_record_t rsp_record(input logic [PSN_W-1:0] req_psn, input int status,
                                                input logic last);
    qh_rcv_record_t record;
    record = '0;
    record.kind = REC_RESP;
    record.opcode = 8'h08;
    record.imm = {4'd0, 4'(status), req_psn};
    record.rsp_last = last;
    record.conn = conn_num[s_conn[rsp_slot]];
    return record;
  endfunction

  function automatic qh_rcv_record_t start_record(input int entry);
    qh_rcv_record_t record;
    record = '0;
    record.kind = REC_START;
    record.rsp_entry = RSP_ENTRY_W'(entry);
    record.opcode = 8'h02;
    record.conn = conn_num[s_conn[rsp_slot]];
    return record;
  endfunction

  task automatic directed_rsp();
    int s;
    int c;
    int seen;
    int starts;
    int prog;
    int limit;
    logic [PSN_W-1:0] epsn;
    logic [PSN_W-1:0] resp;
    logic [PSN_W-1:0] req;
    logic [PSN_W-1:0] cum;
    qh_rcv_record_t none;
    s = 5;
    rsp_slot = s;
    c = s_conn[s];
    none = '0;
    ackreq.ready = 1'b1;
    cqe.ready = 1'b1;
    cfg.ack_count = 8'd200;
    cfg.ack_timer = 16'd5000;
    repeat (20) step();
    epsn = c_epsn[c];
    resp = c_resp_epsn[c];
    req = epsn - 3;

    // Window of 32 response PSNs from resp_epsn, apart from the request window
    rsp_check(resp, 1'b1, 1'b1, 1'b0, 0, EXPECT_NEW, 1'b1, "response at resp_epsn");
    rsp_check(resp, 1'b1, 1'b1, 1'b0, 0, EXPECT_DUP, 1'b1, "response received twice");
    rsp_check(resp + 31, 1'b1, 1'b1, 1'b0, 0, EXPECT_NEW, 1'b0, "last response in the window");
    rsp_check(resp + 32, 1'b1, 1'b1, 1'b0, 0, EXPECT_WINDOW, 1'b0, "response past the window");
    rsp_check(resp - 1, 1'b1, 1'b1, 1'b0, 0, EXPECT_DUP, 1'b0, "response before resp_epsn");
    rsp_check(epsn + 40, 1'b0, 1'b0, 1'b0, 0, EXPECT_NEW, 1'b0, "request beside the responses");
    rsp_clear(epsn + 40, 1'b0, 1'b0);
    rsp_clear(resp + 31, 1'b1, 1'b1);
    repeat (4) step();
    rsp_check(resp + 31, 1'b1, 1'b1, 1'b0, 0, EXPECT_NEW, 1'b0, "response after its clear");
    rsp_clear(resp + 31, 1'b1, 1'b1);
    repeat (4) step();

    // A lost response predecessor is NAKed with nak_rsp
    seen = r_ack_count;
    rsp_check(resp + 5, 1'b1, 1'b1, 1'b1, 1, EXPECT_NEW, 1'b0, "response with a lost predecessor");
    wait_rsp_ack(seen, 100);
    if (r_ack_count == seen || !r_ack_nak || r_ack_reason != NAK_LOST || r_ack_nak_psn != PSN_W'(resp + 4) ||
        !r_ack_nak_rsp || !r_ack_rack || r_ack_resp != resp || r_ack_cum != epsn)
      fail($sformatf("directed response chain: ack nak %0d reason %0d psn %06h nak_rsp %0d rack %0d resp %06h cum %06h",
                     r_ack_nak, r_ack_reason, r_ack_nak_psn, r_ack_nak_rsp, r_ack_rack, r_ack_resp,
                     r_ack_cum));
    repeat (NAK_SETTLE) step();

    // Response records go to qh_rel in PSN order once resp_epsn passes them, and passing the last
    // packet makes an acknowledgment due at once and keeps a pin until it is taken
    for (int k = 1; k < 5; k++)
      rsp_check(resp + PSN_W'(k), 1'b1, 1'b1, 1'b0, 0, EXPECT_NEW, 1'b0, "response packet");
    ackreq.ready = 1'b0;
    seen = r_ack_count;
    prog = r_prog;
    rsp_place(resp + 5, 1'b1, 1'b1, rsp_record(req, 0, 1'b1), 1'b0);
    rsp_place(resp + 2, 1'b1, 1'b1, rsp_record(req, 1, 1'b0), 1'b0);
    rsp_place(resp + 4, 1'b1, 1'b0, none, 1'b0);
    rsp_place(resp + 3, 1'b1, 1'b0, none, 1'b0);
    rsp_place(resp + 1, 1'b1, 1'b0, none, 1'b0);
    repeat (40) step();
    if (r_rec_idx.size() != 0 || r_prog != prog)
      fail("directed response records: released before resp_epsn passed them");
    rsp_place(resp, 1'b1, 1'b0, none, 1'b0);
    repeat (40) step();
    if (r_rec_idx.size() != 2) fail($sformatf("directed response records: %0d released, expected 2",
                                              r_rec_idx.size()));
    else if (r_rec_idx[0] != slot_idx[s] || r_rec_req_psn[0] != req || r_rec_status[0] != 4'd1 ||
             r_rec_last[0] || r_rec_idx[1] != slot_idx[s] || r_rec_req_psn[1] != req ||
             r_rec_status[1] != 4'd0 || !r_rec_last[1])
      fail("directed response records: wrong order or fields");
    r_rec_idx.delete();
    r_rec_req_psn.delete();
    r_rec_status.delete();
    r_rec_last.delete();
    if (r_prog == prog || r_prog_idx != slot_idx[s]) fail("directed response progress: not reported");
    if (s_pins[s] != 1)
      fail($sformatf("directed response due: %0d pins held while the acknowledgment waits, expected 1",
                     s_pins[s]));
    resp = resp + 6;
    ackreq.ready = 1'b1;
    limit = 60;
    while (!(r_ack_count != seen && r_ack_resp == resp) && limit > 0) begin
      step();
      limit--;
    end
    if (limit == 0) fail("directed response due: no acknowledgment with the new resp_epsn");
    else if (!r_ack_rack || r_ack_nak) fail("directed response due: wrong acknowledgment fields");
    repeat (20) step();
    if (s_pins[s] != 0) fail("directed response due: pin kept after the acknowledgment");

    // The response count is min(ACK_COUNT, 16): 15 PSNs wait, the 16th makes the acknowledgment due
    repeat (40) step();
    seen = r_ack_count;
    for (int k = 0; k < 15; k++)
      rsp_check(resp + PSN_W'(k), 1'b1, 1'b1, 1'b0, 0, EXPECT_NEW, k == 0, "counted response");
    for (int k = 14; k >= 0; k--) rsp_place(resp + PSN_W'(k), 1'b1, 1'b0, none, 1'b0);
    repeat (100) step();
    if (r_ack_count != seen) fail("directed response count: acknowledged before 16 PSNs");
    rsp_check(resp + 15, 1'b1, 1'b1, 1'b0, 0, EXPECT_NEW, 1'b1, "16th counted response");
    rsp_place(resp + 15, 1'b1, 1'b0, none, 1'b0);
    wait_rsp_ack(seen, 60);
    if (r_ack_count == seen || r_ack_resp != PSN_W'(resp + 16))
      fail("directed response count: no acknowledgment after 16 PSNs");
    resp = resp + 16;

    // Every response packet counts as a record packet and gives the count back when placed
    // without a record, so far more than the pool's 64 pass without a refusal
    for (int k = 0; k < 40; k++) begin
      rsp_check(resp + 1, 1'b1, 1'b1, 1'b0, 0, EXPECT_NEW, 1'b0, "response beyond the pool");
      rsp_check(resp, 1'b1, 1'b1, 1'b0, 0, EXPECT_NEW, 1'b1, "response beyond the pool");
      rsp_place(resp + 1, 1'b1, 1'b0, none, 1'b0);
      rsp_place(resp, 1'b1, 1'b0, none, 1'b0);
      resp = resp + 2;
    end
    repeat (40) step();

    // The record limit holds response packets too. With 63 records counted a response is refused
    // and NAKed with nak_rsp, and the last place goes to the response at resp_epsn.
    for (int k = 1; k <= 40; k++)
      rsp_check(epsn + PSN_W'(k), 1'b0, 1'b1, 1'b0, 0, EXPECT_NEW, 1'b0, "request holding a record");
    for (int k = 1; k <= 23; k++)
      rsp_check(resp + PSN_W'(k), 1'b1, 1'b1, 1'b0, 0, EXPECT_NEW, 1'b0, "response holding a record");
    seen = r_ack_count;
    rsp_check(resp + 24, 1'b1, 1'b1, 1'b0, 0, EXPECT_RETRY, 1'b0, "response refused for the pool");
    wait_rsp_ack(seen, 100);
    if (r_ack_count == seen || !r_ack_nak || r_ack_reason != NAK_RETRY_LATER ||
        r_ack_nak_psn != PSN_W'(resp + 24) || !r_ack_nak_rsp || !r_ack_rack)
      fail($sformatf("directed response pool: ack nak %0d reason %0d psn %06h nak_rsp %0d rack %0d",
                     r_ack_nak, r_ack_reason, r_ack_nak_psn, r_ack_nak_rsp, r_ack_rack));
    repeat (NAK_SETTLE) step();
    rsp_check(resp, 1'b1, 1'b1, 1'b0, 0, EXPECT_NEW, 1'b1, "response at resp_epsn with one place left");
    rsp_check(epsn, 1'b0, 1'b1, 1'b0, 0, EXPECT_RETRY, 1'b1, "request with the pool full");
    repeat (NAK_SETTLE + 40) step();
    for (int k = 1; k <= 40; k++) begin
      rsp_clear(epsn + PSN_W'(k), 1'b0, 1'b1);
      step();
    end
    for (int k = 0; k <= 23; k++) begin
      rsp_clear(resp + PSN_W'(k), 1'b1, 1'b1);
      step();
    end
    repeat (20) step();
    rsp_check(resp + 24, 1'b1, 1'b1, 1'b0, 0, EXPECT_NEW, 1'b0, "response after the pool emptied");
    rsp_clear(resp + 24, 1'b1, 1'b1);
    repeat (20) step();

    // A read's start record waits until every earlier PSN is placed
    starts = r_starts.size();
    rsp_check(epsn + 1, 1'b0, 1'b1, 1'b0, 0, EXPECT_NEW, 1'b0, "read request");
    rsp_place(epsn + 1, 1'b0, 1'b1, start_record(7), 1'b0);
    repeat (40) step();
    if (r_starts.size() != starts) fail("directed start: released before the earlier PSN was placed");
    rsp_check(epsn, 1'b0, 1'b0, 1'b0, 0, EXPECT_NEW, 1'b1, "write ahead of the read");
    rsp_place(epsn, 1'b0, 1'b0, none, 1'b0);
    epsn = epsn + 2;
    repeat (40) step();
    if (r_starts.size() != starts + 1 || r_starts[starts] != 7)
      fail("directed start: read start record not released");

    // An atomic held at epsn starts as it is parked and is placed by its own report
    starts = r_starts.size();
    rsp_check(epsn, 1'b0, 1'b1, 1'b0, 0, EXPECT_NEW, 1'b1, "atomic request");
    rsp_place(epsn, 1'b0, 1'b1, start_record(9), 1'b1);
    repeat (40) step();
    if (r_starts.size() != starts + 1 || r_starts[starts] != 9)
      fail("directed start: held start record at epsn not released");
    rsp_reack(cum);
    if (cum != epsn) fail($sformatf("directed start: held PSN placed, cum %06h epsn %06h", cum, epsn));
    atomic_placed(epsn);
    epsn = epsn + 1;
    repeat (20) step();
    rsp_reack(cum);
    if (cum != epsn) fail($sformatf("directed start: atomic report did not place, cum %06h", cum));

    // Two atomics reported out of order start in PSN order
    starts = r_starts.size();
    rsp_check(epsn + 1, 1'b0, 1'b1, 1'b0, 0, EXPECT_NEW, 1'b0, "second atomic");
    rsp_place(epsn + 1, 1'b0, 1'b1, start_record(11), 1'b1);
    rsp_check(epsn, 1'b0, 1'b1, 1'b0, 0, EXPECT_NEW, 1'b1, "first atomic");
    rsp_place(epsn, 1'b0, 1'b1, start_record(12), 1'b1);
    repeat (40) step();
    if (r_starts.size() != starts + 1 || r_starts[starts] != 12)
      fail("directed start: first atomic not started alone");
    atomic_placed(epsn);
    repeat (40) step();
    if (r_starts.size() != starts + 2 || r_starts[starts+1] != 11)
      fail("directed start: second atomic not started once the first was placed");
    atomic_placed(epsn + 1);
    epsn = epsn + 2;
    repeat (20) step();
    rsp_reack(cum);
    if (cum != epsn) fail($sformatf("directed start: atomics not placed, cum %06h epsn %06h", cum, epsn));

    // A closed entry drops its responses and still takes requests
    rdone.close_valid = 1'b1;
    rdone.close_idx = slot_idx[s];
    step();
    repeat (4) step();
    rsp_check(resp, 1'b1, 1'b1, 1'b0, 0, EXPECT_WINDOW, 1'b1, "response for a closed entry");
    rsp_check(epsn, 1'b0, 1'b0, 1'b0, 0, EXPECT_NEW, 1'b1, "request for a closed entry");
    rsp_place(epsn, 1'b0, 1'b0, none, 1'b0);
    epsn = epsn + 1;
    repeat (60) step();

    // resp_epsn goes out with the gather and comes back with the fill, and a fill with error set
    // closes the entry
    c_epsn[c] = epsn;
    c_resp_epsn[c] = resp;
    if (s_pins[s] != 0) fail("directed: pins held before the gather");
    give_gather(s);
    repeat (8) step();
    give_fill(s, c, 1'b1);
    repeat (8) step();
    rsp_check(resp, 1'b1, 1'b1, 1'b0, 0, EXPECT_WINDOW, 1'b1, "response after a fill with error");
    give_gather(s);
    repeat (8) step();
    give_fill(s, c, 1'b0);
    repeat (8) step();
    rsp_check(resp, 1'b1, 1'b1, 1'b0, 0, EXPECT_NEW, 1'b1, "response after a fill without error");
    rsp_clear(resp, 1'b1, 1'b1);
    repeat (100) step();
    if (r_rec_idx.size() != 0) fail("directed: response records released with no response placed");
    rsp_slot = -1;
  endtask

  task automatic run(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      drive();
    end
  endtask

  initial begin
    int idle;
    trace = $test$plusargs("trace");
    slot_idx[0] = 8'd20;
    slot_idx[1] = 8'd21;
    slot_idx[2] = 8'd23;
    slot_idx[3] = 8'd148;
    slot_idx[4] = 8'd150;
    slot_idx[5] = 8'd151;
    for (int c = 0; c < N_CONNS; c++) rec_seen[c] = 0;
    for (int s = 0; s < N_SLOTS; s++) a_seen[s] = 0;
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.ack_count = 8'd4;
    cfg.ack_timer = 16'd1500;
    chk.chk_valid = 1'b0;
    placed.valid = 1'b0;
    placed.refuse = 1'b0;
    placed.rsp_seq = 1'b0;
    placed.hold = 1'b0;
    chk.chk_rsp_seq = 1'b0;
    chk.clr_rsp_seq = 1'b0;
    chk.busy_nak_rsp = 1'b0;
    rstart.start_ready = 1'b1;
    rstart.placed_valid = 1'b0;
    rdone.rec_ready = 1'b1;
    rdone.close_valid = 1'b0;
    placed.refuse_reason = NAK_NONE;
    ackreq.ready = 1'b1;
    cqe.ready = 1'b1;
    clear_pulses();
    model_reset();
    rst_n = 1'b0;
    repeat (8) @(negedge clk);
    rst_n = 1'b1;

    // Fill every entry, then the directed checks on the first
    run(20);
    directed();
    directed_rsp();

    // Count-driven acknowledgments, light backpressure, reset in the middle
    cfg.ack_count = 8'd4;
    cfg.ack_timer = 16'd1500;
    ack_ready_pct = 85;
    stall_permille = 2;
    cqe_ready_pct = 80;
    traffic = 1'b1;
    chain_pct = 40;
    next_evict = cycle + 500;
    reset_at = cycle + 9000;
    run(16000);

    // Timer-driven acknowledgments, heavy backpressure
    cfg.ack_count = 8'd32;
    cfg.ack_timer = 16'd150;
    cfg_time = cycle;
    ack_ready_pct = 40;
    stall_permille = 5;
    cqe_ready_pct = 50;
    run(14000);

    // An acknowledgment for every advance
    cfg.ack_count = 8'd1;
    cfg.ack_timer = 16'd60;
    cfg_time = cycle;
    ack_ready_pct = 95;
    stall_permille = 0;
    cqe_ready_pct = 90;
    run(6000);

    // Record pool under pressure, with chains
    cfg.ack_count = 8'd8;
    cfg.ack_timer = 16'd200;
    cfg_time = cycle;
    ack_ready_pct = 90;
    cqe_ready_pct = 8;
    record_pct = 70;
    record_limit = 1000;
    run(10000);
    record_pct = 30;
    record_limit = 48;

    // Drain and gather every entry
    traffic = 1'b0;
    ending = 1'b1;
    ack_ready_pct = 100;
    cqe_ready_pct = 100;
    idle = 0;
    while (idle < 20000) begin
      run(1);
      idle++;
      if (s_mode[0] == MODE_EMPTY && s_mode[1] == MODE_EMPTY && s_mode[2] == MODE_EMPTY &&
          s_mode[3] == MODE_EMPTY && s_mode[4] == MODE_EMPTY && s_mode[5] == MODE_EMPTY &&
          g_due.size() == 0)
        break;
    end
    if (idle >= 20000) fail("entries did not drain at the end");
    run(50);

    // Leftovers
    if (x_slot.size() != 0) fail($sformatf("%0d chk answers missing", x_slot.size()));
    for (int c = 0; c < N_CONNS; c++) begin
      if (rec_head(c) >= 0 && psn_lt(rec_psn[c][rec_head(c)], c_epsn[c]))
        fail($sformatf("conn %04h: passed records never released", conn_num[c]));
    end
    for (int s = 0; s < N_SLOTS; s++) if (s_pins[s] != 0) fail("pins never released");
    for (int s = 0; s < N_SLOTS; s++)
      for (int i = 0; i < e_firm[s].size(); i++)
        if (e_firm[s][i])
          fail($sformatf("NAK reason %0d psn %06h owed by evicted conn %04h never sent",
                         e_reason[s][i], e_psn[s][i], conn_num[s_last_evicted[s]]));

    $display("cycles %0d, records %0d, acknowledgments %0d", cycle, rec_seen.sum(), a_seen.sum());
    $display("refused for the pool %0d, lost predecessors %0d, busy NAKs %0d, mark-only acknowledgments %0d",
             retry_seen, lost_seen, busy_seen, mark_only_seen);
    $display("retry-later NAKs sent %0d, NAKs sent after eviction %0d, NAKs without a slot %0d",
             waited_naks_seen, evicted_naks_seen, overflow_seen);
    if (errors == 0) $display("PASS tb_qh_reseq");
    else begin
      $display("FAIL tb_qh_reseq: %0d errors", errors);
      $fatal(1, "tb_qh_reseq failed");
    end
    $finish;
  end

endmodule
