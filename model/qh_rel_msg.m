-- Qinghai-RNIC reliability protocol, message level, two nodes over two lossy paths

const
  -- PSNs are 5 bits here against 24 in the chip. Windows and per-PSN state are kept in SLOTS
  -- places indexed by the PSN modulo SLOTS, which is safe while no sequence has SLOTS PSNs open.
  PSN_N: 32;
  HALF: 16;
  SLOTS: 8;
  WIN: 4;
  RSP_WIN: 2;
  NPATH: 2;
  PATH_CAP: 2;
  ACK_CAP: 1;
  NMSG: 2;
  WRITE_PKTS: 2;
  READ_PKTS: 2;
  RESP_ENTRIES: 1;
  RETRY_LIMIT: 1;
  START_PSN: 30;
  -- Completion records a receiver can park, 64 in the design. Two are enough for the last one to
  -- be kept for the packet at the cumulative point. The pool is shared with other connections,
  -- which may hold all but one record, at most MAX_CROWD times per run.
  POOL: 2;
  MAX_CROWD: 1;

  -- A copy more than LIFE PSNs behind its sequence's next PSN holds that sequence, which stands
  -- in for the chip's packet lifetime. The bound applies within one incarnation of the pair.
  LIFE: 4;

  -- A rebuilt pair starts each sequence at X with X - E below REBUILD_SPAN, E being one past
  -- the old pair's last PSN. The chip's bound is 2^22 of 2^24. Here old copies reach LIFE + 1
  -- before E and the rebuilt pair moves una at most 2 past X, so with 4 of 32 the cumulative PSN
  -- of an old busy NAK, HALF after its own, lies at least 6 after una and past the window.
  REBUILD_SPAN: 4;

  -- Switches for the review cases. The shipped setting is the protocol we build.
  SHARED_SPACE: false;
  BIDIR_READS: false;
  HOLD_READS: true;
  RESERVE_CUM: true;
  LOSSY: true;
  TIMER_ANYTIME: true;
  ONE_REFUSAL: true;

  -- Per run, at most MAX_LOSS packets or acknowledgments are lost or refused for a busy lookup,
  -- and the pair is rebuilt at most once. The timer expires at any quiet point, and while traffic
  -- still moves at most MAX_EARLY times and only at the retry limit, so that a sequence can fail
  -- with copies in flight. Without the bounds the run takes hours.
  MAX_LOSS: 2;
  MAX_EARLY: 1;
  MAX_REBUILD: 1;

type
  node_t: 0..1;
  space_t: 0..1;
  vc_t: 0..1;
  gen_t: 0..1;
  psn_t: 0..PSN_N-1;
  dist_t: 0..PSN_N;
  wslot_t: 0..SLOTS-1;
  path_t: scalarset(NPATH);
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
  rebuild_t: 0..MAX_REBUILD;
  span_t: 0..1;
  start_t: array [node_t] of array [space_t] of psn_t;

  kind_t: enum {K_NONE, K_WRITE, K_READ, K_ATOMIC, K_RESP};
  reason_t: enum {R_LOST, R_RETRY};
  owe_t: enum {O_NONE, O_LOST, O_RETRY};
  mstate_t: enum {M_IDLE, M_QUEUED, M_SENDING, M_SENT, M_ACKED, M_DONE, M_FAILED};
  estate_t: enum {E_NONE, E_HELD, E_READY, E_EXEC, E_FREE};

  -- Data packet: prev is the PSN of the packet sent before it on the same path and VC.
  -- gen is the incarnation of the pair that sent it, seen only by the checks.
  pkt_t: record
    gen: gen_t;
    space: space_t;
    vc: vc_t;
    psn: psn_t;
    prev: psn_t;
    kind: kind_t;
    m: msg_t;
    off: off_t;
    last: boolean;
  end;

  -- Both cumulative points go in every acknowledgment built from a context (rack). A busy NAK
  -- is built from a header alone and carries nak_psn + HALF in the request field.
  ack_t: record
    gen: gen_t;
    rack: boolean;
    cum: array [space_t] of psn_t;
    nak: boolean;
    nspace: space_t;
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
    rtx: array [wslot_t] of boolean;
    rnr: array [wslot_t] of boolean;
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
    recv: array [wslot_t] of boolean;
    placed: array [wslot_t] of boolean;
    refused: array [wslot_t] of boolean;
    gone: array [wslot_t] of boolean;
    owed: array [wslot_t] of owe_t;
    info: array [wslot_t] of rinfo_t;
  end;

  -- A PSN refused for a busy lookup, kept for the chain check until a copy is taken
  bsy_t: record
    valid: boolean;
    space: space_t;
    psn: psn_t;
  end;

  nakpick_t: record
    found: boolean;
    space: space_t;
    reason: reason_t;
    psn: psn_t;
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
  ack_pend: array [node_t] of boolean;
  nak_due: array [node_t] of boolean;
  bsy: array [node_t] of bsy_t;
  rent: array [node_t] of array [msg_t] of estate_t;
  rpsn: array [node_t] of array [msg_t] of psn_t;
  rused: array [node_t] of entries_t;
  pool: array [node_t] of pool_t;
  crowded: array [node_t] of boolean;
  crowds: crowd_t;
  losses: loss_t;
  early: early_t;
  rebuilds: rebuild_t;
  gen: gen_t;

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

function ws(q: psn_t): wslot_t;
begin
  return q % SLOTS;
end;

-- PSN held in window place i, counting from base
function slot_psn(base: psn_t; i: wslot_t): psn_t;
begin
  return padd(base, (i + SLOTS - ws(base)) % SLOTS);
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

function win(s: space_t): dist_t;
begin
  if s = 1 then
    return RSP_WIN;
  end;
  return WIN;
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

-- A new PSN may be issued only while no copy of an old packet or acknowledgment of the same
-- incarnation lies more than LIFE behind it. A busy NAK is checked by its own PSN only.
function lifetime_ok(n: node_t; s: space_t): boolean;
var after: psn_t;
begin
  after := padd(seq[n][s].next, 1);
  for p: path_t do
    for i: slot_t do
      if i < path[n][p].cnt then
        if path[n][p].q[i].gen = gen & path[n][p].q[i].space = s &
           pd(after, path[n][p].q[i].psn) > LIFE then
          return false;
        end;
      end;
    end;
  end;
  for i: aslot_t do
    if i < ackch[1 - n].cnt then
      if ackch[1 - n].q[i].gen = gen then
        if ackch[1 - n].q[i].rack & pd(after, ackch[1 - n].q[i].cum[s]) > LIFE + 1 then
          return false;
        end;
        if ackch[1 - n].q[i].nak & ackch[1 - n].q[i].nspace = s then
          if pd(after, ackch[1 - n].q[i].npsn) > LIFE + 1 then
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
  return !seq[n][s].failed & outstanding(n, s) < win(s) & lifetime_ok(n, s);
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

function fabric_empty(): boolean;
begin
  return forall n: node_t do ackch[n].cnt = 0 & forall p: path_t do path[n][p].cnt = 0 endforall endforall;
end;

-- Receiver: the NAK the next acknowledgment carries. Lost before retry later, the request
-- sequence before the response sequence, the lowest PSN first. A retry-later NAK of the request
-- sequence waits while a lower PSN keeps a refused mark whose NAK has gone.
function nak_pick(n: node_t): nakpick_t;
var r: nakpick_t;
var q: psn_t;
var held: boolean;
begin
  undefine r;
  r.found := false;
  for o: owe_t do
    if o != O_NONE then
      for s: space_t do
        held := false;
        for d := 0 to WIN - 1 do
          if !r.found & d < win(s) then
            q := padd(rcv[n][s].epsn, d);
            if rcv[n][s].owed[ws(q)] = o & !(o = O_RETRY & s = 0 & held) then
              r.found := true;
              r.space := s;
              r.psn := q;
              if o = O_LOST then
                r.reason := R_LOST;
              else
                r.reason := R_RETRY;
              end;
            end;
            if rcv[n][s].refused[ws(q)] & rcv[n][s].gone[ws(q)] then
              held := true;
            end;
          end;
        end;
      end;
    end;
  end;
  return r;
end;

function ack_due(n: node_t): boolean;
begin
  return ack_pend[n] | nak_due[n];
end;

-- nak_due caches nak_pick, so the guards stay cheap
procedure update_due(n: node_t);
var k: nakpick_t;
begin
  k := nak_pick(n);
  nak_due[n] := k.found;
end;

-- Nothing can move except a timer
function quiet(): boolean;
begin
  return forall n: node_t do
    ackch[n].cnt = 0 & !ack_due(n) &
    (forall p: path_t do path[n][p].cnt = 0 endforall) & !can_complete(n) &
    (forall s: space_t do
       (forall i: wslot_t do !seq[n][s].rtx[i] endforall) &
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

procedure push_ack(n: node_t);
var a: ack_t;
var k: nakpick_t;
begin
  undefine a;
  a.gen := gen;
  a.rack := true;
  for s: space_t do
    a.cum[s] := rcv[n][s].epsn;
  end;
  k := nak_pick(n);
  a.nak := k.found;
  if k.found then
    a.nspace := k.space;
    a.reason := k.reason;
    a.npsn := k.psn;
    rcv[n][k.space].owed[ws(k.psn)] := O_NONE;
    if k.reason = R_RETRY then
      rcv[n][k.space].gone[ws(k.psn)] := true;
    end;
  end;
  ackch[n].q[ackch[n].cnt] := a;
  ackch[n].cnt := ackch[n].cnt + 1;
  ack_pend[n] := false;
  update_due(n);
end;

-- A refusal replaces a lost NAK owed for the same PSN, and a lost NAK for an owed PSN adds nothing
procedure post_nak(n: node_t; s: space_t; r: reason_t; q: psn_t);
begin
  if r = R_RETRY then
    rcv[n][s].owed[ws(q)] := O_RETRY;
    rcv[n][s].gone[ws(q)] := false;
  elsif rcv[n][s].owed[ws(q)] = O_NONE then
    rcv[n][s].owed[ws(q)] := O_LOST;
  end;
end;

procedure refuse(n: node_t; s: space_t; q: psn_t);
begin
  rcv[n][s].refused[ws(q)] := true;
  post_nak(n, s, R_RETRY, q);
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
  for i: wslot_t do
    seq[n][s].rtx[i] := false;
    seq[n][s].rnr[i] := false;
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
  k.gen := gen;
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

-- Connection state of both ends, with sequence s of node n starting at x[n][s]. The fabric is
-- left alone, so a rebuild keeps the old pair's copies in flight.
procedure init_pair(x: start_t; writes_only: boolean);
begin
  undefine seq;
  undefine cur;
  undefine chain;
  undefine req;
  undefine rsp;
  undefine rcv;
  undefine rpsn;
  for n: node_t do
    for s: space_t do
      seq[n][s].next := x[n][s];
      seq[n][s].una := x[n][s];
      seq[n][s].retries := 0;
      seq[n][s].failed := false;
      cur[n][s].busy := false;
      rcv[1 - n][s].epsn := x[n][s];
      for i: wslot_t do
        seq[n][s].rtx[i] := false;
        seq[n][s].rnr[i] := false;
        rcv[1 - n][s].recv[i] := false;
        rcv[1 - n][s].placed[i] := false;
        rcv[1 - n][s].refused[i] := false;
        rcv[1 - n][s].gone[i] := false;
        rcv[1 - n][s].owed[i] := O_NONE;
      end;
    end;
    for m: msg_t do
      if m < wl_count(n) & !(writes_only & wl_kind(n, m) != K_WRITE) then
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
    ack_pend[n] := false;
    nak_due[n] := false;
    bsy[n].valid := false;
    undefine bsy[n].space;
    undefine bsy[n].psn;
  end;
end;

procedure init_state();
var x: start_t;
begin
  undefine path;
  undefine ackch;
  for n: node_t do
    for p: path_t do
      path[n][p].cnt := 0;
    end;
    ackch[n].cnt := 0;
    crowded[n] := false;
    x[n][0] := START_PSN;
    x[n][1] := padd(START_PSN, 1);
  end;
  init_pair(x, false);
  losses := 0;
  early := 0;
  crowds := 0;
  rebuilds := 0;
  gen := 0;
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

-- Cumulative advance and release of parked records in PSN order. A refused mark is not placed,
-- so the advance stops at it.
procedure advance(n: node_t; s: space_t);
var e: psn_t;
var i: rinfo_t;
begin
  while rcv[n][s].placed[ws(rcv[n][s].epsn)] do
    e := rcv[n][s].epsn;
    i := rcv[n][s].info[ws(e)];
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
    assert rcv[n][s].owed[ws(e)] = O_NONE "NAK owed for a PSN passed by the cumulative point";
    rcv[n][s].recv[ws(e)] := false;
    rcv[n][s].placed[ws(e)] := false;
    rcv[n][s].gone[ws(e)] := false;
    undefine rcv[n][s].info[ws(e)];
    rcv[n][s].epsn := padd(e, 1);
    ack_pend[n] := true;
  end;
end;

-- Placement; its delay against the check is covered by the pipeline model
procedure place(n: node_t; s: space_t; q: psn_t);
var i: rinfo_t;
begin
  i := rcv[n][s].info[ws(q)];
  rcv[n][s].placed[ws(q)] := true;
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
procedure flush_ack(n: node_t);
begin
  if ack_due(n) & ackch[n].cnt < ACK_CAP then
    push_ack(n);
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
    assert seq[n][s].rtx[ws(seq[n][s].next)] = false & seq[n][s].rnr[ws(seq[n][s].next)] = false
      "resend pending in the place of a new PSN";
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

ruleset n: node_t; s: space_t; i: wslot_t; p: path_t do
  rule "resend packet"
    seq[n][s].rtx[i] & path[n][p].cnt < PATH_CAP
  ==>
  var l: loc_t;
  var q: psn_t;
  begin
    q := slot_psn(seq[n][s].una, i);
    assert pd(q, seq[n][s].una) < outstanding(n, s) "resend outside the window";
    l := locate(n, s, q);
    assert l.found "resend of a PSN that no message owns";
    send_pkt(n, p, s, l.tab, l.m, l.off, q);
    cover s = rsp_space() "response packet resent after a NAK";
    seq[n][s].rtx[i] := false;
  end;
end;

-- Retry later: the backoff is longer than any round trip, so the resend waits until all else is quiet
ruleset n: node_t; s: space_t; i: wslot_t; p: path_t do
  rule "resend after backoff"
    seq[n][s].rnr[i] & quiet()
  ==>
  var l: loc_t;
  var q: psn_t;
  begin
    q := slot_psn(seq[n][s].una, i);
    l := locate(n, s, q);
    assert l.found "resend of a PSN that no message owns";
    send_pkt(n, p, s, l.tab, l.m, l.off, q);
    cover l.tab = 0 & wl_kind(n, l.m) = K_WRITE "write resent after a refusal";
    cover s = rsp_space() "response resent after a refusal";
    seq[n][s].rnr[i] := false;
  end;
end;

-- Timer: no progress for the timeout resends the oldest packet and counts a retry
ruleset n: node_t; s: space_t do
  rule "retry timer"
    !seq[n][s].failed &
    (outstanding(n, s) > 0 | (s = 0 & awaiting_response(n))) &
    ((TIMER_ANYTIME & early < MAX_EARLY & seq[n][s].retries = RETRY_LIMIT) | quiet())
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
        seq[n][s].rtx[ws(seq[n][s].una)] := true;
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

procedure pop_pkt(n: node_t; p: path_t; var k: pkt_t);
begin
  k := path[n][p].q[0];
  for i: slot_t do
    if i + 1 < path[n][p].cnt then
      path[n][p].q[i] := path[n][p].q[i + 1];
    end;
  end;
  path[n][p].cnt := path[n][p].cnt - 1;
  undefine path[n][p].q[path[n][p].cnt];
end;

-- Receiver: sequence check, refusals, chain NAK, dispatch

ruleset n: node_t; p: path_t do
  rule "receive packet"
    path[n][p].cnt > 0
  ==>
  var k: pkt_t;
  var d: node_t;
  var s: space_t;
  var e: psn_t;
  var w: wslot_t;
  var accept: boolean;
  var free: entries_t;
  begin
    pop_pkt(n, p, k);
    d := 1 - n;
    s := k.space;
    e := rcv[d][s].epsn;
    w := ws(k.psn);

    if k.kind = K_RESP & seq[d][0].failed then
      -- Requester in error: dropped before the sequence check, no reply
      cover true "response dropped at a requester in error";
    elsif pd(k.psn, e) >= HALF | (pd(k.psn, e) < win(s) & rcv[d][s].recv[w]) then
      -- Duplicate: drop and acknowledge again
      cover k.gen != gen "old packet dropped as a duplicate after a rebuild";
      ack_pend[d] := true;
    elsif pd(k.psn, e) >= win(s) then
      -- At or beyond the window: drop without reply
    else
      if k.gen != gen then
        error "packet of the old pair taken as new after a rebuild";
      end;
      if bsy[d].valid & bsy[d].space = s & bsy[d].psn = k.psn then
        bsy[d].valid := false;
        undefine bsy[d].space;
        undefine bsy[d].psn;
      end;
      if needs_record(k) & !pool_room(d, k.psn = e) then
        -- Record pool nearly full: refuse, the sender resends after its backoff
        cover k.psn != e "record packet refused out of order";
        cover rcv[d][s].refused[w] "refused PSN refused again";
        refuse(d, s, k.psn);
      else
        accept := true;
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
        end;
        if !accept then
          -- Responder full: the mark is cleared again and the PSN refused
          refuse(d, s, k.psn);
        else
          -- Taken: a copy clears the refused mark and anything owed for this PSN
          cover rcv[d][s].refused[w] "refused PSN taken from its resend";
          rcv[d][s].refused[w] := false;
          rcv[d][s].gone[w] := false;
          rcv[d][s].owed[w] := O_NONE;
          rcv[d][s].recv[w] := true;
          rcv[d][s].info[w].kind := k.kind;
          rcv[d][s].info[w].m := k.m;
          rcv[d][s].info[w].off := k.off;
          rcv[d][s].info[w].last := k.last;

          -- Chain check: a predecessor neither received nor refused was lost
          if !isundefined(k.prev) then
            if k.prev != k.psn & pd(k.prev, e) < win(s) then
              if rcv[d][s].refused[ws(k.prev)] | (bsy[d].valid & bsy[d].space = s & bsy[d].psn = k.prev) then
                cover true "refused predecessor not NAKed";
              elsif !rcv[d][s].recv[ws(k.prev)] then
                post_nak(d, s, R_LOST, k.prev);
              end;
            end;
          end;

          if is_request(k.kind) then
            pool[d] := pool[d] + 1;
            rused[d] := rused[d] + 1;
            rent[d][k.m] := E_HELD;
            rpsn[d][k.m] := k.psn;
            rcv[d][s].placed[w] := true;
            assert wplaced[n][k.m][0] = 0 "request accepted twice";
            wplaced[n][k.m][0] := 1;
            advance(d, s);
          else
            if k.kind = K_RESP then
              if req[d][k.m].state != M_SENT & req[d][k.m].state != M_ACKED then
                error "response for a request that is not outstanding";
              end;
            end;
            -- A notification is parked until its PSN is released, a response placed without a
            -- record gives its count back at once
            if needs_record(k) & k.kind != K_RESP then
              pool[d] := pool[d] + 1;
            end;
            place(d, s, k.psn);
          end;
        end;
      end;
    end;
    update_due(d);
    flush_ack(d);
  end;
end;

-- A lookup that finds its set busy refuses the packet before any check, from the header alone.
-- The NAK goes only when the queue has room, and the PSN is kept for the chain check.
ruleset n: node_t; p: path_t do
  rule "receive packet, lookup busy"
    path[n][p].cnt > 0 & losses < MAX_LOSS
  ==>
  var k: pkt_t;
  var d: node_t;
  var a: ack_t;
  begin
    losses := losses + 1;
    pop_pkt(n, p, k);
    d := 1 - n;
    if !bsy[d].valid then
      bsy[d].valid := true;
      bsy[d].space := k.space;
      bsy[d].psn := k.psn;
    end;
    if ackch[d].cnt < ACK_CAP then
      undefine a;
      a.gen := k.gen;
      a.rack := false;
      a.cum[0] := padd(k.psn, HALF);
      a.nak := true;
      a.nspace := k.space;
      a.reason := R_RETRY;
      a.npsn := k.psn;
      ackch[d].q[ackch[d].cnt] := a;
      ackch[d].cnt := ackch[d].cnt + 1;
    end;
  end;
end;

-- The busy record expires after 12,288 to 16,384 cycles, longer than any round trip
ruleset n: node_t do
  rule "busy record expires"
    bsy[n].valid & quiet()
  ==>
  begin
    bsy[n].valid := false;
    undefine bsy[n].space;
    undefine bsy[n].psn;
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

ruleset n: node_t do
  rule "send acknowledgment"
    ack_due(n) & ackch[n].cnt < ACK_CAP
  ==>
  begin
    push_ack(n);
  end;
end;

-- Sender: cumulative acknowledgment and NAK. The request field of a busy NAK is used unless the
-- NAK names a response PSN, and the response field only with rack.
procedure take_cum(d: node_t; s: space_t; c: psn_t; old: boolean);
var adv: psn_t;
var u0: psn_t;
var last: psn_t;
begin
  u0 := seq[d][s].una;
  adv := pd(c, u0);
  if !seq[d][s].failed & adv > 0 & adv <= outstanding(d, s) then
    if old then
      error "acknowledgment of the old pair moved una after a rebuild";
    end;
    seq[d][s].una := c;
    seq[d][s].retries := 0;
    for j := 0 to WIN - 1 do
      if j < adv then
        seq[d][s].rtx[ws(padd(u0, j))] := false;
        seq[d][s].rnr[ws(padd(u0, j))] := false;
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
end;

ruleset n: node_t; i: aslot_t do
  rule "receive acknowledgment"
    i < ackch[n].cnt
  ==>
  var a: ack_t;
  var d: node_t;
  var s: space_t;
  var w: wslot_t;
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
    if a.rack | !(a.nak & a.nspace = 1) then
      take_cum(d, 0, a.cum[0], a.gen != gen);
    end;
    if a.rack & !SHARED_SPACE then
      take_cum(d, 1, a.cum[1], a.gen != gen);
    end;
    cover !a.rack & a.gen != gen "old busy NAK reached the rebuilt pair";

    if a.nak then
      s := a.nspace;
      w := ws(a.npsn);
      if !seq[d][s].failed & pd(a.npsn, seq[d][s].una) < outstanding(d, s) then
        if a.gen != gen then
          error "NAK of the old pair resent a packet after a rebuild";
        end;
        if a.reason = R_LOST then
          -- A lost NAK is ignored while a retry-later resend of the PSN waits
          if !seq[d][s].rnr[w] then
            seq[d][s].rtx[w] := true;
          end;
        elsif ONE_REFUSAL then
          -- One refused PSN waits per connection, and a refusal meanwhile is dropped
          if forall j: wslot_t do !seq[d][s].rnr[j] endforall then
            seq[d][s].rnr[w] := true;
          else
            cover true "retry-later NAK ignored while another waits";
          end;
        else
          seq[d][s].rnr[w] := true;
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

-- Software rebuilds the pair after an error, once every work request and response has completed
-- or failed, which is when CTX_CMD succeeds on both ends. Copies of the old pair may still be in
-- flight. Each sequence restarts at E or at E + REBUILD_SPAN - 1, the two ends of the allowed range.
-- The new pair posts its write only, which keeps request PSNs open for an old NAK to hit.
ruleset span: span_t do
  rule "rebuild the pair"
    rebuilds < MAX_REBUILD & resolved() & !fabric_empty() &
    (exists n: node_t do exists s: space_t do seq[n][s].failed endexists endexists) &
    (forall n: node_t do forall m: msg_t do
       (rsp[n][m].state = M_IDLE | rsp[n][m].state = M_DONE | rsp[n][m].state = M_FAILED) &
       (rent[n][m] = E_NONE | rent[n][m] = E_FREE)
     endforall endforall)
  ==>
  var x: start_t;
  begin
    for n: node_t do
      for s: space_t do
        x[n][s] := padd(seq[n][s].next, span * (REBUILD_SPAN - 1));
      end;
    end;
    rebuilds := rebuilds + 1;
    gen := 1 - gen;
    init_pair(x, true);
  end;
end;

-- Every work request resolved and the fabric empty: start over, so the end state is not a deadlock
rule "run again"
  resolved() & fabric_empty()
==>
begin
  init_state();
end;

invariant "window places clear outside the window"
  forall n: node_t do forall s: space_t do forall d: wslot_t do
    d >= win(s) ->
      (!rcv[n][s].recv[ws(padd(rcv[n][s].epsn, d))] & !rcv[n][s].placed[ws(padd(rcv[n][s].epsn, d))] &
       !rcv[n][s].refused[ws(padd(rcv[n][s].epsn, d))] & rcv[n][s].owed[ws(padd(rcv[n][s].epsn, d))] = O_NONE)
  endforall endforall endforall;

invariant "resends only for open PSNs"
  forall n: node_t do forall s: space_t do forall d: wslot_t do
    d >= outstanding(n, s) ->
      (!seq[n][s].rtx[ws(padd(seq[n][s].una, d))] & !seq[n][s].rnr[ws(padd(seq[n][s].una, d))])
  endforall endforall endforall;

invariant "placed implies received"
  forall n: node_t do forall s: space_t do forall i: wslot_t do
    rcv[n][s].placed[i] -> rcv[n][s].recv[i]
  endforall endforall endforall;

invariant "refused is not received"
  forall n: node_t do forall s: space_t do forall i: wslot_t do
    rcv[n][s].refused[i] -> !rcv[n][s].recv[i]
  endforall endforall endforall;

invariant "responder entries counted"
  forall n: node_t do rused[n] = entries_held(n) endforall;

invariant "no failure without loss"
  (!LOSSY & !TIMER_ANYTIME) -> forall n: node_t do forall s: space_t do !seq[n][s].failed endforall endforall;

liveness "every work request resolves"
  resolved();
