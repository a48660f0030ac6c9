// Unit testbench for qh_rel, checked against a model of the sender rules in the interface
// specification (Reliability, Loss recovery, Completions)
module tb_qh_rel;
  import qh_pkg::*;

  localparam int unsigned N_IDX = 4;
  localparam int unsigned CYCLES = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic regroup = 1'b0;
  qh_cfg_t cfg;
  qh_events_t ev;

  qh_rel_tx_if tx ();
  qh_ack_if ack ();
  qh_rdone_if rdone ();
  qh_ctx_fill_if fill ();
  qh_ctx_pin_if pin ();
  qh_sq_rel_if sq ();
  qh_cqe_if cqe ();

  qh_rel dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .regroup        (regroup),
      .path_up        ('1),
      .path_width_log2(2'd0),
      .tx             (tx),
      .ack            (ack),
      .rdone          (rdone),
      .fill           (fill),
      .pin            (pin),
      .sq             (sq),
      .cqe            (cqe),
      .ev             (ev)
  );

  always #1 clk = ~clk;

  // Model state per entry
  typedef struct {
    logic [CTX_IDX_W-1:0] idx;
    logic [CONN_W-1:0]    conn;
    logic [PSN_W-1:0]     una;
    logic [PSN_W-1:0]     next_psn;
    logic [PSN_W-1:0]     sent;
    logic                 error;
    qh_cqe_status_e       err_status;
    logic [PSN_W-1:0]     err_psn;
    logic                 err_done;
    logic [WQE_IDX_W-1:0] sq_comp;
    logic [WQE_IDX_W-1:0] wqe_next;
    logic [PSN_W-1:0]     head_first;
    int                   resends;
    int                   pins;
    logic [N_VCS-1:0][N_PATHS-1:0] chain_has;
    logic [PSN_W-1:0]     chain_psn[N_VCS][N_PATHS];
    logic [PSN_W-1:0]     rsp_psn;
    logic [CWND_W-1:0]    cwnd;
    logic [PSN_W-1:0]     recover;
    int                   acked;
    int                   timer_start;
    int                   lerr_at;
  } entry_t;

  typedef struct {
    logic [PSN_W-1:0]     first;
    logic [PSN_W-1:0]     last;
    logic [7:0]           opcode;
    logic [WQE_IDX_W-1:0] wqe;
    logic                 flushed;
    // A read or atomic started outside an error, and its answer so far
    logic                 request;
    logic                 answered;
    logic                 remote_error;
    logic                 local_error;
  } msg_t;

  typedef struct {
    logic [CONN_W-1:0]    conn;
    logic [7:0]           opcode;
    logic [7:0]           status;
    logic [WQE_IDX_W-1:0] wqe;
  } cqe_t;

  // A resend owed for a NAK
  typedef struct {
    logic [PSN_W-1:0]     psn;
    logic [PSN_W-1:0]     first;
    logic [WQE_IDX_W-1:0] wqe;
  } resend_t;

  typedef struct {
    int                   cycle;
    int                   e;
    logic [PSN_W-1:0]     psn;
    logic [PSN_W-1:0]     first;
    logic [WQE_IDX_W-1:0] wqe;
  } rtx_seen_t;

  // Resends are judged against the owed NAK resends, as timer resends of una, or only logged for a
  // directed check
  typedef enum {
    RTX_NAK,
    RTX_TIMER,
    RTX_LOG
  } rtx_mode_e;

  entry_t ent[N_IDX];
  msg_t table_q[N_IDX][$];
  cqe_t expect_q[N_IDX][$];
  resend_t owed_q[N_IDX][$];
  rtx_seen_t rtx_log[$];
  rtx_mode_e rtx_mode = RTX_NAK;
  int nak_resends = 0;
  int naks_excused = 0;
  int cuts = 0;
  int growths = 0;
  int closes_expected[N_IDX];
  int closes_seen[N_IDX];
  int answers_matched = 0;
  int answers_ignored = 0;
  int requests_done = 0;
  int fence_refusals = 0;
  int request_refusals = 0;
  int rsp_chains = 0;
  logic last_msg_ok;
  logic last_msg_fence;
  cqe_t cqe_log[$];

  typedef struct {
    logic             has;
    logic [CHAIN_W-1:0] distance;
  } chain_seen_t;

  chain_seen_t chain_log[$];

  // Timer slack of two 64-cycle wheel ticks and a few pipeline cycles
  localparam int TIMER_SLACK = 160;

  // Packets of messages accepted but not yet chained: psn, whether admitted
  logic [PSN_W-1:0] todo_q[N_IDX][$];

  // Answer offered by a driver, and withdrawn by the monitor
  logic answer_want = 1'b0;
  logic answer_stop = 1'b0;

  assign rdone.rec_valid = answer_want && !answer_stop;

  // Stimulus timing
  int chain_cycle = 0;
  logic refilling = 1'b0;
  int lerr_cycle = 0;
  int ack_cycle = 0;

  int errors = 0;
  logic final_gather = 1'b0;
  int cqes_seen = 0;
  int cycle = 0;

  // Expected answers two cycles after each handshake
  typedef enum {
    R_MSG,
    R_ADM,
    R_CHAIN,
    R_GATHER
  } resp_kind_e;

  typedef struct {
    int         due;
    resp_kind_e kind;
    logic       ok;
    logic       flush;
    logic [PSN_W-1:0] psn;
    logic       has;
    logic [CHAIN_W-1:0] distance;
    qh_ctx_snd_t snd;
    int         idx;
    logic [7:0] opcode;
    logic [WQE_IDX_W-1:0] wqe;
    logic [15:0] npkts;
    logic       deferred;
    logic       fence;
    logic       fence_possible;
    logic       in_window;
    logic       lerr_race;
    logic [WQE_IDX_W-1:0] wqe_span;
  } resp_t;

  typedef struct {
    int                cycle;
    logic [CONN_W-1:0] conn;
    logic              block;
  } hold_t;

  hold_t hold_log[$];
  int deferred_msgs = 0;
  int adm_races = 0;
  logic [WQE_IDX_W-1:0] wqe_span = '0;
  int timeout_entry = 0;
  int timeout_events = 0;
  int resends_total = 0;
  int exceeded_total = 0;

  resp_t resp_q[$];

  // qh_tx asks again with the same WQE when a message start is refused, and starts the messages of
  // one connection in order. The random phase therefore keeps one start per entry in flight and
  // gives a refused start's WQE index to the next start of its entry.
  int msg_busy[N_IDX];
  bit rewind_refused = 1'b0;

  function automatic int find(logic [CTX_IDX_W-1:0] idx);
    for (int i = 0; i < N_IDX; i++) if (ent[i].idx == idx) return i;
    return -1;
  endfunction

  function automatic logic [CWND_W-1:0] window(int e);
    if (ent[e].cwnd != '0 && ent[e].cwnd < cfg.window) return ent[e].cwnd;
    return cfg.window;
  endfunction

  // Message holding a PSN, by the model's own table
  function automatic int msg_of(int e, logic [PSN_W-1:0] psn);
    foreach (table_q[e][i]) begin
      if (!table_q[e][i].flushed && !psn_lt(psn, table_q[e][i].first) &&
          !psn_lt(table_q[e][i].last, psn))
        return i;
    end
    return -1;
  endfunction

  function automatic logic is_request(logic [7:0] opcode);
    return opcode == 8'(OP_READ_REQ) || opcode == 8'(OP_FETCH_ADD) || opcode == 8'(OP_CMP_SWAP);
  endfunction

  function automatic int requests_in_table(int e);
    int n = 0;
    foreach (table_q[e][i]) if (is_request(table_q[e][i].opcode)) n++;
    return n;
  endfunction

  function automatic int requests_completing(int e);
    int n = 0;
    foreach (expect_q[e][i]) if (is_request(expect_q[e][i].opcode)) n++;
    return n;
  endfunction

  // Oldest sent read or atomic still waiting for its answer, or -1
  function automatic int waiting_request(int e);
    foreach (table_q[e][i]) begin
      if (table_q[e][i].request && !table_q[e][i].answered && psn_lt(table_q[e][i].first, ent[e].sent))
        return i;
    end
    return -1;
  endfunction

  function automatic qh_cqe_status_e answer_status(msg_t m);
    if (m.remote_error) return CQE_REMOTE_ACCESS;
    if (m.local_error) return CQE_LOCAL_ACCESS;
    return CQE_OK;
  endfunction

  function automatic void go_error(int e, qh_cqe_status_e status, logic [PSN_W-1:0] psn);
    ent[e].error = 1'b1;
    ent[e].err_status = status;
    ent[e].err_psn = psn;
    closes_expected[e]++;
  endfunction

  function automatic logic deferred_ahead(int e);
    foreach (resp_q[i]) begin
      if (resp_q[i].kind == R_MSG && resp_q[i].idx == e && resp_q[i].deferred) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors < 20) begin
      $display("ERROR cycle %0d: %s", cycle, what);
      $fflush();
    end
    if (errors > 50) $fatal(1, "FAIL tb_qh_rel: too many errors");
  endfunction

  // Retire every message that can complete, in order
  function automatic void settle(int e);
    while (table_q[e].size() != 0) begin
      msg_t m = table_q[e][0];
      cqe_t c;
      c.conn = ent[e].conn;
      c.opcode = m.opcode;
      c.wqe = m.wqe;
      if (m.flushed || (ent[e].error && ent[e].err_done)) c.status = CQE_FLUSHED;
      else if (ent[e].error && !psn_lt(m.last, ent[e].err_psn)) begin
        c.status = (m.request && answer_status(m) != CQE_OK) ? answer_status(m) : ent[e].err_status;
        ent[e].err_done = 1'b1;
      end else if (psn_lt(m.last, ent[e].una)) begin
        // A read or atomic also needs its answer, which never comes once the connection is in error
        if (!m.request) c.status = CQE_OK;
        else if (m.answered) c.status = answer_status(m);
        else if (ent[e].error) c.status = CQE_FLUSHED;
        else break;
      end else break;
      if (m.request) requests_done++;
      void'(table_q[e].pop_front());
      ent[e].head_first = m.flushed ? ent[e].next_psn : m.last + 1'b1;
      expect_q[e].push_back(c);
      ent[e].sq_comp = m.wqe + 1'b1;
    end
  endfunction

  function automatic void apply_msg(int e, logic [7:0] opcode, logic [WQE_IDX_W-1:0] wqe,
                                    logic [15:0] npkts);
    msg_t m;
    if (table_q[e].size() == 0) ent[e].head_first = ent[e].next_psn;
    m.opcode = opcode;
    m.wqe = wqe;
    m.first = ent[e].next_psn;
    m.flushed = ent[e].error;
    m.request = is_request(opcode) && !ent[e].error;
    m.answered = 1'b0;
    m.remote_error = 1'b0;
    m.local_error = 1'b0;
    if (ent[e].error) m.last = ent[e].next_psn;
    else begin
      m.last = ent[e].next_psn + PSN_W'(npkts) - 1'b1;
      for (int k = 0; k < npkts; k++) todo_q[e].push_back(ent[e].next_psn + PSN_W'(k));
      ent[e].next_psn = ent[e].next_psn + PSN_W'(npkts);
    end
    table_q[e].push_back(m);
    settle(e);
  endfunction

  // Grouping change pulses, held off while chain answers are checked by hand
  logic regroup_off = 1'b0;

  always @(posedge clk) begin
    regroup <= rst_n && ($urandom_range(0, 399) == 0) && !regroup && !regroup_off;
  end

  // An owed resend is excused once its PSN is acknowledged, or once the connection has moved to
  // error at or before that PSN, because a connection in error resends only the packets before the
  // failed one
  function automatic bit owed_excused(int e, logic [PSN_W-1:0] psn);
    return psn_lt(psn, ent[e].una) || (ent[e].error && !psn_lt(psn, ent[e].err_psn));
  endfunction

  // Each resend taken ends three cycles later, in the order taken
  logic [1:0] rtx_taken_q;
  logic [1:0][CTX_IDX_W-1:0] rtx_taken_idx_q;

  always @(posedge clk) begin
    rtx_taken_q <= {rtx_taken_q[0], rst_n && tx.rtx_valid && tx.rtx_ready};
    rtx_taken_idx_q <= {rtx_taken_idx_q[0], tx.rtx_idx};
    tx.rtx_done <= rtx_taken_q[1];
    tx.rtx_done_idx <= rtx_taken_idx_q[1];
  end

  // Handshake monitor: applies each accepted operation to the model in acceptance order
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if (fill.gather_valid) begin
        resp_t r;
        int e;
        e = find(fill.gather_idx);
        r = '{kind: R_GATHER, snd: '0, default: 0};
        r.due = cycle + 2;
        r.idx = e;
        r.snd = '0;
        r.snd.next_psn = ent[e].next_psn;
        r.snd.una = ent[e].una;
        r.snd.error = ent[e].error;
        r.snd.sq_comp = ent[e].sq_comp;
        r.snd.cwnd = ent[e].cwnd;
        resp_q.push_back(r);
      end

      if (ack.valid && ack.ready) begin
        int e;
        e = find(ack.idx);
        if (ack.conn == ent[e].conn) begin
          logic advances;
          logic err_before;
          logic [CWND_W-1:0] win;
          logic [PSN_W-1:0] step;
          advances = psn_lt(ent[e].una, ack.cum_psn) && !psn_lt(ent[e].next_psn, ack.cum_psn);
          err_before = ent[e].error;
          win = window(e);
          step = ack.cum_psn - ent[e].una;
          if (advances) begin
            ent[e].una = ack.cum_psn;
            ent[e].timer_start = cycle;
            ent[e].resends = 0;
          end

          // A window cut once the packets in flight at the last cut are acknowledged, and growth
          // by one for every window of packets acknowledged
          if (!err_before) begin
            if (ack.marks != '0 && !psn_lt(ent[e].una, ent[e].recover)) begin
              ent[e].cwnd = (win > 1) ? win >> 1 : 1;
              ent[e].recover = ent[e].sent;
              ent[e].acked = 0;
              cuts++;
            end else if (advances && ent[e].cwnd != '0 && ent[e].cwnd < cfg.window) begin
              ent[e].acked += (step > 511) ? 511 : int'(step);
              if (ent[e].acked >= int'(ent[e].cwnd)) begin
                ent[e].cwnd++;
                ent[e].acked = 0;
                growths++;
              end
            end
          end

          // A lost NAK for a sent, unacknowledged PSN is owed one resend
          if (ack.nak && ack.nak_reason == NAK_LOST && !err_before &&
              !psn_lt(ack.nak_psn, ent[e].una) && psn_lt(ack.nak_psn, ent[e].sent)) begin
            int m;
            m = msg_of(e, ack.nak_psn);
            if (m < 0) fail("NAK for a PSN outside the model's messages");
            else begin
              owed_q[e].push_back('{psn: ack.nak_psn, first: table_q[e][m].first,
                                    wqe: table_q[e][m].wqe});
              ent[e].timer_start = cycle;
            end
          end

          if (ack.nak && ack.nak_reason == NAK_ACCESS && !ent[e].error &&
              !psn_lt(ack.nak_psn, ent[e].una) && psn_lt(ack.nak_psn, ent[e].next_psn))
            go_error(e, CQE_REMOTE_ACCESS, ack.nak_psn);
          settle(e);
        end
      end

      // An answer names an open read or atomic by its request PSN, adds its error status, and with
      // its last record acknowledges that PSN and every earlier one
      if (rdone.rec_valid && rdone.rec_ready) begin
        int e;
        int k;
        e = find(rdone.rec_idx);
        k = -1;
        foreach (table_q[e][i]) if (table_q[e][i].request && table_q[e][i].first == rdone.rec_req_psn) k = i;
        if (k < 0) answers_ignored++;
        else begin
          logic [PSN_W-1:0] after;
          answers_matched++;
          if (rdone.rec_status == 4'(CQE_REMOTE_ACCESS)) table_q[e][k].remote_error = 1'b1;
          if (rdone.rec_status == 4'(CQE_LOCAL_ACCESS)) table_q[e][k].local_error = 1'b1;
          if (rdone.rec_last) begin
            table_q[e][k].answered = 1'b1;
            after = rdone.rec_req_psn + 1'b1;
            ent[e].resends = 0;
            ent[e].timer_start = cycle;
            if (psn_lt(ent[e].una, after) && !psn_lt(ent[e].next_psn, after)) ent[e].una = after;
            if (answer_status(table_q[e][k]) != CQE_OK && !ent[e].error)
              go_error(e, answer_status(table_q[e][k]), rdone.rec_req_psn);
          end
          settle(e);
        end
      end

      if (tx.lerr_valid) begin
        int e;
        e = find(tx.lerr_idx);
        lerr_cycle = cycle;
        ent[e].lerr_at = cycle;
        if (!ent[e].error) go_error(e, tx.lerr_status, tx.lerr_psn);
        settle(e);
      end

      // A message is applied at once when the outcome is certain. The design may hold completed
      // messages in its table for a few cycles, so when the table plus the completions not yet
      // seen reach the limit, the design's answer decides and the message is applied with it.
      // A message behind a deferred one of the same entry is deferred too, because its first PSN
      // and its room both depend on the earlier answer.
      if (tx.msg_valid && tx.msg_ready) begin
        resp_t r;
        int e;
        e = find(tx.msg_idx);
        r = '{kind: R_MSG, snd: '0, default: 0};
        r.due = cycle + 3;
        r.idx = e;
        r.opcode = tx.msg_opcode;
        r.wqe = tx.msg_wqe_index;
        r.wqe_span = tx.msg_wqe_index - ent[e].sq_comp;
        r.npkts = tx.msg_npkts;
        begin
          // Bounds from the completions the design may not have made yet
          int held;
          int held_most;
          int requests;
          int requests_most;
          logic request;
          logic ok_most;
          logic fence_most;
          held = table_q[e].size();
          held_most = held + expect_q[e].size();
          requests = requests_in_table(e);
          requests_most = requests + requests_completing(e);
          request = is_request(tx.msg_opcode);
          r.fence = tx.msg_fence && requests != 0 && !ent[e].error;
          fence_most = tx.msg_fence && requests_most != 0 && !ent[e].error;
          r.ok = held < MSG_TABLE && (!request || requests < MSG_TABLE_REQ) && !r.fence;
          ok_most = held_most < MSG_TABLE && (!request || requests_most < MSG_TABLE_REQ) &&
              !fence_most;
          r.fence_possible = fence_most;
          r.deferred = (r.ok != ok_most) || (r.fence != fence_most) || deferred_ahead(e);
        end
        r.flush = ent[e].error;
        r.psn = ent[e].next_psn;
        if (r.deferred) deferred_msgs++;
        else if (r.ok) apply_msg(e, r.opcode, r.wqe, r.npkts);
        resp_q.push_back(r);
      end

      if (tx.adm_valid && tx.adm_ready) begin
        resp_t r;
        int e;
        e = find(tx.adm_idx);
        r = '{kind: R_ADM, snd: '0, default: 0};
        r.due = cycle + 3;
        r.idx = e;
        r.in_window = (tx.adm_psn - ent[e].una) < PSN_W'(window(e));
        r.ok = ent[e].error || r.in_window;
        // A local error waits in the design's queue, and an admission taken in the same or the
        // next cycle can be picked ahead of it, so it may still be answered by the window
        r.lerr_race = ent[e].error && (cycle - ent[e].lerr_at) <= 1;
        resp_q.push_back(r);
      end

      // A grouping change forgets every chain, also one accepted in this cycle
      if (regroup) begin
        for (int i = 0; i < N_IDX; i++) ent[i].chain_has = '0;
      end

      if (tx.chain_valid && tx.chain_ready) begin
        resp_t r;
        logic [PSN_W-1:0] diff;
        int e;
        e = find(tx.chain_idx);
        r = '{kind: R_CHAIN, snd: '0, default: 0};
        r.due = cycle + 3;
        r.idx = e;
        // Response packets on VC 1 keep chains of their own and leave the request sequence alone
        diff = tx.chain_psn - ent[e].chain_psn[tx.chain_vc][tx.chain_path];
        r.has = ent[e].chain_has[tx.chain_vc][tx.chain_path] && diff != '0 &&
            (diff[PSN_W-1:CHAIN_W-1] == '0 || diff[PSN_W-1:CHAIN_W-1] == '1);
        r.distance = diff[CHAIN_W-1:0];
        if (tx.chain_vc && r.has) rsp_chains++;
        ent[e].chain_has[tx.chain_vc][tx.chain_path] = 1'b1;
        ent[e].chain_psn[tx.chain_vc][tx.chain_path] = tx.chain_psn;
        if (!tx.chain_vc && psn_lt(ent[e].sent, tx.chain_psn + 1'b1)) begin
          if (ent[e].sent == ent[e].una) ent[e].timer_start = cycle;
          ent[e].sent = tx.chain_psn + 1'b1;
        end
        resp_q.push_back(r);
      end

      // Answers due now
      while (resp_q.size() != 0 && resp_q[0].due == cycle) begin
        resp_t r;
        r = resp_q.pop_front();
        unique case (r.kind)
          R_MSG: begin
            msg_busy[r.idx] = 0;
            if (rewind_refused && tx.msg_resp_valid && !tx.msg_resp_ok) ent[r.idx].wqe_next = r.wqe;
            last_msg_ok = tx.msg_resp_ok;
            if (tx.msg_resp_valid && tx.msg_resp_ok && r.wqe_span > wqe_span) wqe_span = r.wqe_span;
            last_msg_fence = tx.msg_resp_fence;
            if (tx.msg_resp_valid && tx.msg_resp_fence) fence_refusals++;
            if (tx.msg_resp_valid && !tx.msg_resp_ok && !tx.msg_resp_fence && is_request(r.opcode))
              request_refusals++;
            if (!tx.msg_resp_valid) fail("missing message answer");
            else if (r.deferred) begin
              deferred_msgs--;
              if (tx.msg_resp_fence && !r.fence_possible) fail("fence refusal with nothing open");
              if (tx.msg_resp_ok) begin
                if (tx.msg_resp_flush != ent[r.idx].error) fail("message flush flag");
                else if (!ent[r.idx].error && tx.msg_resp_psn != ent[r.idx].next_psn)
                  fail("first PSN of a deferred message");
                apply_msg(r.idx, r.opcode, r.wqe, r.npkts);
              end
            end else if (tx.msg_resp_ok != r.ok || tx.msg_resp_fence != r.fence)
              fail($sformatf("message ok %0b fence %0b expected %0b %0b", tx.msg_resp_ok,
                             tx.msg_resp_fence, r.ok, r.fence));
            else if (r.ok && tx.msg_resp_flush != r.flush) fail("message flush flag");
            else if (r.ok && !r.flush && tx.msg_resp_psn != r.psn)
              fail($sformatf("first PSN %0h expected %0h", tx.msg_resp_psn, r.psn));
          end
          R_ADM: begin
            if (tx.adm_resp_valid && tx.adm_resp_ok != r.ok && r.lerr_race &&
                tx.adm_resp_ok == r.in_window)
              adm_races++;
            else if (!tx.adm_resp_valid || tx.adm_resp_ok != r.ok) fail($sformatf("admission answer %0b expected %0b (error %0b una %h)", tx.adm_resp_ok, r.ok, ent[r.idx].error, ent[r.idx].una));
          end
          R_CHAIN: begin
            chain_log.push_back('{has: tx.chain_resp_has, distance: tx.chain_resp_dist});
            if (!tx.chain_resp_valid || tx.chain_resp_has != r.has) fail("chain answer");
            else if (r.has && tx.chain_resp_dist != r.distance) fail("chain distance");
          end
          R_GATHER: begin
            if (fill.gather_snd.next_psn != r.snd.next_psn || fill.gather_snd.una != r.snd.una ||
                fill.gather_snd.error != r.snd.error || fill.gather_snd.cwnd != r.snd.cwnd ||
                (final_gather && fill.gather_snd.sq_comp != r.snd.sq_comp))
              fail($sformatf("gathered next %h una %h error %b cwnd %0d, model %h %h %b %0d",
                             fill.gather_snd.next_psn, fill.gather_snd.una, fill.gather_snd.error,
                             fill.gather_snd.cwnd, r.snd.next_psn, r.snd.una, r.snd.error,
                             r.snd.cwnd));
          end
        endcase
      end

      if (tx.rtx_valid && tx.rtx_ready) begin
        int e;
        e = find(tx.rtx_idx);
        rtx_log.push_back('{cycle: cycle, e: e, psn: tx.rtx_psn, first: tx.rtx_first_psn,
                            wqe: tx.rtx_wqe_index});
        if (tx.rtx_conn != ent[e].conn) fail("resend names the wrong connection");
        unique case (rtx_mode)
          // Owed resends come in NAK order. One may be skipped only when its PSN has been
          // acknowledged since.
          RTX_NAK: begin
            int k;
            k = -1;
            foreach (owed_q[e][i]) begin
              if (k < 0 && owed_q[e][i].psn == tx.rtx_psn) k = i;
            end
            if (k < 0) fail($sformatf("resend of %h owed to no NAK", tx.rtx_psn));
            else begin
              for (int i = 0; i < k; i++) begin
                if (!owed_excused(e, owed_q[e][0].psn))
                  fail($sformatf("NAK resend of %h skipped", owed_q[e][0].psn));
                else naks_excused++;
                void'(owed_q[e].pop_front());
              end
              if (tx.rtx_first_psn != owed_q[e][0].first || tx.rtx_wqe_index != owed_q[e][0].wqe)
                fail($sformatf("NAK resend of %h names first %h WQE %0d, expected %h and %0d",
                               tx.rtx_psn, tx.rtx_first_psn, tx.rtx_wqe_index,
                               owed_q[e][0].first, owed_q[e][0].wqe));
              void'(owed_q[e].pop_front());
              nak_resends++;
            end
          end

          // A timer resend is una of the head message, one retry timeout after the last start
          RTX_TIMER: begin
            ent[e].resends++;
            resends_total++;
            if (tx.rtx_psn != ent[e].una)
              fail($sformatf("resend of %h, oldest unacknowledged is %h", tx.rtx_psn, ent[e].una));
            else if (table_q[e].size() == 0) fail("resend with no message outstanding");
            else if (tx.rtx_first_psn != ent[e].head_first || tx.rtx_wqe_index != table_q[e][0].wqe)
              fail("resend names the wrong message");
            if (cycle - ent[e].timer_start < int'(cfg.retry_timeout) ||
                cycle - ent[e].timer_start > int'(cfg.retry_timeout) + TIMER_SLACK)
              fail($sformatf("timer resend %0d cycles after the last start, timeout %0d",
                             cycle - ent[e].timer_start, cfg.retry_timeout));
            ent[e].timer_start = cycle;
          end
          default: ;
        endcase
      end

      // Retry limit: the oldest packet fails its message
      if (ev[EV_TIMEOUT] && rtx_mode == RTX_TIMER) timeout_events++;

      if (ev[EV_RETRY_EXCEEDED]) begin
        int e;
        exceeded_total++;
        e = timeout_entry;
        if (rtx_mode == RTX_TIMER && ent[e].resends != int'(cfg.retry_limit))
          fail($sformatf("retry limit after %0d resends", ent[e].resends));
        if (rtx_mode == RTX_TIMER && (cycle - ent[e].timer_start < int'(cfg.retry_timeout) ||
            cycle - ent[e].timer_start > int'(cfg.retry_timeout) + TIMER_SLACK))
          fail($sformatf("retry limit %0d cycles after the last start", cycle - ent[e].timer_start));
        // With every request PSN acknowledged the limit falls on the read or atomic resent for its
        // answer
        if (ent[e].error) begin
          ent[e].err_status = CQE_RETRY_EXCEEDED;
          ent[e].err_psn = ent[e].una;
        end else if (psn_lt(ent[e].una, ent[e].sent) || waiting_request(e) < 0)
          go_error(e, CQE_RETRY_EXCEEDED, ent[e].una);
        else go_error(e, CQE_RETRY_EXCEEDED, table_q[e][waiting_request(e)].first);
        settle(e);
      end

      // Completion entries
      if (cqe.valid && cqe.ready) begin
        int e;
        e = -1;
        cqes_seen++;
        for (int i = 0; i < N_IDX; i++) if (ent[i].conn == cqe.cqe.conn) e = i;
        if (e < 0 || expect_q[e].size() == 0)
          fail($sformatf("unexpected completion conn %0h wqe %0d status %0d (model: table %0d error %0b una %h err_psn %h)", cqe.cqe.conn, cqe.cqe.wqe_index, cqe.cqe.status, (e < 0) ? -1 : table_q[e].size(), ent[e].error, ent[e].una, ent[e].err_psn));
        else begin
          cqe_t c;
          c = expect_q[e].pop_front();
          cqe_log.push_back('{conn: cqe.cqe.conn, opcode: cqe.cqe.opcode, status: cqe.cqe.status,
                              wqe: cqe.cqe.wqe_index});
          if (c.status != cqe.cqe.status || c.wqe != cqe.cqe.wqe_index || c.opcode != cqe.cqe.opcode)
            fail($sformatf("completion conn %0h wqe %0d status %0d, expected wqe %0d status %0d",
                           cqe.cqe.conn, cqe.cqe.wqe_index, cqe.cqe.status, c.wqe, c.status));
          if (cqe.cq != 6'(e)) fail("completion queue number");
        end
      end

      if (rdone.close_valid) begin
        int e;
        e = find(rdone.close_idx);
        if (e < 0 || !ent[e].error) fail("close of an entry not in error");
        else closes_seen[e]++;
      end

      // An answer still offered when its connection has moved to error is withdrawn, because the
      // model may already have flushed the read it names
      answer_stop <= answer_want && (ent[find(rdone.rec_idx)].error || refilling);

      if (sq.block_valid) hold_log.push_back('{cycle: cycle, conn: sq.block_conn, block: 1'b1});
      if (sq.unblock_valid) hold_log.push_back('{cycle: cycle, conn: sq.unblock_conn, block: 1'b0});

      // Pins
      if (pin.valid) begin
        int e;
        e = find(pin.idx);
        if (!pin.is_long) fail("short pin from qh_rel");
        if (pin.acquire) ent[e].pins++;
        else ent[e].pins--;
        // A table that empties gives its pin back only once its last completion is taken, so
        // the next message start may take a second pin first
        if (ent[e].pins < 0 || ent[e].pins > 2) fail("pin count");
      end
    end
  end

  // Stimulus
  task automatic do_fill(int e, logic [15:0] pace_gap = '0, int cwnd = -1);
    qh_ctx_rec_t rec;
    rec = '0;
    ent[e].conn = 16'(e * 64 + $urandom_range(0, 63) * 256);
    ent[e].una = PSN_W'($urandom);
    if ($urandom_range(0, 3) == 0) ent[e].una = '1 - PSN_W'($urandom_range(0, 20));
    ent[e].next_psn = ent[e].una;
    ent[e].sent = ent[e].una;
    ent[e].error = 1'b0;
    ent[e].err_done = 1'b0;
    ent[e].sq_comp = 16'($urandom);
    ent[e].wqe_next = ent[e].sq_comp;
    ent[e].chain_has = '0;
    ent[e].rsp_psn = PSN_W'($urandom);
    if (cwnd >= 0) ent[e].cwnd = CWND_W'(cwnd);
    else ent[e].cwnd = ($urandom_range(0, 1) == 0) ? '0 : CWND_W'($urandom_range(1, 8));
    ent[e].recover = ent[e].una;
    ent[e].acked = 0;
    table_q[e].delete();
    todo_q[e].delete();
    owed_q[e].delete();
    rec.ro.pace_gap = pace_gap;
    rec.snd.cwnd = ent[e].cwnd;
    rec.snd.next_psn = ent[e].next_psn;
    rec.snd.una = ent[e].una;
    rec.snd.sq_comp = ent[e].sq_comp;
    fill.fill_valid <= 1'b1;
    fill.fill_idx <= ent[e].idx;
    fill.fill_conn <= ent[e].conn;
    fill.fill_rec <= rec;
    @(posedge clk);
    fill.fill_valid <= 1'b0;
    @(posedge clk);
  endtask


  task automatic send_msg(int e, int npkts, logic [7:0] opcode = 8'(OP_WRITE), logic fence = 1'b0);
    tx.msg_valid <= 1'b1;
    tx.msg_idx <= ent[e].idx;
    tx.msg_conn <= ent[e].conn;
    tx.msg_opcode <= opcode;
    tx.msg_fence <= fence;
    tx.msg_wqe_index <= ent[e].wqe_next;
    tx.msg_npkts <= 16'(npkts);
    tx.msg_cq <= 6'(e);
    ent[e].wqe_next = ent[e].wqe_next + 1'b1;
    do @(posedge clk); while (!tx.msg_ready);
    tx.msg_valid <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  task automatic send_answer(int e, logic [PSN_W-1:0] psn, logic [3:0] status = '0,
                             logic last = 1'b1);
    answer_want <= 1'b1;
    rdone.rec_idx <= ent[e].idx;
    rdone.rec_req_psn <= psn;
    rdone.rec_status <= status;
    rdone.rec_last <= last;
    do @(posedge clk); while (!rdone.rec_ready);
    answer_want <= 1'b0;
    @(posedge clk);
  endtask

  task automatic send_chain(int e, logic [PSN_W-1:0] psn, logic [PATH_W-1:0] path, logic vc);
    tx.chain_valid <= 1'b1;
    tx.chain_idx <= ent[e].idx;
    tx.chain_psn <= psn;
    tx.chain_path <= path;
    tx.chain_vc <= vc;
    do @(posedge clk); while (!tx.chain_ready);
    tx.chain_valid <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  task automatic expect_completions(string what, int e, int first_wqe, int offsets[$], int statuses[$]);
    if (cqe_log.size() != offsets.size())
      fail($sformatf("%s: %0d completions, expected %0d", what, cqe_log.size(), offsets.size()));
    else begin
      foreach (offsets[i]) begin
        if (cqe_log[i].conn != ent[e].conn || cqe_log[i].wqe != WQE_IDX_W'(first_wqe + offsets[i]) ||
            cqe_log[i].status != 8'(statuses[i]))
          fail($sformatf("%s: completion %0d is WQE +%0d status %0d, expected +%0d status %0d",
                         what, i, cqe_log[i].wqe - WQE_IDX_W'(first_wqe), cqe_log[i].status,
                         offsets[i], statuses[i]));
      end
    end
    cqe_log.delete();
  endtask

  task automatic send_chains(int e, int gap = 0);
    while (todo_q[e].size() != 0) begin
      tx.chain_valid <= 1'b1;
      tx.chain_idx <= ent[e].idx;
      tx.chain_psn <= todo_q[e].pop_front();
      tx.chain_path <= 2'd0;
      tx.chain_vc <= 1'b0;
      do @(posedge clk); while (!tx.chain_ready);
      chain_cycle = cycle;
      tx.chain_valid <= 1'b0;
      repeat (gap + 1) @(posedge clk);
    end
  endtask

  task automatic send_ack(int e, logic [PSN_W-1:0] cum, qh_nak_e reason = NAK_NONE,
                          logic [PSN_W-1:0] nak_psn = '0, logic [N_PATHS-1:0] marks = '0);
    ack.valid <= 1'b1;
    ack.idx <= ent[e].idx;
    ack.conn <= ent[e].conn;
    ack.cum_psn <= cum;
    ack.nak <= (reason != NAK_NONE);
    ack.nak_reason <= reason;
    ack.nak_psn <= nak_psn;
    ack.marks <= marks;
    do @(posedge clk); while (!ack.ready);
    ack_cycle = cycle;
    ack.valid <= 1'b0;
    @(posedge clk);
  endtask

  // Two acknowledgments of one entry with gap idle cycles between, the second plain
  task automatic send_two_acks(int e, logic [PSN_W-1:0] cum, qh_nak_e reason,
                               logic [PSN_W-1:0] nak_psn, logic [PSN_W-1:0] cum2, int gap);
    ack.valid <= 1'b1;
    ack.idx <= ent[e].idx;
    ack.conn <= ent[e].conn;
    ack.cum_psn <= cum;
    ack.nak <= (reason != NAK_NONE);
    ack.nak_reason <= reason;
    ack.nak_psn <= nak_psn;
    ack.marks <= '0;
    do @(posedge clk); while (!ack.ready);
    if (gap != 0) begin
      ack.valid <= 1'b0;
      repeat (gap) @(posedge clk);
    end
    ack.valid <= 1'b1;
    ack.cum_psn <= cum2;
    ack.nak <= 1'b0;
    ack.nak_reason <= NAK_NONE;
    do @(posedge clk); while (!ack.ready);
    ack_cycle = cycle;
    ack.valid <= 1'b0;
    @(posedge clk);
  endtask

  // The gather monitor compares the design with the model, and here the model with the hand count
  task automatic expect_cwnd(int e, int cwnd);
    if (int'(ent[e].cwnd) != cwnd)
      fail($sformatf("model window %0d, worked by hand %0d", ent[e].cwnd, cwnd));
    fill.gather_valid <= 1'b1;
    fill.gather_idx <= ent[e].idx;
    @(posedge clk);
    fill.gather_valid <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  // Each valid is assigned once per step, because a clear followed by a set of the same valid in
  // one time step is lost in this simulator.
  task automatic tx_driver();
    repeat (CYCLES) begin
      int e;
      int choice;
      logic want_msg;
      logic want_adm;
      logic want_chain;
      logic want_lerr;
      logic want_rsp;
      logic [7:0] opcode;
      e = $urandom_range(0, N_IDX - 1);
      choice = $urandom_range(0, 99);
      want_msg = (choice < 20 && table_q[e].size() < MSG_TABLE && msg_busy[e] == 0);
      want_adm = !want_msg && choice < 60 && todo_q[e].size() != 0;
      want_chain = !want_msg && !want_adm && choice < 90 && todo_q[e].size() != 0 &&
          (todo_q[e][0] - ent[e].una) < PSN_W'(window(e));
      want_lerr = !want_msg && !want_adm && !want_chain && choice == 95 && !ent[e].error &&
          todo_q[e].size() != 0;
      want_rsp = !want_msg && !want_adm && !want_chain && choice >= 90 && choice < 95;
      unique case ($urandom_range(0, 9))
        0, 1: opcode = 8'(OP_READ_REQ);
        2: opcode = 8'(OP_FETCH_ADD);
        3: opcode = 8'(OP_CMP_SWAP);
        4, 5: opcode = 8'(OP_WRITE_NOTIFY);
        default: opcode = 8'(OP_WRITE);
      endcase
      // A connection in error with nothing left is created again, so that NAKs keep mattering
      if (!want_msg && !want_adm && !want_chain && !want_lerr && !want_rsp && ent[e].error &&
          table_q[e].size() == 0 && expect_q[e].size() == 0 &&
          deferred_msgs == 0 && choice >= 96) begin
        tx.msg_valid <= 1'b0;
        tx.adm_valid <= 1'b0;
        tx.chain_valid <= 1'b0;
        tx.lerr_valid <= 1'b0;
        refilling = 1'b1;
        repeat (8) @(posedge clk);
        if (table_q[e].size() == 0 && expect_q[e].size() == 0 && deferred_msgs == 0 &&
            resp_q.size() == 0 && !cqe.valid)
          do_fill(e);
        repeat (4) @(posedge clk);
        refilling = 1'b0;
        continue;
      end
      tx.msg_valid <= want_msg;
      tx.adm_valid <= want_adm;
      tx.chain_valid <= want_chain || want_rsp;
      tx.lerr_valid <= want_lerr;
      if (want_msg) begin
        tx.msg_idx <= ent[e].idx;
        tx.msg_conn <= ent[e].conn;
        tx.msg_opcode <= opcode;
        tx.msg_fence <= ($urandom_range(0, 5) == 0);
        tx.msg_wqe_index <= ent[e].wqe_next;
        tx.msg_npkts <= is_request(opcode) ? 16'd1 : 16'($urandom_range(1, 6));
        tx.msg_cq <= 6'(e);
        // An inline WQE takes two send-queue slots
        if (!is_request(opcode) && $urandom_range(0, 2) == 0)
          ent[e].wqe_next = ent[e].wqe_next + 2'd2;
        else ent[e].wqe_next = ent[e].wqe_next + 1'b1;
        msg_busy[e] = 1;
        do @(posedge clk); while (!tx.msg_ready);
      end else if (want_adm) begin
        tx.adm_idx <= ent[e].idx;
        tx.adm_psn <= todo_q[e][0];
        do @(posedge clk); while (!tx.adm_ready);
      end else if (want_chain) begin
        tx.chain_idx <= ent[e].idx;
        tx.chain_psn <= todo_q[e].pop_front();
        tx.chain_path <= 2'($urandom);
        tx.chain_vc <= 1'b0;
        do @(posedge clk); while (!tx.chain_ready);
      end else if (want_rsp) begin
        ent[e].rsp_psn = ent[e].rsp_psn + PSN_W'($urandom_range(1, 3));
        tx.chain_idx <= ent[e].idx;
        tx.chain_psn <= ent[e].rsp_psn;
        tx.chain_path <= 2'($urandom_range(0, 1));
        tx.chain_vc <= 1'b1;
        do @(posedge clk); while (!tx.chain_ready);
      end else begin
        tx.lerr_idx <= ent[e].idx;
        if (want_lerr) tx.lerr_psn <= todo_q[e][0];
        tx.lerr_status <= CQE_LOCAL_ACCESS;
        @(posedge clk);
      end
    end
  endtask

  task automatic ack_driver();
    repeat (CYCLES * 4) begin
      int e;
      logic [PSN_W-1:0] limit;
      logic [PSN_W-1:0] span;
      logic want;
      e = $urandom_range(0, N_IDX - 1);
      limit = ent[e].sent;
      if (ent[e].error && psn_lt(ent[e].err_psn, limit)) limit = ent[e].err_psn;
      span = limit - ent[e].una;
      want = !psn_lt(limit, ent[e].una) && $urandom_range(0, 3) != 0 && !refilling;
      ack.valid <= want;
      if (want) begin
        ack.idx <= ent[e].idx;
        ack.conn <= ($urandom_range(0, 30) == 0) ? ent[e].conn ^ 16'h1 : ent[e].conn;
        ack.cum_psn <= ent[e].una + PSN_W'($urandom_range(0, int'(span)));
        ack.nak <= 1'b0;
        ack.nak_reason <= NAK_NONE;
        ack.nak_psn <= '0;
        ack.marks <= ($urandom_range(0, 7) == 0) ? 4'($urandom_range(1, 15)) : '0;
        if ($urandom_range(0, 60) == 0 && span != 0) begin
          ack.nak <= 1'b1;
          ack.nak_reason <= NAK_ACCESS;
          ack.nak_psn <= limit - 1'b1;
        end else if (span != 0 && $urandom_range(0, 1) == 0) begin
          ack.nak <= 1'b1;
          ack.nak_reason <= NAK_LOST;
          ack.nak_psn <= ent[e].una + PSN_W'($urandom_range(0, int'(span) + 2)) - PSN_W'(1);
        end
        do @(posedge clk); while (!ack.ready);
      end else begin
        @(posedge clk);
      end
    end
  endtask

  // Answers for sent reads and atomics, some with an error record first, and a few that name no
  // open request
  task automatic answer_driver();
    forever begin
      int e;
      int k;
      int pick;
      logic [PSN_W-1:0] psn;
      logic [3:0] status;
      logic last;
      repeat ($urandom_range(1, 8)) @(posedge clk);
      e = $urandom_range(0, N_IDX - 1);
      if (ent[e].error || refilling) continue;
      k = -1;
      foreach (table_q[e][i]) begin
        if (table_q[e][i].request && !table_q[e][i].answered &&
            psn_lt(table_q[e][i].first, ent[e].sent) && (k < 0 || $urandom_range(0, 2) == 0))
          k = i;
      end
      pick = $urandom_range(0, 99);
      status = '0;
      last = 1'b1;
      if (pick < 8) psn = ent[e].next_psn + PSN_W'($urandom_range(0, 40));
      else if (k < 0) continue;
      else begin
        psn = table_q[e][k].first;
        if (pick < 11) status = 4'(CQE_REMOTE_ACCESS);
        else if (pick < 14) status = 4'(CQE_LOCAL_ACCESS);
        else if (pick < 20) begin
          status = 4'(CQE_REMOTE_ACCESS);
          last = 1'b0;
        end
      end
      answer_want <= 1'b1;
      rdone.rec_idx <= ent[e].idx;
      rdone.rec_req_psn <= psn;
      rdone.rec_status <= status;
      rdone.rec_last <= last;
      do @(posedge clk); while (rdone.rec_valid && !rdone.rec_ready);
      answer_want <= 1'b0;
    end
  endtask

  task automatic progress_driver();
    forever begin
      logic want;
      want = ($urandom_range(0, 15) == 0);
      rdone.prog_valid <= want;
      rdone.prog_idx <= ent[$urandom_range(0, N_IDX - 1)].idx;
      @(posedge clk);
    end
  endtask

  task automatic gather_driver();
    repeat (CYCLES) begin
      repeat ($urandom_range(20, 80)) @(posedge clk);
      // A local error waits a cycle in the design's queue, and the model takes it at once
      while (deferred_msgs != 0 || tx.msg_valid || refilling || tx.lerr_valid ||
             cycle - lerr_cycle < 4)
        @(posedge clk);
      fill.gather_valid <= 1'b1;
      fill.gather_idx <= ent[$urandom_range(0, N_IDX - 1)].idx;
      @(posedge clk);
      fill.gather_valid <= 1'b0;
    end
  endtask

  initial begin
    cfg = '0;
    cfg.window = 9'($urandom_range(4, 16));
    cfg.retry_timeout = 24'hFF_FFFF;
    cfg.retry_limit = 4'd7;
    tx.msg_valid = 1'b0;
    tx.adm_valid = 1'b0;
    tx.chain_valid = 1'b0;
    tx.lerr_valid = 1'b0;
    tx.msg_fence = 1'b0;
    tx.rtx_ready = 1'b1;
    tx.rtx_done = 1'b0;
    rdone.prog_valid = 1'b0;
    ack.valid = 1'b0;
    fill.fill_valid = 1'b0;
    fill.gather_valid = 1'b0;
    cqe.ready = 1'b1;
    for (int i = 0; i < N_IDX; i++) begin
      ent[i].idx = CTX_IDX_W'(i * 37 + 5);
      ent[i].pins = 0;
      ent[i].lerr_at = -100;
      msg_busy[i] = 0;
      closes_expected[i] = 0;
      closes_seen[i] = 0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int i = 0; i < N_IDX; i++) do_fill(i);
    repeat (4) @(posedge clk);

    rewind_refused = 1'b1;
    fork
      tx_driver();
      ack_driver();
      gather_driver();
      answer_driver();
      progress_driver();
      forever begin
        cqe.ready <= ($urandom_range(0, 3) != 0);
        @(posedge clk);
      end
    join_any
    disable fork;
    $display("stimulus done at cycle %0d", cycle);
    tx.msg_valid <= 1'b0;
    tx.adm_valid <= 1'b0;
    tx.chain_valid <= 1'b0;
    tx.lerr_valid <= 1'b0;
    ack.valid <= 1'b0;
    fill.gather_valid <= 1'b0;
    answer_want <= 1'b0;
    rdone.prog_valid <= 1'b0;
    tx.msg_fence <= 1'b0;
    cqe.ready <= 1'b1;
    @(posedge clk);
    // A refill cut off by the end of the stimulus leaves its fill valid, and a fill goes ahead of
    // every other source. It was taken once by now.
    fill.fill_valid <= 1'b0;
    refilling = 1'b0;

    // Drain: acknowledge everything that was sent, then flush what was never sent
    for (int round = 0; round < 4; round++) begin
      for (int e = 0; e < N_IDX; e++) begin
        logic [PSN_W-1:0] limit;
        if (!ent[e].error) begin
          logic [PSN_W-1:0] waiting[$];
          foreach (table_q[e][i]) begin
            if (table_q[e][i].request && !table_q[e][i].answered &&
                psn_lt(table_q[e][i].first, ent[e].sent))
              waiting.push_back(table_q[e][i].first);
          end
          foreach (waiting[i]) send_answer(e, waiting[i]);
        end
        limit = ent[e].sent;
        if (ent[e].error && psn_lt(ent[e].err_psn, limit)) limit = ent[e].err_psn;
        ack.valid <= 1'b1;
        ack.idx <= ent[e].idx;
        ack.conn <= ent[e].conn;
        ack.cum_psn <= limit;
        ack.nak <= 1'b0;
        do @(posedge clk); while (!ack.ready);
        ack.valid <= 1'b0;
        @(posedge clk);
        // The first PSN never chained, which may be one the stopped driver had taken
        if (!ent[e].error && psn_lt(ent[e].sent, ent[e].next_psn)) begin
          tx.lerr_valid <= 1'b1;
          tx.lerr_idx <= ent[e].idx;
          tx.lerr_psn <= ent[e].sent;
          tx.lerr_status <= CQE_HOST_ERROR;
          @(posedge clk);
          tx.lerr_valid <= 1'b0;
        end
      end
      repeat (200) @(posedge clk);
    end

    $display("drain done at cycle %0d", cycle);
    rewind_refused = 1'b0;

    // Owed resends left after the drain must all have been acknowledged meanwhile
    for (int e = 0; e < N_IDX; e++) begin
      foreach (owed_q[e][i]) begin
        if (!owed_excused(e, owed_q[e][i].psn))
          fail($sformatf("NAK resend of %h never sent", owed_q[e][i].psn));
        else naks_excused++;
      end
      owed_q[e].delete();
    end
    if (nak_resends < 30) fail($sformatf("only %0d NAK resends in the random phase", nak_resends));
    if (cuts < 10 || growths < 10) fail($sformatf("%0d window cuts and %0d growths", cuts, growths));
    if (answers_matched < 100 || answers_ignored < 10 || requests_done < 100 || fence_refusals < 5 ||
        rsp_chains < 20)
      fail($sformatf("random phase: %0d answers matched, %0d ignored, %0d reads and atomics done, %0d fence and %0d limit refusals, %0d VC 1 chains",
                     answers_matched, answers_ignored, requests_done, fence_refusals,
                     request_refusals, rsp_chains));
    $display("random phase: %0d answers matched, %0d ignored, %0d reads and atomics completed, %0d fence refusals, %0d refusals past six requests, %0d VC 1 chains",
             answers_matched, answers_ignored, requests_done, fence_refusals, request_refusals,
             rsp_chains);
    $display("random phase: %0d NAK resends, %0d excused by a later acknowledgment, %0d cuts, %0d growths, %0d admissions answered ahead of a local error",
             nak_resends, naks_excused, cuts, growths, adm_races);
    $display("random phase: a message started %0d WQE slots past the next to complete", wqe_span);
    // The table allows 15 at most, and stride-one work would stop at 7
    if (wqe_span < 10) fail($sformatf("messages started at most %0d WQE slots ahead", wqe_span));

    // Lost NAKs give one resend each, and an unsent or acknowledged PSN is ignored
    begin
      logic [PSN_W-1:0] p;
      logic [WQE_IDX_W-1:0] w;
      resend_t want[$];
      rtx_mode = RTX_NAK;
      do_fill(2, '0, 0);
      p = ent[2].next_psn;
      w = ent[2].wqe_next;
      for (int m = 0; m < 3; m++) send_msg(2, 3);
      send_chains(2);
      rtx_log.delete();
      send_ack(2, p, NAK_LOST, p + 4);
      send_ack(2, p, NAK_LOST, p + 1);
      send_ack(2, p, NAK_LOST, p + 8);
      send_ack(2, p, NAK_LOST, p + 4);
      send_ack(2, p, NAK_LOST, p + 4);
      send_ack(2, p, NAK_LOST, p + 9);
      send_ack(2, p + 2, NAK_LOST, p + 1);
      send_ack(2, p + 2, NAK_LOST, p + 2);
      repeat (50) @(posedge clk);
      want = '{'{p + 4, p + 3, w + 1}, '{p + 1, p, w}, '{p + 8, p + 6, w + 2},
               '{p + 4, p + 3, w + 1}, '{p + 4, p + 3, w + 1}, '{p + 2, p, w}};
      if (rtx_log.size() != want.size())
        fail($sformatf("%0d NAK resends, expected %0d", rtx_log.size(), want.size()));
      else begin
        foreach (want[i]) begin
          if (rtx_log[i].psn != want[i].psn || rtx_log[i].first != want[i].first ||
              rtx_log[i].wqe != want[i].wqe)
            fail($sformatf("NAK resend %0d is %h (first %h WQE %0d), expected %h (%h, %0d)", i,
                           rtx_log[i].psn, rtx_log[i].first, rtx_log[i].wqe, want[i].psn,
                           want[i].first, want[i].wqe));
        end
      end
      send_ack(2, ent[2].sent);
      repeat (20) @(posedge clk);
    end

    regroup_off = 1'b1;
    repeat (3) @(posedge clk);
    // Two operations on one entry 0 to 3 cycles apart, so that the second meets the first in each
    // write register, in the RAM and in the entry flops. The monitors judge every answer,
    // completion and resend against the model, and the results are also checked here.
    for (int gap = 0; gap < 4; gap++) begin
      logic [PSN_W-1:0] p;
      logic [WQE_IDX_W-1:0] w;
      rtx_mode = RTX_NAK;
      do_fill(1, '0, 0);
      p = ent[1].next_psn;
      w = ent[1].wqe_next;
      send_msg(1, 2);
      send_chains(1);
      repeat (6) @(posedge clk);
      cqe_log.delete();
      chain_log.delete();
      rtx_log.delete();

      // An acknowledgment that completes the head, and a message start behind it
      fork
        send_ack(1, p + 2);
        begin
          repeat (gap) @(posedge clk);
          send_msg(1, 3);
        end
      join
      repeat (20) @(posedge clk);
      expect_completions($sformatf("gap %0d: acknowledgment, then start", gap), 1, w, '{0}, '{0});

      // Two chains on one path, and an acknowledgment right behind the second
      fork
        begin
          tx.chain_valid <= 1'b1;
          tx.chain_idx <= ent[1].idx;
          tx.chain_psn <= p + 2;
          tx.chain_path <= 2'd1;
          tx.chain_vc <= 1'b0;
          do @(posedge clk); while (!tx.chain_ready);
          if (gap != 0) begin
            tx.chain_valid <= 1'b0;
            repeat (gap) @(posedge clk);
          end
          tx.chain_valid <= 1'b1;
          tx.chain_psn <= p + 3;
          do @(posedge clk); while (!tx.chain_ready);
          tx.chain_valid <= 1'b0;
        end
        begin
          repeat (gap + 2) @(posedge clk);
          send_ack(1, p + 3);
        end
      join
      void'(todo_q[1].pop_front());
      void'(todo_q[1].pop_front());
      repeat (10) @(posedge clk);
      if (chain_log.size() != 2 || chain_log[0].has || !chain_log[1].has ||
          chain_log[1].distance != CHAIN_W'(1))
        fail($sformatf("gap %0d: back-to-back chains answered %0d times", gap, chain_log.size()));

      // A lost NAK and an acknowledgment of its PSN behind it. In the next cycle the
      // acknowledgment comes before the resend pass, which is dropped.
      send_two_acks(1, p + 3, NAK_LOST, p + 3, p + 4, gap);
      repeat (20) @(posedge clk);
      if (gap == 0 && rtx_log.size() != 0) fail("resend of a PSN acknowledged right behind its NAK");
      if (rtx_log.size() > 1) fail($sformatf("gap %0d: %0d resends for one NAK", gap, rtx_log.size()));
      send_chains(1);
      send_ack(1, ent[1].sent);
      repeat (20) @(posedge clk);
      expect_completions($sformatf("gap %0d: table emptied", gap), 1, w + 1, '{0}, '{0});
    end

    // A read acknowledged and answered in consecutive cycles completes once
    for (int gap = 0; gap < 3; gap++) begin
      logic [PSN_W-1:0] p;
      logic [WQE_IDX_W-1:0] w;
      do_fill(1, '0, 0);
      p = ent[1].next_psn;
      w = ent[1].wqe_next;
      send_msg(1, 1, 8'(OP_READ_REQ));
      send_chains(1);
      cqe_log.delete();
      fork
        send_ack(1, p + 1);
        begin
          repeat (gap) @(posedge clk);
          send_answer(1, p);
        end
      join
      repeat (20) @(posedge clk);
      expect_completions($sformatf("gap %0d: read acknowledged and answered", gap), 1, w, '{0},
                         '{0});
    end

    // A resend pass that waits while its entry is refilled with another connection is dropped.
    // The model forgets the owed resends at the fill, so a resend after it fails the monitor. A
    // fill is taken ahead of a resend pass, and one that comes later than this would find the
    // resend already on its way, which the pin rules out.
    for (int gap = 0; gap < 2; gap++) begin
      logic [PSN_W-1:0] p;
      rtx_mode = RTX_NAK;
      do_fill(1, '0, 0);
      p = ent[1].next_psn;
      send_msg(1, 4);
      send_chains(1);
      rtx_log.delete();
      ack.valid <= 1'b1;
      ack.idx <= ent[1].idx;
      ack.conn <= ent[1].conn;
      ack.cum_psn <= p;
      ack.nak <= 1'b1;
      ack.nak_reason <= NAK_LOST;
      ack.nak_psn <= p + 2;
      ack.marks <= '0;
      do @(posedge clk); while (!ack.ready);
      ack.valid <= 1'b0;
      repeat (gap) @(posedge clk);
      // The table is dropped with the old connection and its pin, as an eviction would leave them
      table_q[1].delete();
      expect_q[1].delete();
      ent[1].pins = 0;
      do_fill(1, '0, 0);
      repeat (30) @(posedge clk);
      if (rtx_log.size() != 0) fail($sformatf("gap %0d: resend pass survived a refill", gap));
    end

    // Under an acknowledgment in every cycle for one entry, the completions and resends of
    // another still run, on every other cycle
    begin
      logic [PSN_W-1:0] p;
      logic [WQE_IDX_W-1:0] w;
      int flood_end;
      rtx_mode = RTX_NAK;
      do_fill(0, '0, 0);
      do_fill(1, '0, 0);
      p = ent[1].next_psn;
      w = ent[1].wqe_next;
      send_msg(1, 2);
      send_msg(1, 2);
      send_msg(1, 2);
      send_chains(1);
      cqe_log.delete();
      rtx_log.delete();
      ack.valid <= 1'b1;
      ack.idx <= ent[1].idx;
      ack.conn <= ent[1].conn;
      ack.cum_psn <= p + 4;
      ack.nak <= 1'b1;
      ack.nak_reason <= NAK_LOST;
      ack.nak_psn <= p + 5;
      ack.marks <= '0;
      do @(posedge clk); while (!ack.ready);
      ack.idx <= ent[0].idx;
      ack.conn <= ent[0].conn;
      ack.cum_psn <= ent[0].una;
      ack.nak <= 1'b0;
      ack.nak_reason <= NAK_NONE;
      repeat (60) @(posedge clk);
      flood_end = cycle;
      ack.valid <= 1'b0;
      if (cqe_log.size() != 2 || rtx_log.size() != 1 || rtx_log[0].cycle > flood_end)
        fail($sformatf("flood: %0d completions and %0d resends during 60 acknowledgments",
                       cqe_log.size(), rtx_log.size()));
      expect_completions("flood", 1, w, '{0, 1}, '{0, 0});
      send_ack(1, ent[1].sent);
      repeat (20) @(posedge clk);
      cqe_log.delete();
    end
    regroup_off = 1'b0;

    // Window cuts and growth, with the numbers worked by hand
    begin
      logic [PSN_W-1:0] p;
      cfg.window = 9'd16;
      do_fill(2, '0, 0);
      p = ent[2].next_psn;
      send_msg(2, 6);
      send_msg(2, 6);
      send_chains(2);
      send_ack(2, p + 1, NAK_NONE, '0, 4'b0010);
      expect_cwnd(2, 8);
      send_ack(2, p + 2, NAK_NONE, '0, 4'b0001);
      expect_cwnd(2, 8);
      send_ack(2, p + 12);
      expect_cwnd(2, 9);
      send_msg(2, 6);
      send_chains(2);
      send_ack(2, p + 12, NAK_NONE, '0, 4'b1000);
      expect_cwnd(2, 4);
      send_ack(2, p + 18);
      expect_cwnd(2, 5);
      repeat (20) @(posedge clk);
    end

    // Pacing holds from each packet until pace_gap cycles after it
    begin
      logic [PSN_W-1:0] p;
      int last_chain;
      cfg.window = 9'd4;
      do_fill(0, 16'd300, 0);
      p = ent[0].next_psn;
      send_msg(0, 2);
      hold_log.delete();
      send_chains(0, 50);
      last_chain = chain_cycle;
      repeat (300 + TIMER_SLACK + 20) @(posedge clk);
      if (hold_log.size() != 2 || !hold_log[0].block || hold_log[1].block ||
          hold_log[0].conn != ent[0].conn || hold_log[1].conn != ent[0].conn)
        fail($sformatf("pacing gave %0d block and unblock events", hold_log.size()));
      else if (hold_log[1].cycle - last_chain < 300 ||
               hold_log[1].cycle - last_chain > 300 + TIMER_SLACK)
        fail($sformatf("pacing released %0d cycles after the last packet",
                       hold_log[1].cycle - last_chain));
      else $display("pacing: released %0d cycles after the last packet, gap 300",
                    hold_log[1].cycle - last_chain);
      send_ack(0, p + 2);
      repeat (20) @(posedge clk);

      // Five PSNs reserved against a window of four, then three acknowledged
      do_fill(0, '0, 0);
      p = ent[0].next_psn;
      hold_log.delete();
      send_msg(0, 5);
      repeat (5) @(posedge clk);
      if (hold_log.size() != 1 || !hold_log[0].block) fail("full window did not block");
      send_chains(0);
      send_ack(0, p + 1);
      repeat (5) @(posedge clk);
      if (hold_log.size() != 1) fail("window of four with four outstanding unblocked");
      send_ack(0, p + 2);
      repeat (5) @(posedge clk);
      if (hold_log.size() != 2 || hold_log[1].block) fail("open window did not unblock");
      send_ack(0, p + 5);
      cfg.window = 9'd16;
      repeat (20) @(posedge clk);
    end

    // Timeouts: one connection sends three messages and hears nothing back
    rtx_mode = RTX_TIMER;
    cfg.retry_timeout = 24'd300;
    cfg.retry_limit = 4'd2;
    timeout_entry = 1;
    do_fill(1);
    ent[1].resends = 0;
    for (int m = 0; m < 3; m++) send_msg(1, 2);
    send_chains(1);

    // First resend, then progress on one packet restarts the count. The acknowledgment follows
    // the first resend at once, so that it cannot meet the second timeout on its way.
    for (int i = 0; i < 700 && ent[1].resends == 0; i++) @(posedge clk);
    if (ent[1].resends == 0) fail("no resend after the timeout");
    send_ack(1, ent[1].una + 1'b1);
    repeat (3000) @(posedge clk);
    if (!ent[1].error) fail("retry limit not reached");
    repeat (200) @(posedge clk);

    // The refused PSN goes again after the backoff, one refusal waits at a time, and refusals do
    // not hold off the retry timer
    begin
      logic [PSN_W-1:0] p;
      logic [WQE_IDX_W-1:0] w;
      int refused_at;
      int start;
      rtx_mode = RTX_LOG;
      cfg.retry_timeout = 24'd3000;
      cfg.retry_limit = 4'd3;
      cfg.backoff = 16'd400;
      timeout_entry = 3;
      do_fill(3);
      p = ent[3].next_psn;
      w = ent[3].wqe_next;
      send_msg(3, 4);
      send_chains(3);
      start = ent[3].timer_start;
      rtx_log.delete();
      send_ack(3, p, NAK_RETRY_LATER, p + 1);
      refused_at = ack_cycle;
      send_ack(3, p, NAK_RETRY_LATER, p + 2);
      repeat (400 + TIMER_SLACK + 300) @(posedge clk);
      if (rtx_log.size() != 1) fail($sformatf("%0d resends after two refusals", rtx_log.size()));
      else if (rtx_log[0].psn != PSN_W'(p + 1) || rtx_log[0].first != p || rtx_log[0].wqe != w)
        fail("retry-later resend names the wrong packet");
      else if (rtx_log[0].cycle - refused_at < 400 || rtx_log[0].cycle - refused_at > 400 + TIMER_SLACK)
        fail($sformatf("retry-later resend %0d cycles after the refusal, backoff 400",
                       rtx_log[0].cycle - refused_at));
      else $display("backoff: resend %0d cycles after the refusal, backoff 400",
                    rtx_log[0].cycle - refused_at);

      send_ack(3, p, NAK_RETRY_LATER, p + 2);
      refused_at = ack_cycle;
      repeat (400 + TIMER_SLACK) @(posedge clk);
      if (rtx_log.size() != 2 || rtx_log[1].psn != PSN_W'(p + 2) ||
          rtx_log[1].cycle - refused_at < 400 || rtx_log[1].cycle - refused_at > 400 + TIMER_SLACK)
        fail($sformatf("second refusal: %0d resends, the last %0d cycles after the refusal",
                       rtx_log.size(), rtx_log[rtx_log.size()-1].cycle - refused_at));

      // A peer that refuses una for ever
      while (!ent[3].error && cycle - start < 5 * (3000 + TIMER_SLACK)) begin
        send_ack(3, p, NAK_RETRY_LATER, p);
        repeat (250) @(posedge clk);
      end
      if (!ent[3].error) fail("endless refusals never reached the retry limit");
      else if (cycle - start < 4 * 3000) fail("retry limit before four timeouts");
      send_ack(3, p + 4);
      repeat (100) @(posedge clk);
    end


    // Reads and atomics: six of the eight slots, fenced starts, answers and their errors
    rtx_mode = RTX_LOG;
    cfg.retry_timeout = 24'hFF_FFFF;
    cfg.retry_limit = 4'd7;
    begin
      logic [PSN_W-1:0] p;
      int w;
      int closes;
      do_fill(2, '0, 0);
      p = ent[2].next_psn;
      w = int'(ent[2].wqe_next);
      closes = closes_seen[2];
      cqe_log.delete();
      for (int m = 0; m < 6; m++) begin
        send_msg(2, 1, (m % 3 == 2) ? 8'(OP_CMP_SWAP) : 8'(OP_READ_REQ));
        if (!last_msg_ok) fail($sformatf("request %0d of six refused", m));
      end
      send_msg(2, 1, 8'(OP_FETCH_ADD));
      if (last_msg_ok || last_msg_fence) fail("seventh request not refused as a full table");
      send_msg(2, 1);
      send_msg(2, 1);
      if (!last_msg_ok) fail("write into the last two slots refused");
      send_msg(2, 1);
      if (last_msg_ok || last_msg_fence) fail("ninth message not refused");
      send_msg(2, 1, 8'(OP_WRITE), 1'b1);
      if (last_msg_ok || !last_msg_fence) fail("fenced write behind open reads not refused");
      send_chains(2);
      send_ack(2, p + 8);
      repeat (20) @(posedge clk);
      if (cqe_log.size() != 0) fail("reads completed before their answers");
      send_answer(2, p + 1);
      repeat (20) @(posedge clk);
      if (cqe_log.size() != 0) fail("answer overtook an unanswered read");
      send_answer(2, p);
      send_answer(2, p + 2, 4'(CQE_LOCAL_ACCESS), 1'b0);
      repeat (20) @(posedge clk);
      if (ent[2].error) fail("an error record without last moved the connection to error");
      send_answer(2, p + 2);
      repeat (30) @(posedge clk);
      expect_completions("six requests", 2, w, '{0, 1, 2, 3, 4, 5, 7, 8}, '{0, 0, 4, 3, 3, 3, 3, 3});
      if (closes_seen[2] != closes + 1) fail("failed answer did not close the entry once");
    end

    // A fenced start blocks its connection until the last read completes
    begin
      logic [PSN_W-1:0] p;
      int w;
      do_fill(2, '0, 0);
      p = ent[2].next_psn;
      w = int'(ent[2].wqe_next);
      cqe_log.delete();
      send_msg(2, 1, 8'(OP_READ_REQ));
      send_chains(2);
      hold_log.delete();
      send_msg(2, 2, 8'(OP_WRITE), 1'b1);
      if (last_msg_ok || !last_msg_fence) fail("fenced write not refused");
      if (hold_log.size() != 1 || !hold_log[0].block || hold_log[0].conn != ent[2].conn)
        fail("fence refusal did not block the connection");
      send_ack(2, p + 1);
      repeat (20) @(posedge clk);
      if (hold_log.size() != 1 || cqe_log.size() != 0) fail("acknowledged read completed unanswered");
      send_answer(2, p);
      repeat (20) @(posedge clk);
      if (hold_log.size() != 2 || hold_log[1].block) fail("last read completed without an unblock");
      send_msg(2, 2, 8'(OP_WRITE), 1'b1);
      if (!last_msg_ok || last_msg_fence) fail("fenced write refused with no read open");
      send_chains(2);
      send_ack(2, p + 3);
      repeat (20) @(posedge clk);
      expect_completions("fence", 2, w, '{0, 2}, '{0, 0});
    end

    // An answer acknowledges its request PSN and every earlier one, and one that names no open
    // read acknowledges nothing
    begin
      logic [PSN_W-1:0] p;
      int w;
      do_fill(2, '0, 0);
      p = ent[2].next_psn;
      w = int'(ent[2].wqe_next);
      cqe_log.delete();
      send_msg(2, 3);
      send_msg(2, 1, 8'(OP_READ_REQ));
      send_msg(2, 1);
      send_chains(2);
      send_answer(2, p + 4);
      send_answer(2, p + 50);
      send_answer(2, p + 1);
      repeat (20) @(posedge clk);
      if (cqe_log.size() != 0 || ent[2].una != p) fail("an answer naming no read acknowledged");
      send_answer(2, p + 3);
      repeat (20) @(posedge clk);
      if (ent[2].una != PSN_W'(p + 4))
        fail($sformatf("answer did not acknowledge up to its request (una +%0d, %0d messages, sent +%0d)",
                       ent[2].una - p, table_q[2].size(), ent[2].sent - p));
      expect_cwnd(2, 0);
      expect_completions("answer as acknowledgment", 2, w, '{0, 1}, '{0, 0});
      send_ack(2, p + 5);
      repeat (20) @(posedge clk);
      expect_completions("write after the read", 2, w, '{2}, '{0});
    end

    // An access NAK on a request, and an error packet followed by the last record
    begin
      logic [PSN_W-1:0] p;
      int w;
      int closes;
      do_fill(2, '0, 0);
      p = ent[2].next_psn;
      w = int'(ent[2].wqe_next);
      closes = closes_seen[2];
      cqe_log.delete();
      send_msg(2, 1, 8'(OP_FETCH_ADD));
      send_msg(2, 1);
      send_chains(2);
      send_ack(2, p, NAK_ACCESS, p);
      repeat (20) @(posedge clk);
      expect_completions("access NAK", 2, w, '{0, 1}, '{1, 3});
      if (closes_seen[2] != closes + 1) fail("access NAK did not close the entry once");

      do_fill(2, '0, 0);
      p = ent[2].next_psn;
      w = int'(ent[2].wqe_next);
      closes = closes_seen[2];
      send_msg(2, 1, 8'(OP_READ_REQ));
      send_msg(2, 1, 8'(OP_READ_REQ));
      send_chains(2);
      send_answer(2, p, 4'(CQE_REMOTE_ACCESS), 1'b0);
      send_answer(2, p, 4'(CQE_LOCAL_ACCESS), 1'b0);
      send_answer(2, p);
      repeat (20) @(posedge clk);
      expect_completions("error packet", 2, w, '{0, 1}, '{1, 3});
      if (closes_seen[2] != closes + 1) fail("error packet did not close the entry once");
    end

    // VC 1 chains are their own, and do not count as sent request PSNs
    begin
      logic [PSN_W-1:0] p;
      logic [PSN_W-1:0] q;
      do_fill(0, '0, 0);
      p = ent[0].next_psn;
      q = p + 24'h12_3456;
      regroup_off = 1'b1;
      repeat (2) @(posedge clk);
      send_msg(0, 6);
      chain_log.delete();
      send_chain(0, q, 2'd1, 1'b1);
      send_chain(0, q + 3, 2'd1, 1'b1);
      send_chain(0, p, 2'd1, 1'b0);
      send_chain(0, q + 1, 2'd2, 1'b1);
      send_chain(0, p + 1, 2'd1, 1'b0);
      send_chain(0, p + 10, 2'd3, 1'b1);
      if (chain_log.size() != 6 || chain_log[0].has || !chain_log[1].has ||
          chain_log[1].distance != 9'd3 || chain_log[2].has || chain_log[3].has ||
          !chain_log[4].has || chain_log[4].distance != 9'd1 || chain_log[5].has)
        fail("VC 1 chains");
      regroup_off = 1'b0;
      rtx_log.delete();
      send_ack(0, p, NAK_LOST, p + 4);
      repeat (30) @(posedge clk);
      if (rtx_log.size() != 0) fail("a VC 1 chain made an unsent request PSN resendable");
      while (todo_q[0].size() != 0 && todo_q[0][0] != PSN_W'(p + 2)) void'(todo_q[0].pop_front());
      send_chains(0);
      send_ack(0, p + 6);
      repeat (20) @(posedge clk);
    end

    // The timer resends an acknowledged read that waits for its answer, response progress renews
    // it, and the retry limit fails that read
    begin
      logic [PSN_W-1:0] p;
      int w;
      int start;
      int closes;
      rtx_mode = RTX_LOG;
      cfg.retry_timeout = 24'd300;
      cfg.retry_limit = 4'd2;
      timeout_entry = 1;
      do_fill(1, '0, 0);
      p = ent[1].next_psn;
      w = int'(ent[1].wqe_next);
      closes = closes_seen[1];
      send_msg(1, 2);
      send_msg(1, 1, 8'(OP_READ_REQ));
      send_msg(1, 1);
      send_chains(1);
      rtx_log.delete();
      cqe_log.delete();
      send_ack(1, p + 4);
      start = ack_cycle;
      repeat (300 + TIMER_SLACK + 20) @(posedge clk);
      if (rtx_log.size() != 1) fail($sformatf("%0d resends for an unanswered read", rtx_log.size()));
      else if (rtx_log[0].psn != PSN_W'(p + 2) || rtx_log[0].first != PSN_W'(p + 2) ||
               rtx_log[0].wqe != WQE_IDX_W'(w + 1))
        fail("timer resend names the wrong request");
      else if (rtx_log[0].cycle - start < 300 || rtx_log[0].cycle - start > 300 + TIMER_SLACK)
        fail($sformatf("read resent %0d cycles after its acknowledgment", rtx_log[0].cycle - start));
      else $display("read timer: resent %0d cycles after its acknowledgment",
                    rtx_log[0].cycle - start);
      repeat (100) @(posedge clk);
      rdone.prog_valid <= 1'b1;
      rdone.prog_idx <= ent[1].idx;
      @(posedge clk);
      rdone.prog_valid <= 1'b0;
      start = cycle;
      repeat (300 + TIMER_SLACK) @(posedge clk);
      if (rtx_log.size() != 2 || rtx_log[1].psn != PSN_W'(p + 2) || rtx_log[1].cycle - start < 300)
        fail("response progress did not renew the timer");
      repeat (4 * (300 + TIMER_SLACK)) @(posedge clk);
      if (rtx_log.size() != 3) fail($sformatf("%0d resends before the retry limit, expected 3", rtx_log.size()));
      expect_completions("read retry limit", 1, w, '{0, 1, 2}, '{0, 2, 3});
      if (closes_seen[1] != closes + 1) fail("retry limit did not close the entry once");
    end

    // Response progress keeps the timer of a waiting read renewed while acknowledgments hold the
    // pipeline and events for other entries arrive in the same bursts
    begin
      logic [PSN_W-1:0] p;
      rtx_mode = RTX_LOG;
      cfg.retry_timeout = 24'd300;
      cfg.retry_limit = 4'd7;
      timeout_entry = 1;
      do_fill(1, '0, 0);
      p = ent[1].next_psn;
      send_msg(1, 1, 8'(OP_READ_REQ));
      send_chains(1);
      send_ack(1, p + 1);
      rtx_log.delete();
      for (int burst = 0; burst < 10; burst++) begin
        ack.valid <= 1'b1;
        ack.idx <= ent[0].idx;
        ack.conn <= ent[0].conn ^ 16'h1;
        ack.cum_psn <= ent[0].una;
        ack.nak <= 1'b0;
        ack.nak_reason <= NAK_NONE;
        ack.marks <= '0;
        for (int k = 0; k < 8; k++) begin
          rdone.prog_valid <= (k < 6);
          rdone.prog_idx <= (k == 5) ? ent[1].idx : CTX_IDX_W'(200 + k);
          @(posedge clk);
        end
        ack.valid <= 1'b0;
        rdone.prog_valid <= 1'b0;
        repeat (92) @(posedge clk);
      end
      if (rtx_log.size() != 0)
        fail($sformatf("%0d timer resends while response progress kept coming", rtx_log.size()));
      else $display("progress bursts: no timer resend in 1,000 cycles, timeout 300");
      send_answer(1, p);
      repeat (20) @(posedge clk);
    end

    // A packet lost before a failed message is still resent by the timer
    begin
      logic [PSN_W-1:0] p;
      int w;
      int start;
      do_fill(1, '0, 0);
      p = ent[1].next_psn;
      w = int'(ent[1].wqe_next);
      send_msg(1, 1);
      send_msg(1, 1, 8'(OP_FETCH_ADD));
      void'(todo_q[1].pop_front());
      send_chain(1, p, 2'd0, 1'b0);
      start = cycle;
      tx.lerr_valid <= 1'b1;
      tx.lerr_idx <= ent[1].idx;
      tx.lerr_psn <= PSN_W'(p + 1);
      tx.lerr_status <= CQE_INVALID;
      @(posedge clk);
      tx.lerr_valid <= 1'b0;
      rtx_log.delete();
      cqe_log.delete();
      repeat (300 + TIMER_SLACK + 20) @(posedge clk);
      if (rtx_log.size() != 1 || rtx_log[0].psn != p || rtx_log[0].first != p ||
          rtx_log[0].wqe != WQE_IDX_W'(w))
        fail($sformatf("%0d timer resends of the packet before a failed message", rtx_log.size()));
      else if (rtx_log[0].cycle - start < 300 || rtx_log[0].cycle - start > 300 + TIMER_SLACK + 4)
        fail($sformatf("packet before a failed message resent after %0d cycles",
                       rtx_log[0].cycle - start));
      send_ack(1, PSN_W'(p + 1));
      repeat (400) @(posedge clk);
      if (rtx_log.size() != 1) fail("timer resent after the acknowledgment in error");
      expect_completions("timer in error", 1, w, '{0, 1}, '{0, 6});
    end

    // Completion index travels with the record
    final_gather = 1'b1;
    for (int e = 0; e < N_IDX; e++) begin
      fill.gather_valid <= 1'b1;
      fill.gather_idx <= ent[e].idx;
      @(posedge clk);
      fill.gather_valid <= 1'b0;
      repeat (3) @(posedge clk);
    end

    for (int e = 0; e < N_IDX; e++) begin
      if (table_q[e].size() != 0) fail($sformatf("entry %0d left %0d messages", e, table_q[e].size()));
      if (expect_q[e].size() != 0) fail($sformatf("entry %0d missing %0d completions", e, expect_q[e].size()));
      if (ent[e].pins != 0) fail($sformatf("entry %0d holds %0d pins", e, ent[e].pins));
    end
    if (cqes_seen < 100) fail($sformatf("only %0d completions", cqes_seen));
    for (int e = 0; e < N_IDX; e++) begin
      if (closes_seen[e] != closes_expected[e])
        fail($sformatf("entry %0d closed %0d times, moved to error %0d times", e, closes_seen[e],
                       closes_expected[e]));
    end

    // Every timeout either resends or fails the connection, and each is counted once
    // The timer phase ends in one retry-limit expiry, and the backoff phase in the second
    // and the read timer case in the third
    if (timeout_events != resends_total + 1 || exceeded_total != 3)
      fail($sformatf("%0d timeout events for %0d resends and %0d retry-limit failures",
                     timeout_events, resends_total, exceeded_total));
    $display("qh_rel unit test: %0d completions, %0d errors", cqes_seen, errors);
    if (errors == 0) $display("PASS tb_qh_rel");
    else $display("FAIL tb_qh_rel");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (CYCLES * 20) @(posedge clk);
    $display("FAIL tb_qh_rel: watchdog (msg %b adm %b chain %b ack %b pending %0d)", tx.msg_valid, tx.adm_valid, tx.chain_valid, ack.valid, $countones(dut.u_pick.pending));
    $finish;
  end

endmodule
