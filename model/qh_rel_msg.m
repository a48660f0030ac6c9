-- Qinghai-RNIC reliability protocol, message level, two nodes over two lossy paths

const
  PSN_N: 8;
  WIN: 4;
  NPATH: 2;
  PATH_CAP: 2;
  ACK_CAP: 1;
  NMSG: 2;
  WRITE_PKTS: 2;
  READ_PKTS: 2;
  RESP_ENTRIES: 1;
  RETRY_LIMIT: 1;
  START_PSN: 6;
  -- Completion records a receiver can park, 64 in the design. Two are enough for the last one to
  -- be kept for the packet at the cumulative point. The pool is shared with other connections,
  -- which may hold all but one record, at most MAX_CROWD times per run.
  POOL: 2;
  MAX_CROWD: 1;

  -- Switches for the review cases. The shipped setting is the protocol we build.
  SHARED_SPACE: false;
  BIDIR_READS: false;
  HOLD_READS: true;
  RESERVE_CUM: true;
  LOSSY: true;
  TIMER_ANYTIME: true;
  ONE_REFUSAL: true;

  -- Per run, at most this many packets or acknowledgments are lost, and the timer expires at
  -- most this many times while traffic is still moving. Without the bounds the run takes hours.
  MAX_LOSS: 2;
  MAX_EARLY: 1;

type
  node_t: 0..1;
  space_t: 0..1;
  vc_t: 0..1;
  psn_t: 0..PSN_N-1;
  dist_t: 0..PSN_N;
  path_t: 0..NPATH-1;
  msg_t: 0..NMSG-1;
  count_t: 0..NMSG;
  off_t: 0..1;
  npkt_t: 0..2;
  slot_t: 0..PATH_CAP-1;
  fill_t: 0..PATH_CAP;
  aslot_t: 0..ACK_CAP-1;
  afill_t: 0..ACK_CAP;
  place_t: 0..2;
  retry_t: 0..RETRY_LIMIT;
  entries_t: 0..RESP_ENTRIES;
  pool_t: 0..POOL;
  crowd_t: 0..MAX_CROWD;
  table_t: 0..1;
  loss_t: 0..MAX_LOSS;
  early_t: 0..MAX_EARLY;

  kind_t: enum {K_NONE, K_WRITE, K_READ, K_ATOMIC, K_RESP};
  reason_t: enum {R_LOST, R_RETRY};
  mstate_t: enum {M_IDLE, M_QUEUED, M_SENDING, M_SENT, M_ACKED, M_DONE, M_FAILED};
  estate_t: enum {E_NONE, E_HELD, E_READY, E_EXEC, E_FREE};

  -- Data packet: prev is the PSN of the packet sent before it on the same path and VC
  pkt_t: record
    space: space_t;
    vc: vc_t;
    psn: psn_t;
    prev: psn_t;
    kind: kind_t;
    m: msg_t;
    off: off_t;
    last: boolean;
  end;

  ack_t: record
    space: space_t;
    cum: psn_t;
    nak: boolean;
    reason: reason_t;
    npsn: psn_t;
  end;

  fifo_t: record
    cnt: fill_t;
    q: array [slot_t] of pkt_t;
  end;

  acks_t: record
    cnt: afill_t;
    q: array [aslot_t] of ack_t;
  end;

  seq_t: record
    next: psn_t;
    una: psn_t;
    retries: retry_t;
    failed: boolean;
    rtx: array [psn_t] of boolean;
    rnr: array [psn_t] of boolean;
  end;

  cur_t: record
    busy: boolean;
    tab: table_t;
    m: msg_t;
    off: off_t;
  end;

  smsg_t: record
    state: mstate_t;
    first: psn_t;
  end;

  rinfo_t: record
    kind: kind_t;
    m: msg_t;
    off: off_t;
    last: boolean;
  end;

  rcv_t: record
    epsn: psn_t;
    recv: array [psn_t] of boolean;
    placed: array [psn_t] of boolean;
    info: array [psn_t] of rinfo_t;
    ack_pend: boolean;
    nak: boolean;
    nak_reason: reason_t;
    nak_psn: psn_t;
  end;

  loc_t: record
    found: boolean;
    tab: table_t;
    m: msg_t;
    off: off_t;
  end;

var
  path: array [node_t] of array [path_t] of fifo_t;
  ackch: array [node_t] of acks_t;
  seq: array [node_t] of array [space_t] of seq_t;
  cur: array [node_t] of array [space_t] of cur_t;
  chain: array [node_t] of array [vc_t] of array [path_t] of psn_t;
  req: array [node_t] of array [msg_t] of smsg_t;
  rsp: array [node_t] of array [msg_t] of smsg_t;
  comp: array [node_t] of count_t;
  rcv: array [node_t] of array [space_t] of rcv_t;
  rent: array [node_t] of array [msg_t] of estate_t;
  rpsn: array [node_t] of array [msg_t] of psn_t;
  rused: array [node_t] of entries_t;
  pool: array [node_t] of pool_t;
  crowded: array [node_t] of boolean;
  crowds: crowd_t;
  losses: loss_t;
  early: early_t;

  -- Ghost state for the checks
  wplaced: array [node_t] of array [msg_t] of array [off_t] of place_t;
  rplaced: array [node_t] of array [msg_t] of array [off_t] of place_t;
  aexec: array [node_t] of array [msg_t] of place_t;
  rspdone: array [node_t] of array [msg_t] of boolean;
  notified: array [node_t] of array [msg_t] of boolean;

-- PSN arithmetic

function pd(a: psn_t; b: psn_t): psn_t;
begin
  return (a + PSN_N - b) % PSN_N;
end;

function padd(a: psn_t; d: dist_t): psn_t;
begin
  return (a + d) % PSN_N;
end;

-- Workload

function wl_count(n: node_t): count_t;
begin
  if BIDIR_READS then
    return 2;
  end;
  if n = 0 then
    return NMSG;
  end;
  return 0;
end;

function wl_kind(n: node_t; m: msg_t): kind_t;
begin
  if m >= wl_count(n) then
    return K_NONE;
  end;
  if BIDIR_READS then
    return K_READ;
  end;
  if m = 0 then
    return K_WRITE;
  elsif m = 1 then
    return K_READ;
  end;
  return K_ATOMIC;
end;

function req_npkts(n: node_t; m: msg_t): npkt_t;
begin
  if wl_kind(n, m) = K_WRITE then
    return WRITE_PKTS;
  end;
  return 1;
end;

-- Response to request m of node n
function rsp_npkts(n: node_t; m: msg_t): npkt_t;
begin
  if wl_kind(n, m) = K_READ & !BIDIR_READS then
    return READ_PKTS;
  end;
  return 1;
end;

function rsp_space(): space_t;
begin
  if SHARED_SPACE then
    return 0;
  end;
  return 1;
end;

function is_request(k: kind_t): boolean;
begin
  return k = K_READ | k = K_ATOMIC;
end;

-- Packets that need a completion record: the last packet of a write with notification, a
-- request, and every response packet, which parks a record when it fails its local check
function needs_record(k: pkt_t): boolean;
begin
  return (k.kind = K_WRITE & k.last) | is_request(k.kind) | k.kind = K_RESP;
end;

-- The last free record is kept for the packet at the cumulative point
function pool_room(n: node_t; at_epsn: boolean): boolean;
var held: 0..2 * POOL;
begin
  held := pool[n];
  if crowded[n] then
    held := held + POOL - 1;
  end;
  if at_epsn then
    return held < POOL;
  end;
  return held + 1 < POOL;
end;

-- Sender helpers

function outstanding(n: node_t; s: space_t): psn_t;
begin
  return pd(seq[n][s].next, seq[n][s].una);
end;

function tab_npkts(n: node_t; t: table_t; m: msg_t): npkt_t;
begin
  if t = 0 then
    return req_npkts(n, m);
  end;
  return rsp_npkts(1 - n, m);
end;

function tab_space(t: table_t): space_t;
begin
  if t = 0 then
    return 0;
  end;
  return rsp_space();
end;

function tab_state(n: node_t; t: table_t; m: msg_t): mstate_t;
begin
  if t = 0 then
    return req[n][m].state;
  end;
  return rsp[n][m].state;
end;

function tab_first(n: node_t; t: table_t; m: msg_t): psn_t;
begin
  if t = 0 then
    return req[n][m].first;
  end;
  return rsp[n][m].first;
end;

-- Message that owns PSN q of space s, among messages not yet acknowledged
function locate(n: node_t; s: space_t; q: psn_t): loc_t;
var l: loc_t;
var st: mstate_t;
begin
  undefine l;
  l.found := false;
  for t: table_t do
    if tab_space(t) = s then
      for m: msg_t do
        st := tab_state(n, t, m);
        if (st = M_SENDING | st = M_SENT) & pd(q, tab_first(n, t, m)) < tab_npkts(n, t, m) then
          l.found := true;
          l.tab := t;
          l.m := m;
          l.off := pd(q, tab_first(n, t, m));
        end;
      end;
    end;
  end;
  return l;
end;

-- A new PSN may be issued only while no copy of an old packet or acknowledgment could
-- alias it. This bounds packet lifetime, as the 2^23 half-space does in the chip.
function lifetime_ok(n: node_t; s: space_t): boolean;
var after: psn_t;
begin
  after := padd(seq[n][s].next, 1);
  for p: path_t do
    for i: slot_t do
      if i < path[n][p].cnt then
        if path[n][p].q[i].space = s & pd(after, path[n][p].q[i].psn) > 4 then
          return false;
        end;
      end;
    end;
  end;
  for i: aslot_t do
    if i < ackch[1 - n].cnt then
      if ackch[1 - n].q[i].space = s then
        if pd(after, ackch[1 - n].q[i].cum) > 5 then
          return false;
        end;
        if ackch[1 - n].q[i].nak then
          if pd(after, ackch[1 - n].q[i].npsn) > 5 then
            return false;
          end;
        end;
      end;
    end;
  end;
  return true;
end;

function window_open(n: node_t; s: space_t): boolean;
begin
  return !seq[n][s].failed & outstanding(n, s) < WIN & lifetime_ok(n, s);
end;

function next_req(n: node_t): count_t;
var r: count_t;
begin
  r := NMSG;
  for m: msg_t do
    if r = NMSG & req[n][m].state = M_QUEUED then
      r := m;
    end;
  end;
  return r;
end;

function next_rsp(n: node_t): count_t;
var r: count_t;
begin
  r := NMSG;
  for m: msg_t do
    if r = NMSG & rsp[n][m].state = M_QUEUED then
      r := m;
    end;
  end;
  return r;
end;

function awaiting_response(n: node_t): boolean;
begin
  return exists m: msg_t do
    (req[n][m].state = M_SENT | req[n][m].state = M_ACKED) & is_request(wl_kind(n, m)) & !rspdone[n][m]
  endexists;
end;

function can_complete(n: node_t): boolean;
begin
  return comp[n] < NMSG & req[n][comp[n]].state = M_ACKED &
    (wl_kind(n, comp[n]) = K_WRITE | rspdone[n][comp[n]]);
end;

function resolved(): boolean;
begin
  return forall n: node_t do forall m: msg_t do
    req[n][m].state = M_IDLE | req[n][m].state = M_DONE | req[n][m].state = M_FAILED
  endforall endforall;
end;

-- Nothing can move except a timer
function quiet(): boolean;
begin
  return forall n: node_t do
    !can_complete(n) & ackch[n].cnt = 0 &
    (forall p: path_t do path[n][p].cnt = 0 endforall) &
    (forall s: space_t do
       !rcv[n][s].ack_pend & !rcv[n][s].nak &
       (forall q: psn_t do !seq[n][s].rtx[q] endforall) &
       (!window_open(n, s) | (!cur[n][s].busy &
         (next_req(n) = NMSG | tab_space(0) != s) & (next_rsp(n) = NMSG | tab_space(1) != s)))
     endforall) &
    (HOLD_READS | forall m: msg_t do rent[n][m] != E_HELD & rent[n][m] != E_READY endforall)
  endforall;
end;

function entries_held(n: node_t): entries_t;
var c: 0..NMSG;
begin
  c := 0;
  for m: msg_t do
    if rent[n][m] = E_HELD | rent[n][m] = E_READY | rent[n][m] = E_EXEC then
      c := c + 1;
    end;
  end;
  return c;
end;

procedure push_ack(n: node_t; s: space_t);
var a: ack_t;
begin
  undefine a;
  a.space := s;
  a.cum := rcv[n][s].epsn;
  a.nak := rcv[n][s].nak;
  if rcv[n][s].nak then
    a.reason := rcv[n][s].nak_reason;
    a.npsn := rcv[n][s].nak_psn;
  end;
  ackch[n].q[ackch[n].cnt] := a;
  ackch[n].cnt := ackch[n].cnt + 1;
  rcv[n][s].ack_pend := false;
  rcv[n][s].nak := false;
  undefine rcv[n][s].nak_reason;
  undefine rcv[n][s].nak_psn;
end;

procedure post_nak(n: node_t; s: space_t; r: reason_t; q: psn_t);
begin
  -- One NAK waits per connection; a second is dropped and the timer recovers it
  if !rcv[n][s].nak then
    rcv[n][s].nak := true;
    rcv[n][s].nak_reason := r;
    rcv[n][s].nak_psn := q;
  end;
end;

procedure free_entry(d: node_t; m: msg_t);
begin
  assert rent[d][m] = E_EXEC "responder entry freed twice";
  rent[d][m] := E_FREE;
  rused[d] := rused[d] - 1;
  undefine rpsn[d][m];
end;

procedure fail_seq(n: node_t; s: space_t);
begin
  seq[n][s].failed := true;
  for q: psn_t do
    seq[n][s].rtx[q] := false;
    seq[n][s].rnr[q] := false;
  end;
  cur[n][s].busy := false;
  undefine cur[n][s].tab;
  undefine cur[n][s].m;
  undefine cur[n][s].off;
  if s = 0 then
    for m: msg_t do
      if req[n][m].state != M_IDLE & req[n][m].state != M_DONE then
        req[n][m].state := M_FAILED;
      end;
    end;
    comp[n] := NMSG;
  end;
  if s = rsp_space() then
    for m: msg_t do
      if rsp[n][m].state != M_IDLE & rsp[n][m].state != M_DONE & rsp[n][m].state != M_FAILED then
        rsp[n][m].state := M_FAILED;
        free_entry(n, m);
      end;
    end;
  end;
end;

procedure send_pkt(n: node_t; p: path_t; s: space_t; t: table_t; m: msg_t; off: off_t; q: psn_t);
var k: pkt_t;
begin
  undefine k;
  k.space := s;
  if t = 0 then
    k.kind := wl_kind(n, m);
    k.vc := 0;
  else
    k.kind := K_RESP;
    k.vc := 1;
  end;
  k.psn := q;
  if !isundefined(chain[n][k.vc][p]) then
    k.prev := chain[n][k.vc][p];
  end;
  k.m := m;
  k.off := off;
  k.last := (off + 1 = tab_npkts(n, t, m));
  chain[n][k.vc][p] := q;
  path[n][p].q[path[n][p].cnt] := k;
  path[n][p].cnt := path[n][p].cnt + 1;
end;

procedure init_state();
var s0: psn_t;
begin
  undefine path;
  undefine ackch;
  undefine seq;
  undefine cur;
  undefine chain;
  undefine req;
  undefine rsp;
  undefine rcv;
  undefine rpsn;
  for n: node_t do
    for p: path_t do
      path[n][p].cnt := 0;
    end;
    ackch[n].cnt := 0;
    for s: space_t do
      if s = 0 then
        s0 := START_PSN;
      else
        s0 := padd(START_PSN, 1);
      end;
      seq[n][s].next := s0;
      seq[n][s].una := s0;
      seq[n][s].retries := 0;
      seq[n][s].failed := false;
      cur[n][s].busy := false;
      rcv[n][s].epsn := s0;
      rcv[n][s].ack_pend := false;
      rcv[n][s].nak := false;
      for q: psn_t do
        seq[n][s].rtx[q] := false;
        seq[n][s].rnr[q] := false;
        rcv[n][s].recv[q] := false;
        rcv[n][s].placed[q] := false;
      end;
    end;
    for m: msg_t do
      if m < wl_count(n) then
        req[n][m].state := M_QUEUED;
      else
        req[n][m].state := M_IDLE;
      end;
      rsp[n][m].state := M_IDLE;
      rent[n][m] := E_NONE;
      rspdone[n][m] := false;
      notified[n][m] := false;
      aexec[n][m] := 0;
      for o: off_t do
        wplaced[n][m][o] := 0;
        rplaced[n][m][o] := 0;
      end;
    end;
    comp[n] := 0;
    rused[n] := 0;
    pool[n] := 0;
    crowded[n] := false;
  end;
  losses := 0;
  early := 0;
  crowds := 0;
end;

startstate "reset"
begin
  init_state();
end;

-- Responder: run a read or atomic once every earlier PSN of the connection is placed
procedure execute(n: node_t; m: msg_t);
begin
  assert rent[n][m] = E_READY | pd(rpsn[n][m], rcv[n][0].epsn) = 0
    "request ran before an earlier PSN was placed";
  if wl_kind(1 - n, m) = K_ATOMIC then
    assert aexec[1 - n][m] = 0 "atomic ran twice";
  end;
  aexec[1 - n][m] := 1;
  rent[n][m] := E_EXEC;
  if seq[n][rsp_space()].failed then
    rsp[n][m].state := M_FAILED;
    free_entry(n, m);
  else
    rsp[n][m].state := M_QUEUED;
  end;
end;

-- Cumulative advance and release of parked records in PSN order
procedure advance(n: node_t; s: space_t);
var e: psn_t;
var i: rinfo_t;
begin
  while rcv[n][s].placed[rcv[n][s].epsn] do
    e := rcv[n][s].epsn;
    i := rcv[n][s].info[e];
    if i.last & i.kind = K_WRITE then
      for o: off_t do
        if o < req_npkts(1 - n, i.m) then
          assert wplaced[1 - n][i.m][o] = 1 "notify released before its data";
        end;
      end;
      for m: msg_t do
        if m < i.m & wl_kind(1 - n, m) = K_WRITE then
          assert notified[1 - n][m] "notify released out of order";
        end;
      end;
      notified[1 - n][i.m] := true;
      assert pool[n] > 0 "notification record released from an empty pool";
      pool[n] := pool[n] - 1;
    end;
    if i.last & i.kind = K_RESP then
      for o: off_t do
        if o < rsp_npkts(n, i.m) then
          assert rplaced[n][i.m][o] = 1 "response completed before its data";
        end;
      end;
      rspdone[n][i.m] := true;
    end;
    if is_request(i.kind) then
      assert pool[n] > 0 "start record released from an empty pool";
      pool[n] := pool[n] - 1;
      if rent[n][i.m] = E_HELD then
        rent[n][i.m] := E_READY;
        if HOLD_READS then
          execute(n, i.m);
        end;
      end;
    end;
    rcv[n][s].recv[e] := false;
    rcv[n][s].placed[e] := false;
    undefine rcv[n][s].info[e];
    rcv[n][s].epsn := padd(e, 1);
    rcv[n][s].ack_pend := true;
  end;
end;


-- Placement; its delay against the check is covered by the pipeline model
procedure place(n: node_t; s: space_t; q: psn_t);
var i: rinfo_t;
begin
  i := rcv[n][s].info[q];
  rcv[n][s].placed[q] := true;
  if i.kind = K_RESP then
    assert rplaced[n][i.m][i.off] = 0 "response packet placed twice";
    rplaced[n][i.m][i.off] := 1;
  else
    assert wplaced[1 - n][i.m][i.off] = 0 "write packet placed twice";
    wplaced[1 - n][i.m][i.off] := 1;
  end;
  advance(n, s);
end;

-- Acknowledge at once when the channel has room, otherwise when it frees
procedure flush_ack(n: node_t; s: space_t);
begin
  if (rcv[n][s].ack_pend | rcv[n][s].nak) & ackch[n].cnt < ACK_CAP then
    push_ack(n, s);
  end;
end;

-- Sender: requests start in order, responses in execution order

procedure start_message(n: node_t; t: table_t);
var s: space_t;
var m: msg_t;
begin
  s := tab_space(t);
  if t = 0 then
    m := next_req(n);
    req[n][m].state := M_SENDING;
    req[n][m].first := seq[n][s].next;
  else
    m := next_rsp(n);
    rsp[n][m].state := M_SENDING;
    rsp[n][m].first := seq[n][s].next;
  end;
  cur[n][s].busy := true;
  cur[n][s].tab := t;
  cur[n][s].m := m;
  cur[n][s].off := 0;
end;

function can_start(n: node_t; t: table_t): boolean;
begin
  return !cur[n][tab_space(t)].busy & ((t = 0 & next_req(n) < NMSG) | (t = 1 & next_rsp(n) < NMSG));
end;

ruleset n: node_t; t: table_t; p: path_t do
  rule "send new packet"
    (can_start(n, t) | (cur[n][tab_space(t)].busy & cur[n][tab_space(t)].tab = t)) &
    window_open(n, tab_space(t)) & path[n][p].cnt < PATH_CAP
  ==>
  var s: space_t;
  var m: msg_t;
  var off: off_t;
  begin
    s := tab_space(t);
    if !cur[n][s].busy then
      start_message(n, t);
    end;
    m := cur[n][s].m;
    off := cur[n][s].off;
    send_pkt(n, p, s, t, m, off, seq[n][s].next);
    seq[n][s].next := padd(seq[n][s].next, 1);
    if off + 1 = tab_npkts(n, t, m) then
      if t = 0 then
        req[n][m].state := M_SENT;
      else
        rsp[n][m].state := M_SENT;
      end;
      cur[n][s].busy := false;
      undefine cur[n][s].tab;
      undefine cur[n][s].m;
      undefine cur[n][s].off;
    else
      cur[n][s].off := off + 1;
    end;
  end;
end;

ruleset n: node_t; s: space_t; q: psn_t; p: path_t do
  rule "resend packet"
    seq[n][s].rtx[q] & path[n][p].cnt < PATH_CAP
  ==>
  var l: loc_t;
  begin
    assert pd(q, seq[n][s].una) < outstanding(n, s) "resend outside the window";
    l := locate(n, s, q);
    assert l.found "resend of a PSN that no message owns";
    send_pkt(n, p, s, l.tab, l.m, l.off, q);
    cover s = rsp_space() "response packet resent after a NAK";
    seq[n][s].rtx[q] := false;
  end;
end;

-- Retry later: the backoff is longer than any round trip, so the resend waits until all else is quiet
ruleset n: node_t; s: space_t; q: psn_t; p: path_t do
  rule "resend after backoff"
    seq[n][s].rnr[q] & quiet()
  ==>
  var l: loc_t;
  begin
    l := locate(n, s, q);
    assert l.found "resend of a PSN that no message owns";
    send_pkt(n, p, s, l.tab, l.m, l.off, q);
    cover l.tab = 0 & wl_kind(n, l.m) = K_WRITE "write resent after a refusal";
    cover s = rsp_space() "response resent after a refusal";
    seq[n][s].rnr[q] := false;
  end;
end;

-- Timer: no progress for the timeout resends the oldest packet and counts a retry
ruleset n: node_t; s: space_t do
  rule "retry timer"
    !seq[n][s].failed &
    (outstanding(n, s) > 0 | (s = 0 & awaiting_response(n))) &
    ((TIMER_ANYTIME & early < MAX_EARLY) | quiet())
  ==>
  begin
    if !quiet() then
      early := early + 1;
    end;
    if seq[n][s].retries = RETRY_LIMIT then
      fail_seq(n, s);
    else
      seq[n][s].retries := seq[n][s].retries + 1;
      if outstanding(n, s) > 0 then
        seq[n][s].rtx[seq[n][s].una] := true;
      end;
    end;
  end;
end;

-- Fabric: each path keeps order, paths and acknowledgments reorder freely

ruleset n: node_t; p: path_t do
  rule "lose packet"
    LOSSY & losses < MAX_LOSS & path[n][p].cnt > 0
  ==>
  begin
    losses := losses + 1;
    for i: slot_t do
      if i + 1 < path[n][p].cnt then
        path[n][p].q[i] := path[n][p].q[i + 1];
      end;
    end;
    path[n][p].cnt := path[n][p].cnt - 1;
    undefine path[n][p].q[path[n][p].cnt];
  end;
end;

ruleset n: node_t; i: aslot_t do
  rule "lose acknowledgment"
    LOSSY & losses < MAX_LOSS & i < ackch[n].cnt
  ==>
  begin
    losses := losses + 1;
    for j: aslot_t do
      if j >= i & j + 1 < ackch[n].cnt then
        ackch[n].q[j] := ackch[n].q[j + 1];
      end;
    end;
    ackch[n].cnt := ackch[n].cnt - 1;
    undefine ackch[n].q[ackch[n].cnt];
  end;
end;

-- Receiver: check and mark, chain NAK, dispatch

ruleset n: node_t; p: path_t do
  rule "receive packet"
    path[n][p].cnt > 0
  ==>
  var k: pkt_t;
  var d: node_t;
  var s: space_t;
  var e: psn_t;
  var accept: boolean;
  var free: entries_t;
  begin
    k := path[n][p].q[0];
    for i: slot_t do
      if i + 1 < path[n][p].cnt then
        path[n][p].q[i] := path[n][p].q[i + 1];
      end;
    end;
    path[n][p].cnt := path[n][p].cnt - 1;
    undefine path[n][p].q[path[n][p].cnt];

    d := 1 - n;
    s := k.space;
    e := rcv[d][s].epsn;

    -- Predecessor on this path missing: it was lost. A duplicate carries the same evidence.
    if !isundefined(k.prev) then
      if k.prev != k.psn & pd(k.prev, e) < WIN & !rcv[d][s].recv[k.prev] then
        post_nak(d, s, R_LOST, k.prev);
      end;
    end;

    if pd(k.psn, e) >= WIN | rcv[d][s].recv[k.psn] then
      -- Duplicate: drop and acknowledge again
      rcv[d][s].ack_pend := true;
    elsif needs_record(k) & !pool_room(d, k.psn = e) then
      -- Record pool nearly full: refuse unmarked, the sender resends after its backoff
      cover k.psn != e "record packet refused out of order";
      post_nak(d, s, R_RETRY, k.psn);
    else
      if is_request(k.kind) then
        if rent[d][k.m] != E_NONE then
          error "new PSN for a request the responder already took";
        end;
        free := RESP_ENTRIES - rused[d];
        if RESERVE_CUM then
          accept := free >= 2 | (free = 1 & k.psn = e);
        else
          accept := free >= 1;
        end;
        if accept then
          pool[d] := pool[d] + 1;
          rused[d] := rused[d] + 1;
          rent[d][k.m] := E_HELD;
          rpsn[d][k.m] := k.psn;
          rcv[d][s].recv[k.psn] := true;
          rcv[d][s].placed[k.psn] := true;
          rcv[d][s].info[k.psn].kind := k.kind;
          rcv[d][s].info[k.psn].m := k.m;
          rcv[d][s].info[k.psn].off := k.off;
          rcv[d][s].info[k.psn].last := k.last;
          assert wplaced[n][k.m][0] = 0 "request accepted twice";
          wplaced[n][k.m][0] := 1;
          advance(d, s);
        else
          -- Responder full: refuse, and leave the PSN unmarked so the resend is taken
          post_nak(d, s, R_RETRY, k.psn);
        end;
      else
        if k.kind = K_RESP then
          if req[d][k.m].state != M_SENT & req[d][k.m].state != M_ACKED & req[d][k.m].state != M_FAILED then
            error "response for a request that is not outstanding";
          end;
        end;
        rcv[d][s].recv[k.psn] := true;
        rcv[d][s].info[k.psn].kind := k.kind;
        rcv[d][s].info[k.psn].m := k.m;
        rcv[d][s].info[k.psn].off := k.off;
        rcv[d][s].info[k.psn].last := k.last;
        -- A notification is parked until its PSN is released, a response placed without a
        -- record gives its count back at once
        if needs_record(k) & k.kind != K_RESP then
          pool[d] := pool[d] + 1;
        end;
        place(d, s, k.psn);
      end;
    end;
    flush_ack(d, s);
  end;
end;

-- Without the hold, a request may run as soon as it is taken
ruleset n: node_t; m: msg_t do
  rule "execute request early"
    !HOLD_READS & (rent[n][m] = E_READY | rent[n][m] = E_HELD)
  ==>
  begin
    execute(n, m);
  end;
end;

ruleset n: node_t; s: space_t do
  rule "send acknowledgment"
    (rcv[n][s].ack_pend | rcv[n][s].nak) & ackch[n].cnt < ACK_CAP
  ==>
  begin
    push_ack(n, s);
  end;
end;

-- Sender: cumulative acknowledgment and NAK
ruleset n: node_t; i: aslot_t do
  rule "receive acknowledgment"
    i < ackch[n].cnt
  ==>
  var a: ack_t;
  var d: node_t;
  var s: space_t;
  var adv: psn_t;
  var u0: psn_t;
  var last: psn_t;
  begin
    a := ackch[n].q[i];
    for j: aslot_t do
      if j >= i & j + 1 < ackch[n].cnt then
        ackch[n].q[j] := ackch[n].q[j + 1];
      end;
    end;
    ackch[n].cnt := ackch[n].cnt - 1;
    undefine ackch[n].q[ackch[n].cnt];

    d := 1 - n;
    s := a.space;
    u0 := seq[d][s].una;
    adv := pd(a.cum, u0);
    if !seq[d][s].failed & adv > 0 & adv <= outstanding(d, s) then
      seq[d][s].una := a.cum;
      seq[d][s].retries := 0;
      for q: psn_t do
        if pd(q, u0) < adv then
          seq[d][s].rtx[q] := false;
          seq[d][s].rnr[q] := false;
        end;
      end;
      for t: table_t do
        if tab_space(t) = s then
          for m: msg_t do
            if tab_state(d, t, m) = M_SENT then
              last := padd(tab_first(d, t, m), tab_npkts(d, t, m) - 1);
              if pd(last, u0) < adv then
                if t = 0 then
                  req[d][m].state := M_ACKED;
                else
                  rsp[d][m].state := M_DONE;
                  free_entry(d, m);
                end;
              end;
            end;
          end;
        end;
      end;
    end;
    if a.nak & !seq[d][s].failed then
      if pd(a.npsn, seq[d][s].una) < outstanding(d, s) then
        if a.reason = R_LOST then
          seq[d][s].rtx[a.npsn] := true;
        elsif ONE_REFUSAL then
          -- One refused PSN waits per connection, and a refusal meanwhile is dropped
          if forall q: psn_t do !seq[d][s].rnr[q] endforall then
            seq[d][s].rnr[a.npsn] := true;
          end;
        else
          seq[d][s].rnr[a.npsn] := true;
        end;
      end;
    end;
  end;
end;

-- Requester: completions in send-queue order
ruleset n: node_t do
  rule "complete work request"
    can_complete(n)
  ==>
  var m: msg_t;
  begin
    m := comp[n];
    for o: off_t do
      if o < req_npkts(n, m) then
        assert wplaced[n][m][o] = 1 "completion before the data was placed";
      end;
    end;
    if is_request(wl_kind(n, m)) then
      assert aexec[n][m] = 1 "read or atomic completed without running";
      for o: off_t do
        if o < rsp_npkts(n, m) then
          assert rplaced[n][m][o] = 1 "read completed before its response was placed";
        end;
      end;
    end;
    req[n][m].state := M_DONE;
    if m + 1 < wl_count(n) then
      comp[n] := m + 1;
    else
      comp[n] := NMSG;
    end;
  end;
end;

-- Every work request resolved and the fabric empty: start over, so the end state is not a deadlock
-- Records of other connections fill the shared pool up to its last entry for the rest of the run
ruleset n: node_t do
  rule "other connections fill the record pool"
    !crowded[n] & crowds < MAX_CROWD
  ==>
  begin
    crowded[n] := true;
    crowds := crowds + 1;
  end;
end;

rule "run again"
  resolved() & (forall n: node_t do ackch[n].cnt = 0 & forall p: path_t do path[n][p].cnt = 0 endforall endforall)
==>
begin
  init_state();
end;

invariant "bitmaps clear outside the window"
  forall n: node_t do forall s: space_t do forall q: psn_t do
    pd(q, rcv[n][s].epsn) >= WIN -> (!rcv[n][s].recv[q] & !rcv[n][s].placed[q])
  endforall endforall endforall;

invariant "placed implies received"
  forall n: node_t do forall s: space_t do forall q: psn_t do
    rcv[n][s].placed[q] -> rcv[n][s].recv[q]
  endforall endforall endforall;

invariant "responder entries counted"
  forall n: node_t do rused[n] = entries_held(n) endforall;

invariant "no failure without loss"
  (!LOSSY & !TIMER_ANYTIME) -> forall n: node_t do forall s: space_t do !seq[n][s].failed endforall endforall;

liveness "every work request resolves"
  resolved();
